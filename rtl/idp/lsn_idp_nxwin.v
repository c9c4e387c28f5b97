// ----------------------------------------------------------------------------
// lsn_idp_nxwin: next window of a row FSM's stage F (two lines, WN0/WN1).
//
// Function: holds the first two lines of the next group's cursor (line lw,
//           lw+1), taken from the next lane's FIFO head while a slot is free
//           at the start of the cycle (decided from flops). an0/an1 are the
//           contents after this cycle's fill; at a group switch stage F copies
//           them into its window and sw empties this one.
// Latency:  a head taken in cycle n is in an0/an1 from cycle n (same cycle)
//           and held in WN0/WN1 from cycle n+1.
// Handshake: nx_hd_pop only with nx_hd_valid, nx_hd_ok and a free slot.
// ----------------------------------------------------------------------------
module lsn_idp_nxwin (
    input  wire         clk,
    input  wire         rst_n,
    // control
    input  wire         clr,          // flush, pass start or launch: empty
    input  wire         sw,           // group switch: the window takes an0/an1
    // next lane's FIFO head
    input  wire         nx_hd_valid,
    input  wire [127:0] nx_hd_data,
    input  wire [  7:0] nx_hd_zero,
    input  wire         nx_hd_ok,     // the head may be taken (lane not restarting)
    output wire         nx_hd_pop,
    // contents after this cycle's fill
    output wire         an0_valid,
    output wire         an1_valid,
    output wire [127:0] an0_data,
    output wire [127:0] an1_data,
    output wire [  7:0] an0_zero,
    output wire [  7:0] an1_zero
);

  reg  [127:0] wn0_q;
  reg  [127:0] wn1_q;
  reg  [  7:0] zn0_q;
  reg  [  7:0] zn1_q;
  reg          wn0v_q;
  reg          wn1v_q;

  wire         fill;

  // WN0 fills first; nothing leaves WN0 before a switch empties both
  assign fill      = nx_hd_valid & nx_hd_ok & ~(wn0v_q & wn1v_q) & ~clr;
  assign nx_hd_pop = fill;
  assign an0_valid = wn0v_q | fill;
  assign an1_valid = wn1v_q | (fill & wn0v_q);
  assign an0_data  = wn0v_q ? wn0_q : nx_hd_data;
  assign an1_data  = wn1v_q ? wn1_q : nx_hd_data;
  assign an0_zero  = wn0v_q ? zn0_q : nx_hd_zero;
  assign an1_zero  = wn1v_q ? zn1_q : nx_hd_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wn0v_q <= 1'b0;
      wn1v_q <= 1'b0;
    end else if (clr || sw) begin
      wn0v_q <= 1'b0;
      wn1v_q <= 1'b0;
    end else begin
      wn0v_q <= an0_valid;
      wn1v_q <= an1_valid;
    end
  end

  always @(posedge clk) begin
    if (fill && !wn0v_q) begin
      wn0_q <= nx_hd_data;
      zn0_q <= nx_hd_zero;
    end
    if (fill && wn0v_q) begin
      wn1_q <= nx_hd_data;
      zn1_q <= nx_hd_zero;
    end
  end

endmodule
