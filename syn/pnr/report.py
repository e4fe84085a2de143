#!/usr/bin/env python3
"""Layout summary"""

import json
import re
import sys
from pathlib import Path

MAX_CELLS = 40000
MAX_MEMORY_GB = 18.0
CHECKS = (("setup", "WC"), ("setup", "BC"), ("hold", "WC"), ("hold", "BC"))

SIZE = re.compile(r"pnr: cells (\d+) macros (\d+) area ([\d.]+) core [\d.]+ utilization ([\d.]+)$")
UNROUTED = re.compile(r"pnr: unrouted (\d+)$")
CHECK = re.compile(r"pnr: (setup|hold) (\S+) (WC|BC) (-?[\d.]+) (\S+) (\S+)$")
MACRO = re.compile(r"pnr: macro (\S+) \S+ at \S+ \S+ (\S+)$")
MACRO_CHECK = re.compile(r"pnr: macro_(?:in|out) (setup|hold) (\S+) (WC|BC) (-?[\d.]+) \S+ \S+$")
RELEASE = re.compile(r"pnr: (recovery|removal) (WC|BC) (-?[\d.]+) \S+ \S+$")
UNCERTAINTY = re.compile(r"pnr: uncertainty (WC|BC) (setup|hold) ([\d.]+|none)$")
CROSSING = re.compile(r"pnr: crossing (WC|BC) (\S+) (\S+) (\w+) (\d+) paths(?: (-?[\d.]+))?$")
SKEW = re.compile(r"pnr: gray (WC|BC) (\S+) \d+ bits skew (-?[\d.]+) bound ([\d.]+)$")
KNOWN = re.compile(r"pnr: (unrouted net \S+|macro_(in|out) \S+ \S+ (WC|BC) none|done"
                   r"|(recovery|removal|crossing) (WC|BC) none)$")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
HEADER = ("block", "clock", "cells syn/routed", "area um2", "util %", "setup WC", "setup BC",
          "hold WC", "hold BC", "recovery", "removal", "uncertainty", "DRC", "unrouted", "min",
          "GB")


def read_block(work, block):
    """Collect the figures of one block, raising OSError or ValueError on a gap"""
    logs = work / "logs" / "asap7" / block / "base"
    stat = (work / "reports" / "asap7" / block / "base" / "synth_stat.txt").read_text()
    timing = (logs / "pnr_timing.log").read_text().splitlines()
    route = json.loads((logs / "5_2_route.json").read_text())
    figures = {"checks": {}, "faults": [], "drc": int(route["detailedroute__route__drc_errors"]),
               "release": {}, "uncertainty": {}, "skews": 0}
    figures["synth_cells"] = [int(match[1]) for line in stat.splitlines()
                              if (match := SYNTH_CELLS.match(line))][-1]

    # Parse every line of the timing script
    for line in (line for line in timing if line.startswith("pnr: ")):
        if match := SIZE.match(line):
            figures["size"] = match.groups()
        elif match := UNROUTED.match(line):
            figures["unrouted"] = int(match[1])
        elif match := CHECK.match(line):
            figures["checks"][match[2], match[1], match[3]] = (float(match[4]), match[5], match[6])
        elif match := MACRO.match(line):
            figures["macros"] = figures.get("macros", 0) + 1
            if match[2] not in ("PLACED", "FIRM", "LOCKED"):
                figures["faults"].append(f"macro {match[1]} is {match[2]}")
        elif match := MACRO_CHECK.match(line):
            figures["macro_checks"] = figures.get("macro_checks", 0) + 1
            if float(match[4]) < 0:
                figures["faults"].append(f"macro pin {match[1]} {match[4]} ps at {match[3]} "
                                         f"on {match[2]}")
        elif match := RELEASE.match(line):
            figures["release"][match[1], match[2]] = float(match[3])
        elif match := UNCERTAINTY.match(line):
            figures["uncertainty"][match[2]] = match[3]
        elif match := CROSSING.match(line):
            if match[6] is not None and float(match[6]) < 0:
                figures["faults"].append(f"crossing {match[4]} {match[2]} to {match[3]} "
                                         f"{match[6]} ps at {match[1]}")
        elif match := SKEW.match(line):
            figures["skews"] += 1
            if float(match[3]) >= float(match[4]):
                figures["faults"].append(f"pointer skew {match[3]} ps of {match[2]} at "
                                         f"{match[1]}, bound {match[4]} ps")
        elif not KNOWN.match(line):
            raise ValueError(f"unparsed line: {line}")
    for section in ("size", "unrouted"):
        if section not in figures:
            raise ValueError(f"no {section} section in the timing log")
    if "pnr: done" not in timing or not figures["checks"]:
        raise ValueError("timing log ends early or has no timing checks")
    for (check, scene), slack in figures["release"].items():
        if slack < 0:
            figures["faults"].append(f"{check} {slack:.1f} ps at {scene}")
    if sorted(figures["uncertainty"]) != ["hold", "setup"]:
        raise ValueError("no uncertainty section in the timing log")
    if figures.get("macros") and not figures.get("macro_checks"):
        figures["faults"].append("no timing on the macro pins")

    # Add up the run time and take the peak memory of the flow steps
    steps = [match.groups() for log in sorted(logs.glob("[0-9]*.log"))
             for match in ELAPSED.finditer(log.read_text(errors="replace"))]
    if not steps:
        raise ValueError("no step times in the flow logs")
    figures["minutes"] = sum(int(h or 0) * 60 + int(m) + float(s) / 60 for h, m, s, _ in steps)
    figures["memory"] = max(int(kb) for *_, kb in steps) / 1024 / 1024
    return figures


