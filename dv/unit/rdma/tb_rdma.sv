// ----------------------------------------------------------------------------
// tb_rdma: the lsn_rdma unit bench, one build for every test case.
//
// The harness (rdma_env.svh: DUT, memory and client models, event checks) is
// included once; each test case is a body file tb_rdma_<case>.svh whose
// header says what it checks and whose task test_<case> holds the test. The
// case is chosen at run time with +test=<case>; NAME, the name in every
// message and in the final TEST PASSED line, is then tb_rdma_<case>. A
// missing or unknown +test prints TEST FAILED and ends with a nonzero exit.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_rdma;
  localparam string CASES = {
    "stream restream starve errors timeout ecc flush reset util protocol util_groups ",
    "hbr_ecc mbist kstream clr_flush clr_grp clr_kstop clr_start clr_rand idreuse"
  };

  // +test=<case>, or "" without it
  function automatic string test_plusarg();
    string s;
    if (!$value$plusargs("test=%s", s)) s = "";
    return s;
  endfunction

  // set before time 0, so that every message of the run carries it
  string test_case = test_plusarg();
  string NAME = (test_plusarg() == "") ? "tb_rdma" : {"tb_rdma_", test_plusarg()};

  `include "rdma_env.svh"

  `include "tb_rdma_stream.svh"
  `include "tb_rdma_restream.svh"
  `include "tb_rdma_starve.svh"
  `include "tb_rdma_errors.svh"
  `include "tb_rdma_timeout.svh"
  `include "tb_rdma_ecc.svh"
  `include "tb_rdma_flush.svh"
  `include "tb_rdma_reset.svh"
  `include "tb_rdma_util.svh"
  `include "tb_rdma_protocol.svh"
  `include "tb_rdma_util_groups.svh"
  `include "tb_rdma_hbr_ecc.svh"
  `include "tb_rdma_mbist.svh"
  `include "tb_rdma_kstream.svh"
  `include "tb_rdma_clr_lib.svh"
  `include "tb_rdma_clr_flush.svh"
  `include "tb_rdma_clr_grp.svh"
  `include "tb_rdma_clr_kstop.svh"
  `include "tb_rdma_clr_start.svh"
  `include "tb_rdma_clr_rand.svh"
  `include "tb_rdma_idreuse.svh"

  initial begin
    case (test_case)
      "stream": test_stream();
      "restream": test_restream();
      "starve": test_starve();
      "errors": test_errors();
      "timeout": test_timeout();
      "ecc": test_ecc();
      "flush": test_flush();
      "reset": test_reset();
      "util": test_util();
      "protocol": test_protocol();
      "util_groups": test_util_groups();
      "hbr_ecc": test_hbr_ecc();
      "mbist": test_mbist();
      "kstream": test_kstream();
      "clr_flush": test_clr_flush();
      "clr_grp": test_clr_grp();
      "clr_kstop": test_clr_kstop();
      "clr_start": test_clr_start();
      "clr_rand": test_clr_rand();
      "idreuse": test_idreuse();
      default: begin
        NAME = "tb_rdma";
        $display("TEST FAILED %s: %s; +test=<case> with a case of: %s", NAME,
                 (test_case == "") ? "no +test given" : {"unknown test case ", test_case}, CASES);
        $fatal(1, "no test case selected");
      end
    endcase
  end
endmodule
