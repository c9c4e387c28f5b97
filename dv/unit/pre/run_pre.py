#!/usr/bin/env python3
"""Driver of one lsn_pre unit test: generate the case, build the bench, run it.

Called by dv/run_tests.py (test type 'python'):
    run_pre.py --config fc|dm --build <folder> --case <name> [--seed N] [--ecc <scenario>]

The case "side" builds and runs tb_pre_side.sv instead (lsn_part_preside, its
ONCE injection across the PRE-side partitions; no case files). With --side a
gen_pre.py case runs on tb_pre.sv built with LSN_TB_SIDE: the same passes
through lsn_part_preside (the PRE-side partitions and their links), biases
written into the bias file by MBIST, with the PRE-side bound checkers.

The case files (gen_pre.py) go to <build>/case. The bench (rtl/pre/pre.f, the
bound checkers, tb_pre.sv) is built by dv/lib/vbuild.py with the runner's
Verilator command, once per configuration in <build>/../_bin, locked against
parallel tests and rebuilt when a source changes. Exit 0 only when the
simulation exits 0, prints "TEST PASSED <name>" and none of "TEST FAILED",
"Assertion failed", "%Error", "%Fatal".
"""
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
import vbuild  # noqa: E402

BENCH = ["rtl/pre/pre.f", "dv/sva/lsn_sync_fifo_chk.sv", "dv/sva/lsn_pre_chk.sv",
         "dv/unit/pre/tb_pre.sv"]
BENCH_SIDE = ["rtl/pre/pre.f", "rtl/kmem/kmem.f", "rtl/top/lsn_bnd_clr.v", "rtl/top/lsn_bnd_inj.v",
              "rtl/top/lsn_bnd_mbcp.v", "rtl/top/lsn_part_kload.v", "rtl/top/lsn_part_pcol.v",
              "rtl/top/lsn_part_pred.v", "rtl/top/lsn_part_pact.v", "rtl/top/lsn_part_penc.v",
              "rtl/top/lsn_part_preside.v",
              "dv/unit/pre/tb_pre_side.sv"]

# bound checkers of the PRE-side partitions: the cut between the reduction and activation
# partitions (lsn_part_pact_chk, with the column partitions' injection filters), the skid
# buffers of the chunk and word links, the kernel-loader partition and its loader
SIDE_CHK = ["dv/sva/lsn_sync_fifo_chk.sv", "dv/sva/lsn_skid_buf_chk.sv",
            "dv/sva/lsn_part_pact_chk.sv", "dv/sva/lsn_part_kload_chk.sv",
            "dv/sva/lsn_kmem_loader_chk.sv", "dv/sva/lsn_kmem_wexp_chk.sv"]


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=sorted(vbuild.CFG_DEFINE), required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--case", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--timeout", type=int, default=800)
    ap.add_argument("--ecc", default="", help="tb_pre_ecc.svh scenario (+ecc=<name>)")
    ap.add_argument("--side", action="store_true",
                    help="the case through lsn_part_preside (tb_pre.sv with LSN_TB_SIDE)")
    a = ap.parse_args()
    if a.side and a.ecc:
        ap.error("--side runs no ECC scenario")
    name = f"pre_{a.case}_s{a.seed}_{a.config}"
    if a.ecc:
        name = f"pre_{a.case}_{a.ecc}_{a.config}"
    if a.side:
        name = f"pre_side_{a.case}_s{a.seed}_{a.config}"
    if a.case == "side":
        ok, _ = vbuild.bench_test(name, a.config, a.build, "tb_pre_side",
                                  BENCH_SIDE[:-1] + SIDE_CHK + BENCH_SIDE[-1:],
                                  [f"+name={name}"],
                                  vargs=["-Idv/unit/pre", "-Idv/unit/common"], seed=a.seed,
                                  timeout=a.timeout)
        return 0 if ok else 1
    case_dir = os.path.join(os.path.abspath(a.build), "case")
    gen = [sys.executable, os.path.join(HERE, "gen_pre.py"), "--case", a.case,
           "--config", a.config, "--out", case_dir, "--seed", str(a.seed)]
    print("$ " + " ".join(gen), flush=True)
    if subprocess.run(gen, cwd=ROOT).returncode != 0:
        print(f"TEST FAILED {name}: case generation failed")
        return 1
    plus = [f"+case_dir={case_dir}", f"+name={name}"] + ([f"+ecc={a.ecc}"] if a.ecc else [])
    files, vargs = BENCH, ["-Idv/unit/pre", "-Idv/unit/common"]
    if a.side:
        files = BENCH_SIDE[:-1] + SIDE_CHK + ["dv/unit/pre/tb_pre.sv"]
        vargs = vargs + ["+define+LSN_TB_SIDE"]
    ok, _ = vbuild.bench_test(name, a.config, a.build, "tb_pre", files, plus, vargs=vargs,
                              seed=a.seed, timeout=a.timeout)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
