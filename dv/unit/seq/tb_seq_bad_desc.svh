// ----------------------------------------------------------------------------
// tb_seq_bad_desc: one chain per validation rule of the descriptor page
// (every rule reachable in the configuration; CLUSTER only in driver-monitor,
// as K <= 8 = C by the field width in front-camera).
//
// Each chain is 0..2 valid layers, the bad descriptor, and a valid one after
// it that must never run. Checked: DESC_ERR status, write-back of STATUS with
// zero totals (none for FETCH), desc_err_ev with the descriptor address, the
// failing rule number (white-box: u_valid.rule) against desc_ref.py, irq_*
// events, the end of the chain (no further layer), and that the next queued
// chain runs normally.
//
// tb_seq_bad_v2 runs the same statements on seq_bad2_<cfg>.txt: one chain per
// rule for a VERSION 0x02 descriptor (INT8, WCOMP, KERNEL_BYTES in use):
// the reserved masks of VERSION 0x02 (CTRL 15:9, OUT_CFG 0xE0CC0000, bytes
// 0x44-0x6B), KBYTES_ZERO, NP_LANES against 2*M/K with INT8 and M/K without,
// KBYTES_REGION, and KERNEL_REGION of a VERSION 0x01 descriptor; and VERSION
// 0x01 descriptors that use a VERSION 0x02 field (CTRL bit 7 or 8: RSVD_CTRL;
// KERNEL_BYTES: RSVD_AREA; OUT_CFG bit 17: RSVD_OUTCFG). Its valid layers mix
// both versions.
//
// Test body of tb_seq (tb_seq.sv, +test=bad_desc and +test=bad_v2), included
// after seq_env.svh; test_bad_desc() holds the statements of the test.
// ----------------------------------------------------------------------------

task automatic test_bad_desc(input string kind = "bad", input int unsigned seed = 32'h5E90_0002);
  void'($urandom(seed));
  load_vectors(kind);
  do_reset();
  for (int ci = 0; ci < chain_first.size(); ci += 2) begin
    lat_max = $urandom_range(1, 40);
    ferr_all_beats = $urandom_range(0, 1);
    expect_chain(ci);
    push_job(dv[chain_first[ci]].addr);
    if (ci + 1 < chain_first.size()) begin
      expect_chain(ci + 1);
      push_job(dv[chain_first[ci+1]].addr);
    end
    wait_idle(200000, $sformatf("chain %0d", ci));
  end
  if (n_desc_err != chain_first.size())
    fail($sformatf("%0d desc_err_ev for %0d bad descriptors", n_desc_err, chain_first.size()));
  finish_test();
endtask
