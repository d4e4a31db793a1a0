#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

from netlist_names import BOX_COMMENT_RE, INSTANCE_RE, MODULE_RE, NAME, PARAM_RE, plain

LITERAL_RE = re.compile(r"^(\d*)'(s?)([bodh])([0-9a-fA-F_xzXZ]+)$")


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


TOKEN_RE = re.compile(r"\s*(\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|[\[\]{}:,])")
DECLARATION_RE = re.compile(
    r"^\s*(input|output|inout|wire|reg|tri)\b\s*(?:signed\b)?\s*(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?(.*)$", re.S)


def parse_bits(text):
    """Bit numbers of a list such as 199:104,43:0."""
    bits = set()
    for part in text.split(","):
        high, _, low = part.partition(":")
        bits.update(range(int(low or high), int(high) + 1))
    return bits


def format_bits(bits):
    ordered = sorted(bits, reverse=True)
    runs = []
    for bit in ordered:
        if runs and runs[-1][1] == bit + 1:
            runs[-1][1] = bit
        else:
            runs.append([bit, bit])
    return ",".join(f"{high}:{low}" if high != low else str(high) for high, low in runs)


def statements(lines):
    """Statements of a module body, each as one string without its semicolon."""
    text = "".join(lines)
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return [part.strip() for part in text.split(";") if part.strip()]


def declarations(body):
    """Names declared in statements, each with its direction or kind and its range."""
    found = {}
    for statement in body:
        match = DECLARATION_RE.match(statement)
        if not match:
            continue
        kind, high, low, names = match.groups()
        span = (int(high), int(low)) if high is not None else None
        for name in names.split(","):
            name = name.strip().split("=")[0].strip()
            if name:
                previous = found.get(plain(name), (None, None))
                found[plain(name)] = (previous[0] if kind == "wire" and previous[0] else kind,
                                      span or previous[1])
    return found


def range_bits(span):
    if span is None:
        return [None]
    high, low = span
    step = -1 if high >= low else 1
    return list(range(high, low + step, step))


def expression_bits(text, declared):
    """Bits of a connection, most significant first: (net, index) or ('', constant digit)."""
    tokens = TOKEN_RE.findall(text)
    position = 0

    def item():
        nonlocal position
        token = tokens[position]
        position += 1
        if token == "{":
            if tokens[position].isdigit() and tokens[position + 1] == "{":
                count = int(tokens[position])
                position += 1
                inner = item()
                position += 1
                return inner * count
            bits = []
            while True:
                bits += item()
                token = tokens[position]
                position += 1
                if token == "}":
                    return bits
        if "'" in token:
            width, _, value = token.partition("'")
            value = value.lstrip("sS")
            base = {"b": 1, "o": 3, "h": 4, "d": 0}[value[0].lower()]
            digits = value[1:].replace("_", "").lower()
            if base:
                binary = "".join(digit * base if digit in "xz?" else format(int(digit, 16), f"0{base}b")
                                 for digit in digits)
            else:
                binary = format(int(digits), "b")
            width = int(width) if width else len(binary)
            binary = binary.rjust(width, binary[0] if binary[0] in "xz?" else "0")[-width:]
            return [("", digit) for digit in binary]
        if token.isdigit():
            return [("", digit) for digit in format(int(token), "032b")]
        name = plain(token)
        if position < len(tokens) and tokens[position] == "[":
            high = int(tokens[position + 1])
            if tokens[position + 2] == ":":
                low = int(tokens[position + 3])
                position += 5
            else:
                low = high
                position += 3
            return [(name, index) for index in range_bits((high, low))]
        return [(name, index) for index in range_bits(declared.get(name, (None, None))[1])]

    return item() if tokens else []


def closing_paren(text, position):
    """Index of the parenthesis that closes the one opened just before position."""
    depth = 1
    while depth:
        depth += {"(": 1, ")": -1}.get(text[position], 0)
        position += 1
    return position - 1


def port_names(declared):
    """Names that declarations make ports."""
    return {name for name, (kind, _) in declared.items() if kind in ("input", "output", "inout")}


