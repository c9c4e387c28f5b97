// tb_trk_busy: rd_busy of lsn_trk, the level that tells the idle logic that a
// tracker ECC event may still come: high while a tail lookup is due or a RAM
// read (idp read or tail lookup) is in its address, RAM or decode stage,
// including a read that a flush cancelled. A read accepted in cycle n keeps
// rd_busy high in n+1..n+3 and raises its ce_ev / ue_ev in n+4; a tail lookup
// is due (and keeps rd_busy high) in the cycle it is issued, the cycle after the
// keep_row change to a started row (tracker page, Read port and Tail).
// The bench's own model of that definition is compared with rd_busy in every
// cycle. Two reads are not described by the page: an idp read or a tail lookup
// in a flush cycle, and a tail lookup due in a cycle in which keep_row changes
// again (the flush and keep_row act on the read register's input, so the read
// may not reach the RAM): in the three cycles after such a read rd_busy may be
// high or low for it, and nothing else. Every ce_ev / ue_ev must belong to a
// read of a corrupted entry accepted exactly 4 cycles earlier (cancelled or
// not) and come while or right after rd_busy is high (rd_busy high in the
// previous cycle), never later.
// Directed: a map with a single- or double-bit error injected into two entries;
// one idp read of one of them, or one tail lookup of it, accepted 0 to 4 cycles
// before a flush; idp reads of both by turns in each of the 5 cycles up to the
// flush; a lookup 3 cycles before it with idp reads after. Random: maps with
// random injections, reads and keep_row moves, and a flush while reads are in
// flight.
// Test body of tb_trk (+test=busy), included after trk_bench.svh.

// ---------------------------------------------------------------- rd_busy model
logic bz_on = 1'b0;  // the model runs (set by test_busy after the reset)
logic [9:0] bz_keep_prev = '0;  // keep_row in the previous cycle
logic bz_need = 1'b0;  // a tail lookup is due (issued) in this cycle
int bz_need_entry;  // the entry it reads, {keep_row, 0}
logic bz_g0[int];  // rows whose group-0 start was written since the last clr
logic [2:0] bz_sure = '0;  // bit i: a read accepted i+1 cycles ago reaches the RAM
logic [2:0] bz_maybe = '0;  // bit i: a read accepted i+1 cycles ago in a clr cycle
logic bz_busy_d1 = 1'b0;  // rd_busy in the previous cycle
typedef struct {
  longint acc;  // cycle the read was accepted
  int entry;
  int kind;  // 1 single, 2 double
  logic cancelled;  // a clr in acc .. acc+2 (no response), or a lookup keep_row overtook
} bz_rd_t;
bz_rd_t bz_rq[$];  // reads of corrupted entries whose event may still come
int n_bz_busy = 0, n_bz_band = 0, n_bz_ev = 0, n_bz_ev_cancel = 0, n_bz_no_ev_cancel = 0;
int n_bz_ev_lookup = 0, n_bz_flush_rd = 0;

