// ----------------------------------------------------------------------------
// lsn_part_idp: the input side's IDP-control partition (partitions page,
// Input side, IDP-control partition).
// The IDP control (lsn_idp_ctl, with its copy flops to the eight row FSMs of
// lsn_part_rowfsm) <-> input tracker (lsn_trk, its injection filter and
// MBIST bus copy); the row FSMs' pixel FIFOs and the merge onto the pixel
// bus to lsn_part_alloc; the input side's status collection.
// Latency: every output to another partition leaves a flop: the IDP
// control's and the tracker's own flops and copies, the pop flops to the
// row FSMs, the merge's skid buffer, one output register for status levels,
// tracker events and performance bits, and the filter's done flop. One
// exemption: trk_mbist_rdata is the tracker RAM's raw MBIST read data, which
// lsn_part_pmem registers (MBIST read latency).
// Handshakes: tracker lookups inside; the pixel FIFOs on credits kept in the
// row FSMs; pixel bus valid/ready; events one-cycle pulses.
// Control: layer_cfg / pass_cfg stable through the layer / pass; pass_start
// and flush are the input side's copies, LSN_BND_CTL_LAT after seq's, seen
// in the same cycle as lsn_part_pmem. The writer position (wr_*) and
// unp_pass_done are lsn_unpack_wq's flops in lsn_part_pmem.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_idp #(
    parameter integer LCW      = 409,                                     // LC_W of lsn_defs.vh
    parameter integer PCW      = 140,                                     // PC_W of lsn_defs.vh
    parameter integer NFSM     = 8,                                       // LSN_NFSM of lsn_defs.vh
    // event address bits that cross the boundary (the rest are zero)
    parameter integer PM_EA_W  = $clog2(`LSN_PM_LINES),
    parameter integer TRK_EA_W = $clog2(`LSN_TRK_ROWS * `LSN_MAX_GROUPS)
) (
    input  wire                clk,
    input  wire                rst_n,
    // control (the input side's copies)
    input  wire [     LCW-1:0] layer_cfg,
    input  wire [     PCW-1:0] pass_cfg,
    input  wire                pass_start,
    input  wire                flush,
    // unpacker (lsn_part_unpack): tracker writes, free space, status flops
    input  wire                trk_wr_valid,
    input  wire [         8:0] trk_wr_row,
    input  wire [         2:0] trk_wr_grp,
    input  wire [ PM_EA_W-1:0] trk_wr_line,
    input  wire                wr_wrap_ev,
    output wire [ PM_EA_W-1:0] tail_line,        // tracker flop
    output wire                tail_stable,      // tracker flop
    output wire [         9:0] stripe_bot_row,   // IDP control flop
    input  wire                unp_idle,         // lsn_part_unpack's idle flop
    input  wire                unp_stall,        // its stall_space flop
    input  wire                unp_progress,     // its in_progress flop
    // pixel-memory partition (lsn_part_pmem): writer position, queue status
    input  wire [         9:0] wr_row,           // lsn_unpack_wq flops
    input  wire [         2:0] wr_grp,
    input  wire [ PM_EA_W-1:0] wr_line,
    input  wire                unp_pass_done,    // lsn_unpack_wq flop
    input  wire                wq_busy,          // flop: the queue holds or takes a line
    output wire [       143:0] trk_mbist_rdata,  // raw RAM read data (exempt)
    // row FSMs (lsn_part_rowfsm): control, from flops
    output wire [    NFSM-1:0] f_clr,
    output wire [    NFSM-1:0] f_launch,
    output wire [    NFSM-1:0] f_pad,
    output wire [ NFSM*10-1:0] f_row_y,
    output wire [         2:0] f_ngrp_m1,
    output wire                f_int8,
    output wire [         7:0] f_n_full,
    output wire [         7:0] f_n_last,
    output wire [        12:0] f_seg_full,
    output wire [        12:0] f_seg_last,
    output wire [        79:0] f_chbase,
    output wire [    NFSM-1:0] f_s_we,
    output wire [         2:0] f_s_grp,
    output wire [ PM_EA_W-1:0] f_s_line,
    output wire [        12:0] f_wpos,
    output wire                f_cur_started,
    output wire [ PM_EA_W-1:0] f_wr_line,
    output wire                f_resident,
    // row FSMs: pixel FIFOs and status
    input  wire [    NFSM-1:0] f_ent_valid,
    input  wire [ NFSM*56-1:0] f_ent_data,
    output wire [    NFSM-1:0] f_ent_pop,        // flops
    input  wire [    NFSM-1:0] f_done,
    input  wire [    NFSM-1:0] f_idle,
    input  wire [    NFSM-1:0] f_zero_skip,
    input  wire [    NFSM-1:0] f_stall,
    // pixel bus to lsn_part_alloc
    output wire                px_valid,         // merge skid buffer (flops)
    input  wire                px_ready,
    output wire [         3:0] px_pix,
    output wire [    4*16-1:0] px_value,
    output wire [    4*10-1:0] px_chan,
    output wire [     4*3-1:0] px_row,
    output wire [         9:0] px_col,
    output wire                px_eoc,
    output wire                px_eos,
    input  wire                alloc_idle,       // lsn_part_alloc's idle flop
    // status levels to seq
    output wire                idp_pass_done,
    output wire                trk_resident,
    output wire                inp_idle,
    // error events to safety
    output wire                trk_ce_ev,
    output wire                trk_ue_ev,
    output wire [TRK_EA_W-1:0] trk_err_addr,
    // error injection from safety
    input  wire [         1:0] inj_ecc_trk,
    output wire                inj_done_trk,
    input  wire                inj_once,
    // performance and progress
    output wire                stall_input,
    output wire                zero_skip,
    output wire                inp_progress,
    // test: the block's MBIST port {wdata, we, addr, id, en} and PORT_ENABLE
    input  wire                scan_en,
    input  wire [       169:0] mb_port,          // LSN_HB_MB_W
    input  wire                mb_port_enable
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer LA_W = LSN_PM_LA_W;
  localparam integer ENT_W = 56;  // pixel FIFO entry
  localparam integer AW = 40;  // event address width
  localparam integer TRK_ENTRY_W = $clog2(LSN_TRK_ROWS * LSN_MAX_GROUPS);  // tracker entry
  // MBIST copy widths: those of lsn_part_pmem's bank copies, so that the
  // tracker sees the address bits it saw with one cell for both
  localparam integer MB_AW = (LSN_PM_BA_W > TRK_ENTRY_W) ? LSN_PM_BA_W : TRK_ENTRY_W;

  generate
    if (LCW != LC_W || PCW != PC_W || NFSM != LSN_NFSM) begin : g_bad_param
      $error("lsn_part_idp: parameters differ from lsn_defs.vh");
    end
    if (PM_EA_W != LSN_PM_LA_W || TRK_EA_W != TRK_ENTRY_W) begin : g_bad_ea
      $error("lsn_part_idp: event address widths differ from the units'");
    end
  endgenerate

  // ------------------------------------------------------------------ tracker
  wire [1:0] trk_inj;
  wire       trk_inj_done;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj_trk (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_trk),
      .once     (inj_once),
      .done_out (inj_done_trk),
      .req_unit (trk_inj),
      .done_unit(trk_inj_done)
  );

  // The tracker's MBIST bus copy, loaded in the cycle of lsn_part_pmem's
  // bank copies (partitions page, MBIST bus copies)
  wire         mb_en;
  wire [  7:0] mb_id;
  wire [ 15:0] mb_addr;
  wire         mb_we;
  wire [143:0] mb_wdata;

  lsn_bnd_mbcp #(
      .NCP(1),
      .AW (MB_AW),
      .DW (LSN_LINE_W + 9)
  ) u_mbcp (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_enable(mb_port_enable),
      .mb_port    (mb_port),
      .cp_en      (mb_en),
      .cp_id      (mb_id),
      .cp_addr    (mb_addr),
      .cp_we      (mb_we),
      .cp_wdata   (mb_wdata)
  );

  wire [     9:0] keep_row;
  wire            trk_rd_valid;
  wire            trk_rd_ready;
  wire [     8:0] trk_rd_row;
  wire [     2:0] trk_rd_grp;
  wire            trk_rd_resp_valid;
  wire [LA_W-1:0] trk_rd_resp_line;
  wire            trk_resident_u;
  wire            trk_ce;
  wire            trk_ue;
  wire [  AW-1:0] trk_addr;
  wire            trk_rd_busy;

  lsn_trk #(
      .LINES(LSN_PM_LINES),
      .ROWS (LSN_TRK_ROWS),
      .LCW  (LCW),
      .PCW  (PCW)
  ) u_trk (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (pass_start),
      .trk_wr_valid (trk_wr_valid),
      .trk_wr_row   (trk_wr_row),
      .trk_wr_grp   (trk_wr_grp),
      .trk_wr_line  (trk_wr_line),
      .wr_wrap_ev   (wr_wrap_ev),
      .keep_row     (keep_row),
      .tail_line    (tail_line),
      .tail_stable  (tail_stable),
      .rd_valid     (trk_rd_valid),
      .rd_ready     (trk_rd_ready),
      .rd_row       (trk_rd_row),
      .rd_grp       (trk_rd_grp),
      .rd_resp_valid(trk_rd_resp_valid),
      .rd_resp_line (trk_rd_resp_line),
      .trk_resident (trk_resident_u),
      .ce_ev        (trk_ce),
      .ue_ev        (trk_ue),
      .err_addr     (trk_addr),
      .rd_busy      (trk_rd_busy),
      .inj_ecc      (trk_inj),
      .inj_done     (trk_inj_done),
      .scan_en      (scan_en),
      .mbist_en     (mb_en),
      .mbist_id     (mb_id),
      .mbist_addr   (mb_addr),
      .mbist_we     (mb_we),
      .mbist_wdata  (mb_wdata),
      .mbist_rdata  (trk_mbist_rdata)
  );

  // ------------------------------------------------------------------ IDP control
  wire            fifo_clr;
  wire            mg_clr;
  wire [NFSM-1:0] mg_used;
  wire [     9:0] mg_x_last;
  wire [     9:0] mg_nstr_m1;
  wire            mg_en;
  wire            mg_busy;
  wire            eos_fire;
  wire            idp_done;
  wire            idp_idle;
  wire            idp_zero_skip;
  wire            idp_stall_input;

  assign eos_fire = px_valid & px_ready & px_eos;

  lsn_idp_ctl #(
      .FSM_LAT(LSN_BND_FSM_LAT)
  ) u_idp_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .pass_start       (pass_start),
      .wr_row           (wr_row),
      .wr_grp           (wr_grp),
      .wr_line          (wr_line),
      .resident         (pass_cfg[PC_RESID]),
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
      .mg_x_last        (mg_x_last),
      .mg_nstr_m1       (mg_nstr_m1),
      .mg_en            (mg_en),
      .mg_busy          (mg_busy),
      .eos_fire         (eos_fire),
      .idp_pass_done    (idp_done),
      .idp_idle         (idp_idle),
      .zero_skip        (idp_zero_skip),
      .stall_input      (idp_stall_input)
  );

  // ------------------------------------------------------------------ pixel FIFOs and merge
  // The FIFOs' credits are kept in the row FSMs; each pop returns to its FSM
  // through one flop, hence one entry more than the unit's depth. fifo_clr
  // covers the cycle in which the FSMs see their copy of clr.
  wire [      NFSM-1:0] ent_valid;
  wire [      NFSM-1:0] ent_pop;
  wire [NFSM*ENT_W-1:0] ent_data;
  reg  [      NFSM-1:0] ent_pop_q;

  genvar gi;
  generate
    for (gi = 0; gi < NFSM; gi = gi + 1) begin : g_px_fifo
      // the FSM's credits keep its FIFO from overflowing
      wire                              unused_wr_ready;
      wire [$clog2(LSN_BND_PX_DEPTH):0] unused_count;

      lsn_sync_fifo #(
          .WIDTH(ENT_W),
          .DEPTH(LSN_BND_PX_DEPTH)
      ) u_px_fifo (
          .clk     (clk),
          .rst_n   (rst_n),
          .clr     (fifo_clr),
          .wr_valid(f_ent_valid[gi]),
          .wr_ready(unused_wr_ready),
          .wr_data (f_ent_data[gi*ENT_W+:ENT_W]),
          .rd_valid(ent_valid[gi]),
          .rd_ready(ent_pop[gi]),
          .rd_data (ent_data[gi*ENT_W+:ENT_W]),
          .count   (unused_count)
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_pop_q <= {NFSM{1'b0}};
    end else begin
      ent_pop_q <= ent_pop;
    end
  end

  assign f_ent_pop = ent_pop_q;

  lsn_idp_merge #(
      .NFSM(NFSM)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (mg_clr),
      .used     (mg_used),
      .x_last   (mg_x_last),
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

  // ------------------------------------------------------------------ output register
  // One flop per status level, event and performance bit, so that nothing
  // but a flop drives a port (partitions page). The input side is done with
  // a pass when the IDP manager has decoded every stripe and the unpacker
  // has written the whole map: with floor pooling the last input rows are
  // never decoded, yet the next pass must not start (nor seq read
  // trk_resident) while they are still being written. wq_busy is high in
  // every cycle in which the write queue holds a line (lsn_part_pmem), so
  // the input side is never idle with a line still to be written.
  reg                 pass_done_q;
  reg                 resident_q;
  reg                 idle_q;
  reg                 trk_ce_q;
  reg                 trk_ue_q;
  reg  [TRK_EA_W-1:0] trk_addr_q;
  reg                 stall_q;
  reg                 zero_skip_q;
  reg                 progress_q;

  // A tracker read cancelled by a flush still reports its ECC event: the
  // side stays busy until the event is in trk_ce_q / trk_ue_q with the idle.
  wire                idle_d = unp_idle && !wq_busy && idp_idle && alloc_idle && !trk_rd_busy;
  wire                progress_d = (px_valid && px_ready) || unp_progress;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_q <= 1'b0;
      resident_q  <= 1'b0;
      idle_q      <= 1'b1;
      trk_ce_q    <= 1'b0;
      trk_ue_q    <= 1'b0;
      stall_q     <= 1'b0;
      zero_skip_q <= 1'b0;
      progress_q  <= 1'b0;
    end else begin
      pass_done_q <= idp_done && unp_pass_done;
      resident_q  <= trk_resident_u;
      idle_q      <= idle_d;
      trk_ce_q    <= trk_ce;
      trk_ue_q    <= trk_ue;
      stall_q     <= idp_stall_input || unp_stall;
      zero_skip_q <= idp_zero_skip;
      progress_q  <= progress_d;
    end
  end

  // The tracker address is a RAM word address: only its low bits cross (the
  // host side zero-extends it), so that no port bit is a constant.
  wire unused_ea_bits = ^trk_addr[AW-1:TRK_EA_W];

  always @(posedge clk) begin
    if (trk_ce || trk_ue) trk_addr_q <= trk_addr[TRK_EA_W-1:0];
  end

  assign idp_pass_done = pass_done_q;
  assign trk_resident  = resident_q;
  assign inp_idle      = idle_q;
  assign trk_ce_ev     = trk_ce_q;
  assign trk_ue_ev     = trk_ue_q;
  assign trk_err_addr  = trk_addr_q;
  assign stall_input   = stall_q;
  assign zero_skip     = zero_skip_q;
  assign inp_progress  = progress_q;

endmodule
