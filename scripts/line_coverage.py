#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ over every cocotb case of the test list."""
import argparse
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.vlt"
COVERS = ROOT / "rtl" / "checkers" / "covers.f"
TARGET = 90.0

# Units whose inner signals the top-level tests read or force. Only these are
# made visible to cocotb, because making every signal public kept the top's
# generated C++ from compiling in reasonable time.
PEEKED = ["mch_top", "mch_subchannel", "mch_queues", "mch_scrubber", "mch_regs_status",
          "mch_phy_seq", "mch_phy_recovery"]

# Files measured for lines and branches: rtl/ without the bound checkers, the
# cover modules and the macros' simulation models
MEASURED = re.compile(r"^rtl/(?!checkers/|macros/).*\.sv$")


def timed(command, timeout=None, **options):
    """Run a command; return its exit status (or "time-out") and the CPU seconds
    that it and its children used."""
    process = subprocess.Popen(command, **options)
    start = time.monotonic()
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if timeout is not None and time.monotonic() - start > timeout:
            process.kill()
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -9
            return "time-out", usage.ru_utime + usage.ru_stime
        time.sleep(0.5)


def cocotb_settings():
    def config(*args):
        return subprocess.run(["cocotb-config", *args], check=True, capture_output=True,
                              text=True).stdout.strip()
    return {
        "PYGPI_PYTHON_BIN": config("--python-bin"),
        "GPI_USERS": f"{config('--libpython')};{config('--pygpi-entry-point')}",
        "LIB_DIR": config("--lib-dir"),
        "MAIN": str(Path(config("--share")) / "lib" / "verilator" / "verilator.cpp"),
    }


def configurations(entries):
    """One build per top level, source list and parameter set, named after its first entry."""
    builds = {}
    for entry in entries:
        if entry["kind"] != "cocotb":
            continue
        params = entry.get("params", {})
        key = (entry["top"], tuple(entry["sources"]), tuple(sorted(params.items())))
        if key not in builds:
            top_level = entry["top"] == "mch_top"
            name = ("top_small" if params else "top_default") if top_level else entry["name"]
            if name in (build["name"] for build in builds.values()):
                name = entry["name"]
            builds[key] = dict(name=name, top=entry["top"], sources=entry["sources"],
                               params=params, covers=top_level, entries=[])
        builds[key]["entries"].append(entry)
    return list(builds.values())


