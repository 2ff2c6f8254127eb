#!/usr/bin/env python3
"""Proves a mutant row equivalent to the original unit with eqy: mutant_proof.py ID.

Exit status 0 proved, 1 not equivalent or undecided, 2 setup error, 3 line gone or bad row.
"""
import json
import os
import re
import shutil
import signal
import subprocess
import sys

root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
table = os.environ.get("MUTANT_TABLE", os.path.join(root, "dv/mutants/mutants.tsv"))
timeout_s = int(os.environ.get("PROOF_TIMEOUT", "1800"))
parameters = os.environ.get("PROOF_PARAMS", "").split()
row_id = sys.argv[1]

MACROS = [
    "fakeram_256x128", "fakeram_256x64", "fakeram7_128x64", "fakeram7_64x256", "fakeram7_256x256",
    "fakeregfile_64x64", "fakeregfile_32x46",
]
MACRO_OUTPUTS = "rd_out,rdata_out"
MACRO_INPUTS = "clk,ce_in,we_in,addr_in,wd_in,rclk,ren_in,raddr_in,wclk,wen_in,waddr_in,wdata_in,wmask_in"
FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe"}


def fail(message, status=2):
    print(f"{row_id}: {message}")
    sys.exit(status)


# Row
row = None
for line in open(table):
    fields = line.rstrip("\n").split("\t")
    if fields[0] == row_id:
        row = fields
if row is None or len(row) < 7:
    fail("no such row", 3)
_, unit, rel_file, line_number, old_text, new_text = row[:6]
line_number = int(line_number)
top = f"bm_{unit}"
file_list = os.path.join(root, "rtl", f"{top}.f")
if not os.path.isfile(file_list):
    fail(f"no file list rtl/{top}.f for unit {unit}", 3)

# Copies of rtl/, one of them mutated
work = os.path.join(root, "build/mutants/proof", "_".join([row_id] + parameters))
shutil.rmtree(work, ignore_errors=True)
os.makedirs(work)
shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "gold/rtl"))
shutil.copytree(os.path.join(work, "gold/rtl"), os.path.join(work, "gate/rtl"))
status = subprocess.run([sys.executable, os.path.join(root, "scripts/mutant_apply.py"),
                         os.path.join(work, "gate", rel_file), str(line_number), old_text, new_text])
if status.returncode != 0:
    fail(f"line gone ({rel_file}:{line_number} no longer holds the old text)", 3)

sources = []
for entry in open(file_list):
    entry = entry.strip()
    if entry and not entry.startswith(("#", "+", "-")):
        sources.append(entry)
if any("bm_ram_1r" in source for source in sources) and "rtl/bm_ram_pkg.sv" not in sources:
    first = min(index for index, source in enumerate(sources) if "bm_ram_1r" in source)
    sources.insert(first, "rtl/bm_ram_pkg.sv")
if rel_file not in sources:
    fail(f"{rel_file} is not in rtl/{top}.f", 3)

# Registers of the always_ff block that holds the mutated line
text = open(os.path.join(work, "gold", rel_file)).read().split("\n")
start = line_number - 1
while start >= 0 and "always_ff" not in text[start]:
    start -= 1
if start < 0:
    fail(f"{rel_file}:{line_number} is not inside an always_ff block", 3)
depth = 0
registers = set()
for index in range(start, len(text)):
    code = text[index].split("//")[0]
    depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
    match = re.match(r"\s*(\w+)\s*(\[[^\]]*\]\s*)*(\.\w+\s*)*<=", code)
    if match:
        registers.add(match.group(1))
    if depth <= 0 and index > start and re.search(r"\bend\b|;", code):
        break
mutated = re.match(r"\s*(\w+)", old_text)
target = re.match(r"\s*(\w+)", new_text)
if not mutated or mutated.group(1) not in registers or not target or target.group(1) != mutated.group(1):
    fail("the row does not change what a register of its always_ff block loads", 3)

