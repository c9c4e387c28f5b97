// ----------------------------------------------------------------------------
// lsn_part_input: the input side (partitions page, Input side). A wrapper
// with no logic and no layout of its own: lsn_part_unpack (group-stream
// receiver, the unpacker's parser and line assembly), lsn_part_pmem (the
// unpacker's write queue, pixmem), lsn_part_idp (IDP control, trk, pixel
// FIFOs, merge, status), the LSN_NFSM row FSMs (lsn_part_rowfsm, one module)
// and lsn_part_alloc (allocator and lane senders), connected by wires.
// Latency: every output leaves a flop of one of those partitions; the
// boundaries between them are described on the partitions page.
// Handshakes: the group link and the lane links run on credits; events are
// one-cycle pulses with their address; status levels are levels.
// Control: layer_cfg / pass_cfg stable through the layer / pass; pass_start
// and flush are this side's copies, LSN_BND_CTL_LAT after seq's; each copy
// flop fans out to lsn_part_unpack, lsn_part_pmem, lsn_part_idp and
// lsn_part_alloc.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_input #(
    parameter integer LCW      = 409,                                     // LC_W of lsn_defs.vh
    parameter integer PCW      = 140,                                     // PC_W of lsn_defs.vh
    parameter integer AXI_DW   = `LSN_AXI_DW,
    parameter integer C        = `LSN_NUM_SLICES,
    parameter integer EW       = 42,                                      // PXE_W of lsn_defs.vh
    // event address bits that cross the boundary (the rest are zero)
    parameter integer PM_EA_W  = $clog2(`LSN_PM_LINES),
    parameter integer TRK_EA_W = $clog2(`LSN_TRK_ROWS * `LSN_MAX_GROUPS)
) (
    input  wire                clk,
    input  wire                rst_n,
    // control (this partition's copies)
    input  wire [     LCW-1:0] layer_cfg,
    input  wire [     PCW-1:0] pass_cfg,
    input  wire                pass_start,
    input  wire                flush,
    // group link from the host side
    input  wire                gx_valid,
    input  wire [         2:0] gx_grp,
    input  wire [  AXI_DW-1:0] gx_data,
    input  wire                gx_end,
    output wire [         7:0] gx_credit,
    output wire [         7:0] gx_done,
    output wire [         2:0] gx_rsv_grp,
    // lane links to the slices
    output wire [       C-1:0] lx_valid,
    output wire [    C*EW-1:0] lx_entry,
    input  wire [       C-1:0] lx_credit,
    // status levels to seq
    output wire                idp_pass_done,
    output wire                trk_resident,
    output wire                inp_idle,
    // error events to safety
    output wire                pm_ce_ev,
    output wire                pm_ue_ev,
    output wire [ PM_EA_W-1:0] pm_err_addr,
    output wire                trk_ce_ev,
    output wire                trk_ue_ev,
    output wire [TRK_EA_W-1:0] trk_err_addr,
    output wire                fmt_ev,
    output wire [        39:0] fmt_addr,
    output wire                ovf_ev,
    output wire [        39:0] ovf_addr,
    // error injection from safety
    input  wire [         1:0] inj_ecc_pm,
    output wire                inj_done_pm,
    input  wire [         1:0] inj_ecc_trk,
    output wire                inj_done_trk,
    input  wire                inj_once,
    // performance and progress
    output wire                stall_input,
    output wire                zero_skip,
    output wire                inp_progress,
    // test: the block's MBIST port {wdata, we, addr, id, en} and PORT_ENABLE
    // (lsn_part_pmem and lsn_part_idp register their copies)
    input  wire                scan_en,
    input  wire [       169:0] mb_port,         // LSN_HB_MB_W
    input  wire                mb_port_enable,
    output wire [       143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer NFSM = LSN_NFSM;
  localparam integer LA_W = LSN_PM_LA_W;
  localparam integer ENT_W = 56;  // pixel FIFO entry

  generate
    if (LCW != LC_W || PCW != PC_W || AXI_DW != LSN_AXI_DW || C != LSN_C || EW != PXE_W)
    begin : g_bad_param
      $error("lsn_part_input: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ wires between the partitions
  wire [      NFSM-1:0] f_clr;
  wire [      NFSM-1:0] f_launch;
  wire [      NFSM-1:0] f_pad;
  wire [   NFSM*10-1:0] f_row_y;
  wire [           2:0] f_ngrp_m1;
  wire                  f_int8;
  wire [           7:0] f_n_full;
  wire [           7:0] f_n_last;
  wire [          12:0] f_seg_full;
  wire [          12:0] f_seg_last;
  wire [          79:0] f_chbase;
  wire [      NFSM-1:0] f_s_we;
  wire [           2:0] f_s_grp;
  wire [      LA_W-1:0] f_s_line;
  wire [          12:0] f_wpos;
  wire                  f_cur_started;
  wire [      LA_W-1:0] f_wr_line;
  wire                  f_resident;
  wire [      NFSM-1:0] f_pm_rd_req;
  wire [ NFSM*LA_W-1:0] f_pm_rd_addr;
  wire [      NFSM-1:0] f_pm_rd_gnt;
  wire [      NFSM-1:0] f_pm_rd_valid;
  wire [  NFSM*128-1:0] f_pm_rd_data;
  wire [      NFSM-1:0] f_pm_rd_ue;
  wire [      NFSM-1:0] f_ent_valid;
  wire [NFSM*ENT_W-1:0] f_ent_data;
  wire [      NFSM-1:0] f_ent_pop;
  wire [      NFSM-1:0] f_done;
  wire [      NFSM-1:0] f_idle;
  wire [      NFSM-1:0] f_zero_skip;
  wire [      NFSM-1:0] f_stall;
  wire                  px_valid;
  wire                  px_ready;
  wire [           3:0] px_pix;
  wire [      4*16-1:0] px_value;
  wire [      4*10-1:0] px_chan;
  wire [       4*3-1:0] px_row;
  wire [           9:0] px_col;
  wire                  px_eoc;
  wire                  px_eos;
  wire                  alloc_idle;
  wire                  wq_valid;
  wire [    LA_W+141:0] wq_data;
  wire                  wq_credit;
  wire                  wq_err;
  wire                  trk_wr_valid;
  wire [           8:0] trk_wr_row;
  wire [           2:0] trk_wr_grp;
  wire [      LA_W-1:0] trk_wr_line;
  wire                  wr_wrap_ev;
  wire [      LA_W-1:0] tail_line;
  wire                  tail_stable;
  wire [           9:0] stripe_bot_row;
  wire                  unp_idle;
  wire                  unp_stall;
  wire                  unp_progress;
  wire [           9:0] wr_row;
  wire [           2:0] wr_grp;
  wire [      LA_W-1:0] wr_line;
  wire                  unp_pass_done;
  wire                  wq_busy;
  wire [         143:0] trk_mbist_rdata;

  // ------------------------------------------------------------------ unpacker partition
  lsn_part_unpack #(
      .LCW   (LCW),
      .PCW   (PCW),
      .AXI_DW(AXI_DW),
      .LA_W  (LA_W)
  ) u_part_unpack (
      .clk           (clk),
      .rst_n         (rst_n),
      .layer_cfg     (layer_cfg),
      .pass_cfg      (pass_cfg),
      .pass_start    (pass_start),
      .flush         (flush),
      .gx_valid      (gx_valid),
      .gx_grp        (gx_grp),
      .gx_data       (gx_data),
      .gx_end        (gx_end),
      .gx_credit     (gx_credit),
      .gx_done       (gx_done),
      .gx_rsv_grp    (gx_rsv_grp),
      .wq_valid      (wq_valid),
      .wq_data       (wq_data),
      .wq_credit     (wq_credit),
      .wq_err        (wq_err),
      .trk_wr_valid  (trk_wr_valid),
      .trk_wr_row    (trk_wr_row),
      .trk_wr_grp    (trk_wr_grp),
      .trk_wr_line   (trk_wr_line),
      .wr_wrap_ev    (wr_wrap_ev),
      .tail_line     (tail_line),
      .tail_stable   (tail_stable),
      .stripe_bot_row(stripe_bot_row),
      .unp_idle      (unp_idle),
      .fmt_ev        (fmt_ev),
      .fmt_addr      (fmt_addr),
      .ovf_ev        (ovf_ev),
      .ovf_addr      (ovf_addr),
      .stall_space   (unp_stall),
      .in_progress   (unp_progress)
  );

  // ------------------------------------------------------------------ pixel-memory partition
  lsn_part_pmem #(
      .LCW    (LCW),
      .PCW    (PCW),
      .NFSM   (NFSM),
      .PM_EA_W(PM_EA_W)
  ) u_part_pmem (
      .clk            (clk),
      .rst_n          (rst_n),
      .layer_cfg      (layer_cfg),
      .pass_cfg       (pass_cfg),
      .pass_start     (pass_start),
      .flush          (flush),
      .wq_valid       (wq_valid),
      .wq_data        (wq_data),
      .wq_credit      (wq_credit),
      .wq_err         (wq_err),
      .trk_wr_valid   (trk_wr_valid),
      .wr_row         (wr_row),
      .wr_grp         (wr_grp),
      .wr_line        (wr_line),
      .unp_pass_done  (unp_pass_done),
      .wq_busy        (wq_busy),
      .trk_mbist_rdata(trk_mbist_rdata),
      .f_pm_rd_req    (f_pm_rd_req),
      .f_pm_rd_addr   (f_pm_rd_addr),
      .f_pm_rd_gnt    (f_pm_rd_gnt),
      .f_pm_rd_valid  (f_pm_rd_valid),
      .f_pm_rd_data   (f_pm_rd_data),
      .f_pm_rd_ue     (f_pm_rd_ue),
      .pm_ce_ev       (pm_ce_ev),
      .pm_ue_ev       (pm_ue_ev),
      .pm_err_addr    (pm_err_addr),
      .inj_ecc_pm     (inj_ecc_pm),
      .inj_done_pm    (inj_done_pm),
      .inj_once       (inj_once),
      .scan_en        (scan_en),
      .mb_port        (mb_port),
      .mb_port_enable (mb_port_enable),
      .mbist_rdata    (mbist_rdata)
  );

  // ------------------------------------------------------------------ IDP-control partition
  lsn_part_idp #(
      .LCW     (LCW),
      .PCW     (PCW),
      .NFSM    (NFSM),
      .PM_EA_W (PM_EA_W),
      .TRK_EA_W(TRK_EA_W)
  ) u_part_idp (
      .clk            (clk),
      .rst_n          (rst_n),
      .layer_cfg      (layer_cfg),
      .pass_cfg       (pass_cfg),
      .pass_start     (pass_start),
      .flush          (flush),
      .trk_wr_valid   (trk_wr_valid),
      .trk_wr_row     (trk_wr_row),
      .trk_wr_grp     (trk_wr_grp),
      .trk_wr_line    (trk_wr_line),
      .wr_wrap_ev     (wr_wrap_ev),
      .tail_line      (tail_line),
      .tail_stable    (tail_stable),
      .stripe_bot_row (stripe_bot_row),
      .unp_idle       (unp_idle),
      .unp_stall      (unp_stall),
      .unp_progress   (unp_progress),
      .wr_row         (wr_row),
      .wr_grp         (wr_grp),
      .wr_line        (wr_line),
      .unp_pass_done  (unp_pass_done),
      .wq_busy        (wq_busy),
      .trk_mbist_rdata(trk_mbist_rdata),
      .f_clr          (f_clr),
      .f_launch       (f_launch),
      .f_pad          (f_pad),
      .f_row_y        (f_row_y),
      .f_ngrp_m1      (f_ngrp_m1),
      .f_int8         (f_int8),
      .f_n_full       (f_n_full),
      .f_n_last       (f_n_last),
      .f_seg_full     (f_seg_full),
      .f_seg_last     (f_seg_last),
      .f_chbase       (f_chbase),
      .f_s_we         (f_s_we),
      .f_s_grp        (f_s_grp),
      .f_s_line       (f_s_line),
      .f_wpos         (f_wpos),
      .f_cur_started  (f_cur_started),
      .f_wr_line      (f_wr_line),
      .f_resident     (f_resident),
      .f_ent_valid    (f_ent_valid),
      .f_ent_data     (f_ent_data),
      .f_ent_pop      (f_ent_pop),
      .f_done         (f_done),
      .f_idle         (f_idle),
      .f_zero_skip    (f_zero_skip),
      .f_stall        (f_stall),
      .px_valid       (px_valid),
      .px_ready       (px_ready),
      .px_pix         (px_pix),
      .px_value       (px_value),
      .px_chan        (px_chan),
      .px_row         (px_row),
      .px_col         (px_col),
      .px_eoc         (px_eoc),
      .px_eos         (px_eos),
      .alloc_idle     (alloc_idle),
      .idp_pass_done  (idp_pass_done),
      .trk_resident   (trk_resident),
      .inp_idle       (inp_idle),
      .trk_ce_ev      (trk_ce_ev),
      .trk_ue_ev      (trk_ue_ev),
      .trk_err_addr   (trk_err_addr),
      .inj_ecc_trk    (inj_ecc_trk),
      .inj_done_trk   (inj_done_trk),
      .inj_once       (inj_once),
      .stall_input    (stall_input),
      .zero_skip      (zero_skip),
      .inp_progress   (inp_progress),
      .scan_en        (scan_en),
      .mb_port        (mb_port),
      .mb_port_enable (mb_port_enable)
  );

  // ------------------------------------------------------------------ row-FSM partitions
  genvar gi;
  generate
    for (gi = 0; gi < NFSM; gi = gi + 1) begin : g_fsm
      lsn_part_rowfsm #(
          .LA_W(LA_W),
          .NGRP(LSN_MAX_GROUPS)
      ) u_part_rowfsm (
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
          .wpos       (f_wpos),
          .cur_started(f_cur_started),
          .wr_line    (f_wr_line),
          .resident   (f_resident),
          .pm_rd_req  (f_pm_rd_req[gi]),
          .pm_rd_addr (f_pm_rd_addr[gi*LA_W+:LA_W]),
          .pm_rd_gnt  (f_pm_rd_gnt[gi]),
          .pm_rd_valid(f_pm_rd_valid[gi]),
          .pm_rd_data (f_pm_rd_data[gi*128+:128]),
          .pm_rd_ue   (f_pm_rd_ue[gi]),
          .ent_valid  (f_ent_valid[gi]),
          .ent_data   (f_ent_data[gi*ENT_W+:ENT_W]),
          .ent_pop    (f_ent_pop[gi]),
          .done       (f_done[gi]),
          .idle       (f_idle[gi]),
          .zero_skip  (f_zero_skip[gi]),
          .stall_input(f_stall[gi])
      );
    end
  endgenerate

  // ------------------------------------------------------------------ allocator partition
  lsn_part_alloc #(
      .LCW(LCW),
      .C  (C),
      .EW (EW)
  ) u_part_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .layer_cfg (layer_cfg),
      .flush     (flush),
      .px_valid  (px_valid),
      .px_ready  (px_ready),
      .px_pix    (px_pix),
      .px_value  (px_value),
      .px_chan   (px_chan),
      .px_row    (px_row),
      .px_col    (px_col),
      .px_eoc    (px_eoc),
      .px_eos    (px_eos),
      .lx_valid  (lx_valid),
      .lx_entry  (lx_entry),
      .lx_credit (lx_credit),
      .alloc_idle(alloc_idle)
  );

endmodule
