// ----------------------------------------------------------------------------
// lsn_npu_qch_chk: qactive against APB transfers at the pins of lsn_npu, on
// clk_bus, so that it holds with clk_core stopped.
//
// qactive is high while an APB transfer is in progress (integration page,
// Q-channel). The APB crossing's activity flop registers PSEL (common cells
// page, lsn_apb_cdc), so qactive is high at every clk_bus edge from the cycle
// after a transfer's setup cycle up to and including its PREADY cycle: in
// each cycle with PSEL high that follows a cycle with PSEL high whose
// transfer did not complete. A cycle is checked when the edge that ended the
// cycle before it is the fourth clk_bus edge after rst_bus_n rose or later
// (the bus reset synchronizer releases at the second edge, or the third).
// qactive is never X or Z once a reset has been applied.
// Only the pins are used: no hierarchy inside a partition (a partition's
// netlist may be in place). At the end of the simulation the checker reports,
// for the transfers that began with qactive low, how many bus cycles after
// the setup cycle qactive was first high.
// ----------------------------------------------------------------------------
module lsn_npu_qch_chk (
    input logic clk_bus,
    input logic rst_bus_n,
    // APB4 target pins
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    // Q-channel
    input logic qactive
);

  localparam logic [2:0] ARM_EDGES = 3'd4;  // bus reset synchronizer release, worst case

  logic       rst_seen_q = 1'b0;  // a reset was applied (the pin starts high)
  logic [2:0] arm_q;  // clk_bus edges since rst_bus_n rose, saturating
  logic       open_q;  // the last cycle had PSEL high and its transfer did not complete
  logic [7:0] xfer_q;  // cycles since the setup cycle of the open transfer, saturating
  logic       low_q;  // qactive has not been high since that setup cycle
  int         n_low;
  int         n_high;
  int         lat_min;
  int         lat_max;

  wire        armed = rst_seen_q && (arm_q == ARM_EDGES);
  wire        done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire        setup = s_apb_psel && !open_q;
  wire        in_xfer = armed && open_q && s_apb_psel;  // qactive must be high
  wire        qactive_known = !$isunknown(qactive);

  always_ff @(posedge clk_bus or negedge rst_bus_n) begin
    if (!rst_bus_n) begin
      rst_seen_q <= 1'b1;
      arm_q      <= '0;
      open_q     <= 1'b0;
    end else begin
      if (arm_q != ARM_EDGES) arm_q <= arm_q + 3'd1;
      open_q <= s_apb_psel && !done;
    end
  end

  // Cycle count within a transfer and the first cycle with qactive high, for
  // the message and the report. Values read here are those before the edge.
  always_ff @(posedge clk_bus or negedge rst_bus_n) begin
    if (!rst_bus_n) begin
      xfer_q <= '0;
      low_q  <= 1'b0;
    end else begin
      if (in_xfer) begin
        a_qactive_in_transfer :
        assert (qactive === 1'b1)
        else
          $error(
              "lsn_npu_qch_chk: qactive low in an APB transfer, %0d bus cycle(s) %s",
              xfer_q,
              "after its setup cycle"
          );
      end
      if (armed && setup) begin
        xfer_q <= 8'd1;
        low_q  <= (qactive !== 1'b1);
        if (qactive === 1'b1) n_high <= n_high + 1;
      end else if (open_q && s_apb_psel) begin
        if (xfer_q != 8'hff) xfer_q <= xfer_q + 8'd1;
        if (low_q && qactive === 1'b1) begin
          low_q   <= 1'b0;
          n_low   <= n_low + 1;
          lat_min <= (n_low == 0 || int'(xfer_q) < lat_min) ? int'(xfer_q) : lat_min;
          lat_max <= (int'(xfer_q) > lat_max) ? int'(xfer_q) : lat_max;
        end
      end
    end
  end

  initial begin
    n_low   = 0;
    n_high  = 0;
    lat_min = 0;
    lat_max = 0;
  end

  final begin
    $display("[lsn_npu_qch_chk] APB transfers: %0d with qactive high at the setup cycle, %0d %s",
             n_high, n_low, "with it low there and high later in the transfer");
    if (n_low != 0) begin
      $display("[lsn_npu_qch_chk] %s %0d to %0d bus cycle(s) after the setup cycle",
               "qactive first high", lat_min, lat_max);
    end
  end

  a_qactive_known :
  assert property (@(posedge clk_bus) disable iff (!rst_seen_q || !rst_bus_n) qactive_known)
  else $error("lsn_npu_qch_chk: qactive X or Z after reset");

endmodule

bind lsn_npu lsn_npu_qch_chk u_lsn_npu_qch_chk (
    .clk_bus      (clk_bus),
    .rst_bus_n    (rst_bus_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready (s_apb_pready),
    .qactive      (qactive)
);
