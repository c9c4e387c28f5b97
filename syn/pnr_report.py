#!/usr/bin/env python3
"""One line of figures for a partition layout of make pnr (synthesis page, Layout).

    pnr_report.py --work <WORK_HOME> --part <module> --cfg dm|fc [--hash-only|--settings]

Reads the stock flow's reports and logs under <WORK_HOME> (synth_stat.txt, the
step metrics 5_2_route.json and 6_report.json, the step logs with their elapsed
time and peak memory) and reports/pnr_signoff.rpt (syn/pnr_sta.tcl), and prints

    pnr <part> <cfg> src <hash>: cells ..., macros ..., util ...%, setup WC wns/tns,
    hold BC ws, setup BC wns, hold WC ws, drc ..., unrouted ..., time ..., peak ... : MET

A partition whose settings name a crossing report script (LSN_PNR_CDC, the bus
partition: syn/pnr_cdc.tcl) also needs reports/pnr_cdc.rpt, and its line adds the
bounded crossing endpoints and their worst slack ("crossings ... ws ..."); a crossing
endpoint without the bound or with negative slack misses the gate.

The source hash covers the partition's RTL (its module and every module below it,
found by name in the configuration's file list, and the include files), the flow
settings (syn/config.mk, syn/pnr.mk, syn/lsn_part.sdc, syn/pnr_sta.tcl) and the
configuration name, and the partition's own settings in syn/pnr_parts.txt if it has a
line there, with every repository file a setting names (a value syn/<file>): a figure
holds for every commit with the same hash. --settings prints the settings with those
values as absolute paths, as the flow needs them (it runs in its work folder).
Exit 1 on a missing report or step log, an unparsed line, a step log without its
time line, or figures that miss the release gate (NOT MET); 0 when met.
"""
import argparse
import glob
import hashlib
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FLOW_FILES = ["syn/config.mk", "syn/pnr.mk", "syn/lsn_part.sdc", "syn/pnr_sta.tcl"]
PART_SETTINGS = "syn/pnr_parts.txt"
STEPS = ["2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
         "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt",
         "5_2_route", "5_3_fillcell", "6_1_fill", "6_report"]


class ReportError(Exception):
    pass


def flist(path):
    """Files of a .f list, nested lists followed (as syn/config.mk does)."""
    out = []
    with open(os.path.join(ROOT, path)) as fh:
        for line in fh:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-f"):
                out += flist(line.split()[1])
            else:
                out.append(line)
    return out


def source_files(part, cfg):
    """The partition's module files, below it by instantiation, and the includes."""
    index = {}
    for f in flist(f"rtl/lsn_{cfg}.f"):
        if not f.endswith(".v"):
            continue
        with open(os.path.join(ROOT, f)) as fh:
            for m in re.finditer(r"^\s*module\s+(\w+)", fh.read(), re.M):
                index[m.group(1)] = f
    if part not in index:
        raise ReportError(f"module {part} not in rtl/lsn_{cfg}.f")
    seen = set()
    todo = [part]
    incs = set()
    while todo:
        mod = todo.pop()
        if mod in seen:
            continue
        seen.add(mod)
        with open(os.path.join(ROOT, index[mod])) as fh:
            text = fh.read()
        incs.update(re.findall(r'`include\s+"([^"]+)"', text))
        for m in re.finditer(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M):
            if m.group(1) in index and m.group(1) != mod:
                todo.append(m.group(1))
    files = sorted({index[m] for m in seen})
    todo = sorted(incs)
    done = set()
    while todo:
        inc = todo.pop()
        if inc in done:
            continue
        done.add(inc)
        path = os.path.join(ROOT, "rtl/include", inc)
        if not os.path.exists(path):
            raise ReportError(f"include file {inc} not found in rtl/include")
        with open(path) as fh:
            todo += re.findall(r'^\s*`include\s+"([^"]+)"', fh.read(), re.M)
    return files + [os.path.join("rtl/include", inc) for inc in sorted(done)]


def part_settings(part):
    """The VARIABLE=value settings of part's line in syn/pnr_parts.txt (empty: none)."""
    path = os.path.join(ROOT, PART_SETTINGS)
    if not os.path.exists(path):
        raise ReportError(f"missing {PART_SETTINGS}")
    found = []
    with open(path) as fh:
        for line in fh:
            body, _, reason = line.partition("#")
            words = body.split()
            if not words or words[0] != part:
                continue
            if not reason.strip() or len(words) < 2:
                raise ReportError(f"{PART_SETTINGS}: line of {part} without settings or reason")
            for w in words[1:]:
                if not re.fullmatch(r"[A-Z_][A-Z0-9_]*=\S+", w):
                    raise ReportError(f"{PART_SETTINGS}: unparsed setting {w!r}")
            found += words[1:]
    return found


