// ----------------------------------------------------------------------------
// lsn_test_perf_i8: the INT8 measurements of make perf (front-camera), in
// cycles. Every layer is also checked by the scoreboard.
//   Products: INT8 3x3, 128 in, 256 out in one pass (NP = 256 = 2*M, K = 1),
//     50% density, 16x16 map, padding 1. PERF_CTRL.SNAPSHOT is written about
//     every 60 bus cycles while the layer runs; the window runs from the first
//     snapshot with MAC_ACTIVE above zero to the last one whose MAC_ACTIVE
//     grew (after the initial load). The layer's useful products P (every
//     valid tap of a non-zero pixel times its 256 maps, from the layer's own
//     map) are spread over MAC_ACTIVE in proportion, so the products in the
//     window are P x (MAC_ACTIVE in the window) / (MAC_ACTIVE of the layer);
//     the figure is that over 2*M x the BUSY cycles of the window (target at
//     least 95%).
//   Against INT16: the same layer (same map, weights and biases) in INT16
//     mode, two passes of 128 maps; layer cycles = the BUSY counter over
//     each chain (target: the INT8 layer in at most 55% of the INT16 cycles).
//   Write-beat utilization: INT8 1x1, 3 in, 32 out (2*M/K with K = 8), dense
//     positive input, positive weights and biases of at least 2^SHIFT (every
//     output non-zero, none saturated), 32x32 map; W handshakes of the output
//     streams / bus cycles from their first to their last W (target at least
//     90%).
// Each figure is printed on a line starting "MEASURED". A missed target fails
// the test.
// ----------------------------------------------------------------------------
class lsn_test_perf_i8 extends lsn_test_base;
  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  local function lsn_layer_cfg conv3x3_i8();
    lsn_layer_cfg l = new();
    l.int8 = 1'b1;
    l.h = 16;
    l.w = 16;
    l.nin = 128;
    l.cpg = 128;
    l.kh = 3;
    l.kw = 3;
    l.pad_t = 1;
    l.pad_b = 1;
    l.pad_l = 1;
    l.pad_r = 1;
    l.nout = 256;
    l.np = 256;
    l.clog2 = 0;
    l.shift = 10;
    l.relu = 1'b1;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = 2;
    l.wt_range = 16;
    l.post_randomize();
    return l;
  endfunction

  // The same layer in INT16 mode: two passes of M maps.
  local function lsn_layer_cfg as_int16(lsn_layer_cfg s);
    lsn_layer_cfg l = new();
    l.int8 = 1'b0;
    {l.h, l.w, l.nin, l.cpg, l.kh, l.kw} = {s.h, s.w, s.nin, s.cpg, s.kh, s.kw};
    {l.pad_t, l.pad_b, l.pad_l, l.pad_r} = {s.pad_t, s.pad_b, s.pad_l, s.pad_r};
    {l.nout, l.clog2, l.shift} = {s.nout, s.clog2, s.shift};
    l.np = LSN_M;
    {l.relu, l.pool, l.pool_ceil, l.dens_q} = {s.relu, s.pool, s.pool_ceil, s.dens_q};
    l.tag = s.tag;
    l.fmap = s.fmap;
    l.wt = s.wt;
    l.bias = s.bias;
    return l;
  endfunction

  // Useful products: valid taps of every non-zero pixel (single-row mode, no
  // pooling) times the layer's output maps.
  local static function longint unsigned products(lsn_layer_cfg l);
    longint unsigned t = 0;
    for (int y = 0; y < int'(l.h); y++)
    for (int x = 0; x < int'(l.w); x++) begin
      int n = 0;
      for (int c = 0; c < int'(l.nin); c++) if (l.get_in(y, x, c) != 0) n++;
      for (int ky = 0; ky < int'(l.kh); ky++)
      for (int kx = 0; kx < int'(l.kw); kx++) begin
        int yo = y + int'(l.pad_t) - ky;
        int xo = x + int'(l.pad_l) - kx;
        if (yo >= 0 && yo < int'(l.hcv()) && xo >= 0 && xo < int'(l.wcv())) t += n;
      end
    end
    return t * l.nout;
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

  // Runs one layer; with sample set, polls the counters while it runs and
  // gives the window's MAC_ACTIVE and BUSY increases. busy and mac_all: the
  // counters over the whole chain.
  local task automatic run_layer(lsn_layer_cfg l, bit [39:0] base, bit sample,
                                 output longint unsigned busy, output longint unsigned mac_all,
                                 output longint unsigned win_mac,
                                 output longint unsigned win_busy, output bit ok);
    lsn_chain_seq ch = new();
    longint unsigned b0 = 0, m0 = 0, b1 = 0, m1 = 0, pm = 0;
    bit started = 1'b0;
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
        pm = m;
        env.bus_cycles(60);
      end
    end
    busy = 0;
    mac_all = 0;
    win_mac = m1 - m0;
    win_busy = b1 - b0;
    env.finish_chain(lsn_env::chain_budget(ch) * 4, ok);
    if (!ok) return;
    env.check_chain();
    perf_read(busy, mac_all);
    if (sample)
      $display(
          "[%s] MAC_ACTIVE %0d over BUSY %0d..%0d (%0d cycles); layer BUSY %0d, MAC_ACTIVE %0d",
          name, win_mac, b0, b1, win_busy, busy, mac_all);
  endtask

  task run();
    if (LSN_CFG_ID != 0) begin
      fail("top_perf_i8 measures the front-camera configuration only");
      return;
    end
    env.start();
    env.init();
    run_main();
  endtask

  local task automatic run_main();
    lsn_layer_cfg l8, l16, lw;
    longint unsigned busy8, mac8, wm, wb, busy16, mac16, x1, x2, busy_w, mac_w;
    longint unsigned prod, out_beats, win_w;
    real frac, ratio, wr_util;
    bit ok8, ok16, okw;
    // products per MAC block and cycle, INT8 layer
    env.mem.rd_latency = 40;
    env.mem.rd_jitter  = 0;
    env.mem.wr_latency = 10;
    l8 = conv3x3_i8();
    prod = products(l8);
    run_layer(l8, 40'h70_0000_0000, 1'b1, busy8, mac8, wm, wb, ok8);
    frac = (ok8 && mac8 > 0 && wb > 0) ?
        real'(prod) * real'(wm) / real'(mac8) / (2.0 * real'(LSN_M) * real'(wb)) : 0.0;
    // the same layer in INT16 mode
    l16 = as_int16(l8);
    run_layer(l16, 40'h71_0000_0000, 1'b0, busy16, mac16, x1, x2, ok16);
    ratio = (ok8 && ok16 && busy16 > 0) ? real'(busy8) / real'(busy16) : 1.0;
    // write-beat utilization
    lw = new();
    lw.int8 = 1'b1;
    lw.h = 32;
    lw.w = 32;
    lw.nin = 3;
    lw.cpg = 3;
    lw.kh = 1;
    lw.kw = 1;
    lw.pad_t = 0;
    lw.pad_b = 0;
    lw.pad_l = 0;
    lw.pad_r = 0;
    lw.nout = 32;
    lw.np = 32;
    lw.clog2 = 3;
    lw.shift = 8;
    lw.relu = 1'b0;
    lw.pool = 1'b0;
    lw.pool_ceil = 1'b0;
    lw.dens_q = 4;
    lw.post_randomize();
    foreach (lw.fmap[i]) lw.fmap[i] = shortint'($urandom_range(127, 1));
    foreach (lw.wt[i]) lw.wt[i] = shortint'($urandom_range(60, 1));
    foreach (lw.bias[i]) lw.bias[i] = $urandom_range(2000, 256);
    env.mem.rd_latency   = 20;
    env.mem.keep_w_times = 1'b1;
    run_layer(lw, 40'h72_0000_0000, 1'b0, busy_w, mac_w, x1, x2, okw);
    env.mem.keep_w_times = 1'b0;
    out_beats = 0;
    if (env.sb.res.size() > 0)
      foreach (env.sb.res[0].passes[p])
        out_beats += (env.sb.res[0].passes[p].bytes.size() + LSN_AXI_DW / 8 - 1) / (LSN_AXI_DW / 8);
    if (!okw || out_beats == 0 || env.mem.w_times.size() < out_beats) begin
      fail($sformatf(
           "write measurement: %0d W beats seen, %0d expected", env.mem.w_times.size(), out_beats));
      wr_util = 0.0;
      win_w   = 0;
    end else begin
      win_w   = env.mem.w_times[out_beats-1] - env.mem.w_times[0] + 1;
      wr_util = real'(out_beats) / real'(win_w);
    end
    $display("[%s] MEASURED INT8 products: %0d in the layer, %0.2f%% of 2*M x cycles", name, prod,
             100.0 * frac);
    $display("[%s]   after the initial load (target >= 95%%)", name);
    $display("[%s] MEASURED INT8 against INT16: INT8 layer %0d core cycles,", name, busy8);
    $display("[%s]   INT16 layer (two passes) %0d core cycles,", name, busy16);
    $display("[%s]   ratio %0.2f%% (target <= 55%%)", name, 100.0 * ratio);
    $display("[%s] MEASURED INT8 write-beat utilization: %0d W beats in %0d bus cycles", name,
             out_beats, win_w);
    $display("[%s]   = %0.2f%% (target >= 90%%)", name, 100.0 * wr_util);
    if (frac < 0.95)
      fail($sformatf("INT8 products %0.2f%% of 2*M x cycles, below 95%%", 100.0 * frac));
    if (ratio > 0.55)
      fail($sformatf("INT8 layer takes %0.2f%% of the INT16 layer's cycles, above 55%%",
                     100.0 * ratio));
    if (wr_util < 0.90)
      fail($sformatf("INT8 write-beat utilization %0.2f%% below 90%%", 100.0 * wr_util));
  endtask
endclass
