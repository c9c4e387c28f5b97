#!/usr/bin/env python3
"""Case generator and model of the lsn_unpack unit tests.

Written from the stream-format page (compressed rows, groups, memory layout,
pixel-memory layout) and the unpacker page (chunks of a beat, row ends,
second lines, free space, overflow and format-error addresses), not from the
RTL. Stream words come from the encoder of tests/cases/lsn_case.py (INT16) or
from encode_row_i8 below (INT8 streams: the stream-format page, section INT8
streams); the line layout, row starts, chunk model and error addresses are
computed here. The unit's Python reference dv/model/stream_ref.py is run as a
second opinion on every map: any disagreement is printed and fails the
generation.

    gen_unpack.py --case <name> --config fc|dm --out <folder> [--seed N]

Writes <out>/case.txt, read by tb_unpack.sv (token format in write_case()).
"""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "tests", "cases"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import lsn_case  # noqa: E402  (lead's encoder)
import stream_ref  # noqa: E402  (the unit's Python reference, second opinion only)

CFG = {"fc": dict(bw=8, lines=32768), "dm": dict(bw=4, lines=4096)}
LINE_WORDS = 8
WQ_DEPTH = 4  # unpacker page: line write queue, default depth

# abort kinds, expectation kinds, tail modes (tb_unpack.sv uses the same numbers)
AB_NONE, AB_FLUSH, AB_RESET = 0, 1, 2
EX_OK, EX_FMT, EX_OVF = 0, 1, 2
TL_FIXED, TL_WINDOW = 0, 1


