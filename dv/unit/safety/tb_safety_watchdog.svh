// ----------------------------------------------------------------------------
// tb_safety_watchdog: layer progress watchdog of lsn_safety (safety page,
// "Watchdog").
//
// For limits N (1, 2, 3, random up to 2000): N stalled cycles (layer_active
// high, progress low) from t0 give the event in t0+N, fault_abort in
// t0+N+2 and fault_ue in t0+N+3 (measured and printed; <= 16 cycles from
// the event); N-1 stalled cycles then progress give nothing; one event per
// stall run; no count while layer_active is low; limit 0 disables; random
// stall and progress patterns never fire while progress comes in time. The
// capture holds source 13, the tag and address 0. A fire with the source
// disabled in ERR_ENABLE records nothing and leaves fault_pend low (a disabled
// source never raises it); the model must see exactly one fire in that stall.
// An enabled fire raises fault_pend in the fire cycle and the two after it.
// Compared cycle by cycle with the model of safety_env.svh as well.
//
// Test body of tb_safety (tb_safety.sv, +test=watchdog), included after safety_env.svh;
// test_watchdog() holds the statements of the test.
// ----------------------------------------------------------------------------

// fault_pend record while wd_fp_rec is set: the cycles with fault_pend high and
// those with a watchdog fire (the model's, before ERR_ENABLE)
bit wd_fp_rec = 1'b0;
longint wd_fp_cyc[$], wd_fire_cyc[$];
// runs only when +test selects this test
always @(posedge clk)
  if (test_case == "watchdog" && wd_fp_rec) begin
    if (fault_pend) wd_fp_cyc.push_back(cyc);
    if (m_wd_ev) wd_fire_cyc.push_back(cyc);
  end

task automatic wd_clear_all();
  sreg_write(12'h080, ES_ALL, 4'hF);
  repeat (3) @(posedge clk);
endtask

// Stall for n cycles from the next cycle; returns t0.
task automatic stall(input int n, output longint t0);
  layer_active <= 1'b1;
  progress <= 1'b0;
  t0 = cyc + 1;
  repeat (n) @(posedge clk);
endtask

