// ----------------------------------------------------------------------------
// lsn_regs_chk: bound assertions for lsn_regs.
//
// Checks the fixed response latency of the APB crossing handshake (rsp_ev
// exactly three cycles after req_ev, never otherwise), one request at a time,
// one-cycle pulses, no doorbell push while the job queue is full, the
// registered interrupt and the W1C behaviour of IRQ_STATUS (a bit falls only
// after a clearing write; a set event always wins). irq_pend, which lsn_qch
// relies on for an accept with irq final: high in every cycle with an
// interrupt event at the inputs, and irq unchanged at the edge after a cycle
// with irq_pend low.
// ----------------------------------------------------------------------------
module lsn_regs_chk (
    input logic       clk,
    input logic       rst_n,
    // crossing
    input logic       req_ev,
    input logic       rsp_ev,
    input logic       apb_busy,
    // pulses
    input logic       job_push,
    input logic       job_full,
    input logic       sw_abort,
    input logic       sreg_wr,
    input logic       sreg_rd,
    // interrupt internals
    input logic       irq,
    input logic [4:0] irq_st_q,
    input logic [4:0] irq_en_q,
    input logic [4:0] irq_set,
    input logic [4:0] irq_clr,
    input logic       irq_pend
);

  // The crossing sends one transfer at a time (environment rule).
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_ev |-> !apb_busy)
  else $error("lsn_regs_chk: req_ev while a transfer is in flight");

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_ev |-> ##3 rsp_ev)
  else $error("lsn_regs_chk: no rsp_ev three cycles after req_ev");

  a_rsp_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ev |-> $past(req_ev, 3))
  else $error("lsn_regs_chk: rsp_ev without a request");

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ev |=> !rsp_ev)
  else $error("lsn_regs_chk: rsp_ev longer than one cycle");

  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |=> !job_push)
  else $error("lsn_regs_chk: job_push longer than one cycle");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sw_abort |=> !sw_abort)
  else $error("lsn_regs_chk: sw_abort longer than one cycle");

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !$past(job_full))
  else $error("lsn_regs_chk: doorbell push with the job queue full");

  a_sreg_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(sreg_wr && sreg_rd))
  else $error("lsn_regs_chk: sreg_wr and sreg_rd together");

  a_sreg_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (sreg_wr || sreg_rd) |=> !(sreg_wr || sreg_rd))
  else $error("lsn_regs_chk: safety strobe longer than one cycle");

  a_irq_flop :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(
      |(irq_st_q & irq_en_q)
  ))
  else $error("lsn_regs_chk: irq is not the registered OR of enabled status");

  a_irq_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((~irq_st_q & $past(
      irq_st_q
  ) & ~$past(
      irq_clr
  )) == 5'd0))
  else $error("lsn_regs_chk: IRQ_STATUS bit fell without a clearing write");

  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (($past(
      irq_set
  ) & ~irq_st_q) == 5'd0))
  else $error("lsn_regs_chk: IRQ_STATUS event lost");

  a_irq_pend_event :
  assert property (@(posedge clk) disable iff (!rst_n) (|irq_set) |-> irq_pend)
  else $error("lsn_regs_chk: irq_pend low with an interrupt event at the inputs");

  a_irq_pend_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_pend |=> $stable(irq))
  else $error("lsn_regs_chk: irq changed after a cycle with irq_pend low");

endmodule

bind lsn_regs lsn_regs_chk u_lsn_regs_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_ev  (req_ev),
    .rsp_ev  (rsp_ev),
    .apb_busy(apb_busy),
    .job_push(job_push),
    .job_full(job_full),
    .sw_abort(sw_abort),
    .sreg_wr (sreg_wr),
    .sreg_rd (sreg_rd),
    .irq     (irq),
    .irq_st_q(irq_st_q),
    .irq_en_q(irq_en_q),
    .irq_set (irq_set),
    .irq_clr (irq_clr),
    .irq_pend(irq_pend)
);
