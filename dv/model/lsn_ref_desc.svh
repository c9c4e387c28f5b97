// ----------------------------------------------------------------------------
// lsn_ref_desc: layer descriptor decoder and validator.
//
// Decodes the 128-byte descriptor of the descriptor page (offsets and bit
// positions of lsn_defs.vh), checks the validation rules in the page's order
// (the first failing rule gives LSN_ST_DESC_ERR and its rule name) and gives
// the derived sizes: HCV, WCV, HO, WO, groups, passes, Np', kernel-blob offsets
// and byte counts, output stream addresses. The configuration figures of the
// CLUSTER, NP_LANES and CAPACITY rules default to the compiled configuration
// and may be changed before validate().
// VERSION 0x02 (descriptor page, Fields of the next release): CTRL.INT8 and
// CTRL.WCOMP, KERNEL_BYTES at 0x40 and NP-1 in OUT_CFG 17:10 are fields (in
// VERSION 0x01 they are reserved bits and decode as zero: int8 = wcomp = 0,
// kbytes = 0, NP-1 from 16:10); the reserved rules use the version's masks;
// KBYTES_ZERO follows OUT_STRIDE_ALIGN, NP_LANES allows 2*M/K maps in INT8
// mode, and KBYTES_REGION (KERNEL_BASE + KERNEL_BYTES) takes the place of
// KERNEL_REGION. Dense INT8 blobs have rows of Np' bytes padded to 16
// (rbytes); WCOMP part sizes depend on the data (lsn_ref_kernel walks them),
// so blob_bytes() is the dense size and KERNEL_BYTES bounds the read.
// ----------------------------------------------------------------------------
class lsn_ref_desc;
  // configuration figures used by validation
  int unsigned        cfg_c                         = LSN_C;
  int unsigned        cfg_m                         = LSN_M;
  int unsigned        cfg_kb_words                  = LSN_KB_WORDS;

  bit          [39:0] addr;
  bit          [ 7:0] raw         [LSN_DESC_BYTES];
  // fields
  bit          [63:0] next;
  bit          [31:0] ctrl;
  bit          [31:0] magic_word;
  bit          [63:0] in_base;
  bit          [31:0] in_stride;
  bit          [31:0] in_shape;
  bit          [31:0] in_group;
  bit          [31:0] kernel;
  bit          [63:0] kbase;
  bit          [63:0] out_base;
  bit          [31:0] out_stride;
  bit          [31:0] out_cfg;
  bit          [31:0] desc_crc;
  bit          [31:0] kbytes;  // KERNEL_BYTES (VERSION 0x02), else 0
  int                 version;
  bit                 v2;
  bit                 int8;
  bit                 wcomp;
  bit                 last;
  bit                 irq;
  bit                 relu;
  bit                 pool;
  bit                 pool_ceil;
  bit                 crc_check;
  bit                 no_fence;
  bit          [15:0] tag;
  int                 h;
  int                 w;
  int                 nin;
  int                 cpg;
  int                 kh;
  int                 kw;
  int                 pad_t;
  int                 pad_b;
  int                 pad_l;
  int                 pad_r;
  int                 nout;
  int                 np;
  int                 clog2;
  int                 k;
  int                 shift;
  // derived (meaningful once validate() returned OK)
  int                 hcv;
  int                 wcv;
  int                 ho;
  int                 wo;
  int                 ngrp;
  int                 cpgl;
  int                 segf;
  int                 segl;
  int                 npass;
  // result of validate()
  string              rule;

  function bit [31:0] raw32(int off);
    return {raw[off+3], raw[off+2], raw[off+1], raw[off]};
  endfunction

  function bit [63:0] raw64(int off);
    return {raw32(off + 4), raw32(off)};
  endfunction

  static function int cdiv(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function void load(lsn_ref_mem mem, bit [39:0] a);
    addr = a;
    for (int i = 0; i < LSN_DESC_BYTES; i++) raw[i] = mem.read8(a + 40'(i));
    decode();
  endfunction

  function void decode();
    next       = raw64(LSN_DO_NEXT);
    ctrl       = raw32(LSN_DO_CTRL);
    magic_word = raw32(LSN_DO_MAGIC);
    in_base    = raw64(LSN_DO_IN_BASE);
    in_stride  = raw32(LSN_DO_IN_STRIDE);
    in_shape   = raw32(LSN_DO_IN_SHAPE);
    in_group   = raw32(LSN_DO_IN_GROUP);
    kernel     = raw32(LSN_DO_KERNEL);
    kbase      = raw64(LSN_DO_KBASE);
    out_base   = raw64(LSN_DO_OUT_BASE);
    out_stride = raw32(LSN_DO_OUT_STRIDE);
    out_cfg    = raw32(LSN_DO_OUT_CFG);
    desc_crc   = raw32(LSN_DO_DESC_CRC);
    version    = int'(magic_word[LSN_DM_VER_LSB+:8]);
    v2         = (version == LSN_DESC_VERSION2);
    kbytes     = v2 ? raw32(LSN_DO_KBYTES) : 32'h0;
    int8       = v2 && ctrl[LSN_DC_INT8];
    wcomp      = v2 && ctrl[LSN_DC_WCOMP];
    last       = ctrl[LSN_DC_LAST];
    irq        = ctrl[LSN_DC_IRQ];
    relu       = ctrl[LSN_DC_RELU];
    pool       = ctrl[LSN_DC_POOL];
    pool_ceil  = ctrl[LSN_DC_POOL_CEIL];
    crc_check  = ctrl[LSN_DC_CRC_CHECK];
    no_fence   = ctrl[LSN_DC_NO_FENCE];
    tag        = ctrl[LSN_DC_TAG_LSB+:16];
    h          = int'(in_shape[LSN_DS_H_LSB+:10]) + 1;
    w          = int'(in_shape[LSN_DS_W_LSB+:10]) + 1;
    nin        = int'(in_shape[LSN_DS_NIN_LSB+:10]) + 1;
    cpg        = int'(in_group[6:0]) + 1;
    kh         = int'(kernel[LSN_DK_KH_LSB+:3]) + 1;
    kw         = int'(kernel[LSN_DK_KW_LSB+:3]) + 1;
    pad_t      = int'(kernel[LSN_DK_PT_LSB+:3]);
    pad_b      = int'(kernel[LSN_DK_PB_LSB+:3]);
    pad_l      = int'(kernel[LSN_DK_PL_LSB+:3]);
    pad_r      = int'(kernel[LSN_DK_PR_LSB+:3]);
    nout       = int'(out_cfg[LSN_DO_NOUT_LSB+:10]) + 1;
    np         = v2 ? int'(out_cfg[LSN_DO_NP_LSB+:8]) + 1 : int'(out_cfg[LSN_DO_NP_LSB+:7]) + 1;
    clog2      = int'(out_cfg[LSN_DO_CLOG2_LSB+:2]);
    k          = 1 << clog2;
    shift      = int'(out_cfg[LSN_DO_SHIFT_LSB+:5]);
    hcv        = h + pad_t + pad_b - kh + 1;
    wcv        = w + pad_l + pad_r - kw + 1;
    if (!pool) begin
      ho = hcv;
      wo = wcv;
    end else if (pool_ceil) begin
      ho = (hcv + 1) / 2;
      wo = (wcv + 1) / 2;
    end else begin
      ho = hcv / 2;
      wo = wcv / 2;
    end
    ngrp  = cdiv(nin, cpg);
    cpgl  = nin - (ngrp - 1) * cpg;
    segf  = cdiv(cpg * w, 16);
    segl  = cdiv(cpgl * w, 16);
    npass = cdiv(nout, np);
  endfunction

  // Status word written back: code 7:0, LAYER_TAG 31:16.
  function bit [31:0] status_word(bit [7:0] code);
    return {tag, 8'h00, code};
  endfunction

  // Validation rules in the order of the descriptor page. fetch_err: the
  // descriptor read returned SLVERR or DECERR. Sets rule ("" when valid).
  function bit [7:0] validate(bit fetch_err = 1'b0);
    // VERSION 0x02: CTRL bits 8:7 and OUT_CFG bit 17 are fields, bytes 0x40-0x43
    bit [8:0] ctrl_rsvd = v2 ? 9'(ctrl[15:9]) : ctrl[15:7];
    bit [31:0] ocfg_rsvd = out_cfg & (v2 ? (LSN_DO_RSVD_MASK & ~(32'h1 << 17)) : LSN_DO_RSVD_MASK);
    int unsigned np_max = (int8 ? 2 * cfg_m : cfg_m) / k;
    rule = "";
    if (fetch_err) rule = "FETCH";
    else if (magic_word[15:0] != 16'(LSN_DESC_MAGIC)) rule = "MAGIC";
    else if (version != LSN_DESC_VERSION && version != LSN_DESC_VERSION2) rule = "VERSION";
    else if (magic_word[31:24] != 0) rule = "RSVD_MAGIC";
    else if (ctrl_rsvd != 0) rule = "RSVD_CTRL";
    else if (in_shape[31:30] != 0) rule = "RSVD_SHAPE";
    else if (in_group[31:7] != 0) rule = "RSVD_GROUP";
    else if ((kernel & LSN_DK_RSVD_MASK) != 0) rule = "RSVD_KERNEL";
    else if (ocfg_rsvd != 0) rule = "RSVD_OUTCFG";
    else if (rsvd_area_set()) rule = "RSVD_AREA";
    else if (crc_check && crc_area() != desc_crc) rule = "CRC";
    else if (!last && next[63:40] != 0) rule = "NEXT_RANGE";
    else if (!last && next[6:0] != 0) rule = "NEXT_ALIGN";
    else if (in_base[63:40] != 0) rule = "IN_BASE_RANGE";
    else if (in_base[3:0] != 0) rule = "IN_BASE_ALIGN";
    else if (kbase[63:40] != 0) rule = "KBASE_RANGE";
    else if (kbase[3:0] != 0) rule = "KBASE_ALIGN";
    else if (out_base[63:40] != 0) rule = "OUT_BASE_RANGE";
    else if (out_base[3:0] != 0) rule = "OUT_BASE_ALIGN";
    else if (in_stride[3:0] != 0) rule = "IN_STRIDE_ALIGN";
    else if (out_stride[3:0] != 0) rule = "OUT_STRIDE_ALIGN";
    else if (v2 && kbytes == 0) rule = "KBYTES_ZERO";
    else if (h > LSN_MAX_HW) rule = "H_MAX";
    else if (w > LSN_MAX_HW) rule = "W_MAX";
    else if (kh > LSN_MAX_K) rule = "KH_MAX";
    else if (kw > LSN_MAX_K) rule = "KW_MAX";
    else if (pad_t >= kh) rule = "PAD_TOP";
    else if (pad_b >= kh) rule = "PAD_BOTTOM";
    else if (pad_l >= kw) rule = "PAD_LEFT";
    else if (pad_r >= kw) rule = "PAD_RIGHT";
    else if (k > cfg_c) rule = "CLUSTER";
    else if (np > np_max) rule = "NP_LANES";
    else if (np > nout) rule = "NP_NOUT";
    else if (hcv < 1 || (hcv < 2 && pool && !pool_ceil)) rule = "HCV_MIN";
    else if (wcv < 1 || (wcv < 2 && pool && !pool_ceil)) rule = "WCV_MIN";
    else if (ngrp > LSN_MAX_GROUPS) rule = "GROUPS";
    else if (cdiv(nin, k) * kh * kw > cfg_kb_words) rule = "CAPACITY";
    // region rules: base + size > 2^40 in exact arithmetic (64-bit sums of a
    // base below 2^40 and a size below 2^42 do not wrap)
    else if (in_base + longint'(ngrp) * longint'(in_stride) > 64'h100_0000_0000) rule = "IN_REGION";
    else if (!v2 && kbase + blob_bytes() > 64'h100_0000_0000) rule = "KERNEL_REGION";
    else if (v2 && kbase + longint'(kbytes) > 64'h100_0000_0000) rule = "KBYTES_REGION";
    else if (out_base + longint'(npass) * longint'(out_stride) > 64'h100_0000_0000)
      rule = "OUT_REGION";
    return (rule == "") ? LSN_ST_OK : LSN_ST_DESC_ERR;
  endfunction

  function bit rsvd_area_set();
    for (int i = v2 ? LSN_DO_RSVD_FIRST : LSN_DO_KBYTES; i < LSN_DO_DESC_CRC; i++)
    if (raw[i] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function bit [31:0] crc_area();
    lsn_byte_q_t q;
    for (int i = 0; i < LSN_DESC_CRC_LEN; i++) q.push_back(raw[i]);
    return lsn_ref_crc32::compute(q);
  endfunction

  // ---------------------------------------------------------- groups
  function int grp_channels(int g);
    return (g == ngrp - 1) ? cpgl : cpg;
  endfunction

  function bit [39:0] grp_base(int g);
    return in_base[39:0] + 40'(longint'(g) * longint'(in_stride));
  endfunction

  // ---------------------------------------------------------- passes
  function int npp(int p);
    int rest = nout - p * np;
    return (rest < np) ? rest : np;
  endfunction

  function longint unsigned bbytes(int p);
    return longint'(cdiv(npp(p), 4)) * 16;
  endfunction

  // Bytes of one dense weight row: Np' int16 padded to 8 weights, or in INT8
  // mode Np' bytes padded to 16.
  function longint unsigned rbytes(int p);
    return int8 ? longint'(cdiv(npp(p), 16)) * 16 : longint'(cdiv(npp(p), 8)) * 16;
  endfunction

  // KBYTES(p) of the descriptor page: the dense size of pass p (INT16 or INT8).
  function longint unsigned pass_bytes(int p);
    return bbytes(p) + longint'(nin) * kh * kw * rbytes(p);
  endfunction

  function longint unsigned koff(int p);
    longint unsigned o = 0;
    for (int q = 0; q < p; q++) o += pass_bytes(q);
    return o;
  endfunction

  function longint unsigned blob_bytes();
    return koff(npass);
  endfunction

  function bit [39:0] pass_out_base(int p);
    return out_base[39:0] + 40'(longint'(p) * longint'(out_stride));
  endfunction

  function int oseg(int p);
    return cdiv(wo * npp(p), 16);
  endfunction

  function string sprint();
    return $sformatf(
        {
          "desc@%010h tag=%04h H=%0d W=%0d NIN=%0d CPG=%0d K=%0dx%0d pad=%0d,%0d,%0d,%0d ",
          "NOUT=%0d NP=%0d K=%0d SHIFT=%0d relu=%0b pool=%0b ceil=%0b last=%0b%s"
        },
        addr,
        tag,
        h,
        w,
        nin,
        cpg,
        kh,
        kw,
        pad_t,
        pad_b,
        pad_l,
        pad_r,
        nout,
        np,
        k,
        shift,
        relu,
        pool,
        pool_ceil,
        last,
        v2 ? $sformatf(" v2 int8=%0b wcomp=%0b kbytes=%0d", int8, wcomp, kbytes) : ""
    );
  endfunction
endclass
