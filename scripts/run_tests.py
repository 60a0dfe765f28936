#!/usr/bin/env python3
"""Run the test list in parallel and print one pass/fail summary."""
import argparse
import os
import re
import subprocess
import sys
import threading
import time
import zlib
import xml.etree.ElementTree as ET
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
COSTS = ROOT / "dv" / "test_costs.tsv"
RUN_COCOTB = ROOT / "tools" / "run_cocotb.sh"

# Jobs with no measured cost start first, so a new test is never left for last
UNKNOWN_COST = 1e9
# Cases of a split entry share one simulator run up to about this many CPU
# seconds, so the build and the imports are paid once per pack
PACK_CPU = 240
# Start-up of one simulator run where none has been recorded for the entry
START_UP_CPU = 25
# Exit status of run_cocotb.sh when the simulator itself failed
SIM_FAILED = 2
# Top-level cases start from random flop values before reset. The values are
# drawn once per simulator run, so each such case runs alone.
RANDOM_START_TOPS = {"mch_top"}


def random_start(entry):
    return entry["kind"] == "cocotb" and entry["top"] in RANDOM_START_TOPS


def random_start_seed(entry, case):
    return zlib.crc32(f"{entry['name']}.{case}".encode()) % 1000000 + 1


def cocotb_cases(module_file):
    text = module_file.read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\n\s*async def (\w+)", text)


def module_files(entry):
    folders = [ROOT / p for p in entry.get("pythonpath", [])]
    for module in entry["module"].split(","):
        for folder in folders:
            if (folder / f"{module}.py").exists():
                yield folder / f"{module}.py"
                break


def case_cost(costs, entry, case):
    return costs.get(f"{entry['name']}.{case}")


def start_up_cost(costs, entry):
    return costs.get(f"{entry['name']} (start-up)", START_UP_CPU)


def pack(entry, cases, costs, random):
    """Group the cases of a split entry into simulator runs of about PACK_CPU.

    A case with no recorded cost, one over PACK_CPU and one that the entry
    keeps alone runs by itself. The rest go best fit, longest first, and
    every run keeps the cases in file order.
    """
    alone = set(entry.get("alone", []))
    single, packed = [], []
    for case in cases:
        cost = case_cost(costs, entry, case)
        if random or case in alone or cost is None or cost > PACK_CPU:
            single.append(case)
        else:
            packed.append((cost, case))
    groups = []
    for cost, case in sorted(packed, key=lambda item: -item[0]):
        fits = [group for group in groups if group[0] + cost <= PACK_CPU]
        if fits:
            group = max(fits, key=lambda group: group[0])
            group[0] += cost
            group[1].append(case)
        else:
            groups.append([cost, [case]])
    runs = [[case] for case in single] + [group[1] for group in groups]
    return [[case for case in cases if case in run] for run in runs]


def cocotb_job(entry, cases, name=None):
    if name is None and len(cases) == 1:
        name = f"{entry['name']}.{cases[0]}"
    elif name is None:
        name = f"{entry['name']}.{cases[0]}+{len(cases) - 1}"
    # A pack gets the time that its cases had as runs of their own, so a slow
    # case never times out only because it shares a run
    return dict(entry, cases=cases, job=name, filter=True,
                timeout=entry.get("timeout", 1200) * len(cases))


def expand(entry, cases, costs, random):
    """Simulator runs of an entry: packs of cases for split cocotb entries, one
    run per case with --case or a random start, else one run of the whole
    entry."""
    if entry["kind"] != "cocotb":
        return [] if cases else [dict(entry, job=entry["name"])]
    found = [case for path in module_files(entry) for case in cocotb_cases(path)]
    random = random and random_start(entry)
    if cases:
        found = [case for case in found if case in cases]
        if not found:
            return []
        if not entry.get("split") and not random:
            return [cocotb_job(entry, found, entry["name"])]
    if entry.get("split") or random:
        jobs = [cocotb_job(entry, run) for run in pack(entry, found, costs, random or cases)]
    else:
        jobs = [dict(entry, cases=found, job=entry["name"])]
    for job in jobs:
        if random:
            job["random_start_seed"] = random_start_seed(entry, job["cases"][0])
    return jobs


