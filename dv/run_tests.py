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

Scheduling (run_all, plan): -j job slots. The tests that build one bench form a
family; its opener builds the bench while the family's other tests wait (they start
once it has finished, so no slot waits on a build lock). The start order is by the
longest path of expected work that a test begins: for an opener its bench build, its
own run and the longest run of its family, for any other test its own run, from the
table of an earlier run (--times, by default the committed dv/test_times.txt; each run
writes <build>/test_times.txt: every test's seconds and the part of them spent
building a bench, and the CPU seconds of both). A test the table does not name is
estimated from its family, a family it does not name by fixed figures (a top-level
bench build counts as the longest step). An opener takes up to two free slots (the
top-level bench four) and compiles that many files at a time.

CPU time: every command's user and system seconds, its waited-for descendants included
(os.wait4), are added to its test; a bench build's (the runner's own, or the "(N CPU s)"
that a driver prints with "bench built in") is counted apart too. The run prints them
as one "CPU seconds:" line before the last: what a machine must absorb, about CPU / N
seconds of wall time on N cores kept busy (test plan, Run time of CI).
"""
import argparse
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
DEFAULT_TIMES = os.path.join(ROOT, "dv", "test_times.txt")
# job slots an opener takes (the compile jobs of its bench build): the top-level bench,
# whose build is the longest of the run, compiles more files at a time
UNIT_BUILD_SLOTS = 2
TOP_BUILD_SLOTS = 4
# expected seconds of a test the times table does not name, when its family has no
# timed test either: the bench build of a family (the top-level bench's is the run's
# longest single step, about 500 s on four cores) and the run of one test
NEW_BUILD_SECS = {True: 1200.0, False: 120.0}
NEW_RUN_SECS = {True: 60.0, False: 10.0}
# a bench build's duration as the drivers print it (dv/lib/vbuild.py, dv/tests/run_top.py),
# with its CPU seconds (user + sys of the Verilator and compiler processes)
BUILT_RX = re.compile(r"^bench built in ([0-9.]+) s(?: \(([0-9.]+) CPU s\))?", re.M)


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


_live = set()          # process groups of the running commands
_live_guard = threading.Lock()


def stop_all(signum, frame):
    """SIGTERM or SIGINT: kill the process group of every running command (each runs in a
    session of its own, so a bench build or run would outlive the runner), then exit.
    dv/mutants/run.py stops a mutant's other tests this way."""
    with _live_guard:
        groups = list(_live)
    for pg in groups:
        try:
            os.killpg(pg, signal.SIGKILL)
        except OSError:
            pass
    os._exit(128 + signum)


_cpu = {}             # test id -> CPU seconds (user + sys) of its commands (write_times)
_built_cpu = {}       # test id -> CPU seconds of the bench build among them
_cpu_guard = threading.Lock()


def add_cpu(table, tid, secs):
    with _cpu_guard:
        table[tid] = table.get(tid, 0.0) + secs


def run(cmd, cwd, log, timeout, env=None, cpu_of=None):
    """Run cmd with its output appended to log; return its exit code or "timeout". On a
    time-out the whole process group is killed (a driver's bench build or run too).
    cpu_of: a test id whose CPU seconds (_cpu) get the command's user and system time,
    its waited-for descendants included (os.wait4: a driver's bench build and runs)."""
    with open(log, "a") as fh:
        fh.write("$ " + " ".join(cmd) + "\n")
        fh.flush()
        with _live_guard:
            p = subprocess.Popen(cmd, cwd=cwd, stdout=fh, stderr=subprocess.STDOUT,
                                 stdin=subprocess.DEVNULL, env=env, start_new_session=True)
            _live.add(p.pid)
        # the time limit kills the group from a timer while this thread waits in wait4;
        # the child is reaped only by wait4, so its group id is not reused before that
        guard = threading.Lock()
        state = dict(waiting=True, timed_out=False)

        def expire():
            with guard:
                if state["waiting"]:
                    state["timed_out"] = True
                    try:
                        os.killpg(p.pid, signal.SIGKILL)
                    except OSError:
                        pass
        timer = threading.Timer(timeout, expire)
        timer.daemon = True
        timer.start()
        try:
            _, status, ru = os.wait4(p.pid, 0)
            with guard:
                state["waiting"] = False
            p.returncode = os.waitstatus_to_exitcode(status)
            if cpu_of is not None:
                add_cpu(_cpu, cpu_of, ru.ru_utime + ru.ru_stime)
            if state["timed_out"]:
                fh.write(f"\nTIME-OUT after {timeout} s\n")
                return "timeout"
            return p.returncode
        finally:
            timer.cancel()
            with _live_guard:
                _live.discard(p.pid)


