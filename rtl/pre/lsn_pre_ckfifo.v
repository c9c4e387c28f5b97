// ----------------------------------------------------------------------------
// lsn_pre_ckfifo: PRE chunk FIFO in two SEC-DED protected RAMs.
//
// Function: a chunk (263 bits) is written as two codewords at the write
//           pointer: half 0 = bits 127:0 (137 raw bits), half 1 = bits
//           262:128 (144 raw bits). Read side: a stalling pipeline A (RAM
//           output, held until the next read), B (codeword register), C
//           (decoded chunk, rd_valid / rd_data). In a cycle with advance
//           (C empty or popped) C takes the decode of B, B the RAM output,
//           and the head entry is read if the FIFO holds one. The decode of
//           each chunk (at the advance from B into C) gives the events.
//           While inj_ecc is set both codewords of a write have bit 0 (01)
//           or bits 0 and 1 (1x) inverted; inj_done in that cycle.
// Latency:  written in n, rd_valid from n+4 at the earliest; one chunk per
//           cycle while rd_ready is high. Events one cycle after the decode.
// Handshakes: write without backpressure (the writer's slot count keeps the
//           FIFO from overflowing; wr_ready is for the checker); rd_* is
//           valid/ready with rd_data stable while rd_valid and not rd_ready.
// Test:     MBIST ID LSN_MB_ID_PRE + 8, mbist_addr[5] half, [4:0] word.
// ----------------------------------------------------------------------------
module lsn_pre_ckfifo #(
    parameter integer DEPTH = 32,                          // entries (a power of two)
    parameter integer EA_W  = 9 + $clog2(`LSN_NUM_SLICES)  // event address width
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            clr,          // flush: empty, reads in flight dropped
    // write side
    input  wire            wr_valid,
    input  wire [   262:0] wr_data,
    output wire            wr_ready,     // count below DEPTH (checker only)
    // read side
    output wire            rd_valid,
    input  wire            rd_ready,
    output wire [   262:0] rd_data,
    // SEC-DED events, from flops
    output wire            ce_ev,
    output wire [EA_W-1:0] ce_addr,
    output wire            ue_ev,
    output wire [EA_W-1:0] ue_addr,
    output wire            idle,         // empty, nothing in the read pipeline
    // error injection (LSN_INJ_PRE)
    input  wire [     1:0] inj_ecc,
    output wire            inj_done,
    // test
    input  wire            scan_en,
    input  wire            mbist_en,
    input  wire [     7:0] mbist_id,
    input  wire [    15:0] mbist_addr,
    input  wire            mbist_we,
    input  wire [   143:0] mbist_wdata,
    output wire [   143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer AW = $clog2(DEPTH);
  localparam integer CNT_W = AW + 1;
  localparam integer DW0 = 128;  // half 0: pixels 0..7
  localparam integer DW1 = 135;  // half 1: pixels 8..15, cnt, row end, pass end
  localparam integer CW0 = 137;
  localparam integer CW1 = 144;
  localparam integer DEPTH_I = DEPTH;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_I[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [AW-1:0] PTR_ONE = {{(AW - 1) {1'b0}}, 1'b1};

  generate
    if (DEPTH < 2 || DEPTH > 32 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("lsn_pre_ckfifo: DEPTH must be a power of two from 2 to 32");
    end
    if (EA_W != 9 + LSN_C_W) begin : g_bad_ea
      $error("lsn_pre_ckfifo: EA_W must be 9 + log2(C)");
    end
  endgenerate

  reg  [   AW-1:0] wp_q;
  reg  [   AW-1:0] rp_q;
  reg  [CNT_W-1:0] cnt_q;
  reg              a_q;  // the RAM outputs hold a read chunk
  reg  [   AW-1:0] a_addr_q;
  reg              b_q;  // the codeword register holds a chunk
  reg  [   AW-1:0] b_addr_q;
  reg  [  CW0-1:0] b_code0_q;
  reg  [  CW1-1:0] b_code1_q;
  reg              c_q;  // the chunk register holds a chunk
  reg  [    262:0] c_data_q;
  wire             advance;
  wire             rd_go;
  wire [  CW0-1:0] enc0;
  wire [  CW1-1:0] enc1;
  wire [  CW0-1:0] ram0_rd;
  wire [  CW1-1:0] ram1_rd;
  wire [  DW0-1:0] dec0;
  wire [  DW1-1:0] dec1;
  wire             ce0;
  wire             ue0;
  wire             ce1;
  wire             ue1;
  wire [    143:0] mb_rdata0;
  wire [    143:0] mb_rdata1;

  assign advance = !c_q || rd_ready;
  assign rd_go   = advance && (cnt_q != {CNT_W{1'b0}}) && !clr;

  // ------------------------------------------------------------ pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q  <= {AW{1'b0}};
      rp_q  <= {AW{1'b0}};
      cnt_q <= {CNT_W{1'b0}};
      a_q   <= 1'b0;
      b_q   <= 1'b0;
      c_q   <= 1'b0;
    end else if (clr) begin
      wp_q  <= {AW{1'b0}};
      rp_q  <= {AW{1'b0}};
      cnt_q <= {CNT_W{1'b0}};
      a_q   <= 1'b0;
      b_q   <= 1'b0;
      c_q   <= 1'b0;
    end else begin
      if (wr_valid) wp_q <= wp_q + PTR_ONE;
      if (rd_go) rp_q <= rp_q + PTR_ONE;
      cnt_q <= cnt_q + (wr_valid ? CNT_ONE : {CNT_W{1'b0}}) - (rd_go ? CNT_ONE : {CNT_W{1'b0}});
      if (advance) begin
        a_q <= rd_go;
        b_q <= a_q;
        c_q <= b_q;
      end
    end
  end

  // ------------------------------------------------------------ read pipeline data
  always @(posedge clk) begin
    if (rd_go) begin
      a_addr_q <= rp_q;
    end
    if (advance && a_q) begin
      b_addr_q  <= a_addr_q;
      b_code0_q <= ram0_rd;
      b_code1_q <= ram1_rd;
    end
    if (advance && b_q) begin
      c_data_q <= {dec1, dec0};
    end
  end

  // ------------------------------------------------------------ RAMs
  wire [CW0-1:0] inj_mask0 = inj_ecc[1] ? {{(CW0 - 2) {1'b0}}, 2'b11} :
      inj_ecc[0] ? {{(CW0 - 1) {1'b0}}, 1'b1} : {CW0{1'b0}};
  wire [CW1-1:0] inj_mask1 = {{(CW1 - CW0) {1'b0}}, inj_mask0};

  assign inj_done = wr_valid && (|inj_ecc) && !scan_en;

  lsn_secded_enc #(
      .DATA_W(DW0)
  ) u_enc0 (
      .data(wr_data[DW0-1:0]),
      .code(enc0)
  );

  lsn_secded_enc #(
      .DATA_W(DW1)
  ) u_enc1 (
      .data(wr_data[262:DW0]),
      .code(enc1)
  );

  lsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CW0),
      .MB_ID(LSN_MB_ID_PRE + 8)
  ) u_ram0 (
      .clk        (clk),
      .rd_en      (rd_go),
      .rd_addr    (rp_q),
      .rd_data    (ram0_rd),
      .wr_en      (wr_valid),
      .wr_addr    (wp_q),
      .wr_data    (enc0 ^ inj_mask0),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en && !mbist_addr[5]),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mb_rdata0)
  );

  lsn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CW1),
      .MB_ID(LSN_MB_ID_PRE + 8)
  ) u_ram1 (
      .clk        (clk),
      .rd_en      (rd_go),
      .rd_addr    (rp_q),
      .rd_data    (ram1_rd),
      .wr_en      (wr_valid),
      .wr_addr    (wp_q),
      .wr_data    (enc1 ^ inj_mask1),
      .scan_en    (scan_en),
      .mbist_en   (mbist_en && mbist_addr[5]),
      .mbist_id   (mbist_id),
      .mbist_addr (mbist_addr),
      .mbist_we   (mbist_we),
      .mbist_wdata(mbist_wdata),
      .mbist_rdata(mb_rdata1)
  );

  assign mbist_rdata = mb_rdata0 | mb_rdata1;

  // ------------------------------------------------------------ decode of B
  wire [8:0] unused_syn0;  // the events use ce and ue only
  wire [8:0] unused_syn1;

  lsn_secded_dec #(
      .DATA_W(DW0)
  ) u_dec0 (
      .code    (b_code0_q),
      .data    (dec0),
      .syndrome(unused_syn0),
      .ce      (ce0),
      .ue      (ue0)
  );

  lsn_secded_dec #(
      .DATA_W(DW1)
  ) u_dec1 (
      .code    (b_code1_q),
      .data    (dec1),
      .syndrome(unused_syn1),
      .ce      (ce1),
      .ue      (ue1)
  );

  // ------------------------------------------------------------ events
  // each chunk is decoded once: at the advance that moves it from B into C
  wire            dec_now = advance && b_q && !clr;
  wire [     4:0] b_word;  // the 5-bit word field of the event address
  wire [EA_W-1:0] addr0 = {{(EA_W - 9) {1'b0}}, 1'b1, 3'd0, b_word};
  wire [EA_W-1:0] addr1 = {{(EA_W - 9) {1'b0}}, 1'b1, 3'd1, b_word};

  generate
    if (AW < 5) begin : g_word_pad
      assign b_word = {{(5 - AW) {1'b0}}, b_addr_q};
    end else begin : g_word_full
      assign b_word = b_addr_q;
    end
  endgenerate

  reg            ce_q;
  reg            ue_q;
  reg [EA_W-1:0] ce_addr_q;
  reg [EA_W-1:0] ue_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ce_q <= dec_now && (ce0 || ce1);
      ue_q <= dec_now && (ue0 || ue1);
    end
  end

  always @(posedge clk) begin
    if (dec_now && (ce0 || ce1)) ce_addr_q <= ce0 ? addr0 : addr1;
    if (dec_now && (ue0 || ue1)) ue_addr_q <= ue0 ? addr0 : addr1;
  end

  assign wr_ready = (cnt_q != CNT_FULL);
  assign rd_valid = c_q;
  assign rd_data  = c_data_q;
  assign ce_ev    = ce_q;
  assign ce_addr  = ce_addr_q;
  assign ue_ev    = ue_q;
  assign ue_addr  = ue_addr_q;
  assign idle     = (cnt_q == {CNT_W{1'b0}}) && !a_q && !b_q && !c_q;

endmodule
