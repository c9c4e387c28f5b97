#!/usr/bin/env python3
"""Compare what a top-level test dumped with a case's expected results.

Inputs: <prefix>.json (from gen_case.py) and <prefix>.dump (from the testbench, in the
memory-image format, holding every output region and every descriptor). Checks each
pass's output stream byte for byte, decodes the dumped stream back to a map (INT16 or
INT8 format, with the format checks of lsn_case.decode_map) and compares it with the
map the expected stream encodes, and checks the status
write-back (STATUS, OUT_BYTES, OUT_CRC against zlib.crc32, KERNEL_CRC). The dump's comment
lines "#perf <COUNTER> <value>" (the PERF_* shadows after the chain) and "#axi <name>
<value>" (the AXI memory model's handshake counts and the chain's bus cycles) are checked,
with --counters (the top-level bench, dv/tests/run_top.py), against the counter
expectations of the case (lsn_case.chain_counters and the case's own rules); a counter
without its line is then a mismatch. Without --counters (the reference model's dump,
dv/model/xcheck.py) only the outputs and the write-back are checked. Exit 0 on a match.
"""
import argparse
import json
import struct
import sys
import zlib

import lsn_case as L


def find(regions, addr, length):
    for base, data in regions.items():
        if base <= addr and addr + length <= base + len(data):
            return bytes(data[addr - base:addr - base + length])
    return None


def read_counters(path):
    perf, axi = {}, {}
    with open(path) as fh:
        for line in fh:
            f = line.split()
            if len(f) == 3 and f[0] in ("#perf", "#axi"):
                (perf if f[0] == "#perf" else axi)[f[1]] = int(f[2])
    return perf, axi


def check_counters(exp, perf, axi, errors):
    """Each rule of exp["counters"]; prints one line per counter."""
    busy = perf.get("BUSY")
    for name, rule in sorted(exp.get("counters", {}).items()):
        if name not in perf:
            errors.append(f"counter {name}: not in the dump")
            continue
        v = perf[name]
        want = []
        bad = []
        if "eq" in rule:
            want.append(f"= {rule['eq']}")
            if v != rule["eq"]:
                bad.append(f"expected {rule['eq']}")
        if "min" in rule:
            want.append(f">= {rule['min']}")
            if v < rule["min"]:
                bad.append(f"below {rule['min']}")
        if "max" in rule:
            want.append(f"<= {rule['max']}")
            if v > rule["max"]:
                bad.append(f"above {rule['max']}")
        if "max_busy" in rule:
            lim = rule["max_busy"] * (busy or 0)
            want.append(f"<= {rule['max_busy']} x BUSY")
            if busy is None or v > lim:
                bad.append(f"above {rule['max_busy']} x BUSY ({lim:.0f})")
        if "min_busy" in rule:
            lim = rule["min_busy"] * (busy or 0)
            want.append(f">= {rule['min_busy']} x BUSY")
            if busy is None or v < lim:
                bad.append(f"below {rule['min_busy']} x BUSY ({lim:.0f})")
        if "eq_axi" in rule:
            a = axi.get(rule["eq_axi"])
            want.append(f"= AXI {rule['eq_axi']} ({a})")
            if a is None or v != a:
                bad.append(f"AXI memory model counted {rule['eq_axi']} = {a}")
        if rule.get("chain"):
            t = axi.get("chain_bus_cycles")
            if t is None:
                bad.append("no chain_bus_cycles line")
            else:
                ref = 1.25 * t
                want.append(f"~ 1.25 x {t} bus cycles ({ref:.0f})")
                if abs(v - ref) > 0.03 * ref + 200:
                    bad.append(f"not within 3% + 200 of {ref:.0f}")
        print(f"counter {name:13s} {v:12d}  expected {', '.join(want)}"
              f"{'  MISMATCH' if bad else ''}")
        if bad:
            errors.append(f"counter {name} = {v}: " + "; ".join(bad))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("prefix")
    ap.add_argument("--counters", action="store_true",
                    help="check the performance counters of the dump (top-level bench)")
    args = ap.parse_args()
    with open(args.prefix + ".json") as fh:
        exp = json.load(fh)
    regions = L.read_dump(args.prefix + ".dump")
    errors = []
    for li, layer in enumerate(exp["layers"]):
        got_all = b""
        for p, ps in enumerate(layer["passes"]):
            want = bytes.fromhex(ps["hex"])
            got = find(regions, ps["addr"], len(want))
            if got is None:
                errors.append(f"layer {li} pass {p}: output region 0x{ps['addr']:x} not dumped")
                continue
            got_all += got
            if got != want:
                first = next(i for i in range(len(want)) if got[i] != want[i])
                errors.append(f"layer {li} pass {p}: output differs from byte {first} "
                              f"of {len(want)}")
            if "map" in ps:
                h, w, n, int8 = ps["map"]
                ref, _ = L.decode_map(L.bytes_to_words(want), h, w, n, bool(int8))
                try:
                    dec, used = L.decode_map(L.bytes_to_words(got), h, w, n, bool(int8))
                except (ValueError, IndexError) as e:
                    errors.append(f"layer {li} pass {p}: the dumped stream does not decode "
                                  f"({e})")
                else:
                    if used * 2 != len(want) or (dec != ref).any():
                        errors.append(f"layer {li} pass {p}: the dumped stream decodes to "
                                      f"another map ({used} words)")
        wb = find(regions, layer["desc"] + 0x70, 16)
        if wb is None:
            errors.append(f"layer {li}: descriptor write-back not dumped")
            continue
        status, nbytes, ocrc, kcrc = struct.unpack("<IIII", wb)
        checks = [("STATUS", status, layer["status"]), ("OUT_BYTES", nbytes, layer["out_bytes"]),
                  ("OUT_CRC", ocrc, layer["out_crc"]), ("KERNEL_CRC", kcrc, layer["kernel_crc"])]
        if got_all and len(got_all) == layer["out_bytes"]:
            checks.append(("zlib.crc32 of the dumped output", zlib.crc32(got_all),
                           layer["out_crc"]))
        for name, got, want in checks:
            if got != want:
                errors.append(f"layer {li}: {name} 0x{got:08x}, expected 0x{want:08x}")
    perf, axi = read_counters(args.prefix + ".dump")
    if args.counters and exp.get("counters"):
        check_counters(exp, perf, axi, errors)
    for e in errors:
        print("MISMATCH " + e)
    n = sum(len(x["passes"]) for x in exp["layers"])
    print(f"{'match' if not errors else 'mismatch'}: {len(exp['layers'])} layer(s), "
          f"{n} output stream(s) checked")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