_build_locks = {}
_build_results = {}
_built_secs = {}       # test id -> seconds of the bench build it ran (write_times)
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
                                   jobs=build_jobs, coverage=coverage,
                                   opt_fast=vbuild.OPT_FAST_RUNNER, one_file=True)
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
            tb = time.time()
            cpu0 = _cpu.get(t["id"], 0.0)
            rc = run(cmd, ROOT, log, timeout, cpu_of=t["id"])
            _built_secs[t["id"]] = time.time() - tb
            add_cpu(_built_cpu, t["id"], _cpu.get(t["id"], 0.0) - cpu0)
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
            build_timeout=None, build_env=None):
    """One test, never raising: an error of the runner itself (a full disk, say) is
    that test's failure, reported with the others. build_env: the compile jobs of the
    bench builds of a Python driver (LSN_BUILD_JOBS), None for the driver's default."""
    t0 = time.time()
    try:
        return _run_one(t, build_root, build_jobs, timeout, coverage, driver_timeout,
                        build_timeout or vbuild.BUILD_TIMEOUT, build_env)
    except Exception as e:  # noqa: BLE001  (any runner error fails the test, loudly)
        return t, False, f"runner error: {type(e).__name__}: {e}", time.time() - t0


def _run_one(t, build_root, build_jobs, timeout, coverage, driver_timeout, build_timeout,
             build_env=None):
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
        env = dict(os.environ)
        if coverage:
            env[vbuild.COVERAGE_ENV] = bdir
        if build_env:
            env[vbuild.JOBS_ENV] = str(build_env)
        rc = run(cmd, ROOT, log, driver_timeout or timeout, env=env, cpu_of=t["id"])
        with open(log, errors="replace") as fh:
            built = BUILT_RX.findall(fh.read())
        if built:
            _built_secs[t["id"]] = sum(float(w) for w, _ in built)
            add_cpu(_built_cpu, t["id"], sum(float(c) for _, c in built if c))
        ok = rc == 0
        why = "time-out" if rc == "timeout" else f"exit {rc}"
        return t, ok, "" if ok else f"{why} (log {os.path.relpath(log, ROOT)})", time.time() - t0
    sim, blog = build_sim(t, build_root, build_jobs, build_timeout, coverage)
    if sim is None:
        return t, False, f"build failed (log {os.path.relpath(blog, ROOT)})", time.time() - t0
    cov = [f"+verilator+coverage+file+{os.path.join(bdir, 'coverage.dat')}"] if coverage else []
    rc = run([sim, "+verilator+seed+1", "+verilator+rand+reset+2",
              f"+build_dir={bdir}"] + cov + t["plus"], ROOT, log, timeout, cpu_of=t["id"])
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


def is_top(t):
    return t["top"] == "python" and bool(t["files"]) and t["files"][0].endswith("run_top.py")


def bench_family(t):
    """Tests that build the same bench: a Verilator test's build key; for a Python driver
    its script and configuration (each driver builds one bench per configuration, or a
    few, locked and stamped by dv/lib/vbuild.py), the top-level driver's unit-checker
    option apart."""
    if t["top"] != "python":
        return ("bench",) + build_key(t)
    return ("driver", t["cfg"], t["files"][0], "--no-unit-sva" in t["plus"])


