#!/usr/bin/env python3
"""Driver of the slice-array tests of units 7, 8 and 9 (loader -> kernel banks,
pixel bus -> lsn_alloc -> lane links -> C lsn_part_slice, PRE credit model).

Called by dv/run_tests.py (test type 'python'):
    run_ctrl.py --config fc|dm --build <folder> --case <name> [--seed N]

The script draws layers, input maps (sparse, int16) and weights, writes the
kernel blob of every pass (the descriptor page, Kernel blob) and the pixel bus
of every stripe per the idp contract (the interfaces page, lsn_idp: column
order, one eoc bundle per column 0..W-1+PAD_RIGHT, eos on the last, up to four
pixels of one column per bundle, in any slots), and computes the expected
hand-offs of every active slice: per stripe, WCV columns, block i of slice s
= pass-local map 16*(s >> L) + i over the channels c with c mod K = s mod K,
{row 1, row 0} int32 modular, from scipy.signal.correlate on the zero-padded
map (the descriptor page, the acc formula without bias). It also counts the
products each lane must broadcast (every tap whose output lies in the map,
the controllers page) and cross-checks its partial sums with dv/model/ctrl_ref.py
(second opinion; a disagreement is printed and fails the test).
The bench (tb_ctrl_array.sv) runs the block's composition of the slice (lsn_part_slice:
lsn_part_sctl and eight lsn_part_macgrp) with the boundary latencies of the partitions
page, and logs every hand-off, product counts, ECC and parity events (the event address
as the host side combines it: {slice, block, word}); this script compares. Every slice
takes its lane through its own lane link (the partitions page's cells, as in the block).
Case idle_slices checks the controllers page's discard: each slice pops every entry of its lane, an unassigned
slice pops each valid head at once with slice_active low and computes nothing, and
a dense stripe's lane moves at the rate of its assigned slices.
"""
import argparse
import os
import sys

