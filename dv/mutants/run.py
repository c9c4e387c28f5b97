#!/usr/bin/env python3
"""Run the mutation-testing table (dv/mutants/mutants.tsv, drawn by draw.py).

The unmutated tree. No failure of a test that fails there counts as a kill. The
verdicts, times and coverage data come from the coverage manifest of a
dv/run_tests.py --coverage run (--baseline, by default build/test/coverage_manifest.json,
which make test writes) when its fingerprint of the sources matches this tree and it
holds every test the table names; a test that fails there and is not a known issue
fails the run, and a failing test is not run on the mutants. Without such a manifest
(or with --lazy-baseline) an unmutated copy in <build>/base/tree runs a test only when
it fails on a mutant, once per test: the failure is a kill only when the test passes
there; a test that also fails there is dropped from every mutant, and fails the run
unless it is a known issue. (A survivor passed every test, so it needs no unmutated
verdict.)

Each mutant: the repository is copied with rsync (without build/ and .git/) to
<build>/<id>/tree; the mutant's original line is looked up by its exact
whitespace-stripped text in its file (an error unless found exactly once, so a
line that changed since the draw is reported, never tested by its number) and
replaced, keeping the indentation. Its tests are those of the row (manifests, each
optionally narrowed to a name prefix, both configurations as the manifests say),
ordered so that the likeliest killers come first: the tests whose unmutated run
executed the mutated line (a line or branch point of it hit in their coverage
data), then those that executed any point of the file, then the rest, each group
by its unmutated run time; the test that killed the mutant in an earlier run
(--killers, default dv/mutants/killers.txt, which --update-killers writes: a
generated file, committed with this script) goes before them all. The first test
that fails by a check ends the mutant: its other tests are stopped or not started.

Scheduling: -j workers (default: the cores this process may use) share one queue of
(mutant, test) runs, each a dv/run_tests.py -k '^<test>$' -j 1 --coverage in the
mutant's copy, with builds in <build>/<id>/build. The benches are built as make test
builds them (the same command, coverage instrumentation included), so that the
unmutated verdicts are of the same binaries but for the mutated line, and ccache
(OBJCACHE, as bash .ci/run sets it) serves every unchanged file of a mutant's bench
from make test's builds. A mutant's tests share its bench builds
(the runner's and dv/lib/vbuild.py's file lock and stamp). A worker starts a
mutant's next test beside one already running only when no other mutant is
waiting to start, so at first every worker builds and runs a different mutant.
Time limits per test: a Python driver, which builds its benches inside its run, the
larger of --min-timeout (1,800 s: a bench build on a loaded machine must fit) and four
times its unmutated time; a Verilator test, whose build has the runner's own build
limit, the larger of --min-run-timeout (300 s; a unit simulation takes seconds) and
ten times its unmutated time, for the simulation only. A test that runs out of time is
neither a kill nor a pass: the mutant's other tests go on, and a mutant that no test
kills and that has a timed-out test is TIMEOUT, which fails the run (a check that
cannot decide fails). A bench is to end a hang of its DUT itself, by a check of a
latency its unit page gives (the tracker bench does), so that the runner's time limit
decides no test.

Results: KILLED (a test that passed on the unmutated tree failed by a failing check,
not by a time-out; its name is given), SURVIVED (every test passed), TIMEOUT (no
test killed it, and at least one ran out of time: undecided), ERROR (the line was
not found exactly once, no test was selected, or a bench did not build: a build
error is never a kill).
A survivor listed in dv/mutants/survivors.tsv is reported EQUIVALENT when eqy
proves it equal to the original in both configurations in this run
(dv/mutants/equiv.py; otherwise it stays SURVIVED) or WAIVED (at most two, each
with a reason). The table <build>/results.tsv, the killers table <build>/killers.txt and a summary
are written; the exit code is non-zero when a mutant is TIMEOUT, when one is in
ERROR or SURVIVED and the known-issues list has no line ``mutant: <id>`` for it,
when more than two are waived, or when a test fails on the unmutated tree.

--check runs no test: it reports, for each row, where its original line is in this
tree (an error unless found exactly once) and how many tests it selects, and fails
when a row does not apply; it is the check of the table after RTL lines moved.

    run.py [--build DIR] [-j N] [--only C01,D02] [--table FILE] [--baseline FILE]
           [--lazy-baseline] [--killers FILE] [--update-killers]
    run.py --check [--only C01,D02] [--table FILE]
"""
import argparse
import datetime
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
import vbuild  # noqa: E402  (cpus, tree_fingerprint)

