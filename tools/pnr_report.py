#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of each unit, checked
# =============================================================================

import json
import re
import sys
from pathlib import Path

STEPS = ("synth", "flow", "signoff", "reference", "equivalence")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
FIGURES = ("reset_pins", "untimed_reset_pins", "cells", "macros", "die_area",
           "unrouted_nets", "wiring_faults")

# Late checks come under max_delay/setup headings and early ones under
# min_delay/hold, whatever the path group
CHECK_SIDE = {
    "setup": "max_delay/setup",
    "hold": "min_delay/hold",
    "recovery": "max_delay/setup",
    "removal": "min_delay/hold",
}

# RTL against the synthesized netlist, then that against the routed one
PROOFS = ("rtl", "route")

SLACK_LINE = re.compile(r"\s(-?\d+(?:\.\d+)?)\s+\((?:MET|VIOLATED)\)\s*$")
GROUP_LINE = re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$")

# Lines of an end-format check report that carry no figure
HEADER_LINES = (
    re.compile(r"^\s*Required\s+Actual\s*$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack\s*$"),
    re.compile(r"^-+$"),
    re.compile(r"^\[WARNING [A-Z]+-\d+\]"),
)


class Missing(Exception):
    pass


# =============================================================================
# Readers
# =============================================================================

def read_status(unit_dir):
    path = unit_dir / "status"
    if not path.is_file():
        raise Missing(f"{path} is missing")
    status = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or not words[1].lstrip("-").isdigit():
            raise Missing(f"{path}: line not understood: {line!r}")
        status[words[0]] = int(words[1])
    return status


def read_signoff(unit_dir):
    path = unit_dir / "signoff.rpt"
    if not path.is_file():
        raise Missing(f"{path} is missing")

    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)

    slacks = {}
    for corner in CORNERS:
        for check in CHECKS:
            lines = sections.get(f"{check} {corner}")
            if lines is None:
                raise Missing(f"{path}: no {check} section at corner {corner}")
            slacks[(check, corner)] = read_check(path, check, corner, lines)

    figures = {}
    for line in sections.get("figures", []):
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]
    for key in FIGURES:
        if key not in figures:
            raise Missing(f"{path}: no figure {key}")
    try:
        figures = {key: float(figures[key]) for key in FIGURES}
    except ValueError as error:
        raise Missing(f"{path}: {error}")
    return slacks, figures


def read_check(path, check, corner, lines):
    values = []
    for line in lines:
        if not line.strip() or any(pattern.search(line) for pattern in HEADER_LINES):
            continue
        group = GROUP_LINE.match(line)
        if group:
            if group.group(1) != CHECK_SIDE[check]:
                raise Missing(f"{path}: {check} {corner} holds a {group.group(1)} report")
            continue
        match = SLACK_LINE.search(line)
        if not match:
            raise Missing(f"{path}: {check} {corner}: line not understood: {line.strip()!r}")
        values.append(float(match.group(1)))
    if not values:
        raise Missing(f"{path}: no {check} slack at corner {corner}")
    return min(values)


