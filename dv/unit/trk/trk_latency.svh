// trk_latency.svh: the tracker page's tail-lookup latencies, checked in every
// cycle; included in tb_trk after trk_bench.svh. Written from the tracker page
// (Read port, Tail). Each cycle n where keep_row differs from cycle n-1 is a
// change; "started" rows have their group-0 start written in an earlier cycle
// since the last flush or streamed pass_start (clr, which clears the model).
//  * rd_ready is low exactly in the cycle after a change to a started row (the
//    lookup goes before any idp read) and high in every other cycle, so a held
//    idp read waits at most while keep_row keeps moving;
//  * a change in cycle n to a row written by cycle n gives tail_line = that
//    start and tail_stable high in n+5 if keep_row stays; otherwise (follow
//    mode) the write of (keep_row, 0) in cycle m gives both by the later of n+5
//    and m+2;
//  * tail_stable is low in the cycle after a change, from n+1 to n+4 after a
//    change to a started row, and in the cycle after a write taken in follow
//    mode; high once keep_row has stayed for four cycles with no such write.
// A late answer (rd_ready low with no lookup due, tail_stable low when the tail
// is due or when nothing is pending) ends the test at once (late(), in
// trk_bench.svh) with the cycle numbers; a wrong value is an error.

logic [9:0] lt_keep_prev = '0;  // keep_row in the previous cycle
logic lt_need = 1'b0;  // a tail lookup is due in this cycle: rd_ready low
logic lt_chg_d1 = 1'b0;  // keep_row changed in the previous cycle
logic lt_clr_d1 = 1'b0;  // clr in the previous cycle
logic lt_fwr_d1 = 1'b0;  // a write was taken in follow mode in the previous cycle
logic lt_follow = 1'b1;  // the page's follow mode
logic lt_lk_on = 1'b0;  // the last change was to a started row, no clr since
longint lt_last_chg = -100;  // cycle of the last change
longint lt_g0_cyc[int];  // row -> cycle of its group-0 write since the last clr
longint lt_g0_line[int];  // row -> that write's line
// the pending tail answer
logic tw_on = 1'b0;
int tw_row;
longint tw_n;  // cycle of the change (or of the clr)
longint tw_due;  // cycle the answer is due; -1 while the write of (tw_row, 0) is awaited
longint tw_line;
logic tw_ram;  // read from the RAM (a lookup): an uncorrectable entry loads a wrong line

always @(posedge clk) begin
  if (!rst_n) begin
    lt_keep_prev = keep_row;
    lt_need = 1'b0;
    lt_chg_d1 = 1'b0;
    lt_clr_d1 = 1'b0;
    lt_fwr_d1 = 1'b0;
    lt_follow = 1'b1;
    lt_lk_on = 1'b0;
    lt_last_chg = -100;
    lt_g0_cyc.delete();
    lt_g0_line.delete();
    tw_on = 1'b0;
  end else if (mon_en) begin
    automatic logic clr = flush || (pass_start && !pass_cfg[PC_RESID]);
    automatic logic chg = (keep_row != lt_keep_prev);
    automatic int   kr = int'(keep_row);
    automatic logic wr0 = trk_wr_valid && (trk_wr_grp == 3'd0);
    automatic logic wr_keep = wr0 && !keep_row[9] && (int'(trk_wr_row) == kr);
    automatic logic started = lt_g0_cyc.exists(kr);
    automatic logic fwr = lt_follow && trk_wr_valid && !clr;
    // ---- read port: the lookup takes the cycle after the change, nothing else does
    if (!rd_ready && !lt_need)
      late($sformatf(
           "rd_ready low in cycle %0d with no tail lookup due (last keep_row change in cycle %0d)",
           cyc,
           lt_last_chg
           ));
    else if (rd_ready && lt_need)
      fail($sformatf(
           "rd_ready high in the cycle after the keep_row change to started row %0d", lt_keep_prev
           ));
    if (lt_need) n_lat_lookup++;
    // ---- the tail answer due in this cycle
    if (tw_on && tw_due == cyc) begin
      automatic int e = entry_of(tw_row, 0);
      n_lat_tail++;
      tw_on = 1'b0;
      if (!tail_stable)
        late($sformatf(
             "tail_stable low in cycle %0d: the tail of keep_row %0d (cycle %0d) is due",
             cyc,
             tw_row,
             tw_n
             ));
      else if (!(tw_ram && kind_e.exists(e) && kind_e[e] == 2) && longint'(tail_line) != tw_line)
        fail($sformatf(
             "tail_line %0d in cycle %0d, expected %0d: start of keep_row %0d (cycle %0d)",
             tail_line,
             cyc,
             tw_line,
             tw_row,
             tw_n
             ));
    end
    // ---- tail_stable
    if (tail_stable && lt_chg_d1 && !lt_clr_d1)
      fail($sformatf("tail_stable high in cycle %0d, the cycle after a keep_row change", cyc));
    else if (tail_stable && lt_lk_on && cyc - lt_last_chg <= 4)
      fail($sformatf(
           "tail_stable high in cycle %0d with the lookup of the change in cycle %0d in flight",
           cyc,
           lt_last_chg
           ));
    else if (tail_stable && lt_fwr_d1)
      fail($sformatf(
           "tail_stable high in cycle %0d, the cycle after a write taken in follow mode", cyc));
    if (!tail_stable && cyc - lt_last_chg > 4 && !lt_fwr_d1)
      late($sformatf(
           "tail_stable low in cycle %0d, nothing pending (last keep_row change in cycle %0d)",
           cyc,
           lt_last_chg
           ));
    // ---- the next answer: after a clr the tracker follows the writer again
    if (clr) begin
      tw_on  = 1'b1;
      tw_row = kr;
      tw_n   = cyc;
      tw_due = -1;
      tw_ram = 1'b0;
    end else if (chg) begin
      tw_on  = 1'b1;
      tw_row = kr;
      tw_n   = cyc;
      tw_due = -1;
      if (started) begin
        tw_due  = cyc + 5;
        tw_line = lt_g0_line[kr];
        tw_ram  = 1'b1;
      end else if (wr_keep) begin
        tw_due  = cyc + 5;
        tw_line = longint'(trk_wr_line);
        tw_ram  = 1'b0;
      end
    end else if (tw_on && tw_due < 0 && wr_keep) begin
      tw_due  = (tw_n + 5 > cyc + 2) ? tw_n + 5 : cyc + 2;
      tw_line = longint'(trk_wr_line);
      tw_ram  = 1'b0;
    end
    // ---- model state of the next cycle
    if (clr) lt_follow = 1'b1;
    else if (chg) lt_follow = !started && !wr_keep;
    else if (lt_follow && wr_keep) lt_follow = 1'b0;
    lt_need = chg && started && !clr;
    if (clr) lt_lk_on = 1'b0;
    else if (chg) lt_lk_on = started;
    if (chg) lt_last_chg = cyc;
    if (clr) begin
      lt_g0_cyc.delete();
      lt_g0_line.delete();
    end else if (wr0) begin
      lt_g0_cyc[int'(trk_wr_row)]  = cyc;
      lt_g0_line[int'(trk_wr_row)] = longint'(trk_wr_line);
    end
    lt_keep_prev = keep_row;
    lt_chg_d1 = chg;
    lt_clr_d1 = clr;
    lt_fwr_d1 = fwr;
  end
end
