// ----------------------------------------------------------------------------
// lsn_part_penc: PRE's encoder partition (partitions page, PRE side).
//
// lsn_pre_out (aligner, encoder, pack) between the chunk link's receiving
// skid buffer and the word stream's sending skid buffer.
// Latency: chunk link -> aligner one cycle (skid); PRE's output path as on
// the PRE page; word bundle -> word stream one cycle (skid). last_acc (the
// bundle with wd_last accepted by the sending skid buffer), idle, the output
// stall and progress leave from one flop each, to lsn_part_pred.
// Handshakes: chunk link and word stream valid/ready, every link output from
// a flop (lsn_skid_buf drives valid, payload and ready from flops).
// Clear: both skid buffers by this partition's window (LSN_BND_CLR_LEN from
// its flush); the sender of the chunk link sees the same flush, so its
// withdrawal falls inside this window.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_penc #(
    parameter integer LCW = 409  // LC_W of lsn_defs.vh
) (
    input  wire           clk,
    input  wire           rst_n,
    // control (the PRE side's copies)
    input  wire [LCW-1:0] layer_cfg,
    input  wire           flush,
    // chunk link from lsn_part_pact
    input  wire           cx_valid,
    output wire           cx_ready,
    input  wire [  262:0] cx_data,        // {pass_end, row_end, cnt, 16 pixels}
    // word stream to the host side
    output wire           wd_valid,
    input  wire           wd_ready,
    output wire [  127:0] wd_words,
    output wire [    3:0] wd_count,
    output wire           wd_last,
    // levels to lsn_part_pred (flops)
    output wire           penc_last_acc,
    output wire           penc_idle,
    output wire           penc_stall,
    output wire           penc_progress
);
  `include "lsn_defs.vh"

  localparam integer CK_W = 263;
  localparam integer WD_W = 128 + 4 + 1;  // {wd_last, wd_count, wd_words}

  generate
    if (LCW != LC_W) begin : g_bad
      $error("lsn_part_penc: LCW differs from LC_W");
    end
  endgenerate

  wire unused_cfg = &{1'b0, layer_cfg};

  // ------------------------------------------------------------------ clear window
  wire clr_win;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(flush),
      .clr_win  (clr_win)
  );

  // ------------------------------------------------------------------ chunk link receiver
  wire            ck_valid;
  wire            ck_ready;
  wire [CK_W-1:0] ck_data;

  lsn_skid_buf #(
      .WIDTH(CK_W)
  ) u_cx_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (cx_valid),
      .in_ready (cx_ready),
      .in_data  (cx_data),
      .out_valid(ck_valid),
      .out_ready(ck_ready),
      .out_data (ck_data)
  );

  // ------------------------------------------------------------------ output path
  wire         pre_wd_valid;
  wire         pre_wd_ready;
  wire [127:0] pre_wd_words;
  wire [  3:0] pre_wd_count;
  wire         pre_wd_last;
  wire         out_idle;

  lsn_pre_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (flush),
      .int8       (layer_cfg[LC_INT8]),
      .in_valid   (ck_valid),
      .in_ready   (ck_ready),
      .in_val     (ck_data[0+:256]),
      .in_cnt     (ck_data[256+:5]),
      .in_row_end (ck_data[261]),
      .in_pass_end(ck_data[262]),
      .wd_valid   (pre_wd_valid),
      .wd_ready   (pre_wd_ready),
      .wd_words   (pre_wd_words),
      .wd_count   (pre_wd_count),
      .wd_last    (pre_wd_last),
      .idle       (out_idle)
  );

  // ------------------------------------------------------------------ word stream sender
  lsn_skid_buf #(
      .WIDTH(WD_W)
  ) u_wd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (pre_wd_valid),
      .in_ready (pre_wd_ready),
      .in_data  ({pre_wd_last, pre_wd_count, pre_wd_words}),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data ({wd_last, wd_count, wd_words})
  );

  // ------------------------------------------------------------------ output register
  reg  last_acc_q;
  reg  idle_q;
  reg  stall_q;
  reg  progress_q;

  // idle: nothing on the chunk link, in either skid buffer or in the path
  wire idle_d = out_idle && !cx_valid && !ck_valid && !wd_valid;
  wire take = pre_wd_valid && pre_wd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_acc_q <= 1'b0;
      idle_q     <= 1'b1;
      stall_q    <= 1'b0;
      progress_q <= 1'b0;
    end else begin
      last_acc_q <= take && pre_wd_last && !flush;
      idle_q     <= idle_d;
      // a bundle waits for the write DMA
      stall_q    <= pre_wd_valid && !pre_wd_ready;
      progress_q <= take;
    end
  end

  assign penc_last_acc = last_acc_q;
  assign penc_idle     = idle_q;
  assign penc_stall    = stall_q;
  assign penc_progress = progress_q;

endmodule
