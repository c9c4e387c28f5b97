// ----------------------------------------------------------------------------
// lsn_coverage: functional coverage of the layers run (test plan, cover
// points): kernel height and width (1..7, square or not), padding per border
// (none, partial, full = kernel size - 1), pass count (one, several), cluster
// size K, pooling (off, floor, ceil), input density, channel groups, with
// plain crosses. Verilator collects the covergroup with --coverage-user; as
// get_coverage() reads 0 there, the class also keeps its own hit counts, one
// name per bin of cg_layer (the padding bins per border, the crosses as
// kh_pool_<kh>_<pool>, k_pass_<K>_<several>, pad_pool_<pad>_<pool> and
// density_kh_<percent>_<kh>). The input density is known only for a chain's
// first layer: a layer reading another layer's output samples no density bin.
// Resident input (bin pass_resident) is sampled from lsn_resident's model.
// A bin the configuration cannot produce (K above the configuration's C, as
// the descriptor page requires K <= C) is not possible rather than missed;
// missed() lists the possible bins not hit and report() prints all three.
// Mode (INT16 or INT8, the layer's CTRL.INT8): coverpoint cp_mode crossed
// with kernel height, pooling and K (own counts mode_<m>, mode_kh_<m>_<kh>,
// mode_pool_<m>_<pool>, mode_k_<m>_<K>, m = 1 for INT8; mode_np_wide: an
// INT8 layer with NP above M/K, the maps only INT8 mode can hold). The mode
// bins join
// the list of all_bins() and missed() only with mode_bins set (a test that
// runs INT8 layers), so that an INT16-only test is not asked for them; then
// the list holds both modes and the INT8 crosses.
// Kernel path (the layer's wcomp, wt_dens_pct and prefetch_ok()): bins
// wcomp_<0|1>, wt_density_<0|25|50|100> (weight density 0, 1..37, 38..75,
// 76..100 percent), prefetch_<0|1> and the cross wcomp_pass_<w>_<several>;
// listed in all_bins() and missed() only with kpath_bins set.
// ----------------------------------------------------------------------------
class lsn_coverage;
  localparam int unsigned DENS_NONE = 3;  // in no density bin: input density not known
  int unsigned kh, kw, square, pad_mode, npass_mode, k, pool_mode, dens_q, grp_mode;
  int unsigned resid_mode;  // lsn_resident::mode(): bin pass_resident (own count too)
  int unsigned mode;  // 0 INT16, 1 INT8
  bit mode_bins = 1'b0;
  int unsigned wcomp_mode, wdens_bin, pf_mode;
  bit kpath_bins = 1'b0;
  int unsigned hits[string];

  covergroup cg_layer;
    cp_kh: coverpoint kh {bins k[] = {[1 : 7]};}
    cp_kw: coverpoint kw {bins k[] = {[1 : 7]};}
    cp_square: coverpoint square {bins sq = {1}; bins nonsq = {0};}
    cp_pad: coverpoint pad_mode {bins none = {0}; bins partial = {1}; bins full = {2};}
    cp_pass: coverpoint npass_mode {bins one = {0}; bins several = {1};}
    cp_resid: coverpoint resid_mode {bins resident = {1};}
    cp_k: coverpoint k {bins k1 = {1}; bins k2 = {2}; bins k4 = {4}; bins k8 = {8};}
    cp_pool: coverpoint pool_mode {bins off = {0}; bins floor = {1}; bins ceil = {2};}
    cp_dens: coverpoint dens_q {bins d0 = {0}; bins d25 = {1}; bins d50 = {2}; bins d100 = {4};}
    cp_grp: coverpoint grp_mode {bins one = {0}; bins few = {1}; bins many = {2};}
    x_kernel_pool: cross cp_kh, cp_pool;
    x_k_pass: cross cp_k, cp_pass;
    x_pad_pool: cross cp_pad, cp_pool;
    x_dens_kh: cross cp_dens, cp_kh;
    cp_mode: coverpoint mode {bins int16 = {0}; bins int8 = {1};}
    x_mode_kh: cross cp_mode, cp_kh;
    x_mode_pool: cross cp_mode, cp_pool;
    x_mode_k: cross cp_mode, cp_k;
    cp_wcomp: coverpoint wcomp_mode {bins dense = {0}; bins comp = {1};}
    cp_wdens: coverpoint wdens_bin {
      bins w0 = {0}; bins w25 = {25}; bins w50 = {50}; bins w100 = {100};
    }
    cp_pf: coverpoint pf_mode {bins none = {0}; bins prefetch = {1};}
    x_wcomp_pass: cross cp_wcomp, cp_pass;
  endgroup

  function new();
    cg_layer = new();
  endfunction

  local function int unsigned pad_of(int unsigned p, int unsigned ks);
    return (p == 0) ? 0 : ((p == ks - 1) ? 2 : 1);
  endfunction

  local function void hit(string b);
    if (hits.exists(b)) hits[b]++;
    else hits[b] = 1;
  endfunction

  function bit is_hit(string b);
    return hits.exists(b);
  endfunction

  function void sample (lsn_layer_cfg l);
    int unsigned pads[4];
    kh = l.kh;
    kw = l.kw;
    square = (l.kh == l.kw);
    npass_mode = (l.npass() > 1);
    k = l.k();
    pool_mode = !l.pool ? 0 : (l.pool_ceil ? 2 : 1);
    dens_q = l.fixed_input ? DENS_NONE : l.dens_q;
    grp_mode = (l.ngrp() == 1) ? 0 : ((l.ngrp() <= 3) ? 1 : 2);
    resid_mode = lsn_resident::mode(l);
    mode = l.int8;
    wcomp_mode = l.wcomp;
    wdens_bin = (l.wt_dens_pct == 0) ? 0 :
        (l.wt_dens_pct <= 37) ? 25 : (l.wt_dens_pct <= 75) ? 50 : 100;
    pf_mode = l.prefetch_ok();
    pads = '{
        pad_of(l.pad_t, l.kh),
        pad_of(l.pad_b, l.kh),
        pad_of(l.pad_l, l.kw),
        pad_of(l.pad_r, l.kw)
    };
    foreach (pads[i]) begin
      pad_mode = pads[i];
      cg_layer.sample();
      hit($sformatf("pad_%0d_%0d", i, pads[i]));
      hit($sformatf("pad_pool_%0d_%0d", pads[i], pool_mode));
    end
    hit($sformatf("kh_%0d", kh));
    hit($sformatf("kw_%0d", kw));
    hit(square ? "square" : "nonsquare");
    hit(npass_mode ? "pass_several" : "pass_one");
    if (resid_mode == lsn_resident::MODE_RESIDENT) hit("pass_resident");
    hit($sformatf("k_%0d", k));
    hit($sformatf("pool_%0d", pool_mode));
    hit($sformatf("groups_%0d", grp_mode));
    hit($sformatf("kh_pool_%0d_%0d", kh, pool_mode));
    hit($sformatf("k_pass_%0d_%0d", k, npass_mode));
    if (dens_q != DENS_NONE) begin
      hit($sformatf("density_%0d", dens_q * 25));
      hit($sformatf("density_kh_%0d_%0d", dens_q * 25, kh));
    end
    hit($sformatf("mode_%0d", mode));
    hit($sformatf("mode_kh_%0d_%0d", mode, kh));
    hit($sformatf("mode_pool_%0d_%0d", mode, pool_mode));
    hit($sformatf("mode_k_%0d_%0d", mode, k));
    if (l.int8 && l.np > LSN_M / k) hit("mode_np_wide");
    hit($sformatf("wcomp_%0d", wcomp_mode));
    hit($sformatf("wt_density_%0d", wdens_bin));
    hit($sformatf("prefetch_%0d", pf_mode));
    hit($sformatf("wcomp_pass_%0d_%0d", wcomp_mode, npass_mode));
  endfunction

  // Every bin of cg_layer by its own-count name.
  function void all_bins(ref string q[$]);
    int unsigned dens[4] = '{0, 25, 50, 100};
    q.delete();
    for (int i = 1; i <= 7; i++) begin
      q.push_back($sformatf("kh_%0d", i));
      q.push_back($sformatf("kw_%0d", i));
    end
    q = {
      q,
      "square",
      "nonsquare",
      "pass_one",
      "pass_several",
      "pool_0",
      "pool_1",
      "pool_2",
      "groups_0",
      "groups_1",
      "groups_2"
    };
    q.push_back("pass_resident");
    foreach (dens[d]) q.push_back($sformatf("density_%0d", dens[d]));
    for (int c = 1; c <= 8; c *= 2) q.push_back($sformatf("k_%0d", c));
    for (int b = 0; b < 4; b++)
    for (int m = 0; m < 3; m++) q.push_back($sformatf("pad_%0d_%0d", b, m));
    for (int i = 1; i <= 7; i++)
    for (int p = 0; p < 3; p++) q.push_back($sformatf("kh_pool_%0d_%0d", i, p));
    for (int c = 1; c <= 8; c *= 2)
    for (int s = 0; s < 2; s++) q.push_back($sformatf("k_pass_%0d_%0d", c, s));
    for (int m = 0; m < 3; m++)
    for (int p = 0; p < 3; p++) q.push_back($sformatf("pad_pool_%0d_%0d", m, p));
    foreach (dens[d])
    for (int i = 1; i <= 7; i++) q.push_back($sformatf("density_kh_%0d_%0d", dens[d], i));
    if (mode_bins) begin
      q = {q, "mode_0", "mode_1", "mode_np_wide"};
      for (int i = 1; i <= 7; i++) q.push_back($sformatf("mode_kh_1_%0d", i));
      for (int p = 0; p < 3; p++) q.push_back($sformatf("mode_pool_1_%0d", p));
      for (int c = 1; c <= 8; c *= 2) q.push_back($sformatf("mode_k_1_%0d", c));
    end
    if (kpath_bins) begin
      q = {q, "wcomp_0", "wcomp_1", "prefetch_0", "prefetch_1"};
      foreach (dens[d]) q.push_back($sformatf("wt_density_%0d", dens[d]));
      for (int w = 0; w < 2; w++)
      for (int s = 0; s < 2; s++) q.push_back($sformatf("wcomp_pass_%0d_%0d", w, s));
    end
  endfunction

  // 1 when this configuration can produce the bin: only the K bins (and their
  // crosses) with K above C cannot exist.
  function bit possible(string b);
    if (b.len() >= 9 && b.substr(0, 6) == "k_pass_") return b.substr(7, 7).atoi() <= LSN_C;
    if (b.len() >= 10 && b.substr(0, 6) == "mode_k_")
      return b.substr(9, b.len() - 1).atoi() <= LSN_C;
    if (b.len() >= 3 && b.substr(0, 1) == "k_") return b.substr(2, b.len() - 1).atoi() <= LSN_C;
    return 1'b1;
  endfunction

  // The possible bins not hit, separated by spaces ("" when none).
  function string missed();
    string q[$];
    string s = "";
    all_bins(q);
    foreach (q[i]) if (possible(q[i]) && !hits.exists(q[i])) s = {s, (s == "") ? "" : " ", q[i]};
    return s;
  endfunction

  function void report();
    string q[$];
    string s = "";
    string imp = "";
    string miss;
    if (hits.size() == 0) begin
      $display("[lsn_coverage] no constrained-random layer sampled");
      return;
    end
    all_bins(q);
    foreach (q[i]) if (!possible(q[i])) imp = {imp, " ", q[i]};
    foreach (hits[b]) s = {s, $sformatf(" %s=%0d", b, hits[b])};
    miss = missed();
    $display("[lsn_coverage] bins hit:%s", s);
    $display("[lsn_coverage] bins missed: %s", (miss == "") ? "none" : miss);
    $display("[lsn_coverage] bins not possible in this configuration (K <= C = %0d):%s", LSN_C,
             (imp == "") ? " none" : imp);
  endfunction
endclass
