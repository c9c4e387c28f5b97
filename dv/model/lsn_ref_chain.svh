// ----------------------------------------------------------------------------
// lsn_ref_chain: runs a descriptor chain on a memory view, layer by layer.
//
// run_chain(mem, head) follows NEXT until a descriptor with LAST or a layer
// status other than OK, and returns one lsn_ref_layer_result per layer. Per
// layer: validation; input decode with format checks; pixel-memory fit of
// every stripe; per pass kernel blob, convolution, rescale, pool, encoder and
// output bound; KERNEL_CRC over the whole blob, OUT_BYTES and OUT_CRC over the
// pass streams in pass order. With apply (default) the pass streams and the
// write-back block are written to mem, so the next layer reads the previous
// output (for a layer error only the STATUS word). Error ranges of mem give
// FETCH (descriptor read) and FAULT (kernel, parsed input, output writes).
// Scoreboard: res = chain.run_chain(snapshot.clone(), head) leaves the
// snapshot as it was; per layer passes[p].addr/.bytes, out_bytes, out_crc,
// kernel_crc, status_word (totals only when totals_known).
// INT8 layers (CTRL.INT8 of a VERSION 0x02 descriptor) read and write INT8
// streams; a kernel-blob format error (lsn_ref_kernel fmt_err: compressed
// blob, or a VERSION 0x02 blob that does not end at KERNEL_BYTES) ends the
// layer with LSN_ST_KFORMAT_ERR and its address, a layer error with a
// write-back. The kernel read range is KERNEL_BYTES in VERSION 0x02.
// Not modelled: abort, ECC/parity faults, watchdog, timeouts, and a descriptor
// changed in memory after the block prefetched it.
// ----------------------------------------------------------------------------
class lsn_ref_chain;
  int unsigned         cfg_c              = LSN_C;
  int unsigned         cfg_m              = LSN_M;
  int unsigned         cfg_kb_words       = LSN_KB_WORDS;
  int unsigned         cfg_pm_lines       = LSN_PM_LINES;
  int unsigned         cfg_beat_bytes     = LSN_AXI_DW / 8;
  int unsigned         max_layers         = 1024;  // guard against a NEXT loop
  bit                  apply              = 1'b1;
  bit                  verbose            = 1'b0;
  lsn_ref_layer_result layers        [$];

  function lsn_ref_result_q_t run_chain(lsn_ref_mem mem, bit [39:0] head);
    bit [39:0] a = head;
    layers.delete();
    for (int unsigned n = 0; n < max_layers; n++) begin
      lsn_ref_layer_result r = run_layer(mem, a);
      layers.push_back(r);
      if (verbose) $display("[lsn_ref_chain] %s", r.sprint());
      if (r.status != LSN_ST_OK || r.desc.last) break;
      a = r.desc.next[39:0];
    end
    return layers;
  endfunction

  local function bit [31:0] beat_round(longint unsigned n);
    return 32'((n + cfg_beat_bytes - 1) / cfg_beat_bytes * cfg_beat_bytes);
  endfunction

  // Pixel memory: the (row, group) pairs of one stripe, each line-aligned,
  // must fit in the ring minus the line kept free. Returns the bottom row of
  // the first stripe that does not fit, or -1. Rows not parsed count zero.
  local function int pm_overflow_row(lsn_ref_desc d, lsn_ref_stream_dec dec);
    int nstr = d.pool ? (d.hcv + 1) / 2 : d.hcv;
    for (int s = 0; s < nstr; s++) begin
      int top = d.pool ? 2 * s - d.pad_t : s - d.pad_t;
      int bot = top + d.kh - 1 + (d.pool ? 1 : 0);
      longint lines = 0;
      for (int y = (top < 0 ? 0 : top); y <= bot && y < d.h; y++)
      for (int g = 0; g < d.ngrp; g++) lines += (dec.pair_words[y*d.ngrp+g] + 7) / 8;
      if (lines > longint'(cfg_pm_lines) - 1) return (bot < d.h) ? bot : d.h - 1;
    end
    return -1;
  endfunction

  local function void set_error(lsn_ref_layer_result r, bit [7:0] code, bit [7:0] alt,
                                bit [39:0] ea, string msg);
    if (r.status != LSN_ST_OK) return;  // the first cause stays
    r.status     = code;
    r.status_alt = alt;
    r.err_addr   = ea;
    r.err_msg    = msg;
  endfunction

  // A read or write error: FAULT, or a second possible outcome when the layer
  // already has an error cause (which of the two the block sees first is
  // timing).
  local function void add_fault(lsn_ref_layer_result r, bit [39:0] ea, string msg);
    if (r.status == LSN_ST_OK) set_error(r, LSN_ST_FAULT, 8'h00, ea, msg);
    else if (r.status != LSN_ST_FAULT && r.status_alt == 8'h00) r.status_alt = LSN_ST_FAULT;
  endfunction

  function lsn_ref_layer_result run_layer(lsn_ref_mem mem, bit [39:0] a);
    lsn_ref_layer_result r = new();
    lsn_ref_desc d = new();
    lsn_ref_stream_dec dec = new();
    lsn_ref_crc32 kcrc = new();
    lsn_ref_crc32 ocrc = new();
    lsn_ref_fmap in;
    bit fetch_err;
    bit [7:0] st;
    int ovf_row;
    longint unsigned nbytes = 0;

    d.cfg_c = cfg_c;
    d.cfg_m = cfg_m;
    d.cfg_kb_words = cfg_kb_words;
    d.load(mem, a);
    r.desc = d;
    r.desc_addr = a;
    r.status = LSN_ST_OK;
    r.status_alt = 8'h00;
    fetch_err = mem.err_hit(1'b0, a, LSN_DESC_BYTES);
    st = d.validate(fetch_err);
    r.rule = d.rule;
    if (st != LSN_ST_OK) begin
      r.status        = LSN_ST_DESC_ERR;
      r.status_word   = d.status_word(LSN_ST_DESC_ERR);
      r.out_bytes     = '0;
      r.out_crc       = '0;
      r.kernel_crc    = '0;
      r.totals_known  = 1'b1;
      r.outputs_known = 1'b1;
      r.wb            = !fetch_err;
      r.err_msg       = {"descriptor rule ", d.rule};
      if (apply && r.wb) write_back(mem, r, 1'b1);
      return r;
    end

    // ------------------------------------------------ input, pass 0
    in = dec.decode_input(mem, d);
    ovf_row = pm_overflow_row(d, dec);
    if (dec.status != LSN_ST_OK && (ovf_row < 0 || dec.err_row < ovf_row))
      set_error(r, LSN_ST_FORMAT_ERR, (ovf_row >= 0) ? LSN_ST_PM_OVERFLOW : 8'h00, dec.err_addr,
                dec.err_msg);
    else if (ovf_row >= 0)
      set_error(r, LSN_ST_PM_OVERFLOW, (dec.status != LSN_ST_OK) ? LSN_ST_FORMAT_ERR : 8'h00, '0,
                $sformatf("stripe ending at row %0d does not fit %0d lines", ovf_row, cfg_pm_lines
                ));
    // read errors: the parsed part of each group region is read for certain,
    // the rest of the region may be read ahead
    for (int g = 0; g < d.ngrp; g++) begin
      longint unsigned used = beat_round(dec.grp_used[g]);
      if (mem.err_hit(1'b0, d.grp_base(g), used))
        add_fault(r, d.grp_base(g), "read error in the input stream");
      else if (d.in_stride > used && mem.err_hit(
              1'b0, d.grp_base(g) + 40'(used), d.in_stride - used
          ) && r.status_alt == 0)
        r.status_alt = LSN_ST_FAULT;
    end
    if (mem.err_hit(1'b0, d.kbase[39:0], d.v2 ? longint'(d.kbytes) : d.blob_bytes()))
      add_fault(r, d.kbase[39:0], "read error in the kernel blob");

    // an input error and a format error in the kernel of pass 0 race: the
    // loader reads that kernel while the unpacker parses the input
    if (r.status inside {LSN_ST_FORMAT_ERR, LSN_ST_PM_OVERFLOW} && r.status_alt == 8'h00) begin
      lsn_ref_kernel k0 = new();
      k0.load(mem, d, 0, null);
      if (k0.fmt_err) r.status_alt = LSN_ST_KFORMAT_ERR;
    end

    // ------------------------------------------------ passes
    if (r.status == LSN_ST_OK) begin
      for (int p = 0; p < d.npass; p++) begin
        lsn_ref_kernel k = new();
        lsn_ref_pass_result pr = new();
        k.load(mem, d, p, kcrc);
        if (k.fmt_err) begin
          set_error(r, LSN_ST_KFORMAT_ERR, 8'h00, k.fmt_addr, k.fmt_msg);
          break;
        end
        pr.p         = p;
        pr.npp       = k.npp;
        pr.addr      = d.pass_out_base(p);
        pr.fmap      = lsn_ref_conv::run_pass(d, in, k);
        pr.bytes     = lsn_ref_stream_enc::encode_bytes(pr.fmap, d.int8);
        pr.out_bound = (pr.bytes.size() > d.out_stride);
        r.passes.push_back(pr);
        ocrc.add_bytes(pr.bytes);
        nbytes += pr.bytes.size();
        if (pr.out_bound)
          set_error(r, LSN_ST_OUT_BOUND, 8'h00,
                    pr.addr + 40'(d.out_stride / cfg_beat_bytes * cfg_beat_bytes), $sformatf(
                    "pass %0d stream of %0d bytes passes its stride of %0d",
                    p,
                    pr.bytes.size(),
                    d.out_stride
                    ));
        else if (mem.err_hit(1'b1, pr.addr, beat_round(pr.bytes.size())))
          add_fault(r, pr.addr, "write error on the output stream");
        if (r.status != LSN_ST_OK) break;
      end
    end

    r.status_word = d.status_word(r.status);
    if (r.status == LSN_ST_OK) begin
      r.out_bytes     = 32'(nbytes);
      r.out_crc       = ocrc.value();
      r.kernel_crc    = kcrc.value();
      r.totals_known  = 1'b1;
      r.outputs_known = 1'b1;
      r.wb            = 1'b1;
      if (mem.err_hit(1'b1, a + 40'(LSN_DO_WB_STATUS), 16)) begin
        r.status_alt = LSN_ST_FAULT;
        r.err_msg    = "write error on the write-back";
      end
      if (apply) begin
        foreach (r.passes[i]) mem.put_bytes(r.passes[i].addr, r.passes[i].bytes);
        write_back(mem, r, 1'b1);
      end
    end else begin
      r.out_bytes     = '0;
      r.out_crc       = '0;
      r.kernel_crc    = '0;
      r.totals_known  = 1'b0;
      r.outputs_known = 1'b0;
      r.wb            = (r.status inside {LSN_ST_FORMAT_ERR, LSN_ST_PM_OVERFLOW, LSN_ST_OUT_BOUND,
                                      LSN_ST_KFORMAT_ERR});
      if (apply && r.wb) write_back(mem, r, 1'b0);
    end
    return r;
  endfunction

  local function void write_back(lsn_ref_mem mem, lsn_ref_layer_result r, bit totals);
    bit [39:0] wa = r.desc_addr + 40'(LSN_DO_WB_STATUS);
    mem.write32(wa, r.status_word);
    if (!totals) return;
    mem.write32(wa + 40'd4, r.out_bytes);
    mem.write32(wa + 40'd8, r.out_crc);
    mem.write32(wa + 40'd12, r.kernel_crc);
  endfunction
endclass
