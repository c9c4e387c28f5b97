// ----------------------------------------------------------------------------
// DFFASRHQNx1_ASAP7_75t_R: simulation model of the ASAP7 flip-flop of that
// name (rising edge, asynchronous active-low reset and set, inverted output),
// written for this project from the cell's pin list, for the netlist smoke
// test (the platform's model is built on UDP tables, which Verilator does not
// run).
//
// Function: RESETN low -> Q = 0 (QN = 1); else SETN low -> Q = 1 (QN = 0);
//           else QN takes ~D at the rising CLK edge.
// Use:      gate-level simulation only; synthesis uses the library cell.
// ----------------------------------------------------------------------------
module DFFASRHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
