#!/usr/bin/env python3
"""Reference model of PRE (lsn_pre), written from the PRE page.

Given the per-lane int32 partial sums of one pass, the biases and the layer
fields, it gives the rescaled conv map, the stored (pooled) map, the encoded
word stream of the pass and the column hand-offs that the slices present.
Pure NumPy; independent of the RTL.

Shapes: partials[j, m, y, x] is lane j (0..K-1), pass-local map m (0..Np'-1),
conv row y (0..HCV-1), conv column x (0..WCV-1), int32 (modular).

INT8 mode (PRE page, section INT8 mode; int8=True in the calls below):
saturation to [-128, 127] before ReLU, INT8 segments (value with prefix p in
byte p & 1 of word 1 + (p >> 1), a zero pad byte after an odd count), up to
2M/K maps per pass, map o' = 2(16q + i) + t carried by set t of block i of
the slices of slice group q (active iff 32q < Np'); handoffs(..., int8=True)
gives (C, 16, 2 sets, 2 rows).

Use from Python (import pre_ref) or write a case for a testbench:
    python3 dv/model/pre_ref.py --out build/pre/case0 --seed 1 --C 8 --K 8 \
        --np 16 --hcv 5 --wcv 7 --pool --ceil --shift 4 --relu
    python3 dv/model/pre_ref.py --selftest
"""

import argparse
import os
import sys

import numpy as np

MPS = 16  # MAC blocks per slice = maps per group
SEG = 16  # pixels per segment
INT16_MIN = -32768
INT16_MAX = 32767
INT8_MIN = -128
INT8_MAX = 127


