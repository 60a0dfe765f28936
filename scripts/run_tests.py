#!/usr/bin/env python3
"""Run the test list in parallel and print one pass/fail summary."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import xml.etree.ElementTree as ET
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"


def cocotb_cases(module_file):
    text = module_file.read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\n\s*async def (\w+)", text)


def expand(entry):
    """One job per test case for split cocotb entries, else one per entry."""
    if entry["kind"] == "cocotb" and entry.get("split"):
        module_file = ROOT / entry["pythonpath"][-1] / (entry["module"] + ".py")
        return [dict(entry, case=case, job=f"{entry['name']}.{case}")
                for case in cocotb_cases(module_file)]
    return [dict(entry, job=entry["name"])]


STOP = threading.Event()


def run_job(job):
    if STOP.is_set():
        return job, {job["job"] + " (not run after a failure)": "fail"}, None
    build = BUILD / job["job"]
    build.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(str(ROOT / p) for p in job.get("pythonpath", []))
    for key, value in job.get("env", {}).items():
        env[key] = str(value)
    log = build / "run.log"
    results = build / "results.xml"
    if results.exists():
        results.unlink()
    if job["kind"] == "pytest":
        cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               f"--junitxml={results}", str(ROOT / job["path"])]
    elif job["kind"] == "command":
        cmd = [str(ROOT / word) if word.startswith(("scripts/", "dv/")) else word
               for word in job["command"]]
    else:
        if "case" in job:
            env["COCOTB_TEST_FILTER"] = f"(^|\\.){job['case']}$"
        params = []
        for name, value in job.get("params", {}).items():
            params.append(f"-G{name}={value}")
            env[f"MCH_{name}"] = str(value)
        sources = [s if s.startswith("-") else str(ROOT / s) for s in job["sources"]]
        cmd = [str(ROOT / "tools" / "run_cocotb.sh"), str(build / "sim"), job["top"],
               job["module"], str(job.get("seed", 1))] + sources + params
        results = build / "sim" / "results.xml"
    with open(log, "w") as out:
        try:
            status = subprocess.run(cmd, cwd=ROOT, env=env, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=job.get("timeout", 1200)).returncode
        except subprocess.TimeoutExpired:
            out.write("\nwall-clock time-out\n")
            status = -1
    if job["kind"] == "command":
        return job, {job["name"]: "pass" if status == 0 else "fail"}, log
    outcome = read_results(results, job)
    if status != 0 and all(state == "pass" for state in outcome.values()):
        # every test passed but the run failed: a checker assertion fired
        outcome = {name + " (run failed)": "fail" for name in outcome}
    return job, outcome, log


def read_results(path, job):
    """Map test case name to 'pass' or 'fail'; a missing or empty file is a failure."""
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
    return outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", action="append", default=[], help="entry names to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--fail-fast", action="store_true",
                        help="start no further job once one has failed")
    args = parser.parse_args()

    entries = yaml.safe_load((ROOT / "dv" / "tests.yaml").read_text())
    known = yaml.safe_load((ROOT / "dv" / "known_failures.yaml").read_text()) or {}
    if args.only:
        entries = [e for e in entries if e["name"] in args.only]
        if not entries:
            print("no test matches", args.only)
            return 1
    jobs = [job for entry in entries for job in expand(entry)]

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for job, outcome, log in pool.map(run_job, jobs):
            for name, state in outcome.items():
                results[name] = state
                if state == "fail" and name not in known:
                    where = f" (log: {log.relative_to(ROOT)})" if log else ""
                    print(f"FAIL {name}{where}", flush=True)
                    if args.fail_fast:
                        STOP.set()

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
