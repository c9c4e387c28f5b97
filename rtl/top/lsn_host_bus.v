// ----------------------------------------------------------------------------
// lsn_host_bus: the bus-facing half of the host side (in lsn_part_bus).
//
// Bus domain: the bus halves of the APB crossing (lsn_apb_cdc) and the AXI
// crossing (lsn_axi_cdc), and the synchronizer that brings irq to the bus
// clock. Core domain: the core halves of both crossings, one skid buffer at
// the core end of each AXI channel (the read and write DMAs are in other
// partitions), the register block (lsn_regs), the Q-channel (lsn_qch) and the
// synchronizers of qreq_n and of the APB activity level. qactive is the OR of
// the Q-channel's core flop and the APB crossing's bus-domain activity flop.
// The Q-channel accepts only with irq_pend of the register block and ev_pend
// (events in the collection or safety) low, once the pins' levels are final.
// Latency: the crossings' and the register block's own (their pages); each
// AXI channel's skid buffer adds one cycle.
// Handshakes: AXI4 and APB4 at the ports, valid/ready on the core-side AXI
// channels (skid buffers never cleared: a transfer offered on an AXI channel
// completes), one-cycle pulses on the register events (interfaces page).
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_host_bus #(
    parameter integer DW  = `LSN_AXI_DW,
    parameter integer IDW = `LSN_AXI_IDW
) (
    // clocks and synchronized resets
    input  wire              clk_bus,
    input  wire              rst_bus_n,
    input  wire              clk,
    input  wire              rst_n,
    // AXI4 manager (bus domain)
    output wire [   IDW-1:0] m_axi_arid,
    output wire [      39:0] m_axi_araddr,
    output wire [       7:0] m_axi_arlen,
    output wire [       2:0] m_axi_arsize,
    output wire [       1:0] m_axi_arburst,
    output wire              m_axi_arlock,
    output wire [       3:0] m_axi_arcache,
    output wire [       2:0] m_axi_arprot,
    output wire [       3:0] m_axi_arqos,
    output wire              m_axi_arvalid,
    input  wire              m_axi_arready,
    input  wire [   IDW-1:0] m_axi_rid,
    input  wire [    DW-1:0] m_axi_rdata,
    input  wire [       1:0] m_axi_rresp,
    input  wire              m_axi_rlast,
    input  wire              m_axi_rvalid,
    output wire              m_axi_rready,
    output wire [   IDW-1:0] m_axi_awid,
    output wire [      39:0] m_axi_awaddr,
    output wire [       7:0] m_axi_awlen,
    output wire [       2:0] m_axi_awsize,
    output wire [       1:0] m_axi_awburst,
    output wire              m_axi_awlock,
    output wire [       3:0] m_axi_awcache,
    output wire [       2:0] m_axi_awprot,
    output wire [       3:0] m_axi_awqos,
    output wire              m_axi_awvalid,
    input  wire              m_axi_awready,
    output wire [    DW-1:0] m_axi_wdata,
    output wire [  DW/8-1:0] m_axi_wstrb,
    output wire              m_axi_wlast,
    output wire              m_axi_wvalid,
    input  wire              m_axi_wready,
    input  wire [   IDW-1:0] m_axi_bid,
    input  wire [       1:0] m_axi_bresp,
    input  wire              m_axi_bvalid,
    output wire              m_axi_bready,
    // APB4 target (bus domain)
    input  wire              s_apb_psel,
    input  wire              s_apb_penable,
    input  wire              s_apb_pwrite,
    input  wire [      11:0] s_apb_paddr,
    input  wire [      31:0] s_apb_pwdata,
    input  wire [       3:0] s_apb_pstrb,
    input  wire [       2:0] s_apb_pprot,
    output wire [      31:0] s_apb_prdata,
    output wire              s_apb_pready,
    output wire              s_apb_pslverr,
    // interrupt (bus domain)
    output wire              irq,
    // Q-channel (qreq_n asynchronous; qaccept_n, qdeny core domain; qactive
    // from both domains, see lsn_qch)
    input  wire              qreq_n,
    output wire              qaccept_n,
    output wire              qdeny,
    output wire              qactive,
    // AXI channels, core side, through the skid buffers (payloads as
    // lsn_bnd_defs.vh, Host side)
    input  wire              ar_valid,
    output wire              ar_ready,
    input  wire [  IDW+43:0] ar_pl,             // {id, addr, len[3:0]}
    output wire              r_valid,
    input  wire              r_ready,
    output wire [IDW+DW+2:0] r_pl,              // {id, data, resp, last}
    input  wire              aw_valid,
    output wire              aw_ready,
    input  wire [  IDW+43:0] aw_pl,             // {id, addr, len[3:0]}
    input  wire              w_valid,
    output wire              w_ready,
    input  wire [ DW+DW/8:0] w_pl,              // {data, strb, last}
    output wire              b_valid,
    input  wire              b_ready,
    output wire [   IDW+1:0] b_pl,              // {id, resp}
    // register block: job queue and sequencer status
    output wire              job_push,
    output wire [      39:0] job_head,
    input  wire              job_full,
    input  wire [       2:0] job_count,
    output wire              sw_abort,
    output wire              qch_hold,
    output wire [      31:0] drain_limit,
    input  wire              seq_busy,
    input  wire              seq_chain_active,
    input  wire              seq_drain_tmo,
    input  wire              irq_layer_ev,
    input  wire              irq_chain_ev,
    input  wire              irq_abort_ev,
    input  wire              irq_error_ev,
    input  wire              last_ev,
    input  wire [      31:0] last_status,
    input  wire [      39:0] last_desc,
    input  wire [      31:0] last_out_bytes,
    input  wire [      31:0] last_out_crc,
    input  wire [      31:0] last_kernel_crc,
    // register block: safety register port and fault interrupt
    output wire              sreg_wr,
    output wire              sreg_rd,
    output wire [      11:0] sreg_addr,
    output wire [      31:0] sreg_wdata,
    output wire [       3:0] sreg_strb,
    input  wire [      31:0] sreg_rdata,
    input  wire              sreg_slverr,
    input  wire              irq_fault_ev,
    // an enabled CE or UE event in flight through the collection or safety
    // (their ev_pend and fault_pend): with irq_pend, blocks the accept
    input  wire              ev_pend,
    // register block: configuration and status levels
    input  wire              units_idle,
    input  wire              mbist_en,
    output wire              cg_disable,
    output wire [      31:0] watchdog_limit,
    output wire [      31:0] axi_timeout,
    output wire              mbist_port_enable
);
  `include "lsn_defs.vh"

  localparam integer AR_W = IDW + 40 + 4;  // {id, addr, len[3:0]}
  localparam integer R_W = IDW + DW + 2 + 1;  // {id, data, resp, last}
  localparam integer AW_W = IDW + 40 + 4;
  localparam integer W_W = DW + DW / 8 + 1;  // {data, strb, last}
  localparam integer B_W = IDW + 2;  // {id, resp}

  generate
    if (DW != LSN_AXI_DW || IDW != LSN_AXI_IDW) begin : g_bad_param
      $error("lsn_host_bus: parameters differ from lsn_defs.vh");
    end
  endgenerate

  // ------------------------------------------------------------------ APB crossing
  wire        req_ev;
  wire        req_write;
  wire [11:0] req_addr;
  wire [31:0] req_wdata;
  wire [ 3:0] req_strb;
  wire        rsp_ev;
  wire [31:0] rsp_rdata;
  wire        rsp_slverr;
  wire        apb_active_bus;
  wire        apb_active_core;
  wire        apb_busy;

  lsn_apb_cdc u_apb_cdc (
      .clk_bus      (clk_bus),
      .rst_bus_n    (rst_bus_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .apb_active   (apb_active_bus),
      .clk          (clk),
      .rst_n        (rst_n),
      .req_ev       (req_ev),
      .req_write    (req_write),
      .req_addr     (req_addr),
      .req_wdata    (req_wdata),
      .req_strb     (req_strb),
      .rsp_ev       (rsp_ev),
      .rsp_rdata    (rsp_rdata),
      .rsp_slverr   (rsp_slverr)
  );

  // APB activity and the Q-channel request enter the core domain through
  // two-flop synchronizers; qreq_n resets to 0 as the Q-channel page says.
  lsn_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync_apb_active (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (apb_active_bus),
      .q    (apb_active_core)
  );

  wire qreq_n_core;

  lsn_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync_qreq (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (qreq_n),
      .q    (qreq_n_core)
  );

  // ------------------------------------------------------------------ AXI crossing
  wire            cdc_ar_valid;
  wire            cdc_ar_ready;
  wire [ IDW-1:0] cdc_ar_id;
  wire [    39:0] cdc_ar_addr;
  wire [     3:0] cdc_ar_len;
  wire            cdc_r_valid;
  wire            cdc_r_ready;
  wire [ IDW-1:0] cdc_r_id;
  wire [  DW-1:0] cdc_r_data;
  wire [     1:0] cdc_r_resp;
  wire            cdc_r_last;
  wire            cdc_aw_valid;
  wire            cdc_aw_ready;
  wire [ IDW-1:0] cdc_aw_id;
  wire [    39:0] cdc_aw_addr;
  wire [     3:0] cdc_aw_len;
  wire            cdc_w_valid;
  wire            cdc_w_ready;
  wire [  DW-1:0] cdc_w_data;
  wire [DW/8-1:0] cdc_w_strb;
  wire            cdc_w_last;
  wire            cdc_b_valid;
  wire            cdc_b_ready;
  wire [ IDW-1:0] cdc_b_id;
  wire [     1:0] cdc_b_resp;

  lsn_axi_cdc #(
      .DW (DW),
      .AW (40),
      .IDW(IDW)
  ) u_axi_cdc (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_valid     (cdc_ar_valid),
      .ar_ready     (cdc_ar_ready),
      .ar_id        (cdc_ar_id),
      .ar_addr      (cdc_ar_addr),
      .ar_len       ({4'd0, cdc_ar_len}),
      .r_valid      (cdc_r_valid),
      .r_ready      (cdc_r_ready),
      .r_id         (cdc_r_id),
      .r_data       (cdc_r_data),
      .r_resp       (cdc_r_resp),
      .r_last       (cdc_r_last),
      .aw_valid     (cdc_aw_valid),
      .aw_ready     (cdc_aw_ready),
      .aw_id        (cdc_aw_id),
      .aw_addr      (cdc_aw_addr),
      .aw_len       ({4'd0, cdc_aw_len}),
      .w_valid      (cdc_w_valid),
      .w_ready      (cdc_w_ready),
      .w_data       (cdc_w_data),
      .w_strb       (cdc_w_strb),
      .w_last       (cdc_w_last),
      .b_valid      (cdc_b_valid),
      .b_ready      (cdc_b_ready),
      .b_id         (cdc_b_id),
      .b_resp       (cdc_b_resp),
      .clk_bus      (clk_bus),
      .rst_bus_n    (rst_bus_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // ------------------------------------------------------------------ AXI skid buffers
  // Core end of each AXI channel: the payload and valid toward a DMA
  // partition leave the sending buffer's flops, the ready toward it the
  // receiving buffer's flop. Never cleared (AXI valid stability).
  lsn_skid_buf #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (ar_valid),
      .in_ready (ar_ready),
      .in_data  (ar_pl),
      .out_valid(cdc_ar_valid),
      .out_ready(cdc_ar_ready),
      .out_data ({cdc_ar_id, cdc_ar_addr, cdc_ar_len})
  );

  lsn_skid_buf #(
      .WIDTH(R_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (cdc_r_valid),
      .in_ready (cdc_r_ready),
      .in_data  ({cdc_r_id, cdc_r_data, cdc_r_resp, cdc_r_last}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_pl)
  );

  lsn_skid_buf #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (aw_valid),
      .in_ready (aw_ready),
      .in_data  (aw_pl),
      .out_valid(cdc_aw_valid),
      .out_ready(cdc_aw_ready),
      .out_data ({cdc_aw_id, cdc_aw_addr, cdc_aw_len})
  );

  lsn_skid_buf #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (w_valid),
      .in_ready (w_ready),
      .in_data  (w_pl),
      .out_valid(cdc_w_valid),
      .out_ready(cdc_w_ready),
      .out_data ({cdc_w_data, cdc_w_strb, cdc_w_last})
  );

  lsn_skid_buf #(
      .WIDTH(B_W)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .in_valid (cdc_b_valid),
      .in_ready (cdc_b_ready),
      .in_data  ({cdc_b_id, cdc_b_resp}),
      .out_valid(b_valid),
      .out_ready(b_ready),
      .out_data (b_pl)
  );

  // ------------------------------------------------------------------ register block
  wire [1:0] qch_state;
  wire       qch_accept_after_chain;
  wire       irq_core;
  wire       irq_pend;

  lsn_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_ev                (req_ev),
      .req_write             (req_write),
      .req_addr              (req_addr),
      .req_wdata             (req_wdata),
      .req_strb              (req_strb),
      .rsp_ev                (rsp_ev),
      .rsp_rdata             (rsp_rdata),
      .rsp_slverr            (rsp_slverr),
      .apb_busy              (apb_busy),
      .job_push              (job_push),
      .job_head              (job_head),
      .job_full              (job_full),
      .job_count             (job_count),
      .sw_abort              (sw_abort),
      .drain_limit           (drain_limit),
      .seq_busy              (seq_busy),
      .seq_drain_tmo         (seq_drain_tmo),
      .irq_layer_ev          (irq_layer_ev),
      .irq_chain_ev          (irq_chain_ev),
      .irq_abort_ev          (irq_abort_ev),
      .irq_error_ev          (irq_error_ev),
      .last_ev               (last_ev),
      .last_status           (last_status),
      .last_desc             (last_desc),
      .last_out_bytes        (last_out_bytes),
      .last_out_crc          (last_out_crc),
      .last_kernel_crc       (last_kernel_crc),
      .units_idle            (units_idle),
      .qch_state             (qch_state),
      .mbist_en              (mbist_en),
      .irq_fault_ev          (irq_fault_ev),
      .cg_disable            (cg_disable),
      .qch_accept_after_chain(qch_accept_after_chain),
      .watchdog_limit        (watchdog_limit),
      .axi_timeout           (axi_timeout),
      .mbist_port_enable     (mbist_port_enable),
      .sreg_wr               (sreg_wr),
      .sreg_rd               (sreg_rd),
      .sreg_addr             (sreg_addr),
      .sreg_wdata            (sreg_wdata),
      .sreg_strb             (sreg_strb),
      .sreg_rdata            (sreg_rdata),
      .sreg_slverr           (sreg_slverr),
      .irq                   (irq_core),
      .irq_pend              (irq_pend)
  );

  // irq is a level from a core-domain flop; it reaches the bus domain through
  // a two-flop synchronizer.
  lsn_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync_irq (
      .clk  (clk_bus),
      .rst_n(rst_bus_n),
      .d    (irq_core),
      .q    (irq)
  );

  lsn_qch u_qch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qreq_n                (qreq_n_core),
      .qaccept_n             (qaccept_n),
      .qdeny                 (qdeny),
      .qactive               (qactive),
      .qch_accept_after_chain(qch_accept_after_chain),
      .seq_busy              (seq_busy),
      .seq_chain_active      (seq_chain_active),
      .seq_drain_tmo         (seq_drain_tmo),
      .units_idle            (units_idle),
      .apb_active            (apb_active_core || apb_busy),
      .apb_active_bus        (apb_active_bus),
      .pin_pend              (irq_pend || ev_pend),
      .qch_hold              (qch_hold),
      .qch_state             (qch_state)
  );

endmodule