LINE = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+[\d.]+ s\s*(.*)$")
MAX_WAIVED = 2


def read_tsv(path):
    rows, header = [], None
    with open(path) as fh:
        for raw in fh:
            if raw.startswith("#") or not raw.strip():
                continue
            cells = raw.rstrip("\n").split("\t")
            if header is None:
                header = cells
                continue
            if len(cells) != len(header):
                sys.exit(f"{path}: row with {len(cells)} cells, header has {len(header)}: "
                         f"{raw.strip()}")
            rows.append(dict(zip(header, cells)))
    return rows


def test_names(tree, spec):
    """Test names of a row's tests column: 'manifest[:prefix] ...'."""
    names = []
    for item in spec.split():
        path, _, prefix = item.partition(":")
        full = os.path.join(tree, path)
        if not os.path.exists(full):
            raise RuntimeError(f"manifest not found: {path}")
        with open(full) as fh:
            for raw in fh:
                words = raw.split("#", 1)[0].split()
                if words and words[0].startswith(prefix) and words[0] not in names:
                    names.append(words[0])
    return names


def regex_of(names):
    return "^(" + "|".join(re.escape(n) for n in names) + ")@(fc|dm)$"


def copy_tree(dst):
    os.makedirs(dst, exist_ok=True)
    subprocess.run(["rsync", "-a", "--delete", "--exclude=/build/", "--exclude=/.git/",
                    ROOT + "/", dst + "/"], check=True)


def find_line(tree, row):
    """(line number, None) of the row's original line in the tree, or (None, reason)."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, f"file not found: {row['file']}"
    with open(path) as fh:
        lines = fh.read().split("\n")
    hits = [i for i, ln in enumerate(lines) if ln.strip() == row["original"]]
    if len(hits) != 1:
        return None, f"original line found {len(hits)} times in {row['file']}"
    return hits[0] + 1, None


def apply(tree, row):
    """Replace the row's original line in the copy; None or the reason it failed."""
    no, why = find_line(tree, row)
    if why:
        return why
    path = os.path.join(tree, row["file"])
    with open(path) as fh:
        lines = fh.read().split("\n")
    old = lines[no - 1]
    lines[no - 1] = old[:len(old) - len(old.lstrip())] + row["replacement"]
    if lines[no - 1] == old:
        return "replacement equals the original line"
    with open(path, "w") as fh:
        fh.write("\n".join(lines))
    return None


def build_failed(tree, why):
    if "build failed" in why:
        return True
    m = re.search(r"\(log ([^)]+)\)", why)
    if m and os.path.exists(os.path.join(tree, m.group(1))):
        with open(os.path.join(tree, m.group(1)), errors="replace") as fh:
            return "bench build failed" in fh.read()
    return False


PY_DRIVER = set()   # test ids of Python drivers (they build their benches inside their run)


def manifest_ids(tree, names):
    """Test ids (name@cfg) of the named tests, from the tree's manifests."""
    sys.path.insert(0, os.path.join(tree, "dv"))
    import run_tests  # noqa: E402
    want = set(names)
    tests = [t for t in run_tests.parse_manifests("") if t["name"] in want]
    PY_DRIVER.update(t["id"] for t in tests if t["top"] == "python")
    return [t["id"] for t in tests]