def setting_files(settings):
    """The repository files that settings name (values syn/<file>), in order."""
    files = []
    for w in settings:
        value = w.partition("=")[2]
        if not value.startswith("syn/"):
            continue
        if not os.path.isfile(os.path.join(ROOT, value)):
            raise ReportError(f"{PART_SETTINGS}: setting {w} names no file of the repository")
        files.append(value)
    return files


def absolute_settings(settings):
    """The settings with each value syn/<file> as an absolute path."""
    named = set(setting_files(settings))
    out = []
    for w in settings:
        name, _, value = w.partition("=")
        out.append(f"{name}={os.path.join(ROOT, value)}" if value in named else w)
    return out


def setting_value(settings, name):
    for w in settings:
        if w.partition("=")[0] == name:
            return w.partition("=")[2]
    return None


def source_hash(part, cfg):
    h = hashlib.sha256()
    h.update(f"cfg={cfg} part={part}\n".encode())
    settings = part_settings(part)
    if settings:
        h.update(("settings " + " ".join(settings) + "\n").encode())
    for f in source_files(part, cfg) + FLOW_FILES + setting_files(settings):
        with open(os.path.join(ROOT, f), "rb") as fh:
            data = fh.read()
        h.update(f"{f} {len(data)}\n".encode())
        h.update(data)
    return h.hexdigest()[:12]


def read(path):
    if not os.path.exists(path):
        raise ReportError(f"missing report {path}")
    with open(path) as fh:
        return fh.read()


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise ReportError(f"{path}: no metric {key}")
    return data[key]


def synth_cells(path):
    text = read(path)
    # "Number of cells: N" (older Yosys) or "N [area] cells" (the flow's Yosys)
    m = re.search(r"Number of cells:\s+(\d+)", text) or \
        re.search(r"^\s+(\d+)\s+(?:[\d.]+(?:E[+-]?\d+)?\s+)?cells\s*$", text, re.M)
    if not m:
        raise ReportError(f"{path}: no cell count")
    return int(m.group(1))


def signoff(path):
    fig = {}
    for line in read(path).splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        m = re.fullmatch(r"setup (WC|BC) wns (-?[\d.]+) tns (-?[\d.]+) violators (\d+)", line)
        if m:
            fig[f"setup_{m.group(1)}"] = (float(m.group(2)), float(m.group(3)), int(m.group(4)))
            continue
        m = re.fullmatch(r"hold (WC|BC) ws (-?[\d.]+) violators (\d+)", line)
        if m:
            fig[f"hold_{m.group(1)}"] = (float(m.group(2)), int(m.group(3)))
            continue
        m = re.fullmatch(r"unrouted (\d+)", line)
        if m:
            fig["unrouted"] = int(m.group(1))
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    for key in ("setup_WC", "setup_BC", "hold_WC", "hold_BC", "unrouted"):
        if key not in fig:
            raise ReportError(f"{path}: no {key} figure")
    return fig


def crossings(path):
    """Figures of reports/pnr_cdc.rpt (syn/pnr_cdc.tcl): both directions, both corners."""
    fig = {}
    for line in read(path).splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        m = re.fullmatch(r"crossing (clk_core|clk_bus) (clk_core|clk_bus) (WC|BC) endpoints (\d+) "
                         r"bounded (\d+) ws (-?[\d.]+) violators (\d+)", line)
        if not m or m.group(1) == m.group(2):
            raise ReportError(f"{path}: unparsed line '{line}'")
        n, nb, ws, nv = int(m.group(4)), int(m.group(5)), float(m.group(6)), int(m.group(7))
        if n == 0:
            raise ReportError(f"{path}: no crossing endpoint in '{line}'")
        fig[(m.group(1), m.group(2), m.group(3))] = (n, nb, ws, nv)
    for key in [(a, b, c) for a, b in (("clk_core", "clk_bus"), ("clk_bus", "clk_core"))
                for c in ("WC", "BC")]:
        if key not in fig:
            raise ReportError(f"{path}: no figure for {key[0]} -> {key[1]} at {key[2]}")
    return fig


