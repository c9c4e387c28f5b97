#!/usr/bin/env python3
"""Write a named layer case: <prefix>.mem (memory image) and <prefix>.json (expected).

The cases are the project's own small layers and networks with random weights, shaped
after the workloads of the NullHop paper (section V). Every case has a fixed seed. A case
function takes (rng, cfg) and returns its layers, or (layers, bench, rules) with the
memory-model settings and the extra counter rules of lsn_case.write_case. K and NP come
from lsn_case.redistribute (NullHop's workload redistribution) unless the case fixes them;
SHIFT is chosen from the sums (Layer.auto_shift) where the case leaves it open.
"""
import argparse
import sys

import numpy as np

import lsn_case as L


def case_dir3x3(rng, cfg):
    # 3x3, stride 1, same padding, single pass, K=1, ReLU, no pooling.
    return [L.Layer(rng, 16, 16, 16, 16, 3, 3, (1, 1, 1, 1), shift=7, density=0.5, tag=0x33)]


def case_chain2(rng, cfg):
    # Two layers: the second reads the first's output (one group per pass of the first).
    l1 = L.Layer(rng, 12, 12, 8, 16, 3, 3, (1, 1, 1, 1), shift=6, density=0.6, tag=0x11)
    l2 = L.Layer(rng, 12, 12, 16, 8, 3, 3, (1, 1, 1, 1), cpg=16, shift=8, tag=0x12)
    return [l1, l2]


def case_pool7x7(rng, cfg):
    # 7x7 with padding at all four borders and 2x2 ceil pooling on an odd size.
    return [L.Layer(rng, 13, 11, 4, 8, 7, 7, (3, 3, 3, 3), shift=9, pool=True, pool_ceil=True,
                    density=0.4, tag=0x77)]


def case_cluster(rng, cfg):
    # Cluster reduction with Nout < M: K=2, two passes.
    return [L.Layer(rng, 10, 10, 6, 24, 3, 3, (1, 1, 1, 1), np_=16, clog2=1, shift=7,
                    density=0.5, tag=0x2C)]


def layer(rng, cfg, h, w, nin, nout, kh, kw, pads, cpg=None, **kw_args):
    """A layer with K and NP chosen by workload redistribution for the configuration."""
    r = L.redistribute(nin, nout, kh, kw, L.CONFIGS[cfg])
    if r is None:
        raise SystemExit(f"{kh}x{kw}, {nin} input maps: no cluster size fits a kernel bank "
                         f"of the {cfg} configuration")
    clog2, np_ = r
    kw_args.setdefault("shift", None)
    return L.Layer(rng, h, w, nin, nout, kh, kw, pads, cpg=cpg, np_=np_, clog2=clog2,
                   **kw_args)


def chain(rng, cfg, first, specs):
    """A chain: first = (H, W, NIN, fmap or None); specs = one dict per layer with
    nout, kh, kw, pads and Layer options. Each later layer reads the previous one's
    output (NIN = NOUT, CPG = NP of the previous layer)."""
    h, w, nin, fmap = first
    cpg = None
    out = []
    for i, sp in enumerate(specs):
        sp = dict(sp)
        nout, kh, kw, pads = sp.pop("nout"), sp.pop("kh"), sp.pop("kw"), sp.pop("pads")
        lay = layer(rng, cfg, h, w, nin, nout, kh, kw, pads, cpg=cpg, tag=0x100 + i,
                    fmap=fmap if i == 0 else None, **sp)
        out.append(lay)
        h, w = lay.expected_output_shape()
        nin, cpg = nout, lay.np
    return out


def event_histogram(rng, h, w, events, blobs):
    """Two-channel DVS event histogram (ON and OFF polarity counts per pixel, NullHop
    section V-C; the DVS integration paper, section III): events drawn around a few
    moving-object centres, counts scaled like its normalized Q8 frame. Sparse."""
    hist = np.zeros((h, w, 2), dtype=np.int64)
    cy = rng.uniform(0.3 * h, 0.7 * h, size=blobs)
    cx = rng.uniform(0.3 * w, 0.7 * w, size=blobs)
    for _ in range(events):
        b = rng.integers(blobs)
        y = int(np.clip(rng.normal(cy[b], h / 10), 0, h - 1))
        x = int(np.clip(rng.normal(cx[b], w / 10), 0, w - 1))
        hist[y, x, rng.integers(2)] += 1
    return np.minimum(hist * 40, 1023).astype(np.int16)


