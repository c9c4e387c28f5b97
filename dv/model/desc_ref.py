"""Reference model of the Lesath-NPU layer descriptor (pure Python).

Written from the descriptor page: packing and unpacking
of the 128-byte descriptor, DESC_CRC with zlib.crc32, validation (status code
and the first failing rule), the derived layer fields (LC_*) and the per-pass
fields (PC_*) that the sequencer broadcasts, and the kernel blob layout.

Usage from a test generator:

    d = Desc(h=64, w=64, nin=16, cpg=16, nout=32, np=16, clog2=1, ...)
    raw = pack(d, crc=True)          # 128 bytes
    st, rule = validate(raw, cfg=FRONT_CAMERA)
    lc = layer_fields(unpack(raw))   # dict of LC_* values
    pcs = pass_fields(unpack(raw), resident=False)  # list of dicts of PC_*
"""

import struct
import zlib
from dataclasses import dataclass, field, fields

# ---------------------------------------------------------------- constants
DESC_BYTES = 128
MAGIC = 0x4C53
VERSION = 0x01
VERSION2 = 0x02  # a descriptor that uses INT8, WCOMP or KERNEL_BYTES
VERSIONS = (VERSION, VERSION2)
CRC_LEN = 0x6C

DO_NEXT = 0x00
DO_CTRL = 0x08
DO_MAGIC = 0x0C
DO_IN_BASE = 0x10
DO_IN_STRIDE = 0x18
DO_IN_SHAPE = 0x1C
DO_IN_GROUP = 0x20
DO_KERNEL = 0x24
DO_KBASE = 0x28
DO_OUT_BASE = 0x30
DO_OUT_STRIDE = 0x38
DO_OUT_CFG = 0x3C
DO_KBYTES = 0x40  # KERNEL_BYTES (VERSION 0x02); reserved, zero, in VERSION 0x01
DO_RSVD_FIRST = 0x40  # VERSION 0x01: bytes 0x40-0x6B reserved
DO_RSVD2_FIRST = 0x44  # VERSION 0x02: bytes 0x44-0x6B reserved
DO_DESC_CRC = 0x6C
DO_WB_STATUS = 0x70

DC_LAST = 0
DC_IRQ = 1
DC_RELU = 2
DC_POOL = 3
DC_POOL_CEIL = 4
DC_CRC_CHECK = 5
DC_NO_FENCE = 6
DC_INT8 = 7  # VERSION 0x02
DC_WCOMP = 8  # VERSION 0x02
DC_TAG_LSB = 16
CTRL_RSVD1_MASK = 0xFF80  # VERSION 0x01: CTRL bits 15:7 reserved
CTRL_RSVD2_MASK = 0xFE00  # VERSION 0x02: CTRL bits 15:9 reserved

DK_RSVD_MASK = 0xFF888888
DO_RSVD_MASK = 0xE0CE0000  # VERSION 0x01 (NP-1 in 16:10, bit 17 reserved)
DO_RSVD2_MASK = 0xE0CC0000  # VERSION 0x02 (NP-1 in 17:10)

ST_NONE = 0x00
ST_OK = 0x01
ST_DESC_ERR = 0x02
ST_FORMAT_ERR = 0x03
ST_PM_OVERFLOW = 0x04
ST_OUT_BOUND = 0x05
ST_ABORTED = 0x06
ST_FAULT = 0x07
ST_DRAIN_TMO = 0x08
ST_KFORMAT_ERR = 0x09

ADDR_LIMIT = 1 << 40

FRONT_CAMERA = {"name": "front-camera", "C": 8, "M": 128, "KB_WORDS": 4096}
DRIVER_MONITOR = {"name": "driver-monitor", "C": 2, "M": 32, "KB_WORDS": 1024}
CONFIGS = {"fc": FRONT_CAMERA, "dm": DRIVER_MONITOR}