def time_limit(tid, base_seconds, args):
    """Seconds a test may run on a mutant. A Python driver builds its benches inside its
    run: the larger of --min-timeout and four times its unmutated time. A Verilator test
    is built under the runner's own build limit, so its limit is of the simulation only:
    the larger of --min-run-timeout and ten times its unmutated time (which includes the
    build when it opened its bench)."""
    if tid in PY_DRIVER:
        return int(max(args.min_timeout, 4 * base_seconds))
    return int(max(args.min_run_timeout, 10 * base_seconds))


# ---------------------------------------------------------------- the unmutated tree

def load_baseline(path, need):
    """{id: test entry} of a coverage manifest, or (None, reason) when it cannot serve."""
    if not path or not os.path.exists(path):
        return None, f"no {path}"
    with open(path) as fh:
        man = json.load(fh)
    if man.get("tree") != vbuild.tree_fingerprint():
        return None, f"{path} is of another tree"
    tests = {t["id"]: t for t in man["tests"]}
    missing = [i for i in need if i not in tests]
    if missing:
        return None, f"{path} lacks {len(missing)} of the tests (first: {missing[0]})"
    return tests, None


def hit_lines(entry, files):
    """{file: (lines of a hit point, lines of any point)} of one test's coverage data, for
    the given RTL files. A point's lines are its S field (ranges), else its line."""
    out = {f: (set(), set()) for f in files}
    rx = re.compile(r"\x01(\w+)\x02([^\x01']*)")
    for dat in entry.get("data", []):
        try:
            fh = open(dat, errors="replace")
        except OSError:
            continue
        with fh:
            for line in fh:
                # the point's file field, looked up directly (most points are of other files)
                i = line.find("\x01f\x02")
                if i < 0:
                    continue
                j = line.find("\x01", i + 3)
                f = line[i + 3:j] if j > 0 else ""
                if f not in out:
                    continue
                fields = dict(rx.findall(line))
                span = set()
                for part in (fields.get("S") or fields.get("l", "0")).split(","):
                    a, _, b = part.partition("-")
                    if a.isdigit():
                        span |= set(range(int(a), int(b or a) + 1))
                hit, anyp = out[f]
                anyp |= span
                if not line.rstrip().endswith(" 0"):
                    hit |= span
    return out


# ---------------------------------------------------------------- mutants

class Mutant:
    def __init__(self, row):
        self.row = row
        self.id = row["id"]
        self.wdir = None
        self.tree = None
        self.lineno = None
        self.pending = []      # test ids not started
        self.inflight = {}     # test id -> Popen
        self.passed = 0
        self.result = None     # KILLED, SURVIVED, ERROR, ... once decided
        self.detail = ""
        self.t0 = None
        self.t1 = None
        self.order_note = ""
        self.verifying = 0     # failures being checked on the unmutated copy
        self.timeouts = []     # tests that ran out of time: neither a kill nor a pass


def read_killers(path):
    """{mutant id: (test id, commit)} of a killers table (see write_killers); a line
    without the commit (older tables) gets an empty one."""
    out = {}
    if not path or not os.path.exists(path):
        return out
    with open(path) as fh:
        for ln in fh:
            w = ln.split("#", 1)[0].split()
            if len(w) in (2, 3) and re.fullmatch(r"[CD]\d\d", w[0]) and "@" in w[1]:
                out[w[0]] = (w[1], w[2] if len(w) == 3 else "")
            elif w:
                sys.exit(f"{path}: unparsed line: {ln.strip()}")
    return out


def write_killers(path, mutants, commit, keep=None):
    """The test that killed each killed mutant, with the commit of the run, for the start
    order of a later run. keep: rows of an existing table for the mutants this run did not
    run (--update-killers); a mutant this run ran but did not kill is left out."""
    ran = {m.id for m in mutants}
    rows = {k: v for k, v in (keep or {}).items() if k not in ran}
    for m in mutants:
        if m.result == "KILLED":
            rows[m.id] = (m.detail.split()[0], commit)
    with open(path + ".tmp", "w") as fh:
        fh.write("# Generated by dv/mutants/run.py, not edited by hand: the test that killed "
                 "each mutant\n# of the mutation-testing table and the commit of that run. "
                 "dv/mutants/run.py --killers\n# reads it to start that test first (start "
                 "order only: every test of a mutant still\n# runs until one kills it). "
                 "Columns: id, test, commit.\n")
        for k in sorted(rows):
            fh.write(f"{k} {rows[k][0]} {rows[k][1]}".rstrip() + "\n")
    os.replace(path + ".tmp", path)


