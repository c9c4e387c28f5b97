// ----------------------------------------------------------------------------
// tb_rdma_clr_flush: flush in each cycle from 0 to 4 after a grant, reads
// outstanding, then an immediate restart.
//
// Two scenarios (memory latency 60 and 190 cycles; a 16 KB kernel region, three
// input groups of 4 KB and a descriptor fetch; AR always ready, R whole bursts
// in the order they fall due, clients always ready, the input consumer parsing
// rows of 16 beats). Target grants of the calibration run (see
// tb_rdma_clr_lib.svh): the third grant, the first grant of a reused ID, the
// reused ID granted soonest after its previous burst, the middle and the last
// grant of the pass, and the descriptor's grant. For each target and d = 0..4:
// flush in cycle G + d, pass_start with a new kernel region two cycles later
// (before the dropped bursts have drained). Then target beats (the tenth and
// the middle beat taken by the kernel and the groups), the flush from four
// cycles before the beat to the beat's cycle, so that beats are in the read
// pipeline and the output FIFOs. Each beat target is run with the immediate
// restart and with the restart twelve cycles later: a beat of the cleared
// client that reaches an output FIFO after the clear is offered then, where the
// clear of a restart right after it would drop it unseen. Checked: the replay
// up to the flush; no AR from the cycle after the flush until the restart, at
// most two before it that were allocated before it, none of their beats
// delivered; no client beat from two cycles after the flush; the restarted pass
// exact (kernel, three groups, in_end, kd_last); rd_idle at the end (every slot
// free, the dropped ones included).
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=clr_flush.
// ----------------------------------------------------------------------------
task automatic test_clr_flush();
  void'($urandom(32'h2D0A_0021));
  for (int sc = 0; sc < 2; sc++) begin
    int tg[$];
    int td[$];
    int tb[$];
    clr_calibrate(sc);
    clr_targets(0, NCL - 1, 2, tg);
    clr_targets(0, 0, 0, td);
    if (td.size() == 0) fail("calibration run: no descriptor grant");
    begin
      bit dup = 1'b0;
      foreach (tg[j]) if (tg[j] == td[0]) dup = 1'b1;
      if (!dup) tg.push_back(td[0]);
    end
    foreach (tg[j]) begin
      for (int d = 0; d <= 4; d++) begin
        string what = $sformatf(
            "scenario %0d, grant %0d (client %0d, ID %0d), flush at +%0d",
            sc,
            tg[j],
            clr_cal[tg[j]].cli,
            clr_cal[tg[j]].id,
            d
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal[tg[j]].g + d;
        clr_pulse(0, 0, t);
        if (outstanding() == 0) fail({what, ": nothing outstanding at the flush"});
        clr_restart_pass(t + 2);
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
        if (verbose) $display("%s: %s: %0d dropped ARs", NAME, what, n_old_ar);
      end
    end
    clr_beat_targets(1, NCL - 1, tb);
    foreach (tb[j]) begin
      for (int r = 0; r < 10; r++) begin
        int k = r % 5;
        int late = r / 5;
        string what = $sformatf(
            "scenario %0d, beat %0d (client %0d), flush %0d cycles before it%s",
            sc,
            tb[j],
            clr_cal_beats[tb[j]].cli,
            k,
            (late != 0) ? ", the restart twelve cycles later" : ""
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal_beats[tb[j]].t - k;
        clr_pulse(0, 0, t);
        clr_restart_pass(t + ((late != 0) ? 12 : 2));
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
  end
  $display("%s: %0d runs", NAME, clr_runs);
  finish_test();
endtask
