// ----------------------------------------------------------------------------
// tb_seq_parity: descriptor-queue parity injection (seq page "Descriptor
// fetch and buffer", "Errors"; interfaces page "ECC injection").
//
// inj_par is raised as the safety unit does (level, cleared after
// inj_par_done, ONCE behaviour), before a chain or at a random time during
// one. Checked: inj_par_done pulses in the cycle of the first beat of a
// fetch and only while inj_par is high; when that descriptor is loaded,
// desc_par_ev with desc_par_addr = {slot, word 0} (the lowest word of the
// first beat; the slot is the descriptor's position in its chain modulo 4,
// sequencer page, Descriptor fetch and slots), the
// layer ends with FAULT, no write-back, irq_abort/chain/error; the layers
// before it complete. A fault_abort 2..16 cycles after desc_par_ev (the
// safety unit's answer) is absorbed by the drain (one flush); the next
// chain runs normally.
//
// Test body of tb_seq (tb_seq.sv, +test=parity), included after seq_env.svh;
// test_parity() holds the statements of the test.
// ----------------------------------------------------------------------------

logic [39:0] par_desc = '0;
int n_par_done = 0, n_par_ev = 0;
// runs only when +test selects this test
always @(posedge clk)
  if (test_case == "parity") begin
    if (rst_n && inj_par_done) begin
      n_par_done++;
      if (!inj_par) fail("inj_par_done with inj_par low");
      if (!(dsc_valid && dsc_ready && dsc_beat0))
        fail("inj_par_done not in the cycle of a first beat");
      par_desc <= dsc_beat_addr;
      inj_par  <= 1'b0;
    end
    if (rst_n && desc_par_ev) begin
      n_par_ev++;
    end
  end

task automatic test_parity();
  void'($urandom(32'h5E90_000A));
  load_vectors("good");
  do_reset();
  for (int ci = 0; ci + 1 < chain_first.size(); ci += 2) begin
    int nfl0, pos;
    bit early;
    nfl0 = n_flush;
    early = (ci % 4 == 0) || chain_len[ci] == 1;
    par_desc = '0;
    if (early) inj_par <= 1'b1;
    push_job(dv[chain_first[ci]].addr);
    if (!early) begin
      wait (layer_start);
      inj_par <= 1'b1;
    end
    // wait for the injected fetch, or for the end of the chain
    while (inj_par && seq_busy) @(posedge clk);
    inj_par <= 1'b0;
    pos = -1;
    for (int k = 0; k < chain_len[ci]; k++) if (dv[chain_first[ci]+k].addr == par_desc) pos = k;
    if (pos < 0 && early) fail("the injected descriptor is not the chain's");
    for (int k = 0; k < chain_len[ci] && (pos < 0 || k <= pos); k++) begin
      end_t x;
      x = end_of(chain_first[ci] + k);
      if (k == pos) begin
        x.code = LSN_ST_FAULT;
        x.wb = 1'b0;
        x.chk_tot = 1'b0;
        x.zero_tot = 1'b1;
      end
      exp_end.push_back(x);
    end
    if (pos >= 0) begin
      // the safety unit answers the parity event with fault_abort
      wait (desc_par_ev);
      // the address comes with the event (interfaces page, error events)
      if (desc_par_addr !== 40'((pos % 4) << 5))
        fail($sformatf(
             "desc_par_addr %h for the descriptor at chain position %0d, expected %h",
             desc_par_addr,
             pos,
             (pos % 4) << 5
             ));
      repeat ($urandom_range(1, 15)) @(posedge clk);
      pulse_abort(1'b1);
    end
    while (exp_end.size() != 0) @(posedge clk);
    if (pos >= 0 && n_flush != nfl0 + 1) fail($sformatf("%0d flushes", n_flush - nfl0));
    expect_chain(ci + 1);
    push_job(dv[chain_first[ci+1]].addr);
    wait_idle(400000, $sformatf("chain %0d", ci));
  end
  $display("%s: %0d injections, %0d parity events", NAME, n_par_done, n_par_ev);
  if (n_par_ev == 0 || n_par_ev != n_par_done) fail("parity events do not match injections");
  finish_test();
endtask
