// ----------------------------------------------------------------------------
// lsn_part_rowfsm: one IDP row FSM as a partition (partitions page, Input
// side). Eight instances of this one module, with no per-instance input.
//
// Contents: lsn_idp_rowfsm (fetch lanes, read port, stage F, channel
// pipeline) with its pixel FIFO's credits; the FIFO itself is in
// lsn_part_pmem. Every input comes from a flop of lsn_part_pmem
// (LSN_BND_FSM_LAT = 1 cycle after the IDP control). The layer constants
// (ngrp_m1, int8, n_full, n_last, seg_full, seg_last, chbase) are registered
// once more here (cfg copy) before they reach the row FSM.
// Latency: outputs leave flops: the read request register (held until the
// grant this partition sees, one cycle after the arbiter's), the stage S3
// register that writes the pixel FIFO, and one flop per status level.
// Handshakes: pixel-memory req/gnt with the answer LSN_PM_RD_LAT cycles
// after the grant seen here; the pixel FIFO on credits (ent_pop returns
// one per entry taken, LSN_BND_PX_DEPTH entries).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_rowfsm #(
    parameter integer LA_W = $clog2(`LSN_PM_LINES),  // line address width
    parameter integer NGRP = `LSN_MAX_GROUPS
) (
    input  wire               clk,
    input  wire               rst_n,
    // control from the IDP control (flops in lsn_part_pmem)
    input  wire               clr,          // flush or pass start
    input  wire               launch,       // start a stripe
    input  wire               pad,          // the row is outside the map
    input  wire [        9:0] row_y,        // input row
    input  wire [        2:0] ngrp_m1,
    input  wire               int8,         // INT8 layer
    input  wire [        7:0] n_full,       // CPG
    input  wire [        7:0] n_last,       // CPGL
    input  wire [       12:0] seg_full,     // segments per row, groups 0..NGRP-2
    input  wire [       12:0] seg_last,     // segments per row, last group
    input  wire [NGRP*10-1:0] chbase,       // g*CPG per group
    input  wire               s_we,         // row start of group s_grp
    input  wire [        2:0] s_grp,
    input  wire [   LA_W-1:0] s_line,
    input  wire [       12:0] wpos,         // {wr_row, wr_grp}
    input  wire               cur_started,  // the writer's row has its trk entry
    input  wire [   LA_W-1:0] wr_line,      // writer's next line
    input  wire               resident,
    // pixel-memory read port (grant and answer registered in lsn_part_pmem)
    output wire               pm_rd_req,    // flop, held until pm_rd_gnt
    output wire [   LA_W-1:0] pm_rd_addr,   // flop
    input  wire               pm_rd_gnt,
    input  wire               pm_rd_valid,
    input  wire [      127:0] pm_rd_data,
    input  wire               pm_rd_ue,
    // pixel FIFO (in lsn_part_pmem)
    output wire               ent_valid,    // flop (stage S3)
    output wire [       55:0] ent_data,     // flop (stage S3)
    input  wire               ent_pop,      // one per entry taken, registered
    // status (flops)
    output wire               done,
    output wire               idle,
    output wire               zero_skip,
    output wire               stall_input
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  generate
    if (LA_W != LSN_PM_LA_W || NGRP != LSN_MAX_GROUPS) begin : g_bad_param
      $error("lsn_part_rowfsm: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ layer constants
  // The IDP control loads them at pass_start and fills chbase during its
  // 16 setup cycles, at least eight cycles before the stripe's launch (IDP
  // page, Pass setup and stripes); the row FSM reads them from the launch
  // on and restarts at each clr. The copy, one cycle behind its port, is
  // therefore equal to it from the launch on, and the ports' delay does not
  // reach the row FSM's group and cursor decisions. Reset, so that no cycle
  // depends on an initial value.
  reg [        2:0] ngrp_m1_q;
  reg               int8_q;
  reg [        7:0] n_full_q;
  reg [        7:0] n_last_q;
  reg [       12:0] seg_full_q;
  reg [       12:0] seg_last_q;
  reg [NGRP*10-1:0] chbase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ngrp_m1_q  <= 3'd0;
      int8_q     <= 1'b0;
      n_full_q   <= 8'd0;
      n_last_q   <= 8'd0;
      seg_full_q <= 13'd0;
      seg_last_q <= 13'd0;
      chbase_q   <= {(NGRP * 10) {1'b0}};
    end else begin
      ngrp_m1_q  <= ngrp_m1;
      int8_q     <= int8;
      n_full_q   <= n_full;
      n_last_q   <= n_last;
      seg_full_q <= seg_full;
      seg_last_q <= seg_last;
      chbase_q   <= chbase;
    end
  end

  // ------------------------------------------------------------------ row FSM
  wire fsm_done;
  wire fsm_idle;
  wire fsm_zero_skip;
  wire fsm_stall;

  lsn_idp_rowfsm #(
      .NGRP(NGRP),
      .LA_W(LA_W),
      .LBD (3),
      .PXD (LSN_BND_PX_DEPTH),
      .LAT (LSN_PM_RD_LAT)
  ) u_rowfsm (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (clr),
      .launch     (launch),
      .pad        (pad),
      .row_y      (row_y),
      .ngrp_m1    (ngrp_m1_q),
      .int8       (int8_q),
      .n_full     (n_full_q),
      .n_last     (n_last_q),
      .seg_full   (seg_full_q),
      .seg_last   (seg_last_q),
      .chbase     (chbase_q),
      .s_we       (s_we),
      .s_grp      (s_grp),
      .s_line     (s_line),
      .wpos_q     (wpos),
      .cur_started(cur_started),
      .wr_line_q  (wr_line),
      .resident   (resident),
      .pm_rd_req  (pm_rd_req),
      .pm_rd_gnt  (pm_rd_gnt),
      .pm_rd_addr (pm_rd_addr),
      .pm_rd_valid(pm_rd_valid),
      .pm_rd_data (pm_rd_data),
      .pm_rd_ue   (pm_rd_ue),
      .ent_valid  (ent_valid),
      .ent_data   (ent_data),
      .ent_pop    (ent_pop),
      .done       (fsm_done),
      .idle       (fsm_idle),
      .zero_skip  (fsm_zero_skip),
      .stall_input(fsm_stall)
  );

  // ------------------------------------------------------------------ status output register
  reg done_q;
  reg idle_q;
  reg zero_skip_q;
  reg stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q      <= 1'b0;
      idle_q      <= 1'b1;
      zero_skip_q <= 1'b0;
      stall_q     <= 1'b0;
    end else begin
      done_q      <= fsm_done;
      idle_q      <= fsm_idle;
      zero_skip_q <= fsm_zero_skip;
      stall_q     <= fsm_stall;
    end
  end

  assign done        = done_q;
  assign idle        = idle_q;
  assign zero_skip   = zero_skip_q;
  assign stall_input = stall_q;

endmodule
