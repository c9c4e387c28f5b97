// ----------------------------------------------------------------------------
// lsn_test_kpath: layers with compressed weights (WCOMP) and multi-pass
// layers with and without next-pass kernel prefetch, through lsn_npu, each
// chain checked by the scoreboard against the SystemVerilog model (outputs,
// write-backs, OUT_BYTES, OUT_CRC, KERNEL_CRC, LAST_*). The scenario comes
// from the test name top_kpath_<scenario> (+name):
//   rand_s<n>  +chains random chains (default 8): compressed weights in three
//              chains of four, weight density 0%, 25%, 50% and 100% in turn,
//              INT8 or INT16 per chain, prefetch eligible or not, random AXI
//              latency and back-pressure on every channel; every kernel-path
//              cover bin (lsn_coverage: wcomp, weight density, prefetch, wcomp
//              x passes) must be hit. Each bin is reached by construction on
//              every seed: chains 0 and 2 (compressed) and 3 (dense) are
//              prefetch eligible, so all their layers have several passes;
//              the first layer of chain 1 (compressed) and of chain 7 (dense)
//              has one pass (npass_max_first), the rest of those chains is
//              drawn as before (more than half a bank with several passes,
//              or one pass)
//   pf         multi-pass chains whose kernels fit half a bank (prefetch
//              eligible), dense and compressed: every kernel pass starts once
//              per pass, kernel pass 0 with pass 0, and some kernel passes
//              start while the previous pass runs (probe)
//   nopf       two-pass layers whose kernel needs more than half a bank
//              (front-camera 256 input maps 3x3, driver-monitor 64): every
//              kernel pass starts with its pass_start
//   abort_pf   a multi-pass layer with prefetch and a slow memory: CTRL.ABORT
//              while a prefetch load runs (probe: a kernel pass started
//              alone, its last write not come); ABORTED, no write-back,
//              nothing outstanding; then at once a multi-pass chain with
//              prefetch, which starts again from kernel pass 0 and is checked
//              by the scoreboard; twice (dense, then compressed)
// The kernel-pass records come from lsn_kload_probe (lsn_test_kpath_base).
// ----------------------------------------------------------------------------
class lsn_test_kpath extends lsn_test_kpath_base;
  int unsigned n_chains = 8;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    void'($value$plusargs("chains=%d", n_chains));
  endfunction

  local function int unsigned pick_pct();
    int unsigned v[4] = '{100, 90, 70, 50};
    return v[$urandom_range(3, 0)];
  endfunction

  local task automatic random_bus();
    env.mem.rd_latency = $urandom_range(60, 4);
    env.mem.rd_jitter  = $urandom_range(10, 0);
    env.mem.wr_latency = $urandom_range(30, 2);
    env.mem.p_arready  = pick_pct();
    env.mem.p_rvalid   = pick_pct();
    env.mem.p_awready  = pick_pct();
    env.mem.p_wready   = pick_pct();
    env.mem.p_bvalid   = pick_pct();
  endtask

  // Kernel passes of the chain's layers that ended OK against the probe: one per
  // pass, kernel pass 0 of each layer with its pass_start; with pf = 0 every one
  // with its pass_start. Returns the kernel passes started alone.
  local function int unsigned check_kpasses(lsn_chain_seq ch, bit pf_expected, string what);
    int unsigned n = 0, alone = 0;
    int idx = 0;
    foreach (ch.layers[i]) n += ch.layers[i].npass();
    if (kprb.size() != n) begin
      fail($sformatf(
           "%s: %0d kernel passes started, the layers have %0d passes", what, kprb.size(), n));
      return 0;
    end
    foreach (ch.layers[i]) begin
      lsn_layer_cfg l = ch.layers[i];
      for (int p = 0; p < int'(l.npass()); p++) begin
        kprb_rec_t r = kprb[idx++];
        if (r.alone) alone++;
        if (p == 0 && r.alone)
          fail($sformatf("%s: layer %0d: kernel pass 0 started without its pass_start", what, i));
        if (r.alone && !l.prefetch_ok())
          fail($sformatf(
               "%s: layer %0d: kernel pass %0d started alone, the layer does not prefetch",
               what,
               i,
               p
               ));
      end
    end
    if (!pf_expected && alone != 0)
      fail($sformatf("%s: %0d kernel passes prefetched without eligibility", what, alone));
    return alone;
  endfunction

  local task automatic run_checked(lsn_chain_seq ch, bit [39:0] base, bit pf_expected, string what,
                                   output int unsigned alone);
    bit ok;
    probe_clear();
    $display("[%s] %s at %010h: %s", name, what, base, ch.sprint());
    env.run_chain(ch, base, ok);
    alone = 0;
    if (!ok) return;
    if (env.last_status[7:0] != LSN_ST_OK) return;  // the scoreboard judged the end
    alone = check_kpasses(ch, pf_expected, what);
    $display("[%s] %s: %0d kernel passes, %0d prefetched (started while the previous pass ran)",
             name, what, kprb.size(), alone);
  endtask

  local task automatic sc_rand();
    int unsigned dens[4] = '{0, 25, 50, 100};
    int unsigned n_alone = 0, n_pf_layers = 0;
    for (int c = 0; c < int'(n_chains); c++) begin
      lsn_chain_seq ch = new();
      int unsigned alone;
      bit pf_any = 1'b0;
      ch.wcomp = (c % 4 != 3);
      ch.wt_dens_pct = dens[c%4];
      ch.int8_sel = -1;
      ch.npass_max = 4;
      // prefetch eligible (several passes, kernel within half a bank) or not
      ch.prefetch_elig = (c % 4 == 1 || (c % 4 == 3 && (c / 4) % 2 == 1)) ? 0 : 1;
      // the one-pass bins wcomp_pass_1_0 (chain 1) and wcomp_pass_0_0 (chain 7)
      if (c == 1 || c == 7) ch.npass_max_first = 1;
      if (!ch.randomize() || !ch.build()) begin
        fail($sformatf("chain %0d could not be randomized", c));
        return;
      end
      foreach (ch.layers[i]) if (ch.layers[i].prefetch_ok()) pf_any = 1'b1;
      random_bus();
      run_checked(ch, {8'($urandom_range(254, 1)), 32'h0} + 40'(c) * 40'h0100_0000, pf_any,
                  $sformatf("chain %0d", c), alone);
      n_alone += alone;
      if (pf_any) n_pf_layers++;
    end
    $display("[%s] %0d kernel passes prefetched in %0d chains with a prefetching layer", name,
             n_alone, n_pf_layers);
    // the kernel-path bins of the coverage collector (lsn_coverage)
    begin
      string miss = "";
      string b[$] = {
          "wcomp_0",
          "wcomp_1",
          "prefetch_0",
          "prefetch_1",
          "wt_density_0",
          "wt_density_25",
          "wt_density_50",
          "wt_density_100",
          "wcomp_pass_0_0",
          "wcomp_pass_0_1",
          "wcomp_pass_1_0",
          "wcomp_pass_1_1"
      };
      foreach (b[i]) if (!env.cov.is_hit(b[i])) miss = {miss, " ", b[i]};
      $display("[%s] kernel-path cover bins missed:%s", name, (miss == "") ? " none" : miss);
      if (miss != "" && n_chains >= 8) fail($sformatf("kernel-path cover bins missed:%s", miss));
    end
    if (n_pf_layers != 0 && n_alone == 0)
      fail("no kernel pass was prefetched in the chains with a prefetching layer");
  endtask

  local task automatic sc_pf();
    int unsigned n_alone = 0;
    for (int c = 0; c < 4; c++) begin
      lsn_chain_seq ch = new();
      int unsigned  alone;
      ch.wcomp = c[0];
      ch.wt_dens_pct = c[0] ? 50 : 100;
      ch.int8_sel = (c >= 2) ? 1 : 0;
      ch.npass_max = 4;
      ch.prefetch_elig = 1;
      ch.max_layers = 2;
      if (!ch.randomize() || !ch.build()) begin
        fail($sformatf("chain %0d could not be randomized", c));
        return;
      end
      env.mem.rd_latency = 40;
      env.mem.p_rvalid   = 100;
      run_checked(ch, 40'h61_0000_0000 + 40'(c) * 40'h0100_0000, 1'b1, $sformatf("chain %0d", c),
                  alone);
      n_alone += alone;
    end
    if (n_alone == 0) fail("no kernel pass was prefetched");
  endtask

  local task automatic sc_nopf();
    lsn_chain_seq ch = new();
    int unsigned alone;
    int nin = (LSN_KB_WORDS >= 4096) ? 256 : 64;
    lsn_layer_cfg l;
    for (int c = 0; c < 2; c++) begin
      l = mk(8, 8, nin, (nin > 128) ? 128 : nin, 3, 2 * LSN_M, LSN_M, 0, 2, c[0], 50);
      if (l.prefetch_ok()) begin
        fail("the no-prefetch layer is eligible for prefetch");
        return;
      end
      ch.set_single(l);
      env.mem.rd_latency = 40;
      run_checked(ch, 40'h62_0000_0000 + 40'(c) * 40'h0100_0000, 1'b0, $sformatf("layer %0d", c),
                  alone);
    end
  endtask

  local task automatic sc_abort_pf();
    for (int round = 0; round < 2; round++) begin
      lsn_chain_seq ch = new();
      lsn_chain_seq rs = new();
      lsn_layer_cfg l;
      bit ok;
      bit [31:0] wb_before;
      int unsigned alone;
      bit hit = 1'b0;
      // 3 passes of M/2 maps, 16 input maps 3x3: prefetch eligible
      l = mk(12, 12, 16, 16, 3, 3 * (LSN_M / 2), LSN_M / 2, 0, 2, round[0], 50);
      if (!l.prefetch_ok()) begin
        fail("the abort layer is not eligible for prefetch");
        return;
      end
      ch.set_single(l);
      env.mem.rd_latency = 150;
      env.mem.p_rvalid   = 30;
      env.load_chain(ch, 40'h63_0000_0000 + 40'(round) * 40'h0100_0000);
      env.sb.predict(env.snapshot(), env.bld.head);
      wb_before = env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS));
      probe_clear();
      env.mem.clear_counters();
      env.mem.wr_log.delete();
      env.kick(env.bld.head);
      for (int t = 0; t < 2000000 && env.tb_vif.irq !== 1'b1; t++) begin
        @(posedge env.tb_vif.clk_core);
        if (kprb.size() >= 2 && kprb[$].alone && kprb[$].beats >= 2) begin
          // the prefetch load is running while fewer beats than its part has were taken
          bit [39:0] maps[$], lo, hi, se;
          int cnts[$];
          int k = kprb.size() - 1;
          longint part;
          if (l.wcomp) begin
            wc_segments(l, 0, k, maps, cnts, lo, hi, se);
            part = longint'(hi - lo);
          end else
            part = longint'((l.npp(
                k
            ) + 3) / 4) * 16 + longint'(l.nin) * l.kh * l.kw * ((l.npp(
                k
            ) + 7) / 8) * 16;
          if (longint'(kprb[$].beats) + 4 < part / (LSN_AXI_DW / 8)) begin
            hit = 1'b1;
            break;
          end
        end
      end
      if (!hit) begin
        fail($sformatf("round %0d: no prefetch load seen running before the layer ended", round));
        return;
      end
      $display(
          "[%s] round %0d: CTRL.ABORT during the prefetch of kernel pass %0d (%0d beats taken)",
          name, round, kprb.size() - 1, kprb[$].beats);
      env.apb.wr(LSN_R_CTRL, 32'h1 << LSN_F_CTRL_ABORT);
      env.finish_chain(400000, ok);
      if (!ok) begin
        fail("no interrupt after the abort");
        return;
      end
      if (!env.irq_status[LSN_F_IRQ_STATUS_ABORT_DONE])
        fail($sformatf("IRQ_STATUS %02h after the abort: ABORT_DONE clear", env.irq_status));
      if (env.last_status != {l.tag, 8'h00, LSN_ST_ABORTED})
        fail($sformatf(
             "LAST_STATUS %08h after the abort, expected %08h",
             env.last_status,
             {
               l.tag, 8'h00, LSN_ST_ABORTED
             }
             ));
      if (env.last_desc != env.bld.head)
        fail($sformatf(
             "LAST_DESC %010h after the abort, expected %010h", env.last_desc, env.bld.head));
      if (env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS)) != wb_before)
        fail("the aborted layer wrote its status back");
      env.mem.wr_log.delete();
      // at once: a multi-pass chain with prefetch, from kernel pass 0
      env.mem.rd_latency = 30;
      env.mem.p_rvalid = 90;
      rs.wcomp = !round[0];
      rs.wt_dens_pct = 25;
      rs.npass_max = 3;
      rs.prefetch_elig = 1;
      rs.max_layers = 2;
      if (!rs.randomize() || !rs.build()) begin
        fail("restart chain could not be randomized");
        return;
      end
      run_checked(rs, 40'h64_0000_0000 + 40'(round) * 40'h0100_0000, 1'b1, $sformatf(
                  "restart %0d", round), alone);
    end
  endtask

  task run();
    string scn;
    if (name.len() <= 10 || name.substr(0, 9) != "top_kpath_") begin
      fail($sformatf("test name %s does not name a scenario (top_kpath_<scenario>)", name));
      return;
    end
    scn = name.substr(10, name.len() - 1);
    env.start();
    env.init();
    if (scn.len() >= 6 && scn.substr(0, 5) == "rand_s") sc_rand();
    else
      case (scn)
        "pf": sc_pf();
        "nopf": sc_nopf();
        "abort_pf": sc_abort_pf();
        default: fail($sformatf("unknown scenario %s", scn));
      endcase
  endtask
endclass
