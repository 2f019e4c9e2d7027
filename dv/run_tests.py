#!/usr/bin/env python3
# =============================================================================
# run_tests.py : cocotb suite runner for both simulators
# =============================================================================

import argparse
import concurrent.futures
import contextlib
import json
import multiprocessing
import os
import pathlib
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parent.parent
SUITES = ROOT / "dv" / "tests"
SEED = 20261220
KNOWN = ROOT / "dv" / "known_failures.txt"

# Verilator model builds. One compile job of the fhc_top model with coverage
# peaks near 0.3 GiB, so each job is given 0.5 GiB.
COMPILE_JOBS    = 2
COMPILE_JOB_GIB = 0.5


# =============================================================================
# Suite discovery
# =============================================================================

def load_suites(selected):
    suites = []
    for path in sorted(SUITES.glob("**/suite.json")):
        name = str(path.parent.relative_to(SUITES))
        if selected and not any(name == s or name.startswith(s + "/") for s in selected):
            continue
        spec = json.loads(path.read_text())
        spec["name"] = name
        spec["dir"] = path.parent
        add_bind_sources(spec)
        suites.append(spec)
    return suites


# Coverage runs bind the cover points into a block's top level.
# FHC_BIND_SOURCES lists the extra files, separated by spaces, for the suites
# that compile the block's whole file list FHC_BIND_LIST.
def add_bind_sources(spec):
    extra = os.environ.get("FHC_BIND_SOURCES", "").split()
    if extra and os.environ.get("FHC_BIND_LIST") in spec["sources"]:
        spec["sources"] = list(spec["sources"]) + extra


# A file named by two lists (a shared primitive in both blocks of a system
# testbench) is compiled once, at its first place.
def expand_sources(entries):
    files = []
    for entry in entries:
        path = ROOT / entry
        if path.suffix == ".f":
            for line in path.read_text().splitlines():
                line = line.split("//")[0].strip()
                if line:
                    files.append(str((ROOT / line).resolve()))
        else:
            files.append(str(path))
    return list(dict.fromkeys(files))


# =============================================================================
# Result parsing
# =============================================================================

def load_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                suite, sim, module, test = line.split()[:4]
                known[(suite, sim, module, test)] = True
    return known


def read_results(xml_path):
    if not xml_path.exists():
        return None
    passed = failed = 0
    names = []
    for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            names.append(case.get("name"))
        elif case.find("skipped") is None:
            passed += 1
    return passed, failed, names


# =============================================================================
# Netlist runs
# =============================================================================

# Suites with the sim "netlist" run the synthesized top on the team simulator
# through a hook of their own, and only when --sims names it (make gls). The
# netlist and the cell models come from FHC_NETLIST_SOURCES, separated by
# spaces.
TEAM_HOOKS = {"sim": "SIM_COCOTB_HOOK", "netlist": "SIM_NETLIST_HOOK"}


def netlist_sources():
    extra = os.environ.get("FHC_NETLIST_SOURCES", "").split()
    if not extra:
        raise RuntimeError("FHC_NETLIST_SOURCES is not set")
    return extra


# =============================================================================
# Build slots
# =============================================================================

# Parallel model builds are bounded by the memory that is free at the start,
# to keep a machine with many cores and little memory out of swap. Each
# worker takes the shared semaphore from the pool initializer.
BUILD_SLOTS = contextlib.nullcontext()


def available_gib():
    try:
        for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    except (OSError, ValueError, IndexError):
        pass
    return None


def build_slots(jobs):
    gib = available_gib()
    if gib is None:
        return 1, "free memory unknown"
    slots = int(gib // (COMPILE_JOBS * COMPILE_JOB_GIB))
    return max(1, min(jobs, slots)), f"{gib:.1f} GiB free"


def use_build_slots(semaphore):
    global BUILD_SLOTS
    BUILD_SLOTS = semaphore


# =============================================================================
# Simulators
# =============================================================================

# A suite may take test modules from other suite folders ("paths", relative
# to the repository) and hand settings to its tests ("env"), so that one set
# of modules runs against another configuration of a block.
def module_paths(suite):
    return [str(suite["dir"])] + [str(ROOT / path) for path in suite.get("paths", [])]


def environment(suite):
    env = dict(os.environ)
    paths = [str(ROOT / "dv")] + module_paths(suite)
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    env["COCOTB_RANDOM_SEED"] = str(SEED)
    env.update({name: str(value) for name, value in suite.get("env", {}).items()})
    return env


def run_team_sim(suite, module, build, log, sim="sim"):
    # The simulator's own command line lives in the tools hook.
    variable = TEAM_HOOKS[sim]
    hook = os.environ.get(variable)
    if not hook:
        raise RuntimeError(f"{variable} is not set")
    work = build / module
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    sources = expand_sources(suite["sources"])
    if sim == "netlist":
        sources += netlist_sources()
    filelist = work / "sources.f"
    filelist.write_text("\n".join(sources) + "\n")
    command = [hook, str(work), suite["toplevel"], str(filelist), module, str(SEED)]
    result = subprocess.run(command, cwd=work, env=environment(suite),
                            stdout=log, stderr=subprocess.STDOUT)
    return result.returncode, work / "results.xml"


# Verilation runs on one thread. With more than one verilate job, Verilator
# 5.052 stopped with an internal fault in about 1% of the builds of fhc_top
# (4 of 300) and never in 360 builds on one, so only the C++ compile runs in
# parallel.
def build_verilator(suite, build):
    import cocotb_tools.runner
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = COMPILE_JOBS
    runner = cocotb_tools.runner.get_runner("verilator")
    args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "--x-assign", "unique", "--x-initial", "unique",
            "-O2", "--verilate-jobs", "1", "--build-jobs", str(COMPILE_JOBS)]
    if os.environ.get("FHC_COVERAGE"):
        args += ["--coverage-line", "--coverage-user"]
    with BUILD_SLOTS:
        runner.build(sources=expand_sources(suite["sources"]),
                     hdl_toplevel=suite["toplevel"], build_dir=str(build / "verilator"),
                     build_args=args, always=True)
    return runner