def job_cost(job, costs):
    if not job.get("split") or "cases" not in job:
        return costs.get(job["job"], UNKNOWN_COST)
    known = [case_cost(costs, job, case) for case in job["cases"]]
    if None in known:
        return UNKNOWN_COST
    return start_up_cost(costs, job) + sum(known)


def read_costs():
    costs = {}
    if COSTS.exists():
        for line in COSTS.read_text().splitlines():
            if line and not line.startswith("#"):
                name, seconds = line.split("\t")[:2]
                costs[name] = float(seconds)
    return costs


def write_costs(measured, whole_suite):
    # A run of the whole suite also drops the costs of cases that are gone
    costs = {} if whole_suite else read_costs()
    costs.update(measured)
    lines = ["# CPU seconds of each test job, or of each case of a split entry, used to",
             "# pack the cases into simulator runs and to start the longest run first.",
             "# \"ENTRY (start-up)\" is what one run of a split entry spends before its",
             "# first case. Rewritten by scripts/run_tests.py --record-costs."]
    lines += [f"{name}\t{seconds:.0f}" for name, seconds in sorted(costs.items())]
    COSTS.write_text("\n".join(lines) + "\n")


def measured_costs(finished):
    """CPU seconds per job, and for split entries per case and per start-up.

    The start-up of a run is its CPU time outside the cases, taken as the part
    of its wall time that no case took and capped at START_UP_CPU, because the
    build runs on several threads and on a loaded machine can wait far longer
    than it computes. The rest of the run's CPU time goes to its cases in
    proportion to their wall time, as the simulator runs on one thread.
    """
    measured = {}
    start_up = {}
    runs = []
    for job, outcome, log, wall, cpu, times in finished:
        if cpu <= 0:
            continue
        if not job.get("split") or not times or wall <= 0:
            measured[job["job"]] = cpu
            continue
        outside = cpu * max(0.0, 1 - sum(times.values()) / wall)
        start_up.setdefault(job["name"], []).append(min(outside, START_UP_CPU))
        runs.append((job, cpu, times))
    for name, values in start_up.items():
        start_up[name] = sorted(values)[len(values) // 2]
        measured[f"{name} (start-up)"] = start_up[name]
    for job, cpu, times in runs:
        total = sum(times.values())
        for case, seconds in times.items():
            share = seconds / total if total > 0 else 1 / len(times)
            measured[f"{job['name']}.{case}"] = max(0.0, cpu - start_up[job["name"]]) * share
    return measured


def cocotb_environment():
    """cocotb's settings, from the environment or looked up once for all runs."""
    names = ("PYGPI_PYTHON_BIN", "GPI_USERS", "COCOTB_VPI_LIBRARY")
    if all(os.environ.get(name) for name in names):
        return {name: os.environ[name] for name in names}
    env = {}
    for line in subprocess.run([str(RUN_COCOTB), "--env"], check=True, capture_output=True,
                               text=True).stdout.splitlines():
        name, _, value = line.partition("=")
        env[name] = value
    return env


def command_for(job, build, env):
    if job["kind"] == "pytest":
        results = build / "results.xml"
        return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                f"--junitxml={results}", str(ROOT / job["path"])], results
    if job["kind"] == "command":
        return [str(ROOT / word) if word.startswith(("scripts/", "dv/")) else word
                for word in job["command"]], None
    if job.get("filter"):
        env["COCOTB_TEST_FILTER"] = f"(^|\\.)({'|'.join(job['cases'])})$"
    params = []
    for name, value in job.get("params", {}).items():
        params.append(f"-G{name}={value}")
        env[f"MCH_{name}"] = str(value)
    sources = [s if s.startswith("-") else str(ROOT / s) for s in job["sources"]]
    env.pop("RANDOM_START_SEED", None)
    if "random_start_seed" in job:
        env["RANDOM_START_SEED"] = str(job["random_start_seed"])
    cmd = [str(RUN_COCOTB), str(build / "sim"), job["top"],
           job["module"], str(job.get("seed", 1))] + sources + params
    return cmd, build / "sim" / "results.xml"


