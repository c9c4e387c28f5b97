// ----------------------------------------------------------------------------
// lsn_ref_stream_dec: feature-map stream decoder with format checks.
//
// Decodes the NGRP group streams of a map (feature-map stream page) into an
// int16 map [H][W][NIN]: group g from base + g*stride holds channels
// [g*CPG, g*CPG + N) with N = CPG, or CPGL for the last group. Rows are parsed
// in the unpacker's pair order (row 0 of every group, then row 1, ...), so the
// first format error found is the one the block reports:
//   set padding bit  -> err_addr = byte address of that segment
//   read past stride -> err_addr = first byte after the group's region
// status is LSN_ST_OK or LSN_ST_FORMAT_ERR. Per (row, group) the number of
// words is kept (pair_words, index y*NGRP + g) for pixel-memory sizing, and
// per group the bytes the parse needed (grp_used).
// decode_bytes() decodes one stream held in a byte queue (e.g. a dumped
// output stream) with the queue length as its region.
// INT8 streams (int8 set; stream format page, INT8 streams): the k values of
// a segment are bytes, value j in byte j mod 2 of list word j >> 1 (low byte
// first), sign-extended; with k odd the high byte of the last list word must
// be zero, else a format error at the byte address of that pad byte. The
// segment's mask is checked first (its padding bits), then its list words in
// order (a word past the region is a read past the stride), then the pad
// byte.
// ----------------------------------------------------------------------------
class lsn_ref_stream_dec;
  bit                    [ 7:0] status;
  bit                    [39:0] err_addr;
  string                        err_msg;
  int                           err_row;
  int                           err_grp;
  int                           pair_words [];
  longint unsigned              grp_used   [];

  local bit                     from_queue;
  local lsn_byte_q_t            src_q;
  local lsn_ref_mem             src_mem;
  local bit              [39:0] src_base;
  local longint unsigned        src_stride;
  local bit                     src_int8;

  // Word k of group g; ok = 0 when it lies past the group's region.
  local function bit [15:0] word_at(int g, longint unsigned k, output bit ok);
    longint unsigned off = 2 * k;
    ok = (off + 2 <= src_stride);
    if (!ok) return 16'h0000;
    if (from_queue) return {src_q[off+1], src_q[off]};
    return src_mem.read16(src_base + 40'(longint'(g) * src_stride + off));
  endfunction

  local function bit [39:0] grp_addr(int g, longint unsigned off);
    return src_base + 40'(longint'(g) * src_stride + off);
  endfunction

  function lsn_ref_fmap decode_input(lsn_ref_mem mem, lsn_ref_desc d);
    return decode(mem, d.in_base[39:0], d.in_stride, d.h, d.w, d.nin, d.cpg, d.int8);
  endfunction

  function lsn_ref_fmap decode(lsn_ref_mem mem, bit [39:0] base, longint unsigned stride, int h,
                               int w, int nin, int cpg, bit int8 = 1'b0);
    from_queue = 1'b0;
    src_mem    = mem;
    src_base   = base;
    src_stride = stride;
    src_int8   = int8;
    return run(h, w, nin, cpg);
  endfunction

  function lsn_ref_fmap decode_bytes(lsn_byte_q_t q, int h, int w, int n, bit int8 = 1'b0);
    from_queue = 1'b1;
    src_q      = q;
    src_base   = '0;
    src_stride = q.size();
    src_int8   = int8;
    return run(h, w, n, n);
  endfunction

  local function lsn_ref_fmap run(int h, int w, int nin, int cpg);
    int ngrp = (nin + cpg - 1) / cpg;
    lsn_ref_fmap fm = new(h, w, nin);
    longint unsigned pos[];  // next word of each group
    status     = LSN_ST_OK;
    err_addr   = '0;
    err_msg    = "";
    err_row    = -1;
    err_grp    = -1;
    pos        = new[ngrp];
    grp_used   = new[ngrp];
    pair_words = new[h * ngrp];
    foreach (pos[g]) pos[g] = 0;
    foreach (pair_words[i]) pair_words[i] = 0;
    for (int y = 0; y < h; y++) begin
      for (int g = 0; g < ngrp; g++) begin
        int n = (g == ngrp - 1) ? nin - g * cpg : cpg;
        longint unsigned start = pos[g];
        if (!parse_row(fm, y, g, n, g * cpg, w, pos[g])) begin
          err_row = y;
          err_grp = g;
          foreach (pos[i]) grp_used[i] = 2 * pos[i];
          return fm;
        end
        pair_words[y*ngrp+g] = int'(pos[g] - start);
      end
    end
    foreach (pos[i]) grp_used[i] = 2 * pos[i];
    return fm;
  endfunction

  // One compressed row of group g (n channels from channel c0) at word pos.
  local function bit parse_row(lsn_ref_fmap fm, int y, int g, int n, int c0, int w,
                               ref longint unsigned pos);
    int npix = n * w;
    int nseg = (npix + 15) / 16;
    bit ok;
    bit [15:0] mask;
    bit [15:0] v;
    for (int s = 0; s < nseg; s++) begin
      int valid = (npix - 16 * s < 16) ? npix - 16 * s : 16;
      mask = word_at(g, pos, ok);
      if (!ok) return fail_stride(g, y);
      if (valid < 16 && (mask >> valid) != 0) begin
        status = LSN_ST_FORMAT_ERR;
        err_addr = grp_addr(g, 2 * pos);
        err_msg =
            $sformatf("set padding bit in row %0d group %0d segment %0d (0x%04h)", y, g, s, mask);
        return 1'b0;
      end
      pos++;
      if (src_int8) begin
        if (!parse_list8(fm, y, g, n, c0, s, valid, mask, pos)) return 1'b0;
        continue;
      end
      for (int b = 0; b < valid; b++) begin
        if (mask[b]) begin
          int i = 16 * s + b;
          v = word_at(g, pos, ok);
          if (!ok) return fail_stride(g, y);
          pos++;
          fm.set(y, i / n, c0 + i % n, shortint'(v));
        end
      end
    end
    return 1'b1;
  endfunction

  // The value list of INT8 segment s (mask already read, pos at its first
  // list word): ceil(k/2) words, value j in byte j mod 2 of word j >> 1.
  local function bit parse_list8(lsn_ref_fmap fm, int y, int g, int n, int c0, int s, int valid,
                                 bit [15:0] mask, ref longint unsigned pos);
    bit ok;
    bit [15:0] lw = '0;
    int j = 0;
    for (int b = 0; b < valid; b++) begin
      if (mask[b]) begin
        int i = 16 * s + b;
        bit [7:0] v8;
        if (j % 2 == 0) begin
          lw = word_at(g, pos, ok);
          if (!ok) return fail_stride(g, y);
          pos++;
        end
        v8 = (j % 2 == 0) ? lw[7:0] : lw[15:8];
        fm.set(y, i / n, c0 + i % n, shortint'(signed'(v8)));
        j++;
      end
    end
    if (j % 2 == 1 && lw[15:8] != 8'h00) begin
      status = LSN_ST_FORMAT_ERR;
      err_addr = grp_addr(g, 2 * (pos - 1) + 1);
      err_msg = $sformatf(
          "non-zero pad byte 0x%02h in row %0d group %0d segment %0d", lw[15:8], y, g, s);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  local function bit fail_stride(int g, int y);
    status   = LSN_ST_FORMAT_ERR;
    err_addr = grp_addr(g, src_stride);
    err_msg  = $sformatf("group %0d read past its stride in row %0d", g, y);
    return 1'b0;
  endfunction
endclass
