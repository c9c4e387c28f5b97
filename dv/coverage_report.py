#!/usr/bin/env python3
"""Merge and judge the coverage data of a dv/run_tests.py --coverage run.

    coverage_report.py --build <folder of the run> [--partial] [--rank]

Reads <build>/coverage_manifest.json (written by the runner; its fingerprint of the
sources must match this tree's, so data of an older tree is never judged), merges the coverage
files of every passing test with verilator_coverage --write (also --write-info and
--annotate, into <build>/coverage/), and reads the merged file back. Every line of
it must parse; verilator_coverage --report summary on it must parse line by line and
agree with the point counts read, type by type.

Figures, over the RTL only (files under rtl/), from Verilator's own point types:
  line    a point per block of statements (process body, case item, else-if
          body) that --coverage-line inserts; each names the source lines it spans.
  branch  a point per arm of an if/else (also an implicit empty else) and of ?:.
A point counts once per source location (file, line, column, type, arm): it is hit
when any instance of any bench in any passing test hit it, in either configuration.
Each figure is given in total and per unit folder (rtl/<folder>) against the
requirement's 90%. Cover points: every covergroup bin and cover property
(--coverage-user), hit or missed; the target is all of them.

Exclusions come from one file (default dv/coverage_waivers.txt, format in its
header), each with a reason. A waiver that matches nothing, an RTL file with no
point and no waiver, and a passing test without coverage data and without a waiver
are errors. A missed figure is MISSED; when doc/known_issues.rst has a line
``coverage: <figure>`` (figures: line, branch, line/<unit>, branch/<unit>, and
cover/<point> for each cover point, named one by one) the report names it and the
miss does not fail, otherwise it fails. Exit 0 when
every figure is met or listed, 1 when one is missed and not listed, 2 when the
report cannot run (a missing tool or file, an unparsed line, a tool error, or a
partial run without --partial).
"""
import argparse
import fnmatch
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402  (the registered tests)
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
import vbuild  # noqa: E402  (tree_fingerprint)

# Requirements, "Verification and sign-off": 90% of the RTL's lines and branches,
# and the test plan's cover points.
TARGET_PCT = 90.0
CODE_TYPES = ("line", "branch")
COVER_TYPES = ("covergroup", "user")
RTL_EXT = (".v", ".vh", ".sv", ".svh")


class CannotRun(Exception):
    pass


def tool(cmd, log):
    """Run verilator_coverage from the repository root; its output goes to log too."""
    with open(log, "a") as fh:
        fh.write("$ " + " ".join(cmd) + "\n")
        fh.flush()
        try:
            p = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, text=True, errors="replace")
        except OSError as e:
            raise CannotRun(f"{cmd[0]} not started: {e}") from e
        fh.write(p.stdout)
    if p.returncode != 0 or "%Error" in p.stdout:
        raise CannotRun(f"{' '.join(cmd[:2])} failed (exit {p.returncode}, log {log})")
    return p.stdout


def read_dat(path):
    """Points of a Verilator coverage file: list of (fields, count)."""
    rx = re.compile(r"^C '(.*)' (\d+)$")
    points = []
    with open(path, errors="replace") as fh:
        for lineno, raw in enumerate(fh, 1):
            line = raw.rstrip("\n")
            if lineno == 1:
                if line != "# SystemC::Coverage-3":
                    raise CannotRun(f"{path}:1: unknown header {line!r}")
                continue
            m = rx.match(line)
            if not m:
                raise CannotRun(f"{path}:{lineno}: unparsed line {line[:120]!r}")
            fields = {}
            for kv in m.group(1).split("\x01")[1:]:
                if "\x02" not in kv:
                    raise CannotRun(f"{path}:{lineno}: unparsed field {kv!r}")
                k, v = kv.split("\x02", 1)
                fields[k] = v
            if "t" not in fields or "f" not in fields:
                raise CannotRun(f"{path}:{lineno}: point without type or file")
            points.append((fields, int(m.group(2))))
    return points


def read_summary(text):
    """verilator_coverage --report summary: {type: (hit, total)}; strict."""
    rx = re.compile(r"^\s+(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)$")
    out, seen_head = {}, False
    for line in text.splitlines():
        if not line.strip():
            continue
        if line.strip() == "Coverage Summary:":
            seen_head = True
            continue
        m = rx.match(line)
        if not m or not seen_head:
            raise CannotRun(f"verilator_coverage summary: unparsed line {line!r}")
        out[m.group(1)] = (int(m.group(2)), int(m.group(3)))
    if not seen_head:
        raise CannotRun("verilator_coverage summary: no 'Coverage Summary:' line")
    return out


