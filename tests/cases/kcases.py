"""Directed layer cases of the kernel path: compressed weights (WCOMP) at 0%, 25%, 50%
and 100% weight density, an all-zero kernel, multi-pass layers with and without
next-pass prefetch.

Registered in gen_case.py's CASES (each case function takes (rng, cfg) and returns its
layers); the layers come from lsn_case.Layer (int8, wcomp, wt_density), their blobs from
tests/cases/lsn_wcomp.py. Prefetch (sequencer page, Kernel passes): a layer prefetches
when ceil(NIN/K)*KH*KW fits half a kernel bank (KB_WORDS/2 words).
"""
import lsn_case as L


def _m(cfg):
    return L.CONFIGS[cfg]["m"]


def case_wcomp_d0(rng, cfg):
    # 0% weight density: every segment of the compressed part is an all-zero map, the
    # output is the rescaled bias; two passes
    m = _m(cfg)
    return [L.Layer(rng, 12, 12, 16, m + m // 2, 3, 3, (1, 1, 1, 1), np_=m, shift=4,
                    density=0.5, wcomp=True, wt_density=0.0, tag=0xC0)]


def case_wcomp_d25(rng, cfg):
    # 25% weight density, INT16, three passes (the last one shorter), prefetch
    m = _m(cfg)
    return [L.Layer(rng, 12, 12, 24, 2 * m + 8, 3, 3, (1, 1, 1, 1), np_=m, shift=None,
                    density=0.5, wcomp=True, wt_density=0.25, tag=0xC1)]


def case_wcomp_d50(rng, cfg):
    # 50% weight density, INT16, K = 2, 5x5 with pooling; Np' of 12 maps (an odd
    # number of 8-weight chunks per tap)
    return [L.Layer(rng, 14, 14, 10, 12, 5, 5, (2, 2, 2, 2), np_=12, clog2=1, shift=None,
                    pool=True, density=0.4, wcomp=True, wt_density=0.5, tag=0xC2)]


def case_wcomp_d100(rng, cfg):
    # 100% weight density (every segment full: the compressed part is larger than the
    # dense one), INT16, two passes
    m = _m(cfg)
    return [L.Layer(rng, 10, 10, 12, m + 20, 3, 3, (1, 1, 1, 1), np_=m, shift=None,
                    density=0.5, wcomp=True, wt_density=1.0, tag=0xC3)]


def case_wcomp_i8(rng, cfg):
    # INT8 with compressed weights at 25% density, 2*M maps in one pass (two per MAC
    # block: 256 on front-camera), then a second INT8 layer at 50% reading it
    m = _m(cfg)
    npa = min(128, 2 * m)  # the next layer reads a pass as one group of at most 128
    l1 = L.Layer(rng, 12, 12, 8, 2 * m, 3, 3, (1, 1, 1, 1), np_=2 * m, shift=None,
                 density=0.5, int8=True, wcomp=True, wt_density=0.25, tag=0xC4)
    if npa != 2 * m:
        return [l1]
    l2 = L.Layer(rng, 12, 12, 2 * m, 24, 3, 3, (1, 1, 1, 1), cpg=npa, np_=24,
                 shift=None, int8=True, wcomp=True, wt_density=0.5, tag=0xC5)
    return [l1, l2]


def case_kzero(rng, cfg):
    # an all-zero kernel in dense form (VERSION 0x01), then compressed (every map word
    # zero) in the next layer
    m = _m(cfg)
    l1 = L.Layer(rng, 10, 10, 8, 16, 3, 3, (1, 1, 1, 1), np_=16, shift=2, density=0.6,
                 wt_density=0.0, tag=0xC6)
    l2 = L.Layer(rng, 10, 10, 16, m, 3, 3, (1, 1, 1, 1), cpg=16, np_=m, shift=2,
                 wcomp=True, wt_density=0.0, tag=0xC7)
    return [l1, l2]


def case_kpass_pf(rng, cfg):
    # three passes whose kernels fit half a bank: passes 1 and 2 prefetched; dense and
    # compressed layers in a chain
    m = _m(cfg)
    l1 = L.Layer(rng, 10, 10, 16, 3 * m, 3, 3, (1, 1, 1, 1), np_=m, shift=None,
                 density=0.5, tag=0xD0)
    l2 = L.Layer(rng, 10, 10, 3 * m, 2 * m + 4, 3, 3, (1, 1, 1, 1), cpg=m, np_=m,
                 shift=None, wcomp=True, wt_density=0.5, tag=0xD1)
    return [l1, l2]


def case_kpass_nopf(rng, cfg):
    # two passes whose kernel needs more than half a bank (no prefetch): front-camera
    # 256 input maps 3x3 (2,304 words > 2,048), driver-monitor 64 maps (576 > 512)
    m = _m(cfg)
    nin = 256 if cfg == "fc" else 64
    return [L.Layer(rng, 8, 8, nin, 2 * m, 3, 3, (1, 1, 1, 1), cpg=min(128, nin), np_=m,
                    shift=None, density=0.5, wcomp=True, wt_density=0.5, tag=0xD2)]


def case_kpass_nopf_grp(rng, cfg):
    # the layers of top_kpath_nopf at the configuration's size, as a chain: a dense
    # layer, then a compressed one (50% weights), each of two passes of NP = M maps, K =
    # 1, 8x8, whose kernel needs more than half a bank (front-camera 256 input maps 3x3,
    # driver-monitor 64); the compressed layer reads the dense layer's two pass streams
    # as two input groups (CPG = M), so its kernel passes start after a pass of another
    # kernel format and its input comes in two groups
    m = _m(cfg)
    nin = 256 if cfg == "fc" else 64
    l1 = L.Layer(rng, 8, 8, nin, nin, 3, 3, (1, 1, 1, 1), cpg=min(128, nin), np_=m,
                 shift=None, density=0.5, tag=0xD3)
    l2 = L.Layer(rng, 8, 8, nin, 2 * m, 3, 3, (1, 1, 1, 1), cpg=m, np_=m, shift=None,
                 wcomp=True, wt_density=0.5, tag=0xD4)
    return [l1, l2]


CASES = {
    "wcomp_d0": case_wcomp_d0,
    "wcomp_d25": case_wcomp_d25,
    "wcomp_d50": case_wcomp_d50,
    "wcomp_d100": case_wcomp_d100,
    "wcomp_i8": case_wcomp_i8,
    "kzero": case_kzero,
    "kpass_pf": case_kpass_pf,
    "kpass_nopf": case_kpass_nopf,
    "kpass_nopf_grp": case_kpass_nopf_grp,
}
