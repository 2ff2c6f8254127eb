#!/usr/bin/env python3
"""Border budget check of syn/bm.sdc against the unit wiring of rtl/bm_top.sv: budget_check.py"""

import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SDC = ROOT / "syn" / "bm.sdc"
TOP = ROOT / "rtl" / "bm_top.sv"

# Ports with budgets of their own in the constraints
SPECIAL_PORTS = {"clk_i", "rst_ni", "rst_no"}


class CheckError(Exception):
    pass


def sdc_numbers(text):
    numbers = {}
    for name in ("clock_period", "wire_late", "hold_handoff", "wire_early", "reset_top_wire",
                 "handoff_default", "handoff_block_input"):
        match = re.search(rf"^set {name} (-?[0-9]+)\s*$", text, re.MULTILINE)
        if not match:
            raise CheckError(f"{SDC}: no 'set {name}'")
        numbers[name] = int(match[1])
    return numbers


def sdc_port_times(text):
    """Handoff time of every listed port."""
    port_time = {}
    for match in re.finditer(r"^set handoff_ports\(([0-9]+)\) \{(.*?)^\}", text,
                             re.MULTILINE | re.DOTALL):
        for port in match[2].split():
            if port in port_time:
                raise CheckError(f"{SDC}: {port} is listed under {port_time[port]} and {match[1]}")
            port_time[port] = int(match[1])
    if not port_time:
        raise CheckError(f"{SDC}: no handoff_ports lists")
    return port_time


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def top_wiring(text):
    """Unit ports on each top-level net, and the block's own ports with their direction."""
    text = strip_comments(text)
    header = re.search(r"\bmodule\s+bm_top\b.*?\)\s*;", text, re.DOTALL)
    if not header:
        raise CheckError(f"{TOP}: no module header")
    block_ports = {}
    for match in re.finditer(r"\b(input|output)\s+logic\s*(?:\[[^\]]*\]\s*)?(\w+)", header[0]):
        block_ports[match[2]] = match[1]

    body = text[header.end():]
    parent = {}

    def find(name):
        parent.setdefault(name, name)
        while parent[name] != name:
            parent[name] = parent[parent[name]]
            name = parent[name]
        return name

    def join(first, second):
        parent[find(first)] = find(second)

    # Continuous assignments join every signal on the right to the one on the left
    for match in re.finditer(r"\bassign\s+(\w+)[^=]*=\s*([^;]+);", body):
        for name in re.findall(r"\b([A-Za-z_]\w*)\b", match[2]):
            if not re.fullmatch(r"[A-Z0-9_]+", name):
                join(name, match[1])

    ends = defaultdict(list)
    instance = re.compile(r"\b(bm_\w+)\s*(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\)\s*;", re.DOTALL)
    units = 0
    for match in instance.finditer(body):
        units += 1
        for port, expression in re.findall(r"\.(\w+)\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)",
                                           match[3]):
            signal = re.match(r"\s*(\w+)", expression)
            if not signal:
                raise CheckError(f"{TOP}: {match[2]}.{port} has no signal")
            ends[find(signal[1])].append((match[1], port))
    if units == 0:
        raise CheckError(f"{TOP}: no unit instances")
    return ends, {find(name): (name, direction) for name, direction in block_ports.items()}


def main():
    try:
        text = SDC.read_text()
        numbers = sdc_numbers(text)
        port_time = sdc_port_times(text)
        ends, block_ports = top_wiring(TOP.read_text())
    except (CheckError, OSError) as error:
        print(f"FAIL   {error}")
        return 1

    # The block's inputs come from registers in the neighbouring blocks, and its outputs are due
    # by the default handoff time
    block_time = {"input": numbers["handoff_block_input"], "output": numbers["handoff_default"]}

    failures = []
    seen_ports = set()
    nets = 0
    used_times = set()
    for net, net_ends in sorted(ends.items()):
        ports = [(unit, port) for unit, port in net_ends if port not in SPECIAL_PORTS]
        if not ports:
            continue
        nets += 1
        times = {}
        for unit, port in ports:
            seen_ports.add(port)
            times[f"{unit}.{port}"] = port_time.get(port, numbers["handoff_default"])
        if net in block_ports:
            name, direction = block_ports[net]
            times[f"block {name}"] = block_time[direction]
        used_times |= set(times.values())
        if len(set(times.values())) > 1:
            listing = ", ".join(f"{end} {time}" for end, time in sorted(times.items()))
            failures.append(f"net {net}: {listing}")

    for port in sorted(set(port_time) - seen_ports):
        failures.append(f"{port} is listed under {port_time[port]} but is no unit port")

    # Budget pair of each handoff time in use: what the driver has from the edge, and what the
    # receiver has left after the wire
    period = numbers["clock_period"]
    wire = numbers["wire_late"]
    print(f"{'handoff':>8} {'out max':>8} {'in max':>8} {'sum':>6} {'driver':>7} {'receiver':>8}")
    for time in sorted(used_times):
        output_max = period - time
        input_max = time + wire
        if output_max + input_max != period + wire:
            failures.append(f"handoff {time}: setup delays do not add up")
        print(f"{time:>8} {output_max:>8} {input_max:>8} {output_max + input_max:>6} "
              f"{time:>7} {period - input_max:>8}")

    hold_output = -numbers["hold_handoff"]
    hold_input = numbers["hold_handoff"] + numbers["wire_early"]
    print(f"hold: output min {hold_output}, input min {hold_input}, sum {hold_output + hold_input}"
          f" with an early wire of {numbers['wire_early']}")
    if hold_output + hold_input != numbers["wire_early"]:
        failures.append("hold delays do not add up")

    reset_output = period - numbers["handoff_block_input"]
    reset_input = numbers["handoff_block_input"] + numbers["reset_top_wire"]
    print(f"reset: glue output max {reset_output}, unit input max {reset_input}, "
          f"sum {reset_output + reset_input} with a wire of {numbers['reset_top_wire']}")
    if reset_output + reset_input != period + numbers["reset_top_wire"]:
        failures.append("reset delays do not add up")

    for failure in failures:
        print(f"FAIL   {failure}")
    print(f"{nets} nets, {len(port_time)} listed ports, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
