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

WORST_PATHS = 5

NUMBER = r"(-?\d+(?:\.\d+)?)"
MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.MULTILINE)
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
    module = find(rf"^Module (\S+): period {NUMBER}", text, "period in estimate.rpt")
    paths = re.findall(rf"^Path from (\S+) to (\S+): .*, slack {NUMBER}$", text, re.MULTILINE)
    if not paths:
        raise ReportError("no path in estimate.rpt")
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    return {"top": module.group(1), "period": float(module.group(2)), "start": start,
            "end": end, "slack": float(slack)}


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
        if match.group(2) in units:
            raise ReportError(f"unit {match.group(2)} twice in unit_area.rpt")
        units[match.group(2)] = {
            "module": match.group(1),
            "cells": int(match.group(3)),
            "registers": int(match.group(4)),
            "area": float(match.group(5)),
        }
    return units


def parse_hierarchy(folder, top):
    """Unit instances of the top, read from the netlist: each instance of a
    module that the netlist itself defines, by instance name."""
    text = read(folder, f"{top}.v")
    bodies = {}
    starts = list(MODULE.finditer(text))
    for index, match in enumerate(starts):
        end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
        bodies[match.group(1)] = text[match.end():end]
    if top not in bodies:
        raise ReportError(f"no module {top} in {top}.v")
    units = {}
    for match in INSTANCE.finditer(bodies[top]):
        module, instance = match.groups()
        if module in bodies and module != top:
            units[instance.lstrip("\\")] = module.split("$")[0]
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


def parse_units(folder, instances):
    text = read(folder, "units.rpt")
    blocks = {}
    current = None
    for line in text.splitlines():
        if line.startswith("Unit "):
            words = line.split()
            if len(words) != 4:
                raise ReportError(f"unit line not understood: {line}")
            current = words[2]
            if current in blocks:
                raise ReportError(f"unit {current} twice in units.rpt")
            blocks[current] = [] if words[3] != "none" else None
        elif current is not None and blocks[current] is not None:
            blocks[current].append(line)
    extra = sorted(set(blocks) - set(instances))
    if extra:
        raise ReportError("units.rpt holds units that unit_area.rpt lacks: " + ", ".join(extra))
    paths = {}
    for instance in instances:
        if instance not in blocks:
            raise ReportError(f"no path section for {instance} in units.rpt")
        paths[instance] = parse_path(blocks[instance]) if blocks[instance] is not None else None
    return paths


def parse_paths(folder):
    text = read(folder, "paths.rpt")
    blocks = re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE)
    paths = [parse_path(block.splitlines()) for block in blocks if block.startswith("Endpoint ")]
    if not paths:
        raise ReportError("no endpoint in paths.rpt")
    return sorted(paths, key=lambda path: path["slack"])


def parse_design_rules(folder):
    text = read(folder, "design_rules.rpt")
    rules = {}
    for rule in ("max_slew", "max_capacitance", "max_fanout"):
        match = find(rf"^{rule}: (\d+) nets are over the limit$", text,
                     f"{rule} line in design_rules.rpt")
        rules[rule] = int(match.group(1))
    return rules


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
    hierarchy = parse_hierarchy(folder, estimate["top"])
    worst_paths = parse_paths(folder)
    design_rules = parse_design_rules(folder)

    if cells["cells"] != results["cells"]:
        raise ReportError(f"cell counts disagree: {cells['cells']} and {results['cells']}")

    # Every unit of the netlist and the top itself need their own lines. A
    # unit that synthesis emptied may keep a line without a netlist module.
    if unit_area.get("top", {}).get("module") != estimate["top"]:
        raise ReportError(f"no line for the top {estimate['top']} in unit_area.rpt")
    for instance, module in hierarchy.items():
        if instance not in unit_area:
            raise ReportError(f"no area line for {module} {instance} in unit_area.rpt")
        if unit_area[instance]["module"] != module:
            raise ReportError(f"unit {instance} is {module} in the netlist and "
                              f"{unit_area[instance]['module']} in unit_area.rpt")
    for instance, area in unit_area.items():
        if instance != "top" and instance not in hierarchy and area["cells"]:
            raise ReportError(f"unit {instance} of unit_area.rpt holds cells but is not "
                              "in the netlist")
    if sum(area["cells"] for area in unit_area.values()) != results["cells"]:
        raise ReportError("unit cells do not add up to the cell count of results.rpt")
    unit_paths = parse_units(folder, list(unit_area))

    print(f"Synthesis of {estimate['top']} at the slow corner (ASAP7 RVT, SS), "
          f"period {estimate['period']:.0f} ps")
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
    width = max(len(instance) for instance in unit_area)
    header = (f"  {'unit':<18} {'instance':<{width}} {'cells':>7} {'flops':>7} {'area':>9} "
              f"{'slack':>9} {'depth':>5}  start -> end")
    print(header)
    failing = []
    for instance, area in unit_area.items():
        path = unit_paths[instance]
        row = (f"  {area['module']:<18} {instance:<{width}} {area['cells']:>7} "
               f"{area['registers']:>7} {area['area']:>9.1f}")
        if path is None:
            print(f"{row} {'-':>9} {'-':>5}  no timed endpoint")
            continue
        print(f"{row} {path['slack']:>9.1f} {path['depth']:>5}  {path['start']} -> {path['end']}")
        if path["slack"] < 0:
            failing.append(instance)
    print()

    print("Worst paths (slack in ps, depth in cells)")
    print()
    for path in worst_paths[:WORST_PATHS]:
        print(f"  {path['slack']:>9.1f} {path['depth']:>5}  {path['start']} -> {path['end']}")
    print()

    print("Design rules (nets over the limit)")
    print()
    for rule, count in design_rules.items():
        print(f"  {rule:<18} {count:>7}")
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
