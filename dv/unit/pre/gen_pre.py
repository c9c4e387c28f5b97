#!/usr/bin/env python3
"""Case generator of the lsn_pre unit tests (written from the PRE page).

    gen_pre.py --case <name> --config fc|dm --out <folder> [--seed N]

Cases: k1 k2 k4 k8 shift relu sat wrap pool_floor pool_ceil zero wo1 multipass
nstr flush flush_sweep reset parity bias_range backpressure dense rate ecc rand rand_abort
pool_ecc pool_fwd (pool state: its SEC-DED cases, forwarding at full rate);
INT8 mode (the PRE page, section INT8 mode): i8_k1 i8_k2 i8_k4 i8_k8 i8_shift
i8_relu i8_sat i8_pool_floor i8_pool_ceil i8_zero i8_dense i8_backpressure
i8_flush i8_parity i8_bias i8_mixed i8_rate i8_rate256 i8_ecc i8_rand
i8_rand_abort; khalf (biases of the pass in bank PC_KHALF = 1).

Hand-off data is 128 bits per MAC block ({set 1 row 1, set 1 row 0, set 0 row
1, set 0 row 0}); in INT16 passes set 1 carries random data (PRE ignores it),
drawn from a second generator so that the INT16 cases keep their values.

A case is a list of passes. For each pass it draws the cluster partials, the
biases and the bias write beats, computes the expected word stream with
pre_model.py, and checks it against the second opinions dv/model/pre_ref.py
(rescale, pool2x2, encode_map) and tests/cases/lsn_case.py (rescale,
maxpool2, encode_map); a disagreement is printed as MODEL DISAGREEMENT and
ends the generation with an error.

Files for tb_pre.sv ($fscanf / $readmemh, hex unless named):
  passes.txt  NPASS, then per pass one line of decimal fields (FIELDS below)
  bias.txt    per bias write beat: base be data(128 bits) inj bank
  hand.hex    per pass, per handed column, per active slice: 2048 bits
  words.hex   per pass: expected stream words
  par.txt     per pass: expected par_addr of each par_ev, in order
"""
import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True  # no __pycache__ in the source tree
HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "tests", "cases"))

import pre_model as pm  # noqa: E402

CFG = {"fc": dict(C=8), "dm": dict(C=2)}
FIELDS = ("clog2 np shift relu pool poolc hcv wcv ho wo nstr ncols nact nwords nbias npar "
          "hand_pct ready_pct abort_kind abort_at new_layer rate ninj int8 khalf").split()
ABORT = {None: 0, "flush": 1, "reset": 2}
# abort_at from this value on: abort d = abort_at - FLUSH_AT_DELAY cycles after the pass's
# last hand-off (tb_pre.sv); below it, at that hand-off count
FLUSH_AT_DELAY = 2000000


def s32(v):
    return pm.to_s32(v)


# ----------------------------------------------------------------------------- stimulus
def target_preshift8(rng, kind, shift, density):
    """INT8 mode: value a (after the bias add) that the partials are built to
    reach; the shifted values cluster around the saturation limits -128, 127."""
    half = (1 << (shift - 1)) if shift > 0 else 0
    off = int(rng.integers(-half, half)) if shift > 0 else 0
    if kind in ("rand", "dense", "neg", "wrap"):
        if kind != "dense" and rng.random() >= density:
            return off
        v = int(rng.integers(1, 200))
        if kind == "neg" or rng.random() < 0.5:
            v = -v
        return s32((v << shift) + off)
    if kind == "zero":
        return off
    if kind == "sat":
        return s32(int(rng.integers(-(1 << 31), 1 << 31)))
    if kind == "corner":
        lim = (1 << 31) - 1
        c = [lim, -(1 << 31), 0, 1, -1, 127 << shift, (128 << shift) - 1, 128 << shift,
             -128 << shift, -129 << shift, (-128 << shift) - half - 1, (-128 << shift) - half,
             (127 << shift) + half - 1, (127 << shift) + half, 255 << shift, -255 << shift]
        if rng.random() < 0.2:
            return s32(int(rng.integers(-(1 << 31), 1 << 31)))
        return s32(c[int(rng.integers(0, len(c)))])
    raise ValueError(kind)


def target_preshift(rng, kind, shift, density):
    """Value a (after the bias add) that the partials are built to reach."""
    half = (1 << (shift - 1)) if shift > 0 else 0
    off = int(rng.integers(-half, half)) if shift > 0 else 0
    if kind in ("rand", "wrap", "dense", "neg"):
        if kind != "dense" and rng.random() >= density:
            return off  # rounds to zero
        v = int(rng.integers(1, 3000))
        if kind == "neg" or (kind != "dense" and rng.random() < 0.5):
            v = -v
        if kind == "dense" and rng.random() < 0.5:
            v = -v
        return s32((v << shift) + off)
    if kind == "zero":
        return off
    if kind == "sat":
        return s32(int(rng.integers(-(1 << 31), 1 << 31)))
    if kind == "corner":
        lim = (1 << 31) - 1
        c = [lim, -(1 << 31), lim - 1, -(1 << 31) + 1, 0, 1, -1,
             (32767 << shift), (32768 << shift) - 1, (-32768 << shift), (-32769 << shift),
             (-32768 << shift) - half - 1, (-32768 << shift) - half]
        if shift > 0:
            c += [half, half - 1, -half, -half - 1, lim - half, lim - half + 1,
                  (1 << 30), (1 << 30) - 1, 3 * half, -3 * half, 3 * half - 1]
        if rng.random() < 0.25:
            return s32(int(rng.integers(-(1 << 31), 1 << 31)))
        return s32(c[int(rng.integers(0, len(c)))])
    raise ValueError(kind)


