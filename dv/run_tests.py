#!/usr/bin/env python3
"""Runs every test named in dv/**/tests.list and prints one line per test.

A tests.list line is: <name> <timeout seconds> <shell command>. A test passes
when its command exits 0 and its output holds a line 'TEST PASSED'. Names in
dv/known_issues.txt may fail without failing the run; each is reported.
"""
import argparse
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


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
            tests.append((name, int(timeout), command))
    return tests


def load_known_issues():
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="")
    parser.add_argument("--log-dir", default=str(ROOT / "build" / "logs"))
    args = parser.parse_args()
    log_dir = pathlib.Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    tests = load_tests(args.filter)
    known = load_known_issues()
    if not tests:
        print("no tests found")
        return 1
    passed = failed = expected = 0
    for name, timeout, command in tests:
        start = time.time()
        log = log_dir / f"{name}.log"
        try:
            result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True,
                                    text=True, timeout=timeout)
            output = result.stdout + result.stderr
            ok = result.returncode == 0 and "TEST PASSED" in output.splitlines()
            why = "" if ok else f"exit {result.returncode}"
        except subprocess.TimeoutExpired as error:
            output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
            ok = False
            why = f"timed out after {timeout} s"
        log.write_text(output)
        for line in output.splitlines():
            if line.startswith("RESULT "):
                print(f"  {name}: {line[7:]}")
        seconds = time.time() - start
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
    print(f"{expected} listed known issues failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
