#!/usr/bin/env python3
"""Lesath-NPU register map: the one source of truth.

The table below is the register map of the APB4 target (12-bit byte address,
32-bit registers). Running this script writes three files from it:

  rtl/include/lsn_regmap.vh   localparams for the RTL (offsets, fields, resets)
  sw/lsn_regs.h               C offsets, field shifts and masks
  doc/registers_table.rst     the register table of the registers page

The error-source, injection-target and status-code numbers are read from
rtl/include/lsn_defs.vh so that they have one definition only.

Usage: python3 sw/regmap.py [--check]   (--check: fail if a file is stale)
"""
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFS = os.path.join(ROOT, "rtl", "include", "lsn_defs.vh")
OUT_VH = os.path.join(ROOT, "rtl", "include", "lsn_regmap.vh")
OUT_H = os.path.join(ROOT, "sw", "lsn_regs.h")
OUT_RST = os.path.join(ROOT, "doc", "registers_table.rst")

# Access types of a field (the registers page describes them).
ACCESS = {
    "RO": "read only; writes are ignored",
    "RW": "read and write",
    "WO": "write only; reads return 0",
    "W1C": "read; writing 1 clears the bit, writing 0 leaves it",
    "W1P": "writing 1 gives a one-cycle pulse; reads return 0",
    "WCLR": "read; any write clears the whole register",
}

SAFETY_FIRST = 0x080   # 0x080..0x1FF is decoded by lsn_safety
SAFETY_LAST = 0x1FF


def F(name, lsb, width, access, reset, desc):
    return dict(name=name, lsb=lsb, width=width, access=access, reset=reset, desc=desc)


def R(name, offset, desc, fields):
    return dict(name=name, offset=offset, desc=desc, fields=fields)


def parse_defs():
    """Error sources, injection targets and status codes from lsn_defs.vh."""
    rx = re.compile(r"localparam\s+(?:integer|\[[^\]]*\])?\s*(LSN_(?:ES|INJ|PINJ|ST)_\w+)"
                    r"\s*=\s*([^;]+);\s*(?://\s*(.*))?")
    out = {}
    with open(DEFS) as fh:
        for line in fh:
            m = rx.search(line)
            if not m:
                continue
            name, val, comment = m.group(1), m.group(2).strip(), (m.group(3) or "").strip()
            val = val.replace("_", "") if "'h" in val else val
            if "'h" in val:
                num = int(val.split("'h")[1], 16)
            elif "'d" in val:
                num = int(val.split("'d")[1])
            else:
                num = int(val)
            out[name] = (num, comment)
    return out


DEF = parse_defs()
ES_NUM = DEF["LSN_ES_NUM"][0]
ES = sorted(((v[0], k[len("LSN_ES_"):], v[1]) for k, v in DEF.items()
             if k.startswith("LSN_ES_") and not k.endswith("_MASK") and k != "LSN_ES_NUM"))
INJ = sorted(((v[0], k[len("LSN_INJ_"):]) for k, v in DEF.items()
              if k.startswith("LSN_INJ_") and k != "LSN_INJ_NUM"))
PINJ = sorted(((v[0], k[len("LSN_PINJ_"):]) for k, v in DEF.items()
               if k.startswith("LSN_PINJ_") and k != "LSN_PINJ_NUM"))
INJ_NUM = DEF["LSN_INJ_NUM"][0]
PINJ_NUM = DEF["LSN_PINJ_NUM"][0]

ES_DESC = {
    "PM_CE": "pixel memory: SEC-DED corrected error",
    "PM_UE": "pixel memory: SEC-DED uncorrectable error",
    "KM_CE": "kernel banks: SEC-DED corrected error",
    "KM_UE": "kernel banks: SEC-DED uncorrectable error",
    "TRK_CE": "input tracker: SEC-DED corrected error",
    "TRK_UE": "input tracker: SEC-DED uncorrectable error",
    "ROB_CE": "read DMA buffers (reorder buffer, head buffers): SEC-DED corrected error",
    "ROB_UE": "read DMA buffers (reorder buffer, head buffers): SEC-DED uncorrectable error",
    "WBUF_CE": "write burst buffer: SEC-DED corrected error",
    "WBUF_UE": "write burst buffer: SEC-DED uncorrectable error",
    "DESC_PAR": "descriptor queue parity error",
    "CTRL_PAR": "controller state parity error",
    "BIAS_PAR": "bias register file parity error",
    "WATCHDOG": "no layer progress for WATCHDOG_LIMIT cycles",
    "AXI_TMO": "AXI response time-out",
    "AXI_RERR": "SLVERR or DECERR, or a response outside the protocol, on the read channel",
    "AXI_BERR": "SLVERR or DECERR, or a B outside the protocol, on the write response channel",
    "DESC_ERR": "descriptor validation failed",
    "FORMAT": "input stream format error",
    "PM_OVF": "one stripe does not fit the pixel memory",
    "OUT_BOUND": "output stream would pass its group stride",
    "PRE_CE": "PRE column buffers and chunk FIFO: SEC-DED corrected error",
    "PRE_UE": "PRE column buffers and chunk FIFO: SEC-DED uncorrectable error",
    "KFORMAT": "compressed kernel blob format error (layer error)",
}


