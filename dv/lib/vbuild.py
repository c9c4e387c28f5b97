"""Verilator build and run for the Python test drivers.

build() compiles a bench with the Verilator command of dv/run_tests.py
(build_sim): --binary --timing --assert, -Wno-fatal with user errors fatal,
-O1, the model's C++ in OUTPUT_GROUPS files compiled LSN_BUILD_JOBS (default
BUILD_JOBS) at a time, its fast path with OPT_FAST (the runner's own Verilator tests:
OPT_FAST_RUNNER, and their model in one file, ONE_FILE_ARGS), the configuration define,
rtl/include/lsn_config.vh and rtl/common/common.f, then the given files (.f
lists with -f) and arguments.
The binary is built once per (configuration, top, files, arguments) in
<test build folder>/../_bin/<top>_<cfg>_<key>, so every test of a run that
compiles the same bench shares it. A file lock serializes parallel tests on
one folder; a build prints "bench built in <seconds> s (<seconds> CPU s)" (the runner's
times table counts it apart from the test's run; the CPU seconds are the user and system
time of the Verilator and compiler processes, children_cpu()); a stamp (hash of the
command, the Verilator version and the contents of every source: the named files, the
.f lists and the files they name, and the HDL files of the -I folders and of the working
folder, where Verilator looks for `include files) makes a changed source rebuild the
binary.

run() starts a binary from the repository root with the runner's seed
plusargs (+verilator+seed+<seed>, +verilator+rand+reset+2) and a time-out.
verdict() is the pass rule of a run: exit 0 and none of "TEST FAILED",
"Assertion failed", "%Error", "%Fatal" in the output; with need_pass, also a
line starting with "TEST PASSED". bench_test() does all three for a driver
whose test is one run of one bench.

tree_fingerprint() is a hash of the sources a test can read (rtl/, dv/, tests/, sw/
and the known-issues list; not the mutation-testing files, the coverage report and its
exclusions, which only read the results, nor the times table, which only orders the
tests): dv/run_tests.py writes it into its coverage manifest, and dv/coverage_report.py
and dv/mutants/run.py use that manifest only when it matches the tree they judge.
cpus() is the number of cores this process may run on (nproc).

Coverage: when the environment variable LSN_COVERAGE names a folder (set by
dv/run_tests.py --coverage to the test's own folder), build() adds
COVERAGE_ARGS (Verilator line coverage, which also marks each branch arm, and
user coverage: covergroups and cover properties) to the command, so the stamp
of a coverage bench differs from that of a plain one, and run() passes
+verilator+coverage+file+<folder>/coverage_<pid>_<n>.dat. A run that exits 0
without writing that file is a failure (exit "no coverage data"). Without
LSN_COVERAGE nothing changes.
"""
import fcntl
import hashlib
import itertools
import os
import re
import resource
import shutil
import subprocess
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CFG_DEFINE = {"fc": "LSN_CFG_FRONT_CAMERA", "dm": "LSN_CFG_DRIVER_MONITOR"}
BUILD_JOBS = 2
# compile jobs of a build when the runner gives its slot count (dv/run_tests.py)
JOBS_ENV = "LSN_BUILD_JOBS"
# the model's C++ in this many files: fixed, as Verilator's default follows the job
# count, so that a bench's generated files do not depend on the jobs it was built with
# (ccache then serves a bench built again with other jobs, a mutant's unchanged files)
OUTPUT_GROUPS = 2
# C++ optimization of the model's fast-path code (Verilator's OPT_FAST, by default -Os): a
# unit bench's runs take well under a second each, its -Os compile most of its build time.
# The benches of dv/run_tests.py's own Verilator tests (OPT_FAST_RUNNER) run for about a
# second per family against a build of a minute or more: -O0 (tb_rdma, front-camera:
# compile 156 -> 90 CPU s, its 14 runs 3.1 -> 15.2 CPU s, each run's coverage data byte
# for byte the same). The drivers' benches, some of which run for minutes, keep -O1.
OPT_FAST = "-O1"
OPT_FAST_RUNNER = "-O0"
# The runner's own benches (fast path at -O0, so their slow path's -O0 too) have their model
# in one file, Verilator's <prefix>__ALL.cpp (no output split): one compile at -O0 instead
# of the split files, each taking the headers, and the two precompiled headers (fast and
# slow) that only the split build makes. tb_rdma, driver-monitor, coverage on, no ccache:
# 115.3 -> 84.6 CPU s of build (the model's files 88 -> 57 s; the runtime library's 27 s,
# which ccache serves in CI, alike), its stream and restream runs 2.08 / 0.57 against
# 1.60 / 0.62 CPU s, each run's coverage data and output byte for byte the same. The 41
# driver-monitor tests of tb_bnd_grp, tb_safety, tb_seq and tb_wdma (dv/run_tests.py -j 2
# --coverage, no ccache): builds 229.8 -> 157.7 CPU s, runs 30 -> 31 CPU s, all 41
# coverage files byte for byte the same. The
# drivers' benches keep OUTPUT_GROUPS files: with their fast path at -O1 the one file
# compiles its slow path at -O1 too (tb_pre, driver-monitor: 121.6 against 119.0 CPU s,
# no gain).
ONE_FILE_ARGS = ["--output-split", "0"]
# a bench build's time limit: generous, as a build on a machine loaded by other jobs has
# taken over 15 minutes (LSN_BUILD_TIMEOUT overrides; dv/run_tests.py --build-timeout sets it)
BUILD_TIMEOUT = int(os.environ.get("LSN_BUILD_TIMEOUT", "3600"))
HDL_EXT = (".v", ".sv", ".vh", ".svh")
FAIL_MARKS = ("TEST FAILED", "Assertion failed", "%Error", "%Fatal")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_ENV = "LSN_COVERAGE"
_cov_count = itertools.count()
_cov_lock = threading.Lock()


