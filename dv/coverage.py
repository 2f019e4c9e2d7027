#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover point figures of the RTL
# =============================================================================

import argparse
import fnmatch
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SUITES = ROOT / "dv" / "tests"
TARGET = 90.0

# Each block is measured over its own file list, suites, cover points and
# exclusions. A suite belongs to the block whose package it compiles.
BLOCKS = {
    "engine": {
        "top":        "fhc_top",
        "rtl_list":   "rtl/fhc.f",
        "package":    "rtl/fhc_pkg.sv",
        "bind":       "dv/cover/fhc_cover.sv",
        "exclusions": "dv/cover/exclusions.txt",
    },
    "txw": {
        "top":        "fhc_txw_top",
        "rtl_list":   "rtl/fhc_txw.f",
        "package":    "rtl/fhc_txw_pkg.sv",
        "bind":       "dv/cover/fhc_txw_cover.sv",
        "exclusions": "dv/cover/txw_exclusions.txt",
    },
    "bfw": {
        "top":        "fhc_bfw_top",
        "rtl_list":   "rtl/fhc_bfw.f",
        "package":    "rtl/fhc_bfw_pkg.sv",
        "bind":       "dv/cover/fhc_bfw_cover.sv",
        "exclusions": "dv/cover/bfw_exclusions.txt",
    },
    "ru": {
        "top":        "fhc_ru_top",
        "rtl_list":   "rtl/fhc_ru.f",
        "package":    "rtl/fhc_ru_pkg.sv",
        "bind":       "dv/cover/fhc_ru_cover.sv",
        "exclusions": "dv/cover/ru_exclusions.txt",
    },
}

RTL_LIST = PACKAGE = BIND_SOURCE = EXCLUSIONS = TOP = None


def select_block(name):
    global RTL_LIST, PACKAGE, BIND_SOURCE, EXCLUSIONS, TOP
    block = BLOCKS[name]
    RTL_LIST = ROOT / block["rtl_list"]
    PACKAGE = block["package"]
    BIND_SOURCE = block["bind"]
    EXCLUSIONS = ROOT / block["exclusions"]
    TOP = block["top"]

COVER_DECL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
ENTRY = re.compile(r'^(\S+)\s+("[^"]+"|[^\s:/]+(?::[A-Za-z_]\w*)?)(?:/(\w+))?\s+(\S.*)$')


class CoverageError(Exception):
    pass


# =============================================================================
# Test run
# =============================================================================

def block_suites():
    names = []
    for path in sorted(SUITES.glob("**/suite.json")):
        spec = json.loads(path.read_text())
        sources = list(spec["sources"])
        for entry in spec["sources"]:
            if entry.endswith(".f"):
                sources += [line.split("//")[0].strip()
                            for line in (ROOT / entry).read_text().splitlines()]
        if PACKAGE in sources:
            names.append(str(path.parent.relative_to(SUITES)))
    return names


def expected_modules(selected):
    modules = []
    for path in sorted(SUITES.glob("**/suite.json")):
        name = str(path.parent.relative_to(SUITES))
        if selected and not any(name == s or name.startswith(s + "/") for s in selected):
            continue
        spec = json.loads(path.read_text())
        if "verilator" in spec.get("sims", ["sim"]) and name in block_suites():
            for module in spec["modules"]:
                modules.append((name, module))
    return modules


def run_tests(out, suites, jobs):
    env = dict(os.environ)
    env["FHC_COVERAGE"] = "1"
    env["FHC_BIND_SOURCES"] = BIND_SOURCE
    env["FHC_BIND_LIST"] = str(RTL_LIST.relative_to(ROOT))
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--sims", "verilator",
               "--out", str(out), "--jobs", str(jobs)] + list(suites or block_suites())
    print("running:", " ".join(command), flush=True)
    return subprocess.run(command, cwd=ROOT, env=env).returncode


def find_data(out, modules):
    files = []
    for suite, module in modules:
        path = out / suite.replace("/", "_") / "verilator" / f"verilator_{module}" / "coverage.dat"
        if not path.is_file():
            raise CoverageError(f"no coverage data for {suite} {module}: {path}")
        files.append((suite, module, path))
    return files


