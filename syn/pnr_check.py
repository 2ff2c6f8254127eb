#!/usr/bin/env python3
"""Layout sign-off figures of each unit from the flow's reports: pnr_check.py UNIT_DIR.."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

CORNER_LINES = (
    (re.compile(r"slack (\w+) (setup|hold) (-?[0-9.]+)$"), "slack"),
    (re.compile(r"tree (\w+) early (-?[0-9.]+) late (-?[0-9.]+)$"), "tree"),
    (re.compile(r"nets (signal|unrouted) ([0-9]+)$"), "nets"),
    (re.compile(r"cells ([0-9]+)$"), "cells"),
    (re.compile(r"area (cells|core) ([0-9.]+)$"), "area"),
)

# Lines of a router violation entry
DRC_LINES = (
    re.compile(r"violation type: .+$"),
    re.compile(r"\s+srcs: .*$"),
    re.compile(r"\s+bbox = .+$"),
    re.compile(r"\s+congestion information: .*$"),
    re.compile(r"\s+comment: .*$"),
)

FINISH_COUNTS = ("setup violation count", "hold violation count",
                 "max slew violation count", "max cap violation count")


class CheckError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text().splitlines()


def flow_reports(unit_dir):
    reports = sorted(unit_dir.glob("flow/reports/asap7/*/base"))
    if len(reports) != 1:
        raise CheckError(f"{unit_dir}: expected one report folder of the flow")
    return reports[0]


def corner_figures(path):
    figures = {"slack": {}, "tree": {}}
    for number, line in enumerate(read_lines(path), 1):
        for pattern, kind in CORNER_LINES:
            match = pattern.match(line)
            if not match:
                continue
            if kind == "slack":
                figures["slack"][(match[1], match[2])] = float(match[3])
            elif kind == "tree":
                figures["tree"][(match[1], "early")] = float(match[2])
                figures["tree"][(match[1], "late")] = float(match[3])
            elif kind == "cells":
                figures["cells"] = int(match[1])
            elif kind == "nets":
                figures[f"nets_{match[1]}"] = int(match[2])
            else:
                figures[f"area_{match[1]}"] = float(match[2])
            break
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["slack"]:
                raise CheckError(f"{path}: no {check} slack at corner {corner}")
        for end in ("early", "late"):
            if (corner, end) not in figures["tree"]:
                raise CheckError(f"{path}: no {end} clock latency at corner {corner}")
    for key in ("cells", "nets_signal", "nets_unrouted", "area_cells", "area_core"):
        if key not in figures:
            raise CheckError(f"{path}: no line for {key.replace('_', ' ')}")
    return figures


def drc_count(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        if not any(pattern.match(line) for pattern in DRC_LINES):
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        if line.startswith("violation type:"):
            count += 1
    return count


def finish_counts(path):
    text = "\n".join(read_lines(path))
    counts = {}
    for name in FINISH_COUNTS:
        match = re.search(rf"^{name} ([0-9]+)$", text, re.MULTILINE)
        if not match:
            raise CheckError(f"{path}: no section '{name}'")
        counts[name] = int(match[1])
    return counts


def check_unit(unit_dir):
    reports = flow_reports(unit_dir)
    figures = corner_figures(reports / "6_corners.rpt")
    drc = drc_count(reports / "5_route_drc.rpt")
    counts = finish_counts(reports / "6_finish.rpt")

    failures = []
    for (corner, check), slack in figures["slack"].items():
        if slack < 0:
            failures.append(f"{check} slack {slack:.2f} ps at {corner}")
    if figures["nets_unrouted"]:
        failures.append(f"{figures['nets_unrouted']} nets unrouted")
    if drc:
        failures.append(f"{drc} router DRC violations")
    failures += [f"{name} {value}" for name, value in counts.items() if value]

    tree = figures["tree"]
    slack = figures["slack"]
    utilisation = 100.0 * figures["area_cells"] / figures["area_core"]
    print(f"{unit_dir.name:16} {figures['cells']:>8} {figures['area_cells']:>10.1f} "
          f"{utilisation:>5.1f}% "
          f"{slack['WC', 'setup']:>9.2f} {slack['WC', 'hold']:>8.2f} "
          f"{slack['BC', 'setup']:>9.2f} {slack['BC', 'hold']:>8.2f} {drc:>4} "
          f"{figures['nets_signal'] - figures['nets_unrouted']:>7}/{figures['nets_signal']} "
          f"{tree['WC', 'early']:>7.1f}-{tree['WC', 'late']:<6.1f} "
          f"{tree['BC', 'early']:>7.1f}-{tree['BC', 'late']:<6.1f}")
    return failures


def main(unit_dirs):
    if not unit_dirs:
        print(__doc__.strip())
        return 2
    print(f"{'unit':16} {'cells':>8} {'area um2':>10} {'util':>6} {'WC setup':>9} {'WC hold':>8} "
          f"{'BC setup':>9} {'BC hold':>8} {'DRC':>4} {'routed nets':>15} {'WC tree':>14} "
          f"{'BC tree':>14}")
    status = 0
    for unit_dir in map(Path, unit_dirs):
        try:
            failures = check_unit(unit_dir)
        except CheckError as error:
            failures = [str(error)]
        for failure in failures:
            print(f"FAIL   {unit_dir.name}: {failure}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
