// ----------------------------------------------------------------------------
// lsn_unpack_wq: write queue and writer position of the stream unpacker.
//
// Function: queues the completed lines of lsn_unpack_pack ({last, row, grp,
//           line address, data}); the head drives the pixel-memory write
//           port. Each grant moves the writer position (wr_row, wr_grp,
//           wr_line): wr_line to the line after the one written, and
//           (wr_row, wr_grp) to the next pair once the written line ended
//           its pair and the next pair's tracker entry is written (trk_cnt
//           counts the tracker writes of the current pair and later ones).
//           pass_done after the last line of the map is written.
// Handshake: push/push_ready (FIFO not full); pm_wr_req/pm_wr_gnt (req held
//           until gnt except on clr); pop pulses with every grant outside
//           clr (the credit return when the queue is across a boundary).
// Latency:  push in cycle n -> pm_wr_req from n+1.
// clr:      empties the queue (flush, streamed pass start, format error);
//           restart also resets the position.
// ----------------------------------------------------------------------------
module lsn_unpack_wq #(
    parameter integer LINES = `LSN_PM_LINES,
    parameter integer DEPTH = 4,
    parameter integer LCW   = 409             // LC_W of lsn_defs.vh
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // control
    input  wire                       clr,           // empties the queue
    input  wire                       restart,       // flush or streamed pass start
    // verilator lint_off UNUSEDSIGNAL
    input  wire [            LCW-1:0] layer_cfg,     // H_M1 and NGRP_M1 are used
    // verilator lint_on UNUSEDSIGNAL
    // completed lines from lsn_unpack_pack
    input  wire                       push,
    output wire                       push_ready,
    input  wire [$clog2(LINES)+141:0] push_data,     // {last, row[10], grp[3], addr, line}
    // tracker writes (as the tracker sees them)
    input  wire                       trk_wr_valid,
    // pixel-memory write port
    output wire                       pm_wr_req,
    input  wire                       pm_wr_gnt,
    output wire [  $clog2(LINES)-1:0] pm_wr_addr,
    output wire [              127:0] pm_wr_data,
    output wire                       pop,           // a line of the queue is written
    // writer position
    output wire [                9:0] wr_row,
    output wire [                2:0] wr_grp,
    output wire [  $clog2(LINES)-1:0] wr_line,
    // status
    output wire                       pass_done,
    output wire                       busy           // the queue holds a line
);
  `include "lsn_defs.vh"

  localparam integer LA_W = $clog2(LINES);
  localparam integer LINE_W = LSN_LINE_W;
  localparam integer QW = 1 + 10 + 3 + LA_W + LINE_W;  // {last, row, grp, addr, data}

  generate
    if (LCW != LC_W) begin : g_bad_cfg_w
      $error("lsn_unpack_wq: LCW differs from LC_W");
    end
    if (DEPTH < 2) begin : g_bad_depth
      $error("lsn_unpack_wq: DEPTH must be at least 2");
    end
    if ((1 << LA_W) != LINES) begin : g_bad_lines
      $error("lsn_unpack_wq: LINES must be a power of two");
    end
  endgenerate

  wire [            9:0] h_m1 = layer_cfg[LC_H_M1+:LC_H_M1_W];
  wire [            2:0] ngrp_m1 = layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W];

  // ---------------------------------------------------------------- write queue
  wire                   q_v;
  wire [         QW-1:0] q_head;
  // the fill level is not needed: push_ready is the queue's not-full flag
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(DEPTH):0] q_count;
  // verilator lint_on UNUSEDSIGNAL

  lsn_sync_fifo #(
      .WIDTH(QW),
      .DEPTH(DEPTH)
  ) u_wq (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (clr),
      .wr_valid(push),
      .wr_ready(push_ready),
      .wr_data (push_data),
      .rd_valid(q_v),
      .rd_ready(pm_wr_gnt),
      .rd_data (q_head),
      .count   (q_count)
  );

  assign pm_wr_req  = q_v;
  assign pm_wr_data = q_head[LINE_W-1:0];
  assign pm_wr_addr = q_head[LINE_W+:LA_W];

  wire [     2:0] h_grp = q_head[LINE_W+LA_W+:3];
  wire [     9:0] h_row = q_head[LINE_W+LA_W+3+:10];
  wire            h_last = q_head[QW-1];
  wire            q_pop = q_v & pm_wr_gnt;

  // ---------------------------------------------------------------- writer position
  // The position moves to the next pair only once that pair's tracker entry
  // is written (trk_cnt counts entries written for the current pair and
  // later ones), so the idp never looks up a start that is not there yet.
  reg  [LA_W-1:0] wl_q;
  reg  [     9:0] wrow_q;
  reg  [     2:0] wgrp_q;
  reg  [     4:0] trk_cnt_q;
  reg             pend_q;  // the current pair is complete, next entry not written
  reg             done_q;

  wire            map_last = q_pop & h_last & (h_row == h_m1) & (h_grp == ngrp_m1);
  wire            want_mv = (q_pop & h_last & ~map_last) | pend_q;
  wire [     4:0] cnt_tmp = trk_cnt_q + {4'd0, trk_wr_valid};
  wire            can_mv = (cnt_tmp >= 5'd2);
  wire            mv = want_mv & can_mv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_q      <= {LA_W{1'b0}};
      wrow_q    <= 10'd0;
      wgrp_q    <= 3'd0;
      trk_cnt_q <= 5'd0;
      pend_q    <= 1'b0;
      done_q    <= 1'b0;
    end else if (restart) begin
      wl_q      <= {LA_W{1'b0}};
      wrow_q    <= 10'd0;
      wgrp_q    <= 3'd0;
      trk_cnt_q <= 5'd0;
      pend_q    <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      if (q_pop) begin
        wl_q <= pm_wr_addr + 1'b1;
      end
      trk_cnt_q <= mv ? cnt_tmp - 5'd1 : cnt_tmp;
      pend_q    <= want_mv & ~can_mv;
      if (map_last) begin
        wrow_q <= h_row + 10'd1;
        wgrp_q <= 3'd0;
        done_q <= 1'b1;
      end else if (mv) begin
        if (wgrp_q == ngrp_m1) begin
          wrow_q <= wrow_q + 10'd1;
          wgrp_q <= 3'd0;
        end else begin
          wgrp_q <= wgrp_q + 3'd1;
        end
      end
    end
  end

  assign wr_row    = wrow_q;
  assign wr_grp    = wgrp_q;
  assign wr_line   = wl_q;
  assign pop       = q_pop & ~clr;
  assign pass_done = done_q;
  assign busy      = q_v;

endmodule
