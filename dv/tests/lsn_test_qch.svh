// ----------------------------------------------------------------------------
// lsn_test_qch: the AMBA Q-channel at the top level (Q-channel page;
// integration page, Q-channel; architecture section 10), through the pins
// qreq_n, qaccept_n, qdeny and qactive of lsn_tb_if and the registers.
// A Q-channel answer (accept or deny) must come within QCH_WAIT core cycles
// of qreq_n falling (two-flop synchronizer and the one-cycle decision), the
// exit likewise after qreq_n rises.
//   1. After reset (qreq_n high): qaccept_n high, qdeny low, QCH_STATE run.
//   2. Accept when idle, with CTRL.QCH_ACCEPT_AFTER_CHAIN 0 and then 1:
//      qaccept_n falls, qdeny stays low, QCH_STATE stopped. While stopped:
//      qactive low with no APB transfer and no work; an APB read raises
//      qactive during the transfer and qactive falls after it; the exit on
//      qreq_n high raises qaccept_n, QCH_STATE run.
//   3. No AXI request while accepted: stopped as in 2, a chain is queued by
//      DOORBELL: qactive high, STATUS JOB_COUNT 1, and no AR or AW for 2,000
//      bus cycles; the exit (qreq_n high) then starts the chain, which runs
//      and is checked by the scoreboard.
//   4. Deny while a chain runs (QCH_ACCEPT_AFTER_CHAIN 0): qreq_n falls once
//      the chain reads; qdeny rises, qaccept_n stays high while qreq_n is low
//      (1,000 bus cycles), the chain goes on reading; qreq_n high lowers
//      qdeny; the chain ends and is checked.
//   5. Accept after a chain (QCH_ACCEPT_AFTER_CHAIN 1): qreq_n falls while
//      chain A reads and a second head B is queued: no deny, QCH_STATE
//      pending and qaccept_n high while A runs; qaccept_n falls only once A
//      has ended (its write-back written, nothing outstanding on the bus),
//      B does not start while accepted (no AR or AW for 2,000 bus cycles);
//      A's outputs are checked; the exit starts B, which runs and is
//      checked.
// ----------------------------------------------------------------------------
class lsn_test_qch extends lsn_test_base;
  localparam int unsigned QCH_WAIT = 16;  // core cycles
  localparam int unsigned ST_RUN = 0;
  localparam int unsigned ST_PEND = 1;
  localparam int unsigned ST_STOPPED = 2;
  localparam int unsigned ST_DENIED = 3;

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

  // Waits up to n core cycles for the pin to take the value; 0 on a time-out.
  local task automatic wait_pin(string pin, bit val, int unsigned n, output bit ok);
    ok = 1'b0;
    for (int unsigned i = 0; i < n; i++) begin
      @(posedge env.tb_vif.clk_core);
      if ((pin == "qaccept_n" ? env.tb_vif.qaccept_n : env.tb_vif.qdeny) === val) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  local task automatic check_state(string when, int unsigned st);
    bit [31:0] v;
    env.apb.rd(LSN_R_STATUS, v);
    if (v[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W] != st)
      fail($sformatf(
           "%0s: STATUS.QCH_STATE %0d, expected %0d",
           when,
           v[LSN_F_STATUS_QCH_STATE+:LSN_F_STATUS_QCH_STATE_W],
           st
           ));
  endtask

  local task automatic set_choice(bit after_chain);
    env.apb.wr(LSN_R_CTRL, 32'(after_chain) << LSN_F_CTRL_QCH_ACCEPT_AFTER_CHAIN);
  endtask

  // qreq_n low with the block idle: accept, no deny.
  local task automatic enter_stopped(string when);
    bit ok;
    @(posedge env.tb_vif.clk_bus);
    env.tb_vif.qreq_n = 1'b0;
    fork
      begin
        wait_pin("qaccept_n", 1'b0, QCH_WAIT, ok);
        if (!ok) fail($sformatf("%0s: no accept within %0d core cycles", when, QCH_WAIT));
      end
      begin
        repeat (QCH_WAIT + 4) begin
          @(posedge env.tb_vif.clk_core);
          if (env.tb_vif.qdeny !== 1'b0) fail($sformatf("%0s: qdeny high on an idle block", when));
        end
      end
    join
  endtask

  local task automatic exit_stopped(string when);
    bit ok;
    @(posedge env.tb_vif.clk_bus);
    env.tb_vif.qreq_n = 1'b1;
    wait_pin("qaccept_n", 1'b1, QCH_WAIT, ok);
    if (!ok) fail($sformatf("%0s: qaccept_n still low %0d core cycles after qreq_n rose", when,
                            QCH_WAIT));
  endtask

  // No AR and no AW for n bus cycles, and the accept held.
  local task automatic quiet(string when, int unsigned n);
    longint unsigned ar = env.mem.n_ar, aw = env.mem.n_aw;
    for (int unsigned i = 0; i < n; i++) begin
      @(posedge env.tb_vif.clk_bus);
      if (env.tb_vif.qaccept_n !== 1'b0) begin
        fail($sformatf("%0s: qaccept_n rose while qreq_n was low", when));
        break;
      end
    end
    if (env.mem.n_ar != ar || env.mem.n_aw != aw)
      fail($sformatf("%0s: %0d AR and %0d AW while accepted", when, env.mem.n_ar - ar,
                     env.mem.n_aw - aw));
  endtask

  local task automatic idle_accept(bit after_chain);
    string when = $sformatf("idle accept, QCH_ACCEPT_AFTER_CHAIN %0b", after_chain);
    bit seen = 1'b0;
    bit [31:0] v;
    set_choice(after_chain);
    env.bus_cycles(20);
    enter_stopped(when);
    check_state(when, ST_STOPPED);
    env.bus_cycles(40);
    repeat (200) begin
      @(posedge env.tb_vif.clk_core);
      if (env.tb_vif.qactive !== 1'b0) seen = 1'b1;
    end
    if (seen) fail($sformatf("%0s: qactive high while stopped with no work and no APB", when));
    seen = 1'b0;
    fork
      env.apb.rd(LSN_R_ID, v);
      begin
        repeat (200) begin
          @(posedge env.tb_vif.clk_core);
          if (env.tb_vif.qactive === 1'b1) seen = 1'b1;
        end
      end
    join
    if (!seen) fail($sformatf("%0s: qactive stayed low during an APB read", when));
    if (env.tb_vif.qactive !== 1'b0)
      fail($sformatf("%0s: qactive still high 200 core cycles after the APB read", when));
    if (env.tb_vif.qaccept_n !== 1'b0) fail($sformatf("%0s: the APB read ended the accept", when));
    exit_stopped(when);
    check_state({when, ", after the exit"}, ST_RUN);
  endtask

  local task automatic run_checked(lsn_chain_seq c, bit [39:0] base, string when);
    bit ok;
    env.load_chain(c, base);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    env.finish_chain(lsn_env::chain_budget(c), ok);
    if (!ok) fail($sformatf("%0s: the chain did not end", when));
    else begin
      env.check_chain();
      if (env.last_status[7:0] != LSN_ST_OK)
        fail($sformatf("%0s: LAST_STATUS %08h", when, env.last_status));
    end
  endtask

  local task automatic wait_reading(string when);
    longint unsigned n0 = env.mem.n_r;
    for (int t = 0; t < 100000 && env.mem.n_r < n0 + 8; t++) @(posedge env.tb_vif.clk_bus);
    if (env.mem.n_r < n0 + 8) fail($sformatf("%0s: the chain does not read", when));
  endtask

  task run();
    bit ok;
    bit [31:0] v;
    lsn_chain_seq ca, cb;
    lsn_mem_builder bb;
    longint unsigned n_r0;
    env.start();
    env.init();
    env.mem.rd_latency = 40;
    env.mem.p_rvalid   = 85;
    // ---------------------------------------------------------- 1. reset
    if (env.tb_vif.qaccept_n !== 1'b1 || env.tb_vif.qdeny !== 1'b0)
      fail($sformatf("after reset: qaccept_n %b qdeny %b, expected 1 and 0", env.tb_vif.qaccept_n,
                     env.tb_vif.qdeny));
    check_state("after reset", ST_RUN);
    // ---------------------------------------------------------- 2. idle accept
    idle_accept(1'b0);
    idle_accept(1'b1);
    // ---------------------------------------------------------- 3. no AXI while accepted
    set_choice(1'b0);
    ca = small_layer(8);
    env.load_chain(ca, 40'h81_0000_0000);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    env.bus_cycles(20);
    enter_stopped("job while accepted");
    env.kick(env.bld.head);
    env.bus_cycles(40);
    if (env.tb_vif.qactive !== 1'b1) fail("job while accepted: qactive low with a job queued");
    env.apb.rd(LSN_R_STATUS, v);
    if (v[LSN_F_STATUS_JOB_COUNT+:LSN_F_STATUS_JOB_COUNT_W] != 1)
      fail($sformatf("job while accepted: STATUS %08h, JOB_COUNT not 1", v));
    quiet("job while accepted", 2000);
    if (env.tb_vif.qactive !== 1'b1) fail("job while accepted: qactive fell with a job queued");
    exit_stopped("job while accepted");
    env.finish_chain(lsn_env::chain_budget(ca), ok);
    if (!ok) fail("job while accepted: the chain did not end after the exit");
    else begin
      env.check_chain();
      if (env.last_status[7:0] != LSN_ST_OK)
        fail($sformatf("job while accepted: LAST_STATUS %08h", env.last_status));
    end
    // ---------------------------------------------------------- 4. deny while running
    ca = small_layer(16);
    env.load_chain(ca, 40'h82_0000_0000);
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    wait_reading("deny");
    @(posedge env.tb_vif.clk_bus);
    env.tb_vif.qreq_n = 1'b0;
    wait_pin("qdeny", 1'b1, QCH_WAIT, ok);
    if (!ok) fail($sformatf("deny: no qdeny within %0d core cycles while a chain runs", QCH_WAIT));
    n_r0 = env.mem.n_r;
    for (int i = 0; i < 1000; i++) begin
      @(posedge env.tb_vif.clk_bus);
      if (env.tb_vif.qaccept_n !== 1'b1) begin
        fail("deny: qaccept_n fell while a chain runs");
        break;
      end
      if (env.tb_vif.qdeny !== 1'b1 && env.tb_vif.irq !== 1'b1) begin
        fail("deny: qdeny fell while qreq_n is low");
        break;
      end
    end
    if (env.mem.n_r == n_r0 && env.tb_vif.irq !== 1'b1)
      fail("deny: the chain stopped reading while denied");
    check_state("deny", ST_DENIED);
    @(posedge env.tb_vif.clk_bus);
    env.tb_vif.qreq_n = 1'b1;
    wait_pin("qdeny", 1'b0, QCH_WAIT, ok);
    if (!ok) fail("deny: qdeny still high after qreq_n rose");
    env.finish_chain(lsn_env::chain_budget(ca), ok);
    if (!ok) fail("deny: the chain did not end");
    else begin
      env.check_chain();
      if (env.last_status[7:0] != LSN_ST_OK)
        fail($sformatf("deny: LAST_STATUS %08h", env.last_status));
    end
    check_state("deny, after the chain", ST_RUN);
    // ---------------------------------------------------------- 5. accept after the chain
    set_choice(1'b1);
    ca = small_layer(16);
    cb = small_layer(8);
    env.load_chain(ca, 40'h83_0000_0000);
    bb = new();
    bb.build(cb, 40'h84_0000_0000);
    foreach (bb.img.m[a]) env.mem.m[a] = bb.img.m[a];
    env.sb.predict(env.snapshot(), env.bld.head);
    env.mem.wr_log.delete();
    env.kick(env.bld.head);
    wait_reading("accept after the chain");
    @(posedge env.tb_vif.clk_bus);
    env.tb_vif.qreq_n = 1'b0;
    env.kick(bb.head);
    check_state("accept after the chain, chain A running", ST_PEND);
    ok = 1'b0;
    for (int t = 0; t < 400000; t++) begin
      @(posedge env.tb_vif.clk_core);
      if (env.tb_vif.qdeny !== 1'b0) begin
        fail("accept after the chain: qdeny high");
        break;
      end
      if (env.tb_vif.qaccept_n === 1'b0) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) fail("accept after the chain: no accept after chain A");
    else begin
      if (env.mem.rd_outstanding() != 0 || env.mem.wr_outstanding() != 0)
        fail($sformatf(
             "accept after the chain: accepted with %0d reads and %0d writes outstanding",
             env.mem.rd_outstanding(),
             env.mem.wr_outstanding()
             ));
      if (env.mem.read32(env.bld.head + 40'(LSN_DO_WB_STATUS)) != {ca.layers[0].tag, 8'h00,
                                                                   LSN_ST_OK})
        fail("accept after the chain: accepted before chain A wrote its status back");
    end
    quiet("accept after the chain, head B queued", 2000);
    check_state("accept after the chain, accepted", ST_STOPPED);
    // chain A ended: its interrupt, LAST_*, outputs
    env.wait_irq(1000, ok);
    if (!ok) fail("accept after the chain: no interrupt for chain A");
    env.read_last();
    env.clear_status();
    env.check_chain();
    if (env.last_status[7:0] != LSN_ST_OK)
      fail($sformatf("accept after the chain: chain A LAST_STATUS %08h", env.last_status));
    env.apb.rd(LSN_R_STATUS, v);
    if (v[LSN_F_STATUS_JOB_COUNT+:LSN_F_STATUS_JOB_COUNT_W] != 1)
      fail($sformatf("accept after the chain: STATUS %08h, head B not queued", v));
    // the exit starts chain B
    env.sb.predict(env.snapshot(), bb.head);
    env.mem.wr_log.delete();
    exit_stopped("accept after the chain");
    env.t_kick = env.mem.cyc;
    env.finish_chain(lsn_env::chain_budget(cb), ok);
    if (!ok) fail("accept after the chain: chain B did not end after the exit");
    else begin
      env.check_chain();
      if (env.last_status[7:0] != LSN_ST_OK)
        fail($sformatf("accept after the chain: chain B LAST_STATUS %08h", env.last_status));
    end
    set_choice(1'b0);
  endtask
endclass
