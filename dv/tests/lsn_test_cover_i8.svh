// ----------------------------------------------------------------------------
// lsn_test_cover_i8: constrained-random INT8 layers steered at the mode cover
// points (lsn_coverage with mode_bins set: mode_0 and mode_1, and the INT8
// crosses with kernel height, pooling and K, and mode_np_wide: NP above M/K),
// on the fixed seed +seed, until
// every mode bin that the configuration can produce is hit, at most
// +chains=<n> one-layer chains (default 24). The first chain is an INT16
// layer (bin mode_0); every later one is INT8, with targets taken from the
// missed bins in the order kernel height, pooling, K, wide NP, each an inline
// constraint on top of the layer class's own (pooling as a fixed value, as
// the class draws it from a dist); a target set that does not solve loses
// its targets from the last one on. Layers are small (H and W 4..10, NIN up
// to 16, NOUT up to 40). Each chain runs with random AXI latency and
// backpressure and is checked by the scoreboard. The test fails when a
// possible mode bin is still missed after the last chain.
// ----------------------------------------------------------------------------
class lsn_test_cover_i8 extends lsn_test_base;
  int unsigned n_chains = 24;
  int t_kh, t_pool, t_clog2, t_wide;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    void'($value$plusargs("chains=%d", n_chains));
  endfunction

  local function int unsigned pick_pct();
    int unsigned v[4] = '{100, 90, 70, 50};
    return v[$urandom_range(3, 0)];
  endfunction

  local function bit missing(string b);
    return env.cov.possible(b) && !env.cov.is_hit(b);
  endfunction

  // The mode bins still missed, separated by spaces.
  local function string mode_missed();
    string q[$];
    string s = "";
    env.cov.all_bins(q);
    foreach (q[i])
    if (q[i].len() > 5 && q[i].substr(0, 4) == "mode_" && missing(q[i]))
      s = {s, (s == "") ? "" : " ", q[i]};
    return s;
  endfunction

  local function void pick_targets();
    {t_kh, t_pool, t_clog2, t_wide} = {4{-32'sd1}};
    for (int i = 1; i <= 7 && t_kh < 0; i++) if (missing($sformatf("mode_kh_1_%0d", i))) t_kh = i;
    for (int p = 0; p < 3 && t_pool < 0; p++)
    if (missing($sformatf("mode_pool_1_%0d", p))) t_pool = p;
    for (int c = 0; (1 << c) <= LSN_C && t_clog2 < 0; c++)
    if (missing($sformatf("mode_k_1_%0d", 1 << c))) t_clog2 = c;
    if (missing("mode_np_wide")) t_wide = 1;
  endfunction

  local function bit steered_randomize(lsn_layer_cfg l);
    int ok;
    l.pool.rand_mode(t_pool < 0);
    if (t_pool >= 0) l.pool = (t_pool != 0);
    ok = l.randomize() with {
      (t_kh >= 0) -> (kh == t_kh);
      (t_pool == 1) -> !pool_ceil;
      (t_pool == 2) -> pool_ceil;
      (t_clog2 >= 0) -> (clog2 == t_clog2);
      (t_wide == 1) -> (np > (cfg_m >> clog2));
    };
    return ok != 0;
  endfunction

  local function lsn_layer_cfg make_layer(bit int8);
    lsn_layer_cfg l = new();
    l.hw_max    = 10;
    l.nin_max   = 16;
    l.nout_max  = 40;
    l.work_max  = 8000;
    l.npass_max = 3;
    l.int8      = int8;
    if (!int8) {t_kh, t_pool, t_clog2, t_wide} = {4{-32'sd1}};
    else pick_targets();
    forever begin
      if (steered_randomize(l) || steered_randomize(l)) begin
        $display("[%s] targets kh %0d pool %0d clog2 %0d wide NP %0d", name, t_kh, t_pool, t_clog2,
                 t_wide);
        return l;
      end
      $display("[%s] not solved with targets kh %0d pool %0d clog2 %0d: one dropped", name, t_kh,
               t_pool, t_clog2);
      if (t_wide >= 0) t_wide = -1;
      else if (t_clog2 >= 0) t_clog2 = -1;
      else if (t_pool >= 0) t_pool = -1;
      else if (t_kh >= 0) t_kh = -1;
      else return null;
    end
  endfunction

  task run();
    int c;
    string miss;
    env.cov.mode_bins = 1'b1;
    env.start();
    env.init();
    for (c = 0; c < int'(n_chains) && mode_missed() != ""; c++) begin
      lsn_chain_seq chain = new();
      bit [39:0] base = {8'($urandom_range(200, 1)), 32'h0} + 40'(c) * 40'h0100_0000;
      lsn_layer_cfg l = make_layer(c > 0);
      bit ok;
      if (l == null) begin
        fail($sformatf("chain %0d could not be randomized", c));
        return;
      end
      chain.set_single(l);
      env.mem.rd_latency = $urandom_range(60, 4);
      env.mem.rd_jitter  = $urandom_range(10, 0);
      env.mem.wr_latency = $urandom_range(30, 2);
      env.mem.p_arready  = pick_pct();
      env.mem.p_rvalid   = pick_pct();
      env.mem.p_awready  = pick_pct();
      env.mem.p_wready   = pick_pct();
      env.mem.p_bvalid   = pick_pct();
      $display("[%s] chain %0d at %010h", name, c, base);
      env.run_chain(chain, base, ok);
      if (!ok) return;
    end
    miss = mode_missed();
    $display("[%s] %0d chains run", name, c);
    if (miss != "") fail($sformatf("mode bins still missed after %0d chains: %s", c, miss));
  endtask
endclass