def step_times(log_dir):
    """Sum of the elapsed times and the largest peak memory over every flow log."""
    pat = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB")
    total = 0.0
    peak = 0
    logs = sorted(glob.glob(os.path.join(log_dir, "*.log")))
    names = {os.path.basename(p)[:-4] for p in logs}
    for step in STEPS:
        if step not in names:
            raise ReportError(f"missing step log {log_dir}/{step}.log")
    for p in logs:
        text = read(p)
        found = pat.findall(text)
        base = os.path.basename(p)[:-4]
        if not found:
            if base in STEPS or base.startswith("1_2_yosys"):
                raise ReportError(f"{p}: no elapsed-time line (step crashed?)")
            continue
        for h, m, s, kb in found:
            total += int(h or 0) * 3600 + int(m) * 60 + float(s)
            peak = max(peak, int(kb))
    return total, peak


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", required=True)
    ap.add_argument("--part", required=True)
    ap.add_argument("--cfg", required=True, choices=["fc", "dm"])
    ap.add_argument("--hash-only", action="store_true")
    ap.add_argument("--settings", action="store_true",
                    help="print the partition's settings of syn/pnr_parts.txt and exit")
    a = ap.parse_args()
    try:
        if a.settings:
            print(" ".join(absolute_settings(part_settings(a.part))))
            return 0
        src = source_hash(a.part, a.cfg)
        if a.hash_only:
            print(src)
            return 0
        sub = os.path.join("asap7", f"{a.part}_{a.cfg}", "base")
        rep = os.path.join(a.work, "reports", sub)
        log = os.path.join(a.work, "logs", sub)
        cells = synth_cells(os.path.join(rep, "synth_stat.txt"))
        fin = os.path.join(log, "6_report.json")
        macros = int(metric(fin, "finish__design__instance__count__macros"))
        util = float(metric(fin, "finish__design__instance__utilization")) * 100.0
        drc = int(metric(os.path.join(log, "5_2_route.json"), "detailedroute__route__drc_errors"))
        fig = signoff(os.path.join(rep, "pnr_signoff.rpt"))
        cdc = None
        if setting_value(part_settings(a.part), "LSN_PNR_CDC") is not None:
            cdc = crossings(os.path.join(rep, "pnr_cdc.rpt"))
        secs, peak_kb = step_times(log)
    except (ReportError, ValueError, json.JSONDecodeError) as e:
        print(f"pnr {a.part} {a.cfg}: FAILED: {e}")
        return 1
    sw, st, _ = fig["setup_WC"]
    hb, _ = fig["hold_BC"]
    sb, _, _ = fig["setup_BC"]
    hw, _ = fig["hold_WC"]
    miss = []
    if cells > 40000:
        miss.append("cells > 40,000")
    if min(sw, sb) < 0:
        miss.append("setup slack < 0")
    if min(hb, hw) < 0:
        miss.append("hold slack < 0")
    if drc:
        miss.append("router DRC violations")
    if fig["unrouted"]:
        miss.append("unrouted nets")
    cdc_text = ""
    if cdc is not None:
        if any(n != nb for n, nb, _, _ in cdc.values()):
            miss.append("crossing endpoints without the bound")
        if any(nv for _, _, _, nv in cdc.values()):
            miss.append("crossing bound missed")
        cdc_ws = min(ws for _, _, ws, _ in cdc.values())
        cdc_n = {d: cdc[d + ("WC",)][1] for d in (("clk_core", "clk_bus"), ("clk_bus", "clk_core"))}
        cdc_text = (f", crossings {cdc_n[('clk_core', 'clk_bus')]} core->bus "
                    f"{cdc_n[('clk_bus', 'clk_core')]} bus->core ws {cdc_ws:.1f} ps")
    hms = f"{int(secs // 3600)}:{int(secs % 3600 // 60):02d}:{int(secs % 60):02d}"
    verdict = "MET" if not miss else "NOT MET (" + ", ".join(miss) + ")"
    print(f"pnr {a.part} {a.cfg} src {src}: cells {cells}, macros {macros}, util {util:.1f}%, "
          f"setup WC wns {sw:.1f} ps tns {st:.1f} ps, hold BC ws {hb:.1f} ps, "
          f"setup BC wns {sb:.1f} ps, hold WC ws {hw:.1f} ps, drc {drc}, "
          f"unrouted {fig['unrouted']}{cdc_text}, time {hms}, peak {peak_kb / 1048576:.1f} GB: "
          f"{verdict}")
    return 0 if not miss else 1


if __name__ == "__main__":
    sys.exit(main())
