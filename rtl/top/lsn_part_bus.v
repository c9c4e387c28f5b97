// ----------------------------------------------------------------------------
// lsn_part_bus: the bus partition of the host side (partitions page, Host
// side).
//
// lsn_host_bus (the APB and AXI crossings, the register block, the Q-channel
// and the synchronizers), safety with its error-event vector
// (lsn_host_safety), the collection of the datapath partitions' events
// (lsn_host_collect) and the kernel loader's format event register, and one
// skid buffer at the core end of each AXI channel toward the read and write
// DMA partitions.
// Latency: each AXI channel's skid buffer adds one cycle; datapath events are
// registered once before safety; the register block's and safety's outputs
// leave their own flops. The CE and UE events at the event ports also reach
// the Q-channel's state flops through ORs, unregistered (the accept waits).
// Handshakes: AXI4 and APB4 at the ports; valid/ready through the skid
// buffers on the core-side AXI channels (never cleared: a transfer offered on
// an AXI channel completes).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_part_bus #(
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
    // Q-channel (qreq_n asynchronous; qaccept_n, qdeny core domain; qactive
    // from both domains, see lsn_qch)
    input  wire                 qreq_n,
    output wire                 qaccept_n,
    output wire                 qdeny,
    output wire                 qactive,
    // faults (core domain)
    output wire                 fault_ce,
    output wire                 fault_ue,
    // core-side AXI channels to the read DMA partition (AR, R) and the write
    // DMA partition (AW, W, B); payloads as lsn_bnd_defs.vh, Host side
    input  wire                 ar_valid,
    output wire                 ar_ready,
    input  wire [     IDW+43:0] ar_pl,              // LSN_HB_AX_W: {id, addr, len[3:0]}
    output wire                 r_valid,
    input  wire                 r_ready,
    output wire [   IDW+DW+2:0] r_pl,               // LSN_HB_R_W: {id, data, resp, last}
    input  wire                 aw_valid,
    output wire                 aw_ready,
    input  wire [     IDW+43:0] aw_pl,              // LSN_HB_AX_W
    input  wire                 w_valid,
    output wire                 w_ready,
    input  wire [    DW+DW/8:0] w_pl,               // LSN_HB_W_W: {data, strb, last}
    output wire                 b_valid,
    input  wire                 b_ready,
    output wire [      IDW+1:0] b_pl,               // LSN_HB_B_W: {id, resp}
    // register block and sequencer partition
    output wire [         67:0] rg_cmd,             // LSN_HB_CMD_W: job queue, abort, drain
    input  wire [         12:0] sq_stat,            // LSN_HB_STAT_W: status, interrupt events
    input  wire [        168:0] sq_last,            // LSN_HB_LAST_W: last-layer registers
    // register block: configuration levels
    input  wire                 mbist_en,           // top-level MBIST request (status bit)
    output wire                 mbist_port_enable,
    output wire                 cg_disable,
    output wire [         31:0] axi_timeout,
    // safety: sequencer
    input  wire [         15:0] layer_tag,
    output wire                 fault_abort,
    input  wire [         81:0] sq_err,             // LSN_HB_SQERR_W: descriptor events
    // safety: read DMA
    input  wire [        124:0] rd_err,             // LSN_HB_RDERR_W: events, R beats
    // safety: write DMA
    input  wire [        131:0] wr_err,             // LSN_HB_WRERR_W: events, W beats
    // safety: injection requests and done pulses of the sequencer's, the
    // read DMA's and the write DMA's RAMs
    output wire [          4:0] inj_host,           // LSN_HB_INJ_W: {wbuf, rob, desc}
    input  wire [          2:0] inj_host_done,      // {wbuf, rob, desc}
    // input side: events, injection, performance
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
    // PRE: events, injection, performance
    input  wire                 kf_ev,
    input  wire [         39:0] kf_addr,
    input  wire                 bias_par_ev,
    input  wire [BIAS_EA_W-1:0] bias_par_addr,
    output wire                 inj_par_bias,
    input  wire                 inj_par_done_bias,
    input  wire                 pre_ce_ev,
    input  wire [ PRE_EA_W-1:0] pre_ce_addr,
    input  wire                 pre_ue_ev,
    input  wire [ PRE_EA_W-1:0] pre_ue_addr,
    output wire [          1:0] inj_ecc_pre,
    input  wire                 inj_done_pre,
    input  wire                 stall_output,
    input  wire                 stall_kernel,
    input  wire                 pre_progress,
    // slices: events, injection, performance, one bit or field per slice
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
    // ONCE levels of safety for the injection filters
    output wire                 inj_once,
    output wire                 par_once
);
  `include "lsn_defs.vh"
  `include "lsn_bnd_defs.vh"

  // The event-address widths and C1_W are checked in lsn_host_collect.
  generate
    if (DW != LSN_AXI_DW || IDW != LSN_AXI_IDW || C != LSN_C) begin : g_bad_param
      $error("lsn_part_bus: parameters differ from lsn_defs.vh");
    end
    if (LSN_HB_CMD_W != 68 || LSN_HB_STAT_W != 13 || LSN_HB_LAST_W != 169 ||
        LSN_HB_SQERR_W != 82 || LSN_HB_RDERR_W != 125 || LSN_HB_WRERR_W != 132 ||
        LSN_HB_AX_W != IDW + 44 || LSN_HB_R_W != IDW + DW + 3 || LSN_HB_W_W != DW + DW / 8 + 1 ||
        LSN_HB_B_W != IDW + 2 || LSN_HB_INJ_W != 5) begin : g_bad_links
      $error("lsn_part_bus: link widths differ from lsn_bnd_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ link fields
  // lsn_bnd_defs.vh, Host side: the same concatenations as in the senders
  wire        job_push;
  wire [39:7] job_head;
  wire        sw_abort;
  wire        qch_hold;
  wire [31:0] drain_limit;
  wire        job_full;
  wire [ 2:0] job_count;
  wire        seq_busy;
  wire        seq_chain_active;
  wire        seq_drain_tmo;
  wire        irq_layer_ev;
  wire        irq_chain_ev;
  wire        irq_abort_ev;
  wire        irq_error_ev;
  wire        units_idle;
  wire        layer_active;
  wire        last_ev;
  wire [31:0] last_status;
  wire [39:0] last_desc;
  wire [31:0] last_out_bytes;
  wire [31:0] last_out_crc;
  wire [31:0] last_kernel_crc;
  wire        desc_err_ev;
  wire [39:0] desc_err_addr;
  wire        desc_par_ev;
  wire [39:0] desc_par_addr;
  wire        rd_beat;
  wire        rerr_ev;
  wire [39:0] rerr_addr;
  wire        rd_tmo_ev;
  wire [39:0] rd_tmo_addr;
  wire        rob_ce_ev;
  wire        rob_ue_ev;
  wire [39:0] rob_err_addr;
  wire        wr_beat;
  wire        berr_ev;
  wire [39:0] berr_addr;
  wire        wr_tmo_ev;
  wire [39:0] wr_tmo_addr;
  wire        bound_ev;
  wire [39:0] bound_addr;
  wire        wbuf_ce_ev;
  wire        wbuf_ue_ev;
  wire [ 5:0] wbuf_err_addr;

  // chain heads are 128-byte aligned: bits 6:0 do not cross
  wire [39:0] job_head_reg;
  wire        unused_job_head = ^job_head_reg[6:0];
  assign job_head = job_head_reg[39:7];
  assign rg_cmd = {drain_limit, qch_hold, sw_abort, job_head, job_push};
  assign {layer_active, units_idle, irq_error_ev, irq_abort_ev, irq_chain_ev, irq_layer_ev,
          seq_drain_tmo, seq_chain_active, seq_busy, job_count, job_full} = sq_stat;
  assign {last_kernel_crc, last_out_crc, last_out_bytes, last_desc, last_status, last_ev} = sq_last;
  assign {desc_par_addr, desc_par_ev, desc_err_addr, desc_err_ev} = sq_err;
  assign {rob_err_addr, rob_ue_ev, rob_ce_ev, rd_tmo_addr, rd_tmo_ev, rerr_addr, rerr_ev,
          rd_beat} = rd_err;
  assign {wbuf_err_addr, wbuf_ue_ev, wbuf_ce_ev, bound_addr, bound_ev, wr_tmo_addr, wr_tmo_ev,
          berr_addr, berr_ev, wr_beat} = wr_err;

  // ------------------------------------------------------------------ crossings and registers
  wire                  sreg_wr;
  wire                  sreg_rd;
  wire [          11:0] sreg_addr;
  wire [          31:0] sreg_wdata;
  wire [           3:0] sreg_strb;
  wire [          31:0] sreg_rdata;
  wire                  sreg_slverr;
  wire                  irq_fault_ev;
  wire [          31:0] watchdog_limit;
  wire                  col_ev_pend;
  wire                  fault_pend;
  wire [LSN_ES_NUM-1:0] pend_en;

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
      .ar_pl            (ar_pl),
      .r_valid          (r_valid),
      .r_ready          (r_ready),
      .r_pl             (r_pl),
      .aw_valid         (aw_valid),
      .aw_ready         (aw_ready),
      .aw_pl            (aw_pl),
      .w_valid          (w_valid),
      .w_ready          (w_ready),
      .w_pl             (w_pl),
      .b_valid          (b_valid),
      .b_ready          (b_ready),
      .b_pl             (b_pl),
      .job_push         (job_push),
      .job_head         (job_head_reg),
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
      .ev_pend          (col_ev_pend || fault_pend),
      .units_idle       (units_idle),
      .mbist_en         (mbist_en),
      .cg_disable       (cg_disable),
      .watchdog_limit   (watchdog_limit),
      .axi_timeout      (axi_timeout),
      .mbist_port_enable(mbist_port_enable)
  );

  // ------------------------------------------------------------------ datapath events
  // datapath events and performance bits, one cycle after the partition ports
  wire            pm_ce_ev_s1;
  wire            pm_ue_ev_s1;
  wire [    39:0] pm_err_addr_s1;
  wire            trk_ce_ev_s1;
  wire            trk_ue_ev_s1;
  wire [    39:0] trk_err_addr_s1;
  wire            fmt_ev_s1;
  wire [    39:0] fmt_addr_s1;
  wire            ovf_ev_s1;
  wire [    39:0] ovf_addr_s1;
  wire            kf_ev_s1;
  wire [    39:0] kf_addr_s1;
  wire            bias_par_ev_s1;
  wire [    39:0] bias_par_addr_s1;
  wire            km_ce_ev_s1;
  wire            km_ue_ev_s1;
  wire [    39:0] km_err_addr_s1;
  wire            ctrl_par_ev_s1;
  wire [    39:0] ctrl_par_addr_s1;
  wire [C1_W-1:0] mac_slices_s1;
  wire            stall_barrier_s1;
  // PRE SEC-DED events, one cycle after the partition ports
  wire            pre_ce_ev_s1;
  wire            pre_ue_ev_s1;
  wire [    39:0] pre_ce_addr_s1;
  wire [    39:0] pre_ue_addr_s1;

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
      .kf_ev            (kf_ev),
      .kf_addr          (kf_addr),
      .kf_ev_s1         (kf_ev_s1),
      .kf_addr_s1       (kf_addr_s1),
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
      .pre_ue_addr_s1   (pre_ue_addr_s1),
      .pend_en          (pend_en),
      .ev_pend          (col_ev_pend)
  );

  // ------------------------------------------------------------------ safety
  // Progress: any partition moved data; the DMAs' beats come from their flops.
  wire dp_progress = inp_progress || pre_progress || (|slc_mac_active);

  lsn_host_safety #(
      .C1_W(C1_W)
  ) u_safety (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .kf_ev            (kf_ev_s1),
      .kf_addr          (kf_addr_s1),
      .pre_ce_ev        (pre_ce_ev_s1),
      .pre_ce_addr      (pre_ce_addr_s1),
      .pre_ue_ev        (pre_ue_ev_s1),
      .pre_ue_addr      (pre_ue_addr_s1),
      .desc_err_ev      (desc_err_ev),
      .desc_err_addr    (desc_err_addr),
      .desc_par_ev      (desc_par_ev),
      .desc_par_addr    (desc_par_addr),
      .rerr_ev          (rerr_ev),
      .rerr_addr        (rerr_addr),
      .rd_tmo_ev        (rd_tmo_ev),
      .rd_tmo_addr      (rd_tmo_addr),
      .rob_ce_ev        (rob_ce_ev),
      .rob_ue_ev        (rob_ue_ev),
      .rob_err_addr     (rob_err_addr),
      .berr_ev          (berr_ev),
      .berr_addr        (berr_addr),
      .wr_tmo_ev        (wr_tmo_ev),
      .wr_tmo_addr      (wr_tmo_addr),
      .bound_ev         (bound_ev),
      .bound_addr       (bound_addr),
      .wbuf_ce_ev       (wbuf_ce_ev),
      .wbuf_ue_ev       (wbuf_ue_ev),
      .wbuf_err_addr    ({34'd0, wbuf_err_addr}),
      .inj_ecc_pm       (inj_ecc_pm),
      .inj_done_pm      (inj_done_pm),
      .inj_ecc_km       (inj_ecc_km),
      .inj_done_km      (|slc_inj_done),
      .inj_ecc_trk      (inj_ecc_trk),
      .inj_done_trk     (inj_done_trk),
      .inj_ecc_rob      (inj_host[LSN_HB_INJ_ROB+:2]),
      .inj_done_rob     (inj_host_done[1]),
      .inj_ecc_wbuf     (inj_host[LSN_HB_INJ_WBUF+:2]),
      .inj_done_wbuf    (inj_host_done[2]),
      .inj_ecc_pre      (inj_ecc_pre),
      .inj_done_pre     (inj_done_pre),
      .inj_par_desc     (inj_host[LSN_HB_INJ_DESC]),
      .inj_par_done_desc(inj_host_done[0]),
      .inj_par_ctrl     (inj_par_ctrl),
      .inj_par_done_ctrl(|slc_inj_par_done),
      .inj_par_bias     (inj_par_bias),
      .inj_par_done_bias(inj_par_done_bias),
      .inj_once         (inj_once),
      .par_once         (par_once),
      .layer_tag        (layer_tag),
      .layer_active     (layer_active),
      .progress         (dp_progress || rd_beat || wr_beat),
      .watchdog_limit   (watchdog_limit),
      .busy             (seq_busy),
      .mac_slices       (mac_slices_s1),
      .stall_input      (stall_input),
      .stall_output     (stall_output),
      .stall_kernel     (stall_kernel),
      .stall_barrier    (stall_barrier_s1),
      .zero_skip        (zero_skip),
      .rd_beat          (rd_beat),
      .wr_beat          (wr_beat),
      .fault_ce         (fault_ce),
      .fault_ue         (fault_ue),
      .fault_abort      (fault_abort),
      .irq_fault_ev     (irq_fault_ev),
      .fault_pend       (fault_pend),
      .pend_en          (pend_en),
      .sreg_wr          (sreg_wr),
      .sreg_rd          (sreg_rd),
      .sreg_addr        (sreg_addr),
      .sreg_wdata       (sreg_wdata),
      .sreg_strb        (sreg_strb),
      .sreg_rdata       (sreg_rdata),
      .sreg_slverr      (sreg_slverr)
  );

endmodule
