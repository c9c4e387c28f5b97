#!/usr/bin/env python3
"""Print the tables of make perf from the logs of the tests it ran.

    perf_table.py <build folder of dv/run_tests.py>

Workload table: for every front-camera test top_wl_* of dv/tests/tests.txt, the busy
core cycles, MAC-block products and MAC-active fraction (products / (M x busy cycles),
kernel and input loads included) that lsn_test_directed prints after the chain, read from
<build>/<test>_fc/test.log, and whether the test passed its checks. Then every MEASURED
line of the top_perf tests (top_perf_i8 among them, the INT8 figures) with its continuation
lines. Exit 1 when a log or its figure line is missing.
"""
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
FIG = re.compile(r"^\[(\S+)\] busy (\d+) core cycles, (\d+) MAC-block products, "
                 r"MAC-active ([0-9.]+)% of busy cycles", re.M)


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    build = sys.argv[1]
    names = []
    perf = []
    with open(os.path.join(HERE, "tests.txt")) as fh:
        for line in fh:
            w = line.split("#", 1)[0].split()
            if len(w) > 1 and w[1] in ("fc", "both"):
                if w[0].startswith("top_wl_"):
                    names.append(w[0])
                elif w[0].startswith("top_perf"):
                    perf.append(w[0])
    bad = 0
    print("Workloads (front-camera, make perf): busy cycles and MAC-active fraction")
    print(f"{'workload':20} {'busy cycles':>12} {'MAC products':>14} {'MAC-active':>11}  checks")
    for n in names:
        log = os.path.join(build, n + "_fc", "test.log")
        text = open(log, errors="replace").read() if os.path.exists(log) else ""
        m = [x for x in FIG.finditer(text) if x.group(1) == n]
        if not m:
            print(f"{n:20} {'not measured (no figure line in ' + log + ')'}")
            bad = 1
            continue
        _, busy, mac, frac = m[-1].groups()
        verdict = "passed" if re.search(rf"^TEST PASSED {n}\b", text, re.M) and \
            "TEST FAILED" not in text else "FAILED"
        print(f"{n:20} {int(busy):12d} {int(mac):14d} {float(frac):10.2f}%  {verdict}")
    print()
    print("Measurements (top_perf tests)")
    for n in perf:
        log = os.path.join(build, n + "_fc", "test.log")
        if not os.path.exists(log):
            print(f"  {n}: no log ({log})")
            bad = 1
            continue
        lines = [ln.rstrip() for ln in open(log, errors="replace")
                 if "MEASURED" in ln or re.match(r"^\[top_perf\S*\]   \S", ln)]
        if not any("MEASURED" in ln for ln in lines):
            print(f"  {n}: no MEASURED line in {log}")
            bad = 1
        for ln in lines:
            print("  " + ln)
    return bad


if __name__ == "__main__":
    sys.exit(main())
