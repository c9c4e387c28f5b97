// ----------------------------------------------------------------------------
// DFFHQx4_ASAP7_75t_R: simulation model of the ASAP7 flip-flop of that name
// (rising edge, no reset, true output), written for this project from the
// cell's pin list, for the netlist smoke test (the platform's model is built
// on UDP tables, which Verilator does not run).
//
// Function: Q takes D at the rising CLK edge.
// Use:      gate-level simulation only; synthesis uses the library cell.
// ----------------------------------------------------------------------------
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
