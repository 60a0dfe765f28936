#!/usr/bin/env python3
"""Draw one-line RTL faults and run each one against the test named for it.

The faults are deliberate test bugs. Each is applied to a copy of the
repository under build/mutants and never to the product.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "in_ci"]
HEADER = ("# Deliberate test bugs (mutants). Each row is one-line fault applied to a copy\n"
          "# of the RTL and run against the named test case (entry.case of dv/tests.yaml),\n"
          "# which must fail for the fault to count as caught, or that eqy must prove\n"
          "# equal to the original (test \"eqy\", or \"eqy:\" and the reason it holds).\n"
          "# A row whose test starts with \"waived:\" gives its reason there; at most two.\n"
          "# Rows are only added; a row leaves only if its line is gone or it does not build.\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("(!", "("),
    ("~", ""),
]
CONTROL = re.compile(r"\b(if|case|state)\b|==|!=|&&|\|\||1'b")
SKIP_FILES = {"mch_pkg.sv", "mch_top.sv", "mch_subchannel.sv", "mch_rs_tables_pkg.sv"}

# Unit file -> test list entry that exercises it
UNIT_TESTS = {
    "mch_rs_decoder.sv": "rs_decoder",
    "mch_rs_syndrome.sv": "rs_decoder",
    "mch_scheduler.sv": "scheduler_d32",
    "mch_bank_tracker.sv": "scheduler_d32",
    "mch_sched_lookup.sv": "scheduler_d32",
    "mch_sched_pick.sv": "scheduler_d32",
    "mch_sched_flight.sv": "scheduler_d32",
    "mch_rh_tracker.sv": "rh_tracker_e16",
}
DEFAULT_TEST = "top_default"


def candidate_lines(files=None):
    rows = []
    for path in sorted((ROOT / "rtl").glob("mch_*.sv")):
        if path.name in SKIP_FILES or (files is not None and path.name not in files):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or code.strip().startswith(("import", "module", "localparam", "parameter")):
                continue
            if any(old in code for old, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path.name, number, kind, text))
    return rows


def shuf(lines, count, seed):
    source = f"<(yes {seed})"
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for old, new in OPERATORS:
        code = text.split("//")[0]
        if old in code:
            return old, new, text.replace(old, new, 1)
    return None


def draw(args):
    existing = read_table() if TABLE.exists() else []
    if existing and not (args.add or args.files):
        print("table exists; use --add N or --files to draw more rows")
        return 1
    taken = {(Path(r["file"]).name, int(r["line"])) for r in existing}
    if args.files:
        names = [Path(name).name for name in args.files]
        missing = [name for name in names if not (ROOT / "rtl" / name).exists()]
        if missing:
            print(f"no such RTL file: {' '.join(missing)}")
            return 1
        kinds = [row["kind"] for row in existing]
        picked = draw_per_file(names, taken, args.seed, len(existing), kinds)
        if picked is None:
            return 1
    else:
        pool = [c for c in candidate_lines() if (c[0], c[1]) not in taken]
        wanted = args.add or args.count
        picked = []
        for kind, count in (("control", wanted - wanted // 2), ("data", wanted // 2)):
            keys = [f"{f}:{n}" for f, n, k, _ in pool if k == kind]
            picked += [by_key(pool)[key] for key in shuf(keys, count, f"{args.seed}-{kind}-{len(existing)}")]
    rows = list(existing)
    for name, number, kind, text in picked:
        next_id = max([int(r["id"][1:]) for r in rows], default=0) + 1
        rows.append({"id": f"M{next_id:02d}", "file": f"rtl/{name}", "line": number,
                     "kind": kind, "old": text.strip(), "new": mutate(text)[2].strip(),
                     "test": UNIT_TESTS.get(name, DEFAULT_TEST), "in_ci": "no"})
        print(f"M{next_id:02d} rtl/{name}:{number} ({kind})")
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def by_key(pool):
    return {f"{f}:{n}": (f, n, k, t) for f, n, k, t in pool}


def draw_per_file(names, taken, seed, drawn_before, kinds):
    """One line from each named file, in the order given. Each file's line is
    of the kind that the table then holds fewer of (control on a tie), so the
    table stays about half control. A file with no line of that kind gives
    one of the other kind."""
    picked = []
    kinds = list(kinds)
    for name in names:
        pool = [c for c in candidate_lines({name}) if (c[0], c[1]) not in taken]
        if not pool:
            print(f"{name}: no line that an operator applies to")
            return None
        first = "control" if kinds.count("control") <= kinds.count("data") else "data"
        second = "data" if first == "control" else "control"
        for kind in (first, second):
            keys = [f"{f}:{n}" for f, n, k, _ in pool if k == kind]
            if keys:
                key = shuf(keys, 1, f"{seed}-{kind}-{drawn_before}-{name}")[0]
                picked.append(by_key(pool)[key])
                kinds.append(kind)
                break
    return picked


def read_table():
    lines = [l for l in TABLE.read_text().splitlines() if not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as out:
        out.write(HEADER)
        writer = csv.DictWriter(out, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_one(row, case=None):
    work = BUILD / (row["id"] if case is None else f"{row['id']}.{case}")
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools", "scripts", "lint"):
        shutil.copytree(ROOT / folder, work / folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # an edit above may have moved the line; follow it when it is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if build_errors(work) - build_errors(ROOT):
        return row, "does not build"
    if row["test"].partition(":")[0] == "eqy":
        return row, prove_equivalent(row, work)
    entry, _, named = row["test"].partition(".")
    command = [sys.executable, "scripts/run_tests.py", "--only", entry, "--jobs", "1"]
    if case or named:
        command += ["--case", case or named]
    test = subprocess.run(command, cwd=work, capture_output=True, text=True)
    (work / "test.log").write_text(test.stdout + test.stderr)
    if "no test matches" in test.stdout:
        return row, "survived (its test case does not exist)"
    if "wall-clock time-out" in "".join(p.read_text() for p in work.glob("build/test/*/run.log")):
        return row, "survived (wall-clock time-out is no kill)"
    return row, "killed" if test.returncode != 0 else "survived"


_build_errors = {}


def build_errors(tree):
    """The compiler's error lines for a tree. A mutant fails to build only when
    it adds errors, so that a fault of the tree itself, which the simulator
    may accept, does not hide every mutant."""
    if tree not in _build_errors:
        build = subprocess.run(["slang", "--quiet", "-F", "rtl/mch.f", "--top", "mch_top"],
                               cwd=tree, capture_output=True, text=True)
        errors = set()
        if build.returncode != 0:
            errors = {line for line in (build.stdout + build.stderr).splitlines()
                      if ": error:" in line} or {"slang failed without an error line"}
        _build_errors[tree] = errors
    return _build_errors[tree]


EQY_CONFIG = """[gold]
read_slang -F {root}/rtl/mch.f --top {module}
prep -top {module}