FINGERPRINT_DIRS = ("rtl", "dv", "tests", "sw")
FINGERPRINT_FILES = ("doc/known_issues.rst",)
# read after the tests only (the mutation table, the coverage report and its exclusions),
# or read for the start order only (the runner's times table)
FINGERPRINT_SKIP = ("dv/mutants", "dv/coverage_report.py", "dv/coverage_waivers.txt",
                    "dv/test_times.txt")


def children_cpu():
    """User + system seconds of this process's waited-for child processes so far: the
    difference across a build is its CPU time (the drivers build one bench at a time)."""
    ru = resource.getrusage(resource.RUSAGE_CHILDREN)
    return ru.ru_utime + ru.ru_stime


def cpus():
    """Cores this process may use: the affinity mask (what nproc prints), not the host's."""
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except (AttributeError, OSError):
        return max(1, os.cpu_count() or 1)


def tree_fingerprint(root=ROOT):
    """sha256 over the path and contents of every source file of the tree (see the module
    text); caches and compiled Python are left out."""
    h = hashlib.sha256()
    paths = [os.path.join(root, f) for f in FINGERPRINT_FILES]
    for d in FINGERPRINT_DIRS:
        for dirpath, dirnames, names in os.walk(os.path.join(root, d)):
            dirnames[:] = sorted(n for n in dirnames if n != "__pycache__" and
                                 os.path.relpath(os.path.join(dirpath, n), root)
                                 not in FINGERPRINT_SKIP)
            paths += [os.path.join(dirpath, n) for n in names if not n.endswith(".pyc") and
                      os.path.relpath(os.path.join(dirpath, n), root) not in FINGERPRINT_SKIP]
    for p in sorted(paths):
        h.update(os.path.relpath(p, root).encode() + b"\0")
        try:
            with open(p, "rb") as fh:
                h.update(fh.read())
        except OSError:
            h.update(b"<missing>")
        h.update(b"\0")
    return h.hexdigest()


def coverage_dir():
    """The folder coverage data goes to, or None when coverage is off."""
    return os.environ.get(COVERAGE_ENV) or None


def build_jobs(default=BUILD_JOBS):
    """Compile jobs of a bench build: LSN_BUILD_JOBS when the runner sets it."""
    v = os.environ.get(JOBS_ENV, "")
    return int(v) if v.isdigit() and int(v) > 0 else default


