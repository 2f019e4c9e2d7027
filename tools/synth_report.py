#!/usr/bin/env python3
# =============================================================================
# synth_report.py : summary of the gatesyn reports
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

MEMORY_LIMIT_BITS = 4096
MACRO_PREFIXES = ("fakeram", "fakeregfile")

UNITS = [
    ("fhc_ingress", "u_ingress"),
    ("fhc_prb_exponent", "u_prb_exponent"),
    ("fhc_bfp_bank", "u_bfp_bank"),
    ("fhc_mulaw_enc", "u_mulaw_enc"),
    ("fhc_modcomp", "u_modcomp"),
    ("fhc_inline_check", "u_inline_check"),
    ("fhc_select_pack", "u_select_pack"),
    ("fhc_regs", "u_regs"),
    ("fhc_top", "top"),
]

NUMBER = r"(-?\d+(?:\.\d+)?)"
ARC = re.compile(
    r"^\s*-?[\d.]+\s+-?[\d.]+\s+[\^v]\s+\d+\s+[\d.]+\s+[\d.]+\s+"
    r"(\S+)\s+->\s+(\S+)\s+\((\S+)\)\s+\S+\s*$"
)


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def find(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {what} found")
    return match


# =============================================================================
# Parsers
# =============================================================================

def parse_results(folder):
    text = read(folder, "results.rpt")
    return {
        "cells": int(find(r"^cells (\d+)$", text, "cell count in results.rpt").group(1)),
        "registers": int(find(r"^registers (\d+)$", text, "register count in results.rpt").group(1)),
        "area": float(find(rf"^area {NUMBER}$", text, "area in results.rpt").group(1)),
        "worst_slack": float(find(rf"^worst slack {NUMBER}$", text, "worst slack in results.rpt").group(1)),
        "tns": float(find(rf"^total negative slack {NUMBER}$", text, "TNS in results.rpt").group(1)),
    }


def parse_cells(folder):
    text = read(folder, "cells.rpt")
    total = find(rf"^\s*(\d+)\s+{NUMBER} cells$", text, "cell total in cells.rpt")
    sequential = find(rf"used for sequential elements: {NUMBER}", text, "sequential area in cells.rpt")
    macros = []
    for match in re.finditer(rf"^\s*(\d+)\s+{NUMBER}\s+(\S+)$", text, re.MULTILINE):
        if match.group(3).startswith(MACRO_PREFIXES):
            macros.append((match.group(3), int(match.group(1)), float(match.group(2))))
    return {
        "cells": int(total.group(1)),
        "area": float(total.group(2)),
        "sequential_area": float(sequential.group(1)),
        "macros": macros,
    }


def check_log(folder):
    text = read(folder, "synth.log")
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError("synthesis log holds errors:\n  " + "\n  ".join(errors))
    find(r"^Note: \[FLOW-040\] ", text, "FLOW-040 note in synth.log")


def parse_estimate(folder):
    text = read(folder, "estimate.rpt")
    period = find(rf"^Module \S+: period {NUMBER}", text, "period in estimate.rpt").group(1)
    paths = re.findall(rf"^Path from (\S+) to (\S+): .*, slack {NUMBER}$", text, re.MULTILINE)
    if not paths:
        raise ReportError("no path in estimate.rpt")
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    return {"period": float(period), "start": start, "end": end, "slack": float(slack)}


def parse_memories(folder):
    text = read(folder, "memories.rpt")
    memories = []
    for line in text.splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits, (.*)$", line)
        if not match:
            raise ReportError(f"memory line not understood: {line}")
        module, name, depth, width, bits, ports = match.groups()
        memories.append({
            "name": name,
            "depth": int(depth),
            "width": int(width),
            "bits": int(bits),
            "ports": ports,
        })
    return sorted(memories, key=lambda memory: -memory["bits"])


def parse_unit_area(folder):
    text = read(folder, "unit_area.rpt")
    units = {}
    for line in text.splitlines():
        match = re.match(rf"^(\S+)\s+(\S+)\s+(\d+)\s+(\d+)\s+{NUMBER}$", line)
        if not match:
            raise ReportError(f"unit area line not understood: {line}")
        units[match.group(1)] = {
            "cells": int(match.group(3)),
            "registers": int(match.group(4)),
            "area": float(match.group(5)),
        }
    return units


def parse_path(lines):
    path = {"depth": 0}
    instances = []
    for line in lines:
        if line.startswith("Endpoint "):
            match = re.match(rf"^Endpoint (\S+), slack {NUMBER}$", line)
            if not match:
                raise ReportError(f"endpoint line not understood: {line}")
            path["end"] = match.group(1)
            path["slack"] = float(match.group(2))
        elif line.startswith("Startpoint "):
            path["start"] = line.split()[1].rstrip(",")
        elif "slack (" in line:
            path["reported"] = True
        else:
            arc = ARC.match(line)
            if arc:
                instance = arc.group(1).rsplit("/", 1)[0]
                if instance != path.get("start", "").rsplit("/", 1)[0] and instance not in instances:
                    instances.append(instance)
    if "end" not in path or "start" not in path or not path.get("reported"):
        raise ReportError("path report incomplete:\n  " + "\n  ".join(lines[:3]))
    path["depth"] = len(instances)
    return path


def parse_units(folder):
    text = read(folder, "units.rpt")
    blocks = {}
    current = None
    for line in text.splitlines():
        if line.startswith("Unit "):
            words = line.split()
            if len(words) != 4:
                raise ReportError(f"unit line not understood: {line}")
            current = words[1]
            blocks[current] = [] if words[3] != "none" else None
        elif current is not None and blocks[current] is not None:
            blocks[current].append(line)
    paths = {}
    for module, _ in UNITS:
        if module not in blocks:
            raise ReportError(f"no path section for {module} in units.rpt")
        paths[module] = parse_path(blocks[module]) if blocks[module] is not None else None
    return paths


def parse_paths(folder):
    text = read(folder, "paths.rpt")
    endpoints = re.findall(rf"^Endpoint (\S+), slack {NUMBER}$", text, re.MULTILINE)
    if not endpoints:
        raise ReportError("no endpoint in paths.rpt")
    return [(name, float(slack)) for name, slack in endpoints]


# =============================================================================
# Summary
# =============================================================================

def summarize(folder):
    results = parse_results(folder)
    cells = parse_cells(folder)
    check_log(folder)
    estimate = parse_estimate(folder)
    memories = parse_memories(folder)
    unit_area = parse_unit_area(folder)
    unit_paths = parse_units(folder)
    worst_paths = parse_paths(folder)

    if cells["cells"] != results["cells"]:
        raise ReportError(f"cell counts disagree: {cells['cells']} and {results['cells']}")

    print(f"Synthesis at the slow corner (ASAP7 RVT, SS), period {estimate['period']:.0f} ps")
    print()
    rows = [
        ("Worst setup slack, ideal clock (ps)", f"{results['worst_slack']:.1f}"),
        ("Total negative slack (ps)", f"{results['tns']:.1f}"),
        ("Slack by the layout estimate (ps)", f"{estimate['slack']:.1f}"),
        ("Cells", f"{results['cells']}"),
        ("Flip-flops", f"{results['registers']}"),
        ("Area (um2)", f"{results['area']:.1f}"),
        ("Sequential area (um2)", f"{cells['sequential_area']:.1f}"),
    ]
    for label, value in rows:
        print(f"  {label:<38} {value:>12}")
    print()
    print(f"  Latest path of the estimate: {estimate['start']} -> {estimate['end']}")
    print()

    print("Units (worst path by endpoint, depth in cells)")
    print()
    header = f"  {'unit':<18} {'cells':>7} {'flops':>7} {'area':>9} {'slack':>9} {'depth':>5}  start -> end"
    print(header)
    failing = []
    for module, instance in UNITS:
        if module not in unit_area:
            raise ReportError(f"no area line for {module} in unit_area.rpt")
        area = unit_area[module]
        path = unit_paths[module]
        if path is None:
            print(f"  {module:<18} {area['cells']:>7} {area['registers']:>7} {area['area']:>9.1f} {'-':>9} {'-':>5}  no timed endpoint")
            continue
        print(f"  {module:<18} {area['cells']:>7} {area['registers']:>7} {area['area']:>9.1f} "
              f"{path['slack']:>9.1f} {path['depth']:>5}  {path['start']} -> {path['end']}")
        if path["slack"] < 0:
            failing.append(module)
    print()

    print("Worst endpoints")
    print()
    for name, slack in worst_paths:
        print(f"  {slack:>9.1f}  {name}")
    print()

    print("Memories built from flip-flops")
    print()
    flagged = []
    if not memories:
        print("  none")
    for memory in memories:
        mark = ""
        if memory["bits"] > MEMORY_LIMIT_BITS:
            mark = f"  OVER {MEMORY_LIMIT_BITS} BITS, NOT A MACRO"
            flagged.append(memory["name"])
        print(f"  {memory['name']:<48} {memory['depth']:>5} x {memory['width']:<5} {memory['bits']:>7} bits{mark}")
    print()

    print("Macros")
    print()
    if not cells["macros"]:
        print("  none")
    for name, count, area in cells["macros"]:
        print(f"  {name:<48} {count:>5} {area:>9.1f} um2")
    print()

    if failing:
        print("Units with negative slack: " + ", ".join(failing))
    if flagged:
        print(f"Memories over {MEMORY_LIMIT_BITS} bits outside macros: " + ", ".join(flagged))
    return flagged


def main():
    parser = argparse.ArgumentParser(description="Summarize the reports of one synthesis run.")
    parser.add_argument("folder", type=Path)
    parser.add_argument("--strict-memories", action="store_true",
                        help="exit 1 when a memory over the limit is built from flip-flops")
    options = parser.parse_args()
    try:
        flagged = summarize(options.folder)
    except ReportError as error:
        print(f"synthesis report: {error}", file=sys.stderr)
        return 2
    if flagged and options.strict_memories:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
