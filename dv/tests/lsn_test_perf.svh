// ----------------------------------------------------------------------------
// lsn_test_perf: the measurements of the architecture page, section 11, in
// cycles (front-camera). Every layer is also checked by the scoreboard.
// +perf_part=<main|groups|dens32> selects the set (default main), so that
// make perf and CI run the sets side by side (top_perf, top_perf_groups,
// top_perf_dens32).
// main:
//   MAC-active: 3x3, 128 in, 128 out, K=1, 50% density, no pool (16x16 map,
//     padding 1). PERF_CTRL.SNAPSHOT is written every ~100 bus cycles while
//     the layer runs; the fraction is the MAC_ACTIVE increase over
//     M x the BUSY increase, from the first snapshot with products to the last
//     one whose MAC_ACTIVE grew (target at least 95%).
//   Density: the same layer at 25% and 100% density, layer cycles = the BUSY
//     counter over the chain (target: 25% takes at most 35% of 100%).
//   Read utilization: the 50% layer runs with a 150-cycle memory latency and
//     no backpressure; R handshakes / bus cycles from the first AR to the last
//     R of the layer (target at least 90%).
//   Write-beat utilization: 1x1, 3 in, 16 out, K=8, dense positive input,
//     positive weights and biases (every output non-zero), 32x32 map; W
//     handshakes of the output streams / bus cycles from their first to their
//     last W (target at least 90%).
//   MAC-active with two input groups: 3x3, 256 input maps in two groups of
//     128, 128 out, K=1, 50% density, 16x16 map, sampled as above (target at
//     least 95%).
// groups: read utilization at 150-cycle latency, no backpressure, of the 3x3,
//   128-in, 128-out, 50% layer (16x16) with its input in 1, 2, 4 and 8 groups
//   (CPG 128, 64, 32, 16); R handshakes / bus cycles from the first AR to the
//   last R of the layer (target at least 90% each).
// dens32: the density comparison on a 32x32 map: the 3x3, 128-in, 128-out
//   layer at 25% and 100% density, BUSY over the chain (target: 25% takes at
//   most 35% of 100%).
// Each figure is printed on a line starting "MEASURED". A missed target fails
// the test.
// ----------------------------------------------------------------------------
class lsn_test_perf extends lsn_test_base;
  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  local function lsn_layer_cfg conv3x3(int unsigned dens_q, int unsigned hw = 16,
                                      int unsigned nin = 128, int unsigned cpg = 128);
    lsn_layer_cfg l = new();
    l.h = hw;
    l.w = hw;
    l.nin = nin;
    l.cpg = cpg;
    l.kh = 3;
    l.kw = 3;
    l.pad_t = 1;
    l.pad_b = 1;
    l.pad_l = 1;
    l.pad_r = 1;
    l.nout = 128;
    l.np = 128;
    l.clog2 = 0;
    l.shift = 10;
    l.relu = 1'b1;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = dens_q;
    l.wt_range = 16;
    l.post_randomize();
    return l;
  endfunction

  local task automatic perf_read(output longint unsigned busy, output longint unsigned mac);
    bit [31:0] lo, hi;
    env.apb.wr(LSN_R_PERF_CTRL,
               (32'h1 << LSN_F_PERF_CTRL_ENABLE) | (32'h1 << LSN_F_PERF_CTRL_SNAPSHOT));
    env.apb.rd(LSN_R_PERF_BUSY_LO, lo);
    env.apb.rd(LSN_R_PERF_BUSY_HI, hi);
    busy = {hi, lo};
    env.apb.rd(LSN_R_PERF_MAC_ACTIVE_LO, lo);
    env.apb.rd(LSN_R_PERF_MAC_ACTIVE_HI, hi);
    mac = {hi, lo};
  endtask

  local task automatic perf_clear();
    env.apb.wr(LSN_R_PERF_CTRL,
               (32'h1 << LSN_F_PERF_CTRL_ENABLE) | (32'h1 << LSN_F_PERF_CTRL_CLEAR));
  endtask

  // Runs one layer; with sample set, polls the counters while it runs.
  local task automatic run_layer(lsn_layer_cfg l, bit [39:0] base, bit sample,
                                 output longint unsigned busy, output real mac_frac);
    lsn_chain_seq ch = new();
    longint unsigned b0 = 0, m0 = 0, b1 = 0, m1 = 0, pb = 0, pm = 0;
    bit started = 1'b0;
    bit ok;
    ch.set_single(l);
    $display("[%s] layer: %s", name, l.sprint());
    env.load_chain(ch, base);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    perf_clear();
    env.mem.clear_counters();
    env.kick(env.bld.head);
    if (sample) begin
      for (int t = 0; t < 100000 && env.tb_vif.irq !== 1'b1; t++) begin
        longint unsigned b, m;
        perf_read(b, m);
        if (m > 0 && !started) begin
          started = 1'b1;
          b0 = b;
          m0 = m;
        end
        if (started && m > pm) begin
          b1 = b;
          m1 = m;
        end
        pb = b;
        pm = m;
        env.bus_cycles(60);
      end
    end
    env.finish_chain(lsn_env::chain_budget(ch) * 4, ok);
    if (!ok) return;
    env.check_chain();
    perf_read(busy, pm);
    mac_frac = (b1 > b0) ? real'(m1 - m0) / (real'(LSN_M) * real'(b1 - b0)) : 0.0;
    if (sample)
      $display(
          "[%s] MAC_ACTIVE %0d over BUSY %0d..%0d (%0d cycles), total BUSY %0d",
          name,
          m1 - m0,
          b0,
          b1,
          b1 - b0,
          busy
      );
  endtask

  // Read utilization at 150-cycle latency as architecture section 11 defines it:
  // the kernel load and the initial input load of the layer, R handshakes / bus
  // cycles from the phase's first AR to its last R. The phase is every read at or
  // above base + 0x1_0000 (kernel blobs and input maps; the descriptors lie below,
  // lsn_mem_builder). The whole layer's figure (from the descriptor fetch's AR)
  // is printed beside it.
  local task automatic read_window(bit [39:0] base);
    env.mem.rd_latency = 150;
    env.mem.rd_jitter  = 0;
    env.mem.wr_latency = 10;
    env.mem.meas_lo    = base + 40'h1_0000;
  endtask

  local function void read_figures(output real util, output longint unsigned n_r,
                                   output longint unsigned win_r, output real util_all);
    n_r      = env.mem.n_r_ph;
    win_r    = longint'(env.mem.last_r_ph - env.mem.first_ar_ph + 1);
    util     = real'(n_r) / real'(win_r);
    util_all = real'(env.mem.n_r) / real'(env.mem.last_r - env.mem.first_ar + 1);
  endfunction

  local task automatic read_util(lsn_layer_cfg l, bit [39:0] base, output real util,
                                 output longint unsigned n_r, output longint unsigned win_r,
                                 output real util_all);
    longint unsigned busy;
    real f;
    read_window(base);
    run_layer(l, base, 1'b0, busy, f);
    read_figures(util, n_r, win_r, util_all);
  endtask

  local task automatic run_groups();
    int unsigned g[4] = '{1, 2, 4, 8};
    real util[4], util_all[4];
    longint unsigned n_r[4], win[4];
    for (int i = 0; i < 4; i++)
      read_util(conv3x3(2, 16, 128, 128 / g[i]), 40'h54_0000_0000 + 40'(i) * 40'h0100_0000,
                util[i], n_r[i], win[i], util_all[i]);
    for (int i = 0; i < 4; i++)
      $display(
          "[%s] MEASURED read utilization at 150-cycle latency, %0d input group(s): %0d R beats in %0d bus cycles = %0.2f%% (target >= 90%%); whole layer from the descriptor's AR %0.2f%%",
          name, g[i], n_r[i], win[i], 100.0 * util[i], 100.0 * util_all[i]);
    for (int i = 0; i < 4; i++)
      if (util[i] < 0.90)
        fail($sformatf("read utilization with %0d group(s) %0.2f%% below 90%%", g[i],
                       100.0 * util[i]));
  endtask

  local task automatic run_dens32();
    longint unsigned b25, b100;
    real f;
    env.mem.rd_latency = 40;
    run_layer(conv3x3(1, 32), 40'h58_0000_0000, 1'b0, b25, f);
    run_layer(conv3x3(4, 32), 40'h59_0000_0000, 1'b0, b100, f);
    $display("[%s] MEASURED density, 32x32 map: 25%% layer %0d core cycles, 100%% layer %0d core cycles,",
             name, b25, b100);
    $display("[%s]   ratio %0.2f%% (target <= 35%%)", name, 100.0 * real'(b25) / real'(b100));
    if (real'(b25) > 0.35 * real'(b100))
      fail($sformatf(
           "32x32 map: 25%% density layer takes %0.2f%% of the 100%% layer's cycles",
           100.0 * real'(b25) / real'(b100)
           ));
  endtask

  task run();
    string part = "main";
    void'($value$plusargs("perf_part=%s", part));
    if (LSN_CFG_ID != 0) begin
      fail("top_perf measures the front-camera configuration only");
      return;
    end
    env.start();
    env.init();
    case (part)
      "main": run_main();
      "groups": run_groups();
      "dens32": run_dens32();
      default: fail($sformatf("unknown +perf_part=%s", part));
    endcase
  endtask

  local task automatic run_main();
    longint unsigned busy50, busy25, busy100, busy_w, busy_g2;
    real frac_g2;
    real frac, f;
    real rd_util, rd_util_all, wr_util;
    longint unsigned n_r, win_r, out_beats, win_w;
    lsn_layer_cfg l;
    // MAC-active and read utilization: 50% density, 150-cycle latency
    read_window(40'h50_0000_0000);
    run_layer(conv3x3(2), 40'h50_0000_0000, 1'b1, busy50, frac);
    read_figures(rd_util, n_r, win_r, rd_util_all);
    env.mem.meas_lo    = '0;
    // density
    env.mem.rd_latency = 40;
    run_layer(conv3x3(1), 40'h51_0000_0000, 1'b0, busy25, f);
    run_layer(conv3x3(4), 40'h52_0000_0000, 1'b0, busy100, f);
    // MAC-active with 256 input maps in two groups
    env.mem.rd_latency = 150;
    run_layer(conv3x3(2, 16, 256, 128), 40'h55_0000_0000, 1'b1, busy_g2, frac_g2);
    env.mem.rd_latency = 40;
    // write-beat utilization
    l = new();
    l.h = 32;
    l.w = 32;
    l.nin = 3;
    l.cpg = 3;
    l.kh = 1;
    l.kw = 1;
    l.pad_t = 0;
    l.pad_b = 0;
    l.pad_l = 0;
    l.pad_r = 0;
    l.nout = 16;
    l.np = 16;
    l.clog2 = 3;
    l.shift = 4;
    l.relu = 1'b0;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = 4;
    l.post_randomize();
    foreach (l.fmap[i]) l.fmap[i] = shortint'($urandom_range(300, 1));
    foreach (l.wt[i]) l.wt[i] = shortint'($urandom_range(60, 1));
    foreach (l.bias[i]) l.bias[i] = $urandom_range(2000, 16);
    env.mem.rd_latency   = 20;
    env.mem.keep_w_times = 1'b1;
    run_layer(l, 40'h53_0000_0000, 1'b0, busy_w, f);
    env.mem.keep_w_times = 1'b0;
    out_beats = 0;
    if (env.sb.res.size() > 0)
      foreach (env.sb.res[0].passes[p])
        out_beats += (env.sb.res[0].passes[p].bytes.size() + LSN_AXI_DW / 8 - 1) / (LSN_AXI_DW / 8);
    if (out_beats == 0 || env.mem.w_times.size() < out_beats) begin
      fail($sformatf(
           "write measurement: %0d W beats seen, %0d expected", env.mem.w_times.size(), out_beats));
      wr_util = 0.0;
      win_w   = 0;
    end else begin
      win_w   = env.mem.w_times[out_beats-1] - env.mem.w_times[0] + 1;
      wr_util = real'(out_beats) / real'(win_w);
    end
    $display(
        "[%s] MEASURED MAC-active: %0.2f%% of M x cycles after the initial load (target >= 95%%)",
        name, 100.0 * frac);
    $display(
        "[%s] MEASURED MAC-active, 256 input maps in two groups: %0.2f%% of M x cycles after the initial load (target >= 95%%)",
        name, 100.0 * frac_g2);
    $display("[%s] MEASURED density: 25%% layer %0d core cycles, 100%% layer %0d core cycles,",
             name, busy25, busy100);
    $display("[%s]   ratio %0.2f%% (target <= 35%%); the 50%% layer took %0d", name,
             100.0 * real'(busy25) / real'(busy100), busy50);
    $display("[%s] MEASURED read utilization at 150-cycle latency: %0d R beats in %0d bus cycles",
             name, n_r, win_r);
    $display("[%s]   = %0.2f%% (target >= 90%%); whole layer from the descriptor's AR %0.2f%%",
             name, 100.0 * rd_util, 100.0 * rd_util_all);
    $display("[%s] MEASURED write-beat utilization: %0d W beats in %0d bus cycles", name,
             out_beats, win_w);
    $display("[%s]   = %0.2f%% (target >= 90%%)", name, 100.0 * wr_util);
    if (frac < 0.95) fail($sformatf("MAC-active %0.2f%% below 95%%", 100.0 * frac));
    if (frac_g2 < 0.95)
      fail($sformatf("MAC-active with two input groups %0.2f%% below 95%%", 100.0 * frac_g2));
    if (real'(busy25) > 0.35 * real'(busy100))
      fail($sformatf(
           "25%% density layer takes %0.2f%% of the 100%% layer's cycles",
           100.0 * real'(busy25) / real'(busy100)
           ));
    if (rd_util < 0.90) fail($sformatf("read utilization %0.2f%% below 90%%", 100.0 * rd_util));
    if (wr_util < 0.90)
      fail($sformatf("write-beat utilization %0.2f%% below 90%%", 100.0 * wr_util));
  endtask
endclass
