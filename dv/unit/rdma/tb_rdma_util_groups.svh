// ----------------------------------------------------------------------------
// tb_rdma_util_groups: R-channel utilization with 1, 2, 4 and 8 input groups
// (requirements: at least 90% read-channel utilization with a 150-cycle
// memory latency; architecture page, sections 5 and 11; read DMA page, slot
// policy and Verification, multi-group read rate).
//
// Read latency 190 core cycles (150 bus cycles at 400 MHz seen from the
// 500 MHz core), AR ready always, R one beat per cycle whenever a beat is due
// (whole bursts, not interleaved), both clients ready every cycle. The input
// consumer parses rows in the order the architecture gives (row y of group
// 0, 1, .., N-1, then row y+1): in_sel (and rsv_grp) stays on a group until
// it has taken L beats of it, waiting on it when it has no beat, then moves
// to the next group that has not ended. Two sets of loads, each measured for
// N = 1, 2, 4 and 8:
//  * the read DMA page's set: a 16 KB kernel region and N groups of 64/N KB,
//    rows of L = 16, 144/N and 256 beats;
//  * the initial input load of a 3x3 layer with 128 input maps, 32 columns
//    and 14 rows at 50% density, as N group streams of CPG = 128/N channels:
//    a row of a group is 36*CPG bytes and the stride 14 rows; a 2 KB kernel
//    region beside it.
// The figure of each load is R handshakes / cycles from the first AR to the
// last R, and each must be at least 90%. Every load is measured before the
// verdict; data, order and the burst rule are checked by the harness.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=util_groups.
// ----------------------------------------------------------------------------
localparam int UG_ROWS = 14;  // rows of the input map
localparam int UG_ROW_BYTES_PER_CH = 36;  // bytes of a row per channel of its group
localparam longint UG_KBYTES = 2048;

task automatic ug_measure(int ngrp, longint kbytes, longint stride, int row_beats, int idx,
                          output real u);
  @(negedge clk);
  // start on group 0, the first group the unpacker parses
  sel_row_beats = 0;
  sel_fixed = 0;
  repeat (2) @(negedge clk);
  sel_fixed = -1;
  sel_row_cnt = 0;
  sel_row_beats = row_beats;
  n_r = 0;
  n_rd_beat = 0;
  first_ar_cyc = -1;
  last_r_cyc = -1;
  set_layer(64'h1C_0000_0000 + 64'h100_0000 * idx, 64'h2C_0000_0000 + 64'h100_0000 * idx, stride,
            ngrp);
  run_pass(idx, 0, kbytes, 1'b0, 0, 1000000, $sformatf("%0d groups", ngrp));
  u = 100.0 * real'(n_r) / real'(last_r_cyc - first_ar_cyc + 1);
  $display("%s: %0d groups, stride %0d bytes, rows of %0d beats, kernel %0d bytes:", NAME, ngrp,
           stride, row_beats, kbytes);
  $display("%s:   %0d R beats in %0d cycles from the first AR to the last R: %0.1f%%", NAME, n_r,
           last_r_cyc - first_ar_cyc + 1, u);
  sel_row_beats = 0;
endtask

task automatic test_util_groups();
  int ngrps[4] = '{1, 2, 4, 8};
  string res[$];
  string bad = "";
  int idx = 0;
  void'($urandom(32'h2D0A_0012));
  do_reset();
  ar_ready_pct = 100;
  r_gap_pct = 0;
  lat_min = 190;
  lat_max = 190;
  r_interleave = 1'b0;
  kd_ready_pct = 100;
  in_ready_pct = 100;
  dsc_ready_pct = 100;
  // the read DMA page's loads
  foreach (ngrps[i]) begin
    int n = ngrps[i];
    int ls[3] = '{16, 144 / n, 256};
    foreach (ls[j]) begin
      real u;
      ug_measure(n, 16 * 1024, 64 * 1024 / n, ls[j], idx++, u);
      res.push_back($sformatf("N=%0d L=%0d: %0.1f%%", n, ls[j], u));
      if (u < 90.0) bad = {bad, " ", res[$]};
    end
  end
  // the 3x3 layer's initial input load
  foreach (ngrps[i]) begin
    int n = ngrps[i];
    int cpg = 128 / n;
    longint row_bytes = UG_ROW_BYTES_PER_CH * cpg;
    real u;
    ug_measure(n, UG_KBYTES, UG_ROWS * row_bytes, int'(row_bytes / BB), idx++, u);
    res.push_back($sformatf("3x3 layer N=%0d CPG=%0d: %0.1f%%", n, cpg, u));
    if (u < 90.0) bad = {bad, " ", res[$]};
  end
  foreach (res[i]) $display("%s: R-channel utilization %s (target 90%%)", NAME, res[i]);
  if (bad != "") fail({"R-channel utilization below the 90% target:", bad});
  finish_test();
endtask
