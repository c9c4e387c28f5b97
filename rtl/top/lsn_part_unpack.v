// ----------------------------------------------------------------------------
// lsn_part_unpack: the input side's unpacker partition (partitions page,
// Input side: the unpacker cut).
//
// Contents: the group-stream receiver (lsn_bnd_grp_rx), the unpacker's
// parser (lsn_unpack_parse) and line assembly (lsn_unpack_pack); the write
// queue and the writer position (lsn_unpack_wq) are in lsn_part_pmem.
// Latency: every output leaves a flop: the group link's (the receiver's),
// the queue entry register, the tracker-write register, the ring-wrap flop,
// and one output register for the status levels, events and performance
// bits. A line reaches the queue one cycle later than in lsn_unpack, and a
// tracker write reaches the tracker one cycle later; their order is kept.
// Handshakes: group link on credits; queue entries on credits
// (LSN_BND_WQ_DEPTH, one wq_credit pulse per line written, registered in
// lsn_part_pmem); events are one-cycle pulses with their address.
// Control: layer_cfg / pass_cfg stable through the layer / pass; pass_start
// and flush are the input side's copies, in the same cycle as lsn_part_pmem.
// layer_cfg, pass_cfg's RESID bit and the free-space inputs are registered
// once at the port (timing; see the copies below).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_unpack #(
    parameter integer LCW    = 409,                   // LC_W of lsn_defs.vh
    parameter integer PCW    = 140,                   // PC_W of lsn_defs.vh
    parameter integer AXI_DW = `LSN_AXI_DW,
    parameter integer LA_W   = $clog2(`LSN_PM_LINES)  // line address width
) (
    input  wire              clk,
    input  wire              rst_n,
    // control (the input side's copies)
    input  wire [   LCW-1:0] layer_cfg,
    input  wire [   PCW-1:0] pass_cfg,
    input  wire              pass_start,
    input  wire              flush,
    // group link from the host side
    input  wire              gx_valid,
    input  wire [       2:0] gx_grp,
    input  wire [AXI_DW-1:0] gx_data,
    input  wire              gx_end,
    output wire [       7:0] gx_credit,
    output wire [       7:0] gx_done,
    output wire [       2:0] gx_rsv_grp,
    // write-queue link to lsn_part_pmem
    output wire              wq_valid,        // flop
    output wire [LA_W+141:0] wq_data,         // flop: {last, row, grp, addr, line}
    input  wire              wq_credit,       // one per line written
    output wire              wq_err,          // flop: the queue is dropped (format error)
    // tracker writes and ring wrap to lsn_part_pmem
    output wire              trk_wr_valid,    // flop
    output wire [       8:0] trk_wr_row,
    output wire [       2:0] trk_wr_grp,
    output wire [  LA_W-1:0] trk_wr_line,
    output wire              wr_wrap_ev,      // flop
    // free space from lsn_part_pmem (flops there)
    input  wire [  LA_W-1:0] tail_line,
    input  wire              tail_stable,
    input  wire [       9:0] stripe_bot_row,
    // status, events and performance (flops)
    output wire              unp_idle,        // everything here is empty
    output wire              fmt_ev,
    output wire [      39:0] fmt_addr,
    output wire              ovf_ev,
    output wire [      39:0] ovf_addr,
    output wire              stall_space,
    output wire              in_progress      // a beat was taken from the group link
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer BW = AXI_DW / 16;  // words per beat
  localparam integer PW = $clog2(BW);
  localparam integer EW = $clog2(BW + 1);
  localparam integer QW = LA_W + 142;  // queue entry
  localparam integer CR_W = $clog2(LSN_BND_WQ_DEPTH + 1);
  localparam [CR_W-1:0] CR_FULL = LSN_BND_WQ_DEPTH[CR_W-1:0];
  localparam integer AW = 40;

  generate
    if (LCW != LC_W || PCW != PC_W || AXI_DW != LSN_AXI_DW || LA_W != LSN_PM_LA_W)
    begin : g_bad_param
      $error("lsn_part_unpack: parameters differ from lsn_defs.vh");
    end
    if (LSN_MAX_GROUPS != 8) begin : g_bad_grp
      $error("lsn_part_unpack: the group link is built for 8 groups");
    end
  endgenerate

  // ------------------------------------------------------------------ group-stream receiver
  wire [       2:0] in_sel;
  wire              in_valid;
  wire              in_ready;
  wire [AXI_DW-1:0] in_data;
  wire              in_end;
  wire [       7:0] in_grp_done;
  wire              grp_rx_idle;

  lsn_bnd_grp_rx #(
      .DW   (AXI_DW),
      .NGRP (LSN_MAX_GROUPS),
      .DEPTH(LSN_BND_GRP_DEPTH)
  ) u_grp_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush),
      .gx_valid   (gx_valid),
      .gx_grp     (gx_grp),
      .gx_data    (gx_data),
      .gx_end     (gx_end),
      .gx_credit  (gx_credit),
      .gx_done    (gx_done),
      .gx_rsv_grp (gx_rsv_grp),
      .in_sel     (in_sel),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .in_end     (in_end),
      .in_grp_done(in_grp_done),
      .rx_idle    (grp_rx_idle)
  );

  // ------------------------------------------------------------------ configuration copy
  // layer_cfg changes only while seq loads and checks a descriptor (WAITD,
  // CHECK), at least eight cycles before seq's first pass_start of the layer
  // (LSTART, PSET of at least six, FENCE; sequencer page, Chain FSM), and holds
  // until the next descriptor load, after the layer's end; so the copy, one
  // cycle behind, equals layer_cfg in every cycle from pass_start to the end
  // of the layer. The copy follows the port every cycle (no enable); it is
  // reset so that no cycle after reset depends on its initial value.
  reg [LCW-1:0] cfg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= {LCW{1'b0}};
    end else begin
      cfg_q <= layer_cfg;
    end
  end

  // RESID (input resident, no re-stream) gates the parser's start: final
  // from the pass setup's RDY step, at least two cycles before seq's
  // pass_start (FENCE, PSTART; sequencer page, Pass loop and Chain FSM), so
  // its copy equals it from the pass_start this partition sees on.
  reg            resid_q;
  wire [PCW-1:0] pass_cfg_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_q <= 1'b0;
    end else begin
      resid_q <= pass_cfg[PC_RESID];
    end
  end

  generate
    if (PC_RESID == 0 || PC_RESID == PCW - 1) begin : g_bad_resid
      $error("lsn_part_unpack: PC_RESID must be an inner bit of pass_cfg");
    end
  endgenerate

  assign pass_cfg_r = {pass_cfg[PCW-1:PC_RESID+1], resid_q, pass_cfg[PC_RESID-1:0]};

  // ------------------------------------------------------------------ free space copy
  // tail_line, tail_stable and stripe_bot_row registered together, so that
  // they describe one cycle, one cycle late. The tail only moves forward
  // (it frees lines) except at a streamed pass_start, which also restarts
  // the ring pointer: a tail one cycle old shows at most as much free space
  // as the tracker does, and the overflow filter sees the same sequence of
  // the three one cycle later (an overflow is reported at most one cycle
  // later).
  reg [LA_W-1:0] tail_q;
  reg            tail_stable_q;
  reg [     9:0] bot_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q        <= {LA_W{1'b0}};
      tail_stable_q <= 1'b0;
      bot_row_q     <= 10'd0;
    end else begin
      tail_q        <= tail_line;
      tail_stable_q <= tail_stable;
      bot_row_q     <= stripe_bot_row;
    end
  end

  // ------------------------------------------------------------------ parser and line assembly
  wire             start = pass_start & ~resid_q;
  wire             restart = flush | start;
  wire             adv;
  wire             run;
  wire             err_state;
  wire             c_valid;
  wire [BW*16-1:0] c_words;
  wire [   PW-1:0] c_off;
  wire [   EW-1:0] c_end;
  wire             c_first;
  wire             c_last;
  wire [      9:0] c_row;
  wire [      2:0] c_grp;
  wire [     39:0] c_addr;
  wire             pk_busy;
  wire             push;
  wire             push_ready;
  wire [   QW-1:0] push_data;
  wire             u_wrap;
  wire             u_trk_valid;
  wire [      8:0] u_trk_row;
  wire [      2:0] u_trk_grp;
  wire [ LA_W-1:0] u_trk_line;
  wire             u_fmt_ev;
  wire [   AW-1:0] u_fmt_addr;
  wire             u_ovf_ev;
  wire [   AW-1:0] u_ovf_addr;
  wire             u_stall;

  lsn_unpack_parse #(
      .BW (BW),
      .LCW(LCW),
      .PCW(PCW)
  ) u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .layer_cfg  (cfg_q),
      .pass_cfg   (pass_cfg_r),
      .pass_start (pass_start),
      .ovf_stop   (u_ovf_ev),
      .in_sel     (in_sel),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .in_end     (in_end),
      .in_grp_done(in_grp_done),
      .adv        (adv),
      .c_valid    (c_valid),
      .c_words    (c_words),
      .c_off      (c_off),
      .c_end      (c_end),
      .c_first    (c_first),
      .c_last     (c_last),
      .c_row      (c_row),
      .c_grp      (c_grp),
      .c_addr     (c_addr),
      .run        (run),
      .err_state  (err_state),
      .fmt_ev     (u_fmt_ev),
      .fmt_addr   (u_fmt_addr)
  );

  lsn_unpack_pack #(
      .BW      (BW),
      .LINES   (1 << LA_W),
      .OVF_FILT(4),
      .LCW     (LCW)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .clr           (restart | err_state),
      .restart       (restart),
      .layer_cfg     (cfg_q),
      .adv           (adv),
      .c_valid       (c_valid),
      .c_words       (c_words),
      .c_off         (c_off),
      .c_end         (c_end),
      .c_first       (c_first),
      .c_last        (c_last),
      .c_row         (c_row),
      .c_grp         (c_grp),
      .c_addr        (c_addr),
      .push          (push),
      .push_ready    (push_ready),
      .push_data     (push_data),
      .wr_wrap_ev    (u_wrap),
      .trk_wr_valid  (u_trk_valid),
      .trk_wr_row    (u_trk_row),
      .trk_wr_grp    (u_trk_grp),
      .trk_wr_line   (u_trk_line),
      .tail_line     (tail_q),
      .tail_stable   (tail_stable_q),
      .stripe_bot_row(bot_row_q),
      .ovf_ev        (u_ovf_ev),
      .ovf_addr      (u_ovf_addr),
      .stall_space   (u_stall),
      .busy          (pk_busy)
  );

  // ------------------------------------------------------------------ write-queue link
  // Credits of the queue in lsn_part_pmem, reset and cleared (streamed pass
  // start, flush, format error) to full. A credit of a line written in the
  // cycle of that clear comes back one cycle later and is ignored: the far
  // queue was emptied then (restart), or is emptied from the next cycle
  // (format error, wq_err) and returns no credit while emptied.
  wire            pk_clr = restart | err_state;
  reg             pk_clr_q;
  reg  [CR_W-1:0] cr_q;
  reg             wq_v_q;
  reg  [  QW-1:0] wq_d_q;
  reg             wq_err_q;
  wire            cr_in = wq_credit & ~pk_clr & ~pk_clr_q;

  assign push_ready = (cr_q != {CR_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_clr_q <= 1'b0;
      cr_q     <= CR_FULL;
      wq_v_q   <= 1'b0;
      wq_err_q <= 1'b0;
    end else begin
      pk_clr_q <= pk_clr;
      wq_err_q <= err_state;
      if (pk_clr) begin
        cr_q   <= CR_FULL;
        wq_v_q <= 1'b0;
      end else begin
        cr_q   <= cr_q - {{(CR_W - 1) {1'b0}}, push} + {{(CR_W - 1) {1'b0}}, cr_in};
        wq_v_q <= push;
      end
    end
  end

  always @(posedge clk) begin
    if (push) wq_d_q <= push_data;
  end

  assign wq_valid = wq_v_q;
  assign wq_data  = wq_d_q;
  assign wq_err   = wq_err_q;

  // ------------------------------------------------------------------ tracker writes
  // One cycle later than in lsn_unpack; the queue entries are too, so a
  // pair's tracker write still comes before its first line is written.
  reg            trk_v_q;
  reg [     8:0] trk_row_q;
  reg [     2:0] trk_grp_q;
  reg [LA_W-1:0] trk_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_v_q <= 1'b0;
    end else begin
      trk_v_q <= u_trk_valid;
    end
  end

  always @(posedge clk) begin
    if (u_trk_valid) begin
      trk_row_q  <= u_trk_row;
      trk_grp_q  <= u_trk_grp;
      trk_line_q <= u_trk_line;
    end
  end

  assign trk_wr_valid = trk_v_q;
  assign trk_wr_row   = trk_row_q;
  assign trk_wr_grp   = trk_grp_q;
  assign trk_wr_line  = trk_line_q;
  assign wr_wrap_ev   = u_wrap;

  // ------------------------------------------------------------------ output register
  reg           idle_q;
  reg           fmt_q;
  reg  [AW-1:0] fmt_addr_q;
  reg           ovf_q;
  reg  [AW-1:0] ovf_addr_q;
  reg           stall_q;
  reg           progress_q;

  // every queue entry sent has come back (credits full) and nothing is in
  // the link register: the queue's own busy is added in lsn_part_pmem
  wire          idle_d = ~run & ~c_valid & ~pk_busy & (cr_q == CR_FULL) & ~wq_v_q & grp_rx_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q     <= 1'b1;
      fmt_q      <= 1'b0;
      ovf_q      <= 1'b0;
      stall_q    <= 1'b0;
      progress_q <= 1'b0;
    end else begin
      idle_q     <= idle_d;
      fmt_q      <= u_fmt_ev;
      ovf_q      <= u_ovf_ev;
      stall_q    <= u_stall;
      progress_q <= in_valid & in_ready;
    end
  end

  always @(posedge clk) begin
    if (u_fmt_ev) fmt_addr_q <= u_fmt_addr;
    if (u_ovf_ev) ovf_addr_q <= u_ovf_addr;
  end

  assign unp_idle    = idle_q;
  assign fmt_ev      = fmt_q;
  assign fmt_addr    = fmt_addr_q;
  assign ovf_ev      = ovf_q;
  assign ovf_addr    = ovf_addr_q;
  assign stall_space = stall_q;
  assign in_progress = progress_q;

endmodule
