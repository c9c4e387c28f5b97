#!/usr/bin/env python3
"""Build and run the Lesath-NPU test suite.

Tests are registered in dv/unit/*/tests.txt and dv/tests/tests.txt, one per line:

    <name> <config> <top_module> <file...> [-- <verilator args>] [++ <plusargs>]
    <name> <config> python <script> [<args>]

config is fc (front-camera), dm (driver-monitor) or both. A Verilator test passes
when it exits 0 and prints "TEST PASSED <name>" with no "TEST FAILED"; a Python
test passes when it exits 0. A build error, crash, missing file or time-out is a
failure. Failures of tests named in the known-issues list (doc/known_issues.rst,
lines of the form ``test: <name>[@fc|@dm]`` followed by the reason) are reported as
known and do not fail the run; every other failure does. The last line is
"N passed, N failed" over every test run (known failures count as failed).

With --coverage every Verilator bench is built with Verilator's line coverage
(which also marks each branch arm) and user coverage (covergroups, cover
properties): dv/lib/vbuild.py's COVERAGE_ARGS. A bench of this runner writes
<test folder>/coverage.dat; a Python test gets LSN_COVERAGE=<test folder>, so the
benches it runs through dv/lib/vbuild.py write coverage_<pid>_<n>.dat there
(dv/tests/run_top.py, which builds the top-level bench with its own command, adds
the same arguments and writes coverage.dat there). Old
coverage*.dat files of a test folder are removed before the test runs. A
Verilator test that passes without writing its coverage.dat fails. Only the binary
of a build is kept (vbuild.prune). The run ends
by writing <build>/coverage_manifest.json (every test with its verdict and its
coverage files) for dv/coverage_report.py, which merges and judges them.
"""
import argparse
import concurrent.futures as cf
import fcntl
import glob
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
import vbuild  # noqa: E402  (COVERAGE_ARGS, COVERAGE_ENV)

CFG_DEFINE = {"fc": "LSN_CFG_FRONT_CAMERA", "dm": "LSN_CFG_DRIVER_MONITOR"}


def parse_manifests(pattern):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tests.txt")) +
                       glob.glob(os.path.join(ROOT, "dv", "tests", "tests.txt"))):
        with open(path) as fh:
            for lineno, raw in enumerate(fh, 1):
                line = raw.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) < 4:
                    sys.exit(f"{path}:{lineno}: malformed test line: {raw.strip()}")
                name, cfg, top = words[0], words[1], words[2]
                rest = words[3:]
                vargs, plus, files = [], [], []
                mode = "files"
                for w in rest:
                    if w == "--":
                        mode = "vargs"
                    elif w == "++":
                        mode = "plus"
                    elif mode == "files":
                        files.append(w)
                    elif mode == "vargs":
                        vargs.append(w)
                    else:
                        plus.append(w)
                cfgs = ["fc", "dm"] if cfg == "both" else [cfg]
                for c in cfgs:
                    if c not in CFG_DEFINE:
                        sys.exit(f"{path}:{lineno}: unknown config {c}")
                    tid = f"{name}@{c}"
                    if pattern and not re.search(pattern, tid):
                        continue
                    tests.append(dict(id=tid, name=name, cfg=c, top=top, files=files,
                                      vargs=vargs, plus=plus, src=f"{path}:{lineno}"))
    return tests


def known_issues():
    """Map of test id or name -> reason, from the known-issues list."""
    known = {}
    path = os.path.join(ROOT, "doc", "known_issues.rst")
    if not os.path.exists(path):
        sys.exit("known-issues list missing: doc/known_issues.rst")
    rx = re.compile(r"test:\s*(?:``)?([\w.\-]+?(?:@(?:fc|dm))?)(?:``)?(?:\s|:|$)\s*[:,-]*\s*(.*)")
    with open(path) as fh:
        for line in fh:
            m = rx.search(line)
            if m:
                known[m.group(1)] = m.group(2).strip() or "listed"
    return known


