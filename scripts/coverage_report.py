#!/usr/bin/env python3
"""Line, branch and cover-point summary of merged Verilator coverage data"""

import argparse
import fnmatch
import re
import sys
from pathlib import Path


def read_exclusions(path):
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split(" | ")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{path}:{number}: expected 'file glob | source regex | reason'")
        try:
            pattern = re.compile(fields[1])
        except re.error as error:
            sys.exit(f"{path}:{number}: bad regex: {error}")
        rules.append({"glob": fields[0], "regex": pattern, "reason": fields[2], "used": 0,
                      "where": f"{path}:{number}"})
    return rules


def read_info(path):
    files = {}
    current = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = files.setdefault(text[3:], {"lines": {}, "branches": {}})
        elif text.startswith("DA:") and current is not None:
            line, count = text[3:].split(",")[:2]
            line = int(line)
            current["lines"][line] = max(current["lines"].get(line, 0), int(count))
        elif text == "end_of_record":
            current = None
    return files


# Coverage data records: C '<\001key\002value...>' count
def read_points(path):
    points = []
    for text in Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\002", 1) for item in body.split("\001") if "\002" in item)
        fields["count"] = int(count)
        points.append(fields)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--plan", default="dv/coverage/")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--details", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    files = read_info(args.info)
    points = read_points(args.data)

    # The lcov export also lists the line points of a line as branches, so the branches are
    # taken from the data itself: every if, else, case and ?: arm, by source position, summed
    # over the instances and parameter sets that share it
    for point in points:
        if point.get("t") != "branch" or point.get("f") not in files:
            continue
        key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
        branches = files[point["f"]]["branches"]
        branches[key] = branches.get(key, 0) + point["count"]
    details = []
    rows = []
    total = {"lines": [0, 0], "branches": [0, 0]}
    excluded = {"lines": 0, "branches": 0}

    for name in sorted(files):
        if not name.startswith(args.rtl):
            continue
        source = Path(name).read_text().splitlines() if Path(name).exists() else []
        record = files[name]

        def excluded_line(line):
            text = source[line - 1] if 0 < line <= len(source) else ""
            for rule in rules:
                if fnmatch.fnmatch(name, rule["glob"]) and rule["regex"].search(text):
                    rule["used"] += 1
                    return True
            return False

        skip = {line for line in set(record["lines"]) | {key[0] for key in record["branches"]}
                if excluded_line(line)}
        lines = {line: count for line, count in record["lines"].items() if line not in skip}
        branches = {key: count for key, count in record["branches"].items()
                    if key[0] not in skip}
        excluded["lines"] += len(record["lines"]) - len(lines)
        excluded["branches"] += len(record["branches"]) - len(branches)

        line_hit = sum(1 for count in lines.values() if count > 0)
        branch_hit = sum(1 for count in branches.values() if count > 0)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches)))
        total["lines"][0] += line_hit
        total["lines"][1] += len(lines)
        total["branches"][0] += branch_hit
        total["branches"][1] += len(branches)

        for line in sorted(line for line, count in lines.items() if count == 0):
            text = source[line - 1].strip() if 0 < line <= len(source) else ""
            details.append(f"{name}:{line}: line not hit: {text}")
        for key in sorted(key for key, count in branches.items() if count == 0):
            text = source[key[0] - 1].strip() if 0 < key[0] <= len(source) else ""
            details.append(f"{name}:{key[0]}: branch '{key[2]}' not hit: {text}")

    if not rows:
        sys.exit(f"no coverage records for files under {args.rtl}")

    print(f"{'File':<34} {'Lines':>15} {'Branches':>15}")
    lows = []
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        mark = ""
        if line_pct < args.min or branch_pct < args.min:
            mark = "  below"
            lows.append(name)
        print(f"{name:<34} {line_pct:6.1f}% {line_hit:>4}/{line_total:<4}"
              f"{branch_pct:6.1f}% {branch_hit:>4}/{branch_total:<4}{mark}")
    line_pct = percent(*total["lines"])
    branch_pct = percent(*total["branches"])
    print(f"{'total':<34} {line_pct:6.1f}% {total['lines'][0]:>4}/{total['lines'][1]:<4}"
          f"{branch_pct:6.1f}% {total['branches'][0]:>4}/{total['branches'][1]:<4}")
    print(f"excluded: {excluded['lines']} lines and {excluded['branches']} branches "
          f"by {len(rules)} rules of {args.exclusions}")
    for rule in rules:
        if rule["used"] == 0:
            print(f"  {rule['where']}: excludes nothing, {rule['reason']}")
        else:
            print(f"  {rule['where']}: {rule['used']} lines, {rule['reason']}")

    # Cover points
    plan = []
    other_hit = 0
    other_total = 0
    for point in points:
        if point.get("t") not in ("covergroup", "user"):
            continue
        where = point.get("f", "")
        label = point.get("h", "?")
        if where.startswith(args.plan):
            plan.append((label, point["count"]))
        else:
            other_total += 1
            if point["count"] > 0:
                other_hit += 1
            else:
                details.append(f"{where}:{point.get('l', '?')}: checker cover not hit: {label}")
    unhit = [label for label, count in plan if count == 0]
    print(f"test-plan cover points: {len(plan) - len(unhit)} of {len(plan)} hit")
    for label, count in sorted(plan):
        print(f"  {'hit  ' if count else 'UNHIT'} {count:>9}  {label}")
    print(f"checker cover properties: {other_hit} of {other_total} hit")

    Path(args.details).write_text("\n".join(details) + "\n")
    print(f"uncovered lines, branches and checker covers: {args.details}")

    failures = []
    if line_pct < args.min:
        failures.append(f"lines {line_pct:.1f}% below {args.min:.0f}%")
    if branch_pct < args.min:
        failures.append(f"branches {branch_pct:.1f}% below {args.min:.0f}%")
    if not plan:
        failures.append(f"no test-plan cover points from {args.plan}")
    if unhit:
        failures.append(f"{len(unhit)} test-plan cover points not hit")
    if lows:
        print(f"files below {args.min:.0f}%: {', '.join(Path(name).name for name in lows)}")
    if failures:
        print("FAIL   coverage: " + ", ".join(failures))
        return 1
    print("PASS   coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
