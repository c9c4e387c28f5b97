#!/usr/bin/env python3
"""Driver of one lsn_npu top-level test: generate the case, build tb_top, run, check.

Called by dv/run_tests.py (test type 'python'):
    run_top.py --config fc|dm --build <folder> [--test name] [--case name] [--seed N]

--case runs tests/cases/gen_case.py (memory image and expected results), runs tb_top
with +test=directed +mem +head +dump (and the case's memory-model plusargs from its
JSON) and then tests/cases/check_case.py on the dump.
Without --case the test (random, abort, reset, perf, mbist) builds its own layers. The bench
is built once per configuration in <build>/../top_sim_<cfg> (locked against parallel
tests, rebuilt when a source changes); only the binary is kept (vbuild.prune).
Exit 0 only when the simulation exits 0, prints
"TEST PASSED <name>" and no "TEST FAILED", and the case check (if any) matches.
With LSN_COVERAGE set (dv/run_tests.py --coverage), the bench is built with
vbuild.COVERAGE_ARGS in its own folder (top_sim_<cfg>_cov) and the run writes
<LSN_COVERAGE>/coverage.dat.
--netlist <module>=<file> (the netlist smoke test, synthesis page, Layout) builds the
bench in top_sim_<cfg>_<module> with the gate-level netlist <file> (make pnr's
6_final.v) in place of that module's RTL: the ASAP7 cell models of the platform folder
($FLOW_HOME/platforms/asap7/verilog/stdcell, its Verilator models of the flops that
have no asynchronous reset and its empty physical cells), the project's models of the
macros, the clock gate and the flops outside dff.v (rtl/common/asap7), and no
unit checkers (they bind inside the RTL that the netlist replaces).
"""
import argparse
import fcntl
import glob
import hashlib
import json
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
import vbuild  # noqa: E402  (prune)
DV = [
    "dv/agents/apb/lsn_apb_if.sv",
    "dv/sva/lsn_apb_if_chk.sv",
    "dv/agents/apb/lsn_apb_pkg.sv",
    "dv/agents/axi/lsn_axi_if.sv",
    "dv/sva/lsn_axi_if_chk.sv",
    "dv/agents/axi/lsn_axi_pkg.sv",
    "dv/model/lsn_ref_pkg.sv",
    "dv/env/lsn_tb_if.sv",
    "dv/env/lsn_env_pkg.sv",
    "dv/tests/lsn_mbist_if.sv",
    "dv/tests/lsn_test_pkg.sv",
    "dv/tests/tb_top.sv",
]
INC = ["rtl/include", "dv/model", "dv/agents/apb", "dv/agents/axi", "dv/env", "dv/tests"]


def unit_checkers():
    own = {"dv/sva/lsn_apb_if_chk.sv", "dv/sva/lsn_axi_if_chk.sv"}
    found = glob.glob(os.path.join(ROOT, "dv/sva/lsn_*_chk.sv"))
    return sorted(r for r in (os.path.relpath(p, ROOT) for p in found) if r not in own)


def file_list(path, seen=None):
    """Every file named by a .f list, recursively (for the rebuild stamp)."""
    out = []
    with open(os.path.join(ROOT, path)) as fh:
        words = fh.read().split()
    i = 0
    while i < len(words):
        w = words[i]
        if w == "-f":
            out += file_list(words[i + 1])
            i += 2
            continue
        if not w.startswith("+") and not w.startswith("//"):
            out.append(w)
        i += 1
    return out


FLOW_HOME = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
CELL_DIR = os.path.join(FLOW_HOME, "platforms/asap7/verilog/stdcell")
# Platform cell models: the combinational cell files and the Verilator flop models;
# the SEQ file's UDP models are left out (Verilator does not run UDP tables).
CELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
              "dff.v", "empty.v"]


