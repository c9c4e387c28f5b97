// ----------------------------------------------------------------------------
// lsn_test_qch_stop: APB transfers to the block with its core clock stopped
// after a Q-channel accept, against a model of the SoC's clock controller.
//
// What it checks. Q-channel device interface page (introduction; States):
// the SoC's controller lowers QREQn to ask the block to become quiescent, the
// idle block accepts (QACCEPTn low) and the controller may then stop its
// clock; "A doorbell written while stopped makes qactive high, which tells
// the controller to raise QREQn; the chain starts after the exit". Integration
// page, Q-channel: "qactive is high while work is pending or an APB transfer
// is in progress", and the block starts no work until QREQn rises;
// Clock-domain crossings: the APB request and response cross as toggles
// through two-flop synchronizers, so a transfer completes only once the core
// clock runs again. Expected register values come from the
// registers page (ID reads 0x4C534E01; IRQ_ENABLE holds bits 4:0, other bits
// read 0).
//
// Clock-controller model (in this class, on clk_bus, which keeps running):
// QREQn low with the block idle (no job queued, nothing outstanding, no APB
// transfer for more than 8 bus cycles); QACCEPTn through two flops of its
// own; STOP_DELAY core cycles after it sees QACCEPTn low it lowers
// tbi.clk_core_en, and tb_top's clock gate holds clk_core low from the next
// falling edge of the core clock source. It restarts the clock only when its
// two-flop copy of qactive is high, then raises QREQn and waits for QACCEPTn
// high (the exit). Every sample is taken on the falling edge of clk_bus, where
// no flop of either clock changes. Core cycles are counted by an edge counter
// on clk_core, which stops while the clock is stopped; no step waits on it.
//
// Cases, each with the stop 4, 17, 60 and two seed-drawn (4..60) bus cycles
// before the transfer's setup cycle (bus cycle 0, PSEL high):
//   read      APB read of ID: 0x4C534E01.
//   write     APB write of IRQ_ENABLE with random data; after the exit it
//             reads back the data's bits 4:0 (then restored).
//   doorbell  JOB_HEAD_LO/HI written before the request, DOORBELL written
//             while stopped: no AR or AW before QACCEPTn rises, qactive high
//             from its rise until the chain has ended; the chain (a 12x12
//             3x3 layer) runs after the exit, is checked by the scoreboard,
//             LAST_STATUS OK.
// In every case: an accept within ACCEPT_WAIT bus cycles and QDENY low
// throughout; qactive low while stopped before PSEL; qactive high within
// QACTIVE_MAX bus cycles of PSEL with no core clock edge since the stop;
// PREADY within PREADY_MAX bus cycles of PSEL (without PREADY by XFER_WATCH
// the test ends at once with TEST FAILED, below the 64-cycle access bound of
// the APB interface checker, so the stuck transfer is never waited on); no AR
// and no AW while the clock is stopped; QACCEPTn low until QREQn rises and
// high within EXIT_WAIT bus cycles after; qactive low within FALL_XFER core
// cycles of PREADY (read, write) or within FALL_CHAIN core cycles of the
// chain's last B response, never with a burst outstanding or before the
// chain's status write-back (doorbell); STATUS.QCH_STATE run at the end.
// Bounds: qactive is to follow the transfer's setup cycle; an output from a
// flop is one bus cycle late, plus one of margin (QACTIVE_MAX). PREADY:
// QACTIVE_MAX, 3 for the controller's synchronizer and action, 1 for the
// gate, then with the clock running 3 to 4 core cycles to the register block,
// its 3 cycles and 3 to 4 bus cycles back (common cells page, lsn_apb_cdc;
// register block page, Pipeline): at most about 17, bounded at 24. qactive's
// fall after a transfer: the bus side's activity flop one bus cycle after
// PREADY, a two-flop synchronizer into the core and a core flop, about 5
// core cycles, bounded at 8. After the chain's last B: the B crossing, the end
// of the layer in the write DMA and the sequencer, and the core flop, bounded
// at 40 core cycles (no page gives a figure: the test's own bound). The bus
// cycles PSEL to qactive and PSEL to PREADY are printed per case, with their
// extremes.
// ----------------------------------------------------------------------------
class lsn_test_qch_stop extends lsn_test_base;
  localparam int unsigned IDLE_GAP = 12;  // bus cycles without APB before the request
  localparam longint unsigned ACCEPT_WAIT = 24;  // bus cycles, QREQn low to QACCEPTn seen low
  localparam longint unsigned EXIT_WAIT = 24;  // bus cycles, QREQn high to QACCEPTn seen high
  localparam longint unsigned STOP_DELAY = 3;  // core cycles, QACCEPTn seen low to the stop
  localparam longint unsigned QACTIVE_MAX = 2;  // bus cycles, PSEL to qactive
  localparam longint unsigned PREADY_MAX = 24;  // bus cycles, PSEL to PREADY
  localparam longint unsigned XFER_WATCH = 48;  // bus cycles, PSEL to giving up on PREADY
  localparam longint unsigned FALL_XFER = 8;  // core cycles, PREADY to qactive low
  localparam longint unsigned FALL_CHAIN = 40;  // core cycles, last B to qactive low
  localparam int unsigned N_RANDOM_GAPS = 2;
  localparam bit [31:0] ID_VALUE = 32'h4C534E01;  // registers page, ID
  localparam bit [31:0] IRQ_ENABLE_BITS = 32'h0000001F;  // registers page, IRQ_ENABLE
  localparam int unsigned ST_RUN = 0;

  typedef enum int {
    K_READ,
    K_WRITE,
    K_DOORBELL
  } kind_e;

  longint unsigned n_core = 0;  // rising edges of clk_core (the gated clock)
  longint unsigned n_bus = 0;  // falling edges of clk_bus sampled by tick()
  // the controller's two-flop synchronizers, shifted on every sample
  bit acc_s1, acc_s2, act_s1, act_s2;
  // the transfer, driven from a process of its own
  kind_e xfer_kind;
  int unsigned xfer_gap;
  bit [31:0] xfer_wdata;
  bit [31:0] xfer_rdata;
  bit xfer_done;
  // figures over all cases
  int unsigned qact_lo = 32'hFFFF_FFFF, qact_hi = 0, rdy_lo = 32'hFFFF_FFFF, rdy_hi = 0;
  int unsigned n_cases = 0;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  local function lsn_chain_seq small_layer(int unsigned nin);
    lsn_chain_seq c = new();
    lsn_layer_cfg l = new();
    l.h = 12;
    l.w = 12;
    l.nin = nin;
    l.cpg = nin;
    l.kh = 3;
    l.kw = 3;
    l.pad_t = 1;
    l.pad_b = 1;
    l.pad_l = 1;
    l.pad_r = 1;
    l.nout = 16;
    l.np = 16;
    l.clog2 = 0;
    l.shift = 6;
    l.relu = 1'b1;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = 2;
    l.post_randomize();
    c.set_single(l);
    return c;
  endfunction

  local static function string kind_name(kind_e k);
    case (k)
      K_READ:  return "read of ID";
      K_WRITE: return "write of IRQ_ENABLE";
      default: return "doorbell";
    endcase
  endfunction

  // One sample, on the falling edge of clk_bus; the controller's synchronizers shift.
  local task automatic tick();
    @(negedge env.tb_vif.clk_bus);
    n_bus++;
    acc_s2 = acc_s1;
    acc_s1 = env.tb_vif.qaccept_n;
    act_s2 = act_s1;
    act_s1 = env.tb_vif.qactive;
  endtask

  local task automatic count_core();
    fork
      forever begin
        @(posedge env.tb_vif.clk_core);
        n_core++;
      end
    join_none
  endtask

  // The transfer: its setup cycle is seen xfer_gap samples after the stop.
  local task automatic start_xfer();
    xfer_done = 1'b0;
    fork
      begin
        repeat (xfer_gap - 1) @(negedge env.tb_vif.clk_bus);
        case (xfer_kind)
          K_READ:  env.apb.rd(LSN_R_ID, xfer_rdata);
          K_WRITE: env.apb.wr(LSN_R_IRQ_ENABLE, xfer_wdata);
          default: begin
            env.t_kick = env.mem.cyc;
            env.apb.wr(LSN_R_DOORBELL, 32'h1);
          end
        endcase
        xfer_done = 1'b1;
      end
    join_none
  endtask

  local task automatic check_run_state(string when);
    bit [31:0] v;
    env.apb.rd(LSN_R_STATUS, v);
    if (int'(v[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W]) != ST_RUN)
      fail($sformatf(
           "%0s: STATUS.QCH_STATE %0d after the exit, expected run",
           when,
           v[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W]
           ));
  endtask

  // The doorbell's chain after the exit: qactive high until the chain has
  // ended, then low within FALL_CHAIN core cycles of its last B; then the
  // interrupt, LAST_* and the scoreboard.
  local task automatic chain_end(lsn_chain_seq c, bit [39:0] head, string when, output bit go_on);
    longint unsigned budget = lsn_env::chain_budget(c);
    longint unsigned b0 = n_bus;
    longint unsigned nb = env.mem.n_b;
    longint unsigned c_b = n_core;
    bit [31:0] wb_ok = {c.layers[0].tag, 8'h00, LSN_ST_OK};
    bit fell = 1'b0;
    bit ended;
    bit ok;
    go_on = 1'b1;
    while (n_bus - b0 < budget) begin
      tick();
      if (env.mem.n_b != nb) begin
        nb  = env.mem.n_b;
        c_b = n_core;
      end
      ended = env.mem.read32(head + 40'(LSN_DO_WB_STATUS)) == wb_ok &&
          env.mem.rd_outstanding() == 0 && env.mem.wr_outstanding() == 0;
      if (env.tb_vif.qactive !== 1'b1) begin
        fell = 1'b1;
        if (!ended)
          fail($sformatf(
               "%0s: qactive fell before the chain ended (%0d reads, %0d writes outstanding)",
               when,
               env.mem.rd_outstanding(),
               env.mem.wr_outstanding()
               ));
        else if (n_core - c_b > FALL_CHAIN)
          fail($sformatf(
               "%0s: qactive fell %0d core cycles after the chain's last B, bound %0d",
               when,
               n_core - c_b,
               FALL_CHAIN
               ));
        $display("[%s] %0s: qactive low %0d core cycles after the chain's last B", name, when,
                 n_core - c_b);
        break;
      end
      if (ended && n_core - c_b > FALL_CHAIN) begin
        fail($sformatf(
             "%0s: qactive still high %0d core cycles after the chain's last B", when, FALL_CHAIN));
        break;
      end
    end
    if (!fell && n_bus - b0 >= budget) begin
      fail($sformatf("%0s: the chain did not end within %0d bus cycles", when, budget));
      go_on = 1'b0;
      return;
    end
    env.finish_chain(budget, ok);
    if (!ok) begin
      fail($sformatf("%0s: no interrupt after the chain", when));
      go_on = 1'b0;
      return;
    end
    env.check_chain();
    if (env.last_status[7:0] != LSN_ST_OK)
      fail($sformatf("%0s: LAST_STATUS %08h", when, env.last_status));
  endtask

  // One case; go_on is 0 when the test must end (a transfer that does not
  // complete leaves the APB bus held).
  local task automatic stop_case(kind_e kind, int unsigned gap, int unsigned idx, output bit go_on);
    string when = $sformatf("%0s, %0d bus cycles after the stop", kind_name(kind), gap);
    lsn_chain_seq c;
    bit [39:0] head;
    longint unsigned t, c0, c_stop, b_stop, ar0, aw0, b_psel, b_qact, b_rdy, c_rdy, b_qreq;
    bit seen_psel = 1'b0, seen_qact = 1'b0, seen_rdy = 1'b0, seen_fall = 1'b0;
    bit restarted = 1'b0, qreq_up = 1'b0, exited = 1'b0;
    bit e_deny = 1'b0, e_acc = 1'b0, e_axi = 1'b0, e_early = 1'b0, e_drop = 1'b0;
    bit [31:0] v;
    go_on = 1'b1;
    if (kind == K_DOORBELL) begin
      c = small_layer(8);
      env.load_chain(c, 40'h90_0000_0000 + (40'(idx) << 28));
      env.sb.predict(env.snapshot(), env.bld.head);
      env.mem.wr_log.delete();
      head = env.bld.head;
      env.apb.wr(LSN_R_JOB_HEAD_LO, head[31:0]);
      env.apb.wr(LSN_R_JOB_HEAD_HI, {24'h0, head[39:32]});
    end
    xfer_kind  = kind;
    xfer_gap   = gap;
    xfer_wdata = {27'($urandom), 5'($urandom_range(30, 0))};
    if (xfer_wdata[4:0] == env.irq_enable[4:0]) xfer_wdata[4:0] = ~env.irq_enable[4:0];
    // ------------------------------------------------ idle, then the request
    repeat (IDLE_GAP) tick();
    acc_s1 = env.tb_vif.qaccept_n;
    acc_s2 = acc_s1;
    act_s1 = env.tb_vif.qactive;
    act_s2 = act_s1;
    env.tb_vif.qreq_n = 1'b0;
    for (t = 0; t < ACCEPT_WAIT && acc_s2; t++) begin
      tick();
      if (env.tb_vif.qdeny !== 1'b0) e_deny = 1'b1;
    end
    if (acc_s2 || e_deny) begin
      fail($sformatf(
           "%0s: no accept within %0d bus cycles of QREQn low (qdeny %b)",
           when,
           ACCEPT_WAIT,
           env.tb_vif.qdeny
           ));
      go_on = 1'b0;
      return;
    end
    // ------------------------------------------------ stop the clock
    c0 = n_core;
    while (n_core < c0 + STOP_DELAY) tick();
    env.tb_vif.clk_core_en = 1'b0;
    tick();
    tick();  // the gate has taken the enable at a falling edge of the source
    c_stop = n_core;
    b_stop = n_bus;
    ar0    = env.mem.n_ar;
    aw0    = env.mem.n_aw;
    start_xfer();
    // ------------------------------------------------ transfer, wake-up, exit
    forever begin
      tick();
      // checks of this sample
      if (env.tb_vif.qdeny !== 1'b0 && !e_deny) begin
        e_deny = 1'b1;
        fail($sformatf("%0s: qdeny high", when));
      end
      if (!qreq_up && env.tb_vif.qaccept_n !== 1'b0 && !e_acc) begin
        e_acc = 1'b1;
        fail($sformatf("%0s: QACCEPTn rose while QREQn was low", when));
      end
      if ((!restarted || (kind == K_DOORBELL && env.tb_vif.qaccept_n === 1'b0)) &&
          (env.mem.n_ar != ar0 || env.mem.n_aw != aw0) && !e_axi) begin
        e_axi = 1'b1;
        fail($sformatf(
             "%0s: %0d AR and %0d AW %0s",
             when,
             env.mem.n_ar - ar0,
             env.mem.n_aw - aw0,
             restarted ? "before the exit" : "with the core clock stopped"
             ));
      end
      if (!seen_psel) begin
        if (env.apb_vif.psel === 1'b1) begin
          seen_psel = 1'b1;
          b_psel    = n_bus;
        end else if (env.tb_vif.qactive !== 1'b0 && !e_early) begin
          e_early = 1'b1;
          fail($sformatf("%0s: qactive high while stopped before the transfer", when));
        end
      end
      if (seen_psel && !seen_qact && env.tb_vif.qactive === 1'b1) begin
        seen_qact = 1'b1;
        b_qact    = n_bus;
        if (restarted || n_core != c_stop)
          fail($sformatf(
               "%0s: the core clock ran (%0d edges) before qactive rose", when, n_core - c_stop));
        if (b_qact - b_psel > QACTIVE_MAX)
          fail($sformatf(
               "%0s: qactive %0d bus cycles after PSEL, bound %0d",
               when,
               b_qact - b_psel,
               QACTIVE_MAX
               ));
      end
      if (kind == K_DOORBELL && seen_qact && env.tb_vif.qactive !== 1'b1 && !e_drop) begin
        e_drop = 1'b1;
        fail($sformatf("%0s: qactive fell with the doorbell's chain pending", when));
      end
      if (seen_psel && !seen_rdy && env.apb_vif.pready === 1'b1) begin
        seen_rdy = 1'b1;
        b_rdy    = n_bus;
        c_rdy    = n_core;
        if (b_rdy - b_psel > PREADY_MAX)
          fail($sformatf(
               "%0s: PREADY %0d bus cycles after PSEL, bound %0d", when, b_rdy - b_psel, PREADY_MAX
               ));
      end
      if (kind != K_DOORBELL && seen_rdy && !seen_fall) begin
        if (env.tb_vif.qactive === 1'b0) begin
          seen_fall = 1'b1;
          $display("[%s] %0s: qactive low %0d core cycles after PREADY", name, when,
                   n_core - c_rdy);
        end else if (n_core - c_rdy > FALL_XFER) begin
          seen_fall = 1'b1;
          fail($sformatf("%0s: qactive still high %0d core cycles after PREADY", when, FALL_XFER));
        end
      end
      // the controller: restart on qactive, then QREQn high, then the exit
      if (!restarted) begin
        if (act_s2) begin
          restarted = 1'b1;
          env.tb_vif.clk_core_en = 1'b1;
        end
      end else if (!qreq_up) begin
        qreq_up = 1'b1;
        b_qreq = n_bus;
        env.tb_vif.qreq_n = 1'b1;
      end else if (!exited) begin
        if (acc_s2) exited = 1'b1;
        else if (n_bus - b_qreq > EXIT_WAIT) begin
          fail($sformatf("%0s: QACCEPTn still low %0d bus cycles after QREQn rose", when, EXIT_WAIT
               ));
          go_on = 1'b0;
          return;
        end
      end
      // the watchdog of the transfer
      if (seen_psel && !seen_rdy && n_bus - b_psel >= XFER_WATCH) begin
        fail($sformatf(
             "%0s: %0s, and PREADY never came: %0d bus cycles after PSEL with clk_core %0s",
             when,
             seen_qact ? $sformatf(
                 "qactive rose %0d bus cycles after PSEL", b_qact - b_psel
             ) : "qactive never rose",
             XFER_WATCH,
             restarted ? "restarted" : "stopped"
             ));
        go_on = 1'b0;
        return;
      end
      if (!seen_psel && n_bus - b_stop > gap + XFER_WATCH) begin
        fail($sformatf("%0s: the APB transfer did not start", when));
        go_on = 1'b0;
        return;
      end
      if (exited && seen_rdy && xfer_done && (kind == K_DOORBELL || seen_fall)) break;
    end
    if (!seen_qact) begin
      fail($sformatf("%0s: the transfer completed but qactive never rose", when));
      b_qact = b_psel;
    end
    n_cases++;
    if (b_qact - b_psel < qact_lo) qact_lo = b_qact - b_psel;
    if (b_qact - b_psel > qact_hi) qact_hi = b_qact - b_psel;
    if (b_rdy - b_psel < rdy_lo) rdy_lo = b_rdy - b_psel;
    if (b_rdy - b_psel > rdy_hi) rdy_hi = b_rdy - b_psel;
    $display("[%s] %0s: PSEL %0d bus cycles after the stop; after PSEL qactive %0d, PREADY %0d",
             name, when, b_psel - b_stop, b_qact - b_psel, b_rdy - b_psel);
    // ------------------------------------------------ results
    case (kind)
      K_READ: begin
        if (xfer_rdata != ID_VALUE)
          fail($sformatf("%0s: ID read %08h, expected %08h", when, xfer_rdata, ID_VALUE));
      end
      K_WRITE: begin
        env.apb.rd(LSN_R_IRQ_ENABLE, v);
        if (v != (xfer_wdata & IRQ_ENABLE_BITS))
          fail($sformatf(
               "%0s: IRQ_ENABLE reads %08h after writing %08h, expected %08h",
               when,
               v,
               xfer_wdata,
               xfer_wdata & IRQ_ENABLE_BITS
               ));
        env.apb.wr(LSN_R_IRQ_ENABLE, env.irq_enable);
      end
      default: begin
        chain_end(c, head, when, go_on);
        if (!go_on) return;
      end
    endcase
    check_run_state(when);
  endtask

  task run();
    int unsigned gaps[$] = '{4, 17, 60};
    bit go_on = 1'b1;
    for (int i = 0; i < N_RANDOM_GAPS; i++) gaps.push_back($urandom_range(60, 4));
    env.start();
    env.init();
    count_core();
    env.mem.rd_latency = 40;
    env.mem.p_rvalid   = 85;
    foreach (gaps[i]) begin
      stop_case(K_READ, gaps[i], 3 * i, go_on);
      if (!go_on) return;
      stop_case(K_WRITE, gaps[i], 3 * i + 1, go_on);
      if (!go_on) return;
      stop_case(K_DOORBELL, gaps[i], 3 * i + 2, go_on);
      if (!go_on) return;
    end
    $display("[%s] %0d cases: PSEL to qactive %0d..%0d, PSEL to PREADY %0d..%0d bus cycles", name,
             n_cases, qact_lo, qact_hi, rdy_lo, rdy_hi);
  endtask
endclass