def make_partials(rng, p):
    k, n, h, w = p["K"], p["np"], p["hcv"], p["wcv"]
    kind = p["kind"]
    if p["bias"] == "full" or kind == "wrap":
        bias = rng.integers(-(1 << 31), 1 << 31, size=n)
    elif p["bias"] == "zero" or kind == "zero":
        bias = np.zeros(n, dtype=np.int64)
    else:
        bias = rng.integers(-1024, 1024, size=n)
    bias = np.array([int(b) for b in bias], dtype=np.int64)
    part = np.zeros((k, n, h, w), dtype=np.int64)
    big = kind in ("wrap", "sat", "corner")
    for m in range(n):
        for y in range(h):
            for x in range(w):
                if p["int8"]:
                    a = target_preshift8(rng, kind, p["shift"], p["density"])
                else:
                    a = target_preshift(rng, kind, p["shift"], p["density"])
                if big:
                    others = [int(v) for v in rng.integers(-(1 << 31), 1 << 31, size=k - 1)]
                else:
                    others = [int(v) for v in rng.integers(-(1 << 20), 1 << 20, size=k - 1)]
                lane0 = s32(a - int(bias[m]) - sum(others))
                part[:, m, y, x] = [lane0] + others
    return part, bias


def make_bias_ops(rng, p, M, bias):
    """Bias write beats: [base, be, [4 x int32], inj, bank]. Returns ops and the set
    of entries left with an injected parity. M is the entry count of a bank (M
    in INT16 mode, 2M in INT8 mode); the pass's biases go to bank khalf, and
    with khalf = 1 bank 0 gets other values first (the pass must not read them)."""
    n = p["np"]
    ops = []
    ops = make_bias_ops_bank(rng, p, M, bias, ops)
    kh = p["khalf"]
    if kh:
        for op in ops:
            op.append(kh)
        other = [[b, 0xF, [int(v) for v in rng.integers(-(1 << 31), 1 << 31, size=4)], 0, 0]
                 for b in range(0, n, 4)]
        ops = other + ops
    else:
        for op in ops:
            op.append(0)
    last_inj = {}
    for base, be, _, inj, bank in ops:
        for j in range(4):
            if be >> j & 1 and base + j < M and bank == kh:
                last_inj[base + j] = inj
    bad = {e for e, v in last_inj.items() if v and e < n}
    return ops, bad


def make_bias_ops_bank(rng, p, M, bias, ops):
    """The beats of one bank (the draws of the INT16 cases are unchanged)."""
    n = p["np"]
    garbage = lambda: [int(v) for v in rng.integers(-(1 << 31), 1 << 31, size=4)]
    if p["bias_mode"] == "loader":
        for b in range(0, n, 4):
            be = 0
            d = garbage()
            for j in range(4):
                if b + j < n:
                    be |= 1 << j
                    d[j] = int(bias[b + j])
            ops.append([b, be, d, 0])
    else:
        # overwritten garbage first, then the values in random runs and order
        for _ in range(int(rng.integers(0, 4))):
            base = int(rng.integers(0, M))
            be = int(rng.integers(1, 16))
            ops.append([base, be, garbage(), 0])
        left = set(range(n))
        while left:
            e = int(rng.choice(sorted(left)))
            j0 = int(rng.integers(0, min(4, e + 1)))
            base = e - j0
            be = 1 << j0
            d = garbage()
            d[j0] = int(bias[e])
            for j in range(4):
                if j != j0 and base + j in left and rng.random() < 0.7:
                    be |= 1 << j
            for j in range(4):
                if be >> j & 1:
                    d[j] = int(bias[base + j])
                    left.discard(base + j)
            ops.append([base, be, d, 0])
    if p["bias_range"]:
        # beats that reach past entry M-1: those indices are dropped, and
        # must not alias onto low entries
        # (bias_base is 7 bits: every base here is at most 127)
        for base in sorted({M - 2, M - 1, min(127, M), min(127, M + 1), 126, 127,
                            min(127, M + 3)}):
            d = garbage()
            for j in range(4):
                if base + j < n:
                    d[j] = int(bias[base + j])  # in-range entries keep their value
            ops.append([base, 0xF if base < M else int(rng.integers(1, 16)), d, 0])
        for off in (0, 64):
            for m in range(min(n, 4)):
                if M + off + m < 128:
                    ops.append([M + off + m, 1, garbage(), 0])
    for spec in p["inj"]:
        # spec: entry e -> rewrite the run of e with an injected parity
        e = spec
        base = e & ~3
        be = 0
        d = garbage()
        for j in range(4):
            if base + j < n:
                be |= 1 << j
                d[j] = int(bias[base + j])
        ops.append([base, be, d, 1])
    for e in p["fix"]:
        d = garbage()
        d[0] = int(bias[e])
        ops.append([e, 1, d, 0])
    return ops


