// ----------------------------------------------------------------------------
// tb_rdma_clr_start: a stream start in each cycle from 0 to 4 after a grant
// of its client, reads outstanding.
//
// The scenarios of tb_rdma_clr_flush (tb_rdma_clr_lib.svh). A start drops what
// is left of the client's region (read DMA page, Client regions and bursts):
//  * kernel: kp_start of a new region; the kernel stream starts one cycle after
//    it, so kp_start goes in cycle G - 1 + d, d = 0..5 (the stream start in
//    G + d);
//  * groups: pass_start without a kernel pass, which starts group g in cycle
//    pass_start + g + 1; pass_start goes in cycle G + d - g - 1, d = 0..4, for
//    a grant of group g (all groups restart on their regions).
// Target grants as in tb_rdma_clr_kstop (kernel) and tb_rdma_clr_grp (groups);
// then target beats (tb_rdma_clr_lib.svh: the tenth and the middle beat of the
// kernel and of the groups), the stream of the beat's client started from four
// cycles before the beat to the beat's cycle. Checked: the replay up to the
// start; no AR of the dropped region in the three cycles after the stream
// start, at most two before it that were allocated before it, none of their
// beats delivered; the old region's beats exact up to the start, the new
// region's from its start; rd_idle at the end.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=clr_start.
// ----------------------------------------------------------------------------
task automatic test_clr_start();
  void'($urandom(32'h2D0A_0024));
  for (int sc = 0; sc < 2; sc++) begin
    int tk[$];
    int tg[$];
    int tb[$];
    clr_calibrate(sc);
    clr_targets(1, 1, 1, tk);
    foreach (tk[j]) begin
      for (int d = 0; d <= 5; d++) begin
        string what = $sformatf(
            "scenario %0d, grant %0d (kernel, ID %0d), kernel stream start at +%0d",
            sc,
            tk[j],
            clr_cal[tk[j]].id,
            d
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal[tk[j]].g + d - 1;
        clr_kstart(t, CLR_KOFF2);
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
    clr_targets(2, 2 + CLR_NGRP - 1, 1, tg);
    foreach (tg[j]) begin
      for (int d = 0; d <= 4; d++) begin
        int g = clr_cal[tg[j]].cli - 2;
        string what = $sformatf(
            "scenario %0d, grant %0d (group %0d, ID %0d), group start at +%0d",
            sc,
            tg[j],
            g,
            clr_cal[tg[j]].id,
            d
        );
        longint t;
        clr_init(sc);
        t = clr_p + clr_cal[tg[j]].g + d - g - 1;
        if (t <= clr_p + 1) fail({what, ": bench: the restart would precede the first pass_start"});
        clr_restart_groups(t);
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
    // the stream starts from four cycles before a beat of its client to the
    // beat's own cycle
    begin
      int tb2[$];
      clr_beat_targets(1, 1, tb);
      clr_beat_targets(2, 1 + CLR_NGRP, tb2);
      tb = {tb, tb2};
    end
    foreach (tb[j]) begin
      for (int k = 0; k <= 4; k++) begin
        int c = clr_cal_beats[tb[j]].cli;
        string what = $sformatf(
            "scenario %0d, beat %0d (client %0d), stream start %0d cycles before it",
            sc,
            tb[j],
            c,
            k
        );
        longint t;
        clr_init(sc);
        if (c == 1) begin
          t = clr_p + clr_cal_beats[tb[j]].t - k - 1;
          clr_kstart(t, CLR_KOFF2);
        end else begin
          t = clr_p + clr_cal_beats[tb[j]].t - k - (c - 2) - 1;
          if (t <= clr_p + 1)
            fail({what, ": bench: the restart would precede the first pass_start"});
          clr_restart_groups(t);
        end
        clr_finish_run(what);
        clr_check_replay(t - clr_p, what);
      end
    end
  end
  $display("%s: %0d runs", NAME, clr_runs);
  finish_test();
endtask