def case_evhist(rng, cfg):
    # Five-layer 64x64 two-channel event-histogram classifier, shaped after RoshamboNet
    # (NullHop, section V-C): 5x5 first layer, 2x2 pooling on the first four layers, a
    # 1x1 classifier layer with four outputs (rock, paper, scissors, background).
    fmap = event_histogram(rng, 64, 64, 2000, 3)
    return chain(rng, cfg, (64, 64, 2, fmap), [
        dict(nout=16, kh=5, kw=5, pads=(2, 2, 2, 2), pool=True),
        dict(nout=32, kh=3, kw=3, pads=(1, 1, 1, 1), pool=True),
        dict(nout=64, kh=3, kw=3, pads=(1, 1, 1, 1), pool=True),
        dict(nout=128, kh=3, kw=3, pads=(1, 1, 1, 1), pool=True),
        dict(nout=4, kh=1, kw=1, pads=(0, 0, 0, 0), relu=False),
    ])


def case_face36(rng, cfg):
    # 36x36 face detector, shaped after the face-detector CNN (NullHop, section V-D):
    # one channel of accumulated events, 5x5 without padding, three pooled layers and a
    # 1x1 layer with two outputs (face, no face).
    acc = event_histogram(rng, 36, 36, 1500, 2)
    fmap = (acc[:, :, :1] + acc[:, :, 1:]).astype(np.int16)
    return chain(rng, cfg, (36, 36, 1, fmap), [
        dict(nout=16, kh=5, kw=5, pads=(0, 0, 0, 0), pool=True),
        dict(nout=16, kh=3, kw=3, pads=(1, 1, 1, 1), pool=True),
        dict(nout=32, kh=3, kw=3, pads=(1, 1, 1, 1), pool=True),
        dict(nout=2, kh=1, kw=1, pads=(0, 0, 0, 0), relu=False),
    ])


def case_mixed(rng, cfg):
    # Mixed kernels 1x1 to 7x7, square and not, 16 to 128 output maps (a 24-map layer
    # too), every kernel size of the requirements in one chain.
    return chain(rng, cfg, (16, 16, 8, None), [
        dict(nout=16, kh=1, kw=1, pads=(0, 0, 0, 0)),
        dict(nout=24, kh=3, kw=5, pads=(1, 1, 2, 2)),
        dict(nout=32, kh=7, kw=7, pads=(3, 3, 3, 3), pool=True),
        dict(nout=64, kh=5, kw=5, pads=(2, 2, 2, 2)),
        dict(nout=128, kh=1, kw=7, pads=(0, 0, 3, 3)),
        dict(nout=16, kh=7, kw=1, pads=(3, 3, 0, 0)),
        dict(nout=32, kh=4, kw=6, pads=(1, 2, 2, 3)),
        dict(nout=16, kh=2, kw=2, pads=(0, 1, 0, 1), pool=True, pool_ceil=True),
    ])


def case_vgg256(rng, cfg):
    # VGG-style layer (VGG19 layers 5-8, NullHop section V-A): 256 input maps in two
    # groups of 128, 256 output maps in two passes of 128. 8x8 map (simulation time).
    return [layer(rng, cfg, 8, 8, 256, 256, 3, 3, (1, 1, 1, 1), cpg=128, density=0.5,
                  tag=0x256)]


def case_vgg512(rng, cfg):
    # VGG-style layer with 4,608-weight clusters (VGG19 layers 10-16, NullHop section
    # V-A): 512 input maps in four groups, 3x3, so 4,608 weights per output map: K = 2
    # on front-camera (2,304 per bank), 64 maps per pass, 128 maps in two passes.
    return [layer(rng, cfg, 8, 8, 512, 128, 3, 3, (1, 1, 1, 1), cpg=128, density=0.5,
                  tag=0x512)]