def hand_columns(rng, p, part, C, active, rng_set1):
    """Hand-off data per column (stripe-major), per active slice: ints of 2048 bits,
    block i in bits 128i+127:128i = {set 1 row 1, set 1 row 0, set 0 row 1, set 0
    row 0}. INT16: map 16q + i in set 0, set 1 random (from rng_set1). INT8: map
    2(16q + i) + t in set t. Values of maps >= Np' and of missing rows are random."""
    k, n, h, w = part.shape
    cols = []
    for s in range(p["nstr"]):
        rows = (2 * s, 2 * s + 1) if p["pool"] else (s, None)
        for x in range(w):
            line = []
            for sl in range(C):
                if not active[sl]:
                    continue
                j, q = sl % k, sl // k
                val = 0
                for i in range(16):
                    if p["int8"]:
                        rv = [int(v) & 0xFFFFFFFF for v in rng.integers(0, 1 << 32, size=4)]
                        for t in range(2):
                            m = 2 * (16 * q + i) + t
                            for r in range(2):
                                y = rows[r]
                                if m < n and y is not None and y < h:
                                    rv[2 * t + r] = int(part[j, m, y, x]) & 0xFFFFFFFF
                    else:
                        m = 16 * q + i
                        rv = [int(v) & 0xFFFFFFFF for v in rng.integers(0, 1 << 32, size=2)]
                        for r in range(2):
                            y = rows[r]
                            if m < n and y is not None and y < h:
                                rv[r] = int(part[j, m, y, x]) & 0xFFFFFFFF
                        rv += [int(v) & 0xFFFFFFFF for v in rng_set1.integers(0, 1 << 32, size=2)]
                    blk = rv[0] | rv[1] << 32 | rv[2] << 64 | rv[3] << 96
                    val |= blk << (128 * i)
                line.append(val)
            cols.append(line)
    return cols


# ----------------------------------------------------------------------------- second opinions
def cross_check(p, part, bias, stored, words):
    """Second opinions: pre_ref in both modes, lsn_case (INT16 only: its rescale
    and encoder are those of INT16 streams)."""
    msgs = []
    i8 = bool(p["int8"])
    try:
        import pre_ref
        r = pre_ref.rescale(part, bias, p["shift"], bool(p["relu"]), int8=i8)
        st = pre_ref.pool2x2(r, bool(p["ceil"])) if p["pool"] else r
        if st.shape != stored.shape or not (st.astype(np.int64) == stored).all():
            msgs.append("pre_ref stored map differs")
        if [int(v) for v in pre_ref.encode_map(st, int8=i8)] != words:
            msgs.append("pre_ref encode_map differs")
        if i8 and not (pre_ref.decode_stream_int8(words, *stored.shape) == stored).all():
            msgs.append("pre_ref decode_stream_int8 does not give the stored map back")
    except Exception as exc:  # a second opinion that cannot run is reported
        msgs.append(f"pre_ref failed: {exc!r}")
    if i8:
        return msgs
    try:
        import lsn_case
        acc = part.sum(axis=0)  # exact sums, lsn_case wraps them
        r = lsn_case.rescale(np.transpose(acc, (1, 2, 0)), bias, p["shift"], bool(p["relu"]))
        st = lsn_case.maxpool2(r, bool(p["ceil"])) if p["pool"] else r
        st_m = np.transpose(st, (2, 0, 1)).astype(np.int64)
        if st_m.shape != stored.shape or not (st_m == stored).all():
            msgs.append("lsn_case stored map differs")
        if [int(v) for v in lsn_case.encode_map(st)] != words:
            msgs.append("lsn_case encode_map differs")
    except Exception as exc:
        msgs.append(f"lsn_case failed: {exc!r}")
    return msgs


# ----------------------------------------------------------------------------- cases
def P(**kw):
    d = dict(K=1, np=16, shift=0, relu=0, pool=0, ceil=0, hcv=3, wcv=4, nstr=None,
             kind="rand", density=0.5, bias="small", hand=70, ready=70, abort=None,
             abort_at=0, inj=[], fix=[], new_layer=1, bias_mode="random", bias_range=False,
             rate=0, int8=0, khalf=0)
    d.update(kw)
    return d


