#!/usr/bin/env python3
"""Input bits of the kept modules that no logic of the module reads.

An input bit that no cell, kept instance or output of its module reads after
dead logic is removed must have a row in the waiver list, and a row that no
longer matches an unread bit fails too. The quick check removes logic that
drives nothing, the full one (--full) also runs the optimizer, which finds
bits that only constant or never-selected logic reads.
"""

import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import tempfile

# builds checked beside the layout, with their parameter overrides
BUILDS = {"default": [], "q1024": ["QAM1024=1"], "prior": ["PRIOR_INPUT=1"]}

# builds checked only when named, because each takes several minutes more
NAMED_BUILDS = {"l8": ["LAYERS_MAX=8"], "q1024_l8": ["LAYERS_MAX=8", "QAM1024=1"]}


def parse_bits(text):
    bits = set()
    for part in text.split(","):
        if ":" in part:
            high, low = (int(value) for value in part.split(":"))
            bits.update(range(low, high + 1))
        else:
            bits.add(int(part))
    return bits


def format_bits(bits):
    ordered = sorted(bits, reverse=True)
    parts = []
    start = 0
    while start < len(ordered):
        end = start
        while end + 1 < len(ordered) and ordered[end + 1] == ordered[end] - 1:
            end += 1
        if start == end:
            parts.append(str(ordered[start]))
        else:
            parts.append(f"{ordered[start]}:{ordered[end]}")
        start = end + 1
    return ",".join(parts)


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            rows.append((number, line.split()))
    return rows


def kept_modules(path, layout):
    modules = []
    for _, fields in read_table(path):
        if fields[0] == layout:
            modules.extend(fields[1:])
    return modules


def layout_params(path, layout):
    for _, fields in read_table(path):
        if fields[0] == layout:
            return [] if fields[2:] == ["-"] else fields[2:]
    sys.exit(f"no layout {layout} in {path}")


def read_waivers(path):
    waivers = []
    for number, fields in read_table(path):
        if len(fields) < 6 or fields[4] not in ("quick", "full"):
            sys.exit(f"{path}:{number}: want module, port, bits, builds, check and a reason")
        module, port, bits, builds, check = fields[:5]
        waivers.append({
            "check": check,
            "line": number,
            "module": module,
            "port": port,
            "bits": parse_bits(bits),
            "builds": builds.split(","),
            "used": set(),
        })
    return waivers


def elaborate(design_list, top, params, kept, full, json_path, log_path):
    overrides = " ".join(f"-G {param}" for param in params)
    cleanup = ["opt"] if full else ["opt_expr", "opt_clean -purge", "opt_expr", "opt_clean -purge"]
    script = "\n".join([
        f"read_slang --best-effort-hierarchy -f {design_list} --top {top} {overrides}",
        f"hierarchy -top {top}",
        "proc",
        "setattr -mod -set keep_hierarchy 1 " + " ".join(f"{module}$*" for module in kept),
        "flatten",
        *cleanup,
        f"write_json {json_path}",
    ])
    with tempfile.NamedTemporaryFile("w", suffix=".ys", delete=False) as handle:
        handle.write(script + "\n")
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            result = subprocess.run(["yosys", "-q", "-s", handle.name], stdout=log,
                                    stderr=subprocess.STDOUT, check=False,
                                    env=dict(os.environ, TMPDIR="/tmp"))
    finally:
        os.unlink(handle.name)
    if result.returncode != 0:
        sys.exit(f"yosys failed on {top} {overrides}, see {log_path}")


def unread_bits(json_path, kept):
    with open(json_path, encoding="utf-8") as handle:
        design = json.load(handle)
    found = []
    for name, module in sorted(design["modules"].items()):
        base, _, instance = name.partition("$")
        if base not in kept:
            continue
        read = set()
        for cell in module["cells"].values():
            for bits in cell["connections"].values():
                read.update(bit for bit in bits if isinstance(bit, int))
        for port in module["ports"].values():
            if port["direction"] != "input":
                read.update(bit for bit in port["bits"] if isinstance(bit, int))
        for port_name, port in module["ports"].items():
            if port["direction"] != "input":
                continue
            unread = {index for index, bit in enumerate(port["bits"]) if bit not in read}
            if unread:
                found.append((instance or name, base, port_name, unread))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--design", required=True, help="flattened design file list")
    parser.add_argument("--top", default="anp_top")
    parser.add_argument("--layout", default="top_small")
    parser.add_argument("--hierarchy", default="syn/pnr/hierarchy.txt")
    parser.add_argument("--layouts", default="syn/pnr/layouts.txt")
    parser.add_argument("--waivers", default="lint/unread_inputs.txt")
    parser.add_argument("--out", required=True, help="work folder")
    parser.add_argument("--build", action="append",
                        help="default, q1024, prior, the layout, l8 or q1024_l8, "
                             "the first four if not given")
    parser.add_argument("--full", action="store_true", help="run the optimizer, about 20 minutes")
    args = parser.parse_args()

    kept = kept_modules(args.hierarchy, args.layout)
    waivers = read_waivers(args.waivers)

    # a row whose build is misspelt would never be checked
    layouts = {fields[0] for _, fields in read_table(args.layouts)}
    for waiver in waivers:
        for build in waiver["builds"]:
            if build not in BUILDS and build not in NAMED_BUILDS and build not in layouts:
                sys.exit(f"{args.waivers}:{waiver['line']}: unknown build {build}")
    builds = {**BUILDS, args.layout: layout_params(args.layouts, args.layout)}
    if args.build:
        known = {**builds, **NAMED_BUILDS}
        unknown = [build for build in args.build if build not in known]
        if unknown:
            sys.exit(f"unknown build {', '.join(unknown)}, want one of {', '.join(known)}")
        builds = {build: known[build] for build in args.build}
    checks = ("quick", "full") if args.full else ("quick",)
    os.makedirs(args.out, exist_ok=True)

    # every build at once, each in its own yosys
    with concurrent.futures.ThreadPoolExecutor(len(builds)) as pool:
        runs = {
            build: pool.submit(elaborate, args.design, args.top, params, kept, args.full,
                               os.path.join(args.out, f"{build}.json"),
                               os.path.join(args.out, f"{build}.log"))
            for build, params in builds.items()
        }
        for run in runs.values():
            run.result()

    failures = 0
    report = []
    for build in builds:
        json_path = os.path.join(args.out, f"{build}.json")
        for instance, module, port, unread in unread_bits(json_path, kept):
            left = set(unread)
            for waiver in waivers:
                if (waiver["module"] == module and waiver["port"] == port
                        and build in waiver["builds"]):
                    waiver["used"] |= left & waiver["bits"]
                    left -= waiver["bits"]
            status = "unwaived" if left else "waived"
            report.append(f"{build} {instance} {port} [{format_bits(unread)}] {status}")
            if left:
                failures += 1
                print(f"{build}: {instance} ({module}) input {port} "
                      f"bits [{format_bits(left)}] are read by no logic and have no waiver")

    for waiver in waivers:
        if waiver["check"] not in checks or not set(waiver["builds"]) & set(builds):
            continue
        stale = waiver["bits"] - waiver["used"]
        if stale:
            failures += 1
            print(f"{args.waivers}:{waiver['line']}: bits [{format_bits(stale)}] of "
                  f"{waiver['module']}.{waiver['port']} are read in every instance of "
                  f"{','.join(waiver['builds'])}")

    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
