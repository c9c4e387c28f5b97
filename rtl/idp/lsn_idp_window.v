// ----------------------------------------------------------------------------
// lsn_idp_window: the two-line window {W1, W0} of stage F of a row FSM.
//
// Function: holds the lines lw and lw+1 of the active cursor with their zero
//           flags; takes the active lane's FIFO head when a slot is free at
//           the start of the cycle (hd_pop from flops), shifts W1 into W0 on
//           the decision's shift, and at a group switch copies the next
//           window (lsn_idp_nxwin) in. Picks the EMIT values at the cursor:
//           words p and p+1 (INT16), or the bytes 2p+h and 2p+h+1,
//           sign-extended to 16 bits (INT8).
// Latency:  registers change at the edge; v0/v1 are combinational on flops
//           (the window and the cursor's p and h).
// Handshake: hd_pop only with hd_valid and a free slot; never in a launch or
//           clear cycle. See the IDP manager page, sections Fetch lanes and
//           INT8 values.
// ----------------------------------------------------------------------------
module lsn_idp_window (
    input  wire         clk,
    input  wire         rst_n,
    // control from stage F
    input  wire         clr,        // flush or pass start
    input  wire         launch_go,  // a stripe starts: the window empties
    input  wire         sw,         // group switch at this edge: copy the next window
    input  wire         shift,      // the cursor leaves W0 at this edge
    input  wire         int8,       // INT8 layer: values are bytes
    input  wire [  2:0] p,          // cursor word pointer (registered)
    input  wire         h,          // cursor byte half (registered, INT8)
    // line FIFO head of the active lane
    input  wire         hd_valid,
    input  wire [127:0] hd_data,
    input  wire [  7:0] hd_zero,
    output wire         hd_pop,
    // next window, after this cycle's fill
    input  wire         an0_valid,
    input  wire         an1_valid,
    input  wire [127:0] an0_data,
    input  wire [127:0] an1_data,
    input  wire [  7:0] an0_zero,
    input  wire [  7:0] an1_zero,
    // window state
    output wire         w0_valid,
    output wire         w1_valid,
    output wire [127:0] w0,
    output wire [  7:0] z0,         // zero flag per word of W0
    // values at the cursor
    output wire [ 15:0] v0,
    output wire [ 15:0] v1
);

  reg  [127:0] w0_q;
  reg  [127:0] w1_q;
  reg  [  7:0] z0_q;
  reg  [  7:0] z1_q;
  reg          w0v_q;
  reg          w1v_q;

  // A line leaves the active lane's FIFO head when a window slot is free at
  // the start of the cycle; it goes to W0 if W0 is empty after this cycle's
  // shift, else to W1. A launch or clr empties the window (the lanes restart
  // with the launch). A switch copies the next window (the next cursor's
  // lines lw, lw+1) into it: the switch only selects register inputs and
  // pops no FIFO; the line the active lane's head gave in that cycle is
  // dropped with its lane (restarted next).
  wire         aft_w0v;  // after the shift, before the fill
  wire         aft_w1v;
  wire         fill0;
  wire         fill1;
  assign hd_pop  = hd_valid & ~(w0v_q & w1v_q) & ~launch_go & ~clr;
  assign aft_w0v = shift ? w1v_q : w0v_q;
  assign aft_w1v = shift ? 1'b0 : w1v_q;
  assign fill0   = hd_pop & ~aft_w0v;
  assign fill1   = hd_pop & aft_w0v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0v_q <= 1'b0;
      w1v_q <= 1'b0;
    end else if (clr || launch_go) begin
      w0v_q <= 1'b0;
      w1v_q <= 1'b0;
    end else if (sw) begin
      w0v_q <= an0_valid;
      w1v_q <= an1_valid;
    end else begin
      w0v_q <= aft_w0v | fill0;
      w1v_q <= aft_w1v | fill1;
    end
  end

  always @(posedge clk) begin
    if (sw) begin
      w0_q <= an0_data;
      z0_q <= an0_zero;
    end else if (fill0) begin
      w0_q <= hd_data;
      z0_q <= hd_zero;
    end else if (shift) begin
      w0_q <= w1_q;
      z0_q <= z1_q;
    end
    if (sw) begin
      w1_q <= an1_data;
      z1_q <= an1_zero;
    end else if (fill1) begin
      w1_q <= hd_data;
      z1_q <= hd_zero;
    end
  end

  // ------------------------------------------------------------ values
  // Words p and p+1 of the window; INT8 takes byte h of word p and the byte
  // after it (the high byte of word p, or with h the low byte of word p+1).
  wire [255:0] win = {w1_q, w0_q};
  wire [  3:0] p1 = {1'b0, p} + 4'd1;
  wire [ 15:0] wp0 = win[{1'b0, p}*16+:16];
  wire [ 15:0] wp1 = win[p1*16+:16];
  wire [  7:0] b0 = h ? wp0[15:8] : wp0[7:0];
  wire [  7:0] b1 = h ? wp1[7:0] : wp0[15:8];

  assign v0       = int8 ? {{8{b0[7]}}, b0} : wp0;
  assign v1       = int8 ? {{8{b1[7]}}, b1} : wp1;
  assign w0_valid = w0v_q;
  assign w1_valid = w1v_q;
  assign w0       = w0_q;
  assign z0       = z0_q;

endmodule
