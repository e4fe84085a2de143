#!/usr/bin/env python3
"""Layout results per block."""

import json
import re
import sys
from pathlib import Path

MAX_CELLS = 40000
MAX_MEMORY_GB = 18.0
SCENES = ("WC", "BC")

SIZE = re.compile(
    r"pnr: cells (\d+) macros (\d+) area ([\d.]+) core ([\d.]+) utilization ([\d.]+)$")
UNROUTED = re.compile(r"pnr: unrouted (\d+)$")
UNROUTED_NET = re.compile(r"pnr: unrouted net (\S+)$")
CHECK = re.compile(r"pnr: (setup|hold) (\S+) (WC|BC) (-?[\d.]+) (\S+) (\S+)$")
MACRO = re.compile(r"pnr: macro (\S+) (\S+) at ([\d.]+) ([\d.]+) (\S+)$")
MACRO_CHECK = re.compile(
    r"pnr: (macro_in|macro_out) (setup|hold) (\S+) (WC|BC) (-?[\d.]+) (\S+) (\S+)$")
MACRO_NONE = re.compile(r"pnr: (macro_in|macro_out) (setup|hold) (\S+) (WC|BC) none$")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
ELAPSED = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")


class Missing(Exception):
    pass


def read_timing(path):
    """Parse the lines that the timing script prints."""
    if not path.is_file():
        raise Missing(f"no timing log {path}")
    result = {"checks": {}, "macros": [], "macro_checks": [], "errors": []}
    done = False
    for line in path.read_text().splitlines():
        if not line.startswith("pnr: "):
            continue
        if match := SIZE.match(line):
            result["size"] = [float(value) for value in match.groups()]
        elif match := UNROUTED.match(line):
            result["unrouted"] = int(match.group(1))
        elif UNROUTED_NET.match(line):
            pass
        elif match := CHECK.match(line):
            check, clock, scene, slack, start, end = match.groups()
            result["checks"][(clock, scene, check)] = (float(slack), start, end)
        elif match := MACRO.match(line):
            result["macros"].append(match.groups())
        elif match := MACRO_CHECK.match(line):
            side, check, inst, scene, slack, start, end = match.groups()
            result["macro_checks"].append((inst, side, check, scene, float(slack), start, end))
        elif MACRO_NONE.match(line):
            pass
        elif line == "pnr: done":
            done = True
        else:
            result["errors"].append(f"unparsed line: {line}")
    if not done:
        result["errors"].append("timing log ends before its last section")
    for key in ("size", "unrouted"):
        if key not in result:
            result["errors"].append(f"timing log has no {key} section")
    return result


def read_drc(path):
    """Take the router's violation count from its metrics."""
    if not path.is_file():
        raise Missing(f"no route metrics {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise Missing(f"{path} has no {key}")
    return int(metrics[key])


def read_synth_cells(path):
    """Take the cell count of the synthesized block."""
    if not path.is_file():
        raise Missing(f"no synthesis report {path}")
    counts = [int(match.group(1)) for line in path.read_text().splitlines()
              if (match := SYNTH_CELLS.match(line))]
    if not counts:
        raise Missing(f"{path} has no cell count")
    return counts[-1]


def read_run(log_dir):
    """Add up the step times and take the peak memory of the flow logs."""
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        if log.name.startswith("pnr_timing"):
            continue
        for line in log.read_text(errors="replace").splitlines():
            if match := ELAPSED.search(line):
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        raise Missing(f"no step times in {log_dir}")
    return seconds, peak_kb / 1024 / 1024


def report_block(work, block):
    """Print the figures of one block and return its faults."""
    log_dir = work / "logs" / "asap7" / block / "base"
    faults = []
    try:
        report_dir = work / "reports" / "asap7" / block / "base"
        synth_cells = read_synth_cells(report_dir / "synth_stat.txt")
        timing = read_timing(log_dir / "pnr_timing.log")
        drc = read_drc(log_dir / "5_2_route.json")
        seconds, memory_gb = read_run(log_dir)
    except Missing as error:
        print(f"{block}: {error}")
        return [f"{block}: {error}"]
    faults += [f"{block}: {error}" for error in timing["errors"]]
    if "size" not in timing or "unrouted" not in timing:
        return faults

    cells, macros, area, core, utilization = timing["size"]
    print(f"{block}: {synth_cells} cells synthesized, {int(cells)} routed "
          f"({int(macros)} macros), {area:.1f} um2, "
          f"utilization {utilization:.1f}%, DRC {drc}, unrouted {timing['unrouted']}, "
          f"{seconds / 60:.1f} min, {memory_gb:.2f} GB")
    if synth_cells > MAX_CELLS:
        faults.append(f"{block}: {synth_cells} cells synthesized, above {MAX_CELLS}")
    if drc > 0:
        faults.append(f"{block}: {drc} router DRC violations")
    if timing["unrouted"] > 0:
        faults.append(f"{block}: {timing['unrouted']} unrouted nets")
    if memory_gb > MAX_MEMORY_GB:
        faults.append(f"{block}: peak memory {memory_gb:.1f} GB, above {MAX_MEMORY_GB}")

    # Every clock needs a setup and a hold figure at both corners
    clocks = sorted({clock for clock, _, _ in timing["checks"]})
    if not clocks:
        faults.append(f"{block}: no timing checks")
    for clock in clocks:
        for scene in SCENES:
            figures = []
            for check in ("setup", "hold"):
                entry = timing["checks"].get((clock, scene, check))
                if entry is None:
                    faults.append(f"{block}: no {check} figure for {clock} at {scene}")
                    figures.append(f"{check} missing")
                    continue
                slack, start, end = entry
                figures.append(f"{check} {slack:+.1f} ps")
                if slack < 0:
                    faults.append(f"{block}: {check} {slack:.1f} ps at {scene} on {clock}, "
                                  f"from {start} to {end}")
            print(f"  {clock} {scene}: {', '.join(figures)}")

    # Macros must be placed and appear in the timing
    for inst, master, x, y, status in timing["macros"]:
        print(f"  macro {inst} ({master}) at {x}, {y}, {status}")
        if status not in ("PLACED", "FIRM", "LOCKED"):
            faults.append(f"{block}: macro {inst} is {status}")
    for inst, side, check, scene, slack, start, end in timing["macro_checks"]:
        if slack < 0:
            faults.append(f"{block}: {side} {check} {slack:.1f} ps at {scene} on {inst}, "
                          f"from {start} to {end}")
    if timing["macros"]:
        worst = {}
        for inst, side, check, scene, slack, _, _ in timing["macro_checks"]:
            key = (side, check, scene)
            worst[key] = min(slack, worst.get(key, slack))
        for (side, check, scene), slack in sorted(worst.items()):
            print(f"  macro pins {side.split('_')[1]} {check} {scene}: {slack:+.1f} ps")
        if not worst:
            faults.append(f"{block}: no macro pin timing")
    return faults


def main():
    if len(sys.argv) < 3:
        print("usage: report.py WORK_DIR BLOCK...")
        return 2
    work = Path(sys.argv[1])
    faults = []
    for block in sys.argv[2:]:
        faults += report_block(work, block)
    for fault in faults:
        print(f"FAIL {fault}")
    print(f"pnr report: {len(sys.argv) - 2} blocks, {len(faults)} faults")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
