// ----------------------------------------------------------------------------
// tb_rdma_util_groups: R-channel utilization with 1, 2, 4 and 8 input groups
// (requirements: at least 90% read-channel utilization with a 150-cycle
// memory latency; architecture page, sections 5 and 11; read DMA page, slot
// policy).
//
// The initial input load of a 3x3 layer with 128 input maps, 32 columns and
// 14 rows at 50% density, stored as NGRP group streams of CPG = 128/NGRP
// channels: a row of a group is 32*CPG/16 segments and 32*CPG/2 values, 36*CPG
// bytes, and the group stride is 14 such rows. The unpacker model parses the
// rows in the order the architecture gives (row y of group 0, 1, .., NGRP-1,
// then row y+1): in_sel (and rsv_grp) stays on a group until it has taken
// that group's row, waiting on it when it has no beat, and then moves to the
// next group. A kernel region of 2 KB runs beside it so that the input groups
// set the figure. Read latency 190 core cycles (150 bus cycles at 400 MHz
// seen from the 500 MHz core), AR ready always, R without gaps, both clients
// ready every cycle. The figure for each group count is R handshakes /
// cycles from the first AR to the last R, and each must be at least 90%.
// Every group count is measured before the verdict; data, order and the
// burst rule are checked by the harness as in every case.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=util_groups.
// ----------------------------------------------------------------------------
localparam int UG_ROWS = 14;  // rows of the input map
localparam int UG_ROW_BYTES_PER_CH = 36;  // bytes of a row per channel of its group
localparam longint UG_KBYTES = 2048;

task automatic ug_measure(int ngrp, int idx, output real u);
  int cpg = 128 / ngrp;
  longint row_bytes = UG_ROW_BYTES_PER_CH * cpg;
  longint stride = UG_ROWS * row_bytes;
  @(negedge clk);
  // start on group 0, the first group the unpacker parses
  sel_row_beats = 0;
  sel_fixed = 0;
  repeat (2) @(negedge clk);
  sel_fixed = -1;
  sel_row_cnt = 0;
  sel_row_beats = int'(row_bytes / BB);
  n_r = 0;
  n_rd_beat = 0;
  first_ar_cyc = -1;
  last_r_cyc = -1;
  set_layer(64'h1C_0000_0000 + 64'h100_0000 * idx, 64'h2C_0000_0000 + 64'h100_0000 * idx, stride,
            ngrp);
  run_pass(idx, 0, UG_KBYTES, 1'b0, 0, 1000000, $sformatf("%0d groups", ngrp));
  u = 100.0 * real'(n_r) / real'(last_r_cyc - first_ar_cyc + 1);
  $display("%s: %0d groups (CPG %0d, rows of %0d beats, stride %0d bytes):", NAME, ngrp, cpg,
           row_bytes / BB, stride);
  $display("%s:   %0d R beats in %0d cycles from the first AR to the last R: %0.1f%%", NAME, n_r,
           last_r_cyc - first_ar_cyc + 1, u);
  sel_row_beats = 0;
endtask

task automatic test_util_groups();
  int ngrps[4] = '{1, 2, 4, 8};
  real u[4];
  string bad = "";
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
  foreach (ngrps[i]) ug_measure(ngrps[i], i, u[i]);
  foreach (ngrps[i]) begin
    $display("%s: R-channel utilization with %0d group%s: %0.1f%% (target 90%%)", NAME, ngrps[i],
             (ngrps[i] == 1) ? "" : "s", u[i]);
    if (u[i] < 90.0) bad = {bad, $sformatf(" %0d groups %0.1f%%;", ngrps[i], u[i])};
  end
  if (bad != "") fail({"R-channel utilization below the 90% target:", bad});
  finish_test();
endtask