# Instance path from the unit top down to the module of the mutated file
module_of = {}
instances = {}
for source in sources:
    body = open(os.path.join(work, "gold", source)).read()
    declared = re.search(r"^\s*module\s+(\w+)", body, re.M)
    if not declared:
        continue
    module_of[source] = declared.group(1)
    pattern = r"^\s*(bm_\w+)\s*(?:#\s*\(.*?^\s*\))?\s*(u_\w+)\s*\("
    for child, instance in re.findall(pattern, body, re.M | re.S):
        instances.setdefault(child, []).append((declared.group(1), instance))
path = []
module = module_of.get(rel_file)
while module != top:
    parents = instances.get(module, [])
    if len(parents) != 1:
        fail(f"module {module} is not instantiated exactly once below {top}", 3)
    module, instance = parents[0]
    path.insert(0, instance)
prefix = "".join(f"{instance}." for instance in path)
unmatched = sorted(prefix + register for register in registers)


# Elaboration: macros stay boxes whose pins become ports, and gated clocks become enables.
# Undefined values, such as a read past the end of an array, are zero on both sides.
def elaborate(side):
    side_dir = os.path.join(work, side)
    with open(os.path.join(side_dir, "sources.f"), "w") as handle:
        for source in sources:
            handle.write(os.path.join(side_dir, source) + "\n")
        for model in sorted(os.listdir(os.path.join(root, "dv/macros"))):
            handle.write(os.path.join(root, "dv/macros", model) + "\n")
    boxes = " ".join(f"--blackboxed-module {macro}" for macro in MACROS)
    overrides = " ".join(f"-G {parameter}" for parameter in parameters)
    script = f"""
read_slang {boxes} {overrides} -f {side_dir}/sources.f --top {top}
hierarchy -top {top}
proc
flatten
opt_clean
formalff -declockgate
memory -nomap
memory_map
opt_dff
dffunmap
opt_clean
select -set boxes t:fake*
expose -cut @boxes %x:+[{MACRO_OUTPUTS}] @boxes %d
expose @boxes %x:+[{MACRO_INPUTS}] @boxes %d
delete @boxes
setundef -zero
opt_clean
write_json {side_dir}/elaborated.json
"""
    with open(os.path.join(side_dir, "elaborate.ys"), "w") as handle:
        handle.write(script)
    result = subprocess.run(["yosys", "-ql", os.path.join(side_dir, "elaborate.log"),
                             os.path.join(side_dir, "elaborate.ys")])
    if result.returncode != 0:
        fail(f"{side} does not elaborate (log {os.path.relpath(side_dir, root)}/elaborate.log)")
    return json.load(open(os.path.join(side_dir, "elaborated.json")))


