#!/usr/bin/env python3
"""Cross-check the SystemVerilog reference model against the Python golden path.

For each case of tests/cases/gen_case.py (and fixed-seed sweeps of random INT16 and
INT8 chains made with tests/cases/lsn_case.py, the same golden path), write the memory
image and the
expected results into the build folder, build dv/model/tb_ref_xcheck.sv with
dv/lib/vbuild.py (once per configuration, in <build>/_bin), run it per case (it
loads the image, runs the chain in lsn_ref_pkg and dumps every output region and
descriptor), and compare with tests/cases/check_case.py.
Exit 0 only when the build, every run and every comparison succeed.
"""
import argparse
import concurrent.futures as cf
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES_DIR = os.path.join(ROOT, "tests", "cases")
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
import vbuild  # noqa: E402

# configuration figures that bound a random layer (descriptor page, validation)
CFG_FIG = {"fc": dict(c=8, m=128, kb=4096), "dm": dict(c=2, m=32, kb=1024)}
GEN_CASES = ["dir3x3", "chain2", "pool7x7", "cluster", "i8_3x3", "i8_chain", "i8_pool7x7",
             "i8_k2"]
GEN_CASES_FC = ["i8_k8"]  # K = 8: front-camera only
TIMEOUT = 600


def run(cmd, log, timeout=TIMEOUT):
    """Run cmd from the repository root; append its output to log. Returns (rc, output)."""
    try:
        p = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           text=True, timeout=timeout, stdin=subprocess.DEVNULL)
        out, rc = p.stdout, p.returncode
    except subprocess.TimeoutExpired as e:
        out, rc = (e.stdout or "") if isinstance(e.stdout, str) else "", "timeout"
    with open(log, "a") as fh:
        fh.write("$ " + " ".join(cmd) + "\n" + out + "\n")
    return rc, out


