"""Layer cases for Lesath-NPU top-level tests: memory images and expected results.

Written from the stream-format, descriptor and architecture pages of doc/, independently
of the RTL and of the SystemVerilog reference model. Expected output maps come from
scipy.signal.correlate, signatures from zlib.crc32.

INT8 layers (descriptor page, Fields of the next release; stream format page, INT8
streams): a VERSION 0x02 descriptor with CTRL.INT8 and KERNEL_BYTES, int8 pixels and
weights held in int16 arrays, INT8 streams (values as bytes two per word, low byte first,
a zero pad byte after an odd count), INT8 kernel rows (Np' bytes padded to 16), outputs
saturated to [-128, 127]. Compressed weights (CTRL.WCOMP) take the dense weight part of
each pass through lsn_wcomp.compress_weights (the kernel-path module beside this one).

Memory image file format (read by the testbench's AXI memory agent):
    @<hex byte address>      start of a region, 16-byte aligned
    <32 hex digits>          one 16-byte word, bits 7:0 = the byte at the lowest address
"""
import json
import struct
import zlib

import numpy as np


def correlate_valid(x, k):
    """scipy.signal.correlate(x, k) in 'valid' mode by the direct method. scipy is
    imported at the first call: its import costs about two CPU seconds, and most
    programs that import this module (the generators of unit cases) never correlate."""
    from scipy import signal
    return signal.correlate(x, k, mode="valid", method="direct")

MAGIC = 0x4C53
VERSION = 0x01
VERSION2 = 0x02    # a descriptor that uses INT8, WCOMP or KERNEL_BYTES
DESC_BYTES = 128
ST_OK = 0x01
DO_KBYTES = 0x40   # KERNEL_BYTES (VERSION 0x02)

# CTRL bits
C_LAST, C_IRQ, C_RELU, C_POOL, C_POOL_CEIL, C_CRC_CHECK, C_NO_FENCE, C_INT8, C_WCOMP = range(9)

# Shipped configurations (architecture page, section 1): MAC blocks M, slices C, weights
# per kernel bank, AXI beat bytes, pixel-memory lines of 16 bytes.
CONFIGS = {
    "fc": {"m": 128, "c": 8, "kb_words": 4096, "beat": 16, "pm_lines": 32768},
    "dm": {"m": 32, "c": 2, "kb_words": 1024, "beat": 8, "pm_lines": 4096},
}
MPS = 16  # MAC blocks per slice


