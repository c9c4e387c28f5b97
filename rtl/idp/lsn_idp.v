// ----------------------------------------------------------------------------
// lsn_idp: IDP manager. Decodes the compressed input rows of each stripe from
//          the pixel memory and sends their pixels column by column.
//
// Function: lsn_idp_ctl (setup, stripes, trk lookups, writer position, pass
//           done), eight row FSMs (lsn_idp_rowfsm), their pixel FIFOs and
//           the merge (lsn_idp_merge), connected directly. The input-side
//           partitions compose the same modules across a boundary
//           (partitions page, Input side).
// Latency:  first pixel >= 24 cycles after pass_start (setup, lookup, fetch).
// Handshake: trk lookup valid/ready, answers in order; pixel-memory req/gnt
//           per FSM with data LSN_PM_RD_LAT after the grant; pixel bus
//           valid/ready from flops. See the IDP manager page.
// ----------------------------------------------------------------------------
module lsn_idp (
    clk,
    rst_n,
    flush,
    layer_cfg,
    pass_cfg,
    pass_start,
    wr_row,
    wr_grp,
    wr_line,
    resident,
    keep_row,
    stripe_bot_row,
    trk_rd_valid,
    trk_rd_ready,
    trk_rd_row,
    trk_rd_grp,
    trk_rd_resp_valid,
    trk_rd_resp_line,
    pm_rd_req,
    pm_rd_gnt,
    pm_rd_addr,
    pm_rd_valid,
    pm_rd_data,
    pm_rd_ue,
    px_valid,
    px_ready,
    px_pix,
    px_value,
    px_chan,
    px_row,
    px_col,
    px_eoc,
    px_eos,
    idp_pass_done,
    idp_idle,
    zero_skip,
    stall_input
);
  `include "lsn_defs.vh"

  parameter integer LBD = 3;  // line FIFO depth per fetch lane (two per row FSM)
  parameter integer PXD = 4;  // pixel FIFO depth per row FSM

  localparam integer NFSM = LSN_NFSM;
  localparam integer LA_W = LSN_PM_LA_W;
  localparam integer NGRP = LSN_MAX_GROUPS;
  localparam integer ENT_W = 56;  // pixel FIFO entry

  // ------------------------------------------------------------ ports
  // clock and reset
  input wire clk;
  input wire rst_n;
  // sequencer
  input wire flush;  // abort: drop everything
  input wire [LC_W-1:0] layer_cfg;
  input wire [PC_W-1:0] pass_cfg;
  input wire pass_start;
  // writer position from the unpacker
  input wire [9:0] wr_row;  // row being written; H when the map is complete
  input wire [2:0] wr_grp;
  input wire [LA_W-1:0] wr_line;  // next line to write
  input wire resident;  // every row of the pass is written
  // rows still needed (to trk and unpack)
  output wire [9:0] keep_row;
  output wire [9:0] stripe_bot_row;
  // trk lookup port
  output wire trk_rd_valid;
  input wire trk_rd_ready;
  output wire [8:0] trk_rd_row;
  output wire [2:0] trk_rd_grp;
  input wire trk_rd_resp_valid;  // answers in request order
  input wire [LA_W-1:0] trk_rd_resp_line;
  // pixel-memory read ports, one per row FSM
  output wire [NFSM-1:0] pm_rd_req;
  input wire [NFSM-1:0] pm_rd_gnt;
  output wire [NFSM*LA_W-1:0] pm_rd_addr;
  input wire [NFSM-1:0] pm_rd_valid;  // LSN_PM_RD_LAT after the grant
  input wire [NFSM*128-1:0] pm_rd_data;  // corrected
  input wire [NFSM-1:0] pm_rd_ue;  // uncorrectable line
  // pixel bus
  output wire px_valid;
  input wire px_ready;
  output wire [3:0] px_pix;  // slot k holds a pixel
  output wire [4*16-1:0] px_value;
  output wire [4*10-1:0] px_chan;  // g*CPG + local channel
  output wire [4*3-1:0] px_row;  // stripe row r
  output wire [9:0] px_col;  // input column 0..W-1+PAD_RIGHT
  output wire px_eoc;  // column ends with this bundle
  output wire px_eos;  // stripe ends with this bundle
  // status and performance
  output wire idp_pass_done;  // level, cleared by pass_start
  output wire idp_idle;
  output wire zero_skip;  // a cycle that skipped zero segments
  output wire stall_input;  // a row FSM or a lookup waits on the writer

  generate
    if (NFSM != 8 || NGRP > 8) begin : g_bad_cfg
      $error("lsn_idp: 8 row FSMs and at most 8 groups");
    end
    if (LBD < 2 || PXD < 2) begin : g_bad_depth
      $error("lsn_idp: LBD and PXD must be at least 2");
    end
  endgenerate

  // names read by the bound checker (lsn_idp_chk) only
  // verilator lint_off UNUSEDSIGNAL
  wire clr;
  wire launch;
  // verilator lint_on UNUSEDSIGNAL
  wire [9:0] x_last_q;

  assign clr = flush | pass_start;

  // ------------------------------------------------------------ control
  wire [   NFSM-1:0] f_clr;
  wire [   NFSM-1:0] f_launch;
  wire [   NFSM-1:0] f_pad;
  wire [NFSM*10-1:0] f_row_y;
  wire [        2:0] f_ngrp_m1;
  wire               f_int8;
  wire [        7:0] f_n_full;
  wire [        7:0] f_n_last;
  wire [       12:0] f_seg_full;
  wire [       12:0] f_seg_last;
  wire [NGRP*10-1:0] f_chbase;
  wire [   NFSM-1:0] f_s_we;
  wire [        2:0] f_s_grp;
  wire [   LA_W-1:0] f_s_line;
  wire [       12:0] f_wpos;
  wire               f_cur_started;
  wire [   LA_W-1:0] f_wr_line;
  wire               f_resident;
  wire [   NFSM-1:0] f_done;
  wire [   NFSM-1:0] f_idle;
  wire [   NFSM-1:0] f_zero_skip;
  wire [   NFSM-1:0] f_stall;
  wire               fifo_clr;
  wire               mg_clr;
  wire [   NFSM-1:0] mg_used;
  wire [        9:0] mg_nstr_m1;
  wire               mg_en;
  wire               mg_busy;
  wire               eos_fire;

  assign launch   = |f_launch;
  assign eos_fire = px_valid & px_ready & px_eos;

  lsn_idp_ctl #(
      .FSM_LAT(0)
  ) u_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .pass_start       (pass_start),
      .wr_row           (wr_row),
      .wr_grp           (wr_grp),
      .wr_line          (wr_line),
      .resident         (resident),
      .keep_row         (keep_row),
      .stripe_bot_row   (stripe_bot_row),
      .trk_rd_valid     (trk_rd_valid),
      .trk_rd_ready     (trk_rd_ready),
      .trk_rd_row       (trk_rd_row),
      .trk_rd_grp       (trk_rd_grp),
      .trk_rd_resp_valid(trk_rd_resp_valid),
      .trk_rd_resp_line (trk_rd_resp_line),
      .f_clr            (f_clr),
      .f_launch         (f_launch),
      .f_pad            (f_pad),
      .f_row_y          (f_row_y),
      .f_ngrp_m1        (f_ngrp_m1),
      .f_int8           (f_int8),
      .f_n_full         (f_n_full),
      .f_n_last         (f_n_last),
      .f_seg_full       (f_seg_full),
      .f_seg_last       (f_seg_last),
      .f_chbase         (f_chbase),
      .f_s_we           (f_s_we),
      .f_s_grp          (f_s_grp),
      .f_s_line         (f_s_line),
      .f_wpos           (f_wpos),
      .f_cur_started    (f_cur_started),
      .f_wr_line        (f_wr_line),
      .f_resident       (f_resident),
      .f_done           (f_done),
      .f_idle           (f_idle),
      .f_zero_skip      (f_zero_skip),
      .f_stall          (f_stall),
      .fifo_clr         (fifo_clr),
      .mg_clr           (mg_clr),
      .mg_used          (mg_used),
      .mg_x_last        (x_last_q),
      .mg_nstr_m1       (mg_nstr_m1),
      .mg_en            (mg_en),
      .mg_busy          (mg_busy),
      .eos_fire         (eos_fire),
      .idp_pass_done    (idp_pass_done),
      .idp_idle         (idp_idle),
      .zero_skip        (zero_skip),
      .stall_input      (stall_input)
  );

  // ------------------------------------------------------------ row FSMs and pixel FIFOs
  wire [      NFSM-1:0] co_valid;
  wire [NFSM*ENT_W-1:0] co_ent;
  wire [      NFSM-1:0] ent_valid;
  wire [      NFSM-1:0] ent_pop;
  wire [NFSM*ENT_W-1:0] ent_data;

  genvar gi;
  generate
    for (gi = 0; gi < NFSM; gi = gi + 1) begin : g_fsm
      // the FSM's credits keep its FIFO from overflowing
      wire                 unused_px_wr_ready;
      wire [$clog2(PXD):0] unused_px_count;

      lsn_idp_rowfsm #(
          .NGRP(NGRP),
          .LA_W(LA_W),
          .LBD (LBD),
          .PXD (PXD),
          .LAT (LSN_PM_RD_LAT)
      ) u_rowfsm (
          .clk        (clk),
          .rst_n      (rst_n),
          .clr        (f_clr[gi]),
          .launch     (f_launch[gi]),
          .pad        (f_pad[gi]),
          .row_y      (f_row_y[gi*10+:10]),
          .ngrp_m1    (f_ngrp_m1),
          .int8       (f_int8),
          .n_full     (f_n_full),
          .n_last     (f_n_last),
          .seg_full   (f_seg_full),
          .seg_last   (f_seg_last),
          .chbase     (f_chbase),
          .s_we       (f_s_we[gi]),
          .s_grp      (f_s_grp),
          .s_line     (f_s_line),
          .wpos_q     (f_wpos),
          .cur_started(f_cur_started),
          .wr_line_q  (f_wr_line),
          .resident   (f_resident),
          .pm_rd_req  (pm_rd_req[gi]),
          .pm_rd_gnt  (pm_rd_gnt[gi]),
          .pm_rd_addr (pm_rd_addr[gi*LA_W+:LA_W]),
          .pm_rd_valid(pm_rd_valid[gi]),
          .pm_rd_data (pm_rd_data[gi*128+:128]),
          .pm_rd_ue   (pm_rd_ue[gi]),
          .ent_valid  (co_valid[gi]),
          .ent_data   (co_ent[gi*ENT_W+:ENT_W]),
          .ent_pop    (ent_pop[gi]),
          .done       (f_done[gi]),
          .idle       (f_idle[gi]),
          .zero_skip  (f_zero_skip[gi]),
          .stall_input(f_stall[gi])
      );

      lsn_sync_fifo #(
          .WIDTH(ENT_W),
          .DEPTH(PXD)
      ) u_px_fifo (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr     (fifo_clr),
          .wr_valid(co_valid[gi]),
          .wr_ready(unused_px_wr_ready),
          .wr_data (co_ent[gi*ENT_W+:ENT_W]),
          .rd_valid(ent_valid[gi]),
          .rd_ready(ent_pop[gi]),
          .rd_data (ent_data[gi*ENT_W+:ENT_W]),
          .count   (unused_px_count)
      );
    end
  endgenerate

  // ------------------------------------------------------------ merge
  lsn_idp_merge #(
      .NFSM(NFSM)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (mg_clr),
      .used     (mg_used),
      .x_last   (x_last_q),
      .nstr_m1  (mg_nstr_m1),
      .en       (mg_en),
      .ent_valid(ent_valid),
      .ent_pop  (ent_pop),
      .ent_data (ent_data),
      .px_valid (px_valid),
      .px_ready (px_ready),
      .px_pix   (px_pix),
      .px_value (px_value),
      .px_chan  (px_chan),
      .px_row   (px_row),
      .px_col   (px_col),
      .px_eoc   (px_eoc),
      .px_eos   (px_eos),
      .busy     (mg_busy)
  );

  // pass_cfg is read by the control
endmodule