def ceil_div(a, b):
    return -(-a // b)


def encode_row_i8(row):
    """One INT8 row (pixels i = x*N + c) as words: per segment the mask, then
    its non-zero bytes two per word, low byte first, a zero pad byte when the
    count is odd."""
    words = []
    for s in range(ceil_div(len(row), 16)):
        chunk = [int(v) for v in row[16 * s:16 * s + 16]]
        mask = sum(1 << b for b, v in enumerate(chunk) if v != 0)
        vals = [v & 0xFF for v in chunk if v != 0]
        words.append(mask)
        for j in range(0, len(vals), 2):
            hi = vals[j + 1] if j + 1 < len(vals) else 0
            words.append(vals[j] | hi << 8)
    return words


def seg_len(word, int8):
    """Words of a segment, its own word included."""
    k = bin(word).count("1")
    return 1 + (ceil_div(k, 2) if int8 else k)


# ----------------------------------------------------------------------------- model
class Map:
    """One input map split into group streams and its pixel-memory layout."""

    def __init__(self, fmap, cpg, bw, lines, int8=False):
        self.fmap = fmap
        self.int8 = int8
        self.h, self.w, self.nin = fmap.shape
        self.cpg = cpg
        self.bw = bw
        self.ring = lines
        self.ngrp = ceil_div(self.nin, cpg)
        self.cpgl = self.nin - (self.ngrp - 1) * cpg
        self.segf = ceil_div(cpg * self.w, 16)
        self.segl = ceil_div(self.cpgl * self.w, 16)
        self.streams = []
        self.rows = []  # per group: list of (start word, end word) of each row
        for g in range(self.ngrp):
            n = cpg if g < self.ngrp - 1 else self.cpgl
            part = fmap[:, :, g * cpg:g * cpg + n]
            words, bounds = [], []
            for y in range(self.h):
                s = len(words)
                flat = part[y].reshape(self.w * n)
                words.extend(encode_row_i8(flat) if int8 else lsn_case.encode_row(flat))
                bounds.append((s, len(words)))
            self.streams.append(words)
            self.rows.append(bounds)
        # pair order: row 0 group 0, row 0 group 1, ...; each pair line-aligned
        self.pairs = []  # (row, grp, start seq, nlines)
        self.lines = []  # (seq, 128-bit int)
        seq = 0
        for y in range(self.h):
            for g in range(self.ngrp):
                s, e = self.rows[g][y]
                wds = self.streams[g][s:e]
                nl = ceil_div(len(wds), LINE_WORDS)
                self.pairs.append((y, g, seq, nl))
                wds = wds + [0] * (nl * LINE_WORDS - len(wds))
                for k in range(nl):
                    v = 0
                    for j, x in enumerate(wds[k * LINE_WORDS:(k + 1) * LINE_WORDS]):
                        v |= (x & 0xFFFF) << (16 * j)
                    self.lines.append((seq, v))
                    seq += 1
        self.total = seq

    def pad_mask(self, g):
        n = self.cpg if g < self.ngrp - 1 else self.cpgl
        valid = n * self.w - 16 * (ceil_div(n * self.w, 16) - 1)
        return (0xFFFF << valid) & 0xFFFF

    def min_stride(self):
        return max(ceil_div(2 * len(s), 16) * 16 for s in self.streams)

    def pair_index(self, y, g):
        return y * self.ngrp + g

    def line_owner(self, seq):
        """(pair index, line index in the pair) of line seq."""
        for i, (_, _, s, n) in enumerate(self.pairs):
            if s <= seq < s + n:
                return i, seq - s
        raise ValueError(seq)

    def blocked_chunk_word(self, seq):
        """Stream word (group, index) starting the chunk that queues line seq.

        A chunk is the part of one beat that belongs to one row. The line is
        queued by the chunk holding its last word (for a row's last line, the
        row's last word).
        """
        p, k = self.line_owner(seq)
        y, g, _, _ = self.pairs[p]
        s, e = self.rows[g][y]
        last = min(e - 1, s + LINE_WORDS * (k + 1) - 1)
        return g, max(s, (last // self.bw) * self.bw)

    def rate_bound(self):
        """Cycles the unpacker page allows for group 0 of a one-group map."""
        assert self.ngrp == 1
        rows = self.rows[0]
        nbeats = ceil_div(rows[-1][1], self.bw)
        mid = sum(1 for (_, e) in rows[:-1] if e % self.bw != 0)
        second = 0
        for (s, e) in rows:
            c0 = max(s, ((e - 1) // self.bw) * self.bw)
            fill = (c0 - s) % LINE_WORDS
            if fill + (e - c0) > LINE_WORDS:
                second += 1
        return nbeats, mid, second

    def last_beat(self, g):
        return (self.rows[g][-1][1] - 1) // self.bw

    def second_opinion(self):
        """Compare with dv/model/stream_ref.py; returns a list of differences."""
        diffs = []
        ref = stream_ref.encode_groups(self.fmap, self.cpg, int8=self.int8)
        for g in range(self.ngrp):
            if [int(x) for x in ref[g]] != self.streams[g]:
                diffs.append(f"group {g} stream differs from stream_ref.encode_groups")
        pm = stream_ref.pm_image(ref, self.h, self.w, self.nin, self.cpg, self.ring,
                                 int8=self.int8)
        if len(pm.writes) != self.total:
            diffs.append(f"stream_ref writes {len(pm.writes)} lines, model {self.total}")
        for (seq, v), wr in zip(self.lines, pm.writes):
            if wr[0] != seq % self.ring or stream_ref.line_int(wr[1]) != v:
                diffs.append(f"line {seq} differs from stream_ref.pm_image")
                break
        for (y, g, s, _) in self.pairs:
            if pm.starts.get((y, g)) != s % self.ring:
                diffs.append(f"start of ({y},{g}) differs from stream_ref.pm_image")
                break
        if self.int8:
            back = stream_ref.decode_groups(ref, self.h, self.w, self.nin, self.cpg, int8=True)
            if not np.array_equal(back, self.fmap):
                diffs.append("stream_ref.decode_groups does not give the map back")
            return diffs
        back, used = lsn_case.decode_map(
            np.array(self.streams[0], dtype=np.int64), self.h, self.w,
            self.cpg if self.ngrp > 1 else self.cpgl)
        if used != len(self.streams[0]):
            diffs.append("lsn_case.decode_map length differs")
        return diffs


def rand_map(rng, h, w, nin, density, zero_rows=0.0, zero_segs=False, int8=False):
    lim = 128 if int8 else 32768
    dt = np.int8 if int8 else np.int16
    vals = rng.integers(-lim, lim, size=(h, w, nin))
    if int8:
        # the extremes and the sign bit of the low byte often
        ext = rng.random((h, w, nin))
        vals = np.where(ext < 0.1, -128, np.where(ext < 0.2, 127, vals))
    vals = np.where(vals == 0, 1, vals).astype(dt)
    keep = rng.random((h, w, nin)) < density
    m = np.where(keep, vals, 0).astype(dt)
    for y in range(h):
        if rng.random() < zero_rows:
            m[y] = 0
    if zero_segs:
        flat = m.reshape(h, w * nin)
        for y in range(h):
            for s in range(ceil_div(w * nin, 16)):
                if rng.random() < 0.3:
                    flat[y, 16 * s:16 * s + 16] = 0
        m = flat.reshape(h, w, nin)
    return m


# ----------------------------------------------------------------------------- pass record
class Pass:
    def __init__(self, mp, rng, stride=None, extra=None):
        self.mp = mp
        self.base = (int(rng.integers(0, 1 << 36)) << 4) & ((1 << 40) - 1)
        if stride is None:
            stride = mp.min_stride() + 16 * int(rng.integers(0, 3) if extra is None else extra)
        self.stride = stride
        self.streams = [list(s) for s in mp.streams]  # possibly corrupted copy
        self.expect = (EX_OK, 0, mp.total)
        self.abort = (AB_NONE, 0)
        self.tail = (TL_FIXED, 0, 0, 0, 0, 0)
        self.pv, self.pg = 70, 70
        self.bound = 0
        self.resid = 0
        self.need_stall = 0

    def region_beats(self, g):
        nwords = self.stride // 2
        wds = self.streams[g][:nwords]
        wds = wds + [0] * (nwords - len(wds))
        bw = self.mp.bw
        out = []
        for k in range(nwords // bw):
            v = 0
            for j, x in enumerate(wds[k * bw:(k + 1) * bw]):
                v |= (x & 0xFFFF) << (16 * j)
            out.append(v)
        return out


def write_case(path, passes, bw, name):
    """Token file: 'bw <BW>', then per pass 'pass' ... 'endpass', then 'end'."""
    hexw = bw * 4
    with open(path, "w") as fh:
        fh.write(f"bw {bw}\n")
        for ps in passes:
            mp = ps.mp
            fh.write("pass\n")
            fh.write(f"cfg {mp.h} {mp.w} {mp.nin} {mp.cpg} {mp.ngrp} {mp.cpgl} "
                     f"{mp.segf} {mp.segl} {int(mp.int8)}\n")
            fh.write(f"base {ps.base:010x} {ps.stride:08x}\n")
            for g in range(mp.ngrp):
                bts = ps.region_beats(g)
                fh.write(f"grp {g} {len(bts)} {mp.last_beat(g)}\n")
                for b in bts:
                    fh.write(f"{b:0{hexw}x}\n")
            fh.write(f"wr {mp.total}\n")
            for seq, v in mp.lines:
                fh.write(f"{seq} {v:032x}\n")
            fh.write(f"pair {len(mp.pairs)}\n")
            for (y, g, s, n) in mp.pairs:
                fh.write(f"{y} {g} {s} {n}\n")
            fh.write(f"expect {ps.expect[0]} {ps.expect[1]:010x} {ps.expect[2]}\n")
            fh.write(f"abort {ps.abort[0]} {ps.abort[1]}\n")
            fh.write("tail " + " ".join(str(x) for x in ps.tail) + "\n")
            fh.write(f"rate {ps.pv} {ps.pg} {ps.bound} {ps.resid} {ps.need_stall}\n")
            fh.write("endpass\n")
        fh.write("end\n")
    print(f"{name}: {len(passes)} pass(es) written to {path}")


# ----------------------------------------------------------------------------- cases
def window_rows(mp, margin=2):
    """Largest R such that every R+1 consecutive rows fit the ring."""
    per_row = [sum(n for (y, _, _, n) in mp.pairs if y == r) for r in range(mp.h)]
    best = 0
    for r in range(mp.h):
        ok = all(sum(per_row[y:y + r + 1]) <= mp.ring - margin for y in range(mp.h - r))
        if not ok:
            break
        best = r
    return best, per_row


def rand_shape(rng, big=False):
    h = int(rng.integers(1, 12 if not big else 24))
    w = int(rng.choice([1, 2, 3, 5, 8, 13, 16, 31]))
    nin = int(rng.integers(1, 80))
    ngrp = int(rng.integers(1, 9))
    cpg = max(1, ceil_div(nin, ngrp))
    while ceil_div(nin, cpg) > 8:
        cpg += 1
    cpg = min(cpg, 128)
    return h, w, nin, cpg


def case_rand(rng, c, npass=4, int8=False):
    out = []
    for _ in range(npass):
        h, w, nin, cpg = rand_shape(rng)
        dens = float(rng.choice([0.0, 0.05, 0.3, 0.6, 0.9, 1.0]))
        mp = Map(rand_map(rng, h, w, nin, dens, zero_rows=0.2, zero_segs=True, int8=int8), cpg,
                 c["bw"], c["lines"], int8)
        ps = Pass(mp, rng)
        ps.pv = int(rng.choice([30, 70, 100]))
        ps.pg = int(rng.choice([30, 70, 100]))
        ps.resid = 1
        out.append(ps)
    return out


def case_shapes(rng, c, shapes, dens, int8=False):
    out = []
    for (h, w, nin, cpg) in shapes:
        for d in dens:
            mp = Map(rand_map(rng, h, w, nin, d, int8=int8), cpg, c["bw"], c["lines"], int8)
            ps = Pass(mp, rng)
            ps.pv, ps.pg = int(rng.choice([40, 100])), int(rng.choice([40, 100]))
            out.append(ps)
    return out


def case_zero(rng, c, int8=False):
    out = []
    dt = np.int8 if int8 else np.int16
    for (h, w, nin, cpg) in [(4, 7, 3, 3), (3, 16, 20, 8), (5, 1, 1, 1), (2, 9, 40, 5)]:
        mp = Map(np.zeros((h, w, nin), dtype=dt), cpg, c["bw"], c["lines"], int8)
        out.append(Pass(mp, rng))
    m = rand_map(rng, 6, 12, 10, 0.5, zero_segs=True, int8=int8)
    m[1] = 0
    m[4] = 0
    out.append(Pass(Map(m, 4, c["bw"], c["lines"], int8), rng))
    return out


def case_pad(rng, c, int8=False):
    """A set padding bit in the last segment of one row of one group."""
    out = []
    for (h, w, nin, cpg) in [(5, 5, 4, 4), (6, 3, 13, 5), (4, 7, 9, 3), (3, 1, 3, 3)]:
        mp = Map(rand_map(rng, h, w, nin, 0.5, int8=int8), cpg, c["bw"], c["lines"], int8)
        cands = [g for g in range(mp.ngrp) if mp.pad_mask(g)]
        g = int(rng.choice(cands))
        y = int(rng.integers(0, h))
        ps = Pass(mp, rng, extra=2)
        s, e = mp.rows[g][y]
        # index of the last segment of the row: walk the segments
        nseg = mp.segf if g < mp.ngrp - 1 else mp.segl
        i = s
        for _ in range(nseg - 1):
            i += seg_len(ps.streams[g][i], int8)
        mask = mp.pad_mask(g)
        bits = [b for b in range(16) if mask >> b & 1]
        ps.streams[g][i] |= 1 << int(rng.choice(bits))
        p = mp.pair_index(y, g)
        first_bad = mp.pairs[p][2] + (i - s) // LINE_WORDS
        ps.expect = (EX_FMT, ps.base + g * ps.stride + 2 * i, first_bad)
        out.append(ps)
        # then a clean pass must run
        out.append(Pass(Map(rand_map(rng, 3, 4, 6, 0.5, int8=int8), 3, c["bw"], c["lines"],
                            int8), rng))
    return out


def odd_segments(mp, g):
    """(row, stream index of the segment, index of its last list word) of every
    segment of group g with an odd count (its last word holds a pad byte)."""
    out = []
    words = mp.streams[g]
    n = mp.cpg if g < mp.ngrp - 1 else mp.cpgl
    nseg = ceil_div(n * mp.w, 16)
    for y, (s, e) in enumerate(mp.rows[g]):
        i = s
        for _ in range(nseg):
            k = bin(words[i]).count("1")
            if k % 2:
                out.append((y, i, i + ceil_div(k, 2)))
            i += seg_len(words[i], True)
        assert i == e
    return out


def case_padbyte(rng, c):
    """INT8: a non-zero pad byte (the high byte of an odd-count segment's last
    list word); error address = that word's address + 1. Shapes give the pad
    word at every position of a beat and in the beat after its segment; one
    case puts it in the last segment of a row, one in a segment with 15 values
    (a list of 8 words). Every error pass is followed by a clean INT8 pass."""
    out = []
    shapes = [(5, 5, 4, 4), (6, 3, 13, 5), (4, 7, 9, 3), (3, 1, 3, 3), (4, 16, 16, 16),
              (3, 9, 40, 8), (6, 2, 8, 8), (5, 13, 24, 24)]
    for idx, (h, w, nin, cpg) in enumerate(shapes):
        dens = [0.5, 0.5, 0.5, 0.7, 0.95, 0.5, 0.4, 0.8][idx]
        mp = Map(rand_map(rng, h, w, nin, dens, int8=True), cpg, c["bw"], c["lines"], True)
        cands = [(g, y, si, li) for g in range(mp.ngrp) for (y, si, li) in odd_segments(mp, g)]
        if idx == 3:
            # the last segment of a row
            cands = [t for t in cands if t[3] == mp.rows[t[0]][t[1]][1] - 1] or cands
        if idx == 4:
            cands = [t for t in cands if t[3] - t[2] == 8] or cands
        assert cands, "no odd-count segment in the map"
        g, y, si, li = cands[int(rng.integers(0, len(cands)))]
        ps = Pass(mp, rng, extra=1)
        ps.streams[g][li] |= int(rng.integers(1, 256)) << 8
        s0 = mp.rows[g][y][0]
        p = mp.pair_index(y, g)
        first_bad = mp.pairs[p][2] + (li - s0) // LINE_WORDS
        ps.expect = (EX_FMT, ps.base + g * ps.stride + 2 * li + 1, first_bad)
        ps.pv, ps.pg = int(rng.choice([50, 100])), int(rng.choice([50, 100]))
        print(f"pad byte: group {g} row {y}, segment word {si}, pad word {li} "
              f"(beat word {li % c['bw']}, {'same' if li // c['bw'] == si // c['bw'] else 'next'}"
              f" beat)")
        # the model of the stream-format page finds the same error
        try:
            stream_ref.row_lengths(ps.streams[g], h, w, mp.cpg if g < mp.ngrp - 1 else mp.cpgl,
                                   g, int8=True)
            raise SystemExit("MODEL DISAGREEMENT stream_ref misses the pad byte")
        except stream_ref.FormatError as e:
            if e.kind != "pad_byte" or e.byte_addr(ps.base, ps.stride) != ps.expect[1]:
                raise SystemExit(f"MODEL DISAGREEMENT stream_ref: {e}")
        out.append(ps)
        out.append(Pass(Map(rand_map(rng, 3, 4, 6, 0.5, int8=True), 3, c["bw"], c["lines"],
                            True), rng))
    return out


def case_counts(rng, c):
    """INT8: every segment count 0..16 (odd and even) in one map: rows of a 16-channel
    one-column group, row y with (y mod 17) values, and a map mixing full and
    odd segments over two groups."""
    out = []
    h = 34
    m = np.zeros((h, 1, 16), dtype=np.int8)
    for y in range(h):
        k = y % 17
        idx = rng.choice(16, size=k, replace=False)
        m[y, 0, idx] = np.where(rng.random(k) < 0.5, -128, rng.integers(1, 128, size=k))
    ps = Pass(Map(m, 16, c["bw"], c["lines"], True), rng)
    ps.pv, ps.pg = 100, 100
    out.append(ps)
    m2 = np.zeros((6, 3, 32), dtype=np.int8)
    for y in range(6):
        for x in range(3):
            for g in range(2):
                k = int(rng.integers(0, 17))
                idx = rng.choice(16, size=k, replace=False)
                m2[y, x, 16 * g + idx] = rng.integers(-128, 128, size=k) | 1
    ps = Pass(Map(m2, 16, c["bw"], c["lines"], True), rng)
    ps.pv, ps.pg = 60, 60
    out.append(ps)
    return out


def case_mixed(rng, c):
    """INT16 and INT8 passes alternating: the mode is taken at each pass start."""
    out = []
    for k in range(6):
        i8 = k % 2 == 1
        h, w, nin, cpg = rand_shape(rng)
        mp = Map(rand_map(rng, h, w, nin, 0.6, zero_segs=True, int8=i8), cpg, c["bw"],
                 c["lines"], i8)
        ps = Pass(mp, rng)
        ps.pv, ps.pg = 70, 70
        out.append(ps)
    return out


def stride_error(mp, ps):
    """First pair (in pair order) that needs a word past its group's region."""
    nwords = ps.stride // 2
    best = None
    for g in range(mp.ngrp):
        for y, (s, e) in enumerate(mp.rows[g]):
            if e > nwords:
                p = mp.pair_index(y, g)
                if best is None or p < best[0]:
                    best = (p, g, y, s)
                break
    return best


def case_stride(rng, c, int8=False):
    """Regions shorter than the stream: inside a row (read past stride)."""
    out = []
    for (h, w, nin, cpg) in [(6, 9, 8, 8), (5, 6, 12, 4), (8, 3, 5, 5), (4, 17, 30, 10)]:
        mp = Map(rand_map(rng, h, w, nin, 0.7, int8=int8), cpg, c["bw"], c["lines"], int8)
        for _ in range(100):
            stride = 16 * int(rng.integers(1, ceil_div(mp.min_stride(), 16)))
            ps = Pass(mp, rng, stride=stride)
            err = stride_error(mp, ps)
            if err and mp.rows[err[1]][err[2]][0] < stride // 2:
                break
        p, g, y, s = err
        nwords = stride // 2
        ps.expect = (EX_FMT, ps.base + (g + 1) * stride,
                     mp.pairs[p][2] + (nwords - s) // LINE_WORDS)
        out.append(ps)
        out.append(Pass(Map(rand_map(rng, 2, 5, 3, 0.5, int8=int8), 3, c["bw"], c["lines"],
                            int8), rng))
    return out


def case_early(rng, c):
    """A region that ends exactly at a row end before H rows (map ends early)."""
    out = []
    for ngrp, tgt in [(1, 0), (3, 1), (2, 1)]:
        h, w, n = 6, 1, 16  # one segment per row: row length = 1 + non-zeros
        m = np.zeros((h, w, n * ngrp), dtype=np.int16)
        for g in range(ngrp):
            for y in range(h):
                k = int(rng.integers(0, 17 if g == tgt else 3))
                idx = rng.choice(16, size=k, replace=False)
                m[y, 0, g * n + idx] = rng.integers(1, 1000, size=k)
        # rows 0..2 of group tgt: 8 + 8 + 16 words, so row 2 ends at word 32
        for y, k in [(0, 7), (1, 7), (2, 15)]:
            m[y, 0, tgt * n:(tgt + 1) * n] = 0
            m[y, 0, tgt * n:tgt * n + k] = np.arange(1, k + 1)
        mp = Map(m, n, c["bw"], c["lines"])
        ps = Pass(mp, rng, stride=64)
        err = stride_error(mp, ps)
        p, g, y, s = err
        assert g == tgt and s == ps.stride // 2, "row end not at the region end"
        ps.expect = (EX_FMT, ps.base + (g + 1) * ps.stride, mp.pairs[p][2])
        out.append(ps)
        out.append(Pass(Map(rand_map(rng, 3, 3, 5, 0.6), 5, c["bw"], c["lines"]), rng))
    return out


def case_abort(rng, c, kind, int8=False):
    out = []
    for i in range(4):
        h, w, nin, cpg = rand_shape(rng, big=True)
        mp = Map(rand_map(rng, h, w, nin, 0.6, int8=int8), cpg, c["bw"], c["lines"], int8)
        ps = Pass(mp, rng)
        ps.pv, ps.pg = 80, 80
        ps.abort = (kind, int(rng.integers(3, max(4, mp.total))))
        out.append(ps)
        mp2 = Map(rand_map(rng, 5, 6, 11, 0.5, int8=int8), 4, c["bw"], c["lines"], int8)
        out.append(Pass(mp2, rng))
    return out


def big_map(rng, c, target_lines, density, int8=False):
    # INT8 rows hold about half the value words: 64 channels keep H within 512
    n = 64 if int8 else 16
    w = 32
    words_row = (w * n) // 16 + int(w * n * density / (2 if int8 else 1))
    h = ceil_div(target_lines * LINE_WORDS, words_row) + 2
    return rand_map(rng, h, w, n, density, int8=int8), n


def case_wrap(rng, c, slow, int8=False):
    m, cpg = big_map(rng, c, int(c["lines"] * (1.5 if not slow else 1.2)), 0.8, int8)
    mp = Map(m, cpg, c["bw"], c["lines"], int8)
    r, _ = window_rows(mp)
    ps = Pass(mp, rng)
    ps.pv, ps.pg = (90, 90) if not slow else (100, 100)
    if slow:
        ps.tail = (TL_WINDOW, r, 150, 400, 3, 60)
        ps.need_stall = 1
    else:
        ps.tail = (TL_WINDOW, r, 0, 30, 3, 3)
    assert mp.total > c["lines"]
    return [ps]


def case_ovf(rng, c, int8=False):
    m, cpg = big_map(rng, c, c["lines"] + 64, 0.9, int8)
    mp = Map(m, cpg, c["bw"], c["lines"], int8)
    ps = Pass(mp, rng)
    ps.pv, ps.pg = 100, 100
    blocked = mp.ring - 1  # tail 0: line ring-1 is never written
    g, wd = mp.blocked_chunk_word(blocked)
    ps.expect = (EX_OVF, ps.base + g * ps.stride + 2 * wd, blocked)
    ps.tail = (TL_FIXED, 0, 0, 0, 0, 0)
    nxt = Pass(Map(rand_map(rng, 4, 5, 7, 0.5, int8=int8), 7, c["bw"], c["lines"], int8), rng)
    return [ps, nxt]


def case_rate(rng, c, int8=False):
    out = []
    for (h, w, n) in [(8, 64, 32), (16, 40, 7)] + ([(12, 64, 31)] if int8 else []):
        mp = Map(rand_map(rng, h, w, n, 1.0, int8=int8), n, c["bw"], c["lines"], int8)
        ps = Pass(mp, rng)
        ps.pv, ps.pg = 100, 100
        nb, mid, sec = mp.rate_bound()
        ps.bound = nb + mid + sec + 2
        print(f"rate case {h}x{w}x{n}: {nb} beats, {mid} row ends inside a beat, "
              f"{sec} second lines: bound {ps.bound} cycles")
        out.append(ps)
    return out


CASES = {
    "rand": lambda r, c: case_rand(r, c),
    "small": lambda r, c: case_shapes(r, c, [(3, 1, 1, 1), (4, 1, 5, 5), (5, 1, 24, 3),
                                             (3, 2, 3, 3), (2, 3, 2, 1), (4, 1, 16, 16),
                                             (3, 1, 17, 17)], [0.0, 0.5, 1.0]),
    "wide": lambda r, c: case_shapes(r, c, [(3, 40, 16, 16), (2, 31, 20, 20),
                                            (3, 9, 128, 128), (2, 5, 100, 100)],
                                     [0.2, 1.0]),
    "groups": lambda r, c: case_shapes(r, c, [(4, 5, 8, 1), (3, 7, 29, 4), (3, 3, 22, 3),
                                              (2, 4, 60, 8), (3, 2, 15, 2)],
                                       [0.1, 0.7]),
    "zero": case_zero,
    "fmt_pad": case_pad,
    "fmt_stride": case_stride,
    "fmt_early": case_early,
    "flush": lambda r, c: case_abort(r, c, AB_FLUSH),
    "reset": lambda r, c: case_abort(r, c, AB_RESET),
    "wrap": lambda r, c: case_wrap(r, c, False),
    "stall": lambda r, c: case_wrap(r, c, True),
    "ovf": case_ovf,
    "rate": case_rate,
}
# the random streams of these cases are seeded by their index in this sorted
# list; INT8 cases (below) are seeded after them, so adding one leaves the
# INT16 cases' streams unchanged
SEED_ORDER = sorted(CASES)
CASES.update({
    "i8_rand": lambda r, c: case_rand(r, c, int8=True),
    "i8_small": lambda r, c: case_shapes(r, c, [(3, 1, 1, 1), (4, 1, 5, 5), (5, 1, 24, 3),
                                                (3, 2, 3, 3), (2, 3, 2, 1), (4, 1, 16, 16),
                                                (3, 1, 17, 17)], [0.0, 0.5, 1.0], int8=True),
    "i8_groups": lambda r, c: case_shapes(r, c, [(4, 5, 8, 1), (3, 7, 29, 4), (3, 3, 22, 3),
                                                 (2, 4, 60, 8), (3, 9, 128, 128),
                                                 (3, 2, 15, 2)], [0.1, 0.7], int8=True),
    "i8_counts": case_counts,
    "i8_zero": lambda r, c: case_zero(r, c, int8=True),
    "i8_fmt_pad": lambda r, c: case_pad(r, c, int8=True),
    "i8_fmt_padbyte": case_padbyte,
    "i8_fmt_stride": lambda r, c: case_stride(r, c, int8=True),
    "i8_flush": lambda r, c: case_abort(r, c, AB_FLUSH, int8=True),
    "i8_mixed": case_mixed,
    "i8_rate": lambda r, c: case_rate(r, c, int8=True),
    "i8_wrap": lambda r, c: case_wrap(r, c, False, int8=True),
    "i8_stall": lambda r, c: case_wrap(r, c, True, int8=True),
    "i8_ovf": lambda r, c: case_ovf(r, c, int8=True),
})
SEED_ORDER += sorted(set(CASES) - set(SEED_ORDER))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--case", required=True, choices=sorted(CASES))
    ap.add_argument("--config", required=True, choices=sorted(CFG))
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    c = CFG[args.config]
    rng = np.random.default_rng(1000 * args.seed + SEED_ORDER.index(args.case))
    passes = CASES[args.case](rng, c)
    bad = 0
    for i, ps in enumerate(passes):
        for d in ps.mp.second_opinion():
            print(f"MODEL DISAGREEMENT pass {i}: {d}")
            bad += 1
    if bad:
        return 1
    os.makedirs(args.out, exist_ok=True)
    write_case(os.path.join(args.out, "case.txt"), passes, c["bw"], args.case)
    return 0


if __name__ == "__main__":
    sys.exit(main())
