// tb_unpack: self-checking unit bench of lsn_unpack, driven by the case file
// that dv/unit/unpack/gen_unpack.py writes (+case_dir=<folder>, +name=<test>).
// Written from the unpacker, stream-format and interfaces pages.
// Each pass of the case: layer fields (INT8 mode included), the group stride regions (beats), the
// expected line writes (sequence number and data), the pair table (row,
// group, start line, lines), the expected outcome (pass, format error or
// overflow with its byte address), an abort (flush or reset after a number of
// granted lines), the tail model and the random rates.
// Models: a read-DMA head-beat model per group honouring in_sel, random
// in_valid gaps that hold a presented beat until it is taken, in_end on the
// last beat of the region, nothing after in_grp_done; a pixel-memory write
// port with random grants; a tracker/idp model that keeps the tail fixed at
// line 0 or releases rows behind the writer (keep_row, stripe_bot_row,
// tail_stable low while the tail is updated).
// Checks: every granted line (address and data) in order, the tracker writes
// in pair order and before the pair's first line is granted, the writer
// position (exact wr_line, pair never ahead of the granted lines or of its
// tracker write, H/0 at the end), wr_wrap_ev per wrap of the ring,
// in_grp_done once per group after its last beat and no beat after it,
// unp_pass_done, unp_idle, fmt_ev/ovf_ev with the address, nothing written
// or taken after an error or a flush, RESID pass_start ignored, free-space
// rule against the tail model, the beat rate on dense maps.
module tb_unpack;
  `include "lsn_defs.vh"

  localparam int BW = LSN_BEAT_WORDS;
  localparam int DW = LSN_AXI_DW;
  localparam int LINES = LSN_PM_LINES;
  localparam int LA_W = LSN_PM_LA_W;
  localparam int WQ_DEPTH = 4;  // unpacker page: line write queue depth

  // ---------------------------------------------------------------- clock, reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // ---------------------------------------------------------------- DUT
  logic flush = 1'b0;
  logic [LC_W-1:0] layer_cfg = '0;
  logic [PC_W-1:0] pass_cfg = '0;
  logic pass_start = 1'b0;
  logic [2:0] in_sel;
  logic in_valid;
  logic in_ready;
  logic [DW-1:0] in_data;
  logic in_end;
  logic [7:0] in_grp_done;
  logic pm_wr_req;
  logic pm_wr_gnt;
  logic [LA_W-1:0] pm_wr_addr;
  logic [127:0] pm_wr_data;
  logic [9:0] wr_row;
  logic [2:0] wr_grp;
  logic [LA_W-1:0] wr_line;
  logic wr_wrap_ev;
  logic trk_wr_valid;
  logic [8:0] trk_wr_row;
  logic [2:0] trk_wr_grp;
  logic [LA_W-1:0] trk_wr_line;
  logic [LA_W-1:0] tail_line = '0;
  logic tail_stable = 1'b1;
  logic [9:0] stripe_bot_row = '0;
  logic unp_pass_done;
  logic unp_idle;
  logic fmt_ev;
  logic [39:0] fmt_addr;
  logic ovf_ev;
  logic [39:0] ovf_addr;
  logic stall_space;

  lsn_unpack u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .layer_cfg     (layer_cfg),
      .pass_cfg      (pass_cfg),
      .pass_start    (pass_start),
      .in_sel        (in_sel),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_data       (in_data),
      .in_end        (in_end),
      .in_grp_done   (in_grp_done),
      .pm_wr_req     (pm_wr_req),
      .pm_wr_gnt     (pm_wr_gnt),
      .pm_wr_addr    (pm_wr_addr),
      .pm_wr_data    (pm_wr_data),
      .wr_row        (wr_row),
      .wr_grp        (wr_grp),
      .wr_line       (wr_line),
      .wr_wrap_ev    (wr_wrap_ev),
      .trk_wr_valid  (trk_wr_valid),
      .trk_wr_row    (trk_wr_row),
      .trk_wr_grp    (trk_wr_grp),
      .trk_wr_line   (trk_wr_line),
      .tail_line     (tail_line),
      .tail_stable   (tail_stable),
      .stripe_bot_row(stripe_bot_row),
      .unp_pass_done (unp_pass_done),
      .unp_idle      (unp_idle),
      .fmt_ev        (fmt_ev),
      .fmt_addr      (fmt_addr),
      .ovf_ev        (ovf_ev),
      .ovf_addr      (ovf_addr),
      .stall_space   (stall_space)
  );

  // ---------------------------------------------------------------- case data
  string name;
  int errors = 0;
  int c_h, c_w, c_nin, c_cpg, c_ngrp, c_cpgl, c_segf, c_segl, c_int8;
  logic [39:0] c_base;
  logic [31:0] c_str;
  logic [DW-1:0] gbeat[8][$];
  int nbeats[8];
  int lastbeat[8];
  longint exp_seq[$];
  logic [127:0] exp_data[$];
  int p_row[$], p_grp[$];
  longint p_start[$];
  int p_n[$];
  int ex_kind;
  logic [39:0] ex_addr;
  longint ex_max;
  int ab_kind;
  longint ab_after;
  int tl_mode, tl_r, tl_dmin, tl_dmax, tl_slo, tl_shi;
  int pv, pg, rate_bound, do_resid, need_stall;

  // ---------------------------------------------------------------- bench state
  logic act = 1'b0;  // models and checks active
  int ptr[8];  // read-DMA head beat per group
  logic [7:0] present = '0;  // the head beat of group g is shown when selected
  logic [7:0] gdone = '0;  // in_grp_done seen: the rest of the group is dropped
  logic gnt_ok = 1'b0;
  logic clr_q = 1'b0;  // clears the model registers at a pass start
  longint G;  // lines granted in this pass
  int pidx;  // pair holding line G
  int trk_cnt;
  longint trk_cyc[$];
  int gdone_cnt[8];
  int popped[8];
  longint first_pop, done_cyc;
  int wraps;
  int fmt_cnt, ovf_cnt;
  longint err_cyc;
  longint abort_cyc;
  longint since_ps;
  longint stall_cycles;
  longint tail_seq;
  logic   pass_done_seen;
  longint done_grant_cyc;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // read-DMA head beat of the selected group
  always_comb begin
    in_valid = 1'b0;
    in_data  = '0;
    in_end   = 1'b0;
    if (act && rst_n && ptr[in_sel] < nbeats[in_sel] && !gdone[in_sel]) begin
      in_valid = present[in_sel];
      in_data  = gbeat[in_sel][ptr[in_sel]];
      in_end   = (ptr[in_sel] == nbeats[in_sel] - 1);
    end
  end
  assign pm_wr_gnt = pm_wr_req & gnt_ok;

  // ---------------------------------------------------------------- tail model
  logic [9:0] keep_q = '0;
  int tl_wait = 0;
  int tl_pend = 0;
  longint tl_new_seq = 0;

  function automatic longint pair_start_of(input int row);
    return p_start[row*c_ngrp];
  endfunction

  // ---------------------------------------------------------------- per-cycle models and checks
  always @(posedge clk) begin
    automatic int pp;
    automatic int pos_p;
    if (clr_q) begin
      for (int g = 0; g < 8; g++) ptr[g] <= 0;
      present <= '0;
      gdone <= '0;
      keep_q <= '0;
      tail_line <= '0;
      tail_stable <= 1'b1;
      stripe_bot_row <= 10'((tl_mode == 1 && tl_r < c_h - 1) ? tl_r : c_h - 1);
    end else if (rst_n && act) begin
      since_ps = pass_start ? 0 : since_ps + 1;
      // ---- writer position (grants in earlier cycles: G)
      if (since_ps >= 1 && !pass_start) begin
        pos_p = int'(wr_row) * c_ngrp + int'(wr_grp);
        if (abort_cyc < 0 && wr_line != LA_W'(G % LINES))
          fail($sformatf("wr_line %0d, expected %0d (lines granted %0d)", wr_line, G % LINES, G));
        if (abort_cyc < 0) begin
          if (G == exp_seq.size() && ex_kind == 0) begin
            if (since_ps > 0 && (wr_row != 10'(c_h) || wr_grp != 0) && cyc > done_grant_cyc + 1)
              fail($sformatf(
                   "position (%0d,%0d) after the last line, expected (%0d,0)", wr_row, wr_grp, c_h
                   ));
          end else if (G < exp_seq.size()) begin
            if (G == p_start[pidx] && pidx > 0) begin
              if (pos_p != pidx && pos_p != pidx - 1)
                fail($sformatf(
                     "position (%0d,%0d) at line %0d, expected pair %0d or %0d",
                     wr_row,
                     wr_grp,
                     G,
                     pidx - 1,
                     pidx
                     ));
              if (pos_p == pidx && trk_cnt <= pidx)
                fail($sformatf(
                     "position moved to (%0d,%0d) before its tracker write", wr_row, wr_grp));
            end else if (pos_p != pidx) begin
              fail($sformatf(
                   "position (%0d,%0d) with %0d lines granted, expected (%0d,%0d)",
                   wr_row,
                   wr_grp,
                   G,
                   p_row[pidx],
                   p_grp[pidx]
                   ));
            end
          end
        end
      end
      // ---- unp_pass_done: only once every line is granted
      if (unp_pass_done && since_ps >= 1 && !pass_start && G != exp_seq.size() && abort_cyc < 0)
        fail($sformatf("unp_pass_done with %0d of %0d lines granted", G, exp_seq.size()));
      // ---- line writes
      if (pm_wr_req && pm_wr_gnt) begin
        if (abort_cyc >= 0 && cyc > abort_cyc) fail("line granted after flush");
        if (err_cyc >= 0 && cyc > err_cyc) fail("line granted after the error event");
        if (G >= exp_seq.size() || G >= ex_max) begin
          fail($sformatf("unexpected line write %0d at %0h", G, pm_wr_addr));
        end else begin
          if (pm_wr_addr != LA_W'(exp_seq[G] % LINES) || pm_wr_data != exp_data[G])
            fail($sformatf(
                 "line %0d: got addr %0h data %032h, expected addr %0h data %032h",
                 G,
                 pm_wr_addr,
                 pm_wr_data,
                 exp_seq[G] % LINES,
                 exp_data[G]
                 ));
          if (G == p_start[pidx] && trk_cnt <= pidx)
            fail($sformatf("first line of pair %0d granted before its tracker write", pidx));
          if (tl_mode == 1 && G > tail_seq + LINES - 2)
            fail($sformatf("line %0d written over a needed line (tail line %0d)", G, tail_seq));
          if (tl_mode == 0 && G > LINES - 2) fail($sformatf("line %0d written with tail 0", G));
        end
        G = G + 1;
        if (G == exp_seq.size()) done_grant_cyc = cyc;
        while (pidx < p_start.size() - 1 && G >= p_start[pidx] + p_n[pidx]) pidx++;
      end
      // ---- tracker writes
      if (trk_wr_valid) begin
        if (abort_cyc >= 0 && cyc > abort_cyc) fail("tracker write after flush");
        if (trk_cnt >= p_row.size()) fail("tracker write past the last pair");
        else if (trk_wr_row != 9'(p_row[trk_cnt]) || trk_wr_grp != 3'(p_grp[trk_cnt]) ||
                 trk_wr_line != LA_W'(p_start[trk_cnt] % LINES))
          fail($sformatf(
               "tracker write %0d: got (%0d,%0d) line %0d, expected (%0d,%0d) line %0d",
               trk_cnt,
               trk_wr_row,
               trk_wr_grp,
               trk_wr_line,
               p_row[trk_cnt],
               p_grp[trk_cnt],
               p_start[trk_cnt] % LINES
               ));
        trk_cnt++;
      end
      // ---- read-DMA model
      if (in_valid && in_ready) begin
        if (err_cyc >= 0 && cyc > err_cyc) fail("beat taken after the error event");
        if (gdone[in_sel]) fail("beat taken after in_grp_done");
        popped[in_sel]++;
        if (first_pop < 0) first_pop = cyc;
        ptr[in_sel] <= ptr[in_sel] + 1;
      end
      for (int g = 0; g < 8; g++) begin
        if (g == int'(in_sel) && in_valid && !in_ready) present[g] <= 1'b1;
        else present[g] <= (($urandom % 100) < pv);
      end
      gnt_ok <= (($urandom % 100) < pg);
      // ---- in_grp_done
      for (int g = 0; g < 8; g++) begin
        if (in_grp_done[g]) begin
          if (g >= c_ngrp) fail($sformatf("in_grp_done[%0d] for a group that does not exist", g));
          else begin
            gdone_cnt[g]++;
            if (gdone_cnt[g] > 1) fail($sformatf("in_grp_done[%0d] twice", g));
            if (popped[g] < lastbeat[g] + 1 || popped[g] > lastbeat[g] + 2)
              fail($sformatf(
                   "in_grp_done[%0d] after %0d beats, last beat of the map is %0d",
                   g,
                   popped[g],
                   lastbeat[g]
                   ));
          end
          gdone[g] <= 1'b1;
          if (g == 0) done_cyc = cyc;
        end
      end
      // ---- ring wrap
      if (wr_wrap_ev) begin
        automatic longint lj = longint'(wraps + 1) * LINES - 1;
        wraps++;
        if (G < lj - WQ_DEPTH - 2 || G > lj + 1)
          fail($sformatf("wr_wrap_ev %0d with %0d lines granted (line %0d wraps)", wraps, G, lj));
      end
      // ---- errors
      if (fmt_ev) begin
        fmt_cnt++;
        if (err_cyc < 0) err_cyc = cyc;
        if (ex_kind != 1) fail($sformatf("unexpected fmt_ev, address %0h", fmt_addr));
        else if (fmt_addr != ex_addr)
          fail($sformatf("fmt_addr %0h, expected %0h", fmt_addr, ex_addr));
      end
      if (ovf_ev) begin
        ovf_cnt++;
        if (err_cyc < 0) err_cyc = cyc;
        if (ex_kind != 2) fail($sformatf("unexpected ovf_ev, address %0h", ovf_addr));
        else if (ovf_addr != ex_addr)
          fail($sformatf("ovf_addr %0h, expected %0h", ovf_addr, ex_addr));
      end
      if (stall_space) stall_cycles++;
      // ---- tail model
      if (tl_mode == 0) begin
        tail_line <= '0;
        tail_stable <= 1'b1;
        stripe_bot_row <= 10'(c_h - 1);
        tail_seq = 0;
      end else begin
        if (tl_pend > 0) begin
          tl_pend--;
          if (tl_pend == 0) begin
            tail_line <= LA_W'(tl_new_seq % LINES);
            tail_seq = tl_new_seq;
            tail_stable <= 1'b1;
            tl_wait = tl_dmin + int'($urandom % (tl_dmax - tl_dmin + 1));
          end else begin
            tail_stable <= 1'b0;
          end
        end else if (tl_wait > 0) begin
          tl_wait--;
        end else if (int'(wr_row) - tl_r > int'(keep_q)) begin
          automatic int nk = int'(wr_row) - tl_r;
          if (nk > c_h - 1) nk = c_h - 1;
          keep_q <= 10'(nk);
          stripe_bot_row <= 10'((nk + tl_r > c_h - 1) ? c_h - 1 : nk + tl_r);
          tl_new_seq = pair_start_of(nk);
          tl_pend = tl_slo + int'($urandom % (tl_shi - tl_slo + 1));
        end
      end
    end
  end

  // ---------------------------------------------------------------- case reading
  int fd;
  string tok;

  function automatic void expect_tok(input string want);
    string t;
    if ($fscanf(fd, "%s", t) != 1 || t != want) $fatal(1, "case file: expected '%s'", want);
  endfunction

  task automatic read_pass();
    int g, n, lb, np, r, gg, cnt;
    longint s;
    logic [DW-1:0] b;
    logic [127:0] d;
    expect_tok("cfg");
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            c_h,
            c_w,
            c_nin,
            c_cpg,
            c_ngrp,
            c_cpgl,
            c_segf,
            c_segl,
            c_int8
        ) != 9)
      $fatal(1, "case file: bad cfg line");
    expect_tok("base");
    void'($fscanf(fd, "%h %h", c_base, c_str));
    for (int k = 0; k < 8; k++) begin
      gbeat[k].delete();
      nbeats[k]   = 0;
      lastbeat[k] = 0;
    end
    for (int k = 0; k < c_ngrp; k++) begin
      expect_tok("grp");
      void'($fscanf(fd, "%d %d %d", g, n, lb));
      nbeats[g]   = n;
      lastbeat[g] = lb;
      for (int j = 0; j < n; j++) begin
        void'($fscanf(fd, "%h", b));
        gbeat[g].push_back(b);
      end
    end
    expect_tok("wr");
    void'($fscanf(fd, "%d", cnt));
    exp_seq.delete();
    exp_data.delete();
    for (int j = 0; j < cnt; j++) begin
      void'($fscanf(fd, "%d %h", s, d));
      exp_seq.push_back(s);
      exp_data.push_back(d);
    end
    expect_tok("pair");
    void'($fscanf(fd, "%d", np));
    p_row.delete();
    p_grp.delete();
    p_start.delete();
    p_n.delete();
    for (int j = 0; j < np; j++) begin
      void'($fscanf(fd, "%d %d %d %d", r, gg, s, n));
      p_row.push_back(r);
      p_grp.push_back(gg);
      p_start.push_back(s);
      p_n.push_back(n);
    end
    expect_tok("expect");
    void'($fscanf(fd, "%d %h %d", ex_kind, ex_addr, ex_max));
    expect_tok("abort");
    void'($fscanf(fd, "%d %d", ab_kind, ab_after));
    expect_tok("tail");
    void'($fscanf(fd, "%d %d %d %d %d %d", tl_mode, tl_r, tl_dmin, tl_dmax, tl_slo, tl_shi));
    expect_tok("rate");
    void'($fscanf(fd, "%d %d %d %d %d", pv, pg, rate_bound, do_resid, need_stall));
    expect_tok("endpass");
  endtask

  // ---------------------------------------------------------------- pass control
  task automatic set_cfg();
    layer_cfg = '0;
    layer_cfg[LC_H_M1+:LC_H_M1_W] = LC_H_M1_W'(c_h - 1);
    layer_cfg[LC_W_M1+:LC_W_M1_W] = LC_W_M1_W'(c_w - 1);
    layer_cfg[LC_NIN_M1+:LC_NIN_M1_W] = LC_NIN_M1_W'(c_nin - 1);
    layer_cfg[LC_CPG_M1+:LC_CPG_M1_W] = LC_CPG_M1_W'(c_cpg - 1);
    layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W] = LC_NGRP_M1_W'(c_ngrp - 1);
    layer_cfg[LC_CPGL_M1+:LC_CPGL_M1_W] = LC_CPGL_M1_W'(c_cpgl - 1);
    layer_cfg[LC_SEGF+:LC_SEGF_W] = LC_SEGF_W'(c_segf);
    layer_cfg[LC_SEGL+:LC_SEGL_W] = LC_SEGL_W'(c_segl);
    layer_cfg[LC_IN_BASE+:LC_IN_BASE_W] = c_base;
    layer_cfg[LC_IN_STR+:LC_IN_STR_W] = c_str;
    layer_cfg[LC_TAG+:LC_TAG_W] = 16'h5a5a;
    layer_cfg[LC_INT8] = (c_int8 != 0);
  endtask

  task automatic clear_state();
    for (int k = 0; k < 8; k++) begin
      gdone_cnt[k] = 0;
      popped[k] = 0;
    end
    G = 0;
    pidx = 0;
    trk_cnt = 0;
    first_pop = -1;
    done_cyc = -1;
    wraps = 0;
    fmt_cnt = 0;
    ovf_cnt = 0;
    err_cyc = -1;
    abort_cyc = -1;
    since_ps = 0;
    stall_cycles = 0;
    tail_seq = 0;
    tl_wait = 0;
    tl_pend = 0;
    done_grant_cyc = 1 << 40;
  endtask

  task automatic do_reset();
    act   = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (pm_wr_req || trk_wr_valid || wr_row != 0 || wr_grp != 0 || wr_line != 0 || unp_pass_done ||
        !unp_idle || fmt_ev || ovf_ev)
      fail($sformatf(
           "after reset: req %0b trk %0b pos (%0d,%0d,%0d) done %0b idle %0b",
           pm_wr_req,
           trk_wr_valid,
           wr_row,
           wr_grp,
           wr_line,
           unp_pass_done,
           unp_idle
           ));
  endtask

  task automatic run_pass(input int idx);
    longint limit;
    longint t0;
    longint tot_beats = 0;
    for (int k = 0; k < c_ngrp; k++) tot_beats += nbeats[k];
    limit = 40 * (tot_beats + exp_seq.size()) + 4000;
    if (pv < 50 || pg < 50) limit = limit * 3;
    if (tl_mode == 1) limit = limit + 2 * exp_seq.size() / 8 * (tl_dmax + tl_shi + 20);
    @(posedge clk);
    set_cfg();
    pass_cfg = '0;
    pass_cfg[PC_IDX+:PC_IDX_W] = PC_IDX_W'(idx);
    clear_state();
    clr_q <= 1'b1;
    @(posedge clk);
    clr_q <= 1'b0;
    pass_start <= 1'b1;
    act <= 1'b1;
    @(posedge clk);
    pass_start <= 1'b0;
    t0 = cyc;
    $display("pass %0d: pass_start in cycle %0d (time %0t)%s", idx, cyc - 1, $time,
             c_int8 != 0 ? ", INT8 stream" : "");
    // run until the outcome, the abort point or the time limit
    forever begin
      @(posedge clk);
      if (ab_kind != 0 && G >= ab_after) break;
      if (ex_kind == 0 && G == exp_seq.size() && unp_pass_done && gdone_cnt[0] > 0) break;
      if (ex_kind != 0 && err_cyc >= 0 && cyc > err_cyc + 30) break;
      if (cyc - t0 > limit) begin
        fail($sformatf(
             "time-out: %0d of %0d lines granted, %0d tracker writes, position (%0d,%0d)",
             G,
             exp_seq.size(),
             trk_cnt,
             wr_row,
             wr_grp
             ));
        break;
      end
    end
    if (ab_kind == 1) begin
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      abort_cyc = cyc;
      repeat (20) @(posedge clk);
      if (!unp_idle) fail("unp_idle low 20 cycles after flush");
      if (pm_wr_req) fail("pm_wr_req high after flush");
      if (unp_pass_done) fail("unp_pass_done high after flush");
      act <= 1'b0;
      $display("pass %0d: flushed after %0d of %0d lines", idx, G, exp_seq.size());
      return;
    end
    if (ab_kind == 2) begin
      $display("pass %0d: reset after %0d of %0d lines", idx, G, exp_seq.size());
      do_reset();
      return;
    end
    repeat (8) @(posedge clk);
    if (ex_kind == 0) begin
      if (G != exp_seq.size()) fail($sformatf("%0d of %0d lines written", G, exp_seq.size()));
      if (trk_cnt != p_row.size())
        fail($sformatf("%0d of %0d tracker writes", trk_cnt, p_row.size()));
      for (int g = 0; g < c_ngrp; g++)
      if (gdone_cnt[g] != 1) fail($sformatf("in_grp_done[%0d] seen %0d times", g, gdone_cnt[g]));
      if (wraps != exp_seq.size() / LINES)
        fail($sformatf("%0d wr_wrap_ev, expected %0d", wraps, exp_seq.size() / LINES));
      if (!unp_pass_done) fail("unp_pass_done low after the pass");
      if (!unp_idle) fail("unp_idle low after the pass");
      if (fmt_cnt + ovf_cnt != 0) fail("error event in a correct pass");
      if (need_stall && stall_cycles == 0) fail("the stall case did not stall on free space");
      if (rate_bound > 0) begin
        automatic longint cycles = done_cyc - first_pop;
        automatic int nb = lastbeat[0] + 1;
        $display("RATE pass %0d: %0d beats in %0d cycles, %0.3f beats/cycle (bound %0d cycles)",
                 idx, nb, cycles, real'(nb) / real'(cycles), rate_bound);
        if (cycles > rate_bound)
          fail($sformatf(
               "dense map took %0d cycles, the unpacker page allows %0d", cycles, rate_bound));
      end
      $display("pass %0d: %0d lines, %0d pairs, %0d wraps, %0d stall cycles, %0d cycles", idx, G,
               trk_cnt, wraps, stall_cycles, cyc - t0);
      if (do_resid) begin
        pass_cfg[PC_RESID] = 1'b1;
        pass_cfg[PC_IDX+:PC_IDX_W] = PC_IDX_W'(idx + 1);
        pass_start <= 1'b1;
        @(posedge clk);
        pass_start <= 1'b0;
        repeat (40) begin
          @(posedge clk);
          if (pm_wr_req || trk_wr_valid || in_ready && in_valid)
            fail("activity after a PC_RESID pass_start");
          if (!unp_pass_done || wr_row != 10'(c_h) || wr_grp != 0)
            fail("PC_RESID pass_start changed unp_pass_done or the position");
        end
      end
    end else begin
      automatic int want = (ex_kind == 1) ? fmt_cnt : ovf_cnt;
      if (want != 1 || fmt_cnt + ovf_cnt != 1)
        fail($sformatf(
             "expected one %s event, got fmt %0d ovf %0d",
             ex_kind == 1 ? "fmt" : "ovf",
             fmt_cnt,
             ovf_cnt
             ));
      if (!unp_idle) fail("unp_idle low after the error");
      if (pm_wr_req) fail("pm_wr_req high after the error");
      if (ex_kind == 2 && wraps != 0) fail("wr_wrap_ev in the overflow pass");
      $display("pass %0d: %s at %0h after %0d lines (limit %0d)", idx,
               ex_kind == 1 ? "fmt_ev" : "ovf_ev", ex_kind == 1 ? fmt_addr : ovf_addr, G, ex_max);
      // the sequencer flushes the layer
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      abort_cyc = cyc;
      repeat (4) @(posedge clk);
    end
    act <= 1'b0;
  endtask

  initial begin
    string dir;
    int bw, idx;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "+case_dir missing");
    if (!$value$plusargs("name=%s", name)) name = "unpack";
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED %s: cannot open %s/case.txt", name, dir);
      $finish;
    end
    expect_tok("bw");
    void'($fscanf(fd, "%d", bw));
    if (bw != BW) $fatal(1, "case written for %0d-word beats, bench has %0d", bw, BW);
    c_h = 1;
    c_ngrp = 1;
    for (int k = 0; k < 8; k++) nbeats[k] = 0;
    do_reset();
    idx = 0;
    forever begin
      if ($fscanf(fd, "%s", tok) != 1) $fatal(1, "case file ends without 'end'");
      if (tok == "end") break;
      if (tok != "pass") $fatal(1, "case file: unexpected '%s'", tok);
      repeat (2) @(posedge clk);
      read_pass();
      run_pass(idx);
      idx++;
    end
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors", name, errors);
    $finish;
  end
endmodule