def case_l3x3_128(rng, cfg):
    # 3x3, 128 input and 128 output maps, 32x32 map, 25% density.
    return [layer(rng, cfg, 32, 32, 128, 128, 3, 3, (1, 1, 1, 1), density=0.25, tag=0x128)]


def case_slow_input(rng, cfg):
    # The decoder catching the unpacker on the last rows of a stripe: the AXI memory model
    # answers reads of the input region only after 4,000 bus cycles (8,000 on
    # driver-monitor), at full rate once due, while the kernel blob comes at the normal
    # latency. With at most 16 bursts of 16 beats outstanding, the input arrives at no
    # more than 256 beats per latency, slower than the layer's MAC work (3x3, K = 8 on
    # front-camera), so the row FSMs wait on the writer for the last row of every stripe.
    # STALL_INPUT must then be at least 30% of that arrival time (in core cycles, 1.25 per
    # bus cycle). (A region that also holds RVALID low mid-burst stalls every other read
    # behind it, as the memory model never interleaves bursts: the kernel load then
    # waits instead, so the slow region delays only the first beat.)
    lay = layer(rng, cfg, 16, 16, 64, 16, 3, 3, (1, 1, 1, 1), density=0.5, tag=0x51)
    beat = L.CONFIGS[cfg]["beat"]
    lat = 4000 if cfg == "fc" else 8000
    in_beats = sum(L.ceil_div(len(s), beat) for s in lay.input_streams())
    t_in = in_beats * lat / 256 * 1.25
    assert t_in > 2 * lay.lane_cycles(), "the case must be input-bound"

    def rules(exp):
        return {"STALL_INPUT": {"min": int(0.3 * t_in)}}
    return [lay], {"slow_input": (lat, 100)}, rules


def case_cnt_write(rng, cfg):
    # Output-bound layer for the output stall counters: 1x1, 3 in, 16 out, K = 8 (as
    # Giga1Net's first layer, NullHop section V-B), dense positive input and weights (no
    # zero segment, every output non-zero), WREADY in 50% of the bus cycles. The write
    # side then moves at most 4 words per bus cycle (3.2 per core cycle) while PRE could
    # send 6.8 per core cycle (PRE page, Throughput) and the slices need one cycle per
    # column: PRE waits on wd_ready (STALL_OUTPUT, PRE page) for at least half of the
    # difference.
    #
    # STALL_BARRIER counts the cycles in which a slice holds a hand-off and has no credit
    # (controllers page, Column hand-off; the counter ORs the slices). From its first
    # broadcast to its last hand-off the lead slice (slice 0) spends each cycle on one
    # broadcast per lane entry (E = 256 columns x ceil(3/K) channels of lane 0: 256 on
    # front-camera, K = 8; 512 on driver-monitor, K = 2), at the barrier, or waiting for
    # an entry. Its last hand-off cannot come before the write channel has taken every
    # output word except those that fit downstream of the barrier (B): the four credited
    # columns of the slice and PRE's 32 chunk slots (PRE page, Column buffers and credits,
    # Pipeline: a unit is issued only into a free chunk slot; here a chunk is one column of
    # 16 values, a 17-word segment), the aligner and the two encoder stages (a segment
    # each), pack (32 words and its 8-word output register), the word stream's two skid
    # buffers (partitions page: two bundles of 8 words each), the write DMA's packer
    # (BW + 8 words), beat stage, 64-beat buffer, 3-beat read pipeline and 4-beat W FIFO
    # (write DMA page, Pipeline) and the AXI W crossing FIFO of 16 beats (integration
    # page): 1,455 words on front-camera, 1,099 on driver-monitor, about a third and a
    # quarter of the N = 4,352 output words. At WREADY in half the bus cycles the rest
    # takes T = (N - B) / (BW / 2) bus cycles, 1.25 core cycles each, so
    # STALL_BARRIER >= T - E - X, where X is the lead slice's wait for entries while the
    # buffers fill (until then the input side sets the rate: the IDP delivers a 48-pixel
    # row in more cycles than the lead slice's 16 or 32 entries take; IDP page,
    # Throughput). The pages do not bound X, and WREADY is random, so the rule allows
    # half of T - E for both.
    lay = layer(rng, cfg, 16, 16, 3, 16, 1, 1, (0, 0, 0, 0), density=1.0, relu=False,
                shift=4, tag=0x3B)
    lay.fmap = rng.integers(1, 300, size=lay.fmap.shape).astype(np.int16)
    lay.weights = rng.integers(1, 60, size=lay.weights.shape).astype(np.int16)
    lay.bias = rng.integers(16, 2000, size=lay.bias.shape).astype(np.int32)
    beat_words = L.CONFIGS[cfg]["beat"] // 2
    out_words = 16 * (16 * 16 + 16)          # HO rows of WO*16 values and WO segments
    t_wr = out_words / (beat_words * 0.5) * 1.25
    t_pre = out_words / 6.8
    seg = 17                                 # words of one column's segment
    credits, chunk_slots = 4, 32
    buf_pre = (credits + chunk_slots + 3) * seg + 32 + 8
    buf_link = 2 * 2 * 8
    buf_wdma = (beat_words + 8) + beat_words * (1 + 64 + 3 + 4)
    buf_cdc = 16 * beat_words
    held = buf_pre + buf_link + buf_wdma + buf_cdc
    t_rest = (out_words - held) / (beat_words * 0.5) * 1.25
    k = 1 << lay.clog2
    entries = 16 * 16 * L.ceil_div(3, k)     # lane 0's entries (lead slice)

    def rules(exp):
        return {"STALL_OUTPUT": {"min": int(0.5 * (t_wr - t_pre))},
                "STALL_BARRIER": {"min": int(0.5 * (t_rest - entries))},
                "ZERO_SKIP": {"eq": 0}}
    return [lay], {"p_wready": 50}, rules


