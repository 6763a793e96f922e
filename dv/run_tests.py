#!/usr/bin/env python3
"""Runs every test named in dv/**/tests.list and prints one line per test.

A tests.list line is: <name> <timeout seconds> <shell command>. A test passes
when its command exits 0 and its output holds a line 'TEST PASSED'. Names in
dv/known_issues.txt may fail without failing the run; each is reported.

Tests run in parallel. A command of the form 'BUILD && RUN' holds a lock on
BUILD while it builds, so one build is made once; any other command holds the
lock of its tests.list for its whole run, because those share build folders.

With --coverage, the tests run on line and branch coverage builds in build/cov/build/.
Each test runs in its own folder build/cov/run/<name>/, whose build link points at that
tree, so the commands of tests.list are unchanged and each test leaves its coverage file
and verdict there for make coverage.
"""
import argparse
import concurrent.futures
import hashlib
import json
import os
import shutil
import threading
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD_TIMEOUT = 3600

# coverage builds and runs
COV = ROOT / "build" / "cov"
COV_TREE = COV / "build"
COV_RUNS = COV / "run"
COV_WRAPPER = ROOT / "dv" / "coverage" / "verilator_cov.sh"
# a coverage run takes up to 1.5 times a plain one, and a command that builds and runs in
# one step also gets the build's own limit for the slower coverage build
COV_TIMEOUT_FACTOR = 2
TOP_COVER = "dv/coverage/ntw_bank_cover.sv dv/coverage/ntw_devmem_cover.sv " \
    "dv/coverage/ntw_bias_cover.sv dv/coverage/ntw_top_cover.sv"
COVER_SOURCES = {"top_large_": TOP_COVER, "top_small_": TOP_COVER,
                 "bank_": "dv/coverage/ntw_bank_cover.sv"}


def load_tests(pattern):
    tests = []
    for list_file in sorted(ROOT.glob("dv/**/tests.list")):
        for number, line in enumerate(list_file.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) != 3 or not fields[1].isdigit():
                sys.exit(f"{list_file}:{number}: cannot parse '{line}'")
            name, timeout, command = fields
            if pattern and pattern not in name:
                continue
            tests.append((name, int(timeout), command, str(list_file)))
    return tests


def interleave(tests):
    """Round-robin over tests.list files, the top level first, so that one
    area's serialized tests do not hold every worker."""
    areas = {}
    for test in tests:
        areas.setdefault(test[3], []).append(test)
    order = sorted(areas, key=lambda area: ("dv/top/" not in area, area))
    result = []
    while any(areas[area] for area in order):
        for area in order:
            if areas[area]:
                result.append(areas[area].pop(0))
    return result


def load_known_issues():
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def cover_sources(name):
    for prefix, sources in COVER_SOURCES.items():
        if name.startswith(prefix):
            return sources
    return ""


def coverage_setup(tests, whole_suite):
    """Clears the verdicts of the tests about to run, and the coverage builds when the wrapper
    or a cover checker changed, since the make rules do not depend on them."""
    digest = hashlib.sha256()
    for path in sorted((ROOT / "dv" / "coverage").iterdir()):
        if path.suffix in (".sv", ".vlt", ".sh"):
            digest.update(path.name.encode() + path.read_bytes())
    stamp = COV / "checkers.sha256"
    if not stamp.exists() or stamp.read_text() != digest.hexdigest():
        shutil.rmtree(COV_TREE, ignore_errors=True)
    if whole_suite:
        shutil.rmtree(COV_RUNS, ignore_errors=True)
    COV_TREE.mkdir(parents=True, exist_ok=True)
    stamp.write_text(digest.hexdigest())
    for test in tests:
        work = COV_RUNS / test[0]
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        for item in ("Makefile", "rtl", "dv", "syn", "sw"):
            if (ROOT / item).exists():
                (work / item).symlink_to(ROOT / item)
        (work / "build").symlink_to(COV_TREE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="")
    parser.add_argument("--log-dir", default="")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--coverage", action="store_true",
                        help="run on coverage builds and keep each test's coverage file")
    args = parser.parse_args()
    log_dir = pathlib.Path(args.log_dir or ROOT / "build" / ("cov/logs" if args.coverage else "logs"))
    log_dir.mkdir(parents=True, exist_ok=True)
    tests = load_tests(args.filter)
    known = load_known_issues()
    tests = interleave(tests)
    if not tests:
        print("no tests found")
        return 1
    if args.coverage:
        coverage_setup(tests, not args.filter)
    locks = {}
    locks_guard = threading.Lock()

    def lock_for(key):
        with locks_guard:
            return locks.setdefault(key, threading.Lock())

    def run_one(test):
        name, timeout, command, area = test
        start = time.time()
        output = ""
        cwd, env = ROOT, None
        if args.coverage:
            cwd = COV_RUNS / name
            env = dict(os.environ, VERILATOR=str(COV_WRAPPER), COVERAGE="1",
                       NTW_COVER_SOURCES=cover_sources(name))
            timeout *= COV_TIMEOUT_FACTOR
            if "&&" not in command:
                timeout += BUILD_TIMEOUT
        try:
            if "&&" in command:
                # the build has a limit of its own, so that a slow build on a loaded machine
                # is not taken for a hang of the test
                build, run = (part.strip() for part in command.split("&&", 1))
                with lock_for(build):
                    result = subprocess.run(build, shell=True, cwd=cwd, env=env,
                                            capture_output=True, text=True, timeout=BUILD_TIMEOUT)
                output += result.stdout + result.stderr
                if result.returncode == 0:
                    result = subprocess.run(run, shell=True, cwd=cwd, env=env,
                                            capture_output=True, text=True, timeout=timeout)
                    output += result.stdout + result.stderr
            else:
                with lock_for(area):
                    result = subprocess.run(command, shell=True, cwd=cwd, env=env,
                                            capture_output=True, text=True, timeout=timeout)
                output += result.stdout + result.stderr
            ok = result.returncode == 0 and "TEST PASSED" in output.splitlines()
            why = "" if ok else f"exit {result.returncode}"
        except subprocess.TimeoutExpired as error:
            partial = error.stdout or ""
            output += partial.decode(errors="replace") if isinstance(partial, bytes) else partial
            ok = False
            why = f"timed out after {timeout} s"
        (log_dir / f"{name}.log").write_text(output)
        if args.coverage:
            verdict = {"ok": ok, "why": why, "seconds": round(time.time() - start)}
            (cwd / "verdict.json").write_text(json.dumps(verdict) + "\n")
        return name, ok, why, output, time.time() - start

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, ok, why, output, seconds in pool.map(run_one, tests):
            log = log_dir / f"{name}.log"
            for line in output.splitlines():
                if line.startswith("RESULT "):
                    print(f"  {name}: {line[7:]}")
            if ok:
                passed += 1
                print(f"PASS {name} ({seconds:.0f} s)")
            elif name in known:
                expected += 1
                print(f"KNOWN {name} ({why}; known issue: {known[name]})")
            else:
                failed += 1
                print(f"FAIL {name} ({why}; log {log.relative_to(ROOT)})")
                print("\n".join(output.splitlines()[-15:]))
            sys.stdout.flush()
    print(f"{expected} listed known issues failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
