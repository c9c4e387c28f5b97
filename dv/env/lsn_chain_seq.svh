// ----------------------------------------------------------------------------
// lsn_chain_seq: a constrained-random chain of 1..max_layers layers in which
// layer i+1 reads layer i's output: its H, W, NIN and CPG are layer i's HO,
// WO, NOUT and NP, and its input groups are layer i's pass streams. A layer
// that feeds another is limited to 8 passes and 64 output maps (the next
// layer's group and channel limits of this bench). build() randomizes the
// layers after n_layers is chosen; it returns 0 when a layer cannot be solved.
// Mode: the stream format of a map is that of the layer that writes it (INT8
// streams for an INT8 layer, stream format page), so every layer of a chain
// has the chain's mode. int8_sel: 0 INT16 (default), 1 INT8, -1 drawn per
// chain in build() (one chain in two). wcomp, wt_dens_pct and prefetch_elig
// are passed to every layer (lsn_layer_cfg, defaults off). npass_max_first,
// when not 0, replaces npass_max for the first layer only (1: a one-pass
// first layer, the later layers as random as before).
// ----------------------------------------------------------------------------
class lsn_chain_seq;
  int unsigned      max_layers     = 3;
  rand int unsigned n_layers;
  lsn_layer_cfg     layers    [$];
  // limits passed to every layer
  int unsigned      hw_max         = 24;
  int unsigned      work_max       = 40000;
  int unsigned      npass_max      = 3;
  int unsigned      npass_max_first = 0;
  int               int8_sel       = 0;
  bit               wcomp          = 1'b0;
  int unsigned      wt_dens_pct    = 100;
  int               prefetch_elig  = -1;
  bit               int8;  // the chain's mode, set by build()

  constraint c_n {n_layers inside {[1 : max_layers]};}

  function bit build();
    layers.delete();
    int8 = (int8_sel < 0) ? ($urandom_range(1, 0) == 1) : (int8_sel > 0);
    for (int i = 0; i < int'(n_layers); i++) begin
      lsn_layer_cfg l = new();
      l.hw_max        = hw_max;
      l.work_max      = work_max;
      l.npass_max     = (i == 0 && npass_max_first != 0) ? npass_max_first : npass_max;
      l.int8          = int8;
      l.wcomp         = wcomp;
      l.wt_dens_pct   = wt_dens_pct;
      l.prefetch_elig = prefetch_elig;
      if (i + 1 < int'(n_layers)) l.nout_max = 64;
      if (i > 0) begin
        lsn_layer_cfg p = layers[i-1];
        l.fixed_input = 1'b1;
        l.fix_h       = p.ho();
        l.fix_w       = p.wo();
        l.fix_nin     = p.nout;
        l.fix_cpg     = p.np;
      end
      if (!l.randomize()) begin
        $display("[lsn_chain_seq] layer %0d could not be randomized", i);
        return 1'b0;
      end
      layers.push_back(l);
    end
    return 1'b1;
  endfunction

  // One given layer as a chain (directed and measurement tests).
  function void set_single(lsn_layer_cfg l);
    layers.delete();
    layers.push_back(l);
    n_layers = 1;
    int8 = l.int8;
  endfunction

  function string sprint();
    string s = $sformatf("chain of %0d layer(s)%s", layers.size(), int8 ? ", INT8" : "");
    foreach (layers[i]) s = {s, $sformatf("\n  layer %0d: %s", i, layers[i].sprint())};
    return s;
  endfunction
endclass