def build(config, settings, jobs):
    folder = BUILD / config["name"]
    folder.mkdir(parents=True, exist_ok=True)
    sources = [s if s.startswith("-") else str(ROOT / s) for s in config["sources"]]
    if config["covers"]:
        sources += ["-F", str(COVERS)]
    if config["covers"]:
        public = folder / "public.vlt"
        public.write_text("`verilator_config\n" + "".join(
            f'public_flat_rw -module "{name}" -var "*"\n' for name in PEEKED))
        visibility = [str(public)]
    else:
        visibility = ["--public-flat-rw"]
    lib = settings["LIB_DIR"]
    verilate = [
        "verilator", "-cc", "--exe", "-Mdir", str(folder), "--top-module", config["top"],
        "--prefix", "Vtop", "-o", "Vtop", "--timescale", "1ns/1ps", "--vpi", *visibility,
        "-LDFLAGS", f"-Wl,-rpath,{lib} -L{lib} -lcocotbvpi_verilator",
        "--coverage-line", "--coverage-user", "--assert", "--stats", "-j", str(jobs),
        "--output-split", "20000", "--output-split-cfuncs", "20000",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SIDEEFFECT", f"-I{ROOT / 'rtl'}",
        str(EXCLUSIONS), *sources, settings["MAIN"],
    ] + [f"-G{name}={value}" for name, value in config["params"].items()]
    # Low optimization, since compile time is most of a build and the runs are short
    compile_cxx = ["make", "-j", str(jobs), "-C", str(folder), "-f", "Vtop.mk",
                   "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    log = folder / "build.log"
    start = time.monotonic()
    cpu = 0.0
    with open(log, "w") as out:
        for command in (verilate, compile_cxx):
            status, seconds = timed(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
            cpu += seconds
            if status:
                raise SystemExit(f"FAIL: build of {config['name']}, see {log.relative_to(ROOT)}")
    return time.monotonic() - start, cpu


def runs_of(config, costs):
    runs = []
    for entry in config["entries"]:
        cases = [c for path in run_tests.module_files(entry) for c in run_tests.cocotb_cases(path)]
        # Top-level cases run one per simulator run, as in make test, so that
        # a failed assertion is charged to its own case only
        alone = run_tests.random_start(entry)
        packs = run_tests.pack(entry, cases, costs, alone) if entry.get("split") or alone else [cases]
        for index, pack in enumerate(packs):
            runs.append(dict(entry=entry, cases=pack, name=f"{entry['name']}.{index:02d}"))
    return runs


def run_cost(job, costs):
    """CPU seconds that the test list records for the cases of a run, longest first."""
    name = job["entry"]["name"]
    known = [costs.get(f"{name}.{case}", costs.get(name)) for case in job["cases"]]
    return run_tests.UNKNOWN_COST if None in known else sum(known)


def run(config, job, settings):
    entry = job["entry"]
    folder = BUILD / config["name"] / "runs" / job["name"]
    folder.mkdir(parents=True, exist_ok=True)
    for stale in ("results.xml", "coverage.dat"):
        (folder / stale).unlink(missing_ok=True)
    env = dict(os.environ)
    env.update({name: settings[name] for name in ("PYGPI_PYTHON_BIN", "GPI_USERS")})
    env.update({
        "COCOTB_TEST_MODULES": entry["module"], "COCOTB_TOPLEVEL": entry["top"],
        "COCOTB_RANDOM_SEED": str(entry.get("seed", 1)),
        "COCOTB_RESULTS_FILE": str(folder / "results.xml"),
        "COCOTB_TEST_FILTER": f"(^|\\.)({'|'.join(job['cases'])})$",
        "PYTHONPATH": os.pathsep.join(str(ROOT / p) for p in entry.get("pythonpath", [])),
        "TMPDIR": env.get("TMPDIR", "/tmp"),
        # No bytecode caches beside the sources, only the build folder is written
        "PYTHONDONTWRITEBYTECODE": "1",
    })
    env.update({f"MCH_{name}": str(value) for name, value in entry.get("params", {}).items()})
    env.update({name: str(value) for name, value in entry.get("env", {}).items()})
    binary = BUILD / config["name"] / "Vtop"
    start = time.monotonic()
    with open(folder / "sim.log", "w") as out:
        # A failed assertion would stop the run and lose the cases after it,
        # so the run goes on and its log is searched for errors instead
        status, cpu = timed([str(binary), "+verilator+error+limit+100000",
                             f"+verilator+coverage+file+{folder}/coverage.dat"],
                            timeout=entry.get("timeout", 1200) * len(job["cases"]),
                            cwd=folder, env=env, stdout=out, stderr=subprocess.STDOUT)
    (folder / "status").write_text(f"{status}\n")
    (folder / "cpu_seconds").write_text(f"{cpu:.1f}\n")
    return collect(job, folder, time.monotonic() - start)


def collect(job, folder, wall=0.0):
    """Outcome of every case of a finished run, from the files in its folder."""
    status = (folder / "status").read_text().strip() if (folder / "status").is_file() else "not run"
    log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").is_file() else ""
    if status == "0" and re.search(r"%Error|Assertion failed", log):
        status = "assertion"
    try:
        reported = {c.get("name"): c for c in ET.parse(folder / "results.xml").getroot().iter("testcase")}
    except (OSError, ET.ParseError):
        reported = {}
    outcome = {}
    for case in job["cases"]:
        node = reported.get(case)
        good = node is not None and all(node.find(tag) is None for tag in ("failure", "error", "skipped"))
        outcome[f"{job['entry']['name']}.{case}"] = "pass" if good and status == "0" else "fail"
    cpu = float((folder / "cpu_seconds").read_text()) if (folder / "cpu_seconds").is_file() else 0.0
    fired = sorted({re.sub(r"\[\d+\]", "", name) for name in
                    re.findall(r"Assertion failed in (\S+?):", log)})
    return dict(job, folder=folder, status=status, outcome=outcome, wall=wall, cpu=cpu, fired=fired)


def merge(data_files):
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    return merged, info


def points_of(merged):
    """Every point of the merged data as (fields, count)."""
    for text in merged.read_text(errors="replace").splitlines():
        if text.startswith("C '"):
            body, count = text[3:].rsplit("' ", 1)
            yield dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item), int(count)


def line_branch(info, merged):
    """Per measured file: {line: count} from the lcov file, and {(line, column,
    side): count} of every branch (if and else, and the two sides of every
    ternary) from the merged data.

    The lcov file lists the branches of a line by kind only, so two branches
    of one line, or one branch seen in two builds, cannot be told apart there.
    A point is the same branch in every build and instance when its file, line,
    column and side agree.
    """
    files, current = {}, None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            path = os.path.relpath(text[3:], ROOT)
            current = files.setdefault(path, ({}, {})) if MEASURED.match(path) else None
        elif current is not None and text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            current[0][int(line)] = max(current[0].get(int(line), 0), int(count))
    for fields, count in points_of(merged):
        if fields.get("t") != "branch":
            continue
        path = os.path.relpath(fields.get("f", ""), ROOT)
        if not MEASURED.match(path):
            continue
        branches = files.setdefault(path, ({}, {}))[1]
        key = (int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("o", ""))
        branches[key] = max(branches.get(key, 0), count)
    return files


def cover_points(merged):
    """Hit count of every cover property, keyed by file and line, from the merged data."""
    points = {}
    for fields, count in points_of(merged):
        if fields.get("page", "").startswith("v_user"):
            key = (os.path.basename(fields.get("f", "")), int(fields.get("l", 0)))
            points[key] = points.get(key, 0) + count
    return points


def declared_cover_points():
    """Every cover property of the cover modules: (file, line of 'cover') -> label."""
    declared = {}
    for name in COVERS.read_text().split():
        if name.startswith("//") or not name.endswith(".sv"):
            continue
        label, block = None, ""
        for number, text in enumerate((COVERS.parent / name).read_text().splitlines(), 1):
            opened = re.search(r"begin\s*:\s*(\w+)", text)
            if opened and re.search(r"^\s*if\b", text):
                block = opened.group(1) + "."
            if re.match(r"^\s*end\b", text):
                block = ""
            found = re.match(r"^\s*(c_\w+)\s*:", text)
            if found:
                label = found.group(1)
            if re.search(r"\bcover property\b", text):
                declared[(name, number)] = f"{name[:-3]}.{block}{label}"
    return declared


def cover_waivers():
    """Cover points that may stay unhit, from the "// unhit NAME: reason" lines of
    the exclusions file (a reason can go on over further comment lines)."""
    waivers, name = {}, None
    for text in EXCLUSIONS.read_text().splitlines():
        found = re.match(r"^//\s*unhit\s+(\S+):\s*(.*)$", text)
        if found:
            name = found.group(1)
            waivers[name] = found.group(2).strip()
        elif name and re.match(r"^//\s{2,}\S", text):
            waivers[name] += " " + text[2:].strip()
        else:
            name = None
    return {name: reason for name, reason in waivers.items() if reason}


def holes(files, count=12):
    """Files with the most uncovered lines, each with its uncovered line ranges."""
    ranked = []
    for path, (lines, _) in files.items():
        missed = sorted(line for line, hits in lines.items() if hits == 0)
        if missed:
            spans, start = [], missed[0]
            for previous, line in zip(missed, missed[1:] + [None]):
                if line != previous + 1:
                    spans.append(f"{start}" if start == previous else f"{start}-{previous}")
                    start = line
            ranked.append((len(missed), path, spans))
    return sorted(ranked, reverse=True)[:count]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", action="append", default=[], help="builds to run")
    parser.add_argument("--report-only", action="store_true", help="merge the data already there")
    parser.add_argument("--build-only", action="store_true", help="build and stop")
    parser.add_argument("--no-build", action="store_true", help="run on the builds already there")
    parser.add_argument("--shortest-first", action="store_true", help="start the shortest runs first")
    parser.add_argument("--case", default="", help="run only the cases whose ENTRY.CASE matches")
    args = parser.parse_args()

    started = time.monotonic()
    entries = yaml.safe_load((ROOT / "dv" / "tests.yaml").read_text())
    known = yaml.safe_load((ROOT / "dv" / "known_failures.yaml").read_text()) or {}
    configs = [c for c in configurations(entries) if not args.only or c["name"] in args.only]
    settings = cocotb_settings()
    costs = run_tests.read_costs()
    BUILD.mkdir(parents=True, exist_ok=True)
    lines_out = []

    def say(text=""):
        print(text, flush=True)
        lines_out.append(text)

    finished = []
    if not args.report_only:
        # Every build first, each on all the jobs, so that no more than --jobs
        # processes run at any time
        for config in configs if not args.no_build else []:
            seconds, cpu = build(config, settings, args.jobs)
            say(f"built {config['name']} in {seconds:.0f} s, {cpu:.0f} CPU s")
        if args.build_only:
            return 0
        jobs = [(config, job) for config in configs for job in runs_of(config, costs)
                if re.search(args.case, f"{job['entry']['name']}.{'+'.join(job['cases'])}")]
        # Longest first gives the shortest run in all; shortest first gets the
        # most cases done when a run must stop at a set time
        jobs.sort(key=lambda item: run_cost(item[1], costs) * (1 if args.shortest_first else -1))
        with ThreadPoolExecutor(args.jobs) as pool:
            finished = list(pool.map(lambda item: run(item[0], item[1], settings), jobs))
    else:
        for config in configs:
            for job in runs_of(config, costs):
                if re.search(args.case, f"{job['entry']['name']}.{'+'.join(job['cases'])}"):
                    finished.append(collect(job, BUILD / config["name"] / "runs" / job["name"]))

    # Test outcome
    # The test runner lists a case that its run's checker stopped under the
    # case's name with " (run failed)". A coverage run names every case
    # plainly, so a listed case is found under either name.
    def listed(name):
        return name in known or f"{name} (run failed)" in known

    failed, known_failed, known_passed = [], [], []
    for job in finished:
        for name, state in job["outcome"].items():
            if state == "pass":
                if listed(name):
                    known_passed.append(name)
                continue
            fired = f", {', '.join(job['fired'][:3])}" if job["fired"] else ""
            text = f"{name} (status {job['status']}{fired}, {job['folder'].relative_to(ROOT)})"
            (known_failed if listed(name) else failed).append(text)
    missing = [job["folder"] / "coverage.dat" for job in finished
               if not (job["folder"] / "coverage.dat").is_file()]
    data_files = [job["folder"] / "coverage.dat" for job in finished if job["folder"] / "coverage.dat" not in missing]
    say(f"{len(finished)} simulator runs in {len(configs)} builds, "
        f"{sum(len(j['outcome']) for j in finished)} cases, {len(failed)} failed, "
        f"{len(known_failed)} listed known failures failed, "
        f"{sum(j['cpu'] for j in finished):.0f} CPU s in the runs")
    for name in failed:
        say(f"FAIL {name}")

    # Known failures, shown but not counted
    for name in known_failed:
        say(f"known failure {name}")
    for name in known_passed:
        say(f"listed as a known failure but passed: {name}")
    for path in missing:
        say(f"FAIL no coverage data: {path.relative_to(ROOT)}")
    if not data_files:
        say("FAIL no coverage data at all")
        return 1

    merged, info = merge(data_files)
    files = line_branch(info, merged)
    line_total = sum(len(lines) for lines, _ in files.values())
    line_hit = sum(1 for lines, _ in files.values() for hits in lines.values() if hits)
    branch_total = sum(len(branches) for _, branches in files.values())
    branch_hit = sum(1 for _, branches in files.values() for hits in branches.values() if hits)
    if not line_total or not branch_total:
        say(f"FAIL no measured lines or branches in {info.relative_to(ROOT)}")
        return 1
    line_pct = 100.0 * line_hit / line_total
    branch_pct = 100.0 * branch_hit / branch_total

    say()
    say(f"Coverage of rtl/ over {len(files)} files (bound checkers, cover modules and the "
        f"macros' simulation models excluded, exclusions in {EXCLUSIONS.relative_to(ROOT)})")
    say(f"lines    {line_hit}/{line_total} = {line_pct:.1f}% (target {TARGET:.0f}%)")
    say(f"branches {branch_hit}/{branch_total} = {branch_pct:.1f}% (target {TARGET:.0f}%)")
    say()
    say("Largest holes (uncovered lines):")
    for missed, path, spans in holes(files):
        say(f"  {path}: {missed} lines, {', '.join(spans[:12])}{' ...' if len(spans) > 12 else ''}")

    # Cover points
    declared = declared_cover_points()
    counts = cover_points(merged)
    by_name = {}
    for key, name in declared.items():
        if key in counts:
            by_name[name] = by_name.get(name, 0) + counts[key]
        else:
            by_name.setdefault(name, None)
    waivers = cover_waivers()
    say()
    say("Cover points:")
    unhit, waived = [], []
    for name, hits in sorted(by_name.items()):
        state = "not built" if hits is None else ("hit" if hits else "NOT HIT")
        if not hits and name in waivers:
            state += f", listed: {waivers[name]}"
            waived.append(name)
        elif not hits:
            unhit.append(name)
        say(f"  {name:60s} {state}{'' if not hits else f' ({hits})'}")
    for name in sorted(set(waivers) - set(by_name)):
        say(f"FAIL listed cover point {name} is not declared")
        unhit.append(name)
    hit = sum(1 for hits in by_name.values() if hits)
    say(f"{hit} of {len(by_name)} cover points hit, {len(waived)} unhit and listed with a reason")
    say(f"wall time {time.monotonic() - started:.0f} s with {args.jobs} jobs")
    (BUILD / "report.txt").write_text("\n".join(lines_out) + "\n")

    ok = not failed and not missing and not unhit and line_pct >= TARGET and branch_pct >= TARGET
    say("coverage: " + ("pass" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
