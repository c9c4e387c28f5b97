// ----------------------------------------------------------------------------
// lsn_pre_biasadd: PRE bias add (stage s5+LV of the PRE page's pipeline).
//
// Function: per value a = sum + bias, modular int32 (one 32-bit add), for
//           the 16 values of a unit; the result, the unit's tag and its
//           valid are registered. The register is the unit link from PRE's
//           reduction partition to its activation partition (partitions
//           page, PRE side), so every output comes from a flop.
// Latency:  1 cycle, no stall (the scheduler reserved the chunk slot).
// Handshakes: none; a pipelined valid, dropped by clr (flush).
// ----------------------------------------------------------------------------
module lsn_pre_biasadd #(
    parameter integer TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,        // drop the unit in flight
    // cluster sums and the biases of the unit (same cycle)
    input  wire             in_valid,
    input  wire [16*32-1:0] in_sum,
    input  wire [16*32-1:0] in_bias,
    input  wire [TAG_W-1:0] in_tag,
    // biased sums (flops)
    output wire             out_valid,
    output wire [16*32-1:0] out_acc,
    output wire [TAG_W-1:0] out_tag
);

  localparam integer NV = 16;
  localparam integer VAL_W = 32;

  generate
    if (TAG_W < 1) begin : g_bad_tag
      $error("lsn_pre_biasadd: TAG_W must be at least 1");
    end
  endgenerate

  reg     [NV*VAL_W-1:0] acc_d;
  reg     [NV*VAL_W-1:0] acc_q;
  reg     [   TAG_W-1:0] tag_q;
  reg                    valid_q;
  integer                i;

  // modular int32 add of sum and bias
  always @(*) begin
    for (i = 0; i < NV; i = i + 1) begin
      acc_d[i*VAL_W+:VAL_W] = in_sum[i*VAL_W+:VAL_W] + in_bias[i*VAL_W+:VAL_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid && !clr;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      acc_q <= acc_d;
      tag_q <= in_tag;
    end
  end

  assign out_valid = valid_q;
  assign out_acc   = acc_q;
  assign out_tag   = tag_q;

endmodule