def run(cmd, cwd, log, timeout, env=None):
    """Run cmd with its output appended to log; return its exit code or "timeout". On a
    time-out the whole process group is killed (a driver's bench build or run too)."""
    with open(log, "a") as fh:
        fh.write("$ " + " ".join(cmd) + "\n")
        fh.flush()
        p = subprocess.Popen(cmd, cwd=cwd, stdout=fh, stderr=subprocess.STDOUT,
                             stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        try:
            return p.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            try:
                os.killpg(p.pid, signal.SIGKILL)
            except OSError:
                pass
            p.wait()
            fh.write(f"\nTIME-OUT after {timeout} s\n")
            return "timeout"


_build_locks = {}
_build_results = {}
_locks_guard = threading.Lock()


def build_key(t):
    return (t["cfg"], t["top"], tuple(t["files"]), tuple(t["vargs"]))


def build_sim(t, build_root, build_jobs, timeout, coverage=False):
    """Build the Verilator binary of a test once; tests that compile the same top,
    files and arguments in the same configuration share it, also across runner
    processes on one build folder (dv/mutants/run.py starts one per test): a file lock
    serializes them and a stamp (vbuild's: the command, the Verilator version and every
    source) lets a later process reuse the binary."""
    key = build_key(t)
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:12]
    bdir = os.path.join(build_root, "_bin", f"{t['top']}_{t['cfg']}_{digest}")
    with _locks_guard:
        lock = _build_locks.setdefault(key, threading.Lock())
    with lock:
        if key in _build_results:
            return _build_results[key]
        os.makedirs(bdir, exist_ok=True)
        log = os.path.join(bdir, "build.log")
        mdir = os.path.join(bdir, "obj")
        sim = os.path.join(mdir, "sim")
        cmd = vbuild.verilator_cmd(t["cfg"], t["top"], t["files"], t["vargs"], mdir,
                                   jobs=build_jobs, coverage=coverage)
        with open(os.path.join(bdir, "lock"), "w") as lk:
            fcntl.flock(lk, fcntl.LOCK_EX)
            try:
                stamp = vbuild.source_stamp(cmd)
            except RuntimeError as e:
                with open(log, "w") as fh:
                    fh.write(f"bench build failed: {e}\n")
                res = (None, log)
                _build_results[key] = res
                return res
            sp = os.path.join(bdir, "stamp")
            if os.path.exists(sim) and os.path.exists(sp):
                with open(sp) as fh:
                    if fh.read() == stamp:
                        res = (sim, log)
                        _build_results[key] = res
                        return res
            if os.path.exists(sp):
                os.remove(sp)
            open(log, "w").close()
            rc = run(cmd, ROOT, log, timeout)
            ok = rc == 0 and os.path.exists(sim)
            vbuild.prune(mdir, keep=("sim",) if ok else ())
            if ok:
                with open(sp, "w") as fh:
                    fh.write(stamp)
        res = (sim if ok else None, log)
        _build_results[key] = res
        return res


def coverage_files(bdir):
    """Coverage data a test wrote into its folder (see the module text)."""
    return sorted(glob.glob(os.path.join(bdir, "coverage*.dat")))


def run_one(t, build_root, build_jobs, timeout, coverage=False, driver_timeout=None,
            build_timeout=None):
    """One test, never raising: an error of the runner itself (a full disk, say) is
    that test's failure, reported with the others."""
    t0 = time.time()
    try:
        return _run_one(t, build_root, build_jobs, timeout, coverage, driver_timeout,
                        build_timeout or vbuild.BUILD_TIMEOUT)
    except Exception as e:  # noqa: BLE001  (any runner error fails the test, loudly)
        return t, False, f"runner error: {type(e).__name__}: {e}", time.time() - t0


