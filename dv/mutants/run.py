#!/usr/bin/env python3
"""Applies each row of dv/mutants/mutants.tsv to a copy of the tree and runs its test.

These are deliberate test bugs, applied only to copies under build/mutants/.
A mutant is killed when its test fails a check or trips the testbench's cycle
watchdog. A build error, a crash or a wall-clock time-out is not a kill. A
survivor whose id is listed in dv/known_issues.txt is reported and does not
fail the run.
"""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import load_known_issues, load_tests  # noqa: E402

COMMANDS = {name: (timeout, command) for name, timeout, command, _ in load_tests("")}

# a test listed as a known issue fails on the product itself, so its failure kills nothing
FAILING_ON_PRODUCT = set(load_known_issues())


# a test's binary is built before the test under a limit of its own, so that a slow build on a
# loaded machine is not taken for a hang; a command 'BUILD && RUN' names its build
BUILD_TARGETS = {"bank_": "make -s bank-build"}
BUILD_TIMEOUT = 3600


def build_command(name, command):
    if "&&" in command:
        return command.split("&&", 1)[0].strip()
    for prefix, build in BUILD_TARGETS.items():
        if name.startswith(prefix):
            return build
    return None


def run_test(name, work):
    timeout, command = COMMANDS[name]
    build = build_command(name, command)
    if build:
        try:
            result = subprocess.run(build, shell=True, cwd=work, capture_output=True, text=True,
                                    timeout=BUILD_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "NO BUILD"
        if result.returncode != 0:
            return "NO BUILD"
    try:
        result = subprocess.run(command, shell=True, cwd=work, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    output = result.stdout + result.stderr
    if "Exiting due to" in output:
        return "NO BUILD"
    if result.returncode == 0 and "TEST PASSED" in output.splitlines():
        return "SURVIVED"
    if any(mark in output for mark in ("TEST FAILED", "Assertion failed", "%Fatal", "watchdog")):
        return "KILLED"
    return "UNDECIDED"


def run_row(row):
    ident, unit, file, line, kind, old, new, test = row
    work = ROOT / "build" / "mutants" / ident
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "syn", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy(source, work / item)
    target = work / file
    lines = target.read_text().splitlines(keepends=True)
    index = int(line) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [number for number, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            shutil.rmtree(work, ignore_errors=True)
            return ident, "GONE", f"{file}: line no longer found"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))
    verdict = "SURVIVED"
    skipped = [name for name in test.split("+") if name in FAILING_ON_PRODUCT]
    for name in test.split("+"):
        if name in skipped:
            continue
        verdict = run_test(name, work)
        if verdict != "SURVIVED":
            break
    shutil.rmtree(work, ignore_errors=True)
    note = f" (not run, failing on the product: {', '.join(skipped)})" if skipped else ""
    return ident, verdict, f"{unit} {file}:{index + 1} [{old}] -> [{new}] by {test}{note}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="all", help="comma separated units, or all")
    parser.add_argument("--ids", default="", help="comma separated row ids; all rows if empty")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[2:] if line.strip()]
    if args.ids:
        ids = set(args.ids.split(","))
        unknown = ids - {row[0] for row in rows}
        if unknown:
            sys.exit(f"no such rows: {', '.join(sorted(unknown))}")
        for row in rows:
            if row[0] not in ids:
                print(f"NOT RUN {row[0]} {row[1]}: not selected")
        rows = [row for row in rows if row[0] in ids]
    if args.units != "all":
        units = set(args.units.split(","))
        for row in rows:
            if row[1] not in units:
                print(f"NOT RUN {row[0]} {row[1]}: its unit is not selected")
        rows = [row for row in rows if row[1] in units]
    known = load_known_issues()
    counts = {}
    failed = 0
    # rows with the most tests start first, so that none of them is left to run alone at the end;
    # the verdicts are printed in the order of the table
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        started = {id(row): pool.submit(run_row, row)
                   for row in sorted(rows, key=lambda row: -len(row[7].split("+")))}
        for ident, verdict, what in (started[id(row)].result() for row in rows):
            counts[verdict] = counts.get(verdict, 0) + 1
            # a row that does not build checks nothing, so it fails the run like a survivor
            if verdict in ("SURVIVED", "TIMEOUT", "UNDECIDED", "NO BUILD"):
                if ident in known:
                    print(f"KNOWN {verdict} {ident} {what}")
                else:
                    failed += 1
                    print(f"{verdict} {ident} {what}")
            else:
                print(f"{verdict} {ident} {what}")
            sys.stdout.flush()
    summary = ", ".join(f"{count} {verdict.lower()}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