def run_job(job, cocotb_env):
    build = BUILD / job["job"]
    build.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    if job["kind"] == "cocotb":
        env.update(cocotb_env)
    env["PYTHONPATH"] = os.pathsep.join(str(ROOT / p) for p in job.get("pythonpath", []))
    for key, value in job.get("env", {}).items():
        env[key] = str(value)
    cmd, results = command_for(job, build, env)
    if results is not None and results.exists():
        results.unlink()
    log = build / "run.log"
    start = time.monotonic()
    cpu = 0.0
    with open(log, "w") as out:
        process = subprocess.Popen(cmd, cwd=ROOT, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        limit = job.get("timeout", 1200)
        status = None
        while status is None:
            pid, code, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                status = os.waitstatus_to_exitcode(code)
                cpu = usage.ru_utime + usage.ru_stime
            elif time.monotonic() - start > limit:
                os.killpg(process.pid, 9)
                _, code, usage = os.wait4(process.pid, 0)
                cpu = usage.ru_utime + usage.ru_stime
                out.write("\nwall-clock time-out\n")
                status = -1
            else:
                time.sleep(0.2)
        process.returncode = status
    wall = time.monotonic() - start
    seed = job.get("random_start_seed", "")
    (build / "job.tsv").write_text(f"wall_s\tcpu_s\tstatus\trandom_start_seed\n"
                                   f"{wall:.1f}\t{cpu:.1f}\t{status}\t{seed}\n")
    times = {}
    if job["kind"] == "command":
        outcome = {job["name"]: "pass" if status == 0 else "fail"}
    elif job["kind"] == "pytest":
        outcome = read_pytest_results(results, job, status)
    else:
        outcome, times = read_cocotb_results(results, job, status)
    return outcome, log, wall, cpu, times


def read_pytest_results(path, job, status):
    """Map test name to 'pass' or 'fail'; a missing or empty file is a failure."""
    outcome = {}
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError):
        return {job["job"] + " (no results)": "fail"}
    for case in root.iter("testcase"):
        name = f"{job['name']}.{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None \
            or case.find("skipped") is not None
        outcome[name] = "fail" if bad else "pass"
    if not outcome:
        outcome[job["job"] + " (no test ran)"] = "fail"
    elif status != 0 and all(state == "pass" for state in outcome.values()):
        outcome = {name + " (run failed)": "fail" for name in outcome}
    return outcome


def read_cocotb_results(path, job, status):
    """Outcome of every case of a simulator run, and the seconds each took.

    A case that the results file does not report, because the run crashed or
    timed out, fails as "(run failed)". When the simulator exits on a checker
    assertion or $error, every case whose simulated time holds one of the
    errors fails the same way, or every case of the run when an error cannot
    be placed in exactly one case.
    """
    reported = {}
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError):
        root = None
    for case in [] if root is None else root.iter("testcase"):
        bad = case.find("failure") is not None or case.find("error") is not None \
            or case.find("skipped") is not None
        span = {item.get("name"): item.get("value") for item in case.iter("property")}
        try:
            span = (float(span["sim_time_start"]), float(span["sim_time_stop"]))
        except (KeyError, TypeError, ValueError):
            span = None
        reported[case.get("name")] = ("fail" if bad else "pass", float(case.get("time") or 0), span)

    cases = list(job["cases"]) + [case for case in reported if case not in job["cases"]]
    if not cases:
        return {job["job"] + " (no test ran)": "fail"}, {}
    blamed = set()
    if status == SIM_FAILED:
        blamed = set(cases)
        times = path.parent / "failure_times"
        try:
            errors = [float(word) for word in times.read_text().split()]
        except (OSError, ValueError):
            errors = []
        placed = set()
        for error in errors:
            holding = [case for case, (_, _, span) in reported.items()
                       if span and span[0] <= error <= span[1]]
            if len(holding) != 1:
                placed = set(cases)
                break
            placed.update(holding)
        if placed:
            blamed = placed
    outcome = {}
    for case in cases:
        name = f"{job['name']}.{case}"
        if case not in reported or case in blamed:
            outcome[name + " (run failed)"] = "fail"
        else:
            outcome[name] = reported[case][0]
    if status not in (0, SIM_FAILED) and all(state == "pass" for state in outcome.values()):
        outcome = {name + " (run failed)": "fail" for name in outcome}
    return outcome, {case: value[1] for case, value in reported.items()}


