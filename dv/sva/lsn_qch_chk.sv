// ----------------------------------------------------------------------------
// lsn_qch_chk: bound assertions for lsn_qch (AMBA Q-channel device).
//
// Device rules: QACCEPTn low and QDENY high never together; QACCEPTn falls
// only after QREQn low with QDENY low and pin_pend low, rises only after QREQn
// high; QDENY rises only after QREQn low with QACCEPTn high, falls only after
// QREQn high; the state is one of the four encodings; qch_hold is high while
// stopped; the exit handshakes take one cycle. pin_pend (an event on its way
// to a pin): a request in ST_RUN with the work idle and pin_pend high is held
// pending; in ST_PEND without drain time-out, the chain done (!seq_chain_active,
// units_idle, !apb_active) with pin_pend low accepts at the next edge. The
// wait for the pins (ST_PEND, the chain done, pin_pend high) is counted since
// the chain ended, not only in a row: its PEND_WAIT-th cycle denies at the
// next edge, pin_pend high keeps the request pending before it, and a pending
// request sees no more than PEND_WAIT cycles of it.
// qactive: high after a cycle with pending work, low after one without it
// unless apb_active_bus is high; high at the end of every time step with
// apb_active_bus high (deferred, also with clk stopped). Controller rules
// (environment): QREQn falls only in Q_RUN, rises only in Q_STOPPED or Q_DENIED.
// ----------------------------------------------------------------------------
module lsn_qch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       qreq_n,
    input logic       qaccept_n,
    input logic       qdeny,
    input logic       qactive,
    input logic       qch_hold,
    input logic [2:0] state_q,
    // activity inputs of lsn_qch
    input logic       seq_busy,
    input logic       seq_chain_active,
    input logic       seq_drain_tmo,
    input logic       units_idle,
    input logic       apb_active,
    // an event on its way to a core-domain output pin
    input logic       pin_pend,
    // bus-domain APB activity: never sampled by clk in lsn_qch
    input logic       apb_active_bus
);

  localparam logic [2:0] ST_RUN = 3'b001;
  localparam logic [2:0] ST_PEND = 3'b101;
  localparam logic [2:0] ST_STOPPED = 3'b100;
  localparam logic [2:0] ST_DENIED = 3'b011;

  // A pending request is denied at the PEND_WAIT-th cycle in which it waits
  // for pin_pend alone, counted since its chain ended (Q-channel page).
  localparam int PEND_WAIT = 16;

  // The Q-channel page's conditions: the work idle (pin_pend aside), the chain
  // done (queued heads aside), and the chain idle with nothing on its way to a
  // pin.
  wire work_idle = !seq_busy && units_idle && !apb_active;
  wire chain_done = !seq_chain_active && units_idle && !apb_active;
  wire chain_idle = chain_done && !pin_pend;

  // Cycles of the wait for the pins (ST_PEND, the chain done, pin_pend high)
  // before this one, since the pending request's chain ended: zero outside
  // ST_PEND and after a cycle with seq_chain_active; a cycle of ST_PEND
  // without the wait keeps the count. Saturates above PEND_WAIT.
  int  wait_cnt;
  wire pend_wait = (state_q == ST_PEND) && chain_done && pin_pend;
  wire wait_last = pend_wait && (wait_cnt == PEND_WAIT - 1);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cnt <= 0;
    else if ((state_q != ST_PEND) || seq_chain_active) wait_cnt <= 0;
    else if (pend_wait && (wait_cnt <= PEND_WAIT)) wait_cnt <= wait_cnt + 1;
  end

  a_no_accept_and_deny :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qaccept_n && qdeny))
  else $error("lsn_qch_chk: QACCEPTn low with QDENY high");

  a_accept_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qaccept_n
  ) |-> $past(
      !qreq_n && !qdeny
  ))
  else $error("lsn_qch_chk: QACCEPTn fell without a request");

  a_accept_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qaccept_n) |-> $past(qreq_n && !qdeny))
  else $error("lsn_qch_chk: QACCEPTn rose with QREQn low");

  a_deny_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreq_n && qaccept_n))
  else $error("lsn_qch_chk: QDENY rose without a request");

  a_deny_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreq_n && qaccept_n))
  else $error("lsn_qch_chk: QDENY fell with QREQn low");

  // The pins' levels are final at the accept: nothing on its way to a pin in
  // the decision cycle.
  a_accept_settled :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n) |-> $past(!pin_pend))
  else $error("lsn_qch_chk: QACCEPTn fell after a cycle with pin_pend high");

  a_pin_pend_holds_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == ST_RUN) && !qreq_n && work_idle && pin_pend && !seq_drain_tmo |=>
                   state_q == ST_PEND)
  else $error("lsn_qch_chk: request with the work idle and pin_pend high not held pending");

  a_pend_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == ST_PEND) && !seq_drain_tmo && chain_idle |=> state_q == ST_STOPPED)
  else $error("lsn_qch_chk: pending request not accepted after a cycle with the chain idle");

  a_pend_pin_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == ST_PEND) && !seq_drain_tmo && pin_pend && !wait_last |=>
                   state_q == ST_PEND)
  else $error("lsn_qch_chk: pending request left ST_PEND after a cycle with pin_pend high");

  // The PEND_WAIT-th cycle of the wait, in a row or not, denies.
  a_pend_wait_deny :
  assert property (@(posedge clk) disable iff (!rst_n) wait_last |=> state_q == ST_DENIED)
  else $error("lsn_qch_chk: pending request not denied at the PEND_WAIT-th cycle of the wait");

  // A pending request whose chain has ended is answered within PEND_WAIT
  // cycles of the wait: no further cycle of it in ST_PEND.
  a_pend_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pend_wait |-> wait_cnt < PEND_WAIT)
  else $error("lsn_qch_chk: more than PEND_WAIT cycles of the wait for the pins");

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == ST_RUN) || (state_q == ST_PEND) || (state_q == ST_STOPPED) ||
                   (state_q == ST_DENIED))
  else $error("lsn_qch_chk: illegal state encoding");

  a_hold_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !qaccept_n |-> qch_hold)
  else $error("lsn_qch_chk: stopped without qch_hold");

  a_exit :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_STOPPED) && qreq_n |=>
                   state_q == ST_RUN)
  else $error("lsn_qch_chk: exit from Q_STOPPED not in one cycle");

  a_continue :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_DENIED) && qreq_n |=>
                   state_q == ST_RUN)
  else $error("lsn_qch_chk: exit from Q_DENIED not in one cycle");

  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_RUN) && !qreq_n |=>
                   state_q != ST_RUN)
  else $error("lsn_qch_chk: request neither accepted, denied nor held pending");

  a_pend_exits :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_PEND) |=> state_q != ST_RUN)
  else $error("lsn_qch_chk: pending request left without accept or deny");

  // qactive. The clk rules start one cycle after reset, when the flop has
  // sampled the work once; apb_active_bus is asynchronous to clk and its
  // sampled value is taken with qactive's at the same edge.
  a_qactive_work :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && (seq_busy || !units_idle || apb_active)
  ) |-> qactive)
  else $error("lsn_qch_chk: qactive low after a cycle with pending work");

  a_qactive_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !seq_busy && units_idle && !apb_active
  ) && !apb_active_bus |-> !qactive)
  else $error("lsn_qch_chk: qactive high without pending work or bus-domain APB activity");

  // No clock: evaluated whenever apb_active_bus or qactive changes, also with
  // clk stopped, and judged at the end of the time step.
  always_comb begin
    if (rst_n && apb_active_bus) begin
      a_qactive_bus :
      assert final (qactive)
      else $error("lsn_qch_chk: qactive low with bus-domain APB activity");
    end
  end

  // Environment: the Q-channel controller.
  a_env_req_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qreq_n) |-> $past(qaccept_n && !qdeny))
  else $error("lsn_qch_chk: controller lowered QREQn outside Q_RUN");

  a_env_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qreq_n) |-> $past(!qaccept_n || qdeny))
  else $error("lsn_qch_chk: controller raised QREQn in Q_REQUEST");

endmodule

bind lsn_qch lsn_qch_chk u_lsn_qch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .qreq_n          (qreq_n),
    .qaccept_n       (qaccept_n),
    .qdeny           (qdeny),
    .qactive         (qactive),
    .qch_hold        (qch_hold),
    .state_q         (state_q),
    .seq_busy        (seq_busy),
    .seq_chain_active(seq_chain_active),
    .seq_drain_tmo   (seq_drain_tmo),
    .units_idle      (units_idle),
    .apb_active      (apb_active),
    .pin_pend        (pin_pend),
    .apb_active_bus  (apb_active_bus)
);
