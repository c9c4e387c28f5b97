// ----------------------------------------------------------------------------
// lsn_pre_colslice: one slice's PRE column buffers in RAMs and their read.
// Function: the slice's hand-off is written into buffer wp (a ring pointer)
//           of its 16 RAMs (set t, row r, quarter k: 4 values of 32 bits,
//           SEC-DED, 137 raw bits; set 1 only in INT8 mode). A read command
//           (the scheduler's registered s0 decision) of a unit of this
//           slice's group reads its 4 RAMs of the unit at buffer rc_ptr
//           (s1), selects them in decoder order (s2), decodes and puts the
//           16 values in map order (s3, registered, with per-decoder ce/ue).
//           A guard count (+1 per hand-off, -1 per rc_consume) keeps the
//           write off a full ring. While inj_ecc is set every written
//           codeword has bit 0 (01) or bits 0 and 1 (1x) inverted.
// Latency:  rc_* in cycle n -> col_data, col_ce, col_ue in n+3 (from flops).
// Handshakes: none (hand-off with the scheduler's credits, the read command
//           a pipelined valid); flush drops the reads and empties the ring.
// Test:     MBIST ID LSN_MB_ID_PRE + slice_idx; mbist_addr[8:5] = {t, r, k}
//           selects the RAM, [4:0] the word; MB_NCP bus copies: 1, or 4 (RAM
//           n on copy n >> 2); mbist_rdata is the RAMs' raw read data,
//           unregistered (partitions page, PRE side).
// ----------------------------------------------------------------------------
module lsn_pre_colslice #(
    parameter integer C      = `LSN_NUM_SLICES,
    parameter integer GW     = $clog2(C) + 1,    // unit-group index width
    parameter integer NCB    = 4,                // column buffers (credits) per slice
    parameter integer CBD    = 32,               // RAM words (NCB used)
    parameter integer MB_NCP = 1                 // MBIST bus copies: 1 or 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [  $clog2(C)-1:0] slice_idx,    // tied: this slice's index
    input  wire                   flush,
    input  wire                   pass_start,
    // configuration (layer and pass buses, stable while used)
    input  wire [            1:0] clog2,        // CLUSTER_LOG2
    input  wire                   int8,         // INT8 mode: both accumulator sets
    input  wire [            7:0] np_m1,        // maps of the pass - 1
    // hand-off of this slice
    input  wire                   hand_valid,
    input  wire [     16*128-1:0] hand_data,
    // read command (registered in the scheduler's partition)
    input  wire                   rc_valid,     // a unit is read
    input  wire [         GW-1:0] rc_g,         // its unit group
    input  wire                   rc_row,       // its conv row
    input  wire [$clog2(NCB)-1:0] rc_ptr,       // the buffer read
    input  wire                   rc_consume,   // the column is freed
    // decoded values of the unit (s3), map order, and decoder flags
    output wire [      16*32-1:0] col_data,     // value v in bits 32v+31:32v
    output wire [            3:0] col_ce,       // decoder d corrected an error
    output wire [            3:0] col_ue,       // decoder d found an uncorrectable one
    // error injection (LSN_INJ_PRE, after the partition's filter)
    input  wire [            1:0] inj_ecc,
    // test
    input  wire                   scan_en,
    input  wire [     MB_NCP-1:0] mbist_en,
    input  wire [   MB_NCP*8-1:0] mbist_id,
    input  wire [  MB_NCP*16-1:0] mbist_addr,
    input  wire [     MB_NCP-1:0] mbist_we,
    input  wire [ MB_NCP*144-1:0] mbist_wdata,
    output wire [          143:0] mbist_rdata
);

  `include "lsn_defs.vh"

  localparam integer SW = $clog2(C);  // slice index width
  localparam integer BLK_W = LSN_HAND_W;  // hand-off bits per MAC block
  localparam integer VAL_W = 32;  // one partial sum
  localparam integer DW = 4 * VAL_W;  // RAM data word: 4 values (128 bits)
  localparam integer CW = 137;  // SEC-DED codeword of DW bits
  localparam integer NRAM = 16;  // RAMs: 2 sets x 2 rows x 4 quarters
  localparam integer NQ = 4;  // decoders
  localparam integer PW = $clog2(NCB);  // buffer pointer width
  localparam integer FW = $clog2(NCB + 1);  // guard count width: 0..NCB
  localparam integer AW = $clog2(CBD);  // RAM word address width
  localparam [FW-1:0] FILL_FULL = NCB[FW-1:0];
  localparam [FW-1:0] FILL_ONE = {{(FW - 1) {1'b0}}, 1'b1};
  localparam [PW-1:0] PTR_ONE = {{(PW - 1) {1'b0}}, 1'b1};
  localparam [7:0] MB_PRE = LSN_MB_ID_PRE[7:0];

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0 || C != LSN_C) begin : g_bad_c
      $error("lsn_pre_colslice: C must be LSN_NUM_SLICES (2, 4 or 8)");
    end
    if (GW != SW + 1) begin : g_bad_gw
      $error("lsn_pre_colslice: GW must be log2(C) + 1");
    end
    if (BLK_W != 128 || LSN_MPS != 16) begin : g_bad_hand
      $error("lsn_pre_colslice: 16 MAC blocks of 128 hand-off bits per slice");
    end
    if (NCB != 4) begin : g_bad_ncb
      $error("lsn_pre_colslice: NCB must be 4 (the controllers' credits)");
    end
    if ((LSN_MB_ID_PRE % C) != 0) begin : g_bad_mb
      $error("lsn_pre_colslice: LSN_MB_ID_PRE must be a multiple of C");
    end
    if (CBD < 2 * NCB || CBD > 32 || (CBD & (CBD - 1)) != 0) begin : g_bad_cbd
      $error("lsn_pre_colslice: CBD must be a power of two from 2 * NCB to 32");
    end
    if (MB_NCP != 1 && MB_NCP != 4) begin : g_bad_ncp
      $error("lsn_pre_colslice: MB_NCP must be 1 or 4");
    end
  endgenerate

  // ------------------------------------------------------------ active, guard, write pointer
  // the slice is active iff its slice group holds a map of the pass: 16q <
  // Np' (INT16) or 32q < Np' (INT8), q = slice_idx >> CLUSTER_LOG2
  reg           active_q;
  reg  [FW-1:0] guard_q;
  reg  [PW-1:0] wp_q;
  wire          clr = flush || pass_start;
  wire          wr = hand_valid && active_q && (guard_q != FILL_FULL);
  wire          act_d = ((slice_idx >> clog2) <= (int8 ? np_m1[5+:SW] : np_m1[4+:SW]));
  // the low NP_M1 bits count maps within a group; bits above 4+SW (INT16)
  // or 5+SW (INT8) are zero once the descriptor passed validation
  wire          unused_np = &{1'b0, np_m1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (pass_start) begin
      active_q <= act_d;
    end
  end

  // +1 per hand-off written, -1 per column freed (one cycle after the
  // scheduler's fill count, which a credit reaches the slice after)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= {FW{1'b0}};
      wp_q    <= {PW{1'b0}};
    end else if (clr) begin
      guard_q <= {FW{1'b0}};
      wp_q    <= {PW{1'b0}};
    end else begin
      if (wr && !(rc_consume && active_q)) begin
        guard_q <= guard_q + FILL_ONE;
      end else if (!wr && rc_consume && active_q) begin
        guard_q <= guard_q - FILL_ONE;
      end
      if (wr) begin
        wp_q <= wp_q + PTR_ONE;
      end
    end
  end

  // ------------------------------------------------------------ s1: read enables
  // the slice reads when it is in the unit's slice group: g (INT16) or
  // g >> 1 (INT8); RAMs of the unit: row rc_row; INT16 set 0, all quarters;
  // INT8 both sets, quarters 2h and 2h+1 (h = g & 1)
  wire [  SW-1:0] rd_q = int8 ? rc_g[SW:1] : rc_g[SW-1:0];
  wire            rd_sel = rc_valid && ((slice_idx >> clog2) == rd_q);
  wire [NRAM-1:0] rd_ram;

  genvar gn;
  generate
    for (gn = 0; gn < NRAM; gn = gn + 1) begin : g_rdsel
      // RAM gn = 8t + 4r + k: bit 3 the set, bit 2 the row, bit 1 the half
      localparam [3:0] RIDX = gn;
      wire set_ok = int8 ? (rc_g[0] == RIDX[1]) : !RIDX[3];
      assign rd_ram[gn] = (rc_row == RIDX[2]) && set_ok;
    end
  endgenerate

  // ------------------------------------------------------------ RAMs
  wire [CW-1:0] inj_mask;
  wire [NRAM*CW-1:0] ram_rdata;
  wire [NRAM*144-1:0] mb_rdata_ram;
  // LSN_MB_ID_PRE has its low SW bits zero: identifier = {its high bits, slice_idx};
  // one hit per bus copy
  wire [MB_NCP-1:0] mb_hit;
  genvar gm;
  generate
    for (gm = 0; gm < MB_NCP; gm = gm + 1) begin : g_mb_hit
      assign mb_hit[gm] = mbist_en[gm] && (mbist_id[gm*8+SW+:8-SW] == MB_PRE[7:SW]) &&
          (mbist_id[gm*8+:SW] == slice_idx);
    end
  endgenerate

  assign inj_mask = inj_ecc[1] ? {{(CW - 2) {1'b0}}, 2'b11} :
      inj_ecc[0] ? {{(CW - 1) {1'b0}}, 1'b1} : {CW{1'b0}};

  genvar gr;
  generate
    for (gr = 0; gr < NRAM; gr = gr + 1) begin : g_ram
      // RAM gr = 8t + 4r + k holds set t, row r of blocks 4k..4k+3
      localparam integer SET = gr / 8;
      localparam integer ROW = (gr / 4) % 2;
      localparam integer QTR = gr % 4;
      localparam [3:0] SEL = gr;
      localparam integer MK = (MB_NCP == 1) ? 0 : gr / 4;  // the RAM's MBIST copy
      wire [DW-1:0] data;
      wire [CW-1:0] code;
      wire          mb_en;
      // the set-1 RAMs hold still in INT16 mode
      wire          wr_ram = wr && (int8 || !SEL[3]);
      genvar gt;

      for (gt = 0; gt < 4; gt = gt + 1) begin : g_val
        assign data[gt*VAL_W+:VAL_W] = hand_data[(4*QTR+gt)*BLK_W+(2*SET+ROW)*VAL_W+:VAL_W];
      end

      lsn_secded_enc #(
          .DATA_W(DW)
      ) u_enc (
          .data(data),
          .code(code)
      );

      assign mb_en = mb_hit[MK] && (mbist_addr[MK*16+5+:4] == SEL);

      lsn_ram_1r1w #(
          .DEPTH(CBD),
          .WIDTH(CW),
          .MB_ID(LSN_MB_ID_PRE)
      ) u_ram (
          .clk        (clk),
          .rd_en      (rd_sel && rd_ram[gr]),
          .rd_addr    ({{(AW - PW) {1'b0}}, rc_ptr}),
          .rd_data    (ram_rdata[gr*CW+:CW]),
          .wr_en      (wr_ram),
          .wr_addr    ({{(AW - PW) {1'b0}}, wp_q}),
          .wr_data    (code ^ inj_mask),
          .scan_en    (scan_en),
          .mbist_en   (mb_en),
          .mbist_id   (MB_PRE),
          .mbist_addr (mbist_addr[MK*16+:16]),
          .mbist_we   (mbist_we[MK]),
          .mbist_wdata(mbist_wdata[MK*144+:144]),
          .mbist_rdata(mb_rdata_ram[gr*144+:144])
      );
    end
  endgenerate

  reg     [143:0] mb_or;
  integer         n;

  always @(*) begin
    mb_or = 144'd0;
    for (n = 0; n < NRAM; n = n + 1) begin
      mb_or = mb_or | mb_rdata_ram[n*144+:144];
    end
  end

  assign mbist_rdata = mb_or;

  // ------------------------------------------------------------ s2: decoder order
  reg                 v2_q;
  reg                 g2_q;  // the unit group's low bit (INT8 half h)
  reg                 r2_q;
  reg     [  4*4-1:0] ram_of;  // decoder d reads RAM ram_of[4d+3:4d]
  reg     [NQ*CW-1:0] code_d;
  integer             d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= rd_sel && !flush;
    end
  end

  always @(posedge clk) begin
    if (rd_sel) begin
      g2_q <= rc_g[0];
      r2_q <= rc_row;
    end
  end

  // RAM of each decoder: INT16 {0, r, d}; INT8 {d >> 1, r, h, d & 1}
  always @(*) begin
    for (d1 = 0; d1 < NQ; d1 = d1 + 1) begin
      ram_of[4*d1+:4]   = int8 ? {d1[1], r2_q, g2_q, d1[0]} : {1'b0, r2_q, d1[1:0]};
      code_d[d1*CW+:CW] = ram_rdata[ram_of[4*d1+:4]*CW+:CW];
    end
  end

  reg             v3_q;
  reg [NQ*CW-1:0] code3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q && !flush;
    end
  end

  always @(posedge clk) begin
    if (v2_q) begin
      code3_q <= code_d;
    end
  end

  // ------------------------------------------------------------ s3: decode, map order
  wire [NQ*DW-1:0] dec_data;
  wire [   NQ-1:0] dec_ce;
  wire [   NQ-1:0] dec_ue;

  genvar gd;
  generate
    for (gd = 0; gd < NQ; gd = gd + 1) begin : g_dec
      wire [8:0] unused_syndrome;  // the events use ce and ue only

      lsn_secded_dec #(
          .DATA_W(DW)
      ) u_dec (
          .code    (code3_q[gd*CW+:CW]),
          .data    (dec_data[gd*DW+:DW]),
          .syndrome(unused_syndrome),
          .ce      (dec_ce[gd]),
          .ue      (dec_ue[gd])
      );
    end
  endgenerate

  // values in map order: INT16 decoder v >> 2 word v & 3 (the decoder
  // outputs as they are); INT8 decoder 2(v & 1) + (v >> 3), word (v >> 1) & 3
  reg     [16*32-1:0] order_d;
  integer             v3;

  always @(*) begin
    for (v3 = 0; v3 < 16; v3 = v3 + 1) begin
      order_d[v3*32+:32] = int8 ? dec_data[(2*(v3%2)+v3/8)*DW+((v3/2)%4)*32+:32] :
          dec_data[v3*32+:32];
    end
  end

  reg [16*32-1:0] data_q;
  reg [      3:0] ce_q;
  reg [      3:0] ue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 4'd0;
      ue_q <= 4'd0;
    end else begin
      ce_q <= dec_ce & {4{v3_q && !flush}};
      ue_q <= dec_ue & {4{v3_q && !flush}};
    end
  end

  always @(posedge clk) begin
    if (v3_q) begin
      data_q <= order_d;
    end
  end

  assign col_data = data_q;
  assign col_ce   = ce_q;
  assign col_ue   = ue_q;

endmodule