def connections(statement):
    """Instance type, name and pin expressions of an instance statement, or None."""
    match = re.match(r"(" + NAME + r")\s*(#\s*\()?", statement)
    if not match or match.group(1) in ("assign", "module", "input", "output", "inout", "wire", "reg"):
        return None
    position = match.end()
    if match.group(2):
        position = closing_paren(statement, position) + 1
    rest = statement[position:].lstrip()
    name = re.match(NAME, rest)
    if not name or not rest[name.end():].lstrip().startswith("("):
        return None
    body_start = position + (len(statement[position:]) - len(rest)) + name.end()
    pins = {}
    for pin in re.finditer(r"\.(\w+)\s*\(", statement[body_start:]):
        start = body_start + pin.end()
        pins[pin.group(1)] = (start, closing_paren(statement, start))
    return plain(match.group(1)), plain(name.group(0)), pins


def read_unread(path, build):
    """Listed unread input bits of the build, by module and port."""
    listed = {}
    with open(path) as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            module, port, bits, builds = fields[:4]
            if build in builds.split(","):
                listed.setdefault((module, port), set()).update(parse_bits(bits))
    return listed


def describe(freed, prefix=""):
    return " ".join(f"{prefix}{instance + '.' if instance else ''}{port}[{format_bits(bits)}]"
                    for instance, ports in sorted(freed.items())
                    for port, (bits, _, _) in sorted(ports.items()))


def pin_parts(name, bits, low, width):
    """Concatenation of name with the given bits held at zero."""
    parts, position = [], width - 1
    while position >= 0:
        free = position in bits
        end = position
        while end - 1 >= 0 and (end - 1 in bits) == free:
            end -= 1
        count = position - end + 1
        if free:
            parts.append(f"{count}'b0")
        elif count == width:
            parts.append(name)
        else:
            parts.append(f"{name}[{position + low}:{end + low}]" if count > 1 else f"{name}[{end + low}]")
        position = end - 1
    return "{ " + ", ".join(parts) + " }"


def free_in_file(path, freed):
    """Routes each freed pin through a wire of which only the compared bits reach the box."""
    with open(path) as source:
        text = source.read()
    for number, (instance, ports) in enumerate(sorted(freed.items())):
        name = re.escape(instance)
        match = re.search(r"^[ \t]*" + NAME + r"[ \t]+(?:\\" + name + r"\s|" + name + r"(?=[\s(]))\s*\(",
                          text, re.M)
        if not match:
            return f"no instance {instance} in {path}"
        end = text.index(";", match.end())
        wires = []
        for port, (bits, low, width) in sorted(ports.items()):
            pin = re.compile(r"\." + re.escape(port) + r"\s*\(").search(text, match.end(), end)
            if not pin:
                return f"no pin {port} of {instance} in {path}"
            close = closing_paren(text, pin.end()) + 1
            wire = f"unread_{number}_{port}"
            wires.append((f"  wire [{width - 1 + low}:{low}] {wire};\n",
                          f"  assign {wire} = {text[pin.end():close - 1].strip()} ;\n"))
            text = text[:pin.end()] + pin_parts(wire, bits, low, width) + text[close - 1:]
            end = text.index(";", match.end())
        # the wire is declared ahead of every use, and assigned after every declaration
        module_end = text.index("endmodule", end)
        text = text[:module_end] + "".join(assign for _, assign in wires) + text[module_end:]
        module_start = text.rindex("\nmodule", 0, match.start()) if "\nmodule" in text[:match.start()] else 0
        header_end = text.index(";", module_start) + 1
        text = text[:header_end] + "\n" + "".join(wire for wire, _ in wires) + text[header_end:]
    with open(path, "w") as out:
        out.write(text)
    return ""


class Netlist:
    """Modules of a structural netlist, with the instances of other modules in each."""

    def __init__(self, path):
        with open(path) as source:
            self.lines = source.readlines()
        self.spans = {}
        starts = []
        for number, line in enumerate(self.lines):
            match = MODULE_RE.match(line)
            if match:
                starts.append((plain(match.group(1)), number))
            elif line.lstrip().startswith("endmodule") and starts:
                name, first = starts.pop()
                self.spans[name] = (first, number + 1)
        self.children = {}
        for name, (first, last) in self.spans.items():
            found = []
            for number in range(first + 1, last):
                match = INSTANCE_RE.match(self.lines[number])
                if match and plain(match.group(1)) in self.spans:
                    found.append((plain(match.group(1)), plain(match.group(2)), number))
            self.children[name] = found

    def below(self, name):
        """The module and every module under it, each once."""
        order, todo = [], [name]
        while todo:
            module = todo.pop()
            if module in order:
                continue
            order.append(module)
            todo.extend(child for child, _, _ in self.children[module])
        return order

    def write(self, path, modules, top, new_top, box_types=None):
        """Writes modules with top renamed; box_types maps instance names of top to box modules."""
        box_types = box_types or {}
        with open(path, "w") as out:
            for module in modules:
                first, last = self.spans[module]
                text = self.lines[first:last]
                if module == top:
                    text = list(text)
                    text[0] = MODULE_RE.sub(
                        lambda m: m.group(0).replace(m.group(1), new_top, 1), text[0], count=1)
                    for child, instance, number in self.children[module] if box_types else []:
                        line = text[number - first]
                        match = INSTANCE_RE.match(line)
                        text[number - first] = line.replace(match.group(1), box_types[instance], 1)
                out.writelines(text)