def rand_pass(rng, C, M):
    k = 1 << int(rng.integers(0, C.bit_length()))
    k = min(k, C)
    n = int(rng.integers(1, M // k + 1))
    pool = int(rng.integers(0, 2))
    ceil = int(rng.integers(0, 2)) if pool else 0
    hcv = int(rng.integers(1 if (not pool or ceil) else 2, 8))
    wcv = int(rng.integers(1 if (not pool or ceil) else 2, 9))
    kinds = ["rand", "rand", "wrap", "sat", "corner", "zero", "neg", "dense"]
    return P(K=k, np=n, shift=int(rng.integers(0, 32)), relu=int(rng.integers(0, 2)),
             pool=pool, ceil=ceil, hcv=hcv, wcv=wcv,
             kind=kinds[int(rng.integers(0, len(kinds)))], density=float(rng.random()),
             bias=["small", "full"][int(rng.integers(0, 2))],
             hand=int(rng.integers(20, 101)), ready=int(rng.integers(20, 101)),
             bias_mode=["loader", "random"][int(rng.integers(0, 2))])


def rand_pass8(rng, C, M):
    p = rand_pass(rng, C, M)
    k = p["K"]
    p["np"] = int(rng.integers(1, 2 * M // k + 1))
    p["int8"] = 1
    return p


def case_passes8(name, C, rng):
    """INT8 cases: Np' up to 2M/K (odd counts, 24, 31, 33, 2M/K), maps 2(16q + i) + t."""
    M = 16 * C
    kmax = C
    I = dict(int8=1)
    if name == "i8_k1":
        return [P(K=1, np=2 * M, hcv=2, wcv=3, shift=4, **I),
                P(K=1, np=24, hcv=2, wcv=3, shift=2, relu=1, **I),
                P(K=1, np=3, hcv=3, wcv=5, shift=0, bias_mode="loader", **I),
                P(K=1, np=31, hcv=2, wcv=4, shift=1, **I),
                P(K=1, np=33, hcv=3, wcv=3, shift=3, kind="wrap", **I),
                P(K=1, np=M + 1, hcv=2, wcv=2, shift=2, **I)]
    if name == "i8_k2":
        return [P(K=2, np=M, hcv=3, wcv=4, shift=5, **I),
                P(K=2, np=24, hcv=2, wcv=3, shift=1, relu=1, **I),
                P(K=2, np=7, hcv=3, wcv=5, shift=0, kind="wrap", **I),
                P(K=2, np=33 if M >= 33 else 17, hcv=2, wcv=3, shift=2, **I)]
    if name == "i8_k4":
        return [P(K=4, np=64, hcv=3, wcv=4, shift=6, **I),
                P(K=4, np=24, hcv=2, wcv=3, shift=3, relu=1, **I),
                P(K=4, np=5, hcv=4, wcv=5, shift=0, kind="wrap", **I),
                P(K=4, np=47, hcv=2, wcv=3, shift=2, **I)]
    if name == "i8_k8":
        return [P(K=8, np=32, hcv=3, wcv=4, shift=7, **I),
                P(K=8, np=9, hcv=2, wcv=5, shift=2, relu=1, **I),
                P(K=8, np=1, hcv=4, wcv=6, shift=0, kind="wrap", **I),
                P(K=8, np=17, hcv=3, wcv=3, shift=1, **I)]
    if name == "i8_shift":
        return [P(K=kmax, np=2 * M // kmax, hcv=2, wcv=4, shift=s, relu=r, kind=kd, bias="full",
                  **I)
                for s in (0, 1, 7, 15, 31) for (r, kd) in ((0, "corner"), (1, "sat"))]
    if name == "i8_relu":
        return [P(K=2, np=40 if M >= 40 else 32, hcv=3, wcv=3, shift=3, relu=0, **I),
                P(K=2, np=40 if M >= 40 else 32, hcv=3, wcv=3, shift=3, relu=1, **I),
                P(K=1, np=17, hcv=2, wcv=3, shift=0, relu=1, kind="neg", density=0.9, **I)]
    if name == "i8_sat":
        return [P(K=1, np=2 * M, hcv=2, wcv=2, shift=0, kind="sat", bias="full", **I),
                P(K=kmax, np=2 * M // kmax, hcv=2, wcv=3, shift=3, kind="sat", **I),
                P(K=1, np=8, hcv=3, wcv=2, shift=6, kind="corner", **I),
                P(K=1, np=21, hcv=3, wcv=2, shift=0, kind="corner", **I),
                P(K=1, np=19, hcv=2, wcv=3, shift=9, kind="corner", relu=1, **I)]
    if name == "i8_pool_floor":
        return [P(K=1, np=24, hcv=7, wcv=7, pool=1, ceil=0, shift=3, **I),
                P(K=2, np=33 if M >= 33 else 31, hcv=6, wcv=8, pool=1, ceil=0, shift=2, relu=1,
                  **I),
                P(K=kmax, np=3, hcv=7, wcv=5, pool=1, ceil=0, shift=1, kind="neg",
                  density=0.7, **I),
                P(K=1, np=2 * M, hcv=3, wcv=3, pool=1, ceil=0, shift=0, **I)]
    if name == "i8_pool_ceil":
        return [P(K=1, np=24, hcv=7, wcv=7, pool=1, ceil=1, shift=3, **I),
                P(K=2, np=31, hcv=5, wcv=3, pool=1, ceil=1, shift=2, kind="neg", density=0.8,
                  **I),
                P(K=1, np=5, hcv=1, wcv=5, pool=1, ceil=1, **I),
                P(K=kmax, np=2 * M // kmax, hcv=7, wcv=1, pool=1, ceil=1, relu=1, **I),
                P(K=1, np=min(80, 2 * M), hcv=5, wcv=5, pool=1, ceil=1, shift=4, **I)]
    if name == "i8_zero":
        return [P(K=1, np=2 * M, hcv=2, wcv=3, kind="zero", shift=5, **I),
                P(K=kmax, np=2 * M // kmax, hcv=2, wcv=5, kind="neg", relu=1, density=1.0,
                  **I),
                P(K=1, np=min(40, M), hcv=3, wcv=5, density=0.03, shift=2, **I),
                P(K=2, np=16, hcv=4, wcv=4, pool=1, ceil=0, kind="zero", **I)]
    if name == "i8_dense":
        # every value non-zero; odd Np' and odd WO give odd counts and pad bytes
        return [P(K=1, np=3, hcv=2, wcv=7, kind="dense", **I),
                P(K=1, np=37, hcv=2, wcv=3, kind="dense", **I),
                P(K=kmax, np=2 * M // kmax, hcv=2, wcv=5, kind="dense", **I),
                P(K=2, np=15, hcv=3, wcv=5, kind="dense", pool=1, ceil=1, **I)]
    if name == "i8_backpressure":
        return [P(K=kmax, np=2 * M // kmax, hcv=4, wcv=6, hand=100, ready=15, kind="dense",
                  **I),
                P(K=1, np=2 * M, hcv=2, wcv=3, hand=10, ready=100, **I),
                P(K=2, np=M, hcv=5, wcv=5, pool=1, ceil=1, hand=100, ready=5, **I),
                P(K=1, np=2 * M, hcv=2, wcv=4, hand=100, ready=8, kind="dense", **I)]
    if name == "i8_flush":
        return [P(K=1, np=2 * M, hcv=3, wcv=3, ready=20, abort="flush", abort_at=10 * C, **I),
                P(K=1, np=24, hcv=3, wcv=3, new_layer=1, **I),
                P(K=kmax, np=2 * M // kmax, hcv=4, wcv=5, ready=10, hand=100, abort="flush",
                  abort_at=10 ** 6, **I),
                P(K=2, np=M, hcv=3, wcv=3, pool=1, ceil=1, **I),
                P(K=1, np=24, hcv=5, wcv=5, pool=1, ceil=1, abort="reset", abort_at=7, **I),
                P(K=1, np=33, hcv=2, wcv=3, **I)]
    if name == "i8_parity":
        return [P(K=1, np=2 * M, hcv=2, wcv=2, inj=[5, M + 6], **I),
                P(K=1, np=min(80, 2 * M), hcv=5, wcv=3, pool=1, ceil=1,
                  inj=[1, 22, min(77, 2 * M - 3)], fix=[1], **I),
                P(K=2, np=32, hcv=3, wcv=3, pool=1, ceil=0, inj=[17], **I),
                P(K=1, np=24, hcv=2, wcv=3, **I)]
    if name == "i8_bias":
        # every bias entry 0 .. 2M-1 written in random beats, full-range biases
        return [P(K=1, np=2 * M, hcv=2, wcv=2, bias="full", **I),
                P(K=1, np=2 * M, hcv=1, wcv=3, bias="full", bias_mode="loader", **I),
                P(K=1, np=2 * M - 1, hcv=2, wcv=2, bias="small", **I)]
    if name == "i8_mixed":
        # INT16 and INT8 layers in turn (the mode is a layer field)
        return [P(K=1, np=M, hcv=3, wcv=3, shift=4),
                P(K=1, np=2 * M, hcv=3, wcv=3, shift=4, **I),
                P(K=kmax, np=M // kmax, hcv=3, wcv=4, shift=2, pool=1, ceil=1),
                P(K=kmax, np=2 * M // kmax, hcv=3, wcv=4, shift=2, pool=1, ceil=1, **I),
                P(K=1, np=24, hcv=2, wcv=3, kind="sat", **I),
                P(K=1, np=24, hcv=2, wcv=3, kind="sat")]
    if name == "i8_rate":
        # 1x1 layer, 32 output maps, K = 8: two unit groups per column
        return [P(K=kmax, np=32, hcv=4, wcv=128, hand=100, ready=100, kind="dense", rate=2,
                  bias_mode="loader", **I)]
    if name == "i8_rate256":
        return [P(K=1, np=2 * M, hcv=1, wcv=48, hand=100, ready=100, kind="dense", rate=2,
                  bias_mode="loader", **I)]
    if name == "i8_ecc":
        return [P(K=2, np=M, hcv=3, wcv=4, shift=4, **I),
                P(K=2, np=M, hcv=4, wcv=4, pool=1, ceil=0, shift=3, **I),
                P(K=1, np=24, hcv=3, wcv=3, shift=2, **I)]
    if name == "i8_rand":
        return [rand_pass8(rng, C, M) for _ in range(6)]
    if name == "i8_rand_abort":
        out = []
        for _ in range(8):
            p = rand_pass8(rng, C, M)
            if rng.random() < 0.5:
                k = p["K"]
                nact = sum(32 * (sl // k) < p["np"] for sl in range(C))
                ho = pm.stored_dims(p["hcv"], p["wcv"], p["pool"], p["ceil"])[0]
                total = ho * p["wcv"] * nact
                p["abort"] = ["flush", "reset"][int(rng.integers(0, 2))]
                p["abort_at"] = int(rng.integers(0, max(1, (total * 4) // 5)))
            out.append(p)
        out.append(rand_pass8(rng, C, M))
        return out
    if name == "khalf":
        # the pass's biases in bank 1 (PC_KHALF = 1), other values in bank 0
        return [P(K=1, np=M, hcv=2, wcv=3, shift=2, khalf=1),
                P(K=1, np=24, hcv=2, wcv=3, shift=2, khalf=0),
                P(K=1, np=2 * M, hcv=2, wcv=3, shift=2, khalf=1, **I),
                P(K=1, np=33, hcv=2, wcv=3, shift=2, khalf=0, **I)]
    raise SystemExit(f"unknown case {name}")


def case_passes(name, C, rng):
    if name.startswith("i8_") or name == "khalf":
        return case_passes8(name, C, rng)
    M = 16 * C
    kmax = C
    if name == "k1":
        return [P(K=1, np=M, hcv=3, wcv=4, shift=4),
                P(K=1, np=24, hcv=2, wcv=3, shift=2, relu=1),
                P(K=1, np=3, hcv=3, wcv=5, shift=0, bias_mode="loader")]
    if name == "k2":
        return [P(K=2, np=M // 2, hcv=3, wcv=4, shift=5),
                P(K=2, np=24 if M // 2 >= 24 else 7, hcv=2, wcv=3, shift=1, relu=1),
                P(K=2, np=3, hcv=3, wcv=5, shift=0, kind="wrap")]
    if name == "k4":
        return [P(K=4, np=32, hcv=3, wcv=4, shift=6),
                P(K=4, np=24, hcv=2, wcv=3, shift=3, relu=1),
                P(K=4, np=5, hcv=4, wcv=5, shift=0, kind="wrap")]
    if name == "k8":
        return [P(K=8, np=16, hcv=3, wcv=4, shift=7),
                P(K=8, np=9, hcv=2, wcv=5, shift=2, relu=1),
                P(K=8, np=1, hcv=4, wcv=6, shift=0, kind="wrap")]
    if name == "shift":
        return [P(K=kmax, np=M // kmax, hcv=2, wcv=4, shift=s, relu=r, kind=kd, bias="full")
                for s in (0, 1, 15, 31) for (r, kd) in ((0, "corner"), (1, "sat"))]
    if name == "relu":
        return [P(K=2, np=20 if M // 2 >= 20 else 16, hcv=3, wcv=3, shift=3, relu=0),
                P(K=2, np=20 if M // 2 >= 20 else 16, hcv=3, wcv=3, shift=3, relu=1),
                P(K=1, np=17, hcv=2, wcv=3, shift=0, relu=1, kind="neg", density=0.9)]
    if name == "sat":
        return [P(K=1, np=32, hcv=2, wcv=3, shift=0, kind="sat", bias="full"),
                P(K=kmax, np=M // kmax, hcv=2, wcv=3, shift=3, kind="sat"),
                P(K=1, np=8, hcv=3, wcv=2, shift=14, kind="corner", relu=1)]
    if name == "wrap":
        return [P(K=kmax, np=M // kmax, hcv=2, wcv=3, shift=s, kind="wrap")
                for s in (31, 30, 16, 0)] + \
               [P(K=1, np=M, hcv=1, wcv=2, shift=31, kind="corner", bias="full")]
    if name == "pool_floor":
        return [P(K=1, np=24, hcv=7, wcv=7, pool=1, ceil=0, shift=3),
                P(K=2, np=16, hcv=6, wcv=8, pool=1, ceil=0, shift=2, relu=1),
                P(K=kmax, np=3, hcv=7, wcv=5, pool=1, ceil=0, shift=1, kind="neg", density=0.7),
                P(K=1, np=M, hcv=3, wcv=3, pool=1, ceil=0, shift=0)]
    if name == "pool_ceil":
        return [P(K=1, np=24, hcv=7, wcv=7, pool=1, ceil=1, shift=3),
                P(K=2, np=16, hcv=5, wcv=3, pool=1, ceil=1, shift=2, kind="neg", density=0.8),
                P(K=1, np=5, hcv=1, wcv=5, pool=1, ceil=1),
                P(K=kmax, np=M // kmax, hcv=7, wcv=1, pool=1, ceil=1, relu=1),
                P(K=1, np=min(40, M), hcv=6, wcv=6, pool=1, ceil=1, shift=4)]
    if name == "zero":
        return [P(K=1, np=M, hcv=3, wcv=4, kind="zero", shift=5),
                P(K=kmax, np=M // kmax, hcv=2, wcv=5, kind="neg", relu=1, density=1.0),
                P(K=1, np=min(40, M), hcv=3, wcv=5, density=0.03, shift=2),
                P(K=2, np=16, hcv=4, wcv=4, pool=1, ceil=0, kind="zero")]
    if name == "wo1":
        return [P(K=1, np=24, hcv=3, wcv=1),
                P(K=2, np=16, hcv=4, wcv=3, pool=1, ceil=0),
                P(K=1, np=3, hcv=3, wcv=1, pool=1, ceil=1, shift=1),
                P(K=1, np=1, hcv=2, wcv=1)]
    if name == "multipass":
        return [P(K=1, np=24, hcv=3, wcv=3, shift=4, new_layer=1),
                P(K=1, np=24, hcv=3, wcv=3, shift=4, new_layer=0),
                P(K=1, np=10, hcv=3, wcv=3, shift=4, new_layer=0),
                P(K=kmax, np=M // kmax, hcv=5, wcv=5, pool=1, ceil=1, shift=2, new_layer=1),
                P(K=kmax, np=7, hcv=5, wcv=5, pool=1, ceil=1, shift=2, new_layer=0)]
    if name == "flush":
        return [P(K=1, np=M, hcv=4, wcv=4, ready=20, abort="flush", abort_at=10 * C),
                P(K=1, np=24, hcv=3, wcv=3, new_layer=1),
                P(K=kmax, np=M // kmax, hcv=4, wcv=5, ready=10, hand=100, abort="flush",
                  abort_at=10 ** 6),
                P(K=2, np=M // 2, hcv=3, wcv=3, pool=1, ceil=1),
                P(K=1, np=16, hcv=2, wcv=2, abort="flush", abort_at=0),
                P(K=1, np=17, hcv=2, wcv=3),
                P(K=1, np=24, hcv=5, wcv=5, pool=1, ceil=1, abort="flush", abort_at=7),
                P(K=1, np=24, hcv=5, wcv=5, pool=1, ceil=1)]
    if name == "reset":
        return [P(K=1, np=M, hcv=4, wcv=4, ready=30, abort="reset", abort_at=12 * C),
                P(K=1, np=24, hcv=3, wcv=3),
                P(K=kmax, np=M // kmax, hcv=4, wcv=5, ready=10, hand=100, abort="reset",
                  abort_at=10 ** 6),
                P(K=2, np=M // 2, hcv=3, wcv=3, pool=1, ceil=1)]
    if name == "parity":
        return [P(K=1, np=M, hcv=2, wcv=3, inj=[5]),
                P(K=1, np=min(40, M), hcv=5, wcv=3, pool=1, ceil=1, inj=[1, 22, min(37, M - 3)],
                  fix=[1]),
                P(K=2, np=16, hcv=3, wcv=3, pool=1, ceil=0, inj=[12]),
                P(K=1, np=24, hcv=2, wcv=3)]
    if name == "bias_range":
        return [P(K=1, np=M, hcv=2, wcv=2, bias_range=True, bias="full"),
                P(K=1, np=M, hcv=1, wcv=3, bias_range=True, bias_mode="loader")]
    if name == "nstr":
        return [P(K=1, np=24, hcv=3, wcv=4, nstr=5),
                P(K=2, np=16, hcv=5, wcv=5, pool=1, ceil=0, nstr=4)]
    if name == "backpressure":
        return [P(K=kmax, np=M // kmax, hcv=4, wcv=6, hand=100, ready=15, kind="dense"),
                P(K=1, np=M, hcv=3, wcv=4, hand=10, ready=100),
                P(K=2, np=24 if M // 2 >= 24 else 16, hcv=5, wcv=5, pool=1, ceil=1,
                  hand=100, ready=5)]
    if name == "dense":
        return [P(K=kmax, np=16, hcv=4, wcv=32, hand=100, ready=100, kind="dense", rate=1)]
    if name == "rate":
        return [P(K=kmax, np=16, hcv=4, wcv=128, hand=100, ready=100, kind="dense",
                  rate=1, bias_mode="loader")]
    if name == "ecc":
        # ECC cases of tb_pre_ecc.svh: pass 0 single-row, pass 1 row pairs
        return [P(K=2, np=M // 2, hcv=3, wcv=4, shift=4),
                P(K=2, np=M // 2, hcv=4, wcv=4, pool=1, ceil=0, shift=3),
                P(K=1, np=24, hcv=3, wcv=3, shift=2)]
    if name == "pool_ecc":
        # pool-state cases of tb_pre_pool.svh: every pool pass has row pairs in stripe 0 and
        # WCV >= 2; G = 1, 2 (both modes) and 2C (INT8, K = 1); a pass without POOL last
        return [P(K=1, np=16, hcv=4, wcv=4, pool=1, ceil=0, shift=2),
                P(K=1, np=24, hcv=4, wcv=5, pool=1, ceil=1, shift=3),
                P(K=kmax, np=16, hcv=3, wcv=4, pool=1, ceil=1, shift=1, relu=1),
                P(K=1, np=2 * M, hcv=4, wcv=4, pool=1, ceil=0, shift=2, int8=1),
                P(K=2, np=24, hcv=2, wcv=3, pool=1, ceil=1, shift=4, int8=1),
                P(K=1, np=24, hcv=3, wcv=3, shift=2)]
    if name == "pool_fwd":
        # back-to-back units of one pool-state group (the PRE page, Pool state: forwarding
        # of the states written one and two cycles before): every slice hands at once and
        # at full rate, G = 1, 2, 3 and 2C (INT8), row pairs and odd bottoms, a flush under
        # traffic followed by a pool pass with the same groups; two passes with G = 1 and
        # random hand-off gaps (units of one group two and more cycles apart across columns)
        return [P(K=1, np=16, hcv=6, wcv=9, pool=1, ceil=1, shift=2, hand=100, ready=100),
                P(K=1, np=32, hcv=5, wcv=8, pool=1, ceil=1, shift=3, hand=100, ready=100,
                  kind="neg", density=0.8),
                P(K=1, np=min(48, M), hcv=4, wcv=7, pool=1, ceil=0, shift=1, hand=100,
                  ready=100),
                P(K=kmax, np=16, hcv=7, wcv=6, pool=1, ceil=1, hand=100, ready=100,
                  kind="dense"),
                P(K=1, np=24, hcv=6, wcv=6, pool=1, ceil=0, hand=100, ready=60, abort="flush",
                  abort_at=5),
                P(K=1, np=24, hcv=6, wcv=6, pool=1, ceil=0, shift=2, hand=100, ready=100),
                P(K=1, np=2 * M, hcv=5, wcv=5, pool=1, ceil=1, shift=2, hand=100, ready=100,
                  int8=1),
                P(K=2, np=32, hcv=4, wcv=6, pool=1, ceil=0, shift=3, hand=100, ready=100,
                  int8=1, kind="neg", density=0.9),
                P(K=1, np=17, hcv=3, wcv=3, pool=1, ceil=1, hand=100, ready=100, int8=1),
                # G = 1 with hand-off gaps: the next column one or more cycles late
                P(K=1, np=16, hcv=4, wcv=10, pool=1, ceil=0, shift=2, hand=30, ready=100),
                P(K=2, np=16, hcv=5, wcv=8, pool=1, ceil=1, shift=1, hand=40, ready=100)]
    if name == "flush_sweep":
        # a flush in every cycle from the last hand-off of the pass to past its last unit's
        # way through the reduction and activation partitions (partitions page, PRE side:
        # unit link, receiving register, pool stage, chunk FIFO, chunk register, sender),
        # delay d = abort_at - FLUSH_AT_DELAY; single rows at full rate (G = 1), row pairs
        # with G = 2 and the encoder refusing; each flushed pass followed by a pass that
        # must be exact
        out = []
        for d in range(24):
            out += [P(K=1, np=16, hcv=2, wcv=6, hand=100, ready=100, abort="flush",
                      abort_at=FLUSH_AT_DELAY + d),
                    P(K=1, np=16, hcv=2, wcv=3, hand=100, ready=100)]
        for d in range(24):
            out += [P(K=1, np=32, hcv=2, wcv=4, pool=1, ceil=0, shift=2, hand=100, ready=40,
                      abort="flush", abort_at=FLUSH_AT_DELAY + d),
                    P(K=1, np=32, hcv=2, wcv=4, pool=1, ceil=0, shift=2, hand=100, ready=100)]
        return out
    if name == "rand":
        return [rand_pass(rng, C, M) for _ in range(6)]
    if name == "rand_abort":
        out = []
        for _ in range(8):
            p = rand_pass(rng, C, M)
            if rng.random() < 0.5:
                k = p["K"]
                nact = sum(16 * (sl // k) < p["np"] for sl in range(C))
                ho = pm.stored_dims(p["hcv"], p["wcv"], p["pool"], p["ceil"])[0]
                total = ho * p["wcv"] * nact
                p["abort"] = ["flush", "reset"][int(rng.integers(0, 2))]
                p["abort_at"] = int(rng.integers(0, max(1, (total * 4) // 5)))
            out.append(p)
        out.append(rand_pass(rng, C, M))
        return out
    raise SystemExit(f"unknown case {name}")


# ----------------------------------------------------------------------------- output
def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--case", required=True)
    ap.add_argument("--config", choices=sorted(CFG), required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    a = ap.parse_args()
    C = CFG[a.config]["C"]
    M = 16 * C
    rng = np.random.default_rng(a.seed * 1000 + sum(map(ord, a.case)))
    rng_set1 = np.random.default_rng(a.seed * 1000 + sum(map(ord, a.case)) + 7777)
    passes = case_passes(a.case, C, rng)
    os.makedirs(a.out, exist_ok=True)
    lines, bias_lines, hand_lines, word_lines, par_lines = [], [], [], [], []
    bad_models = []
    for idx, p in enumerate(passes):
        k = p["K"]
        i8 = p["int8"]
        per = 32 if i8 else 16  # maps per slice group
        assert k <= C and p["np"] <= (2 * M if i8 else M) // k, (a.case, idx, p)
        ho, wo = pm.stored_dims(p["hcv"], p["wcv"], p["pool"], p["ceil"])
        assert ho >= 1 and wo >= 1
        if p["nstr"] is None:
            p["nstr"] = ho
        part, bias = make_partials(rng, p)
        conv = pm.conv_map(part, bias, p["shift"], p["relu"], i8)
        stored = pm.stored_map(conv, p["pool"], p["ceil"])
        words = pm.encode(stored, i8)
        for msg in cross_check(p, part, bias, stored, words):
            print(f"MODEL DISAGREEMENT case {a.case} pass {idx}: {msg}")
            bad_models.append(msg)
        ops, bad = make_bias_ops(rng, p, 2 * M if i8 else M, bias)
        par = pm.parity_events(p["np"], p["hcv"], p["wcv"], ho, wo, p["nstr"], p["pool"], bad)
        active = [per * (sl // k) < p["np"] for sl in range(C)]
        cols = hand_columns(rng, p, part, C, active, rng_set1)
        vals = dict(clog2=k.bit_length() - 1, np=p["np"], shift=p["shift"], relu=p["relu"],
                    pool=p["pool"], poolc=p["ceil"], hcv=p["hcv"], wcv=p["wcv"], ho=ho, wo=wo,
                    nstr=p["nstr"], ncols=len(cols), nact=sum(active), nwords=len(words),
                    nbias=len(ops), npar=len(par), hand_pct=p["hand"], ready_pct=p["ready"],
                    abort_kind=ABORT[p["abort"]], abort_at=p["abort_at"],
                    new_layer=int(p["new_layer"] or idx == 0), rate=p["rate"],
                    ninj=sum(o[3] for o in ops), int8=i8, khalf=p["khalf"])
        lines.append(" ".join(str(vals[f]) for f in FIELDS))
        for base, be, d, inj, bank in ops:
            data = 0
            for j in range(4):
                data |= (int(d[j]) & 0xFFFFFFFF) << (32 * j)
            bias_lines.append("%02x %x %032x %x %x" % (base, be, data, inj, bank))
        for line in cols:
            hand_lines.extend("%0512x" % v for v in line)
        word_lines.extend("%04x" % w for w in words)
        par_lines.extend("%02x" % e for e in par)
        print(f"pass {idx}: {'INT8' if i8 else 'INT16'} K={k} Np'={p['np']} SHIFT={p['shift']} RELU={p['relu']} "
              f"POOL={p['pool']}/{p['ceil']} HCV={p['hcv']} WCV={p['wcv']} HO={ho} WO={wo} "
              f"NSTR={p['nstr']} words={len(words)} bias beats={len(ops)} par_ev={len(par)} "
              f"abort={p['abort']}")
    with open(os.path.join(a.out, "passes.txt"), "w") as f:
        f.write("%d\n" % len(passes))
        f.write("\n".join(lines) + "\n")
    for fn, ls in (("bias.txt", bias_lines), ("hand.hex", hand_lines),
                   ("words.hex", word_lines), ("par.txt", par_lines)):
        with open(os.path.join(a.out, fn), "w") as f:
            f.write("\n".join(ls) + ("\n" if ls else ""))
    print(f"sizes: hand lines {len(hand_lines)}, words {len(word_lines)}, "
          f"bias beats {len(bias_lines)}, par events {len(par_lines)}")
    if bad_models:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