def case_cnt_zero(rng, cfg):
    # Zero skipping and the kernel stall: a 3x3 two-pass layer whose input has all-zero
    # rows, all-zero column runs and scattered pixels (many zero segments, of every run
    # length), read with a 150-cycle memory latency: ZERO_SKIP within the bounds the
    # stream implies (Layer.zero_skip_bounds) and STALL_KERNEL at least the latency in
    # each pass.
    nout = 2 * L.CONFIGS[cfg]["m"] // 8
    lay = layer(rng, cfg, 16, 16, 16, nout, 3, 3, (1, 1, 1, 1), density=0.3, tag=0x2E)
    lay.np = nout // 2
    lay.clog2 = L.redistribute(16, lay.np, 3, 3, L.CONFIGS[cfg])[0]
    lay.fmap[3:6, :, :] = 0
    lay.fmap[:, 5:12, :] = 0
    lay.fmap[12, :, :] = 0
    return [lay], {"rd_latency": 150}, None


# ----------------------------------------------------------------------------- INT8 mode
def case_i8_3x3(rng, cfg):
    # INT8 3x3 layer, same padding, one pass of 32 maps (each MAC block carries two maps),
    # K=1, ReLU.
    return [L.Layer(rng, 16, 16, 16, 32, 3, 3, (1, 1, 1, 1), shift=None, density=0.5,
                    tag=0x83, int8=True)]


def case_i8_chain(rng, cfg):
    # A chain of three INT8 layers, each reading the previous one's INT8 output streams:
    # 3x3 with two passes (NP = 24 of 40 maps: groups of 24 and 16 for the next layer),
    # 3x3 with 2x2 floor pooling, 1x1 without ReLU.
    l1 = L.Layer(rng, 14, 12, 6, 40, 3, 3, (1, 1, 1, 1), np_=24, shift=None, density=0.6,
                 tag=0x81, int8=True)
    l2 = L.Layer(rng, 14, 12, 40, 20, 3, 3, (1, 1, 1, 1), cpg=24, shift=None, pool=True,
                 tag=0x82, int8=True)
    l3 = L.Layer(rng, 7, 6, 20, 10, 1, 1, (0, 0, 0, 0), cpg=20, shift=None, relu=False,
                 tag=0x83, int8=True)
    return [l1, l2, l3]