def block_rows(work, block):
    """Return the table rows and the faults of one block"""
    try:
        figures = read_block(work, block)
    except (OSError, ValueError, KeyError, IndexError) as error:
        return [(block, "-", "not run or incomplete") + ("",) * 13], [f"{block}: {error}"]
    cells, macros, area, utilization = figures["size"]
    faults = [f"{block}: {fault}" for fault in figures["faults"]]
    if figures["synth_cells"] > MAX_CELLS:
        faults.append(f"{block}: {figures['synth_cells']} synthesized cells, above {MAX_CELLS}")
    if figures["drc"] or figures["unrouted"]:
        faults.append(f"{block}: {figures['drc']} DRC violations, {figures['unrouted']} unrouted")
    if figures["memory"] > MAX_MEMORY_GB:
        faults.append(f"{block}: peak memory {figures['memory']:.1f} GB")

    def release(check):
        slacks = [slack for (name, _), slack in figures["release"].items() if name == check]
        return f"{min(slacks):+.1f}" if slacks else "none"

    rows = []
    for clock in sorted({clock for clock, _, _ in figures["checks"]}):
        slacks = []
        for check, scene in CHECKS:
            entry = figures["checks"].get((clock, check, scene))
            if entry is None:
                faults.append(f"{block}: no {check} figure of {clock} at {scene}")
                slacks.append("missing")
                continue
            slack, start, end = entry
            slacks.append(f"{slack:+.1f}")
            if slack < 0:
                faults.append(f"{block}: {check} {slack:.1f} ps of {clock} at {scene}, "
                              f"{start} to {end}")
        rows.append((block, clock, f"{figures['synth_cells']}/{cells}"
                     + (f" +{macros}M" if int(macros) else ""), area, utilization, *slacks,
                     release("recovery"), release("removal"),
                     f"{figures['uncertainty']['setup']}/{figures['uncertainty']['hold']}",
                     str(figures["drc"]), str(figures["unrouted"]),
                     f"{figures['minutes']:.1f}", f"{figures['memory']:.1f}"))
    return rows, faults


def main():
    if len(sys.argv) < 3:
        print("usage: report.py WORK_DIR BLOCK...")
        return 2
    work = Path(sys.argv[1])
    rows, faults = [HEADER], []
    for block in sys.argv[2:]:
        block_table, block_faults = block_rows(work, block)
        rows += block_table
        faults += block_faults

    # Print the table and every fault
    widths = [max(len(row[column]) for row in rows) for column in range(len(HEADER))]
    for row in rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    for fault in faults:
        print(f"FAIL {fault}")
    print(f"pnr report: {len(sys.argv) - 2} blocks, {len(faults)} faults")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
