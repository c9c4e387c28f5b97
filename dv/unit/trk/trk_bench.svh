// trk_bench.svh: harness of the lsn_trk unit tests, included in the body of
// tb_trk before the test bodies tb_trk_<case>.svh. Written from the tracker
// page and the interfaces page (lsn_trk, lsn_unpack writer-position ordering,
// common-cell ECC RAM).
//
// Models: an unpacker that writes the row starts of an H x NGRP map in pair
// order (random line counts, random gaps), an idp that reads written entries
// with random rd_valid held until rd_ready and moves keep_row forward (single
// steps, jumps, to the row being written, to rows not yet started).
// Checks in every cycle:
//  * rd_resp_valid exactly RD_LAT (3) cycles after each accepted read, in
//    order, with the line written for that entry; nothing else;
//  * tail_line never ahead of the true tail: at most the start of
//    (keep_row, 0) when written, else one of the written starts (or 0);
//  * with tail_stable high: tail_line equals the start of (keep_row, 0) for
//    the keep_row of the previous cycle when that start was written two or
//    more cycles earlier, else the line of the latest tracker write (follow);
//  * inj_done exactly in the cycle after a tracker write (the write reaches
//    the RAM through the tracker's write register) while inj_ecc is set; that
//    write's entry is the corrupted one;
//  * ce_ev / ue_ev only where the test expects them (exp_ev queue).
// A response or inj_done that does not come in its cycle ends the test at once
// (late(): the bench's waits on the DUT are bounded by the page's latencies);
// trk_latency.svh does the same for rd_ready and the tail.
// A tail lookup that returns an uncorrectable entry loads a wrong tail (the
// tracker page: the fault path flushes the layer); the tail checks pause from
// its ue_ev until keep_row has moved and tail_stable is high again with no
// other uncorrectable lookup answered in that cycle, or until a flush or a
// streamed pass start.

