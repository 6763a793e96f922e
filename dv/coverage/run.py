#!/usr/bin/env python3
"""Runs the tests of dv/**/tests.list on coverage builds and reports line, branch and
cover-point coverage of the RTL under rtl/.

Each test runs in its own folder under build/cov/run/, whose build/ link points at the
shared coverage build folder build/cov/build/, so coverage builds never touch the test
builds. The make rules call dv/coverage/verilator_cov.sh in place of verilator.

The run fails when a test outside dv/known_issues.txt fails, when a coverage file or the
merged report is missing, when a report line cannot be parsed, when an exclusion has no
reason or matches nothing, when total line or branch coverage is under the target, or when
a cover point of dv/coverage/cover_points.txt is not hit and its name, prefixed with
cover_, is not in dv/known_issues.txt.
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import interleave, load_known_issues, load_tests  # noqa: E402

COV = ROOT / "build" / "cov"
RUNS = COV / "run"
TREE = COV / "build"
WRAPPER = ROOT / "dv" / "coverage" / "verilator_cov.sh"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_POINTS = ROOT / "dv" / "coverage" / "cover_points.txt"
TARGET = 90.0
# coverage builds and runs are slower than the test builds, and a command that builds and runs
# in one step has its build counted in its time
TIMEOUT_FACTOR = 3
BUILD_ALLOWANCE = 3600

# cover checkers bound into each testbench that holds their modules, by test name
TOP_COVER = ["dv/coverage/ntw_bank_cover.sv", "dv/coverage/ntw_devmem_cover.sv",
             "dv/coverage/ntw_bias_cover.sv", "dv/coverage/ntw_top_cover.sv"]
COVER_SOURCES = {
    "top_large_": TOP_COVER,
    "top_small_": TOP_COVER,
    "bank_": ["dv/coverage/ntw_bank_cover.sv"],
}


def cover_sources(name):
    for prefix, sources in COVER_SOURCES.items():
        if name.startswith(prefix):
            return " ".join(sources)
    return ""


def prepare(name):
    work = RUNS / name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in ("Makefile", "rtl", "dv", "syn", "sw"):
        if (ROOT / item).exists():
            (work / item).symlink_to(ROOT / item)
    (work / "build").symlink_to(TREE)
    return work


def run_tests(tests, jobs):
    """Runs every test with the locking of dv/run_tests.py; returns {name: (ok, why)}."""
    locks = {}
    guard = threading.Lock()

    def lock_for(key):
        with guard:
            return locks.setdefault(key, threading.Lock())

    def run_one(test):
        name, timeout, command, area = test
        work = prepare(name)
        env = dict(os.environ, VERILATOR=str(WRAPPER), NTW_COVER_SOURCES=cover_sources(name))
        timeout = timeout * TIMEOUT_FACTOR + BUILD_ALLOWANCE
        start = time.time()
        output = ""

        def step(part):
            return subprocess.run(part, shell=True, cwd=work, env=env, capture_output=True,
                                  text=True, timeout=timeout)
        try:
            if "&&" in command:
                build, run = (part.strip() for part in command.split("&&", 1))
                with lock_for(build):
                    result = step(build)
                output += result.stdout + result.stderr
                if result.returncode == 0:
                    result = step(run)
                    output += result.stdout + result.stderr
            else:
                with lock_for(area):
                    result = step(command)
                output += result.stdout + result.stderr
            ok = result.returncode == 0 and "TEST PASSED" in output.splitlines()
            why = "" if ok else f"exit {result.returncode}"
        except subprocess.TimeoutExpired:
            ok = False
            why = f"timed out after {timeout} s"
        (COV / "logs").mkdir(parents=True, exist_ok=True)
        (COV / "logs" / f"{name}.log").write_text(output)
        return name, ok, why, time.time() - start

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, ok, why, seconds in pool.map(run_one, interleave(tests)):
            results[name] = (ok, why)
            print(f"{'PASS' if ok else 'FAIL'} {name} ({seconds:.0f} s{', ' + why if why else ''})")
            sys.stdout.flush()
    return results


def merge(names):
    files = []
    missing = []
    for name in names:
        found = [path for path in (RUNS / name / "coverage.dat", RUNS / name / "logs" / "coverage.dat")
                 if path.exists()]
        if found:
            files.extend(found)
        else:
            missing.append(name)
    merged = COV / "merged.dat"
    if merged.exists():
        merged.unlink()
    if files:
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                       check=True, capture_output=True, text=True)
    return merged, missing


# one coverage point of a .dat file: C '<key><value>...' <count>, keys and values split by
# the bytes 0x01 and 0x02
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    points = []
    problems = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            problems.append(f"{path.name}:{number}: cannot parse '{line[:80]}'")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points, problems


def load_exclusions():
    rules = []
    problems = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            problems.append(f"exclusions line {number}: no reason given for {where}")
            continue
        path, _, span = where.partition(":")
        if span:
            first, _, last = span.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                problems.append(f"exclusions line {number}: cannot parse '{where}'")
                continue
            rule = (path, int(first), int(last or first))
        else:
            rule = (path, 0, 1 << 30)
        rules.append([rule, reason.strip(), 0])
    return rules, problems


def source_path(raw):
    path = raw.replace("\\", "/")
    index = path.rfind("rtl/")
    return path[index:] if index >= 0 else None


def report(merged, known):
    problems = []
    points, parse_problems = parse_points(merged)
    problems += parse_problems
    rules, rule_problems = load_exclusions()
    problems += rule_problems
    files = {}
    covers = {}
    for point in points:
        page = point.get("page", "")
        kind = page.split("/", 1)[0]
        if kind == "v_user":
            name = point.get("o", "").split(".")[-1]
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        path = source_path(point.get("f", ""))
        if path is None:
            continue
        if kind not in ("v_line", "v_branch"):
            problems.append(f"unknown coverage kind {page} in {path}")
            continue
        line = int(point.get("l", "0"))
        excluded = False
        for rule in rules:
            rule_path, first, last = rule[0]
            inside = path.startswith(rule_path) if rule_path.endswith("/") else path == rule_path
            if inside and first <= line <= last:
                rule[2] += 1
                excluded = True
        if excluded:
            continue
        # a point of the source counts once, hit when any instance in any build hits it;
        # point numbers and hierarchy differ between builds, so they are not part of the key
        key = (line, point.get("S", ""), point.get("o", ""))
        entry = files.setdefault(path, {"v_line": {}, "v_branch": {}})
        entry[kind][key] = entry[kind].get(key, 0) + point["count"]
    for rule, reason, used in rules:
        if used == 0:
            problems.append(f"exclusion {rule[0]}:{rule[1]} matches no coverage point ({reason})")

    print(f"{'file':44} {'lines':>14} {'branches':>14}")
    totals = {"v_line": [0, 0], "v_branch": [0, 0]}
    for path in sorted(files):
        cells = []
        for kind in ("v_line", "v_branch"):
            hit = sum(1 for count in files[path][kind].values() if count > 0)
            total = len(files[path][kind])
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-")
        print(f"{path:44} {cells[0]:>14} {cells[1]:>14}")
    figures = {}
    for kind, label in (("v_line", "line"), ("v_branch", "branch")):
        hit, total = totals[kind]
        if total == 0:
            problems.append(f"no {label} coverage points found")
            continue
        figures[label] = 100.0 * hit / total
        print(f"RESULT coverage {label}: {hit}/{total} {figures[label]:.1f}% (target {TARGET:.0f}%)")

    failed = list(problems)
    for label, value in figures.items():
        if value < TARGET:
            if f"coverage_{label}" in known:
                print(f"KNOWN {label} coverage {value:.1f}% under {TARGET:.0f}%")
            else:
                failed.append(f"{label} coverage {value:.1f}% is under {TARGET:.0f}%")

    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name = line.split()[0]
        count = covers.get(name, 0)
        if count > 0:
            print(f"COVER {name}: {count}")
        elif f"cover_{name}" in known:
            print(f"KNOWN cover point {name} not hit ({known[f'cover_{name}']})")
        else:
            failed.append(f"cover point {name} not hit"
                          + ("" if name in covers else " (not in the coverage data)"))
    for problem in failed:
        print(f"FAIL {problem}")
    return not failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="")
    parser.add_argument("--exclude", default="", help="leave out tests whose name holds this")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--report-only", action="store_true",
                        help="report on the coverage files of the last run")
    args = parser.parse_args()
    known = load_known_issues()
    tests = [test for test in load_tests(args.filter)
             if not (args.exclude and args.exclude in test[0])]
    if not tests:
        print("no tests found")
        return 1
    ok = True
    if not args.report_only:
        TREE.mkdir(parents=True, exist_ok=True)
        results = run_tests(tests, args.jobs)
        for name, (passed, why) in sorted(results.items()):
            if not passed and name not in known:
                print(f"FAIL test {name} ({why}; log build/cov/logs/{name}.log)")
                ok = False
    merged, missing = merge([test[0] for test in tests])
    for name in missing:
        if name in known:
            print(f"KNOWN no coverage file from {name}")
        else:
            print(f"FAIL no coverage file from {name}")
            ok = False
    if not merged.exists():
        print("FAIL no merged coverage report")
        return 1
    ok = report(merged, known) and ok
    print("coverage passed" if ok else "coverage failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
