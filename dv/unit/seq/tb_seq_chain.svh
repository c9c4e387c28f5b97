// ----------------------------------------------------------------------------
// tb_seq_chain: random valid descriptor chains (1..5 layers, one layer with
// 64 passes) through lsn_seq.
//
// Chains from tests/cases/seq/seq_good_<cfg>.txt (desc_ref.py expectations)
// are pushed one to four at a time, with random low bits in job_head, random
// responder latency, ready and valid gaps, random pass-done delays and
// write-back timing. Checked: layer_cfg at every layer_start and pass_cfg at
// every pass_start against desc_ref.py, the write-back of every layer, last_*
// and the irq_* events at every end, chains in push order, and that the
// fetch addresses are the chain heads and NEXT pointers, 128-byte aligned.
//
// tb_seq_chain_v2 runs the same statements on seq_good2_<cfg>.txt: chains that
// mix VERSION 0x01 and VERSION 0x02 layers (INT8 with up to 2*M/K maps per
// pass and the 8-bit NP-1, WCOMP, KERNEL_BYTES equal to the dense blob,
// shorter, or any non-zero value), so that layer_cfg carries LC_INT8,
// LC_WCOMP, LC_KBYTES and pass_cfg the INT8 dense pass sizes (descriptor page,
// INT8 and compressed weights; sequencer page, Pass loop).
//
// Test body of tb_seq (tb_seq.sv, +test=chain and +test=chain_v2), included
// after seq_env.svh; test_chain() holds the statements of the test.
// ----------------------------------------------------------------------------

task automatic test_chain(input string kind = "good", input int unsigned seed = 32'h5E90_0001);
  int ci;
  void'($urandom(seed));
  load_vectors(kind);
  do_reset();
  ci = 0;
  while (ci < chain_first.size()) begin
    int n;
    n = $urandom_range(1, 4);
    lat_max = $urandom_range(1, 60);
    req_ready_pct = $urandom_range(10, 100);
    gap_pct = $urandom_range(0, 60);
    done_max = $urandom_range(1, 60);
    wb_ready_pct = $urandom_range(10, 100);
    for (int k = 0; k < n && ci < chain_first.size(); k++) begin
      expect_chain(ci);
      push_job(dv[chain_first[ci]].addr);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      ci++;
    end
    wait_idle(400000, $sformatf("chains up to %0d", ci - 1));
  end
  // every fetch went to a descriptor of the vectors, in chain order
  begin
    int fi;
    fi = 0;
    for (int c = 0; c < chain_first.size(); c++)
    for (int k = 0; k < chain_len[c]; k++) begin
      if (fi >= fetch_addrs.size() || fetch_addrs[fi] !== dv[chain_first[c]+k].addr)
        fail($sformatf(
             "fetch %0d: address %010h expected %010h",
             fi,
             (fi < fetch_addrs.size()) ? fetch_addrs[fi] : 40'h0,
             dv[chain_first[c]+k].addr
             ));
      fi++;
    end
    if (fi != fetch_addrs.size())
      fail($sformatf("%0d fetches, expected %0d", fetch_addrs.size(), fi));
  end
  if (n_passes_checked != pcq.size())
    fail($sformatf("%0d passes run, the vectors hold %0d", n_passes_checked, pcq.size()));
  finish_test();
endtask