def _run_one(t, build_root, build_jobs, timeout, coverage, driver_timeout, build_timeout):
    bdir = os.path.join(build_root, t["id"].replace("@", "_"))
    os.makedirs(bdir, exist_ok=True)
    log = os.path.join(bdir, "test.log")
    open(log, "w").close()
    if coverage:
        for f in coverage_files(bdir):
            os.remove(f)
    t0 = time.time()
    for f in t["files"]:
        if not os.path.exists(os.path.join(ROOT, f)):
            return t, False, f"missing file {f}", time.time() - t0
    if t["top"] == "python":
        cmd = [sys.executable] + t["files"] + ["--config", t["cfg"], "--build", bdir] + t["plus"]
        env = None
        if coverage:
            env = dict(os.environ)
            env[vbuild.COVERAGE_ENV] = bdir
        rc = run(cmd, ROOT, log, driver_timeout or timeout, env=env)
        ok = rc == 0
        why = "time-out" if rc == "timeout" else f"exit {rc}"
        return t, ok, "" if ok else f"{why} (log {os.path.relpath(log, ROOT)})", time.time() - t0
    sim, blog = build_sim(t, build_root, build_jobs, build_timeout, coverage)
    if sim is None:
        return t, False, f"build failed (log {os.path.relpath(blog, ROOT)})", time.time() - t0
    cov = [f"+verilator+coverage+file+{os.path.join(bdir, 'coverage.dat')}"] if coverage else []
    rc = run([sim, "+verilator+seed+1", "+verilator+rand+reset+2",
              f"+build_dir={bdir}"] + cov + t["plus"], ROOT, log, timeout)
    with open(log, errors="replace") as fh:
        text = fh.read()
    passed = re.search(r"^TEST PASSED\b", text, re.M) is not None
    failed = re.search(r"TEST FAILED\b", text) is not None
    if rc == 0 and passed and not failed:
        if coverage and not os.path.exists(os.path.join(bdir, "coverage.dat")):
            return t, False, f"no coverage.dat written (log {os.path.relpath(log, ROOT)})", \
                time.time() - t0
        return t, True, "", time.time() - t0
    why = "time-out" if rc == "timeout" else (
        "TEST FAILED" if failed else (f"exit {rc}" if rc != 0 else "no TEST PASSED line"))
    return t, False, f"{why} (log {os.path.relpath(log, ROOT)})", time.time() - t0


def schedule(tests):
    """Start order: the first top-level test of each configuration first (each starts
    the build of the top-level bench, the longest step of the run), then the other
    tests in manifest order, the remaining top-level tests last (front-camera first: its
    runs are the longest), so that workers do not wait on the top-level bench builds
    while unit benches could run."""
    def is_top(t):
        return t["top"] == "python" and t["files"] and t["files"][0].endswith("run_top.py")
    first, seen = [], set()
    for t in tests:
        if is_top(t) and t["cfg"] not in seen:
            seen.add(t["cfg"])
            first.append(t)
    ids = {t["id"] for t in first}
    rest = [t for t in tests if t["id"] not in ids]
    late = sorted((t for t in rest if is_top(t)), key=lambda t: t["cfg"] != "fc")
    return first + [t for t in rest if not is_top(t)] + late


