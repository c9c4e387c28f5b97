// tb_trk_tail: tail_line follows keep_row (the start of (keep_row, group 0)),
// tail_stable low while an update is due, never ahead of the true tail.
// keep_row moves by single steps, jumps, to the row being written and to
// rows not yet started, several times within one lookup; directed runs move
// it in the same cycle as the tracker write of (r, 0), one cycle after it,
// and onto row r+1 with the write of (r, NGRP-1) (follow mode then ends with
// the next write). Back-to-back and sparse writes, with and without reads.
// Test body of tb_trk (+test=tail), included after trk_bench.svh.

task automatic run_map_tail(input int h, input int g, input int gap, input int rp, input int kp,
                            input int ks);
  set_cfg(h, g);
  wr_gap_max = gap;
  nl_max = 9;
  start_pass(1'b0);
  rd_pct = rp;
  keep_pct = kp;
  keep_sync = ks;
  wr_on = 1'b1;
  rd_on = (rp > 0);
  keep_on = (kp > 0);
  wait_written();
  // the idp finishes the map: keep_row moves to the last rows
  repeat (200) @(posedge clk);
  wr_on = 1'b0;
  keep_sync = 0;
  quiet();
endtask

task automatic test_tail();
  name = "trk_tail";
  bench_reset();
  run_map_tail(60, 1, 0, 0, 10, 0);
  run_map_tail(60, 3, 2, 30, 20, 0);
  run_map_tail(80, 2, 6, 50, 40, 0);
  run_map_tail(40, 4, 0, 70, 60, 0);
  run_map_tail(50, 1, 0, 0, 0, 1);
  run_map_tail(50, 3, 0, 40, 0, 1);
  run_map_tail(50, 1, 0, 0, 0, 2);
  run_map_tail(50, 3, 1, 40, 0, 2);
  run_map_tail(50, 1, 0, 0, 0, 3);
  run_map_tail(50, 3, 0, 40, 0, 3);
  run_map_tail(50, 2, 3, 40, 0, 3);
  if (n_tail_chk < 1000) fail($sformatf("only %0d stable tail checks", n_tail_chk));
  if (n_lat_tail < 50)
    fail($sformatf("only %0d tail answers checked in their due cycle", n_lat_tail));
  finish_test();
endtask
