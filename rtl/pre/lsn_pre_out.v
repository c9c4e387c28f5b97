// ----------------------------------------------------------------------------
// lsn_pre_out: PRE output path, chunks of stored rows to word bundles.
//
// Function: lsn_pre_align (chunks of a row to 16-pixel segments),
//           lsn_pre_encoder (segments to {mask, values}: one word per value,
//           or in INT8 mode two values per word) and lsn_pre_pack (groups
//           to bundles of up to 8 words with wd_last on the pass's last).
// Latency:  chunk to segment register 1 cycle, encoder 2, pack 1 or more.
// Handshakes: chunk input and wd_* are valid/ready; wd_valid and the
//           payload come from flops and stay stable until wd_ready. clr
//           (flush) drops every segment, group and bundle.
// ----------------------------------------------------------------------------
module lsn_pre_out (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,          // flush
    input  wire             int8,         // INT8 segments (static during a layer)
    // chunks (chunk FIFO head)
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [16*16-1:0] in_val,       // pixel i in bits 16i+15:16i
    input  wire [      4:0] in_cnt,       // 1..16
    input  wire             in_row_end,
    input  wire             in_pass_end,
    // word bundles (lsn_wdma)
    output wire             wd_valid,
    input  wire             wd_ready,
    output wire [    127:0] wd_words,
    output wire [      3:0] wd_count,
    output wire             wd_last,
    output wire             idle
);

  wire             seg_valid;
  wire             seg_ready;
  wire [16*16-1:0] seg_val;
  wire             seg_last;
  wire             align_idle;
  wire             grp_valid;
  wire             grp_ready;
  wire [17*16-1:0] grp_words;
  wire [      4:0] grp_n;
  wire             grp_last;
  wire             enc_idle;
  wire             pack_idle;

  lsn_pre_align u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (clr),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_val     (in_val),
      .in_cnt     (in_cnt),
      .in_row_end (in_row_end),
      .in_pass_end(in_pass_end),
      .seg_valid  (seg_valid),
      .seg_ready  (seg_ready),
      .seg_val    (seg_val),
      .seg_last   (seg_last),
      .idle       (align_idle)
  );

  lsn_pre_encoder u_encoder (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .int8     (int8),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg_val  (seg_val),
      .seg_last (seg_last),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_words(grp_words),
      .grp_n    (grp_n),
      .grp_last (grp_last),
      .idle     (enc_idle)
  );

  lsn_pre_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp_words(grp_words),
      .grp_n    (grp_n),
      .grp_last (grp_last),
      .wd_valid (wd_valid),
      .wd_ready (wd_ready),
      .wd_words (wd_words),
      .wd_count (wd_count),
      .wd_last  (wd_last),
      .idle     (pack_idle)
  );

  assign idle = align_idle && enc_idle && pack_idle;

endmodule
