#!/usr/bin/env python3
"""Driver of the kernel-memory unit tests (lsn_kbank, lsn_kmem_loader).

Called by dv/run_tests.py (test type 'python'):
    run_kmem.py --config fc|dm --build <folder> --case <name> [--seed N] [--part]

Cases:
  kbank        lsn_kbank vectors from the model below (the kernel memory page section
               lsn_kbank, SEC-DED code and ECC wrapper of the common-cells page):
               the bank used whole (rd_half = wr_half = 0): random reads and
               writes, latency 2, inj_ecc single and double with ce/ue and
               err_addr, MBIST raw reads and writes (decode of raw codewords with
               0..3 flipped bits; MBIST raw-accesses the half of its address
               and, while it selects the bank, no functional access takes place
               in either half), a foreign MBIST id, scan.
  both kbank cases end with a zero-word phase in both halves (zero_phase): zero
               data written with inj_ecc 00, 01 and 1x among non-zero data, MBIST
               raw writes of the all-zero codeword and of one-bit codewords, all
               read back through the functional port. Every read's rd_nz is
               compared with the model's stored codeword (high when it has a set
               bit), and each kind of word must have been read in each half.
  kbank_halves lsn_kbank with prefetch traffic: reads of one half (rd_half) in the
               same cycles as writes of the other (wr_half, address within the
               half), the halves swapped pass after pass, whole-bank accesses in
               between, single and double ECC errors in both halves with their
               bank error address {half, word}, MBIST of both halves with
               functional requests of either half in the same cycles (lost).
  loader       lsn_kmem_loader with random layers and passes: every kw and bias
               write, kl_pass_done timing, kl_kernel_crc against zlib.crc32.
  loader_flush the same with flush and layer_start in the middle of passes.
  kload_int8, kload_wcomp, kload_pf, kload_err, kload_rate, kload_nopf, kload_ovr
               INT8 and compressed blobs, next-pass prefetch, format errors, the
               expansion rate, multi-pass kernels larger than half a bank without
               prefetch and overrunning compressed parts (model and cases in
               kload_ref.py).
  kload_abort, kload_stall, kload_errstall, kload_shortstall, kload_stop, kload_struct
               a flush or layer_start in every cycle of a load, a stall before every
               beat, the format errors with the stream idle, offered or taken in the
               failing cycle, kd_stop with the rest of the region arriving, parts
               built to reach every structure of the expander (kload_ref.py).
  --part       a kload_* case through lsn_part_kload (tb_kmem_loader.sv with
               LSN_TB_PART): the partition's skid buffer, slice copies, output flops
               and clear windows; kload_bias (partition only): bias requests answered
               by the bias file while the loader writes it.
The bench writes what it saw to a log; this script compares it.
"""
import argparse
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "lib"))
import vbuild  # noqa: E402
import kload_ref  # noqa: E402

# the benches compile with the file lists of units 7, 8 and 9, as the slice array does
UNIT_LISTS = ["rtl/kmem/kmem.f", "rtl/mac/mac.f", "rtl/ctrl/ctrl.f"]
CFG = {"fc": dict(C=8, KB_WORDS=4096, AXI_DW=128), "dm": dict(C=2, KB_WORDS=1024, AXI_DW=64)}

# ------------------------------------------------------------------ SEC-DED (16 bits)
DW = 16
R = 5  # 2^5 >= 16 + 5 + 1
CW = DW + R + 1
DPOS = [p for p in range(1, DW + R + 1) if p & (p - 1)][:DW]


def secded_enc(d):
    chk = 0
    for i in range(R):
        b = 0
        for j in range(DW):
            if (DPOS[j] >> i) & 1:
                b ^= (d >> j) & 1
        chk |= b << i
    p = bin(d).count("1") + bin(chk).count("1")
    return d | (chk << DW) | ((p & 1) << (DW + R))


def secded_dec(code):
    """Return (data, ce, ue) per the common-cells page, section SEC-DED code."""
    d = code & 0xFFFF
    chk = (code >> DW) & ((1 << R) - 1)
    re = (secded_enc(d) >> DW) & ((1 << R) - 1)
    s = chk ^ re
    sp = bin(code).count("1") & 1
    if s == 0 and sp == 0:
        return d, 0, 0
    if sp == 1 and s <= DW + R:
        if s in DPOS:
            d ^= 1 << DPOS.index(s)
        return d, 1, 0
    return d, 0, 1


