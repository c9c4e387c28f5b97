// ----------------------------------------------------------------------------
// lsn_bnd_grp_tx: group-stream sender (host side), rdma -> group link.
//
// Function: one credit counter per group (DEPTH, the receiver's FIFO depth).
//           Each cycle it picks one group with a head beat (in_avail), a
//           credit and no clear window, gx_rsv_grp first, else round-robin;
//           it drives in_sel and in_ready, and a taken beat goes to the link
//           flops tagged with its group. gx_done[g] opens a clear window for
//           group g (counter full, not picked, credits ignored) and goes on
//           to rdma's in_grp_done; gx_rsv_grp goes on to rdma's rsv_grp.
// Latency:  a beat taken in cycle n is on the link in n+1. A credit pulse is
//           usable in the cycle it arrives.
// Handshakes: in_valid/in_ready toward rdma (ready is high only with a
//           picked group); the link has no back-pressure (credits).
// clr:      host-side flush pulse; opens a window of LSN_BND_CLR_LEN cycles
//           for every group. A window wins over a take and a credit.
// ----------------------------------------------------------------------------
module lsn_bnd_grp_tx #(
    parameter integer DW    = `LSN_AXI_DW,  // AXI data width
    parameter integer NGRP  = 8,            // groups (LSN_MAX_GROUPS)
    parameter integer DEPTH = 4             // credits per group (LSN_BND_GRP_DEPTH)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // host-side flush
    input  wire                    clr,          // flush pulse as the host side sees it
    // rdma group ports
    output wire [$clog2(NGRP)-1:0] in_sel,       // group taken from
    input  wire [        NGRP-1:0] in_avail,     // group g has a head beat
    input  wire                    in_valid,     // head beat of group in_sel
    output wire                    in_ready,
    input  wire [          DW-1:0] in_data,
    input  wire                    in_end,       // last beat of the group's stride
    output wire [        NGRP-1:0] in_grp_done,  // gx_done passed on (pulse)
    output wire [$clog2(NGRP)-1:0] rsv_grp,      // gx_rsv_grp passed on
    // group link (outputs from flops)
    output wire                    gx_valid,     // a beat this cycle
    output wire [$clog2(NGRP)-1:0] gx_grp,       // group of the beat
    output wire [          DW-1:0] gx_data,
    output wire                    gx_end,
    input  wire [        NGRP-1:0] gx_credit,    // one FIFO entry of group g freed
    input  wire [        NGRP-1:0] gx_done,      // unpacker's in_grp_done, registered
    input  wire [$clog2(NGRP)-1:0] gx_rsv_grp,   // group the unpacker parses, registered
    // status
    output wire                    tx_idle       // every counter full, no beat on the link
);

  `include "lsn_defs.vh"

  localparam integer GW = $clog2(NGRP);  // group index width
  localparam integer CW = $clog2(DEPTH + 1);  // credit count width
  localparam [CW-1:0] FULL = DEPTH[CW-1:0];

  generate
    if (NGRP < 2 || NGRP > LSN_MAX_GROUPS || (NGRP & (NGRP - 1)) != 0) begin : g_bad_ngrp
      $error("lsn_bnd_grp_tx: NGRP must be a power of two from 2 to LSN_MAX_GROUPS");
    end
    if (DEPTH < 1) begin : g_bad_depth
      $error("lsn_bnd_grp_tx: DEPTH must be at least 1");
    end
    if (DW < 1) begin : g_bad_dw
      $error("lsn_bnd_grp_tx: DW must be at least 1");
    end
  endgenerate

  // ---------------------------------------------------------------- clear windows
  wire            flush_win;  // every group
  wire [NGRP-1:0] done_win;  // per group, opened by gx_done
  wire [NGRP-1:0] win = done_win | {NGRP{flush_win}};

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_flush_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(clr),
      .clr_win  (flush_win)
  );

  lsn_bnd_clr #(
      .W  (NGRP),
      .LEN(LSN_BND_CLR_LEN)
  ) u_done_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(gx_done),
      .clr_win  (done_win)
  );

  // ---------------------------------------------------------------- group pick
  // A group is eligible with a head beat, a credit (held or arriving this
  // cycle) and no window. The reserved group wins when eligible; otherwise
  // round-robin. The arbiter's priority moves only on its own grants.
  reg  [  CW-1:0] cnt_q    [0:NGRP-1];  // credits held per group
  wire [NGRP-1:0] cred_ok;
  wire [NGRP-1:0] elig;
  wire [NGRP-1:0] rr_gnt;
  wire [  GW-1:0] rr_idx;
  wire            rsv_pick;
  wire [  GW-1:0] pick_idx;
  wire [NGRP-1:0] pick_oh;
  wire            take;

  genvar g;
  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_elig
      assign cred_ok[g] = (cnt_q[g] != {CW{1'b0}}) | gx_credit[g];
    end
  endgenerate

  assign elig     = in_avail & cred_ok & ~win;
  assign rsv_pick = elig[gx_rsv_grp];
  assign pick_idx = rsv_pick ? gx_rsv_grp : rr_idx;
  assign in_sel   = pick_idx;
  assign in_ready = |elig;
  assign take     = in_valid & in_ready;

  lsn_rr_arb #(
      .N(NGRP)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (elig),
      .take   (take & ~rsv_pick),
      .gnt    (rr_gnt),
      .gnt_idx(rr_idx)
  );

  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_pick_oh
      assign pick_oh[g] = take & (pick_idx == g);
    end
  endgenerate

  // ---------------------------------------------------------------- credit counters
  // full in a window (credits ignored); otherwise + arriving credit - take
  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_cnt
      reg [CW-1:0] cnt_d;

      always @(*) begin
        cnt_d = cnt_q[g];
        if (win[g]) begin
          cnt_d = FULL;
        end else if (gx_credit[g] && !pick_oh[g]) begin
          cnt_d = cnt_q[g] + 1'b1;
        end else if (pick_oh[g] && !gx_credit[g]) begin
          cnt_d = cnt_q[g] - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q[g] <= FULL;
        end else begin
          cnt_q[g] <= cnt_d;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- link flops
  reg          gx_valid_q;
  reg [GW-1:0] gx_grp_q;
  reg [DW-1:0] gx_data_q;
  reg          gx_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_valid_q <= 1'b0;
    end else begin
      gx_valid_q <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      gx_grp_q  <= pick_idx;
      gx_data_q <= in_data;
      gx_end_q  <= in_end;
    end
  end

  assign gx_valid = gx_valid_q;
  assign gx_grp   = gx_grp_q;
  assign gx_data  = gx_data_q;
  assign gx_end   = gx_end_q;

  // ---------------------------------------------------------------- pass-on and status
  reg all_full;
  integer i;

  always @(*) begin
    all_full = 1'b1;
    for (i = 0; i < NGRP; i = i + 1) begin
      all_full = all_full & (cnt_q[i] == FULL);
    end
  end

  assign in_grp_done = gx_done;
  assign rsv_grp     = gx_rsv_grp;
  assign tx_idle     = all_full & ~gx_valid_q;

  // the arbiter's one-hot grant is used through its index
  wire unused_ok = ^rr_gnt;

endmodule
