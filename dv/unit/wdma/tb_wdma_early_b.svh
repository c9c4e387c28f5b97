// ----------------------------------------------------------------------------
// tb_wdma_early_b: B responses for an ID whose burst has not had its AW
// handshake or its last W handshake (outside the AXI protocol: a B follows
// both).
//
// The memory model sends such early B responses (OKAY, SLVERR or DECERR):
// on issued bursts still waiting for W beats, at most one per burst, only
// when at least two W beats of the bursts up to it in W order are still
// missing when the B is taken (so that the last W handshake cannot fall in
// the B's cycle): under traffic with W back-pressure in three passes; with W
// held low, on every issued burst of a pass and a write-back among them, then
// on a write-back's burst alone;
// with AW held low, on the ID shown on aw_id while its AW waits for aw_ready.
// Each held case stays held for 60 cycles before the channel is released.
// Checked, from the write DMA page (ID table): one berr_ev per early B with
// berr_addr = the burst's address (its aw_addr), exactly two cycles after
// the B handshake, whatever b_resp, and no other berr_ev; no burst retired
// early: the ID is not reused (an AW on an ID the bench still holds
// outstanding fails), wd_pass_done and wd_idle stay low until the real B of
// every burst, no wb_done and wb_ready low until the write-back's own B;
// memory contents, byte count and CRC exact; later passes and write-backs
// run exactly as before.
//
// Test case of the tb_wdma bench (tb_wdma.sv), selected with +test=early_b.
// ----------------------------------------------------------------------------
bit eb_sent[longint];  // bursts (by AW address) that got an early B

function automatic void add_bearly(int id, logic [1:0] resp);
  bstray_t st;
  st.id = id;
  st.resp = resp;
  st.early = 1'b1;
  bstray_q.push_back(st);
  eb_sent[id_addr[id]] = 1'b1;
endfunction

// an issued burst with at least `need` W beats missing up to it, without an
// early B yet; -1 if none
function automatic int early_cand(int need, bit wb_only);
  int c[$];
  foreach (aw_order[i]) begin
    int id = aw_order[i].id;
    if (w_left_upto(id) >= need && !eb_sent.exists(id_addr[id]) && (!wb_only || id_wb[id]))
      c.push_back(id);
  end
  if (c.size() == 0) return -1;
  return c[$urandom_range(0, c.size()-1)];
endfunction