def read_times(path):
    """({test id: seconds}, {test id: seconds of a bench build among them}) of an earlier
    run: a coverage manifest (JSON) or a table of 'id seconds [build seconds]' lines ('#'
    comments), as write_times writes it."""
    if not path or not os.path.exists(path):
        return {}, {}
    with open(path) as fh:
        text = fh.read()
    if text.lstrip().startswith("{"):
        rows = json.loads(text).get("tests", [])
        return ({r["id"]: float(r["seconds"]) for r in rows},
                {r["id"]: float(r["build_seconds"]) for r in rows if r.get("build_seconds")})
    times, builds = {}, {}
    for ln in text.splitlines():
        w = ln.split("#", 1)[0].split()
        if not w:
            continue
        try:
            if len(w) not in (2, 3, 5):
                raise ValueError
            times[w[0]] = float(w[1])
            if len(w) >= 3 and float(w[2]) > 0:
                builds[w[0]] = float(w[2])
            [float(x) for x in w[3:]]  # CPU seconds: checked, not used for the order
        except ValueError:
            sys.exit(f"{path}: unparsed line: {ln}")
    return times, builds


def plan(tests, times, builds=None, rank=None):
    """Start order and the opener of every bench family. A test's expected run is its
    seconds in the table less the bench build among them; a test the table does not
    name gets the median run of its family's timed tests. A family's build is the longest
    build the table records for its tests (a table without build seconds leaves it in the
    time of the test that opened the family in that run); a family without a timed test
    gets NEW_BUILD_SECS and NEW_RUN_SECS. The opener (the test that builds the bench) is
    the family's timed test of least expected run, or its first in manifest order; the
    family's other tests wait until it has finished, so that no worker sits on a build
    lock. Tests start by the longest path of work they begin, longest first: an
    opener's is its family's build, its own run and the longest run of the family's other
    tests (they follow it), any other test's its own run; ties in manifest order. rank
    (--order) puts the tests it names first, in its order."""
    builds = builds or {}
    fams = {}
    for i, t in enumerate(tests):
        t["_pos"] = i
        fams.setdefault(bench_family(t), []).append(t)

    def timed_run(t):
        if t["id"] not in times:
            return None
        return max(0.0, times[t["id"]] - builds.get(t["id"], 0.0))

    runs, build_of, openers = {}, {}, {}
    for fam, members in fams.items():
        top = is_top(members[0])
        known = sorted(r for r in (timed_run(t) for t in members) if r is not None)
        if known:
            median = known[len(known) // 2]
            build_of[fam] = max(builds.get(t["id"], 0.0) for t in members)
        else:
            median = NEW_RUN_SECS[top]
            build_of[fam] = NEW_BUILD_SECS[top]
        for t in members:
            r = timed_run(t)
            runs[t["id"]] = median if r is None else r
        timed = [t for t in members if timed_run(t) is not None]
        first = min(timed, key=lambda t: (runs[t["id"]], t["_pos"])) if timed else members[0]
        openers[fam] = first["id"]

    def path_secs(t):
        fam = bench_family(t)
        if openers[fam] != t["id"]:
            return runs[t["id"]]
        rest = [runs[x["id"]] for x in fams[fam] if x is not t]
        return build_of[fam] + runs[t["id"]] + max(rest, default=0.0)

    def key(t):
        r = rank.get(t["id"], len(rank)) if rank else 0
        return (r, -path_secs(t), t["_pos"])

    return sorted(tests, key=key), openers


def opener_slots(t, jobs):
    """Job slots of a family's opener (see run_all)."""
    return min(jobs, TOP_BUILD_SLOTS if is_top(t) else UNIT_BUILD_SLOTS)


def run_all(tests, openers, args, on_result):
    """Run the tests in the given order on args.jobs job slots. A test takes one slot; an
    opener takes up to opener_slots() of the free slots, and its bench build compiles that
    many files at a time (a Python driver's builds get the count through LSN_BUILD_JOBS).
    A family's other tests start once its opener has passed; when it fails, the family's
    next test in order opens it again. An opener's time limit adds the build time limit
    to the driver's (--opener-extra). The first test in order that may start starts as
    soon as a slot is free."""
    cv = threading.Condition()
    state = dict(free=args.jobs, running=0)
    done_fams = set()
    pending = list(tests)
    drv_timeout = max(args.driver_timeout, args.timeout)

    def work(t, slots, opener):
        # compile jobs of a build: its slots; a single-job run (dv/mutants/run.py starts
        # many) compiles four at a time, as each of its builds is the run's only work
        cjobs = slots if args.jobs > 1 else 4
        # an opener's Python driver builds the bench first: its limit adds the build's
        extra = args.build_timeout if args.opener_extra is None else args.opener_extra
        limit = drv_timeout + (extra if opener else 0)
        res = run_one(t, args.build, cjobs, args.timeout, args.coverage, limit,
                      args.build_timeout, build_env=cjobs if opener else None)
        with cv:
            try:
                on_result(res)
            finally:
                state["free"] += slots
                state["running"] -= 1
                if opener:
                    # a failed opener may have left no bench: the family's next test opens
                    # it again (with the slots and the build's time), the others still wait
                    fam = bench_family(t)
                    nxt = None if res[1] else next(
                        (x for x in pending if bench_family(x) == fam), None)
                    if nxt is None:
                        done_fams.add(fam)
                    else:
                        openers[fam] = nxt["id"]
                cv.notify_all()

    with cv:
        while pending or state["running"]:
            start = None
            for t in pending:
                fam = bench_family(t)
                opener = openers[fam] == t["id"]
                if not opener and fam not in done_fams:
                    continue
                if state["free"] >= 1:
                    slots = min(opener_slots(t, args.jobs), state["free"]) if opener else 1
                    start = (t, slots, opener)
                break
            if start is None:
                cv.wait()
                continue
            t, slots, opener = start
            pending.remove(t)
            state["free"] -= slots
            state["running"] += 1
            threading.Thread(target=work, args=start, daemon=True).start()


def write_times(build_root, results, jobs):
    """<build>/test_times.txt: each test's seconds in this run, the --times table of a
    later run (dv/test_times.txt is such a file of a full run, committed), with the CPU
    seconds (user + sys) of the test and of the bench build among them."""
    path = os.path.join(build_root, "test_times.txt")
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, text=True,
                            stdout=subprocess.PIPE, stderr=subprocess.DEVNULL).stdout.strip()
    with open(path + ".tmp", "w") as fh:
        fh.write("# Generated by dv/run_tests.py (<build>/test_times.txt): seconds of each test "
                 f"in a run of commit {commit or 'unknown'}\n# with {jobs} jobs on "
                 f"{vbuild.cpus()} cores, and the seconds of a bench build among them; read by "
                 "dv/run_tests.py --times\n# for the start order only. Columns: test, seconds, "
                 "build seconds, CPU seconds (user + sys),\n# build CPU seconds.\n")
        for t, _, _, secs in sorted(results, key=lambda r: r[0]["id"]):
            fh.write(f"{t['id']} {secs:.1f} {_built_secs.get(t['id'], 0.0):.1f} "
                     f"{_cpu.get(t['id'], 0.0):.1f} {_built_cpu.get(t['id'], 0.0):.1f}\n")
    os.replace(path + ".tmp", path)