[gate]
read_slang -F {work}/rtl/mch.f --top {module}
prep -top {module}

[strategy simple]
use sat
depth 2
"""

# Rows that the plain check above cannot take, each with the reason it is sound.
#
# cut: the mutated statement assigns only the signals named second, so the two
# sides can differ only there. Both sides keep those signals alone, with the
# signals named first made inputs, and the rest of the module is the same
# logic on both sides.
#
# reset: the fault is a reset value, which matters only in states reached from
# reset. Both sides start from reset, the nets named are left unmatched so
# that the state guarding the changed bits sits in their partitions, and pdr
# takes what induction cannot.
EQY_SETUPS = {
    "M17": {"cut": (["tail_hit"], ["hit_index"])},
    "M38": {"cut": (["release_valid", "release_host"], ["grant_lag_host_q"])},
    "M57": {"cut": (["turn_valid_q", "turn_host_q", "host_candidate", "deficit_q"], ["stay"])},
}


def eqy_side(rtl, module, setup):
    params = "".join(f" -G {name}={value}" for name, value in setup.get("params", {}).items())
    lines = [f"read_slang -F {rtl}/mch.f --top {module}{params}", f"prep -top {module}"]
    if "cut" in setup:
        inputs, kept = setup["cut"]
        lines += [f"select -assert-min 1 w:{name}" for name in inputs + kept]
        if inputs:
            lines += ["expose -cut " + " ".join(f"w:{name}" for name in inputs)]
        lines += ["delete -output o:*",
                  "expose " + " ".join(f"w:{name}" for name in kept),
                  "opt_clean",
                  "delete -input i:* i:* c:* %ci1 %i %d",
                  "opt_clean -purge"]
    if "reset" in setup:
        lines += ["flatten", "sim -clock clk -resetn rst_n -n 1 -rstlen 1 -w"]
    return "\n".join(lines) + "\n"


def set_package(rtl, values):
    """Give package constants smaller values in a proof copy; False if one is not found."""
    package = rtl / "mch_pkg.sv"
    text = package.read_text()
    for name, value in values.items():
        text, count = re.subn(rf"(localparam int {name} = )\d+;", rf"\g<1>{value};", text)
        if count != 1:
            return False
    package.write_text(text)
    return True


def eqy_config(row, work, module):
    setup = EQY_SETUPS.get(row["id"])
    if setup is None:
        return EQY_CONFIG.format(root=ROOT, work=work, file=row["file"], module=module)
    gold, gate = ROOT / "rtl", work / "rtl"
    if "package" in setup:
        gold, gate = work / "eqy_gold", work / "eqy_gate"
        shutil.copytree(ROOT / "rtl", gold)
        shutil.copytree(work / "rtl", gate)
        if not (set_package(gold, setup["package"]) and set_package(gate, setup["package"])):
            return None
    text = f"[gold]\n{eqy_side(gold, module, setup)}\n[gate]\n{eqy_side(gate, module, setup)}\n"
    if "reset" in setup:
        text += f"[match {module}]\n"
        for name in setup["reset"]:
            text += f"gold-nomatch {name}\ngate-nomatch {name}\n"
        text += "\n"
    text += "[strategy simple]\nuse sat\ndepth 2\n"
    if "reset" in setup:
        text += "\n[strategy reachable]\nuse sby\nengine abc pdr\n"
    return text


def prove_equivalent(row, work):
    """A mutant that no test can catch counts only when eqy proves it equal to the original."""
    module = Path(row["file"]).stem
    text = eqy_config(row, work, module)
    if text is None:
        return "survived (eqy set-up does not apply)"
    config = work / "equiv.eqy"
    config.write_text(text)
    result = subprocess.run(["eqy", "-f", "equiv.eqy", "-j", "8"], cwd=work,
                            capture_output=True, text=True)
    (work / "equiv.log").write_text(result.stdout + result.stderr)
    return "equivalent (proved by eqy)" if result.returncode == 0 else "survived (eqy did not prove it)"


def share_cocotb_settings():
    """Look up cocotb's settings once, for the test runs of every mutant."""
    lookup = subprocess.run([str(ROOT / "tools" / "run_cocotb.sh"), "--env"], check=True,
                            capture_output=True, text=True)
    for line in lookup.stdout.splitlines():
        name, _, value = line.partition("=")
        os.environ.setdefault(name, value)


