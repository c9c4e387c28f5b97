// ----------------------------------------------------------------------------
// lsn_host_side: the host side of Lesath-NPU.
//
// lsn_host_bus (the AXI and APB crossings, the register block, the Q-channel
// and the irq synchronizer) and lsn_host_engines (sequencer, read and write
// DMAs, safety and diagnostics, the error-event vector). They meet at the
// core side of the AXI channels and at the register block's ports. The
// datapath side of this module is the one lsn_part_host registers toward the
// other partitions (partitions page).
// Latency: every unit's page gives its own; this module adds none.
// Handshakes: AXI4 and APB4 at the bus ports; valid/ready streams and
// one-cycle event pulses toward the datapath (interfaces page).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_host_side #(
    parameter integer LCW  = 409,                          // LC_W of lsn_defs.vh
    parameter integer PCW  = 140,                          // PC_W of lsn_defs.vh
    parameter integer DW   = `LSN_AXI_DW,
    parameter integer IDW  = `LSN_AXI_IDW,
    parameter integer C1_W = $clog2(`LSN_NUM_SLICES + 1),
    parameter integer NCP  = 6                             // LSN_CP_NUM of lsn_defs.vh
) (
    // clocks and synchronized resets
    input  wire            clk_bus,
    input  wire            rst_bus_n,
    input  wire            clk,
    input  wire            rst_n,
    // AXI4 manager (bus domain)
    output wire [ IDW-1:0] m_axi_arid,
    output wire [    39:0] m_axi_araddr,
    output wire [     7:0] m_axi_arlen,
    output wire [     2:0] m_axi_arsize,
    output wire [     1:0] m_axi_arburst,
    output wire            m_axi_arlock,
    output wire [     3:0] m_axi_arcache,
    output wire [     2:0] m_axi_arprot,
    output wire [     3:0] m_axi_arqos,
    output wire            m_axi_arvalid,
    input  wire            m_axi_arready,
    input  wire [ IDW-1:0] m_axi_rid,
    input  wire [  DW-1:0] m_axi_rdata,
    input  wire [     1:0] m_axi_rresp,
    input  wire            m_axi_rlast,
    input  wire            m_axi_rvalid,
    output wire            m_axi_rready,
    output wire [ IDW-1:0] m_axi_awid,
    output wire [    39:0] m_axi_awaddr,
    output wire [     7:0] m_axi_awlen,
    output wire [     2:0] m_axi_awsize,
    output wire [     1:0] m_axi_awburst,
    output wire            m_axi_awlock,
    output wire [     3:0] m_axi_awcache,
    output wire [     2:0] m_axi_awprot,
    output wire [     3:0] m_axi_awqos,
    output wire            m_axi_awvalid,
    input  wire            m_axi_awready,
    output wire [  DW-1:0] m_axi_wdata,
    output wire [DW/8-1:0] m_axi_wstrb,
    output wire            m_axi_wlast,
    output wire            m_axi_wvalid,
    input  wire            m_axi_wready,
    input  wire [ IDW-1:0] m_axi_bid,
    input  wire [     1:0] m_axi_bresp,
    input  wire            m_axi_bvalid,
    output wire            m_axi_bready,
    // APB4 target (bus domain)
    input  wire            s_apb_psel,
    input  wire            s_apb_penable,
    input  wire            s_apb_pwrite,
    input  wire [    11:0] s_apb_paddr,
    input  wire [    31:0] s_apb_pwdata,
    input  wire [     3:0] s_apb_pstrb,
    input  wire [     2:0] s_apb_pprot,
    output wire [    31:0] s_apb_prdata,
    output wire            s_apb_pready,
    output wire            s_apb_pslverr,
    // interrupt (bus domain)
    output wire            irq,
    // Q-channel (qreq_n asynchronous, the rest core domain)
    input  wire            qreq_n,
    output wire            qaccept_n,
    output wire            qdeny,
    output wire            qactive,
    // register block: raw MBIST request (status bit), gating and clock-gate control
    input  wire            mbist_en_raw,
    output wire            mbist_port_enable,
    output wire            cg_disable,
    // faults (core domain)
    output wire            fault_ce,
    output wire            fault_ue,
    // datapath: layer control and completion
    output wire [ LCW-1:0] layer_cfg,
    output wire [ PCW-1:0] pass_cfg,
    output wire [ NCP-1:0] layer_start_cp,     // seq's copies, LSN_CP_*
    output wire [ NCP-1:0] pass_start_cp,
    output wire [ NCP-1:0] flush_cp,
    output wire [ NCP-1:0] kp_start_cp,        // kernel-pass command to the loader
    output wire [     7:0] kp_np_m1,
    output wire            kp_half,
    output wire            kp_last,
    input  wire [    31:0] kl_kend,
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
    input  wire            kf_ev,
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
      $error("lsn_host_side: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ between the halves
  wire            ar_valid;
  wire            ar_ready;
  wire [ IDW-1:0] ar_id;
  wire [    39:0] ar_addr;
  wire [     7:0] ar_len;
  wire            r_valid;
  wire            r_ready;
  wire [ IDW-1:0] r_id;
  wire [  DW-1:0] r_data;
  wire [     1:0] r_resp;
  wire            r_last;
  wire            aw_valid;
  wire            aw_ready;
  wire [ IDW-1:0] aw_id;
  wire [    39:0] aw_addr;
  wire [     7:0] aw_len;
  wire            w_valid;
  wire            w_ready;
  wire [  DW-1:0] w_data;
  wire [DW/8-1:0] w_strb;
  wire            w_last;
  wire            b_valid;
  wire            b_ready;
  wire [ IDW-1:0] b_id;
  wire [     1:0] b_resp;
  wire            job_push;
  wire [    39:0] job_head;
  wire            job_full;
  wire [     2:0] job_count;
  wire            sw_abort;
  wire            qch_hold;
  wire [    31:0] drain_limit;
  wire            seq_busy;
  wire            seq_chain_active;
  wire            seq_drain_tmo;
  wire            irq_layer_ev;
  wire            irq_chain_ev;
  wire            irq_abort_ev;
  wire            irq_error_ev;
  wire            last_ev;
  wire [    31:0] last_status;
  wire [    39:0] last_desc;
  wire [    31:0] last_out_bytes;
  wire [    31:0] last_out_crc;
  wire [    31:0] last_kernel_crc;
  wire            sreg_wr;
  wire            sreg_rd;
  wire [    11:0] sreg_addr;
  wire [    31:0] sreg_wdata;
  wire [     3:0] sreg_strb;
  wire [    31:0] sreg_rdata;
  wire            sreg_slverr;
  wire            irq_fault_ev;
  wire            units_idle;
  wire [    31:0] watchdog_limit;
  wire [    31:0] axi_timeout;

  lsn_host_bus #(
      .DW (DW),
      .IDW(IDW)
  ) u_bus (
      .clk_bus          (clk_bus),
      .rst_bus_n        (rst_bus_n),
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .qreq_n           (qreq_n),
      .qaccept_n        (qaccept_n),
      .qdeny            (qdeny),
      .qactive          (qactive),
      .ar_valid         (ar_valid),
      .ar_ready         (ar_ready),
      .ar_id            (ar_id),
      .ar_addr          (ar_addr),
      .ar_len           (ar_len),
      .r_valid          (r_valid),
      .r_ready          (r_ready),
      .r_id             (r_id),
      .r_data           (r_data),
      .r_resp           (r_resp),
      .r_last           (r_last),
      .aw_valid         (aw_valid),
      .aw_ready         (aw_ready),
      .aw_id            (aw_id),
      .aw_addr          (aw_addr),
      .aw_len           (aw_len),
      .w_valid          (w_valid),
      .w_ready          (w_ready),
      .w_data           (w_data),
      .w_strb           (w_strb),
      .w_last           (w_last),
      .b_valid          (b_valid),
      .b_ready          (b_ready),
      .b_id             (b_id),
      .b_resp           (b_resp),
      .job_push         (job_push),
      .job_head         (job_head),
      .job_full         (job_full),
      .job_count        (job_count),
      .sw_abort         (sw_abort),
      .qch_hold         (qch_hold),
      .drain_limit      (drain_limit),
      .seq_busy         (seq_busy),
      .seq_chain_active (seq_chain_active),
      .seq_drain_tmo    (seq_drain_tmo),
      .irq_layer_ev     (irq_layer_ev),
      .irq_chain_ev     (irq_chain_ev),
      .irq_abort_ev     (irq_abort_ev),
      .irq_error_ev     (irq_error_ev),
      .last_ev          (last_ev),
      .last_status      (last_status),
      .last_desc        (last_desc),
      .last_out_bytes   (last_out_bytes),
      .last_out_crc     (last_out_crc),
      .last_kernel_crc  (last_kernel_crc),
      .sreg_wr          (sreg_wr),
      .sreg_rd          (sreg_rd),
      .sreg_addr        (sreg_addr),
      .sreg_wdata       (sreg_wdata),
      .sreg_strb        (sreg_strb),
      .sreg_rdata       (sreg_rdata),
      .sreg_slverr      (sreg_slverr),
      .irq_fault_ev     (irq_fault_ev),
      .units_idle       (units_idle),
      .mbist_en         (mbist_en_raw),
      .cg_disable       (cg_disable),
      .watchdog_limit   (watchdog_limit),
      .axi_timeout      (axi_timeout),
      .mbist_port_enable(mbist_port_enable)
  );

  lsn_host_engines #(
      .LCW (LCW),
      .PCW (PCW),
      .DW  (DW),
      .IDW (IDW),
      .C1_W(C1_W),
      .NCP (NCP)
  ) u_eng (
      .clk              (clk),
      .rst_n            (rst_n),
      .ar_valid         (ar_valid),
      .ar_ready         (ar_ready),
      .ar_id            (ar_id),
      .ar_addr          (ar_addr),
      .ar_len           (ar_len),
      .r_valid          (r_valid),
      .r_ready          (r_ready),
      .r_id             (r_id),
      .r_data           (r_data),
      .r_resp           (r_resp),
      .r_last           (r_last),
      .aw_valid         (aw_valid),
      .aw_ready         (aw_ready),
      .aw_id            (aw_id),
      .aw_addr          (aw_addr),
      .aw_len           (aw_len),
      .w_valid          (w_valid),
      .w_ready          (w_ready),
      .w_data           (w_data),
      .w_strb           (w_strb),
      .w_last           (w_last),
      .b_valid          (b_valid),
      .b_ready          (b_ready),
      .b_id             (b_id),
      .b_resp           (b_resp),
      .job_push         (job_push),
      .job_head         (job_head),
      .job_full         (job_full),
      .job_count        (job_count),
      .sw_abort         (sw_abort),
      .qch_hold         (qch_hold),
      .drain_limit      (drain_limit),
      .seq_busy         (seq_busy),
      .seq_chain_active (seq_chain_active),
      .seq_drain_tmo    (seq_drain_tmo),
      .irq_layer_ev     (irq_layer_ev),
      .irq_chain_ev     (irq_chain_ev),
      .irq_abort_ev     (irq_abort_ev),
      .irq_error_ev     (irq_error_ev),
      .last_ev          (last_ev),
      .last_status      (last_status),
      .last_desc        (last_desc),
      .last_out_bytes   (last_out_bytes),
      .last_out_crc     (last_out_crc),
      .last_kernel_crc  (last_kernel_crc),
      .sreg_wr          (sreg_wr),
      .sreg_rd          (sreg_rd),
      .sreg_addr        (sreg_addr),
      .sreg_wdata       (sreg_wdata),
      .sreg_strb        (sreg_strb),
      .sreg_rdata       (sreg_rdata),
      .sreg_slverr      (sreg_slverr),
      .irq_fault_ev     (irq_fault_ev),
      .watchdog_limit   (watchdog_limit),
      .axi_timeout      (axi_timeout),
      .units_idle       (units_idle),
      .fault_ce         (fault_ce),
      .fault_ue         (fault_ue),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .layer_start_cp   (layer_start_cp),
      .pass_start_cp    (pass_start_cp),
      .flush_cp         (flush_cp),
      .kp_start_cp      (kp_start_cp),
      .kp_np_m1         (kp_np_m1),
      .kp_half          (kp_half),
      .kp_last          (kp_last),
      .kl_kend          (kl_kend),
      .kl_pass_done     (kl_pass_done),
      .idp_pass_done    (idp_pass_done),
      .pre_pass_done    (pre_pass_done),
      .trk_resident     (trk_resident),
      .kl_kernel_crc    (kl_kernel_crc),
      .dp_idle          (dp_idle),
      .in_sel           (in_sel),
      .in_avail         (in_avail),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_data          (in_data),
      .in_end           (in_end),
      .in_grp_done      (in_grp_done),
      .rsv_grp          (rsv_grp),
      .kd_valid         (kd_valid),
      .kd_ready         (kd_ready),
      .kd_data          (kd_data),
      .kd_last          (kd_last),
      .kd_gen           (kd_gen),
      .kd_stop          (kd_stop),
      .wd_valid         (wd_valid),
      .wd_ready         (wd_ready),
      .wd_words         (wd_words),
      .wd_count         (wd_count),
      .wd_last          (wd_last),
      .pm_ce_ev         (pm_ce_ev),
      .pm_ue_ev         (pm_ue_ev),
      .pm_err_addr      (pm_err_addr),
      .km_ce_ev         (km_ce_ev),
      .km_ue_ev         (km_ue_ev),
      .km_err_addr      (km_err_addr),
      .trk_ce_ev        (trk_ce_ev),
      .trk_ue_ev        (trk_ue_ev),
      .trk_err_addr     (trk_err_addr),
      .ctrl_par_ev      (ctrl_par_ev),
      .ctrl_par_addr    (ctrl_par_addr),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .fmt_ev           (fmt_ev),
      .fmt_addr         (fmt_addr),
      .ovf_ev           (ovf_ev),
      .ovf_addr         (ovf_addr),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .inj_ecc_pm       (inj_ecc_pm),
      .inj_done_pm      (inj_done_pm),
      .inj_ecc_km       (inj_ecc_km),
      .inj_done_km      (inj_done_km),
      .inj_ecc_trk      (inj_ecc_trk),
      .inj_done_trk     (inj_done_trk),
      .inj_par_ctrl     (inj_par_ctrl),
      .inj_par_done_ctrl(inj_par_done_ctrl),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
      // PRE RAMs
      .pre_ce_ev        (pre_ce_ev),
      .pre_ce_addr      (pre_ce_addr),
      .pre_ue_ev        (pre_ue_ev),
      .pre_ue_addr      (pre_ue_addr),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .inj_once         (inj_once),
      .par_once         (par_once),
      .mac_slices       (mac_slices),
      .stall_input      (stall_input),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel),
      .stall_barrier    (stall_barrier),
      .zero_skip        (zero_skip),
      .dp_progress      (dp_progress),
      .scan_en          (scan_en),
      .mbist_en         (mbist_en),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (mbist_rdata)
  );

endmodule
