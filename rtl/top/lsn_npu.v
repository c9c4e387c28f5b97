// ----------------------------------------------------------------------------
// lsn_npu: Lesath-NPU top level.
//
// A sparse CNN inference accelerator with a 128- or 64-bit AXI4 manager and an
// APB4 register target on clk_bus, and its engines on clk_core. The
// configuration (front-camera or driver-monitor) is one define read by
// lsn_config.vh. This level holds the two reset synchronizers and the
// partitions of the partitions page, and nothing else: the host side
// (lsn_part_host), the input side (lsn_part_input), one lsn_part_slice per
// slice and the PRE side (lsn_part_preside). Ports and their
// semantics: the integration page.
// Latency: a layer's; see the unit pages. Handshakes: AXI4, APB4, AMBA
// Q-channel; irq and the fault outputs are levels from flops.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_npu (
    // clocks and resets
    input  wire                     clk_bus,
    input  wire                     rst_bus_n,
    input  wire                     clk_core,
    input  wire                     rst_core_n,
    // AXI4 manager, read address and data
    output wire [ `LSN_AXI_IDW-1:0] m_axi_arid,
    output wire [             39:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire [              3:0] m_axi_arqos,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [ `LSN_AXI_IDW-1:0] m_axi_rid,
    input  wire [  `LSN_AXI_DW-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,
    // AXI4 manager, write address, data and response
    output wire [ `LSN_AXI_IDW-1:0] m_axi_awid,
    output wire [             39:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [              3:0] m_axi_awqos,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [  `LSN_AXI_DW-1:0] m_axi_wdata,
    output wire [`LSN_AXI_DW/8-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [ `LSN_AXI_IDW-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    // APB4 target
    input  wire                     s_apb_psel,
    input  wire                     s_apb_penable,
    input  wire                     s_apb_pwrite,
    input  wire [             11:0] s_apb_paddr,
    input  wire [             31:0] s_apb_pwdata,
    input  wire [              3:0] s_apb_pstrb,
    input  wire [              2:0] s_apb_pprot,
    output wire [             31:0] s_apb_prdata,
    output wire                     s_apb_pready,
    output wire                     s_apb_pslverr,
    // interrupt and faults
    output wire                     irq,
    output wire                     fault_ce,
    output wire                     fault_ue,
    // AMBA Q-channel
    input  wire                     qreq_n,
    output wire                     qaccept_n,
    output wire                     qdeny,
    output wire                     qactive,
    // test
    input  wire                     scan_en,
    input  wire                     scan_mode,
    // MBIST (core domain)
    input  wire                     mbist_en,
    input  wire [              7:0] mbist_id,
    input  wire [             15:0] mbist_addr,
    input  wire                     mbist_we,
    input  wire [            143:0] mbist_wdata,
    output wire [            143:0] mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer C1_W = $clog2(LSN_C + 1);
  // event address bits that cross the partition boundaries
  localparam integer PM_EA_W = LSN_PM_LA_W;  // pixel-memory line
  localparam integer TRK_EA_W = $clog2(LSN_TRK_ROWS * LSN_MAX_GROUPS);  // tracker entry
  localparam integer KM_EA_W = 4 + LSN_KB_AW;  // {MAC block, kernel-bank word}
  localparam integer BIAS_EA_W = $clog2(LSN_C) + 5;  // bias-file entry (up to 2M per bank)
  localparam integer PRE_EA_W = $clog2(LSN_C) + 9;  // PRE SEC-DED {slice, unit, RAM, word}
  localparam integer SLC_HW = 16 * LSN_HAND_W;  // column hand-off of one slice
  localparam integer MB_W = LSN_MB_DW + 1 + LSN_MB_AW + LSN_MB_ID_W + 1;  // LSN_HB_MB_W

  // ------------------------------------------------------------------ resets
  wire rst_bus_sync_n;
  wire rst_core_sync_n;

  lsn_rst_sync u_rst_bus (
      .clk      (clk_bus),
      .rst_in_n (rst_bus_n),
      .scan_mode(scan_mode),
      .rst_out_n(rst_bus_sync_n)
  );

  lsn_rst_sync u_rst_core (
      .clk      (clk_core),
      .rst_in_n (rst_core_n),
      .scan_mode(scan_mode),
      .rst_out_n(rst_core_sync_n)
  );

  // ------------------------------------------------------------------ between the partitions
  wire [           LC_W-1:0] layer_cfg;
  wire [           PC_W-1:0] pass_cfg;
  wire                       cg_disable;
  wire                       inp_pass_start;
  wire                       inp_flush;
  wire                       pre_layer_start;
  wire                       pre_pass_start;
  wire                       pre_flush;
  wire                       pre_kp_start;
  wire [                7:0] kp_np_m1;
  wire                       kp_half;
  wire                       kp_last;
  wire                       kd_gen;
  wire                       kd_stop;
  wire                       kd_clr;
  wire [               31:0] kl_kend;
  wire                       kf_ev;
  wire [               39:0] kf_addr;
  wire [          LSN_C-1:0] slc_layer_start;
  wire [          LSN_C-1:0] slc_pass_start;
  wire [          LSN_C-1:0] slc_flush;
  wire                       gx_valid;
  wire [                2:0] gx_grp;
  wire [     LSN_AXI_DW-1:0] gx_data;
  wire                       gx_end;
  wire [                7:0] gx_credit;
  wire [                7:0] gx_done;
  wire [                2:0] gx_rsv_grp;
  wire                       idp_pass_done;
  wire                       trk_resident;
  wire                       inp_idle;
  wire                       pm_ce_ev;
  wire                       pm_ue_ev;
  wire [        PM_EA_W-1:0] pm_err_addr;
  wire                       trk_ce_ev;
  wire                       trk_ue_ev;
  wire [       TRK_EA_W-1:0] trk_err_addr;
  wire                       fmt_ev;
  wire [               39:0] fmt_addr;
  wire                       ovf_ev;
  wire [               39:0] ovf_addr;
  wire [                1:0] inj_ecc_pm;
  wire                       inj_done_pm;
  wire [                1:0] inj_ecc_trk;
  wire                       inj_done_trk;
  wire                       stall_input;
  wire                       zero_skip;
  wire                       inp_progress;
  wire                       kd_valid;
  wire                       kd_ready;
  wire [     LSN_AXI_DW-1:0] kd_data;
  wire                       kd_last;
  wire                       wd_valid;
  wire                       wd_ready;
  wire [              127:0] wd_words;
  wire [                3:0] wd_count;
  wire                       wd_last;
  wire                       kl_pass_done;
  wire                       pre_pass_done;
  wire [               31:0] kl_kernel_crc;
  wire                       pre_idle;
  wire                       bias_par_ev;
  wire [      BIAS_EA_W-1:0] bias_par_addr;
  wire                       inj_par_bias;
  wire                       inj_par_done_bias;
  wire                       stall_output;
  wire                       stall_kernel;
  wire                       pre_progress;
  wire [          LSN_C-1:0] slc_km_ce_ev;
  wire [          LSN_C-1:0] slc_km_ue_ev;
  wire [  LSN_C*KM_EA_W-1:0] slc_km_err_addr;
  wire [          LSN_C-1:0] slc_par_ev;
  wire [                1:0] inj_ecc_km;
  wire [          LSN_C-1:0] slc_inj_done;
  wire                       inj_par_ctrl;
  wire [          LSN_C-1:0] slc_inj_par_done;
  wire [          LSN_C-1:0] slc_mac_active;
  wire [          LSN_C-1:0] slc_stall_barrier;
  wire [          LSN_C-1:0] slc_idle;
  wire                       inj_once;
  wire                       par_once;
  // the host side's input-side MBIST copy has no load: the pixel-memory
  // partition registers its own copies from the port (partitions page)
  // verilator lint_off UNUSEDSIGNAL
  wire                       inp_mbist_en;
  wire [                7:0] inp_mbist_id;
  wire [               15:0] inp_mbist_addr;
  wire                       inp_mbist_we;
  wire [              143:0] inp_mbist_wdata;
  // verilator lint_on UNUSEDSIGNAL
  wire [              143:0] inp_mbist_rdata;
  // the block's MBIST port for the datapath partitions' own copies, and
  // MBIST_CTRL.PORT_ENABLE
  wire [           MB_W-1:0] mb_port = {mbist_wdata, mbist_we, mbist_addr, mbist_id, mbist_en};
  wire                       mb_port_enable;
  wire [          LSN_C-1:0] slc_mbist_en;
  wire [        LSN_C*8-1:0] slc_mbist_id;
  wire [       LSN_C*16-1:0] slc_mbist_addr;
  wire [          LSN_C-1:0] slc_mbist_we;
  wire [      LSN_C*144-1:0] slc_mbist_wdata;
  wire [      LSN_C*144-1:0] slc_mbist_rdata;
  wire [          LSN_C-1:0] lx_valid;
  wire [    LSN_C*PXE_W-1:0] lx_entry;
  wire [          LSN_C-1:0] lx_credit;
  wire [          LSN_C-1:0] slc_kw_valid;
  wire [  LSN_C*LSN_C_W-1:0] slc_kw_slice;
  wire [       LSN_C*16-1:0] slc_kw_be;
  wire [LSN_C*LSN_KB_AW-1:0] slc_kw_addr;
  wire [      LSN_C*256-1:0] slc_kw_data;
  wire [          LSN_C-1:0] slc_kwr_half;
  wire [          LSN_C-1:0] slc_kl_pass_done;
  wire [          LSN_C-1:0] slc_hand_valid;
  wire [   LSN_C*SLC_HW-1:0] slc_hand_data;
  wire [          LSN_C-1:0] slc_credit_ret;
  // PRE RAMs: SEC-DED events, injection and MBIST bus copy
  wire                       pre_ce_ev;
  wire [       PRE_EA_W-1:0] pre_ce_addr;
  wire                       pre_ue_ev;
  wire [       PRE_EA_W-1:0] pre_ue_addr;
  wire [                1:0] inj_ecc_pre;
  wire                       inj_done_pre;
  wire                       pre_mbist_en;
  wire [                7:0] pre_mbist_id;
  wire [               15:0] pre_mbist_addr;
  wire                       pre_mbist_we;
  wire [              143:0] pre_mbist_wdata;
  wire [              143:0] pre_mbist_rdata;

  // ------------------------------------------------------------------ host side
  lsn_part_host #(
      .LCW (LC_W),
      .PCW (PC_W),
      .DW  (LSN_AXI_DW),
      .IDW (LSN_AXI_IDW),
      .C   (LSN_C),
      .C1_W(C1_W),
      .PM_EA_W(PM_EA_W),
      .TRK_EA_W(TRK_EA_W),
      .KM_EA_W(KM_EA_W),
      .BIAS_EA_W(BIAS_EA_W),
      .PRE_EA_W(PRE_EA_W)
  ) u_part_host (
      .clk_bus          (clk_bus),
      .rst_bus_n        (rst_bus_sync_n),
      .clk              (clk_core),
      .rst_n            (rst_core_sync_n),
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
      .scan_en          (scan_en),
      .mbist_en         (mbist_en),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (mbist_rdata),
      .mbist_port_enable(mb_port_enable),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .cg_disable       (cg_disable),
      .inp_pass_start   (inp_pass_start),
      .inp_flush        (inp_flush),
      .pre_layer_start  (pre_layer_start),
      .pre_pass_start   (pre_pass_start),
      .pre_flush        (pre_flush),
      .pre_kp_start     (pre_kp_start),
      .kp_np_m1         (kp_np_m1),
      .kp_half          (kp_half),
      .kp_last          (kp_last),
      .slc_layer_start  (slc_layer_start),
      .slc_pass_start   (slc_pass_start),
      .slc_flush        (slc_flush),
      .gx_valid         (gx_valid),
      .gx_grp           (gx_grp),
      .gx_data          (gx_data),
      .gx_end           (gx_end),
      .gx_credit        (gx_credit),
      .gx_done          (gx_done),
      .gx_rsv_grp       (gx_rsv_grp),
      .idp_pass_done    (idp_pass_done),
      .trk_resident     (trk_resident),
      .inp_idle         (inp_idle),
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
      .kd_valid         (kd_valid),
      .kd_ready         (kd_ready),
      .kd_data          (kd_data),
      .kd_last          (kd_last),
      .kd_gen           (kd_gen),
      .kd_clr           (kd_clr),
      .kd_stop          (kd_stop),
      .wd_valid         (wd_valid),
      .wd_ready         (wd_ready),
      .wd_words         (wd_words),
      .wd_count         (wd_count),
      .wd_last          (wd_last),
      .kl_pass_done     (kl_pass_done),
      .pre_pass_done    (pre_pass_done),
      .kl_kernel_crc    (kl_kernel_crc),
      .kl_kend          (kl_kend),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .pre_idle         (pre_idle),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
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
      .slc_idle         (slc_idle),
      .inj_once         (inj_once),
      .par_once         (par_once),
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
      // PRE RAMs
      .pre_ce_ev        (pre_ce_ev),
      .pre_ce_addr      (pre_ce_addr),
      .pre_ue_ev        (pre_ue_ev),
      .pre_ue_addr      (pre_ue_addr),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .pre_mbist_en     (pre_mbist_en),
      .pre_mbist_id     (pre_mbist_id),
      .pre_mbist_addr   (pre_mbist_addr),
      .pre_mbist_we     (pre_mbist_we),
      .pre_mbist_wdata  (pre_mbist_wdata),
      .pre_mbist_rdata  (pre_mbist_rdata)
  );

  // ------------------------------------------------------------------ input side
  lsn_part_input #(
      .LCW     (LC_W),
      .PCW     (PC_W),
      .AXI_DW  (LSN_AXI_DW),
      .C       (LSN_C),
      .EW      (PXE_W),
      .PM_EA_W (PM_EA_W),
      .TRK_EA_W(TRK_EA_W)
  ) u_part_input (
      .clk           (clk_core),
      .rst_n         (rst_core_sync_n),
      .layer_cfg     (layer_cfg),
      .pass_cfg      (pass_cfg),
      .pass_start    (inp_pass_start),
      .flush         (inp_flush),
      .gx_valid      (gx_valid),
      .gx_grp        (gx_grp),
      .gx_data       (gx_data),
      .gx_end        (gx_end),
      .gx_credit     (gx_credit),
      .gx_done       (gx_done),
      .gx_rsv_grp    (gx_rsv_grp),
      .lx_valid      (lx_valid),
      .lx_entry      (lx_entry),
      .lx_credit     (lx_credit),
      .idp_pass_done (idp_pass_done),
      .trk_resident  (trk_resident),
      .inp_idle      (inp_idle),
      .pm_ce_ev      (pm_ce_ev),
      .pm_ue_ev      (pm_ue_ev),
      .pm_err_addr   (pm_err_addr),
      .trk_ce_ev     (trk_ce_ev),
      .trk_ue_ev     (trk_ue_ev),
      .trk_err_addr  (trk_err_addr),
      .fmt_ev        (fmt_ev),
      .fmt_addr      (fmt_addr),
      .ovf_ev        (ovf_ev),
      .ovf_addr      (ovf_addr),
      .inj_ecc_pm    (inj_ecc_pm),
      .inj_done_pm   (inj_done_pm),
      .inj_ecc_trk   (inj_ecc_trk),
      .inj_done_trk  (inj_done_trk),
      .inj_once      (inj_once),
      .stall_input   (stall_input),
      .zero_skip     (zero_skip),
      .inp_progress  (inp_progress),
      .scan_en       (scan_en),
      .mb_port       (mb_port),
      .mb_port_enable(mb_port_enable),
      .mbist_rdata   (inp_mbist_rdata)
  );

  // ------------------------------------------------------------------ slices
  genvar s;
  generate
    for (s = 0; s < LSN_C; s = s + 1) begin : g_slice
      lsn_part_slice #(
          .LCW      (LC_W),
          .PCW      (PC_W),
          .EW       (PXE_W),
          .C        (LSN_C),
          .KB_AW    (LSN_KB_AW),
          .SLICE_IDX(s),
          .KM_EA_W  (KM_EA_W),
          .HW       (LSN_HAND_W)
      ) u_part_slice (
          .clk          (clk_core),
          .rst_n        (rst_core_sync_n),
          .layer_cfg    (layer_cfg),
          .pass_cfg     (pass_cfg),
          .layer_start  (slc_layer_start[s]),
          .pass_start   (slc_pass_start[s]),
          .flush        (slc_flush[s]),
          .lx_valid     (lx_valid[s]),
          .lx_entry     (lx_entry[s*PXE_W+:PXE_W]),
          .lx_credit    (lx_credit[s]),
          .kw_valid     (slc_kw_valid[s]),
          .kw_slice     (slc_kw_slice[s*LSN_C_W+:LSN_C_W]),
          .kw_be        (slc_kw_be[s*16+:16]),
          .kw_addr      (slc_kw_addr[s*LSN_KB_AW+:LSN_KB_AW]),
          .kw_data      (slc_kw_data[s*256+:256]),
          .kwr_half     (slc_kwr_half[s]),
          .kl_pass_done (slc_kl_pass_done[s]),
          .credit_ret   (slc_credit_ret[s]),
          .hand_valid   (slc_hand_valid[s]),
          .hand_data    (slc_hand_data[s*SLC_HW+:SLC_HW]),
          .cg_disable   (cg_disable),
          .scan_mode    (scan_mode),
          .km_ce_ev     (slc_km_ce_ev[s]),
          .km_ue_ev     (slc_km_ue_ev[s]),
          .km_err_addr  (slc_km_err_addr[s*KM_EA_W+:KM_EA_W]),
          .par_ev       (slc_par_ev[s]),
          .inj_ecc      (inj_ecc_km),
          .inj_done     (slc_inj_done[s]),
          .inj_par      (inj_par_ctrl),
          .inj_par_done (slc_inj_par_done[s]),
          .inj_once     (inj_once),
          .par_once     (par_once),
          .scan_en      (scan_en),
          .mbist_en     (slc_mbist_en[s]),
          .mbist_id     (slc_mbist_id[s*8+:8]),
          .mbist_addr   (slc_mbist_addr[s*16+:16]),
          .mbist_we     (slc_mbist_we[s]),
          .mbist_wdata  (slc_mbist_wdata[s*144+:144]),
          .mbist_rdata  (slc_mbist_rdata[s*144+:144]),
          .mac_active   (slc_mac_active[s]),
          .stall_barrier(slc_stall_barrier[s]),
          .slice_idle   (slc_idle[s])
      );
    end
  endgenerate

  // ------------------------------------------------------------------ PRE side
  lsn_part_preside #(
      .LCW      (LC_W),
      .PCW      (PC_W),
      .AXI_DW   (LSN_AXI_DW),
      .C        (LSN_C),
      .KB_AW    (LSN_KB_AW),
      .BIAS_EA_W(BIAS_EA_W),
      .PRE_EA_W (PRE_EA_W)
  ) u_part_preside (
      .clk              (clk_core),
      .rst_n            (rst_core_sync_n),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .layer_start      (pre_layer_start),
      .pass_start       (pre_pass_start),
      .flush            (pre_flush),
      .kp_start         (pre_kp_start),
      .kp_np_m1         (kp_np_m1),
      .kp_half          (kp_half),
      .kp_last          (kp_last),
      .kd_valid         (kd_valid),
      .kd_ready         (kd_ready),
      .kd_data          (kd_data),
      .kd_last          (kd_last),
      .kd_gen           (kd_gen),
      .kd_clr           (kd_clr),
      .kd_stop          (kd_stop),
      .wd_valid         (wd_valid),
      .wd_ready         (wd_ready),
      .wd_words         (wd_words),
      .wd_count         (wd_count),
      .wd_last          (wd_last),
      .slc_kw_valid     (slc_kw_valid),
      .slc_kw_slice     (slc_kw_slice),
      .slc_kw_be        (slc_kw_be),
      .slc_kw_addr      (slc_kw_addr),
      .slc_kwr_half     (slc_kwr_half),
      .slc_kw_data      (slc_kw_data),
      .slc_kl_pass_done (slc_kl_pass_done),
      .slc_hand_valid   (slc_hand_valid),
      .slc_hand_data    (slc_hand_data),
      .slc_credit_ret   (slc_credit_ret),
      .kl_pass_done     (kl_pass_done),
      .pre_pass_done    (pre_pass_done),
      .kl_kernel_crc    (kl_kernel_crc),
      .kl_kend          (kl_kend),
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .pre_idle         (pre_idle),
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
      .par_once         (par_once),
      // PRE RAMs
      .pre_ce_ev        (pre_ce_ev),
      .pre_ce_addr      (pre_ce_addr),
      .pre_ue_ev        (pre_ue_ev),
      .pre_ue_addr      (pre_ue_addr),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .inj_once         (inj_once),
      .scan_en          (scan_en),
      .mb_port          (mb_port),
      .mb_port_enable   (mb_port_enable),
      .mbist_en         (pre_mbist_en),
      .mbist_id         (pre_mbist_id),
      .mbist_addr       (pre_mbist_addr),
      .mbist_we         (pre_mbist_we),
      .mbist_wdata      (pre_mbist_wdata),
      .mbist_rdata      (pre_mbist_rdata),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel),
      .pre_progress     (pre_progress)
  );

endmodule
