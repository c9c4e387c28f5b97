#!/usr/bin/env python3
"""Case generator of the lsn_idp unit tests.

Written from the IDP manager page, the interfaces page (section
lsn_idp), the stream-format page and the descriptor page, not from the RTL.
A case (tests/cases/idp/<name>.json) is a list of runs; each run is one
pass of one layer. For every run the generator writes into the output folder:

    run<i>_cfg.txt    "<key> <decimal>" lines: layer fields (as the sequencer
                      derives them) and bench knobs
    run<i>_lines.hex  the line-aligned pixel-memory layout, one 128-bit line a
                      line (word 0 in bits 15:0), in write order
    run<i>_pairs.txt  "<row> <group> <first line> <lines>" per (row, group)
    run<i>_exp.txt    per column of the bus, in bus order: "B <stripe> <x>
                      <eos> <n>" then n lines "<r> <chan> <value> <pair> <line>"
                      (pair index and line index of the pixel's value word)
    run<i>_keep.txt   "<keep_row> <stripe_bot_row>" per stripe, consecutive
                      repeats removed
    case.txt          "nruns <n>"

A layer with "int8": 1 is an INT8 layer (stream format page, section INT8
streams; IDP manager page, INT8 values): int8 pixels, rows built with byte
lists, expected values the sign-extended bytes. The compressed rows are built
here and compared with the encoder of tests/cases/lsn_case.py (INT16) or
dv/model/stream_ref.py (INT8); the expected pixels are compared with
dv/model/idp_ref.py as a second opinion (a disagreement is printed with
"XCHECK MISMATCH" and does not change the expectation).
"""
import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "tests", "cases"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import lsn_case  # noqa: E402

PM_LINES = {"fc": 32768, "dm": 4096}

# bench knobs and their defaults (the SV bench reads every one)
KNOBS = dict(
    rdy_pct=75,        # px_ready high, percent of cycles
    rdy_burst=0,       # >0: px_ready keeps its value 1..rdy_burst cycles
    gnt_pct=70,        # a pending pixel-memory request is granted, percent
    ue_line=-1,        # global line index answered with pm_rd_ue (-1: none)
    trk_rdy_pct=80,    # trk_rd_ready high, percent
    trk_lat_max=5,     # trk answer latency 2..trk_lat_max cycles
    trk_flush_drop=0,  # 1: trk drops answers still due at flush
    wr_mode=0,         # 0 writer runs during the pass, 1 map written before
                       # (position H), 2 resident (resident input high)
    wr_min=0,          # idle cycles before each line write, min..max
    wr_max=2,
    wr_zero_pos=0,     # preload modes: position (0, 0, 0) after the preload
    wr_stale=5,        # cycles the old writer position stays after pass_start
    keep_mem=0,        # 1: the pass reuses the pixel memory of the run before
    abort=0,           # 0 none, 1 flush, 2 reset, 3 UE then flush
    abort_s=0,         # abort after the marker of column abort_x of stripe abort_s;
    abort_x=0,         # abort_s < 0: abort_x cycles after pass_start
    post_gap=32,       # cycles from flush to the next pass (at least idle)
    abort_dly=3,       # cycles from that marker (or the UE answer) to the abort
    measure=0,         # 1: print the bus rate and check it against rate_min
    rate_min_x1000=0,  # pixels per 1000 cycles required when measure is set
    rate_cmp=0,        # 1: the run may take no more cycles (pass_start to last eos) than
                       # the measured run before it (the same layer in INT16 mode)
    exp_zero_skip=0,   # 1: zero_skip must pulse during the pass
    exp_stall=0,       # 1: stall_input must be raised during the pass
)