def run_all(jobs, workers, fail_fast, known, cocotb_env):
    pending = list(jobs)
    lock = threading.Lock()
    stop = threading.Event()
    finished = []

    def worker():
        while True:
            with lock:
                if not pending:
                    return
                job = pending.pop(0)
            if stop.is_set():
                outcome, log, wall, cpu, times = \
                    {job["job"] + " (not run after a failure)": "fail"}, None, 0.0, 0.0, {}
            else:
                outcome, log, wall, cpu, times = run_job(job, cocotb_env)
            with lock:
                finished.append((job, outcome, log, wall, cpu, times))
                for name, state in outcome.items():
                    if state == "fail" and name not in known:
                        where = f" (log: {log.relative_to(ROOT)})" if log else ""
                        print(f"FAIL {name}{where}", flush=True)
                        if fail_fast:
                            stop.set()

    threads = [threading.Thread(target=worker) for _ in range(max(1, workers))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return finished


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", action="append", default=[], help="entry names to run")
    parser.add_argument("--case", action="append", default=[],
                        help="cocotb test case to run alone (with --only to pick the entry)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--fail-fast", action="store_true",
                        help="start no further job once one has failed")
    parser.add_argument("--no-random-start", action="store_true",
                        help="start the top-level cases from the simulator's own initial values")
    parser.add_argument("--record-costs", action="store_true",
                        help=f"store the CPU time of every case in {COSTS.relative_to(ROOT)}")
    args = parser.parse_args()

    entries = yaml.safe_load((ROOT / "dv" / "tests.yaml").read_text())
    known = yaml.safe_load((ROOT / "dv" / "known_failures.yaml").read_text()) or {}
    if args.only:
        entries = [e for e in entries if e["name"] in args.only]
    costs = read_costs()
    jobs = [job for entry in entries
            for job in expand(entry, args.case, costs, not args.no_random_start)]
    if not jobs:
        print("no test matches", args.only, args.case)
        return 1
    jobs.sort(key=lambda job: -job_cost(job, costs))
    cocotb_env = cocotb_environment() if any(job["kind"] == "cocotb" for job in jobs) else {}

    started = time.monotonic()
    finished = run_all(jobs, args.jobs, args.fail_fast, known, cocotb_env)
    elapsed = time.monotonic() - started

    results = {}
    for job, outcome, log, wall, cpu, times in finished:
        results.update(outcome)
    print(f"{'job':60s} {'wall s':>7s} {'CPU s':>7s} {'start seed':>10s}")
    for job, outcome, log, wall, cpu, times in sorted(finished, key=lambda item: -item[4]):
        seed = job.get("random_start_seed", "")
        print(f"{job['job']:60s} {wall:7.0f} {cpu:7.0f} {seed:>10}")
    total_cpu = sum(item[4] for item in finished)
    print(f"{len(finished)} jobs, {elapsed:.0f} s wall, {total_cpu:.0f} CPU s")
    if args.record_costs:
        write_costs(measured_costs(finished), not args.only and not args.case)

    passed = sum(1 for s in results.values() if s == "pass")
    failed = [n for n, s in results.items() if s == "fail" and n not in known]
    known_failed = [n for n, s in results.items() if s == "fail" and n in known]
    known_passed = [n for n in known if results.get(n) == "pass"]
    for name in known_failed:
        print(f"KNOWN ISSUE {name}: {known[name]}")
    for name in known_passed:
        print(f"NOW PASSES (listed as a known issue) {name}")
    print(f"{len(known_failed)} known-issue failures, listed in the README")
    print(f"{passed} passed, {len(failed)} failed")
    return 0 if results and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
