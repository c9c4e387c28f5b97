// ----------------------------------------------------------------------------
// tb_seq_end_in, tb_seq_end_kernel, tb_seq_end_out: the region rules of the
// descriptor page (Validation: IN_REGION, KERNEL_REGION, OUT_REGION), one
// test per region, each on both sides of the 2^40 boundary.
//
// Chains from tests/cases/seq/seq_end_<region>_<cfg>.txt (gen_seq_vectors.py,
// expectations from desc_ref.py): the region ending 16 bytes below 2^40 and
// exactly at 2^40 (valid: the layer runs), then 16 bytes past it (descriptor
// error); sizes whose sum with the base passes 2^40 only when neither the
// size nor the sum is truncated (NGRP*IN_GROUP_STRIDE = 2^32 and 8*(2^32-16);
// NPASS*OUT_GROUP_STRIDE = 2^40 and about 2^42; a kernel blob of 64 passes
// over the most channels the kernel banks take), at the boundary and past it;
// the largest size with the base at 2^40 - 16; a zero stride at the top base
// and at base 0 (valid: a size of zero never fails). Each chain ends at its
// first bad descriptor and the valid one after it must not run. Checked:
// layer_cfg and pass_cfg of every valid layer, DESC_ERR status written back
// with zero totals, desc_err_ev with the descriptor address, the failing rule
// number (white-box: u_valid.rule) against desc_ref.py, irq_* events, the end
// of each chain, the count of descriptor errors.
//
// tb_seq_end_kbytes: rule KBYTES_REGION of VERSION 0x02 descriptors on both
// sides of 2^40 (seq_end_kbytes_<cfg>.txt, gen_seq_vectors.py kbytes_chains):
// the blob ending 16 bytes below, at and past 2^40, KERNEL_BYTES of 2^32-16
// and 2^32-1, a 16-byte blob at the top base, and a VERSION 0x02 layer whose
// dense KBLOB would pass 2^40 (valid) followed by the same fields in VERSION
// 0x01 (KERNEL_REGION).
//
// Test bodies of tb_seq (tb_seq.sv, +test=end_in, end_kernel, end_out,
// end_kbytes),
// included after seq_env.svh; test_end() holds the statements.
// ----------------------------------------------------------------------------

task automatic test_end(input string region, input int unsigned seed);
  int n_bad = 0, n_ok = 0;
  void'($urandom(seed));
  load_vectors({"end_", region});
  do_reset();
  for (int ci = 0; ci < chain_first.size(); ci++) begin
    for (int k = 0; k < chain_len[ci]; k++) begin
      int idx = chain_first[ci] + k;
      if (dv[idx].st != LSN_ST_OK) begin
        n_bad++;
        break;
      end
      n_ok++;
    end
    lat_max = $urandom_range(1, 40);
    expect_chain(ci);
    push_job(dv[chain_first[ci]].addr);
    wait_idle(400000, $sformatf("chain %0d", ci));
  end
  $display("%s: %0d valid layers expected to run, %0d descriptor errors expected", NAME, n_ok,
           n_bad);
  if (n_desc_err != n_bad)
    fail($sformatf("%0d desc_err_ev for %0d descriptors past 2^40", n_desc_err, n_bad));
  if (n_layers_started != n_ok)
    fail($sformatf("%0d layers started, %0d valid layers", n_layers_started, n_ok));
  finish_test();
endtask
