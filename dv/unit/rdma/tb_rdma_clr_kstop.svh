// ----------------------------------------------------------------------------
// tb_rdma_clr_kstop: kd_stop in each cycle from 0 to 4 after a kernel grant,
// reads outstanding, then an immediate kernel restart.
//
// The scenarios of tb_rdma_clr_flush (tb_rdma_clr_lib.svh). Target grants of
// the kernel client in the calibration run: its second grant, the first grant
// of a reused ID, the reused ID granted soonest after its previous burst, its
// middle and its last grant. For each target and d = 0..4: kd_stop in cycle G +
// d, kp_start of a new kernel region one cycle later (the earliest the loader's
// ordering allows). Then target beats (the tenth and the middle kernel beat
// taken), kd_stop from four cycles before the beat to the beat's cycle, so that
// kernel beats are in the read pipeline and the output FIFO. Each beat target
// is run with the immediate restart and with the restart twelve cycles later: a
// beat of the cleared client that reaches an output FIFO after the clear is
// offered then, where the clear of a restart right after it would drop it
// unseen. Checked: the replay up to the stop; no kernel AR of the stopped
// region from the cycle after the stop, at most two before it that were
// allocated before it, none of their beats delivered; no kernel beat of the
// stopped region from the next cycle; kd_gen flipped by the kp_start; the
// groups exact; the new kernel region exact; rd_idle at the end.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=clr_kstop.
// ----------------------------------------------------------------------------
task automatic test_clr_kstop();
  void'($urandom(32'h2D0A_0023));
  for (int sc = 0; sc < 2; sc++) begin
    int tg[$];
    int tb[$];
    clr_calibrate(sc);
    clr_targets(1, 1, 1, tg);
    foreach (tg[j]) begin
      for (int d = 0; d <= 4; d++) begin
        string what = $sformatf(
            "scenario %0d, grant %0d (kernel, ID %0d), kd_stop at +%0d",
            sc,
            tg[j],
            clr_cal[tg[j]].id,
            d
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal[tg[j]].g + d;
        clr_pulse(2, 0, t);
        clr_kstart(t + 1, CLR_KOFF2);
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
    clr_beat_targets(1, 1, tb);
    foreach (tb[j]) begin
      for (int r = 0; r < 10; r++) begin
        int k = r % 5;
        int late = r / 5;
        string what = $sformatf(
            "scenario %0d, kernel beat %0d, kd_stop %0d cycles before it%s",
            sc,
            tb[j],
            k,
            (late != 0) ? ", the restart twelve cycles later" : ""
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal_beats[tb[j]].t - k;
        clr_pulse(2, 0, t);
        clr_kstart(t + ((late != 0) ? 12 : 1), CLR_KOFF2);
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
  end
  $display("%s: %0d runs", NAME, clr_runs);
  finish_test();
endtask
