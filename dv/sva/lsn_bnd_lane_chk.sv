// ----------------------------------------------------------------------------
// lsn_bnd_lane_chk: bound checker of the lane-link boundary cells.
//
// Written from the partitions page, sections "Clear windows", "Lane links"
// and "Boundary cell ports"; it sees the cell's ports only. One module serves
// both ends: SIDE 0 is bound to lsn_bnd_lane_tx (input side, NS = C slices),
// SIDE 1 to lsn_bnd_lane_rx (slice partition, NS = 1). The clear window is
// modelled from the ports: LSN_BND_CLR_LEN cycles from clr.
// Sender (K = 2^cluster_log2): a shadow credit counter per slice (full at
// reset and after the window, +1 per lx_credit, -1 per link entry) stays
// within 0..DEPTH; no link entry without a credit or in the window;
// sl_pop[s] is zero for s >= K and pops only a valid head; lane j pops
// exactly when its head is valid, every slice s with s mod K == j has a
// credit and no window is open; the popped entry is on lx_valid/lx_entry of
// exactly those slices in the next cycle; tx_idle = every counter full and no
// link entry.
// Receiver: a shadow occupancy never exceeds DEPTH; sl_valid shows a
// non-empty FIFO; lx_credit is the pop of the cycle before (none in the
// window); rx_idle = FIFO empty.
// Both: link outputs are known after reset and inactive during reset.
// ----------------------------------------------------------------------------
module lsn_bnd_lane_chk #(
    parameter int SIDE  = 0,
    parameter int NS    = 8,   // slices seen: C on the sender, 1 on the receiver
    parameter int EW    = 42,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic [      1:0] cluster_log2,  // SIDE 0 only
    // lane heads: alloc side (SIDE 0) or the slice controller side (SIDE 1)
    input logic [   NS-1:0] sl_valid,
    input logic [NS*EW-1:0] sl_entry,
    input logic [   NS-1:0] sl_pop,
    // lane links
    input logic [   NS-1:0] lx_valid,
    input logic [NS*EW-1:0] lx_entry,
    input logic [   NS-1:0] lx_credit,
    input logic             idle           // tx_idle or rx_idle
);
  `include "lsn_defs.vh"
  localparam int LEN = LSN_BND_CLR_LEN;

  // ------------------------------------------------------------ clear window
  int   clr_left;
  logic win;
  logic win_q;

  assign win = clr || (clr_left > 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_left <= 0;
      win_q    <= 1'b0;
    end else begin
      clr_left <= clr ? LEN - 1 : ((clr_left > 0) ? clr_left - 1 : 0);
      win_q    <= win;
    end
  end

  // ------------------------------------------------------------ both sides: reset and X
  // An asynchronous reset at time zero is only seen by the flops at the first clock edge:
  // the link outputs are checked during reset from the second edge of the reset on.
  logic in_rst_q = 1'b0;
  always_ff @(posedge clk) in_rst_q <= !rst_n;

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lx_valid, lx_credit, sl_valid, sl_pop, idle}
  ))
  else $error("lsn_bnd_lane: unknown control value after reset");

  if (SIDE == 0) begin : g_tx
    // ---------------------------------------------------------- sender
    int pend_q[NS];  // credits at the start of the cycle, before this cycle's
                     // link entry is subtracted
    int cnt[NS];  // credit counter this cycle
    int k;
    logic all_full;
    logic [NS-1:0] have;  // slice s has a credit this cycle
    logic [NS-1:0] lane_ok;  // lane j (< K): every slice of the lane has a credit
    logic [NS-1:0] own_pop;  // slice s: its lane (s mod K) pops this cycle
    logic [NS*EW-1:0] own_entry;  // slice s: its lane's head entry

    assign k = 1 << cluster_log2;
    for (genvar s = 0; s < NS; s++) begin : g_cnt
      assign cnt[s] = pend_q[s] - int'(lx_valid[s]);
      assign have[s] = (cnt[s] + int'(lx_credit[s])) >= 1;
      assign own_pop[s] = sl_pop[s&(k-1)];
      assign own_entry[s*EW+:EW] = sl_entry[(s&(k-1))*EW+:EW];
    end

    always_comb begin
      all_full = 1'b1;
      for (int s = 0; s < NS; s++) if (cnt[s] != DEPTH) all_full = 1'b0;
      for (int j = 0; j < NS; j++) begin
        lane_ok[j] = (j < k);
        for (int s = 0; s < NS; s++) if (((s & (k - 1)) == j) && !have[s]) lane_ok[j] = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < NS; s++) pend_q[s] <= DEPTH;
      end else begin
        for (int s = 0; s < NS; s++) pend_q[s] <= win ? DEPTH : cnt[s] + int'(lx_credit[s]);
      end
    end

    a_k_legal :
    assert property (@(posedge clk) disable iff (!rst_n) (|sl_valid) |-> k <= NS)
    else $error("lsn_bnd_lane_tx: cluster_log2 %0d gives K above C", cluster_log2);

    for (genvar s = 0; s < NS; s++) begin : g_a
      a_push_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          lx_valid[s] |-> !win_q && (pend_q[s] >= 1))
      else $error("lsn_bnd_lane_tx: link entry of slice %0d without a credit or in the window", s);

      a_credit_max :
      assert property (@(posedge clk) disable iff (!rst_n)
          !win |-> (cnt[s] + int'(lx_credit[s]) <= DEPTH))
      else $error("lsn_bnd_lane_tx: credits of slice %0d above DEPTH", s);

      a_cnt_range :
      assert property (@(posedge clk) disable iff (!rst_n) (cnt[s] >= 0) && (cnt[s] <= DEPTH))
      else $error("lsn_bnd_lane_tx: credit counter of slice %0d out of 0..DEPTH", s);

      a_pop_above_k :
      assert property (@(posedge clk) disable iff (!rst_n) (s >= k) |-> !sl_pop[s])
      else $error("lsn_bnd_lane_tx: sl_pop[%0d] with K = %0d", s, k);

      a_pop_valid :
      assert property (@(posedge clk) disable iff (!rst_n) sl_pop[s] |-> sl_valid[s])
      else $error("lsn_bnd_lane_tx: lane %0d popped without a valid head", s);

      a_pop_rule :
      assert property (@(posedge clk) disable iff (!rst_n)
          (s < k) |-> (sl_pop[s] == (sl_valid[s] && lane_ok[s] && !win)))
      else
        $error(
            "lsn_bnd_lane_tx: lane %0d pop %b, expected valid %b credits %b window %b",
            s,
            sl_pop[s],
            sl_valid[s],
            lane_ok[s],
            win
        );

      a_link_entry :
      assert property (@(posedge clk) disable iff (!rst_n) 1 |=> (lx_valid[s] == $past(
          own_pop[s]
      )) && (!lx_valid[s] || (lx_entry[s*EW+:EW] == $past(
          own_entry[s*EW+:EW]
      ))))
      else
        $error(
            "lsn_bnd_lane_tx: slice %0d link entry is not its lane's pop of the cycle before", s
        );
    end

    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n) idle == (all_full && (lx_valid == '0)))
    else $error("lsn_bnd_lane_tx: tx_idle %b disagrees with the counters and the links", idle);

    a_known_entry :
    assert property (@(posedge clk) disable iff (!rst_n) (lx_valid != '0) |-> !$isunknown(lx_entry))
    else $error("lsn_bnd_lane_tx: unknown link entry");

    a_reset_link :
    assert property (@(posedge clk) !rst_n && in_rst_q |-> (lx_valid == '0))
    else $error("lsn_bnd_lane_tx: lx_valid high during reset");
  end else begin : g_rx
    // ---------------------------------------------------------- receiver
    int   occ;  // entries in the FIFO at the start of the cycle
    logic pop;

    assign pop = sl_valid[0] && sl_pop[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) occ <= 0;
      else occ <= win ? 0 : occ + int'(lx_valid[0]) - int'(pop);
    end

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        !win |-> (occ + int'(lx_valid[0]) - int'(pop) <= DEPTH))
    else $error("lsn_bnd_lane_rx: FIFO overflows");

    a_valid_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) sl_valid[0] |-> (occ > 0))
    else $error("lsn_bnd_lane_rx: sl_valid with the FIFO empty");

    a_show_head :
    assert property (@(posedge clk) disable iff (!rst_n) !win && (occ > 0) |-> sl_valid[0])
    else $error("lsn_bnd_lane_rx: FIFO holds an entry but sl_valid is low");

    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n) 1 |=> lx_credit[0] == $past(pop && !win))
    else $error("lsn_bnd_lane_rx: lx_credit is not the registered pop");

    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n) idle == (occ == 0))
    else $error("lsn_bnd_lane_rx: rx_idle %b with %0d entries", idle, occ);

    a_known_head :
    assert property (@(posedge clk) disable iff (!rst_n) sl_valid[0] |-> !$isunknown(sl_entry))
    else $error("lsn_bnd_lane_rx: unknown head entry");

    a_reset_link :
    assert property (@(posedge clk) !rst_n && in_rst_q |-> (lx_credit == '0))
    else $error("lsn_bnd_lane_rx: lx_credit high during reset");
  end

endmodule

bind lsn_bnd_lane_tx lsn_bnd_lane_chk #(
    .SIDE (0),
    .NS   (C),
    .EW   (EW),
    .DEPTH(DEPTH)
) u_lsn_bnd_lane_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clr         (clr),
    .cluster_log2(cluster_log2),
    .sl_valid    (sl_valid),
    .sl_entry    (sl_entry),
    .sl_pop      (sl_pop),
    .lx_valid    (lx_valid),
    .lx_entry    (lx_entry),
    .lx_credit   (lx_credit),
    .idle        (tx_idle)
);

bind lsn_bnd_lane_rx lsn_bnd_lane_chk #(
    .SIDE (1),
    .NS   (1),
    .EW   (EW),
    .DEPTH(DEPTH)
) u_lsn_bnd_lane_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clr         (clr),
    .cluster_log2(2'd0),
    .sl_valid    (sl_valid),
    .sl_entry    (sl_entry),
    .sl_pop      (sl_pop),
    .lx_valid    (lx_valid),
    .lx_entry    (lx_entry),
    .lx_credit   (lx_credit),
    .idle        (rx_idle)
);