class Job:
    def __init__(self, path, module, rtl_module, params, boxed, depth, tied=None, dropped=None):
        self.path = path
        self.module = module
        self.rtl_module = rtl_module
        self.params = params
        self.boxed = boxed
        self.depth = depth
        # input bits that the parent's check left free, held at zero here
        self.tied = tied or {}
        # output bits that nothing in the parent's netlist reads, held at zero in both designs
        self.dropped = dropped or {}
        self.freed = {}
        self.status = None
        self.child_jobs = []
        self.verdict = ""
        self.seconds = 0

    @property
    def label(self):
        return (self.path or "top") + (" (own logic)" if self.boxed else "")

    @property
    def folder(self):
        name = (self.path or "top").replace("/", "__").replace("[", "_").replace("]", "_")
        return name + ("-own" if self.boxed else "")


class Runner:
    def __init__(self, args):
        self.args = args
        self.netlist = Netlist(args.netlist)
        self.kept_rtl = args.kept.split()
        self.libs = args.libs.split()
        self.split = args.split.split()
        self.unread = read_unread(args.unread, args.build) if args.unread else {}
        self.parsed = {}
        if args.top not in self.netlist.spans:
            sys.exit(f"no module {args.top} in {args.netlist}")

    def body(self, module):
        """Statements and declarations of a netlist module, parsed once."""
        if module not in self.parsed:
            first, last = self.netlist.spans[module]
            body = statements(self.netlist.lines[first:last])
            self.parsed[module] = (body, declarations(body))
        return self.parsed[module]

    def uses(self, module):
        """Net bits that each pin or assignment of module touches, with whether it is a kept input."""
        body, declared = self.body(module)
        for statement in body:
            if DECLARATION_RE.match(statement) or statement.startswith("module"):
                continue
            if statement.startswith("assign"):
                yield expression_bits(statement[len("assign"):].replace("=", ","), declared), None, "", ""
                continue
            found = connections(statement)
            if not found:
                continue
            kind, instance, pins = found
            directions = self.body(kind)[1] if kind in self.netlist.spans else {}
            for pin, (start, end) in pins.items():
                direction = directions.get(pin, (None,))[0]
                yield expression_bits(statement[start:end], declared), direction, instance, pin

    def sourceless(self, module):
        """Net bits of module that only inputs of kept instances touch."""
        declared = self.body(module)[1]
        kept_inputs, others = set(), set()
        for bits, direction, _, _ in self.uses(module):
            (kept_inputs if direction == "input" else others).update(bits)
        ports = port_names(declared)
        return {bit for bit in kept_inputs - others if bit[0] and bit[0] not in ports}

    def read_inside(self, module, tied):
        """Tied input bits that a cell, kept instance or assignment of module still reads."""
        low = {port: offset for port, (_, offset, _) in tied.items()}
        found = {}
        for bits, _, _, _ in self.uses(module):
            for name, index in bits:
                if name in tied and (index is None or index - low[name] in tied[name][0]):
                    found.setdefault(name, set()).update(
                        tied[name][0] if index is None else {index - low[name]})
        return found

    def unloaded(self, module):
        """Output bits of kept instances whose net nothing in module reads."""
        declared = self.body(module)[1]
        count, outputs = {}, []
        for bits, direction, instance, pin in self.uses(module):
            for bit in bits:
                count[bit] = count.get(bit, 0) + 1
            if direction == "output":
                outputs.append((instance, pin, bits))
        ports = port_names(declared)
        modules = {instance: child for child, instance, _ in self.netlist.children[module]}
        found = {}
        for instance, pin, bits in outputs:
            width = len(bits)
            loose = {width - 1 - position for position, bit in enumerate(bits)
                     if bit[0] and bit[0] not in ports and count[bit] == 1}
            if loose:
                span = self.body(modules[instance])[1][pin][1]
                found.setdefault(instance, {})[pin] = (loose, min(span) if span else 0, width)
        return found

    def free_pins(self, job, instances, params):
        """Listed input bits of kept instances that the netlist leaves without a source."""
        listed_modules = {module for module, _ in self.unread}
        modules = {instance: child for child, instance, _ in self.netlist.children[job.module]}
        wanted = [instance for instance in modules if params[instances[instance]][0] in listed_modules]
        if not wanted:
            return {}
        loose = self.sourceless(job.module)
        body, declared = self.body(job.module)
        statement_of = {}
        for statement in body:
            found = connections(statement)
            if found and found[1] in wanted:
                statement_of[found[1]] = (statement, found[2])
        freed = {}
        for instance in wanted:
            rtl_module = params[instances[instance]][0]
            ports = self.body(modules[instance])[1]
            statement, pins = statement_of[instance]
            for (module, port), listed in self.unread.items():
                if module != rtl_module or port not in pins or port not in ports:
                    continue
                start, end = pins[port]
                bits = expression_bits(statement[start:end], declared)
                span = ports[port][1]
                width = len(bits)
                free = {bit for bit in listed if bit < width and bits[width - 1 - bit] in loose}
                if free:
                    freed.setdefault(instance, {})[port] = (free, min(span) if span else 0, width)
        return freed

    def wrap(self, path, job, inner, tied, dropped):
        """Appends a top named as the RTL module around inner, with tied inputs and dropped outputs at zero."""
        body, declared = self.body(job.module)
        header = body[0]
        names = [plain(name.strip()) for name in header[header.index("(") + 1:header.rindex(")")].split(",")]
        lines = [f"module {job.rtl_module}({', '.join(names)});\n"]
        for name in names:
            kind, span = declared[name]
            width = f"[{span[0]}:{span[1]}] " if span else ""
            lines.append(f"  {kind} {width}{name};\n")
            if name in dropped:
                lines.append(f"  wire {width}inner_{name};\n")
        pins = []
        for name in names:
            if name in tied:
                pins.append(f"    .{name}({pin_parts(name, *tied[name])})")
            elif name in dropped:
                pins.append(f"    .{name}(inner_{name})")
            else:
                pins.append(f"    .{name}({name})")
        lines.append(f"  {inner} inner (\n" + ",\n".join(pins) + "\n  );\n")
        for name in dropped:
            lines.append(f"  assign {name} = {pin_parts('inner_' + name, *dropped[name])};\n")
        lines.append("endmodule\n")
        with open(path, "a") as out:
            out.writelines(lines)

    def reference(self, folder, rtl_module, params, boxes):
        os.makedirs(folder, exist_ok=True)
        command = ["gatesyn", "ref", "--top", rtl_module, "-D", "ANP_SYNTH_MACROS"]
        for param in params:
            command += ["-G", param]
        for lib in self.libs:
            command += ["--lib", lib]
        if boxes:
            for module in self.kept_rtl:
                command += ["--blackbox", module]
            command.append("--boxes-by-parameters")
        command += ["--findings", os.path.join(folder, "ref.findings"),
                    "-o", os.path.join(folder, "ref.v"), "-f", self.args.design_list]
        with open(os.path.join(folder, "ref.log"), "w") as log:
            status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
        return status == 0

    def boxes(self, folder):
        """Instance name to box module, and box module to its RTL module and parameters."""
        params = {}
        with open(os.path.join(folder, "ref.v.boxes")) as source:
            for line in source:
                match = BOX_COMMENT_RE.match(line)
                if match:
                    values = [f"{name}={literal_value(value)}"
                              for name, value in PARAM_RE.findall(match.group(3))]
                    params[match.group(1)] = (match.group(2), values)
                elif line.startswith("module "):
                    name = plain(line.split()[1].split("(")[0])
                    params.setdefault(name, (name, []))
        instances = {}
        with open(os.path.join(folder, "ref.v")) as source:
            for line in source:
                match = INSTANCE_RE.match(line)
                if match and plain(match.group(1)) in params:
                    instances[plain(match.group(2))] = plain(match.group(1))
        return instances, params

    def run(self, job):
        folder = os.path.join(self.args.dir, job.folder)
        shutil.rmtree(folder, ignore_errors=True)
        prep = os.path.join(folder, "prep")
        os.makedirs(prep)
        start = time.time()
        children = self.netlist.children[job.module]
        box_types = {}
        env = dict(os.environ)
        if job.boxed:
            if not self.reference(prep, job.rtl_module, job.params, True):
                return self.finish(job, 4, "reference not written", start)
            instances, params = self.boxes(prep)
            netlist_names = {instance for _, instance, _ in children}
            if netlist_names != set(instances):
                missing = sorted(netlist_names ^ set(instances))
                return self.finish(job, 3, "kept instances differ: " + " ".join(missing), start)
            box_types = instances
            job.freed = self.free_pins(job, instances, params)
            unloaded = self.unloaded(job.module)
            for child, instance, _ in children:
                rtl_module, values = params[instances[instance]]
                path = f"{job.path}/{instance}" if job.path else instance
                job.child_jobs.append(Job(path, child, rtl_module, values, False, job.depth + 1,
                                          job.freed.get(instance), unloaded.get(instance)))
            modules = [job.module]
            env["EQUIV_REFERENCE"] = prep
        else:
            modules = self.netlist.below(job.module)
        netlist_path = os.path.join(prep, "netlist.v")
        top_name = job.rtl_module + "_netlist" if job.tied or job.dropped else job.rtl_module
        self.netlist.write(netlist_path, modules, job.module, top_name, box_types)
        notes = []
        if job.freed:
            for path in (netlist_path, os.path.join(prep, "ref.v")):
                problem = free_in_file(path, job.freed)
                if problem:
                    return self.finish(job, 3, problem, start)
            notes.append("freed " + describe(job.freed))
        reads = {}
        if job.tied:
            notes.append("tied " + describe({"": job.tied}))
            reads = self.read_inside(job.module, job.tied)
        if job.dropped:
            notes.append("dropped " + describe({"": job.dropped}))
            if not job.boxed and not self.reference(prep, job.rtl_module, job.params, False):
                return self.finish(job, 4, "reference not written", start)
            boxes = os.path.join(prep, "ref.v.boxes")
            if not os.path.exists(boxes):
                open(boxes, "w").close()
            reference = os.path.join(prep, "ref.v")
            with open(reference) as source:
                text = source.read()
            text, renamed = re.subn(r"^(\s*module\s+)" + re.escape(job.rtl_module) + r"(?=[\s(;])",
                                    r"\g<1>" + job.rtl_module + "_reference", text, count=1, flags=re.M)
            if not renamed:
                return self.finish(job, 4, f"no module {job.rtl_module} in the reference", start)
            with open(reference, "w") as out:
                out.write(text)
            self.wrap(reference, job, job.rtl_module + "_reference", {}, job.dropped)
            env["EQUIV_REFERENCE"] = prep
        if job.tied or job.dropped:
            self.wrap(netlist_path, job, top_name, job.tied, job.dropped)
        env["EQUIV_NOTE"] = ", ".join(notes)
        env.update({
            "EQUIV_NAME": f"{self.args.name} {job.label}",
            "EQUIV_TOP": job.rtl_module,
            "EQUIV_PARAMS": " ".join(job.params),
            "EQUIV_NETLIST": netlist_path,
            "EQUIV_DIR": os.path.join(folder, "check"),
            "EQUIV_DESIGN_LIST": self.args.design_list,
            "EQUIV_LIBS": self.args.libs,
            "EQUIV_RESET": self.reset_of(job.module),
            "EQUIV_WALL_S": str(self.args.top_wall if job.path == "" else self.args.unit_wall),
        })
        # the stages of synthesis are of the whole design and name no unit on its own
        env.pop("EQUIV_STAGES", None)
        status = subprocess.call([os.path.join(os.path.dirname(__file__), "equiv.sh")], env=env)
        verdict = ""
        result = os.path.join(folder, "check", "result")
        if os.path.exists(result):
            with open(result) as source:
                verdict = source.read().strip()
        # a tied bit that the netlist reads would be read from a net without a source
        if reads:
            text = " ".join(f"{port}[{format_bits(bits)}]" for port, bits in sorted(reads.items()))
            verdict += f", netlist reads tied bits {text}"
            status = status or 1
        return self.finish(job, status, verdict, start)

    # synthesis of the whole top takes the reset as applied at the start, so every
    # part is compared from the reset too, where its module has the reset input
    def reset_of(self, module):
        first, last = self.netlist.spans[module]
        header = "".join(self.netlist.lines[first:last][:40])
        header = header[:header.find(";")]
        names = [item.split("=")[0] for item in self.args.reset.split()]
        if all(re.search(r"\b" + re.escape(name) + r"\b", header) for name in names):
            return self.args.reset
        return ""

    def finish(self, job, status, verdict, start):
        job.status = status
        job.verdict = verdict
        job.seconds = round(time.time() - start)
        return job

    def no_answer(self, job):
        return job.status != 0 and any(
            word in job.verdict for word in ("no answer", "timed out", "not checked whole"))

    def prove(self):
        root = Job("", self.args.top, self.args.top, self.args.params.split(), True, 0)
        done = [self.run(root)]
        pending = root.child_jobs
        if self.args.only:
            # a rerun of chosen units, whose results add to those of a whole run
            pending = [job for job in pending if job.path in self.args.only.split()]
        with ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            while pending:
                # modules named by --split skip the whole check, which gave no answer before
                skipped = [job for job in pending if job.rtl_module in self.split
                           and job.depth < self.args.max_depth and self.netlist.children[job.module]]
                for job in skipped:
                    job.status, job.verdict = 2, "not checked whole (split)"
                finished = list(pool.map(self.run, [job for job in pending if job not in skipped]))
                finished += skipped
                done += finished
                pending = []
                for job in finished:
                    if self.no_answer(job) and job.depth < self.args.max_depth \
                            and self.netlist.children[job.module]:
                        split = Job(job.path, job.module, job.rtl_module, job.params, True, job.depth,
                                    job.tied, job.dropped)
                        done.append(self.run(split))
                        pending += split.child_jobs
        return done


