// ----------------------------------------------------------------------------
// lsn_host_engines: the core-domain engines of the host side.
//
// Descriptor queue and layer sequencer (lsn_seq), read DMA (lsn_rdma), write
// DMA (lsn_wdma), safety and diagnostics (lsn_safety), the layer-error code,
// the error-event vector and the injection routing. The register block and
// the crossings (lsn_host_bus) connect through the core-side AXI channels and
// the register ports; the datapath partitions connect through lsn_part_host,
// which registers every control copy, event and status level on the way.
// Latency: every unit's page gives its own; the error vector adds none.
// Handshakes: valid/ready streams, one-cycle event pulses (interfaces page).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_host_engines #(
    parameter integer LCW      = 409,                          // LC_W of lsn_defs.vh
    parameter integer PCW      = 140,                          // PC_W of lsn_defs.vh
    parameter integer DW       = `LSN_AXI_DW,
    parameter integer IDW      = `LSN_AXI_IDW,
    parameter integer C1_W     = $clog2(`LSN_NUM_SLICES + 1),
    parameter integer NCP      = 6,                            // LSN_CP_NUM of lsn_defs.vh
    // next-pass kernel prefetch: needs kernel banks that read PC_KHALF and
    // take kwr_half (lsn_part_slice); 0 uses every bank whole
    parameter integer PREFETCH = 1
) (
    input  wire            clk,
    input  wire            rst_n,
    // AXI channels, core side of the crossing
    output wire            ar_valid,
    input  wire            ar_ready,
    output wire [ IDW-1:0] ar_id,
    output wire [    39:0] ar_addr,
    output wire [     7:0] ar_len,
    input  wire            r_valid,
    output wire            r_ready,
    input  wire [ IDW-1:0] r_id,
    input  wire [  DW-1:0] r_data,
    input  wire [     1:0] r_resp,
    input  wire            r_last,
    output wire            aw_valid,
    input  wire            aw_ready,
    output wire [ IDW-1:0] aw_id,
    output wire [    39:0] aw_addr,
    output wire [     7:0] aw_len,
    output wire            w_valid,
    input  wire            w_ready,
    output wire [  DW-1:0] w_data,
    output wire [DW/8-1:0] w_strb,
    output wire            w_last,
    input  wire            b_valid,
    output wire            b_ready,
    input  wire [ IDW-1:0] b_id,
    input  wire [     1:0] b_resp,
    // register block: job queue and sequencer status
    input  wire            job_push,
    input  wire [    39:0] job_head,
    output wire            job_full,
    output wire [     2:0] job_count,
    input  wire            sw_abort,
    input  wire            qch_hold,
    input  wire [    31:0] drain_limit,
    output wire            seq_busy,
    output wire            seq_chain_active,
    output wire            seq_drain_tmo,
    output wire            irq_layer_ev,
    output wire            irq_chain_ev,
    output wire            irq_abort_ev,
    output wire            irq_error_ev,
    output wire            last_ev,
    output wire [    31:0] last_status,
    output wire [    39:0] last_desc,
    output wire [    31:0] last_out_bytes,
    output wire [    31:0] last_out_crc,
    output wire [    31:0] last_kernel_crc,
    // register block: safety register port, fault interrupt, configuration
    input  wire            sreg_wr,
    input  wire            sreg_rd,
    input  wire [    11:0] sreg_addr,
    input  wire [    31:0] sreg_wdata,
    input  wire [     3:0] sreg_strb,
    output wire [    31:0] sreg_rdata,
    output wire            sreg_slverr,
    output wire            irq_fault_ev,
    input  wire [    31:0] watchdog_limit,
    input  wire [    31:0] axi_timeout,
    output wire            units_idle,
    // faults (core domain)
    output wire            fault_ce,
    output wire            fault_ue,
    // datapath: layer control and completion
    output wire [ LCW-1:0] layer_cfg,
    output wire [ PCW-1:0] pass_cfg,
    output wire [ NCP-1:0] layer_start_cp,     // seq's copies, LSN_CP_* (one per load group)
    output wire [ NCP-1:0] pass_start_cp,
    output wire [ NCP-1:0] flush_cp,
    output wire [ NCP-1:0] kp_start_cp,        // kernel-pass command to the loader
    output wire [     7:0] kp_np_m1,
    output wire            kp_half,
    output wire            kp_last,
    input  wire [    31:0] kl_kend,            // loader: blob offset after its last part
    input  wire            kl_pass_done,
    input  wire            idp_pass_done,
    input  wire            pre_pass_done,
    input  wire            trk_resident,
    input  wire [    31:0] kl_kernel_crc,
    input  wire            dp_idle,
    // datapath: input group streams (read DMA side of the group-stream sender)
    input  wire [     2:0] in_sel,
    output wire [     7:0] in_avail,
    output wire            in_valid,
    input  wire            in_ready,
    output wire [  DW-1:0] in_data,
    output wire            in_end,
    input  wire [     7:0] in_grp_done,
    input  wire [     2:0] rsv_grp,
    // datapath: kernel stream and word stream
    output wire            kd_valid,
    input  wire            kd_ready,
    output wire [  DW-1:0] kd_data,
    output wire            kd_last,
    output wire            kd_gen,
    input  wire            kd_stop,
    input  wire            wd_valid,
    output wire            wd_ready,
    input  wire [   127:0] wd_words,
    input  wire [     3:0] wd_count,
    input  wire            wd_last,
    // datapath: error events
    input  wire            pm_ce_ev,
    input  wire            pm_ue_ev,
    input  wire [    39:0] pm_err_addr,
    input  wire            km_ce_ev,
    input  wire            km_ue_ev,
    input  wire [    39:0] km_err_addr,
    input  wire            trk_ce_ev,
    input  wire            trk_ue_ev,
    input  wire [    39:0] trk_err_addr,
    input  wire            ctrl_par_ev,
    input  wire [    39:0] ctrl_par_addr,
    input  wire            bias_par_ev,
    input  wire [    39:0] bias_par_addr,
    input  wire            fmt_ev,
    input  wire [    39:0] fmt_addr,
    input  wire            ovf_ev,
    input  wire [    39:0] ovf_addr,
    input  wire            kf_ev,              // kernel blob format (loader)
    input  wire [    39:0] kf_addr,
    // datapath: error injection (levels from safety's flops)
    output wire [     1:0] inj_ecc_pm,
    input  wire            inj_done_pm,
    output wire [     1:0] inj_ecc_km,
    input  wire            inj_done_km,
    output wire [     1:0] inj_ecc_trk,
    input  wire            inj_done_trk,
    output wire            inj_par_ctrl,
    input  wire            inj_par_done_ctrl,
    output wire            inj_par_bias,
    input  wire            inj_par_done_bias,
    // datapath: PRE RAMs (column buffers, chunk FIFO) SEC-DED events and injection
    input  wire            pre_ce_ev,
    input  wire [    39:0] pre_ce_addr,
    input  wire            pre_ue_ev,
    input  wire [    39:0] pre_ue_addr,
    output wire [     1:0] inj_ecc_pre,
    input  wire            inj_done_pre,
    output wire            inj_once,
    output wire            par_once,
    // datapath: performance and progress
    input  wire [C1_W-1:0] mac_slices,
    input  wire            stall_input,
    input  wire            stall_output,
    input  wire            stall_kernel,
    input  wire            stall_barrier,
    input  wire            zero_skip,
    input  wire            dp_progress,
    // test: the host side's copy of the gated MBIST bus
    input  wire            scan_en,
    input  wire            mbist_en,
    input  wire [     7:0] mbist_id,
    input  wire [    15:0] mbist_addr,
    input  wire            mbist_we,
    input  wire [   143:0] mbist_wdata,
    output wire [   143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || IDW != LSN_AXI_IDW
        || NCP != LSN_CP_NUM) begin : g_bad_param
      $error("lsn_host_engines: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ sequencer
  wire          dsc_req_valid;
  wire          dsc_req_ready;
  wire [  39:0] dsc_req_addr;
  wire          dsc_valid;
  wire          dsc_ready;
  wire [DW-1:0] dsc_data;
  wire          dsc_last;
  wire          dsc_err;
  wire          wd_pass_done;
  wire          wd_idle;
  wire          rd_idle;
  wire          wb_valid;
  wire          wb_ready;
  wire [  39:0] wb_addr;
  wire [ 127:0] wb_data;
  wire          wb_done;
  wire [  31:0] wd_out_bytes;
  wire [  31:0] wd_out_crc;
  wire          fault_abort;
  wire          layer_err_ev;
  reg  [   7:0] layer_err_code;
  wire          desc_err_ev;
  wire [  39:0] desc_err_addr;
  wire          desc_par_ev;
  wire [  39:0] desc_par_addr;
  wire          inj_par_desc;
  wire          inj_par_done_desc;
  wire          layer_active;
  wire [ 143:0] sq_mbist_rdata;  // descriptor slots
  // seq's own pulse ports stay inside seq's checker; every load takes a copy
  wire          layer_start;
  wire          pass_start;
  wire          flush;
  wire          kp_start;
  wire [  31:0] kp_koff;
  wire [  31:0] kp_kbytes;

  lsn_seq #(
      .AXI_DW  (DW),
      .LCW     (LCW),
      .PCW     (PCW),
      .NCP     (NCP),
      .PREFETCH(PREFETCH)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_push        (job_push),
      .job_head        (job_head),
      .job_full        (job_full),
      .job_count       (job_count),
      .sw_abort        (sw_abort),
      .qch_hold        (qch_hold),
      .drain_limit     (drain_limit),
      .seq_busy        (seq_busy),
      .seq_chain_active(seq_chain_active),
      .seq_drain_tmo   (seq_drain_tmo),
      .irq_layer_ev    (irq_layer_ev),
      .irq_chain_ev    (irq_chain_ev),
      .irq_abort_ev    (irq_abort_ev),
      .irq_error_ev    (irq_error_ev),
      .last_ev         (last_ev),
      .last_status     (last_status),
      .last_desc       (last_desc),
      .last_out_bytes  (last_out_bytes),
      .last_out_crc    (last_out_crc),
      .last_kernel_crc (last_kernel_crc),
      .dsc_req_valid   (dsc_req_valid),
      .dsc_req_ready   (dsc_req_ready),
      .dsc_req_addr    (dsc_req_addr),
      .dsc_valid       (dsc_valid),
      .dsc_ready       (dsc_ready),
      .dsc_data        (dsc_data),
      .dsc_last        (dsc_last),
      .dsc_err         (dsc_err),
      .layer_cfg       (layer_cfg),
      .pass_cfg        (pass_cfg),
      .layer_start     (layer_start),
      .pass_start      (pass_start),
      .layer_active    (layer_active),
      .flush           (flush),
      .layer_start_cp  (layer_start_cp),
      .pass_start_cp   (pass_start_cp),
      .flush_cp        (flush_cp),
      .kp_start        (kp_start),
      .kp_start_cp     (kp_start_cp),
      .kp_koff         (kp_koff),
      .kp_kbytes       (kp_kbytes),
      .kp_np_m1        (kp_np_m1),
      .kp_half         (kp_half),
      .kp_last         (kp_last),
      .kl_kend         (kl_kend),
      .kl_pass_done    (kl_pass_done),
      .idp_pass_done   (idp_pass_done),
      .pre_pass_done   (pre_pass_done),
      .wd_pass_done    (wd_pass_done),
      .trk_resident    (trk_resident),
      .units_idle      (units_idle),
      .wb_valid        (wb_valid),
      .wb_ready        (wb_ready),
      .wb_addr         (wb_addr),
      .wb_data         (wb_data),
      .wb_done         (wb_done),
      .wd_idle         (wd_idle),
      .wd_out_bytes    (wd_out_bytes),
      .wd_out_crc      (wd_out_crc),
      .kl_kernel_crc   (kl_kernel_crc),
      .fault_abort     (fault_abort),
      .layer_err_ev    (layer_err_ev),
      .layer_err_code  (layer_err_code),
      .desc_err_ev     (desc_err_ev),
      .desc_err_addr   (desc_err_addr),
      .desc_par_ev     (desc_par_ev),
      .desc_par_addr   (desc_par_addr),
      .inj_par         (inj_par_desc),
      .inj_par_done    (inj_par_done_desc),
      .scan_en         (scan_en),
      .mbist_en        (mbist_en),
      .mbist_id        (mbist_id),
      .mbist_addr      (mbist_addr),
      .mbist_we        (mbist_we),
      .mbist_wdata     (mbist_wdata),
      .mbist_rdata     (sq_mbist_rdata)
  );

  // ------------------------------------------------------------------ read DMA
  wire         rd_beat;
  wire         rerr_ev;
  wire [ 39:0] rerr_addr;
  wire         rd_tmo_ev;
  wire [ 39:0] rd_tmo_addr;
  wire         rob_ce_ev;
  wire         rob_ue_ev;
  wire [ 39:0] rob_err_addr;
  wire [  1:0] inj_ecc_rob;
  wire         inj_done_rob;
  wire [143:0] rd_mbist_rdata;

  lsn_rdma #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW)
  ) u_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush_cp[LSN_CP_RDMA]),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .pass_start   (pass_start_cp[LSN_CP_RDMA]),
      .kp_start     (kp_start_cp[LSN_CP_RDMA]),
      .kp_koff      (kp_koff),
      .kp_kbytes    (kp_kbytes),
      .axi_timeout  (axi_timeout),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .r_valid      (r_valid),
      .r_ready      (r_ready),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_last       (r_last),
      .dsc_req_valid(dsc_req_valid),
      .dsc_req_ready(dsc_req_ready),
      .dsc_req_addr (dsc_req_addr),
      .dsc_valid    (dsc_valid),
      .dsc_ready    (dsc_ready),
      .dsc_data     (dsc_data),
      .dsc_last     (dsc_last),
      .dsc_err      (dsc_err),
      .kd_valid     (kd_valid),
      .kd_ready     (kd_ready),
      .kd_data      (kd_data),
      .kd_last      (kd_last),
      .kd_gen       (kd_gen),
      .kd_stop      (kd_stop),
      .in_sel       (in_sel),
      .in_avail     (in_avail),
      .rsv_grp      (rsv_grp),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .in_end       (in_end),
      .in_grp_done  (in_grp_done),
      .rd_idle      (rd_idle),
      .rd_beat      (rd_beat),
      .rerr_ev      (rerr_ev),
      .rerr_addr    (rerr_addr),
      .tmo_ev       (rd_tmo_ev),
      .tmo_addr     (rd_tmo_addr),
      .rob_ce_ev    (rob_ce_ev),
      .rob_ue_ev    (rob_ue_ev),
      .rob_err_addr (rob_err_addr),
      .inj_ecc      (inj_ecc_rob),
      .inj_done     (inj_done_rob),
      .scan_en      (scan_en),
      .mbist_en     (mbist_en),
      .mbist_id     (mbist_id),
      .mbist_addr   (mbist_addr),
      .mbist_we     (mbist_we),
      .mbist_wdata  (mbist_wdata),
      .mbist_rdata  (rd_mbist_rdata)
  );

  // ------------------------------------------------------------------ write DMA
  wire         wr_beat;
  wire         berr_ev;
  wire [ 39:0] berr_addr;
  wire         wr_tmo_ev;
  wire [ 39:0] wr_tmo_addr;
  wire         bound_ev;
  wire [ 39:0] bound_addr;
  wire         wbuf_ce_ev;
  wire         wbuf_ue_ev;
  wire [ 39:0] wbuf_err_addr;
  wire [  1:0] inj_ecc_wbuf;
  wire         inj_done_wbuf;
  wire [143:0] wr_mbist_rdata;

  lsn_wdma #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW)
  ) u_wdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush_cp[LSN_CP_WDMA]),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
      .layer_start  (layer_start_cp[LSN_CP_WDMA]),
      .pass_start   (pass_start_cp[LSN_CP_WDMA]),
      .axi_timeout  (axi_timeout),
      .wd_valid     (wd_valid),
      .wd_ready     (wd_ready),
      .wd_words     (wd_words),
      .wd_count     (wd_count),
      .wd_last      (wd_last),
      .wb_valid     (wb_valid),
      .wb_ready     (wb_ready),
      .wb_addr      (wb_addr),
      .wb_data      (wb_data),
      .wb_done      (wb_done),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_id        (aw_id),
      .aw_addr      (aw_addr),
      .aw_len       (aw_len),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (w_data),
      .w_strb       (w_strb),
      .w_last       (w_last),
      .b_valid      (b_valid),
      .b_ready      (b_ready),
      .b_id         (b_id),
      .b_resp       (b_resp),
      .wd_pass_done (wd_pass_done),
      .wd_idle      (wd_idle),
      .wr_beat      (wr_beat),
      .wd_out_bytes (wd_out_bytes),
      .wd_out_crc   (wd_out_crc),
      .berr_ev      (berr_ev),
      .berr_addr    (berr_addr),
      .tmo_ev       (wr_tmo_ev),
      .tmo_addr     (wr_tmo_addr),
      .bound_ev     (bound_ev),
      .bound_addr   (bound_addr),
      .wbuf_ce_ev   (wbuf_ce_ev),
      .wbuf_ue_ev   (wbuf_ue_ev),
      .wbuf_err_addr(wbuf_err_addr),
      .inj_ecc      (inj_ecc_wbuf),
      .inj_done     (inj_done_wbuf),
      .scan_en      (scan_en),
      .mbist_en     (mbist_en),
      .mbist_id     (mbist_id),
      .mbist_addr   (mbist_addr),
      .mbist_we     (mbist_we),
      .mbist_wdata  (mbist_wdata),
      .mbist_rdata  (wr_mbist_rdata)
  );

  assign mbist_rdata = rd_mbist_rdata | wr_mbist_rdata | sq_mbist_rdata;
  // seq's own ports and the copies without a load here (the host side takes
  // the others): bound checkers only
  wire unused_ctl = ^{layer_start, pass_start, flush, kp_start};

  // ------------------------------------------------------------------ layer errors
  // A layer error ends the layer whatever ERR_ENABLE says (the layer cannot go
  // on); safety records it as a source. If two arrive together, the input-side
  // error is reported first, then the kernel blob's, then the output bound.
  assign layer_err_ev = fmt_ev || ovf_ev || kf_ev || bound_ev;

  always @(*) begin
    if (fmt_ev) layer_err_code = LSN_ST_FORMAT_ERR;
    else if (ovf_ev) layer_err_code = LSN_ST_PM_OVERFLOW;
    else if (kf_ev) layer_err_code = LSN_ST_KFORMAT_ERR;
    else layer_err_code = LSN_ST_OUT_BOUND;
  end

  // ------------------------------------------------------------------ safety
  wire [   LSN_ES_NUM-1:0] err_ev;
  wire [LSN_ES_NUM*40-1:0] err_addr;
  wire [LSN_INJ_NUM*2-1:0] inj_ecc;
  wire [  LSN_INJ_NUM-1:0] inj_done;
  wire [ LSN_PINJ_NUM-1:0] inj_par;
  wire [ LSN_PINJ_NUM-1:0] inj_par_done;

  assign err_ev[LSN_ES_PM_CE]              = pm_ce_ev;
  assign err_ev[LSN_ES_PM_UE]              = pm_ue_ev;
  assign err_ev[LSN_ES_KM_CE]              = km_ce_ev;
  assign err_ev[LSN_ES_KM_UE]              = km_ue_ev;
  assign err_ev[LSN_ES_TRK_CE]             = trk_ce_ev;
  assign err_ev[LSN_ES_TRK_UE]             = trk_ue_ev;
  assign err_ev[LSN_ES_ROB_CE]             = rob_ce_ev;
  assign err_ev[LSN_ES_ROB_UE]             = rob_ue_ev;
  assign err_ev[LSN_ES_WBUF_CE]            = wbuf_ce_ev;
  assign err_ev[LSN_ES_WBUF_UE]            = wbuf_ue_ev;
  assign err_ev[LSN_ES_DESC_PAR]           = desc_par_ev;
  assign err_ev[LSN_ES_CTRL_PAR]           = ctrl_par_ev;
  assign err_ev[LSN_ES_BIAS_PAR]           = bias_par_ev;
  assign err_ev[LSN_ES_WATCHDOG]           = 1'b0;  // raised inside lsn_safety
  assign err_ev[LSN_ES_AXI_TMO]            = rd_tmo_ev || wr_tmo_ev;
  assign err_ev[LSN_ES_AXI_RERR]           = rerr_ev;
  assign err_ev[LSN_ES_AXI_BERR]           = berr_ev;
  assign err_ev[LSN_ES_DESC_ERR]           = desc_err_ev;
  assign err_ev[LSN_ES_FORMAT]             = fmt_ev;
  assign err_ev[LSN_ES_PM_OVF]             = ovf_ev;
  assign err_ev[LSN_ES_OUT_BOUND]          = bound_ev;
  // PRE column buffers and chunk FIFO (SEC-DED)
  assign err_ev[LSN_ES_PRE_CE]             = pre_ce_ev;
  assign err_ev[LSN_ES_PRE_UE]             = pre_ue_ev;
  // kernel blob format (kernel loader)
  assign err_ev[LSN_ES_KFORMAT]            = kf_ev;

  assign err_addr[LSN_ES_PM_CE*40+:40]     = pm_err_addr;
  assign err_addr[LSN_ES_PM_UE*40+:40]     = pm_err_addr;
  assign err_addr[LSN_ES_KM_CE*40+:40]     = km_err_addr;
  assign err_addr[LSN_ES_KM_UE*40+:40]     = km_err_addr;
  assign err_addr[LSN_ES_TRK_CE*40+:40]    = trk_err_addr;
  assign err_addr[LSN_ES_TRK_UE*40+:40]    = trk_err_addr;
  assign err_addr[LSN_ES_ROB_CE*40+:40]    = rob_err_addr;
  assign err_addr[LSN_ES_ROB_UE*40+:40]    = rob_err_addr;
  assign err_addr[LSN_ES_WBUF_CE*40+:40]   = wbuf_err_addr;
  assign err_addr[LSN_ES_WBUF_UE*40+:40]   = wbuf_err_addr;
  assign err_addr[LSN_ES_DESC_PAR*40+:40]  = desc_par_addr;
  assign err_addr[LSN_ES_CTRL_PAR*40+:40]  = ctrl_par_addr;
  assign err_addr[LSN_ES_BIAS_PAR*40+:40]  = bias_par_addr;
  assign err_addr[LSN_ES_WATCHDOG*40+:40]  = 40'd0;
  assign err_addr[LSN_ES_AXI_TMO*40+:40]   = rd_tmo_ev ? rd_tmo_addr : wr_tmo_addr;
  assign err_addr[LSN_ES_AXI_RERR*40+:40]  = rerr_addr;
  assign err_addr[LSN_ES_AXI_BERR*40+:40]  = berr_addr;
  assign err_addr[LSN_ES_DESC_ERR*40+:40]  = desc_err_addr;
  assign err_addr[LSN_ES_FORMAT*40+:40]    = fmt_addr;
  assign err_addr[LSN_ES_PM_OVF*40+:40]    = ovf_addr;
  assign err_addr[LSN_ES_OUT_BOUND*40+:40] = bound_addr;
  assign err_addr[LSN_ES_PRE_CE*40+:40]    = pre_ce_addr;
  assign err_addr[LSN_ES_PRE_UE*40+:40]    = pre_ue_addr;
  assign err_addr[LSN_ES_KFORMAT*40+:40]   = kf_addr;

  // Injection routing: one single/double request pair per RAM kind, one
  // parity request per parity target.
  assign inj_ecc_pm                        = inj_ecc[LSN_INJ_PM*2+:2];
  assign inj_ecc_km                        = inj_ecc[LSN_INJ_KM*2+:2];
  assign inj_ecc_trk                       = inj_ecc[LSN_INJ_TRK*2+:2];
  assign inj_ecc_rob                       = inj_ecc[LSN_INJ_ROB*2+:2];
  assign inj_ecc_wbuf                      = inj_ecc[LSN_INJ_WBUF*2+:2];
  assign inj_ecc_pre                       = inj_ecc[LSN_INJ_PRE*2+:2];
  assign inj_done[LSN_INJ_PM]              = inj_done_pm;
  assign inj_done[LSN_INJ_KM]              = inj_done_km;
  assign inj_done[LSN_INJ_TRK]             = inj_done_trk;
  assign inj_done[LSN_INJ_ROB]             = inj_done_rob;
  assign inj_done[LSN_INJ_WBUF]            = inj_done_wbuf;
  assign inj_done[LSN_INJ_PRE]             = inj_done_pre;
  assign inj_par_desc                      = inj_par[LSN_PINJ_DESC];
  assign inj_par_ctrl                      = inj_par[LSN_PINJ_CTRL];
  assign inj_par_bias                      = inj_par[LSN_PINJ_BIAS];
  assign inj_par_done[LSN_PINJ_DESC]       = inj_par_done_desc;
  assign inj_par_done[LSN_PINJ_CTRL]       = inj_par_done_ctrl;
  assign inj_par_done[LSN_PINJ_BIAS]       = inj_par_done_bias;

  assign units_idle                        = dp_idle && rd_idle && wd_idle;

  lsn_safety #(
      .ES_NUM  (LSN_ES_NUM),
      .INJ_NUM (LSN_INJ_NUM),
      .PINJ_NUM(LSN_PINJ_NUM),
      .C       (LSN_C)
  ) u_safety (
      .clk           (clk),
      .rst_n         (rst_n),
      .err_ev        (err_ev),
      .err_addr      (err_addr),
      .layer_tag     (layer_cfg[LC_TAG+:LC_TAG_W]),
      .progress      (dp_progress || rd_beat || wr_beat),
      .layer_active  (layer_active),
      .watchdog_limit(watchdog_limit),
      .busy          (seq_busy),
      .mac_slices    (mac_slices),
      .stall_input   (stall_input),
      .stall_output  (stall_output),
      .stall_kernel  (stall_kernel),
      .stall_barrier (stall_barrier),
      .zero_skip     (zero_skip),
      .rd_beat       (rd_beat),
      .wr_beat       (wr_beat),
      .fault_ce      (fault_ce),
      .fault_ue      (fault_ue),
      .fault_abort   (fault_abort),
      .irq_fault_ev  (irq_fault_ev),
      .inj_ecc       (inj_ecc),
      .inj_done      (inj_done),
      .inj_par       (inj_par),
      .inj_par_done  (inj_par_done),
      .inj_once      (inj_once),
      .par_once      (par_once),
      .sreg_wr       (sreg_wr),
      .sreg_rd       (sreg_rd),
      .sreg_addr     (sreg_addr),
      .sreg_wdata    (sreg_wdata),
      .sreg_strb     (sreg_strb),
      .sreg_rdata    (sreg_rdata),
      .sreg_slverr   (sreg_slverr)
  );

endmodule