def netlist_flist(cfg, sim_dir, part, netlist):
    """A .f list of the configuration with the netlist in place of the module's file."""
    rtl = f"rtl/top/{part}.v"
    lines = []
    found = False

    def walk(path):
        nonlocal found
        with open(os.path.join(ROOT, path)) as fh:
            for line in fh:
                w = line.split("//")[0].split()
                if not w:
                    continue
                if w[0] == "-f":
                    walk(w[1])
                elif w[0] == rtl:
                    found = True
                elif w[0].startswith("+"):
                    lines.append(w[0].replace("+incdir+", "+incdir+" + ROOT + "/"))
                else:
                    lines.append(os.path.join(ROOT, w[0]))
    walk(f"rtl/lsn_{cfg}.f")
    if not found:
        print(f"TEST FAILED: {rtl} is not in rtl/lsn_{cfg}.f")
        sys.exit(1)
    cells = [os.path.join(CELL_DIR, f) for f in CELL_FILES]
    for f in cells + [netlist]:
        if not os.path.exists(f):
            print(f"TEST FAILED: netlist smoke test: {f} not found")
            sys.exit(1)
    # The flow's netlist is flat and has no parameters: the parent's parameter overrides are
    # dropped (Verilator's PINNOTFOUND, waived in netlist mode only), so the ports must be
    # the RTL module's, name for name, or the test fails here.
    port_re = r"^\s*(?:input|output|inout)\b[^;,]*?(\w+)\s*[,;]?\s*(?://.*)?$"
    with open(os.path.join(ROOT, rtl)) as fh:
        rtl_ports = set(re.findall(port_re, fh.read(), re.M))
    with open(netlist) as fh:
        head = fh.read().split(";", 1)[0]
    net_ports = set(re.findall(r"\w+", head.split("(", 1)[1])) if "(" in head else set()
    if not rtl_ports or rtl_ports != net_ports:
        print(f"TEST FAILED: netlist smoke test: the ports of {netlist} differ from {rtl}: "
              f"only in the RTL {sorted(rtl_ports - net_ports)[:8]}, "
              f"only in the netlist {sorted(net_ports - rtl_ports)[:8]}")
        sys.exit(1)
    lines += [os.path.abspath(netlist)] + cells + ["-f", os.path.join(ROOT, MODELS_F)]
    out = os.path.join(sim_dir, "netlist.f")
    os.makedirs(sim_dir, exist_ok=True)
    with open(out, "w") as fh:
        fh.write("\n".join(lines) + "\n")
    return out, cells + [os.path.abspath(netlist)]


MODELS_F = "rtl/common/asap7/asap7_models.f"
OUTPUT_GROUPS = 8
# C++ optimization of the model's fast-path code (Verilator's OPT_FAST, by default -Os)
OPT_FAST = "-O1"


