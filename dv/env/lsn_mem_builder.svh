// ----------------------------------------------------------------------------
// lsn_mem_builder: lays a chain out in memory, written from the descriptor and
// feature-map stream pages (not from the RTL).
//
// build(chain, base) writes into img (a byte image): one 128-byte descriptor
// per layer (NEXT, CTRL, MAGIC/VERSION, IN_*, KERNEL, KERNEL_BASE, OUT_*,
// OUT_CFG, DESC_CRC = zlib CRC-32 of bytes 0x00-0x6B), the kernel blob of each
// layer (per pass: Np' int32 biases padded to 16 bytes, then per (c, ky, kx)
// the Np' int16 weights padded to 8), and the input group streams of the
// first layer (rows of segments each followed by its non-zero values, pixel
// order x*CPG + c). Layer i+1 reads layer i's output region (IN_BASE =
// OUT_BASE, IN_GROUP_STRIDE = OUT_GROUP_STRIDE). Strides and blob positions
// get random slack (multiples of 16 bytes) so that bursts start anywhere in a
// 4 KB page. The records (desc_addr, kbase, out_base, ...) let tests pick
// error ranges and dump regions. Regions: descriptors from base, kernel blobs
// from base + 0x1_0000, input and output regions from base + 0x10_0000 or,
// when the chain's blobs need more room, from the first 64 KB boundary past
// the space the blobs and their slack can take, so that no blob overlaps a
// map region (a layer's later passes read their kernel part after its
// earlier passes have written their output).
// A layer with int8 or wcomp set gets a VERSION 0x02 descriptor (descriptor
// page, Fields of the next release): CTRL.INT8 / CTRL.WCOMP, KERNEL_BYTES =
// the bytes of its blob. INT8 layers: input streams in the INT8 format
// (values as bytes, two per word, low byte first, a zero pad byte after an
// odd count; stream format page, INT8 streams) and an INT8 blob (per (c, ky,
// kx) the Np' weights as bytes, padded to 16). With wcomp the weight part of
// each pass (the dense part above, its padding included) goes through
// compress_weights(), which a kernel-path bench class overrides; this class
// has no encoder of its own and ends the simulation with $fatal.
// ----------------------------------------------------------------------------
class lsn_mem_builder;
  lsn_ref_mem img;
  bit [39:0] head;
  bit crc_check = 1'b1;
  bit irq_each = 1'b0;
  bit no_fence_first = 1'b0;
  int unsigned slack_max = 16;  // random slack, 16-byte units
  // per layer
  bit [39:0] desc_addr[$];
  bit [39:0] in_base[$];
  int unsigned in_stride[$];
  bit [39:0] kbase[$];
  int unsigned kbytes[$];
  bit [39:0] out_base[$];
  int unsigned out_stride[$];
  int unsigned npass[$];
  int unsigned in_bytes[$];  // first layer: bytes of each group stream

  local bit [31:0] crc_tab[256];

  function new();
    for (int i = 0; i < 256; i++) begin
      bit [31:0] c = 32'(i);
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      crc_tab[i] = c;
    end
  endfunction

  function bit [31:0] crc32(const ref bit [7:0] q[$]);
    bit [31:0] c = 32'hFFFF_FFFF;
    foreach (q[i]) c = crc_tab[c[7:0]^q[i]] ^ (c >> 8);
    return ~c;
  endfunction

  local function int unsigned slack();
    return 16 * $urandom_range(slack_max, 0);
  endfunction

  local static function int unsigned round16(longint unsigned n);
    return int'((n + 15) / 16 * 16);
  endfunction

  // Stream of channels [c0, c0+nc) of the layer's input map.
  function void encode_group(lsn_layer_cfg l, int c0, int nc, ref bit [7:0] q[$]);
    int npix = l.w * nc;
    q.delete();
    for (int y = 0; y < int'(l.h); y++) begin
      for (int s = 0; s < (npix + 15) / 16; s++) begin
        bit [15:0] mask = '0;
        shortint vals[$];
        for (int b = 0; b < 16 && 16 * s + b < npix; b++) begin
          int i = 16 * s + b;
          shortint v = l.get_in(y, i / nc, c0 + i % nc);
          if (v != 0) begin
            mask[b] = 1'b1;
            vals.push_back(v);
          end
        end
        q.push_back(mask[7:0]);
        q.push_back(mask[15:8]);
        if (l.int8) begin
          foreach (vals[j]) q.push_back(vals[j][7:0]);
          if (vals.size() % 2 == 1) q.push_back(8'h00);  // pad byte
        end else
          foreach (vals[j]) begin
            q.push_back(vals[j][7:0]);
            q.push_back(vals[j][15:8]);
          end
      end
    end
  endfunction

  // The weight part of one pass in the compressed format. Overridden by the
  // bench class that carries the WCOMP encoder; here it is an error.
  virtual function void compress_weights(const ref bit [7:0] dense[$], input bit int8,
                                         ref bit [7:0] q[$]);
    $fatal(1, "[lsn_mem_builder] a WCOMP layer needs a builder with a weight encoder");
  endfunction

  // Kernel blob of the whole layer, pass after pass.
  function void kernel_blob(lsn_layer_cfg l, ref bit [7:0] q[$]);
    q.delete();
    for (int p = 0; p < int'(l.npass()); p++) begin
      int npp = l.npp(p);
      int nb = (npp + 3) / 4 * 4;
      int nw = l.int8 ? (npp + 15) / 16 * 16 : (npp + 7) / 8 * 8;
      bit [7:0] part[$];
      for (int o = 0; o < nb; o++) begin
        bit [31:0] b = (o < npp) ? 32'(l.bias[p*l.np+o]) : 32'h0;
        for (int k = 0; k < 4; k++) q.push_back(b[8*k+:8]);
      end
      for (int c = 0; c < int'(l.nin); c++)
      for (int ky = 0; ky < int'(l.kh); ky++)
      for (int kx = 0; kx < int'(l.kw); kx++)
      for (int o = 0; o < nw; o++) begin
        bit [15:0] v = (o < npp) ? 16'(l.get_wt(p * l.np + o, c, ky, kx)) : 16'h0;
        part.push_back(v[7:0]);
        if (!l.int8) part.push_back(v[15:8]);
      end
      if (l.wcomp) begin
        bit [7:0] cq[$];
        compress_weights(part, l.int8, cq);
        part = cq;
      end
      q = {q, part};
    end
  endfunction

  // Largest output stream of one pass (every value non-zero); INT8: each
  // segment of k values is 1 + ceil(k/2) words.
  static function longint unsigned out_worst(lsn_layer_cfg l);
    longint unsigned n = longint'(l.wo()) * l.np;
    if (l.int8) return longint'(l.ho()) * ((n + 15) / 16 + (n / 16) * 8 + (n % 16 + 1) / 2) * 2;
    return longint'(l.ho()) * ((n + 15) / 16 + n) * 2;
  endfunction

  function void build(lsn_chain_seq chain, bit [39:0] base);
    bit [39:0] desc_a = base;
    bit [39:0] k_a = base + 40'h1_0000;
    bit [39:0] data_a;
    bit [7:0] blobs[$][$];
    longint unsigned k_room = 40'h1_0000;  // end of the kernel space from base, at most
    foreach (chain.layers[i]) begin
      bit [7:0] q[$];
      kernel_blob(chain.layers[i], q);
      blobs.push_back(q);
      k_room += longint'(round16(q.size())) + 16 * longint'(slack_max);
    end
    k_room = (k_room + 40'hFFFF) / 40'h1_0000 * 40'h1_0000;
    data_a = base + ((k_room > 40'h10_0000) ? 40'(k_room) : 40'h10_0000) + 40'(slack());
    desc_addr.delete();
    in_base.delete();
    in_stride.delete();
    kbase.delete();
    kbytes.delete();
    out_base.delete();
    out_stride.delete();
    npass.delete();
    in_bytes.delete();
    img  = new();
    head = base;
    foreach (chain.layers[i]) begin
      lsn_layer_cfg l = chain.layers[i];
      bit [7:0] q[$];
      bit [7:0] d[$];
      bit [39:0] ib;
      int unsigned is;
      bit [31:0] ctrl;
      bit last = (i == chain.layers.size() - 1);
      // input: the first layer's groups; later layers read the previous output
      if (i == 0) begin
        int unsigned mx = 0;
        bit [7:0] gs[$][$];
        for (int g = 0; g < int'(l.ngrp()); g++) begin
          int c0 = g * l.cpg;
          int nc = (l.nin - c0 < l.cpg) ? l.nin - c0 : l.cpg;
          encode_group(l, c0, nc, q);
          gs.push_back(q);
          in_bytes.push_back(q.size());
          if (q.size() > mx) mx = q.size();
        end
        ib = data_a;
        is = round16(mx) + 16 + slack();
        foreach (gs[g]) foreach (gs[g][j]) img.write8(ib + 40'(g * is + j), gs[g][j]);
        data_a = ib + 40'(is * gs.size()) + 40'(slack());
        data_a = {data_a[39:4], 4'h0};
      end else begin
        ib = out_base[i-1];
        is = out_stride[i-1];
      end
      in_base.push_back(ib);
      in_stride.push_back(is);
      // kernel blob
      q = blobs[i];
      kbase.push_back(k_a);
      kbytes.push_back(q.size());
      foreach (q[j]) img.write8(k_a + 40'(j), q[j]);
      k_a = k_a + 40'(round16(q.size())) + 40'(slack());
      // output region
      out_base.push_back(data_a);
      out_stride.push_back(round16(out_worst(l)) + 16 + slack());
      npass.push_back(l.npass());
      data_a = data_a + 40'(out_stride[i] * l.npass()) + 40'(slack());
      // descriptor
      desc_addr.push_back(desc_a);
      ctrl = 32'(last) << LSN_DC_LAST | 32'(last || irq_each) << LSN_DC_IRQ |
          32'(l.relu) << LSN_DC_RELU | 32'(l.pool) << LSN_DC_POOL |
          32'(l.pool_ceil) << LSN_DC_POOL_CEIL | 32'(crc_check) << LSN_DC_CRC_CHECK |
          32'(i == 0 && no_fence_first) << LSN_DC_NO_FENCE | 32'(l.int8) << LSN_DC_INT8 |
          32'(l.wcomp) << LSN_DC_WCOMP | 32'(l.tag) << LSN_DC_TAG_LSB;
      d.delete();
      for (int j = 0; j < LSN_DESC_BYTES; j++) d.push_back(8'h00);
      begin
        bit [39:0] nxt = last ? 40'h0 : desc_a + 40'(128 * (1 + $urandom_range(3, 0)));
        bit [31:0] f[17];
        f[0] = nxt[31:0];
        f[1] = {24'h0, nxt[39:32]};
        f[2] = ctrl;
        f[3] = 32'(LSN_DESC_MAGIC) | (32'(l.version()) << LSN_DM_VER_LSB);
        f[4] = ib[31:0];
        f[5] = {24'h0, ib[39:32]};
        f[6] = is;
        f[7] = 32'(l.h - 1) << LSN_DS_H_LSB | 32'(l.w - 1) << LSN_DS_W_LSB |
            32'(l.nin - 1) << LSN_DS_NIN_LSB;
        f[8] = 32'(l.cpg - 1);
        f[9] = 32'(l.kh - 1) << LSN_DK_KH_LSB | 32'(l.kw - 1) << LSN_DK_KW_LSB |
            32'(l.pad_t) << LSN_DK_PT_LSB | 32'(l.pad_b) << LSN_DK_PB_LSB |
            32'(l.pad_l) << LSN_DK_PL_LSB | 32'(l.pad_r) << LSN_DK_PR_LSB;
        f[10] = kbase[i][31:0];
        f[11] = {24'h0, kbase[i][39:32]};
        f[12] = out_base[i][31:0];
        f[13] = {24'h0, out_base[i][39:32]};
        f[14] = out_stride[i];
        f[15] = 32'(l.nout - 1) << LSN_DO_NOUT_LSB | 32'(l.np - 1) << LSN_DO_NP_LSB |
            32'(l.clog2) << LSN_DO_CLOG2_LSB | 32'(l.shift) << LSN_DO_SHIFT_LSB;
        // KERNEL_BYTES (VERSION 0x02 only; reserved and zero in VERSION 0x01)
        f[16] = (l.version() == LSN_DESC_VERSION2) ? kbytes[i] : 32'h0;
        for (int j = 0; j < 17; j++) for (int b = 0; b < 4; b++) d[4*j+b] = f[j][8*b+:8];
        begin
          bit [ 7:0] cq  [$];
          bit [31:0] crc;
          for (int j = 0; j < LSN_DESC_CRC_LEN; j++) cq.push_back(d[j]);
          crc = crc32(cq);
          for (int b = 0; b < 4; b++) d[LSN_DO_DESC_CRC+b] = crc[8*b+:8];
        end
        foreach (d[j]) img.write8(desc_a + 40'(j), d[j]);
        desc_a = nxt;
      end
    end
  endfunction
endclass
