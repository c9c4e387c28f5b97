// ----------------------------------------------------------------------------
// lsn_ref_kernel: biases and weights of one pass, read from the kernel blob.
//
// Dense INT16 (descriptor page, kernel blob): Np' int32 biases padded to
// BBYTES = ceil(Np'/4)*16, then per (c, ky, kx) a row of Np' int16 weights
// padded to ceil(Np'/8)*16 bytes. Dense INT8 (section INT8 and compressed
// weights): the same biases, rows of Np' weight bytes padded to
// ceil(Np'/16)*16. Compressed (WCOMP): the dense biases, then the dense
// weight sequence of the pass (rows with their padding: RW = ceil(Np'/8)*8
// int16 or ceil(Np'/16)*16 bytes per row) as 16-entry segments: a map word,
// then the non-zero entries in increasing bit order (int16 words, or bytes
// two per word, low byte first, the pad byte of an odd count zero); an INT16
// sequence of an odd number of 8-entry chunks ends in a segment of 8 entries
// whose map bits 15:8 are zero; the part is zero-padded to 16 bytes from its
// first byte. A compressed part starts where the previous one ended, so
// load() walks the maps of the earlier parts to find it.
//
// wt keeps the blob's order without padding: weight (o', c, ky, kx) at
// ((c*KH + ky)*KW + kx)*Np' + o' (INT8 weights sign-extended). nbytes is the
// size of the pass's part, every byte of which load() feeds to the running
// CRC (KERNEL_CRC covers the bytes read; the loader never reads past a part).
//
// Format errors (kernel memory page, Format errors), in the order the loader
// meets them: PADB, PADV, PADW (compressed), PAST (VERSION 0x02: the part
// needs a byte at or past KERNEL_BYTES rounded down to 16), SHORT (VERSION
// 0x02, last pass: the part ends before KERNEL_BYTES). fmt_err is then set
// with fmt_kind and fmt_addr (KERNEL_BASE + the byte offset of the check);
// the weights are those read up to the error.
// ----------------------------------------------------------------------------
class lsn_ref_kernel;
  int                     npp;
  int                     bias     [];
  shortint                wt       [];
  bit              [39:0] base;
  longint unsigned        nbytes;
  longint unsigned        part_off;  // byte offset of the pass's part in the blob
  bit                     fmt_err;
  string                  fmt_kind;
  bit              [39:0] fmt_addr;
  string                  fmt_msg;

  static function longint unsigned cdiv(longint unsigned a, longint unsigned b);
    return (a + b - 1) / b;
  endfunction

  // dense entries per (c, ky, kx) row
  static function int row_entries(bit int8, int n);
    return int8 ? int'(cdiv(n, 16)) * 16 : int'(cdiv(n, 8)) * 8;
  endfunction

  // bytes of a dense part
  static function longint unsigned dense_bytes(lsn_ref_desc d, int n);
    return cdiv(n, 4) * 16 + longint'(d.nin) * d.kh * d.kw * row_entries(d.int8, n) *
        (d.int8 ? 1 : 2);
  endfunction

  // Bytes of the compressed part at blob offset off with n maps (the maps are
  // walked, the values skipped).
  static function longint unsigned wcomp_bytes(lsn_ref_mem mem, lsn_ref_desc d, longint unsigned off,
                                               int n);
    longint unsigned ent = longint'(d.nin) * d.kh * d.kw * row_entries(d.int8, n);
    longint unsigned pos = cdiv(n, 4) * 16;  // after the biases
    bit [39:0] a0 = d.kbase[39:0] + 40'(off);
    for (longint unsigned e = 0; e < ent; e += 16) begin
      bit [15:0] m = mem.read16(a0 + 40'(pos));
      int c = $countones(m);
      pos += 2 + (d.int8 ? 2 * cdiv(c, 2) : 2 * c);
    end
    return cdiv(pos, 16) * 16;
  endfunction

  local function void error(string kind, longint unsigned off, string msg);
    if (fmt_err) return;
    fmt_err  = 1'b1;
    fmt_kind = kind;
    fmt_addr = base - 40'(part_off) + 40'(off);  // KERNEL_BASE + blob offset
    fmt_msg  = $sformatf("%s at blob byte %0d: %s", kind, off, msg);
  endfunction

  function void load(lsn_ref_mem mem, lsn_ref_desc d, int p, lsn_ref_crc32 crc);
    int taps = d.nin * d.kh * d.kw;
    int rw;
    longint unsigned bb, lim, pend;
    bit v2 = (d.kbytes != 0);
    npp = d.npp(p);
    rw = row_entries(d.int8, npp);
    bb = cdiv(npp, 4) * 16;
    fmt_err = 1'b0;
    fmt_kind = "";
    fmt_msg = "";
    // the part's offset: dense KOFF(p); compressed: after the earlier parts
    part_off = 0;
    for (int q = 0; q < p; q++)
      part_off += d.wcomp ? wcomp_bytes(mem, d, part_off, d.npp(q)) : dense_bytes(d, d.npp(q));
    base = d.kbase[39:0] + 40'(part_off);
    nbytes = d.wcomp ? wcomp_bytes(mem, d, part_off, npp) : dense_bytes(d, npp);
    pend = part_off + nbytes;
    lim = (longint'(d.kbytes) / 16) * 16;  // a needed byte at or past it is PAST
    bias = new[npp];
    wt = new[taps * npp];
    foreach (wt[i]) wt[i] = 0;
    for (int o = 0; o < npp; o++) bias[o] = int'(mem.read32(base + 40'(4 * o)));
    if (!d.wcomp) begin
      for (int t = 0; t < taps; t++)
      for (int o = 0; o < npp; o++)
      if (d.int8)
        wt[t*npp+o] = shortint'(signed'(mem.read8(base + 40'(bb + longint'(t) * rw + o))));
      else wt[t*npp+o] = shortint'(mem.read16(base + 40'(bb + longint'(t) * rw * 2 + 2 * o)));
      if (v2 && pend > lim)
        error("PAST", lim, $sformatf("the part ends at %0d, KERNEL_BYTES %0d", pend, d.kbytes));
    end else begin
      longint unsigned ent = longint'(taps) * rw;
      longint unsigned pos = bb;  // byte offset in the part
      longint unsigned e = 0;  // dense entry index
      while (e < ent && !fmt_err) begin
        bit [15:0] m;
        int c, left, k;
        longint unsigned mpos = pos;
        longint unsigned seg_end;
        m = mem.read16(base + 40'(pos));
        c = $countones(m);
        seg_end = part_off + pos + 2 + (d.int8 ? 2 * cdiv(c, 2) : 2 * c);
        if (v2 && cdiv(seg_end, 16) * 16 > lim) begin
          error("PAST", lim, $sformatf("segment at %0d ends at %0d, KERNEL_BYTES %0d",
                                       part_off + mpos, seg_end, d.kbytes));
          break;
        end
        left = (ent - e < 16) ? int'(ent - e) : 16;
        if (left < 16 && (m >> left) != 0) begin
          error("PADB", part_off + mpos, $sformatf("map %04h of the last segment", m));
          break;
        end
        pos += 2;
        k = 0;
        for (int b = 0; b < 16; b++) begin
          if (!m[b]) continue;
          if (d.int8) begin
            bit [15:0] vw = mem.read16(base + 40'(pos + 2 * (k / 2)));
            bit [7:0] v = (k % 2) ? vw[15:8] : vw[7:0];
            if (b < left) begin
              longint unsigned x = e + b;
              if (x % rw < npp) wt[(x/rw)*npp+x%rw] = shortint'(signed'(v));
            end
          end else begin
            bit [15:0] v = mem.read16(base + 40'(pos + 2 * k));
            longint unsigned x = e + b;
            if (b < left && x % rw < npp) wt[(x/rw)*npp+x%rw] = shortint'(v);
          end
          k++;
        end
        if (d.int8 && c % 2 == 1) begin
          bit [15:0] lw = mem.read16(base + 40'(pos + 2 * (c / 2)));
          if (lw[15:8] != 0) begin
            error("PADV", part_off + pos + 2 * (c / 2), $sformatf("pad byte %02h", lw[15:8]));
            break;
          end
        end
        pos += d.int8 ? 2 * cdiv(c, 2) : 2 * c;
        e += 16;
      end
      // the padding words up to the part's 16-byte end
      if (!fmt_err) begin
        if (v2 && pend > lim)
          error("PAST", lim, $sformatf("the part ends at %0d, KERNEL_BYTES %0d", pend, d.kbytes));
        for (longint unsigned q = pos; q < nbytes && !fmt_err; q += 2)
          if (mem.read16(base + 40'(q)) != 0)
            error("PADW", part_off + q, "a padding word after the last segment is not zero");
      end
    end
    if (!fmt_err && v2 && p == d.npass - 1 && pend < longint'(d.kbytes))
      error("SHORT", pend, $sformatf("the last part ends at %0d, KERNEL_BYTES %0d", pend,
                                     d.kbytes));
    if (crc != null && !fmt_err)
      for (longint unsigned i = 0; i < nbytes; i++) crc.add_byte(mem.read8(base + 40'(i)));
  endfunction
endclass