RULES = [
    "FETCH", "MAGIC", "VERSION", "RSVD_MAGIC", "RSVD_CTRL", "RSVD_SHAPE",
    "RSVD_GROUP", "RSVD_KERNEL", "RSVD_OUTCFG", "RSVD_AREA", "CRC",
    "NEXT_RANGE", "NEXT_ALIGN", "IN_BASE_RANGE", "IN_BASE_ALIGN",
    "KBASE_RANGE", "KBASE_ALIGN", "OUT_BASE_RANGE", "OUT_BASE_ALIGN",
    "IN_STRIDE_ALIGN", "OUT_STRIDE_ALIGN", "H_MAX", "W_MAX", "KH_MAX",
    "KW_MAX", "PAD_TOP", "PAD_BOTTOM", "PAD_LEFT", "PAD_RIGHT", "CLUSTER",
    "NP_LANES", "NP_NOUT", "HCV_MIN", "WCV_MIN", "GROUPS", "CAPACITY",
    "IN_REGION", "KERNEL_REGION", "OUT_REGION", "KBYTES_ZERO", "KBYTES_REGION",
]
# Rule numbers (the descriptor page's column #): RULES.index(name) + 1. The rules
# are checked in the page's table order, ORDER; rules 40 and 41 apply to VERSION
# 0x02 only.
ORDER = RULES[:21] + ["KBYTES_ZERO"] + RULES[21:38] + ["KBYTES_REGION", "OUT_REGION"]
assert sorted(ORDER) == sorted(RULES)


def rule_number(name):
    return RULES.index(name) + 1