def merge(files, merged):
    command = ["verilator_coverage", "--write", str(merged)] + [str(f[2]) for f in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise CoverageError(f"verilator_coverage failed: {result.stderr.strip()}")


# =============================================================================
# Coverage data
# =============================================================================

def parse_data(path):
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise CoverageError(f"{path}:{number}: unreadable line: {line[:80]!r}")
        fields = {}
        for pair in match.group(1).split("\x01"):
            if not pair:
                continue
            if "\x02" not in pair:
                raise CoverageError(f"{path}:{number}: unreadable field {pair!r}")
            key, value = pair.split("\x02", 1)
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: no '{key}' field")
        if not fields["l"].isdigit():
            raise CoverageError(f"{path}:{number}: line '{fields['l']}' is not a number")
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def relative(name):
    path = pathlib.Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def rtl_files():
    files = []
    for line in RTL_LIST.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and line != PACKAGE:
            files.append(line)
    return files


def collect(points, wanted):
    """Merges the points of every instance and build into one per source
    location, keyed by file, line, column, type and kind."""
    merged = {}
    units = {}
    for point in points:
        name = relative(point["f"])
        if name not in wanted or point["t"] not in ("line", "branch"):
            continue
        key = (name, int(point["l"]), point.get("n", ""), point["t"],
               point.get("o", ""), point.get("S", ""))
        merged[key] = merged.get(key, 0) + point["count"]
        hier = point.get("h", "").split(".")
        if hier[0] == TOP:
            unit = hier[1] if len(hier) > 1 else TOP
            units.setdefault(unit, set()).add(name)
    return merged, units


# =============================================================================
# Exclusions
# =============================================================================

def guarded_regions(lines, guard):
    """Line ranges of every ifndef GUARD region, nested conditionals included."""
    regions, stack = [], []
    for number, line in enumerate(lines, 1):
        words = line.split()
        if words and words[0] in ("`ifdef", "`ifndef"):
            stack.append((number, words[0] == "`ifndef" and len(words) > 1
                          and words[1] == guard))
        elif words and words[0] == "`endif" and stack:
            first, wanted = stack.pop()
            if wanted:
                regions.append((first, number))
    return regions


def function_region(lines, name):
    pattern = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    for number, line in enumerate(lines, 1):
        if pattern.match(line):
            for last in range(number, len(lines) + 1):
                if lines[last - 1].strip().startswith("endfunction"):
                    return [(number, last)]
    return []


def resolve_place(name, place):
    """Line ranges of one file named by a place field."""
    lines = (ROOT / name).read_text().splitlines()
    if place.startswith("ifndef:"):
        return guarded_regions(lines, place.split(":", 1)[1])
    if place.startswith("function:"):
        return function_region(lines, place.split(":", 1)[1])
    if place.startswith('"'):
        text = place.strip('"')
        return [(n, n) for n, line in enumerate(lines, 1) if text in line]
    match = RANGE.match(place)
    first = int(match.group(1))
    last = int(match.group(2) or first)
    return [(first, last)]


def load_exclusions(known_files, known_covers):
    entries, covers = [], {}
    if not EXCLUSIONS.is_file():
        raise CoverageError(f"{EXCLUSIONS} is missing")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{EXCLUSIONS.name}:{number}"
        match = ENTRY.match(text)
        if not match:
            raise CoverageError(f"{where}: needs a file or 'cover', a place or name, "
                                "and a reason")
        target, place, kind, reason = match.groups()
        if target == "cover":
            if place not in known_covers:
                raise CoverageError(f"{where}: no cover point named {place}")
            covers[place] = reason
            continue
        files = sorted(f for f in known_files if fnmatch.fnmatch(f, target))
        if not files:
            raise CoverageError(f"{where}: {target} names no RTL file of {RTL_LIST.name}")
        if not (place.startswith(("ifndef:", "function:", '"')) or RANGE.match(place)):
            raise CoverageError(f"{where}: '{place}' is not a line, range, ifndef:GUARD, "
                                "function:NAME or quoted text")
        ranges = {name: resolve_place(name, place) for name in files}
        if not any(ranges.values()):
            raise CoverageError(f"{where}: {place} names no source lines")
        for spans in ranges.values():
            if any(last < first for first, last in spans):
                raise CoverageError(f"{where}: range {place} runs backwards")
        entries.append({"ranges": ranges, "kind": kind, "reason": reason,
                        "where": where, "matched": 0})
    return entries, covers


def apply_exclusions(merged, exclusions):
    kept = {}
    for key, count in merged.items():
        name, line = key[0], key[1]
        excluded = False
        for entry in exclusions:
            spans = entry["ranges"].get(name, [])
            if (any(first <= line <= last for first, last in spans)
                    and entry["kind"] in (None, key[4])):
                entry["matched"] += 1
                excluded = True
        if not excluded:
            kept[key] = count
    stale = [entry["where"] for entry in exclusions if not entry["matched"]]
    if stale:
        raise CoverageError("exclusions that match no coverage point: " + ", ".join(stale))
    return kept


# =============================================================================
# Cover points
# =============================================================================

def declared_covers():
    names = []
    for line in (ROOT / BIND_SOURCE).read_text().splitlines():
        match = COVER_DECL.match(line)
        if match:
            names.append(match.group(1))
    if not names:
        raise CoverageError(f"no cover points declared in {BIND_SOURCE}")
    return names


def cover_counts(points, names, strict=True):
    counts = {}
    for point in points:
        if point["t"] != "user" or relative(point["f"]) != BIND_SOURCE:
            continue
        label = point.get("o", "")
        for name in names:
            if label == name or label.endswith("." + name) or label.startswith(name + " "):
                counts[name] = counts.get(name, 0) + point["count"]
    missing = [name for name in names if name not in counts]
    if missing and strict:
        raise CoverageError("cover points absent from the data: " + ", ".join(missing))
    return counts


# =============================================================================
# Report
# =============================================================================

def figures(points):
    result = {}
    for kind in ("line", "branch"):
        counts = [count for key, count in points.items() if key[3] == kind]
        result[kind] = (sum(1 for count in counts if count), len(counts))
    return result


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(pair):
    hit, total = pair
    if not total:
        return f"{'0/0':>11} {'-':>6}"
    return f"{f'{hit}/{total}':>11} {percent(hit, total):5.1f}%"


def table(title, rows):
    print()
    print(title)
    print(f"  {'':28} {'lines':>18} {'branches':>18}")
    for name, result in rows:
        print(f"  {name:28} {cell(result['line'])} {cell(result['branch'])}")


def missed_listing(points, path):
    with open(path, "w") as listing:
        for key in sorted(points):
            if not points[key]:
                name, line, column, kind, what, span = key
                listing.write(f"{name}:{line} {kind} {what} {span}\n")


def report(points, units, covers, hit_by, cover_exclusions, out):
    files = sorted({key[0] for key in points})
    table("Per file", [(name, figures({k: v for k, v in points.items() if k[0] == name}))
                       for name in files])
    unit_rows = []
    for unit in sorted(units):
        members = units[unit]
        unit_rows.append((unit, figures({k: v for k, v in points.items() if k[0] in members})))
    table(f"Per unit of {TOP} (files used by the unit)", unit_rows)
    total = figures(points)
    table("Total", [("rtl", total)])

    missed = out / "missed.txt"
    missed_listing(points, missed)
    print(f"\nUncovered points are listed in {missed}")

    print("\nCover points (count, state, modules that hit it)")
    failures = []
    for name, count in covers.items():
        state = "hit" if count else "MISSED"
        if not count and name in cover_exclusions:
            state = f"excluded: {cover_exclusions[name]}"
        elif not count:
            failures.append(f"cover point {name} missed")
        print(f"  {name:28} {count:>9}  {state:8} {' '.join(hit_by.get(name, []))}")

    for kind, label in (("line", "lines"), ("branch", "branches")):
        hit, all_points = total[kind]
        if not all_points:
            failures.append(f"no {label} in the data")
        elif percent(hit, all_points) < TARGET:
            failures.append(f"{label} {percent(hit, all_points):.1f}% below {TARGET:.0f}%")
    return failures


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="*", help="suite names, default all of the block")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--no-run", action="store_true",
                        help="report on the data of an earlier run in --out")
    options = parser.parse_args()
    select_block(options.block)

    out = pathlib.Path(options.out).resolve()
    tests = out / "tests"
    failures = []
    try:
        modules = expected_modules(options.suites)
        if not modules:
            raise CoverageError("no Verilator suite selected")
        if not options.no_run:
            shutil.rmtree(tests, ignore_errors=True)
            if run_tests(tests, options.suites, options.jobs) != 0:
                failures.append("test run failed")
        data = find_data(tests, modules)
        merged_path = out / "coverage.dat"
        merge(data, merged_path)
        points = parse_data(merged_path)

        wanted = set(rtl_files())
        cover_names = declared_covers()
        exclusions, cover_exclusions = load_exclusions(wanted, set(cover_names))
        merged, units = collect(points, wanted)
        if not merged:
            raise CoverageError("no RTL points in the data")
        absent = sorted(wanted - {key[0] for key in merged})
        if absent:
            print("RTL files without coverage points: " + ", ".join(absent))
        kept = apply_exclusions(merged, exclusions)
        print(f"{len(data)} coverage files merged into {merged_path}, "
              f"{len(merged) - len(kept)} points excluded")
        covers = cover_counts(points, cover_names)
        hit_by = {}
        for suite, module, path in data:
            spec_path = SUITES / suite / "suite.json"
            if spec_path.is_file() and str(RTL_LIST.relative_to(ROOT)) in \
                    json.loads(spec_path.read_text())["sources"]:
                counts = cover_counts(parse_data(path), cover_names, strict=False)
                for name, count in counts.items():
                    if count:
                        hit_by.setdefault(name, []).append(f"{suite}/{module}")
        failures += report(kept, units, covers, hit_by, cover_exclusions, out)
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        failures.append(str(error))

    print()
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    print("coverage targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
