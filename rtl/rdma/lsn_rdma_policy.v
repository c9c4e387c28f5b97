// ----------------------------------------------------------------------------
// lsn_rdma_policy: slot policy and AR arbitration of the read DMA.
//
// Function: per-client slot counts (caps: descriptor 1, kernel 15, each
//   input group 14 and all groups together 14), a lease of LEASE beats per
//   input group (taken at allocation, len + 1 beats; given back one beat at
//   a time by lse_ret; reset by a clear), the reserved slot for group
//   rsv_grp, a registered eligibility vector, a round-robin arbiter over the
//   clients with a burst candidate and a registered grant. The allocation
//   (al_*) is made from the grant register one cycle after the grant.
// Latency: grant in cycle n -> al_valid in n+1 -> counts, lease and
//   eligibility include it in n+2 -> next grant in n+3 at the earliest.
//   al_id, the lowest free slot, is picked in the grant cycle (registered).
// Handshakes: cand_valid/cand_take per client; fe_* and lse_ret are
//   single-cycle events from registers.
// ----------------------------------------------------------------------------
module lsn_rdma_policy #(
    parameter integer NCLI  = 10,  // clients: descriptor, kernel, NGRP groups
    parameter integer NGRP  = 8,   // input groups
    parameter integer CLI_W = 4,   // client index width
    parameter integer LEASE = 256  // lease beats per group (its staging region)
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    // client streams
    input  wire [  NCLI-1:0] cand_valid,
    input  wire [NCLI*4-1:0] cand_len,
    input  wire [  NCLI-1:0] st_stop,
    input  wire [  NCLI-1:0] st_start,
    input  wire [  NCLI-1:0] st_busy,
    input  wire [  NCLI-1:0] clr_cli,      // client clear (registered)
    output wire [  NCLI-1:0] cand_take,
    // reserved slot
    input  wire [       2:0] rsv_grp,
    // slot table and AR buffer
    input  wire              ar_in_ready,
    input  wire [      15:0] free_mask,    // slot s free
    input  wire              fe_valid,     // a slot is freed (registered event)
    input  wire [ CLI_W-1:0] fe_cli,
    input  wire [  NGRP-1:0] lse_ret,      // one beat of lease back per group
    // allocation
    output wire              al_valid,
    output wire [       3:0] al_id,        // slot (AXI ID) allocated
    output wire [ CLI_W-1:0] al_cli,
    output wire [       3:0] al_len,
    output wire              gnt_pend,     // a grant is being allocated
    output wire [       4:0] used          // slots allocated
);

  localparam integer CLI_DSC = 0;
  localparam integer CLI_KER = 1;
  localparam integer CLI_GRP = 2;  // group g is client CLI_GRP + g
  localparam integer CNT_W = 5;  // slot counts 0..16
  localparam [CNT_W-1:0] SLOTS = 5'd16;
  localparam [CNT_W-1:0] CAP_DSC = 5'd1;
  localparam [CNT_W-1:0] CAP_KER = 5'd15;
  localparam [CNT_W-1:0] CAP_GRP = 5'd14;  // each group, and all groups together
  localparam integer LSE_W = $clog2(LEASE + 1);  // lease count 0..LEASE
  localparam [LSE_W-1:0] LEASE_FULL = LEASE[LSE_W-1:0];
  localparam [LSE_W-1:0] BURST_MAX = 16;  // beats of the longest burst

  generate
    if (NCLI != NGRP + 2 || NGRP != 8 || LEASE < 16) begin : g_bad_param
      $error("lsn_rdma_policy: NCLI = NGRP + 2, 8 groups, a lease of at least one burst");
    end
  endgenerate

  // lowest set bit of a 16-bit mask (priority encoder)
  function [3:0] lowest16;
    input [15:0] m;
    integer i;
    begin
      lowest16 = 4'd0;
      for (i = 15; i >= 0; i = i - 1) begin
        if (m[i]) lowest16 = i[3:0];
      end
    end
  endfunction

  genvar gg;
  genvar gc;
  genvar gt;

  // ---------------------------------------------------------------- slot policy
  // Every term of the eligibility is a register: the slot counts, the group
  // total, the leases, the free count. They change only at the allocation
  // (from the grant register), at the registered free event and at the
  // registered lease return.
  reg [CNT_W-1:0] cnt_q[0:NCLI-1];  // slots held per client
  reg [CNT_W-1:0] used_q;  // slots allocated
  reg [CNT_W-1:0] gused_q;  // slots held by input groups
  reg [LSE_W-1:0] lease_q[0:NGRP-1];  // free lease beats per group
  reg [NCLI-1:0] elig_q;  // client may allocate (registered)
  wire [NCLI-1:0] lse_ok;  // a full burst fits the lease (groups)
  wire [NGRP-1:0] rsv_need_g;  // group needs the reserved slot
  wire [CLI_W-1:0] rsv_cli = {1'b0, rsv_grp} + CLI_GRP[CLI_W-1:0];
  wire rsv_need = rsv_need_g[rsv_grp];
  wire one_free = (used_q != SLOTS);
  wire two_free = (used_q < SLOTS - 5'd1);
  wire gtot_ok = (gused_q < CAP_GRP);
  wire al_grp = al_valid & (al_cli >= CLI_GRP[CLI_W-1:0]);
  wire fe_grp = fe_valid & (fe_cli >= CLI_GRP[CLI_W-1:0]);

  assign lse_ok[CLI_DSC] = 1'b1;
  assign lse_ok[CLI_KER] = 1'b1;

  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_lease
      localparam integer MY_IDX = CLI_GRP + gg;
      localparam [CLI_W-1:0] MY_CLI = MY_IDX[CLI_W-1:0];
      wire             al_here = al_valid & (al_cli == MY_CLI);
      wire [LSE_W-1:0] take = al_here ? {{(LSE_W - 4) {1'b0}}, al_len} + 1'b1 : {LSE_W{1'b0}};
      wire [LSE_W-1:0] back = {{(LSE_W - 1) {1'b0}}, lse_ret[gg]};

      assign lse_ok[CLI_GRP+gg] = (lease_q[gg] >= BURST_MAX);
      assign rsv_need_g[gg]     = st_busy[CLI_GRP+gg] & (cnt_q[CLI_GRP+gg] == {CNT_W{1'b0}}) &
                                  lse_ok[CLI_GRP+gg];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lease_q[gg] <= LEASE_FULL;
        end else if (clr_cli[CLI_GRP+gg]) begin
          lease_q[gg] <= LEASE_FULL;
        end else begin
          lease_q[gg] <= lease_q[gg] - take + back;
        end
      end
    end
  endgenerate

  generate
    for (gc = 0; gc < NCLI; gc = gc + 1) begin : g_policy
      wire cap_ok;
      if (gc == CLI_DSC) begin : g_dsc
        assign cap_ok = (cnt_q[gc] < CAP_DSC);
      end else if (gc == CLI_KER) begin : g_ker
        assign cap_ok = (cnt_q[gc] < CAP_KER);
      end else begin : g_grp
        assign cap_ok = (cnt_q[gc] < CAP_GRP) & gtot_ok;
      end
      wire rsv_ok = (rsv_cli == gc) | ~rsv_need | two_free;
      wire al_here = al_valid & (al_cli == gc);
      wire fe_here = fe_valid & (fe_cli == gc);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q[gc]  <= {CNT_W{1'b0}};
          elig_q[gc] <= 1'b0;
        end else begin
          elig_q[gc] <= one_free & cap_ok & rsv_ok & lse_ok[gc];
          case ({
            al_here, fe_here
          })
            2'b10:   cnt_q[gc] <= cnt_q[gc] + 5'd1;
            2'b01:   cnt_q[gc] <= cnt_q[gc] - 5'd1;
            default: cnt_q[gc] <= cnt_q[gc];
          endcase
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= {CNT_W{1'b0}};
      gused_q <= {CNT_W{1'b0}};
    end else begin
      case ({
        al_valid, fe_valid
      })
        2'b10:   used_q <= used_q + 5'd1;
        2'b01:   used_q <= used_q - 5'd1;
        default: used_q <= used_q;
      endcase
      case ({
        al_grp, fe_grp
      })
        2'b10:   gused_q <= gused_q + 5'd1;
        2'b01:   gused_q <= gused_q - 5'd1;
        default: gused_q <= gused_q;
      endcase
    end
  end

  // ---------------------------------------------------------------- AR arbitration
  // The arbiter decides from registers in cycle n; the grant register makes
  // the allocation in n+1; the counts include it from n+2, where the
  // registered eligibility is formed, so grants come at most every third
  // cycle. A client that is started, stopped or flushed is not granted, and
  // an allocation whose client is stopped, restarted or flushed in the
  // allocation cycle is dropped (its stream drops the candidate itself).
  reg              gnt_vld_q;  // grant register: allocation this cycle
  reg  [CLI_W-1:0] gnt_cli_q;
  reg  [ NCLI-1:0] gnt_oh_q;  // the same grant, one-hot
  reg              gnt_vld_q2;  // allocation in the previous cycle
  wire [ NCLI-1:0] ar_req;
  wire [ NCLI-1:0] gnt;
  wire [CLI_W-1:0] gnt_idx;
  wire             gnt_any;
  wire             gnt_ok = ~gnt_vld_q & ~gnt_vld_q2 & ar_in_ready & ~flush & (|free_mask);

  assign ar_req  = cand_valid & elig_q & ~st_stop & ~st_start & {NCLI{gnt_ok}};
  assign gnt_any = |ar_req;

  lsn_rr_arb #(
      .N(NCLI)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_req),
      .take   (gnt_any),
      .gnt    (gnt),
      .gnt_idx(gnt_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_vld_q  <= 1'b0;
      gnt_vld_q2 <= 1'b0;
      gnt_cli_q  <= {CLI_W{1'b0}};
      gnt_oh_q   <= {NCLI{1'b0}};
    end else begin
      gnt_vld_q  <= gnt_any;
      gnt_vld_q2 <= gnt_vld_q;
      if (gnt_any) begin
        gnt_cli_q <= gnt_idx;
        gnt_oh_q  <= gnt;
      end
    end
  end

  // The free ID is picked in the grant cycle and registered with the grant,
  // so that the allocation (slot table, order FIFOs, AR buffer) decodes it
  // from flops. It is still free in the allocation cycle: a grant is made
  // only with no allocation in that cycle or the one before (the free mask
  // includes every earlier one), and only an allocation takes a slot.
  reg [3:0] al_id_q;

  always @(posedge clk) begin
    if (gnt_any) begin
      al_id_q <= lowest16(free_mask);
    end
  end

  // The allocation's cancel and the candidate takes decode the one-hot grant
  // register (an AND-OR of flops) instead of selecting by its index.
  wire al_cancel = |(gnt_oh_q & (st_stop | st_start));

  generate
    for (gt = 0; gt < NCLI; gt = gt + 1) begin : g_take
      assign cand_take[gt] = al_valid & gnt_oh_q[gt];
    end
  endgenerate

  assign al_valid = gnt_vld_q & ~al_cancel;
  assign al_id    = al_id_q;
  assign al_cli   = gnt_cli_q;
  assign al_len   = cand_len[gnt_cli_q*4+:4];
  assign gnt_pend = gnt_vld_q;
  assign used     = used_q;

endmodule