def ceil_div(a, b):
    return -(-a // b)


def derive(L):
    """Layer fields as the sequencer derives them (descriptor page)."""
    h, w, nin, cpg = L["h"], L["w"], L["nin"], L["cpg"]
    kh, kw = L["kh"], L["kw"]
    pt, pb, pl, pr = L["pads"]
    pool, poolc = int(L.get("pool", 0)), int(L.get("pool_ceil", 0))
    assert 1 <= kh <= 7 and 1 <= kw <= 7
    assert all(0 <= p < k for p, k in ((pt, kh), (pb, kh), (pl, kw), (pr, kw)))
    assert 1 <= h <= 512 and 1 <= w <= 512 and 1 <= nin <= 1024 and 1 <= cpg <= 128
    ngrp = ceil_div(nin, cpg)
    assert ngrp <= 8
    cpgl = nin - (ngrp - 1) * cpg
    hcv = h + pt + pb - kh + 1
    wcv = w + pl + pr - kw + 1
    assert hcv >= 1 and wcv >= 1
    if pool:
        assert poolc or (hcv >= 2 and wcv >= 2)
        ho = ceil_div(hcv, 2) if poolc else hcv // 2
        wo = ceil_div(wcv, 2) if poolc else wcv // 2
    else:
        ho, wo = hcv, wcv
    f = dict(h_m1=h - 1, w_m1=w - 1, nin_m1=nin - 1, cpg_m1=cpg - 1, ngrp_m1=ngrp - 1,
             cpgl_m1=cpgl - 1, kh_m1=kh - 1, kw_m1=kw - 1, padt=pt, padb=pb, padl=pl,
             padr=pr, pool=pool, poolc=poolc, hcv_m1=hcv - 1, wcv_m1=wcv - 1,
             ho_m1=ho - 1, wo_m1=wo - 1, nstr_m1=ho - 1, khkw=kh * kw,
             segf=ceil_div(cpg * w, 16), segl=ceil_div(cpgl * w, 16),
             int8=int(L.get("int8", 0)))
    return f, ngrp, cpgl, ho


def make_map(L, rng):
    h, w, n = L["h"], L["w"], L["nin"]
    dens = L.get("density", 0.5)
    if L.get("int8", 0) or L.get("byte_values", 0):
        # INT8 (or an INT16 layer with byte values, to compare with INT8): bytes, a third of them negative extremes or -1 (sign extension)
        vals = rng.integers(-128, 128, size=(h, w, n), dtype=np.int64)
        ext = rng.random((h, w, n))
        vals = np.where(ext < 0.1, -128, np.where(ext < 0.2, -1, np.where(ext < 0.3, 127,
                                                                         vals)))
        vals[vals == 0] = 0x55
    else:
        vals = rng.integers(-32768, 32768, size=(h, w, n), dtype=np.int64)
        vals[vals == 0] = 0x7FFF
    keep = rng.random((h, w, n)) < dens
    m = np.where(keep, vals, 0).astype(np.int16)
    for y in L.get("zero_rows", []):
        m[y] = 0
    # all-zero segments: clear whole 16-pixel runs of each group's rows
    pz = L.get("zero_seg_p", 0.0)
    if pz > 0:
        cpg = L["cpg"]
        for g in range(ceil_div(n, cpg)):
            lo, hi = g * cpg, min(n, (g + 1) * cpg)
            for y in range(h):
                flat = m[y, :, lo:hi].reshape(-1).copy()
                for s in range(ceil_div(flat.size, 16)):
                    if rng.random() < pz:
                        flat[16 * s:16 * s + 16] = 0
                m[y, :, lo:hi] = flat.reshape(w, hi - lo)
    if L.get("all_zero", False):
        m[:] = 0
    return m


def encode_pair_i8(row):
    """INT8 row: per segment the mask, then its bytes two per word (low byte
    first, a zero pad byte after an odd count). Returns (words, {i: word idx})."""
    words, where = [], {}
    for s in range(ceil_div(row.size, 16)):
        chunk = [int(v) for v in row[16 * s:16 * s + 16]]
        words.append(sum(1 << b for b, v in enumerate(chunk) if v != 0))
        j = 0
        for b, v in enumerate(chunk):
            if v != 0:
                if j % 2 == 0:
                    words.append(0)
                words[-1] |= (v & 0xFF) << (8 * (j % 2))
                where[16 * s + b] = len(words) - 1
                j += 1
    return words, where


def encode_pair(row, int8=False):
    """row: int16 pixels of one (row, group), i = x*N + c. Returns (words, {i: word idx})."""
    if int8:
        return encode_pair_i8(row)
    words, where = [], {}
    for s in range(ceil_div(row.size, 16)):
        chunk = row[16 * s:16 * s + 16]
        mask = 0
        for b, v in enumerate(chunk):
            if v != 0:
                mask |= 1 << b
        words.append(mask)
        for b, v in enumerate(chunk):
            if v != 0:
                where[16 * s + b] = len(words)
                words.append(int(v) & 0xFFFF)
    return words, where


def layout(m, cpg, int8=False):
    """Pairs in write order with their lines and the value-word line of every pixel."""
    h, w, n = m.shape
    ngrp = ceil_div(n, cpg)
    pairs, lines, vline = [], [], {}
    for y in range(h):
        for g in range(ngrp):
            lo, hi = g * cpg, min(n, (g + 1) * cpg)
            ng = hi - lo
            row = m[y, :, lo:hi].reshape(-1)
            words, where = encode_pair(row, int8)
            if int8:
                import stream_ref
                lead = stream_ref.encode_row_int8(row.astype(np.int8))
                src = "stream_ref"
            else:
                lead = lsn_case.encode_row(row)
                src = "lsn_case"
            if lead != words:
                raise SystemExit(f"encoder disagrees with {src} at row {y} group {g}")
            start = len(lines)
            nl = ceil_div(len(words), 8)
            for k in range(nl):
                lw = words[8 * k:8 * k + 8]
                lw = lw + [0] * (8 - len(lw))
                lines.append(lw)
            for i, wi in where.items():
                x, cl = divmod(i, ng)
                vline[(y, x, lo + cl)] = (len(pairs), start + wi // 8)
            pairs.append((y, g, start, nl))
    return pairs, lines, vline


def expected(m, f, vline):
    """Bus content per column from the spec: stripes, rows, columns 0..W-1+PAD_RIGHT."""
    h, w, n = m.shape
    kh, pt, pr, pool = f["kh_m1"] + 1, f["padt"], f["padr"], f["pool"]
    nstr = f["nstr_m1"] + 1
    nr = kh + 1 if pool else kh
    blocks, keep = [], []
    for s in range(nstr):
        first = (2 * s if pool else s) - pt
        kb = (max(first, 0), min(first + nr - 1, h - 1))
        if not keep or keep[-1] != kb:
            keep.append(kb)
        for x in range(w + pr):
            pix = []
            if x < w:
                for r in range(nr):
                    y = first + r
                    if 0 <= y < h:
                        for c in np.nonzero(m[y, x])[0].tolist():
                            p, ln = vline[(y, x, c)]
                            pix.append((r, c, int(m[y, x, c]) & 0xFFFF, p, ln))
            blocks.append((s, x, int(x == w + pr - 1), sorted(pix)))
    return blocks, keep


def xcheck(m, L, f, blocks):
    """Second opinion from dv/model/idp_ref.py; prints disagreements."""
    try:
        import idp_ref
    except Exception as e:  # the model is missing: say so, keep the expectation
        print(f"XCHECK MISMATCH idp_ref not importable: {e}")
        return False
    pt, pb, pl, pr = L["pads"]
    ref = idp_ref.idp_ref(m, L["cpg"], L["kh"], pt, pb, pr, bool(f["pool"]),
                          bool(f["poolc"]), int8=bool(f["int8"]))
    mine_pix = sorted((s, x, r, c, v if v < 0x8000 else v - 0x10000)
                      for s, x, _, pix in blocks for r, c, v, _, _ in pix)
    mine_mk = [(s, x, bool(e)) for s, x, e, _ in blocks]
    ok = True
    if ref.nstr != f["nstr_m1"] + 1:
        print(f"XCHECK MISMATCH stripes: mine {f['nstr_m1'] + 1} idp_ref {ref.nstr}")
        ok = False
    if [(s, x, bool(e)) for s, x, e in ref.markers] != mine_mk:
        print("XCHECK MISMATCH column markers differ")
        ok = False
    if sorted(ref.pixels) != mine_pix:
        print(f"XCHECK MISMATCH pixels differ: mine {len(mine_pix)} idp_ref {len(ref.pixels)}")
        ok = False
    if ok:
        print("xcheck with idp_ref: agree")
    return ok


def random_layer(rng, cfg):
    """A random legal layer of modest size."""
    while True:
        kh = int(rng.choice([1, 3, 5, 7]))
        kw = int(rng.choice([1, 3, 5, 7]))
        pads = [int(rng.integers(0, kh)), int(rng.integers(0, kh)),
                int(rng.integers(0, kw)), int(rng.integers(0, kw))]
        pool = int(rng.random() < 0.4)
        poolc = int(pool and rng.random() < 0.5)
        h = int(rng.integers(1, 11))
        w = int(rng.integers(1, 21))
        nin = int(rng.choice([int(rng.integers(1, 16)), int(rng.integers(16, 140)),
                              int(rng.integers(100, 300))]))
        cpg = int(rng.choice([min(nin, 128), int(rng.integers(max(1, ceil_div(nin, 8)),
                                                              min(nin, 128) + 1))]))
        L = dict(h=h, w=w, nin=nin, cpg=cpg, kh=kh, kw=kw, pads=pads, pool=pool,
                 pool_ceil=poolc, density=float(rng.choice([0.05, 0.3, 0.5, 0.9, 1.0])),
                 zero_seg_p=float(rng.choice([0.0, 0.3])))
        try:
            derive(L)
        except AssertionError:
            continue
        return L


def gen(case, cfg, outdir, seed):
    rng = np.random.default_rng(seed)
    os.makedirs(outdir, exist_ok=True)
    runs = case["runs"]
    prev = None
    xok = True
    for i, run in enumerate(runs):
        if run.get("layer") in ("random", "random8"):
            L = random_layer(rng, cfg)
            if run["layer"] == "random8":
                L["int8"] = 1
            run = dict(run)
            run.setdefault("rdy_pct", int(rng.choice([30, 75, 100])))
            run.setdefault("gnt_pct", int(rng.choice([30, 70, 100])))
            run.setdefault("wr_mode", int(rng.choice([0, 0, 1, 2])))
            run.setdefault("wr_max", int(rng.choice([0, 2, 6])))
            run.setdefault("trk_lat_max", int(rng.choice([2, 5, 9, 14])))
            run.setdefault("trk_rdy_pct", int(rng.choice([20, 80, 100])))
            run.setdefault("rdy_burst", int(rng.choice([0, 0, 8, 30])))
            run.setdefault("wr_stale", int(rng.integers(0, 14)))
        elif run.get("layer") == "same":
            L = prev[0]
        else:
            L = run["layer"]
        if run.get("abort") == "random":
            # a random abort (flush, reset or UE then flush) at a random point
            run = dict(run)
            f0, _, _, ho0 = derive(L)
            kind = int(rng.choice([1, 1, 2, 3]))
            run["abort"] = kind
            if kind == 3:
                m0 = make_map(L, rng)
                pairs0, lines0, vline0 = layout(m0, L["cpg"], bool(L.get("int8", 0)))
                prev = (L, m0, pairs0, lines0, vline0)
                run["ue_line"] = int(rng.integers(0, len(lines0)))
                run["abort_dly"] = int(rng.integers(0, 40))
                run["_map"] = True
            elif rng.random() < 0.25:
                run["abort_s"] = -1
                run["abort_x"] = int(rng.integers(0, 60))
            else:
                run["abort_s"] = int(rng.integers(0, ho0))
                run["abort_x"] = int(rng.integers(0, L["w"] + L["pads"][3]))
                run["abort_dly"] = int(rng.integers(0, 8))
            run.setdefault("trk_flush_drop", int(rng.integers(0, 2)))
        knobs = dict(KNOBS)
        for k in run:
            if k in knobs:
                knobs[k] = int(run[k])
            elif k not in ("layer", "_map", "map_from_prev"):
                raise SystemExit(f"unknown knob {k}")
        f, ngrp, cpgl, ho = derive(L)
        if (run.get("layer") == "same" and knobs["keep_mem"]) or run.get("_map"):
            m, pairs, lines, vline = prev[1:]
        elif run.get("map_from_prev"):
            # the map of the run before, laid out in this run's mode
            m = prev[1]
            pairs, lines, vline = layout(m, L["cpg"], bool(L.get("int8", 0)))
        else:
            m = make_map(L, rng)
            pairs, lines, vline = layout(m, L["cpg"], bool(L.get("int8", 0)))
        prev = (L, m, pairs, lines, vline)
        if knobs["wr_mode"] != 0 or knobs["keep_mem"]:
            assert len(lines) < PM_LINES[cfg], "a preloaded map must fit the ring"
        blocks, keep = expected(m, f, vline)
        xok &= xcheck(m, L, f, blocks)
        npix = sum(len(b[3]) for b in blocks)
        ncols = len(blocks)
        budget = 4000 + 16 * npix + 40 * ncols + 40 * len(pairs) + \
            len(lines) * (knobs["wr_max"] + 2) * 2
        desc = ", ".join(f"{k}={v}" for k, v in L.items())
        print(f"run {i}: {desc}; groups {ngrp}, stripes {ho}, {len(pairs)} pairs, "
              f"{len(lines)} lines, {npix} pixels, {ncols} columns; knobs {run}")
        with open(os.path.join(outdir, f"run{i}_cfg.txt"), "w") as fh:
            for k, v in f.items():
                fh.write(f"{k} {v}\n")
            for k, v in knobs.items():
                fh.write(f"{k} {v}\n")
            fh.write(f"npairs {len(pairs)}\nnlines {len(lines)}\nnblocks {ncols}\n")
            fh.write(f"npix {npix}\nnkeep {len(keep)}\nmax_cycles {budget}\n")
            fh.write(f"pm_lines {PM_LINES[cfg]}\n")
            ue_pair = -1
            for pi, (_, _, st, nl) in enumerate(pairs):
                if st <= knobs["ue_line"] < st + nl:
                    ue_pair = pi
            if knobs["ue_line"] >= 0:
                assert ue_pair >= 0, "ue_line outside the map"
            fh.write(f"ue_pair {ue_pair}\n")
        with open(os.path.join(outdir, f"run{i}_lines.hex"), "w") as fh:
            for lw in lines:
                fh.write("".join(f"{v:04x}" for v in reversed(lw)) + "\n")
        with open(os.path.join(outdir, f"run{i}_pairs.txt"), "w") as fh:
            for y, g, st, nl in pairs:
                fh.write(f"{y} {g} {st} {nl}\n")
        with open(os.path.join(outdir, f"run{i}_exp.txt"), "w") as fh:
            for s, x, eos, pix in blocks:
                fh.write(f"B {s} {x} {eos} {len(pix)}\n")
                for r, c, v, p, ln in pix:
                    fh.write(f"{r} {c} {v} {p} {ln}\n")
        with open(os.path.join(outdir, f"run{i}_keep.txt"), "w") as fh:
            for k, b in keep:
                fh.write(f"{k} {b}\n")
    with open(os.path.join(outdir, "case.txt"), "w") as fh:
        fh.write(f"nruns {len(runs)}\n")
    return xok


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--case", required=True)
    ap.add_argument("--config", choices=["fc", "dm"], required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=None)
    args = ap.parse_args()
    with open(os.path.join(ROOT, "tests", "cases", "idp",
                           args.case + ".json")) as fh:
        case = json.load(fh)
    seed = args.seed if args.seed is not None else case.get("seed", 1)
    gen(case, args.config, args.out, seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
