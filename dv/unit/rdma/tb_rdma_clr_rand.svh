// ----------------------------------------------------------------------------
// tb_rdma_clr_rand: clears of a client at random points under AR
// back-pressure, R interleaving and client back-pressure, each followed by
// an immediate restart.
//
// 80 rounds, each a pass with 1..8 groups, a kernel region and descriptor
// fetches under random knobs (AR ready 40..100%, latency 1..190 cycles, R
// gaps and interleaving, client ready 30..100%, in_sel switching), with one
// to three clears at random cycles: flush (the pass restarted on the same
// regions once the AR buffer has been seen empty, at least two cycles
// later), in_grp_done of a running group, kd_stop (kp_start of a new kernel
// region one to five cycles later), or kp_start of a new kernel region.
// Checked by the harness (bp_rgn): an AR of a cleared region after the clear
// only while AR has been presented in every cycle since the clear and among
// the first two ARs taken since it (the AR buffer), none of their beats
// delivered; every delivered beat exact and in order; in_avail of a stopped
// group low from the next cycle; rd_idle at the end of every round.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=clr_rand.
// ----------------------------------------------------------------------------
function automatic void cr_drop(int c, longint t);
  bp_rgn_t o;
  if (c == 0) begin
    o.lo = DSC_LO;
    o.hi = DSC_HI - 1;
  end else begin
    if (cl_hi[c] < cl_lo[c]) return;
    o.lo = cl_lo[c];
    o.hi = cl_hi[c];
  end
  o.clr_t = t;
  o.lim = 64'h7FFF_FFFF_FFFF_FFFF;
  o.k0 = 0;
  o.gap = 1'b0;
  bp_rgn.push_back(o);
endfunction

task automatic test_clr_rand();
  int n_kind[4] = '{0, 0, 0, 0};
  void'($urandom(32'h2D0A_0026));
  do_reset();
  axi_timeout = 32'd20000;
  chk_avail_stop = 1'b1;
  for (int rd = 0; rd < 80; rd++) begin
    automatic int ngrp = $urandom_range(1, 8);
    automatic longint kbase = 64'h1E_0000_0000 + 64'h100_0000 * rd;
    automatic longint koff = 0;
    automatic int nclr = $urandom_range(1, 3);
    ar_ready_pct = $urandom_range(40, 100);
    r_gap_pct = $urandom_range(0, 20);
    lat_min = $urandom_range(1, 100);
    lat_max = lat_min + $urandom_range(0, 90);
    r_interleave = $urandom_range(0, 1);
    kd_ready_pct = $urandom_range(30, 100);
    in_ready_pct = $urandom_range(30, 100);
    sel_switch_pct = 20;
    dsc_req_pct = 5;
    dsc_budget = $urandom_range(0, 3);
    bp_rgn.delete();
    @(negedge clk);
    set_layer(kbase, 64'h2E_0000_0000 + 64'h100_0000 * rd, 16 * $urandom_range(8, 200), ngrp);
    set_pass(0, koff, 16 * $urandom_range(16, 600), 1'b0, 0);
    pulse_pass_start();
    for (int k = 0; k < nclr; k++) begin
      automatic int kind = $urandom_range(0, 3);
      int cand[$];
      repeat ($urandom_range(3, 300)) @(negedge clk);
      // the next rising edge is that of cycle cyc + 1: the clear's cycle
      case (kind)
        0: begin
          automatic int first = bp_rgn.size();  // the descriptor's entry, always made
          for (int c = 0; c < NCL; c++) cr_drop(c, cyc + 1);
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
          @(negedge clk);
          while (!bp_rgn[first].gap) @(negedge clk);
          // every region restarts (same addresses): the entries end here
          foreach (bp_rgn[i]) bp_rgn[i].lim = cyc + 1;
          koff += 64'h10_0000;
          set_pass(1, koff, 16 * $urandom_range(16, 600), 1'b0, 0);
          pulse_pass_start();
        end
        1: begin
          for (int g = 0; g < ngrp; g++)
          if (!grp_stopped[g] && !grp_pulse_q[g] && exp_beats[2+g].size() != 0) cand.push_back(g);
          if (cand.size() == 0) continue;
          begin
            automatic int g = cand[$urandom_range(0, cand.size()-1)];
            cr_drop(2 + g, cyc + 1);
            in_grp_done[g] = 1'b1;  // the client model drives it low again at the edge
            @(negedge clk);
          end
        end
        2: begin
          if (exp_beats[1].size() == 0 || k_stopped || k_held) continue;
          cr_drop(1, cyc + 1);
          kd_stop = 1'b1;
          @(negedge clk);
          repeat ($urandom_range(0, 4)) @(negedge clk);
          koff += 64'h10_0000;
          start_kpass(koff, 16 * $urandom_range(16, 600), -1);
        end
        default: begin
          // the kernel stream starts one cycle after kp_start
          cr_drop(1, cyc + 2);
          koff += 64'h10_0000;
          kp_koff = koff[31:0];
          kp_kbytes = 32'(16 * $urandom_range(16, 600));
          k_preset = 1'b0;
          k_stop_after = -1;
          kp_start = 1'b1;
          after_flush = 1'b0;
          last_start_cyc = cyc + 1;
          @(negedge clk);
          kp_start = 1'b0;
        end
      endcase
      n_kind[kind]++;
    end
    wait_cond_pass(400000, $sformatf("round %0d", rd));
    wait_idle(20000, $sformatf("round %0d", rd));
  end
  $display("%s: clears: %0d flush, %0d in_grp_done, %0d kd_stop, %0d kp_start; %0d dropped ARs",
           NAME, n_kind[0], n_kind[1], n_kind[2], n_kind[3], n_old_ar);
  if (n_kind[0] == 0 || n_kind[1] == 0 || n_kind[2] == 0 || n_kind[3] == 0)
    fail("a kind of clear did not happen");
  finish_test();
endtask
