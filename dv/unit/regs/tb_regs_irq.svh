// ----------------------------------------------------------------------------
// tb_regs_irq: interrupt status, enable and output of lsn_regs (regs page,
// "Registers and their sources"; registers page IRQ_STATUS / IRQ_ENABLE).
//
// Each event input sets its IRQ_STATUS bit in the next cycle; irq is the
// registered OR of status and enable (an event in E raises irq in E+2, a
// clearing write in T+1 drops it in T+3); W1C with PSTRB lanes; an event in
// the cycle of the clearing write wins; random events, enables and clears.
// irq_pend per source (enable on, off, irq already high): high in the event's
// cycle E and, when the event changes irq, in E+1; for clears and IRQ_ENABLE
// writes in T+1, high in T+2 only when they change irq; the random part must
// see it high for events and for level changes alone.
// Timing is measured and compared with the model of regs_env.svh every
// cycle; lsn_regs_chk is bound.
//
// Test body of tb_regs (tb_regs.sv, +test=irq), included after regs_env.svh;
// test_irq() holds the statements of the test.
// ----------------------------------------------------------------------------

// irq_pend record: one entry per cycle, the values before each edge
bit ip_rec = 1'b0;
logic ip_pend[$], ip_ev[$], ip_irq[$], ip_wr[$];
// random part: cycles with irq_pend high with an event, and for a level alone
bit ip_count = 1'b0;
int ip_n_ev = 0, ip_n_lvl = 0;

// runs only when +test selects this test
always @(posedge clk)
  if (test_case == "irq") begin
    if (ip_rec) begin
      ip_pend.push_back(irq_pend);
      ip_ev.push_back(|m_irq_ev);
      ip_irq.push_back(irq);
      // the model's decode stage holds a write of IRQ_STATUS or IRQ_ENABLE
      ip_wr.push_back(s1_v && s1_w && (s1_a == 12'h030 || s1_a == 12'h034));
    end
    if (ip_count && irq_pend) begin
      if (|m_irq_ev) ip_n_ev++;
      else ip_n_lvl++;
    end
  end

task automatic ip_start();
  ip_pend.delete();
  ip_ev.delete();
  ip_irq.delete();
  ip_wr.delete();
  ip_rec = 1'b1;
endtask