def prepare(m, args, base, ids_of, files_hits, killers):
    m.wdir = os.path.join(args.build, m.id)
    m.tree = os.path.join(m.wdir, "tree")
    shutil.rmtree(os.path.join(m.wdir, "logs"), ignore_errors=True)
    os.makedirs(os.path.join(m.wdir, "logs"), exist_ok=True)
    try:
        copy_tree(m.tree)
    except subprocess.CalledProcessError as e:
        m.result, m.detail = "ERROR", f"copy failed: {e}"
        return
    m.lineno, why = find_line(m.tree, m.row)
    why = why or apply(m.tree, m.row)
    if why:
        m.result, m.detail = "ERROR", why
        return
    ids = [i for i in ids_of[m.id] if i not in base or base[i]["verdict"] == "PASS"]
    if not ids:
        m.result, m.detail = "ERROR", "no test selected"
        return
    f = m.row["file"]

    first = killers.get(m.id, ("", ""))[0]
    first = first if first in ids else None
    note = f"{first} (its killer before) first, " if first else ""
    if not base:
        # manifest order: no unmutated run to order by
        m.pending = ([first] if first else []) + [i for i in ids if i != first]
        m.order_note = note + "manifest order"
        return

    def rank(i):
        hit, anyp = files_hits[i][f]
        group = 0 if m.lineno in hit else (1 if hit else 2)
        return (i != first, group, base[i].get("seconds", 0.0), i)

    m.pending = sorted(ids, key=rank)
    groups = [rank(i)[1] for i in m.pending]
    m.order_note = note + f"{groups.count(0)} tests ran the line, {groups.count(1)} the file only"