# Proof model of one side. Every register outside the mutated block becomes a cut point: its output
# is an input port, and its next state and reset are output ports, named alike on both sides. The
# mutated block keeps its registers. Those with a reset start from their reset value and the others
# from an input port that both sides share, so both sides start from the same state. Outputs that the
# mutated block cannot reach are dropped, because their logic is the same text on both sides.
def proof_model(design, side):
    design["modules"] = {top: design["modules"][top]}
    module = design["modules"][top]
    cells = module["cells"]
    nets = module["netnames"]
    ports = module["ports"]
    next_bit = 1 + max(bit for net in nets.values() for bit in net["bits"] if isinstance(bit, int))

    def new_bits(width):
        nonlocal next_bit
        bits = list(range(next_bit, next_bit + width))
        next_bit += width
        return bits

    names_of_bit = {}
    for name, net in nets.items():
        for offset, bit in enumerate(net["bits"]):
            names_of_bit.setdefault(bit, []).append((name, offset))

    def register_name(bits):
        for name, _ in names_of_bit.get(bits[0], []):
            if not nets[name].get("hide_name"):
                return name
        return None

    def register_label(cell_name, bits):
        for name, offset in names_of_bit.get(bits[0], []):
            if not nets[name].get("hide_name"):
                return f"{name}.{offset}"
        return cell_name.strip("$\\")

    found = set()
    kept_flops = []
    cut_flops = []
    for cell_name, cell in cells.items():
        if cell["type"] not in FLOP_TYPES:
            continue
        name = register_name(cell["connections"]["Q"])
        if name in unmatched:
            kept_flops.append(cell_name)
            found.add(name)
        else:
            cut_flops.append((cell_name, name))
    # A register of the block that elaboration removed has nothing left to compare
    if prefix + mutated.group(1) not in found:
        fail(f"the mutated register {prefix + mutated.group(1)} is not in the {side} model")

    # Cut points
    rename = {}
    for cell_name, name in sorted(cut_flops, key=lambda item: (str(item[1]), item[0])):
        cell = cells.pop(cell_name)
        q_bits = cell["connections"]["Q"]
        label = register_label(cell_name, q_bits)
        if f"cut.{label}.q" in ports:
            fail(f"two registers of the {side} model share the name {label}")
        state_in = new_bits(len(q_bits))
        for bit, replacement in zip(q_bits, state_in):
            rename[bit] = replacement
        nets[f"cut.{label}.q"] = {"hide_name": 0, "bits": state_in, "attributes": {}}
        ports[f"cut.{label}.q"] = {"direction": "input", "bits": state_in}
        for pin in sorted(cell["connections"]):
            if pin != "CLK" and cell["port_directions"][pin] == "input":
                bits = cell["connections"][pin]
                nets[f"cut.{label}.{pin.lower()}"] = {"hide_name": 0, "bits": bits, "attributes": {}}
                ports[f"cut.{label}.{pin.lower()}"] = {"direction": "output", "bits": bits}
    for cell in cells.values():
        for pin, bits in cell["connections"].items():
            if cell["port_directions"].get(pin) == "input":
                cell["connections"][pin] = [rename.get(bit, bit) for bit in bits]
    for name, port in ports.items():
        if port["direction"] == "output":
            port["bits"] = [rename.get(bit, bit) for bit in port["bits"]]
    for net in nets.values():
        net["bits"] = [rename.get(bit, bit) for bit in net["bits"]]

    # Start state of the mutated block
    initial = None
    for cell_name in kept_flops:
        cell = cells[cell_name]
        q_bits = cell["connections"]["Q"]
        name = register_name(q_bits)
        if cell["type"] in ("$adff", "$adffe"):
            value = cell["parameters"]["ARST_VALUE"][::-1]
            net = nets[name]
            init = list(net.get("attributes", {}).get("init", "x" * len(net["bits"]))[::-1])
            for bit, level in zip(q_bits, value):
                init[net["bits"].index(bit)] = level
            net.setdefault("attributes", {})["init"] = "".join(init)[::-1]
            continue
        if initial is None:
            initial = new_bits(1)
            cells["proof.initstate"] = {
                "hide_name": 0, "type": "$initstate", "parameters": {}, "attributes": {},
                "port_directions": {"Y": "output"}, "connections": {"Y": initial},
            }
        width = len(q_bits)
        raw = new_bits(width)
        start_value = new_bits(width)
        label = "start." + register_label(cell_name, q_bits)
        ports[label] = {"direction": "input", "bits": start_value}
        nets[label] = {"hide_name": 0, "bits": start_value, "attributes": {}}
        cell["connections"]["Q"] = raw
        cells[f"proof.{label}"] = {
            "hide_name": 0, "type": "$mux", "attributes": {},
            "parameters": {"WIDTH": format(width, "032b")},
            "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
            "connections": {"A": raw, "B": start_value, "S": initial, "Y": q_bits},
        }

    # Outputs that the mutated block reaches
    readers = {}
    for cell_name, cell in cells.items():
        for pin, bits in cell["connections"].items():
            if cell["port_directions"].get(pin) == "input":
                for bit in bits:
                    readers.setdefault(bit, set()).add(cell_name)
    reached = set()
    frontier = [bit for cell_name in kept_flops for bit in cells[cell_name]["connections"]["Q"]]
    seen_cells = set()
    while frontier:
        bit = frontier.pop()
        if bit in reached:
            continue
        reached.add(bit)
        for cell_name in readers.get(bit, ()):
            if cell_name in seen_cells:
                continue
            seen_cells.add(cell_name)
            cell = cells[cell_name]
            for pin, bits in cell["connections"].items():
                if cell["port_directions"].get(pin) == "output":
                    frontier.extend(bit for bit in bits if isinstance(bit, int))
    for name in list(ports):
        port = ports[name]
        if port["direction"] == "output" and not any(bit in reached for bit in port["bits"]):
            del ports[name]
    return design


