#!/usr/bin/env python3
"""Merges the coverage files of the last 'make test COVERAGE=1' and reports line, branch and
cover-point coverage of the RTL under rtl/, per file, per unit and in total.

The run fails when a test of dv/**/tests.list has no verdict from that run, when a test
outside dv/known_issues.txt failed, when a coverage file or the merged report is missing,
when a line of the merged report cannot be parsed, when an exclusion has no reason or
matches nothing, when the total or a unit's line or branch figure is under the target, or
when a cover point of dv/coverage/cover_points.txt is not hit. A unit figure under the
target passes only as the known issue coverage_<unit>, and an unhit cover point only as
cover_<name>.
"""
import argparse
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import COV, COV_RUNS, load_known_issues, load_tests  # noqa: E402

EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_POINTS = ROOT / "dv" / "coverage" / "cover_points.txt"
TARGET = 90.0

# units of the block, by the file names of their modules
UNITS = [
    ("req_port", ["ntw_req_port"]),
    ("router", ["ntw_bank_router", "ntw_bank_queue"]),
    ("bank", ["ntw_bank.", "ntw_bank_issue", "ntw_bank_lookup", "ntw_bank_data",
              "ntw_bank_reply", "ntw_bank_walker", "ntw_bank_pkg"]),
    ("tag_pipe", ["ntw_tag_pipe"]),
    ("data_array", ["ntw_data_array"]),
    ("combine", ["ntw_combine", "ntw_map_"]),
    ("alu", ["ntw_atomic_alu", "ntw_fp32_add"]),
    ("mshr", ["ntw_mshr"]),
    ("evict_wb", ["ntw_evict_wb"]),
    ("host_agent", ["ntw_host_agent"]),
    ("bias", ["ntw_bias_"]),
    ("devmem_port", ["ntw_devmem_port"]),
    ("ctrl", ["ntw_ctrl"]),
    ("common", ["rtl/common/"]),
    ("top", ["ntw_top", "ntw_pkg", "rtl/builds/"]),
]
KINDS = (("v_line", "line"), ("v_branch", "branch"))


def unit_of(path):
    for unit, keys in UNITS:
        if any(key in path for key in keys):
            return unit
    return None


def collect(tests, known):
    """Returns the coverage files of the last run and the list of failures."""
    files = []
    failed = []
    unrun = []
    for name, _, _, _ in tests:
        work = COV_RUNS / name
        verdict_path = work / "verdict.json"
        if not verdict_path.exists():
            unrun.append(name)
            continue
        verdict = json.loads(verdict_path.read_text())
        if not verdict["ok"]:
            if name in known:
                print(f"KNOWN test {name} failed ({verdict['why']})")
            else:
                failed.append(f"test {name} failed ({verdict['why']}; "
                              f"log build/cov/logs/{name}.log)")
        data = work / "coverage.dat"
        if data.exists():
            points, problems = parse_points(data)
            failed += problems
            if points:
                files.append(data)
            else:
                failed.append(f"no coverage points in the coverage file of {name}")
        elif name in known:
            print(f"KNOWN no coverage file from {name}")
        else:
            failed.append(f"no coverage file from {name}")
    if unrun:
        shown = ", ".join(unrun[:5]) + (", ..." if len(unrun) > 5 else "")
        failed.append(f"no verdict from {len(unrun)} of {len(tests)} tests ({shown}); "
                      "run make test COVERAGE=1 first")
    return files, failed


def merge(files):
    merged = COV / "merged.dat"
    if merged.exists():
        merged.unlink()
    if not files:
        return None, "no coverage files to merge"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)]
                            + [str(path) for path in files], capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        return None, f"verilator_coverage --write failed: {result.stderr.strip()[-400:]}"
    return merged, None


# one coverage point: C '<key><value>...' <count>, keys and values split by 0x01 and 0x02
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    points = []
    problems = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            where = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path
            problems.append(f"{where}:{number}: cannot parse '{line[:80]}'")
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


def figure(hit, total):
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-"


