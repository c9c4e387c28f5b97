#!/usr/bin/env python3
"""Equivalence check of one mutant of dv/mutants/mutants.tsv with eqy.

The gate is a fresh copy of the tree with the mutant applied as
dv/mutants/run.py applies it (<build>/<id>/eqy/gate); the gold is a second copy
taken at the same time, unmutated (<build>/<id>/eqy/gold), so the two differ in
the mutant's line alone. Both are read with read_slang from the
configuration's file list (rtl/lsn_<cfg>.f, paths made absolute) with the
mutated module as top (its parameters at their defaults, which are the
configuration's values), then prep and memory_map; eqy partitions the designs
on matching names and proves each partition by temporal induction with its
sat strategy, then, for a partition that strategy leaves open, its sby
strategy (smtbmc, yices). Run for both configurations; the verdict is eqy's
PASS or FAIL per configuration.

    equiv.py <id> [--build DIR] [--config fc,dm] [--depth N] [-j N]
"""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run  # noqa: E402  (table, copy and apply of dv/mutants/run.py)


def flat_list(tree, flist, out):
    """The entries of a .f list with nested lists followed, paths made absolute."""
    with open(os.path.join(tree, flist)) as fh:
        words = [w for ln in fh for w in ln.split("//", 1)[0].split()]
    i = 0
    while i < len(words):
        w = words[i]
        if w in ("-f", "-F"):
            flat_list(tree, words[i + 1], out)
            i += 2
            continue
        if w.startswith("+incdir+"):
            out.append("+incdir+" + os.path.join(tree, w[len("+incdir+"):]))
        elif w.startswith("+"):
            out.append(w)
        else:
            out.append(os.path.join(tree, w))
        i += 1
    return out


def module_of(path):
    with open(path) as fh:
        m = re.search(r"^\s*module\s+(\w+)", fh.read(), re.M)
    return m.group(1)


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("id")
    ap.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    ap.add_argument("--build", default=os.path.join(run.ROOT, "build", "mutants"))
    ap.add_argument("--config", default="fc,dm")
    ap.add_argument("--depth", type=int, default=10, help="induction depth of both strategies")
    ap.add_argument("-j", "--jobs", type=int, default=4, help="partitions proved at a time")
    args = ap.parse_args()
    rows = [r for r in run.read_tsv(args.table) if r["id"] == args.id]
    if not rows:
        sys.exit(f"unknown mutant {args.id}")
    row = rows[0]
    wdir = os.path.join(os.path.abspath(args.build), row["id"], "eqy")
    gate, gold = os.path.join(wdir, "gate"), os.path.join(wdir, "gold")
    run.copy_tree(gate)
    why = run.apply(gate, row)
    if why:
        sys.exit(f"{row['id']}: {why}")
    run.copy_tree(gold)
    top = module_of(os.path.join(gold, row["file"]))
    verdict = {}
    for cfg in args.config.split(","):
        cfile = os.path.join(wdir, f"{row['id']}_{cfg}.eqy")
        with open(cfile, "w") as fh:
            fh.write(f"# eqy: mutant {row['id']} ({row['file']}) against the original, {cfg}\n")
            for side, tree in (("gold", gold), ("gate", gate)):
                lst = os.path.join(wdir, f"{side}_{cfg}.f")
                with open(lst, "w") as lf:
                    lf.write("\n".join(flat_list(tree, f"rtl/lsn_{cfg}.f", [])) + "\n")
                fh.write(f"[{side}]\nread_slang --single-unit -f {lst} --top {top}\n"
                         f"prep -top {top}\nmemory_map\n\n")
            fh.write(f"[strategy sat]\nuse sat\ndepth {args.depth}\n\n"
                     f"[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc yices\n")
        log = os.path.join(wdir, f"eqy_{cfg}.log")
        with open(log, "w") as lf:
            cmd = ["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(wdir, f"work_{cfg}"),
                   cfile]
            rc = subprocess.run(cmd, cwd=wdir, stdout=lf, stderr=subprocess.STDOUT).returncode
        with open(log, errors="replace") as lf:
            text = lf.read()
        ok = rc == 0 and re.search(r"Successfully proved designs equivalent", text)
        verdict[cfg] = "PASS" if ok else "FAIL"
        print(f"{row['id']} {cfg}: eqy {verdict[cfg]} (rc {rc}, log {log})", flush=True)
    return 0 if all(v == "PASS" for v in verdict.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