def cpu_summary(results, wall, jobs):
    """One line of CPU seconds (user + sys of every command, bench builds apart): what a
    machine of N cores must absorb, about CPU / N seconds of wall time when every core is
    kept busy."""
    ids = [t["id"] for t, _, _, _ in results]
    cpu = sum(_cpu.get(i, 0.0) for i in ids)
    bld = sum(_built_cpu.get(i, 0.0) for i in ids)
    top = sum(_cpu.get(t["id"], 0.0) for t, _, _, _ in results if is_top(t))
    print(f"CPU seconds: {cpu:.0f} (bench builds {bld:.0f}, the rest {cpu - bld:.0f}; "
          f"top-level tests {top:.0f}) in {wall:.0f} s with {jobs} jobs on {vbuild.cpus()} "
          f"cores; {cpu / 2:.0f} s of CPU per core on two cores", flush=True)


def write_manifest(build_root, results, secs, tree, complete):
    """<build>/coverage_manifest.json: the tree's fingerprint, whether every registered
    test ran, and each test's verdict, seconds and coverage files."""
    rows = []
    for t, ok, tag, tsecs in sorted(results, key=lambda r: r[0]["id"]):
        bdir = os.path.join(build_root, t["id"].replace("@", "_"))
        rows.append(dict(id=t["id"], name=t["name"], cfg=t["cfg"], top=t["top"], src=t["src"],
                         verdict=tag, seconds=round(tsecs, 1),
                         build_seconds=round(_built_secs.get(t["id"], 0.0), 1),
                         cpu_seconds=round(_cpu.get(t["id"], 0.0), 1),
                         build_cpu_seconds=round(_built_cpu.get(t["id"], 0.0), 1),
                         data=coverage_files(bdir)))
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
                    help="seconds for a Python test; the opener of a bench family, which "
                    "builds the bench first, gets --build-timeout more (the top-level bench "
                    "build has taken over an hour on two cores of a loaded machine)")
    ap.add_argument("--opener-extra", type=int, default=None,
                    help="seconds added to the driver limit of a family's opener (default: "
                    "--build-timeout; dv/mutants/run.py gives 0, its limits cover the build)")
    ap.add_argument("--order", default="",
                    help="file of test ids, one a line: these start first, in that order")
    ap.add_argument("--times", default=DEFAULT_TIMES,
                    help="expected seconds per test for the start order: a coverage manifest "
                    "of an earlier run or a table of 'id seconds [build seconds]' lines "
                    "(default: dv/test_times.txt, a run's <build>/test_times.txt committed; "
                    "a missing file leaves every family to the fixed estimates)")
    ap.add_argument("--list", action="store_true")
    ap.add_argument("--coverage", action="store_true",
                    help="build with Verilator line and user coverage, keep each test's data")
    args = ap.parse_args()

    for tool in ("verilator",):
        if shutil.which(tool) is None:
            sys.exit(f"required tool not found: {tool}")
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)
    tests = parse_manifests(args.filter)
    if args.list:
        for t in tests:
            print(t["id"], t["src"])
        return 0
    known = known_issues()
    # the Python drivers' bench builds (dv/lib/vbuild.py) take the same limit
    os.environ["LSN_BUILD_TIMEOUT"] = str(args.build_timeout)
    rank = None
    if args.order:
        with open(args.order) as fh:
            rank = {ln.strip(): i for i, ln in enumerate(fh) if ln.strip()}
    os.makedirs(args.build, exist_ok=True)
    manifest = os.path.join(args.build, "coverage_manifest.json")
    times, builds = read_times(args.times)
    order, openers = plan(tests, times, builds, rank)
    if args.coverage and os.path.exists(manifest):
        os.remove(manifest)  # a run that stops early leaves no manifest of an older run
    results = []
    tree = vbuild.tree_fingerprint() if args.coverage else None
    t_start = time.time()
    disk = shutil.disk_usage(args.build)
    print(f"{len(tests)} tests, {args.jobs} at a time; {len(openers)} benches; "
          f"{sum(1 for t in tests if t['id'] in times)} expected times from "
          f"{os.path.relpath(args.times, ROOT) if times else 'no earlier run'}; "
          f"{disk.free / 2**30:.1f} GiB free in {args.build}", flush=True)

    def on_result(res):
        t, ok, why, secs = res
        tag = "PASS" if ok else ("KNOWN" if (t["id"] in known or t["name"] in known)
                                 else "FAIL")
        print(f"{tag:5} {t['id']:48} {secs:7.1f} s  {why}", flush=True)
        results.append((t, ok, tag, secs))

    run_all(order, openers, args, on_result)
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
    write_times(args.build, results, args.jobs)
    cpu_summary(results, time.time() - t_start, args.jobs)
    print(f"{n_pass} passed, {n_fail} failed")
    unexpected = n_fail - n_known
    return 1 if (unexpected or not results) else 0


if __name__ == "__main__":
    sys.exit(main())