def wrap32(a):
    """Two's-complement wrap of an integer array to int32 (as int64)."""
    a = np.asarray(a, dtype=np.int64)
    return ((a + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def stored_size(hcv, wcv, pool, pool_ceil):
    """Stored output rows and columns (HO, WO)."""
    if not pool:
        return hcv, wcv
    if pool_ceil:
        return (hcv + 1) // 2, (wcv + 1) // 2
    return hcv // 2, wcv // 2


def rescale(partials, bias, shift, relu, int8=False):
    """Cluster sum, bias, rounding shift, saturation, ReLU -> int16 map
    (values in [-128, 127] in INT8 mode).

    partials: (K, Np, HCV, WCV); bias: (Np,) int32.
    """
    p = np.asarray(partials, dtype=np.int64)
    a = wrap32(p.sum(axis=0))  # modular sum of the K partials
    a = wrap32(a + np.asarray(bias, dtype=np.int64)[:, None, None])
    if shift > 0:
        t = a + (1 << (shift - 1))  # exact: int64 holds 33 bits
    else:
        t = a
    t = t >> shift  # arithmetic shift (floor)
    if int8:
        t = np.clip(t, INT8_MIN, INT8_MAX)
    else:
        t = np.clip(t, INT16_MIN, INT16_MAX)
    if relu:
        t = np.maximum(t, 0)
    return t.astype(np.int16)


def pool2x2(r, pool_ceil):
    """2x2 max-pool of an (Np, HCV, WCV) map; cut windows pool what they have
    with pool_ceil and are dropped without it."""
    np_, hcv, wcv = r.shape
    ho, wo = stored_size(hcv, wcv, True, pool_ceil)
    pad = np.full((np_, 2 * ho, 2 * wo), np.iinfo(np.int32).min, dtype=np.int32)
    hh = min(hcv, 2 * ho)
    ww = min(wcv, 2 * wo)
    pad[:, :hh, :ww] = r[:, :hh, :ww]
    out = pad.reshape(np_, ho, 2, wo, 2).max(axis=(2, 4))
    return out.astype(np.int16)


def stored_map(partials, bias, shift, relu, pool, pool_ceil, int8=False):
    """Stored output map (Np, HO, WO) int16."""
    r = rescale(partials, bias, shift, relu, int8)
    if pool:
        return pool2x2(r, pool_ceil)
    return r


def encode_row(row_pixels, int8=False):
    """Encode one stored row (flat pixels i = x*Np + m) into 16-bit words:
    per segment the mask, then its non-zero values in increasing bit order
    (INT8: two bytes per word, low byte first, a zero pad byte when the count
    is odd)."""
    flat = np.asarray(row_pixels, dtype=np.int64).reshape(-1)
    nseg = (flat.size + SEG - 1) // SEG
    padded = np.zeros(nseg * SEG, dtype=np.int64)
    padded[: flat.size] = flat
    words = []
    for s in range(nseg):
        seg = padded[s * SEG:(s + 1) * SEG]
        nzb = np.nonzero(seg)[0]
        mask = 0
        for b in nzb:
            mask |= 1 << int(b)
        words.append(mask)
        if int8:
            vals = [int(v) & 0xFF for v in seg[nzb]] + [0]
            words.extend(vals[j] | vals[j + 1] << 8 for j in range(0, len(nzb), 2))
        else:
            words.extend(int(v) & 0xFFFF for v in seg[nzb])
    return words


def encode_map(stored, int8=False):
    """Word stream of a stored map (Np, HO, WO): rows top first."""
    np_, ho, wo = stored.shape
    words = []
    for y in range(ho):
        words.extend(encode_row(stored[:, y, :].T.reshape(-1), int8))
    return words


def decode_stream_int8(words, np_, ho, wo):
    """Inverse of encode_map(int8=True); checks padding bits and pad bytes."""
    out = np.zeros((np_, ho, wo), dtype=np.int16)
    pos = 0
    npix = np_ * wo
    for y in range(ho):
        flat = np.zeros(((npix + SEG - 1) // SEG) * SEG, dtype=np.int64)
        for s in range(len(flat) // SEG):
            mask = words[pos]
            pos += 1
            j = 0
            for b in range(SEG):
                if (mask >> b) & 1:
                    i = s * SEG + b
                    if i >= npix:
                        raise ValueError("padding bit set in row %d" % y)
                    v = (words[pos + (j >> 1)] >> (8 * (j & 1))) & 0xFF
                    if v == 0:
                        raise ValueError("zero value listed in row %d" % y)
                    flat[i] = v - 0x100 if v & 0x80 else v
                    j += 1
            if j % 2 and words[pos + (j >> 1)] >> 8:
                raise ValueError("non-zero pad byte in row %d" % y)
            pos += (j + 1) // 2
        out[:, y, :] = flat[:npix].reshape(wo, np_).T
    if pos != len(words):
        raise ValueError("%d words left over" % (len(words) - pos))
    return out


def decode_stream(words, np_, ho, wo):
    """Inverse of encode_map (checks the format on the way)."""
    out = np.zeros((np_, ho, wo), dtype=np.int16)
    pos = 0
    npix = np_ * wo
    for y in range(ho):
        flat = np.zeros(((npix + SEG - 1) // SEG) * SEG, dtype=np.int64)
        for s in range(len(flat) // SEG):
            mask = words[pos]
            pos += 1
            for b in range(SEG):
                if (mask >> b) & 1:
                    i = s * SEG + b
                    if i >= npix:
                        raise ValueError("padding bit set in row %d" % y)
                    v = words[pos]
                    pos += 1
                    if v == 0:
                        raise ValueError("zero value listed in row %d" % y)
                    flat[i] = v - 0x10000 if v & 0x8000 else v
        out[:, y, :] = flat[:npix].reshape(wo, np_).T
    if pos != len(words):
        raise ValueError("%d words left over" % (len(words) - pos))
    return out


def active_slices(C, K, np_, int8=False):
    """Slices active in the pass: group s >> log2(K) holds maps below Np'
    (INT8: 32 maps per slice group)."""
    per = 2 * MPS if int8 else MPS
    return [((s // K) * per) < np_ for s in range(C)]


def int8_map(q, i, t):
    """Pass-local INT8 map of set t of block i in slice group q."""
    return 2 * (q * MPS + i) + t


def handoffs_int8(partials, C, pool, nstr=None, rng=None):
    """INT8 column hand-offs: (stripe, column, data) with data (C, 16, 2, 2) =
    [slice, block, set, row]; map 2(16q + i) + t in set t of block i."""
    k, np_, hcv, wcv = partials.shape
    act = active_slices(C, k, np_, True)
    if nstr is None:
        nstr = (hcv + 1) // 2 if pool else hcv
    cols = []
    for s in range(nstr):
        rows = (2 * s, 2 * s + 1) if pool else (s, None)
        for x in range(wcv):
            d = np.zeros((C, MPS, 2, 2), dtype=np.int64)
            if rng is not None:
                d[:] = rng.integers(-(1 << 31), 1 << 31, size=d.shape)
            for sl in range(C):
                if not act[sl]:
                    d[sl] = 0
                    continue
                j, q = sl % k, sl // k
                for i in range(MPS):
                    for t in range(2):
                        m = int8_map(q, i, t)
                        if m >= np_:
                            continue
                        for r, y in enumerate(rows):
                            if y is not None and y < hcv:
                                d[sl, i, t, r] = partials[j, m, y, x]
            cols.append((s, x, d))
    return cols


def handoffs(partials, C, pool, nstr=None, rng=None):
    """Column hand-offs of a pass, in order.

    Returns a list of (stripe, column, data) with data an int64 array
    (C, 16, 2) = [slice, block, row] of int32 values; rows of slices that
    are inactive are zero. Row 1 is meaningful only with pool (conv row
    2s+1); blocks of maps >= Np' and meaningless rows are random when rng is
    given (PRE must ignore them), else zero. nstr defaults to HO.
    """
    k, np_, hcv, wcv = partials.shape
    act = active_slices(C, k, np_)
    if nstr is None:
        nstr = (hcv + 1) // 2 if pool else hcv
    cols = []
    for s in range(nstr):
        rows = (2 * s, 2 * s + 1) if pool else (s, None)
        for x in range(wcv):
            d = np.zeros((C, MPS, 2), dtype=np.int64)
            if rng is not None:
                d[:] = rng.integers(-(1 << 31), 1 << 31, size=d.shape)
            for sl in range(C):
                if not act[sl]:
                    d[sl] = 0
                    continue
                j = sl % k
                q = sl // k
                for i in range(MPS):
                    m = q * MPS + i
                    if m >= np_:
                        continue
                    for r, y in enumerate(rows):
                        if y is not None and y < hcv:
                            d[sl, i, r] = partials[j, m, y, x]
            cols.append((s, x, d))
    return cols


def slice_hex(d_slice):
    """1024-bit hand_data of one slice as 256 hex digits (bit 1023 first):
    block i in bits 64i+63:64i as {row1, row0}."""
    v = 0
    for i in range(MPS):
        r0 = int(d_slice[i, 0]) & 0xFFFFFFFF
        r1 = int(d_slice[i, 1]) & 0xFFFFFFFF
        v |= ((r1 << 32) | r0) << (64 * i)
    return "%0256x" % v


def random_partials(rng, K, np_, hcv, wcv, density=0.5, scale=1 << 12):
    """Partials whose rescaled map has roughly the given non-zero density."""
    p = rng.integers(-scale, scale, size=(K, np_, hcv, wcv), dtype=np.int64)
    keep = rng.random(size=(np_, hcv, wcv)) < density
    p = p * keep[None, :, :, :]
    return p


def write_case(out, C, K, np_, hcv, wcv, pool, pool_ceil, shift, relu,
               seed=1, density=0.5, nstr=None):
    """Write a test case for a testbench ($readmemh files, one value a line):
    cfg.txt (name value), hand.hex (per column, per active slice, 1024 bits),
    bias.hex (Np' int32), words.hex (expected stream), stored.hex (map,
    m-major then y then x, int16)."""
    rng = np.random.default_rng(seed)
    partials = random_partials(rng, K, np_, hcv, wcv, density)
    bias = rng.integers(-(1 << 10), 1 << 10, size=np_, dtype=np.int64)
    ho, wo = stored_size(hcv, wcv, pool, pool_ceil)
    if nstr is None:
        nstr = (hcv + 1) // 2 if pool else hcv
    stored = stored_map(partials, bias, shift, relu, pool, pool_ceil)
    words = encode_map(stored)
    cols = handoffs(partials, C, pool, nstr, rng)
    act = active_slices(C, K, np_)
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "cfg.txt"), "w") as f:
        for name, val in (("C", C), ("CLOG2", K.bit_length() - 1),
                          ("NP_M1", np_ - 1), ("HCV_M1", hcv - 1),
                          ("WCV_M1", wcv - 1), ("HO_M1", ho - 1),
                          ("WO_M1", wo - 1), ("NSTR_M1", nstr - 1),
                          ("POOL", int(pool)), ("POOLC", int(pool_ceil)),
                          ("SHIFT", shift), ("RELU", int(relu)),
                          ("NCOLS", len(cols)), ("NACTIVE", sum(act)),
                          ("NWORDS", len(words)),
                          ("OSEG", (wo * np_ + SEG - 1) // SEG)):
            f.write("%s %d\n" % (name, val))
    with open(os.path.join(out, "hand.hex"), "w") as f:
        for _, _, d in cols:
            for sl in range(C):
                if act[sl]:
                    f.write(slice_hex(d[sl]) + "\n")
    with open(os.path.join(out, "bias.hex"), "w") as f:
        for b in bias:
            f.write("%08x\n" % (int(b) & 0xFFFFFFFF))
    with open(os.path.join(out, "words.hex"), "w") as f:
        for w in words:
            f.write("%04x\n" % w)
    with open(os.path.join(out, "stored.hex"), "w") as f:
        for v in stored.reshape(-1):
            f.write("%04x\n" % (int(v) & 0xFFFF))
    return stored, words


def selftest():
    """The worked example of the PRE page, rescale corners and a round trip."""
    # worked example: Np' = 24, WO = 3, one row, v = 10x + m at m in {0,7,16,20}
    st = np.zeros((24, 1, 3), dtype=np.int16)
    for x in range(3):
        for m in (0, 7, 16, 20):
            st[m, 0, x] = 10 * x + m
    got = ["%04X" % w for w in encode_map(st)]
    exp = ("0080 0007 8111 0010 0014 000A 0011 1100 001A 001E 0081 0014 001B "
           "0011 0024 0028").split()
    assert got == exp, got
    # the INT8 worked example of the PRE page (section INT8 mode)
    got = ["%04X" % w for w in encode_map(st, int8=True)]
    exp = "0080 0007 8111 1410 110A 1100 1E1A 0081 1B14 0011 2824".split()
    assert got == exp, got
    p8 = np.array([[[[200 << 2, -300 << 2, 127 << 2, -129 << 2]]]], dtype=np.int64)
    assert rescale(p8, [0], 2, False, int8=True).tolist() == [[[[127, -128, 127, -128]]]][0]
    assert rescale(p8, [0], 2, True, int8=True).tolist() == [[[[127, 0, 127, 0]]]][0]
    # rescale corners: modular sum, exact rounding, saturation, ReLU
    p = np.array([[[[0x7FFFFFFF]]], [[[1]]]], dtype=np.int64)  # wraps to -2^31
    assert rescale(p, [0], 0, False)[0, 0, 0] == INT16_MIN
    p = np.array([[[[0x7FFFFFFF]]]], dtype=np.int64)
    assert rescale(p, [0], 31, False)[0, 0, 0] == 1  # (2^31-1 + 2^30) >> 31
    assert rescale(np.array([[[[-3]]]]), [0], 1, False)[0, 0, 0] == -1
    assert rescale(np.array([[[[-5]]]]), [2], 0, True)[0, 0, 0] == 0
    # pooling with and without ceil on odd sizes
    r = np.arange(15, dtype=np.int16).reshape(1, 3, 5)
    assert pool2x2(r, True).tolist() == [[[6, 8, 9], [11, 13, 14]]]
    assert pool2x2(r, False).tolist() == [[[6, 8]]]
    # round trip on random maps
    rng = np.random.default_rng(7)
    for _ in range(20):
        k = int(rng.choice([1, 2, 4, 8]))
        np_ = int(rng.integers(1, 129 // k + 1))
        hcv = int(rng.integers(1, 8))
        wcv = int(rng.integers(1, 8))
        pool = bool(rng.integers(0, 2)) and hcv > 1 and wcv > 1
        ceil = bool(rng.integers(0, 2))
        part = random_partials(rng, k, np_, hcv, wcv, rng.random())
        bias = rng.integers(-100, 100, size=np_)
        st = stored_map(part, bias, int(rng.integers(0, 32)), bool(rng.integers(0, 2)),
                        pool, ceil)
        words = encode_map(st)
        assert (decode_stream(words, *st.shape) == st).all()
        st8 = stored_map(part, bias, int(rng.integers(0, 32)), bool(rng.integers(0, 2)),
                         pool, ceil, int8=True)
        assert st8.min() >= INT8_MIN and st8.max() <= INT8_MAX
        assert (decode_stream_int8(encode_map(st8, True), *st8.shape) == st8).all()
    cols = handoffs_int8(np.ones((1, 3, 1, 1), dtype=np.int64), 2, False)
    assert cols[0][2][0, 0, 0, 0] == 1 and cols[0][2][0, 0, 1, 0] == 1 \
        and cols[0][2][0, 1, 0, 0] == 1 and cols[0][2][0, 1, 1, 0] == 0
    print("pre_ref selftest passed")


def main(argv):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--selftest", action="store_true")
    ap.add_argument("--out")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--C", type=int, default=8)
    ap.add_argument("--K", type=int, default=1)
    ap.add_argument("--np", type=int, default=16)
    ap.add_argument("--hcv", type=int, default=4)
    ap.add_argument("--wcv", type=int, default=4)
    ap.add_argument("--nstr", type=int, default=None)
    ap.add_argument("--pool", action="store_true")
    ap.add_argument("--ceil", action="store_true")
    ap.add_argument("--shift", type=int, default=0)
    ap.add_argument("--relu", action="store_true")
    ap.add_argument("--density", type=float, default=0.5)
    a = ap.parse_args(argv)
    if a.selftest:
        selftest()
        return 0
    if not a.out:
        ap.error("--out or --selftest is needed")
    write_case(a.out, a.C, a.K, a.np, a.hcv, a.wcv, a.pool, a.ceil, a.shift,
               a.relu, a.seed, a.density, a.nstr)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
