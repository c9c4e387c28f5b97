// ----------------------------------------------------------------------------
// lsn_pre_rescale: PRE rounding shift, saturation and ReLU.
//
// Function: per value a (the biased sum, lsn_pre_biasadd), in three
//           registered stages:
//             1. a registered, no logic (the receiving register of the
//                unit link from the reduction partition: the value arrives
//                late from the other partition's flop, partitions page)
//             2. t = a + 2^(SHIFT-1) if SHIFT > 0     exact, 33 bits
//             3. t >>> SHIFT, saturate to int16 (INT8 mode: to
//                [-128, 127], sign-extended to 16 bits), ReLU
// Latency:  3 cycles, no stall. An opaque TAG_W-bit tag travels along;
//           s1_* show the unit of stage 1 (for the pool-state read) and
//           s2_valid that of stage 2 (a unit leaves in the next cycle).
// ----------------------------------------------------------------------------
module lsn_pre_rescale #(
    parameter integer TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,        // drop the units in flight
    // layer configuration
    input  wire [      4:0] shift,
    input  wire             relu,
    input  wire             int8,       // saturate to the INT8 range
    // biased cluster sums (from the other partition's flops)
    input  wire             in_valid,
    input  wire [16*32-1:0] in_acc,
    input  wire [TAG_W-1:0] in_tag,
    // rescaled values
    output wire             out_valid,
    output wire [16*16-1:0] out_val,
    output wire [TAG_W-1:0] out_tag,
    // units inside the pipeline
    output wire             s1_valid,
    output wire [TAG_W-1:0] s1_tag,
    output wire             s2_valid,
    output wire             busy        // a unit in flight
);

  localparam integer NV = 16;
  localparam integer VAL_W = 32;
  localparam integer RND_W = 33;  // value plus rounding constant, no wrap
  localparam integer PIX_W = 16;
  localparam signed [RND_W-1:0] PIX_MAX = 33'sd32767;
  localparam signed [RND_W-1:0] PIX_MIN = -33'sd32768;
  localparam signed [RND_W-1:0] PIX8_MAX = 33'sd127;
  localparam signed [RND_W-1:0] PIX8_MIN = -33'sd128;

  reg        [NV*VAL_W-1:0] acc_s1;
  reg        [NV*RND_W-1:0] rnd_s2;
  reg        [NV*PIX_W-1:0] act_s3;
  reg        [   TAG_W-1:0] tag_s1;
  reg        [   TAG_W-1:0] tag_s2;
  reg        [   TAG_W-1:0] tag_s3;
  reg                       valid_s1;
  reg                       valid_s2;
  reg                       valid_s3;
  reg        [   RND_W-1:0] rnd_const;
  reg        [NV*RND_W-1:0] rnd_d;
  reg        [NV*PIX_W-1:0] act_d;
  reg signed [   RND_W-1:0] shifted;
  reg signed [   RND_W-1:0] sat_max;
  reg signed [   RND_W-1:0] sat_min;

  integer                   i2;
  integer                   i3;

  // rounding constant 2^(SHIFT-1), zero for SHIFT = 0 (static per layer)
  always @(*) begin
    rnd_const = {{(RND_W - 1) {1'b0}}, 1'b1} << shift;
    rnd_const = rnd_const >> 1;
  end

  // stage 2: rounding add on the sign-extended value
  always @(*) begin
    for (i2 = 0; i2 < NV; i2 = i2 + 1) begin
      rnd_d[i2*RND_W+:RND_W] = {acc_s1[i2*VAL_W+VAL_W-1], acc_s1[i2*VAL_W+:VAL_W]} + rnd_const;
    end
  end

  // saturation bounds of the layer's pixel type (static per layer)
  always @(*) begin
    sat_max = int8 ? PIX8_MAX : PIX_MAX;
    sat_min = int8 ? PIX8_MIN : PIX_MIN;
  end

  // stage 3: arithmetic shift, saturation, ReLU
  always @(*) begin
    for (i3 = 0; i3 < NV; i3 = i3 + 1) begin
      shifted = $signed(rnd_s2[i3*RND_W+:RND_W]) >>> shift;
      if (shifted > sat_max) begin
        act_d[i3*PIX_W+:PIX_W] = sat_max[PIX_W-1:0];
      end else if (shifted < sat_min) begin
        act_d[i3*PIX_W+:PIX_W] = sat_min[PIX_W-1:0];
      end else begin
        act_d[i3*PIX_W+:PIX_W] = shifted[PIX_W-1:0];
      end
      if (relu && act_d[i3*PIX_W+PIX_W-1]) begin
        act_d[i3*PIX_W+:PIX_W] = {PIX_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid && !clr;
      valid_s2 <= valid_s1 && !clr;
      valid_s3 <= valid_s2 && !clr;
    end
  end

  always @(posedge clk) begin
    // stage 1: the biased sums registered as they arrive
    if (in_valid) begin
      acc_s1 <= in_acc;
      tag_s1 <= in_tag;
    end
    if (valid_s1) begin
      rnd_s2 <= rnd_d;
      tag_s2 <= tag_s1;
    end
    if (valid_s2) begin
      act_s3 <= act_d;
      tag_s3 <= tag_s2;
    end
  end

  assign out_valid = valid_s3;
  assign out_val   = act_s3;
  assign out_tag   = tag_s3;
  assign s1_valid  = valid_s1;
  assign s1_tag    = tag_s1;
  assign s2_valid  = valid_s2;
  assign busy      = valid_s1 || valid_s2 || valid_s3;

endmodule