import numpy as np
from scipy.signal import correlate

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "lib"))
sys.path.insert(0, os.path.join(HERE, "..", "kmem"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import vbuild  # noqa: E402
from run_kmem import CFG, ceil_div, expected_writes, pass_blob  # noqa: E402

# file lists of units 7, 8 and 9, the slice's partition wrappers and boundary cells,
# the bound checkers and the bench
BENCH = ["rtl/kmem/kmem.f", "rtl/mac/mac.f", "rtl/ctrl/ctrl.f", "rtl/top/bnd.f",
         "rtl/top/lsn_part_sctl.v", "rtl/top/lsn_part_macgrp.v", "rtl/top/lsn_part_slice.v",
         "dv/sva/lsn_sync_fifo_chk.sv", "dv/sva/lsn_skid_buf_chk.sv",
         "dv/sva/lsn_kmem_loader_chk.sv", "dv/sva/lsn_kbank_chk.sv",
         "dv/sva/lsn_mac_chk.sv", "dv/sva/lsn_alloc_chk.sv",
         "dv/sva/lsn_ctrl_chk.sv", "dv/sva/lsn_bnd_lane_chk.sv",
         "dv/sva/lsn_part_slice_chk.sv", "dv/unit/ctrl/tb_ctrl_array.sv"]
CASES = ["rand", "cluster", "7x7_borders", "7x7_borders_ceil", "zero_cols", "w1",
         "flush", "reset", "slow_pre", "rate", "par", "ecc_ce", "ecc_ue", "np_small",
         "idle_slices"]


def wrap32(a):
    a = np.asarray(a, dtype=np.int64) & 0xFFFFFFFF
    return np.where(a >= 1 << 31, a - (1 << 32), a)


class Layer:
    def __init__(self, **kw):
        self.__dict__.update(kw)
        self.K = 1 << self.clog2
        self.hcv = self.h + self.pt + self.pb - self.kh + 1
        self.wcv = self.w + self.pl + self.pr - self.kw + 1
        if self.pool:
            self.ho = (self.hcv + 1) // 2 if self.poolc else self.hcv // 2
            self.wo = (self.wcv + 1) // 2 if self.poolc else self.wcv // 2
        else:
            self.ho, self.wo = self.hcv, self.wcv
        self.nstr = self.ho

    def valid(self, cfg):
        if self.hcv < 1 or self.wcv < 1 or self.nstr < 1:
            return False
        if self.pool and not self.poolc and (self.hcv < 2 or self.wcv < 2):
            return False
        if ceil_div(self.nin, self.K) * self.kh * self.kw > cfg["KB_WORDS"]:
            return False
        return self.np <= 16 * cfg["C"] // self.K and self.K <= cfg["C"]

    def stripe_rows(self, s):
        n = self.kh + 1 if self.pool else self.kh
        top = (2 * s if self.pool else s) - self.pt
        return [top + r for r in range(n)]

    def assigned(self, sl, np_p):
        return 16 * (sl >> self.clog2) <= np_p - 1


# ------------------------------------------------------------------ model
def expected_handoffs(lay, xmap, w, np_p, sl):
    """Hand-offs of slice sl: list over stripes and columns of 16 (row0, row1) pairs."""
    q, lane = sl >> lay.clog2, sl & (lay.K - 1)
    xp = np.zeros((lay.nin, lay.h + lay.pt + lay.pb, lay.w + lay.pl + lay.pr), dtype=np.int64)
    xp[:, lay.pt:lay.pt + lay.h, lay.pl:lay.pl + lay.w] = xmap
    full = np.zeros((16, lay.hcv, lay.wcv), dtype=np.int64)
    for i in range(16):
        o = 16 * q + i
        if o >= np_p:
            continue
        for c in range(lane, lay.nin, lay.K):
            full[i] += correlate(xp[c], w[o, c], mode="valid", method="direct")
    full = wrap32(full)
    out = []
    for s in range(lay.nstr):
        if lay.pool:
            y0, y1 = 2 * s, 2 * s + 1
        else:
            y0, y1 = s, None
        for xo in range(lay.wcv):
            r0 = full[:, y0, xo]
            r1 = full[:, y1, xo] if (y1 is not None and y1 <= lay.hcv - 1) else np.zeros(16)
            out.append([(int(r0[i]), int(r1[i])) for i in range(16)])
    return out


def product_count(lay, xmap, lane, kaddr=None):
    """Products a lane broadcasts (optionally only those with kernel address kaddr)."""
    n = 0
    for s in range(lay.nstr):
        for r, y in enumerate(lay.stripe_rows(s)):
            if not 0 <= y < lay.h:
                continue
            orows = [(0, r)] if not lay.pool else []
            if lay.pool:
                if r <= lay.kh - 1:
                    orows.append((0, r))
                if r >= 1 and 2 * s + 1 <= lay.hcv - 1:
                    orows.append((1, r - 1))
            for c in range(lane, lay.nin, lay.K):
                for x in range(lay.w):
                    if xmap[c, y, x] == 0:
                        continue
                    for _orow, ky in orows:
                        for kx in range(lay.kw):
                            if 0 <= x + lay.pl - kx <= lay.wcv - 1:
                                if kaddr is None or kaddr == ((c >> lay.clog2) * lay.kh * lay.kw
                                                              + ky * lay.kw + kx):
                                    n += 1
    return n


def pixel_bus(rng, lay, xmap, mode):
    """Bundles of every stripe: (gap, pix mask, values, chans, rows, col, eoc, eos)."""
    out = []
    for s in range(lay.nstr):
        rows = lay.stripe_rows(s)
        ncol = lay.w + lay.pr
        for x in range(ncol):
            pix = []
            if x < lay.w:
                for r, y in enumerate(rows):
                    if 0 <= y < lay.h:
                        for c in range(lay.nin):
                            v = int(xmap[c, y, x])
                            if v:
                                pix.append((v & 0xFFFF, c, r))
            if mode["shuffle"]:
                rng.shuffle(pix)
            groups = []
            i = 0
            while i < len(pix):
                n = 4 if mode["full"] else int(rng.integers(1, 5))
                groups.append(pix[i:i + n])
                i += n
            if not groups or (not mode["full"] and rng.random() < 0.1):
                groups.append([])
            for gi, g in enumerate(groups):
                slots = list(range(4)) if mode["full"] else sorted(
                    rng.choice(4, len(g), replace=False).tolist())
                mask, val, ch, rw = 0, 0, 0, 0
                for (v, c, r), k in zip(g, slots):
                    mask |= 1 << k
                    val |= v << (16 * k)
                    ch |= c << (10 * k)
                    rw |= r << (3 * k)
                last = gi == len(groups) - 1
                gap = int(rng.integers(1, 4)) if rng.random() < mode["px_gap"] else 0
                out.append((gap, mask, val, ch, rw, x, int(last),
                            int(last and x == ncol - 1)))
    return out


def cross_check(lay, xmap, w, np_p, C, exp):
    """Second opinion: dv/model/ctrl_ref.py on the same stripes."""
    try:
        import ctrl_ref
    except Exception as e:  # pragma: no cover
        return [f"ctrl_ref not importable: {e}"]
    rl = ctrl_ref.Layer(h=lay.h, w=lay.w, nin=lay.nin, kh=lay.kh, kw=lay.kw, pad_t=lay.pt,
                        pad_b=lay.pb, pad_l=lay.pl, pad_r=lay.pr, pool=bool(lay.pool),
                        clog2=lay.clog2, np_pass=np_p)
    msgs = []
    for sl in range(C):
        if not lay.assigned(sl, np_p):
            continue
        for s in range(lay.nstr):
            lanes = ctrl_ref.alloc_lanes(ctrl_ref.idp_bundles(xmap, rl, s), lay.K)
            prods, hands, _ = ctrl_ref.ctrl_stream(lanes[sl & (lay.K - 1)], rl, s)
            if [h[0] for h in hands] != list(range(lay.wcv)):
                msgs.append(f"ctrl_ref: stripe {s} hand-offs {hands}")
            got = ctrl_ref.slice_psums(prods, w, rl, sl)
            for xo in range(lay.wcv):
                e = exp[sl][s * lay.wcv + xo]
                for i in range(16):
                    if (int(got[i, 0, xo]), int(got[i, 1, xo])) != e[i]:
                        msgs.append(f"ctrl_ref disagrees: slice {sl} stripe {s} xo {xo} block "
                                    f"{i}: {got[i, :, xo]} vs {e[i]}")
                        return msgs
    return msgs


# ------------------------------------------------------------------ cases
def draw_layer(rng, cfg, case):
    C = cfg["C"]
    for _ in range(10000):
        kh, kw = int(rng.integers(1, 8)), int(rng.integers(1, 8))
        if rng.random() < 0.3:
            kh = kw = int(rng.choice([1, 3, 5, 7]))
        clog2 = int(rng.integers(0, C.bit_length()))
        pool = int(rng.random() < 0.5)
        d = dict(h=int(rng.integers(1, 11)), w=int(rng.integers(1, 11)),
                 nin=int(rng.integers(1, 10)), kh=kh, kw=kw, pt=int(rng.integers(0, kh)),
                 pb=int(rng.integers(0, kh)), pl=int(rng.integers(0, kw)),
                 pr=int(rng.integers(0, kw)), clog2=clog2, pool=pool,
                 poolc=int(pool and rng.random() < 0.5), density=float(rng.choice([0.1, 0.4, 0.8])))
        K = 1 << clog2
        if case == "cluster":
            d.update(clog2=C.bit_length() - 1, nin=int(rng.integers(1, 3)) * C + int(
                rng.integers(0, C)))
            K = C
        if case in ("7x7_borders", "7x7_borders_ceil"):
            d.update(kh=7, kw=7, h=int(rng.choice([7, 9, 11])), w=int(rng.choice([7, 9, 11])),
                     pt=int(rng.integers(1, 7)), pb=int(rng.integers(1, 7)),
                     pl=int(rng.integers(1, 7)), pr=int(rng.integers(1, 7)), pool=1,
                     poolc=int(case == "7x7_borders_ceil"), nin=int(rng.integers(2, 6)))
            if d["pt"] % 2 == d["pb"] % 2:
                d["pb"] = d["pb"] - 1 if d["pb"] > 1 else d["pb"] + 1  # odd HCV
        if case == "w1":
            d.update(w=1, pl=min(d["pl"], d["kw"] - 1), pr=max(0, d["kw"] - 1 - d["pl"]))
        if case == "rate":
            d.update(h=3, w=16, nin=16, kh=3, kw=3, pt=0, pb=0, pl=1, pr=1, clog2=0, pool=0,
                     poolc=0, density=1.0)
            K = 1
        npm = 16 * C // (1 << d["clog2"])
        if case == "np_small" or case == "cluster":
            np_ = int(rng.integers(1, min(npm, 20) + 1))
        elif case == "rate":
            np_ = 16
        else:
            np_ = int(rng.integers(1, npm + 1))
            if rng.random() < 0.6:
                np_ = int(rng.integers(1, max(2, npm // 2)))  # Np' < M/K: inactive slices
        nout = np_ * int(rng.integers(1, 3)) - (int(rng.integers(0, np_)) if np_ > 1 else 0)
        d.update(np=np_, nout=max(nout, 1))
        lay = Layer(**d)
        if lay.valid(cfg) and K <= C:
            return lay
    raise RuntimeError("no valid layer")


def idle_layers(cfg):
    """Layers of the idle_slices case: Np' leaves slices of a lane without a map (the
    controllers page: slice s is assigned when 16*(s >> L) <= Np' - 1), kernels 1x1 and
    3x3, several K, passes whose Np' differ. The rate layers are dense stripes driven at
    full speed: the lane must move one entry per cycle (1x1) or one tap per cycle (3x3)
    with the unassigned slices discarding beside the assigned ones."""
    C = cfg["C"]
    fc = C > 2

    def mk(**d):
        base = dict(pt=0, pb=0, pl=0, pr=0, pool=0, poolc=0, density=0.5, clog2=0, rate=False)
        base.update(d)
        return Layer(**base)

    lays = [
        # dense 1x1 stripe, K = 1: fc Np' 17 (slices 2..7 idle), dm Np' 3 (slice 1 idle)
        mk(h=2, w=16, nin=16, kh=1, kw=1, np=17 if fc else 3, nout=17 if fc else 3,
           density=1.0, rate=True),
        # dense 3x3 stripe, K = 1, Np' 16: every slice but slice 0 idle
        mk(h=3, w=16, nin=16, kh=3, kw=3, pl=1, pr=1, np=16, nout=16, density=1.0, rate=True),
        # 3x3, pads on every border, pooling with ceil, K = 1, two passes whose Np' differ:
        # fc 40 then 8 (slices 0..2, then slice 0), dm 20 then 5 (both, then slice 0)
        mk(h=7, w=6, nin=5, kh=3, kw=3, pt=1, pb=1, pl=1, pr=1, pool=1, poolc=1,
           np=40 if fc else 20, nout=48 if fc else 25, density=0.4),
        # 1x1, Np' 1, sparse with empty columns (marker entries): only slice 0 assigned
        mk(h=3, w=7, nin=3, kh=1, kw=1, np=1, nout=1, density=0.15),
        # 1x1, K = 2, two passes: fc 20 then 8 (slices 0..3, then 0..1); on dm every
        # lane has one slice (no idle slice: the same bench with full lanes)
        mk(h=4, w=9, nin=7, kh=1, kw=1, clog2=1, np=20 if fc else 5, nout=28 if fc else 5,
           density=0.4),
    ]
    if fc:
        # 3x3, K = 4, Np' 9: slices 4..7 (the second slice of every lane) idle
        lays.append(mk(h=5, w=5, nin=9, kh=3, kw=3, pt=1, pb=1, pl=1, pr=1, clog2=2, np=9,
                       nout=9, density=0.5))
    for lay in lays:
        if not lay.valid(cfg):
            raise RuntimeError(f"idle_slices: layer not valid here: {lay.__dict__}")
    return lays


def lane_counts(bundles, K):
    """Entries each lane receives from the bundles (the controllers page, lsn_alloc: the
    pixels of the lane in slot order, and a marker for a column end the lane took no pixel
    of)."""
    n = [0] * K
    for (_gap, mask, _val, ch, _rw, _col, eoc, _eos) in bundles:
        took = [0] * K
        for k in range(4):
            if (mask >> k) & 1:
                took[((ch >> (10 * k)) & 0x3FF) & (K - 1)] += 1
        for j in range(K):
            n[j] += took[j] + (1 if (eoc and took[j] == 0) else 0)
    return n


def make_case(rng, cfg, case):
    """List of layer runs: each {lay, xmap, passes:[{np_p, blob, w, bundles, ...}]}."""
    nruns = {"rand": 3, "flush": 2, "reset": 2, "rate": 1, "par": 2, "ecc_ce": 1,
             "ecc_ue": 1}.get(case, 2)
    fixed = idle_layers(cfg) if case == "idle_slices" else None
    if fixed:
        nruns = len(fixed)
    runs = []
    for ri in range(nruns):
        lay = fixed[ri] if fixed else draw_layer(rng, cfg, case)
        rate = case == "rate" or getattr(lay, "rate", False)
        if case in ("flush", "reset") and ri == 0:
            while lay.nstr < 2 or lay.wcv < 2:
                lay = draw_layer(rng, cfg, case)
        xmap = rng.integers(-32768, 32768, (lay.nin, lay.h, lay.w))
        xmap[rng.random(xmap.shape) >= lay.density] = 0
        if case == "zero_cols":
            for x in range(lay.w):
                if rng.random() < 0.5:
                    xmap[:, :, x] = 0
            for y in range(lay.h):
                if rng.random() < 0.3:
                    xmap[:, y, :] = 0
            if ri == 1:
                xmap[:] = 0  # all-zero map
        if rate:
            xmap[xmap == 0] = 1
        if case == "idle_slices" and not rate and lay.kh == 1 and lay.np == 1:
            xmap[:, :, 1::3] = 0  # empty columns: marker entries
        npass = ceil_div(lay.nout, lay.np)
        passes = []
        for p in range(min(npass, 2 if case != "rand" else 3)):
            np_p = min(lay.np, lay.nout - p * lay.np)
            kl = dict(nin=lay.nin, kh=lay.kh, kw=lay.kw, clog2=lay.clog2)
            blob, _bias, w = pass_blob(rng, kl, np_p, bool(rng.random() < 0.5))
            mode = dict(shuffle=bool(rng.random() < 0.5), full=rate,
                        px_gap=0.0 if rate else float(rng.choice([0.0, 0.1, 0.5])))
            kgap = 0.0 if rate else float(rng.choice([0.0, 0.3]))
            pre = (1, 1) if rate else ((5, 40) if case == "slow_pre" else
                                       (1, int(rng.choice([1, 3, 8]))))
            P = dict(np_p=np_p, blob=blob, w=w, bundles=pixel_bus(rng, lay, xmap, mode),
                     kgap=kgap, pre=pre, flush_at=-1, reset_at=-1, inj=(0, 0, 0),
                     par=(0, -1), idx=p)
            if case == "flush" and ri == 0 and p == 0:
                P["flush_at"] = -2  # set after the expected cycle count is known
            if case == "reset" and ri == 0 and p == 0:
                P["reset_at"] = -2
            if case == "par":
                P["par"] = (int(rng.integers(0, cfg["C"])), int(rng.integers(5, 200)))
            if case in ("ecc_ce", "ecc_ue") and p == 0:
                P["inj"] = pick_injection(rng, lay, xmap, np_p, blob, w,
                                          1 if case == "ecc_ce" else 2)
            passes.append(P)
            if P["flush_at"] != -1 or P["reset_at"] != -1:
                break  # the layer is abandoned; the next run starts with layer_start
        runs.append(dict(lay=lay, xmap=xmap, passes=passes))
    return runs


def pick_injection(rng, lay, xmap, np_p, blob, w, kind):
    """Choose a weight beat that the compute reads; return (kind, slice, n-th write
    to that slice) and record the affected weights in the tuple's tail."""
    kl = dict(nin=lay.nin, kh=lay.kh, kw=lay.kw, clog2=lay.clog2)
    ev = [e for e in expected_writes(kl, np_p, blob) if e[0] == "W"]
    order = list(range(len(ev)))
    rng.shuffle(order)
    for k in order:
        _, sl, be, addr, _ = ev[k]
        nreads = product_count(lay, xmap, sl & (lay.K - 1), kaddr=addr)
        if nreads == 0:
            continue
        n = sum(1 for e in ev[:k] if e[1] == sl)
        return (kind, sl, n, be, addr, nreads)
    return (0, 0, 0)


def write_stim(path, runs, cfg, case):
    bpb = cfg["AXI_DW"] // 8
    with open(path, "w") as fh:
        fh.write(f"C {case}\n")
        for R in runs:
            L = R["lay"]
            fh.write("L " + " ".join(f"{v:x}" for v in (
                L.h - 1, L.w - 1, L.nin - 1, L.kh - 1, L.kw - 1, L.pt, L.pb, L.pl, L.pr,
                L.nout - 1, L.np - 1, L.clog2, L.pool, L.poolc, L.hcv - 1, L.wcv - 1,
                L.ho - 1, L.wo - 1, L.nstr - 1, L.kh * L.kw)) + "\n")
            for P in R["passes"]:
                blob = P["blob"]
                nb = len(blob) // bpb
                inj = P["inj"]
                fh.write("P " + " ".join(f"{v & 0xFFFFFFFF:x}" for v in (
                    P["idx"], P["np_p"] - 1, len(blob), nb, len(P["bundles"]),
                    P["flush_at"], P["reset_at"], inj[0], inj[1], inj[2], P["par"][0],
                    P["par"][1], P["pre"][0], P["pre"][1],
                    L.nstr * L.wcv)) + "\n")
                for i in range(nb):
                    gap = 1 if (P["kgap"] and (i * 7919) % 10 < 3) else 0
                    beat = int.from_bytes(blob[i * bpb:(i + 1) * bpb], "little")
                    fh.write(f"{gap:x} {beat:x}\n")
                for b in P["bundles"]:
                    fh.write(" ".join(f"{v:x}" for v in b) + "\n")
        fh.write("E\n")


def corrupted_weights(lay, P):
    """Weights as the compute sees them after a double-bit injection (data bits 0
    and 1 of the stored word flipped, passed uncorrected)."""
    w = P["w"].copy()
    kind = P["inj"][0]
    if kind != 2:
        return w
    _, sl, _, be, addr, _ = P["inj"]
    khkw = lay.kh * lay.kw
    cq, p = divmod(addr, khkw)
    c = (cq << lay.clog2) | (sl & (lay.K - 1))
    ky, kx = divmod(p, lay.kw)
    q = sl >> lay.clog2
    for i in range(16):
        if (be >> i) & 1:
            o = 16 * q + i
            v = (int(w[o, c, ky, kx]) & 0xFFFF) ^ 3
            w[o, c, ky, kx] = v - 65536 if v >= 32768 else v
    return w


def check(log_path, runs, cfg, case):
    C = cfg["C"]
    kbaw = cfg["KB_WORDS"].bit_length() - 1
    errs, notes = [], []
    recs = [ln.split() for ln in open(log_path)]
    pos = 0
    for r in recs:
        if r[0] == "ERR":
            errs.append("bench: " + " ".join(r[1:]))
    # split the log into passes
    blocks = []
    cur = None
    for r in recs:
        if r[0] == "PS":
            cur = []
            blocks.append(cur)
        elif cur is not None:
            cur.append(r)
    bi = 0
    for ri, R in enumerate(runs):
        lay = R["lay"]
        for P in R["passes"]:
            tag = f"run {ri} pass {P['idx']}"
            if bi >= len(blocks):
                errs.append(f"{tag}: no log")
                return errs, notes
            blk = blocks[bi]
            bi += 1
            w_eff = corrupted_weights(lay, P)
            rate = case == "rate" or getattr(lay, "rate", False)
            hands = {s: [] for s in range(C)}
            mc = {}
            ends = [r for r in blk if r[0] in ("DONE", "FL", "RS")]
            for r in blk:
                if r[0] == "H":
                    hands[int(r[2])].append((int(r[1]), r[3]))
                elif r[0] == "MC":
                    mc[int(r[1])] = int(r[2])
                elif r[0] == "MACT":
                    frac = 100.0 * int(r[1]) / max(1, int(r[2]))
                    notes.append(f"{tag}: slice 0 MAC-active {int(r[1])} of {int(r[2])} cycles "
                                 f"from first to last product = {frac:.1f}%")
                    if rate and int(r[1]) < 0.95 * int(r[2]):
                        errs.append(f"{tag}: MAC-active {int(r[1])}/{int(r[2])} below 95% on a "
                                    f"dense {lay.kh}x{lay.kw} stripe with no back-pressure (the "
                                    "controllers page: no bubble while entries arrive)")
                elif r[0] == "STALL":
                    notes.append(f"{tag}: stall_barrier cycles of slice 0: {r[1]}")
                    if case == "slow_pre" and int(r[1]) == 0:
                        errs.append(f"{tag}: slow PRE never stalled the controller")
            interrupted = any(r[0] in ("FL", "RS") for r in ends)
            if not ends:
                errs.append(f"{tag}: pass did not end (timeout)")
            exp_all = {}
            for sl in range(C):
                if not lay.assigned(sl, P["np_p"]):
                    if hands[sl]:
                        errs.append(f"{tag}: inactive slice {sl} handed off")
                    continue
                exp = expected_handoffs(lay, R["xmap"], w_eff, P["np_p"], sl)
                exp_all[sl] = exp
                got = hands[sl]
                if not interrupted and len(got) != len(exp):
                    errs.append(f"{tag}: slice {sl}: {len(got)} hand-offs, expected "
                                f"{len(exp)} (NSTR {lay.nstr} x WCV {lay.wcv})")
                if len(got) > len(exp):
                    got = got[:len(exp)]
                for k, (cyc, hx) in enumerate(got):
                    v = int(hx, 16)
                    gv = []
                    for i in range(16):
                        d = (v >> (64 * i)) & ((1 << 64) - 1)
                        gv.append(tuple(int(wrap32(x)) for x in (d & 0xFFFFFFFF, d >> 32)))
                    if gv != exp[k]:
                        bad = [i for i in range(16) if gv[i] != exp[k][i]]
                        i = bad[0]
                        errs.append(f"{tag}: slice {sl} hand-off {k} (stripe {k // lay.wcv}, "
                                    f"column {k % lay.wcv}) cycle {cyc}: blocks {bad} differ; "
                                    f"block {i} {{row0,row1}} expected {exp[k][i]} got {gv[i]}")
                        break
                if not interrupted:
                    ne = product_count(lay, R["xmap"], sl & (lay.K - 1))
                    if mc.get(sl) != ne:
                        errs.append(f"{tag}: slice {sl}: {mc.get(sl)} products, expected {ne}")
            if P["idx"] == 0 and ri < 2 and not interrupted:
                for m in cross_check(lay, R["xmap"], w_eff, P["np_p"], C, exp_all):
                    errs.append(f"{tag}: {m}")
            if case == "idle_slices":
                errs += check_idle(tag, lay, P, blk, mc, C, rate, notes)
            # ECC events
            ce = [r for r in blk if r[0] == "CE"]
            ue = [r for r in blk if r[0] == "UE"]
            kind = P["inj"][0]
            if kind:
                _, sl, _, be, addr, nreads = P["inj"]
                blk_idx = 16 * sl + (be & -be).bit_length() - 1
                exp_addr = (blk_idx << kbaw) | addr
                evs = ce if kind == 1 else ue
                other = ue if kind == 1 else ce
                if not any(r[0] == "INJ" for r in blk):
                    errs.append(f"{tag}: inj_done never seen for the injected write")
                if len(evs) != nreads:
                    errs.append(f"{tag}: {len(evs)} {'ce' if kind == 1 else 'ue'} events, "
                                f"expected {nreads} (reads of the corrupted word)")
                for r in evs:
                    if int(r[3], 16) != exp_addr:
                        errs.append(f"{tag}: km_err_addr {r[3]} (slice {r[2]}), expected "
                                    f"{exp_addr:x} = {{block {blk_idx}, word {addr}}}")
                        break
                if other:
                    errs.append(f"{tag}: unexpected {len(other)} events of the other kind")
            elif case in ("ecc_ce", "ecc_ue") and P["idx"] == 0:
                errs.append(f"{tag}: the case found no weight word to corrupt that is read")
            elif ce or ue:
                errs.append(f"{tag}: {len(ce)} ce / {len(ue)} ue events without injection")
            # parity
            pd = [r for r in blk if r[0] == "PD"]
            pe = [r for r in blk if r[0] == "PE"]
            if P["par"][1] >= 0 and not interrupted:
                ps = P["par"][0]
                if len(pd) != 1 or int(pd[0][2]) != ps:
                    errs.append(f"{tag}: inj_par_done events {pd}, expected one from slice {ps}")
                if len(pe) != 1 or int(pe[0][2]) != ps or int(pe[0][3], 16) != ps:
                    errs.append(f"{tag}: par_ev events {pe}, expected one from slice {ps} "
                                f"with par_addr {ps}")
                elif pd and int(pe[0][1]) != int(pd[0][1]) + 1:
                    errs.append(f"{tag}: par_ev in cycle {pe[0][1]}, inj_par_done in {pd[0][1]}")
            elif pe:
                errs.append(f"{tag}: par_ev without injection: {pe}")
    return errs, notes


def check_idle(tag, lay, P, blk, mc, C, rate, notes):
    """idle_slices: every slice pops each entry of its lane once; an unassigned slice
    pops each valid head at once (none held), with slice_active low, and computes
    nothing; a rate layer's lane moves one entry per cycle once the kernels are in."""
    errs = []
    K = lay.K
    exp_n = lane_counts(P["bundles"], K)
    pops = {int(r[1]): int(r[2]) for r in blk if r[0] == "POP"}
    holds = {int(r[1]): (int(r[2]), int(r[3])) for r in blk if r[0] == "HOLD"}
    lanes = {int(r[1]): (int(r[2]), int(r[3])) for r in blk if r[0] == "LANE"}
    idle = [sl for sl in range(C) if not lay.assigned(sl, P["np_p"])]
    notes.append(f"{tag}: Np' {P['np_p']} K {K}: unassigned slices {idle}, lane entries "
                 f"{exp_n}, pops per slice {[pops.get(sl) for sl in range(C)]}")
    if any(r[0] == "STALLED" for r in blk):
        errs.append(f"{tag}: a lane stalled; unassigned slices {idle} popped "
                    f"{[pops.get(sl) for sl in idle]} of their lane's entries")
    for sl in range(C):
        e = exp_n[sl & (K - 1)]
        if pops.get(sl) != e:
            errs.append(f"{tag}: slice {sl} popped {pops.get(sl)} entries, its lane had {e}")
    for sl in idle:
        hold, gate = holds.get(sl, (None, None))
        if hold != 0:
            errs.append(f"{tag}: unassigned slice {sl} held a valid head in {hold} cycles "
                        "(it must pop one entry per cycle)")
        if gate != 0:
            errs.append(f"{tag}: unassigned slice {sl}: slice_active high in {gate} discard "
                        "cycles (the discard has no clock-gate term)")
        if mc.get(sl, 0) != 0:
            errs.append(f"{tag}: unassigned slice {sl} counted {mc.get(sl)} products")
    if rate:
        n, span = lanes.get(0, (0, 0))
        r = n / span if span else 0.0
        notes.append(f"{tag}: lane 0 moved {n} entries in {span} cycles after kl_pass_done "
                     f"= {r:.3f} per cycle")
        need = 0.95 / lay.kw  # a dense pixel of a 3x3 stripe costs up to kw taps
        if lay.kw == 1 and r < 0.95:
            errs.append(f"{tag}: lane 0 moved {r:.3f} entries per cycle on a dense 1x1 stripe "
                        "(the spec allows one per cycle; required 0.95)")
        elif lay.kw > 1 and r < need * 0.9:
            errs.append(f"{tag}: lane 0 moved {r:.3f} entries per cycle on a dense "
                        f"{lay.kh}x{lay.kw} stripe")
    return errs


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=sorted(vbuild.CFG_DEFINE), required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--case", required=True, choices=CASES)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    cfg = CFG[args.config]
    rng = np.random.default_rng([args.seed, CASES.index(args.case), ord(args.config[0])])
    runs = make_case(rng, cfg, args.case)
    # flush / reset points: in the middle of the first pass's compute
    for R in runs:
        for P in R["passes"]:
            L = R["lay"]
            est = len(P["blob"]) // (cfg["AXI_DW"] // 8) + len(P["bundles"]) + 20 + \
                product_count(L, R["xmap"], 0)
            if P["flush_at"] == -2:
                P["flush_at"] = int(rng.integers(est // 3, max(est // 3 + 1, 2 * est // 3)))
            if P["reset_at"] == -2:
                P["reset_at"] = int(rng.integers(est // 3, max(est // 3 + 1, 2 * est // 3)))
    os.makedirs(args.build, exist_ok=True)
    spath = os.path.join(args.build, "ctrl_stim.txt")
    lpath = os.path.join(args.build, "ctrl_log.txt")
    write_stim(spath, runs, cfg, args.case)
    for ri, R in enumerate(runs):
        L = R["lay"]
        print(f"run {ri}: H{L.h} W{L.w} NIN{L.nin} {L.kh}x{L.kw} pad t{L.pt} b{L.pb} l{L.pl} "
              f"r{L.pr} K{L.K} pool{L.pool} ceil{L.poolc} NOUT{L.nout} NP{L.np} HCV{L.hcv} "
              f"WCV{L.wcv} NSTR{L.nstr} passes {[P['np_p'] for P in R['passes']]}")
    name = f"ctrl_{args.case}"
    sim = vbuild.build(args.config, args.build, "tb_ctrl_array", BENCH)
    if sim is None:
        print(f"TEST FAILED {name}: bench build failed")
        return 1
    rc, out = vbuild.run(sim, [f"+stim={spath}", f"+log={lpath}", f"+name={name}"])
    sys.stdout.write(out[-6000:])
    ok = vbuild.verdict(rc, out)
    if rc == "timeout":
        print("simulation time-out")
    if os.path.exists(lpath):
        errs, notes = check(lpath, runs, cfg, args.case)
        for n in notes:
            print(n)
        for e in errs[:40]:
            print("mismatch: " + e)
        ok = ok and not errs
    else:
        ok = False
    print(f"TEST {'PASSED' if ok else 'FAILED'} {name}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
