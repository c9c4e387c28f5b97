#!/usr/bin/env python3
"""Driver of the lsn_mac unit tests: generate vectors, build tb_mac, run, check.

Called by dv/run_tests.py (test type 'python'):
    run_mac.py --config fc|dm --build <folder> --case <name> [--seed N]

The expected values come from the model below, written from the MAC array page
(sections "Pipeline", "Accumulate and hand-off", "INT16 mode and set 1"):
signed 16 x 16 products (INT16) or two signed 8 x 8 products of the
sign-extended pixel and the two weights of the bank word (INT8), two sets of
2 x 7 int32 accumulators with zero flags, modular sums, hand-off of both rows
and both sets of a slot ({set 1 row 1, set 1 row 0, set 0 row 1, set 0 row
0}) with the sums before the same-cycle product, a same-cycle product into a
handed-off slot starting from zero, a zero bank word skipped (operand
isolation), set 1 zero in every INT16 hand-off, flush and reset emptying
every slot and dropping the three pipeline stages. The bench applies one
vector per cycle and compares hand_valid and hand_data in every cycle
against the model; it also probes the multiplier operands (op_a, op_b held in
every cycle without a product on a non-zero word) and, in INT16 mode, the
set-1 product register prod1_s2 (held still).

Cases: rand (kw 1..7 segments, random products and hand-offs, extreme
values, flush and reset), ring (controller-like column ring per kw with the
hand-off sharing the broadcast cycle of the next column's product), i8_rand
and i8_ring (the same in INT8 mode: extremes -128 x -128 in both halves,
-128 x 127, words with one or both weights zero), i8_mixed (INT16 and INT8
layers in turn, each ended by hand-offs of every slot or by a flush, the mode
changed while the block is empty), isolation (long runs of zero words in
both modes between products).
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "lib"))
import vbuild  # noqa: E402

NSLOT = 7
M32 = 0xFFFFFFFF


def s16(v):
    return v - 65536 if v >= 32768 else v


def s8(v):
    return v - 256 if v >= 128 else v


class MacModel:
    """Cycle model of one MAC block (the MAC array page): acc[set][row][slot]."""

    def __init__(self):
        self.acc = [[[0] * NSLOT for _ in range(2)] for _ in range(2)]
        self.reset()

    def reset(self):
        self.zf = [[[1] * NSLOT for _ in range(2)] for _ in range(2)]
        self.s1 = None
        self.s2 = None
        self.hv = 0
        self.hd = 0

    def step(self, v):
        """Outputs visible in this cycle, then the clock edge with inputs v."""
        out = (self.hv, self.hd)
        if not v["rst_n"]:
            self.reset()
            return out
        if v["flush"]:
            self.zf = [[[1] * NSLOT for _ in range(2)] for _ in range(2)]
            self.s1 = self.s2 = None
            self.hv = 0
            return out
        hv = 0
        st = self.s2
        if st is not None:
            # set 1 takes part only in INT8 mode (its flops hold in INT16 mode)
            sets = (0, 1) if st["int8"] else (0,)
            if st["hand"]:
                h = st["hslot"]
                hd = 0
                for k in sets:
                    for r in range(2):
                        val = 0 if self.zf[k][r][h] else self.acc[k][r][h]
                        hd |= val << (64 * k + 32 * r)
                self.hd = hd
                hv = 1
            if st["mac"]:
                r, s = st["orow"], st["slot"]
                for k in sets:
                    empty = self.zf[k][r][s] or (st["hand"] and st["hslot"] == s)
                    base = 0 if empty else self.acc[k][r][s]
                    self.acc[k][r][s] = (base + st["prod"][k]) & M32
            if st["hand"]:
                for k in sets:
                    self.zf[k][0][st["hslot"]] = 1
                    self.zf[k][1][st["hslot"]] = 1
            if st["mac"]:
                for k in sets:
                    self.zf[k][st["orow"]][st["slot"]] = 0
        self.hv = hv
        self.s2 = self.s1
        if v["mac"] or v["hand"]:
            a = s16(v["value"])
            w = v["weight"]
            if v["int8"]:
                prod = ((a * s8(w & 0xFF)) & M32, (a * s8(w >> 8)) & M32)
            else:
                prod = ((a * s16(w)) & M32, 0)
            # a product on a zero bank word is skipped (operand isolation): it
            # writes no accumulator and clears no zero flag
            go = v["mac"] and w != 0
            self.s1 = dict(mac=go, hand=v["hand"], orow=v["orow"], slot=v["slot"],
                           hslot=v["hslot"], prod=prod, int8=v["int8"])
        else:
            self.s1 = None
        return out


def rnd16(rng):
    p = rng.random()
    if p < 0.08:
        return 0x8000
    if p < 0.12:
        return 0x7FFF
    if p < 0.16:
        return 0
    return int(rng.integers(0, 65536))


def idle(rng):
    return dict(rst_n=1, flush=0, int8=0, mac=0, value=int(rng.integers(0, 65536)),
                weight=int(rng.integers(0, 65536)), orow=int(rng.integers(0, 2)),
                slot=int(rng.integers(0, 8)), hand=0, hslot=int(rng.integers(0, 8)))


def gen_rand(rng):
    vecs = []
    for _ in range(10):
        vecs.append(dict(idle(rng), rst_n=0))
    for seg in range(60):
        kw = int(rng.integers(1, 8))
        p_mac = rng.choice([0.3, 0.7, 0.95])
        p_hand = rng.choice([0.05, 0.2, 0.5])
        extreme = rng.random() < 0.25
        for _ in range(int(rng.integers(20, 200))):
            v = idle(rng)
            if rng.random() < p_mac:
                v["mac"] = 1
                v["slot"] = int(rng.integers(0, kw))
                v["orow"] = int(rng.integers(0, 2))
                if extreme:
                    v["value"] = int(rng.choice([0x8000, 0x7FFF]))
                    v["weight"] = int(rng.choice([0x8000, 0x7FFF, 0x8001]))
                else:
                    v["value"], v["weight"] = rnd16(rng), rnd16(rng)
            if rng.random() < p_hand:
                v["hand"] = 1
                v["hslot"] = int(rng.integers(0, kw))
                if v["mac"] and rng.random() < 0.5:
                    v["hslot"] = v["slot"]  # same-cycle product into the handed-off slot
            vecs.append(v)
        r = rng.random()
        if r < 0.15:
            vecs.append(dict(idle(rng), flush=1, mac=int(rng.integers(0, 2)),
                             hand=int(rng.integers(0, 2)), slot=0, hslot=0))
        elif r < 0.2:
            for _ in range(int(rng.integers(1, 4))):
                vecs.append(dict(idle(rng), rst_n=0, mac=1, hand=1, slot=0, hslot=0))
    for _ in range(8):
        vecs.append(idle(rng))
    return vecs


def rnd8v(rng):
    """A sign-extended INT8 pixel, the extremes often."""
    p = rng.random()
    if p < 0.15:
        b = 0x80
    elif p < 0.25:
        b = 0x7F
    elif p < 0.3:
        b = 0xFF
    else:
        b = int(rng.integers(0, 256))
    return (b | 0xFF00) if b & 0x80 else b


def rnd8w(rng):
    """An INT8 bank word {weight 2j+1, weight 2j}: extremes, one or both zero."""
    def byte():
        p = rng.random()
        if p < 0.15:
            return 0x80
        if p < 0.25:
            return 0x7F
        if p < 0.3:
            return 0xFF
        if p < 0.38:
            return 0
        return int(rng.integers(0, 256))
    p = rng.random()
    if p < 0.06:
        return 0x8080  # -128 in both halves
    if p < 0.09:
        return 0x0000  # both zero: the product is skipped
    return byte() | byte() << 8


def with_mode(vecs, int8):
    for v in vecs:
        v["int8"] = int8
    return vecs


def gen_rand8(rng):
    """Random INT8 products and hand-offs, extremes, flush and reset."""
    vecs = [dict(idle(rng), rst_n=0) for _ in range(10)]
    for seg in range(60):
        kw = int(rng.integers(1, 8))
        p_mac = rng.choice([0.3, 0.7, 0.95])
        p_hand = rng.choice([0.05, 0.2, 0.5])
        extreme = rng.random() < 0.25
        for _ in range(int(rng.integers(20, 200))):
            v = idle(rng)
            if rng.random() < p_mac:
                v["mac"] = 1
                v["slot"] = int(rng.integers(0, kw))
                v["orow"] = int(rng.integers(0, 2))
                if extreme:
                    # -128 x -128 in both halves, -128 x 127 either way
                    v["value"] = int(rng.choice([0xFF80, 0x007F]))
                    v["weight"] = int(rng.choice([0x8080, 0x7F80, 0x807F, 0x7F7F]))
                else:
                    v["value"], v["weight"] = rnd8v(rng), rnd8w(rng)
            if rng.random() < p_hand:
                v["hand"] = 1
                v["hslot"] = int(rng.integers(0, kw))
                if v["mac"] and rng.random() < 0.5:
                    v["hslot"] = v["slot"]
            vecs.append(v)
        r = rng.random()
        if r < 0.15:
            vecs.append(dict(idle(rng), flush=1, mac=int(rng.integers(0, 2)),
                             hand=int(rng.integers(0, 2)), slot=0, hslot=0))
        elif r < 0.2:
            for _ in range(int(rng.integers(1, 4))):
                vecs.append(dict(idle(rng), rst_n=0, mac=1, hand=1, slot=0, hslot=0))
    for _ in range(8):
        vecs.append(idle(rng))
    return with_mode(vecs, 1)


def drain(rng, flush):
    """End of a layer: every slot handed off (or a flush), then idle cycles, so that
    the mode may change (the MAC page: only with no work and every slot empty)."""
    vecs = []
    if flush:
        vecs.append(dict(idle(rng), flush=1))
    else:
        for h in range(NSLOT):
            vecs.append(dict(idle(rng), hand=1, hslot=h))
    for _ in range(4):
        vecs.append(idle(rng))
    return vecs


def gen_mixed(rng):
    """INT16 and INT8 layers in turn (ring traffic), each ended by hand-offs of
    every slot or by a flush; set 1 of every INT16 hand-off must be zero."""
    vecs = [dict(idle(rng), rst_n=0) for _ in range(5)]
    for layer, int8 in enumerate([1, 0, 1, 1, 0, 0, 1, 0]):
        body = gen_ring(rng, int8, kws=[int(rng.integers(1, 8)) for _ in range(3)],
                        lead=False)
        body += drain(rng, flush=rng.random() < 0.3)
        vecs += with_mode(body, int8)
    return vecs


def gen_isolation(rng):
    """Long runs of zero bank words (INT16 zero weights, INT8 both weights zero)
    and idle cycles with random operands between products, in both modes."""
    vecs = [dict(idle(rng), rst_n=0) for _ in range(5)]
    for int8 in (0, 1, 0, 1):
        body = []
        for _ in range(300):
            v = idle(rng)
            r = rng.random()
            v["slot"] = int(rng.integers(0, 3))
            if r < 0.5:
                v.update(mac=1, weight=0, value=rnd8v(rng) if int8 else rnd16(rng))
            elif r < 0.65:
                v.update(mac=1, value=rnd8v(rng) if int8 else rnd16(rng),
                         weight=rnd8w(rng) if int8 else rnd16(rng))
            if rng.random() < 0.1:
                v.update(hand=1, hslot=int(rng.integers(0, 3)))
            body.append(v)
        body += drain(rng, flush=False)
        vecs += with_mode(body, int8)
    return vecs


def gen_ring(rng, int8=0, kws=(1, 2, 3, 4, 5, 6, 7, 3, 7, 1), lead=True):
    """Column ring as the controller drives it: slot = xo mod kw, hand-off of the
    finished column xo-(kw-1) in the cycle of the first product of the next column."""
    vecs = [dict(idle(rng), rst_n=0) for _ in range(5)] if lead else []
    for kw in kws:
        for _stripe in range(3):
            ncol = int(rng.integers(1, 12))
            pend = None
            for x in range(ncol + kw - 1):
                taps = []
                for kx in range(kw):
                    xo = x - kx
                    if 0 <= xo < ncol:
                        for orow in range(2):
                            if rng.random() < 0.7:
                                taps.append((orow, xo % kw))
                rng.shuffle(taps)
                if not taps:
                    taps = [None]
                for i, t in enumerate(taps):
                    v = idle(rng)
                    if t is not None:
                        if int8:
                            v.update(mac=1, orow=t[0], slot=t[1], value=rnd8v(rng),
                                     weight=rnd8w(rng))
                        else:
                            v.update(mac=1, orow=t[0], slot=t[1], value=rnd16(rng),
                                     weight=rnd16(rng))
                    if i == 0 and pend is not None:
                        v.update(hand=1, hslot=pend)
                    vecs.append(v)
                pend = None
                xo_done = x - (kw - 1)
                if 0 <= xo_done < ncol:
                    pend = xo_done % kw
                if rng.random() < 0.2:
                    vecs.append(idle(rng))
            if pend is not None:
                vecs.append(dict(idle(rng), hand=1, hslot=pend))
    if lead:
        for _ in range(8):
            vecs.append(idle(rng))
    return with_mode(vecs, int8)


CASES = {"rand": gen_rand, "ring": gen_ring, "i8_rand": gen_rand8,
         "i8_ring": lambda r: gen_ring(r, 1), "i8_mixed": gen_mixed, "isolation": gen_isolation}
SEED_OFF = {"rand": 0, "ring": 1, "i8_rand": 2, "i8_ring": 3, "i8_mixed": 4, "isolation": 5}


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=sorted(vbuild.CFG_DEFINE), required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--case", required=True, choices=sorted(CASES))
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed * 1000 + SEED_OFF[args.case])
    vecs = CASES[args.case](rng)
    model = MacModel()
    os.makedirs(args.build, exist_ok=True)
    vpath = os.path.join(args.build, "mac_vectors.txt")
    n_hand = 0
    with open(vpath, "w") as fh:
        for v in vecs:
            hv, hd = model.step(v)
            n_hand += hv
            fh.write(f"{v['rst_n']:x} {v['flush']:x} {v['int8']:x} {v['mac']:x} "
                     f"{v['value']:04x} {v['weight']:04x} {v['orow']:x} {v['slot']:x} "
                     f"{v['hand']:x} {v['hslot']:x} {hv:x} {hd:032x}\n")
    print(f"{len(vecs)} cycles, {n_hand} hand-offs expected")
    name = f"mac_{args.case}"
    # the file lists of units 7, 8 and 9, as the slice array compiles them
    sim = vbuild.build(args.config, args.build, "tb_mac",
                       ["rtl/kmem/kmem.f", "rtl/mac/mac.f", "rtl/ctrl/ctrl.f",
                        "dv/sva/lsn_mac_chk.sv", "dv/unit/mac/tb_mac.sv"])
    if sim is None:
        print(f"TEST FAILED {name}: bench build failed")
        return 1
    rc, out = vbuild.run(sim, [f"+vectors={vpath}", f"+ncycles={len(vecs)}", f"+name={name}"])
    sys.stdout.write(out[-8000:])
    ok = vbuild.verdict(rc, out) and f"TEST PASSED {name}" in out
    print(f"TEST {'PASSED' if ok else 'FAILED'} {name}" + ("" if ok else f": sim exit {rc}"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
