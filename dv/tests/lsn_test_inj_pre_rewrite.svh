// ----------------------------------------------------------------------------
// lsn_test_inj_pre_rewrite: PRE ECC injection (kind LSN_INJ_PRE) with
// ECC_INJECT rewritten while a layer runs, ONCE set and cleared over a held
// request (the registers page, Error injection: ECC_INJECT is RW and may be
// written at any time; the safety page, Injection routing; the PRE page,
// Injection; the partitions page, PRE side, Injection with ONCE). Layers:
// 8x8, NIN 8..16 (seed), 3x3 with pads of 1, K = 1, NP = NOUT = 16 (slice 0
// only), single-row mode, so a corrupted column word is read by one unit and
// a corrupted chunk is decoded once. Every check comes from those pages and
// the scoreboard, with the bound checkers on.
//   1. ECC_INJECT = SINGLE[PRE] (ONCE clear) before the layer. While it runs,
//      every 0 to 30 bus cycles ECC_INJECT is written again with SINGLE[PRE],
//      in about a third of the writes with ONCE too, never with zero;
//      CE_COUNT and ERR_STATUS are read between the writes. Expected:
//      CE_COUNT never falls and ERR_STATUS shows PRE_CE at most; at the end
//      ERR_STATUS = PRE_CE only, ERR_FIRST PRE_CE with the layer's tag and
//      address 0 (the pass's first write cycle is the hand-off of column 0
//      into buffer 0 of slice 0, and a request is always set then), CE_COUNT
//      above 0 and equal to the cycles with PRE_CE at the safety input,
//      FAULT_STATUS and fault_ce high, fault_ue never high, IRQ_STATUS FAULT,
//      CHAIN_DONE and LAYER_DONE only, output equal to the model.
//   2. Exact count: SINGLE[PRE] (ONCE clear) while idle, the input withheld
//      from a burst window past half of the stream; once the block stalls
//      there and has settled (PERF_MAC_ACTIVE and CE_COUNT unchanged over
//      SETTLE bus cycles: every corrupted word written so far read; CE_COUNT
//      above 0: injections with ONCE clear took place),
//      ONCE and SINGLE[PRE] are written over the held request and read back
//      unchanged (no PRE write while stalled); the stream is released.
//      Expected: the next write cycle, a hand-off of slice 0 alone, is
//      injected once and no later one: CE_COUNT one above its stalled
//      value, ECC_INJECT = ONCE only (SINGLE cleared by that injection), the
//      other checks of phase 1. The interrupt leaves FAULT out of IRQ_ENABLE
//      here, so that the stall is not ended by the FAULT interrupt.
//   3. Recovery (lsn_test_err_base): request bits cleared, a good layer with
//      no error event.
// ----------------------------------------------------------------------------
class lsn_test_inj_pre_rewrite extends lsn_test_err_base;
  localparam bit [39:0] BASE1 = 40'h61_0000_0000;
  localparam bit [39:0] BASE2 = 40'h62_0000_0000;
  localparam bit [39:0] BASE_OK = 40'h6F_0000_0000;
  localparam bit [31:0] ONCE = 32'h1 << LSN_F_ECC_INJECT_ONCE;
  localparam bit [31:0] SGL = 32'h1 << (LSN_F_ECC_INJECT_SINGLE + LSN_INJ_PRE);
  localparam bit [31:0] IRQ_CE_END = IRQ_F | IRQ_C | IRQ_L;
  localparam int unsigned GAP_MAX = 30;  // bus cycles between two rewrites
  localparam int unsigned SETTLE = 500;  // bus cycles without change that count as settled

  lsn_chain_seq ch;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    ch = new();
  endfunction

  local function lsn_layer_cfg mk_pre_layer(int dens_q);
    int nin = int'($urandom_range(16, 8));
    return mk_layer(8, 8, nin, nin, 3, 1, 16, 16, dens_q);
  endfunction

  local task automatic load_one(lsn_layer_cfg l, bit [39:0] base);
    ch.set_single(l);
    $display("[%s] %s", name, ch.sprint());
    env.load_chain(ch, base);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
  endtask

  // The safety registers and ports after a layer with PRE_CE events only.
  local task automatic check_ce_only(lsn_layer_cfg l, string what, output bit [31:0] ce);
    bit [31:0] st, fst, lo, hi, flt;
    env.apb.rd(LSN_R_ERR_STATUS, st);
    env.apb.rd(LSN_R_ERR_FIRST, fst);
    env.apb.rd(LSN_R_ERR_FIRST_ADDR_LO, lo);
    env.apb.rd(LSN_R_ERR_FIRST_ADDR_HI, hi);
    env.apb.rd(LSN_R_CE_COUNT, ce);
    env.apb.rd(LSN_R_FAULT_STATUS, flt);
    $display("[%s] %s: ERR_STATUS %06h ERR_FIRST %08h ADDR %010h CE_COUNT %0d FAULT_STATUS %0h",
             name, what, st, fst, {hi[7:0], lo}, ce, flt);
    if (st != (32'h1 << LSN_ES_PRE_CE))
      fail($sformatf("%s: ERR_STATUS %06h, expected PRE_CE only", what, st));
    if (!fst[LSN_F_ERR_FIRST_VALID] ||
        fst[LSN_F_ERR_FIRST_SRC+:LSN_F_ERR_FIRST_SRC_W] != LSN_ES_PRE_CE ||
        fst[LSN_F_ERR_FIRST_TAG+:LSN_F_ERR_FIRST_TAG_W] != l.tag)
      fail($sformatf("%s: ERR_FIRST %08h, expected VALID, PRE_CE, tag %04h", what, fst, l.tag));
    if ({hi[7:0], lo} != 40'h0)
      fail($sformatf(
           "%s: ERR_FIRST_ADDR %010h, expected 0 (column 0 of slice 0)", what, {hi[7:0], lo}));
    if (ce == 0) fail($sformatf("%s: CE_COUNT 0: no corrected event", what));
    if (ce != ev_cycles[LSN_ES_PRE_CE])
      fail($sformatf(
           "%s: CE_COUNT %0d, %0d cycles with PRE_CE at the safety input",
           what,
           ce,
           ev_cycles[LSN_ES_PRE_CE]
           ));
    foreach (ev_cycles[s])
      if (s != LSN_ES_PRE_CE && ev_cycles[s] != 0)
        fail($sformatf("%s: source %0d raised %0d times", what, s, ev_cycles[s]));
    if (flt[LSN_F_FAULT_STATUS_CE] != 1'b1 || flt[LSN_F_FAULT_STATUS_UE] != 1'b0)
      fail($sformatf("%s: FAULT_STATUS %0h, expected CE only", what, flt));
    if (env.tb_vif.fault_ce !== 1'b1 || env.tb_vif.fault_ue !== 1'b0 || ue_rise >= 0)
      fail($sformatf(
           "%s: fault_ce %b fault_ue %b (fault_ue %s), expected fault_ce only",
           what,
           env.tb_vif.fault_ce,
           env.tb_vif.fault_ue,
           (ue_rise >= 0) ? "rose" : "never high"
           ));
  endtask

  // The chain ended: irq bits, LAST_*, scoreboard, then the clear.
  local task automatic check_layer_end(bit [31:0] irq_acc, string what);
    if (irq_acc != IRQ_CE_END)
      fail($sformatf(
           "%s: IRQ_STATUS bits %02h over the chain, expected %02h", what, irq_acc, IRQ_CE_END));
    env.read_last();
    env.check_chain();
    env.apb.wr(LSN_R_ECC_INJECT, 32'h0);
    clearing = 1'b1;
    env.clear_status();
    clearing = 1'b0;
  endtask

  // ------------------------------------------------------------ 1. rewrites
  local task automatic phase_rewrite();
    lsn_layer_cfg l = mk_pre_layer(2);
    bit [31:0] v, ce, st, irq_acc, last_ce;
    int unsigned n_wr, n_once, n_rd;
    bit done;
    bit [31:0] ce_end;
    longint unsigned t0, budget;
    load_one(l, BASE1);
    budget = env.chain_budget(ch);
    env.apb.wr(LSN_R_CE_COUNT, 32'h0);
    env.apb.wr(LSN_R_ECC_INJECT, SGL);
    reset_probe();
    env.mem.clear_counters();
    env.kick(env.bld.head);
    t0 = env.mem.cyc;
    n_wr = 0;
    n_once = 0;
    n_rd = 0;
    last_ce = 0;
    irq_acc = '0;
    done = 1'b0;
    while (!done && env.mem.cyc - t0 < budget) begin
      bit once = ($urandom_range(2, 0) == 0);
      env.bus_cycles($urandom_range(GAP_MAX, 0));
      env.apb.wr(LSN_R_ECC_INJECT, once ? (ONCE | SGL) : SGL);
      n_wr++;
      n_once += once;
      env.apb.rd(LSN_R_CE_COUNT, ce);
      env.apb.rd(LSN_R_ERR_STATUS, st);
      n_rd++;
      if (ce < last_ce) fail($sformatf("rewrites: CE_COUNT fell from %0d to %0d", last_ce, ce));
      last_ce = ce;
      if ((st & ~(32'h1 << LSN_ES_PRE_CE)) != 0)
        fail($sformatf("rewrites: ERR_STATUS %06h during the layer, PRE_CE at most", st));
      if (env.tb_vif.irq === 1'b1) begin
        env.apb.rd(LSN_R_IRQ_STATUS, v);
        irq_acc |= v;
        if (v[LSN_F_IRQ_STATUS_CHAIN_DONE]) done = 1'b1;
        else if (v != 0) env.apb.wr(LSN_R_IRQ_STATUS, v);
      end
    end
    $display("[%s] rewrites: %0d writes of ECC_INJECT (%0d with ONCE), %0d register reads", name,
             n_wr, n_once, n_rd);
    if (!done) begin
      fail("rewrites: no end of chain");
      return;
    end
    env.wait_idle(500, done);
    check_ce_only(l, "rewrites", ce_end);
    if (ce_end < last_ce) fail($sformatf("rewrites: CE_COUNT %0d below %0d", ce_end, last_ce));
    if (n_once == 0 || n_once == n_wr)
      fail($sformatf("rewrites: %0d of %0d writes with ONCE, expected a mix", n_once, n_wr));
    check_layer_end(irq_acc, "rewrites");
  endtask

  // ------------------------------------------------------------ 2. exact count
  // Waits until the block has done what it can before the withheld burst:
  // PERF_MAC_ACTIVE (a snapshot) and CE_COUNT unchanged over SETTLE bus
  // cycles, so no product is left to make and every corrupted word written
  // so far has been read. ok = 0 when that does not happen.
  local task automatic settle(output bit [31:0] ce, output bit ok);
    bit [31:0] m0, m1, c0;
    bit [31:0] snap = (32'h1 << LSN_F_PERF_CTRL_ENABLE) | (32'h1 << LSN_F_PERF_CTRL_SNAPSHOT);
    ok = 1'b0;
    env.apb.wr(LSN_R_PERF_CTRL, snap);
    env.apb.rd(LSN_R_PERF_MAC_ACTIVE_LO, m0);
    env.apb.rd(LSN_R_CE_COUNT, c0);
    for (int i = 0; i < 200; i++) begin
      env.bus_cycles(SETTLE);
      env.apb.wr(LSN_R_PERF_CTRL, snap);
      env.apb.rd(LSN_R_PERF_MAC_ACTIVE_LO, m1);
      env.apb.rd(LSN_R_CE_COUNT, ce);
      if (m1 == m0 && ce == c0) begin
        ok = 1'b1;
        return;
      end
      m0 = m1;
      c0 = ce;
    end
  endtask

  local task automatic phase_exact();
    lsn_layer_cfg l = mk_pre_layer(4);
    bit [39:0] gb, lo;
    bit [31:0] c0, c1, v, ce_end, irq_acc;
    bit ok;
    load_one(l, BASE2);
    gb = env.bld.in_base[0];
    lo = win_after(gb + 40'(env.bld.in_bytes[0] * $urandom_range(70, 50) / 100));
    if (lo + 40'(WIN) > gb + 40'(env.bld.in_bytes[0])) begin
      fail($sformatf("exact: no whole burst window after %010h in the input stream", lo));
      return;
    end
    env.apb.wr(LSN_R_IRQ_ENABLE, env.irq_enable & ~IRQ_F);
    env.apb.wr(LSN_R_CE_COUNT, 32'h0);
    env.apb.wr(LSN_R_ECC_INJECT, SGL);
    env.mem.add_rd_withhold(lo, lo + 40'd16);
    reset_probe();
    kick_stall(ok);
    if (!ok) return;
    settle(c1, ok);
    $display("[%s] exact: stalled on the burst at %010h (input %010h + %0d bytes), CE_COUNT %0d",
             name, lo, gb, env.bld.in_bytes[0], c1);
    if (!ok) begin
      fail("exact: the block did not settle on the withheld burst");
      return;
    end
    if (c1 == 0) fail("exact: CE_COUNT 0 at the stall: no injection with ONCE clear before it");
    env.apb.wr(LSN_R_ECC_INJECT, ONCE | SGL);
    env.bus_cycles(SETTLE);
    env.apb.rd(LSN_R_ECC_INJECT, v);
    if (v != (ONCE | SGL))
      fail($sformatf("exact: ECC_INJECT %08h while stalled, expected %08h", v, ONCE | SGL));
    env.apb.rd(LSN_R_CE_COUNT, c0);
    if (c0 != c1) fail($sformatf("exact: CE_COUNT %0d after the ONCE write while stalled", c0));
    env.mem.release_rd_withhold();
    end_chain(env.chain_budget(ch), irq_acc, ok);
    if (!ok) return;
    check_ce_only(l, "exact", ce_end);
    $display("[%s] exact: CE_COUNT %0d at the stall, %0d at the end", name, c1, ce_end);
    if (ce_end != c1 + 1)
      fail($sformatf(
           "exact: CE_COUNT %0d, expected %0d (one write cycle after ONCE over the held request)",
           ce_end,
           c1 + 1
           ));
    env.apb.rd(LSN_R_ECC_INJECT, v);
    if (v != ONCE) fail($sformatf("exact: ECC_INJECT %08h after the layer, expected ONCE only", v));
    check_layer_end(irq_acc, "exact");
    env.apb.wr(LSN_R_IRQ_ENABLE, env.irq_enable);
  endtask

  task run();
    env.start();
    env.init();
    start_probes();
    phase_rewrite();
    phase_exact();
    env.mem.clear_ranges();
    recover(BASE_OK);
  endtask
endclass