for side in ("gold", "gate"):
    model = proof_model(elaborate(side), side)
    with open(os.path.join(work, side, "model.json"), "w") as handle:
        json.dump(model, handle)

# eqy job
gold_ports = json.load(open(os.path.join(work, "gold/model.json")))["modules"][top]["ports"]
gate_ports = json.load(open(os.path.join(work, "gate/model.json")))["modules"][top]["ports"]
if set(gold_ports) != set(gate_ports):
    fail("the gold and gate models have different ports")
outputs = sum(1 for port in gold_ports.values() if port["direction"] == "output")
with open(os.path.join(work, f"{row_id}.eqy"), "w") as handle:
    handle.write(f"""[options]
splitnets off

[gold]
read_json gold/model.json
hierarchy -top {top}
opt_clean -purge

[gate]
read_json gate/model.json
hierarchy -top {top}
opt_clean -purge

[match {top}]
nodefault
""")
    for name in sorted(gold_ports):
        handle.write("gold-match " + re.sub(r"([^A-Za-z0-9_.])", r"\\\1", name) + "\n")
    handle.write(f"""
[partition {top}]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout {timeout_s}
""")

print(f"{row_id}: {unit} {' '.join(parameters)}, {rel_file}:{line_number}, "
      f"block registers {', '.join(unmatched)}, {outputs} outputs reached")
# eqy runs in a session of its own, so that a time-out also ends its solvers
with open(os.path.join(work, "eqy.log"), "w") as eqy_log:
    job = subprocess.Popen(["eqy", "-f", "-j", "1", f"{row_id}.eqy"], cwd=work, stdout=eqy_log,
                           stderr=subprocess.STDOUT, start_new_session=True)
    try:
        code = job.wait(timeout=timeout_s + 300)
    except subprocess.TimeoutExpired:
        os.killpg(job.pid, signal.SIGTERM)
        job.wait()
        fail(f"undecided within {timeout_s // 60} minutes ({unit}, {rel_file}:{line_number})", 1)
status = "ERROR"
for marker in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT"):
    if os.path.isfile(os.path.join(work, row_id, marker)):
        status = marker
log = os.path.relpath(os.path.join(work, "eqy.log"), root)
if code == 0 and status == "PASS":
    print(f"{row_id}: proved equivalent ({unit}, {rel_file}:{line_number})")
    sys.exit(0)
if status == "FAIL":
    fail(f"not equivalent, counterexample under {os.path.relpath(work, root)}/{row_id}/strategies "
         f"(log {log})", 1)
# The solver can find a counterexample whose trace then fails to replay
solver_logs = subprocess.run(["find", os.path.join(work, row_id, "strategies"), "-name", "logfile.txt"],
                             capture_output=True, text=True).stdout.split()
if any("returned FAIL" in open(path).read() for path in solver_logs):
    fail(f"not equivalent, the solver found a counterexample but wrote no trace (log {log})", 1)
if status in ("TIMEOUT", "UNKNOWN"):
    fail(f"undecided within {timeout_s // 60} minutes (log {log})", 1)
fail(f"no result: eqy ended {status} (log {log})", 1)
