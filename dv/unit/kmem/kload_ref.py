"""Kernel-loader model for the INT8, compressed-weight and prefetch cases of lsn_kmem_loader.

Written from the kernel memory page (Blob format; INT8 and compressed blobs; lsn_kmem_loader:
kernel passes, done levels, beats taken, kd_stop, byte offset, CRC, format errors) and
the descriptor page (INT8 and compressed weights), independently of the RTL. The blobs
come from tests/cases/lsn_wcomp.py. run_kmem.py calls gen_kload() for the stimulus
(records L2, C, S..s, WT, WD, FL of tb_kmem_loader.sv) and check_kload() on the bench log.

Cases:
  int8   dense INT8 layers, every K, Np' 1..2M/K, kernel sizes, random kd gaps;
         one kernel pass per pass (kp_start with pass_start, half 0)
  wcomp  compressed INT16 and INT8 layers at 0%, 25%, 50% and 100% weight density,
         INT16 passes with an odd chunk count, padding entries not zero, stale beats
         (the previous kernel pass's generation) after kp_start; the stream runs to
         KERNEL_BYTES and must stop at each part's end (kd_stop)
  pf     next-pass prefetch: kernel pass k+1 loaded into half (k+1) & 1 while pass k
         runs, pass_start alone before, during and after the prefetch load, dense and
         compressed, both modes
  err    one format error per layer: PADB, PADV, PADW (compressed), PAST and SHORT
         (dense INT16, dense INT8 and compressed), each with its address; the layer
         is flushed after the error and the next one loads normally
  nopf   multi-pass layers without prefetch whose kernel needs more than half a bank
         (the shape of top_kpath_nopf, dense then compressed; INT8, K = 2, an odd chunk
         count, 7x7 with K = C): every kernel pass with its pass_start, half 0, bank
         addresses past KB_WORDS/2, kl_kend and the CRC pass after pass
  ovr    compressed parts whose maps overrun them (kernel memory page, Overrun of a
         compressed part): the last segment of the last part claims values past the blob
         (PAST at KERNEL_BASE + KERNEL_BYTES rounded down to 16), or of an earlier part, so
         that the later parts are read from shifted offsets (the first check that the
         shifted bytes fail, found by walk_blob()); INT16 and INT8; each layer flushed
         after the error and the next one loaded normally
  abort  a flush or a layer_start in every cycle of a part's load, each kind of load, then
         the same layer in full (gen_abort)
  stall  a stall of the stream before every beat of a part (gen_stall)
  errstall, shortstall
         each format error with the stream idle, offered or taken in the failing cycle
         (gen_errstall; shortstall: SHORT of a compressed part, errstall the others)
  stop   kd_stop with the rest of the region arriving before the next kernel pass
         (gen_stop)
  beat   the loader's beat decision (kernel memory page, Beat decision timing): compressed
         parts whose last segment ends at every word of the 8-word padding unit and of
         the beat (INT16 pairs, INT16 halves, INT8), loaded part after part with kd_stop
         and the rest of each region offered; SHORT of a last part ending at each of
         those words with a stall before each of its last beats (the SHORT compare for
         the beat offsets with and without the failing cycle's beat); the beat after a
         stop: the next kernel pass issued in the cycle after kl_pass_done rises (d = 0)
         or one cycle later with the rest of the region and stale beats offered; dense
         INT16 and INT8 passes back to back and SHORT of a dense last part (gen_beat)
  beatstall
         a stall of one or two cycles before every beat of parts whose steps use the
         stored lengths of words written in the cycle before (INT8 pairs at 75% and 100%,
         INT16 halves of an odd chunk count, INT16 pairs at 75%; gen_beatstall)
  struct compressed parts built to reach every step kind at every buffer offset, every
         gather input of every output and every INT8 pair length (gen_struct)
  rate   compressed passes at 0%, 25%, 50% and 100% density with kd_valid always high:
         load cycles at most max(write steps, beats + END_SLACK) + RATE_SLACK (two chunks
         of a pair or one chunk per cycle out; one beat per cycle in but for the page's
         end-of-part allowance)
"""
import copy
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                                "tests", "cases"))
import lsn_wcomp as wc  # noqa: E402

RATE_SLACK = 32  # latency allowance per kernel pass: multiplies, header, extract, output stages
END_SLACK = 35  # the page's figure: near a part's end the look-ahead shrinks, at most about 35
# cycles more than the beat count for a part (kernel memory page, Rates)


