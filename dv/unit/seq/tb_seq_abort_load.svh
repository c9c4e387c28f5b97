// ----------------------------------------------------------------------------
// tb_seq_abort_load: an abort swept one cycle at a time across the fetch,
// the load and the copy of a descriptor and on past layer_start (seq page,
// Events, Copy and Chain FSM; descriptor page, Status codes).
//
// A one-layer chain A runs to completion; then chain B (one layer, another
// tag) is pushed and the abort is sampled k+1 cycles after the job_push
// cycle, k = 1 .. KMAX, each k twice: sw_abort, then fault_abort (k = 0
// would sample it in the pop cycle, in IDLE, where it is ignored). The
// fetch has a fixed latency (LAT cycles from the accepted request, no beat
// gaps, request always accepted), so the window follows from the seq page:
// request 2 cycles after the push, BEATS beats after LAT, F_PUSH, the load,
// NE copy cycles (5 or 10), NE + 28 + NGRP cycles to layer_start (NGRP <=
// 8); KMAX adds 16 cycles of margin.
// Expected end for every k: ABORTED (FAULT for fault_abort), last_desc = B's
// head, no write-back, irq_abort_ev, irq_chain_ev and irq_error_ev (the
// scoreboard of seq_env); totals zero unless layer_start was seen up to the
// abort cycle, else the datapath's totals; last_status tag 0 or B's tag,
// never A's, and B's tag for every k after the first that gives it. The
// sweep must have seen tag 0, B's tag before layer_start and an abort after
// layer_start.
// Then the same for the second descriptor of a chain: chain C (two layers,
// C2 prefetched while C1 runs) is pushed, C1 ends OK (last_ev) and the
// abort is sampled k+1 cycles after that last_ev cycle, k = 0 .. K2MAX, both
// kinds (C2's load comes in WAITD right after C1's DONE; K2MAX = NE + 28 +
// 8 + 16). Expected: C1 as its vector, then the abort with last_desc = C2,
// tag 0 or C2's (never C1's, monotonic in k), totals zero unless C2's
// layer_start was seen (C1's totals must not carry over). Last, C2's fetch
// is made slow (latency 1,000 + 100 per pass of C1, set once C1's request
// was taken), so that sw_abort 0, 10 and 40 cycles after C1's end finds C2
// still in WAITD: last_desc C2, tag 0, totals zero.
//
// Test body of tb_seq (tb_seq.sv, +test=abort_load), included after
// seq_env.svh; test_abort_load() holds the statements of the test.
// ----------------------------------------------------------------------------

