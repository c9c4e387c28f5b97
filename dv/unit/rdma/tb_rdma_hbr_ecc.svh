// ----------------------------------------------------------------------------
// tb_rdma_hbr_ecc: SEC-DED of the head-buffer RAM (read DMA page: Head-buffer
// RAM; Timeout, errors, flush: ECC and error injection).
//
// Six injections, single (inj_ecc 01) and double (10, 11) in turn, into the
// staging region of group g = ngrp - 1 (ngrp = 1, 3, 8, 2, 5, 8), whose
// region is 64 beats. The last burst of group g is withheld until every other
// beat of the pass has been delivered; then the consumer stops taking beats,
// the burst is released, and inj_ecc is raised three cycles after its last R
// handshake, after that beat's ROB write (R1): the next write is then a
// head-buffer write of one of the burst's last beats (no R beat and no ROB
// write follow); after inj_done the consumer takes the group again, and the
// corrupted row is decoded when it is read. Checked: inj_done once; exactly one rob_ce_ev (single) or
// rob_ue_ev (double), whose rob_err_addr is 0x800 + 256*g + i for one of the
// last six beats i of the group (staging rows from 256*g at pass_start);
// with a single error every beat delivered exact (corrected), with a double
// error every beat but that one exact; no ROB-row event; every pass ends
// idle.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=hbr_ecc.
// ----------------------------------------------------------------------------
task automatic test_hbr_ecc();
  int ngrps[6] = '{1, 3, 8, 2, 5, 8};
  void'($urandom(32'h2D0A_0013));
  do_reset();
  axi_timeout = 32'd20000;
  ar_ready_pct = 100;
  r_gap_pct = 0;
  lat_min = 20;
  lat_max = 60;
  r_interleave = 1'b0;
  kd_ready_pct = 100;
  sel_switch_pct = 20;
  foreach (ngrps[i]) begin
    automatic int ce0 = n_ce, ue0 = n_ue, d0 = n_inj_done;
    int g = ngrps[i] - 1;
    int nb = 64;
    int k;
    rng_t h;
    longint last_burst;
    int held_beats;
    @(negedge clk);
    in_ready_pct = 100;
    set_layer(64'h17_0000_0000 + 64'h1000 * i, 64'h27_0000_0000 + 64'h10_0000 * i, nb * BB,
              ngrps[i]);
    set_pass(i, 0, 16 * 64, 1'b0, 0);
    last_burst = exp_bursts[2+g][exp_bursts[2+g].size()-1].addr;
    h.lo = last_burst;
    h.hi = last_burst + 1;
    hold_rng.push_back(h);
    withhold_on = 1'b1;
    inj_row = -1;
    inj_hbr = 1'b1;
    inj_ecc_double = (i % 2 == 1);
    hbr_cand.delete();
    hbr_bad_addr = -1;
    for (int b = nb - 6; b < nb; b++)
    hbr_cand[32'h800+256*g+b] = cfg_in_base + g * cfg_in_str + b * BB;
    held_beats = int'((cfg_in_base + g * cfg_in_str + nb * BB - last_burst) / BB);
    pulse_pass_start();
    // everything but the withheld burst delivered
    k = 0;
    while (!(outstanding() == 1 && exp_bursts[2+g].size() == 0 && exp_beats[1].size() == 0 &&
             exp_beats[2+g].size() == held_beats && grp_all_but(
        g
    ))) begin
      @(negedge clk);
      if (++k > 100000)
        fail($sformatf("injection %0d: the pass does not reach the withheld burst", i));
    end
    in_ready_pct = 0;
    repeat (5) @(negedge clk);
    withhold_on = 1'b0;
    k = 0;
    while (outstanding() != 0) begin
      @(negedge clk);
      if (++k > 1000) fail($sformatf("injection %0d: the withheld burst was not answered", i));
    end
    // the last R handshake was at the edge before this falling edge and its
    // ROB write (R1) at the next edge: raise the request one cycle after that
    repeat (2) @(negedge clk);
    inj_ecc = inj_ecc_double ? ((i % 4 == 1) ? 2'b10 : 2'b11) : 2'b01;
    inj_pending = 1'b1;
    // the write takes the request; the error is found when the row is read,
    // once the consumer takes the group again
    k = 0;
    while (n_inj_done == d0) begin
      @(negedge clk);
      if (++k > 200) fail($sformatf("injection %0d: no inj_done (no head-buffer write)", i));
    end
    in_ready_pct = 100;
    k = 0;
    while (n_ce == ce0 && n_ue == ue0) begin
      @(negedge clk);
      if (++k > 2000) fail($sformatf("injection %0d: no ECC event of the head-buffer RAM", i));
    end
    in_ready_pct = 100;
    wait_cond_pass(100000, $sformatf("injection %0d", i));
    wait_idle(2000, $sformatf("injection %0d", i));
    hold_rng.delete();
    withhold_on = 1'b1;
    if (n_inj_done != d0 + 1) fail($sformatf("injection %0d: %0d inj_done", i, n_inj_done - d0));
    if (inj_ecc_double ? (n_ue != ue0 + 1 || n_ce != ce0) : (n_ce != ce0 + 1 || n_ue != ue0))
      fail($sformatf(
           "injection %0d (%s): %0d rob_ce_ev, %0d rob_ue_ev",
           i,
           inj_ecc_double ? "double" : "single",
           n_ce - ce0,
           n_ue - ue0
           ));
    if (inj_ecc_double && hbr_bad_addr >= 0 && hbr_bad_addr != inj_beat_addr)
      fail($sformatf("injection %0d: beat %010h delivered corrupted, the event names %010h", i,
                     hbr_bad_addr, inj_beat_addr));
    if (inj_ecc_double && hbr_bad_addr < 0)
      $display("%s: injection %0d: the corrupted beat's data happened to be exact", NAME, i);
    $display("%s: injection %0d (%s) reported at %03h: group %0d, staging row %0d", NAME, i,
             inj_ecc_double ? "double" : "single", inj_row, g, inj_row - 32'h800 - 256 * g);
    inj_row = -1;
    inj_hbr = 1'b0;
  end
  finish_test();
endtask

// every group other than g has stopped (its region delivered)
function automatic bit grp_all_but(int g);
  for (int k = 0; k < 8; k++) if (k != g && !grp_stopped[k]) return 1'b0;
  return 1'b1;
endfunction