def redistribute(nin, nout, kh, kw, cfg):
    """Cluster size and maps per pass as NullHop's workload redistribution chooses them
    (NullHop, section III-C, workload redistribution; section V-A): with fewer output maps
    than MAC blocks, K = M/Nout MAC blocks (a power of two, at most C) share each map;
    with more, K = 1 and the maps go in passes of M; a kernel larger than a bank raises
    K until ceil(Nin/K)*kh*kw fits (the 4,608-weight clusters of VGG19). Returns
    (CLUSTER_LOG2, NP); None when no K <= C fits the bank."""
    m, c, kb = cfg["m"], cfg["c"], cfg["kb_words"]
    k = 1
    while 2 * k <= c and 2 * k * nout <= m:
        k *= 2
    while ceil_div(nin, k) * kh * kw > kb:
        if 2 * k > c:
            return None
        k *= 2
    return k.bit_length() - 1, min(nout, m // k)


def ceil_div(a, b):
    return -(-a // b)


# ----------------------------------------------------------------------------- stream format
def encode_row(row, int8=False):
    """row: 1-D int16 array of N*W pixels in order i = x*N + c. Returns the word list.
    INT8: the values of a segment as bytes, two per word (low byte first), the high byte
    of the last word zero when the count is odd."""
    words = []
    n = len(row)
    for s in range(ceil_div(n, 16)):
        chunk = row[16 * s:16 * s + 16]
        mask = 0
        vals = []
        for b, v in enumerate(chunk):
            if v != 0:
                mask |= 1 << b
                vals.append(int(v))
        words.append(mask)
        if int8:
            assert all(-128 <= v <= 127 for v in vals), "an INT8 map holds int8 values"
            by = [v & 0xFF for v in vals] + [0] * (len(vals) % 2)
            words.extend(by[j] | by[j + 1] << 8 for j in range(0, len(by), 2))
        else:
            words.extend(v & 0xFFFF for v in vals)
    return words


def encode_map(fmap, int8=False):
    """fmap: int16 [H][W][N] -> word list of the whole map (one group)."""
    h, w, n = fmap.shape
    words = []
    for y in range(h):
        words.extend(encode_row(fmap[y].reshape(w * n), int8))
    return words


def decode_map(words, h, w, n, int8=False):
    """Inverse of encode_map; checks the format (padding bits, and in INT8 mode the pad
    byte) and returns (map, words used)."""
    out = np.zeros((h, w, n), dtype=np.int16)
    pos = 0
    for y in range(h):
        flat = np.zeros(w * n, dtype=np.int16)
        for s in range(ceil_div(w * n, 16)):
            mask = words[pos]
            pos += 1
            bits = [b for b in range(16) if mask >> b & 1]
            if any(16 * s + b >= w * n for b in bits):
                raise ValueError(f"set padding bit in row {y}")
            if int8:
                nw = ceil_div(len(bits), 2)
                lst = words[pos:pos + nw]
                if len(lst) < nw:
                    raise ValueError(f"stream ends inside row {y}")
                by = [x >> (8 * (j % 2)) & 0xFF for j, x in
                      enumerate(v for v in lst for _ in range(2))]
                for j, b in enumerate(bits):
                    flat[16 * s + b] = np.int16(np.uint8(by[j]).view(np.int8))
                if len(bits) % 2 and by[len(bits)] != 0:
                    raise ValueError(f"non-zero pad byte in row {y} segment {s}")
                pos += nw
            else:
                for b in bits:
                    flat[16 * s + b] = np.int16(np.uint16(words[pos]).view(np.int16))
                    pos += 1
        out[y] = flat.reshape(w, n)
    return out, pos


def words_to_bytes(words):
    return b"".join(struct.pack("<H", w & 0xFFFF) for w in words)


def bytes_to_words(data):
    return list(struct.unpack("<%dH" % (len(data) // 2), data[:len(data) // 2 * 2]))


# ----------------------------------------------------------------------------- arithmetic
def wrap32(v):
    v = np.asarray(v, dtype=np.int64)
    return ((v + (1 << 31)) % (1 << 32)) - (1 << 31)


def rescale(acc, bias, shift, relu, int8=False):
    """acc int64 exact sums -> int16 (INT8: [-128, 127]) after modular int32 accumulate,
    bias, round, shift."""
    v = wrap32(wrap32(acc) + np.int64(bias))
    if shift > 0:
        v = (v + (1 << (shift - 1))) >> shift
    v = np.clip(v, -128, 127) if int8 else np.clip(v, -32768, 32767)
    if relu:
        v = np.maximum(v, 0)
    return v.astype(np.int16)


def maxpool2(x, ceil_mode):
    """x: [H][W][N] int16 -> 2x2 max-pooled map (floor or ceil on odd sizes)."""
    h, w, n = x.shape
    ho = ceil_div(h, 2) if ceil_mode else h // 2
    wo = ceil_div(w, 2) if ceil_mode else w // 2
    out = np.full((ho, wo, n), -32768, dtype=np.int16)
    for dy in range(2):
        for dx in range(2):
            part = x[dy::2, dx::2, :][:ho, :wo, :]
            ph, pw = part.shape[0], part.shape[1]
            out[:ph, :pw, :] = np.maximum(out[:ph, :pw, :], part)
    return out


def conv_layer(fmap, weights, pads):
    """fmap [H][W][Nin] int16, weights [Nout][Nin][kh][kw] int16, pads (t, b, l, r).
    Returns exact int64 sums [Hcv][Wcv][Nout] by scipy.signal.correlate."""
    pt, pb, pl, pr = pads
    x = np.pad(fmap.astype(np.int64), ((pt, pb), (pl, pr), (0, 0)))
    nout = weights.shape[0]
    kh, kw = weights.shape[2], weights.shape[3]
    hcv = x.shape[0] - kh + 1
    wcv = x.shape[1] - kw + 1
    out = np.zeros((hcv, wcv, nout), dtype=np.int64)
    for o in range(nout):
        k = np.transpose(weights[o].astype(np.int64), (1, 2, 0))   # [kh][kw][Nin]
        out[:, :, o] = correlate_valid(x, k)[:, :, 0]
    return out


# ----------------------------------------------------------------------------- layer
class Layer:
    """One convolution layer and its place in memory."""

    def __init__(self, rng, h, w, nin, nout, kh, kw, pads, cpg=None, np_=None, clog2=0,
                 shift=8, relu=True, pool=False, pool_ceil=False, density=0.5,
                 tag=1, weight_range=64, fmap=None, int8=False, wcomp=False, wt_density=1.0):
        """int8: INT8 layer (pixels in [-128, 127], weights in [-min(weight_range, 128),
        min(weight_range, 128))); wcomp: compressed weights; wt_density: fraction of the
        weights kept non-zero after they are drawn (1.0: no extra draw)."""
        self.h, self.w, self.nin, self.nout = h, w, nin, nout
        self.kh, self.kw, self.pads = kh, kw, pads
        self.cpg = cpg or min(nin, 128)
        self.np = np_ or nout
        self.clog2, self.shift, self.relu = clog2, shift, relu
        self.pool, self.pool_ceil, self.tag = pool, pool_ceil, tag
        self.int8, self.wcomp = bool(int8), bool(wcomp)
        if fmap is None:
            if self.int8:
                vals = rng.integers(-128, 128, size=(h, w, nin)).astype(np.int16)
            else:
                vals = rng.integers(-300, 300, size=(h, w, nin)).astype(np.int16)
            keep = rng.random((h, w, nin)) < density
            fmap = np.where(keep, vals, 0).astype(np.int16)
        self.fmap = fmap
        wr = min(weight_range, 128) if self.int8 else weight_range
        self.weights = rng.integers(-wr, wr, size=(nout, nin, kh, kw)).astype(np.int16)
        if wt_density < 1.0:
            keep = rng.random(self.weights.shape) < wt_density
            self.weights = np.where(keep, self.weights, 0).astype(np.int16)
        self.bias = rng.integers(-2000, 2000, size=nout).astype(np.int32)

    @property
    def version(self):
        return VERSION2 if (self.int8 or self.wcomp) else VERSION

    # derived sizes ---------------------------------------------------------
    @property
    def groups(self):
        return ceil_div(self.nin, self.cpg)

    @property
    def passes(self):
        return ceil_div(self.nout, self.np)

    def conv_size(self):
        pt, pb, pl, pr = self.pads
        return self.h + pt + pb - self.kh + 1, self.w + pl + pr - self.kw + 1

    def pass_maps(self, p):
        lo = p * self.np
        return lo, min(self.nout, lo + self.np)

    # memory contents -------------------------------------------------------
    def input_streams(self):
        """Per group: the bytes of its stream."""
        out = []
        for g in range(self.groups):
            lo, hi = g * self.cpg, min(self.nin, (g + 1) * self.cpg)
            out.append(words_to_bytes(encode_map(self.fmap[:, :, lo:hi], self.int8)))
        return out

    def kernel_blob(self):
        """Whole-layer blob, pass after pass; returns (bytes, per-pass offsets). Per pass
        the biases, then the dense weight part (INT16 rows padded to 8 weights, INT8 rows
        of bytes padded to 16), compressed by lsn_wcomp.compress_weights with WCOMP."""
        blob = bytearray()
        offs = []
        for p in range(self.passes):
            lo, hi = self.pass_maps(p)
            npp = hi - lo
            offs.append(len(blob))
            b = list(self.bias[lo:hi]) + [0] * (ceil_div(npp, 4) * 4 - npp)
            blob += struct.pack("<%di" % len(b), *[int(v) for v in b])
            rw = ceil_div(npp, 16) * 16 if self.int8 else ceil_div(npp, 8) * 8
            fmt = "<%db" if self.int8 else "<%dh"
            part = bytearray()
            for c in range(self.nin):
                for ky in range(self.kh):
                    for kx in range(self.kw):
                        ws = [int(self.weights[o, c, ky, kx]) for o in range(lo, hi)]
                        ws += [0] * (rw - npp)
                        part += struct.pack(fmt % len(ws), *ws)
            if self.wcomp:
                import lsn_wcomp  # the kernel-path module (tests/cases/lsn_wcomp.py)
                part = lsn_wcomp.compress_weights(bytes(part), self.int8)
                assert len(part) % 16 == 0
            blob += part
        return bytes(blob), offs

    def conv_sums(self):
        """Exact convolution sums [HCV][WCV][NOUT] (int64), computed once."""
        if getattr(self, "_acc", None) is None:
            self._acc = conv_layer(self.fmap, self.weights, self.pads)
        return self._acc

    def auto_shift(self):
        """A SHIFT that keeps most rescaled values within +-2,048 (INT8: +-96), without
        saturation, so that the output maps keep their information for the next layer."""
        v = np.abs(wrap32(self.conv_sums() + self.bias.astype(np.int64)))
        big = float(np.percentile(v, 99)) if v.size else 0.0
        lim = 96 if self.int8 else 2048
        sh = 0
        while sh < 31 and big / (1 << sh) > lim:
            sh += 1
        return sh

    def expected_output(self):
        """Per pass: the stored output map [HO][WO][Np'] int16 and its stream bytes."""
        acc = self.conv_sums()
        res = []
        for p in range(self.passes):
            lo, hi = self.pass_maps(p)
            y = rescale(acc[:, :, lo:hi], self.bias[lo:hi], self.shift, self.relu, self.int8)
            if self.pool:
                y = maxpool2(y, self.pool_ceil)
            res.append((y, words_to_bytes(encode_map(y, self.int8))))
        return res

    def out_stride(self):
        ho, wo = self.expected_output_shape()
        n = wo * self.np
        vals = 8 * (n // 16) + ceil_div(n % 16, 2) if self.int8 else n
        words = ho * (ceil_div(n, 16) + vals)
        return ceil_div(words * 2, 256) * 256 + 256

    # performance-counter expectations (safety page, Performance counters) ----
    def computed_rows(self):
        """Convolution rows the controllers compute: every row without POOL; with POOL
        the rows of the NSTR = HO row pairs (controllers page, taps per entry: orow 1
        only while 2s+1 <= HCV-1), so floor pooling on an odd HCV skips the last row."""
        hcv, _ = self.conv_size()
        if not self.pool:
            return hcv
        ho, _ = self.expected_output_shape()
        return min(2 * ho, hcv)

    def mac_products(self):
        """PERF_MAC_ACTIVE of the layer: 16 per slice with a product in a cycle. Each
        non-zero input pixel costs one broadcast cycle per valid tap (architecture page,
        section 5: taps whose output falls outside the output map are skipped), in every
        assigned slice of its lane: slice q of a lane is assigned when 16q <= Np'-1
        (controllers page, Terms and mapping), so ceil(Np'/16) slices per lane. In INT8
        mode a MAC block carries maps 2q and 2q+1 (the PRE map order of the INT8
        contract), so a pass has ceil(Np'/2) clusters and ceil(ceil(Np'/2)/16) slices per
        lane."""
        t = self._tap_sum()
        total = 0
        for p in range(self.passes):
            lo, hi = self.pass_maps(p)
            ncl = ceil_div(hi - lo, 2) if self.int8 else hi - lo
            total += MPS * ceil_div(ncl, MPS) * t
        return total

    def products(self):
        """Useful products of the layer: every valid tap of a non-zero pixel times the
        maps of its pass (both INT8 products of a MAC block when it carries two maps)."""
        return self._tap_sum() * self.nout

    def _tap_sum(self):
        """The valid taps of every non-zero input pixel of the layer (each is one
        broadcast cycle in the slices of the pixel's lane, per pass)."""
        pt, pb, pl, pr = self.pads
        cnt = (self.fmap != 0).sum(axis=2).astype(np.int64)
        x = np.pad(cnt, ((pt, pb), (pl, pr)))
        taps = correlate_valid(x, np.ones((self.kh, self.kw), dtype=np.int64))
        return int(taps[:self.computed_rows(), :].sum())

    def lane_cycles(self):
        """Broadcast cycles of the busiest lane over all passes (a lower bound on the
        layer's compute time in core cycles)."""
        pt, pb, pl, pr = self.pads
        k = 1 << self.clog2
        worst = 0
        for j in range(k):
            cnt = (self.fmap[:, :, j::k] != 0).sum(axis=2).astype(np.int64)
            x = np.pad(cnt, ((pt, pb), (pl, pr)))
            taps = correlate_valid(x, np.ones((self.kh, self.kw), dtype=np.int64))
            worst = max(worst, int(taps[:self.computed_rows(), :].sum()))
        return worst * self.passes

    def zero_skip_bounds(self):
        """Bounds on PERF_ZERO_SKIP (cycles in which the IDP skipped zero segments). A row
        FSM's LOAD skips the zero segments from its word pointer to the end of the window
        line in one cycle (IDP page, Row FSM), every (row, group) starts on a line (8
        words), and one FSM takes one action per cycle. Per stripe, the FSM of each
        stripe row reads its row once: the stripe costs at least the largest number of
        (zero-segment run, line) pieces of one of its rows, and at most the number of
        zero segments of all its rows (one or more are skipped per counted cycle). Every pass
        decodes the whole input again (resident or not)."""
        pt = self.pads[0]
        nr = self.kh + 1 if self.pool else self.kh
        step = 2 if self.pool else 1
        ho, _ = self.expected_output_shape()
        pieces = np.zeros(self.h, dtype=np.int64)
        zeros = np.zeros(self.h, dtype=np.int64)
        for g in range(self.groups):
            lo, hi = g * self.cpg, min(self.nin, (g + 1) * self.cpg)
            for y in range(self.h):
                flat = self.fmap[y, :, lo:hi].reshape(-1)
                w = 0
                prev = None  # word index of the previous zero segment of the run
                for s in range(ceil_div(len(flat), 16)):
                    nz = int(np.count_nonzero(flat[16 * s:16 * s + 16]))
                    nzw = ceil_div(nz, 2) if self.int8 else nz  # value-list words
                    if nz == 0:
                        zeros[y] += 1
                        if prev is None or w != prev + 1 or w // 8 != prev // 8:
                            pieces[y] += 1
                        prev = w
                    else:
                        prev = None
                    w += 1 + nzw
        lo_b = hi_b = 0
        for s in range(ho):
            rows = [s * step - pt + r for r in range(nr)]
            rows = [y for y in rows if 0 <= y < self.h]
            # the rows of output row 2s (r < kh) are read in every case; the lower bound
            # does not count on the extra row of a pair
            need = [s * step - pt + r for r in range(self.kh)]
            need = [y for y in need if 0 <= y < self.h]
            if need:
                lo_b += int(max(pieces[y] for y in need))
            hi_b += int(sum(zeros[y] for y in rows))
        return lo_b * self.passes, hi_b * self.passes

    def expected_output_shape(self):
        hcv, wcv = self.conv_size()
        if self.pool:
            f = (lambda v: ceil_div(v, 2)) if self.pool_ceil else (lambda v: v // 2)
            return f(hcv), f(wcv)
        return hcv, wcv


def pack_descriptor(layer, next_addr, last, in_base, in_stride, kbase, out_base, out_stride,
                    irq=True, crc_check=True, no_fence=False, kbytes=0, version=None):
    """The 128-byte descriptor. A layer with INT8 or WCOMP gets VERSION 0x02 with
    KERNEL_BYTES = kbytes (NP-1 in OUT_CFG 17:10); version overrides the VERSION byte and
    then packs the fields as given (negative tests: INT8 in a VERSION 0x01 descriptor)."""
    pt, pb, pl, pr = layer.pads
    ctrl = (last << C_LAST) | (irq << C_IRQ) | (layer.relu << C_RELU) | (layer.pool << C_POOL)
    ctrl |= (layer.pool_ceil << C_POOL_CEIL) | (crc_check << C_CRC_CHECK)
    ctrl |= (no_fence << C_NO_FENCE) | ((layer.tag & 0xFFFF) << 16)
    ctrl |= (int(layer.int8) << C_INT8) | (int(layer.wcomp) << C_WCOMP)
    ver = layer.version
    shape = (layer.h - 1) | ((layer.w - 1) << 10) | ((layer.nin - 1) << 20)
    kern = (layer.kh - 1) | ((layer.kw - 1) << 4) | (pt << 8) | (pb << 12) | (pl << 16) | (pr << 20)
    if version is not None:
        ver = version
    ocfg = (layer.nout - 1) | ((layer.np - 1) << 10) | (layer.clog2 << 20) | (layer.shift << 24)
    d = bytearray(DESC_BYTES)
    struct.pack_into("<QII", d, 0x00, next_addr, ctrl, MAGIC | (ver << 16))
    if layer.version == VERSION2:
        struct.pack_into("<I", d, DO_KBYTES, kbytes)
    struct.pack_into("<QIII", d, 0x10, in_base, in_stride, shape, layer.cpg - 1)
    struct.pack_into("<IQ", d, 0x24, kern, kbase)
    struct.pack_into("<QII", d, 0x30, out_base, out_stride, ocfg)
    struct.pack_into("<I", d, 0x6C, zlib.crc32(bytes(d[:0x6C])))
    return bytes(d)


class MemoryImage:
    def __init__(self):
        self.regions = {}

    def put(self, addr, data):
        assert addr % 16 == 0, hex(addr)
        self.regions[addr] = bytes(data)

    def write(self, path):
        with open(path, "w") as fh:
            for addr in sorted(self.regions):
                data = self.regions[addr]
                data = data + bytes((-len(data)) % 16)
                fh.write("@%x\n" % addr)
                for i in range(0, len(data), 16):
                    fh.write(data[i:i + 16][::-1].hex() + "\n")


def read_dump(path):
    """Read a dump in the memory-image format: {address: bytes}."""
    regions = {}
    cur = None
    with open(path) as fh:
        for line in fh:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("@"):
                cur = int(line[1:], 16)
                regions[cur] = bytearray()
            else:
                regions[cur] += bytes.fromhex(line.zfill(32))[::-1]
    return regions


def build_chain(layers, base=0x1000_0000, cfg="fc", rd_latency=40):
    """Lay a chain of layers out in memory. Layer i+1 reads layer i's output.
    Returns (image, expected) where expected is a JSON-ready dict, with the performance
    counters the chain implies (see chain_counters)."""
    img = MemoryImage()
    desc_base = base
    kbase = base + 0x10000
    data_base = base + 0x100_0000
    expected = {"desc_head": desc_base, "layers": []}
    cursor = data_base
    in_base, in_stride = None, None
    beat = CONFIGS[cfg]["beat"]
    cnt = {"mac": 0, "zs_lo": 0, "zs_hi": 0, "wr": 0, "rd_min": 0, "passes": 0}
    for i, layer in enumerate(layers):
        if layer.shift is None:
            layer.shift = layer.auto_shift()
        in_beats = sum(ceil_div(len(s), beat) for s in layer.input_streams())
        if in_base is None:
            streams = layer.input_streams()
            in_stride = max(ceil_div(len(s), 256) * 256 for s in streams) + 256
            in_base = cursor
            for g, s in enumerate(streams):
                img.put(in_base + g * in_stride, s)
            cursor += in_stride * len(streams)
            expected["in_base"], expected["in_stride"] = in_base, in_stride
        blob, _ = layer.kernel_blob()
        img.put(kbase, blob)
        out_stride = layer.out_stride()
        out_base = cursor
        cursor += out_stride * layer.passes
        outs = layer.expected_output()
        all_bytes = b"".join(s for _, s in outs)
        daddr = desc_base + i * DESC_BYTES
        nxt = daddr + DESC_BYTES if i + 1 < len(layers) else 0
        img.put(daddr, pack_descriptor(layer, nxt, int(i + 1 == len(layers)), in_base, in_stride,
                                       kbase, out_base, out_stride, kbytes=len(blob)))
        expected["layers"].append({
            "desc": daddr, "tag": layer.tag, "status": ST_OK | (layer.tag << 16),
            "out_base": out_base, "out_stride": out_stride,
            "passes": [{"addr": out_base + p * out_stride, "hex": s.hex(),
                        "map": list(m.shape) + [int(layer.int8)]}
                       for p, (m, s) in enumerate(outs)],
            "out_bytes": len(all_bytes), "out_crc": zlib.crc32(all_bytes),
            "kernel_crc": zlib.crc32(blob),
        })
        kbase += ceil_div(len(blob), 4096) * 4096
        assert kbase <= data_base, "the kernel blobs run into the map regions"
        zl, zh = layer.zero_skip_bounds()
        cnt["mac"] += layer.mac_products()
        cnt["zs_lo"] += zl
        cnt["zs_hi"] += zh
        cnt["wr"] += sum(ceil_div(len(s), beat) for _, s in outs) + 16 // beat
        cnt["rd_min"] += DESC_BYTES // beat + len(blob) // beat + in_beats
        # passes that wait for their kernel: all of them, or only pass 0 when next-pass
        # prefetch applies (sequencer page, Kernel passes and next-pass prefetch: the
        # kernel of a pass after the first may be loaded while the pass before runs)
        kb = CONFIGS[cfg]["kb_words"]
        pf = ceil_div(layer.nin, 1 << layer.clog2) * layer.kh * layer.kw <= kb // 2
        cnt["passes"] += 1 if pf else layer.passes
        expected["layers"][-1].update({
            "shape": [layer.h, layer.w, layer.nin, layer.cpg, layer.kh, layer.kw,
                      list(layer.pads), layer.nout, layer.np, 1 << layer.clog2, layer.shift,
                      int(layer.pool), int(layer.pool_ceil)],
            "mac_products": layer.mac_products(), "lane_cycles": layer.lane_cycles(),
            "int8": int(layer.int8), "wcomp": int(layer.wcomp), "products": layer.products()})
        # next layer reads this output: groups are the passes
        in_base, in_stride = out_base, out_stride
        if i + 1 < len(layers):
            nxt_l = layers[i + 1]
            y = np.concatenate([m for m, _ in outs], axis=2)
            assert nxt_l.nin == y.shape[2] and nxt_l.cpg == layer.np
            nxt_l.fmap = y
            nxt_l.h, nxt_l.w = y.shape[0], y.shape[1]
            nxt_l._acc = None
    expected["counters"] = chain_counters(cnt, rd_latency)
    return img, expected


def chain_counters(cnt, rd_latency):
    """Expected performance counters of a chain run from reset (PERF_* registers; the
    safety page, Performance counters), each as {"eq": v}, {"min": v}, {"max": v} or
    {"max_busy": f} (at most f times BUSY), checked by check_case.py against the values
    the bench reads after the chain:
      MAC_ACTIVE  exactly the products of Layer.mac_products;
      ZERO_SKIP   within Layer.zero_skip_bounds, summed (0 for inputs without a zero
                  segment);
      WR_BEATS    every output stream's beats and one 16-byte write-back per layer; and
                  equal to the W handshakes the AXI memory model saw ("eq_axi");
      RD_BEATS    equal to the R handshakes the AXI memory model saw, and at least each
                  descriptor, the kernel blob and each input stream once;
      STALL_KERNEL at least the read latency in every pass whose kernel is loaded after
                  its start: the loader waits for the first beat of the pass's blob for the
                  memory latency (rd_latency bus cycles, 1.25 core cycles each; counted here
                  as 1.0 for margin); with next-pass prefetch (the kernel of a pass within
                  half a bank) only pass 0 is counted;
      BUSY        within 3% + 200 cycles of 1.25 x the bus cycles from the doorbell to
                  the interrupt ("chain"), and every stall counter at most BUSY."""
    return {
        "MAC_ACTIVE": {"eq": cnt["mac"]},
        "ZERO_SKIP": {"min": cnt["zs_lo"], "max": cnt["zs_hi"]},
        "WR_BEATS": {"eq": cnt["wr"], "eq_axi": "n_w"},
        "RD_BEATS": {"min": cnt["rd_min"], "eq_axi": "n_r"},
        "STALL_KERNEL": {"min": cnt["passes"] * rd_latency, "max_busy": 1.0},
        "STALL_INPUT": {"max_busy": 1.0},
        "STALL_OUTPUT": {"max_busy": 1.0},
        "STALL_BARRIER": {"max_busy": 1.0},
        "BUSY": {"chain": True},
    }


def write_case(path_prefix, layers, base=0x1000_0000, cfg="fc", bench=None, rules=None):
    """Write <prefix>.mem and <prefix>.json. bench: memory-model settings for the
    testbench (rd_latency, p_rvalid, p_wready, and a slow range of the input,
    slow_input = (latency, RVALID percent)), passed as plusargs by run_top.py; rules:
    extra counter expectations, a function of the expected dict that returns
    {counter: rule}, merged into expected["counters"]."""
    bench = dict(bench or {})
    img, expected = build_chain(layers, base, cfg, bench.get("rd_latency", 40))
    plus = []
    for k in ("rd_latency", "p_rvalid", "p_wready"):
        if k in bench:
            plus.append(f"+{k}={bench[k]}")
    if "slow_input" in bench:
        lat, pct = bench["slow_input"]
        l0 = layers[0]
        lo = expected["in_base"]
        hi = lo + expected["in_stride"] * l0.groups
        plus += [f"+slow_lo={lo:x}", f"+slow_hi={hi:x}", f"+slow_latency={lat}",
                 f"+slow_p_rvalid={pct}"]
    expected["plusargs"] = plus
    if rules is not None:
        for name, rule in rules(expected).items():
            expected["counters"].setdefault(name, {}).update(rule)
    img.write(path_prefix + ".mem")
    with open(path_prefix + ".json", "w") as fh:
        json.dump(expected, fh, indent=1)
    return expected