def rel(path):
    if os.path.isabs(path):
        r = os.path.relpath(path, ROOT)
        return path if r.startswith("..") else r
    return os.path.normpath(path)


def read_waivers(path):
    """Waivers: list of dicts (kind, target, reason, ...), see the file's header."""
    if not os.path.exists(path):
        raise CannotRun(f"exclusion file missing: {rel(path)}")
    rx_lines = re.compile(r'^(\S+?):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+"([^"]+)"\s+(\S.*)$')
    rx_other = re.compile(r"^(test|file)\s+(\S+)\s+(\S.*)$")
    out = []
    with open(path) as fh:
        for lineno, raw in enumerate(fh, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{rel(path)}:{lineno}"
            m = rx_other.match(line)
            if m:
                out.append(dict(kind=m.group(1), target=m.group(2), reason=m.group(3),
                                where=where, used=0))
                continue
            m = rx_lines.match(line)
            if not m:
                raise CannotRun(f"{where}: unparsed waiver (or no reason): {line}")
            first = int(m.group(2))
            last = int(m.group(3) or first)
            src = os.path.join(ROOT, m.group(1))
            if not os.path.exists(src):
                raise CannotRun(f"{where}: no file {m.group(1)}")
            with open(src, errors="replace") as sf:
                text = sf.read().splitlines()
            if first < 1 or last < first or last > len(text) or m.group(5) not in text[first - 1]:
                raise CannotRun(f'{where}: line {first} of {m.group(1)} does not hold '
                                f'"{m.group(5)}" (stale waiver)')
            out.append(dict(kind="lines", file=m.group(1), first=first, last=last,
                            types=CODE_TYPES if m.group(4) == "all" else (m.group(4),),
                            reason=m.group(6), where=where, used=0))
    return out


def waiver_of(waivers, f, line, typ):
    for w in waivers:
        if (w["kind"] == "lines" and w["file"] == f and w["first"] <= line <= w["last"]
                and typ in w["types"]):
            return w
    return None


def known_coverage_issues():
    path = os.path.join(ROOT, "doc", "known_issues.rst")
    if not os.path.exists(path):
        raise CannotRun("known-issues list missing: doc/known_issues.rst")
    rx = re.compile(r"coverage:\s*(?:``)?([\w./\-]+?)(?:``)?(?:\s|:|,|$)")
    known = {}
    with open(path) as fh:
        for line in fh:
            for m in rx.finditer(line):
                known[m.group(1)] = line.strip()
    return known


def pct(hit, tot):
    return 100.0 * hit / tot if tot else 100.0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--build", required=True, help="the folder of the runner's --coverage run")
    ap.add_argument("--waivers", default=os.path.join(ROOT, "dv", "coverage_waivers.txt"))
    ap.add_argument("--partial", action="store_true",
                    help="accept a run of some registered tests only (never for sign-off)")
    ap.add_argument("--rank", action="store_true", help="also run verilator_coverage --rank")
    args = ap.parse_args()
    try:
        return report(args)
    except CannotRun as e:
        print(f"coverage: cannot run: {e}")
        return 2


def report(args):
    if shutil.which("verilator_coverage") is None:
        raise CannotRun("verilator_coverage not found")
    build = os.path.abspath(args.build)
    mpath = os.path.join(build, "coverage_manifest.json")
    if not os.path.exists(mpath):
        raise CannotRun(f"no {mpath}: run dv/run_tests.py --coverage --build {args.build} first")
    with open(mpath) as fh:
        manifest = json.load(fh)
    if manifest.get("tree") != vbuild.tree_fingerprint():
        raise CannotRun(f"{mpath} holds the data of another tree (its sources differ from this "
                        "one's): run the tests again (make test) before the report")
    waivers = read_waivers(args.waivers)
    known = known_coverage_issues()
    out = os.path.join(build, "coverage")
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "verilator_coverage.log")
    open(log, "w").close()
    errors = []

    # ------------------------------------------------------------ tests and their data
    registered = {t["id"] for t in run_tests.parse_manifests("")}
    ran = {t["id"] for t in manifest["tests"]}
    missing = sorted(registered - ran)
    if missing and not args.partial:
        raise CannotRun(f"{len(missing)} registered tests not in the run (first: {missing[0]});"
                        " the coverage run covers every registered test")
    test_waiver = {w["target"]: w for w in waivers if w["kind"] == "test"}
    dats, not_counted = [], []
    for t in manifest["tests"]:
        w = test_waiver.get(t["name"]) or test_waiver.get(t["id"])
        if t["verdict"] != "PASS":
            not_counted.append(f"{t['id']} ({t['verdict']})")
            continue
        for d in t["data"]:
            if not os.path.exists(d):
                raise CannotRun(f"coverage file of {t['id']} missing: {d}")
        if t["data"]:
            dats += t["data"]
            if w:
                errors.append(f"{w['where']}: test {w['target']} wrote coverage data")
        elif w:
            w["used"] += 1
        else:
            errors.append(f"{t['id']} passed without coverage data and has no waiver")
    if not dats:
        raise CannotRun("no coverage data in the run")

    # ------------------------------------------------------------ merge with the standard tool
    merged = os.path.join(out, "merged.dat")
    listfile = os.path.join(out, "inputs.txt")
    with open(listfile, "w") as fh:
        fh.write("\n".join(dats) + "\n")
    tool(["verilator_coverage", "--write", merged] + dats, log)
    tool(["verilator_coverage", "--write-info", os.path.join(out, "merged.info"), merged], log)
    ann = os.path.join(out, "annotate")
    shutil.rmtree(ann, ignore_errors=True)
    tool(["verilator_coverage", "--annotate", ann, "--annotate-min", "1", merged], log)
    summary = read_summary(tool(["verilator_coverage", "--report", "summary", merged], log))
    if args.rank:
        with open(os.path.join(out, "rank.txt"), "w") as fh:
            fh.write(tool(["verilator_coverage", "--rank"] + dats, log))

    points = read_dat(merged)
    for typ in CODE_TYPES + COVER_TYPES:
        mine = [c for f, c in points if f["t"] == typ]
        got = (sum(1 for c in mine if c > 0), len(mine))
        if summary.get(typ, (0, 0)) != got:
            raise CannotRun(f"{typ}: verilator_coverage summary {summary.get(typ)} disagrees with "
                            f"the merged file {got}")

    # ------------------------------------------------------------ RTL line and branch
    code = {}
    for f, c in points:
        if f["t"] not in CODE_TYPES:
            continue
        path = rel(f["f"])
        if not path.startswith("rtl/"):
            continue
        key = (path, int(f.get("l", 0)), f.get("n", ""), f["t"], f.get("o", ""))
        code[key] = code.get(key, 0) + c
    fig = {}      # (type, unit) -> [hit, total, waived]
    uncovered, waived_pts = [], []
    for (path, line, col, typ, arm), c in sorted(code.items()):
        unit = path.split("/")[1]
        w = waiver_of(waivers, path, line, typ)
        for u in ("", unit):
            fig.setdefault((typ, u), [0, 0, 0])
        if w:
            w["used"] += 1
            fig[(typ, "")][2] += 1
            fig[(typ, unit)][2] += 1
            waived_pts.append(f"{path}:{line} {typ} {arm} count={c}  [{w['where']}]")
            continue
        for u in ("", unit):
            fig[(typ, u)][1] += 1
            fig[(typ, u)][0] += c > 0
        if c == 0:
            uncovered.append(f"{path}:{line}.{col} {typ} {arm}")
    with open(os.path.join(out, "uncovered.txt"), "w") as fh:
        fh.write("\n".join(uncovered) + "\n")
    with open(os.path.join(out, "waived.txt"), "w") as fh:
        fh.write("\n".join(waived_pts) + "\n")

    with_points = {k[0] for k in code}
    rtl_files = sorted(rel(os.path.join(d, n)) for d, _, names in os.walk(os.path.join(ROOT, "rtl"))
                       for n in names if n.endswith(RTL_EXT))
    for path in rtl_files:
        w = next((w for w in waivers if w["kind"] == "file"
                  and fnmatch.fnmatch(path, w["target"])), None)
        if path in with_points:
            if w:
                errors.append(f"{w['where']}: file waiver on {path}, which has points")
        elif w:
            w["used"] += 1
        else:
            errors.append(f"{path}: no line or branch point in any passing test, no waiver")
    for w in waivers:
        if w["used"] == 0 and w["kind"] != "test":
            errors.append(f"{w['where']}: waiver matches nothing")
        if w["used"] == 0 and w["kind"] == "test" and not any(
                t["name"] == w["target"] or t["id"] == w["target"] for t in manifest["tests"]):
            errors.append(f"{w['where']}: waiver names no test of the run")

    # ------------------------------------------------------------ cover points
    cover = {}
    for f, c in points:
        if f["t"] not in COVER_TYPES:
            continue
        if f["t"] == "covergroup":
            key = (rel(f["f"]), f.get("h", ""))
            name = f.get("h", "").replace("__vlAnonCG_", "")
        else:
            key = (rel(f["f"]), f.get("l", ""), f.get("n", ""), f.get("o", ""))
            name = f"{f.get('o', '')} ({rel(f['f'])}:{f.get('l', '')})"
        ent = cover.setdefault(key, [name, f["t"], 0])
        ent[2] += c
    groups = {}
    for name, typ, c in cover.values():
        g = name.rsplit(".", 1)[0] if typ == "covergroup" else "cover property"
        groups.setdefault(g, []).append((name, c))

    # ------------------------------------------------------------ report
    lines = []
    p = lines.append
    tests_counted = sum(1 for t in manifest["tests"] if t["verdict"] == "PASS" and t["data"])
    p(f"coverage of {len(manifest['tests'])} test runs ({tests_counted} with data, "
      f"{len(dats)} coverage files; runner wall time {manifest.get('wall_seconds', '?')} s), "
      f"Verilator {' '.join(manifest.get('args', []))}")
    if missing:
        p(f"PARTIAL RUN: {len(missing)} registered tests not run; no figure below is a sign-off"
          " figure")
    if not_counted:
        p("not counted (did not pass): " + ", ".join(not_counted))
    p(f"merged: {rel(merged)}; uncovered points: {rel(out)}/uncovered.txt; "
      f"annotated sources: {rel(ann)}")
    p("verilator_coverage summary (all files, every instance counted apart): " + ", ".join(
        f"{k} {h}/{t}" for k, (h, t) in summary.items() if t))
    p("")
    p(f"RTL (rtl/**), each source point once, target {TARGET_PCT:.0f}%:")
    p(f"  {'unit':10} {'line points':>22} {'branch points':>22}   waived line/branch")
    missed = []
    units = sorted({u for (_, u) in fig if u})
    for u in [""] + units:
        cells = []
        for typ in CODE_TYPES:
            h, t, wv = fig.get((typ, u), [0, 0, 0])
            cells.append(f"{h:6}/{t:<6} {pct(h, t):6.2f}%")
            if pct(h, t) < TARGET_PCT:
                missed.append((f"{typ}/{u}" if u else typ, f"{pct(h, t):.2f}%", f"{h}/{t}"))
        wl = fig.get(("line", u), [0, 0, 0])[2]
        wb = fig.get(("branch", u), [0, 0, 0])[2]
        p(f"  {u or 'total':10} {cells[0]:>22} {cells[1]:>22}   {wl}/{wb}")
    p("")
    n_hit = sum(1 for _, _, c in cover.values() if c > 0)
    p(f"cover points (covergroup bins and cover properties, --coverage-user): "
      f"{n_hit}/{len(cover)} hit")
    for g in sorted(groups):
        bins = groups[g]
        miss = [n.rsplit(".", 1)[-1] if g != "cover property" else n for n, c in bins if c == 0]
        p(f"  {g:40} {sum(1 for _, c in bins if c > 0):4}/{len(bins):<4}"
          + ("  missed: " + " ".join(miss) if miss else ""))
    # each missed cover point is its own entry ("cover/<name>"), so that the known-issues list
    # names the points it excuses one by one; the cover figure counts once below
    if not cover:
        missed.append(("cover", "0/0 hit", ""))
    for n in sorted(n for n, _, c in cover.values() if c == 0):
        point, _, where = n.partition(" (")
        missed.append((f"cover/{point}", f"{n_hit}/{len(cover)} hit",
                       f"({where}" if where else ""))
    p("")
    code_missed = sum(1 for m in missed if not m[0].startswith("cover"))
    met = 2 * (len(units) + 1) + 1 - code_missed - (1 if n_hit < len(cover) or not cover else 0)
    unlisted = 0
    for figname, val, frac in missed:
        if figname in known:
            p(f"MISSED {figname}: {val} {frac} (known issue: {known[figname][:150]})")
        else:
            unlisted += 1
            p(f"MISSED {figname}: {val} {frac} (not in the known-issues list)")
    for k in sorted(known):
        if k not in {m[0] for m in missed}:
            p(f"listed as a known issue but met: coverage: {k}")
    for e in errors:
        p(f"ERROR {e}")
    p(f"coverage: {met} figures met, {len(missed)} missed ({len(missed) - unlisted} known), "
      f"{len(errors)} errors")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(out, "summary.txt"), "w") as fh:
        fh.write(text)
    sys.stdout.write(text)
    if errors:
        return 2
    return 1 if unlisted else 0


if __name__ == "__main__":
    sys.exit(main())
