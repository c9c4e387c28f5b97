// ----------------------------------------------------------------------------
// lsn_idp_grpnx: the group order of a row FSM's stage F, from flops.
//
// Function: for the active group g (stage F's g_q) holds last = (g ==
//           ngrp_m1) and nx = the group after g (0 after ngrp_m1) as
//           registers, and gives nn, the group after nx. Stage F selects its
//           saved cursors with nx and nn; as registers they reach those
//           multiplexers and the lanes at the start of the cycle instead of
//           after a compare with ngrp_m1 and an increment.
// Latency:  the registers take the values of the group g_q holds from the
//           next edge: init (a clear or a launch, g_q back to 0) loads those
//           of group 0, sw (g_q takes nx) those of nx; in any other cycle
//           they are loaded from g_q itself, so they follow g_q and ngrp_m1
//           one cycle after any change that is neither (reset; ngrp_m1
//           changes only between layers, while no row FSM runs).
// Handshake: none.
// ----------------------------------------------------------------------------
module lsn_idp_grpnx (
    input  wire       clk,
    input  wire       rst_n,
    // control from stage F
    input  wire       init,     // clear or launch: g_q returns to group 0
    input  wire       sw,       // group switch: g_q takes nx
    input  wire [2:0] g_q,      // active group (stage F's register)
    // layer constant
    input  wire [2:0] ngrp_m1,
    // group order
    output wire       last,     // g_q is the last group
    output wire [2:0] nx,       // the group after g_q
    output wire [2:0] nn        // the group after nx
);

  reg       last_q;
  reg [2:0] nx_q;

  // the group after nx: from the register and the layer constant only
  assign nn = (nx_q == ngrp_m1) ? 3'd0 : nx_q + 3'd1;

  // reset: the values of g_q = 0 with ngrp_m1 = 0; any other ngrp_m1 is
  // taken in the first cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 1'b1;
      nx_q   <= 3'd0;
    end else if (init) begin
      last_q <= (ngrp_m1 == 3'd0);
      nx_q   <= (ngrp_m1 == 3'd0) ? 3'd0 : 3'd1;
    end else if (sw) begin
      last_q <= (nx_q == ngrp_m1);
      nx_q   <= nn;
    end else begin
      last_q <= (g_q == ngrp_m1);
      nx_q   <= (g_q == ngrp_m1) ? 3'd0 : g_q + 3'd1;
    end
  end

  assign last = last_q;
  assign nx   = nx_q;

endmodule