def verilator_cmd(cfg, top, files, vargs, mdir, jobs=None, coverage=None, opt_fast=OPT_FAST,
                  one_file=False):
    """The runner's Verilator command for one bench, output binary <mdir>/sim. jobs None
    follows LSN_BUILD_JOBS (default BUILD_JOBS); coverage None follows LSN_COVERAGE; True
    or False adds COVERAGE_ARGS or not; opt_fast: the fast path's C++ optimization;
    one_file: the model's C++ in one file (ONE_FILE_ARGS) instead of OUTPUT_GROUPS."""
    if jobs is None:
        jobs = build_jobs()
    split = ONE_FILE_ARGS if one_file else ["--output-groups", str(OUTPUT_GROUPS)]
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
           "-Werror-USERERROR", "-Werror-USERFATAL", "-O1",
           "-j", str(jobs)] + split + ["--Mdir", mdir,
           "-Irtl/include", "+define+" + CFG_DEFINE[cfg],
           "rtl/include/lsn_config.vh", "-f", "rtl/common/common.f"]
    for f in files:
        cmd += ["-f", f] if f.endswith(".f") else [f]
    if coverage is None:
        coverage = coverage_dir() is not None
    cov = COVERAGE_ARGS if coverage else []
    return cmd + list(vargs) + cov + ["-MAKEFLAGS", "OPT_FAST=" + opt_fast,
                                      "--top-module", top, "-o", "sim"]


def prune(mdir, keep=("sim",)):
    """Delete what a finished build leaves in <mdir> but the binary: the generated C++,
    the objects and the precompiled headers (about 150 MB a bench, 300 MB for the
    top-level bench, against about 1 MB of binary). A run of the whole suite would
    otherwise fill the disk. LSN_KEEP_OBJ=1 keeps them for debugging."""
    if os.environ.get("LSN_KEEP_OBJ") == "1" or not os.path.isdir(mdir):
        return
    for n in os.listdir(mdir):
        if n in keep:
            continue
        path = os.path.join(mdir, n)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path, ignore_errors=True)
        else:
            try:
                os.remove(path)
            except OSError:
                pass


def _list_entries(flist, seen):
    """Source paths named by a .f list (nested -f lists followed), the list included."""
    if flist in seen:
        return []
    seen.add(flist)
    out = [flist]
    with open(os.path.join(ROOT, flist)) as fh:
        words = []
        for ln in fh:
            ln = ln.split("//", 1)[0].strip()
            if ln and not ln.startswith("#"):
                words += ln.split()
    i = 0
    while i < len(words):
        w = words[i]
        if w in ("-f", "-F") and i + 1 < len(words):
            out += _list_entries(words[i + 1], seen)
            i += 2
            continue
        if not w.startswith(("-", "+")):
            out.append(w)
        i += 1
    return out


def _sources(cmd):
    """Every file the command may read: the named files, the .f lists and the files
    they name, and the HDL files of the include folders."""
    files, dirs, seen = [], [], set()
    i = 0
    while i < len(cmd):
        w = cmd[i]
        if w in ("-f", "-F"):
            files += _list_entries(cmd[i + 1], seen)
            i += 2
            continue
        if w.startswith("-I"):
            dirs.append(w[2:])
        elif w.endswith(HDL_EXT) and not w.startswith(("-", "+")):
            files.append(w)
        i += 1
    # Verilator looks for `include files in the -I folders and the working folder only
    dirs.append(".")
    for d in sorted(set(dirs)):
        full = os.path.join(ROOT, d)
        if os.path.isdir(full):
            files += [os.path.join(d, n) for n in sorted(os.listdir(full))
                      if n.endswith(HDL_EXT) and os.path.isfile(os.path.join(full, n))]
    return sorted(set(files))


def stamp_words(cmd):
    """The command without its job count (-j N), which does not change the binary: a bench
    built with more jobs by one test serves the others."""
    out, skip = [], False
    for w in cmd:
        if skip:
            skip = False
        elif w == "-j":
            skip = True
        else:
            out.append(w)
    return out


def source_stamp(cmd):
    """Hash of the command (but its job count), the Verilator version and every source it
    may read."""
    h = hashlib.sha256("\0".join(stamp_words(cmd)).encode())
    try:
        ver = subprocess.run(["verilator", "--version"], stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True).stdout
    except OSError as e:
        raise RuntimeError(f"verilator not runnable: {e}") from e
    h.update(ver.encode())
    for s in _sources(cmd):
        h.update(b"\0" + s.encode() + b"\0")
        try:
            with open(os.path.join(ROOT, s), "rb") as fh:
                h.update(fh.read())
        except OSError as e:
            raise RuntimeError(f"missing source {s}: {e}") from e
    return h.hexdigest()


def bin_dir(cfg, top, files, vargs, build_dir):
    """Shared folder of a bench: _bin beside the test's own build folder."""
    key = repr((cfg, top, tuple(files), tuple(vargs)))
    digest = hashlib.sha1(key.encode()).hexdigest()[:12]
    root = os.path.join(os.path.dirname(os.path.abspath(build_dir)), "_bin")
    return os.path.join(root, f"{top}_{cfg}_{digest}")