`include "secded_ref.svh"

localparam int LINES = LSN_PM_LINES;
localparam int LA_W = LSN_PM_LA_W;
localparam int EW = LA_W + secded_ref_chk_w(LA_W);  // raw entry width
localparam int RD_LAT = 3;  // tracker page: answer 3 cycles after the accepted read

// ---------------------------------------------------------------- clock, reset
logic clk = 1'b0;
logic rst_n = 1'b0;
always #5 clk = ~clk;
longint cyc = 0;
always @(posedge clk) cyc <= cyc + 1;

// ---------------------------------------------------------------- DUT
logic flush = 1'b0;
logic [LC_W-1:0] layer_cfg = '0;
logic [PC_W-1:0] pass_cfg = '0;
logic pass_start = 1'b0;
logic trk_wr_valid = 1'b0;
logic [8:0] trk_wr_row = '0;
logic [2:0] trk_wr_grp = '0;
logic [LA_W-1:0] trk_wr_line = '0;
logic wr_wrap_ev = 1'b0;
logic [9:0] keep_row = '0;
logic [LA_W-1:0] tail_line;
logic tail_stable;
logic rd_valid = 1'b0;
logic rd_ready;
logic [8:0] rd_row = '0;
logic [2:0] rd_grp = '0;
logic rd_resp_valid;
logic [LA_W-1:0] rd_resp_line;
logic trk_resident;
logic ce_ev;
logic ue_ev;
logic [39:0] err_addr;
logic rd_busy;
logic [1:0] inj_ecc = 2'b00;
logic inj_done;
logic scan_en = 1'b0;
logic mbist_en = 1'b0;
logic [7:0] mbist_id = '0;
logic [15:0] mbist_addr = '0;
logic mbist_we = 1'b0;
logic [143:0] mbist_wdata = '0;
logic [143:0] mbist_rdata;

lsn_trk u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .layer_cfg    (layer_cfg),
    .pass_cfg     (pass_cfg),
    .pass_start   (pass_start),
    .trk_wr_valid (trk_wr_valid),
    .trk_wr_row   (trk_wr_row),
    .trk_wr_grp   (trk_wr_grp),
    .trk_wr_line  (trk_wr_line),
    .wr_wrap_ev   (wr_wrap_ev),
    .keep_row     (keep_row),
    .tail_line    (tail_line),
    .tail_stable  (tail_stable),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_row       (rd_row),
    .rd_grp       (rd_grp),
    .rd_resp_valid(rd_resp_valid),
    .rd_resp_line (rd_resp_line),
    .trk_resident (trk_resident),
    .ce_ev        (ce_ev),
    .ue_ev        (ue_ev),
    .err_addr     (err_addr),
    .rd_busy      (rd_busy),
    .inj_ecc      (inj_ecc),
    .inj_done     (inj_done),
    .scan_en      (scan_en),
    .mbist_en     (mbist_en),
    .mbist_id     (mbist_id),
    .mbist_addr   (mbist_addr),
    .mbist_we     (mbist_we),
    .mbist_wdata  (mbist_wdata),
    .mbist_rdata  (mbist_rdata)
);

// ---------------------------------------------------------------- knobs and model
string name = "trk";
int errors = 0;
int H = 8, NGRP = 1;
int wr_gap_max = 3;  // cycles between tracker writes: 0..wr_gap_max
int nl_max = 12;  // lines of a pair: 1..nl_max
int rd_pct = 0;  // idp read request probability
int keep_pct = 0;  // keep_row move probability per cycle
logic wr_on = 1'b0;  // writer model active
logic rd_on = 1'b0;
logic keep_on = 1'b0;
logic mon_en = 1'b0;
logic tail_chk = 1'b1;
logic ps_clr = 1'b0;  // streamed pass start: the checker clears its model

int nwr;  // pairs written in this pass
longint st_seq[$];  // start line of pair k (no ring wrap in these tests)
longint wcyc[$];  // cycle of the write of pair k
int gap_left;
longint last_wr_cyc;
logic [9:0] keep_d1 = '0;
int kind_e[int];  // entry -> 0 clean, 1 single, 2 double (injected)
int n_lookup_ev = 0;
int n_rd = 0, n_tail_chk = 0, n_unstable = 0, n_moves = 0;
int n_lat_tail = 0, n_lat_lookup = 0;  // trk_latency.svh
int exp_ev[$];  // expected error events in order: ue*65536 + entry
longint exp_due[$];  // cycle of the event, or -1 for any cycle (tail lookups)
longint flush_cyc = -100;
longint ps_cyc = -100;
logic wr_d1 = 1'b0;  // a tracker write in the previous cycle (at the RAM now)
logic wr_pend = 1'b0;  // that write was recorded: its injection kind is due
int wr_pend_entry;
logic tail_bad = 1'b0;  // the tail was loaded from an uncorrectable lookup
logic tail_bad_mv = 1'b0;  // keep_row has moved since: a new tail is on its way

typedef struct {
  longint due;
  int entry;
  longint line;
  int k;
  longint acc;
} rd_exp_t;
rd_exp_t rq[$];

task automatic fail(input string msg);
  errors++;
  if (errors <= 30) $display("ERROR cycle %0d: %s", cyc, msg);
endtask

// An answer of the DUT that did not come within the tracker page's latency: the
// bench would wait on it with no bound, so the test ends here, in this cycle, with
// the error (bench watchdog; the runner's time limit never decides a test).
task automatic late(input string msg);
  errors++;
  $display("ERROR cycle %0d: %s", cyc, msg);
  $display("TEST FAILED %s: answer late at cycle %0d (bench watchdog), %0d errors", name, cyc,
           errors);
  $fatal(1, "tb_trk: late answer");
endtask

function automatic int entry_of(input int row, input int grp);
  return row * 8 + grp;
endfunction

// ---------------------------------------------------------------- writer model
int keep_sync = 0;  // 1: keep_row to r with the write of (r,0); 2: one cycle after it;
                    // 3: keep_row to r+1 with the write of (r, NGRP-1)
logic ks_next = 1'b0;
logic [9:0] ks_row = '0;
int wk;  // writer model: next pair and its start line
longint wseq;
logic wr_clr = 1'b0;
always @(posedge clk) begin
  trk_wr_valid <= 1'b0;
  if (ks_next) begin
    keep_row <= ks_row;
    ks_next  <= 1'b0;
    n_moves++;
  end
  if (wr_clr) begin
    wk = 0;
    wseq = 0;
    gap_left = 0;
  end else if (rst_n && wr_on && wk < H * NGRP) begin
    if (gap_left > 0) gap_left--;
    else begin
      trk_wr_valid <= 1'b1;
      trk_wr_row   <= 9'(wk / NGRP);
      trk_wr_grp   <= 3'(wk % NGRP);
      trk_wr_line  <= LA_W'(wseq % LINES);
      if (keep_sync == 1 && wk % NGRP == 0 && wk > 0) begin
        keep_row <= 10'(wk / NGRP);
        n_moves++;
      end
      if (keep_sync == 2 && wk % NGRP == 0 && wk > 0) begin
        ks_next <= 1'b1;
        ks_row  <= 10'(wk / NGRP);
      end
      if (keep_sync == 3 && wk % NGRP == NGRP - 1 && wk / NGRP + 1 < H) begin
        keep_row <= 10'(wk / NGRP + 1);
        n_moves++;
      end
      wk++;
      wseq += 1 + longint'($urandom % nl_max);
      gap_left = int'($urandom % (wr_gap_max + 1));
    end
  end
end

// ---------------------------------------------------------------- idp models
// One step per clock edge, called at the end of the checks block below, so
// that it always sees the model state (nwr, wcyc, ps_cyc, H, NGRP) after that
// block's update of the same edge: the order of the two does not depend on
// how the simulator schedules separate always blocks.
int rd_pend_entry;
task automatic idp_models_step();
  if (rst_n && rd_on) begin
    if (!(rd_valid && !rd_ready)) begin
      rd_valid <= 1'b0;
      if (nwr > 0 && !ps_clr && cyc > ps_cyc + 2 && ($urandom % 100) < rd_pct) begin
        // an entry written two or more cycles ago
        automatic int k = int'($urandom % nwr);
        if (wcyc[k] <= cyc - 2) begin
          rd_valid <= 1'b1;
          rd_row   <= 9'(k / NGRP);
          rd_grp   <= 3'(k % NGRP);
        end
      end
    end
  end else if (rst_n && !rd_on && rd_valid && rd_ready) begin
    rd_valid <= 1'b0;
  end
  if (rst_n && keep_on && ($urandom % 100) < keep_pct) begin
    automatic int cur = nwr / NGRP;  // row being written
    automatic int nk;
    case ($urandom % 5)
      0: nk = int'(keep_row) + 1;
      1: nk = int'(keep_row) + 2 + int'($urandom % 4);
      2: nk = cur;
      3: nk = cur + 1;
      default: nk = int'(keep_row) + 1;
    endcase
    if (nk > H - 1) nk = H - 1;
    if (nk > int'(keep_row)) begin
      keep_row <= 10'(nk);
      n_moves++;
    end
  end
endtask

// ---------------------------------------------------------------- checks
always @(posedge clk) wr_d1 <= rst_n && trk_wr_valid;
always @(posedge clk) begin
  if (ps_clr) begin
    H = H_n;
    NGRP = NGRP_n;
    nwr = 0;
    st_seq.delete();
    wcyc.delete();
    ps_cyc = cyc;
  end
  if (rst_n && mon_en) begin
    // ---- responses
    automatic logic due = (rq.size() > 0 && rq[0].due == cyc);
    automatic logic ue_lookup = 1'b0;  // an uncorrectable tail lookup answered in this cycle
    // injection kind of the write recorded in the previous cycle: the RAM
    // takes it in this cycle, with the inj_ecc of this cycle
    if (wr_pend) kind_e[wr_pend_entry] = (inj_ecc == 2'b00) ? 0 : (inj_ecc[1] ? 2 : 1);
    if (due && !rd_resp_valid) begin
      late($sformatf(
           "read of entry %0h accepted in cycle %0d: no response in cycle %0d",
           rq[0].entry,
           rq[0].acc,
           cyc
           ));
    end else if (rd_resp_valid !== due && !(rd_resp_valid && cyc <= flush_cyc + 2)) begin
      fail($sformatf("rd_resp_valid %0b, response due %0b", rd_resp_valid, due));
    end
    if (flush) begin
      // reads answered after the flush cycle are dropped by the tracker
      while (rq.size() > 0 && rq[rq.size()-1].due > cyc) void'(rq.pop_back());
      flush_cyc = cyc;
    end
    if (due) begin
      automatic rd_exp_t e = rq.pop_front();
      n_rd++;
      if (e.k != 0) begin
        exp_ev.push_back((e.k == 2 ? 65536 : 0) + e.entry);
        exp_due.push_back(cyc + 1);
      end
      if (e.k != 2 && rd_resp_line !== LA_W'(e.line % LINES))
        fail($sformatf(
             "read of entry %0h (accepted cycle %0d): line %0d, expected %0d",
             e.entry,
             e.acc,
             rd_resp_line,
             e.line % LINES
             ));
    end
    if (rd_valid && rd_ready && !flush) begin
      automatic rd_exp_t e;
      automatic int k = int'(rd_row) * NGRP + int'(rd_grp);
      e.due = cyc + RD_LAT;
      e.entry = entry_of(int'(rd_row), int'(rd_grp));
      e.line = (k < nwr) ? st_seq[k] : -1;
      e.k = kind_e.exists(e.entry) ? kind_e[e.entry] : 0;
      e.acc = cyc;
      if (k >= nwr) fail("bench error: read of an entry not written");
      rq.push_back(e);
    end
    // ---- error events
    if (exp_due.size() > 0 && exp_due[0] >= 0 && exp_due[0] < cyc) begin
      fail($sformatf(
           "missing %s event for entry %0h", exp_ev[0] >= 65536 ? "ue" : "ce", exp_ev[0] % 65536));
      void'(exp_ev.pop_front());
      void'(exp_due.pop_front());
    end
    if ((ce_ev || ue_ev) && (exp_ev.size() == 0 || (exp_due[0] >= 0 && exp_due[0] != cyc)) &&
        kind_e.exists(
            int'(err_addr)
        ) && kind_e[int'(err_addr)] == (ue_ev ? 2 : 1) && !(ce_ev && ue_ev)) begin
      // a tail lookup (not visible to the bench) of a corrupted entry
      n_lookup_ev++;
      if (ue_ev) begin
        tail_bad = 1'b1;
        tail_bad_mv <= 1'b0;
        ue_lookup = 1'b1;
      end
    end else if (ce_ev || ue_ev) begin
      if (exp_ev.size() == 0 || (exp_due[0] >= 0 && exp_due[0] != cyc))
        fail($sformatf("unexpected ce_ev %0b ue_ev %0b at entry %0h", ce_ev, ue_ev, err_addr));
      else begin
        automatic int x = exp_ev.pop_front();
        void'(exp_due.pop_front());
        if (ue_ev !== (x >= 65536) || ce_ev !== (x < 65536) || err_addr !== 40'(x % 65536))
          fail($sformatf(
               "ce_ev %0b ue_ev %0b err_addr %0h, expected %s at %0h",
               ce_ev,
               ue_ev,
               err_addr,
               x >= 65536 ? "ue" : "ce",
               x % 65536
               ));
      end
    end
    // ---- injection
    if (!inj_done && wr_d1 && inj_ecc != 2'b00)
      late(
          $sformatf(
          "no inj_done in cycle %0d, the cycle after a tracker write with inj_ecc %0b", cyc, inj_ecc
          ));
    else if (inj_done !== (wr_d1 && inj_ecc != 2'b00))
      fail($sformatf(
           "inj_done %0b, tracker write in the previous cycle %0b, inj_ecc %0b",
           inj_done,
           wr_d1,
           inj_ecc
           ));
    // ---- tail
    if (flush || ps_clr || (tail_bad_mv && tail_stable && !ue_lookup)) begin
      tail_bad = 1'b0;
      tail_bad_mv <= 1'b0;
    end else if (tail_bad && keep_row != keep_d1) begin
      tail_bad_mv <= 1'b1;
    end
    if (tail_chk && !tail_bad && cyc > flush_cyc + 2 && cyc > ps_cyc + 2) begin
      automatic int k0 = int'(keep_row) * NGRP;
      automatic int kd = int'(keep_d1) * NGRP;
      automatic longint tl = longint'(tail_line);
      automatic logic ok = 1'b0;
      // never ahead: a written start at or before (keep_row, 0), or 0
      if (tl == 0) ok = 1'b1;
      for (int k = 0; k < nwr && !ok; k++) begin
        if (st_seq[k] == tl && (k <= k0)) ok = 1'b1;
      end
      if (!ok)
        fail($sformatf(
             "tail_line %0d ahead of the tail: keep_row %0d, start %0s",
             tail_line,
             keep_row,
             (k0 < nwr) ? $sformatf(
                 "%0d", st_seq[k0]
             ) : "not written"
             ));
      if (tail_stable) begin
        automatic longint want = -1;
        if (kd < nwr && wcyc[kd] <= cyc - 2) want = st_seq[kd];
        else if (kd < nwr) want = -1;  // written in the last cycle: not yet required
        else if (nwr == 0) want = 0;
        else if (wcyc[nwr-1] <= cyc - 2) want = st_seq[nwr-1];
        if (want >= 0) begin
          n_tail_chk++;
          if (tl != want % LINES)
            fail($sformatf(
                 "tail_stable with tail_line %0d, expected %0d (keep_row %0d)",
                 tail_line,
                 want % LINES,
                 keep_d1
                 ));
        end
      end else n_unstable++;
    end
    keep_d1 <= keep_row;
    // ---- record the tracker write of this cycle
    wr_pend <= 1'b0;
    if (trk_wr_valid && !ps_clr) begin
      automatic int k = nwr;
      if (int'(trk_wr_row) * NGRP + int'(trk_wr_grp) != k)
        fail("bench error: tracker writes out of pair order");
      else begin
        st_seq.push_back(longint'(trk_wr_line));
        wcyc.push_back(cyc);
        kind_e[entry_of(int'(trk_wr_row), int'(trk_wr_grp))] = 0;
        wr_pend <= 1'b1;
        wr_pend_entry = entry_of(int'(trk_wr_row), int'(trk_wr_grp));
        nwr++;
      end
    end
  end
  idp_models_step();
end

// ---------------------------------------------------------------- control helpers
// the layer fields go to the DUT at once; the bench's copy (H, NGRP) changes
// with the next streamed pass start (ps_clr), when the model is cleared
int H_n = 8, NGRP_n = 1;
task automatic set_cfg(input int h, input int ngrp);
  H_n = h;
  NGRP_n = ngrp;
  layer_cfg = '0;
  layer_cfg[LC_H_M1+:LC_H_M1_W] = LC_H_M1_W'(h - 1);
  layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W] = LC_NGRP_M1_W'(ngrp - 1);
endtask

// streamed (resid = 0) or PC_RESID pass start; a streamed one clears the model
task automatic start_pass(input logic resid);
  @(posedge clk);
  pass_cfg = '0;
  pass_cfg[PC_RESID] = resid;
  pass_start <= 1'b1;
  if (!resid) begin
    keep_row <= '0;
    wr_clr   <= 1'b1;
    ps_clr   <= 1'b1;
  end
  @(posedge clk);
  pass_start <= 1'b0;
  wr_clr <= 1'b0;
  ps_clr <= 1'b0;
endtask

task automatic wait_written();
  while (nwr < H * NGRP) @(posedge clk);
  repeat (3) @(posedge clk);
endtask

task automatic bench_reset();
  mon_en = 1'b0;
  rst_n  = 1'b0;
  nwr    = 0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  mon_en <= 1'b1;
endtask

task automatic quiet();
  rd_on   = 1'b0;
  keep_on = 1'b0;
  while (rd_valid) @(posedge clk);
  repeat (4) @(posedge clk);
endtask

// one idp read of pair (row, grp), held until accepted
task automatic read_entry(input int row, input int grp);
  @(negedge clk);
  rd_valid = 1'b1;
  rd_row   = 9'(row);
  rd_grp   = 3'(grp);
  @(posedge clk);
  while (!rd_ready) @(posedge clk);
  rd_valid <= 1'b0;
  repeat (4) @(posedge clk);
endtask

task automatic finish_test();
  repeat (4) @(posedge clk);
  if (rq.size() != 0) fail($sformatf("%0d reads never answered", rq.size()));
  if (exp_ev.size() != 0) fail($sformatf("%0d expected ce/ue events missing", exp_ev.size()));
  $display(
      "%s: %0d reads answered, %0d keep_row moves, %0d stable tail checks, %0d unstable cycles",
      name, n_rd, n_moves, n_tail_chk, n_unstable);
  $display("%s: %0d tail answers checked in their due cycle, %0d lookup cycles (rd_ready low)",
           name, n_lat_tail, n_lat_lookup);
  if (errors == 0) $display("TEST PASSED %s", name);
  else $display("TEST FAILED %s: %0d errors", name, errors);
  $finish;
endtask