task automatic test_early_b();
  int n_exp = 0;
  int k;
  void'($urandom(32'h3D0A_0012));
  chk_wb_ready = 1'b1;
  do_reset();
  axi_timeout = 32'd40000;
  @(negedge clk);
  set_layer(64'h45_0000_0000 + 16 * longint'($urandom_range(0, 4096)), 16 * 1024);
  pulse_layer_start();

  // under traffic: W back-pressure keeps bursts waiting for beats
  for (int p = 0; p < 3; p++) begin
    aw_ready_pct = $urandom_range(60, 100);
    w_ready_pct = $urandom_range(25, 60);
    b_gap_pct = 10;
    lat_min = 5;
    lat_max = 80;
    wd_valid_pct = 90;
    wb_budget = 1;
    wb_pct = 2;
    @(negedge clk);
    set_pass(p, 6 * WIN / 2 + $urandom_range(0, 4 * WIN));
    pulse_pass_start();
    k = 0;
    while (!(p_last_taken && exp_bursts.size() == 0 && aw_order.size() == 0 && wb_budget == 0 &&
             !wb_v && wb_exp.size() == 0)) begin
      int id;
      repeat ($urandom_range(2, 12)) @(negedge clk);
      if (++k > 20000) fail($sformatf("pass %0d: W beats of the pass not all taken", p));
      if (bstray_q.size() != 0) continue;
      id = early_cand(3, 1'b0);
      if (id >= 0) begin
        add_bearly(id, 2'($urandom_range(0, 3)));
        n_exp++;
      end
    end
    wait_berr(n_exp, $sformatf("pass %0d under traffic", p));
    wait_pass_done(200000, $sformatf("pass %0d", p));
    while (wb_exp.size() != 0 || wb_done_exp.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);
    check_totals($sformatf("pass %0d", p));
    check_memory($sformatf("pass %0d", p));
    $display("%s: pass %0d: %0d early B so far", NAME, p, n_exp);
  end
  wait_idle(5000, "passes under traffic");

  // W held low: an early B on every issued burst of the pass
  begin
    longint t_aw;
    int n0, n_aw0;
    aw_ready_pct = 100;
    w_ready_pct = 0;
    b_gap_pct = 0;
    lat_min = 1;
    lat_max = 10;
    wd_valid_pct = 100;
    wb_budget = 1;  // a write-back among the held bursts
    wb_pct = 100;
    @(negedge clk);
    set_pass(3, 8 * WIN / 2);
    pulse_pass_start();
    // wait until the buffered bursts are issued and no AW comes any more
    n_aw0 = n_aw;
    t_aw = cyc;
    k = 0;
    while (cyc - t_aw < 60) begin
      @(negedge clk);
      if (n_aw != n_aw0) begin
        n_aw0 = n_aw;
        t_aw  = cyc;
      end
      if (++k > 5000) fail("W held low: AWs do not settle");
    end
    if (aw_order.size() == 0) fail("W held low: no burst issued");
    n0 = n_exp;
    foreach (aw_order[i]) begin
      if (w_left_upto(aw_order[i].id) >= 2 && !eb_sent.exists(aw_order[i].addr)) begin
        add_bearly(aw_order[i].id, 2'($urandom_range(0, 3)));
        n_exp++;
      end
    end
    $display("%s: W held low: %0d bursts issued, %0d early B", NAME, aw_order.size(), n_exp - n0);
    if (n_exp == n0) fail("W held low: no burst for an early B");
    wait_berr(n_exp, "W held low");
    hold_low(60, 1'b1, "W held low");
    w_ready_pct = 100;
    wait_pass_done(20000, "W released");
    while (wb_budget != 0 || wb_v || wb_exp.size() != 0 || wb_done_exp.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);
    check_totals("W released");
    check_memory("W released");
    wait_idle(5000, "W released");
  end

  // AW held low: an early B on the ID of the AW waiting for aw_ready
  begin
    bstray_t st;
    aw_ready_pct = 0;
    w_ready_pct  = 100;
    @(negedge clk);
    set_pass(4, 3 * WIN / 2);
    pulse_pass_start();
    k = 0;
    while (!aw_valid) begin
      @(negedge clk);
      if (++k > 5000) fail("AW held low: no AW presented");
    end
    repeat (3) @(negedge clk);
    st.id = int'(aw_id);
    st.resp = 2'($urandom_range(0, 3));
    st.early = 1'b1;
    st.pre_aw = 1'b1;
    st.addr = longint'(aw_addr);
    bstray_q.push_back(st);
    n_exp++;
    $display("%s: AW held low: early B on ID %0d, AW at %010h", NAME, st.id, st.addr);
    wait_berr(n_exp, "AW held low");
    hold_low(60, 1'b1, "AW held low");
    aw_ready_pct = 100;
    wait_pass_done(20000, "AW released");
    repeat (3) @(negedge clk);
    check_totals("AW released");
    check_memory("AW released");
    wait_idle(5000, "AW released");
  end

  // a write-back whose burst gets an early B while W is held low
  begin
    int id;
    w_ready_pct = 0;
    wb_budget = 1;
    wb_pct = 100;
    k = 0;
    id = -1;
    while (id < 0) begin
      @(negedge clk);
      if (++k > 2000) fail("write-back: its AW was not issued with W held low");
      if (aw_order.size() != 0 && id_wb[aw_order[0].id]) id = aw_order[0].id;
    end
    repeat (5) @(negedge clk);
    if (w_left_upto(id) >= 2) begin
      add_bearly(id, 2'($urandom_range(0, 3)));
      n_exp++;
      wait_berr(n_exp, "write-back");
      hold_low(60, 1'b0, "write-back with an early B");
      if (wb_ready) fail("wb_ready high after an early B of the write-back");
    end else begin
      // one 128-bit beat: take the early B with a data burst ahead of it
      $display("%s: write-back of one beat: its early B needs a burst before it in W order", NAME);
    end
    w_ready_pct = 100;
    k = 0;
    while (wb_exp.size() != 0 || wb_done_exp.size() != 0 || aw_order.size() != 0) begin
      @(negedge clk);
      if (++k > 2000) fail("write-back: no wb_done after W was released");
    end
    wait_idle(5000, "write-back");
  end

  // the unit goes on
  aw_ready_pct = 80;
  w_ready_pct = 80;
  lat_min = 1;
  lat_max = 100;
  for (int p = 5; p < 7; p++) begin
    int n0 = n_berr;
    wb_budget = 2;
    wb_pct = 5;
    run_pass(p, $urandom_range(500, 3000), 200000, $sformatf("clean pass %0d", p));
    while (wb_budget != 0 || wb_v || wb_exp.size() != 0 || wb_done_exp.size() != 0) @(negedge clk);
    wait_idle(5000, $sformatf("clean pass %0d", p));
    if (n_berr != n0) fail($sformatf("clean pass %0d: %0d berr_ev", p, n_berr - n0));
  end
  $display("%s: %0d early B, %0d berr_ev, %0d wb_done", NAME, n_bearly, n_berr, n_wb_done);
  if (n_bearly != n_exp) fail($sformatf("%0d early B sent, %0d planned", n_bearly, n_exp));
  if (n_berr != n_exp) fail($sformatf("%0d berr_ev for %0d early B", n_berr, n_exp));
  finish_test();
endtask