def read_route_drc(unit_dir, unit):
    flow = unit_dir / "flow"
    metrics_path = flow / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    report_path = flow / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    if not metrics_path.is_file():
        raise Missing(f"{metrics_path} is missing")
    if not report_path.is_file():
        raise Missing(f"{report_path} is missing")

    metrics = json.loads(metrics_path.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise Missing(f"{metrics_path}: no router DRC count")
    errors = int(metrics["detailedroute__route__drc_errors"])

    # The report lists one violation per entry that names its type
    listed = sum(1 for line in report_path.read_text().splitlines()
                 if line.startswith("violation type"))
    return max(errors, listed)


def read_verdicts(unit_dir):
    path = unit_dir / "eq" / "verdict.txt"
    if not path.is_file():
        raise Missing(f"{path} is missing")
    verdicts = {}
    for line in path.read_text().splitlines():
        job, _, text = line.partition(" ")
        match = re.match(r"(\S+) \(exit (\d+)\)", text)
        verdicts[job] = (match.group(1), int(match.group(2))) if match else (text, None)
    for job in PROOFS:
        if job not in verdicts:
            raise Missing(f"{path}: no verdict of the {job} proof")
    return verdicts


# =============================================================================
# Checks
# =============================================================================

def check_unit(build_dir, unit):
    unit_dir = build_dir / unit
    faults = []
    row = {"unit": unit}

    try:
        status = read_status(unit_dir)
    except Missing as error:
        return row, [str(error)]
    for step in STEPS:
        if step not in status:
            faults.append(f"step {step} did not run")
        elif status[step] != 0:
            faults.append(f"step {step} ended with status {status[step]}")

    try:
        slacks, figures = read_signoff(unit_dir)
        row.update(figures)
        for (check, corner), slack in slacks.items():
            row[f"{check}_{corner}"] = slack
            if slack < 0:
                faults.append(f"{check} slack {slack:.2f} ps at corner {corner}")
        if figures["reset_pins"] == 0:
            faults.append("no asynchronous set or clear pin fed from a port or register")
        if figures["untimed_reset_pins"] != 0:
            faults.append(f"{figures['untimed_reset_pins']:.0f} set or clear pins "
                          "without recovery or removal timing")
        if figures["unrouted_nets"] != 0:
            faults.append(f"{figures['unrouted_nets']:.0f} nets unrouted")
        if figures["wiring_faults"] != 0:
            faults.append(f"{figures['wiring_faults']:.0f} wiring faults")
    except Missing as error:
        faults.append(str(error))

    try:
        row["drc"] = read_route_drc(unit_dir, unit)
        if row["drc"] != 0:
            faults.append(f"{row['drc']} router DRC violations")
    except (Missing, ValueError) as error:
        faults.append(str(error))

    try:
        verdicts = read_verdicts(unit_dir)
        row["equivalence"] = " ".join(verdicts[job][0] for job in PROOFS)
        for job in PROOFS:
            verdict, code = verdicts[job]
            if code != 0 or verdict != "EQUIVALENT":
                faults.append(f"{job} proof {verdict}, exit {code}")
    except Missing as error:
        faults.append(str(error))

    return row, faults


# =============================================================================
# Table
# =============================================================================

COLUMNS = (
    ("Unit",           "unit",              "{}"),
    ("Cells",          "cells",             "{:.0f}"),
    ("Macros",         "macros",            "{:.0f}"),
    ("Die um2",        "die_area",          "{:.1f}"),
    ("Setup WC ps",    "setup_WC",          "{:.2f}"),
    ("Hold WC ps",     "hold_WC",           "{:.2f}"),
    ("Setup BC ps",    "setup_BC",          "{:.2f}"),
    ("Hold BC ps",     "hold_BC",           "{:.2f}"),
    ("Recovery WC ps", "recovery_WC",       "{:.2f}"),
    ("Removal WC ps",  "removal_WC",        "{:.2f}"),
    ("Recovery BC ps", "recovery_BC",       "{:.2f}"),
    ("Removal BC ps",  "removal_BC",        "{:.2f}"),
    ("Reset pins",     "reset_pins",        "{:.0f}"),
    ("Unrouted",       "unrouted_nets",     "{:.0f}"),
    ("Wiring",         "wiring_faults",     "{:.0f}"),
    ("DRC",            "drc",               "{}"),
    ("Equivalence",    "equivalence",       "{}"),
)


def print_table(rows):
    cells = [[title for title, _, _ in COLUMNS]]
    for row in rows:
        cells.append([form.format(row[key]) if key in row else "-"
                      for _, key, form in COLUMNS])
    widths = [max(len(line[column]) for line in cells) for column in range(len(COLUMNS))]
    for index, line in enumerate(cells):
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
        if index == 0:
            print("  ".join("-" * width for width in widths))


def main(argv):
    if len(argv) < 3:
        print("usage: pnr_report.py BUILD_DIR UNIT ...", file=sys.stderr)
        return 2
    build_dir = Path(argv[1])

    rows = []
    failures = []
    for unit in argv[2:]:
        row, faults = check_unit(build_dir, unit)
        rows.append(row)
        failures.extend(f"{unit}: {fault}" for fault in faults)

    print_table(rows)
    if failures:
        print()
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    print()
    print(f"PASS {len(rows)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