def es_class(bit):
    for k, word in (("CE", "correctable"), ("UE", "uncorrectable"), ("LAYER", "layer")):
        if (DEF["LSN_ES_%s_MASK" % k][0] >> bit) & 1:
            return word
    sys.exit("error source %d in no class" % bit)


IRQ_FIELDS = [
    ("LAYER_DONE", 0, "a layer ended with IRQ_ON_DONE set in its descriptor"),
    ("CHAIN_DONE", 1, "a chain ended (LAST layer done, or ended by an error)"),
    ("ABORT_DONE", 2, "the drain after a software abort or a fault finished"),
    ("ERROR", 3, "a layer ended with a status other than OK"),
    ("FAULT", 4, "a new enabled correctable or uncorrectable error was recorded"),
]

PERF = [
    ("BUSY", "cycles with the block busy"),
    ("MAC_ACTIVE", "MAC-block product cycles: adds 16 per slice that did a product"),
    ("STALL_INPUT", "cycles a row FSM waited on the pixel-memory writer"),
    ("STALL_OUTPUT", "cycles a finished column waited for its partner lanes in PRE, or PRE's "
                     "output waited for the write DMA"),
    ("STALL_KERNEL", "cycles the kernel loader held the pass back"),
    ("STALL_BARRIER", "cycles a controller waited at the column barrier"),
    ("ZERO_SKIP", "cycles the decoder skipped all-zero segments"),
    ("RD_BEATS", "AXI read-data beats (R handshakes)"),
    ("WR_BEATS", "AXI write-data beats (W handshakes)"),
]
PERF_BASE = 0x110


