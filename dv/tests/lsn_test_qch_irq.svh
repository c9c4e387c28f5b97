// ----------------------------------------------------------------------------
// lsn_test_qch_irq: irq and the fault outputs while clk_core is stopped at a
// Q-channel accept, for chains that end through a drain.
//
// What it checks. Integration page, Interrupt and faults: irq is high while
// any bit of IRQ_STATUS is set with its IRQ_ENABLE bit; fault_ce and fault_ue
// are levels held until software clears their class in ERR_STATUS. Q-channel
// page: with QACCEPTn low the controller may stop the core clock, and the
// pins' levels are final when QACCEPTn falls. AMBA Low Power Interface
// Specification, Q-Channel: no core edge is owed after QACCEPTn falls.
// Registers page: IRQ_STATUS (CHAIN_DONE, ABORT_DONE, ERROR, FAULT),
// ERR_STATUS classes, FAULT_STATUS, LAST_STATUS codes, CTRL.
//
// Clock-controller model (this class): it stops clk_core at the core edge
// that lowers QACCEPTn (a process on the pin lowers tbi.clk_core_en in that
// edge's time step, and tb_top's gate holds the clock low from the falling
// edge that follows: no later rising edge, no glitch); clk_bus runs. It
// restarts the clock after STOP_ISSUE or a seed-drawn number of bus cycles, or
// one bus cycle (its clock-enable register) after its two-flop copy of qactive
// is high, then raises QREQn and waits for QACCEPTn high. Samples are taken on
// the falling edge of clk_bus.
// IRQ_ENABLE holds CHAIN_DONE only. Layers: one-layer chains, 3x3, 5 to 8
// rows and columns, 8 to 24 input and 16 to 32 output maps, LAST set.
//   A  CTRL.QCH_ACCEPT_AFTER_CHAIN 1; QREQn low after the chain's first AR
//      (QCH_STATE pending); the B of one output data burst (seed-drawn) is
//      SLVERR or DECERR: LAST_STATUS FAULT, IRQ_STATUS FAULT, ERROR,
//      ABORT_DONE and CHAIN_DONE, ERR_STATUS AXI_BERR; scoreboard.
//   B  the same request; the output's B responses are withheld and SLVERR;
//      CTRL.ABORT (QCH_ACCEPT_AFTER_CHAIN kept) is written at a W handshake
//      with more W data to come, the B responses are released once W is
//      quiet: LAST_STATUS ABORTED, IRQ_STATUS ERROR, ABORT_DONE and
//      CHAIN_DONE, no write-back, no stored byte outside the output region.
//      The memory model answers its error ranges on strobed bytes only, so a
//      burst that the drain completes with WSTRB zero throughout answers
//      OKAY: the B responses after the abort are counted and printed.
//   C  QCH_ACCEPT_AFTER_CHAIN 0, then 1: one layer per setting (at most
//      MAX_BURSTS output bursts), its output B responses withheld and the
//      last one SLVERR (LAST_STATUS FAULT, as in A). Once all its output
//      beats are on the bus the B responses are released and QREQn falls a
//      planned number of core cycles later. The chain's end is irq high (the
//      completion interrupt): a calibration run, with QREQn late, gives the
//      core cycles from the last B to irq high with the clock running; the
//      runs then put the fall at offsets SWEEP_LO to SWEEP_HI core cycles from
//      that point (the offset of each run measured from its own last B) and
//      repeat until every offset has had a response. Required: no deny with
//      setting 1, no deny to a request made with irq already high, an accept
//      never before the last B. After a deny the controller raises QREQn and
//      the chain ends with the clock running (levels checked as below).
// Checked at each accept: nothing outstanding on the bus, the accept after the
// chain's last B. During each stop: no clk_core edge, QACCEPTn low, QDENY low,
// irq unchanged from the SYNC_SKIP+1-th sample on (irq comes from a two-flop
// bus-domain synchronizer of its core flop; a stop that ends before that
// sample fails), fault_ce and fault_ue unchanged, qactive low (no job is
// queued and no APB transfer runs: integration page, Q-channel). After the
// restart and before any clear: irq during the stop equal to |(IRQ_STATUS &
// IRQ_ENABLE), with CHAIN_DONE set; fault_ue and fault_ce during the stop
// equal to the uncorrectable and correctable bits of ERR_STATUS, FAULT_STATUS
// equal to them; IRQ_STATUS.FAULT set exactly when ERR_STATUS holds a fault;
// QCH_STATE run. Then IRQ_STATUS and ERR_STATUS are cleared (irq and the fault
// outputs must fall) and, after every case A and B stop and after each sweep
// setting, a clean chain runs and is checked by the scoreboard. Printed: per
// case the core cycles from the chain's last B to the accept and the stops
// with irq high; per sweep the response at each offset. Required: MIN_AB stops
// in each of A and B, and accepts at MIN_OFFSETS distinct offsets of each
// sweep setting.
// ----------------------------------------------------------------------------
class lsn_test_qch_irq extends lsn_test_base;
  localparam int unsigned STOP_ISSUE = 64;  // bus cycles of the stop in the issue's input
  localparam int unsigned STOP_MIN = 8;  // seed-drawn stop lengths, bus cycles
  localparam int unsigned STOP_MAX = 160;
  localparam int unsigned SYNC_SKIP = 2;  // bus samples after the accept: irq's synchronizer
  localparam int unsigned EXIT_WAIT = 24;  // bus cycles, QREQn high to QACCEPTn or QDENY
  localparam longint unsigned W_QUIET = 64;  // bus cycles without W: the output has been sent
  localparam int unsigned N_AB = 4;  // runs of cases A and B
  localparam int unsigned MIN_AB = 3;  // stops required in each of A and B
  localparam int SWEEP_LO = -16;  // core cycles from irq high (the chain's end)
  localparam int SWEEP_HI = 8;
  localparam int DITHER[5] = '{0, 1, -1, 2, -2};  // plan shifts of a retried sweep offset
  localparam int CALIB = 400;  // first run of a sweep: QREQn this late after the release
  localparam int unsigned MAX_BURSTS = 12;  // output bursts of the sweep's layer
  localparam int unsigned BB = LSN_AXI_DW / 8;  // bytes per beat
  localparam int unsigned MIN_OFFSETS = 4;  // offsets with an accept, per sweep setting
  localparam int ST_RUN = 0;
  localparam int ST_PEND = 1;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [31:0] IRQ_C = 32'h1 << LSN_F_IRQ_STATUS_CHAIN_DONE;
  localparam bit [31:0] IRQ_A = 32'h1 << LSN_F_IRQ_STATUS_ABORT_DONE;
  localparam bit [31:0] IRQ_E = 32'h1 << LSN_F_IRQ_STATUS_ERROR;
  localparam bit [31:0] IRQ_F = 32'h1 << LSN_F_IRQ_STATUS_FAULT;
  localparam bit [31:0] BERR = 32'h1 << LSN_F_ERR_STATUS_AXI_BERR;
  localparam bit [31:0] CE_M = 32'(LSN_ES_CE_MASK);
  localparam bit [31:0] UE_M = 32'(LSN_ES_UE_MASK);
  localparam int N_CASES = 4;

  typedef enum int {
    CASE_A,
    CASE_B,
    CASE_C0,
    CASE_C1
  } case_e;

  typedef enum int {
    ANS_NONE,
    ANS_ACCEPT,
    ANS_DENY
  } ans_e;

  // levels seen during one stop
  typedef struct {
    bit irq;
    bit fce;
    bit fue;
    bit irq_changed;
    bit flt_changed;
    bit ran;
    bit woke;
    bit qact;  // qactive seen high
    bit irq_ok;  // irq sampled past its synchronizer
    int unsigned len;
  } stop_t;

  // probes: core edges (the gated clock) and the bus pins
  longint unsigned n_core = 0;
  longint unsigned n_bus = 0;
  longint unsigned n_bh = 0;  // B handshakes
  longint unsigned n_berr = 0;  // B handshakes with an error response
  longint unsigned n_wh = 0;  // W handshakes
  longint unsigned last_b_core = 0;  // core edges at the last B handshake
  longint unsigned last_w_bus = 0;
  bit irq_rise_seen = 1'b0;  // irq seen rising since the test last cleared this
  longint unsigned irq_rise_core = 0;  // core edges at that sample
  bit irq_prev = 1'b0;
  // the controller model
  bit stop_armed = 1'b0;
  bit stopped = 1'b0;
  longint unsigned c_acc = 0;  // core edges at the accept (the edge that lowered QACCEPTn)
  bit act_s1, act_s2;
  // figures
  int unsigned n_stops[N_CASES];
  int unsigned n_irq_high[N_CASES];
  int unsigned n_woke = 0;
  int acc_lo[N_CASES];
  int acc_hi[N_CASES];
  string acc_list[N_CASES];

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    foreach (n_stops[i]) begin
      n_stops[i] = 0;
      n_irq_high[i] = 0;
      acc_lo[i] = 1 << 30;
      acc_hi[i] = -(1 << 30);
      acc_list[i] = "";
    end
  endfunction

  local static function string case_name(case_e c);
    case (c)
      CASE_A:  return "A (B error, accept after the chain)";
      CASE_B:  return "B (CTRL.ABORT, accept after the chain)";
      CASE_C0: return "C (sweep, QCH_ACCEPT_AFTER_CHAIN 0)";
      default: return "C (sweep, QCH_ACCEPT_AFTER_CHAIN 1)";
    endcase
  endfunction

  // ------------------------------------------------------------ layers
  local function lsn_chain_seq drain_layer();
    lsn_chain_seq c = new();
    lsn_layer_cfg l = new();
    l.h = $urandom_range(8, 5);
    l.w = $urandom_range(8, 5);
    l.nin = $urandom_range(24, 8);
    l.cpg = l.nin;
    l.kh = 3;
    l.kw = 3;
    l.pad_t = 1;
    l.pad_b = 1;
    l.pad_l = 1;
    l.pad_r = 1;
    l.nout = $urandom_range(32, 16);
    l.np = l.nout;
    l.clog2 = 0;
    l.shift = 7;
    l.relu = 1'b1;
    l.pool = 1'b0;
    l.pool_ceil = 1'b0;
    l.dens_q = 2;
    l.post_randomize();
    c.set_single(l);
    return c;
  endfunction

  local function lsn_chain_seq clean_layer();
    lsn_chain_seq c = new();
    lsn_layer_cfg l = new();
    l.h = 6;
    l.w = 6;
    l.nin = 8;
    l.cpg = 8;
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

  // ------------------------------------------------------------ probes and the controller
  local task automatic count_core();
    forever begin
      @(posedge env.tb_vif.clk_core);
      n_core++;
    end
  endtask

  local task automatic probe_bus();
    forever begin
      @(negedge env.tb_vif.clk_bus);
      n_bus++;
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1) begin
        n_bh++;
        last_b_core = n_core;
        if (env.axi_vif.bresp != 2'b00) n_berr++;
      end
      if (env.axi_vif.wvalid === 1'b1 && env.axi_vif.wready === 1'b1) begin
        n_wh++;
        last_w_bus = n_bus;
      end
      if (env.tb_vif.irq === 1'b1 && !irq_prev && !irq_rise_seen) begin
        irq_rise_seen = 1'b1;
        irq_rise_core = n_core;
      end
      irq_prev = (env.tb_vif.irq === 1'b1);
    end
  endtask

  // The clock gate's enable falls in the time step of the core edge that lowers
  // QACCEPTn; tb_top's gate takes it at the next falling edge of the source.
  local task automatic stopper();
    forever begin
      @(negedge env.tb_vif.qaccept_n);
      if (stop_armed) begin
        env.tb_vif.clk_core_en = 1'b0;
        c_acc = n_core;
        stop_armed = 1'b0;
        stopped = 1'b1;
      end
    end
  endtask

  // One controller sample, on the falling edge of clk_bus.
  local task automatic tick();
    @(negedge env.tb_vif.clk_bus);
    act_s2 = act_s1;
    act_s1 = env.tb_vif.qactive;
  endtask

  local task automatic request();
    stopped = 1'b0;
    stop_armed = 1'b1;
    env.tb_vif.qreq_n = 1'b0;
  endtask

  // Waits for the accept (the clock is then stopped) or a deny.
  local task automatic wait_answer(longint unsigned budget, output ans_e ans);
    ans = ANS_NONE;
    for (longint unsigned t = 0; t < budget; t++) begin
      tick();
      if (stopped) begin
        ans = ANS_ACCEPT;
        return;
      end
      if (env.tb_vif.qdeny === 1'b1) begin
        ans = ANS_DENY;
        return;
      end
    end
  endtask

  local task automatic check_state(string when, int st);
    bit [31:0] v;
    env.apb.rd(LSN_R_STATUS, v);
    if (int'(v[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W]) != st)
      fail($sformatf(
           "%0s: STATUS.QCH_STATE %0d, expected %0d",
           when,
           v[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W],
           st
           ));
  endtask

  local task automatic set_ctrl(bit after_chain, bit abort);
    env.apb.wr(
        LSN_R_CTRL,
        (32'(after_chain) << LSN_F_CTRL_QCH_ACCEPT_AFTER_CHAIN) | (32'(abort) << LSN_F_CTRL_ABORT));
  endtask

  // The stop after an accept: the levels at every sample, then the restart,
  // QREQn high and the exit. go_on is 0 when the block does not leave Q_STOPPED.
  local task automatic stop_phase(string when, int unsigned len, output stop_t s, output bit go_on);
    longint unsigned c0 = c_acc;
    bit e_acc = 1'b0, e_deny = 1'b0, exited = 1'b0;
    bit act_d = 1'b0;  // the controller's clock-enable decision, one sample after act_s2
    s = '{default: 0};
    go_on = 1'b1;
    act_s1 = 1'b0;
    act_s2 = 1'b0;
    if (env.mem.rd_outstanding() != 0 || env.mem.wr_outstanding() != 0)
      fail($sformatf(
           "%0s: accepted with %0d reads and %0d writes outstanding",
           when,
           env.mem.rd_outstanding(),
           env.mem.wr_outstanding()
           ));
    for (int unsigned k = 1; k <= len; k++) begin
      tick();
      s.len = k;
      if (n_core != c0 && !s.ran) begin
        s.ran = 1'b1;
        fail($sformatf("%0s: clk_core ran (%0d edges) after the accept edge", when, n_core - c0));
      end
      if (env.tb_vif.qaccept_n !== 1'b0 && !e_acc) begin
        e_acc = 1'b1;
        fail($sformatf("%0s: QACCEPTn rose while QREQn was low", when));
      end
      if (env.tb_vif.qdeny !== 1'b0 && !e_deny) begin
        e_deny = 1'b1;
        fail($sformatf("%0s: QDENY high while stopped", when));
      end
      if (k == 1) begin
        s.fce = (env.tb_vif.fault_ce === 1'b1);
        s.fue = (env.tb_vif.fault_ue === 1'b1);
      end else if ((env.tb_vif.fault_ce === 1'b1) != s.fce ||
                   (env.tb_vif.fault_ue === 1'b1) != s.fue)
        s.flt_changed = 1'b1;
      if (k == SYNC_SKIP + 1) begin
        s.irq = (env.tb_vif.irq === 1'b1);
        s.irq_ok = 1'b1;
      end else if (k > SYNC_SKIP + 1 && (env.tb_vif.irq === 1'b1) != s.irq) s.irq_changed = 1'b1;
      if (env.tb_vif.qactive !== 1'b0 && !s.qact) begin
        s.qact = 1'b1;
        fail($sformatf(
             "%0s: qactive high in bus cycle %0d of the stop, with no job and no APB transfer",
             when,
             k
             ));
      end
      if (act_d) begin
        s.woke = 1'b1;
        break;
      end
      act_d = act_s2;
    end
    if (!s.irq_ok)
      fail($sformatf(
           "%0s: the stop ended after %0d bus cycles, before irq could be checked", when, s.len));
    if (s.woke) n_woke++;
    // restart, then the exit
    env.tb_vif.clk_core_en = 1'b1;
    tick();
    tick();
    env.tb_vif.qreq_n = 1'b1;
    for (int unsigned t = 0; t < EXIT_WAIT; t++) begin
      tick();
      if (env.tb_vif.qaccept_n === 1'b1) begin
        exited = 1'b1;
        break;
      end
    end
    stopped = 1'b0;
    if (!exited) begin
      fail($sformatf("%0s: QACCEPTn still low %0d bus cycles after QREQn rose", when, EXIT_WAIT));
      go_on = 1'b0;
    end
  endtask

  // The registers after the chain's end (after the restart when the clock was
  // stopped), before any clear, against the levels of the pins: irq_pin,
  // fce and fue. need: IRQ_STATUS bits that must be set; berr_only: ERR_STATUS
  // must be exactly AXI_BERR (else at most AXI_BERR).
  local task automatic check_levels(string when, bit irq_ok, bit irq_pin, bit fce, bit fue,
                                    bit [31:0] need, bit berr_only);
    bit [31:0] ist, est, fst;
    bit exp_irq, exp_ce, exp_ue;
    env.apb.rd(LSN_R_IRQ_STATUS, ist);
    env.apb.rd(LSN_R_ERR_STATUS, est);
    env.apb.rd(LSN_R_FAULT_STATUS, fst);
    exp_irq = |(ist & env.irq_enable);
    exp_ce  = |(est & CE_M);
    exp_ue  = |(est & UE_M);
    $display("[%s] %0s: IRQ_STATUS %02h ERR_STATUS %06h FAULT_STATUS %0h", name, when, ist, est,
             fst);
    $display("[%s]   pins irq %b fault_ce %b fault_ue %b", name, irq_pin, fce, fue);
    if (!ist[LSN_F_IRQ_STATUS_CHAIN_DONE])
      fail($sformatf("%0s: IRQ_STATUS %02h, CHAIN_DONE clear after the chain", when, ist));
    if ((ist & need) != need)
      fail($sformatf("%0s: IRQ_STATUS %02h, expected bits %02h set", when, ist, need));
    if (irq_ok && irq_pin != exp_irq)
      fail($sformatf(
           "%0s: irq %b, but IRQ_STATUS %02h with IRQ_ENABLE %02h",
           when,
           irq_pin,
           ist,
           env.irq_enable
           ));
    if (ist[LSN_F_IRQ_STATUS_FAULT] != (exp_ce || exp_ue))
      fail($sformatf("%0s: IRQ_STATUS %02h with ERR_STATUS %06h (FAULT)", when, ist, est));
    if (berr_only ? (est != BERR) : ((est & ~BERR) != 0))
      fail($sformatf(
           "%0s: ERR_STATUS %06h, expected %0sAXI_BERR", when, est, berr_only ? "" : "at most "));
    if (fce != exp_ce || fue != exp_ue)
      fail($sformatf("%0s: fault_ce %b fault_ue %b, but ERR_STATUS %06h", when, fce, fue, est));
    if (fst[LSN_F_FAULT_STATUS_CE] != fce || fst[LSN_F_FAULT_STATUS_UE] != fue)
      fail($sformatf("%0s: FAULT_STATUS %0h, fault_ce %b fault_ue %b", when, fst, fce, fue));
  endtask

  local task automatic note_stop(case_e cs, string when, stop_t s, bit [31:0] need, bit berr_only);
    int a = int'(longint'(c_acc) - longint'(last_b_core));
    if (s.irq_changed) fail($sformatf("%0s: irq changed while clk_core was stopped", when));
    if (s.flt_changed)
      fail($sformatf("%0s: fault_ce or fault_ue changed while clk_core was stopped", when));
    check_levels({when, ", read after the restart"}, s.irq_ok, s.irq, s.fce, s.fue, need,
                 berr_only);
    check_state({when, ", after the exit"}, ST_RUN);
    n_stops[cs]++;
    if (s.irq_ok && s.irq) n_irq_high[cs]++;
    if (a < acc_lo[cs]) acc_lo[cs] = a;
    if (a > acc_hi[cs]) acc_hi[cs] = a;
    acc_list[cs] = {acc_list[cs], (acc_list[cs] == "") ? "" : " ", $sformatf("%0d", a)};
    $display("[%s] %0s: accept %0d core cycles after the chain's last B", name, when, a);
    $display("[%s]   stop of %0d bus cycles%0s, irq %b", name, s.len,
             s.woke ? " (ended on qactive)" : "", s.irq);
  endtask

  local task automatic clean_chain(bit [39:0] base, string when);
    bit ok;
    env.mem.clear_ranges();
    env.run_chain(clean_layer(), base, ok);
    if (!ok) fail($sformatf("%0s: the following clean chain did not end", when));
    else if (env.last_status[7:0] != LSN_ST_OK)
      fail($sformatf("%0s: the following clean chain: LAST_STATUS %08h", when, env.last_status));
  endtask

  local function int unsigned stop_len(int unsigned i);
    return (i == 0) ? STOP_ISSUE : $urandom_range(STOP_MAX, STOP_MIN);
  endfunction

  // Waits for the first AR of the chain just kicked.
  local task automatic wait_first_ar(longint unsigned n_ar0, string when, output bit ok);
    ok = 1'b0;
    for (int t = 0; t < 100000; t++) begin
      tick();
      if (env.mem.n_ar != n_ar0) begin
        ok = 1'b1;
        return;
      end
    end
    fail($sformatf("%0s: no AR after the doorbell", when));
  endtask

  // ------------------------------------------------------------ case A
  local task automatic case_a(int unsigned i, output bit go_on);
    string when = $sformatf("case A run %0d", i);
    lsn_chain_seq c = drain_layer();
    bit [39:0] base = 40'hA0_0000_0000 + (40'(i) << 28);
    bit [39:0] wlo[$], whi[$], none[$];
    bit [39:0] head;
    bit [ 1:0] resp = ($urandom_range(1, 0) == 1) ? RESP_DECERR : RESP_SLVERR;
    int unsigned nbytes, n16;
    longint unsigned n_ar0;
    ans_e ans;
    stop_t s;
    bit ok;
    go_on = 1'b1;
    env.mem.rd_latency = $urandom_range(60, 10);
    env.mem.wr_latency = $urandom_range(30, 2);
    env.mem.p_rvalid = 85;
    env.mem.p_bvalid = 100;
    env.load_chain(c, base);
    head = env.bld.head;
    env.sb.predict(env.snapshot(), head);
    nbytes = env.sb.res[0].passes[0].bytes.size();
    n16 = (nbytes + 15) / 16;
    wlo.push_back(env.sb.res[0].passes[0].addr + 40'(16 * $urandom_range(n16 - 1, 0)));
    whi.push_back(wlo[0] + 40'd16);
    env.mem.add_wr_err(wlo[0], whi[0], resp);
    $display("[%s] %0s: %0s; %0s on the burst holding %010h (output %0d bytes)", name, when,
             c.sprint(), (resp == RESP_SLVERR) ? "SLVERR" : "DECERR", wlo[0], nbytes);
    env.sb.predict(env.snapshot(none, none, wlo, whi), head);
    env.mem.wr_log.delete();
    set_ctrl(1'b1, 1'b0);
    n_ar0 = env.mem.n_ar;
    env.kick(head);
    wait_first_ar(n_ar0, when, ok);
    if (!ok) begin
      go_on = 1'b0;
      return;
    end
    request();
    check_state({when, ", QREQn low"}, ST_PEND);
    wait_answer(lsn_env::chain_budget(c), ans);
    if (ans != ANS_ACCEPT) begin
      fail($sformatf(
           "%0s: %0s",
           when,
           (ans == ANS_DENY) ? "QDENY with QCH_ACCEPT_AFTER_CHAIN 1" : "no accept after the chain"
           ));
      go_on = 1'b0;
      return;
    end
    stop_phase(when, stop_len(i), s, go_on);
    if (!go_on) return;
    note_stop(CASE_A, when, s, IRQ_C | IRQ_A | IRQ_E | IRQ_F, 1'b1);
    env.read_last();
    if (env.last_status != {c.layers[0].tag, 8'h00, LSN_ST_FAULT})
      fail($sformatf("%0s: LAST_STATUS %08h, expected code FAULT", when, env.last_status));
    env.check_chain();
    env.clear_status();
    clean_chain(40'hAF_0000_0000 + (40'(i) << 24), when);
  endtask

  // ------------------------------------------------------------ case B
  local task automatic case_b(int unsigned i, output bit go_on);
    string when = $sformatf("case B run %0d", i);
    lsn_chain_seq c = drain_layer();
    bit [39:0] base = 40'hB0_0000_0000 + (40'(i) << 28);
    bit [39:0] head, olo, ohi;
    bit [31:0] wb_before;
    int unsigned beats, k;
    longint unsigned n_ar0, b0, e0, w_last, t0;
    ans_e  ans;
    stop_t s;
    bit ok, trig;
    go_on = 1'b1;
    env.mem.rd_latency = $urandom_range(60, 10);
    env.mem.wr_latency = $urandom_range(30, 2);
    env.mem.p_rvalid = 85;
    env.load_chain(c, base);
    head = env.bld.head;
    olo = env.bld.out_base[0];
    ohi = olo + 40'(env.bld.out_stride[0] * env.bld.npass[0]);
    wb_before = env.mem.read32(head + 40'(LSN_DO_WB_STATUS));
    env.sb.predict(env.snapshot(), head);
    beats = (env.sb.res[0].passes[0].bytes.size() + LSN_AXI_DW / 8 - 1) / (LSN_AXI_DW / 8);
    k = $urandom_range((beats > 3) ? beats / 2 : 1, 1);
    env.mem.add_wr_err(olo, ohi, RESP_SLVERR);
    env.mem.add_wr_withhold(olo, ohi);
    env.mem.wr_log.delete();
    $display("[%s] %0s: %0s; CTRL.ABORT at a W handshake from the %0dth of %0d output beats", name,
             when, c.sprint(), k, beats);
    set_ctrl(1'b1, 1'b0);
    n_ar0 = env.mem.n_ar;
    env.kick(head);
    wait_first_ar(n_ar0, when, ok);
    if (!ok) begin
      go_on = 1'b0;
      return;
    end
    request();
    check_state({when, ", QREQn low"}, ST_PEND);
    // the abort at a W handshake with W data still to come
    w_last = n_wh;
    trig   = 1'b0;
    for (longint unsigned t = 0; t < lsn_env::chain_budget(c); t++) begin
      tick();
      if (env.axi_vif.wvalid === 1'b1 && env.axi_vif.wready === 1'b1 &&
          env.axi_vif.wlast !== 1'b1 && n_wh - w_last + 1 >= longint'(k)) begin
        trig = 1'b1;
        break;
      end
      if (stopped || env.tb_vif.qdeny === 1'b1) break;
    end
    if (!trig) begin
      fail($sformatf("%0s: no W handshake with W data to come (or an answer before the abort)", when
           ));
      go_on = 1'b0;
      return;
    end
    set_ctrl(1'b1, 1'b1);
    // W quiet: the drain has completed its bursts' W beats; then every B may answer
    t0 = n_bus;
    while (n_bus - last_w_bus < W_QUIET && n_bus - t0 < 100000) tick();
    b0 = n_bh;
    e0 = n_berr;
    env.mem.release_wr_withhold();
    wait_answer(lsn_env::chain_budget(c), ans);
    if (ans != ANS_ACCEPT) begin
      fail($sformatf(
           "%0s: %0s",
           when,
           (ans == ANS_DENY) ? "QDENY with QCH_ACCEPT_AFTER_CHAIN 1" : "no accept after the abort"
           ));
      go_on = 1'b0;
      return;
    end
    $display("[%s] %0s: B responses after the abort: %0d SLVERR, %0d OKAY", name, when,
             n_berr - e0, (n_bh - b0) - (n_berr - e0));
    stop_phase(when, stop_len(i), s, go_on);
    if (!go_on) return;
    note_stop(CASE_B, when, s, IRQ_C | IRQ_A | IRQ_E, 1'b0);
    env.read_last();
    if (env.last_status != {c.layers[0].tag, 8'h00, LSN_ST_ABORTED})
      fail($sformatf("%0s: LAST_STATUS %08h, expected code ABORTED", when, env.last_status));
    if (env.last_desc != head)
      fail($sformatf("%0s: LAST_DESC %010h, expected %010h", when, env.last_desc, head));
    if (env.mem.read32(head + 40'(LSN_DO_WB_STATUS)) != wb_before)
      fail($sformatf("%0s: the aborted layer wrote its status back", when));
    foreach (env.mem.wr_log[j])
      if (env.mem.wr_log[j].lo < olo || env.mem.wr_log[j].hi > ohi)
        fail($sformatf(
             "%0s: bytes [%010h, %010h) written outside the output region",
             when,
             env.mem.wr_log[j].lo,
             env.mem.wr_log[j].hi
             ));
    env.mem.wr_log.delete();
    env.clear_status();
    clean_chain(40'hBF_0000_0000 + (40'(i) << 24), when);
  endtask

  // ------------------------------------------------------------ case C
  // The sweep's layer: drawn as the others, with an output of at most MAX_BURSTS
  // bursts, so that the write DMA can issue all of them with their B responses
  // withheld. nbytes: the model's output bytes.
  local task automatic sweep_layer(output lsn_chain_seq c, output int unsigned nbytes,
                                   output bit ok);
    int unsigned beats;
    ok = 1'b0;
    for (int t = 0; t < 20 && !ok; t++) begin
      c = drain_layer();
      env.bld.build(c, 40'hC8_0000_0000);
      foreach (env.bld.img.m[a]) env.mem.m[a] = env.bld.img.m[a];
      env.sb.predict(env.snapshot(), env.bld.head);
      nbytes = env.sb.res[0].passes[0].bytes.size();
      beats = (nbytes + BB - 1) / BB;
      ok = (beats + LSN_BURST_MAX - 1) / LSN_BURST_MAX <= MAX_BURSTS;
    end
    if (!ok) fail($sformatf("no sweep layer with at most %0d output bursts drawn", MAX_BURSTS));
  endtask

  // One run of a sweep: the chain runs with its output B responses withheld
  // (the last one SLVERR) until all its output beats are on the bus; the B
  // responses are released and QREQn falls plan core cycles later. fall: core
  // edges at the fall; b_rel: core cycles from the release to the chain's last B;
  // e_rel: from the release to irq seen high (e_ok: seen with clk_core running
  // throughout).
  local task automatic sweep_run(lsn_chain_seq c, int unsigned nbytes, bit [39:0] base, bit aac,
                                 int plan, int unsigned idx, output longint unsigned fall,
                                 output ans_e ans, output int b_rel, output int e_rel,
                                 output bit e_ok, output bit go_on);
    case_e cs = aac ? CASE_C1 : CASE_C0;
    string when = $sformatf("sweep %0b run %0d", aac, idx);
    bit [39:0] head, olo, ohi;
    bit [39:0] wlo[$], whi[$], none[$];
    int unsigned beats = (nbytes + BB - 1) / BB;
    int unsigned last16 = 16 * ((nbytes + 15) / 16 - 1);
    longint unsigned c_rel, t0, w0, budget = lsn_env::chain_budget(c);
    bit irq_at_fall;
    stop_t s;
    bit ok;
    go_on = 1'b1;
    fall  = 0;
    b_rel = 0;
    e_rel = 0;
    e_ok  = 1'b0;
    ans   = ANS_NONE;
    env.mem.clear_ranges();
    env.load_chain(c, base);
    head = env.bld.head;
    olo  = env.bld.out_base[0];
    ohi  = olo + 40'(env.bld.out_stride[0] * env.bld.npass[0]);
    wlo.push_back(olo + 40'(last16));
    whi.push_back(wlo[0] + 40'd16);
    env.mem.add_wr_err(wlo[0], whi[0], RESP_SLVERR);
    env.mem.add_wr_withhold(olo, ohi);
    env.sb.predict(env.snapshot(none, none, wlo, whi), head);
    env.mem.wr_log.delete();
    set_ctrl(aac, 1'b0);
    w0 = n_wh;
    env.kick(head);
    // every output beat on the bus, the B responses withheld
    t0 = n_bus;
    ok = 1'b0;
    while (n_bus - t0 < budget) begin
      tick();
      if (env.tb_vif.irq === 1'b1) break;
      if (n_wh - w0 >= longint'(beats) && n_bus - last_w_bus >= W_QUIET &&
          env.mem.wr_withheld() != 0) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) begin
      fail($sformatf("%0s: the chain did not stall on its withheld B responses", when));
      go_on = 1'b0;
      return;
    end
    irq_rise_seen = 1'b0;
    env.mem.release_wr_withhold();
    c_rel = n_core;
    if (plan < 1) plan = 1;
    while (n_core < c_rel + longint'(plan)) @(negedge env.tb_vif.clk_core);
    irq_at_fall = (env.tb_vif.irq === 1'b1);
    request();
    fall = n_core;
    wait_answer(budget, ans);
    if (ans == ANS_NONE) begin
      fail($sformatf("%0s: no answer to QREQn", when));
      go_on = 1'b0;
      return;
    end
    if (ans == ANS_ACCEPT) begin
      if (c_acc <= last_b_core)
        fail($sformatf("%0s: the accept came before the chain's last B", when));
      e_ok = irq_rise_seen && irq_rise_core < c_acc;
      stop_phase(when, stop_len(idx % 2), s, go_on);
      if (!go_on) return;
      note_stop(cs, when, s, IRQ_C | IRQ_A | IRQ_E | IRQ_F, 1'b1);
    end else begin
      bit ok2 = 1'b0;
      stop_armed = 1'b0;
      env.tb_vif.qreq_n = 1'b1;
      for (int unsigned t = 0; t < EXIT_WAIT; t++) begin
        tick();
        if (env.tb_vif.qdeny === 1'b0) begin
          ok2 = 1'b1;
          break;
        end
      end
      if (!ok2) fail($sformatf("%0s: QDENY still high after QREQn rose", when));
      if (aac) fail($sformatf("%0s: QDENY with QCH_ACCEPT_AFTER_CHAIN 1", when));
      if (irq_at_fall) fail($sformatf("%0s: QDENY to a request made with irq high", when));
      env.wait_irq(budget, ok);
      if (!ok) begin
        fail($sformatf("%0s: no interrupt after the deny", when));
        go_on = 1'b0;
        return;
      end
      env.wait_idle(500, ok);
      e_ok = irq_rise_seen;
      check_levels({when, ", deny, clock running"}, 1'b1, env.tb_vif.irq === 1'b1,
                   env.tb_vif.fault_ce === 1'b1, env.tb_vif.fault_ue === 1'b1,
                   IRQ_C | IRQ_A | IRQ_E | IRQ_F, 1'b1);
    end
    b_rel = int'(longint'(last_b_core) - longint'(c_rel));
    e_rel = int'(longint'(irq_rise_core) - longint'(c_rel));
    env.read_last();
    if (env.last_status != {c.layers[0].tag, 8'h00, LSN_ST_FAULT})
      fail($sformatf("%0s: LAST_STATUS %08h, expected code FAULT", when, env.last_status));
    env.check_chain();
    env.clear_status();
  endtask

  // A sweep: a calibration run (QREQn CALIB core cycles after the release)
  // gives d_int, the core cycles from the chain's last B to irq high with the
  // clock running; then QREQn falls at offsets from SWEEP_LO to SWEEP_HI core
  // cycles from that point (the last B of each run plus d_int), each run planned
  // from the mean release-to-last-B time of the runs so far and its offset measured, until
  // every offset has had a response.
  local task automatic sweep(bit aac, output bit go_on);
    lsn_chain_seq c;
    int unsigned nbytes;
    bit [39:0] base = 40'hC0_0000_0000 + (40'(aac) << 32);
    int n_acc[int];
    int n_deny[int];
    int tries[int];
    int d_int, b_rel, e_rel, tgt, n_off, m, plan, k;
    longint b_sum;
    longint unsigned fall;
    bit e_ok, ok;
    int unsigned runs = 0;
    int unsigned max_runs = 3 * (SWEEP_HI - SWEEP_LO + 1) + 8;
    ans_e ans;
    string tab = "";
    go_on              = 1'b1;
    env.mem.rd_latency = 20;
    env.mem.rd_jitter  = 0;
    env.mem.wr_latency = 4;
    env.mem.p_rvalid   = 100;
    env.mem.p_bvalid   = 100;
    env.mem.wr_ooo     = 1'b0;
    sweep_layer(c, nbytes, ok);
    if (!ok) begin
      go_on = 1'b0;
      return;
    end
    $display("[%s] sweep %0b: %0s", name, aac, c.sprint());
    sweep_run(c, nbytes, base, aac, CALIB, runs++, fall, ans, b_rel, e_rel, e_ok, go_on);
    if (!go_on) return;
    if (!e_ok || ans != ANS_ACCEPT) begin
      fail($sformatf("sweep %0b: the calibration run saw no irq before its accept", aac));
      go_on = 1'b0;
      return;
    end
    d_int = e_rel - b_rel;
    b_sum = b_rel;
    $display("[%s] sweep %0b: irq high %0d core cycles after the chain's last B", name, aac, d_int);
    while (runs < max_runs) begin
      tgt = SWEEP_HI + 1;
      for (int o = SWEEP_LO; o <= SWEEP_HI; o++)
      if (!n_acc.exists(o) && !n_deny.exists(o)) begin
        tgt = o;
        break;
      end
      if (tgt > SWEEP_HI) break;
      // a target missed before is tried again one or two cycles off: the clocks'
      // phase at the release repeats from run to run, so the same plan would
      // measure the same offset again
      k = tries.exists(tgt) ? tries[tgt] : 0;
      tries[tgt] = k + 1;
      plan = (b_sum + longint'(runs / 2)) / longint'(runs) + d_int + tgt + DITHER[k%5];
      sweep_run(c, nbytes, base, aac, plan, runs++, fall, ans, b_rel, e_rel, e_ok, go_on);
      if (!go_on) return;
      b_sum += b_rel;
      m = int'(longint'(fall) - longint'(last_b_core)) - d_int;
      $display("[%s] sweep %0b: QREQn %0d core cycles from irq high: %0s", name, aac, m,
               (ans == ANS_ACCEPT) ? "accept" : "deny");
      if (ans == ANS_ACCEPT) n_acc[m] = n_acc.exists(m) ? n_acc[m] + 1 : 1;
      else n_deny[m] = n_deny.exists(m) ? n_deny[m] + 1 : 1;
    end
    n_off = 0;
    for (int o = SWEEP_LO; o <= SWEEP_HI; o++) begin
      string r = "-";
      if (!n_acc.exists(o) && !n_deny.exists(o))
        fail($sformatf("sweep %0b: no response at offset %0d after %0d runs", aac, o, runs));
      if (n_acc.exists(o)) n_off++;
      if (n_acc.exists(o) && n_deny.exists(o)) r = "accept/deny";
      else if (n_acc.exists(o)) r = "accept";
      else if (n_deny.exists(o)) r = "deny";
      tab = {tab, $sformatf(" %0d:%0s", o, r)};
    end
    $display("[%s] sweep %0b: %0d runs; response by offset from irq high:%0s", name, aac, runs,
             tab);
    if (n_off < MIN_OFFSETS)
      fail($sformatf(
           "sweep %0b: accepts at %0d offsets, at least %0d required", aac, n_off, MIN_OFFSETS));
    env.mem.wr_ooo   = 1'b1;
    env.mem.p_rvalid = 85;
    clean_chain(40'hCF_0000_0000 + (40'(aac) << 24), $sformatf("sweep %0b", aac));
  endtask

  // ------------------------------------------------------------ run
  task run();
    bit go_on;
    env.start();
    env.init();
    env.irq_enable = IRQ_C;
    env.apb.wr(LSN_R_IRQ_ENABLE, env.irq_enable);
    fork
      count_core();
      probe_bus();
      stopper();
    join_none
    for (int unsigned i = 0; i < N_AB; i++) begin
      case_a(i, go_on);
      if (!go_on) break;
    end
    if (go_on)
      for (int unsigned i = 0; i < N_AB; i++) begin
        case_b(i, go_on);
        if (!go_on) break;
      end
    if (go_on) sweep(1'b0, go_on);
    if (go_on) sweep(1'b1, go_on);
    for (int cs = 0; cs < N_CASES; cs++) begin
      $display("[%s] case %0s: %0d stops, %0d with irq high", name, case_name(case_e'(cs)),
               n_stops[cs], n_irq_high[cs]);
      if (n_stops[cs] != 0)
        $display(
            "[%s]   accept %0d..%0d core cycles after the chain's last B (%0s)",
            name,
            acc_lo[cs],
            acc_hi[cs],
            acc_list[cs]
        );
    end
    $display("[%s] %0d stops ended on qactive", name, n_woke);
    if (n_stops[CASE_A] < MIN_AB || n_stops[CASE_B] < MIN_AB)
      fail($sformatf(
           "%0d stops in case A and %0d in case B, at least %0d each required",
           n_stops[CASE_A],
           n_stops[CASE_B],
           MIN_AB
           ));
  endtask
endclass
