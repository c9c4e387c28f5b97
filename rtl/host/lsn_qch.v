// ----------------------------------------------------------------------------
// lsn_qch: AMBA Q-channel device state machine (core clock domain; qactive
// also from the bus domain).
//
// qreq_n is the QREQn pin after the top level's lsn_sync_2ff (RESET_VAL 0).
// A request (qreq_n low) gets its first answer one cycle later: QACCEPTn low
// when idle with the pins settled; QDENY while busy; or pending (qch_hold
// keeps lsn_seq from starting a new chain) with qch_accept_after_chain, or
// when only pin_pend (an event or a level change on its way to irq, fault_ce
// or fault_ue) is high. A pending request is accepted once the running chain
// and every outstanding transaction have ended and pin_pend is low, so the
// pins' levels are final at the accept; it is denied on a drain time-out, or
// once it has waited PEND_WAIT cycles for pin_pend alone. QREQn high
// ends Q_STOPPED (QACCEPTn rises) or Q_DENIED (QDENY falls) one cycle later.
// The state register is {qch_hold, qdeny, qaccept_n}: QACCEPTn and QDENY are
// flops. Reset state: stopped (QACCEPTn and QDENY low in reset).
// qactive = a core flop of pending work or an APB transfer, OR the APB
// crossing's bus-domain activity flop (apb_active_bus, never sampled here).
// ----------------------------------------------------------------------------
module lsn_qch (
    input  wire       clk,
    input  wire       rst_n,
    // Q-channel (pins; qreq_n synchronized)
    input  wire       qreq_n,
    output wire       qaccept_n,
    output wire       qdeny,
    output wire       qactive,
    // policy from lsn_regs
    input  wire       qch_accept_after_chain,
    // block activity
    input  wire       seq_busy,
    input  wire       seq_chain_active,
    input  wire       seq_drain_tmo,
    input  wire       units_idle,
    input  wire       apb_active,
    // APB activity in the bus domain (lsn_apb_cdc, a clk_bus flop): reaches
    // qactive only, through the output OR
    input  wire       apb_active_bus,
    // an event or a level change on its way to a pin driven from a core flop
    // (irq through lsn_regs and its synchronizer, fault_ce, fault_ue)
    input  wire       pin_pend,
    // to lsn_seq and lsn_regs
    output wire       qch_hold,
    output wire [1:0] qch_state
);

  // State encoding {hold, qdeny, qaccept_n}.
  localparam [2:0] ST_RUN = 3'b001;
  localparam [2:0] ST_PEND = 3'b101;
  localparam [2:0] ST_STOPPED = 3'b100;
  localparam [2:0] ST_DENIED = 3'b011;
  // STATUS.QCH_STATE codes
  localparam [1:0] QS_RUN = 2'd0;
  localparam [1:0] QS_PEND = 2'd1;
  localparam [1:0] QS_STOPPED = 2'd2;
  localparam [1:0] QS_DENIED = 2'd3;
  // Cycles that a pending request waits for pin_pend alone, after its chain
  // has ended, before it is denied. One event keeps pin_pend high for at most
  // 5 cycles; an event that repeats while the block is idle (a stuck parity
  // fault, stray AXI responses) would hold it high without bound. Cycles with
  // an APB transfer or a busy unit neither count nor restart the count, so
  // register polling cannot keep a request unanswered.
  localparam integer PEND_WAIT = 16;
  localparam integer WAIT_W = $clog2(PEND_WAIT);
  localparam integer WAIT_LAST = PEND_WAIT - 1;

  reg  [       2:0] state_q;
  reg  [       2:0] state_d;
  reg               qactive_q;
  reg  [WAIT_W-1:0] wait_q;

  // work_idle: no chain running or queued, no unit busy, no APB transfer.
  // chain_done: the same without the queued heads (an accept after the chain).
  // idle and chain_idle, the accept conditions, also need the pins settled.
  wire              work_idle = !seq_busy && units_idle && !apb_active;
  wire              chain_done = !seq_chain_active && units_idle && !apb_active;
  wire              idle = work_idle && !pin_pend;
  wire              chain_idle = chain_done && !pin_pend;
  wire              pin_wait = (state_q == ST_PEND) && chain_done && pin_pend;
  wire              wait_tmo = pin_wait && (wait_q == WAIT_LAST[WAIT_W-1:0]);

  // ------------------------------------------------------------ next state
  always @(*) begin
    state_d = state_q;
    case (state_q)
      ST_RUN: begin
        if (!qreq_n) begin
          if (idle) state_d = ST_STOPPED;
          else if ((qch_accept_after_chain || work_idle) && !seq_drain_tmo) state_d = ST_PEND;
          else state_d = ST_DENIED;
        end
      end
      ST_PEND: begin
        if (seq_drain_tmo || wait_tmo) state_d = ST_DENIED;
        else if (chain_idle) state_d = ST_STOPPED;
      end
      ST_STOPPED: begin
        if (qreq_n) state_d = ST_RUN;
      end
      ST_DENIED: begin
        if (qreq_n) state_d = ST_RUN;
      end
      default: state_d = ST_STOPPED;
    endcase
  end

  // ------------------------------------------------------------ registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_STOPPED;
      qactive_q <= 1'b0;
      wait_q    <= {WAIT_W{1'b0}};
    end else begin
      state_q   <= state_d;
      qactive_q <= seq_busy || !units_idle || apb_active;
      if ((state_q != ST_PEND) || seq_chain_active || wait_tmo) wait_q <= {WAIT_W{1'b0}};
      else if (pin_wait) wait_q <= wait_q + 1'b1;
    end
  end

  reg [1:0] qs;
  always @(*) begin
    case (state_q)
      ST_RUN: qs = QS_RUN;
      ST_PEND: qs = QS_PEND;
      ST_DENIED: qs = QS_DENIED;
      default: qs = QS_STOPPED;
    endcase
  end

  assign qaccept_n = state_q[0];
  assign qdeny     = state_q[1];
  assign qch_hold  = state_q[2];
  // The OR of two flops of different clocks: it can dip low for a moment when
  // one falls as the other rises, never pulse high while both are low.
  assign qactive   = qactive_q | apb_active_bus;
  assign qch_state = qs;

endmodule