def build_map():
    regs = [
        R("ID", 0x000, "Block identifier", [
            F("ID", 0, 32, "RO", 0x4C534E01, "ASCII \"LSN\" and revision 01")]),
        R("CONFIG0", 0x004, "Configuration: ids and array size", [
            F("CFG_ID", 0, 4, "RO", "cfg", "0 front-camera, 1 driver-monitor"),
            F("SLICES", 4, 8, "RO", "cfg", "slices (controllers) C"),
            F("MACS", 12, 12, "RO", "cfg", "MAC blocks M"),
            F("PM_BANKS", 24, 8, "RO", "cfg", "pixel-memory banks")]),
        R("CONFIG1", 0x008, "Configuration: memories and bus", [
            F("KB_WORDS", 0, 16, "RO", "cfg", "weights per kernel bank"),
            F("AXI_BYTES", 16, 8, "RO", "cfg", "AXI data width in bytes"),
            F("PM_LINES_LOG2", 24, 8, "RO", "cfg", "log2 of the pixel-memory lines")]),
        R("CONFIG2", 0x00C, "Configuration: limits", [
            F("TRK_ROWS", 0, 16, "RO", "cfg", "input-tracker rows"),
            F("MAX_GROUPS", 16, 4, "RO", "cfg", "channel groups per input map"),
            F("MAX_KERNEL", 20, 12, "RO", 7, "largest kernel height and width")]),
        R("CTRL", 0x010, "Control", [
            F("ABORT", 0, 1, "W1P", 0, "abort the running chain; queued heads stay"),
            F("QCH_ACCEPT_AFTER_CHAIN", 8, 1, "RW", 0,
              "Q-channel request while busy: 0 deny, 1 hold pending, accept after the current "
              "chain or deny (Q-channel page)"),
            F("CG_DISABLE", 16, 1, "RW", 0, "force every architectural clock gate on")]),
        R("STATUS", 0x014, "Status", [
            F("BUSY", 0, 1, "RO", 0, "a chain is running or a job is queued"),
            F("IDLE", 1, 1, "RO", 1, "not busy and every unit idle, nothing outstanding"),
            F("DRAIN_TIMEOUT", 2, 1, "RO", 0,
              "a response never came after an abort; only reset leaves this state"),
            F("JOB_COUNT", 4, 3, "RO", 0, "chain heads in the job queue"),
            F("JOB_FULL", 7, 1, "RO", 0, "the job queue holds four chain heads"),
            F("QCH_STATE", 8, 2, "RO", 2,
              "Q-channel: 0 run, 1 accept pending, 2 stopped, 3 denied")]),
        R("JOB_HEAD_LO", 0x018, "Chain-head descriptor address, bits 31:0", [
            F("ADDR", 7, 25, "RW", 0, "address bits 31:7; bits 6:0 read 0 (128-byte aligned)")]),
        R("JOB_HEAD_HI", 0x01C, "Chain-head descriptor address, bits 39:32", [
            F("ADDR", 0, 8, "RW", 0, "address bits 39:32")]),
        R("DOORBELL", 0x020, "Job doorbell", [
            F("PUSH", 0, 32, "WO", 0,
              "any write pushes {JOB_HEAD_HI, JOB_HEAD_LO}; PSLVERR and no push when full")]),
        R("DRAIN_LIMIT", 0x024, "Drain time-out after a flush", [
            F("CYCLES", 0, 32, "RW", 65536, "core cycles allowed for the drain")]),
        R("WATCHDOG_LIMIT", 0x028, "Layer progress watchdog", [
            F("CYCLES", 0, 32, "RW", 1048576,
              "core cycles without progress in a layer before LSN_ES_WATCHDOG; 0 disables")]),
        R("AXI_TIMEOUT", 0x02C, "AXI response time-out", [
            F("CYCLES", 0, 32, "RW", 65536, "core cycles per outstanding ID; 0 disables")]),
        R("IRQ_STATUS", 0x030, "Interrupt status", [
            F(n, b, 1, "W1C", 0, d) for n, b, d in IRQ_FIELDS]),
        R("IRQ_ENABLE", 0x034, "Interrupt enable", [
            F(n, b, 1, "RW", 0, "enable of IRQ_STATUS." + n) for n, b, _ in IRQ_FIELDS]),
        R("LAST_STATUS", 0x040, "Status word of the last layer that ended", [
            F("CODE", 0, 8, "RO", 0, "LSN_ST_* status code"),
            F("TAG", 16, 16, "RO", 0, "LAYER_TAG of the descriptor")]),
        R("LAST_DESC_LO", 0x044, "Descriptor address of the last layer, bits 31:0", [
            F("ADDR", 0, 32, "RO", 0, "address bits 31:0")]),
        R("LAST_DESC_HI", 0x048, "Descriptor address of the last layer, bits 39:32", [
            F("ADDR", 0, 8, "RO", 0, "address bits 39:32")]),
        R("LAST_OUT_BYTES", 0x04C, "Output bytes of the last layer", [
            F("BYTES", 0, 32, "RO", 0, "bytes written, all passes")]),
        R("LAST_OUT_CRC", 0x050, "Output CRC-32 of the last layer", [
            F("CRC", 0, 32, "RO", 0, "zlib CRC-32 of the output stream")]),
        R("LAST_KERNEL_CRC", 0x054, "Kernel CRC-32 of the last layer", [
            F("CRC", 0, 32, "RO", 0, "zlib CRC-32 of the kernel blob")]),
        R("MBIST_CTRL", 0x060, "MBIST port control", [
            F("PORT_ENABLE", 0, 1, "RW", 0, "the top-level MBIST port is ignored unless set"),
            F("ACTIVE", 1, 1, "RO", 0, "the MBIST port is enabled and its mbist_en is high")]),
        # ------------------------------------------------------------ lsn_safety
        R("ERR_STATUS", 0x080, "Error status, sticky", [
            F(n, b, 1, "W1C", 0, "%s (%s)" % (ES_DESC[n], es_class(b))) for b, n, _ in ES]),
        R("ERR_ENABLE", 0x084, "Error enables (1: the source is recorded and reported)", [
            F(n, b, 1, "RW", 1, "enable of ERR_STATUS." + n) for b, n, _ in ES]),
        R("ERR_FIRST", 0x088, "First error since ERR_STATUS was last all zero", [
            F("SRC", 0, 5, "RO", 0, "source (LSN_ES_* bit index)"),
            F("TAG", 8, 16, "RO", 0,
              "layer tag at the event; undefined before the chain's first descriptor "
              "is loaded"),
            F("VALID", 31, 1, "RO", 0, "a first error is held (ERR_STATUS is not zero)")]),
        R("ERR_FIRST_ADDR_LO", 0x08C, "First-error address, bits 31:0", [
            F("ADDR", 0, 32, "RO", 0, "bus byte address or RAM word address")]),
        R("ERR_FIRST_ADDR_HI", 0x090, "First-error address, bits 39:32", [
            F("ADDR", 0, 8, "RO", 0, "address bits 39:32")]),
        R("ECC_INJECT", 0x094, "SEC-DED error injection", [
            F("SINGLE", 0, INJ_NUM, "RW", 0,
              "flip one bit of codewords written, per RAM kind (LSN_INJ_*)"),
            F("DOUBLE", 8, INJ_NUM, "RW", 0,
              "flip two bits of codewords written, per RAM kind (LSN_INJ_*)"),
            F("ONCE", 16, 1, "RW", 0,
              "a kind's SINGLE and DOUBLE bits clear themselves after one injection")]),
        R("PAR_INJECT", 0x098, "Parity error injection", [
            F("PAR", 0, PINJ_NUM, "RW", 0, "invert the parity of words written (LSN_PINJ_*)"),
            F("ONCE", 16, 1, "RW", 0, "a target's bit clears itself after one injection")]),
        R("CE_COUNT", 0x09C, "Corrected-error count", [
            F("COUNT", 0, 32, "WCLR", 0, "enabled correctable events, saturating")]),
        R("FAULT_STATUS", 0x0A0, "Fault outputs", [
            F("CE", 0, 1, "RO", 0, "level of the fault_ce output"),
            F("UE", 1, 1, "RO", 0, "level of the fault_ue output")]),
        R("PERF_CTRL", 0x100, "Performance-counter control", [
            F("ENABLE", 0, 1, "RW", 1, "counters count while set"),
            F("SNAPSHOT", 1, 1, "W1P", 0, "copy every counter to its readable shadow at once"),
            F("CLEAR", 2, 1, "W1P", 0, "set every counter to zero (shadows keep their value)")]),
    ]
    for i, (n, d) in enumerate(PERF):
        off = PERF_BASE + 8 * i
        regs.append(R("PERF_%s_LO" % n, off, "Counter %s shadow, bits 31:0" % n,
                      [F("COUNT", 0, 32, "RO", 0, d + ": shadow bits 31:0")]))
        regs.append(R("PERF_%s_HI" % n, off + 4, "Counter %s shadow, bits 63:32" % n,
                      [F("COUNT", 0, 32, "RO", 0, d + ": shadow bits 63:32")]))
    return regs


