// ----------------------------------------------------------------------------
// lsn_part_bus_qch_chk: the pins' levels are final at a Q-channel accept
// (bound to lsn_part_bus; on clk, from one cycle after reset).
//
// The decision cycle is the one before QACCEPTn falls. In it nothing is on
// its way to irq, fault_ce or fault_ue: no interrupt event into the register
// block; no datapath error event at the partition's ports; no enabled error
// event on the sequencer, read DMA or write DMA link; no enabled event in
// safety's select stage (collected datapath events, watchdog) or record
// stage; no fault_abort or irq_fault_ev pulse. In the accept cycle irq (the
// core flop before the bus synchronizer) is |(IRQ_STATUS & IRQ_ENABLE) and
// each fault level the OR of its class of ERR_STATUS. While QACCEPTn is low:
// no error event at any event port, no interrupt event from the sequencer,
// no fault_abort or irq_fault_ev pulse; irq, fault_ce and fault_ue keep
// their value unless a register write was in the register block's decode
// stage two cycles before (it acts at the end of that cycle, the output
// flops one edge later). The accepts and stopped cycles checked are reported
// at the end.
// ----------------------------------------------------------------------------
module lsn_part_bus_qch_chk #(
    parameter int C      = 8,
    parameter int ES_NUM = 24
) (
    input logic              clk,
    input logic              rst_n,
    input logic              qaccept_n,
    // levels driven from clk toward the pins
    input logic              irq_core,
    input logic              fault_ce,
    input logic              fault_ue,
    // register block: interrupt state, events, write in the decode stage
    input logic [       4:0] irq_st_q,
    input logic [       4:0] irq_en_q,
    input logic              irq_layer_ev,
    input logic              irq_chain_ev,
    input logic              irq_abort_ev,
    input logic              irq_error_ev,
    input logic              irq_fault_ev,
    input logic              acc_s1,        // an access in the decode stage
    input logic              wr_s1,         // it is a write
    // link events: sequencer, read DMA, write DMA
    input logic              desc_err_ev,
    input logic              desc_par_ev,
    input logic              rerr_ev,
    input logic              rd_tmo_ev,
    input logic              rob_ce_ev,
    input logic              rob_ue_ev,
    input logic              berr_ev,
    input logic              wr_tmo_ev,
    input logic              bound_ev,
    input logic              wbuf_ce_ev,
    input logic              wbuf_ue_ev,
    // datapath event ports
    input logic              pm_ce_ev,
    input logic              pm_ue_ev,
    input logic              trk_ce_ev,
    input logic              trk_ue_ev,
    input logic              fmt_ev,
    input logic              ovf_ev,
    input logic              kf_ev,
    input logic              bias_par_ev,
    input logic              pre_ce_ev,
    input logic              pre_ue_ev,
    input logic [     C-1:0] slc_km_ce_ev,
    input logic [     C-1:0] slc_km_ue_ev,
    input logic [     C-1:0] slc_par_ev,
    // safety: ERR_ENABLE, select and record stages, ERR_STATUS, fault_abort
    input logic [ES_NUM-1:0] err_en_q,
    input logic [ES_NUM-1:0] ev_en,
    input logic [ES_NUM-1:0] ev_s1,
    input logic [ES_NUM-1:0] status_q,
    input logic              fault_abort
);
  `include "lsn_defs.vh"

  if (ES_NUM != LSN_ES_NUM) begin : g_bad_param
    $error("lsn_part_bus_qch_chk: ES_NUM differs from lsn_defs.vh");
  end

  localparam logic [ES_NUM-1:0] CE_MASK = LSN_ES_CE_MASK;
  localparam logic [ES_NUM-1:0] UE_MASK = LSN_ES_UE_MASK;
  // sources whose events reach safety's select stage straight from a link
  localparam logic [ES_NUM-1:0] LINK_MASK = (ES_NUM'(1) << LSN_ES_DESC_ERR) |
      (ES_NUM'(1) << LSN_ES_DESC_PAR) | (ES_NUM'(1) << LSN_ES_AXI_RERR) |
      (ES_NUM'(1) << LSN_ES_AXI_TMO) | (ES_NUM'(1) << LSN_ES_ROB_CE) |
      (ES_NUM'(1) << LSN_ES_ROB_UE) | (ES_NUM'(1) << LSN_ES_AXI_BERR) |
      (ES_NUM'(1) << LSN_ES_OUT_BOUND) | (ES_NUM'(1) << LSN_ES_WBUF_CE) |
      (ES_NUM'(1) << LSN_ES_WBUF_UE);

  // Link events that ERR_ENABLE passes, per link; every event port, raw.
  wire [1:0] sq_en_ev = {
    desc_par_ev && err_en_q[LSN_ES_DESC_PAR], desc_err_ev && err_en_q[LSN_ES_DESC_ERR]
  };
  wire [3:0] rd_en_ev = {
    rob_ue_ev && err_en_q[LSN_ES_ROB_UE],
    rob_ce_ev && err_en_q[LSN_ES_ROB_CE],
    rd_tmo_ev && err_en_q[LSN_ES_AXI_TMO],
    rerr_ev && err_en_q[LSN_ES_AXI_RERR]
  };
  wire [4:0] wr_en_ev = {
    wbuf_ue_ev && err_en_q[LSN_ES_WBUF_UE],
    wbuf_ce_ev && err_en_q[LSN_ES_WBUF_CE],
    bound_ev && err_en_q[LSN_ES_OUT_BOUND],
    wr_tmo_ev && err_en_q[LSN_ES_AXI_TMO],
    berr_ev && err_en_q[LSN_ES_AXI_BERR]
  };
  wire [10:0] link_ev = {
    wbuf_ue_ev,
    wbuf_ce_ev,
    bound_ev,
    wr_tmo_ev,
    berr_ev,
    rob_ue_ev,
    rob_ce_ev,
    rd_tmo_ev,
    rerr_ev,
    desc_par_ev,
    desc_err_ev
  };
  wire [12:0] dp_all_ev = {
    |slc_par_ev,
    |slc_km_ue_ev,
    |slc_km_ce_ev,
    pre_ue_ev,
    pre_ce_ev,
    bias_par_ev,
    kf_ev,
    ovf_ev,
    fmt_ev,
    trk_ue_ev,
    trk_ce_ev,
    pm_ue_ev,
    pm_ce_ev
  };
  wire [3:0] irq_seq_ev = {irq_error_ev, irq_abort_ev, irq_chain_ev, irq_layer_ev};
  wire reg_wr_s1 = acc_s1 && wr_s1;
  wire irq_final = (irq_core == |(irq_st_q & irq_en_q));
  wire ce_final = (fault_ce == |(status_q & CE_MASK));
  wire ue_final = (fault_ue == |(status_q & UE_MASK));

  // The previous cycle's values (the decision cycle at an accept).
  logic armed_q;
  logic qaccept_n_q;
  logic [4:0] irq_ev_q;
  logic [12:0] dp_ev_q;
  logic [1:0] sq_en_q;
  logic [3:0] rd_en_q;
  logic [4:0] wr_en_q;
  logic [ES_NUM-1:0] sel_q;
  logic [ES_NUM-1:0] rec_q;
  logic [1:0] pulse_q;
  logic irq_q;
  logic fault_ce_q;
  logic fault_ue_q;
  logic [1:0] wr_s1_q;  // reg_wr_s1 one and two cycles before
  int n_accept = 0;
  int n_stopped = 0;
  int n_wr_change = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      wr_s1_q <= '0;
    end else begin
      armed_q <= 1'b1;
      wr_s1_q <= {wr_s1_q[0], reg_wr_s1};
    end
  end

  always_ff @(posedge clk) begin
    qaccept_n_q <= qaccept_n;
    irq_ev_q    <= {irq_fault_ev, irq_seq_ev};
    dp_ev_q     <= dp_all_ev;
    sq_en_q     <= sq_en_ev;
    rd_en_q     <= rd_en_ev;
    wr_en_q     <= wr_en_ev;
    sel_q       <= ev_en & ~LINK_MASK;
    rec_q       <= ev_s1;
    pulse_q     <= {irq_fault_ev, fault_abort};
    irq_q       <= irq_core;
    fault_ce_q  <= fault_ce;
    fault_ue_q  <= fault_ue;
  end

  wire accept = armed_q && qaccept_n_q && !qaccept_n;
  wire stopped = armed_q && !qaccept_n;
  wire stayed = stopped && !qaccept_n_q;  // stopped in this cycle and the one before
  wire pins_moved = (irq_core != irq_q) || (fault_ce != fault_ce_q) || (fault_ue != fault_ue_q);

  always_ff @(posedge clk) begin
    if (rst_n && accept) n_accept <= n_accept + 1;
    if (rst_n && stopped) n_stopped <= n_stopped + 1;
    if (rst_n && stayed && pins_moved && wr_s1_q[1]) n_wr_change <= n_wr_change + 1;
  end

  final
    $display(
        "[lsn_part_bus_qch_chk] %0d accepts, %0d cycles with QACCEPTn low, %0d %s",
        n_accept,
        n_stopped,
        n_wr_change,
        "pin changes after a register write while stopped"
    );

  // ------------------------------------------------ the decision cycle of an accept
  localparam string ACC = "lsn_part_bus_qch_chk: accept after a decision cycle with";
  localparam string STP = "lsn_part_bus_qch_chk: QACCEPTn low with";
  localparam string DP_NAMES = {
    "ctrl_par,km_ue,km_ce,pre_ue,pre_ce,bias_par,kf,ovf,fmt,", "trk_ue,trk_ce,pm_ue,pm_ce"
  };

  a_acc_irq_ev :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> irq_ev_q == '0)
  else
    $error(
        "%s an interrupt event into the register block: {fault,error,abort,chain,layer}=%b",
        ACC,
        irq_ev_q
    );

  a_acc_dp_port :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> dp_ev_q == '0)
  else $error("%s a datapath error event at the ports: {%s}=%b", ACC, DP_NAMES, dp_ev_q);

  a_acc_sq_link :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> sq_en_q == '0)
  else $error("%s an enabled sequencer link event: {desc_par,desc_err}=%b", ACC, sq_en_q);

  a_acc_rd_link :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> rd_en_q == '0)
  else $error("%s an enabled read DMA link event: {rob_ue,rob_ce,rd_tmo,rerr}=%b", ACC, rd_en_q);

  a_acc_wr_link :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> wr_en_q == '0)
  else
    $error(
        "%s an enabled write DMA link event: {wbuf_ue,wbuf_ce,bound,wr_tmo,berr}=%b", ACC, wr_en_q
    );

  a_acc_select :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> sel_q == '0)
  else
    $error(
        "%s an enabled collected event or watchdog fire in safety's select stage: sources 0x%06h",
        ACC,
        sel_q
    );

  a_acc_record :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> rec_q == '0)
  else $error("%s an event in safety's record stage: sources 0x%06h", ACC, rec_q);

  a_acc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> pulse_q == '0)
  else $error("%s a safety pulse: {irq_fault_ev,fault_abort}=%b", ACC, pulse_q);

  // ------------------------------------------------ the accept cycle: levels final
  a_acc_irq_final :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> irq_final)
  else
    $error(
        "lsn_part_bus_qch_chk: at the accept irq=%b, IRQ_STATUS 0x%02h, IRQ_ENABLE 0x%02h",
        irq_core,
        irq_st_q,
        irq_en_q
    );

  a_acc_fault_final :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ce_final && ue_final)
  else
    $error(
        "lsn_part_bus_qch_chk: at the accept fault_ce=%b fault_ue=%b, ERR_STATUS 0x%06h",
        fault_ce,
        fault_ue,
        status_q
    );

  // ------------------------------------------------ while QACCEPTn is low
  a_stop_link :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> link_ev == '0)
  else
    $error(
        "%s a link error event: {%s}=%b",
        STP,
        "wbuf_ue,wbuf_ce,bound,wr_tmo,berr,rob_ue,rob_ce,rd_tmo,rerr,desc_par,desc_err",
        link_ev
    );

  a_stop_dp_port :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> dp_all_ev == '0)
  else $error("%s a datapath error event at the ports: {%s}=%b", STP, DP_NAMES, dp_all_ev);

  a_stop_irq_ev :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> irq_seq_ev == '0)
  else $error("%s a sequencer interrupt event: {error,abort,chain,layer}=%b", STP, irq_seq_ev);

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !irq_fault_ev && !fault_abort)
  else $error("%s a safety pulse: irq_fault_ev=%b fault_abort=%b", STP, irq_fault_ev, fault_abort);

  a_stop_pins :
  assert property (@(posedge clk) disable iff (!rst_n) stayed && !wr_s1_q[1] |-> !pins_moved)
  else
    $error(
        "%s no register write two cycles before: {irq,fault_ce,fault_ue} %b%b%b -> %b%b%b",
        STP,
        irq_q,
        fault_ce_q,
        fault_ue_q,
        irq_core,
        fault_ce,
        fault_ue
    );

endmodule

bind lsn_part_bus lsn_part_bus_qch_chk #(
    .C(C)
) u_lsn_part_bus_qch_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .qaccept_n   (qaccept_n),
    .irq_core    (u_bus.irq_core),
    .fault_ce    (fault_ce),
    .fault_ue    (fault_ue),
    .irq_st_q    (u_bus.u_regs.irq_st_q),
    .irq_en_q    (u_bus.u_regs.irq_en_q),
    .irq_layer_ev(irq_layer_ev),
    .irq_chain_ev(irq_chain_ev),
    .irq_abort_ev(irq_abort_ev),
    .irq_error_ev(irq_error_ev),
    .irq_fault_ev(irq_fault_ev),
    .acc_s1      (u_bus.u_regs.acc_s1),
    .wr_s1       (u_bus.u_regs.wr_s1),
    .desc_err_ev (desc_err_ev),
    .desc_par_ev (desc_par_ev),
    .rerr_ev     (rerr_ev),
    .rd_tmo_ev   (rd_tmo_ev),
    .rob_ce_ev   (rob_ce_ev),
    .rob_ue_ev   (rob_ue_ev),
    .berr_ev     (berr_ev),
    .wr_tmo_ev   (wr_tmo_ev),
    .bound_ev    (bound_ev),
    .wbuf_ce_ev  (wbuf_ce_ev),
    .wbuf_ue_ev  (wbuf_ue_ev),
    .pm_ce_ev    (pm_ce_ev),
    .pm_ue_ev    (pm_ue_ev),
    .trk_ce_ev   (trk_ce_ev),
    .trk_ue_ev   (trk_ue_ev),
    .fmt_ev      (fmt_ev),
    .ovf_ev      (ovf_ev),
    .kf_ev       (kf_ev),
    .bias_par_ev (bias_par_ev),
    .pre_ce_ev   (pre_ce_ev),
    .pre_ue_ev   (pre_ue_ev),
    .slc_km_ce_ev(slc_km_ce_ev),
    .slc_km_ue_ev(slc_km_ue_ev),
    .slc_par_ev  (slc_par_ev),
    .err_en_q    (u_safety.u_safety.err_en_q),
    .ev_en       (u_safety.u_safety.ev_en),
    .ev_s1       (u_safety.u_safety.ev_s1),
    .status_q    (u_safety.u_safety.status_q),
    .fault_abort (fault_abort)
);
