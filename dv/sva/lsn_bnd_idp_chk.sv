// ----------------------------------------------------------------------------
// lsn_bnd_idp_chk: bound checker of the IDP-control cut of the input side
// (lsn_part_pmem <-> lsn_part_idp), bound to lsn_part_input, which connects
// both partitions and sees both ends of every link.
//
// Written from the partitions page (section Input side: Unpacker boundary;
// IDP-control partition, Crossings and Hazards and clear windows) and the
// unpacker page (Interfaces: trk_wr_valid, writer position); it sees the
// wrapper's wires between the partitions only.
// Control: both partitions take the input side's flush, pass start and
// layer configuration in the same cycle; the tracker writes reach both.
// Write-queue link (lsn_part_unpack -> lsn_part_pmem): a shadow of the
// queue (+1 per entry pushed, -1 per line written, seen as wq_credit one
// cycle later) never holds more than WQ_DEPTH lines, never returns a credit
// without a line, and is cleared by flush, a streamed pass start and wq_err.
// wq_busy (pmem -> idp, a flop): high in every cycle in which the queue holds
// a line, and exactly the queue's not-empty level or push of the cycle
// before (not checked in the two cycles after a clear). inp_idle (idp's
// output flop) never high while the queue holds a line or held one in the
// cycle before. Writer position (pmem -> idp): it moves to a pair (y, g)
// with y < H only after the tracker write of (y, g) has reached the IDP
// partition in an earlier cycle since the last restart. Pass done: the
// partition's idp_pass_done is high only after unp_pass_done was (their AND,
// registered), and low in the second and third cycle after the partition's
// pass start or flush (seq samples it LSN_BND_DONE_LAT cycles after its own
// pass start).
// ----------------------------------------------------------------------------
module lsn_bnd_idp_chk #(
    parameter int LCW = 409,
    parameter int PCW = 140
) (
    input logic           clk,
    input logic           rst_n,
    // control copies at both partitions
    input logic           flush_pm,
    input logic           pass_start_pm,
    input logic [LCW-1:0] layer_cfg_pm,
    input logic           flush_idp,
    input logic           pass_start_idp,
    input logic [LCW-1:0] layer_cfg_idp,
    input logic [PCW-1:0] pass_cfg,
    // write-queue link and the pixel memory's queue status
    input logic           wq_valid,
    input logic           wq_credit,
    input logic           wq_err,
    input logic           wq_busy,
    // tracker writes (lsn_part_unpack -> both)
    input logic           trk_wr_valid_pm,
    input logic           trk_wr_valid_idp,
    input logic [    8:0] trk_wr_row,
    input logic [    2:0] trk_wr_grp,
    // writer position and pass done (pmem -> idp)
    input logic [    9:0] wr_row,
    input logic [    2:0] wr_grp,
    input logic           unp_pass_done,
    // the IDP partition's status flops
    input logic           unp_idle,
    input logic           inp_idle,
    input logic           idp_pass_done
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"
  localparam int WQ_DEPTH = LSN_BND_WQ_DEPTH;

  // ------------------------------------------------------------ control
  a_ctl_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_pm == flush_idp && pass_start_pm == pass_start_idp && layer_cfg_pm == layer_cfg_idp)
  else $error("lsn_bnd_idp: the two partitions see flush, pass start or layer_cfg apart");

  a_trk_same :
  assert property (@(posedge clk) disable iff (!rst_n) trk_wr_valid_pm == trk_wr_valid_idp)
  else $error("lsn_bnd_idp: a tracker write reaches one partition only");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        wq_valid,
        wq_credit,
        wq_err,
        wq_busy,
        trk_wr_valid_idp,
        wr_row,
        wr_grp,
        unp_pass_done,
        inp_idle,
        idp_pass_done
      }
  ))
  else $error("lsn_bnd_idp: unknown value on a crossing");

  // ------------------------------------------------------------ write queue
  logic restart;  // flush or streamed pass start: queue, link and credits cleared
  logic clr_any;
  logic clr_q;
  logic clr_qq;
  int   sh;  // entries pushed, credits not yet returned (start of the cycle)
  int   qn;  // lines in the queue at the start of the cycle
  logic qn_pos_q;
  logic push_q;

  assign restart = flush_pm || (pass_start_pm && !pass_cfg[PC_RESID]);
  assign clr_any = restart || wq_err;
  assign qn = sh - int'(wq_credit && !clr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh       <= 0;
      clr_q    <= 1'b0;
      clr_qq   <= 1'b0;
      qn_pos_q <= 1'b0;
      push_q   <= 1'b0;
    end else begin
      clr_q    <= clr_any;
      clr_qq   <= clr_q;
      qn_pos_q <= (qn > 0);
      push_q   <= wq_valid;
      if (clr_any) sh <= 0;
      else sh <= sh + int'(wq_valid) - int'(wq_credit && !clr_q);
    end
  end

  // a credit returned in this cycle may be used in it
  a_wq_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clr_any && !clr_q |-> (qn + int'(wq_valid) <= WQ_DEPTH))
  else $error("lsn_bnd_idp: write-queue entry pushed without a credit (%0d outstanding)", qn);

  a_wq_credit :
  assert property (@(posedge clk) disable iff (!rst_n) wq_credit && !clr_q |-> (sh >= 1))
  else $error("lsn_bnd_idp: write-queue credit without a line in the queue");

  a_wq_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n) !clr_q && !clr_qq && (qn > 0) |-> wq_busy)
  else $error("lsn_bnd_idp: wq_busy low with %0d line(s) in the write queue", qn);

  a_wq_busy_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !clr_q |-> wq_busy == (qn_pos_q || push_q))
  else $error("lsn_bnd_idp: wq_busy is not the queue's level or push of the cycle before");

  a_idle_wq :
  assert property (@(posedge clk) disable iff (!rst_n)
      inp_idle && !clr_q && !clr_qq |-> (qn == 0) && !qn_pos_q)
  else $error("lsn_bnd_idp: inp_idle with a line in the write queue");

  // ------------------------------------------------------------ writer position
  logic [511:0] written [8];  // tracker entry of (row[8:0], group) written since the restart
  logic [ 12:0] pos_q;
  logic         rst_q;
  logic         start_q;
  logic [  9:0] h;
  assign h = 10'(layer_cfg_idp[LC_H_M1+:LC_H_M1_W]) + 10'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < 8; g++) written[g] <= '0;
      pos_q   <= '0;
      rst_q   <= 1'b1;
      start_q <= 1'b1;
    end else begin
      pos_q   <= {wr_row, wr_grp};
      rst_q   <= 1'b0;
      start_q <= restart;
      if (restart) begin
        for (int g = 0; g < 8; g++) written[g] <= '0;
      end else if (trk_wr_valid_idp) begin
        written[trk_wr_grp][trk_wr_row] <= 1'b1;
      end
    end
  end

  a_wpos_after_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_q && !restart && !start_q && ({wr_row, wr_grp} != pos_q) && (wr_row < h) |->
      written[wr_grp][wr_row[8:0]])
  else
    $error(
        "lsn_bnd_idp: writer position moved to row %0d group %0d before its tracker write",
        wr_row,
        wr_grp
    );

  // ------------------------------------------------------------ pass done
  a_done_and :
  assert property (@(posedge clk) disable iff (!rst_n) idp_pass_done |-> $past(unp_pass_done))
  else $error("lsn_bnd_idp: idp_pass_done without unp_pass_done in the cycle before");

  logic [2:0] ctl_q;  // pass start or flush at the partition, 1..3 cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_q <= '0;
    else ctl_q <= {ctl_q[1:0], pass_start_idp || flush_idp};
  end

  a_done_clr :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_q[1] || ctl_q[2] |-> !idp_pass_done)
  else $error("lsn_bnd_idp: idp_pass_done high 2 or 3 cycles after a pass start or flush");

  // Counted, not cover properties: a queued line while the unpacker reports
  // idle (the case the wq_busy flop is for) and a flush with lines queued;
  // no test of the suite reaches either (known-issues page).
  int n_wq_only = 0;
  int n_flush_q = 0;
  int n_moves = 0;
  always_ff @(posedge clk) begin
    if (rst_n && !clr_q && (qn > 0) && unp_idle) n_wq_only <= n_wq_only + 1;
    if (rst_n && flush_pm && (qn > 0)) n_flush_q <= n_flush_q + 1;
    if (rst_n && !rst_q && !restart && !start_q && ({wr_row, wr_grp} != pos_q) && (wr_row < h))
      n_moves <= n_moves + 1;
  end

  final begin
    if (n_moves != 0)
      $display(
          "[lsn_bnd_idp_chk] %m: %0d writer-position moves, %0d cycles %s, %0d %s",
          n_moves,
          n_wq_only,
          "with a queued line and unp_idle",
          n_flush_q,
          "flushes with lines queued"
      );
  end

endmodule

bind lsn_part_input lsn_bnd_idp_chk #(
    .LCW(LCW),
    .PCW(PCW)
) u_lsn_bnd_idp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush_pm        (u_part_pmem.flush),
    .pass_start_pm   (u_part_pmem.pass_start),
    .layer_cfg_pm    (u_part_pmem.layer_cfg),
    .flush_idp       (u_part_idp.flush),
    .pass_start_idp  (u_part_idp.pass_start),
    .layer_cfg_idp   (u_part_idp.layer_cfg),
    .pass_cfg        (pass_cfg),
    .wq_valid        (wq_valid),
    .wq_credit       (wq_credit),
    .wq_err          (wq_err),
    .wq_busy         (wq_busy),
    .trk_wr_valid_pm (u_part_pmem.trk_wr_valid),
    .trk_wr_valid_idp(u_part_idp.trk_wr_valid),
    .trk_wr_row      (trk_wr_row),
    .trk_wr_grp      (trk_wr_grp),
    .wr_row          (wr_row),
    .wr_grp          (wr_grp),
    .unp_pass_done   (unp_pass_done),
    .unp_idle        (unp_idle),
    .inp_idle        (inp_idle),
    .idp_pass_done   (idp_pass_done)
);