def ceil_div(a, b):
    return -(-a // b)


# ------------------------------------------------------------------ layers and blobs
class KLayer:
    """One layer of a case: shape, mode, blob and its place in memory."""

    def __init__(self, rng, cfg, nin, kh, kw, clog2, np_, nout, int8, wcomp, density=0.5,
                 junk_pad=False, kbase=None):
        self.cfg = cfg
        self.nin, self.kh, self.kw, self.clog2 = nin, kh, kw, clog2
        self.np, self.nout, self.int8, self.wcomp = np_, nout, int8, wcomp
        self.npass = ceil_div(nout, np_)
        self.kbase = kbase if kbase is not None else int(rng.integers(0, 1 << 30)) << 4
        self.bias, self.w, self.pads = [], [], []
        self.parts, self.dense_parts = [], []
        for p in range(self.npass):
            npp = min(np_, nout - p * np_)
            b = rng.integers(-2**31, 2**31, npp)
            w = wc.sparse_weights(rng, (npp, nin, kh, kw), density, int8)
            rw = wc.row_weights(npp, int8)
            pad = None
            if junk_pad:
                lo, hi = (-128, 128) if int8 else (-32768, 32768)
                pad = rng.integers(lo, hi, nin * kh * kw * rw)
                pad = np.where(rng.random(pad.size) < density, pad, 0)
            self.bias.append(b)
            self.w.append(w)
            self.pads.append(pad)
            self.parts.append(bytearray(wc.pass_part(b, w, int8, wcomp, pad)))
            self.dense_parts.append(wc.pass_part(b, w, int8, False, pad))
        self.relayout()
        self.kbytes = len(self.blob)  # KERNEL_BYTES
        self.tail = bytes(rng.integers(0, 256, 4096, dtype=np.uint8))  # memory after the blob

    def relayout(self):
        self.offs = []
        blob = bytearray()
        for part in self.parts:
            self.offs.append(len(blob))
            blob += part
        self.blob = bytes(blob)

    def npp(self, p):
        return min(self.np, self.nout - p * self.np)

    def chunks(self, p):
        """Bias chunks and weight chunks of pass p (kernel memory page)."""
        npp = self.npp(p)
        per_tap = ceil_div(npp, 16) if self.int8 else ceil_div(npp, 8)
        return ceil_div(npp, 4), self.nin * self.kh * self.kw * per_tap

    def mem(self, lo, hi):
        """Bytes [lo, hi) of memory from KERNEL_BASE: the blob, then other data."""
        data = self.blob + self.tail
        assert hi <= len(data)
        return data[lo:hi]

    def lrec(self):
        return (f"L2 {self.nin - 1:x} {self.kh - 1:x} {self.kw - 1:x} {self.kh * self.kw:x} "
                f"{self.clog2:x} {self.nout - 1:x} {self.np - 1:x} {int(self.int8):x} "
                f"{int(self.wcomp):x} {self.kbytes & 0xFFFFFFFF:x} {self.kbase:x}")

    def region(self, k):
        """Kernel-client region of kernel pass k as the sequencer gives it (sequencer
        page, Kernel passes): dense KOFF(k), KBYTES(k) cut to KERNEL_BYTES - KOFF;
        compressed from the part's first byte to KERNEL_BYTES."""
        koff = self.offs[k]
        if self.wcomp:
            return koff, max(0, self.kbytes - koff)
        dense = wc.dense_pass_bytes(self.npp(k), self.nin, self.kh, self.kw, self.int8)
        return koff, max(0, min(dense, self.kbytes - koff))


M128 = (1 << 128) - 1


def chunk_level(got):
    """Observed writes as chunk writes: a kernel write whose enables cover both block
    halves (a pair of chunks t, t+1 of one tap, written in one cycle by the expander:
    kernel memory page, Stage X) is split into its low and its high chunk; each chunk
    write keeps the half of kw_data its blocks read (blocks 0..7: bits 127:0, blocks
    8..15: bits 255:128)."""
    out = []
    for g in got:
        if g[0] != "W":
            out.append(g)
            continue
        for h in (0, 1):
            m = (g[3] >> (8 * h)) & 0xFF
            if m:
                out.append(("W", g[1], g[2], m << (8 * h), g[4], g[5] & (M128 << (128 * h)),
                            g[6]))
    return out


def expected_writes(lay, k, half):
    """Bank and bias writes of kernel pass k in order, as chunk writes (kernel memory
    page, Placement and INT8 and compressed blobs): from the dense form of the part.
    A weight chunk t goes to blocks 8*(t & 1).. of its slice with its data in the half
    of kw_data those blocks read (the dense path sends {chunk, chunk}, the expander may
    write chunks t and t+1 of one tap in one cycle; chunk_level() splits both alike)."""
    L = lay.clog2
    K = 1 << L
    npp = lay.npp(k)
    khkw = lay.kh * lay.kw
    dense = lay.dense_parts[k]
    nbc, _ = lay.chunks(k)
    ev = []
    for t in range(nbc):
        chunk = int.from_bytes(dense[16 * t:16 * t + 16], "little")
        be = sum(1 << j for j in range(4) if 4 * t + j < npp)
        ev.append(("B", 4 * t, be, chunk, half))
    off = 16 * nbc
    per_tap = ceil_div(npp, 16) if lay.int8 else ceil_div(npp, 8)
    for c in range(lay.nin):
        for p in range(khkw):
            for t in range(per_tap):
                chunk = int.from_bytes(dense[off:off + 16], "little")
                off += 16
                if lay.int8:
                    mask = sum(1 << j for j in range(8) if 16 * t + 2 * j < npp)
                else:
                    mask = sum(1 << j for j in range(8) if 8 * t + j < npp)
                ev.append(("W", ((t >> 1) << L) | (c & (K - 1)), mask << (8 * (t & 1)),
                           (c >> L) * khkw + p, chunk << (128 * (t & 1)), half))
    assert off == len(dense)
    return ev


def write_steps(lay, k):
    """Kernel writes of pass k at the expander's rate (kernel memory page, Rates):
    bias chunks one per cycle; weight chunks in pairs (t even, t+1) of one tap, INT16
    when the chunks per tap are even (every segment pairs), INT8 two segments of one
    tap; otherwise one chunk per cycle."""
    nbc, nwc = lay.chunks(k)
    npp = lay.npp(k)
    taps = lay.nin * lay.kh * lay.kw
    if lay.int8:
        per_tap = ceil_div(npp, 16)
        return nbc + taps * ceil_div(per_tap, 2)
    per_tap = ceil_div(npp, 8)
    return nbc + (nwc // 2 if per_tap % 2 == 0 else nwc)


def check_image(tag, lay, k, got, half):
    """The placement rule of the descriptor and kernel memory pages on the image of the
    observed writes: weight (o', c, ky, kx) in MAC block j (INT16 j = o', INT8 j = o' >> 1,
    byte o' & 1 of the word) of slice (j >> 4)*K + c mod K, block j & 15, address
    (c >> L)*kh*kw + ky*kw + kx, half kp_half; bias of o' at entry o' of bank kp_half."""
    L = lay.clog2
    K = 1 << L
    img, bimg = {}, {}
    errs = []
    for g in got:
        if g[0] == "W":
            sl, be, ad, d, hf = g[1], g[2], g[3], g[4], g[5]
            if hf != half:
                errs.append(f"{tag}: kw_half {hf}, kp_half {half}")
                return errs
            for i in range(16):
                if be >> i & 1:
                    img[(sl, i, ad)] = (d >> (16 * i)) & 0xFFFF
        else:
            base, be, d, bk = g[1], g[2], g[3], g[4]
            if bk != half:
                errs.append(f"{tag}: bias_bank {bk}, kp_half {half}")
                return errs
            for j in range(4):
                if be >> j & 1:
                    v = (d >> (32 * j)) & 0xFFFFFFFF
                    bimg[base + j] = v - 2**32 if v >= 2**31 else v
    w = lay.w[k]
    npp = lay.npp(k)
    for o in range(npp):
        if bimg.get(o) != int(lay.bias[k][o]):
            errs.append(f"{tag}: bias {o} = {bimg.get(o)}, expected {int(lay.bias[k][o])}")
            return errs
        j = o >> 1 if lay.int8 else o
        for c in range(lay.nin):
            for ky in range(lay.kh):
                for kx in range(lay.kw):
                    key = ((j >> 4) * K + (c % K), j & 15,
                           (c >> L) * lay.kh * lay.kw + ky * lay.kw + kx)
                    word = img.get(key)
                    if word is None:
                        v = None
                    elif lay.int8:
                        v = (word >> (8 * (o & 1))) & 0xFF
                        v = v - 256 if v >= 128 else v
                    else:
                        v = word - 65536 if word >= 32768 else word
                    if v != int(w[o, c, ky, kx]):
                        errs.append(f"{tag}: weight o={o} c={c} ky={ky} kx={kx} at {key}: {v}, "
                                    f"expected {int(w[o, c, ky, kx])}")
                        return errs
    if len(bimg) != npp:
        errs.append(f"{tag}: {len(bimg)} biases written, Np' = {npp}")
    return errs


# ------------------------------------------------------------------ stimulus
class Stim:
    """Records of the bench's stimulus file, and what each kernel pass expects."""

    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.rng = rng
        self.bpb = cfg["AXI_DW"] // 8
        self.lines = []
        self.plan = []  # one entry per layer: dict(lay, kps=[...], err=None)

    def layer(self, lay, err=None):
        self.lines.append(lay.lrec())
        self.plan.append(dict(lay=lay, kps=[], err=err, flushed=False))

    def cmd(self, ps, kp, lay=None, p=0, k=0, half=0, phalf=0, inner=False):
        pre = "c" if inner else "C"
        npp_p = lay.npp(p) if (lay and ps) else 1
        npp_k = lay.npp(k) if (lay and kp) else 1
        last_p = int(lay is not None and p == lay.npass - 1)
        last_k = int(lay is not None and k == lay.npass - 1)
        self.lines.append(f"{pre} {ps:x} {kp:x} {p:x} {npp_p - 1:x} {int(p == 0):x} {last_p:x} "
                          f"{phalf:x} {npp_k - 1:x} {half:x} {last_k:x}")

    def stream(self, lay, k, gap_pct=0.0, stale=0, extra_after=None, inner_cmds=None,
               gaps=None, stop_tail=None):
        """The beats of kernel pass k's region; stale beats (of the previous
        generation, to be taken and dropped) first. inner_cmds: {beat index: (ps, kp,
        p, k, half, phalf)} commands issued before that beat. gaps: {beat index: idle
        cycles before it}, in place of the random gaps. stop_tail: (a, d, b, nxt) for a
        compressed part that ends before its region: the stream keeps offering beats
        after kd_stop (item n), a beats of the region after the part's end (the read DMA
        had delivered them before the stop reached it), then waits for kl_pass_done and
        d cycles (item w), issues pass nxt with its kernel pass (inner command) and
        offers b beats of the stopped region with the old generation."""
        koff, kb = lay.region(k)
        lo = koff // self.bpb * self.bpb
        hi = ceil_div(koff + kb, self.bpb) * self.bpb
        self.lines.append("S")
        rng = self.rng
        for _ in range(stale):
            data = int(rng.integers(0, 1 << 62))
            self.lines.append(f"b {int(rng.integers(0, 3)):x} 1 0 {data:x}")
        nb = (hi - lo) // self.bpb
        if stop_tail is not None:
            a, d, b, nxt = stop_tail
            self.lines.append("n")
            npart = len(lay.parts[k]) // self.bpb
            assert lo == lay.offs[k] and npart + a + b <= nb, "the tail is inside the region"
            nb = npart + a
        for i in range(nb):
            if inner_cmds and i in inner_cmds:
                ps, kp, p, kk, half, phalf = inner_cmds[i]
                self.cmd(ps, kp, lay, p, kk, half, phalf, inner=True)
            beat = int.from_bytes(lay.mem(lo + i * self.bpb, lo + (i + 1) * self.bpb), "little")
            if gaps is not None:
                gap = gaps.get(i, 0)
            else:
                gap = int(rng.integers(1, 5)) if rng.random() < gap_pct else 0
            self.lines.append(f"b {gap:x} 0 {int(lo + (i + 1) * self.bpb >= hi):x} {beat:x}")
        if stop_tail is not None:
            self.lines.append(f"w {d}")
            self.cmd(1, 1, lay, nxt, nxt, 0, 0, inner=True)
            for i in range(nb, nb + b):
                beat = int.from_bytes(lay.mem(lo + i * self.bpb, lo + (i + 1) * self.bpb),
                                      "little")
                self.lines.append(f"b 0 1 {int(lo + (i + 1) * self.bpb >= hi):x} {beat:x}")
        self.lines.append("s")

    def kpass(self, lay, k, half):
        self.plan[-1]["kps"].append(dict(k=k, half=half))

    def text(self):
        return "\n".join(self.lines + ["E"]) + "\n"


def random_shape(rng, cfg, int8, small=False):
    C, KBW = cfg["C"], cfg["KB_WORDS"]
    M = 16 * C
    while True:
        clog2 = int(rng.integers(0, C.bit_length()))
        K = 1 << clog2
        kh, kw = int(rng.integers(1, 8)), int(rng.integers(1, 8))
        nin = int(rng.integers(1, 8 if small else 24))
        if ceil_div(nin, K) * kh * kw > KBW:
            continue
        npm = (2 if int8 else 1) * M // K
        np_ = int(rng.integers(1, npm + 1)) if rng.random() < 0.7 else npm
        nout = int(rng.integers(np_, 2 * np_ + 1))
        return dict(nin=nin, kh=kh, kw=kw, clog2=clog2, np_=np_, nout=nout)


def plain_layer(st, lay, gap_pct=0.3, stale_max=0, passes=None):
    """Passes without prefetch: kp_start with each pass_start, half 0."""
    st.layer(lay)
    for p in range(lay.npass if passes is None else passes):
        st.cmd(1, 1, lay, p, p, 0, 0)
        st.kpass(lay, p, 0)
        st.stream(lay, p, gap_pct, stale=int(st.rng.integers(0, stale_max + 1)) if p else 0)
        st.lines.append("WD")


def gen_kload(case, cfg, rng):
    st = Stim(cfg, rng)
    C = cfg["C"]
    if case == "int8":
        # every K, small and large Np' (2M/K included), one layer each
        for clog2 in range(C.bit_length()):
            for big in (False, True):
                sh = random_shape(rng, cfg, True, small=not big)
                sh["clog2"] = clog2
                K = 1 << clog2
                while ceil_div(sh["nin"], K) * sh["kh"] * sh["kw"] > cfg["KB_WORDS"]:
                    sh["nin"] = max(1, sh["nin"] // 2)
                npm = 2 * 16 * C // K
                sh["np_"] = npm if big else int(rng.integers(1, npm + 1))
                sh["nout"] = sh["np_"] + int(rng.integers(0, sh["np_"] + 1))
                lay = KLayer(rng, cfg, **sh, int8=True, wcomp=False, density=0.8,
                             junk_pad=bool(rng.random() < 0.5))
                plain_layer(st, lay, gap_pct=float(rng.choice([0.0, 0.2, 0.6])),
                            passes=min(lay.npass, 2))
    elif case == "wcomp":
        for int8 in (False, True):
            for dens in (0.0, 0.25, 0.5, 1.0):
                sh = random_shape(rng, cfg, int8, small=True)
                lay = KLayer(rng, cfg, **sh, int8=int8, wcomp=True, density=dens,
                             junk_pad=bool(rng.random() < 0.5))
                plain_layer(st, lay, gap_pct=float(rng.choice([0.0, 0.3])), stale_max=3,
                            passes=min(lay.npass, 3))
        # INT16 with an odd chunk count: Np' <= 8 per tap row (one chunk), NIN*KH*KW odd
        for dens in (0.25, 1.0):
            lay = KLayer(rng, cfg, nin=3, kh=3, kw=1, clog2=0, np_=5, nout=13, int8=False,
                         wcomp=True, density=dens)
            assert lay.chunks(0)[1] % 2 == 1
            plain_layer(st, lay, gap_pct=0.2, stale_max=2)
        # a segment of all-zero weights between full ones; an all-zero pass
        lay = KLayer(rng, cfg, nin=4, kh=3, kw=3, clog2=0, np_=16, nout=32, int8=False,
                     wcomp=True, density=0.0)
        plain_layer(st, lay, gap_pct=0.0)
    elif case == "pf":
        for int8 in (False, True):
            for wcomp in (False, True):
                sh = random_shape(rng, cfg, int8, small=True)
                sh["nout"] = 3 * sh["np_"] + int(rng.integers(0, sh["np_"]))
                while ceil_div(sh["nin"], 1 << sh["clog2"]) * sh["kh"] * sh["kw"] > \
                        cfg["KB_WORDS"] // 2:
                    sh["nin"] = max(1, sh["nin"] // 2)
                lay = KLayer(rng, cfg, **sh, int8=int8, wcomp=wcomp,
                             density=float(rng.choice([0.25, 0.5])))
                st.layer(lay)
                # pass 0 with its kernel pass; then kernel pass k+1 while pass k runs
                st.cmd(1, 1, lay, 0, 0, 0, 0)
                st.kpass(lay, 0, 0)
                st.stream(lay, 0, 0.2)
                st.lines.append("WD")
                for k in range(1, lay.npass):
                    order = int(rng.integers(0, 3))
                    st.cmd(0, 1, lay, k - 1, k, k & 1, (k - 1) & 1)
                    st.kpass(lay, k, k & 1)
                    nb = max(1, (ceil_div(lay.region(k)[1], st.bpb)))
                    if order == 0:
                        # the prefetch completes, then pass k starts (kernel already loaded)
                        st.stream(lay, k, 0.2, stale=int(rng.integers(0, 3)))
                        st.lines.append("WD")
                        st.lines.append("WT 3")
                        st.cmd(1, 0, lay, k, k, k & 1, k & 1)
                        st.lines.append("WT 5")
                    elif order == 1:
                        # pass k starts while its kernel still loads
                        st.stream(lay, k, 0.3, inner_cmds={nb // 2: (1, 0, k, k, k & 1, k & 1)})
                        st.lines.append("WD")
                    else:
                        # the prefetch completes, pass k starts much later
                        st.stream(lay, k, 0.0)
                        st.lines.append("WD")
                        st.lines.append("WT 40")
                        st.cmd(1, 0, lay, k, k, k & 1, k & 1)
                        st.lines.append("WT 2")
    elif case == "err":
        kinds = ["PADB", "PADV", "PADW", "PAST_D16", "PAST_D8", "PAST_W", "SHORT_D16",
                 "SHORT_D8", "SHORT_W", "PAST_ODD"]
        for kind in kinds:
            lay, info = error_layer(rng, cfg, kind)
            st.layer(lay, err=info)
            for p in range(lay.npass):
                st.cmd(1, 1, lay, p, p, 0, 0)
                st.kpass(lay, p, 0)
                st.stream(lay, p, 0.2)
                st.lines.append("WD")
                if p >= info["pass"]:
                    break
            st.lines.append("FL")
            st.plan[-1]["flushed"] = True
            # the next layer loads normally after the flush
            sh = random_shape(rng, cfg, False, small=True)
            good = KLayer(rng, cfg, **sh, int8=bool(rng.random() < 0.5), wcomp=True,
                          density=0.5)
            plain_layer(st, good, 0.2, passes=1)
    elif case == "nopf":
        # Multi-pass layers without prefetch whose kernel does not fit half a bank
        # (ceil(NIN/K)*KH*KW > KB_WORDS/2; sequencer page, Kernel passes): kernel pass
        # k with the pass_start of pass k, half 0, so kw_addr runs past KB_WORDS/2 and
        # its MSB selects the half (kernel memory page, lsn_kbank); pass k's region
        # starts at the part's first byte, and a compressed region runs to
        # KERNEL_BYTES. First the shape of top_kpath_nopf (front-camera 256 input maps
        # 3x3, driver-monitor 64; NP = M, two passes), dense and then compressed at
        # 50% with no reset between them; then INT8, K = 2, an odd chunk count with a
        # shorter last pass, and 7x7 with K = C.
        M = 16 * C
        half = cfg["KB_WORDS"] // 2
        nin0 = cfg["KB_WORDS"] // 16
        nin_odd = (half // 9 + 1) | 1
        np_odd = 40 if C == 8 else 24
        shapes = [
            dict(nin=nin0, kh=3, kw=3, clog2=0, np_=M, nout=2 * M, int8=False, wcomp=False,
                 density=0.5),
            dict(nin=nin0, kh=3, kw=3, clog2=0, np_=M, nout=2 * M, int8=False, wcomp=True,
                 density=0.5),
            dict(nin=nin0, kh=3, kw=3, clog2=0, np_=2 * M, nout=4 * M, int8=True, wcomp=True,
                 density=0.5),
            dict(nin=2 * nin0, kh=3, kw=3, clog2=1, np_=M // 2, nout=M, int8=False, wcomp=True,
                 density=0.25),
            dict(nin=nin_odd, kh=3, kw=3, clog2=0, np_=np_odd, nout=2 * np_odd + 8, int8=False,
                 wcomp=True, density=1.0),
            dict(nin=C * (half // 49 + 1), kh=7, kw=7, clog2=C.bit_length() - 1, np_=M // C,
                 nout=2 * M // C, int8=False, wcomp=True, density=0.25),
        ]
        for sh in shapes:
            lay = KLayer(rng, cfg, **sh, junk_pad=bool(rng.random() < 0.5))
            K = 1 << lay.clog2
            words = ceil_div(lay.nin, K) * lay.kh * lay.kw
            assert half < words <= cfg["KB_WORDS"] and lay.npass >= 2, sh
            plain_layer(st, lay, gap_pct=float(rng.choice([0.0, 0.2])), stale_max=3)
    elif case == "ovr":
        for kind in ("OVR_LAST", "OVR_LAST8", "OVR_EARLY", "OVR_EARLY8", "OVR_LAST",
                     "OVR_EARLY8"):
            lay, info = overrun_layer(rng, cfg, kind)
            st.layer(lay, err=info)
            for p in range(info["pass"] + 1):
                st.cmd(1, 1, lay, p, p, 0, 0)
                st.kpass(lay, p, 0)
                st.stream(lay, p, 0.2)
                st.lines.append("WD")
            st.lines.append("FL")
            st.plan[-1]["flushed"] = True
            sh = random_shape(rng, cfg, False, small=True)
            good = KLayer(rng, cfg, **sh, int8=bool(rng.random() < 0.5), wcomp=True,
                          density=0.5)
            plain_layer(st, good, 0.2, passes=min(good.npass, 2))
    elif case == "rate":
        for int8 in (False, True):
            for dens in (0.0, 0.25, 0.5, 1.0):
                lay = KLayer(rng, cfg, nin=16, kh=3, kw=3, clog2=0, np_=16 * C,
                             nout=16 * C, int8=int8, wcomp=True, density=dens)
                st.layer(lay)
                st.cmd(1, 1, lay, 0, 0, 0, 0)
                st.kpass(lay, 0, 0)
                st.stream(lay, 0, 0.0)
                st.lines.append("WD")
                st.plan[-1]["rate"] = True
    elif case == "abort":
        gen_abort(st, cfg, rng)
    elif case == "stall":
        gen_stall(st, cfg, rng)
    elif case == "errstall":
        st.errstall_kinds = [k for k in ERRSTALL_KINDS if k != "SHORT_W"]
        gen_errstall(st, cfg, rng)
    elif case == "shortstall":
        st.errstall_kinds = ["SHORT_W"]
        gen_errstall(st, cfg, rng)
    elif case == "stop":
        gen_stop(st, cfg, rng)
    elif case == "struct":
        gen_struct(st, cfg, rng)
    elif case == "bias":
        gen_bias(st, cfg, rng)
    elif case == "beat":
        gen_beat(st, cfg, rng)
    elif case == "beatstall":
        gen_beatstall(st, cfg, rng)
    else:
        raise ValueError(case)
    return st


def load_bound(st, lay, k):
    """Cycles from kp_start within which the model's load of kernel pass k ends with no
    gap in the stream (the rate case's bound, kernel memory page, Rates)."""
    nbeats = len(lay.parts[k]) // st.bpb
    return max(write_steps(lay, k), nbeats + END_SLACK) + RATE_SLACK


def abort_shapes(cfg):
    """Small one-pass layers of each kind of load: compressed INT16 whose segments pair
    (chunks per tap even) and whose chunks do not pair (one chunk per tap, TC odd:
    the last segment a half), compressed INT8 in pairs, dense INT16 (half chunks on
    the 64-bit bus) and dense INT8."""
    return [
        dict(nin=2, kh=3, kw=3, clog2=0, np_=16, nout=16, int8=False, wcomp=True,
             density=0.5),
        dict(nin=3, kh=1, kw=3, clog2=0, np_=6, nout=6, int8=False, wcomp=True,
             density=0.75),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=32, nout=32, int8=True, wcomp=True,
             density=0.5),
        dict(nin=2, kh=2, kw=2, clog2=0, np_=16, nout=16, int8=False, wcomp=False,
             density=0.5),
        dict(nin=2, kh=2, kw=2, clog2=0, np_=24, nout=24, int8=True, wcomp=False,
             density=0.5),
    ]


def gen_abort(st, cfg, rng):
    """A flush (kind 0) or a layer_start (kind 1, the sequencer's abort and a new layer)
    in every cycle from the cycle after kp_start to past the end of the model's load,
    with no gap in the stream and again with random gaps; after each abort the same
    layer loads again in full and must be exact (the loader keeps nothing of the
    aborted part: its words buffered in the expander, a half chunk, a step in H or X)."""
    for sh in abort_shapes(cfg):
        lay = KLayer(rng, cfg, **sh, junk_pad=True)
        assert lay.npass == 1
        for gap_pct in (0.0, 0.3):
            gaps = {i: int(rng.integers(1, 4)) for i in range(len(lay.parts[0]) // st.bpb)
                    if rng.random() < gap_pct}
            top = load_bound(st, lay, 0) + sum(gaps.values()) + 4
            for j in range(top):
                for kind in (0, 1):
                    st.layer(lay)
                    st.plan[-1]["abort"] = dict(kind=kind, delay=j)
                    st.cmd(1, 1, lay, 0, 0, 0, 0)
                    st.kpass(lay, 0, 0)
                    st.lines.append(f"AB {j} {kind}")
                    st.stream(lay, 0, gaps=gaps)
                    st.lines.append("WA")
                # the same layer after the abort: loads in full
                st.layer(lay)
                st.cmd(1, 1, lay, 0, 0, 0, 0)
                st.kpass(lay, 0, 0)
                st.stream(lay, 0, gaps=gaps)
                st.lines.append("WD")


def gen_stall(st, cfg, rng):
    """A stall of the kernel stream (kd_valid low for g cycles) before every beat of
    a part, g = 1, 2 and 5, for each kind of load; compressed at 0% weight density (the
    expander's writes, not the beats, set the rate: the loader back-pressures the
    stream), 25% and 100% (the beats set it). Every run checked as a normal load, and
    its cycles against the rate bound plus the stall."""
    shapes = abort_shapes(cfg) + [
        dict(nin=2, kh=3, kw=3, clog2=0, np_=16, nout=16, int8=False, wcomp=True,
             density=0.0),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=16, nout=16, int8=False, wcomp=True,
             density=1.0),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=32, nout=32, int8=True, wcomp=True,
             density=0.0),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=32, nout=32, int8=True, wcomp=True,
             density=1.0),
    ]
    for sh in shapes:
        lay = KLayer(rng, cfg, **sh, junk_pad=bool(rng.random() < 0.5))
        nbeats = len(lay.parts[0]) // st.bpb
        for g in (1, 2, 5):
            for i in range(nbeats):
                st.layer(lay)
                st.cmd(1, 1, lay, 0, 0, 0, 0)
                st.kpass(lay, 0, 0)
                st.stream(lay, 0, gaps={i: g})
                st.lines.append("WD")
                st.plan[-1]["rate"] = True
                st.plan[-1]["rate_extra"] = g


ERRSTALL_KINDS = ["PADB", "PADV", "PADW", "PAST_W", "PAST_ODD", "SHORT_W", "PAST_D16",
                  "SHORT_D8"]


def gen_errstall(st, cfg, rng):
    """Each format error with a stall of the stream (kd_valid low for g = 1, 2, 4, 8, 16
    or 32 cycles) before each beat of a window of the failing pass's region (12 beats before
    the failing byte's beat to 7 after it, the region's end at most), so that the cycle
    in which the check fails (n = the kf_ev cycle - 4, kernel memory page, Format
    errors) falls on an idle stream, a beat offered and not taken, and a beat taken.
    The padding errors are put in a pass that is not the last one, so that beats follow
    the failing step. The kf_ev address does not depend on the stall; nothing is
    written from n+2 and no beat of the region is taken from n+1 (until the flush);
    the next layer loads normally. The bench traces kd_valid and kd_ready (V records)
    so that the checker can tell what the stream did in cycle n."""
    for kind in st.errstall_kinds:
        for _ in range(100):
            lay, info = error_layer(rng, cfg, kind)
            if kind in ("PADB", "PADV", "PADW") and info["pass"] == lay.npass - 1:
                continue
            break
        else:
            raise RuntimeError("no layer for " + kind)
        p = info["pass"]
        koff, kb = lay.region(p)
        nb = ceil_div(koff + kb, st.bpb) - koff // st.bpb
        # the stall before each beat of a window around the failing byte (the step that
        # fails holds at most 18 words; the region may run on to KERNEL_BYTES)
        eb = (info["off"] - koff // st.bpb * st.bpb) // st.bpb
        for g in (1, 2, 4, 8, 16, 32):
            for i in range(max(0, eb - 12), min(nb, eb + 8)):
                st.layer(lay, err=dict(info, errstall=kind))
                st.lines.append("TR 1")
                for q in range(p + 1):
                    st.cmd(1, 1, lay, q, q, 0, 0)
                    st.kpass(lay, q, 0)
                    st.stream(lay, q, gaps={i: g} if q == p else {})
                    st.lines.append("WD")
                st.lines.append("TR 0")
                st.lines.append("FL")
                st.plan[-1]["flushed"] = True
        sh = random_shape(rng, cfg, False, small=True)
        good = KLayer(rng, cfg, **sh, int8=bool(rng.random() < 0.5), wcomp=True, density=0.5)
        plain_layer(st, good, 0.2, passes=1)


def gen_stop(st, cfg, rng):
    """kd_stop with the rest of the region still coming: after each compressed part but
    the last, a = 0..3 beats of the region that the read DMA had delivered (taken and
    dropped once the part has ended), the next pass with its kernel pass d = 1, 2, 3
    or 6 cycles after kl_pass_done, then b = 0 or 2 beats of the stopped region with
    the old generation (dropped) before the new region's beats. INT16 pairs, INT16
    halves and INT8."""
    shapes = [
        dict(nin=2, kh=3, kw=3, clog2=0, np_=16, nout=48, int8=False, density=0.5),
        dict(nin=3, kh=1, kw=3, clog2=0, np_=6, nout=18, int8=False, density=0.5),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=32, nout=96, int8=True, density=0.25),
    ]
    for sh in shapes:
        for a in range(4):
            for d in (1, 2, 3, 6):
                for b in (0, 2):
                    lay = KLayer(rng, cfg, **sh, wcomp=True, junk_pad=True)
                    st.layer(lay)
                    st.cmd(1, 1, lay, 0, 0, 0, 0)
                    for k in range(lay.npass):
                        st.kpass(lay, k, 0)
                        last = k == lay.npass - 1
                        st.stream(lay, k, stop_tail=None if last else (a, d, b, k + 1))
                    st.lines.append("WD")


# ------------------------------------------------------------------ beat decision
BEAT_MODES = {
    # INT16 pairs (two chunks per tap), INT16 halves (one chunk per tap, TC odd or even),
    # INT8 (pairs where two segments per tap)
    "16p": dict(np_=16, int8=False),
    "16h": dict(np_=6, int8=False),
    "8": dict(np_=32, int8=True),
}


def part_end(lay, k):
    """Word offset (from the part's first word) at which part k's last segment ends: the
    padding step's hp of part_steps()."""
    return part_steps(lay, k)[-1][1]


def end_layers(st, cfg, rng, mode, want=8, tries=400):
    """Compressed layers of a BEAT_MODES mode until the last segments of their parts end
    at every word 0..7 of the padding unit; returns [(layer, {end word of each part})]."""
    sh = BEAT_MODES[mode]
    bw = cfg["AXI_DW"] // 16
    got, out = set(), []
    for _ in range(tries):
        kh, kw = int(rng.integers(1, 4)), int(rng.integers(1, 4))
        nin = int(rng.integers(1, 4))
        dens = float(rng.choice([0.1, 0.3, 0.6, 0.9]))
        lay = KLayer(rng, cfg, nin=nin, kh=kh, kw=kw, clog2=0, np_=sh["np_"],
                     nout=3 * sh["np_"], int8=sh["int8"], wcomp=True, density=dens,
                     junk_pad=bool(rng.random() < 0.5))
        ends = {part_end(lay, k) % 8 for k in range(lay.npass)}
        if ends - got:
            out.append((lay, ends))
            got |= ends
        if len(got) >= want:
            break
    st.beat_bins.setdefault(mode, set()).update(got)
    st.beat_bins.setdefault(mode + " beat", set()).update(
        {part_end(lay, k) % bw for lay, _ in out for k in range(lay.npass)})
    return out


def gen_beat(st, cfg, rng):
    """The cases the loader's beat decision (kernel memory page, Beat decision timing: stored
    step lengths, the starved test without the pair's chain, the part offset one step
    behind, MR's next value from flops, SHORT compared for both beat offsets) must decide
    as the page's rules do: (1) compressed parts ending at every word of the padding unit
    and of the beat, part after part with kd_stop, no gap and random gaps, with stale beats;
    (2) SHORT of such a last part, with a stall before each of the region's last four beats
    and with none; (3) the beat after a stop: kernel pass k+1 issued in the cycle after
    kl_pass_done (d = 0) and one cycle later, a = 0..2 beats of the stopped region offered
    after the part's end, b = 0 or 1 stale beats before the new region; (4) dense INT16 and
    INT8 layers back to back (no gap) and SHORT of a dense last part with a stall before
    each of its last beats. Expected writes, CRC, kl_kend, done levels and the error's
    address and cycle rules from this model (check_kload)."""
    st.beat_bins = {}
    bpb = st.bpb
    for mode in BEAT_MODES:
        lays = end_layers(st, cfg, rng, mode)
        for lay, _ in lays:
            for gp in (0.0, 0.3):
                plain_layer(st, lay, gap_pct=gp, stale_max=2)
        # SHORT of the last part, its end at each word found above
        for lay0, _ in lays:
            lay = copy.copy(lay0)
            total = len(lay.blob)
            lay.kbytes = total + 16
            info = {"kind": "SHORT_W", "pass": lay.npass - 1, "off": total}
            p = lay.npass - 1
            koff, kb = lay.region(p)
            nb = ceil_div(koff + kb, bpb) - koff // bpb
            npart = len(lay.parts[p]) // bpb
            for i in [None] + list(range(max(0, npart - 4), min(nb, npart + 1))):
                st.layer(lay, err=dict(info, errstall="SHORT_W"))
                st.lines.append("TR 1")
                for q in range(p + 1):
                    st.cmd(1, 1, lay, q, q, 0, 0)
                    st.kpass(lay, q, 0)
                    st.stream(lay, q, gaps={i: 1} if (q == p and i is not None) else {})
                    st.lines.append("WD")
                st.lines.append("TR 0")
                st.lines.append("FL")
                st.plan[-1]["flushed"] = True
        # the beat after a stop
        lay = lays[0][0]
        for a in range(3):
            for d in (0, 1):
                for b in (0, 1):
                    st.layer(lay)
                    st.cmd(1, 1, lay, 0, 0, 0, 0)
                    for k in range(lay.npass):
                        st.kpass(lay, k, 0)
                        last = k == lay.npass - 1
                        st.stream(lay, k, stop_tail=None if last else (a, d, b, k + 1))
                    st.lines.append("WD")
    # dense layers back to back and SHORT of a dense last part
    for int8 in (False, True):
        for np_ in ((24, 40) if int8 else (8, 20)):
            lay = KLayer(rng, cfg, nin=int(rng.integers(1, 4)), kh=3, kw=3, clog2=0, np_=np_,
                         nout=2 * np_, int8=int8, wcomp=False, density=0.5)
            plain_layer(st, lay, gap_pct=0.0)
            lay = copy.copy(lay)
            total = len(lay.blob)
            lay.kbytes = total + 16
            info = {"kind": "SHORT_D8" if int8 else "SHORT_D16", "pass": lay.npass - 1,
                    "off": total}
            p = lay.npass - 1
            npart = len(lay.parts[p]) // bpb
            for i in [None] + list(range(max(0, npart - 3), npart)):
                st.layer(lay, err=dict(info))
                for q in range(p + 1):
                    st.cmd(1, 1, lay, q, q, 0, 0)
                    st.kpass(lay, q, 0)
                    st.stream(lay, q, gaps={i: 1} if (q == p and i is not None) else {})
                    st.lines.append("WD")
                st.lines.append("FL")
                st.plan[-1]["flushed"] = True


def gen_beatstall(st, cfg, rng):
    """A stall of g = 1 or 2 cycles before every beat of a part (kernel memory page, Beat
    decision timing): with the stream stalled H is starved and issues its step in the
    cycle after the beat that completes it, from the lengths stored with the words written
    in that beat. Shapes whose steps chain those lengths: INT8 pairs at 75% and 100%,
    INT16 halves (one chunk per tap, an odd chunk count) at 25% and 100%, INT16 pairs at
    75%. Every run is checked as a normal load and its cycles against the rate bound plus
    the stall (gen_stall's rule)."""
    shapes = [
        dict(nin=2, kh=3, kw=3, clog2=0, np_=32, nout=32, int8=True, wcomp=True,
             density=0.75),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=32, nout=32, int8=True, wcomp=True,
             density=1.0),
        dict(nin=3, kh=1, kw=3, clog2=0, np_=6, nout=6, int8=False, wcomp=True,
             density=0.25),
        dict(nin=3, kh=1, kw=3, clog2=0, np_=6, nout=6, int8=False, wcomp=True,
             density=1.0),
        dict(nin=2, kh=3, kw=3, clog2=0, np_=16, nout=16, int8=False, wcomp=True,
             density=0.75),
    ]
    for sh in shapes:
        lay = KLayer(rng, cfg, **sh, junk_pad=bool(rng.random() < 0.5))
        nbeats = len(lay.parts[0]) // st.bpb
        for g in (1, 2):
            for i in range(nbeats):
                st.layer(lay)
                st.cmd(1, 1, lay, 0, 0, 0, 0)
                st.kpass(lay, 0, 0)
                st.stream(lay, 0, gaps={i: g})
                st.lines.append("WD")
                st.plan[-1]["rate"] = True
                st.plan[-1]["rate_extra"] = g


def walk_blob(lay):
    """The blob parsed part after part as the loader parses it (kernel memory page, INT8
    and compressed blobs, Format errors, Overrun of a compressed part): each part from
    where the previous one ended, its biases, its segments (lsn_wcomp.expand) and its
    padding to 16 bytes from its first byte; only bytes below KERNEL_BYTES rounded down
    to 16 are there (a step that needs another is PAST at that bound). Returns (starts,
    err): the first byte of each part reached and the first failing check as dict(kind,
    pass, off) (off from KERNEL_BASE), or None."""
    lim = lay.kbytes // 16 * 16
    data = lay.blob[:lim]
    starts = []
    off = 0
    for k in range(lay.npass):
        starts.append(off)
        npp = lay.npp(k)
        nbb = ceil_div(npp, 4) * 16
        if off + nbb > lim:
            return starts, dict(kind="PAST", pass_=k, off=lim)
        n = lay.nin * lay.kh * lay.kw * wc.row_weights(npp, lay.int8)
        try:
            _, end = wc.expand(data, off + nbb, n, lay.int8)
        except wc.FormatError as e:
            kind = {"PAD_BIT": "PADB", "PAD_BYTE": "PADV", "END": "PAST"}[e.kind]
            return starts, dict(kind=kind, pass_=k, off=lim if kind == "PAST" else e.offset)
        pend = off + ceil_div(end - off, 16) * 16
        if pend > lim:
            return starts, dict(kind="PAST", pass_=k, off=lim)
        for q in range(end, pend, 2):
            if data[q] | data[q + 1]:
                return starts, dict(kind="PADW", pass_=k, off=q)
        off = pend
    if off < lay.kbytes:
        return starts, dict(kind="SHORT", pass_=lay.npass - 1, off=off)
    return starts, None


def overrun_layer(rng, cfg, kind):
    """A compressed layer whose pass p (the last one, or pass 0 with *_EARLY) ends in a
    segment whose map claims more values than the part holds: clear map bits of the
    part's last segment are set, no value is added, so its values run past the part's
    16-byte end. Chunks pair in every step (INT16 with an even number of chunks per
    tap, or INT8), so the failing step is the part's last and the writes before it are
    those of the unchanged blob. Returns (layer, info) as error_layer does, the
    expected check from walk_blob(); with *_EARLY, info["skip"] = 0: the overrunning
    pass's last step takes the next part's bytes, so no write of the layer is compared
    and the kernel passes after it are streamed from the offsets the loader reaches."""
    int8 = kind.endswith("8")
    early = kind.startswith("OVR_EARLY")
    for _ in range(400):
        np_ = int(rng.choice([16, 32] if not int8 else [16, 32, 48]))
        nin = int(rng.integers(1, 6))
        lay = KLayer(rng, cfg, nin=nin, kh=3, kw=3, clog2=0, np_=np_,
                     nout=np_ * (2 + int(rng.integers(0, 2))), int8=int8, wcomp=True,
                     density=float(rng.choice([0.25, 0.5])))
        p = 0 if early else lay.npass - 1
        nbb = ceil_div(lay.npp(p), 4) * 16
        words = wc.compress_words(wc.dense_sequence(lay.w[p], int8), int8)
        pos, last = 0, 0
        while pos < len(words):
            last = pos
            c = bin(words[pos]).count("1")
            pos += 1 + (ceil_div(c, 2) if int8 else c)
        npad = ceil_div(2 * len(words), 16) * 8 - len(words)  # padding words of the part
        m = words[last]
        clear = [b for b in range(16) if not m >> b & 1]
        c0 = bin(m).count("1")
        # enough new bits that the values pass the part's end
        need = [k for k in range(1, len(clear) + 1)
                if (ceil_div(c0 + k, 2) - ceil_div(c0, 2) if int8 else k) > npad]
        if not need:
            continue
        add = int(rng.choice(need))
        for b in rng.choice(clear, add, replace=False):
            m |= 1 << int(b)
        words[last] = m
        lay.parts[p] = bytearray(lay.parts[p][:nbb] + wc.pad16(wc.words_to_bytes(words)[:2 * pos]))
        lay.relayout()
        lay.kbytes = len(lay.blob)
        starts, err = walk_blob(lay)
        if err is None or (not early and err["kind"] != "PAST"):
            continue
        if not early:
            assert err["pass_"] == p and err["off"] == lay.kbytes // 16 * 16
        lay.offs = starts + lay.offs[len(starts):]
        info = {"kind": kind + "/" + err["kind"], "pass": err["pass_"], "off": err["off"]}
        if early:
            info["skip"] = 0
        return lay, info
    raise RuntimeError("no layer for " + kind)


def error_layer(rng, cfg, kind):
    """A layer whose blob breaks one rule of the kernel memory page (Format errors).
    Returns (layer, info): info = dict(kind, pass, off) with off the byte offset of
    kf_addr (from KERNEL_BASE)."""
    C = cfg["C"]
    for _ in range(200):
        if kind == "PADB":
            # INT16, odd chunk count: a map bit 15:8 of the last segment
            lay = KLayer(rng, cfg, nin=3, kh=1, kw=3, clog2=0, np_=7, nout=14, int8=False,
                         wcomp=True, density=0.5)
            p = int(rng.integers(0, lay.npass))
            part = lay.parts[p]
            nbb = ceil_div(lay.npp(p), 4) * 16
            words = wc.compress_words(wc.dense_sequence(lay.w[p], False), False)
            # the last segment's map word: walk the segments
            pos, last = 0, 0
            while pos < len(words):
                last = pos
                pos += 1 + bin(words[pos]).count("1")
            bit = int(rng.integers(8, 16))
            words[last] |= 1 << bit
            words.insert(last + 1 + bin(words[last] & ((1 << bit) - 1)).count("1"),
                         int(rng.integers(1, 65536)))
            lay.parts[p] = bytearray(part[:nbb] + wc.pad16(wc.words_to_bytes(words)))
            lay.relayout()
            lay.kbytes = len(lay.blob)
            return lay, {"kind": kind, "pass": p, "off": lay.offs[p] + nbb + 2 * last}
        if kind == "PADV":
            lay = KLayer(rng, cfg, nin=4, kh=3, kw=3, clog2=0, np_=16, nout=40, int8=True,
                         wcomp=True, density=0.5)
            p = int(rng.integers(0, lay.npass))
            nbb = ceil_div(lay.npp(p), 4) * 16
            words = wc.compress_words(wc.dense_sequence(lay.w[p], True), True)
            pos, cands = 0, []
            while pos < len(words):
                n = bin(words[pos]).count("1")
                if n % 2 == 1:
                    cands.append(pos + ceil_div(n, 2))  # the segment's last value word
                pos += 1 + ceil_div(n, 2)
            if not cands:
                continue
            wi = int(rng.choice(cands))
            words[wi] |= int(rng.integers(1, 256)) << 8
            lay.parts[p] = bytearray(lay.parts[p][:nbb] + wc.pad16(wc.words_to_bytes(words)))
            lay.relayout()
            lay.kbytes = len(lay.blob)
            return lay, {"kind": kind, "pass": p, "off": lay.offs[p] + nbb + 2 * wi}
        if kind == "PADW":
            int8 = bool(rng.random() < 0.5)
            lay = KLayer(rng, cfg, nin=int(rng.integers(1, 6)), kh=3, kw=3, clog2=0,
                         np_=int(rng.integers(1, 24)), nout=40, int8=int8, wcomp=True,
                         density=0.5)
            p = int(rng.integers(0, lay.npass))
            nbb = ceil_div(lay.npp(p), 4) * 16
            words = wc.compress_words(wc.dense_sequence(lay.w[p], int8), int8)
            npad = ceil_div(len(words), 8) * 8 - len(words)
            if npad == 0:
                continue
            body = bytearray(wc.pad16(wc.words_to_bytes(words)))
            first = int(rng.integers(0, npad))
            for i in range(first, npad):
                if i == first or rng.random() < 0.5:
                    v = int(rng.integers(1, 65536))
                    body[2 * (len(words) + i)] = v & 0xFF
                    body[2 * (len(words) + i) + 1] = v >> 8
            lay.parts[p] = bytearray(lay.parts[p][:nbb] + body)
            lay.relayout()
            lay.kbytes = len(lay.blob)
            return lay, {"kind": kind, "pass": p,
                         "off": lay.offs[p] + nbb + 2 * (len(words) + first)}
        if kind.startswith("PAST") or kind.startswith("SHORT"):
            int8 = kind.endswith("D8") or (kind.endswith("W") and rng.random() < 0.5)
            wcomp = kind.endswith("W") or kind == "PAST_ODD"
            sh = random_shape(rng, cfg, int8, small=True)
            sh["nout"] = 2 * sh["np_"] + int(rng.integers(0, sh["np_"]))
            lay = KLayer(rng, cfg, **sh, int8=int8, wcomp=wcomp, density=0.5)
            total = len(lay.blob)
            if kind.startswith("PAST"):
                # KERNEL_BYTES ends inside a pass (16-byte multiple, or not with PAST_ODD)
                p = int(rng.integers(0, lay.npass))
                lo, hi = lay.offs[p], lay.offs[p] + len(lay.parts[p])
                if hi - lo < 48:
                    continue
                kb = 16 * int(rng.integers(lo // 16 + 1, hi // 16))
                if kind == "PAST_ODD":
                    kb += int(rng.integers(1, 16))
                lay.kbytes = kb
                bound = kb // 16 * 16
                return lay, {"kind": kind, "pass": p, "off": bound}
            # SHORT: KERNEL_BYTES past the blob's end
            lay.kbytes = total + 16 * int(rng.integers(1, 8))
            return lay, {"kind": kind, "pass": lay.npass - 1, "off": total}
    raise RuntimeError("no layer for " + kind)


# ------------------------------------------------------------------ checker
def parse_log(path):
    recs = []
    with open(path) as fh:
        for ln in fh:
            t = ln.split()
            if t:
                recs.append(t)
    return recs


def check_kload(log_path, st, cfg, case, part=False):
    """Compare the bench log with the plan: writes (content, order, half), beats
    taken, kd_stop, CRC and kl_kend at each kernel pass's end, done-level timing, format
    errors with their address, and (rate) load cycles. part: the log of the partition
    bench (lsn_part_kload), in the loader's frame one cycle later (tb_kmem_loader.sv);
    no bias parity event may come, and the bias case's answers are checked."""
    errs = []
    bpb = cfg["AXI_DW"] // 8
    recs = parse_log(log_path)
    for r in recs:
        if r[0] == "ERR":
            errs.append("bench: " + " ".join(r[1:]))
        if r[0] == "PE":
            errs.append(f"bias parity event in cycle {r[1]} (every bias written with its parity)")
    bias_stats = []
    if case == "bias":
        e, bias_stats = check_bias(recs, cfg)
        errs += e
    # split the log by layer (LS records)
    layers = []
    for r in recs:
        if r[0] == "LS":
            layers.append([])
        elif r[0] in ("END",):
            continue
        elif layers:
            layers[-1].append(r)
    if len(layers) != len(st.plan):
        errs.append(f"{len(layers)} layers in the log, {len(st.plan)} planned")
        return errs, []
    stats = []
    cut = {}  # abort runs per load kind: (runs, runs that cut the part in its middle)
    for li, (plan, lrecs) in enumerate(zip(st.plan, layers)):
        lay = plan["lay"]
        tag = f"layer {li}"
        if plan.get("abort"):
            e, nb, ne = check_abort_layer(tag, lay, plan, lrecs)
            key = (lay.int8, lay.wcomp, lay.np)
            r, m = cut.get(key, (0, 0))
            cut[key] = (r + 1, m + int(0 < nb < ne))
            errs += e
        else:
            e, s = check_layer(tag, lay, plan, lrecs, bpb, case)
            errs += e
            stats += s
        if len(errs) > 200:
            break
    for (i8, wcmp, np_), (r, m) in sorted(cut.items()):
        stats.append(f"aborts of {'INT8' if i8 else 'INT16'} {'WCOMP' if wcmp else 'dense'} "
                     f"Np'={np_}: {r} runs, {m} with part of the writes done")
        if m == 0:
            errs.append(f"no abort of the {'INT8' if i8 else 'INT16'} "
                        f"{'WCOMP' if wcmp else 'dense'} load came in its middle")
    stats += bias_stats
    if case == "struct":
        for mode, miss in sorted(st.struct_missing.items()):
            stats.append(f"INT{mode} structure bins missed: {len(miss)}")
            if miss:
                errs.append(f"INT{mode}: structure bins not reached by the generated parts: "
                            f"{miss[:8]}")
    if case == "beat":
        # every end word of the padding unit reached in each mode, and every word of the beat
        bw = cfg["AXI_DW"] // 16
        for key, got in sorted(st.beat_bins.items()):
            n = bw if key.endswith(" beat") else 8
            stats.append(f"part ends {key}: {sorted(got)}")
            if set(range(n)) - got:
                errs.append(f"{key}: no part ends at words {sorted(set(range(n)) - got)}")
    if case in ("errstall", "shortstall"):
        # what the stream does in the failing cycle n across the runs of each check:
        # the padding checks and SHORT of a compressed part (beats of the region follow
        # the failing step) met both with an idle stream and with a beat offered; PAST
        # with the region ended (no beat at or past the bound is offered) with an idle
        # stream; PAST with KERNEL_BYTES not a multiple of 16 with the beat holding the
        # last byte offered and not taken; SHORT of a dense part ends on its last chunk,
        # so in the cycle of its last beat's handshake
        want = {"PADB": ("idle", "offered"), "PADV": ("idle", "offered"),
                "PADW": ("idle", "offered"), "SHORT_W": ("idle", "offered"),
                "PAST_W": ("idle",), "PAST_D16": ("idle",), "PAST_ODD": ("held",),
                "SHORT_D8": ("taken",)}
        seen = {}
        for line in stats:
            if line.startswith("ERRSTALL "):
                _, kind, state = line.split()
                seen.setdefault(kind, set()).add(state)
        stats = [ln for ln in stats if not ln.startswith("ERRSTALL ")]
        for kind in st.errstall_kinds:
            got = seen.get(kind, set())
            stats.append(f"{kind}: the stream in the failing cycle: {', '.join(sorted(got))}")
            for w in want[kind]:
                ok = bool(got & {"held", "taken"}) if w == "offered" else w in got
                if not ok:
                    errs.append(f"{kind}: no run with the stream {w} in the failing cycle")
    return errs, stats


def check_abort_layer(tag, lay, plan, lrecs):
    """A layer aborted by a flush or a layer_start (plan["abort"]): the writes up to the
    abort's cycle A are a prefix of the part's writes in order, nothing is written
    after A (a write in A is of a chunk completed before the abort), no done level,
    kd_stop or kf_ev comes after A, and kl_idle is high in the three cycles after it
    (the kernel memory page: the loader returns to IDLE in the next cycle with both
    done levels clear). Returns (errors, number of writes before the abort, number
    expected)."""
    errs = []
    ab = [int(r[1]) for r in lrecs if r[0] == "AB"]
    if len(ab) != 1:
        return [f"{tag}: {len(ab)} aborts logged, expected 1"], 0, 0
    A = ab[0]
    got = []
    for r in lrecs:
        if r[0] == "W":
            got.append(("W", int(r[1]), int(r[2]), int(r[3], 16), int(r[4], 16), int(r[5], 16),
                        int(r[6])))
        elif r[0] == "B":
            got.append(("B", int(r[1]), int(r[2]), int(r[3], 16), int(r[4], 16), int(r[5])))
    got = chunk_level(got)
    exp = expected_writes(lay, 0, 0)
    ab_kind = "flush" if plan["abort"]["kind"] == 0 else "layer_start"
    atag = f"{tag} ({'INT8' if lay.int8 else 'INT16'}{' WCOMP' if lay.wcomp else ''}, " \
           f"{ab_kind} {plan['abort']['delay']} cycles after kp_start)"
    late = [g for g in got if g[1] > A]
    if late:
        errs.append(f"{atag}: write in cycle {late[0][1]} after the abort in cycle {A}")
    before = [g for g in got if g[1] <= A]
    for j, g in enumerate(before):
        if j >= len(exp) or not match(g, exp[j]):
            errs.append(f"{atag}: write {j} {fmt_got(g)} is not the part's write {j}"
                        f" ({fmt_exp(exp[j]) if j < len(exp) else 'none'})")
            break
    for r in lrecs:
        if r[0] == "DL" and int(r[1]) > A and r[2] == "1":
            errs.append(f"{atag}: kl_pass_done rose in cycle {r[1]} after the abort")
        if r[0] == "KS" and int(r[1]) > A:
            errs.append(f"{atag}: kd_stop in cycle {r[1]} after the abort")
        if r[0] == "KF":
            errs.append(f"{atag}: kf_ev in cycle {r[1]} on a valid blob")
    ai = [(int(r[1]), int(r[2])) for r in lrecs if r[0] == "AI"]
    if [c for c, _ in ai] != [A + 1, A + 2, A + 3]:
        errs.append(f"{atag}: kl_idle records {ai} after the abort in cycle {A}")
    elif any(v != 1 for _, v in ai):
        errs.append(f"{atag}: kl_idle low after the abort in cycle {A}: {ai}")
    # the done level is clear after the abort (both done levels dropped)
    dls = [(int(r[1]), int(r[2])) for r in lrecs if r[0] == "DL" and int(r[1]) <= A + 1]
    lvl = dls[-1][1] if dls else 0
    if lvl != 0:
        errs.append(f"{atag}: kl_pass_done still high in cycle {A + 1}")
    return errs, len(before), len(exp)


def check_layer(tag, lay, plan, lrecs, bpb, case):
    errs = []
    stats = []
    writes = [r for r in lrecs if r[0] in ("W", "B")]
    got = []
    for r in writes:
        if r[0] == "W":
            got.append(("W", int(r[1]), int(r[2]), int(r[3], 16), int(r[4], 16), int(r[5], 16),
                        int(r[6])))
        else:
            got.append(("B", int(r[1]), int(r[2]), int(r[3], 16), int(r[4], 16), int(r[5])))
    got = chunk_level(got)
    cmds = [(int(r[1]), int(r[2]), int(r[3])) for r in lrecs if r[0] == "C"]
    kp_cycles = [c for c, ps, kp in cmds if kp]
    ps_cycles = [c for c, ps, kp in cmds if ps]
    kf = [r for r in lrecs if r[0] == "KF"]
    ks = [int(r[1]) for r in lrecs if r[0] == "KS"]
    nt = [r for r in lrecs if r[0] == "NT"]
    taken = [(int(r[1]), int(r[2])) for r in lrecs if r[0] == "T"]
    crcs = [(int(r[1]), int(r[2], 16)) for r in lrecs if r[0] == "CRC"]
    kes = [(int(r[1]), int(r[2], 16)) for r in lrecs if r[0] == "KE"]
    dls = [(int(r[1]), int(r[2])) for r in lrecs if r[0] == "DL"]
    err = plan["err"]
    kps = plan["kps"]
    if len(kp_cycles) != len(kps):
        errs.append(f"{tag}: {len(kp_cycles)} kp_start logged, {len(kps)} planned")
        return errs, stats
    pos = 0
    crc = 0
    kend = 0
    load_end = []  # cycle after the last write of each kernel pass
    for i, kp in enumerate(kps):
        k, half = kp["k"], kp["half"]
        ktag = f"{tag} ({'INT8' if lay.int8 else 'INT16'}{' WCOMP' if lay.wcomp else ''}) " \
               f"kernel pass {k}"
        exp = [(e[0],) + e[1:] for e in expected_writes(lay, k, half)]
        t0 = kp_cycles[i]
        t1 = kp_cycles[i + 1] if i + 1 < len(kps) else 1 << 62
        mine = [g for g in got if t0 < g[1] < t1]
        if err is not None and err.get("skip") is not None and k >= err["skip"]:
            # an overrun read into the next part: its bytes are not those of the blob's
            # passes, so only the event and what follows it are checked
            if k == err["pass"]:
                break
            continue
        if err is not None and k == err["pass"]:
            # writes before the error: a prefix of the expected ones (SHORT is found at
            # the part's end; the loader may leave out the writes still in its pipeline,
            # as at every error); then kf_ev, no kd_stop (the flush ends the layer)
            for j, g in enumerate(mine):
                if j >= len(exp) or not match(g, exp[j]):
                    errs.append(f"{ktag}: write {j} {fmt_got(g)} after or beyond the "
                                f"expected ones before {err['kind']}")
                    break
            break
        if len(mine) != len(exp):
            errs.append(f"{ktag}: {len(mine)} writes, expected {len(exp)}")
        for j, (g, e) in enumerate(zip(mine, exp)):
            if not match(g, e):
                errs.append(f"{ktag}: write {j} (cycle {g[1]}): {fmt_got(g)}, expected "
                            f"{fmt_exp(e)}")
                break
        errs += check_image(ktag, lay, k, [(g[0],) + g[2:] for g in mine], half)
        # bytes: the part, exactly
        part = lay.parts[k]
        crc = zlib.crc32(bytes(part), crc)
        kend = lay.offs[k] + len(part)
        tk = [t for t in taken if t0 <= t[0] < t1]
        cur = [t for t in tk if t[1] == 1]
        nbeats = len(part) // bpb
        # the end of the load sets its pass's done flag: the cycle after the last write;
        # a compressed part in the later of that and the fourth cycle after the handshake
        # of its last beat (kernel memory page, done levels)
        if mine:
            end = max(g[1] for g in mine) + 1
            if lay.wcomp and len(cur) >= nbeats and nbeats:
                end = max(end, cur[nbeats - 1][0] + 4)
            load_end.append((t0, end, i))
        # beats of the region offered after the part's end are taken and dropped while
        # the loader is not loading (until kd_stop takes effect): at least the part's
        # beats are taken; that only the part's bytes are used is checked by the writes,
        # kl_kend and the CRC
        if len(cur) < nbeats:
            errs.append(f"{ktag}: {len(cur)} beats of the kernel pass taken, the part has "
                        f"{nbeats}")
        # kd_stop: compressed parts that end before the region's last beat
        koff, kb = lay.region(k)
        region_beats = ceil_div(koff + kb, bpb) - koff // bpb
        my_ks = [c for c in ks if t0 < c < t1]
        want_stop = region_beats > nbeats
        if want_stop and len(my_ks) != 1:
            errs.append(f"{ktag}: {len(my_ks)} kd_stop pulses, expected 1 (the part ends "
                        f"at beat {nbeats} of {region_beats})")
        if not want_stop and my_ks:
            errs.append(f"{ktag}: kd_stop at the region's end")
        if want_stop and my_ks and len(cur) >= nbeats and nbeats and \
                my_ks[0] <= cur[nbeats - 1][0]:
            errs.append(f"{ktag}: kd_stop in cycle {my_ks[0]}, not after the part's last beat "
                        f"({cur[nbeats - 1][0]})")
        # kl_kend once the pass is loaded, before the next kernel pass takes a beat (from
        # t1 + 1 on, its BIAS state; the offset flop shows the beat a cycle later)
        after = [v for c, v in kes if c <= min((load_end[-1][1] if mine else t0) + 2, t1 + 1)]
        kv = after[-1] if after else 0
        if kv != kend:
            errs.append(f"{ktag}: kl_kend {kv:#x} after the pass, the part ends at {kend:#x}")
        # rate
        if plan.get("rate") and mine:
            nbc, nwc = lay.chunks(k)
            steps = write_steps(lay, k)
            cyc = load_end[-1][1] - t0
            bound = max(steps, nbeats + END_SLACK) + RATE_SLACK + plan.get("rate_extra", 0)
            stats.append(f"{ktag}: {nbc + nwc} chunks in {steps} write steps, {nbeats} beats, "
                         f"load {cyc} cycles (bound {bound})")
            if cyc > bound:
                errs.append(f"{ktag}: load took {cyc} cycles, bound max(write steps, beats + "
                            f"{END_SLACK}) + {RATE_SLACK} = {bound}")
    # stale beats: taken (T with gen 0) is fine, never written: covered by the write counts
    if nt and err is None:
        errs.append(f"{tag}: a beat was never taken (cycle {nt[0][1]}) and no kd_stop came")
    # CRC at the end of the last kernel pass waited for (no error)
    if err is None and crcs:
        if crcs[-1][1] != crc:
            errs.append(f"{tag}: kl_kernel_crc {crcs[-1][1]:08x}, zlib.crc32 of the parts "
                        f"{crc:08x}")
    # format errors
    if err is None and kf:
        errs.append(f"{tag}: kf_ev {' '.join(kf[0][1:])} on a valid blob")
    if err is not None:
        if len(kf) != 1:
            errs.append(f"{tag}: {len(kf)} kf_ev for {err['kind']}, expected one")
        else:
            a = int(kf[0][2], 16)
            if a != lay.kbase + err["off"]:
                errs.append(f"{tag}: {err['kind']} kf_addr {a:#x}, expected KERNEL_BASE + "
                            f"{err['off']:#x} = {lay.kbase + err['off']:#x}")
            stats.append(f"{tag}: {err['kind']} at KERNEL_BASE + {err['off']:#x}: kf_ev "
                         f"cycle {kf[0][1]}")
            after_w = [g for g in got if g[1] > int(kf[0][1]) + 1]
            if after_w:
                errs.append(f"{tag}: write in cycle {after_w[0][1]} after kf_ev")
            if err.get("errstall"):
                # the check failed in cycle n = kf_ev - 4: from n+1 no beat of the region
                # is taken and nothing is written (no write output from n+2)
                n = int(kf[0][1]) - 4
                late_w = [g for g in got if g[1] >= n + 2]
                if late_w:
                    errs.append(f"{tag}: {err['kind']}: write in cycle {late_w[0][1]}, the "
                                f"check failed in cycle {n}")
                # (the beat held until the flush is dropped in the flush's cycle)
                fl = [int(r[1]) for r in lrecs if r[0] == "FL"]
                late_t = [c for c, cur in taken if cur == 1 and n + 1 <= c < min(fl + [1 << 62])]
                if late_t:
                    errs.append(f"{tag}: {err['kind']}: a beat taken in cycle {late_t[0]}, the "
                                f"check failed in cycle {n}")
                v = {int(r[1]): (int(r[2]), int(r[3])) for r in lrecs if r[0] == "V"}
                if n not in v:
                    errs.append(f"{tag}: no trace of cycle {n}")
                else:
                    vv, rr = v[n]
                    state = "idle" if not vv else ("taken" if rr else "held")
                    stats.append(f"ERRSTALL {err['errstall']} {state}")
    # done levels (no error): the level of the running pass, from the commands and
    # the observed ends of the loads
    if err is None:
        errs += check_done(tag, cmds, load_end, dls, kps)
    return errs, stats


def check_done(tag, cmds, load_end, dls, kps):
    """kl_pass_done as the kernel memory page defines it (done levels): a kernel
    pass started with a pass_start is the running pass's (level low from the next
    cycle); one started alone is the next pass's; a pass_start alone makes the
    prefetched kernel the running one (its done flag, or the load in progress); the end
    of a load (the cycle after its last write) sets its pass's flag."""
    errs = []
    if not dls:
        return [f"{tag}: kl_pass_done never changed"]
    t_end = max([c for c, _ in dls] + [c for c, _, _ in cmds] + [e for _, e, _ in load_end]) + 1
    t_start = min(c for c, _, _ in cmds)
    ends = {e: i for _, e, i in load_end}
    cur = nxt = 0
    tgt = None  # load in progress: "cur" or "nxt"
    events = {c: (ps, kp) for c, ps, kp in cmds}
    # observed level per cycle
    obs = {}
    lvl = None
    di = 0
    dls_sorted = sorted(dls)
    # level before the first command: whatever; compare from the first command on
    for c in range(t_start, t_end):
        while di < len(dls_sorted) and dls_sorted[di][0] <= c:
            lvl = dls_sorted[di][1]
            di += 1
        obs[c] = lvl
    ki = 0
    for c in range(t_start, t_end):
        # level in cycle c: the state after the edges up to c
        if c in ends and tgt is not None:
            if tgt == "cur":
                cur = 1
            else:
                nxt = 1
            tgt = None
        if c > t_start and obs.get(c) is not None and obs[c] != cur:
            errs.append(f"{tag}: kl_pass_done {obs[c]} in cycle {c}, expected {cur}")
            return errs
        if c in events:
            ps, kp = events[c]
            if kp:
                ki += 1
                if ps:
                    cur, tgt = 0, "cur"
                else:
                    nxt, tgt = 0, "nxt"
            elif ps:
                if tgt == "nxt":
                    tgt = "cur"
                    cur = 0
                else:
                    cur = nxt
    return errs


def match(g, e):
    if g[0] != e[0]:
        return False
    if e[0] == "B":
        return (g[2], g[3], g[4], g[5]) == (e[1], e[2], e[3], e[4])
    return (g[2], g[3], g[4], g[5], g[6]) == (e[1], e[2], e[3], e[4], e[5])


def fmt_got(g):
    if g[0] == "B":
        return f"B base {g[2]} be {g[3]:x} data {g[4]:032x} bank {g[5]}"
    return f"W slice {g[2]} be {g[3]:04x} addr {g[4]} data {g[5]:064x} half {g[6]}"


def fmt_exp(e):
    if e[0] == "B":
        return f"B base {e[1]} be {e[2]:x} data {e[3]:032x} bank {e[4]}"
    return f"W slice {e[1]} be {e[2]:04x} addr {e[3]} data {e[4]:064x} half {e[5]}"


# ------------------------------------------------------------------ structure case
def part_steps(lay, k):
    """The steps of compressed part k as the kernel memory page defines them (Stage H),
    from the part's bytes: a list of (kind, hp, info) with hp the word offset of the
    step from the part's first word; kind "bias", "pair16" (a whole INT16 segment),
    "h0" / "h1" (INT16 segment halves; "h0" alone for the last segment with TC odd),
    "seg8" (an INT8 segment; info (first, la, lb): first of two segments of chunks t
    (even), t+1 of one tap, which the expander takes as one step when both are
    buffered, with la, lb the two segments' lengths), "pad" (info: padding words)."""
    part = lay.parts[k]
    words = [part[2 * i] | part[2 * i + 1] << 8 for i in range(len(part) // 2)]
    npp = lay.npp(k)
    nbc, tc = lay.chunks(k)
    cpt = ceil_div(npp, 16) if lay.int8 else ceil_div(npp, 8)
    steps = [("bias", 8 * t, None) for t in range(nbc)]
    hp = 8 * nbc
    hw = 0
    left = tc

    def pop(m):
        return bin(m).count("1")

    def len8(m):
        return 1 + ceil_div(pop(m), 2)

    while left:
        m = words[hp]
        if lay.int8:
            cand = hw % 2 == 0 and hw != cpt - 1 and left > 1
            lb = len8(words[hp + len8(m)]) if cand else None
            steps.append(("seg8", hp, (cand, len8(m), lb)))
            hp += len8(m)
            hw = 0 if hw == cpt - 1 else hw + 1
            left -= 1
        elif hw % 2 == 0 and hw != cpt - 1 and left > 1:
            steps.append(("pair16", hp, m))
            hp += 1 + pop(m)
            hw = 0 if hw + 1 == cpt - 1 else hw + 2
            left -= 2
        else:
            steps.append(("h0", hp, m & 0xFF))
            hp += 1 + pop(m & 0xFF)
            hw = 0 if hw == cpt - 1 else hw + 1
            left -= 1
            if left:
                steps.append(("h1", hp, m >> 8))
                hp += pop(m >> 8)
                hw = 0 if hw == cpt - 1 else hw + 1
                left -= 1
    steps.append(("pad", hp, (8 - hp % 8) % 8))
    return steps


def gather_bins(m, width=16):
    """(i, pa(i)) of every set bit i of map m: pa(i) the set bits below i (the gather's
    input of output i, kernel memory page, X's structure)."""
    return {(i, bin(m & ((1 << i) - 1)).count("1")) for i in range(width) if m >> i & 1}


def struct_bins(lay, k):
    """Bins hit by part k: (mode, "rot", step kind, hp mod 32), (mode, "gather", map
    role, i, pa), ("8", "la", la, lb) for INT8 pair candidates, ("pad", words)."""
    words = lay.parts[k]
    mode = "8" if lay.int8 else "16"
    bins = set()
    for kind, hp, info in part_steps(lay, k):
        bins.add((mode, "rot", kind, hp % 32))
        if kind == "pair16":
            bins |= {(mode, "gather", "a", i, pa) for i, pa in gather_bins(info)}
        elif kind in ("h0", "h1"):
            bins |= {(mode, "gather", kind, i, pa) for i, pa in gather_bins(info, 8)}
        elif kind == "seg8":
            cand, la, lb = info
            m = words[2 * hp] | words[2 * hp + 1] << 8
            bins |= {(mode, "gather", "a", i, pa) for i, pa in gather_bins(m)}
            if cand:
                bins.add((mode, "la", la, lb))
                hq = hp + la
                mb = words[2 * hq] | words[2 * hq + 1] << 8
                bins |= {(mode, "gather", "b", i, pa) for i, pa in gather_bins(mb)}
        elif kind == "pad":
            bins.add((mode, "pad", info))
    return bins


def struct_want(mode):
    """Every bin of struct_bins() for INT16 ("16": pairs and halves) or INT8 ("8")."""
    want = set()
    if mode == "16":
        kinds = ("pair16", "h0", "h1")
        want |= {(mode, "gather", "a", i, pa) for i in range(16) for pa in range(i + 1)}
        want |= {(mode, "gather", h, i, pa) for h in ("h0", "h1") for i in range(8)
                 for pa in range(i + 1)}
    else:
        kinds = ("seg8",)
        want |= {(mode, "gather", r, i, pa) for r in ("a", "b") for i in range(16)
                 for pa in range(i + 1)}
        want |= {(mode, "la", la, lb) for la in range(1, 10) for lb in range(1, 10)}
    want |= {(mode, "rot", kd, r) for kd in kinds for r in range(32)}
    want |= {(mode, "rot", "bias", r) for r in (0, 8, 16, 24)}
    want |= {(mode, "pad", n) for n in range(8)}
    return want


def map_for(rng, i, pa, width=16):
    """A map with bit i set, exactly pa set bits below it and random bits above."""
    below = rng.choice(i, pa, replace=False) if pa else []
    m = (1 << i) | sum(1 << int(b) for b in below)
    for b in range(i + 1, width):
        if rng.random() < 0.5:
            m |= 1 << b
    return m


def count_map(rng, c):
    """A random map with c set bits."""
    return sum(1 << int(b) for b in rng.choice(16, c, replace=False)) if c else 0


def maps_layer(rng, cfg, maps, int8, np_, kh, kw, npass):
    """A compressed layer (K = 1) whose passes' segments carry the given maps in order
    (random values for their set bits), random maps after them to fill the passes."""
    rw = wc.row_weights(np_, int8)
    per_pass = ceil_div(len(maps), npass)
    nin = max(1, ceil_div(per_pass * 16, kh * kw * rw))
    lay = KLayer(rng, cfg, nin=nin, kh=kh, kw=kw, clog2=0, np_=np_, nout=np_ * npass,
                 int8=int8, wcomp=True, density=0.5)
    nseg = nin * kh * kw * rw // 16
    lo, hi = (-128, 128) if int8 else (-32768, 32768)
    for p in range(npass):
        mp = list(maps[p * per_pass:(p + 1) * per_pass])
        mp += [count_map(rng, int(rng.integers(0, 17))) for _ in range(nseg - len(mp))]
        seq = np.zeros(nseg * 16, dtype=np.int64)
        for s, m in enumerate(mp):
            for b in range(16):
                if m >> b & 1:
                    v = int(rng.integers(lo, hi))
                    seq[16 * s + b] = v if v else 1
        w = np.transpose(seq.reshape(nin, kh, kw, rw)[..., :np_], (3, 0, 1, 2))
        lay.w[p] = w
        lay.parts[p] = bytearray(wc.pass_part(lay.bias[p], w, int8, True))
        lay.dense_parts[p] = wc.pass_part(lay.bias[p], w, int8, False)
    lay.relayout()
    lay.kbytes = len(lay.blob)
    return lay


def gen_struct(st, cfg, rng):
    """Compressed parts built to reach every structure of the expander that the kernel
    memory page names (word buffer, H's copy, X's structure): every step kind at every
    buffer offset hp mod 32 (INT16 pairs, INT16 halves h = 0 and h = 1, INT8
    segments, bias steps, padding of 0..7 words), every gather output i with every
    input pa(i) = 0..i for the INT16 whole segment, both halves and both INT8 segments
    of a pair, and INT8 pair candidates with every first and second length 1..9
    (odd counts with their pad byte). The bins are counted from the parts by the
    page's parse rules (part_steps), not from the design; layers are added until every
    bin is hit (at most 40). Each layer is loaded with no gap and again with random
    gaps (the INT8 pairs depend on what is buffered) and checked as a normal load."""
    st.struct_missing = {}
    for mode in ("16", "8"):
        int8 = mode == "8"
        want = struct_want(mode)
        have = set()
        maps = []
        if not int8:
            maps += [map_for(rng, i, pa) for i in range(16) for pa in range(i + 1)]
        else:
            # pair candidates: segment 2j first, 2j+1 second (two segments per tap)
            firsts = [map_for(rng, i, pa) for i in range(16) for pa in range(i + 1)]
            seconds = [map_for(rng, i, pa) for i in range(16) for pa in range(i + 1)]
            cnt = {1: [0], 9: [15, 16]}
            for ln in range(2, 9):
                cnt[ln] = [2 * ln - 3, 2 * ln - 2]
            for la in range(1, 10):
                for lb in range(1, 10):
                    firsts.append(count_map(rng, int(rng.choice(cnt[la]))))
                    seconds.append(count_map(rng, int(rng.choice(cnt[lb]))))
            for a, b in zip(firsts, seconds):
                maps += [a, b]
        for n in range(40):
            if int8:
                lay = maps_layer(rng, cfg, maps, True, 32, 3, 3, 3)
            elif n % 2 == 0:
                lay = maps_layer(rng, cfg, maps, False, 16, 3, 3, 3)
            else:
                # halves: one chunk per tap (Np' <= 8); the low and the high byte of each
                # map carry gather bins of h0 and h1; an odd TC ends in a half segment
                hm = [map_for(rng, i, pa, 8) | map_for(rng, j, pb, 8) << 8
                      for i in range(8) for pa in range(i + 1)
                      for j, pb in [(int(rng.integers(0, 8)), 0)]]
                hm += [map_for(rng, i, 0, 8) | map_for(rng, i, pa, 8) << 8
                       for i in range(8) for pa in range(i + 1)]
                lay = maps_layer(rng, cfg, hm, False, 8, 3, 1, 3)
            for k in range(lay.npass):
                have |= struct_bins(lay, k)
            for gp in (0.0, 0.3):
                plain_layer(st, lay, gap_pct=gp, stale_max=1)
            maps = [count_map(rng, int(rng.integers(0, 17))) for _ in range(len(maps))]
            if want <= have and n >= 1:
                break
        st.struct_missing[mode] = sorted(want - have)


# ------------------------------------------------------------------ bias file case
def gen_bias(st, cfg, rng):
    """Bias requests answered by the bias file while the loader writes it (partition
    bench; the PRE page, Bias file): reads of one bias bank while next-pass prefetch
    writes the other (INT16 with Np' = M, INT8 with Np' = 2M: every group, dense and
    compressed), and reads of the groups above 0 of a bank while a pass with Np' <= 16
    writes group 0 of the same bank (the same RAMs, another word). Requests come in
    about 7 cycles of 10 with random groups among those whose every entry was written
    (PRE reads only the groups of its pass; an entry never written fails its parity)
    and random counts; every answer is compared with
    the biases written before the RAM read of the request (LEAD - 2 cycles after it)."""
    C = cfg["C"]
    M = 16 * C
    for int8, wcomp in ((False, False), (True, True), (False, True), (True, False)):
        npm = 2 * M if int8 else M
        lay = KLayer(rng, cfg, nin=2, kh=3, kw=3, clog2=0, np_=npm, nout=3 * npm, int8=int8,
                     wcomp=wcomp, density=0.5)
        st.layer(lay)
        st.cmd(1, 1, lay, 0, 0, 0, 0)
        st.kpass(lay, 0, 0)
        st.stream(lay, 0, 0.2)
        st.lines.append("WD")
        for k in range(1, lay.npass):
            # kernel pass k into bank k & 1 while pass k-1 reads bank (k-1) & 1
            # the groups the running pass's biases fill (every entry of them written)
            st.lines.append(f"RQ 1 {(k - 1) & 1} 0 {ceil_div(lay.npp(k - 1), 16) - 1}")
            st.cmd(0, 1, lay, k - 1, k, k & 1, (k - 1) & 1)
            st.kpass(lay, k, k & 1)
            st.stream(lay, k, 0.2)
            st.lines.append("WD")
            st.lines.append("RQ 0 0 0 0")
            st.lines.append("WT 12")
            st.cmd(1, 0, lay, k, k, k & 1, k & 1)
            st.lines.append("WT 3")
        # a pass of at most 16 maps writes group 0 of bank 0; the other groups are read
        np_ = int(rng.integers(1, 17))
        small = KLayer(rng, cfg, nin=3, kh=3, kw=3, clog2=0, np_=np_, nout=np_, int8=int8,
                       wcomp=wcomp, density=0.5)
        st.layer(small)
        # bank 0 holds the last pass of its bank of the layer above in every group it filled
        last0 = max(k for k in range(lay.npass) if k % 2 == 0)
        gmax = ceil_div(lay.npp(last0), 16) - 1
        assert gmax >= 1
        st.lines.append(f"RQ 1 0 1 {gmax}")
        st.cmd(1, 1, small, 0, 0, 0, 0)
        st.kpass(small, 0, 0)
        st.stream(small, 0, 0.2)
        st.lines.append("WD")
        st.lines.append("RQ 0 0 0 0")
        st.lines.append("WT 12")


def check_bias(recs, cfg):
    """The bias case's answers against the writes observed on the bias file's port (B
    records): entry e of bank k holds the last value written to it before the RAM read
    of the request, LEAD - 2 cycles after it (PRE page, Bias file, LEAD = LV + 4); the
    biases of the request are entries 16g .. 16g + cnt - 1 (entries never written are
    not compared). A write of the word read in the cycle of the read is the hazard the
    page rules out; the stimulus never makes one (an error if it does). At least some
    answers must come while the loader writes the other bank and while it writes
    another group of the same bank."""
    C = cfg["C"]
    lead = (C - 1).bit_length() + 4
    errs = []
    writes = []
    for r in recs:
        if r[0] == "B":
            c, base, be, data, bank = int(r[1]), int(r[2]), int(r[3], 16), int(r[4], 16), \
                int(r[5])
            for j in range(4):
                if be >> j & 1:
                    v = (data >> (32 * j)) & 0xFFFFFFFF
                    writes.append((c, bank, base + j, v))
    qs = {int(r[1]): (int(r[2]), int(r[3]), int(r[4])) for r in recs if r[0] == "Q"}
    ans = [(int(r[1]), int(r[2], 16)) for r in recs if r[0] == "R"]
    if len(ans) != len(qs):
        errs.append(f"{len(qs)} bias requests, {len(ans)} answers logged")
    by_entry = {}
    for c, bank, e, v in writes:
        by_entry.setdefault((bank, e), []).append((c, v))
    wcyc = sorted({c for c, _, _, _ in writes})
    wbank = {}
    for c, bank, e, _ in writes:
        wbank.setdefault(c, set()).add((bank, e >> 4))
    checked = conc_other = conc_same = 0
    for qc, data in ans:
        g, cnt, bank = qs[qc]
        t = qc + lead - 2
        if (bank, g) in wbank.get(t, set()):
            errs.append(f"request of cycle {qc}: bank {bank} group {g} written in the cycle of "
                        f"its read ({t}): the stimulus breaks the page's hazard rule")
            continue
        during = set()
        for c in wcyc:
            if qc <= c <= qc + lead:
                during |= wbank[c]
        if any(b != bank for b, _ in during):
            conc_other += 1
        if any(b == bank for b, _ in during):
            conc_same += 1
        for i in range(cnt):
            e = 16 * g + i
            hist = [v for c, v in by_entry.get((bank, e), []) if c < t]
            if not hist:
                continue
            got = (data >> (32 * i)) & 0xFFFFFFFF
            checked += 1
            if got != hist[-1]:
                errs.append(f"request of cycle {qc} (bank {bank}, group {g}, count {cnt}): "
                            f"entry {e} = {got:#010x}, written {hist[-1]:#010x}")
                if len(errs) > 20:
                    return errs, []
    stats = [f"bias file: {len(ans)} answers, {checked} entries compared; answers while the "
             f"other bank was written {conc_other}, while another group of the same bank was "
             f"written {conc_same}"]
    if checked == 0:
        errs.append("no bias entry compared")
    if conc_other == 0:
        errs.append("no answer came while the other bias bank was written")
    if conc_same == 0:
        errs.append("no answer came while another group of the same bias bank was written")
    return errs, stats
