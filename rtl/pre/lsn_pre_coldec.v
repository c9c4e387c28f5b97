// ----------------------------------------------------------------------------
// lsn_pre_coldec: PRE column-buffer read, stages s1 and s2.
//
// Function: s1: lane j (j < K) selects 4 row-r codewords of slice
//           (q << CLUSTER_LOG2) + j from the column-buffer RAM outputs, in
//           decoder order d: INT16 (q = g) set 0 quarter d; INT8 (q = g >> 1,
//           h = g & 1) set d >> 1, quarter 2h + (d & 1). Lanes j >= K take
//           the all-zero codeword (zero data, no error); registered. s2: one
//           lsn_secded_dec per lane and decoder; value v of a lane is word
//           v & 3 of decoder v >> 2 (INT16) or word (v >> 1) & 3 of decoder
//           2(v & 1) + (v >> 3) (INT8, map 16g + v); registered for the
//           reduction tree. The ce/ue flags of a unit give one event per
//           class, with the address {slice, 0, 4r + k, t, 00, buffer} of the
//           first failing word (lane, then decoder ascending), registered.
// Latency:  a unit read in s0 (in_valid) leaves as out_valid three cycles
//           later (s3); its events one cycle after its decode (s3 as well).
// Handshakes: none; a pipelined valid. flush drops the units in flight and
//           their events.
// ----------------------------------------------------------------------------
module lsn_pre_coldec #(
    parameter integer C     = `LSN_NUM_SLICES,
    parameter integer GW    = $clog2(C) + 1,    // unit-group index width
    parameter integer PW    = 2,                // column-buffer pointer width
    parameter integer TAG_W = 8,
    parameter integer EA_W  = 9 + $clog2(C)     // event address width
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire [         1:0] clog2,      // CLUSTER_LOG2
    input  wire                int8,       // INT8 mode (static during a layer)
    // unit read in s0
    input  wire                in_valid,
    input  wire [      GW-1:0] in_g,       // unit group
    input  wire                in_row,
    input  wire [      PW-1:0] in_ptr,     // buffer read
    input  wire [   TAG_W-1:0] in_tag,
    // column-buffer RAM outputs (s1), slice s set t row r quarter k:
    // bits 137*(16s+8t+4r+k) ..
    input  wire [C*16*137-1:0] ram_rdata,
    // lane data to the reduction tree (s3)
    output wire                out_valid,
    output wire [ C*16*32-1:0] out_data,   // lane j value i: bits 512j+32i+31..
    output wire [   TAG_W-1:0] out_tag,
    // SEC-DED events, from flops
    output wire                ce_ev,
    output wire [    EA_W-1:0] ce_addr,
    output wire                ue_ev,
    output wire [    EA_W-1:0] ue_addr,
    output wire                busy        // a unit in s1 or s2
);

  `include "lsn_defs.vh"

  localparam integer SW = LSN_C_W;  // slice index width
  localparam integer CW = 137;  // codeword of 128 data bits
  localparam integer DW = 128;
  localparam integer NQ = 4;  // quarters per row
  localparam integer LANE_CW = NQ * CW;  // codewords of one lane
  localparam integer LANE_DW = NQ * DW;  // 16 values of one lane
  localparam integer NDEC = C * NQ;  // decoders
  localparam integer NRAM = 16;  // RAMs per slice

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0 || C != LSN_C) begin : g_bad_c
      $error("lsn_pre_coldec: C must be LSN_NUM_SLICES (2, 4 or 8)");
    end
    if (GW != $clog2(C) + 1 || PW < 1 || PW > 3 || EA_W != 9 + SW) begin : g_bad_w
      $error("lsn_pre_coldec: GW, PW or EA_W out of range");
    end
  endgenerate

  // ------------------------------------------------------------ s1: lane select
  reg                     v1_q;
  reg     [       GW-1:0] g1_q;
  reg                     r1_q;
  reg     [       PW-1:0] p1_q;
  reg     [    TAG_W-1:0] tag1_q;
  reg     [C*LANE_CW-1:0] code_d;
  reg     [       SW-1:0] base1;
  reg     [        C-1:0] lane_en;
  reg     [C*LANE_CW-1:0] view;  // slice s: its 4 codewords of the unit, decoder order
  reg     [      4*4-1:0] ram_of;  // decoder d reads RAM ram_of[4d+3:4d] of the slice
  integer                 j1;
  integer                 s1;
  integer                 d1;
  integer                 ridx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= in_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      g1_q   <= in_g;
      r1_q   <= in_row;
      p1_q   <= in_ptr;
      tag1_q <= in_tag;
    end
  end

  // RAM of each decoder: INT16 {0, r, d}; INT8 {d >> 1, r, h, d & 1}
  always @(*) begin
    for (d1 = 0; d1 < NQ; d1 = d1 + 1) begin
      ram_of[4*d1+:4] = int8 ? {d1[1], r1_q, g1_q[0], d1[0]} : {1'b0, r1_q, d1[1:0]};
    end
  end

  // the 4 codewords of each slice in decoder order
  always @(*) begin
    for (s1 = 0; s1 < C; s1 = s1 + 1) begin
      for (d1 = 0; d1 < NQ; d1 = d1 + 1) begin
        ridx = NRAM * s1 + {28'd0, ram_of[4*d1+:4]};
        view[(s1*NQ+d1)*CW+:CW] = ram_rdata[ridx*CW+:CW];
      end
    end
  end

  // first slice of the group and the lanes of the cluster (j < K)
  always @(*) begin
    base1 = (int8 ? g1_q[SW:1] : g1_q[SW-1:0]) << clog2;
    for (j1 = 0; j1 < C; j1 = j1 + 1) begin
      lane_en[j1] = ((j1 >> clog2) == 0);
    end
  end

  // lane j reads slice base1 + j (j < K, so OR equals add), row r1_q
  always @(*) begin
    code_d = {C * LANE_CW{1'b0}};
    for (j1 = 0; j1 < C; j1 = j1 + 1) begin
      for (s1 = 0; s1 < C; s1 = s1 + 1) begin
        if (lane_en[j1] && (s1[SW-1:0] == (base1 | j1[SW-1:0]))) begin
          code_d[j1*LANE_CW+:LANE_CW] = view[s1*LANE_CW+:LANE_CW];
        end
      end
    end
  end

  // ------------------------------------------------------------ s2: decode
  reg                  v2_q;
  reg  [       GW-1:0] g2_q;
  reg                  r2_q;
  reg  [       PW-1:0] p2_q;
  reg  [    TAG_W-1:0] tag2_q;
  reg  [C*LANE_CW-1:0] code2_q;
  wire [C*LANE_DW-1:0] data_d;
  wire [     NDEC-1:0] dec_ce;
  wire [     NDEC-1:0] dec_ue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q && !flush;
    end
  end

  always @(posedge clk) begin
    if (v1_q) begin
      g2_q    <= g1_q;
      r2_q    <= r1_q;
      p2_q    <= p1_q;
      tag2_q  <= tag1_q;
      code2_q <= code_d;
    end
  end

  genvar gd;
  generate
    for (gd = 0; gd < NDEC; gd = gd + 1) begin : g_dec
      wire [8:0] unused_syndrome;  // the events use ce and ue only

      lsn_secded_dec #(
          .DATA_W(DW)
      ) u_dec (
          .code    (code2_q[gd*CW+:CW]),
          .data    (data_d[gd*DW+:DW]),
          .syndrome(unused_syndrome),
          .ce      (dec_ce[gd]),
          .ue      (dec_ue[gd])
      );
    end
  endgenerate

  // ------------------------------------------------------------ s3: lane data
  reg                     v3_q;
  reg     [    TAG_W-1:0] tag3_q;
  reg     [C*LANE_DW-1:0] data3_q;
  reg     [C*LANE_DW-1:0] order_d;
  integer                 j3;
  integer                 v3;

  // values of a lane in map order: INT16 decoder v >> 2 word v & 3 (the
  // decoder outputs as they are); INT8 decoder 2(v & 1) + (v >> 3), word
  // (v >> 1) & 3
  always @(*) begin
    for (j3 = 0; j3 < C; j3 = j3 + 1) begin
      for (v3 = 0; v3 < 16; v3 = v3 + 1) begin
        order_d[j3*LANE_DW+v3*32+:32] = int8 ?
            data_d[j3*LANE_DW+(2*(v3%2)+v3/8)*DW+((v3/2)%4)*32+:32] :
            data_d[j3*LANE_DW+v3*32+:32];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q && !flush;
    end
  end

  always @(posedge clk) begin
    if (v2_q) begin
      tag3_q  <= tag2_q;
      data3_q <= order_d;
    end
  end

  // ------------------------------------------------------------ events
  // first failing word of each class: lane ascending, then quarter (a
  // 4-input priority per lane, then a C-input priority over the lanes)
  wire    [NDEC-1:0] ce_vec = dec_ce & {NDEC{v2_q && !flush}};
  wire    [NDEC-1:0] ue_vec = dec_ue & {NDEC{v2_q && !flush}};
  reg     [   C-1:0] ce_lane;
  reg     [   C-1:0] ue_lane;
  reg     [ 2*C-1:0] ce_qtr;  // lane j: lowest failing quarter
  reg     [ 2*C-1:0] ue_qtr;
  reg     [  SW-1:0] base2;
  reg     [  SW-1:0] ce_slice;
  reg     [  SW-1:0] ue_slice;
  reg     [     1:0] ce_k;
  reg     [     1:0] ue_k;
  reg     [     1:0] ce_d;  // first failing decoder of the lane
  reg     [     1:0] ue_d;
  reg     [EA_W-1:0] ce_sel;
  reg     [EA_W-1:0] ue_sel;
  integer            j5;

  // lowest set bit of the three low flags; 3 when only bit 3 (or none) is set
  function [1:0] first_of4;
    input [2:0] v;
    begin
      first_of4 = v[0] ? 2'd0 : v[1] ? 2'd1 : v[2] ? 2'd2 : 2'd3;
    end
  endfunction

  always @(*) begin
    for (j5 = 0; j5 < C; j5 = j5 + 1) begin
      ce_lane[j5]     = |ce_vec[4*j5+:4];
      ue_lane[j5]     = |ue_vec[4*j5+:4];
      ce_qtr[2*j5+:2] = first_of4(ce_vec[4*j5+:3]);
      ue_qtr[2*j5+:2] = first_of4(ue_vec[4*j5+:3]);
    end
  end

  // the word address field is 5 bits: the buffer index, zero-extended, plus
  // 16 for a set-1 RAM; RAM field {r, k} of the decoder's RAM
  always @(*) begin
    base2    = (int8 ? g2_q[SW:1] : g2_q[SW-1:0]) << clog2;
    ce_slice = {SW{1'b0}};
    ue_slice = {SW{1'b0}};
    ce_d     = 2'd0;
    ue_d     = 2'd0;
    for (j5 = C - 1; j5 >= 0; j5 = j5 - 1) begin
      if (ce_lane[j5]) begin
        ce_slice = base2 | j5[SW-1:0];
        ce_d     = ce_qtr[2*j5+:2];
      end
      if (ue_lane[j5]) begin
        ue_slice = base2 | j5[SW-1:0];
        ue_d     = ue_qtr[2*j5+:2];
      end
    end
    ce_k   = int8 ? {g2_q[0], ce_d[0]} : ce_d;
    ue_k   = int8 ? {g2_q[0], ue_d[0]} : ue_d;
    ce_sel = {ce_slice, 1'b0, r2_q, ce_k, int8 && ce_d[1], {(4 - PW) {1'b0}}, p2_q};
    ue_sel = {ue_slice, 1'b0, r2_q, ue_k, int8 && ue_d[1], {(4 - PW) {1'b0}}, p2_q};
  end

  reg            ce_q;
  reg            ue_q;
  reg [EA_W-1:0] ce_addr_q;
  reg [EA_W-1:0] ue_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ce_q <= |ce_vec;
      ue_q <= |ue_vec;
    end
  end

  always @(posedge clk) begin
    if (|ce_vec) ce_addr_q <= ce_sel;
    if (|ue_vec) ue_addr_q <= ue_sel;
  end

  assign out_valid = v3_q;
  assign out_data  = data3_q;
  assign out_tag   = tag3_q;
  assign ce_ev     = ce_q;
  assign ce_addr   = ce_addr_q;
  assign ue_ev     = ue_q;
  assign ue_addr   = ue_addr_q;
  assign busy      = v1_q || v2_q;

endmodule
