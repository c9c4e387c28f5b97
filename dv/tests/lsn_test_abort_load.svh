// ----------------------------------------------------------------------------
// lsn_test_abort_load: CTRL.ABORT swept across the fetch, the load and the
// copy of a chain's first descriptor into the current-descriptor registers.
//
// Expected values (sequencer page, Events; descriptor page, Status codes;
// registers page, LAST_* and IRQ_STATUS): for an abort at any point of the
// chain, LAST_DESC is the descriptor the chain was at (in WAITD the one
// waited for: the head), LAST_STATUS {tag, 8'h00, ABORTED} with tag 0 while
// no descriptor of the chain was loaded and the head's LAYER_TAG once it was,
// never the tag of the layer that ran before; no write-back; the totals zero
// before layer start (no read of the layer's kernel or input, no write:
// totals of nothing); IRQ_STATUS CHAIN_DONE, ABORT_DONE and ERROR, neither
// LAYER_DONE nor FAULT; ERR_STATUS zero; idle with nothing outstanding.
//
// Window. Memory latency L = 20 bus cycles, no jitter or back-pressure. The
// head's read is one AR a few cycles after the doorbell, answered with 8
// (front-camera) or 16 (driver-monitor) beats from L cycles after it; the
// slot is pushed after its last beat has crossed, the load follows, and the
// copy takes NE = 5 or 10 core cycles (4 or 8 bus cycles). A first run of
// chain B without an abort measures these bus events (the AR, the last
// descriptor beat, the first read of B's kernel or input). The sweep runs
// k = 0 .. K_HI bus cycles from the end of the doorbell write to the start
// of the CTRL write, K_HI = max(60, last descriptor beat + 40): from before
// the AR to well past the copy. One more abort comes 24 bus cycles after the
// first kernel or input read of the reference run (B's layer running).
// Every chain is kicked on the same phase of the two clocks (their pattern
// repeats every 10 ns), so that k alone moves the abort.
//
// Each step: a fresh one-layer chain A' (its own address and tag) runs and
// is checked by the scoreboard, so the previous descriptor differs from B;
// then chain B (one layer, fixed address and tag) is kicked and aborted
// after k. Checked for every k as above, and that once a k gives B's tag
// every later k does too; the sweep must have seen both tag 0 and B's tag.
// A last A' after the sweep must run correctly.
// ----------------------------------------------------------------------------
class lsn_test_abort_load extends lsn_test_base;
  localparam bit [39:0] B_BASE = 40'h40_0000_0000;
  localparam bit [39:0] A_BASE = 40'h41_0000_0000;
  localparam bit [15:0] B_TAG = 16'hB0B5;
  localparam int unsigned K_HI_MIN = 60;
  localparam int unsigned K_LATE_AFTER_RUN = 24;
  localparam bit [31:0] WB_FILL = 32'h5A5A_A5A5;

  lsn_chain_seq chain_b;
  bit [39:0] b_head, b_out_lo, b_out_hi;
  int unsigned n_a = 0;
  // reference run of B: bus cycles after the end of the doorbell write
  longint ref_ar, ref_desc_r, ref_run;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  local function lsn_chain_seq one_layer(int unsigned hw, int unsigned nin, int unsigned kk,
                                         int unsigned nout, bit [15:0] tag);
    lsn_chain_seq ch = new();
    lsn_layer_cfg l = new();
    l.h = hw;
    l.w = hw;
    l.nin = nin;
    l.cpg = nin;
    l.kh = kk;
    l.kw = kk;
    l.pad_t = kk / 2;
    l.pad_b = kk / 2;
    l.pad_l = kk / 2;
    l.pad_r = kk / 2;
    l.nout = nout;
    l.np = nout;
    l.clog2 = 0;
    l.shift = 6;
    l.relu = 1'b0;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = 2;
    l.post_randomize();
    l.tag = tag;
    ch.set_single(l);
    return ch;
  endfunction

  // Waits for a bus edge at a fixed phase of the 10 ns clock pattern.
  local task automatic align_phase();
    do @(posedge env.tb_vif.clk_bus); while ((longint'($realtime / 1ps) % 64'd10000) != 64'd1250);
  endtask

  // JOB_HEAD and DOORBELL; returns the bus cycle at the end of the doorbell
  // write, with the memory model's counters cleared just before it.
  local task automatic kick_aligned(bit [39:0] head, output longint t0);
    align_phase();
    env.apb.wr(LSN_R_JOB_HEAD_LO, head[31:0]);
    env.apb.wr(LSN_R_JOB_HEAD_HI, {24'h0, head[39:32]});
    env.mem.clear_counters();
    env.t_kick = env.mem.cyc;
    env.apb.wr(LSN_R_DOORBELL, 32'h1);
    t0 = longint'(env.mem.cyc);
  endtask

  // One fresh A' chain, run and checked by the scoreboard.
  local task automatic run_a();
    lsn_chain_seq ch = one_layer(4, 4, 1, 4, 16'hA000 | 16'(n_a));
    bit ok;
    longint t0;
    env.load_chain(ch, A_BASE + 40'(n_a) * 40'h0100_0000);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    kick_aligned(env.bld.head, t0);
    env.finish_chain(env.chain_budget(ch), ok);
    if (ok) env.check_chain();
    else fail($sformatf("chain A' %0d did not end", n_a));
    n_a++;
  endtask

  // Chain B once without an abort: checked, and its bus events measured.
  local task automatic reference_b();
    int unsigned desc_beats = LSN_DESC_BYTES / (LSN_AXI_DW / 8);
    bit ok;
    longint t0;
    env.sb.predict(env.snapshot(), b_head);
    env.mem.wr_log.delete();
    kick_aligned(b_head, t0);
    ref_ar = -1;
    ref_desc_r = -1;
    ref_run = -1;
    for (int t = 0; t < 20000 && ref_run < 0; t++) begin
      @(posedge env.tb_vif.clk_bus);
      if (ref_ar < 0 && env.mem.first_ar >= 0) ref_ar = env.mem.first_ar - t0;
      if (ref_desc_r < 0 && env.mem.n_r >= desc_beats) ref_desc_r = env.mem.last_r - t0;
      if (env.mem.first_ar_ph >= 0) ref_run = env.mem.first_ar_ph - t0;
    end
    env.finish_chain(env.chain_budget(chain_b), ok);
    if (ok) env.check_chain();
    else fail("reference run of chain B did not end");
    $display("[%s] reference B: descriptor AR at %0d, last descriptor beat at %0d, first kernel",
             name, ref_ar, ref_desc_r);
    $display("[%s]   or input read at %0d bus cycles after the doorbell", name, ref_run);
    if (ref_ar < 0 || ref_desc_r < 0 || ref_run < 0)
      fail("reference run of chain B: bus events not seen");
  endtask

  // Chain B aborted k bus cycles after the doorbell; returns the tag seen.
  local task automatic abort_b(int unsigned k, output bit [15:0] tag, output bit running);
    bit ok;
    longint t0, t_ab;
    bit [31:0] wb0[4];
    bit [31:0] exp_irq;
    tag = 16'hFFFF;
    running = 1'b0;
    for (int j = 0; j < 4; j++) begin
      env.mem.write32(b_head + 40'(LSN_DO_WB_STATUS + 4 * j), WB_FILL ^ 32'(j));
      wb0[j] = WB_FILL ^ 32'(j);
    end
    env.mem.wr_log.delete();
    kick_aligned(b_head, t0);
    env.bus_cycles(k);
    t_ab = longint'(env.mem.cyc);
    running = (env.mem.first_ar_ph >= 0);
    env.apb.wr(LSN_R_CTRL, 32'h1 << LSN_F_CTRL_ABORT);
    env.finish_chain(20000, ok);
    if (!ok) begin
      fail($sformatf("k=%0d: no interrupt after the abort", k));
      return;
    end
    tag = env.last_status[31:16];
    $display("[%s] k=%0d: descriptor AR at %0d, %0d R beats, first kernel or input read at %0d,",
             name, k, (env.mem.first_ar >= 0) ? env.mem.first_ar - t0 : -1, env.mem.n_r,
             (env.mem.first_ar_ph >= 0) ? env.mem.first_ar_ph - t0 : -1);
    $display("[%s]   abort at %0d: LAST_STATUS %08h LAST_DESC %010h totals %0d %08h %08h", name,
             t_ab - t0, env.last_status, env.last_desc, env.last_out_bytes, env.last_out_crc,
             env.last_kernel_crc);
    if (env.last_desc != b_head)
      fail($sformatf(
           "k=%0d: LAST_DESC %010h after the abort, expected B's head %010h",
           k,
           env.last_desc,
           b_head
           ));
    if (env.last_status[15:0] != {8'h00, LSN_ST_ABORTED})
      fail($sformatf(
           "k=%0d: LAST_STATUS %08h, expected code %02h", k, env.last_status, LSN_ST_ABORTED));
    if (tag != 16'h0 && tag != B_TAG)
      fail($sformatf("k=%0d: LAST_STATUS tag %04h, expected 0 or B's %04h", k, tag, B_TAG));
    if (env.mem.n_aw == 0 && (env.last_out_bytes != 0 || env.last_out_crc != 0))
      fail($sformatf(
           "k=%0d: LAST_OUT_BYTES %0d, LAST_OUT_CRC %08h with nothing written",
           k,
           env.last_out_bytes,
           env.last_out_crc
           ));
    if (env.mem.first_ar_ph < 0 && env.last_kernel_crc != 0)
      fail($sformatf("k=%0d: LAST_KERNEL_CRC %08h with no kernel read", k, env.last_kernel_crc));
    exp_irq = (32'h1 << LSN_F_IRQ_STATUS_CHAIN_DONE) | (32'h1 << LSN_F_IRQ_STATUS_ABORT_DONE) |
        (32'h1 << LSN_F_IRQ_STATUS_ERROR);
    if (env.irq_status != exp_irq)
      fail($sformatf(
           "k=%0d: IRQ_STATUS %02h after the abort, expected %02h", k, env.irq_status, exp_irq));
    if (env.err_status != 0)
      fail($sformatf("k=%0d: ERR_STATUS %06h after a software abort", k, env.err_status));
    for (int j = 0; j < 4; j++)
      if (env.mem.read32(b_head + 40'(LSN_DO_WB_STATUS + 4 * j)) != wb0[j])
        fail($sformatf("k=%0d: write-back word %0d of B changed by an aborted layer", k, j));
    foreach (env.mem.wr_log[i])
      if (env.mem.wr_log[i].lo < b_out_lo || env.mem.wr_log[i].hi > b_out_hi)
        fail($sformatf(
             "k=%0d: write to [%010h, %010h) outside B's output",
             k,
             env.mem.wr_log[i].lo,
             env.mem.wr_log[i].hi
             ));
    env.mem.wr_log.delete();
  endtask

  task run();
    bit [15:0] tag;
    bit running;
    int k_first_b = -1;
    int n_zero = 0;
    int unsigned k_hi, k_late;
    env.start();
    env.init();
    env.mem.rd_latency = 20;
    env.mem.rd_jitter = 0;
    // chain B: a 3x3 layer long enough to be running at the late abort
    chain_b = one_layer(8, 8, 3, 16, B_TAG);
    env.load_chain(chain_b, B_BASE);
    b_head = env.bld.head;
    b_out_lo = env.bld.out_base[0];
    b_out_hi = env.bld.out_base[0] + 40'(env.bld.out_stride[0] * env.bld.npass[0]);
    env.mem.meas_lo = env.bld.kbase[0];
    run_a();
    reference_b();
    if (ref_desc_r < 0) return;
    k_hi   = (ref_desc_r + 40 > K_HI_MIN) ? int'(ref_desc_r) + 40 : K_HI_MIN;
    k_late = int'(ref_run) + K_LATE_AFTER_RUN;
    $display("[%s] sweep k = 0 .. %0d, late abort at k = %0d", name, k_hi, k_late);
    for (int unsigned k = 0; k <= k_hi; k++) begin
      run_a();
      abort_b(k, tag, running);
      if (tag == 16'h0) begin
        n_zero++;
        if (k_first_b >= 0)
          fail($sformatf("k=%0d: tag 0 after B's tag was reported at k=%0d", k, k_first_b));
      end else if (tag == B_TAG && k_first_b < 0) k_first_b = int'(k);
    end
    $display("[%s] sweep: tag 0 for %0d k, B's tag from k=%0d", name, n_zero, k_first_b);
    if (n_zero == 0 || k_first_b < 0)
      fail("the sweep did not cross the load of B's descriptor (tag 0 and B's tag both needed)");
    run_a();
    abort_b(k_late, tag, running);
    if (!running)
      fail($sformatf("late abort at k=%0d: no kernel or input read of B before it", k_late));
    if (tag != B_TAG)
      fail($sformatf("late abort at k=%0d: tag %04h, expected B's %04h", k_late, tag, B_TAG));
    run_a();
  endtask
endclass
