#!/usr/bin/env python3
"""Ports between the layout sub-units of a unit with logic on both sides: scripts/subunit_ports.py [UNIT ...]

Every connection found must be listed in syn/subunit_ports.txt, and every listed one must be found.
"""
import json
import os
import re
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
WORK = os.path.join(ROOT, "build", "subunit_ports")
SRAM = os.path.join(os.environ.get("PDK_ROOT", ""), "ihp-sg13g2/libs.ref/sg13g2_sram/lib")
MACROS = ["RM_IHPSG13_1P_2048x64_c2_bm_bist", "RM_IHPSG13_1P_4096x16_c3_bm_bist",
          "RM_IHPSG13_1P_8192x32_c4", "RM_IHPSG13_2P_64x32_c2",
          "RM_IHPSG13_2P_256x32_c2_bm_bist", "RM_IHPSG13_2P_1024x32_c2_bm_bist"]
FLOP = re.compile(r"^\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|DFFSR|DFFSRE|ALDFF|ALDFFE|DLATCH|SR)_")


def sub_units():
    units = defaultdict(list)
    for line in open(os.path.join(ROOT, "syn/config.mk")):
        match = re.match(r"^LAYOUT_LIST_(\w+)\s*=\s*(\w+)", line)
        if match and match.group(1) != match.group(2):
            units[match.group(2)].append(match.group(1))
    return units


def unit_files(unit):
    lines = open(os.path.join(ROOT, f"rtl/{unit}.f")).read().split()
    return [os.path.join(ROOT, name) for name in lines if not name.startswith("#")]


# Full size, as make synth builds the unit, with the instance parameters of the unit top
def netlist(name, unit, top, extra):
    path = os.path.join(WORK, name + ".json")
    commands = [f"read_liberty -lib {SRAM}/{macro}_slow_1p08V_125C.lib" for macro in MACROS]
    commands += [
        "read_slang -DSYNTHESIS -DDBD_SRAM_MACROS --ignore-assertions "
        f"-I{ROOT}/rtl/include {' '.join(unit_files(unit))} --top {top} {' '.join(extra)}",
        f"hierarchy -top {top}",
        f"synth -top {top} -flatten -noabc",
        "opt_clean -purge",
        "setattr -unset src",
        f"write_json {path}"]
    script = os.path.join(WORK, name + ".ys")
    with open(script, "w") as file:
        file.write("\n".join(commands) + "\n")
    log = os.path.join(WORK, name + ".log")
    if subprocess.run(["yosys", "-q", "-l", log, "-s", script], stdout=subprocess.DEVNULL,
                      stderr=subprocess.DEVNULL).returncode != 0:
        sys.exit(f"FAIL subunit_ports: yosys on {top}, see {log}")
    return json.load(open(path))["modules"][top]


class Module:
    def __init__(self, data):
        self.ports = data["ports"]
        self.cells = data["cells"]
        self.driver = {}
        self.loads = defaultdict(list)
        for name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                for index, bit in enumerate(bits):
                    if isinstance(bit, str):
                        continue
                    if directions.get(port) == "output":
                        self.driver[bit] = (name, port, index)
                    else:
                        self.loads[bit].append((name, port, index))
        for port, info in self.ports.items():
            for index, bit in enumerate(info["bits"]):
                if isinstance(bit, str):
                    continue
                if info["direction"] == "input":
                    self.driver[bit] = ("", port, index)
                else:
                    self.loads[bit].append(("", port, index))

    # The rule of the PORTS check of syn/sta.tcl: buffers and inverters are wires, and flops,
    # macros and constants end the search.
    def kind(self, name):
        cell_type = self.cells[name]["type"]
        if FLOP.match(cell_type) or cell_type.startswith("RM_"):
            return "seq"
        if cell_type in ("$_BUF_", "$_NOT_"):
            return "wire"
        return "logic" if cell_type.startswith("$_") else "instance"

    def outputs_of(self, name):
        cell = self.cells[name]
        return [bit for port, bits in cell["connections"].items()
                if cell["port_directions"][port] == "output" for bit in bits if not isinstance(bit, str)]

    def inputs_of(self, name):
        cell = self.cells[name]
        return [bit for port, bits in cell["connections"].items()
                if cell["port_directions"][port] == "input" for bit in bits if not isinstance(bit, str)]

    # Logic levels from the last flop, macro or input up to a bit, and down to the next ones
    def depths(self, backward):
        memo = {}

        def depth(start):
            stack = [(start, False)]
            while stack:
                bit, expanded = stack.pop()
                if bit in memo:
                    continue
                steps = []
                if backward:
                    driver = self.driver.get(bit)
                    if driver and driver[0] and self.kind(driver[0]) in ("logic", "wire"):
                        level = 1 if self.kind(driver[0]) == "logic" else 0
                        steps = [(level, next_bit) for next_bit in self.inputs_of(driver[0])]
                else:
                    for name, _, _ in self.loads.get(bit, []):
                        if name and self.kind(name) in ("logic", "wire"):
                            level = 1 if self.kind(name) == "logic" else 0
                            steps += [(level, next_bit) for next_bit in self.outputs_of(name)]
                if expanded:
                    memo[bit] = max([level + memo[next_bit] for level, next_bit in steps] or [0])
                else:
                    stack.append((bit, True))
                    stack.extend((next_bit, False) for _, next_bit in steps if next_bit not in memo)
            return memo[start]
        return depth

    # An output is driven by logic, by a flop, macro or constant, or by an input through wires.
    def classify(self):
        back = self.depths(True)
        forward = self.depths(False)
        outputs = {}
        inputs = {}
        for port, info in self.ports.items():
            for index, bit in enumerate(info["bits"]):
                if info["direction"] == "output":
                    outputs[(port, index)] = self.source(bit, back)
                elif not isinstance(bit, str):
                    inputs[(port, index)] = self.sinks(bit, forward)
        return outputs, inputs

    def source(self, bit, back):
        while not isinstance(bit, str):
            driver = self.driver.get(bit)
            if driver is None:
                break
            if driver[0] == "":
                return ("input", (driver[1], driver[2]))
            kind = self.kind(driver[0])
            if kind == "wire":
                bit = self.cells[driver[0]]["connections"]["A"][0]
                continue
            if kind == "logic":
                return ("logic", back(bit))
            return ("flop", 0)
        return ("flop", 0)

    def sinks(self, bit, forward):
        logic = False
        through = []
        todo = [bit]
        seen = set()
        while todo:
            current = todo.pop()
            if current in seen:
                continue
            seen.add(current)
            for name, port, index in self.loads.get(current, []):
                if name == "":
                    through.append((port, index))
                elif self.kind(name) == "wire":
                    todo.extend(self.outputs_of(name))
                elif self.kind(name) == "logic":
                    logic = True
        return logic, forward(bit) if logic else 0, through


