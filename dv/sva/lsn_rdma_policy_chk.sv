// ----------------------------------------------------------------------------
// lsn_rdma_policy_chk: bound checker of lsn_rdma_policy (the read DMA's slot
// policy; read DMA page, Slots, IDs and the slot policy; partitions page,
// Read DMA: hazards of the cut).
//
// Slot IDs, from the allocations and the free mask alone: an allocated ID
// is pending until free_mask shows it taken, taken until free_mask shows it
// free again. Checks: no allocation of an ID that is pending or taken (never
// allocated twice while busy); free_mask shows an allocation taken within
// two cycles; when the arbiter grants (the cycle the free ID is picked) the
// mask it searches shows no pending ID free, so it holds every earlier
// allocation.
// Leases, an independent count per group: beats requested (len + 1 at each
// allocation) less lease returns, zero at a clear of the group. Checks: a
// group allocates only with at least 16 beats of lease free; the count never
// passes the lease (the staging region never overflows) and a lease return
// never comes with no beat requested; the policy's lease register equals
// the lease less the count.
// ----------------------------------------------------------------------------
module lsn_rdma_policy_chk #(
    parameter int NCLI  = 10,
    parameter int NGRP  = 8,
    parameter int CLI_W = 4,
    parameter int LEASE = 256
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       gnt_any,
    input logic                       al_valid,
    input logic [                3:0] al_id,
    input logic [          CLI_W-1:0] al_cli,
    input logic [                3:0] al_len,
    input logic [               15:0] free_mask,
    input logic [           NCLI-1:0] clr_cli,
    input logic [           NGRP-1:0] lse_ret,
    input logic [$clog2(LEASE+1)-1:0] lease_q  [NGRP]
);

  localparam int CLI_GRP = 2;
  localparam int LW = $clog2(LEASE + 1);
  localparam int BURST_MAX = 16;

  // ---------------------------------------------------------------- slot IDs
  logic [15:0] pend_q;  // allocated, free_mask not yet showing it taken
  logic [15:0] taken_q;  // free_mask showed it taken, not yet free again
  logic [1:0] pend_age_q[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q  <= '0;
      taken_q <= '0;
      for (int i = 0; i < 16; i++) pend_age_q[i] <= '0;
    end else begin
      for (int i = 0; i < 16; i++) begin
        if (al_valid && al_id == 4'(i)) begin
          pend_q[i] <= 1'b1;
          pend_age_q[i] <= '0;
        end else if (pend_q[i] && !free_mask[i]) begin
          pend_q[i]  <= 1'b0;
          taken_q[i] <= 1'b1;
        end else if (pend_q[i]) begin
          pend_age_q[i] <= pend_age_q[i] + 2'd1;
        end else if (taken_q[i] && free_mask[i]) begin
          taken_q[i] <= 1'b0;
        end
      end
    end
  end

  a_al_id_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_valid |-> !pend_q[al_id] && !taken_q[al_id]);

  for (genvar i = 0; i < 16; i++) begin : g_id
    a_mask_shows_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) pend_q[i] |-> pend_age_q[i] < 2'd2);
  end

  a_pick_mask_current :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_any |-> (pend_q & free_mask) == '0);

  // ---------------------------------------------------------------- leases
  logic [LW:0] req_q[NGRP];  // beats requested by AR, not yet returned

  for (genvar g = 0; g < NGRP; g++) begin : g_lease
    wire al_here = al_valid && al_cli == CLI_W'(CLI_GRP + g);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_q[g] <= '0;
      end else if (clr_cli[CLI_GRP+g]) begin
        req_q[g] <= '0;
      end else begin
        req_q[g] <= req_q[g] + (al_here ? (LW + 1)'(al_len) + 1'b1 : '0) - (LW + 1)'(lse_ret[g]);
      end
    end

    a_al_lease_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        al_here |-> int'(req_q[g]) + BURST_MAX <= LEASE);

    a_lease_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(req_q[g]) <= LEASE);

    a_ret_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lse_ret[g] && !clr_cli[CLI_GRP+g]) |-> req_q[g] != '0);

    a_lease_reg :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(lease_q[g]) + int'(req_q[g]) == LEASE);
  end

endmodule

bind lsn_rdma_policy lsn_rdma_policy_chk #(
    .NCLI (NCLI),
    .NGRP (NGRP),
    .CLI_W(CLI_W),
    .LEASE(LEASE)
) u_lsn_rdma_policy_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .gnt_any  (gnt_any),
    .al_valid (al_valid),
    .al_id    (al_id),
    .al_cli   (al_cli),
    .al_len   (al_len),
    .free_mask(free_mask),
    .clr_cli  (clr_cli),
    .lse_ret  (lse_ret),
    .lease_q  (lease_q)
);
