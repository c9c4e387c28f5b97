// ----------------------------------------------------------------------------
// lsn_part_host: the host-side partition (partitions page).
//
// lsn_host_side (crossings, registers, Q-channel, sequencer, DMAs, safety),
// the group-stream sender (lsn_bnd_grp_tx), the sending skid buffer of the
// kernel stream and the receiving skid buffer of the word stream, one copy of
// layer_start / pass_start / flush per receiving partition (and of kp_start
// for the PRE partition), the kernel loader's format event register, the MBIST bus
// copies and read-data combiner (lsn_host_mbist), the collection of the
// datapath partitions' events and performance bits (lsn_host_collect) and
// their idle levels.
// Latency: control pulses reach the other partitions LSN_BND_CTL_LAT (one)
// cycle after the host-side units; datapath events are combined (OR, lowest
// slice's address) and registered once before safety; MBIST reads return in
// LSN_MBIST_RD_LAT cycles.
// Handshakes: AXI4 and APB4 at the ports; credits on the group link;
// valid/ready through skid buffers on the kernel and word streams.
// Clear: the skid buffers take the host-side clear window, from seq's flush;
// kd_clr carries that flush copy to the kernel stream's receiver.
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
    parameter integer PRE_EA_W  = $clog2(`LSN_NUM_SLICES) + 9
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
    output wire                 inp_pass_start,
    output wire                 inp_flush,
    output wire                 pre_layer_start,
    output wire                 pre_pass_start,
    output wire                 pre_flush,
    // kernel-pass command to the kernel loader (PRE partition)
    output wire                 pre_kp_start,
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
    output wire                 inp_mbist_en,
    output wire [          7:0] inp_mbist_id,
    output wire [         15:0] inp_mbist_addr,
    output wire                 inp_mbist_we,
    output wire [        143:0] inp_mbist_wdata,
    input  wire [        143:0] inp_mbist_rdata,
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
    output wire                 pre_mbist_en,
    output wire [          7:0] pre_mbist_id,
    output wire [         15:0] pre_mbist_addr,
    output wire                 pre_mbist_we,
    output wire [        143:0] pre_mbist_wdata,
    input  wire [        143:0] pre_mbist_rdata
);
  `include "lsn_defs.vh"

  localparam integer NCOPY = C + 3;  // MBIST copies: host side, input side, slices, PRE
  localparam integer KD_W = DW + 2;  // {kd_gen, kd_last, kd_data}
  localparam integer WD_W = 128 + 4 + 1;  // {wd_last, wd_count, wd_words}

  // The event-address widths and C1_W are checked in lsn_host_collect.
  generate
    if (LCW != LC_W || PCW != PC_W || DW != LSN_AXI_DW || IDW != LSN_AXI_IDW || C != LSN_C)
    begin : g_bad_param
      $error("lsn_part_host: parameters differ from lsn_defs.vh");
    end
    if (LSN_MAX_GROUPS != 8 || LSN_BND_CTL_LAT != 1) begin : g_bad_bnd
      $error("lsn_part_host: built for 8 groups and one control-copy stage");
    end
  endgenerate

  // ------------------------------------------------------------------ host side
  localparam integer NCP = LSN_CP_NUM;  // seq's copies of its pulses (LSN_CP_*)
  wire [      NCP-1:0] seq_layer_start;
  wire [      NCP-1:0] seq_pass_start;
  wire [      NCP-1:0] seq_flush;
  wire [      NCP-1:0] seq_kp_start;
  wire                 hs_kd_gen;
  reg                  kf_q;
  reg  [         39:0] kf_addr_q;
  wire [          2:0] hs_in_sel;
  wire [          7:0] hs_in_avail;
  wire                 hs_in_valid;
  wire                 hs_in_ready;
  wire [       DW-1:0] hs_in_data;
  wire                 hs_in_end;
  wire [          7:0] hs_in_grp_done;
  wire [          2:0] hs_rsv_grp;
  wire                 hs_kd_valid;
  wire                 hs_kd_ready;
  wire [       DW-1:0] hs_kd_data;
  wire                 hs_kd_last;
  wire                 hs_wd_valid;
  wire                 hs_wd_ready;
  wire [        127:0] hs_wd_words;
  wire [          3:0] hs_wd_count;
  wire                 hs_wd_last;
  wire                 dp_idle;
  wire                 dp_progress;
  wire                 mbist_port_enable;
  wire [    NCOPY-1:0] mb_en;
  wire [  NCOPY*8-1:0] mb_id;
  wire [ NCOPY*16-1:0] mb_addr;
  wire [    NCOPY-1:0] mb_we;
  wire [NCOPY*144-1:0] mb_wdata;
  wire [        143:0] hs_mbist_rdata;
  // datapath events and performance bits, one cycle after the partition ports
  wire                 pm_ce_ev_s1;
  wire                 pm_ue_ev_s1;
  wire [         39:0] pm_err_addr_s1;
  wire                 trk_ce_ev_s1;
  wire                 trk_ue_ev_s1;
  wire [         39:0] trk_err_addr_s1;
  wire                 fmt_ev_s1;
  wire [         39:0] fmt_addr_s1;
  wire                 ovf_ev_s1;
  wire [         39:0] ovf_addr_s1;
  wire                 bias_par_ev_s1;
  wire [         39:0] bias_par_addr_s1;
  wire                 km_ce_ev_s1;
  wire                 km_ue_ev_s1;
  wire [         39:0] km_err_addr_s1;
  wire                 ctrl_par_ev_s1;
  wire [         39:0] ctrl_par_addr_s1;
  wire [     C1_W-1:0] mac_slices_s1;
  wire                 stall_barrier_s1;
  // PRE SEC-DED events, one cycle after the partition ports
  wire                 pre_ce_ev_s1;
  wire                 pre_ue_ev_s1;
  wire [         39:0] pre_ce_addr_s1;
  wire [         39:0] pre_ue_addr_s1;

  lsn_host_side #(
      .LCW (LCW),
      .PCW (PCW),
      .DW  (DW),
      .IDW (IDW),
      .C1_W(C1_W),
      .NCP (NCP)
  ) u_host_side (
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
      .mbist_en_raw     (mbist_en),
      .mbist_port_enable(mbist_port_enable),
      .cg_disable       (cg_disable),
      .fault_ce         (fault_ce),
      .fault_ue         (fault_ue),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .layer_start_cp   (seq_layer_start),
      .pass_start_cp    (seq_pass_start),
      .flush_cp         (seq_flush),
      .kp_start_cp      (seq_kp_start),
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
      .in_sel           (hs_in_sel),
      .in_avail         (hs_in_avail),
      .in_valid         (hs_in_valid),
      .in_ready         (hs_in_ready),
      .in_data          (hs_in_data),
      .in_end           (hs_in_end),
      .in_grp_done      (hs_in_grp_done),
      .rsv_grp          (hs_rsv_grp),
      .kd_valid         (hs_kd_valid),
      .kd_ready         (hs_kd_ready),
      .kd_data          (hs_kd_data),
      .kd_last          (hs_kd_last),
      .kd_gen           (hs_kd_gen),
      .kd_stop          (kd_stop),
      .wd_valid         (hs_wd_valid),
      .wd_ready         (hs_wd_ready),
      .wd_words         (hs_wd_words),
      .wd_count         (hs_wd_count),
      .wd_last          (hs_wd_last),
      .pm_ce_ev         (pm_ce_ev_s1),
      .pm_ue_ev         (pm_ue_ev_s1),
      .pm_err_addr      (pm_err_addr_s1),
      .km_ce_ev         (km_ce_ev_s1),
      .km_ue_ev         (km_ue_ev_s1),
      .km_err_addr      (km_err_addr_s1),
      .trk_ce_ev        (trk_ce_ev_s1),
      .trk_ue_ev        (trk_ue_ev_s1),
      .trk_err_addr     (trk_err_addr_s1),
      .ctrl_par_ev      (ctrl_par_ev_s1),
      .ctrl_par_addr    (ctrl_par_addr_s1),
      .bias_par_ev      (bias_par_ev_s1),
      .bias_par_addr    (bias_par_addr_s1),
      .fmt_ev           (fmt_ev_s1),
      .fmt_addr         (fmt_addr_s1),
      .ovf_ev           (ovf_ev_s1),
      .ovf_addr         (ovf_addr_s1),
      .kf_ev            (kf_q),
      .kf_addr          (kf_addr_q),
      .inj_ecc_pm       (inj_ecc_pm),
      .inj_done_pm      (inj_done_pm),
      .inj_ecc_km       (inj_ecc_km),
      .inj_done_km      (|slc_inj_done),
      .inj_ecc_trk      (inj_ecc_trk),
      .inj_done_trk     (inj_done_trk),
      .inj_par_ctrl     (inj_par_ctrl),
      .inj_par_done_ctrl(|slc_inj_par_done),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
      // PRE RAMs
      .pre_ce_ev        (pre_ce_ev_s1),
      .pre_ce_addr      (pre_ce_addr_s1),
      .pre_ue_ev        (pre_ue_ev_s1),
      .pre_ue_addr      (pre_ue_addr_s1),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .inj_once         (inj_once),
      .par_once         (par_once),
      .mac_slices       (mac_slices_s1),
      .stall_input      (stall_input),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel),
      .stall_barrier    (stall_barrier_s1),
      .zero_skip        (zero_skip),
      .dp_progress      (dp_progress),
      .scan_en          (scan_en),
      .mbist_en         (mb_en[0]),
      .mbist_id         (mb_id[7:0]),
      .mbist_addr       (mb_addr[15:0]),
      .mbist_we         (mb_we[0]),
      .mbist_wdata      (mb_wdata[143:0]),
      .mbist_rdata      (hs_mbist_rdata)
  );

  // ------------------------------------------------------------------ control copies
  // One flop per receiving partition: every datapath unit sees layer_start,
  // pass_start and flush LSN_BND_CTL_LAT cycle after rdma, wdma and safety.
  // Each group of copy flops takes its own copy of seq's flop (LSN_CP_INP,
  // _PRE, _SLC), so no seq flop drives more than one load group.
  reg         inp_pass_start_q;
  reg         inp_flush_q;
  reg         pre_layer_start_q;
  reg         pre_pass_start_q;
  reg         pre_flush_q;
  reg         pre_kp_start_q;
  reg [C-1:0] slc_layer_start_q;
  reg [C-1:0] slc_pass_start_q;
  reg [C-1:0] slc_flush_q;

  // keep: the copies have one input and would be merged into one flop by
  // synthesis; each is meant to drive only its own partition.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_pass_start_q  <= 1'b0;
      inp_flush_q       <= 1'b0;
      pre_layer_start_q <= 1'b0;
      pre_pass_start_q  <= 1'b0;
      pre_flush_q       <= 1'b0;
      pre_kp_start_q    <= 1'b0;
      slc_layer_start_q <= {C{1'b0}};
      slc_pass_start_q  <= {C{1'b0}};
      slc_flush_q       <= {C{1'b0}};
    end else begin
      inp_pass_start_q  <= seq_pass_start[LSN_CP_INP];
      inp_flush_q       <= seq_flush[LSN_CP_INP];
      pre_layer_start_q <= seq_layer_start[LSN_CP_PRE];
      pre_pass_start_q  <= seq_pass_start[LSN_CP_PRE];
      pre_flush_q       <= seq_flush[LSN_CP_PRE];
      pre_kp_start_q    <= seq_kp_start[LSN_CP_PRE];
      slc_layer_start_q <= {C{seq_layer_start[LSN_CP_SLC]}};
      slc_pass_start_q  <= {C{seq_pass_start[LSN_CP_SLC]}};
      slc_flush_q       <= {C{seq_flush[LSN_CP_SLC]}};
    end
  end

  assign inp_pass_start  = inp_pass_start_q;
  assign inp_flush       = inp_flush_q;
  assign pre_layer_start = pre_layer_start_q;
  assign pre_pass_start  = pre_pass_start_q;
  assign pre_flush       = pre_flush_q;
  assign pre_kp_start    = pre_kp_start_q;

  // the kernel loader's format event, registered once on its way to safety
  // like the other datapath events (lsn_host_collect)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kf_q <= 1'b0;
    else kf_q <= kf_ev;
  end

  always @(posedge clk) begin
    if (kf_ev) kf_addr_q <= kf_addr;
  end
  assign slc_layer_start = slc_layer_start_q;
  assign slc_pass_start  = slc_pass_start_q;
  assign slc_flush       = slc_flush_q;

  // copies without a load here: those of the read and write DMA (used inside
  // the host side) and layer_start / pass_start copies of groups that take
  // only flush (synthesis removes their flops)
  wire unused_cp = ^{seq_layer_start[LSN_CP_RDMA], seq_layer_start[LSN_CP_WDMA],
                     seq_layer_start[LSN_CP_BND], seq_layer_start[LSN_CP_INP],
                     seq_pass_start[LSN_CP_RDMA], seq_pass_start[LSN_CP_WDMA],
                     seq_pass_start[LSN_CP_BND], seq_flush[LSN_CP_RDMA], seq_flush[LSN_CP_WDMA],
                     seq_kp_start[LSN_CP_RDMA], seq_kp_start[LSN_CP_WDMA],
                     seq_kp_start[LSN_CP_BND], seq_kp_start[LSN_CP_INP],
                     seq_kp_start[LSN_CP_SLC]};

  // ------------------------------------------------------------------ group-stream sender
  wire grp_tx_idle;

  lsn_bnd_grp_tx #(
      .DW   (DW),
      .NGRP (LSN_MAX_GROUPS),
      .DEPTH(LSN_BND_GRP_DEPTH)
  ) u_grp_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (seq_flush[LSN_CP_BND]),
      .in_sel     (hs_in_sel),
      .in_avail   (hs_in_avail),
      .in_valid   (hs_in_valid),
      .in_ready   (hs_in_ready),
      .in_data    (hs_in_data),
      .in_end     (hs_in_end),
      .in_grp_done(hs_in_grp_done),
      .rsv_grp    (hs_rsv_grp),
      .gx_valid   (gx_valid),
      .gx_grp     (gx_grp),
      .gx_data    (gx_data),
      .gx_end     (gx_end),
      .gx_credit  (gx_credit),
      .gx_done    (gx_done),
      .gx_rsv_grp (gx_rsv_grp),
      .tx_idle    (grp_tx_idle)
  );

  // ------------------------------------------------------------------ stream skid buffers
  wire clr_win;

  lsn_bnd_clr #(
      .W  (1),
      .LEN(LSN_BND_CLR_LEN)
  ) u_clr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr_pulse(seq_flush[LSN_CP_BND]),
      .clr_win  (clr_win)
  );

  // The sending skid buffer of the kernel stream empties from the flush
  // cycle on, so its valid can fall one cycle later without a handshake. The
  // receiving skid buffer in the PRE partition opens its window in the same
  // cycle from kd_clr (this flop, not the registered pre_flush copy), so
  // that no offered beat is withdrawn outside the receiver's window.
  assign kd_clr = seq_flush[LSN_CP_BND];

  lsn_skid_buf #(
      .WIDTH(KD_W)
  ) u_kd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (hs_kd_valid),
      .in_ready (hs_kd_ready),
      .in_data  ({hs_kd_gen, hs_kd_last, hs_kd_data}),
      .out_valid(kd_valid),
      .out_ready(kd_ready),
      .out_data ({kd_gen, kd_last, kd_data})
  );

  lsn_skid_buf #(
      .WIDTH(WD_W)
  ) u_wd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr_win),
      .in_valid (wd_valid),
      .in_ready (wd_ready),
      .in_data  ({wd_last, wd_count, wd_words}),
      .out_valid(hs_wd_valid),
      .out_ready(hs_wd_ready),
      .out_data ({hs_wd_last, hs_wd_count, hs_wd_words})
  );

  // ------------------------------------------------------------------ MBIST
  lsn_host_mbist #(
      .NCOPY(NCOPY)
  ) u_mbist (
      .clk              (clk),
      .rst_n            (rst_n),
      .mbist_en         (mbist_en),
      .mbist_port_enable(mbist_port_enable),
      .mbist_id         (mbist_id),
      .mbist_addr       (mbist_addr),
      .mbist_we         (mbist_we),
      .mbist_wdata      (mbist_wdata),
      .mbist_rdata      (mbist_rdata),
      .cp_en            (mb_en),
      .cp_id            (mb_id),
      .cp_addr          (mb_addr),
      .cp_we            (mb_we),
      .cp_wdata         (mb_wdata),
      .host_rdata       (hs_mbist_rdata),
      .part_rdata       ({pre_mbist_rdata, slc_mbist_rdata, inp_mbist_rdata})
  );

  // copy 0: the host side's own RAMs; 1: input side; 2..C+1: slices; C+2: PRE
  assign inp_mbist_en    = mb_en[1];
  assign inp_mbist_id    = mb_id[8+:8];
  assign inp_mbist_addr  = mb_addr[16+:16];
  assign inp_mbist_we    = mb_we[1];
  assign inp_mbist_wdata = mb_wdata[144+:144];
  assign slc_mbist_en    = mb_en[2+:C];
  assign slc_mbist_id    = mb_id[16+:C*8];
  assign slc_mbist_addr  = mb_addr[32+:C*16];
  assign slc_mbist_we    = mb_we[2+:C];
  assign slc_mbist_wdata = mb_wdata[288+:C*144];
  assign pre_mbist_en    = mb_en[C+2];
  assign pre_mbist_id    = mb_id[(C+2)*8+:8];
  assign pre_mbist_addr  = mb_addr[(C+2)*16+:16];
  assign pre_mbist_we    = mb_we[C+2];
  assign pre_mbist_wdata = mb_wdata[(C+2)*144+:144];


  // ------------------------------------------------------------------ datapath collection
  lsn_host_collect #(
      .C        (C),
      .C1_W     (C1_W),
      .PM_EA_W  (PM_EA_W),
      .TRK_EA_W (TRK_EA_W),
      .KM_EA_W  (KM_EA_W),
      .BIAS_EA_W(BIAS_EA_W),
      .PRE_EA_W (PRE_EA_W)
  ) u_collect (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .bias_par_ev      (bias_par_ev),
      .bias_par_addr    (bias_par_addr),
      .slc_km_ce_ev     (slc_km_ce_ev),
      .slc_km_ue_ev     (slc_km_ue_ev),
      .slc_km_err_addr  (slc_km_err_addr),
      .slc_par_ev       (slc_par_ev),
      .slc_mac_active   (slc_mac_active),
      .slc_stall_barrier(slc_stall_barrier),
      .pm_ce_ev_s1      (pm_ce_ev_s1),
      .pm_ue_ev_s1      (pm_ue_ev_s1),
      .pm_err_addr_s1   (pm_err_addr_s1),
      .trk_ce_ev_s1     (trk_ce_ev_s1),
      .trk_ue_ev_s1     (trk_ue_ev_s1),
      .trk_err_addr_s1  (trk_err_addr_s1),
      .fmt_ev_s1        (fmt_ev_s1),
      .fmt_addr_s1      (fmt_addr_s1),
      .ovf_ev_s1        (ovf_ev_s1),
      .ovf_addr_s1      (ovf_addr_s1),
      .bias_par_ev_s1   (bias_par_ev_s1),
      .bias_par_addr_s1 (bias_par_addr_s1),
      .km_ce_ev_s1      (km_ce_ev_s1),
      .km_ue_ev_s1      (km_ue_ev_s1),
      .km_err_addr_s1   (km_err_addr_s1),
      .ctrl_par_ev_s1   (ctrl_par_ev_s1),
      .ctrl_par_addr_s1 (ctrl_par_addr_s1),
      .mac_slices_s1    (mac_slices_s1),
      .stall_barrier_s1 (stall_barrier_s1),
      // PRE RAMs
      .pre_ce_ev        (pre_ce_ev),
      .pre_ce_addr      (pre_ce_addr),
      .pre_ue_ev        (pre_ue_ev),
      .pre_ue_addr      (pre_ue_addr),
      .pre_ce_ev_s1     (pre_ce_ev_s1),
      .pre_ce_addr_s1   (pre_ce_addr_s1),
      .pre_ue_ev_s1     (pre_ue_ev_s1),
      .pre_ue_addr_s1   (pre_ue_addr_s1)
  );

  // Idle: every partition idle (each from its flop), and nothing on the
  // host side's link cells. Progress: any partition moved data.
  assign dp_idle = inp_idle && pre_idle && (&slc_idle) && grp_tx_idle && !kd_valid && !hs_wd_valid;
  assign dp_progress = inp_progress || pre_progress || (|slc_mac_active);

endmodule