def sweep_layers(rng, cfg, L, int8=False):
    """One random chain of 1..2 layers that is valid in configuration cfg (INT8 layers
    with int8: NP up to 2*M/K, int8 pixels and weights)."""
    fig = CFG_FIG[cfg]
    layers = []
    nlayers = int(rng.integers(1, 3))
    nin = int(rng.integers(1, 20))
    h, w = int(rng.integers(3, 12)), int(rng.integers(3, 12))
    cpg = int(rng.integers(1, nin + 1))
    while -(-nin // cpg) > 8:
        cpg += 1
    for i in range(nlayers):
        while True:
            kh, kw = int(rng.integers(1, 8)), int(rng.integers(1, 8))
            pads = tuple(int(rng.integers(0, k)) for k in (kh, kh, kw, kw))
            pool = bool(rng.random() < 0.4)
            ceil_ = bool(pool and rng.random() < 0.5)
            hcv = h + pads[0] + pads[1] - kh + 1
            wcv = w + pads[2] + pads[3] - kw + 1
            lim = 2 if (pool and not ceil_) else 1
            clog2 = int(rng.integers(0, fig["c"].bit_length()))
            k = 1 << clog2
            if hcv >= lim and wcv >= lim and -(-nin // k) * kh * kw <= fig["kb"]:
                break
        nout = int(rng.integers(1, 40))
        if int8:
            nout = int(rng.integers(1, 80))
        np_hi = min(nout, (2 if int8 else 1) * fig["m"] // k, 256 if int8 else 128)
        # the next layer reads the passes as its groups: at most 8 of them
        np_lo = -(-nout // 8) if i + 1 < nlayers else 1
        if np_lo > np_hi:
            nout = 8 * np_hi
            np_lo = np_hi
        np_ = int(rng.integers(np_lo, np_hi + 1))
        shift = int(rng.choice([0, 1, 5, 9, 14, 31]))
        dens = float(rng.choice([0.0, 0.25, 0.5, 1.0]))
        lay = L.Layer(rng, h, w, nin, nout, kh, kw, pads, cpg=cpg, np_=np_, clog2=clog2,
                      shift=shift, relu=bool(rng.random() < 0.5), pool=pool, pool_ceil=ceil_,
                      density=dens, tag=0x100 * (i + 1) + int(rng.integers(0, 256)),
                      weight_range=int(rng.choice([4, 64, 128] if int8 else
                                                  [4, 64, 2048, 32768])), int8=int8)
        if rng.random() < 0.3:
            lay.bias = rng.integers(-(1 << 31), (1 << 31) - 1, size=nout).astype("int32")
        layers.append(lay)
        ho, wo = lay.expected_output_shape()
        h, w, nin, cpg = ho, wo, nout, np_
    return layers


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", default="fc", choices=sorted(vbuild.CFG_DEFINE))
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "model"))
    ap.add_argument("--sweep", type=int, default=12, help="random chains after the named cases")
    ap.add_argument("--sweep8", type=int, default=12, help="random INT8 chains after those")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("-j", "--jobs", type=int, default=4, help="cases run in parallel")
    args = ap.parse_args()
    bdir = os.path.abspath(os.path.join(args.build, "xcheck_" + args.config))
    os.makedirs(bdir, exist_ok=True)
    log = os.path.join(bdir, "xcheck.log")
    open(log, "w").close()
    failures = []

    # ---------------------------------------------------------------- cases
    def gen(name):
        prefix = os.path.join(bdir, name)
        rc, _ = run([sys.executable, os.path.join(CASES_DIR, "gen_case.py"), name, prefix,
                     "--config", args.config, "--seed", str(args.seed)], prefix + ".gen.log")
        return name, prefix, rc

    cases = []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        for name, prefix, rc in ex.map(gen, GEN_CASES + (GEN_CASES_FC if args.config == "fc"
                                                         else [])):
            if rc != 0:
                failures.append(f"{name}: gen_case.py exit {rc} (log {prefix}.gen.log)")
            else:
                cases.append((name, prefix))
    sys.path.insert(0, CASES_DIR)
    import numpy as np
    import lsn_case as L
    for tag, n, seed0, int8 in (("sweep", args.sweep, 1000, False),
                                ("sweep8_", args.sweep8, 2000, True)):
        rng = np.random.default_rng(seed0 + args.seed)
        for i in range(n):
            name = f"{tag}{i:02d}"
            prefix = os.path.join(bdir, name)
            try:
                L.write_case(prefix, sweep_layers(rng, args.config, L, int8), cfg=args.config)
            except Exception as e:  # a generator failure is a failure of this check
                failures.append(f"{name}: golden path raised {e!r}")
                continue
            cases.append((name, prefix))

    # ---------------------------------------------------------------- build
    sim = vbuild.build(args.config, args.build, "tb_ref_xcheck",
                       ["dv/model/lsn_ref_pkg.sv", "dv/model/tb_ref_xcheck.sv"],
                       vargs=["-Idv/model"])
    if sim is None:
        print("FAIL build of tb_ref_xcheck")
        return 1

    # ---------------------------------------------------------------- run and compare
    def one(case):
        name, prefix = case
        clog = prefix + ".log"
        open(clog, "w").close()
        if os.path.exists(prefix + ".dump"):
            os.remove(prefix + ".dump")
        with open(prefix + ".json") as fh:
            head = json.load(fh)["desc_head"]
        rc, out = vbuild.run(sim, [f"+mem={prefix}.mem", f"+head={head:x}",
                                   f"+dump={prefix}.dump"], timeout=TIMEOUT, log=clog)
        if not vbuild.verdict(rc, out) or "TEST PASSED tb_ref_xcheck" not in out:
            return name, False, f"model run failed (exit {rc}, log {clog})", []
        rc, out = run([sys.executable, os.path.join(CASES_DIR, "check_case.py"), prefix], clog)
        last = out.strip().splitlines()[-1] if out.strip() else f"check_case.py exit {rc}"
        detail = [line for line in out.splitlines() if line.startswith("MISMATCH")]
        return name, rc == 0 and last.startswith("match"), last, detail

    with cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        for name, ok, last, detail in ex.map(one, cases):
            print(f"{'PASS' if ok else 'FAIL':5} {name:10} {last}", flush=True)
            for line in detail:
                print("      " + line)
            if not ok:
                failures.append(f"{name}: {last}")
    for f in failures:
        print("FAILED " + f)
    print(f"ref_xcheck {args.config}: {len(cases) - len(failures)} of {len(cases)} case(s) "
          f"match (log {log})")
    return 1 if failures or not cases else 0


if __name__ == "__main__":
    sys.exit(main())
