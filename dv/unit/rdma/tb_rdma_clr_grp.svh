// ----------------------------------------------------------------------------
// tb_rdma_clr_grp: in_grp_done of a group in each cycle from 0 to 4 after a
// grant of that group, reads outstanding, then an immediate restart.
//
// The scenarios of tb_rdma_clr_flush (tb_rdma_clr_lib.svh). Target grants of
// the groups in the calibration run: the second group grant, the first grant of
// a reused ID, the reused ID granted soonest after its previous burst, the
// middle and the last group grant. For each target and d = 0..4: in_grp_done of
// the granted group in cycle G + d, pass_start one cycle later (all three
// groups restart on their regions; the kernel region goes on). Then target
// beats (the tenth and the middle beat taken by the groups), in_grp_done of the
// beat's group from four cycles before the beat to the beat's cycle, so that
// its beats are in the read pipeline, staging and the output FIFO. Each beat
// target is run with the immediate restart and with the restart twelve cycles
// later: a beat of the cleared client that reaches an output FIFO after the
// clear is offered then, where the clear of a restart right after it would drop
// it unseen. Checked: the replay up to the stop; no AR of the stopped group
// from the cycle after the stop, at most two before it that were allocated
// before it, none of their beats delivered; in_avail of the stopped group low
// from the next cycle until its restart; the other groups' and the kernel's
// beats exact while the stopped group's bursts drain; the restarted groups
// exact from their region start; rd_idle at the end.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=clr_grp.
// ----------------------------------------------------------------------------
task automatic test_clr_grp();
  void'($urandom(32'h2D0A_0022));
  for (int sc = 0; sc < 2; sc++) begin
    int tg[$];
    int tb[$];
    clr_calibrate(sc);
    clr_targets(2, 2 + CLR_NGRP - 1, 1, tg);
    foreach (tg[j]) begin
      for (int d = 0; d <= 4; d++) begin
        int g = clr_cal[tg[j]].cli - 2;
        string what = $sformatf(
            "scenario %0d, grant %0d (group %0d, ID %0d), in_grp_done at +%0d",
            sc,
            tg[j],
            g,
            clr_cal[tg[j]].id,
            d
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal[tg[j]].g + d;
        clr_pulse(1, g, t);
        clr_restart_groups(t + 1);
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
    clr_beat_targets(2, 2 + CLR_NGRP - 1, tb);
    foreach (tb[j]) begin
      for (int r = 0; r < 10; r++) begin
        int k = r % 5;
        int late = r / 5;
        int g = clr_cal_beats[tb[j]].cli - 2;
        string what = $sformatf(
            "scenario %0d, beat %0d (group %0d), in_grp_done %0d cycles before it%s",
            sc,
            tb[j],
            g,
            k,
            (late != 0) ? ", the restart twelve cycles later" : ""
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal_beats[tb[j]].t - k;
        clr_pulse(1, g, t);
        clr_restart_groups(t + ((late != 0) ? 12 : 1));
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
  end
  $display("%s: %0d runs", NAME, clr_runs);
  finish_test();
endtask