def report(merged, known, missed_path):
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
            # the cover points of the test plan; the cover statements of the bound checkers
            # in rtl/assert are not counted
            if "dv/coverage/" in point.get("f", "").replace("\\", "/"):
                name = point.get("o", "")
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
        key = (line, point.get("n", ""), point.get("S", ""), point.get("o", ""))
        entry = files.setdefault(path, {"v_line": {}, "v_branch": {}})
        entry[kind][key] = entry[kind].get(key, 0) + point["count"]
    for rule, reason, used in rules:
        if used == 0:
            problems.append(f"exclusion {rule[0]}:{rule[1]} matches no coverage point ({reason})")

    # per file, with the points never hit written out for review
    units = {}
    totals = {kind: [0, 0] for kind, _ in KINDS}
    missed = []
    print(f"{'file':44} {'lines':>16} {'branches':>16}")
    for path in sorted(files):
        unit = unit_of(path)
        if unit is None:
            problems.append(f"{path} belongs to no unit")
            unit = "other"
        cells = []
        for kind, label in KINDS:
            hit = sum(1 for count in files[path][kind].values() if count > 0)
            total = len(files[path][kind])
            totals[kind][0] += hit
            totals[kind][1] += total
            sums = units.setdefault(unit, {k: [0, 0] for k, _ in KINDS})[kind]
            sums[0] += hit
            sums[1] += total
            cells.append(figure(hit, total))
            for key, count in sorted(files[path][kind].items()):
                if count == 0:
                    missed.append(f"{path}:{key[0]} {label} {key[3]} {key[2]}")
        print(f"{path:44} {cells[0]:>16} {cells[1]:>16}")
    missed_path.write_text("\n".join(missed) + "\n")
    print(f"points never hit: {missed_path.relative_to(ROOT)}")

    failed = list(problems)
    print(f"\n{'unit':44} {'lines':>16} {'branches':>16}")
    for unit, _ in UNITS + [("other", [])]:
        if unit not in units:
            continue
        print(f"{unit:44} {figure(*units[unit]['v_line']):>16} {figure(*units[unit]['v_branch']):>16}")
        for kind, label in KINDS:
            hit, total = units[unit][kind]
            if total and 100.0 * hit / total < TARGET:
                value = 100.0 * hit / total
                if f"coverage_{unit}" in known:
                    print(f"KNOWN {unit} {label} coverage {value:.1f}% under {TARGET:.0f}% "
                          f"({known[f'coverage_{unit}']})")
                else:
                    failed.append(f"{unit} {label} coverage {value:.1f}% is under {TARGET:.0f}%")
    print()
    for kind, label in KINDS:
        hit, total = totals[kind]
        if total == 0:
            failed.append(f"no {label} coverage points found")
            continue
        value = 100.0 * hit / total
        print(f"RESULT coverage {label}: {hit}/{total} {value:.1f}% (target {TARGET:.0f}%)")
        if value < TARGET:
            failed.append(f"total {label} coverage {value:.1f}% is under {TARGET:.0f}%")

    listed = set()
    for line in COVER_POINTS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name = line.split()[0]
        listed.add(name)
        count = covers.get(name, 0)
        if count > 0:
            print(f"COVER {name}: {count}")
        elif f"cover_{name}" in known:
            print(f"KNOWN cover point {name} not hit ({known[f'cover_{name}']})")
        else:
            failed.append(f"cover point {name} not hit"
                          + ("" if name in covers else " (not in the coverage data)"))
    for name in sorted(set(covers) - listed):
        print(f"COVER {name}: {covers[name]} (not a cover point of the test plan)")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--annotate", default="",
                        help="also write sources annotated with their counts to this folder")
    args = parser.parse_args()
    known = load_known_issues()
    tests = load_tests("")
    if not tests:
        print("FAIL no tests found")
        return 1
    files, failed = collect(tests, known)
    merged, problem = merge(files)
    if merged is None:
        failed.append(problem)
    else:
        failed += report(merged, known, COV / "missed.txt")
        if args.annotate:
            subprocess.run(["verilator_coverage", "--annotate", args.annotate, str(merged)],
                           check=True, capture_output=True)
    for problem in failed:
        print(f"FAIL {problem}")
    print("coverage failed" if failed else "coverage passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
