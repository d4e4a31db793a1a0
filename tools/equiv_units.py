#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

NAME = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
MODULE_RE = re.compile(r"^\s*module\s+(" + NAME + r")\s*[(;#]?")
INSTANCE_RE = re.compile(r"^\s*(" + NAME + r")\s+(" + NAME + r")\s*\(")
BOX_COMMENT_RE = re.compile(r"^// (\S+): (\S+) #\((.*)\)\s*$")
PARAM_RE = re.compile(r"\.(\w+)\(([^()]*)\)")
LITERAL_RE = re.compile(r"^(\d*)'(s?)([bodh])([0-9a-fA-F_xzXZ]+)$")


def plain(name):
    return name[1:] if name.startswith("\\") else name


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
    def __init__(self, path, module, rtl_module, params, boxed, depth):
        self.path = path
        self.module = module
        self.rtl_module = rtl_module
        self.params = params
        self.boxed = boxed
        self.depth = depth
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
        if args.top not in self.netlist.spans:
            sys.exit(f"no module {args.top} in {args.netlist}")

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
            for child, instance, _ in children:
                rtl_module, values = params[instances[instance]]
                path = f"{job.path}/{instance}" if job.path else instance
                job.child_jobs.append(Job(path, child, rtl_module, values, False, job.depth + 1))
            modules = [job.module]
            env["EQUIV_REFERENCE"] = prep
        else:
            modules = self.netlist.below(job.module)
        netlist_path = os.path.join(prep, "netlist.v")
        self.netlist.write(netlist_path, modules, job.module, job.rtl_module, box_types)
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
                        split = Job(job.path, job.module, job.rtl_module, job.params, True, job.depth)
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
        return all([proved(child.path) for child in split.child_jobs if child.path in whole])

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