class Scheduler:
    def __init__(self, mutants, args, base, lazy):
        self.mutants = mutants
        self.args = args
        self.base = base
        self.lazy = lazy          # the unmutated copy's folder, or None
        self.cv = threading.Condition()
        self.done = []
        self.base_locks = {}
        self.verified = {}        # test id -> tag on the unmutated copy (lazy mode)

    def unmutated(self, tid):
        """Tag (PASS, FAIL, KNOWN) of a test on the unmutated copy, run once (lazy mode);
        called without the lock held."""
        with self.cv:
            lk = self.base_locks.setdefault(tid, threading.Lock())
        with lk:
            if tid in self.verified:
                return self.verified[tid]
            log = os.path.join(self.lazy, "logs", tid.replace("@", "_") + ".log")
            cmd = [sys.executable, "dv/run_tests.py", "-k", f"^{re.escape(tid)}$", "-j", "1",
                   "--coverage", "--build", os.path.join(self.lazy, "build")]
            with open(log, "w") as fh:
                subprocess.run(cmd, cwd=os.path.join(self.lazy, "tree"), stdout=fh,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
            with open(log, errors="replace") as fh:
                got = [LINE.match(ln.strip()) for ln in fh]
            v = next((x.group(1) for x in got if x and x.group(2) == tid), "FAIL")
            self.verified[tid] = v
            print(f"unmutated tree: {tid} {v}", flush=True)
            return v

    def pick(self):
        """Next (mutant, test) or None when no work is left; called with the lock held."""
        open_ = [m for m in self.mutants if m.result is None and m.pending and not m.verifying]
        if not open_:
            return None
        fresh = [m for m in open_ if not m.inflight]
        m = fresh[0] if fresh else min(open_, key=lambda x: len(x.inflight))
        return m, m.pending.pop(0)

    def finish_if_done(self, m):
        if m.result is None and not m.pending and not m.inflight and not m.verifying:
            if m.timeouts:
                m.result = "TIMEOUT"
                m.detail = (f"{', '.join(m.timeouts)} ran out of time (no kill, no pass), "
                            f"{m.passed} tests passed")
            else:
                m.result = "SURVIVED"
                m.detail = f"{m.passed} tests passed"
            m.t1 = time.time()
        if m.result is not None and not m.inflight and m not in self.done:
            self.done.append(m)
            self.cv.notify_all()
            return True
        return False

    def stop(self, m, result, detail):
        # SIGTERM: the runner then kills its bench builds and runs, which run in sessions
        # of their own and would go on beside the next mutants after a SIGKILL
        m.result, m.detail, m.t1 = result, detail, time.time()
        m.pending = []
        for p in m.inflight.values():
            try:
                os.killpg(p.pid, signal.SIGTERM)
            except OSError:
                pass

    def worker(self):
        while True:
            with self.cv:
                while True:
                    task = self.pick()
                    if task is not None:
                        break
                    if all(m.result is not None and not m.inflight for m in self.mutants):
                        return
                    self.cv.wait(5)
                m, tid = task
                m.t0 = m.t0 or time.time()
                limit = time_limit(tid, self.base.get(tid, {}).get("seconds", 0.0), self.args)
                log = os.path.join(m.wdir, "logs", tid.replace("@", "_") + ".log")
                cmd = [sys.executable, "dv/run_tests.py", "-k", f"^{re.escape(tid)}$",
                       "-j", "1", "--coverage", "--build", os.path.join(m.wdir, "build"),
                       "--timeout", str(limit), "--driver-timeout", str(limit),
                       "--opener-extra", "0"]
                fh = open(log, "w")
                fh.write("$ " + " ".join(cmd) + "\n")
                fh.flush()
                p = subprocess.Popen(cmd, cwd=m.tree, stdout=fh, stderr=subprocess.STDOUT,
                                     stdin=subprocess.DEVNULL, start_new_session=True)
                m.inflight[tid] = p
            p.wait()
            fh.close()
            with open(log, errors="replace") as lf:
                lines = [LINE.match(ln.strip()) for ln in lf]
            verdict = next((x for x in lines if x and x.group(2) == tid), None)
            with self.cv:
                del m.inflight[tid]
                if m.result is None:
                    if verdict is None:
                        self.stop(m, "ERROR", f"{tid}: no verdict from the runner (log {log})")
                    elif verdict.group(1) == "PASS":
                        m.passed += 1
                    elif build_failed(m.tree, verdict.group(3)):
                        self.stop(m, "ERROR", f"build failed: {tid} ({verdict.group(3)})")
                    elif self.lazy and tid not in self.verified:
                        m.verifying += 1
                        self.cv.release()
                        try:
                            self.unmutated(tid)
                        finally:
                            self.cv.acquire()
                            m.verifying -= 1
                        self.judge(m, tid, verdict)
                    else:
                        self.judge(m, tid, verdict)
                if self.finish_if_done(m):
                    report(m)


    def judge(self, m, tid, verdict):
        """A failure of tid on mutant m: a kill when tid passes unmutated and failed by a
        check; a time-out is recorded and the mutant's other tests go on. Called with the
        lock held."""
        if m.result is not None:
            return
        if self.lazy and self.verified.get(tid) != "PASS":
            # fails unmutated: no kill, and no other mutant runs it
            for x in self.mutants:
                if tid in x.pending:
                    x.pending.remove(tid)
            return
        if "time-out" in verdict.group(3):
            m.timeouts.append(tid)
            print(f"{m.id}: {tid} ran out of time: neither a kill nor a pass", flush=True)
            return
        after = f" ({', '.join(m.timeouts)} ran out of time before)" if m.timeouts else ""
        self.stop(m, "KILLED", tid + after)


def report(m):
    secs = (m.t1 or time.time()) - (m.t0 or m.t1 or time.time())
    print(f"{m.id:4} {m.row['class']:8} {m.row['file']:36} {m.result:10} {secs:6.0f} s  "
          f"{m.detail}", flush=True)


def check_equivalent(m, args):
    """eqy on a survivor listed as equivalent (dv/mutants/equiv.py, both configurations)."""
    log = os.path.join(m.wdir, "equiv.log")
    with open(log, "w") as fh:
        rc = subprocess.run([sys.executable, os.path.join(HERE, "equiv.py"), m.id,
                             "--table", args.table, "--build", args.build], cwd=ROOT,
                            stdout=fh, stderr=subprocess.STDOUT,
                            stdin=subprocess.DEVNULL).returncode
    return rc == 0, log


def known_mutants():
    """Mutant ids named in the known-issues list as ``mutant: <id>`` (a survivor or an
    error that may land), each with its line."""
    path = os.path.join(ROOT, "doc", "known_issues.rst")
    if not os.path.exists(path):
        sys.exit("known-issues list missing: doc/known_issues.rst")
    rx = re.compile(r"mutant:\s*(?:``)?([CD]\d\d)\b")
    known = {}
    with open(path) as fh:
        for line in fh:
            for m in rx.finditer(line):
                known[m.group(1)] = line.strip()
    return known


def check_rows(rows):
    """--check: each row's original line found exactly once in this tree, a replacement
    that differs from it, and at least one test selected; no test is run."""
    bad = 0
    for r in rows:
        no, why = find_line(ROOT, r)
        n = 0
        try:
            n = len(manifest_ids(ROOT, test_names(ROOT, r["tests"])))
        except RuntimeError as e:
            why = why or str(e)
        if not why and r["replacement"] == r["original"]:
            why = "replacement equals the original line"
        if not why and n == 0:
            why = "no test selected"
        if why:
            bad += 1
            print(f"{r['id']:4} {r['file']:36} does not apply: {why}")
        else:
            print(f"{r['id']:4} {r['file']:36} line {no:<5} found once, {n} tests")
    print(f"check: {len(rows) - bad} of {len(rows)} rows apply to this tree")
    print(f"mutants check: {'FAILED' if bad else 'PASS'}")
    return 1 if bad else 0


def git(*a):
    p = subprocess.run(["git"] + list(a), cwd=ROOT, stdout=subprocess.PIPE,
                       stderr=subprocess.DEVNULL, text=True)
    return p.stdout.strip()


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    ap.add_argument("--survivors", default=os.path.join(HERE, "survivors.tsv"))
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    ap.add_argument("--baseline", default=os.path.join(ROOT, "build", "test",
                                                       "coverage_manifest.json"),
                    help="coverage manifest of a run_tests.py --coverage run of this tree")
    ap.add_argument("-j", "--jobs", type=int, default=vbuild.cpus(),
                    help="tests run at a time, over all mutants")
    ap.add_argument("--min-timeout", type=int, default=1800,
                    help="least time limit of a Python driver (bench builds included), s")
    ap.add_argument("--min-run-timeout", type=int, default=300,
                    help="least time limit of a Verilator test's simulation (its build has "
                    "the runner's build limit), s")
    ap.add_argument("--only", default="", help="comma-separated mutant ids")
    ap.add_argument("--killers", default=os.path.join(HERE, "killers.txt"),
                    help="a killers table (dv/mutants/killers.txt, written by --update-killers "
                    "or as <build>/killers.txt by every run): each mutant's "
                    "killer starts first; a missing file leaves the coverage order")
    ap.add_argument("--lazy-baseline", action="store_true",
                    help="no manifest: run a test unmutated only when it fails on a mutant")
    ap.add_argument("--update-killers", action="store_true",
                    help="also write this run's killers into the --killers table, keeping the "
                    "rows of mutants this run did not run (a run with uncommitted changes "
                    "cannot)")
    ap.add_argument("--check", action="store_true",
                    help="run nothing: check that every row applies to this tree")
    args = ap.parse_args()
    args.build = os.path.abspath(args.build)

    rows = read_tsv(args.table)
    if args.only:
        want = set(args.only.split(","))
        rows = [r for r in rows if r["id"] in want]
        if len(rows) != len(want):
            sys.exit(f"unknown mutant id in --only {args.only}")
    if args.check:
        return check_rows(rows)
    for tool in ("rsync", "verilator"):
        if shutil.which(tool) is None:
            sys.exit(f"required tool not found: {tool}")
    listed = {r["id"]: r for r in read_tsv(args.survivors)} if os.path.exists(
        args.survivors) else {}
    for r in listed.values():
        if r["verdict"] not in ("equivalent", "waived") or not r["reason"].strip():
            sys.exit(f"{args.survivors}: {r['id']}: verdict must be equivalent or waived, "
                     "with a reason")
    if sum(1 for r in listed.values() if r["verdict"] == "waived") > MAX_WAIVED:
        sys.exit(f"{args.survivors}: more than {MAX_WAIVED} waivers")
    os.makedirs(args.build, exist_ok=True)
    commit = git("rev-parse", "--short", "HEAD") or "unknown"
    dirty = git("status", "--porcelain", "--", "rtl", "dv", "doc", "tests")
    start = datetime.datetime.now().strftime("%Y-%m-%d %H:%M")
    t_start = time.time()
    print(f"mutants: {len(rows)} from {os.path.relpath(args.table, ROOT)}, commit {commit}"
          f"{' with uncommitted changes' if dirty else ''}, {start}, {args.jobs} tests at a time",
          flush=True)

    # the tests of every row, and the unmutated tree's verdicts
    ids_of, names = {}, []
    for r in rows:
        try:
            n = test_names(ROOT, r["tests"])
        except RuntimeError as e:
            sys.exit(f"{r['id']}: {e}")
        ids_of[r["id"]] = manifest_ids(ROOT, n)
        names += [x for x in n if x not in names]
    need = sorted({i for v in ids_of.values() for i in v})
    base, why = (None, "--lazy-baseline") if args.lazy_baseline else \
        load_baseline(args.baseline, need)
    lazy = None
    if base is None:
        lazy = os.path.join(args.build, "base")
        shutil.rmtree(os.path.join(lazy, "logs"), ignore_errors=True)
        os.makedirs(os.path.join(lazy, "logs"))
        copy_tree(os.path.join(lazy, "tree"))
        base = {}
        print(f"unmutated tree: {why}; a test failing on a mutant runs once on the copy "
              f"{lazy}/tree", flush=True)
        base_fail, base_bad = [], []
    else:
        base_fail = sorted(i for i in need if base[i]["verdict"] != "PASS")
        base_bad = sorted(i for i in need if base[i]["verdict"] == "FAIL")
        print(f"unmutated tree ({args.baseline}): {len(need)} tests, {len(base_fail)} failing"
              f"{': ' + ', '.join(base_fail) if base_fail else ''}", flush=True)

    files = sorted({r["file"] for r in rows})
    files_hits = {i: hit_lines(base[i], files) for i in need} if base else {}
    mutants = [Mutant(r) for r in rows]
    killers = read_killers(args.killers)
    if killers:
        print(f"start order: each mutant's killer of an earlier run first "
              f"({os.path.relpath(args.killers, ROOT)}, {len(killers)} mutants)", flush=True)
    for m in mutants:
        prepare(m, args, base, ids_of, files_hits, killers)
    sched = Scheduler(mutants, args, base, lazy)
    with sched.cv:
        for m in mutants:
            if sched.finish_if_done(m):
                report(m)
    threads = [threading.Thread(target=sched.worker, daemon=True) for _ in range(args.jobs)]
    for t in threads:
        t.start()
    for t in threads:
        t.join()

    # survivors listed in survivors.tsv
    for m in mutants:
        entry = listed.get(m.id)
        if m.result != "SURVIVED" or not entry:
            continue
        if entry["verdict"] == "waived":
            m.result, m.detail = "WAIVED", f"{m.detail}; {entry['reason']}"
        else:
            ok, log = check_equivalent(m, args)
            if ok:
                m.result = "EQUIVALENT"
                m.detail = f"{m.detail}; eqy PASS (fc, dm); {entry['reason']}"
            else:
                m.detail = f"{m.detail}; listed as equivalent but eqy did not pass (log {log})"
        report(m)

    out = os.path.join(args.build, "results.tsv")
    with open(out, "w") as fh:
        fh.write(f"# dv/mutants/run.py results: commit {commit}"
                 f"{' with uncommitted changes' if dirty else ''}, started {start}\n")
        fh.write("id\tclass\tunit\tfile\tline now\tresult\ttests passed\tseconds\torder\tdetail\n")
        for m in sorted(mutants, key=lambda x: x.id):
            secs = (m.t1 or 0) - (m.t0 or m.t1 or 0)
            fh.write("\t".join([m.id, m.row["class"], m.row["unit"], m.row["file"],
                                str(m.lineno or "-"), m.result, str(m.passed), f"{secs:.0f}",
                                m.order_note, m.detail]) + "\n")
    write_killers(os.path.join(args.build, "killers.txt"), mutants, commit)
    if args.update_killers:
        if dirty:
            print("--update-killers: not written, the run has uncommitted changes")
            return 1
        write_killers(args.killers, mutants, commit, keep=killers)
        print(f"killers table updated: {os.path.relpath(args.killers, ROOT)}")
    counts, total = {}, {}
    for m in mutants:
        counts.setdefault(m.row["class"], {}).setdefault(m.result, 0)
        counts[m.row["class"]][m.result] += 1
        total[m.result] = total.get(m.result, 0) + 1
    for cls in sorted(counts):
        print(f"{cls:8}: " + ", ".join(f"{n} {k.lower()}" for k, n in sorted(counts[cls].items())))
    print("total   : " + ", ".join(f"{n} {k.lower()}" for k, n in sorted(total.items())))
    print(f"results: {out}; {time.time() - t_start:.0f} s")
    stale = [m.id for m in mutants if m.id in listed and m.result == "KILLED"]
    if stale:
        print("listed in survivors.tsv but killed: " + ", ".join(stale))
    if lazy:
        import run_tests as rt  # noqa: E402  (known_issues)
        kn = rt.known_issues()
        base_fail = sorted(t for t, v in sched.verified.items() if v != "PASS")
        base_bad = [t for t in base_fail if t not in kn and t.split("@")[0] not in kn]
        print(f"unmutated tree: {len(sched.verified)} tests run there, "
              f"{len(base_fail)} failing{': ' + ', '.join(base_fail) if base_fail else ''}")
    known = known_mutants()
    open_ = [m for m in mutants if m.result in ("ERROR", "SURVIVED")]
    for m in open_:
        if m.id in known:
            print(f"{m.id}: {m.result}, a known issue ({known[m.id][:120]})")
    for k in sorted(known):
        if not any(m.id == k and m.result in ("ERROR", "SURVIVED") for m in mutants) and \
                any(m.id == k for m in mutants):
            print(f"listed as a known issue but not open: mutant: {k}")
    bad = sum(1 for m in open_ if m.id not in known)
    tmo = [m.id for m in mutants if m.result == "TIMEOUT"]
    if tmo:
        print(f"TIMEOUT: {', '.join(tmo)}: a test ran out of time and no test killed the "
              "mutant; a time-out is neither a kill nor a survival, so the run fails")
        bad += len(tmo)
    if total.get("WAIVED", 0) > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} mutants waived")
        bad += 1
    if base_bad:
        print("failing on the unmutated tree: " + ", ".join(base_bad))
        bad += 1
    print(f"mutants: {'FAILED' if bad else 'PASS'}"
          f"{f' ({len(tmo)} TIMEOUT: undecided, counted as no kill)' if tmo else ''}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