def case_i8_pool7x7(rng, cfg):
    # INT8 7x7 with padding at all four borders and pooling on odd sizes: 13x11 with ceil
    # pooling (convolution 13x11 -> 7x6), then 7x6 with floor pooling (7x6 -> 3x3).
    l1 = L.Layer(rng, 13, 11, 4, 8, 7, 7, (3, 3, 3, 3), shift=None, pool=True,
                 pool_ceil=True, density=0.4, tag=0x87, int8=True)
    l2 = L.Layer(rng, 7, 6, 8, 6, 7, 7, (3, 3, 3, 3), cpg=8, shift=None, pool=True,
                 tag=0x88, int8=True)
    return [l1, l2]


def case_i8_k2(rng, cfg):
    # INT8 cluster reduction with K=2 and two passes: 2*M/K maps in the first pass (64 on
    # front-camera, 32 on driver-monitor), the rest in the second.
    np_ = 2 * L.CONFIGS[cfg]["m"] // 2
    return [L.Layer(rng, 10, 10, 6, np_ + 8, 3, 3, (1, 1, 1, 1), np_=np_, clog2=1,
                    shift=None, density=0.5, tag=0x82C, int8=True)]


def case_i8_k8(rng, cfg):
    # INT8 cluster reduction with K=8 (front-camera): 24 input maps, 3x3, 32 = 2*M/K maps
    # in one pass, so every MAC block of the 16 clusters carries two maps.
    if cfg != "fc":
        raise SystemExit("i8_k8 needs K=8 <= C: front-camera only")
    return [L.Layer(rng, 10, 10, 24, 32, 3, 3, (1, 1, 1, 1), np_=32, clog2=3, shift=None,
                    density=0.5, tag=0x88C, int8=True)]


CASES = {
    "dir3x3": case_dir3x3,
    "chain2": case_chain2,
    "pool7x7": case_pool7x7,
    "cluster": case_cluster,
    "evhist": case_evhist,
    "face36": case_face36,
    "mixed": case_mixed,
    "vgg256": case_vgg256,
    "vgg512": case_vgg512,
    "l3x3_128": case_l3x3_128,
    "slow_input": case_slow_input,
    "cnt_write": case_cnt_write,
    "cnt_zero": case_cnt_zero,
    "i8_3x3": case_i8_3x3,
    "i8_chain": case_i8_chain,
    "i8_pool7x7": case_i8_pool7x7,
    "i8_k2": case_i8_k2,
    "i8_k8": case_i8_k8,
}

# The kernel-path cases (compressed weights, next-pass prefetch) live in their own
# module beside this one when it is present.
try:
    import kcases  # noqa: E402
except ModuleNotFoundError as e:
    if e.name != "kcases":
        raise
else:
    CASES.update(kcases.CASES)

# The cases that stress the input side's pixel-FIFO boundary, likewise.
try:
    import pxcases  # noqa: E402
except ModuleNotFoundError as e:
    if e.name != "pxcases":
        raise
else:
    CASES.update(pxcases.CASES)


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("case", choices=sorted(CASES))
    ap.add_argument("prefix")
    ap.add_argument("--config", default="fc", choices=["fc", "dm"])
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    got = CASES[args.case](rng, args.config)
    layers, bench, rules = (got, None, None) if isinstance(got, list) else got
    exp = L.write_case(args.prefix, layers, cfg=args.config, bench=bench, rules=rules)
    print(f"{args.case}: {len(exp['layers'])} layer(s), "
          f"{sum(x['out_bytes'] for x in exp['layers'])} output bytes expected")
    for i, x in enumerate(exp["layers"]):
        h, w, nin, cpg, kh, kw, pads, nout, np_, k, shift, pool, ceil_ = x["shape"]
        print(f"  layer {i}: {h}x{w}x{nin} (CPG {cpg}) {kh}x{kw} pads {pads} -> {nout} maps, "
              f"K={k} NP={np_} SHIFT={shift} pool={pool}{' ceil' if ceil_ else ''}: "
              f"{x['mac_products']} MAC-block products, busiest lane {x['lane_cycles']} "
              f"cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
