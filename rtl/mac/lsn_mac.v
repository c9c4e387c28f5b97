// ----------------------------------------------------------------------------
// lsn_mac: one MAC block: two-stage signed 16x16 multiplier, two sets of
// 2*LSN_MAX_K 32-bit accumulators addressed by (output row, slot), column
// hand-off. INT16: one product a cycle into set 0. INT8 (in_int8): the two
// 16x8 partial-product halves are the products of the pixel with the two
// weights of the bank word, accumulated into set 0 (low byte) and set 1.
//
// Pipeline: operand isolation (in_wnz low or no product holds the
//           multiplier's operands), M1 two 16x8 partial products (_s1), M2
//           one 32-bit add (INT16) or two sign extensions (INT8) (_s2), M3
//           modular accumulate into both sets and hand-off read of both
//           rows of hand_slot (hand_* registers).
// Latency:  in_* in cycle n; the sum holds the product at the end of n+2;
//           hand_valid and hand_data are valid in cycle n+3, one cycle.
// Hand-off: returns the sums before this cycle's product and marks the slot
//           empty in both rows and sets; a product in the same M3 cycle to
//           a handed-off slot starts from the product alone.
// Handshake: none; every input is sampled each cycle (no back-pressure).
// flush:    marks every slot empty and drops the pipeline and hand_valid.
// ----------------------------------------------------------------------------
module lsn_mac (
    // clock, reset, abort
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,
    // layer mode, stable while the pipeline holds work
    input  wire         in_int8,
    // aligned broadcast and weight
    input  wire         in_mac,        // a product this cycle
    input  wire [ 15:0] in_value,      // pixel, signed
    input  wire [ 15:0] in_weight,     // bank word: one weight, or {map 2j+1, map 2j}
    input  wire         in_wnz,        // bank word's codeword not all-zero (low: word 0)
    input  wire         in_orow,       // output row of the pair
    input  wire [  2:0] in_slot,       // accumulator slot
    input  wire         in_hand,       // hand off both rows of in_hand_slot
    input  wire [  2:0] in_hand_slot,
    // column hand-off to PRE
    output wire         hand_valid,
    output wire [127:0] hand_data      // {set 1 row 1, set 1 row 0, set 0 row 1, set 0 row 0}
);

  `include "lsn_defs.vh"

  localparam integer NSLOT = LSN_MAX_K;  // slots per output row
  localparam integer ACC_W = 32;
  localparam integer PP_W = 24;  // 16 x 8 partial product

  generate
    if (LSN_HAND_W != 4 * ACC_W) begin : g_bad_hand
      $error("lsn_mac: LSN_HAND_W is not two sets of two int32 rows");
    end
  endgenerate

  // ------------------------------------------------------------------ operand isolation
  // The multiplier's operands change only with a product whose bank word has
  // a non-zero codeword (in_wnz, a flop of the bank, so the select settles
  // while the bank's ECC decode is still under way); otherwise they show the
  // hold registers, i.e. the operands of the last such product. A product
  // with in_wnz low is dropped (mac_s1 low): its word is zero, and adding
  // zero would leave every sum as it is. A zero word read with a bit error
  // has in_wnz high and is multiplied as its corrected value, zero.
  wire        mul_go;
  wire [15:0] op_a;
  wire [15:0] op_b;
  reg  [15:0] op_a_q;
  reg  [15:0] op_b_q;

  assign mul_go = in_mac & in_wnz;
  assign op_a   = mul_go ? in_value : op_a_q;
  assign op_b   = mul_go ? in_weight : op_b_q;

  always @(posedge clk) begin
    if (mul_go) begin
      op_a_q <= in_value;
      op_b_q <= in_weight;
    end
  end

  // ------------------------------------------------------------------ M1
  reg                    mac_s1;
  reg                    hand_s1;
  reg                    orow_s1;
  reg         [     2:0] slot_s1;
  reg         [     2:0] hslot_s1;
  reg         [PP_W-1:0] pp_hi_s1;  // a * b[15:8], signed
  reg         [PP_W-1:0] pp_lo_s1;  // a * b[7:0]: INT16 b low byte unsigned, INT8 signed

  wire signed [    15:0] mul_a;
  wire signed [     7:0] mul_b_hi;
  wire signed [     8:0] mul_b_lo;  // low byte, sign bit only in INT8 mode
  wire signed [PP_W-1:0] pp_hi_d;
  wire signed [PP_W-1:0] pp_lo_d;

  assign mul_a    = op_a;
  assign mul_b_hi = op_b[15:8];
  assign mul_b_lo = {in_int8 & op_b[7], op_b[7:0]};
  assign pp_hi_d  = mul_a * mul_b_hi;
  assign pp_lo_d  = mul_a * mul_b_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_s1  <= 1'b0;
      hand_s1 <= 1'b0;
    end else begin
      mac_s1  <= mul_go & ~flush;
      hand_s1 <= in_hand & ~flush;
    end
  end

  always @(posedge clk) begin
    orow_s1  <= in_orow;
    slot_s1  <= in_slot;
    hslot_s1 <= in_hand_slot;
    if (mul_go) begin
      pp_hi_s1 <= pp_hi_d;
      pp_lo_s1 <= pp_lo_d;
    end
  end

  // ------------------------------------------------------------------ M2
  reg              mac_s2;
  reg              hand_s2;
  reg              orow_s2;
  reg  [      2:0] slot_s2;
  reg  [      2:0] hslot_s2;
  reg  [ACC_W-1:0] prod0_s2;  // set 0: the INT16 product, or the INT8 low-byte product
  reg  [ACC_W-1:0] prod1_s2;  // set 1: the INT8 high-byte product
  wire [ACC_W-1:0] pp_lo_ext;
  wire [ACC_W-1:0] pp_hi_ext;
  wire [ACC_W-1:0] prod16_d;
  wire [ACC_W-1:0] prod0_d;

  assign pp_lo_ext = {{(ACC_W - PP_W) {pp_lo_s1[PP_W-1]}}, pp_lo_s1};
  assign pp_hi_ext = {{(ACC_W - PP_W) {pp_hi_s1[PP_W-1]}}, pp_hi_s1};
  // (a * b_hi) * 256 + a * b_lo; |a * b_hi * 256| <= 2^30 fits 32 bits
  assign prod16_d  = {pp_hi_s1, 8'd0} + pp_lo_ext;
  assign prod0_d   = in_int8 ? pp_lo_ext : prod16_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_s2  <= 1'b0;
      hand_s2 <= 1'b0;
    end else begin
      mac_s2  <= mac_s1 & ~flush;
      hand_s2 <= hand_s1 & ~flush;
    end
  end

  always @(posedge clk) begin
    orow_s2  <= orow_s1;
    slot_s2  <= slot_s1;
    hslot_s2 <= hslot_s1;
    if (mac_s1) begin
      prod0_s2 <= prod0_d;
    end
    if (mac_s1 && in_int8) begin
      prod1_s2 <= pp_hi_ext;
    end
  end

  // ------------------------------------------------------------------ M3
  // set 0: acc0 (row 0), acc1 (row 1); set 1: acc2 (row 0), acc3 (row 1)
  reg  [ACC_W-1:0] acc0_q                                                      [0:NSLOT-1];
  reg  [ACC_W-1:0] acc1_q                                                      [0:NSLOT-1];
  reg  [ACC_W-1:0] acc2_q                                                      [0:NSLOT-1];
  reg  [ACC_W-1:0] acc3_q                                                      [0:NSLOT-1];
  reg  [NSLOT-1:0] zf0_q;  // slot holds nothing
  reg  [NSLOT-1:0] zf1_q;
  reg  [NSLOT-1:0] zf2_q;
  reg  [NSLOT-1:0] zf3_q;
  reg  [NSLOT-1:0] zf0_d;
  reg  [NSLOT-1:0] zf1_d;
  reg  [NSLOT-1:0] zf2_d;
  reg  [NSLOT-1:0] zf3_d;
  reg              hand_valid_q;
  reg  [ACC_W-1:0] hand_s0r0_q;
  reg  [ACC_W-1:0] hand_s0r1_q;
  reg  [ACC_W-1:0] hand_s1r0_q;
  reg  [ACC_W-1:0] hand_s1r1_q;

  wire             mac1_s2;  // a set-1 product in M3 (INT8)
  wire             hand_hit;  // the product's slot is handed off in this cycle
  wire [ACC_W-1:0] acc_rd0;  // set-0 accumulator addressed by the product
  wire [ACC_W-1:0] acc_rd1;  // set-1 accumulator addressed by the product
  wire             acc_empty0;  // it starts from zero
  wire             acc_empty1;
  wire [ACC_W-1:0] acc_sum0;
  wire [ACC_W-1:0] acc_sum1;
  wire [ACC_W-1:0] hand_rd0;
  wire [ACC_W-1:0] hand_rd1;
  wire [ACC_W-1:0] hand_rd2;
  wire [ACC_W-1:0] hand_rd3;

  assign mac1_s2 = mac_s2 & in_int8;
  assign hand_hit = hand_s2 & (hslot_s2 == slot_s2);
  assign acc_rd0 = orow_s2 ? acc1_q[slot_s2] : acc0_q[slot_s2];
  assign acc_rd1 = orow_s2 ? acc3_q[slot_s2] : acc2_q[slot_s2];
  assign acc_empty0 = (orow_s2 ? zf1_q[slot_s2] : zf0_q[slot_s2]) | hand_hit;
  assign acc_empty1 = (orow_s2 ? zf3_q[slot_s2] : zf2_q[slot_s2]) | hand_hit;
  assign acc_sum0 = (acc_empty0 ? {ACC_W{1'b0}} : acc_rd0) + prod0_s2;
  assign acc_sum1 = (acc_empty1 ? {ACC_W{1'b0}} : acc_rd1) + prod1_s2;
  assign hand_rd0 = zf0_q[hslot_s2] ? {ACC_W{1'b0}} : acc0_q[hslot_s2];
  assign hand_rd1 = zf1_q[hslot_s2] ? {ACC_W{1'b0}} : acc1_q[hslot_s2];
  // set 1 hands off zero in INT16 mode
  assign hand_rd2 = (zf2_q[hslot_s2] | ~in_int8) ? {ACC_W{1'b0}} : acc2_q[hslot_s2];
  assign hand_rd3 = (zf3_q[hslot_s2] | ~in_int8) ? {ACC_W{1'b0}} : acc3_q[hslot_s2];

  // zero flags, set 0: a hand-off empties its slot pair, a product fills its slot
  always @(*) begin
    zf0_d = zf0_q;
    zf1_d = zf1_q;
    if (flush) begin
      zf0_d = {NSLOT{1'b1}};
      zf1_d = {NSLOT{1'b1}};
    end else begin
      if (hand_s2) begin
        zf0_d[hslot_s2] = 1'b1;
        zf1_d[hslot_s2] = 1'b1;
      end
      if (mac_s2 && !orow_s2) begin
        zf0_d[slot_s2] = 1'b0;
      end
      if (mac_s2 && orow_s2) begin
        zf1_d[slot_s2] = 1'b0;
      end
    end
  end

  // zero flags, set 1: the same rules, used in INT8 mode only
  always @(*) begin
    zf2_d = zf2_q;
    zf3_d = zf3_q;
    if (flush) begin
      zf2_d = {NSLOT{1'b1}};
      zf3_d = {NSLOT{1'b1}};
    end else begin
      if (hand_s2) begin
        zf2_d[hslot_s2] = 1'b1;
        zf3_d[hslot_s2] = 1'b1;
      end
      if (mac1_s2 && !orow_s2) begin
        zf2_d[slot_s2] = 1'b0;
      end
      if (mac1_s2 && orow_s2) begin
        zf3_d[slot_s2] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zf0_q        <= {NSLOT{1'b1}};
      zf1_q        <= {NSLOT{1'b1}};
      hand_valid_q <= 1'b0;
    end else begin
      zf0_q        <= zf0_d;
      zf1_q        <= zf1_d;
      hand_valid_q <= hand_s2 & ~flush;
    end
  end

  // set 1 holds still in INT16 mode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zf2_q <= {NSLOT{1'b1}};
      zf3_q <= {NSLOT{1'b1}};
    end else if (flush || in_int8) begin
      zf2_q <= zf2_d;
      zf3_q <= zf3_d;
    end
  end

  always @(posedge clk) begin
    if (mac_s2 && !orow_s2) begin
      acc0_q[slot_s2] <= acc_sum0;
    end
    if (mac_s2 && orow_s2) begin
      acc1_q[slot_s2] <= acc_sum0;
    end
    if (mac1_s2 && !orow_s2) begin
      acc2_q[slot_s2] <= acc_sum1;
    end
    if (mac1_s2 && orow_s2) begin
      acc3_q[slot_s2] <= acc_sum1;
    end
  end

  always @(posedge clk) begin
    if (hand_s2) begin
      hand_s0r0_q <= hand_rd0;
      hand_s0r1_q <= hand_rd1;
      hand_s1r0_q <= hand_rd2;
      hand_s1r1_q <= hand_rd3;
    end
  end

  assign hand_valid = hand_valid_q;
  assign hand_data  = {hand_s1r1_q, hand_s1r0_q, hand_s0r1_q, hand_s0r0_q};

endmodule