def declared_parameters(unit, module):
    names = set()
    for path in unit_files(unit):
        match = re.search(rf"\bmodule\s+{module}\b(.*?)\bendmodule\b", open(path).read(), re.S)
        if match:
            names |= set(re.findall(r"\bparameter\s+(?:(?:integer|signed|\[[^\]]*\])\s+)*(\w+)\s*=",
                                    match.group(1)))
    return names


def search(unit, subs):
    top_name = f"dbd_{unit}"
    boxes = [f"--blackboxed-module dbd_{sub}" for sub in subs]
    top = Module(netlist(f"{unit}_top", unit, top_name, boxes))
    sides = {}
    for sub in subs:
        module = f"dbd_{sub}"
        parameters = next((cell.get("parameters", {}) for cell in top.cells.values()
                           if cell["type"] == module), {})
        declared = declared_parameters(unit, module)
        extra = [f"-G {name}={int(value, 2)}" for name, value in parameters.items() if name in declared]
        sides[module] = Module(netlist(sub, unit, module, extra)).classify()

    # SOURCES
    # Sub-unit outputs other than wires from an input, and flops at the unit top
    sources = []
    for name, cell in top.cells.items():
        if cell["type"] in sides:
            for (port, index), (kind, depth) in sides[cell["type"]][0].items():
                bit = cell["connections"][port][index]
                if kind != "input" and not isinstance(bit, str):
                    sources.append((bit, f"{name}.{port}", kind, depth))
        elif top.kind(name) == "seq":
            sources += [(bit, "top", "flop", 0) for bit in top.outputs_of(name)]

    # PATHS
    # Each source is followed through logic at the unit top and through wires across sub-units.
    found = defaultdict(lambda: {"bits": set(), "driver": 0, "top": 0, "load": 0})
    for bit, source, kind, depth in sources:
        todo = [(bit, 0)]
        best = {}
        while todo:
            current, glue = todo.pop()
            for name, port, index in top.loads.get(current, []):
                if name == "":
                    continue
                cell = top.cells[name]
                if cell["type"] in sides:
                    logic, load_depth, through = sides[cell["type"]][1][(port, index)]
                    outputs = sides[cell["type"]][0]
                    for target, (out_kind, origin) in outputs.items():
                        if out_kind == "input" and origin == (port, index):
                            todo.append((cell["connections"][target[0]][target[1]], glue))
                    if not logic and through:
                        continue
                    sink = f"{name}.{port}"
                elif top.kind(name) == "seq":
                    logic, load_depth, sink = False, 0, "top"
                else:
                    step = 1 if top.kind(name) == "logic" else 0
                    for next_bit in top.outputs_of(name):
                        if best.get(next_bit, -1) < glue + step:
                            best[next_bit] = glue + step
                            todo.append((next_bit, glue + step))
                    continue
                if source == "top" and sink == "top":
                    continue
                both = kind == "logic" and logic
                if both or glue:
                    entry = found[(source, sink)]
                    entry["bits"].add(bit)
                    entry["driver"] = max(entry["driver"], depth)
                    entry["top"] = max(entry["top"], glue)
                    entry["load"] = max(entry["load"], load_depth)
    return found


def main():
    units = sub_units()
    chosen = sys.argv[1:] or sorted(units)
    os.makedirs(WORK, exist_ok=True)
    listed = set()
    for line in open(os.path.join(ROOT, "syn/subunit_ports.txt")):
        fields = line.split("#")[0].split()
        if fields:
            listed.add(tuple(fields))
    status = 0
    for unit in chosen:
        if unit not in units:
            sys.exit(f"FAIL subunit_ports: {unit} is not laid out as sub-units")
        found = search(unit, units[unit])
        for (source, sink), entry in sorted(found.items()):
            known = (unit, source, sink) in listed
            print(f"{unit} {source} {sink}  bits {len(entry['bits'])}, logic levels: driver {entry['driver']},"
                  f" unit top {entry['top']}, load {entry['load']}" + ("" if known else "  NOT LISTED"))
            status |= not known
        for key in sorted(listed):
            if key[0] == unit and (key[1], key[2]) not in found:
                print(f"{' '.join(key)}  LISTED, NOT FOUND")
                status = 1
    print(("FAIL" if status else "PASS") + f" subunit_ports: {' '.join(chosen)}")
    sys.exit(status)


if __name__ == "__main__":
    main()