def run(args):
    share_cocotb_settings()
    table = read_table()
    waived = [r for r in table if r["test"].startswith("waived:")]
    if len(waived) > 2:
        print(f"{len(waived)} waived mutants, at most two are allowed")
        return 1
    for row in waived:
        print(f"{row['id']} {row['file']}:{row['line']} waived ({row['test'][7:].strip()})")
    if args.only:
        unknown = sorted(set(args.only) - {r["id"] for r in table})
        if unknown:
            print(f"no such mutant: {' '.join(unknown)}")
            return 1
        rows = [r for r in table if r["id"] in args.only and r not in waived]
    else:
        rows = [r for r in table if (r["in_ci"] == "yes" or args.all) and r not in waived]
    if not rows:
        print("no mutant is enabled for this run")
        return 1
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome in pool.map(run_one, rows):
            print(f"{row['id']} {row['file']}:{row['line']} {outcome}")
            if not outcome.startswith(("killed", "equivalent")):
                survivors += 1
    print(f"{len(rows) - survivors} passed, {survivors} failed")
    return 0 if survivors == 0 else 1


def pick(args):
    """Try the given cases in order on each row and name the first that kills it."""
    share_cocotb_settings()
    table = read_table()
    rows = [r for r in table if r["id"] in args.rows]
    cases = args.cases.split(",")

    def first_kill(row):
        for case in cases:
            _, outcome = run_one(dict(row, test=row["test"].partition(".")[0]), case)
            print(f"{row['id']} {case}: {outcome}", flush=True)
            if outcome != "survived" and not outcome.startswith("survived ("):
                return row, case, outcome
        return row, None, "survived"

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, case, outcome in pool.map(first_kill, rows):
            if case and outcome == "killed":
                row["test"] = f"{row['test'].partition('.')[0]}.{case}"
            print(f"{row['id']} {row['test']} {outcome}", flush=True)
    write_table(table)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--add", type=int, default=0)
    d.add_argument("--seed", default="machala")
    d.add_argument("--files", nargs="+", metavar="FILE",
                   help="draw one row on each of these RTL files and append them")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=os.cpu_count())
    r.add_argument("--all", action="store_true")
    r.add_argument("--only", action="append", metavar="ID", help="run this row alone, repeatable")
    p = sub.add_parser("pick")
    p.add_argument("--jobs", type=int, default=os.cpu_count())
    p.add_argument("--cases", required=True, help="comma-separated cases, cheapest first")
    p.add_argument("rows", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "pick": pick}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
