#!/usr/bin/env python3
"""Draws one-line RTL faults and appends them to dv/mutants/mutants.tsv.

Candidate lines are drawn with shuf from a fixed random source, half from
control logic and half from datapath logic, and each takes the first operator
of OPERATORS that applies. Rows already in the table are kept; a later draw
only adds rows.
"""
import argparse
import pathlib
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = ("# deliberate test bugs: each row is a one-line fault that make mutants applies "
          "to a copy of the tree, never to the product\n"
          "id\tunit\tfile\tline\tclass\told\tnew\ttest\n")

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z(])", ""),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|pop|push|grant|pending|full|empty|count|credit|hit|fire|done|busy)|&&|\|\||1'b[01]")
# inverting a reset branch breaks every test at once, and a loop header mostly
# indexes past an array, so neither says anything about the tests
RESET_BRANCH = re.compile(r"if \(!?rst_n\)|^\s*for \(")
SKIP = re.compile(r"^\s*(//|module|endmodule|input|output|parameter|localparam|typedef|import|`|\)|\(|end|begin|logic|genvar|function|endfunction|return|bind|assert|\.)")


def unit_of(path):
    return path.stem.replace("ntw_", "")


def candidates(files):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip() or RESET_BRANCH.search(text):
                continue
            code = text.split("//")[0]
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((path.relative_to(ROOT).as_posix(), number, kind, text))
    return rows


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def shuffled(lines, count, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed + "\n").encode() * 20000)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(lines), capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="nottoway")
    parser.add_argument("--tests", required=True, help="unit=test pairs, comma separated")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    tests = dict(pair.split("=") for pair in args.tests.split(","))
    files = [ROOT / name for name in args.files]
    existing = TABLE.read_text().splitlines()[2:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    pool = [row for row in candidates(files) if (row[0], str(row[1])) not in taken]
    rows = []
    for kind in ("control", "data"):
        keyed = [f"{file}:{line}" for file, line, k, _ in pool if k == kind]
        for key in shuffled(keyed, args.count // 2, f"{args.seed}-{kind}"):
            file, line = key.rsplit(":", 1)
            text = next(t for f, n, _, t in pool if f == file and str(n) == line)
            new = mutate(text)
            unit = unit_of(pathlib.Path(file))
            rows.append((unit, file, line, kind, text.strip(), new.strip(), tests.get(unit, "none")))
    with TABLE.open("a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        first = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
        for offset, row in enumerate(rows, first):
            table.write(f"M{offset:02d}\t" + "\t".join(row) + "\n")
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
