// ----------------------------------------------------------------------------
// tb_qch_random: lsn_qch against a model of the Q-channel page.
//
// A Q-channel controller model lowers QREQn only in Q_RUN and raises it only
// in Q_STOPPED or Q_DENIED, after random delays; after some accepts it stops
// clk (held low) for a random stretch, or until it sees qactive high. Random
// block activity (jobs, chain, busy units, APB transfers, rare drain time-out,
// the accept-after-chain policy) is driven against it; apb_active_bus is a
// clk_bus flop that also toggles while clk is stopped. pin_pend comes in
// bursts, many from the cycle in which the work goes idle or while a request
// waits, low in Q_STOPPED: most of 1 to 6 cycles, and long ones (exactly 15,
// 16 or 17 cycles of the wait for the pins, 10 to 40, or 15 to 20 cycles of
// it interrupted by 1 to 4 cycles with an APB transfer or a busy unit) for
// the deny at the PEND_WAIT-th cycle of that wait. Register polling phases
// hold pin_pend high with an APB transfer 4 cycles in 12; each request must
// be denied within POLL_BOUND cycles. Every cycle the state {qch_hold, qdeny,
// qaccept_n}, qch_state and qactive are compared with the page's table (the
// model counts the wait); qactive also at every change, with or without clk;
// with clk stopped no other output may change. The run ends when every case
// was seen several times. Reset under traffic. dv/sva/lsn_qch_chk.sv is bound.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_qch_random;
  localparam string NAME = "tb_qch_random";
  // requests held pending by pin_pend alone with accept_after_chain 0, and
  // accepts in ST_PEND delayed by pin_pend, that the run must see
  localparam int PIN_N = 50;
  // Q-channel page: a pending request is denied at the PEND_WAIT-th cycle in
  // which it waits for pin_pend alone (the chain done), counted since its chain
  // ended; cycles in between with an APB transfer or a busy unit do not restart
  // the count
  localparam int PEND_WAIT = 16;
  // requests denied by the wait (each policy value), accepts after a wait of
  // PEND_WAIT - 1 cycles, and interrupted waits (denied: interrupted by an APB
  // transfer, by a busy unit, in a cycle with pin_pend low; accepted: after
  // any wait, after PEND_WAIT - 1 cycles of it) that the run must see
  localparam int WAIT_N = 20;
  // Register polling: pin_pend high, an APB transfer in POLL_ON cycles of every
  // POLL_PERIOD; a request is answered within PEND_WAIT cycles plus PEND_WAIT
  // cycles of the wait stretched by the polling duty. The run must see POLL_N.
  localparam int POLL_PERIOD = 12;
  localparam int POLL_ON = 4;
  localparam int POLL_BOUND = PEND_WAIT + PEND_WAIT * POLL_PERIOD / (POLL_PERIOD - POLL_ON);
  localparam int POLL_N = 10;
  localparam int POLL_MODE = 6;
  localparam logic [2:0] ST_RUN = 3'b001;
  localparam logic [2:0] ST_PEND = 3'b101;
  localparam logic [2:0] ST_STOPPED = 3'b100;
  localparam logic [2:0] ST_DENIED = 3'b011;

  logic clk = 1'b0;
  logic clk_on = 1'b1;  // clock controller: clk is held low once it falls
  logic rst_n = 1'b0;
  // Glitch-free gate: a high clk always falls, a low clk rises only with clk_on.
  always #1 if (clk || clk_on) clk = ~clk;
  wire  clk_stopped = !clk_on && !clk;
  logic clk_bus = 1'b0;
  initial #0.37 forever #1.25 clk_bus = ~clk_bus;

  logic qreq_n = 1'b0;
  logic aac = 1'b0;  // qch_accept_after_chain
  logic chain_active = 1'b0;
  logic jobs_queued = 1'b0;
  logic drain_tmo = 1'b0;
  logic units_idle_q = 1'b1;  // the units' idle level, by phase
  logic apb_busy_q = 1'b0;  // lsn_regs' part of apb_active, by phase
  // the interruption of a long pin_pend burst: an APB transfer or a busy unit
  logic pp_split_q;
  logic pp_split_busy_q;
  wire units_idle = units_idle_q && !(pp_split_q && pp_split_busy_q);
  wire apb_busy = apb_busy_q || (pp_split_q && !pp_split_busy_q);
  logic apb_active_bus = 1'b0;  // the APB crossing's bus-domain activity flop
  logic [1:0] apb_sync;  // the top level's two-flop clk copy of apb_active_bus
  wire apb_active = apb_busy || apb_sync[1];
  wire seq_busy = chain_active || jobs_queued;
  int mode = 0;  // the activity phase's mix (block activity below)
  wire poll = (mode == POLL_MODE);  // register polling
  wire pin_pend;  // an event on its way to a pin (pin_pend driver below)
  wire qaccept_n, qdeny, qactive, qch_hold;
  wire [1:0] qch_state;

  lsn_qch dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qreq_n                (qreq_n),
      .qaccept_n             (qaccept_n),
      .qdeny                 (qdeny),
      .qactive               (qactive),
      .qch_accept_after_chain(aac),
      .seq_busy              (seq_busy),
      .seq_chain_active      (chain_active),
      .seq_drain_tmo         (drain_tmo),
      .units_idle            (units_idle),
      .apb_active            (apb_active),
      .apb_active_bus        (apb_active_bus),
      .pin_pend              (pin_pend),
      .qch_hold              (qch_hold),
      .qch_state             (qch_state)
  );

  // ------------------------------------------------------------ model
  logic [2:0] m_state;
  logic m_qactive_q;  // the clk flop of pending work
  wire m_qactive = m_qactive_q || apb_active_bus;
  int errors = 0;
  int cyc = 0;
  // coverage of the legal sequences
  int c_run_stop, c_run_pend, c_run_deny, c_pend_stop, c_pend_deny, c_stop_run, c_deny_run;
  int c_pend_queued, c_qactive_apb, c_qactive_work, c_stop_doorbell;
  // requests held pending by pin_pend alone (work idle), by the policy bit
  int c_pin_hold, c_pin_hold_aac;
  // accepts in ST_PEND that came later than the chain's end because of pin_pend
  int   c_pin_delay;
  logic m_pin_wait;  // in ST_PEND, a cycle with the chain idle but pin_pend high
  // The wait for the pins: the cycles of ST_PEND with the chain done and
  // pin_pend high since the request's chain ended, before this one. A cycle of
  // ST_PEND without them holds the count; it is cleared outside ST_PEND, while
  // chain_active is high and at the deny. The policy bit read when qreq_n fell.
  int   m_wait;
  logic m_req_aac;
  // requests denied by the wait (policy 0 / 1), accepts after PEND_WAIT - 1
  // cycles of the wait
  int c_wait_deny, c_wait_deny_aac, c_wait_last;
  // The wait interrupted: after at least one cycle of it, a cycle of ST_PEND
  // with the chain ended but an APB transfer (m_int_apb) or a busy unit
  // (m_int_busy), m_int_lo when pin_pend was low in one; cleared with m_wait.
  logic m_int_apb, m_int_busy, m_int_lo;
  // interrupted waits denied (by APB, by a busy unit, with pin_pend low in an
  // interruption), accepted, and accepted after PEND_WAIT - 1 cycles of the wait
  int c_int_deny, c_int_deny_apb, c_int_deny_busy, c_int_deny_lo;
  int c_int_accept, c_int_last;

  function automatic logic [1:0] enc(input logic [2:0] s);
    case (s)
      ST_RUN: enc = 2'd0;
      ST_PEND: enc = 2'd1;
      ST_STOPPED: enc = 2'd2;
      default: enc = 2'd3;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic work_idle, idle, chain_work_idle, chain_idle, wait_now, wait_end, int_now, m_int;
    logic [2:0] nxt;
    if (!rst_n) begin
      m_state     <= ST_STOPPED;
      m_qactive_q <= 1'b0;
      m_pin_wait  <= 1'b0;
      m_wait      <= 0;
      m_req_aac   <= 1'b0;
      m_int_apb   <= 1'b0;
      m_int_busy  <= 1'b0;
      m_int_lo    <= 1'b0;
    end else begin
      cyc <= cyc + 1;
      // compare the outputs of this cycle
      if ({qch_hold, qdeny, qaccept_n} !== m_state || qch_state !== enc(
              m_state
          ) || qactive !== m_qactive) begin
        errors++;
        if (errors < 10)
          $display(
              "%s: cycle %0d: state {hold,qdeny,qaccept_n}=%b qch_state=%0d qactive=%b, expected %b %0d %b",
              NAME,
              cyc,
              {
                qch_hold, qdeny, qaccept_n
              },
              qch_state,
              qactive,
              m_state,
              enc(
                  m_state
              ),
              m_qactive
          );
      end
      work_idle = !seq_busy && units_idle && !apb_active;
      idle = work_idle && !pin_pend;
      chain_work_idle = !chain_active && units_idle && !apb_active;
      chain_idle = chain_work_idle && !pin_pend;
      wait_now = (m_state == ST_PEND) && chain_work_idle && pin_pend;
      wait_end = wait_now && (m_wait == PEND_WAIT - 1);
      int_now = (m_state == ST_PEND) && !chain_active && !chain_work_idle && (m_wait > 0);
      m_int = m_int_apb || m_int_busy;
      nxt = m_state;
      case (m_state)
        ST_STOPPED: if (qreq_n) nxt = ST_RUN;
        ST_RUN:
        if (!qreq_n) begin
          if (idle) nxt = ST_STOPPED;
          else if ((aac || work_idle) && !drain_tmo) nxt = ST_PEND;
          else nxt = ST_DENIED;
        end
        ST_PEND:
        if (drain_tmo || wait_end) nxt = ST_DENIED;
        else if (chain_idle) nxt = ST_STOPPED;
        ST_DENIED: if (qreq_n) nxt = ST_RUN;
        default: nxt = m_state;
      endcase
      if (m_state == ST_RUN && nxt == ST_STOPPED) c_run_stop++;
      if (m_state == ST_RUN && nxt == ST_PEND) c_run_pend++;
      if (m_state == ST_RUN && nxt == ST_DENIED) c_run_deny++;
      if (m_state == ST_PEND && nxt == ST_STOPPED) c_pend_stop++;
      if (m_state == ST_PEND && nxt == ST_STOPPED && jobs_queued) c_pend_queued++;
      if (m_state == ST_PEND && nxt == ST_DENIED && drain_tmo) c_pend_deny++;
      // register polling has counts of its own (below)
      if (m_state == ST_PEND && !drain_tmo && wait_end && !m_req_aac && !poll) c_wait_deny++;
      if (m_state == ST_PEND && !drain_tmo && wait_end && m_req_aac && !poll) c_wait_deny_aac++;
      if (m_state == ST_PEND && nxt == ST_STOPPED && m_wait == PEND_WAIT - 1) c_wait_last++;
      if (m_state == ST_PEND && !drain_tmo && wait_end && m_int && !poll) begin
        c_int_deny++;
        if (m_int_apb) c_int_deny_apb++;
        if (m_int_busy) c_int_deny_busy++;
        if (m_int_lo) c_int_deny_lo++;
      end
      if (m_state == ST_PEND && nxt == ST_STOPPED && m_int) begin
        c_int_accept++;
        if (m_wait == PEND_WAIT - 1) c_int_last++;
      end
      if (m_state == ST_STOPPED && nxt == ST_RUN) c_stop_run++;
      if (m_state == ST_DENIED && nxt == ST_RUN) c_deny_run++;
      if (m_state == ST_RUN && nxt == ST_PEND && work_idle && !aac) c_pin_hold++;
      if (m_state == ST_RUN && nxt == ST_PEND && work_idle && aac) c_pin_hold_aac++;
      if (m_state == ST_PEND && nxt == ST_STOPPED && m_pin_wait) c_pin_delay++;
      if (apb_active && !seq_busy && units_idle) c_qactive_apb++;
      if (seq_busy && !apb_active) c_qactive_work++;
      if (m_state == ST_STOPPED && jobs_queued) c_stop_doorbell++;
      m_state <= nxt;
      m_qactive_q <= seq_busy || !units_idle || apb_active;
      m_pin_wait  <= (nxt == ST_PEND) &&
          (m_pin_wait || (m_state == ST_PEND && chain_work_idle && pin_pend));
      if (m_state == ST_RUN && !qreq_n) m_req_aac <= aac;
      if (m_state != ST_PEND || chain_active || wait_end) begin
        m_wait     <= 0;
        m_int_apb  <= 1'b0;
        m_int_busy <= 1'b0;
        m_int_lo   <= 1'b0;
      end else begin
        if (wait_now) m_wait <= m_wait + 1;
        if (int_now && apb_active) m_int_apb <= 1'b1;
        if (int_now && !units_idle) m_int_busy <= 1'b1;
        if (int_now && !pin_pend) m_int_lo <= 1'b1;
      end
    end
  end

  // qactive at every change, with or without clk: a mismatch still there one
  // time unit (1 ps) after it appeared was not resolved in its time step.
  wire qa_bad = rst_n && (qactive !== m_qactive);
  int  qa_errors = 0;
  int  qa_stopped = 0;  // of them with clk stopped
  always @(posedge qa_bad) begin
    #0.001;
    if (qa_bad) begin
      qa_errors++;
      if (clk_stopped) qa_stopped++;
      if (qa_errors < 10)
        $display(
            "%s: %0t ps: qactive=%b apb_active_bus=%b clk stopped %b, expected %b",
            NAME,
            $realtime,
            qactive,
            apb_active_bus,
            clk_stopped,
            m_qactive
        );
    end
  end

  // With clk stopped the state and the other outputs hold.
  int hold_errors = 0;
  always @(qaccept_n or qdeny or qch_hold or qch_state) begin
    if (rst_n && clk_stopped) begin
      hold_errors++;
      if (hold_errors < 10)
        $display(
            "%s: %0t ps: state %b qch_state %0d changed with clk stopped",
            NAME,
            $realtime,
            {
              qch_hold, qdeny, qaccept_n
            },
            qch_state
        );
    end
  end

  // apb_active_bus edges with clk stopped: with the clk flop low (qactive must
  // rise or fall with them) and high (qactive must stay high).
  int c_stop_rise, c_stop_fall, c_stop_held;
  always @(apb_active_bus) begin
    if (rst_n && clk_stopped) begin
      if (m_qactive_q) c_stop_held++;
      else if (apb_active_bus) c_stop_rise++;
      else c_stop_fall++;
    end
  end

  // ------------------------------------------------------------ controller model
  // Lowers QREQn only in Q_RUN, raises it only in Q_STOPPED / Q_DENIED, each
  // after a random wait, judged from the pins it sees (qaccept_n, qdeny). After
  // a third of the accepts it first asks the clock controller to stop clk
  // (stop_req), and waits long enough that QREQn rises only once clk runs again.
  int   ctl_wait = 0;
  logic stop_plan = 1'b0;
  logic stop_req = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      qreq_n    <= 1'b0;
      ctl_wait  <= 3;
      stop_plan <= 1'b0;
      stop_req  <= 1'b0;
    end else begin
      stop_req <= 1'b0;
      if (ctl_wait > 0) begin
        ctl_wait <= ctl_wait - 1;
      end else if (qreq_n && qaccept_n && !qdeny) begin
        qreq_n    <= 1'b0;
        ctl_wait  <= $urandom_range(0, 3);
        stop_plan <= ($urandom_range(0, 2) == 0);
      end else if (!qreq_n && !qaccept_n && stop_plan) begin
        stop_plan <= 1'b0;
        stop_req  <= 1'b1;
        ctl_wait  <= $urandom_range(6, 40);
      end else if (!qreq_n && (!qaccept_n || qdeny)) begin
        qreq_n   <= 1'b1;
        ctl_wait <= $urandom_range(0, 40);
      end
    end
  end

  // Clock controller: stops clk 1 to 4 cycles after stop_req; restarts it after
  // 4 to 120 bus cycles or, in wake mode, two bus cycles after it sees qactive
  // high at a bus edge (its synchronizer).
  int n_stop = 0;
  int n_wake = 0;
  initial
    forever begin
      int stretch;
      bit wake;
      do @(posedge clk); while (!stop_req);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      clk_on = 1'b0;
      n_stop++;
      wake = ($urandom_range(0, 1) != 0);
      stretch = $urandom_range(4, 120);
      for (int i = 0; i < stretch; i++) begin
        @(posedge clk_bus);
        if (wake && qactive) begin
          n_wake++;
          break;
        end
      end
      repeat (2) @(posedge clk_bus);
      clk_on = 1'b1;
    end

  // ------------------------------------------------------------ block activity
  // Phases of random length with different activity mixes so that idle,
  // busy-with-chain, queued-only and APB-only periods all occur. One phase in
  // 16 is register polling (POLL_MODE, 150 to 250 cycles, accept after chain
  // set): the work idle, pin_pend high (pin_pend driver below) and an APB
  // transfer in POLL_ON cycles of every POLL_PERIOD.
  int phase_left = 0;
  int poll_ph = 0;  // 0 to POLL_PERIOD - 1, free running
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_active <= 1'b0;
      jobs_queued  <= 1'b0;
      units_idle_q <= 1'b1;
      apb_busy_q   <= 1'b0;
      aac          <= 1'b0;
      phase_left   <= 0;
      poll_ph      <= 0;
    end else begin
      poll_ph <= (poll_ph == POLL_PERIOD - 1) ? 0 : poll_ph + 1;
      if (phase_left == 0) begin
        if ($urandom_range(0, 15) == 0) begin
          mode <= POLL_MODE;
          phase_left <= $urandom_range(150, 250);
          aac <= 1'b1;
        end else begin
          mode <= $urandom_range(0, 5);
          phase_left <= $urandom_range(5, 80);
          aac <= $urandom_range(0, 1);
        end
      end else begin
        phase_left <= phase_left - 1;
      end
      case (mode)
        0: begin  // idle
          chain_active <= 1'b0;
          jobs_queued  <= 1'b0;
          units_idle_q <= 1'b1;
          apb_busy_q   <= 1'b0;
        end
        1: begin  // chain running, units busy, chain ends at random
          if ($urandom_range(0, 15) == 0) chain_active <= !chain_active;
          units_idle_q <= !chain_active && ($urandom_range(0, 3) != 0);
          jobs_queued  <= ($urandom_range(0, 7) == 0) ? !jobs_queued : jobs_queued;
          apb_busy_q   <= ($urandom_range(0, 9) == 0);
        end
        2: begin  // APB transfers only
          chain_active <= 1'b0;
          jobs_queued  <= 1'b0;
          units_idle_q <= 1'b1;
          apb_busy_q   <= ($urandom_range(0, 2) != 0);
        end
        3: begin  // queued heads, no chain (held)
          chain_active <= 1'b0;
          jobs_queued  <= 1'b1;
          units_idle_q <= 1'b1;
          apb_busy_q   <= 1'b0;
        end
        4: begin  // everything random
          chain_active <= $urandom_range(0, 1);
          jobs_queued  <= $urandom_range(0, 1);
          units_idle_q <= $urandom_range(0, 1);
          apb_busy_q   <= ($urandom_range(0, 3) == 0);
        end
        POLL_MODE: begin  // register polling
          chain_active <= 1'b0;
          jobs_queued  <= 1'b0;
          units_idle_q <= 1'b1;
          apb_busy_q   <= (poll_ph < POLL_ON);
        end
        default: begin  // chain that ends after a while, then idle
          if ($urandom_range(0, 20) == 0) chain_active <= 1'b0;
          else if (phase_left > 40) chain_active <= 1'b1;
          units_idle_q <= !chain_active;
          jobs_queued  <= 1'b0;
          apb_busy_q   <= 1'b0;
        end
      endcase
    end
  end

  // Bus-domain activity: changes only at clk_bus edges, by phase while clk runs
  // and at random while it is stopped.
  always @(posedge clk_bus) begin
    if (clk_stopped) begin
      if ($urandom_range(0, 3) == 0) apb_active_bus <= !apb_active_bus;
    end else begin
      case (mode)
        1: apb_active_bus <= ($urandom_range(0, 9) == 0);
        2: apb_active_bus <= ($urandom_range(0, 1) != 0);
        4: apb_active_bus <= ($urandom_range(0, 3) == 0);
        default: apb_active_bus <= 1'b0;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_sync <= 2'b00;
    else apb_sync <= {apb_sync[0], apb_active_bus};
  end

  // pin_pend: bursts with at least one low cycle between two. A burst starts
  // (decided from flops, so pin_pend is steady within a cycle) with a chance of
  // one half in the cycle in which the work goes idle (seq_busy or chain_active
  // fell, or units_idle rose, at the edge before), 3 in 10 in the decision
  // cycle of a request (ST_RUN, qreq_n low; 6 in 10 with the work idle, so that
  // the request waits for the pins alone), 1 in 8 per cycle while a request is
  // pending, and 1 in 50 in any cycle. Low while QACCEPTn is low: the design
  // rule is that nothing arrives while stopped. High in register polling.
  // Length: 1 to 6 cycles, or 10 to 40 for one burst in 20. A burst that
  // starts where the wait for the pins begins with it (pending with the chain
  // done, or the decision cycle of a request that goes pending with the chain
  // done) is long in 4 of 5: it covers exactly 15 (3 in 10), 16 or 17 cycles
  // of the wait, 10 to 40 cycles, or (4 in 10) a wait of 15 (3 in 10), 16
  // (2 in 10) or 17 to 20 cycles split after 4 to 15 of them by 1 to 4 split
  // cycles. In the split cycles, while the request is pending, either an APB
  // transfer is in progress or a unit is busy (so the chain is not done; one
  // kind per split), and pin_pend is low or high at random in each: the wait
  // is held, not restarted.
  localparam int LONG_MIN = 10;
  localparam int LONG_MAX = 40;
  logic pp_busy_q, pp_chain_q, pp_uidle_q;  // the work of the cycle before
  logic pp_gap_q;  // the cycle after a burst
  logic pp_split_pin_q;  // pin_pend in the split cycle
  int   pp_split_left_q;  // split cycles after this one
  int   pp_left_q;  // cycles of the running burst from this one on, 0 when none
  int   pp_split_at_q;  // pp_left_q at the edge before the first split cycle, 0 for none
  int   pp_roll_q;  // 0 to 99, drawn at every edge
  int n_burst, n_burst_idle, n_burst_req, n_burst_pend;
  int n_long, n_wait_15, n_wait_16, n_wait_17, n_split, n_split_busy;
  wire pp_idle_edge = (pp_busy_q && !seq_busy) || (pp_chain_q && !chain_active) ||
      (!pp_uidle_q && units_idle);
  wire pp_decision = !qreq_n && qaccept_n && !qdeny && !qch_hold;
  wire pp_pending = qch_hold && qaccept_n;
  wire pp_chain_done = !chain_active && units_idle && !apb_active;
  wire pp_work_idle = !seq_busy && units_idle && !apb_active;
  // the wait for the pins starts with this cycle (pending) or the next (decision)
  wire pp_wait_now = pp_pending && pp_chain_done;
  wire pp_wait_next = pp_decision && (pp_work_idle || aac) && pp_chain_done && !drain_tmo;
  wire [6:0] pp_decision_pct = pp_work_idle ? 7'd60 : 7'd30;
  wire pp_start = !pp_gap_q && !pp_split_q && ((pp_idle_edge && pp_roll_q < 50) ||
                                               (pp_decision && pp_roll_q < pp_decision_pct) ||
                                               (pp_pending && pp_roll_q < 12) || (pp_roll_q < 2));
  assign pin_pend = qaccept_n && (poll || (pp_split_q ? pp_split_pin_q :
                                           ((pp_left_q != 0) || pp_start)));

  always @(posedge clk or negedge rst_n) begin
    int len, lead, kind, first, total;
    logic busy;
    if (!rst_n) begin
      pp_busy_q       <= 1'b0;
      pp_chain_q      <= 1'b0;
      pp_uidle_q      <= 1'b1;
      pp_gap_q        <= 1'b0;
      pp_split_q      <= 1'b0;
      pp_split_busy_q <= 1'b0;
      pp_split_pin_q  <= 1'b0;
      pp_split_left_q <= 0;
      pp_left_q       <= 0;
      pp_split_at_q   <= 0;
      pp_roll_q       <= 99;
    end else begin
      pp_busy_q  <= seq_busy;
      pp_chain_q <= chain_active;
      pp_uidle_q <= units_idle;
      pp_roll_q  <= $urandom_range(0, 99);
      if (!qaccept_n || poll) begin
        pp_left_q     <= 0;
        pp_gap_q      <= 1'b0;
        pp_split_q    <= 1'b0;
        pp_split_at_q <= 0;
      end else if (pp_split_q) begin
        // the burst goes on with pp_left_q cycles after the last split cycle
        if (pp_split_left_q > 0) begin
          pp_split_left_q <= pp_split_left_q - 1;
          pp_split_pin_q  <= ($urandom_range(0, 1) != 0);
        end else begin
          pp_split_q <= 1'b0;
        end
      end else if (pp_left_q > 1) begin
        pp_left_q <= pp_left_q - 1;
        if (pp_left_q == pp_split_at_q) begin
          pp_split_at_q <= 0;
          pp_split_q    <= pp_pending;
          busy = ($urandom_range(0, 1) != 0);
          pp_split_busy_q <= busy;
          pp_split_pin_q  <= ($urandom_range(0, 1) != 0);
          pp_split_left_q <= $urandom_range(0, 3);
          if (pp_pending) n_split++;
          if (pp_pending && busy) n_split_busy++;
        end
      end else if (pp_left_q == 1) begin
        pp_left_q <= 0;
        pp_gap_q  <= 1'b1;
      end else if (pin_pend) begin
        // this cycle is the burst's first; lead: cycles of it before the wait
        lead = pp_wait_now ? 0 : 1;
        pp_split_at_q <= 0;
        if ((pp_wait_now || pp_wait_next) && $urandom_range(0, 4) < 4) begin
          kind = $urandom_range(0, 9);
          n_long++;
          if (kind < 3) begin
            len = lead + PEND_WAIT - 1;
            n_wait_15++;
          end else if (kind == 3) begin
            len = lead + PEND_WAIT;
            n_wait_16++;
          end else if (kind == 4) begin
            len = lead + PEND_WAIT + 1;
            n_wait_17++;
          end else if (kind == 5) begin
            len = $urandom_range(LONG_MIN, LONG_MAX);
          end else begin
            // a wait of total cycles: first cycles, the split cycles, the rest
            kind = $urandom_range(0, 9);
            total = (kind < 3) ? PEND_WAIT - 1 : (kind < 5) ? PEND_WAIT :
                $urandom_range(PEND_WAIT + 1, PEND_WAIT + 4);
            first = $urandom_range(4, (total > PEND_WAIT - 1) ? PEND_WAIT - 1 : total - 1);
            len = lead + total;
            pp_split_at_q <= total - first + 1;
          end
        end else if ($urandom_range(0, 19) == 0) begin
          len = $urandom_range(LONG_MIN, LONG_MAX);
          n_long++;
        end else begin
          len = $urandom_range(1, 6);
        end
        pp_left_q <= len - 1;
        pp_gap_q  <= (len == 1);
        n_burst++;
        if (pp_idle_edge) n_burst_idle++;
        if (pp_decision || pp_pending) n_burst_req++;
        if (pp_pending) n_burst_pend++;
      end else begin
        pp_gap_q <= 1'b0;
      end
    end
  end

  // Register polling: a request of a polling phase is timed on the pins, from
  // its decision cycle (qreq_n low in Q_RUN) to the cycle in which QDENY is
  // high; it must go pending and be denied within POLL_BOUND cycles. A request
  // that began before the phase, or that a phase change, a reset or a drain
  // time-out meets, is not counted.
  int   poll_age = 0;  // cycles of the request so far, 0 when none
  logic poll_pend = 1'b0;  // it went pending
  int c_poll, c_poll_late, c_poll_other, poll_max;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poll_age  <= 0;
      poll_pend <= 1'b0;
    end else if (!poll || drain_tmo) begin
      poll_age  <= 0;
      poll_pend <= 1'b0;
    end else if (poll_age == 0) begin
      // a request's decision cycle in the phase
      if (!qreq_n && qaccept_n && !qdeny && !qch_hold) poll_age <= 1;
    end else if (!qreq_n && qaccept_n && !qdeny) begin
      // no answer yet
      poll_age <= poll_age + 1;
      if (qch_hold) poll_pend <= 1'b1;
      if (poll_age == POLL_BOUND) begin
        c_poll_late++;
        if (c_poll_late < 10)
          $display(
              "%s: cycle %0d: polling request not answered in %0d cycles", NAME, cyc, POLL_BOUND
          );
      end
    end else if (poll_age > 0) begin
      if (poll_pend && qdeny) begin
        c_poll++;
        if (poll_age > poll_max) poll_max = poll_age;
      end else begin
        c_poll_other++;
        if (c_poll_other < 10)
          $display("%s: cycle %0d: polling request answered without going pending", NAME, cyc);
      end
      poll_age  <= 0;
      poll_pend <= 1'b0;
    end
  end

  // Drain time-out: rare, sticky until reset; four times as likely while a
  // request waits for the chain (the model in Q_REQUEST, accept pending), so
  // that the deny of a pending request occurs in every run.
  always @(posedge clk) begin
    if (!rst_n) drain_tmo <= 1'b0;
    else if (chain_active && $urandom_range(0, (m_state == ST_PEND) ? 999 : 3999) == 0)
      drain_tmo <= 1'b1;
  end

  // ------------------------------------------------------------ main
  initial begin
    int n_reset = 0;
    logic missed, wrong;
    void'($urandom(32'h51C4_0001));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int blk = 0; blk < 400; blk++) begin
      repeat (500) @(posedge clk);
      if (blk % 37 == 36) begin
        // reset under traffic: asynchronous assert between edges
        #0.3 rst_n = 1'b0;
        n_reset++;
        repeat (2) @(posedge clk);
        #0.3 rst_n = 1'b1;
      end
      if (c_run_stop >= 20 && c_run_pend >= 10 && c_run_deny >= 20 && c_pend_stop >= 5 &&
          c_pend_deny >= 2 && c_stop_run >= 20 && c_deny_run >= 20 && c_pend_queued >= 1 &&
          n_stop >= 20 && n_wake >= 5 && c_stop_rise >= 20 && c_stop_fall >= 20 &&
          c_stop_held >= 5 && c_pin_hold >= PIN_N && c_pin_delay >= PIN_N &&
          c_wait_deny >= WAIT_N && c_wait_deny_aac >= WAIT_N && c_wait_last >= WAIT_N &&
          c_int_deny_apb >= WAIT_N && c_int_deny_busy >= WAIT_N && c_int_deny_lo >= WAIT_N &&
          c_int_accept >= WAIT_N && c_int_last >= WAIT_N && c_poll >= POLL_N && blk > 40)
        break;
    end
    $display("%s: cycles %0d resets %0d: run->stopped %0d run->pend %0d run->denied %0d", NAME,
             cyc, n_reset, c_run_stop, c_run_pend, c_run_deny);
    $display("%s: pend->stopped %0d (with queued heads %0d) %s %0d stopped->run %0d %s %0d", NAME,
             c_pend_stop, c_pend_queued, "pend->denied by drain time-out", c_pend_deny, c_stop_run,
             "denied->run", c_deny_run);
    $display(
        "%s: clk stopped %0d (woken by qactive %0d): apb_active_bus rose %0d fell %0d, held %0d",
        NAME, n_stop, n_wake, c_stop_rise, c_stop_fall, c_stop_held);
    $display("%s: pin_pend bursts %0d (from work idle %0d, request %0d, pending %0d)", NAME,
             n_burst, n_burst_idle, n_burst_req, n_burst_pend);
    $display(
        "%s: run->pend by pin_pend alone %0d (accept_after_chain 0; %0d with 1), %s %0d (%s %0d)",
        NAME, c_pin_hold, c_pin_hold_aac, "pend->stopped delayed by pin_pend", c_pin_delay,
        "target each", PIN_N);
    $display(
        "%s: long pin_pend bursts %0d (wait of exactly 15 %0d, 16 %0d, 17 %0d; %s %0d, %0d %s)",
        NAME, n_long, n_wait_15, n_wait_16, n_wait_17, "split while pending", n_split,
        n_split_busy, "by a busy unit");
    $display("%s: pend->denied by the wait %0d (accept_after_chain 0; %0d with 1), %s %0d", NAME,
             c_wait_deny, c_wait_deny_aac, "pend->stopped after a wait of PEND_WAIT - 1",
             c_wait_last);
    $display(
        "%s: interrupted waits denied at their PEND_WAIT-th cycle %0d (%s %0d, %s %0d, %s %0d)",
        NAME, c_int_deny, "by APB", c_int_deny_apb, "by a busy unit", c_int_deny_busy,
        "with pin_pend low in one", c_int_deny_lo);
    $display("%s: interrupted waits accepted %0d (after PEND_WAIT - 1 cycles of the wait %0d)",
             NAME, c_int_accept, c_int_last);
    $display(
        "%s: register polling: %0d requests denied, longest %0d cycles (bound %0d), %s %0d, %s %0d",
        NAME, c_poll, poll_max, POLL_BOUND, "not answered in time", c_poll_late,
        "answered otherwise", c_poll_other);
    $display("%s: targets: %0d for the waits, %0d for polling", NAME, WAIT_N, POLL_N);
    // both verdicts are printed when both apply
    missed = c_run_stop < 20 || c_run_pend < 10 || c_run_deny < 20 || c_pend_stop < 5 ||
        c_pend_deny < 2 || c_stop_run < 20 || c_deny_run < 20 || c_pend_queued < 1 ||
        n_stop < 20 || n_wake < 5 || c_stop_rise < 20 || c_stop_fall < 20 || c_stop_held < 5 ||
        c_pin_hold < PIN_N || c_pin_delay < PIN_N || c_wait_deny < WAIT_N ||
        c_wait_deny_aac < WAIT_N || c_wait_last < WAIT_N || c_int_deny_apb < WAIT_N ||
        c_int_deny_busy < WAIT_N || c_int_deny_lo < WAIT_N || c_int_accept < WAIT_N ||
        c_int_last < WAIT_N || c_poll < POLL_N;
    wrong = errors != 0 || qa_errors != 0 || hold_errors != 0 || c_poll_late != 0 ||
        c_poll_other != 0;
    if (missed) $display("TEST FAILED %s: a legal sequence was not exercised", NAME);
    if (wrong)
      $display(
          "TEST FAILED %s: %0d per cycle, %0d of qactive (%0d clk stopped), %0d %s, %0d %s",
          NAME,
          errors,
          qa_errors,
          qa_stopped,
          hold_errors,
          "state without clk",
          c_poll_late + c_poll_other,
          "polling requests"
      );
    if (!missed && !wrong) $display("TEST PASSED %s", NAME);
    $finish;
  end
endmodule