// irq_pend around the first recorded cycle E with a flag set (an event or a
// write in the decode stage): low in E-1; in E high for an event, low for a
// write; in E+1 high exactly when irq changes in E+2; low in E+2 and E+3.
task automatic ip_check(input string what, input bit is_write, input bit changes);
  int e;
  int n;
  ip_rec = 1'b0;
  e = -1;
  n = ip_pend.size();
  for (int i = 0; i < n; i++) if (e < 0 && (is_write ? ip_wr[i] : ip_ev[i])) e = i;
  if (e < 1 || e + 3 >= n) begin
    fail($sformatf("irq_pend, %s: the %s was not recorded", what, is_write ? "write" : "event"));
    return;
  end
  if (ip_pend[e-1] !== 1'b0) fail($sformatf("irq_pend, %s: high in the cycle before", what));
  if (ip_pend[e] !== !is_write)
    fail($sformatf(
         "irq_pend, %s: %b in the %s cycle", what, ip_pend[e], is_write ? "write" : "event"));
  if (ip_pend[e+1] !== changes)
    fail($sformatf("irq_pend, %s: %b in the next cycle, expected %b", what, ip_pend[e+1], changes));
  if (ip_pend[e+2] !== 1'b0 || ip_pend[e+3] !== 1'b0)
    fail($sformatf("irq_pend, %s: high after irq took the change", what));
  if ((ip_irq[e+2] !== ip_irq[e+1]) !== changes)
    fail($sformatf(
         "irq_pend, %s: irq %b -> %b two cycles later, change expected %b",
         what,
         ip_irq[e+1],
         ip_irq[e+2],
         changes
         ));
endtask

task automatic ip_event(input int b);
  dir_ev <= 6'(1) << b;
  @(posedge clk);
  dir_ev <= '0;
endtask

task automatic test_irq_pend();
  string mode_name[3] = '{"enabled, irq low", "disabled", "enabled, irq already high"};
  for (int b = 0; b < 5; b++) begin
    int o;
    o = (b + 1) % 5;
    // ---------------- an event per source
    for (int mode = 0; mode < 3; mode++) begin
      wr(12'h034, 32'h0, 4'hF);
      wr(12'h030, 32'h1F, 4'hF);
      if (mode == 2) begin
        ip_event(o);
        wr(12'h034, (32'd1 << o) | (32'd1 << b), 4'hF);
      end else if (mode == 0) begin
        wr(12'h034, 32'd1 << b, 4'hF);
      end else begin
        wr(12'h034, 32'h1F & ~(32'd1 << b), 4'hF);
      end
      repeat (4) @(posedge clk);
      ip_start();
      repeat ($urandom_range(1, 3)) @(posedge clk);
      ip_event(b);
      repeat (6) @(posedge clk);
      ip_check($sformatf("event of source %0d, %s", b, mode_name[mode]), 1'b0, mode == 0);
    end
    // ---------------- writes that change |(IRQ_STATUS & IRQ_ENABLE) and one that does not
    wr(12'h030, 32'h1F, 4'hF);
    wr(12'h034, 32'd1 << b, 4'hF);
    ip_event(b);
    repeat (4) @(posedge clk);
    ip_start();
    wr(12'h030, 32'd1 << b, 4'h1);
    repeat (2) @(posedge clk);
    ip_check($sformatf("IRQ_STATUS clear of source %0d", b), 1'b1, 1'b1);
    ip_event(b);
    repeat (4) @(posedge clk);
    ip_start();
    wr(12'h034, 32'h0, 4'hF);
    repeat (2) @(posedge clk);
    ip_check($sformatf("IRQ_ENABLE write disabling source %0d", b), 1'b1, 1'b1);
    ip_start();
    wr(12'h034, 32'd1 << b, 4'hF);
    repeat (2) @(posedge clk);
    ip_check($sformatf("IRQ_ENABLE write enabling source %0d", b), 1'b1, 1'b1);
    ip_start();
    wr(12'h034, (32'd1 << b) | (32'd1 << o), 4'hF);
    repeat (2) @(posedge clk);
    ip_check($sformatf("IRQ_ENABLE write of source %0d, no status", o), 1'b1, 1'b0);
    ip_start();
    wr(12'h030, 32'd1 << o, 4'h1);
    repeat (2) @(posedge clk);
    ip_check($sformatf("IRQ_STATUS clear of source %0d, not set", o), 1'b1, 1'b0);
  end
  wr(12'h030, 32'h1F, 4'hF);
endtask

task automatic test_irq();
  logic [31:0] d;
  logic e;
  void'($urandom(32'h4E65_0002));
  do_reset();
  // ---------------------------------------------------------- each source: E -> irq in E+2
  for (int b = 0; b < 5; b++) begin
    longint t_ev, t_irq, t_clr, t_low;
    wr(12'h034, 32'd1 << b, 4'hF);
    dir_ev <= 6'(1) << b;
    @(posedge clk);
    dir_ev <= '0;
    t_ev  = cyc + 1;  // the event is visible in the next cycle
    t_irq = -1;
    for (int i = 0; i < 8; i++) begin
      @(posedge clk);
      if (t_irq < 0 && irq) t_irq = cyc;
    end
    $display("%s: source %0d: event to irq %0d cycles", NAME, b, t_irq - t_ev);
    if (t_irq - t_ev != 2)
      fail($sformatf("source %0d: irq %0d cycles after the event", b, t_irq - t_ev));
    rdreg(12'h030, d, e);
    // a clear without the lane does nothing, then with it
    wr(12'h030, 32'h1F, 4'hE);
    if (!irq) fail("W1C without lane 0 cleared the status");
    t_clr = cyc + 2;  // T+1 of the next transfer
    wr(12'h030, 32'd1 << b, 4'h1);
    rdreg(12'h030, d, e);
    if (d[b]) fail($sformatf("bit %0d not cleared", b));
    // disabled source does not raise irq
    wr(12'h034, 32'h1F & ~(32'd1 << b), 4'hF);
    dir_ev <= 6'(1) << b;
    @(posedge clk);
    dir_ev <= '0;
    repeat (5) @(posedge clk);
    if (irq) fail($sformatf("disabled source %0d raised irq", b));
    wr(12'h030, 32'h1F, 4'hF);
  end
  // ---------------------------------------------------------- event in the clearing cycle
  wr(12'h034, 32'h1F, 4'hF);
  for (int i = 0; i < 40; i++) begin
    logic [4:0] m;
    m = 5'($urandom);
    dir_ev <= {1'b0, m};
    @(posedge clk);
    dir_ev <= '0;
    repeat (3) @(posedge clk);
    fork
      wr(12'h030, $urandom, 4'($urandom));
      begin
        // T is the cycle after the request is driven; the event lands in
        // T + (0..2) so that it meets the clearing write at T+1 or near it
        repeat ($urandom_range(0, 2)) @(posedge clk);
        dir_ev <= {1'b0, 5'($urandom)};
        @(posedge clk);
        dir_ev <= '0;
      end
    join
    rdreg(12'h030, d, e);
  end
  // ---------------------------------------------------------- irq_pend
  test_irq_pend();
  // ---------------------------------------------------------- random
  rand_status = 1'b1;
  ev_rate = 60;
  ip_count = 1'b1;
  for (int i = 0; i < 3000; i++) begin
    case ($urandom_range(
        0, 4
    ))
      0: wr(12'h034, $urandom, 4'($urandom));
      1, 2: wr(12'h030, $urandom, 4'($urandom));
      3: rdreg(12'h030, d, e);
      default: repeat ($urandom_range(0, 10)) @(posedge clk);
    endcase
  end
  rand_status = 1'b0;
  ip_count = 1'b0;
  $display("%s: random part: irq_pend high in %0d cycles with an event, %0d for a level alone",
           NAME, ip_n_ev, ip_n_lvl);
  if (ip_n_ev < 50 || ip_n_lvl < 50)
    fail($sformatf(
         "random part: irq_pend high %0d / %0d times, at least 50 each needed", ip_n_ev, ip_n_lvl));
  finish_test();
endtask
