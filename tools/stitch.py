#!/usr/bin/env python3

import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

from netlist_names import BOX_COMMENT_RE, INSTANCE_RE, MODULE_RE, NAME, PARAM_RE, plain

LITERAL_RE = re.compile(r"^(\d*)'(s?)([bodh])([0-9a-fA-F_]+)$")
RESULT_RE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                       r"the clock of (\d+) ps is (met with (\d+) ps to spare|missed by (\d+) ps)")
LATEST_RE = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);")


def literal_value(text):
    """Verilog constant of a box comment as a decimal -G value."""
    text = text.strip()
    match = LITERAL_RE.match(text)
    if not match:
        return text
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base])
    if signed and width and value >> (int(width) - 1):
        value -= 1 << int(width)
    return str(value)


def fail(message):
    print(f"stitch: {message}", file=sys.stderr)
    sys.exit(1)


def split_modules(path):
    """Module name to its text, and the names that carry a blackbox attribute."""
    modules = {}
    boxes = set()
    current = None
    pending = []
    with open(path) as source:
        for line in source:
            if current is None:
                match = MODULE_RE.match(line)
                if match:
                    current = plain(match.group(1))
                    if any("blackbox" in text for text in pending):
                        boxes.add(current)
                    modules[current] = [line]
                    pending = []
                elif line.startswith("(*"):
                    pending.append(line)
                continue
            modules[current].append(line)
            if re.match(r"^\s*endmodule\b", line):
                current = None
    return {name: "".join(lines) for name, lines in modules.items()}, boxes


def instances_of(text, names):
    """Counts of the instances of the named modules in a module text."""
    counts = {}
    for line in text.splitlines():
        match = INSTANCE_RE.match(line)
        if match and plain(match.group(1)) in names:
            counts.setdefault(plain(match.group(1)), []).append(plain(match.group(2)))
    return counts


