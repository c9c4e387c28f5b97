// ----------------------------------------------------------------------------
// lsn_test_perf_kernel: kernel-path figures of make perf (front-camera), in
// cycles, each layer also checked by the scoreboard.
//   Compressed load: a 3x3 layer with 128 input and 128 output maps (one
//     pass, K = 1, 16x16 map, 50% input density), its kernel dense (VERSION
//     0x01) and compressed at 25% weight density (WCOMP), memory latency 40
//     bus cycles, no back-pressure. Bytes read: the AR bursts inside the
//     kernel blob's region (bus probe), against the dense blob's bytes
//     (target at most 40%). Load cycles: from the kernel pass's kp_start to
//     its last bank or bias write (lsn_kload_probe), compressed against
//     dense (target at most 45%).
//   Prefetch: a 3x3 layer with 128 input and 256 output maps in two passes of
//     128 (K = 1, 16x16 map, 50% input density, kernel within half a bank,
//     so pass 1's kernel is prefetched while pass 0 runs; memory latency
//     150). MAC-active over the whole layer from the first product to the
//     last: PERF_CTRL.SNAPSHOT about every 60 bus cycles, the MAC_ACTIVE
//     increase over M x the BUSY increase from the first snapshot with
//     products to the last whose MAC_ACTIVE grew (target at least 90%); the
//     probe must show kernel pass 1 started while pass 0 ran.
// Each figure is printed on a line starting "MEASURED"; a missed target fails
// the test.
// ----------------------------------------------------------------------------
class lsn_test_perf_kernel extends lsn_test_kpath_base;
  bit [39:0] k_lo, k_hi;  // kernel region of the bus probe
  longint unsigned k_bytes;  // bytes of the ARs inside it
  bit bus_on = 1'b0;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  local task automatic bus_probe();
    forever begin
      @(posedge env.tb_vif.clk_bus);
      if (bus_on && env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1) begin
        bit [39:0] a = 40'(env.axi_vif.araddr);
        if (a >= k_lo && a < k_hi) k_bytes += longint'(env.axi_vif.arlen + 1) * (LSN_AXI_DW / 8);
      end
    end
  endtask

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

  local function lsn_layer_cfg conv(int unsigned nout, int unsigned np, bit wcomp,
                                    int unsigned wt_dens);
    lsn_layer_cfg l = mk(16, 16, 128, 128, 3, nout, np, 0, 2, wcomp, wt_dens);
    l.shift = 10;
    l.wt_range = 16;
    l.post_randomize();
    return l;
  endfunction

  // Runs one layer (scoreboard); sample: MAC-active from the first to the last
  // product. kbytes: AR bytes inside the kernel blob's region.
  local task automatic run_layer(lsn_layer_cfg l, bit [39:0] base, bit sample, output real mac_frac,
                                 output longint unsigned kbytes, output bit ok);
    lsn_chain_seq ch = new();
    longint unsigned b0 = 0, m0 = 0, b1 = 0, m1 = 0, pm = 0, busy;
    bit started = 1'b0;
    ch.set_single(l);
    $display("[%s] layer: %s", name, l.sprint());
    env.load_chain(ch, base);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    env.apb.wr(LSN_R_PERF_CTRL,
               (32'h1 << LSN_F_PERF_CTRL_ENABLE) | (32'h1 << LSN_F_PERF_CTRL_CLEAR));
    env.mem.clear_counters();
    probe_clear();
    k_lo = env.bld.kbase[0];
    k_hi = env.bld.kbase[0] + 40'(env.bld.kbytes[0]) + 40'd4096;
    k_bytes = 0;
    bus_on = 1'b1;
    env.kick(env.bld.head);
    if (sample) begin
      for (int t = 0; t < 200000 && env.tb_vif.irq !== 1'b1; t++) begin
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
    env.finish_chain(lsn_env::chain_budget(ch) * 4, ok);
    bus_on   = 1'b0;
    kbytes   = k_bytes;
    mac_frac = 0.0;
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

  local task automatic run_load();
    lsn_layer_cfg ld, lc;
    real f;
    longint unsigned kb_d, kb_c, cyc_d, cyc_c;
    longint unsigned blob_d;
    bit ok;
    env.mem.rd_latency = 40;
    env.mem.rd_jitter = 0;
    env.mem.p_rvalid = 100;
    ld = conv(128, 128, 1'b0, 100);
    run_layer(ld, 40'h5A_0000_0000, 1'b0, f, kb_d, ok);
    if (!ok) return;
    blob_d = env.bld.kbytes[0];
    if (kprb.size() != 1 || kprb[0].t_last_wr < 0) begin
      fail($sformatf("dense layer: %0d kernel passes seen by the probe", kprb.size()));
      return;
    end
    cyc_d = longint'(kprb[0].t_last_wr - kprb[0].t_start + 1);
    lc = conv(128, 128, 1'b1, 25);
    run_layer(lc, 40'h5B_0000_0000, 1'b0, f, kb_c, ok);
    if (!ok) return;
    if (kprb.size() != 1 || kprb[0].t_last_wr < 0) begin
      fail($sformatf("compressed layer: %0d kernel passes seen by the probe", kprb.size()));
      return;
    end
    cyc_c = longint'(kprb[0].t_last_wr - kprb[0].t_start + 1);
    $display("[%s] MEASURED compressed kernel load, 3x3, 128 in, 128 out, 25%% weight density:",
             name);
    $display("[%s]   bytes read %0d of the dense blob's %0d = %0.2f%% (target <= 40%%)", name,
             kb_c, blob_d, 100.0 * real'(kb_c) / real'(blob_d));
    $display("[%s]   (dense layer: %0d bytes read; compressed blob %0d bytes)", name, kb_d,
             env.bld.kbytes[0]);
    $display("[%s]   load %0d core cycles against the dense load's %0d = %0.2f%% (target <= 45%%)",
             name, cyc_c, cyc_d, 100.0 * real'(cyc_c) / real'(cyc_d));
    if (real'(kb_c) > 0.40 * real'(blob_d))
      fail($sformatf(
           "compressed load reads %0.2f%% of the dense blob's bytes",
           100.0 * real'(kb_c) / real'(blob_d)
           ));
    if (real'(cyc_c) > 0.45 * real'(cyc_d))
      fail($sformatf(
           "compressed load takes %0.2f%% of the dense load's cycles",
           100.0 * real'(cyc_c) / real'(cyc_d)
           ));
  endtask

  local task automatic run_prefetch();
    lsn_layer_cfg l;
    real frac;
    longint unsigned kb;
    bit ok;
    env.mem.rd_latency = 150;
    env.mem.rd_jitter = 0;
    env.mem.p_rvalid = 100;
    l = conv(256, 128, 1'b0, 100);
    if (!l.prefetch_ok()) begin
      fail("the two-pass layer is not eligible for prefetch");
      return;
    end
    run_layer(l, 40'h5C_0000_0000, 1'b1, frac, kb, ok);
    if (!ok) return;
    if (kprb.size() != 2 || !kprb[1].alone)
      fail($sformatf(
           "kernel pass 1 was not prefetched (%0d kernel passes, the second %s)",
           kprb.size(),
           (kprb.size() > 1 && kprb[1].alone) ? "alone" : "with its pass_start"
           ));
    $display(
        "[%s] MEASURED MAC-active, 3x3, 128 in, 256 out in two passes with prefetch, 16x16, 50%%: %0.2f%% of M x cycles from the first product to the last (target >= 90%%)",
        name, 100.0 * frac);
    if (frac < 0.90) fail($sformatf("MAC-active with prefetch %0.2f%% below 90%%", 100.0 * frac));
  endtask

  task run();
    if (LSN_CFG_ID != 0) begin
      fail("top_perf_kernel measures the front-camera configuration only");
      return;
    end
    env.start();
    env.init();
    fork
      bus_probe();
    join_none
    run_prefetch();
    run_load();
  endtask
endclass
