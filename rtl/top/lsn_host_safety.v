// ----------------------------------------------------------------------------
// lsn_host_safety: safety and diagnostics with its error-event vector.
//
// Function: lsn_safety, the mapping of every unit's error event and address
//           onto the sources LSN_ES_* (both AXI timeouts share one source,
//           the read DMA's address first), and the routing of the injection
//           requests and their done pulses per RAM kind (LSN_INJ_*) and
//           parity target (LSN_PINJ_*). Every input arrives from a flop of
//           its partition or of the event collection (partitions page, Host
//           side).
// Latency:  an event at this module's input raises fault_ce / fault_ue 3
//           cycles later (safety page); the mapping adds none.
// Handshakes: events are one-cycle pulses with their address; injection
//           requests are levels held until their done pulse.
// ----------------------------------------------------------------------------
`include "lsn_config.vh"
module lsn_host_safety #(
    parameter integer C1_W   = $clog2(`LSN_NUM_SLICES + 1),
    parameter integer ES_NUM = 24                            // LSN_ES_NUM of lsn_defs.vh
) (
    input  wire              clk,
    input  wire              rst_n,
    // error events: datapath (collected), sequencer, read and write DMA
    input  wire              pm_ce_ev,
    input  wire              pm_ue_ev,
    input  wire [      39:0] pm_err_addr,
    input  wire              km_ce_ev,
    input  wire              km_ue_ev,
    input  wire [      39:0] km_err_addr,
    input  wire              trk_ce_ev,
    input  wire              trk_ue_ev,
    input  wire [      39:0] trk_err_addr,
    input  wire              ctrl_par_ev,
    input  wire [      39:0] ctrl_par_addr,
    input  wire              bias_par_ev,
    input  wire [      39:0] bias_par_addr,
    input  wire              fmt_ev,
    input  wire [      39:0] fmt_addr,
    input  wire              ovf_ev,
    input  wire [      39:0] ovf_addr,
    input  wire              kf_ev,
    input  wire [      39:0] kf_addr,
    input  wire              pre_ce_ev,
    input  wire [      39:0] pre_ce_addr,
    input  wire              pre_ue_ev,
    input  wire [      39:0] pre_ue_addr,
    input  wire              desc_err_ev,
    input  wire [      39:0] desc_err_addr,
    input  wire              desc_par_ev,
    input  wire [      39:0] desc_par_addr,
    input  wire              rerr_ev,
    input  wire [      39:0] rerr_addr,
    input  wire              rd_tmo_ev,
    input  wire [      39:0] rd_tmo_addr,
    input  wire              rob_ce_ev,
    input  wire              rob_ue_ev,
    input  wire [      39:0] rob_err_addr,
    input  wire              berr_ev,
    input  wire [      39:0] berr_addr,
    input  wire              wr_tmo_ev,
    input  wire [      39:0] wr_tmo_addr,
    input  wire              bound_ev,
    input  wire [      39:0] bound_addr,
    input  wire              wbuf_ce_ev,
    input  wire              wbuf_ue_ev,
    input  wire [      39:0] wbuf_err_addr,
    // injection: requests (levels from safety's flops) and done pulses
    output wire [       1:0] inj_ecc_pm,
    input  wire              inj_done_pm,
    output wire [       1:0] inj_ecc_km,
    input  wire              inj_done_km,
    output wire [       1:0] inj_ecc_trk,
    input  wire              inj_done_trk,
    output wire [       1:0] inj_ecc_rob,
    input  wire              inj_done_rob,
    output wire [       1:0] inj_ecc_wbuf,
    input  wire              inj_done_wbuf,
    output wire [       1:0] inj_ecc_pre,
    input  wire              inj_done_pre,
    output wire              inj_par_desc,
    input  wire              inj_par_done_desc,
    output wire              inj_par_ctrl,
    input  wire              inj_par_done_ctrl,
    output wire              inj_par_bias,
    input  wire              inj_par_done_bias,
    output wire              inj_once,
    output wire              par_once,
    // layer, watchdog and performance inputs
    input  wire [      15:0] layer_tag,
    input  wire              layer_active,
    input  wire              progress,
    input  wire [      31:0] watchdog_limit,
    input  wire              busy,
    input  wire [  C1_W-1:0] mac_slices,
    input  wire              stall_input,
    input  wire              stall_output,
    input  wire              stall_kernel,
    input  wire              stall_barrier,
    input  wire              zero_skip,
    input  wire              rd_beat,
    input  wire              wr_beat,
    // faults and the sequencer's abort
    output wire              fault_ce,
    output wire              fault_ue,
    output wire              fault_abort,
    output wire              irq_fault_ev,
    output wire              fault_pend,         // a CE or UE event in flight to the outputs
    output wire [ES_NUM-1:0] pend_en,            // ERR_ENABLE's CE and UE bits (collection)
    // register block: safety register port
    input  wire              sreg_wr,
    input  wire              sreg_rd,
    input  wire [      11:0] sreg_addr,
    input  wire [      31:0] sreg_wdata,
    input  wire [       3:0] sreg_strb,
    output wire [      31:0] sreg_rdata,
    output wire              sreg_slverr
);
  `include "lsn_defs.vh"

  generate
    if (C1_W != $clog2(LSN_C + 1) || ES_NUM != LSN_ES_NUM) begin : g_bad_param
      $error("lsn_host_safety: C1_W or ES_NUM differs from lsn_defs.vh");
    end
  endgenerate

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
      .layer_tag     (layer_tag),
      .progress      (progress),
      .layer_active  (layer_active),
      .watchdog_limit(watchdog_limit),
      .busy          (busy),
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
      .fault_pend    (fault_pend),
      .pend_en       (pend_en),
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
