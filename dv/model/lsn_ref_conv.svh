// ----------------------------------------------------------------------------
// lsn_ref_conv: convolution, rescale and 2x2 max-pool of one pass.
//
// acc[o][y][x] = sum over c, ky, kx of w[o][c][ky][kx] * in[c][y+ky-PAD_TOP]
// [x+kx-PAD_LEFT] (pixels outside the map are 0), taken modulo 2^32: int32
// wrap-around makes the sum independent of the order of the products, so
// only non-zero input pixels are visited. Rescale per the architecture page
// (section 4) and PRE page: + bias (modular), + 2^(SHIFT-1) when SHIFT > 0
// (exact, 33 bits), arithmetic shift right, saturate to int16, ReLU. Pool:
// max of the rescaled window rows 2y..2y+1, columns 2x..2x+1; with POOL_CEIL
// a window cut by the bottom or right edge pools what it has, without it the
// map is HCV/2 x WCV/2 rounded down. Result: the stored map [HO][WO][Np'].
// INT8 mode (architecture page, section 15): int8 pixels and weights, the
// same int32 modular sums, bias and rounding shift, saturation to
// [-128, 127], then ReLU and pooling as in INT16 mode.
// ----------------------------------------------------------------------------
class lsn_ref_conv;
  // Accumulators [HCV][WCV][Np'] without bias.
  static function void accumulate(lsn_ref_desc d, lsn_ref_fmap in, lsn_ref_kernel k, ref int acc[]);
    int npp = k.npp;
    acc = new[d.hcv * d.wcv * npp];
    foreach (acc[i]) acc[i] = 0;
    for (int yi = 0; yi < in.h; yi++) begin
      for (int xi = 0; xi < in.w; xi++) begin
        for (int c = 0; c < in.n; c++) begin
          int v = int'(in.get(yi, xi, c));
          if (v == 0) continue;
          for (int ky = 0; ky < d.kh; ky++) begin
            int y = yi + d.pad_t - ky;
            if (y < 0 || y >= d.hcv) continue;
            for (int kx = 0; kx < d.kw; kx++) begin
              int x = xi + d.pad_l - kx;
              int wb;
              int ab;
              if (x < 0 || x >= d.wcv) continue;
              wb = ((c * d.kh + ky) * d.kw + kx) * npp;
              ab = (y * d.wcv + x) * npp;
              for (int o = 0; o < npp; o++) acc[ab+o] += v * int'(k.wt[wb+o]);
            end
          end
        end
      end
    end
  endfunction

  static function shortint rescale(int acc, int bias, int shift, bit relu, bit int8 = 1'b0);
    int a = acc + bias;  // modular int32
    longint t = longint'(a);
    longint hi = int8 ? 127 : 32767;
    if (shift > 0) t = (t + (longint'(1) << (shift - 1))) >>> shift;
    if (t > hi) t = hi;
    if (t < -hi - 1) t = -hi - 1;
    if (relu && t < 0) t = 0;
    return shortint'(t);
  endfunction

  static function lsn_ref_fmap pool2(lsn_ref_fmap cv, bit ceil_mode);
    int ho = ceil_mode ? (cv.h + 1) / 2 : cv.h / 2;
    int wo = ceil_mode ? (cv.w + 1) / 2 : cv.w / 2;
    lsn_ref_fmap po = new(ho, wo, cv.n);
    for (int y = 0; y < ho; y++)
    for (int x = 0; x < wo; x++)
    for (int c = 0; c < cv.n; c++) begin
      shortint m = -16'sd32768;
      for (int dy = 0; dy < 2; dy++)
      for (int dx = 0; dx < 2; dx++)
      if (2 * y + dy < cv.h && 2 * x + dx < cv.w)
        if (cv.get(2 * y + dy, 2 * x + dx, c) > m) m = cv.get(2 * y + dy, 2 * x + dx, c);
      po.set(y, x, c, m);
    end
    return po;
  endfunction

  // Stored output map of one pass.
  static function lsn_ref_fmap run_pass(lsn_ref_desc d, lsn_ref_fmap in, lsn_ref_kernel k);
    int acc[];
    lsn_ref_fmap cv = new(d.hcv, d.wcv, k.npp);
    accumulate(d, in, k, acc);
    foreach (acc[i]) cv.d[i] = rescale(acc[i], k.bias[i%k.npp], d.shift, d.relu, d.int8);
    if (!d.pool) return cv;
    return pool2(cv, d.pool_ceil);
  endfunction
endclass