task automatic test_abort_load();
  localparam int LAT = 12;
  localparam int NE = (LSN_CFG_ID == 0) ? 5 : 10;
  localparam int KMAX = 2 + LAT + BEATS + 1 + NE + 28 + 8 + 16;
  int ia = -1, ib = -1;
  int k_first_b = -1;
  int n_zero = 0, n_b_unstarted = 0, n_started = 0;
  void'($urandom(32'h5E90_0030));
  load_vectors("good");
  // two one-layer chains of valid descriptors with different, non-zero tags
  foreach (chain_first[c]) begin
    int f = chain_first[c];
    if (chain_len[c] == 1 && dv[f].st == LSN_ST_OK && dv[f].tag != 0) begin
      if (ia < 0) ia = f;
      else if (ib < 0 && dv[f].tag != dv[ia].tag) ib = f;
    end
  end
  if (ia < 0 || ib < 0) begin
    fail("the vectors hold no two one-layer chains of valid descriptors");
    finish_test();
  end
  do_reset();
  req_ready_pct = 100;
  lat_min = LAT;
  lat_max = LAT;
  gap_pct = 0;
  done_max = 8;
  $display("%s: A 0x%010h (tag %04h), B 0x%010h (tag %04h), k = 1 .. %0d", NAME, dv[ia].addr,
           dv[ia].tag, dv[ib].addr, dv[ib].tag, KMAX);
  for (int it = 2; it <= 2 * KMAX + 1; it++) begin
    int k = it / 2;
    bit fault = it[0];
    string knd = "";
    bit started;
    logic [15:0] tag;
    end_t x;
    if (fault) knd = " (fault)";
    exp_end.push_back(end_of(ia));
    push_job(dv[ia].addr);
    wait_idle(200000, $sformatf("chain A before k=%0d", k));
    repeat (4) @(posedge clk);
    job_push <= 1'b1;
    job_head <= dv[ib].addr;
    @(posedge clk);
    job_push <= 1'b0;
    started = 1'b0;
    repeat (k) begin
      @(posedge clk);
      if (layer_start) started = 1'b1;
    end
    if (fault) fault_abort <= 1'b1;
    else sw_abort <= 1'b1;
    @(posedge clk);  // the edge that samples sw_abort
    if (layer_start) started = 1'b1;
    sw_abort <= 1'b0;
    fault_abort <= 1'b0;
    x = end_of(ib);
    x.code = fault ? LSN_ST_FAULT : LSN_ST_ABORTED;
    x.wb = 1'b0;
    x.chk_tag = 1'b0;  // checked below: 0 or B's
    x.chk_tot = started;
    x.zero_tot = !started;
    exp_end.push_back(x);
    wait_idle(20000, $sformatf("chain B aborted at k=%0d", k));
    tag = last_status[31:16];
    if (last_desc !== dv[ib].addr)
      fail($sformatf(
           "k=%0d%s: last_desc 0x%010h (tag %04h), expected B's 0x%010h",
           k,
           knd,
           last_desc,
           tag,
           dv[ib].addr
           ));
    if (tag != 16'h0 && tag != dv[ib].tag)
      fail($sformatf(
           "k=%0d%s: last_status 0x%08h: tag neither 0 nor B's %04h (A's %04h)",
           k,
           knd,
           last_status,
           dv[ib].tag,
           dv[ia].tag
           ));
    if (tag == 16'h0) begin
      n_zero++;
      if (k_first_b >= 0)
        fail($sformatf("k=%0d%s: tag 0 after B's tag from k=%0d", k, knd, k_first_b));
      if (started) fail($sformatf("k=%0d%s: tag 0 after layer_start", k, knd));
    end else if (tag == dv[ib].tag && k_first_b < 0) k_first_b = k;
    if (tag == dv[ib].tag && !started) n_b_unstarted++;
    if (started) n_started++;
  end
  $display("%s: tag 0 in %0d runs, B's tag from k=%0d (%0d runs before layer_start), %0d after",
           NAME, n_zero, k_first_b, n_b_unstarted, n_started);
  if (n_zero == 0 || n_b_unstarted == 0 || n_started == 0)
    fail("the sweep did not cover the load, the copy and layer_start");
  // a valid chain after the sweep
  exp_end.push_back(end_of(ib));
  push_job(dv[ib].addr);
  wait_idle(200000, "chain B after the sweep");
  sweep_second(ia, LAT);
  finish_test();
endtask

// Abort swept across the load and copy of the second descriptor of a chain.
task automatic sweep_second(input int ia, input int lat);
  localparam int NE = (LSN_CFG_ID == 0) ? 5 : 10;
  localparam int K2MAX = NE + 28 + 8 + 16;
  int c1 = -1, c2;
  int k_first = -1;
  int n_zero = 0, n_tag = 0, n_started = 0;
  int kwait[3] = '{0, 10, 40};
  foreach (chain_first[c]) begin
    int f = chain_first[c];
    if (c1 < 0 && chain_len[c] >= 2 && dv[f].st == LSN_ST_OK && dv[f+1].st == LSN_ST_OK &&
        dv[f].tag != 0 && dv[f+1].tag != 0 && dv[f].tag != dv[f+1].tag && dv[f].tag != dv[ia].tag)
      c1 = f;
  end
  if (c1 < 0) begin
    fail("the vectors hold no chain of two valid descriptors");
    return;
  end
  c2 = c1 + 1;
  $display("%s: C1 0x%010h (tag %04h), C2 0x%010h (tag %04h), k = 0 .. %0d", NAME, dv[c1].addr,
           dv[c1].tag, dv[c2].addr, dv[c2].tag, K2MAX);
  for (int it = 0; it <= 2 * K2MAX + 1; it++) begin
    int k = it / 2;
    bit fault = it[0];
    string knd = "";
    bit started;
    logic [15:0] tag;
    end_t x;
    if (fault) knd = " (fault)";
    exp_end.push_back(end_of(c1));
    push_job(dv[c1].addr);
    do @(posedge clk); while (!last_ev);  // C1's end
    started = 1'b0;
    repeat (k) begin
      @(posedge clk);
      if (layer_start) started = 1'b1;
    end
    if (fault) fault_abort <= 1'b1;
    else sw_abort <= 1'b1;
    @(posedge clk);
    if (layer_start) started = 1'b1;
    sw_abort <= 1'b0;
    fault_abort <= 1'b0;
    x = end_of(c2);
    x.code = fault ? LSN_ST_FAULT : LSN_ST_ABORTED;
    x.wb = 1'b0;
    x.chk_tag = 1'b0;
    x.chk_tot = started;
    x.zero_tot = !started;
    exp_end.push_back(x);
    wait_idle(20000, $sformatf("chain C aborted at second-descriptor k=%0d", k));
    tag = last_status[31:16];
    if (last_desc !== dv[c2].addr)
      fail($sformatf(
           "second descriptor, k=%0d%s: last_desc 0x%010h (tag %04h), expected C2's 0x%010h",
           k,
           knd,
           last_desc,
           tag,
           dv[c2].addr
           ));
    if (tag != 16'h0 && tag != dv[c2].tag)
      fail($sformatf(
           "second descriptor, k=%0d%s: last_status 0x%08h: tag neither 0 nor C2's %04h",
           k,
           knd,
           last_status,
           dv[c2].tag
           ));
    if (tag == 16'h0) begin
      n_zero++;
      if (k_first >= 0)
        fail($sformatf(
             "second descriptor, k=%0d%s: tag 0 after C2's tag from k=%0d", k, knd, k_first));
    end else if (tag == dv[c2].tag) begin
      n_tag++;
      if (k_first < 0) k_first = k;
    end
    if (started) n_started++;
  end
  $display("%s: second descriptor: tag 0 in %0d runs, C2's tag in %0d from k=%0d, %0d after %s",
           NAME, n_zero, n_tag, k_first, n_started, "layer_start");
  if (n_tag == 0 || n_started == 0)
    fail("the second-descriptor sweep did not cover C2's load and layer_start");
  // C2 not yet fetched when C1 ends: the abort comes in WAITD
  foreach (kwait[i]) begin
    longint n_f0;
    end_t   x;
    exp_end.push_back(end_of(c1));
    n_f0 = dsc_fetches;
    push_job(dv[c1].addr);
    while (dsc_fetches == n_f0) @(posedge clk);  // C1's request taken
    repeat (2) @(posedge clk);
    lat_min = 1000 + 100 * dv[c1].npass;
    lat_max = lat_min;
    do @(posedge clk); while (!last_ev);  // C1's end
    repeat (kwait[i]) @(posedge clk);
    if (!(fetch_busy > 0 && !layer_active))
      fail($sformatf("WAITD k=%0d: C2's fetch not in flight at the abort", kwait[i]));
    pulse_abort(1'b0);
    x = end_of(c2);
    x.code = LSN_ST_ABORTED;
    x.wb = 1'b0;
    x.tag = 16'h0;  // C2 not loaded
    x.chk_tot = 1'b0;
    x.zero_tot = 1'b1;
    exp_end.push_back(x);
    wait_idle(40000, $sformatf("chain C aborted in WAITD at k=%0d", kwait[i]));
    lat_min = lat;
    lat_max = lat;
  end
endtask
