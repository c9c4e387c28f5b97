// ----------------------------------------------------------------------------
// lsn_pre_lanesel: PRE lane select of the column read (stage s4) and the
// column-buffer SEC-DED events.
//
// Function: carries the unit's tag from s0 and its group, row and buffer
//           from the read command (s1) along the column read. In s4 lane j
//           (j < K) takes the decoded values of slice (q << CLUSTER_LOG2) + j
//           (q = g, or g >> 1 in INT8 mode), lanes j >= K zero; registered
//           for the reduction tree. The slices' decoder flags of s4 give
//           one corrected and one uncorrectable flag per cycle with the
//           address {slice, 0, 4r + k, t, 00, buffer} of the first failing
//           word (slice, then decoder ascending), combinational, for the
//           merge register of lsn_pre_red.
// Latency:  iss_* in s0 -> out_* in s5 (five flops); flags of s4 -> ce_*
//           and ue_* in the same cycle.
// Handshakes: none; a pipelined valid. flush drops the units in flight and
//           their flags.
// ----------------------------------------------------------------------------
module lsn_pre_lanesel #(
    parameter integer C     = `LSN_NUM_SLICES,
    parameter integer GW    = $clog2(C) + 1,    // unit-group index width
    parameter integer PW    = 2,                // column-buffer pointer width
    parameter integer TAG_W = 8,
    parameter integer EA_W  = 9 + $clog2(C)     // event address width
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire [        1:0] clog2,      // CLUSTER_LOG2
    input  wire               int8,       // INT8 mode (static during a layer)
    // unit issued in s0
    input  wire               iss_valid,
    input  wire [  TAG_W-1:0] iss_tag,
    // its read command (s1)
    input  wire               rc_valid,
    input  wire [     GW-1:0] rc_g,
    input  wire               rc_row,
    input  wire [     PW-1:0] rc_ptr,
    // decoded values and flags of every slice (s4, from the slices' flops)
    input  wire [C*16*32-1:0] col_data,   // slice s value v: bits 512s+32v+31..
    input  wire [    C*4-1:0] col_ce,     // slice s decoder d: bit 4s+d
    input  wire [    C*4-1:0] col_ue,
    // lane data to the reduction tree (s5)
    output wire               out_valid,
    output wire [C*16*32-1:0] out_data,   // lane j value v: bits 512j+32v+31..
    output wire [  TAG_W-1:0] out_tag,
    // column-buffer SEC-DED flags of this cycle (s4), combinational
    output wire               ce_ev,
    output wire [   EA_W-1:0] ce_addr,
    output wire               ue_ev,
    output wire [   EA_W-1:0] ue_addr,
    output wire               busy        // a unit in s1..s5
);

  localparam integer SW = $clog2(C);  // slice index width
  localparam integer LANE_W = 16 * 32;  // 16 values of one lane
  localparam integer MW = GW + 1 + PW;  // {g, row, buffer}

  generate
    if (C < 2 || C > 8 || (C & (C - 1)) != 0) begin : g_bad_c
      $error("lsn_pre_lanesel: C must be 2, 4 or 8");
    end
    if (GW != SW + 1 || PW < 1 || PW > 3 || EA_W != 9 + SW) begin : g_bad_w
      $error("lsn_pre_lanesel: GW, PW or EA_W out of range");
    end
  endgenerate

  // ------------------------------------------------------------ tag and command pipeline
  reg [TAG_W-1:0] tag1_q;
  reg [TAG_W-1:0] tag2_q;
  reg [TAG_W-1:0] tag3_q;
  reg [TAG_W-1:0] tag4_q;
  reg [   MW-1:0] m2_q;
  reg [   MW-1:0] m3_q;
  reg [   MW-1:0] m4_q;
  reg             v2_q;
  reg             v3_q;
  reg             v4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
    end else begin
      v2_q <= rc_valid && !flush;
      v3_q <= v2_q && !flush;
      v4_q <= v3_q && !flush;
    end
  end

  always @(posedge clk) begin
    if (iss_valid) begin
      tag1_q <= iss_tag;
    end
    if (rc_valid) begin
      tag2_q <= tag1_q;
      m2_q   <= {rc_g, rc_row, rc_ptr};
    end
    if (v2_q) begin
      tag3_q <= tag2_q;
      m3_q   <= m2_q;
    end
    if (v3_q) begin
      tag4_q <= tag3_q;
      m4_q   <= m3_q;
    end
  end

  wire    [      GW-1:0] g4 = m4_q[1+PW+:GW];
  wire                   r4 = m4_q[PW];
  wire    [      PW-1:0] p4 = m4_q[PW-1:0];

  // ------------------------------------------------------------ s4: lane select
  reg     [      SW-1:0] base4;
  reg     [       C-1:0] lane_en;
  reg     [C*LANE_W-1:0] lane_d;
  integer                j1;
  integer                s1;

  // first slice of the group and the lanes of the cluster (j < K); lane j
  // reads slice base4 + j (j < K, so OR equals add)
  always @(*) begin
    base4  = (int8 ? g4[SW:1] : g4[SW-1:0]) << clog2;
    lane_d = {C * LANE_W{1'b0}};
    for (j1 = 0; j1 < C; j1 = j1 + 1) begin
      lane_en[j1] = ((j1 >> clog2) == 0);
      for (s1 = 0; s1 < C; s1 = s1 + 1) begin
        if (lane_en[j1] && (s1[SW-1:0] == (base4 | j1[SW-1:0]))) begin
          lane_d[j1*LANE_W+:LANE_W] = col_data[s1*LANE_W+:LANE_W];
        end
      end
    end
  end

  reg                v5_q;
  reg [   TAG_W-1:0] tag5_q;
  reg [C*LANE_W-1:0] data5_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v5_q <= 1'b0;
    end else begin
      v5_q <= v4_q && !flush;
    end
  end

  always @(posedge clk) begin
    if (v4_q) begin
      tag5_q  <= tag4_q;
      data5_q <= lane_d;
    end
  end

  // ------------------------------------------------------------ events
  // only the slices of the unit's cluster read and report, so the lowest
  // reporting slice is the lowest lane
  wire    [C*4-1:0] ce_vec = col_ce & {C * 4{!flush}};
  wire    [C*4-1:0] ue_vec = col_ue & {C * 4{!flush}};
  reg     [ SW-1:0] ce_slice;
  reg     [ SW-1:0] ue_slice;
  reg     [    1:0] ce_d;  // first failing decoder of the slice
  reg     [    1:0] ue_d;
  reg     [    1:0] ce_k;
  reg     [    1:0] ue_k;
  integer           s5;

  // lowest set bit of the three low flags; 3 when only bit 3 (or none) is set
  function [1:0] first_of4;
    input [2:0] v;
    begin
      first_of4 = v[0] ? 2'd0 : v[1] ? 2'd1 : v[2] ? 2'd2 : 2'd3;
    end
  endfunction

  always @(*) begin
    ce_slice = {SW{1'b0}};
    ue_slice = {SW{1'b0}};
    ce_d     = 2'd0;
    ue_d     = 2'd0;
    for (s5 = C - 1; s5 >= 0; s5 = s5 - 1) begin
      if (|ce_vec[4*s5+:4]) begin
        ce_slice = s5[SW-1:0];
        ce_d     = first_of4(ce_vec[4*s5+:3]);
      end
      if (|ue_vec[4*s5+:4]) begin
        ue_slice = s5[SW-1:0];
        ue_d     = first_of4(ue_vec[4*s5+:3]);
      end
    end
    ce_k = int8 ? {g4[0], ce_d[0]} : ce_d;
    ue_k = int8 ? {g4[0], ue_d[0]} : ue_d;
  end

  // the word address field is 5 bits: the buffer index, zero-extended, plus
  // 16 for a set-1 RAM; RAM field {r, k} of the decoder's RAM
  assign ce_ev     = |ce_vec;
  assign ue_ev     = |ue_vec;
  assign ce_addr   = {ce_slice, 1'b0, r4, ce_k, int8 && ce_d[1], {(4 - PW) {1'b0}}, p4};
  assign ue_addr   = {ue_slice, 1'b0, r4, ue_k, int8 && ue_d[1], {(4 - PW) {1'b0}}, p4};

  assign out_valid = v5_q;
  assign out_data  = data5_q;
  assign out_tag   = tag5_q;
  assign busy      = rc_valid || v2_q || v3_q || v4_q || v5_q;

endmodule
