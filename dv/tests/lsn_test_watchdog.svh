// ----------------------------------------------------------------------------
// lsn_test_watchdog: a layer progress watchdog fire mid-layer with reads
// outstanding, then an immediate restart (requirements, corner cases;
// safety page, Watchdog; architecture section 9; seq page, errors, abort
// and drain). WATCHDOG_LIMIT = 2,000 core cycles, AXI_TIMEOUT = 0x100000
// (the response time-out cannot come first), DRAIN_LIMIT = 100,000,
// IRQ_ENABLE without FAULT (the interrupt marks the end of the drain).
//   The held layer of lsn_test_drain_base runs with one read response
//   withheld (16 bytes at three quarters of its input stream): the input
//   stops, the units run dry and no unit moves data. Expected: fault_ue
//   rises at least WATCHDOG_LIMIT core cycles after the last R beat and
//   within WATCHDOG_LIMIT + 20,000; at that moment the withheld read (at
//   least) is outstanding; ERR_STATUS exactly WATCHDOG; ERR_FIRST source
//   WATCHDOG with the layer's tag and VALID; ERR_FIRST_ADDR 0. While the
//   read stays withheld (2,000 bus cycles) the block drains: no interrupt,
//   STATUS BUSY set and IDLE clear, no AR or AW from 100 bus cycles after
//   the fault on. Then the agent answers; expected: the interrupt, IRQ_STATUS
//   exactly CHAIN_DONE, ABORT_DONE, ERROR and FAULT, LAST_STATUS code FAULT
//   with the layer's tag, LAST_DESC the layer, no write-back, STATUS idle,
//   nothing outstanding, fault_ue held until ERR_STATUS is cleared.
//   At once, without a reset and with the watchdog still armed at 2,000
//   cycles, the directed layer runs and is checked by the scoreboard, then a
//   random chain; neither may raise the watchdog.
// ----------------------------------------------------------------------------
class lsn_test_watchdog extends lsn_test_drain_base;
  localparam int unsigned WD_LIMIT = 2000;  // core cycles
  localparam int unsigned AXI_TMO = 32'h0010_0000;
  localparam int unsigned DRAIN_LIM = 100000;
  localparam int unsigned HOLD = 2000;  // bus cycles from the fault to the answer

  longint unsigned c_last_r;  // core cycle of the last R handshake seen

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  task automatic watch_r();
    fork
      begin
        longint unsigned n = 0;
        forever begin
          @(posedge env.tb_vif.clk_core);
          if (env.mem.n_r != n) begin
            n = env.mem.n_r;
            c_last_r = core_cyc;
          end
        end
      end
    join_none
  endtask

  task run();
    bit ok;
    bit [31:0] v, lo, hi;
    longint unsigned c_fault, c_rel, c_irq;
    int unsigned rd_out;
    lsn_chain_seq rch;
    env.start();
    count_core();
    watch_r();
    env.init();
    env.apb.wr(LSN_R_IRQ_ENABLE, IRQ_END);
    env.apb.wr(LSN_R_WATCHDOG_LIMIT, WD_LIMIT);
    env.apb.wr(LSN_R_AXI_TIMEOUT, AXI_TMO);
    env.apb.wr(LSN_R_DRAIN_LIMIT, DRAIN_LIM);
    env.apb.rd(LSN_R_WATCHDOG_LIMIT, v);
    if (v != WD_LIMIT) fail($sformatf("WATCHDOG_LIMIT reads %08h after a write of %0d", v, WD_LIMIT));
    env.mem.rd_latency = 40;
    env.mem.p_rvalid   = 90;
    hold_and_start(1'b0, 40'h71_0000_0000, ok);
    if (!ok) return;
    // ---------------------------------------------------------- the fire
    ok = 1'b0;
    for (int t = 0; t < 400000; t++) begin
      @(posedge env.tb_vif.clk_core);
      if (env.tb_vif.fault_ue === 1'b1) begin
        ok = 1'b1;
        break;
      end
      if (env.tb_vif.irq === 1'b1) break;
    end
    c_fault = core_cyc;
    rd_out  = env.mem.rd_outstanding();
    if (!ok) begin
      fail("no fault_ue: the watchdog did not fire while the input was withheld");
      return;
    end
    $display("[%s] fault_ue at core cycle %0d: %0d cycles after the last R beat, %0d reads outstanding",
             name, c_fault, c_fault - c_last_r, rd_out);
    if (c_fault - c_last_r < WD_LIMIT)
      fail($sformatf(
           "fault_ue %0d core cycles after the last R beat, before WATCHDOG_LIMIT %0d",
           c_fault - c_last_r,
           WD_LIMIT
           ));
    if (c_fault - c_last_r > WD_LIMIT + 20000)
      fail($sformatf("fault_ue only %0d core cycles after the last R beat", c_fault - c_last_r));
    if (rd_out == 0) fail("no read outstanding when the watchdog fired");
    if (env.mem.rd_withheld() != 1) fail("the withheld read is not outstanding at the fire");
    env.apb.rd(LSN_R_ERR_STATUS, v);
    if (v != (32'h1 << LSN_ES_WATCHDOG))
      fail($sformatf("ERR_STATUS %06h after the fire, expected only WATCHDOG (%06h)", v,
                     32'h1 << LSN_ES_WATCHDOG));
    env.apb.rd(LSN_R_ERR_FIRST, v);
    if (!v[LSN_F_ERR_FIRST_VALID] ||
        v[LSN_F_ERR_FIRST_SRC+:LSN_F_ERR_FIRST_SRC_W] != LSN_ES_WATCHDOG ||
        v[LSN_F_ERR_FIRST_TAG+:LSN_F_ERR_FIRST_TAG_W] != ch.layers[0].tag)
      fail($sformatf(
           "ERR_FIRST %08h, expected VALID, source %0d (WATCHDOG), tag %04h",
           v,
           LSN_ES_WATCHDOG,
           ch.layers[0].tag
           ));
    env.apb.rd(LSN_R_ERR_FIRST_ADDR_LO, lo);
    env.apb.rd(LSN_R_ERR_FIRST_ADDR_HI, hi);
    if (lo != 0 || hi != 0) fail($sformatf("ERR_FIRST_ADDR %08h_%08h, expected 0", hi, lo));
    // ---------------------------------------------------------- the drain
    env.bus_cycles(100);
    snap_issue();
    env.bus_cycles(HOLD - 100);
    if (env.tb_vif.irq !== 1'b0) fail("interrupt while the read is still withheld");
    check_status("read withheld after the fire", 1'b1, 1'b0, 1'b0, 0);
    if (env.mem.rd_withheld() != 1) fail("the withheld read is gone before its release");
    c_rel = core_cyc;
    env.mem.release_rd_withhold();
    env.wait_irq(DRAIN_LIM, ok);
    c_irq = core_cyc;
    if (!ok) begin
      fail("no interrupt after the withheld read was answered");
      return;
    end
    $display("[%s] read answered %0d core cycles after the fire, interrupt %0d cycles later",
             name, c_rel - c_fault, c_irq - c_rel);
    check_end("watchdog", LSN_ST_FAULT, IRQ_END | IRQ_FAULT);
    env.wait_idle(500, ok);
    check_status("after the drain", 1'b0, 1'b1, 1'b0, 0);
    quiet_since("after the fire");
    if (env.mem.rd_outstanding() != 0 || env.mem.wr_outstanding() != 0 ||
        env.mem.w_beats_waiting() != 0)
      fail($sformatf(
           "%0d reads, %0d writes and %0d W beats outstanding after the drain",
           env.mem.rd_outstanding(),
           env.mem.wr_outstanding(),
           env.mem.w_beats_waiting()
           ));
    if (env.tb_vif.fault_ue !== 1'b1) fail("fault_ue fell before ERR_STATUS was cleared");
    env.clear_status();
    env.apb.wr(LSN_R_IRQ_ENABLE, env.irq_enable);
    env.mem.wr_log.delete();
    // ---------------------------------------------------------- the restart
    directed_run("restart after the watchdog", 40'h78_0000_0000);
    if (env.err_status != 0)
      fail($sformatf("ERR_STATUS %06h after the directed layer of the restart", env.err_status));
    rch = new();
    if (!rch.randomize() || !rch.build()) fail("restart chain could not be randomized");
    else begin
      env.run_chain(rch, 40'h79_0000_0000, ok);
      if (!ok) fail("the random chain after the restart did not end");
      else if (env.err_status != 0)
        fail($sformatf("ERR_STATUS %06h after the random chain of the restart", env.err_status));
    end
  endtask
endclass