always @(posedge clk) begin
  if (rst_n && mon_en && bz_on) begin
    automatic logic clr = flush || (pass_start && !pass_cfg[PC_RESID]);
    automatic logic chg = (keep_row != bz_keep_prev);
    automatic logic started = bz_g0.exists(int'(keep_row));
    automatic logic acc_id = rd_valid && rd_ready;
    automatic logic lo = bz_need || (|bz_sure);
    automatic logic hi = lo || (|bz_maybe);
    automatic logic ev = ce_ev || ue_ev;
    // ---- rd_busy against the model
    if (rd_busy !== lo && !(rd_busy === 1'b1 && hi))
      fail($sformatf(
           "rd_busy %b, expected %b: lookup due %b, reads 1..3 cycles ago %b%b%b%s",
           rd_busy,
           lo,
           bz_need,
           bz_sure[0],
           bz_sure[1],
           bz_sure[2],
           (|bz_maybe) ? " (and a read in a flush cycle)" : ""
           ));
    if (rd_busy) n_bz_busy++;
    if (lo != hi) n_bz_band++;
    // ---- every event: rd_busy high in the previous cycle, a corrupted read 4 cycles ago
    if (ev && !bz_busy_d1)
      fail($sformatf(
           "%s_ev (entry %0h) with rd_busy low in the previous cycle", ce_ev ? "ce" : "ue", err_addr
           ));
    if (ev) begin
      automatic int hit = -1;
      foreach (bz_rq[i])
      if (hit < 0 && bz_rq[i].acc + 4 == cyc && 40'(bz_rq[i].entry) == err_addr &&
          bz_rq[i].kind == (ue_ev ? 2 : 1))
        hit = i;
      if (hit < 0)
        fail($sformatf(
             "%s_ev (entry %0h) with no read of that entry, so corrupted, accepted in cycle %0d",
             ue_ev ? "ue" : "ce",
             err_addr,
             cyc - 4
             ));
      else begin
        n_bz_ev++;
        if (bz_rq[hit].cancelled) n_bz_ev_cancel++;
        bz_rq.delete(hit);
      end
    end
    // reads whose event cycle has passed: a cancelled one may have none
    while (bz_rq.size() > 0 && bz_rq[0].acc + 4 <= cyc) begin
      if (bz_rq[0].cancelled) n_bz_no_ev_cancel++;
      void'(bz_rq.pop_front());
    end
    if (clr) foreach (bz_rq[i]) if (bz_rq[i].acc + 3 > cyc) bz_rq[i].cancelled = 1'b1;
    // ---- the reads of this cycle (an idp read and a lookup never share a cycle)
    if (acc_id || bz_need) begin
      automatic int en = bz_need ? bz_need_entry : entry_of(int'(rd_row), int'(rd_grp));
      automatic int kd = kind_e.exists(en) ? kind_e[en] : 0;
      if (clr || (bz_need && chg)) n_bz_flush_rd++;
      if (kd != 0) begin
        automatic bz_rd_t r;
        r.acc = cyc;
        r.entry = en;
        r.kind = kd;
        r.cancelled = clr || (bz_need && chg);
        bz_rq.push_back(r);
        if (bz_need) n_bz_ev_lookup++;
      end
    end
    bz_sure <= {bz_sure[1:0], (acc_id && !clr) || (bz_need && !clr && !chg)};
    bz_maybe <= {bz_maybe[1:0], (acc_id && clr) || (bz_need && (clr || chg))};
    // ---- the lookup due in the next cycle: a change to a started row, no clr
    bz_need <= chg && started && !clr;
    bz_need_entry <= entry_of(int'(keep_row), 0);
    if (clr) bz_g0.delete();
    else if (trk_wr_valid && trk_wr_grp == 3'd0) bz_g0[int'(trk_wr_row)] = 1'b1;
    bz_keep_prev <= keep_row;
    bz_busy_d1   <= rd_busy;
  end else begin
    bz_keep_prev <= keep_row;
    bz_need <= 1'b0;
    bz_sure <= '0;
    bz_maybe <= '0;
    bz_busy_d1 <= 1'b0;
    bz_g0.delete();
    bz_rq.delete();
  end
end

// ---------------------------------------------------------------- directed
// A new streamed pass of a 10-row map of one group in which two writes carry an
// injected error of kind kd (1 single, 2 double); bz_r1 < bz_r2 are their rows
// (above row 0, so that a keep_row change from 0 to bz_r1 causes a lookup).
int bz_r1, bz_r2;
task automatic bz_map(input int kd);
  set_cfg(10, 1);
  wr_gap_max = 2;
  nl_max = 5;
  start_pass(1'b0);
  repeat (2) @(posedge clk);  // the bench's model of the pass is cleared (nwr 0)
  tail_chk = 1'b1;
  wr_on = 1'b1;
  while (nwr < 2) @(posedge clk);
  for (int n = 0; n < 2; n++) begin
    inject_next(kd);
    repeat (3) @(posedge clk);  // past inj_done, so that the next request is a new one
  end
  wait_written();
  wr_on = 1'b0;
  bz_r1 = -1;
  bz_r2 = -1;
  for (int r = 1; r < H; r++)
    if (kind_e[entry_of(r, 0)] == kd) begin
      if (bz_r1 < 0) bz_r1 = r;
      else if (bz_r2 < 0) bz_r2 = r;
    end
  if (bz_r2 < 0) fail($sformatf("bench error: fewer than two rows corrupted with kind %0d", kd));
  repeat (6) @(posedge clk);
endtask

// Stimulus of cycles 0 .. FL+6, set at the negedge before each: a flush in cycle
// FL; idp reads of the rows bz_r1 and bz_r2 by turns in the cycles rd_first ..
// rd_last (none if rd_first < 0); keep_row to bz_r1 in cycle lk - 1, so that the
// lookup of (bz_r1, 0) is due in lk (none if lk < 0). The idp and keep_row models
// are off.
localparam int FL = 5;
task automatic bz_flush_sched(input int rd_first, input int rd_last, input int lk);
  tail_chk = 1'b0;
  repeat (2) @(posedge clk);
  for (int i = 0; i <= FL + 6; i++) begin
    @(negedge clk);
    rd_valid = (rd_first >= 0) && i >= rd_first && i <= rd_last;
    rd_row   = 9'((i % 2 == 0) ? bz_r1 : bz_r2);
    rd_grp   = 3'd0;
    if (lk >= 1 && i == lk - 1) keep_row = 10'(bz_r1);
    flush = (i == FL);
  end
  @(negedge clk);
  rd_valid = 1'b0;
  flush = 1'b0;
  repeat (10) @(posedge clk);
endtask

task automatic test_busy();
  int c0;
  name = "trk_busy";
  bench_reset();
  bz_on   = 1'b1;
  rd_on   = 1'b0;
  keep_on = 1'b0;
  for (int kd = 1; kd <= 2; kd++) begin
    for (int k = 0; k <= 4; k++) begin
      // one idp read k cycles before the flush
      bz_map(kd);
      bz_flush_sched(FL - k, FL - k, -1);
      // one tail lookup k cycles before the flush
      bz_map(kd);
      bz_flush_sched(-1, -1, FL - k);
    end
    // idp reads in each of the 5 cycles up to the flush
    bz_map(kd);
    bz_flush_sched(FL - 4, FL, -1);
    // a lookup 3 cycles before the flush, idp reads in the 3 cycles after it up to the flush
    bz_map(kd);
    bz_flush_sched(FL - 2, FL, FL - 3);
  end
  c0 = n_bz_ev_cancel;
  $display("%s: directed: %0d events checked, %0d of them of reads a flush cancelled", name,
           n_bz_ev, n_bz_ev_cancel);
  // ---------------------------------------------------------------- random
  for (int it = 0; it < 16; it++) begin
    set_cfg(12 + int'($urandom % 20), 1 + int'($urandom % 4));
    wr_gap_max = int'($urandom % 4);
    nl_max = 2 + int'($urandom % 8);
    start_pass(1'b0);
    tail_chk = 1'b1;
    rd_pct = 60;
    keep_pct = 10;
    wr_on = 1'b1;
    rd_on = 1'b1;
    keep_on = 1'b1;
    for (int i = 0; i < 4; i++) begin
      repeat (int'($urandom % 12)) @(posedge clk);
      // only while a write is still to come, so that inj_done comes
      if (nwr + 2 < H * NGRP) inject_next(1 + int'($urandom % 2));
    end
    wait_written();
    wr_on = 1'b0;
    rd_pct = 100;
    keep_pct = 30;
    repeat (5 + int'($urandom % 30)) @(posedge clk);
    tail_chk = 1'b0;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    rd_on   = 1'b0;
    keep_on = 1'b0;
    repeat (20) @(posedge clk);
    while (rd_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  end
  set_cfg(8, 1);
  start_pass(1'b0);
  tail_chk = 1'b1;
  wr_on = 1'b1;
  wait_written();
  wr_on = 1'b0;
  quiet();
  $display("%s: %0d events checked (%0d of reads a flush cancelled, %0d in the random part),",
           name, n_bz_ev, n_bz_ev_cancel, n_bz_ev_cancel - c0);
  $display("%s: %0d cancelled corrupted reads without an event, %0d corrupted lookups,", name,
           n_bz_no_ev_cancel, n_bz_ev_lookup);
  $display("%s: %0d cycles with rd_busy high, %0d reads in a flush cycle or lookups with %s", name,
           n_bz_busy, n_bz_flush_rd, $sformatf("keep_row moving (%0d cycles either way)",
                                               n_bz_band));
  // the rule for cancelled reads is exercised only if their events come
  if (n_bz_ev_cancel == 0) fail("coverage: no event of a read that a flush cancelled was seen");
  finish_test();
endtask