def reg_access(reg):
    kinds = sorted(set(f["access"] for f in reg["fields"]))
    return "/".join(kinds)


def reg_reset(reg):
    """Reset value, or None when it depends on the configuration."""
    val = 0
    for f in reg["fields"]:
        if f["reset"] == "cfg":
            return None
        val |= (f["reset"] & ((1 << f["width"]) - 1)) << f["lsb"]
    return val


def reg_mask(reg):
    m = 0
    for f in reg["fields"]:
        m |= ((1 << f["width"]) - 1) << f["lsb"]
    return m


def check(regs):
    seen = {}
    names = set()
    for r in regs:
        off = r["offset"]
        if off % 4 or off > 0xFFF:
            sys.exit("bad offset %s" % r["name"])
        if off in seen:
            sys.exit("offset 0x%03X used by %s and %s" % (off, seen[off], r["name"]))
        seen[off] = r["name"]
        bits = 0
        for f in r["fields"]:
            m = ((1 << f["width"]) - 1) << f["lsb"]
            if f["lsb"] + f["width"] > 32 or bits & m:
                sys.exit("field overlap or overflow in %s.%s" % (r["name"], f["name"]))
            if f["access"] not in ACCESS:
                sys.exit("unknown access %s" % f["access"])
            bits |= m
        for n in ["LSN_R_" + r["name"]] + ["LSN_F_%s_%s" % (r["name"], f["name"])
                                            for f in r["fields"]]:
            if n in names:
                sys.exit("name collision " + n)
            names.add(n)