def library_cells(libs):
    """Output pin names of each library cell, and the cells that hold state."""
    import gzip
    outputs = {}
    sequential = set()
    for lib in libs:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as source:
            cell = None
            pin = None
            for line in source:
                match = re.match(r"\s*cell\s*\(\s*\"?([^\s\")]+)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                if cell and re.match(r"\s*(ff|latch|memory)\s*\(", line):
                    sequential.add(cell)
                    continue
                match = re.match(r"\s*(?:pin|bus)\s*\(\s*\"?([^\s\")]+)", line)
                if match:
                    pin = match.group(1)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    return outputs, sequential


def interface_model(lines, ports, outputs, sequential):
    """The lines of a flat module without the cells that no path through its ports reaches.

    Kept are the cells from each input port up to the first registers, those from the last
    registers to each output port, and the cells that load a net of these, for its load."""
    header = []
    cells = []
    for line in lines:
        if cells or INSTANCE_RE.match(line) and not line.lstrip().startswith(
                ("module", "input", "output", "inout", "wire")):
            break
        header.append(line)
    instances = [item for kind, item in module_items(lines) if kind == "instance"]
    drivers = {}
    loads = {}
    for number, (cell, _, pins) in enumerate(instances):
        if cell not in outputs:
            fail(f"cell {cell} is in no library")
        for pin, expression in pins.items():
            bits = connection_bits(expression)
            if len(bits) != 1 or not bits[0]:
                continue
            if pin in outputs[cell]:
                drivers[bits[0]] = number
            else:
                loads.setdefault(bits[0], []).append(number)

    def bits_of(port):
        direction, width = ports[port]
        return [(port, None)] if width is None else [(port, index) for index in range(width)]

    kept = set()
    queue = [bit for port, (direction, _) in ports.items()
             if direction == "input" and port not in ("clk", "rst_n") for bit in bits_of(port)]
    seen = set(queue)
    while queue:
        bit = queue.pop()
        for number in loads.get(bit, []):
            if number in kept:
                continue
            kept.add(number)
            cell, _, pins = instances[number]
            if cell in sequential:
                continue
            for pin, expression in pins.items():
                if pin in outputs[cell]:
                    for out in connection_bits(expression):
                        if out and out not in seen:
                            seen.add(out)
                            queue.append(out)
    queue = [bit for port, (direction, _) in ports.items() if direction == "output" for bit in bits_of(port)]
    seen = set(queue)
    while queue:
        bit = queue.pop()
        number = drivers.get(bit)
        if number is None or number in kept and instances[number][0] in sequential:
            continue
        kept.add(number)
        cell, _, pins = instances[number]
        if cell in sequential:
            continue
        for pin, expression in pins.items():
            if pin not in outputs[cell]:
                for source in connection_bits(expression):
                    if source and source not in seen:
                        seen.add(source)
                        queue.append(source)
    nets = set()
    for number in kept:
        cell, _, pins = instances[number]
        for pin, expression in pins.items():
            if pin in outputs[cell]:
                nets.update(bit for bit in connection_bits(expression) if bit)
    side = {number for bit in nets for number in loads.get(bit, [])} - kept
    text = header
    for number in sorted(kept | side):
        cell, instance, pins = instances[number]
        name = instance if re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", instance) else "\\" + instance + " "
        text.append(f"  {cell} {name} (\n" + ",\n".join(f"    .{pin}({expression})" for pin, expression in pins.items())
                    + "\n  );\n")
    text.append("endmodule\n")
    return "".join(text), len(kept | side), len(instances)


PIN_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
DECL_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(" + NAME + r");")
BIT_RE = re.compile(r"^(" + NAME + r")(?:\s*\[(\d+)\])?$")


def netlist_modules(path):
    """Each module of a netlist in turn, as its name and a list of its lines."""
    current = None
    lines = []
    with open(path) as source:
        for line in source:
            if current is None:
                match = MODULE_RE.match(line)
                if match:
                    current = plain(match.group(1))
                    lines = [line]
                continue
            lines.append(line)
            if re.match(r"^\s*endmodule\b", line):
                yield current, lines
                current = None


def module_items(lines):
    """Port declarations as (name, direction, width) and instances as (type, name, pins), in order."""
    current = None
    for line in lines:
        match = DECL_RE.match(line)
        if match:
            direction, high, low, name = match.groups()
            yield "port", (plain(name), direction, int(high) - int(low) + 1 if high else None)
            continue
        if re.match(r"^\s*assign\b", line):
            fail(f"assign in a unit netlist, which the boundary search does not follow: {line.strip()}")
        if current is None:
            match = INSTANCE_RE.match(line)
            if match and not line.lstrip().startswith(("module", "input", "output", "inout", "wire")):
                current = (plain(match.group(1)), plain(match.group(2)), {})
            continue
        match = PIN_RE.match(line)
        if match:
            current[2][match.group(1)] = match.group(2).strip()
        elif line.strip() == ");":
            yield "instance", current
            current = None


def connection_bits(expression):
    """Bits of a pin connection, as (net, index) pairs, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        parts = [part.strip() for part in expression.strip("{} ").split(",")]
    else:
        parts = [expression]
    bits = []
    for part in parts:
        match = BIT_RE.match(part)
        if match:
            bits.append((plain(match.group(1)), int(match.group(2)) if match.group(2) else None))
        else:
            bits.append(None)
    return bits


def buffer_trees(lines, ports, outputs, boxes, fanout, buffer):
    """The lines of a module with a tree of buffers on every net of more than fanout cell loads."""
    header = []
    for line in lines:
        if INSTANCE_RE.match(line) and not line.lstrip().startswith(
                ("module", "input", "output", "inout", "wire")):
            break
        header.append(line)
    instances = [item for kind, item in module_items(lines) if kind == "instance"]
    loads = {}
    driven = set()
    parts = {}
    for number, (cell, _, pins) in enumerate(instances):
        if cell in boxes:
            continue
        for pin, expression in pins.items():
            bits = connection_bits(expression)
            if pin in outputs[cell]:
                if not cell.startswith("TIE"):
                    driven.update(bit for bit in bits if bit)
                continue
            for position, bit in enumerate(bits):
                if bit:
                    loads.setdefault(bit, []).append((number, pin, position))
    for port, (direction, width) in ports.items():
        if direction == "input" and port not in ("clk", "rst_n"):
            driven.update([(port, None)] if width is None else [(port, index) for index in range(width)])
    def connect(load, net):
        number, pin, position = load
        if (number, pin) not in parts:
            expression = instances[number][2][pin].strip()
            concatenated = expression.startswith("{")
            parts[number, pin] = (concatenated, [part.strip() for part in expression.strip("{} ").split(",")]
                                  if concatenated else [expression])
        parts[number, pin][1][position] = net

    wires = []
    added = []
    count = 0
    for bit in sorted(bit for bit in loads if bit in driven and len(loads[bit]) > fanout):
        net = bit[0] if bit[1] is None else f"{bit[0]}[{bit[1]}]"
        if not re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", bit[0]):
            net = "\\" + bit[0] + " " + ("" if bit[1] is None else f"[{bit[1]}]")
        level = loads[bit]
        while len(level) > fanout:
            groups = [level[start:start + fanout] for start in range(0, len(level), fanout)]
            level = []
            for group in groups:
                count += 1
                name = f"stitch_tree_{count}"
                wires.append(f"  wire {name};\n")
                for item in group:
                    if isinstance(item, tuple):
                        connect(item, name)
                    else:
                        added[item][1] = name
                added.append([f"stitch_buffer_{count}", None, name])
                level.append(len(added) - 1)
        for item in level:
            if isinstance(item, tuple):
                connect(item, net)
            else:
                added[item][1] = net
    for (number, pin), (concatenated, items) in parts.items():
        instances[number][2][pin] = "{ " + ", ".join(items) + " }" if concatenated else items[0]
    text = header + wires
    for cell, instance, pins in instances:
        name = instance if re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", instance) else "\\" + instance + " "
        text.append(f"  {cell} {name} (\n" + ",\n".join(f"    .{pin}({expression})" for pin, expression in pins.items())
                    + "\n  );\n")
    for name, source, load in added:
        text.append(f"  {buffer} {name} (\n    .A({source}),\n    .Y({load})\n  );\n")
    text.append("endmodule\n")
    return "".join(text), count


class Unit:
    def __init__(self, box, module, params):
        self.box = box
        self.module = module
        self.params = params
        self.children = {}
        self.weight = 0
        self.result = None


class Flow:
    def __init__(self, args):
        self.args = args
        self.libs = args.libs.split()
        self.kept = args.units.split()
        self.models = args.models.split()
        self.units = {}
        self.digest = self.design_digest()
        os.makedirs(args.dir, exist_ok=True)
        os.makedirs(args.unit_dir, exist_ok=True)

    def design_digest(self):
        digest = hashlib.sha256()
        with open(self.args.design_list) as source:
            files = [line.strip() for line in source if line.strip() and not line.startswith(("#", "//"))]
        for path in files + [self.args.sdc]:
            digest.update(path.encode())
            with open(path, "rb") as source:
                digest.update(source.read())
        return digest.hexdigest()

    def run_logged(self, command, folder, log_name):
        """Runs a command with its output in a log, and gives the exit, seconds and peak memory in MB."""
        timing = os.path.join(folder, log_name + ".time")
        with open(os.path.join(folder, log_name + ".log"), "w") as log:
            status = subprocess.call(["/usr/bin/time", "-f", "%e %M", "-o", timing] + command,
                                     stdout=log, stderr=subprocess.STDOUT)
        seconds, peak = 0.0, 0
        if os.path.exists(timing):
            with open(timing) as source:
                fields = source.read().split()
            if len(fields) >= 2:
                seconds, peak = float(fields[-2]), int(fields[-1]) // 1024
        return status, seconds, peak

    def source_options(self, module, params):
        command = ["--top", module, "-D", "ANP_SYNTH_MACROS"]
        for param in params:
            command += ["-G", param]
        for lib in self.libs:
            command += ["--lib", lib]
        for kept in self.kept:
            command += ["--blackbox", kept]
        return command + ["--boxes-by-parameters"]

    # plan: the kept instances of each unit, from a reference with the kept modules as boxes
    def plan_unit(self, unit, folder):
        os.makedirs(folder, exist_ok=True)
        command = ["gatesyn", "ref"] + self.source_options(unit.module, unit.params) + [
            "--findings", os.path.join(folder, "ref.findings"),
            "-o", os.path.join(folder, "ref.v"), "-f", self.args.design_list]
        status, _, _ = self.run_logged(command, folder, "ref")
        if status != 0:
            fail(f"reference of {unit.box} failed, see {folder}/ref.log")
        params = {}
        boxes_file = os.path.join(folder, "ref.v.boxes")
        if os.path.exists(boxes_file):
            with open(boxes_file) as source:
                for line in source:
                    match = BOX_COMMENT_RE.match(line)
                    if match:
                        values = [f"{name}={literal_value(value)}"
                                  for name, value in PARAM_RE.findall(match.group(3))]
                        params[match.group(1)] = (match.group(2), values)
                    elif line.startswith("module "):
                        name = plain(line.split()[1].split("(")[0])
                        params.setdefault(name, (name, []))
        modules, _ = split_modules(os.path.join(folder, "ref.v"))
        if unit.module not in modules:
            fail(f"no module {unit.module} in {folder}/ref.v")
        unit.children = {box: (params[box], names)
                         for box, names in instances_of(modules[unit.module], set(params)).items()}
        unit.weight = os.path.getsize(os.path.join(folder, "ref.v"))

    def plan(self):
        root = Unit(self.args.top, self.args.top, self.args.params.split())
        self.root = root
        self.plan_unit(root, os.path.join(self.args.dir, "top", "plan"))
        queue = [root]
        while queue:
            found = []
            for unit in queue:
                for box, ((module, values), _) in unit.children.items():
                    if box not in self.units:
                        self.units[box] = Unit(box, module, values)
                        found.append(self.units[box])
            with ThreadPoolExecutor(max(1, self.args.jobs)) as pool:
                list(pool.map(lambda unit: self.plan_unit(unit, os.path.join(self.args.unit_dir, unit.box, "plan")),
                              found))
            queue = found
        with open(os.path.join(self.args.dir, "plan.txt"), "w") as out:
            for unit in [root] + sorted(self.units.values(), key=lambda unit: unit.box):
                out.write(f"{unit.box} {unit.module} {' '.join(unit.params) or '-'}\n")
                for box, (_, names) in sorted(unit.children.items()):
                    for name in names:
                        out.write(f"  {name} {box}\n")

    # synthesis of one unit, its kept instances as boxes, under the whole design's constraints
    def synth_command(self, unit, folder):
        command = ["gatesyn"] + self.source_options(unit.module, unit.params)
        for pattern in self.args.dont_use.split():
            command += ["--dont-use", pattern]
        return command + [
            "--sdc", self.args.sdc, "--same-polarity", "--threads", str(self.args.threads),
            "--effort", self.args.effort, "--stat", os.path.join(folder, "cells.txt"),
            "-o", os.path.join(folder, "raw.v"), "-f", self.args.design_list]

    def synth_unit(self, unit, folder):
        command = self.synth_command(unit, folder)
        stamp = hashlib.sha256((self.digest + " ".join(command)).encode()).hexdigest()
        result_file = os.path.join(folder, "result.json")
        if self.args.reuse and os.path.exists(result_file):
            with open(result_file) as source:
                result = json.load(source)
            if result.get("stamp") == stamp and os.path.exists(os.path.join(folder, "unit.v")):
                result["reused"] = True
                unit.result = result
                return
        for name in ("result.json", "unit.v", "raw.v"):
            if os.path.exists(os.path.join(folder, name)):
                os.remove(os.path.join(folder, name))
        print(f"synthesis {unit.box}: {unit.module} {' '.join(unit.params)}", flush=True)
        status, seconds, peak = self.run_logged(command, folder, "synth")
        if status != 0:
            unit.result = {"error": f"synthesis failed, see {folder}/synth.log"}
            return
        with open(os.path.join(folder, "synth.log")) as source:
            log = source.read()
        match = RESULT_RE.search(log)
        latest = LATEST_RE.search(log)
        if not match or not latest:
            unit.result = {"error": f"no FLOW-040 or FLOW-046 note in {folder}/synth.log"}
            return
        cells, registers, area, period = int(match.group(1)), int(match.group(2)), float(match.group(3)), int(match.group(4))
        slack = int(match.group(6)) if match.group(6) is not None else -int(match.group(7))
        modules, stubs = split_modules(os.path.join(folder, "raw.v"))
        if unit.module not in modules or unit.module in stubs:
            unit.result = {"error": f"no module {unit.module} in {folder}/raw.v"}
            return
        # the unit's own module takes the name that its parent gives the box
        text = re.sub(r"^(\s*module\s+)" + re.escape(unit.module) + r"(?=[\s(;])", r"\g<1>" + unit.box,
                      modules[unit.module], count=1, flags=re.M)
        others = [name for name in modules if name != unit.module and name not in stubs]
        if others:
            unit.result = {"error": f"modules other than the unit in {folder}/raw.v: {' '.join(others)}"}
            return
        with open(os.path.join(folder, "unit.v"), "w") as out:
            out.write(text)
        unit.result = {"stamp": stamp, "box": unit.box, "module": unit.module, "params": unit.params,
                       "cells": cells, "registers": registers, "area": area, "period": period,
                       "slack": slack, "from": latest.group(1), "to": latest.group(2),
                       "seconds": seconds, "peak_mb": peak, "reused": False}
        with open(result_file, "w") as out:
            json.dump(unit.result, out, indent=1)

    def synth(self):
        jobs = [(unit, os.path.join(self.args.unit_dir, unit.box)) for unit in self.units.values()]
        jobs.sort(key=lambda job: -job[0].weight)
        jobs.insert(0, (self.root, os.path.join(self.args.dir, "top")))
        with ThreadPoolExecutor(max(1, self.args.jobs)) as pool:
            list(pool.map(lambda job: self.synth_unit(*job), jobs))
        errors = [f"{unit.box}: {unit.result['error']}" for unit, _ in jobs if "error" in unit.result]
        if errors:
            fail("unit synthesis failed\n  " + "\n  ".join(errors))

    # the stitched netlist: the top's own logic and one module for each box
    def stitch(self):
        path = os.path.join(self.args.dir, "stitched.v")
        defined = set()
        with open(path + ".tmp", "w") as out:
            for unit, folder in [(self.root, os.path.join(self.args.dir, "top"))] + \
                    [(unit, os.path.join(self.args.unit_dir, unit.box)) for unit in
                     sorted(self.units.values(), key=lambda unit: unit.box)]:
                modules, stubs = split_modules(os.path.join(folder, "unit.v"))
                for name, text in modules.items():
                    if name in stubs:
                        continue
                    if name in defined:
                        fail(f"module {name} defined twice in the stitched netlist")
                    defined.add(name)
                    out.write(text)
                for box in unit.children:
                    if box not in self.units:
                        fail(f"{unit.box} instantiates {box}, which the plan lacks")
                    if box not in instances_of(modules[unit.box if unit is not self.root else unit.module],
                                               {box}):
                        fail(f"{unit.box} netlist lacks the instances of {box}")
        os.replace(path + ".tmp", path)

        # the timed copy: interface models of the named modules, and buffer trees on wide nets
        outputs, sequential = library_cells(self.libs)
        boxes = {name for name, _ in netlist_modules(path)}
        timed = os.path.join(self.args.dir, "timed.v")
        counts = []
        with open(timed + ".tmp", "w") as out:
            for name, lines in netlist_modules(path):
                ports = {item[0]: item[1:] for kind, item in module_items(
                    line for line in lines if DECL_RE.match(line)) if kind == "port"}
                box = self.units.get(name)
                note = name
                if box is not None and box.module in self.models:
                    text, kept, total = interface_model(lines, ports, outputs, sequential)
                    note += f" model {kept} of {total} cells"
                    lines = text.splitlines(keepends=True)
                if self.args.fanout:
                    text, added = buffer_trees(lines, ports, outputs, boxes, self.args.fanout, self.args.buffer)
                    note += f" {added} buffers"
                    lines = [text]
                counts.append(note)
                out.write("".join(lines))
        os.replace(timed + ".tmp", timed)
        with open(os.path.join(self.args.dir, "timed.txt"), "w") as out:
            out.write("\n".join(counts) + "\n")
        return timed

    def boundary_pins(self, netlist):
        """Input pins of cells that read a net from outside their unit, named as the flat netlist names them."""
        outputs, _ = library_cells(self.libs)

        # ports of every module, and the kept instances in each
        ports = {}
        for name, lines in netlist_modules(netlist):
            ports[name] = {item[0]: item[1:] for kind, item in module_items(
                line for line in lines if DECL_RE.match(line)) if kind == "port"}
        children = {name: [] for name in ports}
        local = {}
        for name, lines in netlist_modules(netlist):
            foreign = set()
            for port, (direction, width) in ports[name].items():
                if direction == "input" and port != "clk":
                    foreign.update([(port, None)] if width is None else [(port, index) for index in range(width)])
            for kind, item in module_items(lines):
                if kind == "instance" and item[0] in ports:
                    cell, instance, pins = item
                    children[name].append((cell, instance))
                    for pin, expression in pins.items():
                        if ports[cell].get(pin, ("",))[0] == "output":
                            foreign.update(bit for bit in connection_bits(expression) if bit)
            found = []
            for kind, item in module_items(lines):
                if kind != "instance" or item[0] in ports:
                    continue
                cell, instance, pins = item
                if cell not in outputs:
                    fail(f"cell {cell} of {name} is in no library")
                for pin, expression in pins.items():
                    if pin not in outputs[cell]:
                        bits = connection_bits(expression)
                        if len(bits) == 1 and bits[0] in foreign:
                            found.append(f"{instance}/{pin}")
            local[name] = found
        names = []

        def walk(module, prefix):
            names.extend(prefix + pin for pin in local[module])
            for cell, instance in children[module]:
                walk(cell, prefix + instance + ".")

        walk(self.args.top, "")
        return names

    def instance_paths(self):
        """Every kept instance below the top, by hierarchical path, with its box."""
        paths = {}

        def walk(unit, prefix):
            for box, (_, names) in unit.children.items():
                for name in names:
                    path = prefix + [name]
                    paths[tuple(path)] = box
                    walk(self.units[box], path)

        walk(self.root, [])
        return paths

    def totals(self):
        counts = {"cells": 0, "registers": 0, "area": 0.0}

        def add(unit):
            for key in counts:
                counts[key] += unit.result[key]
            for box, (_, names) in unit.children.items():
                for _ in names:
                    add(self.units[box])

        add(self.root)
        return counts

    # timing of the stitched netlist as a whole
    def time_whole(self, netlist):
        folder = os.path.join(self.args.dir, "timing")
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        paths_file = os.path.join(folder, "paths.txt")
        bare_file = os.path.join(folder, "paths_no_wires.txt")
        cross_file = os.path.join(folder, "crossing.txt")
        cross_bare_file = os.path.join(folder, "crossing_no_wires.txt")
        sdcs = [os.path.abspath(self.args.sdc)] + [os.path.abspath(sdc) for sdc in self.args.whole_sdc.split()]
        script = os.path.join(folder, "time.tcl")
        with open(script, "w") as out:
            if self.args.timer == "sta":
                out.write("".join(f"read_liberty {lib}\n" for lib in self.libs))
                out.write(f"read_verilog {os.path.abspath(netlist)}\nlink_design {self.args.top}\n")
                out.write("".join(f"read_sdc {sdc}\n" for sdc in sdcs))
                out.write(f"report_checks -path_delay max -group_path_count {self.args.paths} "
                          f"-endpoint_path_count 1 -format full -digits 1 > {paths_file}\n")
                out.write("report_worst_slack -max -digits 1\nreport_tns -digits 1\n"
                          "puts \"instances [llength [get_cells -hierarchical *]]\"\nexit\n")
                command = ["sta", "-no_init", "-no_splash", "-exit", script]
            else:
                out.write("".join(f"read_liberty {lib}\n" for lib in self.libs))
                out.write(f"read_verilog {os.path.abspath(netlist)}\n"
                          f"link_design -as_written {self.args.top}\n")
                out.write("".join(f"read_sdc {sdc}\n" for sdc in sdcs))
                pins_file = os.path.join(folder, "boundary_pins.txt")
                pins = self.boundary_pins(netlist)
                with open(pins_file, "w") as listing:
                    listing.write("\n".join(pins) + "\n")
                out.write(f"report_checks -path_count {self.args.paths} -digits 1 > {paths_file}\n"
                          f"report_checks -path_count {self.args.paths} -digits 1 -no_wires > {bare_file}\n"
                          f"set listing [open {pins_file}]\n"
                          "set names [split [string trim [read $listing]] \"\\n\"]\n"
                          "close $listing\n"
                          "set through [get_pins $names]\n"
                          "puts \"boundary pins [llength $names] found [llength $through]\"\n"
                          f"report_checks -through $through -path_count {self.args.paths} -digits 1 > {cross_file}\n"
                          f"report_checks -through $through -path_count {self.args.paths} -digits 1 -no_wires > {cross_bare_file}\n"
                          "report_results\n")
                command = ["gatesyn", script]
        status, seconds, peak = self.run_logged(command, folder, "time")
        if status != 0:
            fail(f"timing of the stitched netlist failed, see {folder}/time.log")
        with open(os.path.join(folder, "time.log")) as source:
            log = source.read()
        if re.search(r"^(Error|ERROR)", log, flags=re.M):
            fail(f"timing of the stitched netlist reported an error, see {folder}/time.log")
        # a constraint that names nothing or fails is only a warning to both timers
        if re.search(r"WIR-001", log) and not self.models:
            fail(f"a net of the timed netlist has no driver, see {folder}/time.log")
        if re.search(r"SDC-002|^Warning.*(not found|unknown)", log, flags=re.M):
            fail(f"a constraint of the stitched netlist was not applied, see {folder}/time.log")
        paths = self.read_paths(paths_file)
        if not paths:
            fail(f"no timed path in {paths_file}")
        timing = {"timer": self.args.timer, "seconds": seconds, "peak_mb": peak, "paths": paths}
        if self.args.timer == "gatesyn":
            match = re.search(r"^boundary pins (\d+) found (\d+)$", log, flags=re.M)
            if not match or match.group(1) != match.group(2):
                fail(f"boundary pins of the stitched netlist not all found, see {folder}/time.log")
            for key, name in (("bare", bare_file), ("crossing", cross_file), ("crossing_bare", cross_bare_file)):
                timing[key] = self.read_paths(name)
                if not timing[key]:
                    fail(f"no timed path in {name}")
        return timing

    def read_paths(self, path):
        """Start, end, slack and the pins of each reported path."""
        found = []
        current = None
        with open(path) as source:
            for line in source:
                if self.args.timer == "sta":
                    match = re.match(r"^Startpoint: (\S+)", line)
                    if match:
                        current = {"from": match.group(1), "pins": []}
                        continue
                    if current is None:
                        continue
                    match = re.match(r"^Endpoint: (\S+)", line)
                    if match:
                        current["to"] = match.group(1)
                        continue
                    match = re.match(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+(\S+)\s+\(", line)
                    if match and "data_required" not in current:
                        current["pins"].append(match.group(1))
                        continue
                    if "data required time" in line:
                        current["data_required"] = True
                    match = re.match(r"^\s*(-?[\d.]+)\s+slack", line)
                    if match:
                        current["slack"] = float(match.group(1))
                        found.append(current)
                        current = None
                else:
                    match = re.match(r"^Startpoint (\S+?),", line)
                    if match:
                        current = {"pins": [], "start": re.sub(r"/(CLK|CK)$", "", match.group(1))}
                        continue
                    match = re.match(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+)/\S+ -> (\S+) \(", line)
                    if match:
                        if current is None:
                            current = {"pins": []}
                        current["pins"].append(match.group(1) + "/" + match.group(2))
                        continue
                    match = re.match(r"^\s*[\d.]+\s+arrival at (\S+)", line)
                    if match and current is not None:
                        current["to"] = match.group(1)
                        continue
                    match = re.match(r"^\s*(-?[\d.]+)\s+slack", line)
                    if match and current is not None:
                        current["slack"] = float(match.group(1))
                        current["from"] = current.get("start") or (current["pins"][0] if current["pins"] else "-")
                        found.append(current)
                        current = None
        return found

    def unit_of(self, pin, paths):
        """The deepest kept instance that holds a pin, as a path, or () for the top's own logic."""
        if self.args.timer == "sta":
            parts = re.split(r"(?<!\\)/", pin)[:-1]
            parts = [part.replace("\\", "") for part in parts]
        else:
            parts = []
            rest = pin.rsplit("/", 1)[0]
            # flattened names join the levels with dots, and instance names hold dots of their own
            while rest:
                for length in range(len(rest), 0, -1):
                    if tuple(parts + [rest[:length]]) in paths and (length == len(rest) or rest[length] == "."):
                        parts.append(rest[:length])
                        rest = rest[length + 1:]
                        break
                else:
                    break
        best = ()
        for depth in range(1, len(parts) + 1):
            if tuple(parts[:depth]) in paths:
                best = tuple(parts[:depth])
        return best

    def describe(self, path, instances):
        units = []
        for pin in [path["from"] + "/"] + path["pins"] + [path["to"]]:
            unit = ".".join(self.unit_of(pin, instances)) or "top"
            if not units or units[-1] != unit:
                units.append(unit)
        return units

    def report(self, timing):
        instances = self.instance_paths()
        totals = self.totals()
        units = sorted(self.units.values(), key=lambda unit: unit.result["slack"])
        lines = [f"build {self.args.name}: top {self.args.top} {self.args.params or 'default'}", ""]
        lines.append("unit                                   instances  cells     registers  area (um2)   "
                     "slack (ps)  seconds  peak (MB)  latest path")
        counts = {}
        for box in instances.values():
            counts[box] = counts.get(box, 0) + 1
        for unit in [self.root] + units:
            result = unit.result
            lines.append(f"{unit.box:<38} {counts.get(unit.box, 1):>9}  {result['cells']:>8}  {result['registers']:>9}  "
                         f"{result['area']:>11.1f}  {result['slack']:>10}  {result['seconds']:>7.0f}  "
                         f"{result['peak_mb']:>9}  {result['from']} -> {result['to']}"
                         f"{' (reused)' if result.get('reused') else ''}")
        worst_unit = min([self.root] + units, key=lambda unit: unit.result["slack"])
        lines += ["", f"whole build: {totals['cells']} cells, {totals['registers']} registers, "
                      f"area {totals['area']:.1f} um2",
                  f"worst unit slack by the synthesis estimate: {worst_unit.result['slack']} ps in {worst_unit.box}"]
        summary = {"build": self.args.name, "cells": totals["cells"], "registers": totals["registers"],
                   "area": round(totals["area"], 1), "unit_slack": worst_unit.result["slack"],
                   "unit_slack_box": worst_unit.box,
                   "units": {unit.box: unit.result for unit in [self.root] + units}}
        if timing:
            lines += ["", f"stitched netlist timed by {timing['timer']}: {timing['seconds']:.0f} s, "
                          f"peak {timing['peak_mb']} MB"]
            if self.models:
                lines.append("with interface models of " + " ".join(self.models) +
                             ", which keep only the cells of paths through their ports")
            if self.args.fanout:
                lines.append(f"with a tree of {self.args.buffer} on every net of more than "
                             f"{self.args.fanout} cell loads")
            summary["timing"] = {"timer": timing["timer"], "seconds": timing["seconds"],
                                 "peak_mb": timing["peak_mb"], "models": self.models}
            for label, paths, through in (("wires", timing["paths"], timing.get("crossing")),
                                          ("no_wires", timing.get("bare"), timing.get("crossing_bare"))):
                if not paths:
                    continue
                worst = paths[0]
                crossing = [path for path in (through or paths) if len(self.describe(path, instances)) > 1]
                title = "with wires by the area" if label == "wires" else "with pin loads alone"
                if timing["timer"] == "sta":
                    title = "with pin loads alone"
                lines += [f"{title}, {len(paths)} endpoints reported:",
                          f"  worst slack {worst['slack']} ps from {worst['from']} to {worst['to']}, "
                          f"units {' > '.join(self.describe(worst, instances))}"]
                entry = {"slack": worst["slack"], "from": worst["from"], "to": worst["to"],
                         "units": self.describe(worst, instances), "endpoints": len(paths)}
                if crossing:
                    first = crossing[0]
                    lines.append(f"  worst path between units: slack {first['slack']} ps from {first['from']} "
                                 f"to {first['to']}, units {' > '.join(self.describe(first, instances))}")
                    entry["crossing"] = {key: first[key] for key in ("slack", "from", "to")}
                    entry["crossing"]["units"] = self.describe(first, instances)
                else:
                    lines.append(f"  no path between units among the {len(paths)} latest endpoints, "
                                 f"so every such path has {paths[-1]['slack']} ps or more")
                    entry["crossing"] = {"bound": paths[-1]["slack"]}
                summary["timing"][label] = entry
                with open(os.path.join(self.args.dir, f"crossing_{label}.txt"), "w") as out:
                    for path in crossing:
                        out.write(f"{path['slack']} {path['from']} {path['to']} "
                                  f"{' > '.join(self.describe(path, instances))}\n")
        peak = max(unit.result["peak_mb"] for unit in [self.root] + units)
        lines.append(f"largest unit synthesis peak {peak} MB")
        with open(os.path.join(self.args.dir, "report.txt"), "w") as out:
            out.write("\n".join(lines) + "\n")
        with open(os.path.join(self.args.dir, "summary.json"), "w") as out:
            json.dump(summary, out, indent=1)
        print("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--units", required=True)
    parser.add_argument("--design-list", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--dont-use", default="")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--whole-sdc", default="")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--unit-dir", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--effort", default="medium")
    parser.add_argument("--timer", choices=("sta", "gatesyn", "none"), default="gatesyn")
    parser.add_argument("--paths", type=int, default=2000)
    parser.add_argument("--models", default="")
    parser.add_argument("--fanout", type=int, default=16)
    parser.add_argument("--buffer", default="BUFx4f_ASAP7_75t_R")
    parser.add_argument("--reuse", action="store_true")
    parser.add_argument("--steps", default="plan,synth,stitch,time")
    args = parser.parse_args()
    flow = Flow(args)
    steps = args.steps.split(",")
    flow.plan()
    if "synth" in steps:
        flow.synth()
    else:
        return
    netlist = flow.stitch()
    timing = flow.time_whole(netlist) if "time" in steps and args.timer != "none" else None
    flow.report(timing)


if __name__ == "__main__":
    main()
