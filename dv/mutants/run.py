#!/usr/bin/env python3
"""Applies each row of dv/mutants/mutants.tsv to a copy of the tree and runs its test.

A mutant is killed when its test fails a check or trips the testbench's cycle
watchdog. A build error, a crash or a wall-clock time-out is not a kill. Rows whose
unit is not listed in --units are reported as not run.
"""
import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def test_command(name):
    for list_file in ROOT.glob("dv/**/tests.list"):
        for line in list_file.read_text().splitlines():
            fields = line.split(None, 2)
            if len(fields) == 3 and fields[0] == name:
                return int(fields[1]), fields[2]
    sys.exit(f"test {name} is not registered")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma separated units to run")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    killed = survived = broken = 0
    for ident, unit, file, line, kind, old, new, test in rows:
        if unit not in units:
            print(f"NOT RUN {ident} {unit}: unit tests not yet passing")
            continue
        work = ROOT / "build" / "mutants" / ident
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        for item in ("rtl", "dv", "Makefile"):
            source = ROOT / item
            (shutil.copytree if source.is_dir() else shutil.copy)(source, work / item)
        target = work / file
        lines = target.read_text().splitlines(keepends=True)
        index = int(line) - 1
        if index >= len(lines) or lines[index].strip() != old:
            matches = [n for n, text in enumerate(lines) if text.strip() == old]
            if len(matches) != 1:
                print(f"GONE {ident}: line no longer found in {file}")
                broken += 1
                continue
            index = matches[0]
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new + "\n"
        target.write_text("".join(lines))
        timeout, command = test_command(test)
        try:
            result = subprocess.run(command, shell=True, cwd=work, capture_output=True, text=True,
                                    timeout=timeout)
            output = result.stdout + result.stderr
            if "Exiting due to" in output:
                verdict = "NO BUILD"
            elif result.returncode == 0 and "TEST PASSED" in output.splitlines():
                verdict = "SURVIVED"
            elif any(mark in output for mark in ("TEST FAILED", "Assertion failed", "%Fatal", "watchdog")):
                verdict = "KILLED"
            else:
                verdict = "UNDECIDED"
        except subprocess.TimeoutExpired:
            verdict = "TIMEOUT"
        print(f"{verdict} {ident} {unit} {file}:{index + 1} [{old}] -> [{new}] by {test}")
        killed += verdict == "KILLED"
        survived += verdict in ("SURVIVED", "TIMEOUT", "UNDECIDED")
        broken += verdict == "NO BUILD"
        shutil.rmtree(work, ignore_errors=True)
    print(f"mutants: {killed} killed, {survived} survived, {broken} did not build or are gone")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