def header_lines(comment):
    return [comment + " Generated by sw/regmap.py from its register table: do not edit.",
            comment + " Run `python3 sw/regmap.py` after changing the table."]


def gen_vh(regs):
    o = ["// " + "-" * 76,
         "// lsn_regmap.vh: Lesath-NPU register map (APB offsets, fields, reset values).",
         header_lines("//")[0], header_lines("//")[1],
         "//",
         "// Include inside a module body after lsn_defs.vh; no include guard, like",
         "// lsn_defs.vh (localparams are module-scoped). Names:",
         "//   LSN_R_<REG>          12-bit byte offset",
         "//   LSN_R_<REG>_RST      reset value (configuration registers: not given)",
         "//   LSN_R_<REG>_MASK     implemented bits",
         "//   LSN_F_<REG>_<FIELD>  least significant bit of a field, _W its width",
         "// " + "-" * 76,
         "// A module includes the whole map and uses only its own registers:",
         "// unused localparams of this file are expected.",
         "/* verilator lint_off UNUSEDPARAM */",
         "localparam [11:0] LSN_R_SAFETY_FIRST = 12'h%03X;" % SAFETY_FIRST,
         "localparam [11:0] LSN_R_SAFETY_LAST  = 12'h%03X;" % SAFETY_LAST,
         "localparam integer LSN_R_PERF_NUM    = %d;" % len(PERF),
         ""]
    for r in regs:
        o.append("// %s (%s): %s" % (r["name"], reg_access(r), r["desc"]))
        o.append("localparam [11:0] LSN_R_%s = 12'h%03X;" % (r["name"], r["offset"]))
        rv = reg_reset(r)
        if rv is not None:
            o.append("localparam [31:0] LSN_R_%s_RST = 32'h%08X;" % (r["name"], rv))
        o.append("localparam [31:0] LSN_R_%s_MASK = 32'h%08X;" % (r["name"], reg_mask(r)))
        for f in r["fields"]:
            o.append("localparam integer LSN_F_%s_%s = %d;" % (r["name"], f["name"], f["lsb"]))
            o.append("localparam integer LSN_F_%s_%s_W = %d;" % (r["name"], f["name"],
                                                                 f["width"]))
        o.append("")
    o.append("/* verilator lint_on UNUSEDPARAM */")
    return "\n".join(o).rstrip() + "\n"


def gen_h(regs):
    o = ["/*",
         " * lsn_regs.h: Lesath-NPU register map for software.",
         " *" + header_lines("")[0],
         " *" + header_lines("")[1],
         " *",
         " * LSN_<REG>              byte offset from the block's APB base",
         " * LSN_<REG>_RESET        reset value",
         " * LSN_<REG>_<FIELD>_SHIFT / _MASK   field position and in-place mask",
         " */",
         "#ifndef LSN_REGS_H",
         "#define LSN_REGS_H",
         "",
         "#define LSN_ID_VALUE 0x4C534E01u",
         ""]
    for r in regs:
        o.append("/* %s (%s): %s */" % (r["name"], reg_access(r), r["desc"]))
        o.append("#define LSN_%s 0x%03Xu" % (r["name"], r["offset"]))
        rv = reg_reset(r)
        if rv is not None:
            o.append("#define LSN_%s_RESET 0x%08Xu" % (r["name"], rv))
        for f in r["fields"]:
            m = ((1 << f["width"]) - 1) << f["lsb"]
            o.append("#define LSN_%s_%s_SHIFT %du" % (r["name"], f["name"], f["lsb"]))
            o.append("#define LSN_%s_%s_MASK 0x%08Xu" % (r["name"], f["name"], m))
        o.append("")
    o.append("/* Perf counter k: LO at LSN_PERF_BASE + 8k, HI at + 4. */")
    o.append("#define LSN_PERF_BASE 0x%03Xu" % PERF_BASE)
    o.append("#define LSN_PERF_NUM %du" % len(PERF))
    for i, (n, _) in enumerate(PERF):
        o.append("#define LSN_PERF_IDX_%s %du" % (n, i))
    o.append("")
    o.append("/* Error sources: bit index in ERR_STATUS and ERR_ENABLE (lsn_defs.vh). */")
    for b, n, c in ES:
        o.append("#define LSN_ES_%s %du" % (n, b))
    o.append("#define LSN_ES_NUM %du" % ES_NUM)
    for k in ("CE", "UE", "LAYER"):
        o.append("#define LSN_ES_%s_MASK 0x%06Xu" % (k, DEF["LSN_ES_%s_MASK" % k][0]))
    o.append("")
    o.append("/* ECC injection kinds (ECC_INJECT bit) and parity targets (PAR_INJECT bit). */")
    for b, n in INJ:
        o.append("#define LSN_INJ_%s %du" % (n, b))
    for b, n in PINJ:
        o.append("#define LSN_PINJ_%s %du" % (n, b))
    o.append("")
    o.append("/* Layer status codes (LAST_STATUS.CODE). */")
    for v, n, c in sorted((v[0], k, v[1]) for k, v in DEF.items() if k.startswith("LSN_ST_")):
        o.append("#define %s 0x%02Xu" % (n, v))
    o.append("")
    o.append("#endif /* LSN_REGS_H */")
    return "\n".join(o) + "\n"


