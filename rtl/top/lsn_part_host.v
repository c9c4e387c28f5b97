// ----------------------------------------------------------------------------
// lsn_part_host: the host side (partitions page, Host side). No logic and no
// layout of its own: the bus partition (lsn_part_bus: crossings, register
// block, Q-channel, safety, event collection), the sequencer partition
// (lsn_part_seq: sequencer, control copies for every datapath partition), the
// read DMA partition (lsn_part_rdma: read DMA, group-stream sender, kernel-
// stream skid buffer) and the write DMA partition (lsn_part_wdma: write DMA,
// word-stream skid buffer, MBIST bus copies and read-data combiner),
// connected by wires. Its ports toward lsn_npu and the other partitions are
// those of the single host partition it replaces.
// Latency: control pulses reach the datapath partitions LSN_BND_CTL_LAT (one)
// cycle after the host-side units; datapath events are combined and
// registered once before safety; MBIST reads return in LSN_MBIST_RD_LAT
// cycles; each partition's page section gives the rest.
// Handshakes: AXI4 and APB4 at the ports; credits on the group link;
// valid/ready through skid buffers on the kernel and word streams.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_host #(
    parameter integer LCW       = 409,                                      // LC_W of lsn_defs.vh
    parameter integer PCW       = 140,                                      // PC_W of lsn_defs.vh
    parameter integer DW        = `LSN_AXI_DW,
    parameter integer IDW       = `LSN_AXI_IDW,
    parameter integer C         = `LSN_NUM_SLICES,
    parameter integer C1_W      = $clog2(`LSN_NUM_SLICES + 1),
    // event address bits that cross the boundaries (partition pages' widths)
    parameter integer PM_EA_W   = $clog2(`LSN_PM_LINES),
    parameter integer TRK_EA_W  = $clog2(`LSN_TRK_ROWS * `LSN_MAX_GROUPS),
    parameter integer KM_EA_W   = 4 + $clog2(`LSN_KB_WORDS),
    parameter integer BIAS_EA_W = $clog2(`LSN_NUM_SLICES) + 5,
    parameter integer PRE_EA_W  = $clog2(`LSN_NUM_SLICES) + 9,
    // copies of the control pulses and of the MBIST bus per datapath partition kind
    parameter integer N_INP     = 1,
    parameter integer N_PRE     = 1
) (
    // clocks and synchronized resets
    input  wire                 clk_bus,
    input  wire                 rst_bus_n,
    input  wire                 clk,
    input  wire                 rst_n,
    // AXI4 manager (bus domain)
    output wire [      IDW-1:0] m_axi_arid,
    output wire [         39:0] m_axi_araddr,
    output wire [          7:0] m_axi_arlen,
    output wire [          2:0] m_axi_arsize,
    output wire [          1:0] m_axi_arburst,
    output wire                 m_axi_arlock,
    output wire [          3:0] m_axi_arcache,
    output wire [          2:0] m_axi_arprot,
    output wire [          3:0] m_axi_arqos,
    output wire                 m_axi_arvalid,
    input  wire                 m_axi_arready,
    input  wire [      IDW-1:0] m_axi_rid,
    input  wire [       DW-1:0] m_axi_rdata,
    input  wire [          1:0] m_axi_rresp,
    input  wire                 m_axi_rlast,
    input  wire                 m_axi_rvalid,
    output wire                 m_axi_rready,
    output wire [      IDW-1:0] m_axi_awid,
    output wire [         39:0] m_axi_awaddr,
    output wire [          7:0] m_axi_awlen,
    output wire [          2:0] m_axi_awsize,
    output wire [          1:0] m_axi_awburst,
    output wire                 m_axi_awlock,
    output wire [          3:0] m_axi_awcache,
    output wire [          2:0] m_axi_awprot,
    output wire [          3:0] m_axi_awqos,
    output wire                 m_axi_awvalid,
    input  wire                 m_axi_awready,
    output wire [       DW-1:0] m_axi_wdata,
    output wire [     DW/8-1:0] m_axi_wstrb,
    output wire                 m_axi_wlast,
    output wire                 m_axi_wvalid,
    input  wire                 m_axi_wready,
    input  wire [      IDW-1:0] m_axi_bid,
    input  wire [          1:0] m_axi_bresp,
    input  wire                 m_axi_bvalid,
    output wire                 m_axi_bready,
    // APB4 target (bus domain)
    input  wire                 s_apb_psel,
    input  wire                 s_apb_penable,
    input  wire                 s_apb_pwrite,
    input  wire [         11:0] s_apb_paddr,
    input  wire [         31:0] s_apb_pwdata,
    input  wire [          3:0] s_apb_pstrb,
    input  wire [          2:0] s_apb_pprot,
    output wire [         31:0] s_apb_prdata,
    output wire                 s_apb_pready,
    output wire                 s_apb_pslverr,
    // interrupt (bus domain)
    output wire                 irq,
    // Q-channel (qreq_n asynchronous, the rest core domain)
    input  wire                 qreq_n,
    output wire                 qaccept_n,
    output wire                 qdeny,
    output wire                 qactive,
    // faults (core domain)
    output wire                 fault_ce,
    output wire                 fault_ue,
    // test and MBIST port (core domain)
    input  wire                 scan_en,
    input  wire                 mbist_en,
    input  wire [          7:0] mbist_id,
    input  wire [         15:0] mbist_addr,
    input  wire                 mbist_we,
    input  wire [        143:0] mbist_wdata,
    output wire [        143:0] mbist_rdata,
    // configuration to every datapath partition (seq's and the register block's flops)
    output wire [      LCW-1:0] layer_cfg,
    output wire [      PCW-1:0] pass_cfg,
    output wire                 cg_disable,
    // control copies, one per receiving partition
    output wire [    N_INP-1:0] inp_pass_start,
    output wire [    N_INP-1:0] inp_flush,
    output wire [    N_PRE-1:0] pre_layer_start,
    output wire [    N_PRE-1:0] pre_pass_start,
    output wire [    N_PRE-1:0] pre_flush,
    // kernel-pass command to the kernel loader (PRE partition)
    output wire [    N_PRE-1:0] pre_kp_start,
    output wire [          7:0] kp_np_m1,
    output wire                 kp_half,
    output wire                 kp_last,
    output wire [        C-1:0] slc_layer_start,
    output wire [        C-1:0] slc_pass_start,
    output wire [        C-1:0] slc_flush,
    // group link to the input side
    output wire                 gx_valid,
    output wire [          2:0] gx_grp,
    output wire [       DW-1:0] gx_data,
    output wire                 gx_end,
    input  wire [          7:0] gx_credit,
    input  wire [          7:0] gx_done,
    input  wire [          2:0] gx_rsv_grp,
    // input side: status, events, injection, performance
    input  wire                 idp_pass_done,
    input  wire                 trk_resident,
    input  wire                 inp_idle,
    input  wire                 pm_ce_ev,
    input  wire                 pm_ue_ev,
    input  wire [  PM_EA_W-1:0] pm_err_addr,
    input  wire                 trk_ce_ev,
    input  wire                 trk_ue_ev,
    input  wire [ TRK_EA_W-1:0] trk_err_addr,
    input  wire                 fmt_ev,
    input  wire [         39:0] fmt_addr,
    input  wire                 ovf_ev,
    input  wire [         39:0] ovf_addr,
    output wire [          1:0] inj_ecc_pm,
    input  wire                 inj_done_pm,
    output wire [          1:0] inj_ecc_trk,
    input  wire                 inj_done_trk,
    input  wire                 stall_input,
    input  wire                 zero_skip,
    input  wire                 inp_progress,
    // kernel stream to PRE, word stream from PRE
    output wire                 kd_valid,
    input  wire                 kd_ready,
    output wire [       DW-1:0] kd_data,
    output wire                 kd_last,
    output wire                 kd_gen,
    output wire                 kd_clr,             // seq's flush copy of this side's cells
    input  wire                 kd_stop,
    input  wire                 wd_valid,
    output wire                 wd_ready,
    input  wire [        127:0] wd_words,
    input  wire [          3:0] wd_count,
    input  wire                 wd_last,
    // PRE: status, events, injection, performance
    input  wire                 kl_pass_done,
    input  wire                 pre_pass_done,
    input  wire [         31:0] kl_kernel_crc,
    input  wire [         31:0] kl_kend,
    input  wire                 kf_ev,
    input  wire [         39:0] kf_addr,
    input  wire                 pre_idle,
    input  wire                 bias_par_ev,
    input  wire [BIAS_EA_W-1:0] bias_par_addr,
    output wire                 inj_par_bias,
    input  wire                 inj_par_done_bias,
    input  wire                 stall_output,
    input  wire                 stall_kernel,
    input  wire                 pre_progress,
    // slices: events, injection, status and performance, one bit or field per slice
    input  wire [        C-1:0] slc_km_ce_ev,
    input  wire [        C-1:0] slc_km_ue_ev,
    input  wire [C*KM_EA_W-1:0] slc_km_err_addr,
    input  wire [        C-1:0] slc_par_ev,
    output wire [          1:0] inj_ecc_km,
    input  wire [        C-1:0] slc_inj_done,
    output wire                 inj_par_ctrl,
    input  wire [        C-1:0] slc_inj_par_done,
    input  wire [        C-1:0] slc_mac_active,
    input  wire [        C-1:0] slc_stall_barrier,
    input  wire [        C-1:0] slc_idle,
    // ONCE levels of safety for the injection filters
    output wire                 inj_once,
    output wire                 par_once,
    // MBIST bus copies: input side and slices, read data back from their flops
    output wire [    N_INP-1:0] inp_mbist_en,
    output wire [  N_INP*8-1:0] inp_mbist_id,
    output wire [ N_INP*16-1:0] inp_mbist_addr,
    output wire [    N_INP-1:0] inp_mbist_we,
    output wire [N_INP*144-1:0] inp_mbist_wdata,
    input  wire [N_INP*144-1:0] inp_mbist_rdata,
    output wire [        C-1:0] slc_mbist_en,
    output wire [      C*8-1:0] slc_mbist_id,
    output wire [     C*16-1:0] slc_mbist_addr,
    output wire [        C-1:0] slc_mbist_we,
    output wire [    C*144-1:0] slc_mbist_wdata,
    input  wire [    C*144-1:0] slc_mbist_rdata,
    // PRE RAMs: SEC-DED events, injection and MBIST bus copy
    input  wire                 pre_ce_ev,
    input  wire [ PRE_EA_W-1:0] pre_ce_addr,
    input  wire                 pre_ue_ev,
    input  wire [ PRE_EA_W-1:0] pre_ue_addr,
    output wire [          1:0] inj_ecc_pre,
    input  wire                 inj_done_pre,
    output wire [    N_PRE-1:0] pre_mbist_en,
    output wire [  N_PRE*8-1:0] pre_mbist_id,
    output wire [ N_PRE*16-1:0] pre_mbist_addr,
    output wire [    N_PRE-1:0] pre_mbist_we,
    output wire [N_PRE*144-1:0] pre_mbist_wdata,
    input  wire [N_PRE*144-1:0] pre_mbist_rdata
);
  `include "lsn_defs.vh"

  // Parameters are checked in each partition.

  // ------------------------------------------------------------------ links between the partitions
  wire ar_ready;
  wire r_valid;
  wire [IDW-1:0] r_id;
  wire [DW-1:0] r_data;
  wire [1:0] r_resp;
  wire r_last;
  wire aw_ready;
  wire w_ready;
  wire b_valid;
  wire [IDW-1:0] b_id;
  wire [1:0] b_resp;
  wire job_push;
  wire [39:7] job_head;
  wire sw_abort;
  wire qch_hold;
  wire [31:0] drain_limit;
  wire mbist_port_enable;
  wire [31:0] axi_timeout;
  wire fault_abort;
  wire inj_par_desc;
  wire [1:0] inj_ecc_rob;
  wire [1:0] inj_ecc_wbuf;
  wire job_full;
  wire [2:0] job_count;
  wire seq_busy;
  wire seq_chain_active;
  wire seq_drain_tmo;
  wire irq_layer_ev;
  wire irq_chain_ev;
  wire irq_abort_ev;
  wire irq_error_ev;
  wire last_ev;
  wire [31:0] last_status;
  wire [39:0] last_desc;
  wire [31:0] last_out_bytes;
  wire [31:0] last_out_crc;
  wire [31:0] last_kernel_crc;
  wire units_idle;
  wire layer_active;
  wire desc_err_ev;
  wire [39:0] desc_err_addr;
  wire desc_par_ev;
  wire [39:0] desc_par_addr;
  wire inj_par_done_desc;
  wire rd_flush;
  wire rd_pass_start;
  wire rd_kp_start;
  wire [31:0] kp_koff;
  wire [31:0] kp_kbytes;
  wire dsc_req_valid;
  wire [39:7] dsc_req_addr;
  wire dsc_ready;
  wire wr_flush;
  wire wr_layer_start;
  wire wr_pass_start;
  wire wb_valid;
  wire [39:7] wb_addr;
  wire [127:16] wb_data_hi;
  wire [7:0] wb_data_lo;
  wire [143:0] seq_mbist_rdata;
  wire ar_valid;
  wire [IDW-1:0] ar_id;
  wire [39:0] ar_addr;
  wire [3:0] ar_len;
  wire r_ready;
  wire dsc_req_ready;
  wire dsc_valid;
  wire [DW-1:0] dsc_data;
  wire dsc_last;
  wire dsc_err;
  wire rd_beat;
  wire rerr_ev;
  wire [39:0] rerr_addr;
  wire rd_tmo_ev;
  wire [39:0] rd_tmo_addr;
  wire rob_ce_ev;
  wire rob_ue_ev;
  wire [39:0] rob_err_addr;
  wire inj_done_rob;
  wire rdma_idle;
  wire [143:0] rd_mbist_rdata;
  wire aw_valid;
  wire [IDW-1:0] aw_id;
  wire [39:0] aw_addr;
  wire [3:0] aw_len;
  wire w_valid;
  wire [DW-1:0] w_data;
  wire [DW/8-1:0] w_strb;
  wire w_last;
  wire b_ready;
  wire wb_ready;
  wire wb_done;
  wire wd_pass_done;
  wire [31:0] wd_out_bytes;
  wire [31:0] wd_out_crc;
  wire wdma_idle;
  wire wr_beat;
  wire berr_ev;
  wire [39:0] berr_addr;
  wire wr_tmo_ev;
  wire [39:0] wr_tmo_addr;
  wire bound_ev;
  wire [39:0] bound_addr;
  wire wbuf_ce_ev;
  wire wbuf_ue_ev;
  wire [5:0] wbuf_err_addr;
  wire inj_done_wbuf;
  wire seq_mbist_en;
  wire [7:0] seq_mbist_id;
  wire [15:0] seq_mbist_addr;
  wire seq_mbist_we;
  wire [143:0] seq_mbist_wdata;
  wire rd_mbist_en;
  wire [7:0] rd_mbist_id;
  wire [15:0] rd_mbist_addr;
  wire rd_mbist_we;
  wire [143:0] rd_mbist_wdata;

  lsn_part_bus #(
      .DW(DW),
      .IDW(IDW),
      .C(C),
      .C1_W(C1_W),
      .PM_EA_W(PM_EA_W),
      .TRK_EA_W(TRK_EA_W),
      .KM_EA_W(KM_EA_W),
      .BIAS_EA_W(BIAS_EA_W),
      .PRE_EA_W(PRE_EA_W)
  ) u_part_bus (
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
      .fault_ce         (fault_ce),
      .fault_ue         (fault_ue),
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
      .units_idle       (units_idle),
      .mbist_en         (mbist_en),
      .mbist_port_enable(mbist_port_enable),
      .cg_disable       (cg_disable),
      .axi_timeout      (axi_timeout),
      .layer_tag        (layer_cfg[LC_TAG+:LC_TAG_W]),
      .layer_active     (layer_active),
      .fault_abort      (fault_abort),
      .desc_err_ev      (desc_err_ev),
      .desc_err_addr    (desc_err_addr),
      .desc_par_ev      (desc_par_ev),
      .desc_par_addr    (desc_par_addr),
      .inj_par_desc     (inj_par_desc),
      .inj_par_done_desc(inj_par_done_desc),
      .rd_beat          (rd_beat),
      .rerr_ev          (rerr_ev),
      .rerr_addr        (rerr_addr),
      .rd_tmo_ev        (rd_tmo_ev),
      .rd_tmo_addr      (rd_tmo_addr),
      .rob_ce_ev        (rob_ce_ev),
      .rob_ue_ev        (rob_ue_ev),
      .rob_err_addr     (rob_err_addr),
      .inj_ecc_rob      (inj_ecc_rob),
      .inj_done_rob     (inj_done_rob),
      .wr_beat          (wr_beat),
      .berr_ev          (berr_ev),
      .berr_addr        (berr_addr),
      .wr_tmo_ev        (wr_tmo_ev),
      .wr_tmo_addr      (wr_tmo_addr),
      .bound_ev         (bound_ev),
      .bound_addr       (bound_addr),
      .wbuf_ce_ev       (wbuf_ce_ev),
      .wbuf_ue_ev       (wbuf_ue_ev),
      .wbuf_err_addr    (wbuf_err_addr),
      .inj_ecc_wbuf     (inj_ecc_wbuf),
      .inj_done_wbuf    (inj_done_wbuf),
      .pm_ce_ev         (pm_ce_ev),
      .pm_ue_ev         (pm_ue_ev),
      .pm_err_addr      (pm_err_addr),
      .trk_ce_ev        (trk_ce_ev),
      .trk_ue_ev        (trk_ue_ev),
      .trk_err_addr     (trk_err_addr),
      .fmt_ev           (fmt_ev),
      .fmt_addr         (fmt_addr),
      .ovf_ev           (ovf_ev),
      .ovf_addr         (ovf_addr),
      .inj_ecc_pm       (inj_ecc_pm),
      .inj_done_pm      (inj_done_pm),
      .inj_ecc_trk      (inj_ecc_trk),
      .inj_done_trk     (inj_done_trk),
      .stall_input      (stall_input),
      .zero_skip        (zero_skip),
      .inp_progress     (inp_progress),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
      .pre_ce_ev        (pre_ce_ev),
      .pre_ce_addr      (pre_ce_addr),
      .pre_ue_ev        (pre_ue_ev),
      .pre_ue_addr      (pre_ue_addr),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel),
      .pre_progress     (pre_progress),
      .slc_km_ce_ev     (slc_km_ce_ev),
      .slc_km_ue_ev     (slc_km_ue_ev),
      .slc_km_err_addr  (slc_km_err_addr),
      .slc_par_ev       (slc_par_ev),
      .inj_ecc_km       (inj_ecc_km),
      .slc_inj_done     (slc_inj_done),
      .inj_par_ctrl     (inj_par_ctrl),
      .slc_inj_par_done (slc_inj_par_done),
      .slc_mac_active   (slc_mac_active),
      .slc_stall_barrier(slc_stall_barrier),
      .inj_once         (inj_once),
      .par_once         (par_once)
  );

  lsn_part_seq #(
      .LCW(LCW),
      .PCW(PCW),
      .DW(DW),
      .C(C),
      .N_INP(N_INP),
      .N_PRE(N_PRE)
  ) u_part_seq (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .units_idle       (units_idle),
      .fault_abort      (fault_abort),
      .layer_active     (layer_active),
      .desc_err_ev      (desc_err_ev),
      .desc_err_addr    (desc_err_addr),
      .desc_par_ev      (desc_par_ev),
      .desc_par_addr    (desc_par_addr),
      .inj_par_desc     (inj_par_desc),
      .par_once         (par_once),
      .inj_par_done_desc(inj_par_done_desc),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .rd_flush         (rd_flush),
      .rd_pass_start    (rd_pass_start),
      .rd_kp_start      (rd_kp_start),
      .kp_koff          (kp_koff),
      .kp_kbytes        (kp_kbytes),
      .bnd_flush        (kd_clr),
      .dsc_req_valid    (dsc_req_valid),
      .dsc_req_ready    (dsc_req_ready),
      .dsc_req_addr     (dsc_req_addr),
      .dsc_valid        (dsc_valid),
      .dsc_ready        (dsc_ready),
      .dsc_data         (dsc_data),
      .dsc_last         (dsc_last),
      .dsc_err          (dsc_err),
      .rdma_idle        (rdma_idle),
      .wr_flush         (wr_flush),
      .wr_layer_start   (wr_layer_start),
      .wr_pass_start    (wr_pass_start),
      .wb_valid         (wb_valid),
      .wb_ready         (wb_ready),
      .wb_addr          (wb_addr),
      .wb_data_hi       (wb_data_hi),
      .wb_data_lo       (wb_data_lo),
      .wb_done          (wb_done),
      .wd_pass_done     (wd_pass_done),
      .wd_out_bytes     (wd_out_bytes),
      .wd_out_crc       (wd_out_crc),
      .bound_ev         (bound_ev),
      .wdma_idle        (wdma_idle),
      .inp_pass_start   (inp_pass_start),
      .inp_flush        (inp_flush),
      .idp_pass_done    (idp_pass_done),
      .trk_resident     (trk_resident),
      .inp_idle         (inp_idle),
      .fmt_ev           (fmt_ev),
      .ovf_ev           (ovf_ev),
      .pre_layer_start  (pre_layer_start),
      .pre_pass_start   (pre_pass_start),
      .pre_flush        (pre_flush),
      .pre_kp_start     (pre_kp_start),
      .kp_np_m1         (kp_np_m1),
      .kp_half          (kp_half),
      .kp_last          (kp_last),
      .kl_pass_done     (kl_pass_done),
      .pre_pass_done    (pre_pass_done),
      .kl_kernel_crc    (kl_kernel_crc),
      .kl_kend          (kl_kend),
      .kf_ev            (kf_ev),
      .pre_idle         (pre_idle),
      .slc_layer_start  (slc_layer_start),
      .slc_pass_start   (slc_pass_start),
      .slc_flush        (slc_flush),
      .slc_idle         (slc_idle),
      .scan_en          (scan_en),
      .mbist_en         (seq_mbist_en),
      .mbist_id         (seq_mbist_id),
      .mbist_addr       (seq_mbist_addr),
      .mbist_we         (seq_mbist_we),
      .mbist_wdata      (seq_mbist_wdata),
      .mbist_rdata      (seq_mbist_rdata)
  );

  lsn_part_rdma #(
      .LCW(LCW),
      .PCW(PCW),
      .DW (DW),
      .IDW(IDW)
  ) u_part_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_flush     (rd_flush),
      .rd_pass_start(rd_pass_start),
      .rd_kp_start  (rd_kp_start),
      .bnd_flush    (kd_clr),
      .layer_cfg    (layer_cfg),
      .pass_cfg     (pass_cfg),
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
      .gx_valid     (gx_valid),
      .gx_grp       (gx_grp),
      .gx_data      (gx_data),
      .gx_end       (gx_end),
      .gx_credit    (gx_credit),
      .gx_done      (gx_done),
      .gx_rsv_grp   (gx_rsv_grp),
      .rd_beat      (rd_beat),
      .rerr_ev      (rerr_ev),
      .rerr_addr    (rerr_addr),
      .rd_tmo_ev    (rd_tmo_ev),
      .rd_tmo_addr  (rd_tmo_addr),
      .rob_ce_ev    (rob_ce_ev),
      .rob_ue_ev    (rob_ue_ev),
      .rob_err_addr (rob_err_addr),
      .inj_ecc_rob  (inj_ecc_rob),
      .inj_once     (inj_once),
      .inj_done_rob (inj_done_rob),
      .rdma_idle    (rdma_idle),
      .scan_en      (scan_en),
      .mbist_en     (rd_mbist_en),
      .mbist_id     (rd_mbist_id),
      .mbist_addr   (rd_mbist_addr),
      .mbist_we     (rd_mbist_we),
      .mbist_wdata  (rd_mbist_wdata),
      .mbist_rdata  (rd_mbist_rdata)
  );

  lsn_part_wdma #(
      .LCW(LCW),
      .PCW(PCW),
      .DW(DW),
      .IDW(IDW),
      .C(C),
      .N_INP(N_INP),
      .N_PRE(N_PRE)
  ) u_part_wdma (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_flush         (wr_flush),
      .wr_layer_start   (wr_layer_start),
      .wr_pass_start    (wr_pass_start),
      .bnd_flush        (kd_clr),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .axi_timeout      (axi_timeout),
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
      .wd_valid         (wd_valid),
      .wd_ready         (wd_ready),
      .wd_words         (wd_words),
      .wd_count         (wd_count),
      .wd_last          (wd_last),
      .wb_valid         (wb_valid),
      .wb_ready         (wb_ready),
      .wb_addr          (wb_addr),
      .wb_data_hi       (wb_data_hi),
      .wb_data_lo       (wb_data_lo),
      .wb_done          (wb_done),
      .wd_pass_done     (wd_pass_done),
      .wd_out_bytes     (wd_out_bytes),
      .wd_out_crc       (wd_out_crc),
      .wdma_idle        (wdma_idle),
      .wr_beat          (wr_beat),
      .berr_ev          (berr_ev),
      .berr_addr        (berr_addr),
      .wr_tmo_ev        (wr_tmo_ev),
      .wr_tmo_addr      (wr_tmo_addr),
      .bound_ev         (bound_ev),
      .bound_addr       (bound_addr),
      .wbuf_ce_ev       (wbuf_ce_ev),
      .wbuf_ue_ev       (wbuf_ue_ev),
      .wbuf_err_addr    (wbuf_err_addr),
      .inj_ecc_wbuf     (inj_ecc_wbuf),
      .inj_once         (inj_once),
      .inj_done_wbuf    (inj_done_wbuf),
      .scan_en          (scan_en),
      .mbist_en         (mbist_en),
      .mbist_port_enable(mbist_port_enable),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (mbist_rdata),
      .seq_mbist_en     (seq_mbist_en),
      .seq_mbist_id     (seq_mbist_id),
      .seq_mbist_addr   (seq_mbist_addr),
      .seq_mbist_we     (seq_mbist_we),
      .seq_mbist_wdata  (seq_mbist_wdata),
      .seq_mbist_rdata  (seq_mbist_rdata),
      .rd_mbist_en      (rd_mbist_en),
      .rd_mbist_id      (rd_mbist_id),
      .rd_mbist_addr    (rd_mbist_addr),
      .rd_mbist_we      (rd_mbist_we),
      .rd_mbist_wdata   (rd_mbist_wdata),
      .rd_mbist_rdata   (rd_mbist_rdata),
      .inp_mbist_en     (inp_mbist_en),
      .inp_mbist_id     (inp_mbist_id),
      .inp_mbist_addr   (inp_mbist_addr),
      .inp_mbist_we     (inp_mbist_we),
      .inp_mbist_wdata  (inp_mbist_wdata),
      .inp_mbist_rdata  (inp_mbist_rdata),
      .slc_mbist_en     (slc_mbist_en),
      .slc_mbist_id     (slc_mbist_id),
      .slc_mbist_addr   (slc_mbist_addr),
      .slc_mbist_we     (slc_mbist_we),
      .slc_mbist_wdata  (slc_mbist_wdata),
      .slc_mbist_rdata  (slc_mbist_rdata),
      .pre_mbist_en     (pre_mbist_en),
      .pre_mbist_id     (pre_mbist_id),
      .pre_mbist_addr   (pre_mbist_addr),
      .pre_mbist_we     (pre_mbist_we),
      .pre_mbist_wdata  (pre_mbist_wdata),
      .pre_mbist_rdata  (pre_mbist_rdata)
  );

endmodule
