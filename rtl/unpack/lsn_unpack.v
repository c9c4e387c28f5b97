// ----------------------------------------------------------------------------
// lsn_unpack: stream unpacker (unit 3).
//
// Function: parses the input group streams (segments and non-zero values,
//           see the stream-format page) one beat per cycle, writes every
//           (row, group) pair line-aligned into the pixel-memory ring, records
//           its start line in the input tracker and exports the writer
//           position. Parser: lsn_unpack_parse (S1 beat register, S2 segment
//           parse); packer: lsn_unpack_pack (S3 realign, S4 line assembly,
//           free space); lsn_unpack_wq (write queue, writer position). The
//           input side's partitions put the write queue with the pixel
//           memory (partitions page, Input side).
// Handshake: in_valid/in_ready on group in_sel; pm_wr_req/pm_wr_gnt; trk
//           writes without back-pressure. A PC_RESID pass_start is ignored.
// Latency:  beat taken in cycle n -> line in the write queue at edge n+3.
// Errors:   fmt_ev (set padding bit, INT8 pad byte, stride used up before H rows
//           or zero), ovf_ev (a stripe cannot fit): stop, drop, idle.
// ----------------------------------------------------------------------------
module lsn_unpack #(
    parameter integer AXI_DW   = `LSN_AXI_DW,
    parameter integer PM_LINES = `LSN_PM_LINES,
    parameter integer OVF_FILT = 4,
    parameter integer WQ_DEPTH = 4,
    parameter integer LCW      = 409,            // LC_W of lsn_defs.vh
    parameter integer PCW      = 140             // PC_W of lsn_defs.vh
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // control
    input  wire                        flush,
    input  wire [             LCW-1:0] layer_cfg,
    input  wire [             PCW-1:0] pass_cfg,
    input  wire                        pass_start,
    // from rdma
    output wire [                 2:0] in_sel,
    input  wire                        in_valid,
    output wire                        in_ready,
    input  wire [          AXI_DW-1:0] in_data,
    input  wire                        in_end,
    output wire [                 7:0] in_grp_done,
    // pixel-memory write port
    output wire                        pm_wr_req,
    input  wire                        pm_wr_gnt,
    output wire [$clog2(PM_LINES)-1:0] pm_wr_addr,
    output wire [               127:0] pm_wr_data,
    // writer position
    output wire [                 9:0] wr_row,
    output wire [                 2:0] wr_grp,
    output wire [$clog2(PM_LINES)-1:0] wr_line,
    output wire                        wr_wrap_ev,
    // row starts (to trk)
    output wire                        trk_wr_valid,
    output wire [                 8:0] trk_wr_row,
    output wire [                 2:0] trk_wr_grp,
    output wire [$clog2(PM_LINES)-1:0] trk_wr_line,
    // free space
    input  wire [$clog2(PM_LINES)-1:0] tail_line,
    input  wire                        tail_stable,
    input  wire [                 9:0] stripe_bot_row,
    // status and errors
    output wire                        unp_pass_done,
    output wire                        unp_idle,
    output wire                        fmt_ev,
    output wire [                39:0] fmt_addr,
    output wire                        ovf_ev,
    output wire [                39:0] ovf_addr,
    output wire                        stall_space
);
  `include "lsn_defs.vh"

  localparam integer BW = AXI_DW / 16;  // words per beat
  localparam integer PW = $clog2(BW);
  localparam integer EW = $clog2(BW + 1);

  generate
    if (LCW != LC_W || PCW != PC_W) begin : g_bad_cfg_w
      $error("lsn_unpack: LCW/PCW differ from LC_W/PC_W");
    end
    if (AXI_DW != 64 && AXI_DW != 128) begin : g_bad_dw
      $error("lsn_unpack: AXI_DW must be 64 or 128");
    end
  endgenerate

  wire                          start = pass_start & ~pass_cfg[PC_RESID];
  wire                          restart = flush | start;
  wire                          adv;
  wire                          run;
  wire                          err_state;
  wire                          c_valid;
  wire [             BW*16-1:0] c_words;
  wire [                PW-1:0] c_off;
  wire [                EW-1:0] c_end;
  wire                          c_first;
  wire                          c_last;
  wire [                   9:0] c_row;
  wire [                   2:0] c_grp;
  wire [                  39:0] c_addr;
  wire                          pk_busy;
  wire                          wq_busy;
  wire                          unused_pop;  // the credit return of the partitioned queue
  wire                          push;
  wire                          push_ready;
  wire [$clog2(PM_LINES)+141:0] push_data;

  lsn_unpack_parse #(
      .BW (BW),
      .LCW(LCW),
      .PCW(PCW)
  ) u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .layer_cfg  (layer_cfg),
      .pass_cfg   (pass_cfg),
      .pass_start (pass_start),
      .ovf_stop   (ovf_ev),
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
      .fmt_ev     (fmt_ev),
      .fmt_addr   (fmt_addr)
  );

  lsn_unpack_pack #(
      .BW      (BW),
      .LINES   (PM_LINES),
      .OVF_FILT(OVF_FILT),
      .LCW     (LCW)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .clr           (restart | err_state),
      .restart       (restart),
      .layer_cfg     (layer_cfg),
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
      .wr_wrap_ev    (wr_wrap_ev),
      .trk_wr_valid  (trk_wr_valid),
      .trk_wr_row    (trk_wr_row),
      .trk_wr_grp    (trk_wr_grp),
      .trk_wr_line   (trk_wr_line),
      .tail_line     (tail_line),
      .tail_stable   (tail_stable),
      .stripe_bot_row(stripe_bot_row),
      .ovf_ev        (ovf_ev),
      .ovf_addr      (ovf_addr),
      .stall_space   (stall_space),
      .busy          (pk_busy)
  );

  lsn_unpack_wq #(
      .LINES(PM_LINES),
      .DEPTH(WQ_DEPTH),
      .LCW  (LCW)
  ) u_wq (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (restart | err_state),
      .restart     (restart),
      .layer_cfg   (layer_cfg),
      .push        (push),
      .push_ready  (push_ready),
      .push_data   (push_data),
      .trk_wr_valid(trk_wr_valid),
      .pm_wr_req   (pm_wr_req),
      .pm_wr_gnt   (pm_wr_gnt),
      .pm_wr_addr  (pm_wr_addr),
      .pm_wr_data  (pm_wr_data),
      .pop         (unused_pop),
      .wr_row      (wr_row),
      .wr_grp      (wr_grp),
      .wr_line     (wr_line),
      .pass_done   (unp_pass_done),
      .busy        (wq_busy)
  );

  assign unp_idle = ~run & ~c_valid & ~pk_busy & ~wq_busy;

endmodule