def rst_table(rows, widths):
    line = "  ".join("=" * w for w in widths)
    out = [line]
    for i, row in enumerate(rows):
        out.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
        if i == 0:
            out.append(line)
    out.append(line)
    return out


def gen_rst(regs):
    o = [".. " + header_lines("")[0].strip(),
         "   " + header_lines("")[1].strip(),
         "",
         "Register table",
         "--------------",
         "",
         "Offsets are APB byte addresses within the block (12 bits). Reset values",
         "marked *cfg* depend on the shipped configuration: front-camera /",
         "driver-monitor values are given in the field list.",
         ""]
    rows = [("offset", "name", "access", "reset", "description")]
    for r in regs:
        rv = reg_reset(r)
        rows.append(("0x%03X" % r["offset"], r["name"], reg_access(r),
                     "cfg" if rv is None else "0x%08X" % rv, r["desc"]))
    widths = [max(len(str(x[i])) for x in rows) for i in range(5)]
    o += rst_table(rows, widths)
    o.append("")
    cfg_vals = {"CFG_ID": ("0", "1"), "SLICES": ("8", "2"), "MACS": ("128", "32"),
                "PM_BANKS": ("8", "4"), "KB_WORDS": ("4096", "1024"),
                "AXI_BYTES": ("16", "8"), "PM_LINES_LOG2": ("15", "12"),
                "TRK_ROWS": ("512", "512"), "MAX_GROUPS": ("8", "8")}
    o.append("Fields")
    o.append("------")
    o.append("")
    for r in regs:
        title = "0x%03X %s" % (r["offset"], r["name"])
        o.append(title)
        o.append("~" * len(title))
        o.append("")
        rows = [("bits", "field", "access", "reset", "description")]
        for f in sorted(r["fields"], key=lambda f: -f["lsb"]):
            hi = f["lsb"] + f["width"] - 1
            bits = "%d" % hi if f["width"] == 1 else "%d:%d" % (hi, f["lsb"])
            if f["reset"] == "cfg":
                rs = "%s / %s" % cfg_vals[f["name"]]
            else:
                rs = "0x%X" % f["reset"]
            rows.append((bits, f["name"], f["access"], rs, f["desc"]))
        widths = [max(len(str(x[i])) for x in rows) for i in range(5)]
        o += rst_table(rows, widths)
        o.append("")
        o.append("Bits not listed read 0 and ignore writes.")
        o.append("")
    return "\n".join(o).rstrip() + "\n"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--check", action="store_true", help="fail if a generated file is stale")
    args = ap.parse_args()
    regs = build_map()
    check(regs)
    outs = {OUT_VH: gen_vh(regs), OUT_H: gen_h(regs), OUT_RST: gen_rst(regs)}
    stale = []
    for path, text in outs.items():
        old = open(path).read() if os.path.exists(path) else None
        if old != text:
            stale.append(os.path.relpath(path, ROOT))
            if not args.check:
                with open(path, "w") as fh:
                    fh.write(text)
    if args.check and stale:
        sys.exit("stale generated files: " + ", ".join(stale))
    for s in stale:
        print("wrote " + s)
    return 0


if __name__ == "__main__":
    sys.exit(main())
