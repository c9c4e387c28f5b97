// ----------------------------------------------------------------------------
// tb_ref_xcheck: runs the reference model (lsn_ref_pkg) on a layer-case image.
//
// First checks the model against the worked examples of the documents (CRC
// check value, the descriptor page's worked descriptor, the stream page's
// examples 2, 3 and 5 (INT8) with their format errors, the VERSION 0x02 fields
// and rules of the descriptor page, the PRE page's encoder example,
// rescale corner cases, and the layer end codes on a small 1x1 layer whose
// output is worked out by hand from the documents). Then, with +mem=<image>
// and +head=<hex address>, it loads the memory image, runs the chain from the
// head and, with +dump=<file>, writes every descriptor (with its write-back
// block) and every pass output region in the memory-image format, for
// tests/cases/check_case.py.
// Prints "TEST PASSED tb_ref_xcheck" or "TEST FAILED tb_ref_xcheck: <reason>".
// ----------------------------------------------------------------------------
module tb_ref_xcheck;
  import lsn_ref_pkg::*;

  int errors = 0;

  function automatic void check(bit cond, string what);
    if (!cond) begin
      errors++;
      $display("SELF-CHECK FAILED: %s", what);
    end
  endfunction

  function automatic lsn_byte_q_t words_to_bytes(lsn_word_q_t w);
    return lsn_ref_stream_enc::to_bytes(w);
  endfunction

  // CRC-32 check value of "123456789".
  task automatic check_crc();
    lsn_byte_q_t q;
    string s = "123456789";
    for (int i = 0; i < s.len(); i++) q.push_back(s[i]);
    check(lsn_ref_crc32::compute(q) == 32'hCBF4_3926, "CRC-32 check value");
    q.delete();
    check(lsn_ref_crc32::compute(q) == 32'h0000_0000, "CRC-32 of no bytes");
  endtask

  // Descriptor page, worked example.
  task automatic check_desc_example();
    bit [31:0] words[28] = '{
        32'h00000000,
        32'h00000000,
        32'h0003002F,
        32'h00014C53,
        32'h00100000,
        32'h00000010,
        32'h00020000,
        32'h00F0FC3F,
        32'h0000000F,
        32'h00111122,
        32'h00080000,
        32'h00000000,
        32'h00200000,
        32'h00000000,
        32'h00010000,
        32'h08103C1F,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'hFD4EDD0F
    };
    lsn_ref_mem mem = new();
    lsn_ref_desc d = new();
    for (int i = 0; i < 28; i++) mem.write32(40'h100 + 40'(4 * i), words[i]);
    d.load(mem, 40'h100);
    check(d.crc_area() == 32'hFD4E_DD0F, "worked descriptor: DESC_CRC");
    check(d.validate() == LSN_ST_OK, {"worked descriptor: valid, rule ", d.rule});
    check_desc_v2(mem);
    check(d.in_base == 64'h10_0010_0000 && d.kbase == 64'h8_0000 && d.out_base == 64'h20_0000,
          "worked descriptor: addresses");
    check(d.h == 64 && d.w == 64 && d.nin == 16 && d.cpg == 16 && d.nout == 32 && d.np == 16,
          "worked descriptor: shape");
    check(
        d.k == 2 && d.shift == 8 && d.pool && !d.pool_ceil && d.relu && d.last && d.irq &&
              d.crc_check && d.tag == 16'h0003,
        "worked descriptor: control");
    check(d.hcv == 64 && d.wcv == 64 && d.ho == 32 && d.wo == 32, "worked descriptor: sizes");
    check(d.ngrp == 1 && d.cpgl == 16 && d.segf == 64 && d.segl == 64 && d.npass == 2,
          "worked descriptor: groups and passes");
    check(d.npp(0) == 16 && d.npp(1) == 16 && d.oseg(0) == 32 && d.koff(1) == 4672 && d.pass_bytes(0
          ) == 4672 && d.pass_bytes(1) == 4672 && d.blob_bytes() == 9344,
          "worked descriptor: kernel blob");
    check(d.pass_out_base(1) == 40'h21_0000, "worked descriptor: pass 1 output");
    check(d.status_word(LSN_ST_OK) == 32'h0003_0001, "worked descriptor: STATUS word");
    // one rule of each group breaks it
    mem.write8(40'h100 + 40'h40, 8'h01);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "RSVD_AREA", "rule RSVD_AREA");
    mem.write8(40'h100 + 40'h40, 8'h00);
    mem.write8(40'h100 + 40'h6C, 8'h0E);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "CRC", "rule CRC");
    check(d.validate(1'b1) == LSN_ST_DESC_ERR && d.rule == "FETCH", "rule FETCH");
  endtask

  // Stream page, example 2: padded last segment, a row ending mid-beat.
  task automatic check_stream_example2();
    lsn_word_q_t w = '{
        16'h0201,
        16'h0007,
        16'h0055,
        16'h0008,
        16'hFFFF,
        16'h4000,
        16'h0009,
        16'h0000
    };
    lsn_word_q_t enc;
    lsn_ref_stream_dec dec = new();
    lsn_ref_fmap fm;
    lsn_byte_q_t b;
    fm = dec.decode_bytes(words_to_bytes(w), 2, 5, 4);
    check(dec.status == LSN_ST_OK, "example 2: decodes");
    check(fm.count_nonzero() == 4 && fm.get(0, 0, 0) == 7 && fm.get(0, 2, 1) == 16'h55 && fm.get(
          0, 4, 3) == -1 && fm.get(1, 3, 2) == 9, "example 2: pixels");
    check(dec.pair_words[0] == 5 && dec.pair_words[1] == 3, "example 2: row lengths");
    enc = lsn_ref_stream_enc::encode(fm);
    check(enc == w, "example 2: re-encodes to the same words");
    w[3] = 16'h0018;  // bit 4 of a segment with 4 valid bits
    fm   = dec.decode_bytes(words_to_bytes(w), 2, 5, 4);
    check(dec.status == LSN_ST_FORMAT_ERR && dec.err_addr == 40'd6, "example 2: padding, row 0");
    w[3] = 16'h0008;
    w[7] = 16'h8000;
    fm   = dec.decode_bytes(words_to_bytes(w), 2, 5, 4);
    check(dec.status == LSN_ST_FORMAT_ERR && dec.err_addr == 40'd14, "example 2: padding, row 1");
    w[7] = 16'h0000;
    b    = words_to_bytes(w);
    void'(b.pop_back());
    void'(b.pop_back());
    fm = dec.decode_bytes(b, 2, 5, 4);
    check(dec.status == LSN_ST_FORMAT_ERR && dec.err_addr == 40'd14, "example 2: read past end");
  endtask

  // Stream page, example 3: two groups of a 6-channel map.
  task automatic check_stream_example3();
    lsn_word_q_t g0 = '{
        16'h0041,
        16'h0001,
        16'h0002,
        16'h0982,
        16'h0005,
        16'h0006,
        16'h0008,
        16'h0009
    };
    lsn_word_q_t g1 = '{16'h0032, 16'h000A, 16'h0003, 16'h0004, 16'h0004, 16'h0007};
    lsn_byte_q_t b0 = words_to_bytes(g0);
    lsn_byte_q_t b1 = words_to_bytes(g1);
    lsn_ref_mem mem = new();
    lsn_ref_stream_dec dec = new();
    lsn_ref_fmap fm;
    mem.put_bytes(40'h1000, b0);
    mem.put_bytes(40'h1020, b1);
    fm = dec.decode(mem, 40'h1000, 32, 2, 3, 6, 4);
    check(dec.status == LSN_ST_OK, "example 3: decodes");
    check(fm.count_nonzero() == 10 && fm.get(0, 0, 0) == 1 && fm.get(0, 1, 2) == 2 && fm.get(0, 2, 4
          ) == 3 && fm.get(0, 2, 5) == 4 && fm.get(0, 0, 5) == 10 && fm.get(1, 0, 1) == 5 && fm.get(
          1, 1, 3) == 6 && fm.get(1, 1, 4) == 7 && fm.get(1, 2, 0) == 8 && fm.get(1, 2, 3) == 9,
          "example 3: pixels");
    check(
        dec.pair_words[0] == 3 && dec.pair_words[1] == 4 && dec.pair_words[2] == 5 &&
              dec.pair_words[3] == 2,
        "example 3: pair lengths");
    check(lsn_ref_stream_enc::encode(fm.slice_channels(0, 4)) == g0 && lsn_ref_stream_enc::encode(
          fm.slice_channels(4, 2)) == g1, "example 3: groups re-encode");
    // a 4-byte stride cuts group 0 in row 0: first byte after the region
    fm = dec.decode(mem, 40'h1000, 4, 2, 3, 6, 4);
    check(
        dec.status == LSN_ST_FORMAT_ERR && dec.err_addr == 40'h1004 && dec.err_row == 0 &&
              dec.err_grp == 0,
        "example 3: read past stride");
  endtask

  // Stream page, example 5: an INT8 row (the map of example 1 with int8 values),
  // its pad byte and the pad-byte error address; then an INT8 segment with an
  // even count and a list word past the region.
  task automatic check_stream_example5();
    lsn_word_q_t w = '{16'h0000, 16'h1820, 16'hFE12, 16'h0030};
    lsn_ref_stream_dec dec = new();
    lsn_ref_fmap fm;
    lsn_byte_q_t b;
    fm = dec.decode_bytes(words_to_bytes(w), 1, 8, 4, 1'b1);
    check(dec.status == LSN_ST_OK, "example 5: decodes");
    check(fm.count_nonzero() == 3 && fm.get(0, 5, 1) == 16'sh12 && fm.get(0, 6, 3) == -2 &&
          fm.get(0, 7, 0) == 16'sh30, "example 5: pixels");
    check(dec.pair_words[0] == 4, "example 5: row of 4 words");
    check(lsn_ref_stream_enc::encode(fm, 1'b1) == w, "example 5: re-encodes to the same words");
    b = words_to_bytes(w);
    check(b.size() == 8 && b[4] == 8'h12 && b[5] == 8'hFE && b[6] == 8'h30 && b[7] == 8'h00,
          "example 5: bytes");
    w[3] = 16'h0130;  // pad byte 0x01
    fm   = dec.decode_bytes(words_to_bytes(w), 1, 8, 4, 1'b1);
    check(dec.status == LSN_ST_FORMAT_ERR && dec.err_addr == 40'd7, "example 5: pad byte error");
    w[3] = 16'h0030;
    b    = words_to_bytes(w);
    void'(b.pop_back());
    void'(b.pop_back());
    fm = dec.decode_bytes(b, 1, 8, 4, 1'b1);
    check(dec.status == LSN_ST_FORMAT_ERR && dec.err_addr == 40'd6, "example 5: read past end");
    // INT8 rescale saturates to [-128, 127]
    check(lsn_ref_conv::rescale(32'sd1000, 0, 2, 1'b0, 1'b1) == 127 &&
          lsn_ref_conv::rescale(-32'sd1000, 0, 2, 1'b0, 1'b1) == -128 &&
          lsn_ref_conv::rescale(32'sd509, 0, 2, 1'b0, 1'b1) == 127 &&
          lsn_ref_conv::rescale(32'sd505, 0, 2, 1'b0, 1'b1) == 126, "INT8 rescale");
  endtask

  // Descriptor page, Fields of the next release: the worked descriptor as
  // VERSION 0x02 with INT8 and KERNEL_BYTES, NP-1 in 17:10, and the reserved
  // rules of VERSION 0x01.
  task automatic check_desc_v2(lsn_ref_mem m0);
    lsn_ref_mem mem;
    lsn_ref_desc d = new();
    // VERSION 0x02, INT8, KERNEL_BYTES set, CRC_CHECK cleared
    mem = m0.clone();
    mem.write32(40'h108, 32'h0003_00AF & ~32'h20);
    mem.write32(40'h10C, 32'h0002_4C53);
    mem.write32(40'h140, 32'd9344);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_OK && d.int8 && !d.wcomp && d.kbytes == 9344 && d.np == 16,
          {"VERSION 0x02 INT8: valid, rule ", d.rule});
    check(d.rbytes(0) == 16 && d.pass_bytes(0) == 64 + 16 * 9 * 16, "INT8 blob rows of 16 bytes");
    // NP = 129, NOUT = 1024, K = 1 in INT8: NP-1 bit 17 is a field; NP <= 2*M/K
    // holds on front-camera (256) and fails on driver-monitor (64)
    mem.write32(40'h13C, 32'h0802_03FF);
    d.load(mem, 40'h100);
    void'(d.validate());
    check(d.np == 129 && d.nout == 1024 && d.k == 1 && d.rule == ((LSN_M >= 128) ? "" : "NP_LANES"),
          {"VERSION 0x02 INT8 NP 129: rule ", d.rule});
    mem.write32(40'h13C, 32'h0810_3C1F);
    mem.write32(40'h140, 32'd0);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "KBYTES_ZERO", "rule KBYTES_ZERO");
    mem.write32(40'h140, 32'hFFFF_FFF0);
    mem.write32(40'h12C, 32'h0000_00FF);  // KERNEL_BASE near 2^40
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "KBYTES_REGION", "rule KBYTES_REGION");
    // VERSION 0x01 with INT8, with KERNEL_BYTES, with OUT_CFG bit 17
    mem = m0.clone();
    mem.write32(40'h108, 32'h0003_00AF & ~32'h20);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "RSVD_CTRL" && !d.int8,
          "VERSION 0x01 with INT8: RSVD_CTRL");
    mem = m0.clone();
    mem.write32(40'h108, 32'h0003_002F & ~32'h20);
    mem.write32(40'h140, 32'd9344);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "RSVD_AREA",
          "VERSION 0x01 with KERNEL_BYTES: RSVD_AREA");
    mem = m0.clone();
    mem.write32(40'h108, 32'h0003_002F & ~32'h20);
    mem.write32(40'h13C, 32'h0812_3C1F);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "RSVD_OUTCFG",
          "VERSION 0x01 with OUT_CFG bit 17: RSVD_OUTCFG");
    mem = m0.clone();
    mem.write32(40'h10C, 32'h0003_4C53);
    d.load(mem, 40'h100);
    check(d.validate() == LSN_ST_DESC_ERR && d.rule == "VERSION", "VERSION 0x03");
  endtask

  // PRE page, encoder worked example.
  task automatic check_pre_example();
    lsn_word_q_t want = '{
        16'h0080,
        16'h0007,
        16'h8111,
        16'h0010,
        16'h0014,
        16'h000A,
        16'h0011,
        16'h1100,
        16'h001A,
        16'h001E,
        16'h0081,
        16'h0014,
        16'h001B,
        16'h0011,
        16'h0024,
        16'h0028
    };
    lsn_ref_fmap fm = new(1, 3, 24);
    for (int x = 0; x < 3; x++)
      foreach (fm.d[i])
        if (i / 24 == x && ((i % 24) inside {0, 7, 16, 20})) fm.d[i] = shortint'(10 * x + i % 24);
    check(lsn_ref_stream_enc::encode(fm) == want, "PRE encoder example");
  endtask

  // Rescale order of the architecture page, section 4.
  task automatic check_rescale();
    check(lsn_ref_conv::rescale(3, 0, 1, 0) == 2, "rescale: round half up");
    check(lsn_ref_conv::rescale(-3, 0, 1, 0) == -1, "rescale: floor shift of negatives");
    check(lsn_ref_conv::rescale(40000, 0, 0, 0) == 32767, "rescale: saturate high");
    check(lsn_ref_conv::rescale(-40000, 0, 0, 0) == -32768, "rescale: saturate low");
    check(lsn_ref_conv::rescale(-5, 0, 0, 1) == 0, "rescale: ReLU");
    check(lsn_ref_conv::rescale(32'h7FFF_FFFF, 1, 31, 0) == -1, "rescale: modular bias add");
    check(lsn_ref_conv::rescale(32'h7FFF_FFFF, 0, 31, 0) == 1, "rescale: 33-bit rounding add");
  endtask

  // A 1x1 layer on the stream page's example 2 map (H=2, W=5, NIN=4), one
  // output map with all weights 1 and bias 0, SHIFT 0: the output is the sum
  // over channels, row 0 = {7, 0, 0x55, 0, -1}, row 1 = {0, 0, 0, 9, 0}, i.e.
  // the stream 0015 0007 0055 FFFF | 0008 0009 (12 bytes).
  function automatic void put_small_layer(lsn_ref_mem mem, bit [39:0] da, bit [63:0] next, bit last,
                                          bit [31:0] out_stride);
    lsn_word_q_t w = '{
        16'h0201,
        16'h0007,
        16'h0055,
        16'h0008,
        16'hFFFF,
        16'h4000,
        16'h0009,
        16'h0000
    };
    lsn_byte_q_t b = words_to_bytes(w);
    lsn_byte_q_t dq;
    mem.put_bytes(40'h2000, b);
    for (int i = 0; i < 80; i++) mem.write8(40'h4000 + 40'(i), 8'h00);  // bias 0, padding
    for (int c = 0; c < 4; c++) mem.write16(40'h4010 + 40'(16 * c), 16'h0001);
    for (int i = 0; i < LSN_DESC_BYTES; i++) mem.write8(da + 40'(i), 8'h00);
    mem.write64(da + 40'h00, next);
    mem.write32(da + 40'h08, 32'h0055_0020 | 32'(last));  // tag 0x55, CRC_CHECK
    mem.write32(da + 40'h0C, 32'h0001_4C53);
    mem.write64(da + 40'h10, 64'h2000);
    mem.write32(da + 40'h18, 32'h10);
    mem.write32(da + 40'h1C, (32'd3 << 20) | (32'd4 << 10) | 32'd1);
    mem.write32(da + 40'h20, 32'd3);
    mem.write32(da + 40'h24, 32'h0);
    mem.write64(da + 40'h28, 64'h4000);
    mem.write64(da + 40'h30, 64'h3000);
    mem.write32(da + 40'h38, out_stride);
    mem.write32(da + 40'h3C, 32'h0);
    dq = mem.get_bytes(da, LSN_DESC_CRC_LEN);
    mem.write32(da + 40'h6C, lsn_ref_crc32::compute(dq));
  endfunction

  task automatic check_error_paths();
    lsn_ref_mem mem;
    lsn_ref_mem snap;
    lsn_ref_chain ch = new();
    lsn_ref_result_q_t r;
    lsn_byte_q_t want = '{
        8'h15,
        8'h00,
        8'h07,
        8'h00,
        8'h55,
        8'h00,
        8'hFF,
        8'hFF,
        8'h08,
        8'h00,
        8'h09,
        8'h00
    };
    lsn_byte_q_t blob;
    // OK
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h100);
    blob = mem.get_bytes(40'h4000, 80);
    snap = mem.clone();
    r = ch.run_chain(snap, 40'h1000);
    check(snap.read32(40'h1070) == 32'h0055_0001 && mem.read32(40'h1070) == 0,
          "clone: the snapshot takes the results, the original stays");
    r = ch.run_chain(mem, 40'h1000);
    check(r.size() == 1 && r[0].status == LSN_ST_OK && r[0].status_alt == 0, {
          "small layer: OK, ", r[0].sprint()});
    check(r[0].passes.size() == 1 && r[0].passes[0].bytes == want, "small layer: output stream");
    check(mem.get_bytes(40'h3000, 12) == want, "small layer: output applied to memory");
    check(mem.read32(40'h1070) == 32'h0055_0001 && mem.read32(40'h1074) == 12 && mem.read32(40'h1078
          ) == lsn_ref_crc32::compute(want) && mem.read32(40'h107C) == lsn_ref_crc32::compute(blob),
          "small layer: write-back");
    // set padding bit: FORMAT_ERR at the segment's address, STATUS written back
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h100);
    mem.write16(40'h2006, 16'h0018);
    r = ch.run_chain(mem, 40'h1000);
    check(
        r[0].status == LSN_ST_FORMAT_ERR && r[0].err_addr == 40'h2006 && !r[0].totals_known &&
              mem.read32(
        40'h1070) == 32'h0055_0003, "small layer: format error");
    // output longer than its stride
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h0);
    r = ch.run_chain(mem, 40'h1000);
    check(r[0].status == LSN_ST_OUT_BOUND && r[0].err_addr == 40'h3000 && mem.read32(40'h1070
          ) == 32'h0055_0005, "small layer: output bound");
    // pixel memory of one line: a row of one line cannot fit (one line kept free)
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h100);
    ch.cfg_pm_lines = 1;
    r = ch.run_chain(mem, 40'h1000);
    ch.cfg_pm_lines = LSN_PM_LINES;
    check(r[0].status == LSN_ST_PM_OVERFLOW, "small layer: pixel-memory overflow");
    // descriptor error: write-back with zero totals
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h100);
    mem.write32(40'h1074, 32'hDEAD_BEEF);
    mem.write8(40'h100C, 8'h54);
    r = ch.run_chain(mem, 40'h1000);
    check(r[0].status == LSN_ST_DESC_ERR && r[0].rule == "MAGIC" && mem.read32(40'h1070
          ) == 32'h0055_0002 && mem.read32(40'h1074) == 0,
          "small layer: descriptor error write-back");
    // descriptor fetch error: no write-back
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h100);
    mem.add_rd_err(40'h1040, 40'h1041);
    r = ch.run_chain(mem, 40'h1000);
    check(r[0].status == LSN_ST_DESC_ERR && r[0].rule == "FETCH" && !r[0].wb && mem.read32(40'h1070
          ) == 0, "small layer: fetch error");
    // output write error: fault, no write-back
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h0, 1'b1, 32'h100);
    mem.add_wr_err(40'h3000, 40'h3010);
    r = ch.run_chain(mem, 40'h1000);
    check(r[0].status == LSN_ST_FAULT && !r[0].wb && mem.read32(40'h1070) == 0,
          "small layer: output write error");
    // chain: an OK layer, then a layer with a bad NEXT alignment; the chain ends there
    mem = new();
    put_small_layer(mem, 40'h1000, 64'h1080, 1'b0, 32'h100);
    put_small_layer(mem, 40'h1080, 64'h1101, 1'b0, 32'h100);
    r = ch.run_chain(mem, 40'h1000);
    check(
        r.size() == 2 && r[0].status == LSN_ST_OK && r[1].status == LSN_ST_DESC_ERR &&
              r[1].rule == "NEXT_ALIGN",
        "chain: ends on a descriptor error");
  endtask

  initial begin
    string mem_path;
    string dump_path;
    bit [39:0] head;
    lsn_ref_mem mem = new();
    lsn_ref_chain chain = new();
    lsn_ref_result_q_t res;
    int fd;
    int n;

    check_crc();
    check_desc_example();
    check_stream_example2();
    check_stream_example3();
    check_stream_example5();
    check_pre_example();
    check_rescale();
    check_error_paths();
    $display("tb_ref_xcheck: %0d self-check failure(s) on the documents' examples", errors);

    if ($value$plusargs("mem=%s", mem_path)) begin
      if (!$value$plusargs("head=%h", head)) begin
        $display("TEST FAILED tb_ref_xcheck: +mem given without +head");
        $finish;
      end
      n = mem.load_image(mem_path);
      if (n <= 0) begin
        $display("TEST FAILED tb_ref_xcheck: cannot read memory image %s", mem_path);
        $finish;
      end
      $display("tb_ref_xcheck: %0d words from %s, chain head 0x%010h", n, mem_path, head);
      chain.verbose = 1'b1;
      res = chain.run_chain(mem, head);
      if ($value$plusargs("dump=%s", dump_path)) begin
        fd = $fopen(dump_path, "w");
        if (fd == 0) begin
          $display("TEST FAILED tb_ref_xcheck: cannot write %s", dump_path);
          $finish;
        end
        foreach (res[i]) begin
          mem.dump_region(fd, res[i].desc_addr, LSN_DESC_BYTES);
          foreach (res[i].passes[p])
          mem.dump_region(fd, res[i].passes[p].addr, res[i].passes[p].bytes.size());
        end
        $fclose(fd);
      end
    end
    if (errors != 0) $display("TEST FAILED tb_ref_xcheck: %0d self-check failure(s)", errors);
    else $display("TEST PASSED tb_ref_xcheck");
    $finish;
  end
endmodule
