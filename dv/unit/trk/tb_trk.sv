// tb_trk: the lsn_trk unit bench, one build for every tracker test.
// trk_bench.svh holds the DUT, the writer and idp models and the checks,
// trk_latency.svh the tail-lookup latency checks and the bench watchdog; each
// test is a body file tb_trk_<case>.svh (its own header says what it checks)
// with a task test_<case>. The test is chosen at run time by +test=<case>
// (rw, tail, resident, ecc, busy); its task sets the name of the messages and of
// the final TEST PASSED line (trk_<case>). A missing or unknown +test prints TEST
// FAILED and ends the run with $fatal (non-zero exit).
module tb_trk;
  `include "lsn_defs.vh"
  `include "trk_bench.svh"
  `include "trk_latency.svh"
  `include "tb_trk_rw.svh"
  `include "tb_trk_tail.svh"
  `include "tb_trk_resident.svh"
  `include "tb_trk_ecc.svh"
  `include "tb_trk_busy.svh"

  initial begin
    string tcase;
    if (!$value$plusargs("test=%s", tcase)) tcase = "";
    case (tcase)
      "rw": test_rw();
      "tail": test_tail();
      "resident": test_resident();
      "ecc": test_ecc();
      "busy": test_busy();
      default: begin
        $display("TEST FAILED %s: +test=%s is not a case of tb_trk %s", name, tcase,
                 "(rw, tail, resident, ecc, busy)");
        $fatal(1, "tb_trk: missing or unknown +test");
      end
    endcase
  end
endmodule
