// tb_idp: self-checking unit bench of lsn_idp, driven by the case files that
// dv/unit/idp/gen_idp.py writes (+case_dir=<folder>). Each run of the case is
// one pass: layer fields from run<i>_cfg.txt, the line layout written into the
// pixel-memory model by the writer model (during the pass or before it), trk
// and pixel-memory models with random ready and grants, random px_ready.
// Checks: per (stripe, column) the multiset of pixels {row, channel, value}
// equals the expectation, one px_eoc per column 0..W-1+PAD_RIGHT in order,
// px_eos only on the last column, every bundle of the open column, nothing
// after the last eos, idp_pass_done set within 2 cycles of the last eos and
// not before, keep_row/stripe_bot_row follow the stripes, idp_idle after the
// pass and after flush, the model checks (no read of an unwritten line, none
// outside the decode stripe, no lookup before its tracker write). Abort runs
// (flush, reset, UE then flush) check the columns finished before the abort,
// and that no pixel of a UE line or of a later line of its row reaches the bus.
// INT8 runs (layer field int8) set LC_INT8; their expected values are the
// sign-extended bytes. A run with rate_cmp may take no more cycles than the
// measured run before it (the same layer in INT16 mode: the IDP page gives
// INT8 layers the same cycle counts).
module tb_idp;
  `include "lsn_defs.vh"

  localparam int NFSM = LSN_NFSM;
  localparam int LA_W = LSN_PM_LA_W;
  localparam int LINES = LSN_PM_LINES;

  // ---------------------------------------------------------------- clock, reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // ---------------------------------------------------------------- DUT signals
  logic flush;
  logic [LC_W-1:0] layer_cfg;
  logic [PC_W-1:0] pass_cfg;
  logic pass_start;
  logic [9:0] wr_row;
  logic [2:0] wr_grp;
  logic [LA_W-1:0] wr_line;
  logic resident;
  logic [9:0] keep_row;
  logic [9:0] stripe_bot_row;
  logic trk_rd_valid;
  logic trk_rd_ready;
  logic [8:0] trk_rd_row;
  logic [2:0] trk_rd_grp;
  logic trk_rd_resp_valid;
  logic [LA_W-1:0] trk_rd_resp_line;
  logic [NFSM-1:0] pm_rd_req;
  logic [NFSM-1:0] pm_rd_gnt;
  logic [NFSM*LA_W-1:0] pm_rd_addr;
  logic [NFSM-1:0] pm_rd_valid;
  logic [NFSM*128-1:0] pm_rd_data;
  logic [NFSM-1:0] pm_rd_ue;
  logic px_valid;
  logic px_ready;
  logic [3:0] px_pix;
  logic [4*16-1:0] px_value;
  logic [4*10-1:0] px_chan;
  logic [4*3-1:0] px_row;
  logic [9:0] px_col;
  logic px_eoc;
  logic px_eos;
  logic idp_pass_done;
  logic idp_idle;
  logic zero_skip;
  logic stall_input;

  lsn_idp u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .layer_cfg        (layer_cfg),
      .pass_cfg         (pass_cfg),
      .pass_start       (pass_start),
      .wr_row           (wr_row),
      .wr_grp           (wr_grp),
      .wr_line          (wr_line),
      .resident         (resident),
      .keep_row         (keep_row),
      .stripe_bot_row   (stripe_bot_row),
      .trk_rd_valid     (trk_rd_valid),
      .trk_rd_ready     (trk_rd_ready),
      .trk_rd_row       (trk_rd_row),
      .trk_rd_grp       (trk_rd_grp),
      .trk_rd_resp_valid(trk_rd_resp_valid),
      .trk_rd_resp_line (trk_rd_resp_line),
      .pm_rd_req        (pm_rd_req),
      .pm_rd_gnt        (pm_rd_gnt),
      .pm_rd_addr       (pm_rd_addr),
      .pm_rd_valid      (pm_rd_valid),
      .pm_rd_data       (pm_rd_data),
      .pm_rd_ue         (pm_rd_ue),
      .px_valid         (px_valid),
      .px_ready         (px_ready),
      .px_pix           (px_pix),
      .px_value         (px_value),
      .px_chan          (px_chan),
      .px_row           (px_row),
      .px_col           (px_col),
      .px_eoc           (px_eoc),
      .px_eos           (px_eos),
      .idp_pass_done    (idp_pass_done),
      .idp_idle         (idp_idle),
      .zero_skip        (zero_skip),
      .stall_input      (stall_input)
  );

  // ---------------------------------------------------------------- knobs
  int cfgv[string];
  int gnt_pct;
  int ue_line;
  int trk_rdy_pct;
  int trk_lat_max;
  logic trk_flush_drop;
  int wr_min;
  int wr_max;
  int wr_stale;
  logic wr_start;
  logic wr_preload;
  logic wr_zero_pos;
  logic check_en;

  // ---------------------------------------------------------------- models
  logic pm_clear;
  logic pm_wr_en;
  logic [LA_W-1:0] pm_wr_addr;
  logic [127:0] pm_wr_data;
  int pm_tag_line;
  logic [9:0] pm_tag_row;
  logic [2:0] pm_tag_grp;
  logic trk_clear;
  logic trk_wr_valid;
  logic [8:0] trk_wr_row;
  logic [2:0] trk_wr_grp;
  logic [LA_W-1:0] trk_wr_line;
  logic wr_busy;
  int wr_lines_done;
  int pm_errors;
  int pm_ue_seen;
  int pm_reads;
  int trk_errors;
  int trk_lookups;
  int trk_pending;
  logic pm_busy;
  int lookups0;  // trk lookups before the pass
  int flush_cyc;

  idp_pm_model #(
      .NFSM (NFSM),
      .LA_W (LA_W),
      .LINES(LINES)
  ) u_pm (
      .clk        (clk),
      .rst_n      (rst_n),
      .cyc        (cyc),
      .gnt_pct    (gnt_pct),
      .ue_line    (ue_line),
      .check_en   (check_en),
      .keep_row   (keep_row),
      .bot_row    (stripe_bot_row),
      .clear_tags (pm_clear),
      .wr_en      (pm_wr_en),
      .wr_addr    (pm_wr_addr),
      .wr_data    (pm_wr_data),
      .wr_tag_line(pm_tag_line),
      .wr_tag_row (pm_tag_row),
      .wr_tag_grp (pm_tag_grp),
      .req        (pm_rd_req),
      .gnt        (pm_rd_gnt),
      .addr       (pm_rd_addr),
      .rd_valid   (pm_rd_valid),
      .rd_data    (pm_rd_data),
      .rd_ue      (pm_rd_ue),
      .errors     (pm_errors),
      .ue_seen    (pm_ue_seen),
      .reads      (pm_reads),
      .busy       (pm_busy)
  );

  idp_trk_model #(
      .LA_W(LA_W)
  ) u_trk (
      .clk       (clk),
      .rst_n     (rst_n),
      .cyc       (cyc),
      .rdy_pct   (trk_rdy_pct),
      .lat_max   (trk_lat_max),
      .flush     (flush),
      .flush_drop(trk_flush_drop),
      .check_en  (check_en),
      .keep_row  (keep_row),
      .bot_row   (stripe_bot_row),
      .ngrp_m1   (layer_cfg[LC_NGRP_M1+:LC_NGRP_M1_W]),
      .clear     (trk_clear),
      .wr_valid  (trk_wr_valid),
      .wr_row    (trk_wr_row),
      .wr_grp    (trk_wr_grp),
      .wr_line   (trk_wr_line),
      .rd_valid  (trk_rd_valid),
      .rd_ready  (trk_rd_ready),
      .rd_row    (trk_rd_row),
      .rd_grp    (trk_rd_grp),
      .resp_valid(trk_rd_resp_valid),
      .resp_line (trk_rd_resp_line),
      .errors    (trk_errors),
      .lookups   (trk_lookups),
      .pending   (trk_pending)
  );

  idp_wr_model #(
      .LA_W (LA_W),
      .LINES(LINES)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .cyc         (cyc),
      .start       (wr_start),
      .preload     (wr_preload),
      .stop        (flush),
      .wr_min      (wr_min),
      .wr_max      (wr_max),
      .wr_stale    (wr_stale),
      .zero_pos    (wr_zero_pos),
      .keep_row    (keep_row),
      .wr_row      (wr_row),
      .wr_grp      (wr_grp),
      .wr_line     (wr_line),
      .busy        (wr_busy),
      .lines_done  (wr_lines_done),
      .pm_clear    (pm_clear),
      .pm_wr_en    (pm_wr_en),
      .pm_wr_addr  (pm_wr_addr),
      .pm_wr_data  (pm_wr_data),
      .pm_tag_line (pm_tag_line),
      .pm_tag_row  (pm_tag_row),
      .pm_tag_grp  (pm_tag_grp),
      .trk_clear   (trk_clear),
      .trk_wr_valid(trk_wr_valid),
      .trk_wr_row  (trk_wr_row),
      .trk_wr_grp  (trk_wr_grp),
      .trk_wr_line (trk_wr_line)
  );

  // ---------------------------------------------------------------- expectation
  int blk_s[$];
  int blk_x[$];
  int blk_eos[$];
  int blk_n[$];
  int blk_off[$];
  int ex_key[$];
  int ex_pair[$];
  int ex_line[$];
  int keep_k[$];
  int keep_b[$];
  int ue_pair;  // pair of the UE line

  // ---------------------------------------------------------------- scoreboard state
  int errors = 0;
  bit run_on = 0;  // a pass is being checked
  bit flushed = 0;  // flush given: the bus must stay empty
  int bi;  // open column block
  int got[$];
  bit bus_done;
  int done_cyc;
  int start_cyc;
  int first_pix_cyc;
  int npix_got;
  int keep_idx;
  int zs_cnt;
  int stall_cnt;
  int rdy_pct;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  function automatic string key_str(input int k);
    return $sformatf("(r%0d c%0d v%04h)", (k >> 26) & 7, (k >> 16) & 1023, k & 32'hFFFF);
  endfunction

  // index in the open block of a pixel key, -1 when absent
  function automatic int find_key(input int k);
    int lo, hi;
    lo = blk_off[bi];
    hi = blk_off[bi] + blk_n[bi];
    for (int j = lo; j < hi; j++) if (ex_key[j] == k) return j;
    return -1;
  endfunction

  // a pixel of a UE line, or of a later line of its pair, must not leave
  function automatic void ue_check(input int j);
    if (ue_line >= 0 && j >= 0 && ex_pair[j] == ue_pair && ex_line[j] >= ue_line)
      fail($sformatf(
           "stripe %0d column %0d: pixel %s of line %0d left after UE on line %0d",
           blk_s[bi],
           blk_x[bi],
           key_str(
               ex_key[j]
           ),
           ex_line[j],
           ue_line
           ));
  endfunction

  // full multiset compare of the open block
  function automatic void close_block();
    int q  [$];
    int lo;
    q = got;
    q.sort();
    lo = blk_off[bi];
    if (q.size() != blk_n[bi]) begin
      fail($sformatf(
           "stripe %0d column %0d: %0d pixels, expected %0d",
           blk_s[bi],
           blk_x[bi],
           q.size(),
           blk_n[bi]
           ));
    end
    for (int j = 0; j < q.size() && j < blk_n[bi]; j++) begin
      if (q[j] != ex_key[lo+j]) begin
        fail($sformatf(
             "stripe %0d column %0d: pixel %0d is %s, expected %s",
             blk_s[bi],
             blk_x[bi],
             j,
             key_str(
                 q[j]
             ),
             key_str(
                 ex_key[lo+j]
             )
             ));
        break;
      end
    end
    for (int j = 0; j < q.size(); j++) ue_check(find_key(q[j]));
  endfunction

  // sub-multiset check of the open block at an abort
  function automatic void partial_block();
    int cnt[int];
    for (int j = blk_off[bi]; j < blk_off[bi] + blk_n[bi]; j++)
    cnt[ex_key[j]] = cnt.exists(ex_key[j]) ? cnt[ex_key[j]] + 1 : 1;
    foreach (got[j]) begin
      if (!cnt.exists(got[j]) || cnt[got[j]] == 0)
        fail($sformatf(
             "stripe %0d column %0d: unexpected pixel %s (open column at abort)",
             blk_s[bi],
             blk_x[bi],
             key_str(
                 got[j]
             )
             ));
      else cnt[got[j]]--;
      ue_check(find_key(got[j]));
    end
  endfunction

  // ---------------------------------------------------------------- bus monitor
  always @(posedge clk) begin
    if (rst_n && run_on) begin
      if (zero_skip) zs_cnt++;
      if (stall_input) stall_cnt++;
      // the bundle of the flush cycle itself is dropped by both ends; from the
      // next cycle on the bus stays empty
      if (flush) flushed = 1;
      else if (px_valid && flushed) fail("px_valid after flush");
      if (px_valid && bus_done && !flushed) fail("bundle after the eos of the last stripe");
      if (px_valid && px_ready && !bus_done && !flushed && !flush) begin
        if (px_col != 10'(blk_x[bi]))
          fail($sformatf(
               "bundle of column %0d while column %0d of stripe %0d is open",
               px_col,
               blk_x[bi],
               blk_s[bi]
               ));
        for (int k = 0; k < 4; k++) begin
          if (px_pix[k]) begin
            if (npix_got == 0) first_pix_cyc = cyc;
            npix_got++;
            got.push_back({3'b0, px_row[k*3+:3], px_chan[k*10+:10], px_value[k*16+:16]});
          end
        end
        if (px_eos && !px_eoc) fail("px_eos without px_eoc");
        if (px_eoc) begin
          if (int'(px_eos) != blk_eos[bi])
            fail($sformatf(
                 "stripe %0d column %0d: px_eos %0d, expected %0d",
                 blk_s[bi],
                 blk_x[bi],
                 px_eos,
                 blk_eos[bi]
                 ));
          close_block();
          got.delete();
          bi++;
          if (bi == blk_s.size()) begin
            bus_done = 1;
            done_cyc = cyc;
          end
        end
      end
      if (idp_pass_done && !bus_done && !flushed && cyc > start_cyc + 2)
        fail("idp_pass_done before the eos of the last stripe");
      if (bus_done && !flushed && !idp_pass_done && cyc > done_cyc + 2)
        fail("idp_pass_done not set 2 cycles after the last eos");
      // idp_idle: no stripe running, no request or answer outstanding
      if (idp_idle && (pm_busy || pm_rd_req != '0 || trk_rd_valid))
        fail($sformatf(
             "idp_idle with a pixel-memory answer due (%0d), a request (%b) or a lookup (%0d)",
             pm_busy,
             pm_rd_req,
             trk_rd_valid
             ));
      if (idp_idle && trk_pending > 0 && !flushed) fail("idp_idle with a trk answer due");
      if (idp_idle && trk_lookups > lookups0 && !bus_done && !flushed)
        fail("idp_idle while a stripe is running");
      // keep_row / stripe_bot_row follow the stripes (checked while the idp reads)
      if (!flushed && (trk_rd_valid || pm_rd_req != 0)) begin
        int j;
        j = keep_idx;
        while (j < keep_k.size() &&
               !(int'(keep_row) == keep_k[j] && int'(stripe_bot_row) == keep_b[j]))
        j++;
        if (j == keep_k.size()) begin
          fail($sformatf(
               "keep_row %0d stripe_bot_row %0d: not a later stripe than %0d..%0d",
               keep_row,
               stripe_bot_row,
               keep_k[keep_idx],
               keep_b[keep_idx]
               ));
        end else keep_idx = j;
      end
    end
  end

  // px_ready: random, from a flop
  // rdy_burst > 0: the value is held for 1..rdy_burst cycles
  int rdy_burst;
  int rdy_hold = 0;
  always @(posedge clk) begin
    if (rdy_hold > 0) begin
      rdy_hold <= rdy_hold - 1;
    end else begin
      px_ready <= ($urandom_range(99) < rdy_pct);
      rdy_hold <= (rdy_burst > 0) ? $urandom_range(rdy_burst - 1) : 0;
    end
  end

  // ---------------------------------------------------------------- file reading
  function automatic void read_cfg(input string fn);
    int fd;
    string k;
    int v;
    fd = $fopen(fn, "r");
    if (fd == 0) $fatal(1, "cannot open %s", fn);
    cfgv.delete();
    while ($fscanf(fd, "%s %d\n", k, v) == 2) cfgv[k] = v;
    $fclose(fd);
  endfunction

  function automatic int cv(input string k);
    if (!cfgv.exists(k)) $fatal(1, "case field %s missing", k);
    return cfgv[k];
  endfunction

  function automatic void read_exp(input string fe, input string fk);
    int fd;
    int s, x, e, n, r, c, v, p, l;
    string tag;
    blk_s.delete();
    blk_x.delete();
    blk_eos.delete();
    blk_n.delete();
    blk_off.delete();
    ex_key.delete();
    ex_pair.delete();
    ex_line.delete();
    keep_k.delete();
    keep_b.delete();
    fd = $fopen(fe, "r");
    if (fd == 0) $fatal(1, "cannot open %s", fe);
    while ($fscanf(
        fd, "%s %d %d %d %d\n", tag, s, x, e, n
    ) == 5) begin
      blk_s.push_back(s);
      blk_x.push_back(x);
      blk_eos.push_back(e);
      blk_n.push_back(n);
      blk_off.push_back(ex_key.size());
      for (int j = 0; j < n; j++) begin
        if ($fscanf(fd, "%d %d %d %d %d\n", r, c, v, p, l) != 5) $fatal(1, "bad %s", fe);
        ex_key.push_back((r << 26) | (c << 16) | v);
        ex_pair.push_back(p);
        ex_line.push_back(l);
      end
    end
    $fclose(fd);
    fd = $fopen(fk, "r");
    if (fd == 0) $fatal(1, "cannot open %s", fk);
    while ($fscanf(
        fd, "%d %d\n", s, x
    ) == 2) begin
      keep_k.push_back(s);
      keep_b.push_back(x);
    end
    $fclose(fd);
  endfunction

  function automatic logic [LC_W-1:0] pack_layer();
    logic [LC_W-1:0] lc;
    lc = '0;
    lc[LC_H_M1+:LC_H_M1_W] = LC_H_M1_W'(cv("h_m1"));
    lc[LC_W_M1+:LC_W_M1_W] = LC_W_M1_W'(cv("w_m1"));
    lc[LC_NIN_M1+:LC_NIN_M1_W] = LC_NIN_M1_W'(cv("nin_m1"));
    lc[LC_CPG_M1+:LC_CPG_M1_W] = LC_CPG_M1_W'(cv("cpg_m1"));
    lc[LC_NGRP_M1+:LC_NGRP_M1_W] = LC_NGRP_M1_W'(cv("ngrp_m1"));
    lc[LC_CPGL_M1+:LC_CPGL_M1_W] = LC_CPGL_M1_W'(cv("cpgl_m1"));
    lc[LC_KH_M1+:LC_KH_M1_W] = LC_KH_M1_W'(cv("kh_m1"));
    lc[LC_KW_M1+:LC_KW_M1_W] = LC_KW_M1_W'(cv("kw_m1"));
    lc[LC_PADT+:LC_PADT_W] = LC_PADT_W'(cv("padt"));
    lc[LC_PADB+:LC_PADB_W] = LC_PADB_W'(cv("padb"));
    lc[LC_PADL+:LC_PADL_W] = LC_PADL_W'(cv("padl"));
    lc[LC_PADR+:LC_PADR_W] = LC_PADR_W'(cv("padr"));
    lc[LC_NOUT_M1+:LC_NOUT_M1_W] = LC_NOUT_M1_W'(15);
    lc[LC_NP_M1+:LC_NP_M1_W] = LC_NP_M1_W'(15);
    lc[LC_POOL+:LC_POOL_W] = LC_POOL_W'(cv("pool"));
    lc[LC_POOLC+:LC_POOLC_W] = LC_POOLC_W'(cv("poolc"));
    lc[LC_HCV_M1+:LC_HCV_M1_W] = LC_HCV_M1_W'(cv("hcv_m1"));
    lc[LC_WCV_M1+:LC_WCV_M1_W] = LC_WCV_M1_W'(cv("wcv_m1"));
    lc[LC_HO_M1+:LC_HO_M1_W] = LC_HO_M1_W'(cv("ho_m1"));
    lc[LC_WO_M1+:LC_WO_M1_W] = LC_WO_M1_W'(cv("wo_m1"));
    lc[LC_NSTR_M1+:LC_NSTR_M1_W] = LC_NSTR_M1_W'(cv("nstr_m1"));
    lc[LC_KHKW+:LC_KHKW_W] = LC_KHKW_W'(cv("khkw"));
    lc[LC_SEGF+:LC_SEGF_W] = LC_SEGF_W'(cv("segf"));
    lc[LC_SEGL+:LC_SEGL_W] = LC_SEGL_W'(cv("segl"));
    lc[LC_TAG+:LC_TAG_W] = LC_TAG_W'(16'h1d00);
    lc[LC_INT8] = (cv("int8") != 0);
    return lc;
  endfunction

  // ---------------------------------------------------------------- run sequence
  task automatic tick(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input string why, input int limit);
    int t;
    t = 0;
    while (!idp_idle && t < limit) begin
      tick(1);
      t++;
    end
    if (!idp_idle) fail($sformatf("idp_idle not set %0d cycles after %s", limit, why));
  endtask

  string dir;
  string name;
  int nruns;
  int fd;
  int pass_idx;
  int abort;
  int t0;
  int last_meas = -1;  // cycles of the last measured run (rate_cmp)
  bit timed_out;
  string sdummy;

  initial begin
    flush = 1'b0;
    pass_start = 1'b0;
    layer_cfg = '0;
    pass_cfg = '0;
    resident = 1'b0;
    wr_start = 1'b0;
    wr_preload = 1'b0;
    wr_zero_pos = 1'b0;
    check_en = 1'b0;
    gnt_pct = 70;
    ue_line = -1;
    trk_rdy_pct = 80;
    trk_lat_max = 4;
    trk_flush_drop = 1'b0;
    wr_min = 0;
    wr_max = 0;
    wr_stale = 0;
    rdy_pct = 100;
    rdy_burst = 0;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "+case_dir=<folder> missing");
    if (!$value$plusargs("name=%s", name)) name = "tb_idp";
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/case.txt", dir);
    if ($fscanf(fd, "%s %d\n", sdummy, nruns) != 2) $fatal(1, "bad case.txt");
    $fclose(fd);
    tick(3);
    #2 rst_n = 1'b1;
    tick(2);
    pass_idx = 0;
    for (int run = 0; run < nruns && errors == 0; run++) begin
      string pre;
      pre = $sformatf("%s/run%0d", dir, run);
      read_cfg({pre, "_cfg.txt"});
      ue_line = cv("ue_line");
      ue_pair = cv("ue_pair");
      read_exp({pre, "_exp.txt"}, {pre, "_keep.txt"});
      abort = cv("abort");
      // knobs
      gnt_pct = cv("gnt_pct");
      trk_rdy_pct = cv("trk_rdy_pct");
      trk_lat_max = cv("trk_lat_max");
      trk_flush_drop = cv("trk_flush_drop") != 0;
      wr_min = cv("wr_min");
      wr_max = cv("wr_max");
      wr_stale = cv("wr_stale");
      wr_zero_pos = cv("wr_zero_pos") != 0;
      if (cv("pm_lines") != LINES) $fatal(1, "case written for another configuration");
      // layer fields stable before pass_start
      @(posedge clk);
      layer_cfg <= pack_layer();
      resident  <= (cv("wr_mode") == 2);
      pass_cfg  <= '0;
      if (cv("keep_mem") == 0)
        u_wr.load({pre, "_lines.hex"}, {pre, "_pairs.txt"}, cv("h_m1") + 1, cv("ngrp_m1") + 1);
      if (cv("wr_mode") != 0 && cv("keep_mem") == 0) begin
        // write the whole map before the pass
        @(posedge clk);
        wr_preload <= 1'b1;
        @(posedge clk);
        wr_preload <= 1'b0;
        tick(2);
        while (wr_busy) tick(1);
        tick(2);
      end
      @(posedge clk);
      pass_cfg[PC_IDX+:PC_IDX_W] <= PC_IDX_W'(pass_idx);
      pass_cfg[PC_NP_M1+:PC_NP_M1_W] <= PC_NP_M1_W'(15);
      pass_cfg[PC_FIRST] <= (pass_idx == 0);
      pass_cfg[PC_RESID] <= (cv("wr_mode") == 2);
      tick(2);
      // scoreboard state of the run
      bi = 0;
      got.delete();
      bus_done = 0;
      flushed = 0;
      npix_got = 0;
      keep_idx = 0;
      zs_cnt = 0;
      stall_cnt = 0;
      rdy_pct = cv("rdy_pct");
      rdy_burst = cv("rdy_burst");
      lookups0 = trk_lookups;
      pass_start <= 1'b1;
      wr_start   <= (cv("wr_mode") == 0);
      @(posedge clk);
      pass_start <= 1'b0;
      wr_start   <= 1'b0;
      start_cyc = cyc;
      run_on = 1;
      check_en <= 1'b0;
      tick(1);
      $display("[%0d] run %0d: pass_start (%0d columns, %0d pixels expected, writer mode %0d)",
               cyc, run, blk_s.size(), ex_key.size(), cv("wr_mode"));
      // run until the bus is done, an abort point or the time budget; the
      // keep/stripe checks start when the setup is over
      t0 = cyc;
      timed_out = 0;
      while (1) begin
        tick(1);
        if (cyc - start_cyc >= 16) check_en <= 1'b1;
        if (bus_done || errors != 0) break;
        // abort_s < 0: abort abort_x cycles after pass_start (setup, first lookups)
        if ((abort == 1 || abort == 2) && cv("abort_s") < 0 && cyc - start_cyc >= cv("abort_x"))
          break;
        if ((abort == 1 || abort == 2) && cv(
                "abort_s"
            ) >= 0 && (bi > 0 && blk_s[bi-1] * 4096 + blk_x[bi-1] >= cv(
                "abort_s"
            ) * 4096 + cv(
                "abort_x"
            )))
          break;
        if (abort == 3 && pm_ue_seen > 0) break;
        if (cyc - t0 > cv("max_cycles")) begin
          timed_out = 1;
          break;
        end
      end
      if (timed_out) begin
        fail($sformatf(
             "run %0d: time-out after %0d cycles at stripe %0d column %0d, %0d of %0d %s",
             run,
             cv(
                 "max_cycles"
             ),
             blk_s[bi],
             blk_x[bi],
             got.size(),
             blk_n[bi],
             "pixels of the open column"
             ));
        $display("  idp_idle %0d stall_input %0d px_valid %0d writer lines %0d of %0d", idp_idle,
                 stall_input, px_valid, wr_lines_done, cv("nlines"));
      end else if (errors == 0 && abort != 0 && !bus_done) begin
        tick(cv("abort_dly"));
        if (abort == 2) begin
          $display("[%0d] run %0d: reset at stripe %0d column %0d", cyc, run, blk_s[bi], blk_x[bi]);
          partial_block();
          run_on = 0;
          #3 rst_n = 1'b0;
          tick(3);
          #2 rst_n = 1'b1;
          tick(2);
          if (!idp_idle) fail("idp_idle low after reset");
          if (idp_pass_done) fail("idp_pass_done set after reset");
        end else begin
          $display("[%0d] run %0d: flush at stripe %0d column %0d (%0d UE answers)", cyc, run,
                   blk_s[bi], blk_x[bi], pm_ue_seen);
          flush <= 1'b1;
          @(posedge clk);
          flush_cyc = cyc;
          flush <= 1'b0;
          partial_block();
          wait_idle("flush", 200);
          // the sequencer's drain lasts at least 32 cycles after flush
          while (cyc - flush_cyc < cv("post_gap")) tick(1);
          if (idp_pass_done) fail("idp_pass_done set after flush");
          run_on = 0;
        end
        if (abort == 3 && pm_ue_seen == 0) fail("the UE line was never read");
      end else if (bus_done) begin
        // quiet bus, pass done, then idle
        tick(30);
        if (!idp_pass_done) fail("idp_pass_done low after the pass");
        wait_idle("the last eos", 300);
        tick(2);
        run_on = 0;
        $display("[%0d] run %0d: %0d pixels, %0d columns in %0d cycles (pass_start to last eos)",
                 cyc, run, npix_got, blk_s.size(), done_cyc - start_cyc);
        $display("  zero_skip cycles %0d, stall_input cycles %0d, pm reads %0d, trk lookups %0d",
                 zs_cnt, stall_cnt, pm_reads, trk_lookups);
        if (cv("exp_zero_skip") != 0 && zs_cnt == 0)
          fail("zero_skip never pulsed on zero segments");
        if (cv("exp_stall") != 0 && stall_cnt == 0) fail("stall_input never raised (slow writer)");
        if (cv("measure") != 0) begin
          real rate;
          rate = real'(npix_got) / real'(done_cyc - start_cyc);
          $display("IDP RATE: %0d pixels in %0d cycles = %.3f pixels/cycle (required %.3f)",
                   npix_got, done_cyc - start_cyc, rate, real'(cv("rate_min_x1000")) / 1000.0);
          $display("IDP RATE from first pixel: %.3f pixels/cycle",
                   real'(npix_got) / real'(done_cyc - first_pix_cyc));
          if (rate * 1000.0 < real'(cv("rate_min_x1000"))) fail("output rate below the target");
          if (cv("rate_cmp") != 0) begin
            $display("IDP RATE compare: %0d cycles, the run before %0d cycles",
                     done_cyc - start_cyc, last_meas);
            if (last_meas < 0) fail("rate_cmp without a measured run before");
            else if (done_cyc - start_cyc > last_meas)
              fail($sformatf(
                   "INT8 run took %0d cycles, the same layer in INT16 mode %0d",
                   done_cyc - start_cyc,
                   last_meas
                   ));
          end
          last_meas = done_cyc - start_cyc;
        end
      end
      run_on = 0;
      if (pm_errors != 0) fail($sformatf("%0d pixel-memory model errors", pm_errors));
      if (trk_errors != 0) fail($sformatf("%0d trk model errors", trk_errors));
      pass_idx++;
      tick(3);
    end
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors (first above)", name, errors);
    $finish;
  end

endmodule
