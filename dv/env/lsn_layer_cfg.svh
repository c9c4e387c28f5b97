// ----------------------------------------------------------------------------
// lsn_layer_cfg: one constrained-random convolution layer.
//
// Random fields follow the descriptor page: kernel KH x KW (1..7, square or
// not), pads below the kernel size, H and W (4..24 for a chain's first layer
// to keep simulation short), NIN (1..64) in channel groups of CPG (at most 8
// groups), NOUT, NP (maps per pass), CLUSTER_LOG2 legal for the configuration
// (K <= C, NP <= M/K, or 2*M/K in INT8 mode, ceil(NIN/K)*KH*KW <= bank
// words), SHIFT, RELU, POOL and POOL_CEIL, and the input density (0, 1/4, 1/2
// or all non-zero). A layer that reads the previous layer's output sets
// fixed_input with fix_h, fix_w, fix_nin and fix_cpg (the previous HO, WO,
// NOUT and NP). post_randomize fills the payload: input map (only without
// fixed_input), weights and biases.
// Knobs set before randomize(), all off by default (a VERSION 0x01 layer):
//   int8           INT8 mode (descriptor page, Fields of the next release):
//                  pixels and weights signed 8-bit, NP up to 2*M/K; the
//                  input and output streams are INT8 streams, so every layer
//                  of a chain has the mode of the chain
//   wcomp          weights stored compressed (WCOMP)
//   wt_dens_pct    percentage of non-zero weights (100: every weight drawn
//                  from the full range, zero only by chance)
//   prefetch_elig  -1: no constraint; 1: eligible for next-pass kernel
//                  prefetch (several passes and ceil(NIN/K)*KH*KW within half
//                  a bank); 0: not eligible (one pass or more than half)
// Map element (y, x, c) is fmap[(y*W + x)*NIN + c]; weight (o, c, ky, kx) is
// wt[((o*NIN + c)*KH + ky)*KW + kx].
// ----------------------------------------------------------------------------
class lsn_layer_cfg;
  // configuration figures
  int unsigned cfg_c = LSN_C;
  int unsigned cfg_m = LSN_M;
  int unsigned cfg_kb_words = LSN_KB_WORDS;
  int unsigned cfg_clog2_max = $clog2(LSN_C);
  // limits chosen by the chain or the test
  int unsigned hw_min = 4;
  int unsigned hw_max = 24;
  int unsigned nin_max = 64;
  int unsigned nout_max = 48;
  int unsigned npass_max = 3;
  int unsigned work_max = 40000;  // H*W*NIN*KH*KW
  int unsigned wt_range = 64;
  bit fixed_input = 1'b0;
  int unsigned fix_h, fix_w, fix_nin, fix_cpg;
  // mode and kernel-format knobs (header)
  bit int8 = 1'b0;
  bit wcomp = 1'b0;
  int unsigned wt_dens_pct = 100;
  int prefetch_elig = -1;

  rand int unsigned h, w, nin, cpg;
  rand int unsigned kh, kw, pad_t, pad_b, pad_l, pad_r;
  rand int unsigned nout, np, clog2, shift;
  rand bit square, relu, pool, pool_ceil;
  rand int unsigned dens_q;  // density in quarters: 0, 1, 2 or 4
  bit [15:0] tag;

  shortint fmap[];
  shortint wt[];
  int bias[];

  constraint c_kernel {
    kh inside {[1 : 7]};
    kw inside {[1 : 7]};
    square -> kh == kw;
    square dist {
      1 := 3,
      0 := 1
    };
    pad_t < kh;
    pad_b < kh;
    pad_l < kw;
    pad_r < kw;
  }

  constraint c_shape {
    h inside {[1 : 512]};
    w inside {[1 : 512]};
    nin inside {[1 : 1024]};
    cpg inside {[1 : 128]};
    cpg <= nin;
    nin <= 8 * cpg;
    !fixed_input -> (h >= hw_min && h <= hw_max && w >= hw_min && w <= hw_max && nin <= nin_max);
    fixed_input -> (h == fix_h && w == fix_w && nin == fix_nin && cpg == fix_cpg);
  }

  constraint c_conv {
    h + pad_t + pad_b >= kh;
    w + pad_l + pad_r >= kw;
    (pool && !pool_ceil) -> (h + pad_t + pad_b >= kh + 1 && w + pad_l + pad_r >= kw + 1);
    !pool -> !pool_ceil;
    pool dist {
      0 := 2,
      1 := 1
    };
  }

  // INT16 mode (c_out) and INT8 mode (c_out8) are switched in pre_randomize,
  // and c_prefetch is on only with prefetch_elig set, so that an INT16 layer
  // without the knobs is solved from exactly the constraints it always had.
  constraint c_out {
    nout inside {[1 : 1024]};
    nout <= nout_max;
    clog2 <= cfg_clog2_max;
    np inside {[1 : 128]};
    np <= nout;
    np <= (cfg_m >> clog2);
    np * npass_max >= nout;
    ((nin + (1 << clog2) - 1) >> clog2) * kh * kw <= cfg_kb_words;
  }

  constraint c_out8 {
    nout inside {[1 : 1024]};
    nout <= nout_max;
    clog2 <= cfg_clog2_max;
    np inside {[1 : 256]};
    np <= nout;
    np <= ((2 * cfg_m) >> clog2);
    np * npass_max >= nout;
    ((nin + (1 << clog2) - 1) >> clog2) * kh * kw <= cfg_kb_words;
  }

  constraint c_prefetch {
    (prefetch_elig == 1) -> (np < nout &&
                             ((nin + (1 << clog2) - 1) >> clog2) * kh * kw <= cfg_kb_words / 2);
    (prefetch_elig == 0) -> (np == nout ||
                             ((nin + (1 << clog2) - 1) >> clog2) * kh * kw > cfg_kb_words / 2);
  }

  constraint c_work {
    h * w <= 576;
    h * w * nin <= 36864;
    h * w * nin * kh * kw <= work_max;
  }

  constraint c_misc {
    shift inside {[0 : 31]};
    shift dist {
      [ 0 :  3] :/ 1,
      [ 4 : 11] :/ 6,
      [12 : 31] :/ 1
    };
    dens_q inside {0, 1, 2, 4};
    dens_q dist {
      0 := 1,
      1 := 2,
      2 := 2,
      4 := 2
    };
  }

  // ------------------------------------------------------------ derived sizes
  function int unsigned k();
    return 1 << clog2;
  endfunction

  function int unsigned hcv();
    return h + pad_t + pad_b - kh + 1;
  endfunction

  function int unsigned wcv();
    return w + pad_l + pad_r - kw + 1;
  endfunction

  function int unsigned ho();
    return !pool ? hcv() : (pool_ceil ? (hcv() + 1) / 2 : hcv() / 2);
  endfunction

  function int unsigned wo();
    return !pool ? wcv() : (pool_ceil ? (wcv() + 1) / 2 : wcv() / 2);
  endfunction

  function int unsigned ngrp();
    return (nin + cpg - 1) / cpg;
  endfunction

  function int unsigned npass();
    return (nout + np - 1) / np;
  endfunction

  function int unsigned npp(int unsigned p);
    return (nout - p * np < np) ? nout - p * np : np;
  endfunction

  // Descriptor VERSION the layer needs: 0x02 when it uses INT8 or WCOMP.
  function int unsigned version();
    return (int8 || wcomp) ? LSN_DESC_VERSION2 : LSN_DESC_VERSION;
  endfunction

  // Next-pass kernel prefetch applies (architecture page, section 15): more
  // than one pass and the kernel of a pass within half a bank.
  function bit prefetch_ok();
    return npass() > 1 && ((nin + k() - 1) / k()) * kh * kw <= cfg_kb_words / 2;
  endfunction

  function void pre_randomize();
    c_out.constraint_mode(!int8);
    c_out8.constraint_mode(int8);
    c_prefetch.constraint_mode(prefetch_elig >= 0);
  endfunction

  // ------------------------------------------------------------ payload
  function void post_randomize();
    int unsigned dens_pct = dens_q * 25;
    // INT8: pixels in [-128, 127], weights in [-min(wt_range, 128), min - 1]
    int unsigned wr = (int8 && wt_range > 128) ? 128 : wt_range;
    tag = 16'($urandom);
    if (!fixed_input) begin
      fmap = new[h * w * nin];
      foreach (fmap[i]) begin
        shortint v = 0;
        if ($urandom_range(99, 0) < dens_pct) begin
          if (int8) v = shortint'($urandom_range(255, 0)) - 16'sd128;
          else v = shortint'($urandom_range(599, 0)) - 16'sd300;
          if (v == 0) v = 1;
        end
        fmap[i] = v;
      end
    end
    wt = new[nout * nin * kh * kw];
    foreach (wt[i]) wt[i] = shortint'($urandom_range(2 * wr - 1, 0)) - shortint'(wr);
    if (wt_dens_pct < 100) foreach (wt[i]) if ($urandom_range(99, 0) >= wt_dens_pct) wt[i] = 0;
    bias = new[nout];
    foreach (bias[i]) bias[i] = int'($urandom_range(3999, 0)) - 2000;
  endfunction

  function shortint get_in(int y, int x, int c);
    return fmap[(y*w+x)*nin+c];
  endfunction

  function shortint get_wt(int o, int c, int ky, int kx);
    return wt[((o*nin+c)*kh+ky)*kw+kx];
  endfunction

  function string sprint();
    string s;
    s = $sformatf(
        "H=%0d W=%0d NIN=%0d CPG=%0d K=%0dx%0d pad=%0d,%0d,%0d,%0d ",
        h,
        w,
        nin,
        cpg,
        kh,
        kw,
        pad_t,
        pad_b,
        pad_l,
        pad_r
    );
    s = {
      s,
      $sformatf(
          "NOUT=%0d NP=%0d K=%0d SHIFT=%0d relu=%0b pool=%0b ceil=%0b density=%0d%%%s",
          nout,
          np,
          k(),
          shift,
          relu,
          pool,
          pool_ceil,
          dens_q * 25,
          {
            int8 ? " INT8" : "",
            wcomp ? " WCOMP" : "",
            (wt_dens_pct < 100) ? $sformatf(" weights %0d%%", wt_dens_pct) : "",
            prefetch_ok() ? " prefetch" : ""
          }
      )
    };
    return s;
  endfunction
endclass