def build(cfg, build_dir, top, files, vargs=(), timeout=BUILD_TIMEOUT):
    """Build (or reuse) the bench; return the binary path, or None when it cannot be
    built (the reason and the tail of the build log are printed)."""
    sdir = bin_dir(cfg, top, files, vargs, build_dir)
    sim = os.path.join(sdir, "obj", "sim")
    blog = os.path.join(sdir, "build.log")
    cmd = verilator_cmd(cfg, top, files, vargs, os.path.join(sdir, "obj"))
    os.makedirs(sdir, exist_ok=True)
    with open(os.path.join(sdir, "lock"), "w") as lk:
        fcntl.flock(lk, fcntl.LOCK_EX)
        try:
            stamp = source_stamp(cmd)
        except RuntimeError as e:
            print(f"bench build failed: {e}", flush=True)
            return None
        sp = os.path.join(sdir, "stamp")
        if os.path.exists(sim) and os.path.exists(sp):
            with open(sp) as fh:
                if fh.read() == stamp:
                    print(f"bench up to date: {sim}", flush=True)
                    return sim
        if os.path.exists(sp):
            os.remove(sp)
        print("$ " + " ".join(cmd), flush=True)
        t0 = time.time()
        c0 = children_cpu()
        with open(blog, "w") as log:
            log.write("$ " + " ".join(cmd) + "\n")
            log.flush()
            try:
                rc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                rc = "timeout"
            except OSError as e:
                rc = f"not started ({e})"
        if rc != 0 or not os.path.exists(sim):
            prune(os.path.dirname(sim), keep=())
            with open(blog, errors="replace") as log:
                print(log.read()[-6000:], flush=True)
            print(f"bench build failed: exit {rc} (log {blog})", flush=True)
            return None
        prune(os.path.dirname(sim))
        with open(sp, "w") as fh:
            fh.write(stamp)
        # read by dv/run_tests.py for its times table (BUILT_RX)
        print(f"bench built in {time.time() - t0:.1f} s ({children_cpu() - c0:.1f} CPU s): "
              f"{sim}", flush=True)
    return sim


def run(sim, plusargs, seed=1, timeout=800, log=None):
    """Run the bench from the repository root; return (exit code or "timeout", output).
    With log, the command and its output are appended to that file."""
    cmd = [sim, f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + list(plusargs)
    cdir, cfile = coverage_dir(), None
    if cdir:
        with _cov_lock:
            n = next(_cov_count)
        cfile = os.path.join(os.path.abspath(cdir), f"coverage_{os.getpid()}_{n}.dat")
        cmd.append(f"+verilator+coverage+file+{cfile}")
    print("$ " + " ".join(cmd), flush=True)
    try:
        p = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           timeout=timeout, stdin=subprocess.DEVNULL)
        rc, out = p.returncode, p.stdout.decode(errors="replace")
    except subprocess.TimeoutExpired as e:
        rc = "timeout"
        out = (e.stdout or b"").decode(errors="replace")
        out += f"\nsimulation time-out after {timeout} s\n"
    except OSError as e:
        rc, out = f"not started ({e})", ""
    if cfile and rc == 0 and not os.path.exists(cfile):
        rc = "no coverage data"
        out += f"\n%Error: coverage data not written: {cfile}\n"
    if log:
        with open(log, "a") as fh:
            fh.write("$ " + " ".join(cmd) + "\n" + out + "\n")
    return rc, out


def verdict(rc, out, need_pass=False):
    """True when the run ended cleanly (see the module text)."""
    if rc != 0 or any(m in out for m in FAIL_MARKS):
        return False
    return not need_pass or re.search(r"^TEST PASSED\b", out, re.M) is not None


def bench_test(name, cfg, build_dir, top, files, plusargs, vargs=(), seed=1, timeout=800):
    """Build, run and judge one bench run of test name (the run needs a TEST PASSED
    line); the output and the reason of a failure are printed. Returns (ok, output)."""
    sim = build(cfg, build_dir, top, files, vargs)
    if sim is None:
        print(f"TEST FAILED {name}: bench build failed", flush=True)
        return False, ""
    rc, out = run(sim, plusargs, seed=seed, timeout=timeout)
    print(out, flush=True)
    ok = verdict(rc, out, need_pass=True)
    if not ok and "TEST FAILED" not in out:
        print(f"TEST FAILED {name}: exit {rc}, no TEST PASSED line or a simulator error",
              flush=True)
    return ok, out
