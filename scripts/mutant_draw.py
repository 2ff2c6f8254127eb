#!/usr/bin/env python3
"""Draws RTL lines with shuf and appends one-line faults to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
RANDOM_SOURCE = ROOT / "dv/tests/cases/mutant_random_source.txt"

# Operators in the order they are tried: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("drop-enable", re.compile(r"\bif \(([^()&|]+) && [^()&|]+\)"), r"if (\1)"),
    ("invert-condition", re.compile(r"\bif \((.+)\) begin"), r"if (!(\1)) begin"),
    ("plus-to-minus", re.compile(r"\+ (\d+'[bdh])?1\b"), r"- \g<1>1"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("xor-to-xnor", re.compile(r"(?<![~^])\^(?![~^])"), "~^"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|enable|state|busy|stall|count|load|zeroize|mode|bypass|accept|grant"
    r"|hold|pop|push|take|free|pending|idle|last)\w*"
    r"|_(valid|ready|enable|state|busy|mode|bypass|accept|grant|hold|pop|push|take|free|pending|idle|last)")
# Reset branches are left alone: inverting them only tests that the design leaves reset at all
RESET_LINE = re.compile(r"\bif \(!rst_ni\)")
SKIP = re.compile(r"^\s*(//|module\b|import\b|localparam\b|parameter\b|input\b|output\b|`|typedef\b|assert\b|\)|\()")


def first_fault(text):
    for name, pattern, replacement in OPERATORS:
        match = pattern.search(text)
        if match:
            old = match.group(0)
            new = match.expand(replacement)
            return name, old, new
    return None


def kind_of(text):
    return "control" if CONTROL_WORDS.search(text) else "datapath"


def read_rows():
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="unit name, as in units_in_ci.txt")
    parser.add_argument("--files", nargs="+", required=True, help="RTL files of the unit")
    parser.add_argument("--test", required=True, help="killing test, such as pad_engine:sim:1")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--kind", choices=["control", "datapath"], help="draw only this kind")
    args = parser.parse_args()

    taken = {(row[2], row[3]) for row in read_rows()}
    candidates = []
    for name in args.files:
        path = ROOT / name
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code) or RESET_LINE.search(code) or (name, str(number)) in taken:
                continue
            if first_fault(code) is None:
                continue
            if args.kind and kind_of(code) != args.kind:
                continue
            candidates.append(f"{name}:{number}")

    if len(candidates) < args.count:
        sys.exit(f"only {len(candidates)} eligible lines for {args.unit}")

    drawn = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}", "-n", str(args.count)],
        input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()

    rows = read_rows()
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    with TABLE.open("a") as table:
        for place in drawn:
            name, number = place.rsplit(":", 1)
            code = (ROOT / name).read_text().splitlines()[int(number) - 1].split("//")[0]
            _, fragment, replacement = first_fault(code)
            old = code.strip()
            new = old.replace(fragment, replacement, 1)
            row = [f"M{next_id:03d}", args.unit, name, number, old, new, args.test, kind_of(code), ""]
            table.write("\t".join(row) + "\n")
            print("\t".join(row[:8]))
            next_id += 1


if __name__ == "__main__":
    main()
