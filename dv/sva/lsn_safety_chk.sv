// ----------------------------------------------------------------------------
// lsn_safety_chk: bound assertions for lsn_safety.
//
// Fault latency: after an enabled event of the correctable (uncorrectable)
// class, fault_ce (fault_ue) is high within 16 cycles unless software cleared
// a status bit of that class meanwhile. Pulses: fault_abort and irq_fault_ev
// are one cycle wide; fault_abort follows an enabled uncorrectable event by
// two cycles. W1C: an ERR_STATUS bit falls only after a clearing write of it;
// an event always sets its bit. ONCE injection bits fall only after the
// unit's done pulse or a register write. The register strobes are exclusive.
// fault_pend, which lsn_qch relies on for an accept with the fault outputs
// final: high in every cycle with an enabled event of the CE or UE class
// (select stage; layer-class events reach no fault output); high only in a
// cycle with an enabled CE or UE event in it or in one of the two cycles
// before it, or with a fault level unequal to its class's OR of ERR_STATUS (so
// a disabled or a layer-class event alone leaves it low); after a cycle with
// fault_pend low, fault_ce and fault_ue unchanged at the next edge and no
// fault_abort or irq_fault_ev pulse in the next cycle. pend_en equals
// ERR_ENABLE's CE and UE bits at every edge.
// ----------------------------------------------------------------------------
module lsn_safety_chk #(
    parameter integer ES_NUM   = 24,
    parameter integer INJ_NUM  = 6,
    parameter integer PINJ_NUM = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  ES_NUM-1:0] err_en,
    input logic [  ES_NUM-1:0] pend_en,
    input logic [  ES_NUM-1:0] ev_en,
    input logic [  ES_NUM-1:0] ev_s1,
    input logic [  ES_NUM-1:0] status_q,
    input logic [  ES_NUM-1:0] status_clr,
    input logic                fault_ce,
    input logic                fault_ue,
    input logic                fault_abort,
    input logic                irq_fault_ev,
    input logic                fault_pend,
    input logic                sreg_wr,
    input logic                sreg_rd,
    input logic [ INJ_NUM-1:0] inj_single_q,
    input logic [ INJ_NUM-1:0] inj_double_q,
    input logic                inj_once_q,
    input logic [ INJ_NUM-1:0] inj_done,
    input logic                wr_single,
    input logic                wr_double,
    input logic [PINJ_NUM-1:0] par_q,
    input logic                par_once_q,
    input logic [PINJ_NUM-1:0] inj_par_done,
    input logic                wr_par
);
  `include "lsn_defs.vh"

  localparam logic [5:0] FAULT_MAX = 6'd16;
  localparam logic [ES_NUM-1:0] CE_MASK = LSN_ES_CE_MASK;
  localparam logic [ES_NUM-1:0] UE_MASK = LSN_ES_UE_MASK;

  // Cycles since the oldest enabled event still waiting for its fault level.
  logic [5:0] ce_wait;
  logic [5:0] ue_wait;
  wire        ce_ev = |(ev_en & CE_MASK);
  wire        ue_ev = |(ev_en & UE_MASK);
  wire        ce_clr = |(status_clr & CE_MASK);
  wire        ue_clr = |(status_clr & UE_MASK);
  // An enabled CE or UE event at the select stage, and in the two cycles before;
  // a fault level not yet equal to its class's OR of ERR_STATUS.
  wire        flt_ev = ce_ev || ue_ev;
  logic       flt_ev_d1;
  logic       flt_ev_d2;
  wire        ce_diff = fault_ce != |(status_q & CE_MASK);
  wire        ue_diff = fault_ue != |(status_q & UE_MASK);
  wire        lvl_diff = ce_diff || ue_diff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_wait   <= '0;
      ue_wait   <= '0;
      flt_ev_d1 <= 1'b0;
      flt_ev_d2 <= 1'b0;
    end else begin
      flt_ev_d1 <= flt_ev;
      flt_ev_d2 <= flt_ev_d1;
      if (fault_ce || ce_clr) ce_wait <= '0;
      else if (ce_wait != 0) ce_wait <= ce_wait + 6'd1;
      else if (ce_ev) ce_wait <= 6'd1;
      if (fault_ue || ue_clr) ue_wait <= '0;
      else if (ue_wait != 0) ue_wait <= ue_wait + 6'd1;
      else if (ue_ev) ue_wait <= 6'd1;
    end
  end

  a_fault_ce_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (ce_wait < FAULT_MAX) || fault_ce)
  else $error("lsn_safety_chk: fault_ce not within 16 cycles of an enabled event");

  a_fault_ue_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (ue_wait < FAULT_MAX) || fault_ue)
  else $error("lsn_safety_chk: fault_ue not within 16 cycles of an enabled event");

  a_fault_ce_level :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fault_ce == $past(
      |(status_q & CE_MASK)
  ))
  else $error("lsn_safety_chk: fault_ce is not the registered OR of CE status");

  a_fault_ue_level :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fault_ue == $past(
      |(status_q & UE_MASK)
  ))
  else $error("lsn_safety_chk: fault_ue is not the registered OR of UE status");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fault_abort |=> !fault_abort)
  else $error("lsn_safety_chk: fault_abort longer than one cycle");

  a_irq_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) irq_fault_ev |=> !irq_fault_ev)
  else $error("lsn_safety_chk: irq_fault_ev longer than one cycle");

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fault_abort |-> $past(ue_ev, 2))
  else $error("lsn_safety_chk: fault_abort without an enabled uncorrectable event");

  a_fault_pend_event :
  assert property (@(posedge clk) disable iff (!rst_n) (ce_ev || ue_ev) |-> fault_pend)
  else $error("lsn_safety_chk: fault_pend low with an enabled CE or UE event");

  a_fault_pend_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fault_pend |-> flt_ev || flt_ev_d1 || flt_ev_d2 || lvl_diff)
  else
    $error(
        "lsn_safety_chk: %s %s",
        "fault_pend high with no enabled CE or UE event in this or the two previous cycles",
        "and both fault levels equal to their class's OR of ERR_STATUS"
    );

  a_pend_en :
  assert property (@(posedge clk) disable iff (!rst_n) pend_en == (err_en & (CE_MASK | UE_MASK)))
  else $error("lsn_safety_chk: pend_en is not ERR_ENABLE's CE and UE bits");

  a_fault_pend_levels :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_pend |=> $stable(
      fault_ce
  ) && $stable(
      fault_ue
  ))
  else $error("lsn_safety_chk: fault_ce or fault_ue changed after a cycle with fault_pend low");

  a_fault_pend_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !fault_pend |=> !fault_abort && !irq_fault_ev)
  else $error("lsn_safety_chk: fault_abort or irq_fault_ev after a cycle with fault_pend low");

  a_status_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((~status_q & $past(
      status_q
  ) & ~$past(
      status_clr
  )) == '0))
  else $error("lsn_safety_chk: ERR_STATUS bit fell without a clearing write");

  a_status_set :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (($past(ev_s1) & ~status_q) == '0))
  else $error("lsn_safety_chk: an enabled event did not set its ERR_STATUS bit");

  a_sreg_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(sreg_wr && sreg_rd))
  else $error("lsn_safety_chk: sreg_wr and sreg_rd together");

  a_inj_single_once :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      wr_single
  ) |-> ((~inj_single_q & $past(
      inj_single_q
  ) & ~($past(
      inj_done
  ) &{INJ_NUM{$past(
      inj_once_q
  )}})) == '0))
  else $error("lsn_safety_chk: ECC_INJECT.SINGLE bit fell without inj_done");

  a_inj_double_once :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      wr_double
  ) |-> ((~inj_double_q & $past(
      inj_double_q
  ) & ~($past(
      inj_done
  ) &{INJ_NUM{$past(
      inj_once_q
  )}})) == '0))
  else $error("lsn_safety_chk: ECC_INJECT.DOUBLE bit fell without inj_done");

  a_inj_par_once :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      wr_par
  ) |-> ((~par_q & $past(
      par_q
  ) & ~($past(
      inj_par_done
  ) &{PINJ_NUM{$past(
      par_once_q
  )}})) == '0))
  else $error("lsn_safety_chk: PAR_INJECT bit fell without inj_par_done");

endmodule

bind lsn_safety lsn_safety_chk #(
    .ES_NUM  (ES_NUM),
    .INJ_NUM (INJ_NUM),
    .PINJ_NUM(PINJ_NUM)
) u_lsn_safety_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .err_en      (err_en_q),
    .pend_en     (pend_en_q),
    .ev_en       (ev_en),
    .ev_s1       (ev_s1),
    .status_q    (status_q),
    .status_clr  (status_clr),
    .fault_ce    (fault_ce),
    .fault_ue    (fault_ue),
    .fault_abort (fault_abort),
    .irq_fault_ev(irq_fault_ev),
    .fault_pend  (fault_pend),
    .sreg_wr     (sreg_wr),
    .sreg_rd     (sreg_rd),
    .inj_single_q(inj_single_q),
    .inj_double_q(inj_double_q),
    .inj_once_q  (inj_once_q),
    .inj_done    (inj_done),
    .wr_single   (wr_single),
    .wr_double   (wr_double),
    .par_q       (par_q),
    .par_once_q  (par_once_q),
    .inj_par_done(inj_par_done),
    .wr_par      (wr_par)
);
