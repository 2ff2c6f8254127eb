#!/usr/bin/env python3
"""Layout sign-off figures of each unit from the flow's reports.

pnr_check.py [--all-units] UNIT_DIR..

With --all-units the folders must be those of every unit that rtl/bm_top.sv instantiates."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP = ROOT / "rtl" / "bm_top.sv"

CORNERS = ("WC", "BC")

# 360 MHz, rounded down
CLOCK_PERIOD = 2777.0

CONSTRAINT_GAPS = ("no_input_delay", "no_output_delay", "unconstrained_endpoints", "no_clock",
                   "loops")

CORNER_LINES = (
    (re.compile(r"slack (\w+) (setup|hold) (-?[0-9.]+)$"), "slack"),
    (re.compile(r"tree (\w+) early (-?[0-9.]+) late (-?[0-9.]+)$"), "tree"),
    (re.compile(r"clock (\w+) period ([0-9.]+) source (\S+) propagated ([01])$"), "clock"),
    (re.compile(r"constraints (\w+) (met|failed)$"), "constraints"),
    (re.compile(r"reset (\w+) setup ([0-9]+) hold ([0-9]+)$"), "reset"),
    (re.compile(r"corner (\w+) voltage (-?[0-9.]+) temperature (-?[0-9.]+) cells ([0-9]+)$"),
     "point"),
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
    figures = {"slack": {}, "tree": {}, "clock": {}, "constraints": {}, "reset": {}, "point": {}}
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
            elif kind == "clock":
                figures["clock"][match[1]] = (float(match[2]), match[3], match[4] == "1")
            elif kind == "constraints":
                figures["constraints"][match[1]] = match[2] == "met"
            elif kind == "reset":
                figures["reset"][match[1]] = (int(match[2]), int(match[3]))
            elif kind == "point":
                figures["point"].setdefault(match[1], []).append((float(match[2]), float(match[3])))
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
        if corner not in figures["point"]:
            raise CheckError(f"{path}: no operating point at corner {corner}")
    if "clk_i" not in figures["clock"]:
        raise CheckError(f"{path}: no line for clock clk_i")
    for gap in CONSTRAINT_GAPS:
        if gap not in figures["constraints"]:
            raise CheckError(f"{path}: no line for constraint check {gap}")
    if "rst_ni" not in figures["reset"]:
        raise CheckError(f"{path}: no line for reset rst_ni")
    for key in ("cells", "nets_signal", "nets_unrouted", "area_cells", "area_core"):
        if key not in figures:
            raise CheckError(f"{path}: no line for {key.replace('_', ' ')}")
    return figures


def timing_basis_failures(figures):
    """The clocks, constraint checks, reset paths and corner libraries behind the slacks."""
    failures = []
    for name, (period, _, _) in sorted(figures["clock"].items()):
        if period != CLOCK_PERIOD:
            failures.append(f"clock {name} has a period of {period:.2f} ps, not {CLOCK_PERIOD:.0f}")
    _, source, propagated = figures["clock"]["clk_i"]
    if source != "clk_i":
        failures.append(f"clock clk_i comes from {source}, not the port clk_i")
    if not propagated:
        failures.append("clock clk_i is ideal, not propagated")

    for gap, met in figures["constraints"].items():
        if not met:
            failures.append(f"constraint check {gap} failed (listing in the flow's 6_report.log)")

    # The glue drives every unit's reset and takes the chip's reset asynchronously
    port = "rst_no" if "rst_no" in figures["reset"] else "rst_ni"
    for check, count in zip(("setup", "hold"), figures["reset"][port]):
        if not count:
            failures.append(f"no {check} path through {port}")

    # One operating point per corner, the slow one at the lower voltage
    for corner, points in sorted(figures["point"].items()):
        if len(points) > 1:
            listing = ", ".join(f"{voltage:.2f} V {temperature:.2f} C"
                                for voltage, temperature in sorted(points))
            failures.append(f"cells at corner {corner} are timed at several operating points: "
                            f"{listing}")
    slow = max(voltage for voltage, _ in figures["point"]["WC"])
    fast = min(voltage for voltage, _ in figures["point"]["BC"])
    if slow >= fast:
        failures.append(f"WC is timed at {slow:.2f} V, not below the {fast:.2f} V of BC")
    return failures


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

    failures = timing_basis_failures(figures)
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


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def drop_parameter_lists(text):
    while start := re.search(r"#\s*\(", text):
        depth = 0
        for end in range(start.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[end], 0)
            if depth == 0:
                break
        else:
            raise CheckError(f"{TOP}: unbalanced parameter list")
        text = text[:start.start()] + " " + text[end + 1:]
    return text


def top_units():
    """Modules instantiated in the top level, from every 'module instance (' statement."""
    text = drop_parameter_lists(strip_comments(TOP.read_text()))
    body = re.search(r"\bmodule\s+bm_top\b.*?\)\s*;(.*)\bendmodule\b", text, re.DOTALL)
    if not body:
        raise CheckError(f"{TOP}: no module bm_top")
    keywords = {"if", "else", "for", "foreach", "while", "case", "assert", "assume", "cover",
                "return", "begin", "end", "generate"}
    units = set()
    for match in re.finditer(r"(?<![\w.$'])([A-Za-z_]\w*)\s+([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)?\(",
                             body[1]):
        if match[1] not in keywords and match[2] not in keywords:
            units.add(match[1])
    if not units:
        raise CheckError(f"{TOP}: no unit instances")
    return units


def main(args):
    all_units = "--all-units" in args
    unit_dirs = [arg for arg in args if arg != "--all-units"]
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

    if all_units:
        laid_out = {Path(unit_dir).name for unit_dir in unit_dirs}
        try:
            units = top_units()
        except (CheckError, OSError) as error:
            print(f"FAIL   {error}")
            return 1
        for unit in sorted(units - laid_out):
            print(f"FAIL   {unit} is a unit of bm_top but was not laid out")
            status = 1
        for unit in sorted(laid_out - units):
            print(f"FAIL   {unit} was laid out but is no unit of bm_top")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
