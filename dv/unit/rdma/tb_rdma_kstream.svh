// ----------------------------------------------------------------------------
// tb_rdma_kstream: the kernel client's kernel passes (read DMA page, Kernel
// client): kp_start with its own region, kd_stop, kd_gen.
//
// Layers of 3..8 kernel passes as the sequencer and the loader drive them:
//  * compressed: part k starts where part k-1 ended and every region runs to
//    KERNEL_BYTES; the consumer takes the part's beats (random length) and
//    stops the region with kd_stop, the next kp_start 4..30 cycles later (the
//    stop reaches the read DMA before the next start); the last part may end
//    at KERNEL_BYTES (kd_last, no stop);
//  * dense: exact regions taken to kd_last, no stop;
//  * a kp_start that drops a region still streaming (no stop; the next
//    region elsewhere), and a flush in the middle of a region (kd_gen back
//    to its reset value).
// Kernel passes start alone or with a pass_start of input groups (the
// prefetch shares the read channel with the input of the running pass).
// Random latency, AR back-pressure, R gaps and interleaving, kd_ready gaps.
// Checked (rdma_env.svh): every AR against the burst rule of the region (so
// no read past KERNEL_BYTES), beats exact and in order, kd_last on the
// region's last beat, kd_gen flipped by every kp_start and cleared by flush,
// no kd_valid from the cycle after kd_stop, at most two ARs after a stop or a
// dropping start and none of their data delivered, no kernel beat from a
// kp_start cycle until the client's clear two cycles later, rd_idle at the end.
//
// Test case of the tb_rdma bench (tb_rdma.sv), selected with +test=kstream.
// ----------------------------------------------------------------------------
task automatic kstream_wait(int limit, string what);
  int n = 0;
  while (!((k_stopped || exp_beats[1].size() == 0) && pass_delivered() &&
           exp_beats[0].size() == 0)) begin
    @(negedge clk);
    n++;
    if (n > limit)
      fail($sformatf(
           "%s: kernel region not consumed after %0d cycles (%0d beats left, %0d taken)",
           what,
           limit,
           exp_beats[1].size(),
           k_taken
           ));
  end
endtask

task automatic test_kstream();
  void'($urandom(32'h2D0A_0030));
  do_reset();
  axi_timeout = 32'd8000;
  for (int li = 0; li < 14; li++) begin
    longint kbytes_all, koff;
    int nk, mode;
    bit with_groups;
    ar_ready_pct = $urandom_range(30, 100);
    r_gap_pct = $urandom_range(0, 30);
    lat_min = $urandom_range(1, 40);
    lat_max = lat_min + $urandom_range(0, 120);
    r_interleave = $urandom_range(0, 1);
    kd_ready_pct = $urandom_range(40, 100);
    in_ready_pct = $urandom_range(40, 100);
    sel_switch_pct = $urandom_range(0, 30);
    mode = li % 3;  // 0 compressed, 1 dense, 2 compressed with a dropped region and a flush
    nk = $urandom_range(3, 8);
    kbytes_all = 16 * longint'($urandom_range(nk * 40, nk * 400));
    @(negedge clk);
    set_layer(64'h11_0000_0000 + 16 * longint'($urandom_range(0, 1 << 22)),
              64'h21_0000_0000 + 16 * longint'($urandom_range(0, 1 << 22)),
              16 * longint'($urandom_range(1, 200)), $urandom_range(1, 4));
    koff = 0;
    for (int k = 0; k < nk; k++) begin
      longint part, rbytes;
      string what;
      with_groups = $urandom_range(0, 2) == 0;
      // the part: the rest of the blob for the last pass (sometimes), else a share
      part = (k == nk - 1 && $urandom_range(0, 1)) ? kbytes_all - koff :
          16 * longint'($urandom_range(1, int'((kbytes_all - koff) / 16 / (nk - k))));
      if (part < 16) part = 16;
      if (koff + part > kbytes_all) part = kbytes_all - koff;
      what = $sformatf(
          "layer %0d kernel pass %0d (mode %0d, koff %0d, part %0d of %0d)",
          li,
          k,
          mode,
          koff,
          part,
          kbytes_all
      );
      if (mode == 1) begin
        rbytes = part;  // dense: the exact region, taken to kd_last
        if (with_groups) begin
          @(negedge clk);
          set_pass(k, koff, rbytes, 1'b0, 10);
          k_stop_after = -1;
          pulse_pass_start();
        end else start_kpass(koff, rbytes, -1);
        kstream_wait(300000, what);
        if (exp_beats[1].size() != 0) fail({what, ": beats left"});
      end else begin
        // compressed: the region runs to KERNEL_BYTES; stop after the part
        int stop;
        rbytes = kbytes_all - koff;
        stop   = (koff + part == kbytes_all) ? -1 : int'(part / BB);
        if (mode == 2 && k == 1) begin
          // a region dropped by the next kp_start: take a few beats, then start elsewhere
          start_kpass(koff, rbytes, -1);
          while (k_taken < 3) @(negedge clk);
          repeat ($urandom_range(0, 20)) @(negedge clk);
          koff = kbytes_all + 16 * 64;  // past the old region: another blob area
          kbytes_all = koff + 16 * longint'($urandom_range(nk * 40, nk * 200));
          rbytes = kbytes_all - koff;
          part = 16 * longint'($urandom_range(1, 40));
          stop = int'(part / BB);
          what = {what, " after a dropped region"};
        end
        if (mode == 2 && k == 3) begin
          // a flush in the middle of a region: the layer is abandoned
          start_kpass(koff, rbytes, -1);
          while (k_taken < 2) @(negedge clk);
          repeat ($urandom_range(0, 10)) @(negedge clk);
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
          repeat (40) @(negedge clk);
          wait_idle(20000, {what, " flush"});
          break;
        end
        if (with_groups) begin
          // the groups of the running pass, then the prefetch alone
          @(negedge clk);
          set_pass(k, 0, 0, 1'b0, 10, 1'b0);
          pulse_pass_start(1'b0);
          repeat ($urandom_range(0, 60)) @(negedge clk);
        end
        start_kpass(koff, rbytes, stop);
        kstream_wait(300000, what);
        if (stop >= 0 && k_taken != stop)
          fail($sformatf("%s: %0d beats taken, the part has %0d", what, k_taken, stop));
        if (stop < 0 && exp_beats[1].size() != 0) fail({what, ": beats left at KERNEL_BYTES"});
        // the loader's done level reaches the sequencer through two flops: the next
        // kp_start comes at least 4 cycles after the stop
        repeat ($urandom_range(4, 30)) @(negedge clk);
      end
      koff += part;
      if (koff >= kbytes_all) break;
    end
    wait_cond_pass(300000, $sformatf("layer %0d groups", li));
    wait_idle(300000, $sformatf("layer %0d", li));
  end
  $display("%s: %0d kernel passes, %0d kd_stop", NAME, n_kpass, n_kstop);
  if (n_kstop < 10) fail($sformatf("only %0d kernel regions stopped by kd_stop", n_kstop));
  finish_test();
endtask
