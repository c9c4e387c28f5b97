// ----------------------------------------------------------------------------
// lsn_part_pmem: the input side's pixel-memory partition (partitions page,
// Input side).
// The unpacker's write queue and writer position (lsn_unpack_wq, fed by
// lsn_part_unpack) -> pixel memory <- IDP control <-> input tracker; the
// pixel FIFOs of the eight row FSMs (lsn_part_rowfsm) and the merge onto the
// pixel bus to lsn_part_alloc; the injection filters (lsn_bnd_inj) of the
// pixel memory and the tracker; MBIST bus copies per bank and for the tracker.
// Latency: every output to another partition leaves a flop: the queue's
// credit flop, the tracker's and IDP control's own flops, the IDP control's
// copies, registered grants, answers and pops to the row FSMs, the merge's
// skid buffer, one output register for status, events, performance bits and
// MBIST read data, and the injection filters' done flops.
// Handshakes: queue entries on credits; row-FSM reads req/gnt, the grant seen
// one cycle late (the request is masked in the cycle after its grant); the
// pixel FIFOs on credits; pixel bus valid/ready; events one-cycle pulses.
// Control: layer_cfg / pass_cfg stable through the layer / pass; pass_start
// and flush are this partition's copies, LSN_BND_CTL_LAT after seq's.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_pmem #(
    parameter integer LCW      = 409,                                     // LC_W of lsn_defs.vh
    parameter integer PCW      = 140,                                     // PC_W of lsn_defs.vh
    parameter integer NFSM     = 8,                                       // LSN_NFSM of lsn_defs.vh
    // event address bits that cross the boundary (the rest are zero)
    parameter integer PM_EA_W  = $clog2(`LSN_PM_LINES),
    parameter integer TRK_EA_W = $clog2(`LSN_TRK_ROWS * `LSN_MAX_GROUPS)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // control (this partition's copies)
    input  wire [         LCW-1:0] layer_cfg,
    input  wire [         PCW-1:0] pass_cfg,
    input  wire                    pass_start,
    input  wire                    flush,
    // unpacker (lsn_part_unpack): write-queue link, tracker writes, free space
    input  wire                    wq_valid,
    input  wire [   PM_EA_W+141:0] wq_data,         // {last, row, grp, addr, line}
    output wire                    wq_credit,       // flop: a line of the queue is written
    input  wire                    wq_err,          // the queue is dropped (format error)
    input  wire                    trk_wr_valid,
    input  wire [             8:0] trk_wr_row,
    input  wire [             2:0] trk_wr_grp,
    input  wire [     PM_EA_W-1:0] trk_wr_line,
    input  wire                    wr_wrap_ev,
    output wire [     PM_EA_W-1:0] tail_line,       // tracker flop
    output wire                    tail_stable,     // tracker flop
    output wire [             9:0] stripe_bot_row,  // IDP control flop
    input  wire                    unp_idle,        // lsn_part_unpack's idle flop
    input  wire                    unp_stall,       // its stall_space flop
    input  wire                    unp_progress,    // its in_progress flop
    // row FSMs (lsn_part_rowfsm): control, from flops
    output wire [        NFSM-1:0] f_clr,
    output wire [        NFSM-1:0] f_launch,
    output wire [        NFSM-1:0] f_pad,
    output wire [     NFSM*10-1:0] f_row_y,
    output wire [             2:0] f_ngrp_m1,
    output wire                    f_int8,
    output wire [             7:0] f_n_full,
    output wire [             7:0] f_n_last,
    output wire [            12:0] f_seg_full,
    output wire [            12:0] f_seg_last,
    output wire [            79:0] f_chbase,
    output wire [        NFSM-1:0] f_s_we,
    output wire [             2:0] f_s_grp,
    output wire [     PM_EA_W-1:0] f_s_line,
    output wire [            12:0] f_wpos,
    output wire                    f_cur_started,
    output wire [     PM_EA_W-1:0] f_wr_line,
    output wire                    f_resident,
    // row FSMs: pixel-memory read ports
    input  wire [        NFSM-1:0] f_pm_rd_req,
    input  wire [NFSM*PM_EA_W-1:0] f_pm_rd_addr,
    output wire [        NFSM-1:0] f_pm_rd_gnt,     // flops: the grant of the last cycle
    output wire [        NFSM-1:0] f_pm_rd_valid,   // flops
    output wire [    NFSM*128-1:0] f_pm_rd_data,    // flops
    output wire [        NFSM-1:0] f_pm_rd_ue,      // flops
    // row FSMs: pixel FIFOs and status
    input  wire [        NFSM-1:0] f_ent_valid,
    input  wire [     NFSM*56-1:0] f_ent_data,
    output wire [        NFSM-1:0] f_ent_pop,       // flops
    input  wire [        NFSM-1:0] f_done,
    input  wire [        NFSM-1:0] f_idle,
    input  wire [        NFSM-1:0] f_zero_skip,
    input  wire [        NFSM-1:0] f_stall,
    // pixel bus to lsn_part_alloc
    output wire                    px_valid,        // merge skid buffer (flops)
    input  wire                    px_ready,
    output wire [             3:0] px_pix,
    output wire [        4*16-1:0] px_value,
    output wire [        4*10-1:0] px_chan,
    output wire [         4*3-1:0] px_row,
    output wire [             9:0] px_col,
    output wire                    px_eoc,
    output wire                    px_eos,
    input  wire                    alloc_idle,      // lsn_part_alloc's idle flop
    // status levels to seq
    output wire                    idp_pass_done,
    output wire                    trk_resident,
    output wire                    inp_idle,
    // error events to safety
    output wire                    pm_ce_ev,
    output wire                    pm_ue_ev,
    output wire [     PM_EA_W-1:0] pm_err_addr,
    output wire                    trk_ce_ev,
    output wire                    trk_ue_ev,
    output wire [    TRK_EA_W-1:0] trk_err_addr,
    // error injection from safety
    input  wire [             1:0] inj_ecc_pm,
    output wire                    inj_done_pm,
    input  wire [             1:0] inj_ecc_trk,
    output wire                    inj_done_trk,
    input  wire                    inj_once,
    // performance and progress
    output wire                    stall_input,
    output wire                    zero_skip,
    output wire                    inp_progress,
    // test: the block's MBIST port {wdata, we, addr, id, en} and PORT_ENABLE
    input  wire                    scan_en,
    input  wire [           169:0] mb_port,         // LSN_HB_MB_W
    input  wire                    mb_port_enable,
    output wire [           143:0] mbist_rdata
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  localparam integer LA_W = LSN_PM_LA_W;
  localparam integer ENT_W = 56;  // pixel FIFO entry
  localparam integer AW = 40;  // event address width
  localparam integer TRK_ENTRY_W = $clog2(LSN_TRK_ROWS * LSN_MAX_GROUPS);  // tracker entry
  localparam integer NB = LSN_PM_BANKS;

  generate
    if (LCW != LC_W || PCW != PC_W || NFSM != LSN_NFSM) begin : g_bad_param
      $error("lsn_part_pmem: parameters differ from lsn_defs.vh");
    end
    if (PM_EA_W != LSN_PM_LA_W || TRK_EA_W != TRK_ENTRY_W) begin : g_bad_ea
      $error("lsn_part_pmem: event address widths differ from the units'");
    end
  endgenerate

  // ------------------------------------------------------------------ injection filters
  wire [1:0] pm_inj;
  wire       pm_inj_done;
  wire [1:0] trk_inj;
  wire       trk_inj_done;

  lsn_bnd_inj #(
      .W(2)
  ) u_inj_pm (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_in   (inj_ecc_pm),
      .once     (inj_once),
      .done_out (inj_done_pm),
      .req_unit (pm_inj),
      .done_unit(pm_inj_done)
  );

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

  // ------------------------------------------------------------------ input side units
  wire                pm_wr_req;
  wire                pm_wr_gnt;
  wire [    LA_W-1:0] pm_wr_addr;
  wire [       127:0] pm_wr_data;
  wire [         9:0] wr_row;
  wire [         2:0] wr_grp;
  wire [    LA_W-1:0] wr_line;
  wire [         9:0] keep_row;
  wire                unp_pass_done;
  wire                trk_rd_valid;
  wire                trk_rd_ready;
  wire [         8:0] trk_rd_row;
  wire [         2:0] trk_rd_grp;
  wire                trk_rd_resp_valid;
  wire [    LA_W-1:0] trk_rd_resp_line;
  wire                trk_resident_u;
  wire                trk_ce;
  wire                trk_ue;
  wire [      AW-1:0] trk_addr;
  wire [    NFSM-1:0] pm_rd_req;
  wire [    NFSM-1:0] pm_rd_gnt;
  wire [    NFSM-1:0] pm_rd_valid;
  wire [NFSM*128-1:0] pm_rd_data;
  wire [    NFSM-1:0] pm_rd_ue;
  wire                pm_ce;
  wire                pm_ue;
  wire [      AW-1:0] pm_addr;
  wire [       143:0] pm_mbist_rdata;
  wire [       143:0] trk_mbist_rdata;
  wire                idp_done;
  wire                idp_idle;
  wire                idp_zero_skip;
  wire                idp_stall_input;

  // write queue and writer position of the unpacker (its parser and line
  // assembly are in lsn_part_unpack); a line written returns its credit
  wire                unp_restart = flush | (pass_start & ~pass_cfg[PC_RESID]);
  wire                wq_pop;
  wire                wq_busy;
  wire                unused_wq_ready;  // the credits keep the queue from overflowing
  reg                 wq_credit_q;

  lsn_unpack_wq #(
      .LINES(LSN_PM_LINES),
      .DEPTH(LSN_BND_WQ_DEPTH),
      .LCW  (LCW)
  ) u_unpack_wq (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (unp_restart | wq_err),
      .restart     (unp_restart),
      .layer_cfg   (layer_cfg),
      .push        (wq_valid),
      .push_ready  (unused_wq_ready),
      .push_data   (wq_data),
      .trk_wr_valid(trk_wr_valid),
      .pm_wr_req   (pm_wr_req),
      .pm_wr_gnt   (pm_wr_gnt),
      .pm_wr_addr  (pm_wr_addr),
      .pm_wr_data  (pm_wr_data),
      .pop         (wq_pop),
      .wr_row      (wr_row),
      .wr_grp      (wr_grp),
      .wr_line     (wr_line),
      .pass_done   (unp_pass_done),
      .busy        (wq_busy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_credit_q <= 1'b0;
    end else begin
      wq_credit_q <= wq_pop;
    end
  end

  assign wq_credit = wq_credit_q;

  // MBIST bus copies (partitions page, MBIST bus copies): copy b for
  // pixel-memory bank b, copy NB for the tracker; each registers the widest
  // address of the two kinds and the bank's 137-bit codeword
  wire [        NB:0] mb_en;
  wire [    NB*8+7:0] mb_id;
  wire [  NB*16+15:0] mb_addr;
  wire [        NB:0] mb_we;
  wire [NB*144+143:0] mb_wdata;

  lsn_bnd_mbcp #(
      .NCP(NB + 1),
      .AW ((LSN_PM_BA_W > TRK_ENTRY_W) ? LSN_PM_BA_W : TRK_ENTRY_W),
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

  lsn_pixmem #(
      .BANKS (LSN_PM_BANKS),
      .LINES (LSN_PM_LINES),
      .NFSM  (NFSM),
      .MB_NCP(NB)
  ) u_pixmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .pm_wr_req  (pm_wr_req),
      .pm_wr_gnt  (pm_wr_gnt),
      .pm_wr_addr (pm_wr_addr),
      .pm_wr_data (pm_wr_data),
      .rd_req     (pm_rd_req),
      .rd_gnt     (pm_rd_gnt),
      .rd_addr    (f_pm_rd_addr),
      .rd_valid   (pm_rd_valid),
      .rd_data    (pm_rd_data),
      .rd_ue      (pm_rd_ue),
      .ce_ev      (pm_ce),
      .ue_ev      (pm_ue),
      .err_addr   (pm_addr),
      .inj_ecc    (pm_inj),
      .inj_done   (pm_inj_done),
      .scan_en    (scan_en),
      .mbist_en   (mb_en[NB-1:0]),
      .mbist_id   (mb_id[NB*8-1:0]),
      .mbist_addr (mb_addr[NB*16-1:0]),
      .mbist_we   (mb_we[NB-1:0]),
      .mbist_wdata(mb_wdata[NB*144-1:0]),
      .mbist_rdata(pm_mbist_rdata)
  );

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
      .inj_ecc      (trk_inj),
      .inj_done     (trk_inj_done),
      .scan_en      (scan_en),
      .mbist_en     (mb_en[NB]),
      .mbist_id     (mb_id[NB*8+:8]),
      .mbist_addr   (mb_addr[NB*16+:16]),
      .mbist_we     (mb_we[NB]),
      .mbist_wdata  (mb_wdata[NB*144+:144]),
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

  // ------------------------------------------------------------------ row-FSM read ports
  // A row FSM sees its grant one cycle after the arbiter gave it, so in that
  // cycle its request register still shows the granted request: the
  // registered grant masks it. The answer is registered once after the
  // decode, so it comes LSN_PM_RD_LAT cycles after the grant the FSM sees.
  reg [    NFSM-1:0] gnt_q;
  reg [    NFSM-1:0] rvalid_q;
  reg [    NFSM-1:0] rue_q;
  reg [NFSM*128-1:0] rdata_q;

  assign pm_rd_req = f_pm_rd_req & ~gnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_q    <= {NFSM{1'b0}};
      rvalid_q <= {NFSM{1'b0}};
      rue_q    <= {NFSM{1'b0}};
    end else begin
      gnt_q    <= pm_rd_gnt;
      rvalid_q <= pm_rd_valid;
      rue_q    <= pm_rd_ue;
    end
  end

  always @(posedge clk) begin : p_rdata
    integer f;
    for (f = 0; f < NFSM; f = f + 1) begin
      if (pm_rd_valid[f]) rdata_q[f*128+:128] <= pm_rd_data[f*128+:128];
    end
  end

  assign f_pm_rd_gnt   = gnt_q;
  assign f_pm_rd_valid = rvalid_q;
  assign f_pm_rd_data  = rdata_q;
  assign f_pm_rd_ue    = rue_q;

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
  // One flop per status level, event, performance bit and the MBIST read
  // data, so that nothing but a flop drives a port (partitions page). The
  // input side is done with a pass when the IDP manager has decoded every
  // stripe and the unpacker has written the whole map: with floor pooling the
  // last input rows are never decoded, yet the next pass must not start (nor
  // seq read trk_resident) while they are still being written.
  reg                 pass_done_q;
  reg                 resident_q;
  reg                 idle_q;
  reg                 pm_ce_q;
  reg                 pm_ue_q;
  reg  [ PM_EA_W-1:0] pm_addr_q;
  reg                 trk_ce_q;
  reg                 trk_ue_q;
  reg  [TRK_EA_W-1:0] trk_addr_q;
  reg                 stall_q;
  reg                 zero_skip_q;
  reg                 progress_q;
  reg  [       143:0] mbist_rdata_q;

  wire                idle_d = unp_idle && !wq_busy && idp_idle && alloc_idle;
  wire                progress_d = (px_valid && px_ready) || unp_progress;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_q   <= 1'b0;
      resident_q    <= 1'b0;
      idle_q        <= 1'b1;
      pm_ce_q       <= 1'b0;
      pm_ue_q       <= 1'b0;
      trk_ce_q      <= 1'b0;
      trk_ue_q      <= 1'b0;
      stall_q       <= 1'b0;
      zero_skip_q   <= 1'b0;
      progress_q    <= 1'b0;
      mbist_rdata_q <= 144'd0;
    end else begin
      pass_done_q   <= idp_done && unp_pass_done;
      resident_q    <= trk_resident_u;
      idle_q        <= idle_d;
      pm_ce_q       <= pm_ce;
      pm_ue_q       <= pm_ue;
      trk_ce_q      <= trk_ce;
      trk_ue_q      <= trk_ue;
      stall_q       <= idp_stall_input || unp_stall;
      zero_skip_q   <= idp_zero_skip;
      progress_q    <= progress_d;
      mbist_rdata_q <= pm_mbist_rdata | trk_mbist_rdata;
    end
  end

  // Event addresses, valid with their event. The pixel-memory and tracker
  // addresses are RAM word addresses: only their low bits cross (the host
  // side zero-extends them), so that no port bit is a constant.
  wire unused_ea_bits = ^{pm_addr[AW-1:PM_EA_W], trk_addr[AW-1:TRK_EA_W]};

  always @(posedge clk) begin
    if (pm_ce || pm_ue) pm_addr_q <= pm_addr[PM_EA_W-1:0];
    if (trk_ce || trk_ue) trk_addr_q <= trk_addr[TRK_EA_W-1:0];
  end

  assign idp_pass_done = pass_done_q;
  assign trk_resident  = resident_q;
  assign inp_idle      = idle_q;
  assign pm_ce_ev      = pm_ce_q;
  assign pm_ue_ev      = pm_ue_q;
  assign pm_err_addr   = pm_addr_q;
  assign trk_ce_ev     = trk_ce_q;
  assign trk_ue_ev     = trk_ue_q;
  assign trk_err_addr  = trk_addr_q;
  assign stall_input   = stall_q;
  assign zero_skip     = zero_skip_q;
  assign inp_progress  = progress_q;
  assign mbist_rdata   = mbist_rdata_q;

endmodule