def run_verilator(suite, module, build, log, runner):
    # The runner hands sys.path, not PYTHONPATH, to the simulated Python.
    for path in reversed([str(ROOT / "dv")] + module_paths(suite)):
        if path in sys.path:
            sys.path.remove(path)
        sys.path.insert(0, path)
    test_dir = build / ("verilator_" + module)
    test_dir.mkdir(parents=True, exist_ok=True)
    names = {"PYTHONPATH", "COCOTB_RANDOM_SEED"} | set(suite.get("env", {}))
    os.environ.update({k: v for k, v in environment(suite).items() if k in names})
    xml = test_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    code = 0
    try:
        runner.test(hdl_toplevel=suite["toplevel"], test_module=module,
                    build_dir=str(build / "verilator"), test_dir=str(test_dir),
                    results_xml=str(xml),
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"])
    except Exception as error:  # a failed run is read back from the results file
        print(f"runner: {error}", file=log, flush=True)
        code = 1
    return code, xml


def run_suite_sim(suite, sim, out_root):
    build = out_root / suite["name"].replace("/", "_") / sim
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "run.log"
    lines = []
    with open(log_path, "w") as log:
        # Child processes write to fds 1 and 2, so point those at the log.
        saved = os.dup(1), os.dup(2)
        sys.stdout.flush()
        sys.stderr.flush()
        os.dup2(log.fileno(), 1)
        os.dup2(log.fileno(), 2)
        try:
            total_pass, total_fail = run_modules(suite, sim, build, log, lines)
        finally:
            sys.stdout.flush()
            sys.stderr.flush()
            os.dup2(saved[0], 1)
            os.dup2(saved[1], 2)
    lines.append(f"     log {log_path}")
    return total_pass, total_fail, lines


def run_modules(suite, sim, build, log, lines):
    total_pass = total_fail = 0

    # One Verilator model serves every module of the suite. A model that
    # fails to build fails each module and is not built again.
    runner = None
    built = sim in TEAM_HOOKS
    if not built:
        try:
            runner = build_verilator(suite, build)
            built = True
        except Exception as error:
            print(f"runner: model build failed: {error}", file=log, flush=True)

    for module in suite["modules"]:
        try:
            if sim in TEAM_HOOKS:
                code, xml = run_team_sim(suite, module, build, log, sim)
            elif built:
                code, xml = run_verilator(suite, module, build, log, runner)
            else:
                code, xml = 1, build / "missing.xml"
        except Exception as error:
            print(f"runner: {error}", file=log)
            code, xml = 1, build / "missing.xml"
        result = read_results(xml)
        if result is None:
            cause = f"exit {code}" if built else "model build failed"
            lines.append(f"FAIL {suite['name']} {sim} {module}: no results ({cause})")
            total_fail += 1
            continue
        passed, failed, names = result
        known = load_known()
        expected = [n for n in names if (suite["name"], sim, module, n) in known]
        if expected:
            lines.append(f"known {suite['name']} {sim} {module}: {', '.join(expected)}")
            names = [n for n in names if n not in expected]
            failed -= len(expected)
            if code != 0 and not names:
                code = 0
        if passed + failed + len(expected) == 0:
            lines.append(f"FAIL {suite['name']} {sim} {module}: no test ran")
            total_fail += 1
            continue
        if code != 0 and failed == 0:
            lines.append(f"FAIL {suite['name']} {sim} {module}: exit {code} "
                         "(assertion or simulator error)")
            failed = 1
        elif failed:
            lines.append(f"FAIL {suite['name']} {sim} {module}: {', '.join(names)}")
        else:
            lines.append(f"ok   {suite['name']} {sim} {module}: {passed} passed")
        total_pass += passed
        total_fail += failed
    return total_pass, total_fail


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="*", help="suite names, default all")
    parser.add_argument("--sims", default="sim,verilator")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--out", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--builds", type=int, default=0,
                        help="Verilator model builds at once, default set by free memory")
    options = parser.parse_args()

    suites = load_suites(options.suites)
    if not suites:
        print("no suite found")
        print("0 passed, 1 failed")
        return 1
    wanted = options.sims.split(",")
    jobs = [(s, sim) for s in suites for sim in s.get("sims", ["sim"]) if sim in wanted]
    out_root = pathlib.Path(options.out).resolve()
    total_pass = total_fail = 0

    if options.builds > 0:
        builds, reason = options.builds, "set by --builds"
    else:
        builds, reason = build_slots(options.jobs)
    if any(sim == "verilator" for _, sim in jobs):
        print(f"model builds: at most {builds} at once ({reason})", flush=True)

    context = multiprocessing.get_context("spawn")
    semaphore = context.BoundedSemaphore(builds)
    with concurrent.futures.ProcessPoolExecutor(max_workers=options.jobs, mp_context=context,
                                                initializer=use_build_slots,
                                                initargs=(semaphore,),
                                                max_tasks_per_child=1) as pool:
        futures = [pool.submit(run_suite_sim, s, sim, out_root) for s, sim in jobs]
        for future in futures:
            passed, failed, lines = future.result()
            total_pass += passed
            total_fail += failed
            print("\n".join(lines), flush=True)
    if total_pass + total_fail == 0:
        total_fail = 1
    print(f"{total_pass} passed, {total_fail} failed")
    return 1 if total_fail else 0


if __name__ == "__main__":
    sys.exit(main())
