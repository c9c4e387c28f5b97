#!/usr/bin/env python3
"""Descriptor chains and expected sequencer outputs for the lsn_seq unit tests.

Files per configuration <cfg> (fc, dm): seq_good (valid VERSION 0x01 chains),
seq_bad (one chain per rule), seq_end_in/kernel/out (region rules around 2^40),
seq_good2 (valid chains of VERSION 0x01 and 0x02 layers: INT8, WCOMP,
KERNEL_BYTES), seq_bad2 (one chain per rule and VERSION 0x02 variant),
seq_end_kbytes (rule KBYTES_REGION around 2^40).

Uses the descriptor reference model (dv/model/desc_ref.py) to build random
valid chains and one chain per validation rule of the descriptor page, and
writes, per configuration, a text file that the SystemVerilog tests read:

    C <n>                                   chain of n descriptors follows
    D <addr> <ferr> <status> <rule#> <npass> <tag> <ctrl> <w0> .. <w31>
    L <layer_cfg bus, hex>                  only for status OK
    P <pass_cfg bus, hex>                   npass lines, only for status OK
    K <wcomp> <pf> <np_m1> <half> <last> <koff> <kbytes>
                                            npass lines, only for status OK: the
                                            kernel-pass commands (desc_ref.
                                            kernel_passes); for wcomp = 1 koff
                                            and kbytes are 0 (the bench derives
                                            them from the loader's part ends)

addr, words and buses in hex; ferr = 1: the fetch returns SLVERR. The
trk_resident level a test drives for a layer is bit 0 of its LAYER_TAG (tags
are unique per file). Run from the repository root:
    python3 tests/cases/seq/gen_seq_vectors.py
"""
import os
import random
import struct
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import desc_ref as dr  # noqa: E402

OUT = os.path.dirname(os.path.abspath(__file__))


