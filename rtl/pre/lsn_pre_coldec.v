// ----------------------------------------------------------------------------
// lsn_pre_coldec: PRE column-buffer read, stages s1 and s2.
//
// Function: s1: lane j (j < K) selects the 4 row-r codewords of slice
//           (q << CLUSTER_LOG2) + j from the column-buffer RAM outputs;
//           lanes j >= K take the all-zero codeword (zero data, no error);
//           registered. s2: one lsn_secded_dec per lane and quarter; the
//           corrected values are registered for the reduction tree. The
//           ce/ue flags of a unit give one event per class, with the address
//           {slice, 0, 4r + k, buffer} of the first failing word (lane, then
//           quarter ascending), registered.
// Latency:  a unit read in s0 (in_valid) leaves as out_valid three cycles
//           later (s3); its events one cycle after its decode (s3 as well).
// Handshakes: none; a pipelined valid. flush drops the units in flight and
//           their events.
// ----------------------------------------------------------------------------
module lsn_pre_coldec #(
    parameter integer C     = `LSN_NUM_SLICES,
    parameter integer QW    = $clog2(C),        // map-group index width
    parameter integer PW    = 2,                // column-buffer pointer width
    parameter integer TAG_W = 8,
    parameter integer EA_W  = 9 + $clog2(C)     // event address width
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire [        1:0] clog2,      // CLUSTER_LOG2
    // unit read in s0
    input  wire               in_valid,
    input  wire [     QW-1:0] in_q,
    input  wire               in_row,
    input  wire [     PW-1:0] in_ptr,     // buffer read
    input  wire [  TAG_W-1:0] in_tag,
    // column-buffer RAM outputs (s1), slice s row r quarter k: bits 137*(8s+4r+k) ..
    input  wire [C*8*137-1:0] ram_rdata,
    // lane data to the reduction tree (s3)
    output wire               out_valid,
    output wire [C*16*32-1:0] out_data,   // lane j value i: bits 512j+32i+31..
    output wire [  TAG_W-1:0] out_tag,
    // SEC-DED events, from flops
    output wire               ce_ev,
    output wire [   EA_W-1:0] ce_addr,
    output wire               ue_ev,
    output wire [   EA_W-1:0] ue_addr,
    output wire               busy        // a unit in s1 or s2
);

  `include "lsn_defs.vh"

  localparam integer SW = LSN_C_W;  // slice index width
  localparam integer CW = 137;  // codeword of 128 data bits
  localparam integer DW = 128;
  localparam integer NQ = 4;  // quarters per row
  localparam integer LANE_CW = NQ * CW;  // codewords of one lane
  localparam integer LANE_DW = NQ * DW;  // 16 values of one lane
  localparam integer NDEC = C * NQ;  // decoders

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0 || C != LSN_C) begin : g_bad_c
      $error("lsn_pre_coldec: C must be LSN_NUM_SLICES (2, 4 or 8)");
    end
    if (QW != $clog2(C) || PW < 1 || PW > 5 || EA_W != 9 + SW) begin : g_bad_w
      $error("lsn_pre_coldec: QW, PW or EA_W out of range");
    end
  endgenerate

  // ------------------------------------------------------------ s1: lane select
  reg                     v1_q;
  reg     [       QW-1:0] q1_q;
  reg                     r1_q;
  reg     [       PW-1:0] p1_q;
  reg     [    TAG_W-1:0] tag1_q;
  reg     [C*LANE_CW-1:0] code_d;
  reg     [       SW-1:0] base1;
  reg     [        C-1:0] lane_en;
  integer                 j1;
  integer                 s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= in_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      q1_q   <= in_q;
      r1_q   <= in_row;
      p1_q   <= in_ptr;
      tag1_q <= in_tag;
    end
  end

  // first slice of the group and the lanes of the cluster (j < K)
  always @(*) begin
    base1 = q1_q[SW-1:0] << clog2;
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
          code_d[j1*LANE_CW+:LANE_CW] = r1_q ? ram_rdata[(8*s1+4)*CW+:LANE_CW] :
              ram_rdata[(8*s1)*CW+:LANE_CW];
        end
      end
    end
  end

  // ------------------------------------------------------------ s2: decode
  reg                  v2_q;
  reg  [       QW-1:0] q2_q;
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
      q2_q    <= q1_q;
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
  reg                 v3_q;
  reg [    TAG_W-1:0] tag3_q;
  reg [C*LANE_DW-1:0] data3_q;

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
      data3_q <= data_d;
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

  // the word address field is 5 bits: the buffer index, zero-extended
  always @(*) begin
    base2    = q2_q[SW-1:0] << clog2;
    ce_slice = {SW{1'b0}};
    ue_slice = {SW{1'b0}};
    ce_k     = 2'd0;
    ue_k     = 2'd0;
    for (j5 = C - 1; j5 >= 0; j5 = j5 - 1) begin
      if (ce_lane[j5]) begin
        ce_slice = base2 | j5[SW-1:0];
        ce_k     = ce_qtr[2*j5+:2];
      end
      if (ue_lane[j5]) begin
        ue_slice = base2 | j5[SW-1:0];
        ue_k     = ue_qtr[2*j5+:2];
      end
    end
    ce_sel = {ce_slice, 1'b0, r2_q, ce_k, {(5 - PW) {1'b0}}, p2_q};
    ue_sel = {ue_slice, 1'b0, r2_q, ue_k, {(5 - PW) {1'b0}}, p2_q};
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