def build(cfg, sim_dir, unit_sva, netlist=None):
    flist = f"rtl/lsn_{cfg}.f"
    extra = []
    if netlist:
        flist, extra = netlist_flist(cfg, sim_dir, *netlist)
    sva = unit_checkers() if unit_sva else []
    cov = vbuild.COVERAGE_ARGS if vbuild.coverage_dir() else []
    # the model's C++ in OUTPUT_GROUPS files, compiled JOBS at a time: LSN_TOP_JOBS (a cap
    # on a machine shared with other builds), else the runner's slots for this build
    # (LSN_BUILD_JOBS), else the cores; the job count does not change the binary and is
    # left out of its stamp, the group count does and is fixed
    jobs = os.environ.get("LSN_TOP_JOBS") or str(vbuild.build_jobs(max(4, vbuild.cpus())))
    # a netlist: its parameter overrides dropped (netlist_flist), and LSN_TB_NETLIST_<module>
    # for tb_top, which probes inside the bus partition unless its netlist is in place
    pnf = ["-Wno-PINNOTFOUND", f"+define+LSN_TB_NETLIST_{netlist[0]}"] if netlist else []
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-O1", "-j", jobs,
           "--output-groups", str(OUTPUT_GROUPS), "--Mdir", os.path.join(sim_dir, "obj")] + [
           f"-I{d}" for d in INC] + pnf + ["-f", flist] + sva + DV + cov + [
           "-MAKEFLAGS", "OPT_FAST=" + OPT_FAST, "--top-module", "tb_top", "-o", "sim"]
    h = hashlib.sha256(" ".join(vbuild.stamp_words(cmd)).encode())
    srcs = file_list(f"rtl/lsn_{cfg}.f") + sva + DV + (file_list(MODELS_F) if netlist else [])
    for d in INC:
        srcs += sorted(glob.glob(os.path.join(ROOT, d, "*.svh")) +
                       glob.glob(os.path.join(ROOT, d, "*.vh")))
    for s in srcs:
        with open(os.path.join(ROOT, s), "rb") as fh:
            h.update(fh.read())
    for s in extra:
        with open(s, "rb") as fh:
            h.update(fh.read())
    stamp = h.hexdigest()
    os.makedirs(sim_dir, exist_ok=True)
    sim = os.path.join(sim_dir, "obj", "sim")
    with open(os.path.join(sim_dir, "lock"), "w") as lk:
        fcntl.flock(lk, fcntl.LOCK_EX)
        sp = os.path.join(sim_dir, "stamp")
        if os.path.exists(sim) and os.path.exists(sp) and open(sp).read() == stamp:
            print(f"bench up to date: {sim}")
            return sim
        if os.path.exists(sp):
            os.remove(sp)
        print("$ " + " ".join(cmd), flush=True)
        t0 = time.time()
        c0 = vbuild.children_cpu()
        with open(os.path.join(sim_dir, "build.log"), "w") as log:
            rc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
        vbuild.prune(os.path.join(sim_dir, "obj"), keep=("sim",) if rc == 0 else ())
        if rc != 0:
            with open(os.path.join(sim_dir, "build.log")) as log:
                sys.stdout.write(log.read()[-6000:])
            print(f"TEST FAILED: bench build failed (log {sim_dir}/build.log)")
            sys.exit(1)
        with open(sp, "w") as fh:
            fh.write(stamp)
        # read by dv/run_tests.py for its times table
        print(f"bench built in {time.time() - t0:.1f} s ({vbuild.children_cpu() - c0:.1f} "
              f"CPU s): {sim}", flush=True)
    return sim


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=["fc", "dm"], required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--test", default=None, help="directed, random, abort, reset, perf or mbist")
    ap.add_argument("--case", default=None, help="a case of tests/cases/gen_case.py")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--name", default=None)
    ap.add_argument("--timeout", type=int, default=1500)
    ap.add_argument("--no-unit-sva", action="store_true", help="leave out the unit checkers")
    ap.add_argument("--perf-part", default=None, help="measurement set of the perf test")
    ap.add_argument("--netlist", default=None, metavar="MODULE=FILE",
                    help="gate-level netlist FILE in place of MODULE's RTL (no unit checkers)")
    args = ap.parse_args()
    netlist = None
    if args.netlist:
        part, _, path = args.netlist.partition("=")
        if not part or not path:
            print("TEST FAILED: --netlist takes MODULE=FILE")
            return 1
        netlist = (part, os.path.abspath(path))
    test = args.test or ("directed" if args.case else "random")
    name = args.name or ("top_" + (args.case or test) + (f"_s{args.seed}" if not args.case else ""))
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    plus = [f"+test={test}", f"+name={name}", f"+seed={args.seed}"]
    if args.perf_part:
        plus.append(f"+perf_part={args.perf_part}")
    prefix = None
    if test == "directed":
        if not args.case:
            print(f"TEST FAILED {name}: the directed test needs --case")
            return 1
        prefix = os.path.join(build_dir, "case", args.case)
        os.makedirs(os.path.dirname(prefix), exist_ok=True)
        gen = [sys.executable, os.path.join(ROOT, "tests/cases/gen_case.py"), args.case, prefix,
               "--config", args.config, "--seed", str(args.seed)]
        print("$ " + " ".join(gen), flush=True)
        if subprocess.run(gen, cwd=ROOT).returncode != 0:
            print(f"TEST FAILED {name}: case generation failed")
            return 1
        with open(prefix + ".json") as fh:
            case = json.load(fh)
        head = case["desc_head"]
        plus += case.get("plusargs", [])  # the case's memory-model settings
        if os.path.exists(prefix + ".dump"):
            os.remove(prefix + ".dump")
        plus += [f"+mem={prefix}.mem", f"+head={head:x}", f"+dump={prefix}.dump"]
    cov_dir = vbuild.coverage_dir()
    sim_dir = os.path.join(os.path.dirname(build_dir), f"top_sim_{args.config}" +
                           ("_nosva" if args.no_unit_sva else "") + ("_cov" if cov_dir else "") +
                           (f"_{netlist[0]}" if netlist else ""))
    sim = build(args.config, sim_dir, not (args.no_unit_sva or netlist), netlist)
    cmd = [sim, f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"] + plus
    if cov_dir:
        cmd.append("+verilator+coverage+file+" +
                   os.path.join(os.path.abspath(cov_dir), "coverage.dat"))
    print("$ " + " ".join(cmd), flush=True)
    try:
        p = subprocess.run(cmd, cwd=build_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           timeout=args.timeout, text=True, errors="replace")
    except subprocess.TimeoutExpired as e:
        out = e.stdout or ""
        if isinstance(out, bytes):
            out = out.decode(errors="replace")
        sys.stdout.write(out[-20000:])
        print(f"TEST FAILED {name}: simulation time-out after {args.timeout} s")
        return 1
    out = p.stdout
    sys.stdout.write(out)
    passed = re.search(r"^TEST PASSED\b", out, re.M) is not None
    failed = re.search(r"TEST FAILED\b", out) is not None
    ok = p.returncode == 0 and passed and not failed
    if not ok and not failed:
        print(f"TEST FAILED {name}: exit {p.returncode}, no TEST PASSED line")
    if prefix is not None:
        if not os.path.exists(prefix + ".dump"):
            print(f"TEST FAILED {name}: no dump written for the case check")
            return 1
        chk = [sys.executable, os.path.join(ROOT, "tests/cases/check_case.py"), prefix,
               "--counters"]
        print("$ " + " ".join(chk), flush=True)
        if subprocess.run(chk, cwd=os.path.join(ROOT, "tests/cases")).returncode != 0:
            print(f"TEST FAILED {name}: tests/cases/check_case.py found a mismatch")
            return 1
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