class Gen:
    def __init__(self, cfg, seed, v2=False):
        """v2: good() draws VERSION 0x02 descriptors (INT8, WCOMP, KERNEL_BYTES) for
        three in four layers; without it every descriptor is VERSION 0x01 and the
        draws are those of the VERSION 0x01 vector files."""
        self.cfg = cfg
        self.v2 = v2
        self.rng = random.Random(seed)
        self.tags = set()
        self.addrs = set()

    def tag(self):
        while True:
            t = self.rng.randrange(1, 0x10000)
            if t not in self.tags:
                self.tags.add(t)
                return t

    def addr(self):
        while True:
            a = self.rng.randrange(0, 1 << 33) << 7
            if a not in self.addrs:
                self.addrs.add(a)
                return a

    def good(self, big_passes=False, ver=None):
        """A valid descriptor. ver: 1 or 2 forces the version (v2 mode only)."""
        r = self.rng
        c = self.cfg
        while True:
            v2 = self.v2 and (ver == 2 or (ver is None and r.random() < 0.75))
            int8 = int(v2 and r.random() < 0.5)
            kh, kw = r.randint(1, 7), r.randint(1, 7)
            clog2 = r.randint(0, min(3, c["C"].bit_length() - 1))
            k = 1 << clog2
            pool = r.random() < 0.3
            d = dr.Desc(
                irq=r.randint(0, 1), relu=r.randint(0, 1), pool=int(pool),
                pool_ceil=r.randint(0, 1), crc_check=r.randint(0, 1),
                no_fence=r.randint(0, 1) if r.random() < 0.3 else 0,
                in_base=r.randrange(0, 1 << 36) << 4, in_stride=r.randrange(0, 1 << 28) << 4,
                h=r.randint(1, 512), w=r.randint(1, 512), nin=r.randint(1, 1024),
                cpg=r.randint(1, 128), kh=kh, kw=kw,
                pad_top=r.randint(0, kh - 1), pad_bottom=r.randint(0, kh - 1),
                pad_left=r.randint(0, kw - 1), pad_right=r.randint(0, kw - 1),
                kbase=r.randrange(0, 1 << 36) << 4, out_base=r.randrange(0, 1 << 36) << 4,
                out_stride=r.randrange(0, 1 << 28) << 4, shift=r.randint(0, 31), clog2=clog2)
            if r.random() < 0.5:
                d.nin = r.randint(1, 64)
            d.nout = r.randint(1, 1024) if r.random() < 0.2 else r.randint(1, 96)
            lanes = (2 if int8 else 1) * c["M"] // k
            if v2 and r.random() < 0.3:
                d.nout = r.randint(lanes // 2, 1024)  # the 8-bit NP-1 field
            npmax = min(lanes, d.nout)
            if big_passes:
                d.np = max(1, d.nout // 64)
                d.nout = d.np * 64 - r.randint(0, d.np - 1)
                npmax = min(lanes, d.nout)
                d.np = min(d.np, npmax)
            else:
                lo = max(1, -(-d.nout // 8))
                d.np = r.randint(min(lo, npmax), npmax)
                if v2 and r.random() < 0.3:
                    d.np = npmax
            if v2:
                d.version = dr.VERSION2
                d.int8 = int8
                d.wcomp = int(r.random() < 0.5)
                dense = dr.blob_bytes(d)
                q = r.random()
                if q < 0.6 or dense == 0:
                    d.kbytes = dense
                elif q < 0.8:
                    d.kbytes = r.randint(1, dense)  # a compressed blob is shorter
                else:
                    d.kbytes = r.randrange(1, 1 << 32)
                if d.kbase + d.kbytes > dr.ADDR_LIMIT:
                    d.kbase = (r.randrange(0, dr.ADDR_LIMIT - d.kbytes)) & ~0xF
            st, _ = dr.validate(dr.pack(d), c)
            if st == dr.ST_OK:
                return d

    def chain_links(self, descs):
        """Assign addresses, NEXT, LAST, tags (resident level = tag bit 0)."""
        addrs = [self.addr() for _ in descs]
        for i, d in enumerate(descs):
            d.tag = self.tag()
            d.last = int(i == len(descs) - 1)
            d.next = 0 if d.last else addrs[i + 1]
            if d.last and self.rng.random() < 0.5:
                d.next = self.rng.randrange(0, 1 << 64)  # not used with LAST
        return addrs

    def bad(self, rule, variant=None):
        """A descriptor whose first failing rule is `rule` (retry until so).

        In v2 mode the bad descriptor is a VERSION 0x02 one, except for
        KERNEL_REGION (VERSION 0x01 only) and the variants "v1int8", "v1wcomp",
        "v1kbytes", "v1np8": a VERSION 0x01 descriptor that uses a field of
        VERSION 0x02 (CTRL bit 7 or 8, KERNEL_BYTES, OUT_CFG bit 17). Variants of
        NP_LANES in VERSION 0x02: "int8" (NP > 2*M/K) and "int16" (NP > M/K up
        to the 8-bit field)."""
        r = self.rng
        ver = None
        if self.v2:
            ver = 1 if (rule == "KERNEL_REGION" or (variant or "").startswith("v1")) else 2
        for _ in range(2000):
            d = self.good(ver=ver)
            d.tag = self.tag()
            d.last = r.randint(0, 1)
            d.next = self.addr()
            ferr = False
            crc = None
            if rule == "FETCH":
                ferr = True
            elif rule == "MAGIC":
                d.magic = r.choice([0, 0x4C52, 0xFFFF, 0x534C])
            elif rule == "VERSION":
                d.version = r.choice([0, 3, 0xFF])
            elif rule == "RSVD_MAGIC":
                d.rsvd_magic = 1 << r.randint(24, 31)
            elif rule == "RSVD_CTRL" and variant == "v1int8":
                d.int8 = 1
            elif rule == "RSVD_CTRL" and variant == "v1wcomp":
                d.wcomp = 1
            elif rule == "RSVD_CTRL":
                d.rsvd_ctrl = 1 << r.randint(9 if d.version == dr.VERSION2 else 7, 15)
            elif rule == "RSVD_SHAPE":
                d.rsvd_shape = 1 << r.randint(30, 31)
            elif rule == "RSVD_GROUP":
                d.rsvd_group = 1 << r.randint(7, 31)
            elif rule == "RSVD_KERNEL":
                d.rsvd_kernel = 1 << r.choice([b for b in range(32) if dr.DK_RSVD_MASK >> b & 1])
            elif rule == "RSVD_OUTCFG" and variant == "v1np8":
                d.rsvd_outcfg = 1 << 17  # NP-1 bit 7: reserved in VERSION 0x01
            elif rule == "RSVD_OUTCFG":
                m = dr.DO_RSVD2_MASK if d.version == dr.VERSION2 else dr.DO_RSVD_MASK
                d.rsvd_outcfg = 1 << r.choice([b for b in range(32) if m >> b & 1])
            elif rule == "RSVD_AREA" and variant == "v1kbytes":
                d.kbytes = r.choice([1 << r.randint(0, 31), r.randrange(1, 1 << 32)])
            elif rule == "RSVD_AREA":
                a = bytearray(0x2C)
                lo = 4 if d.version == dr.VERSION2 else 0
                a[r.randrange(lo, 0x2C)] = 1 << r.randint(0, 7)
                d.rsvd_area = bytes(a)
            elif rule == "KBYTES_ZERO":
                d.kbytes = 0
            elif rule == "CRC":
                d.crc_check = 1
                crc = False
                d.desc_crc = r.randrange(0, 1 << 32)
            elif rule == "NEXT_RANGE":
                d.last = 0
                d.next |= 1 << r.randint(40, 63)
            elif rule == "NEXT_ALIGN":
                d.last = 0
                d.next |= 1 << r.randint(0, 6)
            elif rule in ("IN_BASE_RANGE", "KBASE_RANGE", "OUT_BASE_RANGE"):
                f = {"IN_BASE_RANGE": "in_base", "KBASE_RANGE": "kbase",
                     "OUT_BASE_RANGE": "out_base"}[rule]
                setattr(d, f, getattr(d, f) | 1 << r.randint(40, 63))
            elif rule in ("IN_BASE_ALIGN", "KBASE_ALIGN", "OUT_BASE_ALIGN",
                          "IN_STRIDE_ALIGN", "OUT_STRIDE_ALIGN"):
                f = {"IN_BASE_ALIGN": "in_base", "KBASE_ALIGN": "kbase",
                     "OUT_BASE_ALIGN": "out_base", "IN_STRIDE_ALIGN": "in_stride",
                     "OUT_STRIDE_ALIGN": "out_stride"}[rule]
                setattr(d, f, getattr(d, f) | 1 << r.randint(0, 3))
            elif rule == "H_MAX":
                d.h = r.randint(513, 1024)
            elif rule == "W_MAX":
                d.w = r.randint(513, 1024)
            elif rule == "KH_MAX":
                d.kh = 8
            elif rule == "KW_MAX":
                d.kw = 8
            elif rule == "PAD_TOP":
                d.pad_top = r.randint(d.kh, 7) if d.kh <= 7 else 7
            elif rule == "PAD_BOTTOM":
                d.pad_bottom = r.randint(d.kh, 7) if d.kh <= 7 else 7
            elif rule == "PAD_LEFT":
                d.pad_left = r.randint(d.kw, 7) if d.kw <= 7 else 7
            elif rule == "PAD_RIGHT":
                d.pad_right = r.randint(d.kw, 7) if d.kw <= 7 else 7
            elif rule == "CLUSTER":
                if self.cfg["C"] >= 8:
                    return None  # K <= 8 by the field width: unreachable
                d.clog2 = r.randint(self.cfg["C"].bit_length(), 3)
            elif rule == "NP_LANES" and variant in ("int8", "int16"):
                d.int8 = int(variant == "int8")
                lo = 1 if variant == "int8" else 0
                d.clog2 = r.randint(lo, self.cfg["C"].bit_length() - 1)
                d.nout = 1024
                lanes = (1 + d.int8) * self.cfg["M"] // (1 << d.clog2)
                d.np = r.choice([lanes + 1, r.randint(lanes + 1, 256)])
            elif rule == "NP_LANES":
                d.clog2 = r.randint(1, self.cfg["C"].bit_length() - 1)
                d.nout = 1024
                d.int8 = 0
                d.np = r.randint(self.cfg["M"] // (1 << d.clog2) + 1, 128)
            elif rule == "NP_NOUT":
                d.clog2 = 0
                d.nout = r.randint(1, min(100, self.cfg["M"] - 1))
                d.np = r.randint(d.nout + 1, min(128, self.cfg["M"]))
            elif rule == "HCV_MIN":
                d.kh = 7
                d.pad_top = d.pad_bottom = 0
                d.h = r.randint(1, 6)
            elif rule == "WCV_MIN":
                d.kw = 7
                d.pad_left = d.pad_right = 0
                d.w = r.randint(1, 6)
            elif rule == "GROUPS":
                d.cpg = r.randint(1, 16)
                d.nin = r.randint(8 * d.cpg + 1, 1024)
            elif rule == "KBYTES_REGION":
                # the blob ends 16..1024 bytes past 2^40, or KERNEL_BYTES = 2^32-1
                if r.random() < 0.3:
                    d.kbytes = (1 << 32) - 1
                    d.kbase = dr.ADDR_LIMIT - 16 * r.randint(1, 1 << 20)
                else:
                    d.kbytes = r.randrange(1, 1 << 32)
                    d.kbase = (dr.ADDR_LIMIT - d.kbytes + 16 * r.randint(1, 64)) & ~0xF
                    if d.kbase >= dr.ADDR_LIMIT:
                        continue
            elif rule in ("IN_REGION", "KERNEL_REGION", "OUT_REGION"):
                # the region ends 16..1024 bytes past 2^40 (its base stays below 2^40)
                if rule == "IN_REGION":
                    d.in_stride = r.randrange(2, 1 << 28) << 4
                elif rule == "OUT_REGION":
                    d.out_stride = r.randrange(2, 1 << 28) << 4
                over = 16 * r.randint(1, 64)
                size = region_size(d, rule)
                if size <= over:
                    continue
                set_region_base(d, rule, dr.ADDR_LIMIT - size + over)
            elif rule == "CAPACITY":
                d.cpg = 128
                d.kh = d.kw = 7
                d.pad_top = d.pad_bottom = d.pad_left = d.pad_right = 0
                d.h = d.w = r.randint(7, 512)
                d.nin = r.randint(800, 1024)
            img = dr.pack(d, crc=crc)
            st, got = dr.validate(img, self.cfg, fetch_err=ferr)
            if got == rule:
                return d, img, ferr
        raise RuntimeError("could not build a descriptor failing " + rule)


REGIONS = {"in": "IN_REGION", "kernel": "KERNEL_REGION", "out": "OUT_REGION"}


def region_size(d, rule):
    """Bytes of the region of a region rule (descriptor page, Validation)."""
    if rule == "IN_REGION":
        return dr.n_groups(d) * d.in_stride
    if rule == "KERNEL_REGION":
        return dr.blob_bytes(d)
    if rule == "KBYTES_REGION":
        return d.kbytes
    return dr.n_passes(d) * d.out_stride


def set_region_base(d, rule, base):
    f = {"IN_REGION": "in_base", "KERNEL_REGION": "kbase", "OUT_REGION": "out_base",
         "KBYTES_REGION": "kbase"}[rule]
    setattr(d, f, base)


def region_desc(g, rule, end, tweak=None):
    """A descriptor valid by rules 1-36 whose `rule` region ends at byte `end`
    (base = end - size); tweak(d, rng) may set the fields that fix the size
    and returns False to retry."""
    for _ in range(4000):
        d = g.good()
        if tweak is not None and tweak(d, g.rng) is False:
            continue
        size = region_size(d, rule)
        base = end - size
        if base < 0 or base >= dr.ADDR_LIMIT or base % 16 != 0:
            continue
        set_region_base(d, rule, base)
        st, got = dr.validate(dr.pack(d), g.cfg)
        if end <= dr.ADDR_LIMIT and st == dr.ST_OK:
            return d
        if end > dr.ADDR_LIMIT and got == rule:
            return d
    raise RuntimeError("no descriptor with %s ending at %#x" % (rule, end))


def kbytes_desc(g, end, kbytes=None):
    """A valid VERSION 0x02 descriptor (rules 1-36) whose blob [KERNEL_BASE,
    KERNEL_BASE + KERNEL_BYTES) ends at byte `end`; kbytes: the size (else random,
    a multiple of 16 so that the base is aligned)."""
    rule = "KBYTES_REGION"
    for _ in range(4000):
        d = g.good(ver=2)
        d.kbytes = kbytes if kbytes is not None else g.rng.randrange(1, 1 << 28) << 4
        base = end - d.kbytes
        if base < 0 or base >= dr.ADDR_LIMIT or base % 16 != 0:
            continue
        d.kbase = base
        st, got = dr.validate(dr.pack(d), g.cfg)
        if (end <= dr.ADDR_LIMIT and st == dr.ST_OK) or (end > dr.ADDR_LIMIT and got == rule):
            return d
    raise RuntimeError("no VERSION 0x02 descriptor with its blob ending at %#x" % end)


def kbytes_chains(g):
    """Chains around the 2^40 boundary of rule KBYTES_REGION (VERSION 0x02): the
    blob ending 16 bytes below, exactly at and 16 bytes past 2^40; KERNEL_BYTES =
    2^32-16 at the boundary and past it; the largest KERNEL_BYTES at the top base
    (a 40-bit sum would wrap below the base); a blob of 16 bytes at the top base
    (valid); a VERSION 0x02 layer whose dense KBLOB would pass 2^40 while
    KERNEL_BYTES does not (valid: KBLOB is not checked in VERSION 0x02), then the
    same fields as VERSION 0x01 (KERNEL_REGION fails). Each chain ends at its first
    bad descriptor; the valid one after it never runs."""
    top = dr.ADDR_LIMIT
    chains = [[kbytes_desc(g, top - 16), kbytes_desc(g, top), kbytes_desc(g, top + 16),
               g.good()]]
    big = (1 << 32) - 16
    chains.append([kbytes_desc(g, top, big), kbytes_desc(g, top + 16, big), g.good()])
    d = kbytes_desc(g, top, (1 << 32) - 1 - 15)
    d.kbytes = (1 << 32) - 1
    d.kbase = top - 16
    assert dr.validate(dr.pack(d), g.cfg)[1] == "KBYTES_REGION"
    chains.append([d, g.good()])
    a = kbytes_desc(g, top, 16)
    # dense blob past 2^40 with a small KERNEL_BYTES: many channels and maps
    for _ in range(4000):
        b = g.good(ver=2)
        c = g.cfg
        b.clog2 = min(3, c["C"].bit_length() - 1)
        k = 1 << b.clog2
        b.kh = b.kw = 7
        b.pad_top = b.pad_bottom = b.pad_left = b.pad_right = 3
        b.nin = (c["KB_WORDS"] // 49) * k
        b.cpg = -(-b.nin // 8) if -(-b.nin // 128) > 8 else 128
        b.int8 = 0
        b.np = c["M"] // k
        b.nout = 1024
        b.kbytes = 4096
        b.kbase = top - 4096 - 16 * g.rng.randint(0, 255)
        if dr.validate(dr.pack(b), g.cfg)[0] == dr.ST_OK and b.kbase + dr.blob_bytes(b) > top:
            break
    else:
        raise RuntimeError("no large dense blob")
    v1 = b.copy(version=dr.VERSION, int8=0, wcomp=0, kbytes=0)
    assert dr.validate(dr.pack(v1), g.cfg)[1] == "KERNEL_REGION"
    chains.append([a, b, v1, g.good()])
    return chains


def region_chains(g, region):
    """Chains around the 2^40 boundary of one region. Each chain runs its valid
    descriptors (region ending 16 bytes below 2^40 or exactly at it) and ends
    at the first one whose region passes 2^40; the valid one after it never
    runs."""
    rule = REGIONS[region]
    top = dr.ADDR_LIMIT
    chains = []

    def stride_upto(fld, limit):
        def tw(d, r):
            n = dr.n_groups(d) if fld == "in_stride" else dr.n_passes(d)
            hi = min(1 << 28, limit // (16 * n))
            if hi < 2:
                return False
            setattr(d, fld, r.randrange(1, hi) << 4)
            return True
        return tw

    def fixed(**kw):
        def tw(d, r):
            for k, v in kw.items():
                setattr(d, k, v)
            return True
        return tw

    if region == "in":
        small = stride_upto("in_stride", 1 << 36)
        # NGRP*IN_GROUP_STRIDE of 2^32 (zero in 32 bits) and of 8*(2^32-16)
        def two_groups(d, r):
            d.cpg = r.randint(1, 64)
            d.nin = d.cpg + r.randint(1, d.cpg)
            d.in_stride = 1 << 31
            return True
        def eight_max(d, r):
            d.cpg = r.randint(1, 16)
            d.nin = 7 * d.cpg + r.randint(1, d.cpg)
            d.in_stride = (1 << 32) - 16
            return True
        big = [two_groups, eight_max]
        zero = fixed(in_stride=0)
    elif region == "out":
        small = stride_upto("out_stride", 1 << 36)
        # NPASS*OUT_GROUP_STRIDE of exactly 2^40 (zero in 40 bits) and near 2^42
        def p512(d, r):
            d.clog2 = 0
            d.nout, d.np = 512, 1
            d.out_stride = 1 << 31
            return True
        def p1024(d, r):
            d.clog2 = 0
            d.nout, d.np = 1024, 1
            d.out_stride = (1 << 32) - 16
            return True
        big = [p512, p1024]
        zero = fixed(out_stride=0)
    else:
        small = None
        # a large blob: many passes over many channels
        def large(d, r):
            c = g.cfg
            d.clog2 = min(3, c["C"].bit_length() - 1)
            k = 1 << d.clog2
            d.kh = d.kw = 7
            d.pad_top = d.pad_bottom = d.pad_left = d.pad_right = 3
            d.nin = (c["KB_WORDS"] // 49) * k
            d.cpg = 128
            if dr.n_groups(d) > 8:
                d.cpg = -(-d.nin // 8)
            d.np = c["M"] // k
            d.nout = 1024
            return True
        big = [large]
        zero = None

    # 1: 16 bytes below, exactly at, 16 bytes past 2^40; then one never run
    chains.append([region_desc(g, rule, top - 16, small), region_desc(g, rule, top, small),
                   region_desc(g, rule, top + 16, small), g.good()])
    # 2: large sizes, whose sum with a base would pass a check that truncates
    # the size or the sum: at the boundary, then 16 bytes past it
    for tw in big:
        if region == "out" and tw.__name__ == "p1024":
            # NPASS*stride > 2^40: every base fails; base 0 (the 40-bit sum
            # would be below 2^40)
            for _ in range(4000):
                d = g.good()
                tw(d, g.rng)
                d.out_base = 0
                st, got = dr.validate(dr.pack(d), g.cfg)
                if got == rule:
                    break
            assert got == rule, got
            chains.append([d, g.good()])
            continue
        chains.append([region_desc(g, rule, top, tw), region_desc(g, rule, top + 16, tw), g.good()])
    # 3: far past: the largest size with the base at the top of the address
    # space, so that a sum taken modulo 2^40 would wrap below the base
    d = region_desc(g, rule, top, big[0] if region == "out" else big[-1])
    set_region_base(d, rule, top - 16)
    st, got = dr.validate(dr.pack(d), g.cfg)
    assert got == rule, (region, got)
    chains.append([d, g.good()])
    # 4: a zero stride never fails, even at the top base
    if zero is not None:
        a = g.good()
        zero(a, g.rng)
        set_region_base(a, rule, top - 16)
        b = g.good()
        zero(b, g.rng)
        set_region_base(b, rule, 0)
        for x in (a, b):
            st, got = dr.validate(dr.pack(x), g.cfg)
            assert st == dr.ST_OK, (region, got)
        chains.append([a, b])
    return chains


def emit_chain(fh, cfg, descs, addrs, ferrs=None):
    fh.write("C %d\n" % len(descs))
    for i, (d, a) in enumerate(zip(descs, addrs)):
        img = d if isinstance(d, (bytes, bytearray)) else dr.pack(d)
        ferr = bool(ferrs and ferrs[i])
        st, rule = dr.validate(img, cfg, fetch_err=ferr)
        u = dr.unpack(img)
        words = struct.unpack("<32I", img)
        ctrl = words[2]
        npass = dr.n_passes(u) if st == dr.ST_OK else 0
        rnum = dr.RULES.index(rule) + 1 if rule else 0
        fh.write("D %010x %d %02x %d %d %04x %08x %s\n" % (
            a, int(ferr), st, rnum, npass, u.tag, ctrl, " ".join("%08x" % w for w in words)))
        if st == dr.ST_OK:
            lc = dr.bus_value(dr.layer_fields(u), dr.LC_LAYOUT)
            fh.write("L %x\n" % lc)
            for pc in dr.pass_fields(u, resident=bool(u.tag & 1), cfg=cfg):
                fh.write("P %x\n" % dr.bus_value(pc, dr.PC_LAYOUT))
            pf = int(dr.prefetch(u, cfg))
            for kp in dr.kernel_passes(u, cfg):
                fh.write("K %d %d %x %d %d %x %x\n" % (
                    u.wcomp, pf, kp["NP_M1"], kp["HALF"], kp["LAST"], kp["KOFF"] or 0,
                    kp["KBYTES"] or 0))


def main():
    for name, cfg in dr.CONFIGS.items():
        g = Gen(cfg, 0x5E0 + (1 if name == "dm" else 0))
        # random valid chains of 1..5 layers (one with 64 passes)
        with open(os.path.join(OUT, "seq_good_%s.txt" % name), "w") as fh:
            for ci in range(24):
                n = g.rng.randint(1, 5)
                descs = [g.good(big_passes=(ci == 3 and i == 0)) for i in range(n)]
                addrs = g.chain_links(descs)
                emit_chain(fh, cfg, descs, addrs)
        # one chain per validation rule: good prefix, the bad one, a good one after
        with open(os.path.join(OUT, "seq_bad_%s.txt" % name), "w") as fh:
            for rule in V1_RULES:
                bad_chain(fh, g, cfg, rule)
        # chains around the 2^40 boundary of each region rule
        for region in REGIONS:
            with open(os.path.join(OUT, "seq_end_%s_%s.txt" % (region, name)), "w") as fh:
                for descs in region_chains(g, region):
                    addrs = g.chain_links(descs)
                    emit_chain(fh, cfg, descs, addrs)
        # VERSION 0x02: valid chains mixing both versions, one chain per rule and
        # variant, the KBYTES_REGION boundary
        g2 = Gen(cfg, 0x5E2 + (1 if name == "dm" else 0), v2=True)
        with open(os.path.join(OUT, "seq_good2_%s.txt" % name), "w") as fh:
            for ci in range(24):
                n = g2.rng.randint(1, 5)
                descs = [g2.good(big_passes=(ci == 3 and i == 0), ver=(2 if ci == 3 else None))
                         for i in range(n)]
                addrs = g2.chain_links(descs)
                emit_chain(fh, cfg, descs, addrs)
        with open(os.path.join(OUT, "seq_bad2_%s.txt" % name), "w") as fh:
            for rule, variant in V2_CASES:
                bad_chain(fh, g2, cfg, rule, variant)
        with open(os.path.join(OUT, "seq_end_kbytes_%s.txt" % name), "w") as fh:
            for descs in kbytes_chains(g2):
                addrs = g2.chain_links(descs)
                emit_chain(fh, cfg, descs, addrs)
    return 0


# VERSION 0x01 files: the rules of a VERSION 0x01 descriptor, in number order
V1_RULES = [r for r in dr.RULES if r not in ("KBYTES_ZERO", "KBYTES_REGION")]
# VERSION 0x02 file: every rule (KERNEL_REGION with a VERSION 0x01 descriptor), and
# the variants of gen.bad()
V2_CASES = ([(r, None) for r in dr.ORDER if r != "NP_LANES"]
            + [("NP_LANES", "int8"), ("NP_LANES", "int16"), ("RSVD_CTRL", "v1int8"),
               ("RSVD_CTRL", "v1wcomp"), ("RSVD_AREA", "v1kbytes"), ("RSVD_OUTCFG", "v1np8")])


def bad_chain(fh, g, cfg, rule, variant=None):
    """One chain: 0..2 valid layers, the descriptor failing `rule`, a valid one."""
    res = g.bad(rule, variant)
    if res is None:
        return
    bd, bimg, ferr = res
    pre = [g.good() for _ in range(g.rng.randint(0, 2))]
    post = g.good()
    addrs = g.chain_links(pre + [post])
    baddr = g.addr()
    # rebuild: pre..., bad, post
    if pre:
        pre[-1].last = 0
        pre[-1].next = baddr
    # the bad one links to post when its NEXT is legal
    if rule not in ("NEXT_RANGE", "NEXT_ALIGN") and not (bimg[8] & 1):
        bd.next = addrs[-1]
    bimg = dr.pack(bd, crc=(False if rule == "CRC" else None))
    st, got = dr.validate(bimg, cfg, fetch_err=ferr)
    assert got == rule, (rule, variant, got)
    descs = pre + [bimg, post]
    alist = addrs[:-1] + [baddr, addrs[-1]]
    ferrs = [False] * len(pre) + [ferr, False]
    emit_chain(fh, cfg, descs, alist, ferrs)


if __name__ == "__main__":
    sys.exit(main())
