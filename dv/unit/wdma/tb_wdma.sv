// ----------------------------------------------------------------------------
// tb_wdma: the lsn_wdma unit bench, one build for every test case.
//
// The harness (wdma_env.svh: DUT, producer, write-back requester and memory
// models, event checks) is included once; each test case is a body file
// tb_wdma_<case>.svh whose header says what it checks and whose task
// test_<case> holds the test. The
// case is chosen at run time with +test=<case>; NAME, the name in every
// message and in the final TEST PASSED line, is then tb_wdma_<case>. A
// missing or unknown +test prints TEST FAILED and ends with a nonzero exit.
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_wdma;
  localparam string CASES = "stream bound wb berr timeout ecc flush reset util protocol early_b";

  // +test=<case>, or "" without it
  function automatic string test_plusarg();
    string s;
    if (!$value$plusargs("test=%s", s)) s = "";
    return s;
  endfunction

  // set before time 0, so that every message of the run carries it
  string test_case = test_plusarg();
  string NAME = (test_plusarg() == "") ? "tb_wdma" : {"tb_wdma_", test_plusarg()};

  `include "wdma_env.svh"

  `include "tb_wdma_stream.svh"
  `include "tb_wdma_bound.svh"
  `include "tb_wdma_wb.svh"
  `include "tb_wdma_berr.svh"
  `include "tb_wdma_timeout.svh"
  `include "tb_wdma_ecc.svh"
  `include "tb_wdma_flush.svh"
  `include "tb_wdma_reset.svh"
  `include "tb_wdma_util.svh"
  `include "tb_wdma_protocol.svh"
  `include "tb_wdma_early_b.svh"

  initial begin
    case (test_case)
      "stream": test_stream();
      "bound": test_bound();
      "wb": test_wb();
      "berr": test_berr();
      "timeout": test_timeout();
      "ecc": test_ecc();
      "flush": test_flush();
      "reset": test_reset();
      "util": test_util();
      "protocol": test_protocol();
      "early_b": test_early_b();
      default: begin
        NAME = "tb_wdma";
        $display("TEST FAILED %s: %s; +test=<case> with a case of: %s", NAME,
                 (test_case == "") ? "no +test given" : {"unknown test case ", test_case}, CASES);
        $fatal(1, "no test case selected");
      end
    endcase
  end
endmodule
