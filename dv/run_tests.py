#!/usr/bin/env python3
"""Runs every test named in dv/**/tests.list and prints one line per test.

A tests.list line is: <name> <timeout seconds> <shell command>. A test passes
when its command exits 0 and its output holds a line 'TEST PASSED'. Names in
dv/known_issues.txt may fail without failing the run; each is reported.

Tests run in parallel. Each distinct BUILD of a command 'BUILD && RUN' is made
once, ahead of the tests, and a test waits for its build without taking a job.
Any other command builds as part of its run, so only one test of its tests.list
runs at a time, because those share build folders. The builds and those
tests.list files start first, the ones that the most test time waits on ahead,
and then the tests with the longest time limits.

With --coverage, the tests run on line and branch coverage builds in build/cov/build/.
Each test runs in its own folder build/cov/run/<name>/, whose build link points at that
tree, so the commands of tests.list are unchanged and each test leaves its coverage file
and verdict there for make coverage.
"""
import argparse
import hashlib
import json
import os
import shutil
import signal
import threading
import pathlib
import queue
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
                 "bank_": "dv/coverage/ntw_bank_cover.sv",
                 "mem_devmem_port": "dv/coverage/ntw_devmem_cover.sv",
                 "mem_bias_tracker": "dv/coverage/ntw_bias_cover.sv"}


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


def split_build(command):
    if "&&" not in command:
        return None, command
    build, run = (part.strip() for part in command.split("&&", 1))
    return build, run


def schedule(tests):
    """Orders the work: first each shared build and each tests.list whose tests build as
    they run, by the sum of the time limits that wait on it, then the tests of the shared
    builds, longest time limit first."""
    weight = {}
    for name, timeout, command, area in tests:
        key = split_build(command)[0] or area
        weight[key] = weight.get(key, 0) + timeout
    tests = sorted(tests, key=lambda test: -test[1])
    builds = {split_build(test[2])[0] for test in tests} - {None}
    first = [(weight[build], ("build", build)) for build in sorted(builds)]
    first += [(weight[test[3]], ("test", test)) for test in tests if not split_build(test[2])[0]]
    first.sort(key=lambda item: -item[0])
    return [item for _, item in first] + [("test", test) for test in tests if split_build(test[2])[0]]


def run_limited(command, cwd, env, timeout):
    """Runs a shell command in a session of its own, so that a time-out ends every process it
    started, not only the shell."""
    process = subprocess.Popen(command, shell=True, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired as error:
        os.killpg(process.pid, signal.SIGKILL)
        partial, _ = process.communicate()
        error.stdout = partial
        raise error
    return process.returncode, output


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
    if not tests:
        print("no tests found")
        return 1
    if args.coverage:
        coverage_setup(tests, not args.filter)
    work = schedule(tests)

    def place(test):
        name = test[0]
        if not args.coverage:
            return ROOT, None
        env = dict(os.environ, VERILATOR=str(COV_WRAPPER), COVERAGE="1",
                   NTW_COVER_SOURCES=cover_sources(name))
        return COV_RUNS / name, env

    def run_build(build):
        # the build has a limit of its own, so that a slow build on a loaded machine
        # is not taken for a hang of a test
        first = next(test for test in tests if split_build(test[2])[0] == build)
        cwd, env = place(first)
        try:
            code, output = run_limited(build, cwd, env, BUILD_TIMEOUT)
            return code, output
        except subprocess.TimeoutExpired:
            return None, f"build '{build}' timed out after {BUILD_TIMEOUT} s\n"

    def run_test(test):
        name, timeout, command, area = test
        start = time.time()
        cwd, env = place(test)
        build, run = split_build(command)
        if args.coverage:
            timeout *= COV_TIMEOUT_FACTOR
            if not build:
                timeout += BUILD_TIMEOUT
        output = ""
        if build and built[build][0] != 0:
            code, output = built[build]
            ok = False
            why = "build timed out" if code is None else f"build exit {code}"
        else:
            try:
                code, output = run_limited(run, cwd, env, timeout)
                ok = code == 0 and "TEST PASSED" in output.splitlines()
                why = "" if ok else f"exit {code}"
            except subprocess.TimeoutExpired as error:
                partial = error.stdout or ""
                output = partial.decode(errors="replace") if isinstance(partial, bytes) else partial
                ok = False
                why = f"timed out after {timeout} s"
        (log_dir / f"{name}.log").write_text(output)
        if args.coverage:
            verdict = {"ok": ok, "why": why, "seconds": round(time.time() - start)}
            (cwd / "verdict.json").write_text(json.dumps(verdict) + "\n")
        return name, ok, why, output, time.time() - start

    # a test is ready when its build is made, or when no other test of its tests.list runs
    built = {}
    busy_areas = set()
    guard = threading.Condition()
    results = queue.Queue()

    def ready(item):
        kind, what = item
        if kind == "build":
            return True
        build, _ = split_build(what[2])
        return build in built if build else what[3] not in busy_areas

    def take():
        with guard:
            while work:
                item = next((item for item in work if ready(item)), None)
                if item:
                    work.remove(item)
                    kind, what = item
                    if kind == "test" and not split_build(what[2])[0]:
                        busy_areas.add(what[3])
                    return item
                guard.wait()
        return None

    def worker():
        while True:
            item = take()
            if item is None:
                return
            kind, what = item
            if kind == "build":
                try:
                    outcome = run_build(what)
                except Exception as error:  # noqa: BLE001, a runner fault fails its tests
                    outcome = (None, f"runner error: {error}\n")
                with guard:
                    built[what] = outcome
                    guard.notify_all()
                continue
            try:
                results.put(run_test(what))
            except Exception as error:  # noqa: BLE001, a runner fault fails the test
                results.put((what[0], False, f"runner error: {error}", "", 0.0))
            with guard:
                if not split_build(what[2])[0]:
                    busy_areas.discard(what[3])
                guard.notify_all()

    workers = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    passed = failed = expected = 0
    for _ in tests:
        name, ok, why, output, seconds = results.get()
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
