#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a scratch copy and run its test
# =============================================================================

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "suite", "module", "result", "note"]

# Notes that clear a survivor
CLEARED = ("equivalent", "waived")
MAX_WAIVED = 2


# =============================================================================
# Table
# =============================================================================

def read_table(path):
    header, rows = [], []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
            continue
        cells = line.split("\t")
        if cells[0] == "id":
            continue
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"{path}: row {cells[0]} has {len(cells)} cells")
        rows.append(dict(zip(COLUMNS, cells)))
    return header, rows


def write_table(path, header, rows):
    lines = header + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# Scratch copy
# =============================================================================

def make_copy(row, work):
    tree = work / "tree"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml")
    for part in ("rtl", "dv", "sw"):
        shutil.copytree(ROOT / part, tree / part, ignore=ignore)
    shutil.rmtree(tree / "dv" / "mutants", ignore_errors=True)

    # Check the old text, then apply the fault
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        found = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return None, "line gone"
        note = f"moved to line {found[0]}"
        number = found[0]
        row["moved"] = number
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))

    # Run the row's test module only
    spec_path = tree / "dv" / "tests" / row["suite"] / "suite.json"
    spec = json.loads(spec_path.read_text())
    if row["module"] not in spec["modules"]:
        return None, f"module {row['module']} not in {row['suite']}"
    spec["modules"] = [row["module"]]
    spec_path.write_text(json.dumps(spec, indent=2) + "\n")
    return tree, note


# =============================================================================
# One mutant
# =============================================================================

def run_one(row, out_root, sims, timeout):
    work = out_root / row["id"]
    start = time.monotonic()
    tree, note = make_copy(row, work)
    if tree is None:
        return row["id"], "error", note, 0.0

    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
    env.pop("PYTHONPATH", None)
    command = [sys.executable, str(tree / "dv" / "run_tests.py"), "--out", str(work / "build"),
               "--sims", sims, "--jobs", "1", row["suite"]]
    log_path = work / "run.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=tree, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return row["id"], "timeout", note, time.monotonic() - start
    elapsed = time.monotonic() - start

    summary = log_path.read_text()
    sim_logs = "".join(p.read_text(errors="replace") for p in (work / "build").glob("*/*/run.log"))
    started = "Running tests" in sim_logs
    if code == 0 and re.search(r"^ok ", summary, re.M):
        return row["id"], "survived", note, elapsed
    if not started:
        return row["id"], "no build", note, elapsed
    if re.search(r"^FAIL .*(no results|no test ran)", summary, re.M):
        # The simulation started but left no results, for example a crash
        return row["id"], "error", note or "simulation left no results", elapsed
    if re.search(r"^FAIL ", summary, re.M):
        return row["id"], "killed", note, elapsed
    return row["id"], "error", note or f"runner exit {code}", elapsed


def apply_only(options):
    _, rows = read_table(pathlib.Path(options.table))
    chosen = [r for r in rows if r["id"] in options.ids]
    if len(chosen) != 1:
        raise SystemExit("--apply takes exactly one mutant id")
    work = pathlib.Path(options.apply).resolve()
    tree, note = make_copy(chosen[0], work / "scratch")
    if tree is None:
        raise SystemExit(f"{chosen[0]['id']}: {note}")
    for name, source in (("gate", tree / "rtl"), ("gold", ROOT / "rtl")):
        shutil.rmtree(work / name, ignore_errors=True)
        shutil.copytree(source, work / name / "rtl")
    shutil.rmtree(work / "scratch")
    return 0


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, default all")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--sims", default="sim")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds per mutant")
    parser.add_argument("--no-update", action="store_true", help="leave the table unchanged")
    parser.add_argument("--apply", metavar="DIR",
                        help="write the RTL with one mutant to DIR/gate and without it to DIR/gold")
    options = parser.parse_args()

    if options.apply:
        return apply_only(options)

    if not os.environ.get("SIM_COCOTB_HOOK") and "sim" in options.sims.split(","):
        raise SystemExit("SIM_COCOTB_HOOK is not set")
    table = pathlib.Path(options.table)
    header, rows = read_table(table)
    selected = [r for r in rows if not options.ids or r["id"] in options.ids]
    if not selected:
        raise SystemExit("no mutant selected")

    out_root = pathlib.Path(options.out).resolve()
    out_root.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    results = {}
    for row in selected:
        row.pop("moved", None)
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, r, out_root, options.sims, options.timeout)
                   for r in selected]
        for future in concurrent.futures.as_completed(futures):
            ident, result, note, elapsed = future.result()
            results[ident] = result
            extra = f"  ({note})" if note else ""
            print(f"{ident}  {result:<9} {elapsed:6.0f} s{extra}", flush=True)
    total = time.monotonic() - start

    # A moved line keeps its row, under its new number
    for row in rows:
        if row["id"] in results:
            row["result"] = results[row["id"]]
            if "moved" in row:
                row["line"] = str(row.pop("moved"))
    if not options.no_update:
        write_table(table, header, rows)

    # Summary over the whole table, so that cleared survivors are counted once
    counts = {}
    for row in rows:
        counts[row["result"]] = counts.get(row["result"], 0) + 1
    waived = [r for r in rows if r["result"] == "survived" and r["note"].startswith("waived")]
    open_survivors = [r["id"] for r in rows
                      if r["result"] == "survived" and not r["note"].startswith(CLEARED)]
    unevaluated = [r["id"] for r in rows if r["id"] in results
                   and results[r["id"]] not in ("killed", "survived")]
    print(", ".join(f"{n} {k}" for k, n in sorted(counts.items())) + f" in {total:.0f} s")
    failed = False
    if open_survivors:
        print("survived without proof or waiver: " + " ".join(open_survivors))
        failed = True
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} waivers, at most {MAX_WAIVED} allowed")
        failed = True
    if unevaluated:
        print("not evaluated: " + " ".join(unevaluated))
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