def ceil_div(a, b):
    return -(-a // b)


# ---------------------------------------------------------------- descriptor
@dataclass
class Desc:
    """Descriptor in field form. Sizes are natural values (H, not H-1)."""
    next: int = 0
    last: int = 1
    irq: int = 0
    relu: int = 0
    pool: int = 0
    pool_ceil: int = 0
    crc_check: int = 0
    no_fence: int = 0
    tag: int = 0
    magic: int = MAGIC
    version: int = VERSION
    in_base: int = 0
    in_stride: int = 0
    h: int = 1
    w: int = 1
    nin: int = 1
    cpg: int = 1
    kh: int = 1
    kw: int = 1
    pad_top: int = 0
    pad_bottom: int = 0
    pad_left: int = 0
    pad_right: int = 0
    kbase: int = 0
    out_base: int = 0
    out_stride: int = 0
    nout: int = 1
    np: int = 1
    clog2: int = 0
    shift: int = 0
    # VERSION 0x02 fields (packed in any version: a VERSION 0x01 image with one of
    # them set is a negative test)
    int8: int = 0
    wcomp: int = 0
    kbytes: int = 0
    # raw reserved contents, for negative tests (OR-ed into the packed word)
    rsvd_ctrl: int = 0
    rsvd_magic: int = 0
    rsvd_shape: int = 0
    rsvd_group: int = 0
    rsvd_kernel: int = 0
    rsvd_outcfg: int = 0
    rsvd_area: bytes = field(default_factory=lambda: bytes(CRC_LEN - DO_RSVD_FIRST))
    desc_crc: int = 0

    def copy(self, **kw):
        vals = {f.name: getattr(self, f.name) for f in fields(self)}
        vals.update(kw)
        return Desc(**vals)


def pack(d, crc=None):
    """Return the 128-byte image of descriptor d.

    crc=None: DESC_CRC is computed when d.crc_check is set, else d.desc_crc.
    crc=True: always computed; crc=False: d.desc_crc as given.
    Bytes 0x70-0x7F are zero. Fields are masked to their widths, so values
    out of range reach the image only through the rsvd_* members or sizes
    that still fit their field (for example H = 1024). NP-1 takes 8 bits in a
    VERSION 0x02 descriptor, 7 otherwise. INT8, WCOMP and KERNEL_BYTES are
    packed whatever the version; rsvd_area is OR-ed over bytes 0x40-0x6B,
    KERNEL_BYTES included.
    """
    ctrl = ((d.last & 1) << DC_LAST | (d.irq & 1) << DC_IRQ
            | (d.relu & 1) << DC_RELU | (d.pool & 1) << DC_POOL
            | (d.pool_ceil & 1) << DC_POOL_CEIL | (d.crc_check & 1) << DC_CRC_CHECK
            | (d.no_fence & 1) << DC_NO_FENCE | (d.tag & 0xFFFF) << DC_TAG_LSB
            | (d.int8 & 1) << DC_INT8 | (d.wcomp & 1) << DC_WCOMP
            | (d.rsvd_ctrl & CTRL_RSVD1_MASK))
    magic = (d.magic & 0xFFFF) | (d.version & 0xFF) << 16 | (d.rsvd_magic & 0xFF000000)
    shape = (((d.h - 1) & 0x3FF) | ((d.w - 1) & 0x3FF) << 10
             | ((d.nin - 1) & 0x3FF) << 20 | (d.rsvd_shape & 0xC0000000))
    group = ((d.cpg - 1) & 0x7F) | (d.rsvd_group & 0xFFFFFF80)
    kern = (((d.kh - 1) & 7) | ((d.kw - 1) & 7) << 4 | (d.pad_top & 7) << 8
            | (d.pad_bottom & 7) << 12 | (d.pad_left & 7) << 16
            | (d.pad_right & 7) << 20 | (d.rsvd_kernel & DK_RSVD_MASK))
    npm = 0xFF if d.version == VERSION2 else 0x7F
    ocfg = (((d.nout - 1) & 0x3FF) | ((d.np - 1) & npm) << 10
            | (d.clog2 & 3) << 20 | (d.shift & 31) << 24 | (d.rsvd_outcfg & DO_RSVD_MASK))
    img = bytearray(DESC_BYTES)
    struct.pack_into("<Q", img, DO_NEXT, d.next & 0xFFFFFFFFFFFFFFFF)
    struct.pack_into("<I", img, DO_CTRL, ctrl)
    struct.pack_into("<I", img, DO_MAGIC, magic)
    struct.pack_into("<Q", img, DO_IN_BASE, d.in_base & 0xFFFFFFFFFFFFFFFF)
    struct.pack_into("<I", img, DO_IN_STRIDE, d.in_stride & 0xFFFFFFFF)
    struct.pack_into("<I", img, DO_IN_SHAPE, shape)
    struct.pack_into("<I", img, DO_IN_GROUP, group)
    struct.pack_into("<I", img, DO_KERNEL, kern)
    struct.pack_into("<Q", img, DO_KBASE, d.kbase & 0xFFFFFFFFFFFFFFFF)
    struct.pack_into("<Q", img, DO_OUT_BASE, d.out_base & 0xFFFFFFFFFFFFFFFF)
    struct.pack_into("<I", img, DO_OUT_STRIDE, d.out_stride & 0xFFFFFFFF)
    struct.pack_into("<I", img, DO_OUT_CFG, ocfg)
    area = bytes(d.rsvd_area)[:CRC_LEN - DO_RSVD_FIRST]
    img[DO_RSVD_FIRST:DO_RSVD_FIRST + len(area)] = area
    (kb,) = struct.unpack_from("<I", img, DO_KBYTES)
    struct.pack_into("<I", img, DO_KBYTES, kb | (d.kbytes & 0xFFFFFFFF))
    if crc is True or (crc is None and d.crc_check):
        value = desc_crc(img)
    else:
        value = d.desc_crc & 0xFFFFFFFF
    struct.pack_into("<I", img, DO_DESC_CRC, value)
    return bytes(img)


def desc_crc(img):
    """DESC_CRC: zlib CRC-32 of bytes 0x00-0x6B."""
    return zlib.crc32(bytes(img[:CRC_LEN])) & 0xFFFFFFFF


def unpack(img):
    """Return a Desc from a 128-byte (or at least 0x70-byte) image.

    The fields follow the image's VERSION: in a VERSION 0x02 image CTRL bits 7
    and 8 are INT8 and WCOMP, NP-1 is OUT_CFG 17:10 and bytes 0x40-0x43 are
    KERNEL_BYTES; in any other version they are reserved contents (rsvd_ctrl,
    rsvd_outcfg, rsvd_area) and int8 = wcomp = kbytes = 0."""
    img = bytes(img)
    (nxt,) = struct.unpack_from("<Q", img, DO_NEXT)
    (ctrl, magic) = struct.unpack_from("<II", img, DO_CTRL)
    (in_base,) = struct.unpack_from("<Q", img, DO_IN_BASE)
    (in_stride, shape, group, kern) = struct.unpack_from("<IIII", img, DO_IN_STRIDE)
    (kbase, out_base) = struct.unpack_from("<QQ", img, DO_KBASE)
    (out_stride, ocfg) = struct.unpack_from("<II", img, DO_OUT_STRIDE)
    (crc,) = struct.unpack_from("<I", img, DO_DESC_CRC)
    v2 = (magic >> 16 & 0xFF) == VERSION2
    area = bytearray(img[DO_RSVD_FIRST:CRC_LEN])
    if v2:
        (kbytes,) = struct.unpack_from("<I", img, DO_KBYTES)
        area[0:4] = bytes(4)
    else:
        kbytes = 0
    return Desc(
        next=nxt, last=ctrl >> DC_LAST & 1, irq=ctrl >> DC_IRQ & 1,
        relu=ctrl >> DC_RELU & 1, pool=ctrl >> DC_POOL & 1,
        pool_ceil=ctrl >> DC_POOL_CEIL & 1, crc_check=ctrl >> DC_CRC_CHECK & 1,
        no_fence=ctrl >> DC_NO_FENCE & 1, tag=ctrl >> DC_TAG_LSB & 0xFFFF,
        rsvd_ctrl=ctrl & (CTRL_RSVD2_MASK if v2 else CTRL_RSVD1_MASK),
        int8=(ctrl >> DC_INT8 & 1) if v2 else 0, wcomp=(ctrl >> DC_WCOMP & 1) if v2 else 0,
        kbytes=kbytes,
        magic=magic & 0xFFFF, version=magic >> 16 & 0xFF, rsvd_magic=magic & 0xFF000000,
        in_base=in_base, in_stride=in_stride,
        h=(shape & 0x3FF) + 1, w=(shape >> 10 & 0x3FF) + 1, nin=(shape >> 20 & 0x3FF) + 1,
        rsvd_shape=shape & 0xC0000000,
        cpg=(group & 0x7F) + 1, rsvd_group=group & 0xFFFFFF80,
        kh=(kern & 7) + 1, kw=(kern >> 4 & 7) + 1, pad_top=kern >> 8 & 7,
        pad_bottom=kern >> 12 & 7, pad_left=kern >> 16 & 7, pad_right=kern >> 20 & 7,
        rsvd_kernel=kern & DK_RSVD_MASK,
        kbase=kbase, out_base=out_base, out_stride=out_stride,
        nout=(ocfg & 0x3FF) + 1, np=(ocfg >> 10 & (0xFF if v2 else 0x7F)) + 1,
        clog2=ocfg >> 20 & 3, shift=ocfg >> 24 & 31,
        rsvd_outcfg=ocfg & (DO_RSVD2_MASK if v2 else DO_RSVD_MASK),
        rsvd_area=bytes(area), desc_crc=crc)


# ---------------------------------------------------------------- derived sizes
def conv_sizes(d):
    """(HCV, WCV, HO, WO): convolution and stored output sizes."""
    hcv = d.h + d.pad_top + d.pad_bottom - d.kh + 1
    wcv = d.w + d.pad_left + d.pad_right - d.kw + 1
    if d.pool:
        if d.pool_ceil:
            ho, wo = ceil_div(hcv, 2), ceil_div(wcv, 2)
        else:
            ho, wo = hcv // 2, wcv // 2
    else:
        ho, wo = hcv, wcv
    return hcv, wcv, ho, wo


def n_groups(d):
    return ceil_div(d.nin, d.cpg)


def n_passes(d):
    return ceil_div(d.nout, d.np)


def np_of_pass(d, p):
    return min(d.np, d.nout - p * d.np)


def rbytes_of_pass(d, p):
    """Bytes of one dense weight row: Np' int16 (INT16) or Np' bytes (INT8) padded
    to 16 bytes."""
    npp = np_of_pass(d, p)
    return ceil_div(npp, 16) * 16 if d.int8 else ceil_div(npp, 8) * 16


def kbytes_of_pass(d, p):
    """KBYTES(p) of the dense blob (INT16 or INT8). For a WCOMP layer this is the
    size the pass expands to, not its size in the compressed blob."""
    npp = np_of_pass(d, p)
    return ceil_div(npp, 4) * 16 + d.nin * d.kh * d.kw * rbytes_of_pass(d, p)


def blob_bytes(d):
    return sum(kbytes_of_pass(d, p) for p in range(n_passes(d)))


# ---------------------------------------------------------------- validation
def validate(img, cfg=FRONT_CAMERA, fetch_err=False):
    """Return (status, rule): (ST_OK, None) or (ST_DESC_ERR, rule name).

    img is the 128-byte image as read by the block; fetch_err tells that the
    read returned SLVERR or DECERR.
    """
    img = bytes(img)
    d = unpack(img)
    (nxt,) = struct.unpack_from("<Q", img, DO_NEXT)
    v2 = d.version == VERSION2
    area_first = DO_RSVD2_FIRST if v2 else DO_RSVD_FIRST
    np_max = (2 if d.int8 else 1) * cfg["M"] // (1 << d.clog2)
    k = 1 << d.clog2
    hcv, wcv, _, _ = conv_sizes(d)
    min_cv = 2 if (d.pool and not d.pool_ceil) else 1
    checks = [
        ("FETCH", fetch_err),
        ("MAGIC", d.magic != MAGIC),
        ("VERSION", d.version not in VERSIONS),
        ("RSVD_MAGIC", d.rsvd_magic != 0),
        ("RSVD_CTRL", d.rsvd_ctrl != 0),
        ("RSVD_SHAPE", d.rsvd_shape != 0),
        ("RSVD_GROUP", d.rsvd_group != 0),
        ("RSVD_KERNEL", d.rsvd_kernel != 0),
        ("RSVD_OUTCFG", d.rsvd_outcfg != 0),
        ("RSVD_AREA", any(img[area_first:CRC_LEN])),
        ("CRC", d.crc_check and desc_crc(img) != d.desc_crc),
        ("NEXT_RANGE", not d.last and nxt >= ADDR_LIMIT),
        ("NEXT_ALIGN", not d.last and (nxt & 0x7F) != 0),
        ("IN_BASE_RANGE", d.in_base >= ADDR_LIMIT),
        ("IN_BASE_ALIGN", (d.in_base & 0xF) != 0),
        ("KBASE_RANGE", d.kbase >= ADDR_LIMIT),
        ("KBASE_ALIGN", (d.kbase & 0xF) != 0),
        ("OUT_BASE_RANGE", d.out_base >= ADDR_LIMIT),
        ("OUT_BASE_ALIGN", (d.out_base & 0xF) != 0),
        ("IN_STRIDE_ALIGN", (d.in_stride & 0xF) != 0),
        ("OUT_STRIDE_ALIGN", (d.out_stride & 0xF) != 0),
        ("KBYTES_ZERO", v2 and d.kbytes == 0),
        ("H_MAX", d.h > 512),
        ("W_MAX", d.w > 512),
        ("KH_MAX", d.kh > 7),
        ("KW_MAX", d.kw > 7),
        ("PAD_TOP", d.pad_top >= d.kh),
        ("PAD_BOTTOM", d.pad_bottom >= d.kh),
        ("PAD_LEFT", d.pad_left >= d.kw),
        ("PAD_RIGHT", d.pad_right >= d.kw),
        ("CLUSTER", k > cfg["C"]),
        ("NP_LANES", d.np > np_max),
        ("NP_NOUT", d.np > d.nout),
        ("HCV_MIN", hcv < min_cv),
        ("WCV_MIN", wcv < min_cv),
        ("GROUPS", n_groups(d) > 8),
        ("CAPACITY", ceil_div(d.nin, k) * d.kh * d.kw > cfg["KB_WORDS"]),
        # region rules: base + size > 2^40 in exact integer arithmetic
        ("IN_REGION", d.in_base + n_groups(d) * d.in_stride > ADDR_LIMIT),
        ("KERNEL_REGION", not v2 and d.kbase + blob_bytes(d) > ADDR_LIMIT),
        ("KBYTES_REGION", v2 and d.kbase + d.kbytes > ADDR_LIMIT),
        ("OUT_REGION", d.out_base + n_passes(d) * d.out_stride > ADDR_LIMIT),
    ]
    assert [c[0] for c in checks] == ORDER
    for name, failed in checks:
        if failed:
            return ST_DESC_ERR, name
    return ST_OK, None


# ---------------------------------------------------------------- bus fields
def layer_fields(d):
    """LC_* values (names as in lsn_defs.vh without the LC_ prefix).

    Only meaningful for a descriptor that passes validation.
    """
    hcv, wcv, ho, wo = conv_sizes(d)
    ngrp = n_groups(d)
    cpgl = d.nin - (ngrp - 1) * d.cpg
    return {
        "H_M1": d.h - 1, "W_M1": d.w - 1, "NIN_M1": d.nin - 1, "CPG_M1": d.cpg - 1,
        "NGRP_M1": ngrp - 1, "CPGL_M1": cpgl - 1,
        "KH_M1": d.kh - 1, "KW_M1": d.kw - 1,
        "PADT": d.pad_top, "PADB": d.pad_bottom, "PADL": d.pad_left, "PADR": d.pad_right,
        "NOUT_M1": d.nout - 1, "NP_M1": d.np - 1, "CLOG2": d.clog2, "SHIFT": d.shift,
        "RELU": d.relu, "POOL": d.pool, "POOLC": d.pool & d.pool_ceil,
        "HCV_M1": hcv - 1, "WCV_M1": wcv - 1, "HO_M1": ho - 1, "WO_M1": wo - 1,
        "NSTR_M1": ho - 1, "KHKW": d.kh * d.kw,
        "SEGF": ceil_div(d.cpg * d.w, 16), "SEGL": ceil_div(cpgl * d.w, 16),
        "IN_BASE": d.in_base & (ADDR_LIMIT - 1), "IN_STR": d.in_stride,
        "KBASE": d.kbase & (ADDR_LIMIT - 1), "OUT_BASE": d.out_base & (ADDR_LIMIT - 1),
        "OUT_STR": d.out_stride, "TAG": d.tag,
        # VERSION 0x02 fields: zero in a VERSION 0x01 descriptor (unpack gives zero)
        "INT8": d.int8, "WCOMP": d.wcomp, "KBYTES": d.kbytes,
    }


def prefetch(d, cfg):
    """Next-pass prefetch (sequencer page, Kernel passes): the kernel of a pass fits
    half a bank, ceil(NIN/K)*KH*KW <= KB_WORDS/2."""
    return ceil_div(d.nin, 1 << d.clog2) * d.kh * d.kw <= cfg["KB_WORDS"] // 2


def pass_fields(d, resident=False, cfg=None):
    """List of PC_* dicts, one per pass. resident: trk_resident after pass 0.

    cfg: the configuration, for PC_KHALF = p & 1 when the layer prefetches
    (prefetch()); without cfg PC_KHALF is 0 (a sequencer without prefetch)."""
    pf = cfg is not None and prefetch(d, cfg)
    _, _, _, wo = conv_sizes(d)
    out = []
    koff = 0
    for p in range(n_passes(d)):
        npp = np_of_pass(d, p)
        kb = kbytes_of_pass(d, p)
        out.append({
            "IDX": p, "NP_M1": npp - 1, "OSEG": ceil_div(npp * wo, 16),
            "KOFF": koff & 0xFFFFFFFF, "KBYTES": kb & 0xFFFFFFFF,
            "OUT_BASE": (d.out_base + p * d.out_stride) & (ADDR_LIMIT - 1),
            "FIRST": int(p == 0), "LAST": int(p == n_passes(d) - 1),
            "RESID": int(p > 0 and bool(resident)),
            "KHALF": (p & 1) if pf else 0,  # kernel-bank half the pass reads
        })
        koff += kb
    return out


def kernel_passes(d, cfg, kends=None):
    """The kernel-pass commands of a layer (sequencer page, Kernel passes), one dict
    per pass k: NP_M1, HALF (k & 1 with prefetch, else 0), LAST, KOFF, KBYTES.

    Dense layers: KOFF(k) and KBYTES(k) of the dense blob, KBYTES cut to
    KERNEL_BYTES - KOFF (zero if negative) in VERSION 0x02. Compressed layers:
    KOFF = 0 for k = 0, else kends[k-1] (the loader's end of part k-1; None when
    not known), KBYTES = KERNEL_BYTES - KOFF (zero if negative)."""
    pf = prefetch(d, cfg)
    out = []
    koff = 0
    n = n_passes(d)
    for k in range(n):
        kb = kbytes_of_pass(d, k)
        if d.wcomp:
            ko = 0 if k == 0 else (None if kends is None else kends[k - 1])
            kk = None if ko is None else max(0, d.kbytes - ko)
        else:
            ko = koff
            kk = kb if d.kbytes == 0 else max(0, min(kb, d.kbytes - koff))
        out.append({"NP_M1": np_of_pass(d, k) - 1, "HALF": (k & 1) if pf else 0,
                    "LAST": int(k == n - 1), "KOFF": ko, "KBYTES": kk})
        koff += kb
    return out


# LC/PC bus packing (positions and widths of lsn_defs.vh), for testbenches
# that compare the whole bus.
LC_LAYOUT = [
    ("H_M1", 10), ("W_M1", 10), ("NIN_M1", 10), ("CPG_M1", 7), ("NGRP_M1", 3),
    ("CPGL_M1", 7), ("KH_M1", 3), ("KW_M1", 3), ("PADT", 3), ("PADB", 3),
    ("PADL", 3), ("PADR", 3), ("NOUT_M1", 10), ("NP_M1", 8), ("CLOG2", 2),
    ("SHIFT", 5), ("RELU", 1), ("POOL", 1), ("POOLC", 1), ("INT8", 1), ("WCOMP", 1),
    ("HCV_M1", 10),
    ("WCV_M1", 10), ("HO_M1", 10), ("WO_M1", 10), ("NSTR_M1", 10), ("KHKW", 6),
    ("SEGF", 13), ("SEGL", 13), ("IN_BASE", 40), ("IN_STR", 32), ("KBASE", 40),
    ("OUT_BASE", 40), ("OUT_STR", 32), ("TAG", 16), ("KBYTES", 32),
]
PC_LAYOUT = [
    ("IDX", 10), ("NP_M1", 8), ("OSEG", 14), ("KOFF", 32), ("KBYTES", 32),
    ("OUT_BASE", 40), ("FIRST", 1), ("LAST", 1), ("RESID", 1), ("KHALF", 1),
]


def bus_value(values, layout):
    """Pack a dict of field values into the integer value of the bus."""
    v = 0
    pos = 0
    for name, width in layout:
        v |= (values[name] & ((1 << width) - 1)) << pos
        pos += width
    return v


def wb_block(status, tag, out_bytes=0, out_crc=0, kernel_crc=0):
    """The 16 bytes written back at descriptor + 0x70."""
    return struct.pack("<IIII", (status & 0xFF) | (tag & 0xFFFF) << 16,
                       out_bytes & 0xFFFFFFFF, out_crc & 0xFFFFFFFF,
                       kernel_crc & 0xFFFFFFFF)


def example():
    """The worked example of the descriptor page."""
    return Desc(next=0, last=1, irq=1, relu=1, pool=1, pool_ceil=0, crc_check=1,
                tag=0x0003, in_base=0x10_0010_0000, in_stride=0x2_0000,
                h=64, w=64, nin=16, cpg=16, kh=3, kw=3, pad_top=1, pad_bottom=1,
                pad_left=1, pad_right=1, kbase=0x8_0000, out_base=0x20_0000,
                out_stride=0x1_0000, nout=32, np=16, clog2=1, shift=8)


if __name__ == "__main__":
    ex = example()
    raw = pack(ex)
    for off in range(0, 0x70, 16):
        words = struct.unpack_from("<IIII", raw, off)
        print("0x%02X: %s" % (off, " ".join("%08X" % x for x in words)))
    print(raw[:0x70].hex())
    for c in (FRONT_CAMERA, DRIVER_MONITOR):
        print(c["name"], validate(raw, c))
    print(layer_fields(unpack(raw)))
    for pc in pass_fields(unpack(raw)):
        print(pc)
    print("blob", blob_bytes(ex))
