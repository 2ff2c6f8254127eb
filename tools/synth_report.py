#!/usr/bin/env python3
"""Cells, registers and macros per top-level instance, from gatesyn's --stat report.

Usage: synth_report.py STAT NETLIST LOG
"""
import re
import sys
from collections import Counter, defaultdict

REGISTER = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
MACRO = re.compile(r"^fake")

stat_path, netlist_path, log_path = sys.argv[1:4]

# Module sections of the report
section_line = re.compile(r"^=== (.+) ===$")
count_line = re.compile(r"^(\d+)\s+(\S+)\s+(\S+)$")
submodule_count_line = re.compile(r"^(\d+)\s+-\s+submodules$")
submodule_line = re.compile(r"^(\d+)\s+-\s+(\S+)$")
ignored_lines = [
    re.compile(r"^\d+\s+-\s+(ports|port bits)$"),
    re.compile(r"^Chip area for (top )?module '\\\S+': [\d.]+$"),
    re.compile(r"^of which used for sequential elements: [\d.]+ \([\d.]+%\)$"),
]

cells = {}
cell_types = defaultdict(Counter)
submodules = defaultdict(Counter)
top = None
section = None
problems = []
try:
    stat_lines = open(stat_path).read().splitlines()
except OSError as error:
    sys.exit(f"synth report: {error}")

for number, raw in enumerate(stat_lines, 1):
    line = raw.strip()
    if not line:
        continue
    match = section_line.match(line)
    if match:
        section = match.group(1)
        continue
    top_match = re.match(r"^Chip area for top module '\\(\S+)':", line)
    if top_match:
        top = top_match.group(1)
    if section is None or any(pattern.match(line) for pattern in ignored_lines):
        if section is None:
            problems.append(f"{stat_path}:{number}: text before the first section: {line}")
        continue
    if submodule_count_line.match(line):
        continue
    match = submodule_line.match(line)
    if match:
        submodules[section][match.group(2)] += int(match.group(1))
        continue
    match = count_line.match(line)
    if match:
        count, _, name = match.groups()
        if name == "cells":
            cells[section] = int(count)
        else:
            cell_types[section][name] += int(count)
        continue
    problems.append(f"{stat_path}:{number}: unparsed line: {line}")

if top is None or top not in cells or "design hierarchy" not in cells:
    problems.append(f"{stat_path}: no top module or design summary")
if problems:
    print("\n".join(problems))
    sys.exit(1)


def totals(module, seen=()):
    if module not in cells or module in seen:
        raise SystemExit(f"synth report: module {module} has no section in {stat_path}")
    result = Counter(cell_types[module])
    result["cells"] = cells[module]
    for child, count in submodules[module].items():
        for key, value in totals(child, seen + (module,)).items():
            result[key] += value * count
    return result


def registers(counter):
    return sum(value for name, value in counter.items() if REGISTER.match(name))


def macros(counter):
    return {name: value for name, value in counter.items() if MACRO.match(name)}


# Instance names of the units from the top module of the netlist
instances = {}
try:
    netlist = open(netlist_path)
except OSError as error:
    sys.exit(f"synth report: {error}")
with netlist:
    inside_top = False
    for line in netlist:
        if line.startswith("module "):
            inside_top = re.match(r"module\s+" + re.escape(top) + r"\b", line) is not None
            continue
        if inside_top:
            match = re.match(r"^\s+(\S+)\s+(\S+)\s+\($", line)
            if match and match.group(1) in submodules[top]:
                instances[match.group(1)] = match.group(2)
missing = [module for module in submodules[top] if module not in instances]
if missing:
    sys.exit(f"synth report: no instance of {', '.join(missing)} in the top of {netlist_path}")

# Totals of the run
log_text = open(log_path).read()
match = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers", log_text)
if not match:
    sys.exit(f"synth report: no cell summary in {log_path}")
run_cells, run_registers = int(match.group(1)), int(match.group(2))

whole = totals(top)
design_total = Counter(cell_types["design hierarchy"])
design_total["cells"] = cells["design hierarchy"]
if whole["cells"] != design_total["cells"] or whole["cells"] != run_cells:
    sys.exit(f"synth report: unit cells add up to {whole['cells']}, the run has {run_cells}")
if any(whole[name] != count for name, count in design_total.items()):
    sys.exit(f"synth report: unit cell types do not add up to the design summary of {stat_path}")
if registers(whole) != run_registers:
    sys.exit(f"synth report: unit registers add up to {registers(whole)}, the run has {run_registers}")

rows = []
for module in sorted(submodules[top], key=lambda name: instances[name]):
    unit = totals(module)
    macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros(unit).items()))
    rows.append((instances[module], unit["cells"], registers(unit), macro_text or "-"))
glue = Counter(cell_types[top])
rows.append(("(top level)", cells[top], registers(glue), "-"))

width = max(len(row[0]) for row in rows)
print(f"{'instance':<{width}}  {'cells':>8}  {'registers':>9}  macros")
for name, unit_cells, unit_registers, macro_text in rows:
    print(f"{name:<{width}}  {unit_cells:>8}  {unit_registers:>9}  {macro_text}")
macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros(whole).items()))
print(f"{'total':<{width}}  {whole['cells']:>8}  {registers(whole):>9}  {macro_text or '-'}")