# ------------------------------------------------------------------ lsn_kbank
class KbankModel:
    """lsn_kbank as two halves (the kernel memory page, section lsn_kbank): the
    half of an access is half | addr[MSB], the word addr[MSB-1:0]; memory is
    kept by bank address {half, word}. While MBIST selects the bank, only the
    half of the MBIST address makes the raw access and neither half takes a
    functional access. One cycle() call per clock: expected outputs of the
    cycle, then the edge."""

    def __init__(self, depth, mb_id):
        self.depth = depth
        self.aw = depth.bit_length() - 1
        self.hd = depth // 2
        self.mb_id = mb_id
        self.mem = {}
        self.vecs = []
        self.pipe = [None, None]  # functional reads of the last two cycles
        self.mb_prev = None  # raw word read by MBIST in the last cycle
        self.kind = {}  # bank address -> kind of its last write (zero-word phase)
        self.reads = {}  # (half, kind) -> functional reads of that kind

    def bank_addr(self, half, addr):
        h = half | (addr >> (self.aw - 1))
        return h, h * self.hd + (addr & (self.hd - 1))

    def cycle(self, rst_n=1, rd=0, ra=0, rh=0, wr=0, wa=0, wh=0, wd=0, inj=0, scan=0,
              mb_en=0, mbid=0, mba=0, mbwe=0, mbwd=0):
        assert not (rh and ra >> (self.aw - 1)) and not (wh and wa >> (self.aw - 1)), \
            "half 1 with an address past the half is illegal"
        sel = mb_en and mbid == self.mb_id
        # while MBIST selects the bank both halves ignore the functional port
        # (the kernel memory page, MBIST); the raw access goes to the MBIST
        # address's half, which the memory model addresses directly
        hr, bar = self.bank_addr(rh, ra)
        hw, baw = self.bank_addr(wh, wa)
        assert not (rd and wr and hr == hw), "a read and a write of one half are illegal"
        exp = dict(rv=0, rdat=0, ce=0, ue=0, ea=0, care_rd=0)
        r2 = self.pipe[1]
        exp["nz"] = 0
        if r2 is not None:
            a, code, kind = r2
            dd, ce, ue = secded_dec(code)
            # rd_nz: the codeword read has a set bit (all-zero only for zero data)
            exp.update(rv=1, rdat=dd, ce=ce, ue=ue, ea=a, care_rd=1, nz=int(code != 0))
            key = (a // self.hd, kind)
            self.reads[key] = self.reads.get(key, 0) + 1
            # the pages' statements on zero words, held against the model: the
            # all-zero codeword reads as zero with rd_nz low and no event; one set
            # bit: rd_nz high, corrected to zero, ce; two flipped bits: rd_nz high, ue
            if kind in ("zero", "mb_zero"):
                assert (exp["nz"], dd, ce, ue) == (0, 0, 0, 0), (a, code)
            elif kind in ("zero_ce", "mb_one"):
                assert (exp["nz"], dd, ce, ue) == (1, 0, 1, 0), (a, code)
            elif kind == "zero_ue":
                assert (exp["nz"], ce, ue) == (1, 0, 1), (a, code)
        w_ok = wr and not scan and not sel
        exp["injd"] = int(bool(w_ok and inj))
        exp["mbr"] = self.mb_prev if self.mb_prev is not None else 0
        new_rd = None
        self.mb_prev = None
        if rst_n == 0:
            self.pipe = [None, None]
        else:
            if sel:
                if mbwe:
                    self.mem[mba] = mbwd
                    self.kind[mba] = ("mb_zero" if mbwd == 0 else
                                      "mb_one" if bin(mbwd).count("1") == 1 else "other")
                else:
                    self.mb_prev = self.mem[mba]
            if w_ok:
                code = secded_enc(wd)
                if inj & 2:
                    code ^= 3
                elif inj & 1:
                    code ^= 1
                self.mem[baw] = code
                self.kind[baw] = ("other" if wd else
                                  "zero" if inj == 0 else "zero_ce" if inj == 1 else "zero_ue")
            if rd and not scan and not sel:
                new_rd = (bar, self.mem[bar], self.kind.get(bar, "other"))
            self.pipe = [new_rd, self.pipe[0]]
        self.vecs.append(dict(rst_n=rst_n, rd=rd, ra=ra, rh=rh, wr=wr, wa=wa, wh=wh, wd=wd,
                              inj=inj, scan=scan, mb_en=mb_en, mbid=mbid, mba=mba, mbwe=mbwe,
                              mbwd=mbwd, **exp))


ZERO_KINDS = ("zero", "zero_ce", "zero_ue", "mb_zero", "mb_one", "other")


def zero_phase(km, rng, half_port):
    """Zero words in both halves: functional writes of zero data with inj_ecc
    00, 01, 10 and 11 among non-zero data, then MBIST raw writes of the
    all-zero codeword and of one-bit codewords (the bank address selects the
    half); every word read back through the functional port, in a random
    order. half_port: half 1 is also addressed with rd_half / wr_half and an
    address within the half."""
    hd = km.hd

    def port(h, w):
        # (half bit, address) of word w of half h
        if half_port and h == 1 and rng.random() < 0.5:
            return 1, w
        return 0, h * hd + w

    words = [sorted({0, hd - 1} | {int(x) for x in rng.integers(0, hd, 40)}) for _ in (0, 1)]
    fwords = [(h, w) for h in (0, 1) for w in words[h]]
    # word j of a half: zero data with inj_ecc j % 5 (0..3), or (j % 5 == 4)
    # non-zero data with a random inj_ecc; written in a random order
    fwrites = []
    for h in (0, 1):
        for j, w in enumerate(words[h]):
            if j % 5 < 4:
                fwrites.append((h, w, 0, j % 5))
            else:
                fwrites.append((h, w, int(rng.integers(1, 65536)), int(rng.integers(0, 4))))
    for i in rng.permutation(len(fwrites)):
        h, w, wd, inj = fwrites[int(i)]
        wh, wa = port(h, w)
        km.cycle(wr=1, wh=wh, wa=wa, wd=wd, inj=inj)
    for i in rng.permutation(len(fwords)):
        h, w = fwords[int(i)]
        rh, ra = port(h, w)
        km.cycle(rd=1, rh=rh, ra=ra)
    # MBIST: all-zero and one-bit codewords at bank addresses of both halves
    mwords = [(h, int(w)) for h in (0, 1) for w in rng.choice(hd, 30, replace=False)]
    for j, (h, w) in enumerate(mwords):
        code = 0 if j % 2 == 0 else 1 << int(rng.integers(0, CW))
        km.cycle(mb_en=1, mbid=km.mb_id, mba=h * hd + w, mbwe=1, mbwd=code)
    km.cycle()
    for i in rng.permutation(len(mwords)):
        h, w = mwords[int(i)]
        rh, ra = port(h, w)
        km.cycle(rd=1, rh=rh, ra=ra)
    for _ in range(4):
        km.cycle()


def zero_phase_missing(km):
    """Kinds of word not read in a half during the test (must be empty)."""
    return [f"{k} in half {h}" for h in (0, 1) for k in ZERO_KINDS if not km.reads.get((h, k))]


def gen_kbank(rng, depth, mb_id):
    km = KbankModel(depth, mb_id)
    aw = km.aw
    vecs = km.vecs

    def cycle(**kw):
        km.cycle(**kw)

    for _ in range(4):
        cycle(rst_n=0)
    # fill a random address set (first and last address included)
    addrs = sorted(set([0, depth - 1] + [int(a) for a in rng.integers(0, depth, 400)]))
    for a in addrs:
        cycle(wr=1, wa=a, wd=int(rng.integers(0, 65536)))
    written = list(addrs)
    # mixed random traffic with ECC injection
    for _ in range(4000):
        r = rng.random()
        if r < 0.45:
            cycle(rd=1, ra=int(rng.choice(written)))
        elif r < 0.75:
            a = int(rng.integers(0, depth)) if rng.random() < 0.3 else int(rng.choice(written))
            inj = 0
            q = rng.random()
            if q < 0.1:
                inj = 1
            elif q < 0.18:
                inj = int(rng.choice([2, 3]))
            cycle(wr=1, wa=a, wd=int(rng.integers(0, 65536)), inj=inj)
            if a not in written:
                written.append(a)
        elif r < 0.8:
            # a read of the address just written in the previous cycle
            a = int(rng.choice(written))
            cycle(wr=1, wa=a, wd=int(rng.integers(0, 65536)))
            cycle(rd=1, ra=a)
        else:
            cycle(ra=int(rng.integers(0, depth)), wa=int(rng.integers(0, depth)))
    # MBIST: raw reads of stored words, raw writes of codewords with 0..3 flips;
    # functional requests in the same cycles are ignored
    for _ in range(1500):
        a = int(rng.choice(written))
        r = rng.random()
        fn = dict(rd=int(rng.integers(0, 2)), ra=int(rng.choice(written)))
        if r < 0.4:
            cycle(mb_en=1, mbid=mb_id, mba=a, **fn)
        elif r < 0.8:
            code = secded_enc(int(rng.integers(0, 65536)))
            nflip = int(rng.choice([0, 1, 1, 2, 2, 3]))
            for b in rng.choice(CW, nflip, replace=False):
                code ^= 1 << int(b)
            cycle(mb_en=1, mbid=mb_id, mba=a, mbwe=1, mbwd=code, **fn)
        elif r < 0.9:
            # another RAM selected: this bank works functionally, mbist_rdata stays 0
            cycle(mb_en=1, mbid=(mb_id + 1) & 0xFF, mba=a, mbwe=int(rng.integers(0, 2)),
                  mbwd=int(rng.integers(0, 1 << CW)), rd=1, ra=a)
        else:
            cycle(mb_en=1, mbid=mb_id, mba=a, wr=1, wa=a, wd=0x1234)
    # functional reads of every stored word (raw codewords from MBIST included)
    for a in written:
        cycle(rd=1, ra=a)
    # scan: accesses suppressed, contents held
    for _ in range(200):
        a = int(rng.choice(written))
        if rng.random() < 0.5:
            cycle(scan=1, wr=1, wa=a, wd=int(rng.integers(0, 65536)))
        else:
            cycle(scan=1, rd=1, ra=a)
    for a in written[:300]:
        cycle(rd=1, ra=a)
    for _ in range(4):
        cycle()
    zero_phase(km, rng, False)
    return vecs, aw, km


def gen_kbank_halves(rng, depth, mb_id):
    """Prefetch traffic on the two halves, ECC in both, MBIST of both."""
    km = KbankModel(depth, mb_id)
    hd = km.hd
    for _ in range(4):
        km.cycle(rst_n=0)
    written = [set(), set()]  # words written per half
    # whole bank first: both halves through the address MSB, first and last words
    for a in sorted({0, hd - 1, hd, depth - 1} | {int(x) for x in rng.integers(0, depth, 200)}):
        km.cycle(wr=1, wa=a, wd=int(rng.integers(0, 65536)))
        written[a // hd].add(a % hd)
    for a in (0, hd - 1, hd, depth - 1):
        km.cycle(rd=1, ra=a)
    # passes: pass p reads half k (rd_half = k, address within the half) while the
    # loader writes half 1 - k (wr_half = 1 - k) in the same cycles
    k = 0
    for p in range(8):
        rdw = sorted(written[k])
        if not rdw:
            k ^= 1
            continue
        for _ in range(int(rng.integers(150, 400))):
            r = rng.random()
            v = {}
            if r < 0.75:
                v.update(rd=1, rh=k, ra=int(rng.choice(rdw)))
            if rng.random() < 0.6:
                a = int(rng.integers(0, hd))
                q = rng.random()
                inj = 1 if q < 0.08 else (int(rng.choice([2, 3])) if q < 0.14 else 0)
                # the loader's half: wr_half = 1 - k with a word address, or the
                # bank address form (wr_half = 0, MSB set) when it writes half 1
                if k == 0 and rng.random() < 0.3:
                    v.update(wr=1, wh=0, wa=hd + a)
                else:
                    v.update(wr=1, wh=1 - k, wa=a)
                v.update(wd=int(rng.integers(0, 65536)), inj=inj)
                written[1 - k].add(a)
            km.cycle(**v)
        # the pass may also read its half in the whole-bank form (rd_half = 0)
        for a in rdw[:20]:
            km.cycle(rd=1, rh=0, ra=k * hd + a)
        k ^= 1
    # every written word of both halves, read with rd_half and whole-bank addresses
    for h in (0, 1):
        for a in sorted(written[h]):
            if rng.random() < 0.5:
                km.cycle(rd=1, rh=h, ra=a)
            else:
                km.cycle(rd=1, rh=0, ra=h * hd + a)
    # MBIST over both halves: raw writes (0..3 flipped bits) and reads at bank
    # addresses; functional requests of either half in the same cycles are lost
    mb_addrs = sorted({0, hd - 1, hd, depth - 1} | {int(x) for x in rng.integers(0, depth, 300)})
    for a in mb_addrs:
        code = secded_enc(int(rng.integers(0, 65536)))
        for b in rng.choice(CW, int(rng.choice([0, 0, 1, 2, 3])), replace=False):
            code ^= 1 << int(b)
        h = a // hd
        other = 1 - h
        fn = {}
        if written[other] and rng.random() < 0.5:
            fn = dict(rd=1, rh=other, ra=int(rng.choice(sorted(written[other]))))
        elif rng.random() < 0.3:
            w = int(rng.integers(0, hd))
            fn = dict(wr=1, wh=other, wa=w, wd=int(rng.integers(0, 65536)))
            written[other].add(w)
        km.cycle(mb_en=1, mbid=mb_id, mba=a, mbwe=1, mbwd=code, **fn)
        written[h].add(a % hd)
        if fn.get("wr"):
            written[other].discard(fn["wa"])  # the write is lost: the word may be unwritten
    for a in mb_addrs:
        fn = {}
        if rng.random() < 0.3:
            # a lost functional read of the MBIST half
            fn = dict(rd=1, rh=0, ra=a)
        km.cycle(mb_en=1, mbid=mb_id, mba=a, **fn)
    km.cycle()
    # functional decode of the raw MBIST codewords: ce/ue with {half, word}
    for a in mb_addrs:
        km.cycle(rd=1, rh=a // hd, ra=a % hd)
    for _ in range(4):
        km.cycle()
    zero_phase(km, rng, True)
    return km.vecs, km.aw, km


def write_kbank(path, vecs):
    with open(path, "w") as fh:
        for v in vecs:
            fh.write(" ".join(f"{v[k]:x}" for k in (
                "rst_n", "rd", "ra", "rh", "wr", "wa", "wh", "wd", "inj", "scan", "mb_en", "mbid",
                "mba", "mbwe", "mbwd", "care_rd", "rv", "rdat", "ce", "ue", "ea", "injd", "mbr",
                "nz"))
                + "\n")


# ------------------------------------------------------------------ lsn_kmem_loader
def ceil_div(a, b):
    return -(-a // b)


def pass_blob(rng, lay, np_p, junk_pad):
    """Blob of one pass (the descriptor page, Kernel blob) and its arrays."""
    nin, kh, kw = lay["nin"], lay["kh"], lay["kw"]
    bias = rng.integers(-2**31, 2**31, np_p, dtype=np.int64)
    w = rng.integers(-32768, 32768, (np_p, nin, kh, kw), dtype=np.int64)
    nb = ceil_div(np_p, 4) * 4
    bw = np.zeros(nb, dtype=np.int64)
    if junk_pad:
        bw[:] = rng.integers(-2**31, 2**31, nb)
    bw[:np_p] = bias
    out = bytearray(bw.astype("<i4").tobytes())
    nr = ceil_div(np_p, 8) * 8
    for c in range(nin):
        for ky in range(kh):
            for kx in range(kw):
                row = np.zeros(nr, dtype=np.int64)
                if junk_pad:
                    row[:] = rng.integers(-32768, 32768, nr)
                row[:np_p] = w[:, c, ky, kx]
                out += row.astype("<i2").tobytes()
    assert len(out) == 16 * (ceil_div(np_p, 4) + nin * kh * kw * ceil_div(np_p, 8))
    return bytes(out), bias, w


def expected_writes(lay, np_p, blob):
    """Bank and bias writes in blob order (the kernel memory page, Placement)."""
    L = lay["clog2"]
    K = 1 << L
    khkw = lay["kh"] * lay["kw"]
    nbc = ceil_div(np_p, 4)
    ev = []
    for t in range(nbc):
        chunk = int.from_bytes(blob[16 * t:16 * t + 16], "little")
        be = sum(1 << k for k in range(4) if 4 * t + k < np_p)
        ev.append(("B", 4 * t, be, chunk))
    off = 16 * nbc
    nwc = ceil_div(np_p, 8)
    for c in range(lay["nin"]):
        for p in range(khkw):
            for t in range(nwc):
                chunk = int.from_bytes(blob[off:off + 16], "little")
                off += 16
                mask = sum(1 << k for k in range(8) if 8 * t + k < np_p)
                ev.append(("W", ((t >> 1) << L) | (c & (K - 1)), mask << (8 * (t & 1)),
                           (c >> L) * khkw + p, (chunk << 128) | chunk))
    return ev


def random_layer(rng, cfg, small=False):
    C, KBW = cfg["C"], cfg["KB_WORDS"]
    while True:
        clog2 = int(rng.integers(0, C.bit_length()))  # K = 1..C
        K = 1 << clog2
        kh, kw = int(rng.integers(1, 8)), int(rng.integers(1, 8))
        nin = int(rng.integers(1, 12 if small else 40))
        if ceil_div(nin, K) * kh * kw > KBW:
            continue
        npm = 16 * C // K
        np_ = int(rng.integers(1, npm + 1)) if rng.random() < 0.7 else npm
        nout = int(rng.integers(np_, 3 * np_ + 1))
        return dict(nin=nin, kh=kh, kw=kw, clog2=clog2, np=np_, nout=nout)


def gen_loader(rng, cfg, flush_case):
    bpb = cfg["AXI_DW"] // 8
    layers = []
    nlayers = 6 if not flush_case else 5
    for li in range(nlayers):
        lay = random_layer(rng, cfg, small=(li % 2 == 1))
        if li == 0:
            lay.update(nin=3, kh=3, kw=3, clog2=0, np=16 * cfg["C"], nout=16 * cfg["C"] + 5)
        npass = ceil_div(lay["nout"], lay["np"])
        passes = []
        koff = 0
        junk = bool(rng.random() < 0.5)
        for p in range(min(npass, 3)):
            np_p = min(lay["np"], lay["nout"] - p * lay["np"])
            blob, bias, w = pass_blob(rng, lay, np_p, junk)
            nbeats = len(blob) // bpb
            mode = rng.choice(["none", "light", "heavy"])
            pgap = {"none": 0.0, "light": 0.2, "heavy": 0.7}[mode]
            gaps = [int(rng.integers(1, 6)) if rng.random() < pgap else 0 for _ in range(nbeats)]
            flush_at = -1
            if flush_case and p == 0 and rng.random() < 0.8:
                flush_at = int(rng.integers(0, nbeats))
            passes.append(dict(idx=p, np_p=np_p, blob=blob, bias=bias, w=w, koff=koff,
                               gaps=gaps, flush_at=flush_at, last=(p == npass - 1)))
            koff += len(blob)
            if flush_at >= 0:
                break  # the layer is abandoned; the next one starts with layer_start
        layers.append(dict(lay=lay, passes=passes))
    return layers


def write_loader(path, layers, cfg):
    bpb = cfg["AXI_DW"] // 8
    with open(path, "w") as fh:
        for L in layers:
            lay = L["lay"]
            fh.write(f"L {lay['nin'] - 1:x} {lay['kh'] - 1:x} {lay['kw'] - 1:x} "
                     f"{lay['kh'] * lay['kw']:x} {lay['clog2']:x} {lay['nout'] - 1:x} "
                     f"{lay['np'] - 1:x}\n")
            for P in L["passes"]:
                blob = P["blob"]
                nb = len(blob) // bpb
                fa = P["flush_at"] if P["flush_at"] >= 0 else 0xFFFFFFFF
                fh.write(f"P {P['idx']:x} {P['np_p'] - 1:x} {len(blob):x} {P['koff']:x} "
                         f"{int(P['idx'] == 0):x} {int(P['last']):x} {nb:x} {fa:x}\n")
                for i in range(nb):
                    beat = int.from_bytes(blob[i * bpb:(i + 1) * bpb], "little")
                    fh.write(f"{P['gaps'][i]:x} {beat:x}\n")
        fh.write("E\n")


def check_loader(log_path, layers, cfg):
    """Compare the bench log with the expected writes, timing and CRC."""
    C = cfg["C"]
    errs = []
    recs = []
    with open(log_path) as fh:
        for ln in fh:
            recs.append(ln.split())
    pos = 0

    def take():
        nonlocal pos
        r = recs[pos] if pos < len(recs) else ["EOF"]
        pos += 1
        return r

    for li, L in enumerate(layers):
        lay = L["lay"]
        crc = 0
        r = take()
        if r[0] != "LS":
            errs.append(f"layer {li}: expected LS, got {r}")
            break
        for P in L["passes"]:
            tag = f"layer {li} pass {P['idx']}"
            r = take()
            if r[0] != "PS":
                errs.append(f"{tag}: expected PS, got {r}")
                return errs
            ps_cyc = int(r[1])
            exp = expected_writes(lay, P["np_p"], P["blob"])
            got = []
            while True:
                r = take()
                if r[0] in ("W", "B"):
                    got.append(r)
                    continue
                break
            if P["flush_at"] >= 0:
                if r[0] != "FL":
                    errs.append(f"{tag}: expected FL, got {r}")
                    return errs
                n = len(got)
                for i, g in enumerate(got):
                    if not match(g, exp[i]):
                        errs.append(f"{tag}: write {i} before flush: got {g} expected "
                                    f"{fmt(exp[i])}")
                        break
                r = take()
                if r[0] != "FQ" or r[1] != "0":
                    errs.append(f"{tag}: writes or kl_pass_done after flush: {r}")
                # the flushed pass is not counted; the layer restarts with layer_start
                break
            if r[0] != "D":
                errs.append(f"{tag}: expected D (kl_pass_done), got {r} after {len(got)} writes")
                return errs
            d_cyc, lastbeat_cyc, crc_got = int(r[1]), int(r[2]), int(r[3], 16)
            if len(got) != len(exp):
                errs.append(f"{tag}: {len(got)} writes, expected {len(exp)}")
            for i, (g, e) in enumerate(zip(got, exp)):
                if not match(g, e):
                    errs.append(f"{tag}: write {i} (cycle {g[1]}): got {g[0]} "
                                f"{' '.join(g[2:])} expected {fmt(e)}")
                    if len(errs) > 10:
                        return errs
            if got:
                last_w = max(int(g[1]) for g in got)
                if last_w != lastbeat_cyc + 1:
                    errs.append(f"{tag}: last write in cycle {last_w}, last beat {lastbeat_cyc}"
                                " (the kernel memory page: write in n+1)")
                if d_cyc != lastbeat_cyc + 2:
                    errs.append(f"{tag}: kl_pass_done rose in cycle {d_cyc}, last beat in "
                                f"{lastbeat_cyc} (the kernel memory page: n+2)")
            errs += check_image(tag, lay, P, got, C)
            crc = zlib.crc32(P["blob"], crc)
            if crc_got != crc:
                errs.append(f"{tag}: kl_kernel_crc {crc_got:08x}, zlib.crc32 {crc:08x}")
            if d_cyc <= ps_cyc:
                errs.append(f"{tag}: kl_pass_done before pass_start")
    r = take()
    if r[0] != "END":
        errs.append(f"unexpected record at the end: {r}")
    for r in recs:
        if r[0] == "ERR":
            errs.append("bench: " + " ".join(r[1:]))
    return errs


def fmt(e):
    if e[0] == "B":
        return f"B base {e[1]} be {e[2]:x} data {e[3]:032x}"
    return f"W slice {e[1]} be {e[2]:04x} addr {e[3]} data {e[4]:064x}"


def match(g, e):
    if g[0] != e[0]:
        return False
    if e[0] == "B":
        return (int(g[2]), int(g[3], 16), int(g[4], 16)) == (e[1], e[2], e[3])
    return (int(g[2]), int(g[3], 16), int(g[4], 16), int(g[5], 16)) == (e[1], e[2], e[3], e[4])


def check_image(tag, lay, P, got, C):
    """The brief's placement rule on the bank image built from the observed writes:
    weight (o', c, ky, kx) in slice (o'>>4)*K + c mod K, block o' & 15, address
    (c >> L)*kh*kw + ky*kw + kx; bias of o' at entry o'."""
    L = lay["clog2"]
    K = 1 << L
    img, bimg = {}, {}
    errs = []
    for g in got:
        if g[0] == "W":
            sl, be, ad, d = int(g[2]), int(g[3], 16), int(g[4], 16), int(g[5], 16)
            if sl >= C:
                errs.append(f"{tag}: write to slice {sl} >= C")
            for i in range(16):
                if (be >> i) & 1:
                    v = (d >> (16 * i)) & 0xFFFF
                    img[(sl, i, ad)] = v - 65536 if v >= 32768 else v
        else:
            base, be, d = int(g[2]), int(g[3], 16), int(g[4], 16)
            for j in range(4):
                if (be >> j) & 1:
                    v = (d >> (32 * j)) & 0xFFFFFFFF
                    bimg[base + j] = v - 2**32 if v >= 2**31 else v
    w = P["w"]
    n = 0
    for o in range(P["np_p"]):
        if bimg.get(o) != int(P["bias"][o]):
            errs.append(f"{tag}: bias {o} = {bimg.get(o)}, expected {int(P['bias'][o])}")
        for c in range(lay["nin"]):
            for ky in range(lay["kh"]):
                for kx in range(lay["kw"]):
                    key = ((o >> 4) * K + (c % K), o & 15,
                           (c >> L) * lay["kh"] * lay["kw"] + ky * lay["kw"] + kx)
                    n += 1
                    if img.get(key) != int(w[o, c, ky, kx]):
                        errs.append(f"{tag}: weight o={o} c={c} ky={ky} kx={kx} at {key}: "
                                    f"{img.get(key)}, expected {int(w[o, c, ky, kx])}")
                        return errs
    if len(img) != n:
        errs.append(f"{tag}: {len(img)} bank words written, {n} weights")
    if len(bimg) != P["np_p"]:
        errs.append(f"{tag}: {len(bimg)} biases written, Np' = {P['np_p']}")
    return errs


KLOAD_CASES = ["int8", "wcomp", "pf", "err", "rate", "nopf", "ovr", "abort", "stall",
               "errstall", "shortstall", "stop", "struct", "bias", "beat", "beatstall"]


# the partition bench (--part): lsn_part_kload with its boundary cells and the bias file, the
# bound checkers of the partition, the loader, the skid buffer and the bias file's RAMs
PART_FILES = ["rtl/top/lsn_bnd_clr.v", "rtl/top/lsn_bnd_inj.v", "rtl/pre/lsn_pre_biasrf.v",
              "rtl/top/lsn_part_kload.v", "dv/sva/lsn_skid_buf_chk.sv",
              "dv/sva/lsn_ram_1r1w_chk.sv", "dv/sva/lsn_part_kload_chk.sv"]


def run_kload(args, cfg, rng, name):
    """INT8, compressed and prefetch loads of lsn_kmem_loader (kload_ref.py); with --part
    the same records through lsn_part_kload."""
    case = args.case[len("kload_"):]
    st = kload_ref.gen_kload(case, cfg, rng)
    spath = os.path.join(args.build, f"{args.case}_stim.txt")
    lpath = os.path.join(args.build, f"{args.case}_log.txt")
    with open(spath, "w") as fh:
        fh.write(st.text())
    if case == "bias" and not args.part:
        print(f"TEST FAILED {name}: the bias case needs the partition bench (--part)")
        return 1
    files = UNIT_LISTS + ["dv/sva/lsn_kmem_loader_chk.sv", "dv/sva/lsn_kmem_wexp_chk.sv"]
    vargs = []
    if args.part:
        files += PART_FILES
        vargs = ["+define+LSN_TB_PART"]
    sim = vbuild.build(args.config, args.build, "tb_kmem_loader",
                       files + ["dv/unit/kmem/tb_kmem_loader.sv"], vargs)
    if sim is None:
        print(f"TEST FAILED {name}: bench build failed")
        return 1
    rc, out = vbuild.run(sim, [f"+stim={spath}", f"+log={lpath}", f"+name={name}"])
    sys.stdout.write(out[-6000:])
    ok = vbuild.verdict(rc, out)
    if ok:
        errs, stats = kload_ref.check_kload(lpath, st, cfg, case, part=args.part)
        for line in stats:
            print(line)
        for e in errs[:30]:
            print("mismatch: " + e)
        ok = not errs
        print(f"{len(st.plan)} layers, {sum(len(p['kps']) for p in st.plan)} kernel passes")
    print(f"TEST {'PASSED' if ok else 'FAILED'} {name}")
    return 0 if ok else 1


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=sorted(vbuild.CFG_DEFINE), required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--case", required=True,
                    choices=["kbank", "kbank_halves", "loader", "loader_flush"] +
                    ["kload_" + c for c in KLOAD_CASES])
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--part", action="store_true",
                    help="kload_* cases through lsn_part_kload (the partition bench)")
    args = ap.parse_args()
    cfg = CFG[args.config]
    rng = np.random.default_rng([args.seed, len(args.case), ord(args.config[0])])
    os.makedirs(args.build, exist_ok=True)
    name = f"kmem_{'part_' if args.part else ''}{args.case}"
    if args.part and not args.case.startswith("kload_"):
        print(f"TEST FAILED {name}: --part runs the kload_* cases only")
        return 1
    if args.case.startswith("kload_"):
        return run_kload(args, cfg, rng, name)
    if args.case in ("kbank", "kbank_halves"):
        mb_id = 0x80 + 37
        gen = gen_kbank if args.case == "kbank" else gen_kbank_halves
        vecs, _, km = gen(rng, cfg["KB_WORDS"], mb_id)
        missing = zero_phase_missing(km)
        print("functional reads per half and kind: " +
              ", ".join(f"{k} {km.reads.get((0, k), 0)}/{km.reads.get((1, k), 0)}"
                        for k in ZERO_KINDS))
        if missing:
            print(f"TEST FAILED {name}: no read of " + ", ".join(missing))
            return 1
        vpath = os.path.join(args.build, "kbank_vectors.txt")
        write_kbank(vpath, vecs)
        sim = vbuild.build(args.config, args.build, "tb_kbank",
                           UNIT_LISTS + ["dv/sva/lsn_kbank_chk.sv", "dv/unit/kmem/tb_kbank.sv"])
        if sim is None:
            print(f"TEST FAILED {name}: bench build failed")
            return 1
        rc, out = vbuild.run(sim, [f"+vectors={vpath}", f"+ncycles={len(vecs)}",
                                   f"+name={name}"] +
                             (["+halves"] if args.case == "kbank_halves" else []))
        sys.stdout.write(out[-8000:])
        ok = vbuild.verdict(rc, out) and f"TEST PASSED {name}" in out
    else:
        layers = gen_loader(rng, cfg, args.case == "loader_flush")
        spath = os.path.join(args.build, "loader_stim.txt")
        lpath = os.path.join(args.build, "loader_log.txt")
        write_loader(spath, layers, cfg)
        sim = vbuild.build(args.config, args.build, "tb_kmem_loader",
                           UNIT_LISTS + ["dv/sva/lsn_kmem_loader_chk.sv",
                                         "dv/sva/lsn_kmem_wexp_chk.sv",
                                         "dv/unit/kmem/tb_kmem_loader.sv"])
        if sim is None:
            print(f"TEST FAILED {name}: bench build failed")
            return 1
        rc, out = vbuild.run(sim, [f"+stim={spath}", f"+log={lpath}", f"+name={name}"])
        sys.stdout.write(out[-6000:])
        ok = vbuild.verdict(rc, out)
        if ok:
            errs = check_loader(lpath, layers, cfg)
            for e in errs[:30]:
                print("mismatch: " + e)
            ok = not errs
            nw = sum(len(expected_writes(L["lay"], P["np_p"], P["blob"]))
                     for L in layers for P in L["passes"])
            print(f"{len(layers)} layers, {sum(len(L['passes']) for L in layers)} passes, "
                  f"{nw} writes expected")
    print(f"TEST {'PASSED' if ok else 'FAILED'} {name}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
