// ----------------------------------------------------------------------------
// tb_seq: the lsn_seq unit tests (descriptor queue and layer sequencer) in one
// bench, the test chosen at run time.
//
// +test=<case> runs test_<case>() of tb_seq_<case>.svh; its messages and its
// TEST PASSED or TEST FAILED line carry the test's name, tb_seq_<case>. The
// harness of seq_env.svh is included once; a test's own always blocks act only
// when it is the selected test. A missing or unknown +test fails: TEST FAILED
// and a non-zero exit status.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_seq;
  function automatic string test_plusarg();
    string s;
    if (!$value$plusargs("test=%s", s)) s = "";
    return s;
  endfunction

  function automatic bit is_test(input string c);
    case (c)
      "abort", "abort_load", "bad_desc", "chain", "chain_active", "drain_tmo", "fence",
      "fetch_err", "jobq", "layer_err", "parity", "qch_hold", "stale_done", "end_in",
      "end_kernel", "end_out", "mbist", "bad_v2", "chain_v2", "end_kbytes", "kpass":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Both are set before any process starts, so before anything prints.
  string test_case = test_plusarg();  // <case> of +test=<case>
  string NAME = is_test(test_case) ? {"tb_seq_", test_case} : "tb_seq";

  `include "seq_env.svh"
  `include "tb_seq_abort.svh"
  `include "tb_seq_abort_load.svh"
  `include "tb_seq_bad_desc.svh"
  `include "tb_seq_chain.svh"
  `include "tb_seq_chain_active.svh"
  `include "tb_seq_drain_tmo.svh"
  `include "tb_seq_fence.svh"
  `include "tb_seq_fetch_err.svh"
  `include "tb_seq_jobq.svh"
  `include "tb_seq_layer_err.svh"
  `include "tb_seq_parity.svh"
  `include "tb_seq_qch_hold.svh"
  `include "tb_seq_stale_done.svh"
  `include "tb_seq_end.svh"
  `include "tb_seq_mbist.svh"
  `include "tb_seq_kpass.svh"

  // Each test runs in an initial block of its own, as in a bench of its own, so
  // that its statements draw from the random number generator they drew from
  // there. In Verilator a process that uses disable fork (tb_seq_fence) has a
  // generator of its own, seeded from the shared one when the process starts;
  // $urandom(seed) reseeds the shared one. The block of tb_seq_fence comes
  // first, so that it starts before the seeding statement of any other test.
  initial if (test_case == "fence") test_fence();
  initial if (test_case == "abort") test_abort();
  initial if (test_case == "abort_load") test_abort_load();
  initial if (test_case == "bad_desc") test_bad_desc();
  initial if (test_case == "chain") test_chain();
  initial if (test_case == "chain_active") test_chain_active();
  initial if (test_case == "drain_tmo") test_drain_tmo();
  initial if (test_case == "fetch_err") test_fetch_err();
  initial if (test_case == "jobq") test_jobq();
  initial if (test_case == "layer_err") test_layer_err();
  initial if (test_case == "parity") test_parity();
  initial if (test_case == "qch_hold") test_qch_hold();
  initial if (test_case == "stale_done") test_stale_done();
  initial if (test_case == "end_in") test_end("in", 32'h5E90_0010);
  initial if (test_case == "end_kernel") test_end("kernel", 32'h5E90_0011);
  initial if (test_case == "end_out") test_end("out", 32'h5E90_0012);
  initial if (test_case == "mbist") test_mbist();
  initial if (test_case == "bad_v2") test_bad_desc("bad2", 32'h5E90_0022);
  initial if (test_case == "chain_v2") test_chain("good2", 32'h5E90_0021);
  initial if (test_case == "end_kbytes") test_end("kbytes", 32'h5E90_0013);
  initial if (test_case == "kpass") test_kpass();

  initial
    if (!is_test(test_case)) begin
      $display("TEST FAILED %s: +test=%s is not a test of this bench", NAME, test_case);
      $fatal(1, "unknown or missing +test");
    end
endmodule