def open_parts(jobs):
    """Parts left unproved: a unit is proved whole, or by its own logic and all its parts."""
    whole = {job.path: job for job in jobs if not job.boxed}
    own = {job.path: job for job in jobs if job.boxed}
    left = []

    def proved_by_parts(path):
        split = own.get(path)
        if split is None or split.status != 0:
            if split is not None:
                left.append(split)
            return False
        # freed pins count only with the receiving unit proved in the same run
        unchecked = [child for child in split.child_jobs if child.tied and child.path not in whole]
        if unchecked:
            left.append(split)
        results = [proved(child.path) for child in split.child_jobs if child.path in whole]
        return all(results) and not unchecked

    def proved(path):
        job = whole[path]
        if job.status == 0:
            return True
        if path in own:
            return proved_by_parts(path)
        left.append(job)
        return False

    proved_by_parts("")
    return left


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--kept", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--design-list", required=True)
    parser.add_argument("--reset", default="")
    parser.add_argument("--top-wall", type=int, default=3600)
    parser.add_argument("--unit-wall", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--max-depth", type=int, default=2)
    parser.add_argument("--split", default="")
    parser.add_argument("--only", default="")
    parser.add_argument("--unread", default="", help="listed unread input bits of the kept modules")
    parser.add_argument("--build", default="", help="build name of the list's builds column")
    args = parser.parse_args()
    args.dir = os.path.realpath(args.dir)
    shutil.rmtree(args.dir, ignore_errors=True)
    os.makedirs(args.dir)
    if not os.path.isfile(args.netlist):
        with open(os.path.join(args.dir, "result"), "w") as out:
            out.write(f"exit=1 verdict=missing {args.netlist}\n")
        sys.exit(f"equiv {args.name}: FAILED (missing {args.netlist})")

    start = time.time()
    jobs = Runner(args).prove()
    left = open_parts(jobs)
    with open(os.path.join(args.dir, "units.txt"), "w") as out:
        out.write("part\tmodule\tparameters\texit\tseconds\tverdict\n")
        for job in jobs:
            out.write("\t".join([job.label, job.rtl_module, " ".join(job.params) or "-",
                                 str(job.status), str(job.seconds), job.verdict]) + "\n")
    status = 0 if not left else 1
    proved = sum(job.status == 0 for job in jobs)
    summary = (f"{len(jobs)} checks, {proved} proved, "
               f"left unproved: {', '.join(job.label for job in left) or 'none'}")
    with open(os.path.join(args.dir, "result"), "w") as out:
        out.write(f"exit={status} seconds={round(time.time() - start)} verdict={summary}\n")
    for job in jobs:
        print(f"  {'proved' if job.status == 0 else 'OPEN  '} {job.label}: {job.verdict}")
    print(f"equiv {args.name} by unit: {'passed' if status == 0 else 'FAILED'} ({summary})")
    sys.exit(status)


if __name__ == "__main__":
    main()