task automatic test_watchdog();
  logic [31:0] d;
  logic e;
  int limits[$];
  void'($urandom(32'h5AFE_0003));
  do_reset();
  limits = '{1, 2, 3, 16, 100};
  for (int i = 0; i < 5; i++) limits.push_back($urandom_range(4, 2000));
  foreach (limits[li]) begin
    int n;
    longint t0, t_ab, t_ue;
    n = limits[li];
    watchdog_limit <= n;
    layer_active <= 1'b1;
    progress <= 1'b1;
    layer_tag <= 16'($urandom);
    repeat (4) @(posedge clk);
    wd_clear_all();
    wd_ev_cycles.delete();
    // N-1 stalled cycles, then progress: nothing
    if (n > 1) begin
      stall(n - 1, t0);
      progress <= 1'b1;
      repeat (20) @(posedge clk);
      if (fault_ue || wd_ev_cycles.size() != 0)
        fail($sformatf("limit %0d: fired after %0d stalled cycles", n, n - 1));
    end
    // N stalled cycles (and more): one event
    stall(n, t0);
    t_ab = -1;
    t_ue = -1;
    for (int t = 0; t < 40; t++) begin
      if (t_ab < 0 && fault_abort) t_ab = cyc;
      if (t_ue < 0 && fault_ue) t_ue = cyc;
      @(posedge clk);
    end
    if (t_ue < 0) fail($sformatf("limit %0d: no fault_ue", n));
    else begin
      $display("%s: limit %0d: stall from %0d, fault_abort at t0+N+%0d, fault_ue at t0+N+%0d",
               NAME, n, t0, t_ab - t0 - n, t_ue - t0 - n);
      if (t_ue != t0 + n + 3)
        fail($sformatf("limit %0d: fault_ue at %0d, expected t0+N+3 = %0d", n, t_ue, t0 + n + 3));
      if (t_ab != t0 + n + 2)
        fail($sformatf("limit %0d: fault_abort at %0d, expected %0d", n, t_ab, t0 + n + 2));
    end
    repeat (n + 50) @(posedge clk);  // still stalled: no second event
    if (wd_ev_cycles.size() != 1)
      fail($sformatf("limit %0d: %0d events in one stall run", n, wd_ev_cycles.size()));
    for (int a = 'h080; a <= 'h090; a += 4) sreg_read(12'(a), d, e);  // capture
    // layer_active low: no count
    progress <= 1'b1;
    @(posedge clk);
    wd_clear_all();
    wd_ev_cycles.delete();
    layer_active <= 1'b0;
    progress <= 1'b0;
    repeat (n + 30) @(posedge clk);
    if (wd_ev_cycles.size() != 0 || fault_ue) fail($sformatf("limit %0d: fired while idle", n));
    // a stall run interrupted by progress before N, repeatedly: nothing
    layer_active <= 1'b1;
    for (int r = 0; r < 30; r++) begin
      progress <= 1'b0;
      repeat ($urandom_range(0, n - 1)) @(posedge clk);
      progress <= 1'b1;
      repeat ($urandom_range(1, 3)) @(posedge clk);
    end
    if (wd_ev_cycles.size() != 0 || fault_ue)
      fail($sformatf("limit %0d: fired with progress in time", n));
  end
  // limit 0 disables
  wd_clear_all();
  wd_ev_cycles.delete();
  watchdog_limit <= 0;
  layer_active <= 1'b1;
  progress <= 1'b0;
  repeat (5000) @(posedge clk);
  if (wd_ev_cycles.size() != 0 || fault_ue) fail("limit 0: the watchdog fired");
  // watchdog disabled in ERR_ENABLE: nothing recorded
  sreg_write(12'h084, ES_ALL & ~(32'd1 << LSN_ES_WATCHDOG), 4'hF);
  progress <= 1'b1;
  @(posedge clk);
  watchdog_limit <= 10;
  progress <= 1'b0;
  wd_fp_cyc.delete();
  wd_fire_cyc.delete();
  wd_fp_rec = 1'b1;
  repeat (50) @(posedge clk);
  wd_fp_rec = 1'b0;
  if (fault_ue) fail("watchdog disabled in ERR_ENABLE drove fault_ue");
  if (wd_fire_cyc.size() != 1)
    fail($sformatf(
         "watchdog disabled in ERR_ENABLE: %0d fires in the stall, expected 1", wd_fire_cyc.size()
         ));
  else if (wd_fp_cyc.size() != 0)
    fail($sformatf(
         "watchdog disabled in ERR_ENABLE: fault_pend high in %0d cycles (first %0d, %s",
         wd_fp_cyc.size(),
         wd_fp_cyc[0],
         $sformatf(
             "the fire in %0d), expected never", wd_fire_cyc[0]
         )
         ));
  sreg_write(12'h084, ES_ALL, 4'hF);
  // watchdog enabled, status empty: fault_pend in the fire cycle and the two after it
  progress <= 1'b1;
  repeat (3) @(posedge clk);
  wd_clear_all();
  wd_fp_cyc.delete();
  wd_fire_cyc.delete();
  wd_fp_rec = 1'b1;
  progress <= 1'b0;
  repeat (50) @(posedge clk);
  wd_fp_rec = 1'b0;
  if (!fault_ue) fail("watchdog enabled: no fault_ue");
  if (wd_fire_cyc.size() != 1)
    fail($sformatf("watchdog enabled: %0d fires in the stall, expected 1", wd_fire_cyc.size()));
  else if (wd_fp_cyc.size() != 3 || wd_fp_cyc[0] != wd_fire_cyc[0] ||
           wd_fp_cyc[2] != wd_fire_cyc[0] + 2)
    fail($sformatf(
         "watchdog enabled: fault_pend high in %0d cycles (first %0d), %s",
         wd_fp_cyc.size(),
         (wd_fp_cyc.size() > 0) ? wd_fp_cyc[0] : -1,
         $sformatf(
             "expected the fire cycle %0d and the two after it", wd_fire_cyc[0]
         )
         ));
  // limit lowered below the running count: fires within a few cycles
  progress <= 1'b1;
  watchdog_limit <= 1000;
  repeat (3) @(posedge clk);
  wd_clear_all();
  wd_ev_cycles.delete();
  progress <= 1'b0;
  repeat (200) @(posedge clk);
  watchdog_limit <= 50;
  repeat (8) @(posedge clk);
  if (!fault_ue) fail("limit lowered below the count: no event");
  // random soak against the model
  for (int it = 0; it < 20000; it++) begin
    if ($urandom_range(0, 99) == 0) watchdog_limit <= $urandom_range(0, 40);
    layer_active <= ($urandom_range(0, 19) != 0);
    progress <= ($urandom_range(0, 30) == 0);
    if ($urandom_range(0, 299) == 0) begin
      sreg_write(12'h080, ES_ALL, 4'hF);
    end else @(posedge clk);
  end
  finish_test();
endtask