def write_manifest(build_root, results, secs, tree, complete):
    """<build>/coverage_manifest.json: the tree's fingerprint, whether every registered
    test ran, and each test's verdict, seconds and coverage files."""
    rows = []
    for t, ok, tag, tsecs in sorted(results, key=lambda r: r[0]["id"]):
        bdir = os.path.join(build_root, t["id"].replace("@", "_"))
        rows.append(dict(id=t["id"], name=t["name"], cfg=t["cfg"], top=t["top"], src=t["src"],
                         verdict=tag, seconds=round(tsecs, 1), data=coverage_files(bdir)))
    path = os.path.join(build_root, "coverage_manifest.json")
    with open(path + ".tmp", "w") as fh:
        json.dump(dict(wall_seconds=round(secs, 1), args=vbuild.COVERAGE_ARGS, tree=tree,
                       complete=complete, tests=rows), fh, indent=1)
    os.replace(path + ".tmp", path)
    print(f"coverage data of {sum(1 for r in rows if r['data'])} tests listed in {path}")


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("-k", "--filter", default="", help="regular expression on test ids")
    ap.add_argument("-j", "--jobs", type=int, default=vbuild.cpus())
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    ap.add_argument("--timeout", type=int, default=900, help="seconds per bench run")
    ap.add_argument("--build-timeout", type=int, default=vbuild.BUILD_TIMEOUT,
                    help="seconds per bench build (a build on a loaded machine has taken over "
                    "15 minutes)")
    ap.add_argument("--driver-timeout", type=int, default=3600,
                    help="seconds for a Python test, which may build its bench first (the "
                    "top-level bench build alone takes 5 to 15 minutes, over 30 on a loaded "
                    "machine)")
    ap.add_argument("--order", default="",
                    help="file of test ids, one a line: these start first, in that order")
    ap.add_argument("--list", action="store_true")
    ap.add_argument("--coverage", action="store_true",
                    help="build with Verilator line and user coverage, keep each test's data")
    args = ap.parse_args()

    for tool in ("verilator",):
        if shutil.which(tool) is None:
            sys.exit(f"required tool not found: {tool}")
    tests = parse_manifests(args.filter)
    if args.list:
        for t in tests:
            print(t["id"], t["src"])
        return 0
    known = known_issues()
    # the Python drivers' bench builds (dv/lib/vbuild.py) take the same limit
    os.environ["LSN_BUILD_TIMEOUT"] = str(args.build_timeout)
    if args.order:
        with open(args.order) as fh:
            rank = {ln.strip(): i for i, ln in enumerate(fh) if ln.strip()}
        tests.sort(key=lambda t: rank.get(t["id"], len(rank)))
    os.makedirs(args.build, exist_ok=True)
    build_jobs = 2 if args.jobs > 1 else 4
    manifest = os.path.join(args.build, "coverage_manifest.json")
    if args.coverage and os.path.exists(manifest):
        os.remove(manifest)  # a run that stops early leaves no manifest of an older run
    results = []
    tree = vbuild.tree_fingerprint() if args.coverage else None
    t_start = time.time()
    disk = shutil.disk_usage(args.build)
    print(f"{len(tests)} tests, {args.jobs} at a time; {disk.free / 2**30:.1f} GiB free "
          f"in {args.build}", flush=True)
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        drv_timeout = max(args.driver_timeout, args.timeout)
        futs = [ex.submit(run_one, t, args.build, build_jobs, args.timeout, args.coverage,
                          drv_timeout, args.build_timeout)
                for t in (tests if args.order else schedule(tests))]
        for fut in cf.as_completed(futs):
            t, ok, why, secs = fut.result()
            tag = "PASS" if ok else ("KNOWN" if (t["id"] in known or t["name"] in known)
                                     else "FAIL")
            print(f"{tag:5} {t['id']:48} {secs:7.1f} s  {why}", flush=True)
            results.append((t, ok, tag, secs))
    n_pass = sum(1 for _, ok, _, _ in results if ok)
    n_fail = len(results) - n_pass
    n_known = sum(1 for _, _, tag, _ in results if tag == "KNOWN")
    fixed = [t["id"] for t, ok, _, _ in results if ok and (t["id"] in known)]
    if fixed:
        print("listed as known issues but passed: " + ", ".join(sorted(fixed)))
    if n_known:
        print(f"{n_known} of the failures are known issues (doc/known_issues.rst)")
    if not results:
        print("no test ran")
    if args.coverage:
        write_manifest(args.build, results, time.time() - t_start, tree,
                       not args.filter and len(results) == len(tests))
    print(f"{n_pass} passed, {n_fail} failed")
    unexpected = n_fail - n_known
    return 1 if (unexpected or not results) else 0


if __name__ == "__main__":
    sys.exit(main())
