// ----------------------------------------------------------------------------
// tb_rdma_idreuse: grants every third cycle while slots are freed and taken
// again: no ID reused while outstanding.
//
// Passes back to back (the next pass_start as soon as the previous pass is
// delivered, before rd_idle), each with 1..8 input groups of one to three
// 16-byte units at a random 16-byte offset (so that some regions straddle a
// burst window and give two short bursts), a kernel region of one to four
// units with its kernel pass and descriptor fetches; memory latency 1..6
// cycles, R interleaved across IDs. Two phases: AR always ready, then AR
// ready 70% of cycles with latency 1..20. Checked by the harness: no AR with
// an ID that has an outstanding burst (and lsn_rdma_chk: a_ar_id_unique), the
// burst rule, every client's data exact, rd_idle at the end. The test also
// requires the case it is for to have happened: at least 300 ARs first
// presented three cycles after the previous one (back-to-back grants) and at
// least 100 ARs whose ID completed its previous burst at most eight cycles
// before (the slot freed and taken again at once: from the last R to the AR
// of the next burst of its ID, the ROB write and read-out, the free event,
// the grant and the allocation, seven cycles at the earliest in this bench),
// counted over phase one.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=idreuse.
// ----------------------------------------------------------------------------
task automatic idr_phase(int npass, int ar_pct, int lmax, int idx0);
  ar_ready_pct = ar_pct;
  lat_min = 1;
  lat_max = lmax;
  for (int p = 0; p < npass; p++) begin
    automatic int ngrp = $urandom_range(1, 8);
    automatic
    longint
    in_base = 64'h1D_0000_0000 + 64'h1_0000 * (idx0 + p) + 16 * $urandom_range(
        0, 31
    );
    automatic longint stride = 16 * $urandom_range(1, 3);
    automatic longint koff = 16 * $urandom_range(0, 31);
    automatic longint kbytes = 16 * $urandom_range(1, 4);
    @(negedge clk);
    set_layer(64'h3D_0000_0000 + 64'h1_0000 * (idx0 + p), in_base, stride, ngrp);
    if ($urandom_range(0, 3) == 0) dsc_budget = 1;
    set_pass(p, koff, kbytes, 1'b0, 0);
    pulse_pass_start();
    wait_cond_pass(20000, $sformatf("pass %0d", idx0 + p));
  end
  wait_idle(20000, "end of phase");
endtask

task automatic test_idreuse();
  int n_b2b = 0, n_tight = 0;
  void'($urandom(32'h2D0A_0025));
  do_reset();
  axi_timeout = 32'd5000;
  r_gap_pct = 0;
  r_interleave = 1'b1;
  kd_ready_pct = 100;
  in_ready_pct = 100;
  dsc_ready_pct = 100;
  dsc_req_pct = 50;
  sel_switch_pct = 30;
  ar_log.delete();
  idr_phase(300, 100, 6, 0);
  for (int i = 1; i < ar_log.size(); i++) begin
    if (ar_log[i].t - ar_log[i-1].t == 3) n_b2b++;
    if (ar_log[i].reuse >= 0 && ar_log[i].reuse <= 8) n_tight++;
  end
  $display("%s: phase 1: %0d ARs, %0d three cycles after the previous one, %0d %s", NAME,
           ar_log.size(), n_b2b, n_tight, "of an ID freed at most eight cycles before");
  if (n_b2b < 300) fail($sformatf("only %0d back-to-back grants (at least 300 needed)", n_b2b));
  if (n_tight < 100)
    fail($sformatf("only %0d IDs taken again within eight cycles (at least 100 needed)", n_tight));
  idr_phase(200, 70, 20, 300);
  finish_test();
endtask
