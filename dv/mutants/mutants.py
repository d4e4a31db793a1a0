#!/usr/bin/env python3
"""Draws one-line RTL mutants and runs them against the unit tests.

draw: picks lines with shuf on a fixed random source, half in control logic,
and appends them to the table with a comment line that holds the draw's
options. --since limits the pick to lines added since a revision. Rows already
in the table are never redrawn, and a generate condition whose block only stops
elaboration is never drawn.
run: applies each mutant of a unit marked for CI to a copy of the tree and runs
the unit's test there. A failing simulation kills the mutant. A build error, a
missing line or a wall-clock time-out is not a kill.
apply: writes one row's mutated copy of the tree to a folder.
equiv: runs the proofs of every row marked equivalent against its mutated copy
under build/mutants_equiv/: an eqy run for each <id>*.eqy in
dv/mutants/equiv/<id> (one a build), and a SymbiYosys miter (<id>.sby, one
task a build and level) that reads the mutated file with its module renamed to
<module>_mutant. --build limits the runs to the eqy files and sby tasks whose
build name (the file name or task after the row id) matches a pattern, and
--timeout stops a run that is still open after its budget and reports the row
undecided. A proof that fails, is undecided or cannot run fails the command.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ROOT / "dv/mutants/units.tsv"
EQY_JOBS = 4
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status", "reason"]

CONTROL_WORDS = re.compile(
    r"\b\w*(state|valid|ready|count|credit|last|first|enable|busy|full|empty|"
    r"armed|bank|slot|job|ptr|pointer|head|tail|drop|start|close|free|pending|"
    r"phase|cycle|beat|level|lane|push|pop|stall|hold|done|err|skip|rst_n|reset)\w*\b"
)

# fixed operator list, tried in order from a per-row offset
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" >> ", " << "),
    ("!", ""),
    ("~", ""),
]

SKIP_LINE = re.compile(
    r"^\s*(//|`|import|module|endmodule|package|localparam|parameter|typedef|"
    r"input|output|inout|logic|wire|reg|bit|int|genvar|function|endfunction|for\b|"
    r"assert|assume|cover|property|\$)"
)

ELABORATION_MESSAGE = re.compile(r"^\s*\$(error|fatal|warning|info)\b")


def read_rows(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def read_draws(path):
    if not path.exists():
        return []
    return [line for line in path.read_text().splitlines() if line.startswith("# draw ")]


def write_rows(path, rows, draws=None):
    header = [
        "# deliberate test bugs: one-line RTL mutants, applied only to copies of the tree",
        "# status: ci (runs in make mutants), pending (its unit's tests do not pass yet),",
        "# waived (reason given), equivalent (proved, see dv/mutants/equiv), open (survives,",
        "# not yet resolved, listed in the known issues), gone (line gone or no longer builds)",
        *(read_draws(path) if draws is None else draws),
        "\t".join(COLUMNS),
    ]
    body = ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    path.write_text("\n".join(header + body) + "\n")


def read_units():
    units = []
    for line in UNITS.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        name, pattern, test, in_ci = line.split("\t")
        units.append((name, re.compile(pattern), test, in_ci == "yes"))
    return units


def unit_of(path, units):
    for name, pattern, test, in_ci in units:
        if pattern.search(path.name):
            return name, test, in_ci
    return None


def operator_for(text, offset):
    code = text.split("//")[0]
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(offset + step) % len(OPERATORS)]
        if old == "!" and not re.search(r"!(?!=)", code):
            continue
        if old in code:
            if old == "!":
                index = re.search(r"!(?!=)", code).start()
            else:
                index = code.index(old)
            return text[:index] + new + text[index + len(old):]
    return None


def elaboration_check(source, number):
    # a generate condition whose block only stops elaboration holds no logic
    for text in source[number:]:
        if text.strip():
            return bool(ELABORATION_MESSAGE.match(text))
    return False


def added_lines(since):
    result = subprocess.run(
        ["git", "diff", "--unified=0", since, "--", "rtl"],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    added = set()
    file = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and file:
            span = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            first, count = int(span.group(1)), int(span.group(2) or "1")
            added.update(f"{file}:{number}" for number in range(first, first + count))
    return added


def candidates(units, since=None):
    only = added_lines(since) if since else None
    lines = {"control": [], "datapath": []}
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT)
        if path.name.endswith(("_chk.sv", "_bind.sv")) or "models" in path.parts:
            continue
        if path.name in ("anp_pkg.sv", "anp_top.sv"):
            continue
        if unit_of(path, units) is None:
            continue
        source = path.read_text().splitlines()
        for number, text in enumerate(source, start=1):
            if SKIP_LINE.match(text) or not text.strip():
                continue
            if elaboration_check(source, number):
                continue
            if operator_for(text, 0) is None:
                continue
            if only is not None and f"{relative}:{number}" not in only:
                continue
            kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "datapath"
            lines[kind].append(f"{relative}:{number}")
    return lines


def shuf(items, count, seed):
    source = ROOT / "build/mutants/random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"arnprior-{seed}\n" * 200000).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def draw(args):
    units = [unit for unit in read_units() if not args.unit or unit[0] == args.unit]
    if not units:
        print(f"{args.unit}: no such unit in {UNITS.relative_to(ROOT)}", file=sys.stderr)
        return 1
    rows = read_rows(TABLE)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(units, args.since)
    half = args.count // 2
    picks = []
    for kind, count in (("control", args.count - half), ("datapath", half)):
        items = [item for item in pool[kind] if tuple(item.split(":")) not in taken]
        picks += [(kind, item) for item in shuf(items, count, args.seed)]
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    picks_first = f"m{next_id:02d}"
    for kind, item in picks:
        file, number = item.split(":")
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        mutated = operator_for(text, next_id)
        name, test, in_ci = unit_of(pathlib.Path(file), units)
        rows.append(
            {
                "id": f"m{next_id:02d}",
                "unit": name,
                "kind": kind,
                "file": file,
                "line": number,
                "old": text.strip(),
                "new": mutated.strip(),
                "test": test,
                "status": "ci" if in_ci else "pending",
                "reason": "",
            }
        )
        next_id += 1
    if picks:
        options = f"--count {args.count} --seed {args.seed}"
        if args.since:
            options = f"--since {args.since} " + options
        if args.unit:
            options = f"--unit {args.unit} " + options
        last = rows[-1]["id"]
        span = f"{picks_first} to {last}" if picks_first != last else last
        draws = read_draws(TABLE) + [f"# draw {span}: {options}"]
    else:
        draws = None
    write_rows(TABLE, rows, draws)
    print(f"{len(picks)} rows added to {TABLE.relative_to(ROOT)}")


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines()
    number = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if number < len(lines) and lines[number].strip() == row["old"]:
        index = number
    elif len(matches) == 1:
        index = matches[0]
    else:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")
    return True


def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    ignore = shutil.ignore_patterns("build", "build_*", ".git", "__pycache__")
    shutil.copytree(ROOT, tree, ignore=ignore)


def run_one(row, timeout):
    tree = ROOT / "build/mutants" / row["id"] / "tree"
    copy_tree(tree)
    if not apply(row, tree):
        return row, "gone", "line not found"
    tests = row["test"].split("+")
    for test in tests:
        build = subprocess.run(
            ["make", "-s", f"build-{test}"], cwd=tree, capture_output=True, text=True
        )
        if build.returncode != 0:
            return row, "no kill", f"{test} does not build"
    for test in tests:
        try:
            subprocess.run(
                ["make", "-s", f"run-{test}"],
                cwd=tree,
                capture_output=True,
                text=True,
                timeout=timeout,
            )
        except subprocess.TimeoutExpired:
            return row, "no kill", f"{test} wall-clock time-out"
        verdict = subprocess.run(
            [sys.executable, "dv/summarize.py", "--build", "build/test", test],
            cwd=tree,
            capture_output=True,
            text=True,
        )
        if verdict.returncode != 0:
            shutil.rmtree(tree, ignore_errors=True)
            return row, "killed", f"by {test}"
    return row, "survived", ""


def run(args):
    rows = [row for row in read_rows(TABLE) if row["status"] in args.status]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    killed = not_killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, row, args.timeout) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome, why = job.result()
            print(f"{row['id']}  {row['unit']:<13} {outcome:<9} {why}".rstrip(), flush=True)
            if outcome == "killed":
                killed += 1
            else:
                not_killed += 1
    print(f"mutants: {killed} killed, {not_killed} not killed")
    return 0 if not_killed == 0 and rows else 1


def apply_copy(args):
    rows = {row["id"]: row for row in read_rows(TABLE)}
    if args.id not in rows:
        print(f"{args.id}: no such row", file=sys.stderr)
        return 1
    tree = pathlib.Path(args.dir).resolve()
    copy_tree(tree)
    if not apply(rows[args.id], tree):
        print(f"{args.id}: line not found", file=sys.stderr)
        return 1
    print(f"{args.id} applied to {tree}")
    return 0


def write_renamed(row, folder):
    source = folder / "tree" / row["file"]
    module = source.stem
    text = source.read_text()
    renamed, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", text, flags=re.M)
    if count != 1:
        return False
    (folder / "mutant").mkdir(parents=True, exist_ok=True)
    (folder / "mutant" / f"{module}_mutant.sv").write_text(renamed)
    return True


def sby_tasks(config):
    tasks = []
    section = None
    for text in config.read_text().splitlines():
        heading = re.match(r"^\[(\w+)\]", text)
        if heading:
            section = heading.group(1)
        elif section == "tasks" and text.strip() and not text.lstrip().startswith("#"):
            tasks.append(text.split()[0])
    return tasks


def build_name(stem, row_id):
    return stem[len(row_id) + 1:] if stem.startswith(row_id + "_") else "default"


def descendants(pid):
    children = {}
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def stop_tree(pid):
    # the provers start their engines in process groups of their own, so every
    # descendant is signalled by its id
    targets = [pid, *descendants(pid)]
    for signal_number in (signal.SIGTERM, signal.SIGKILL):
        for target in targets:
            try:
                os.kill(target, signal_number)
            except ProcessLookupError:
                pass
        time.sleep(5)


def prove_one(row, build=None, timeout=None):
    base = ROOT / "dv/mutants/equiv" / row["id"]
    eqy_configs = sorted(base.glob(f"{row['id']}*.eqy"))
    sby_config = base / f"{row['id']}.sby"
    if not eqy_configs and not sby_config.exists():
        return row, "no proof", f"{base.relative_to(ROOT)}/{row['id']}.eqy or .sby missing", 0.0
    tasks = sby_tasks(sby_config) if sby_config.exists() else []
    if build:
        eqy_configs = [
            config for config in eqy_configs
            if re.search(build, build_name(config.stem, row["id"]))
        ]
        tasks = [task for task in tasks if re.search(build, task)]
        if not tasks:
            sby_config = base / "none"
        if not eqy_configs and not tasks:
            return row, "no proof", f"no build matches {build}", 0.0
    folder = ROOT / "build/mutants_equiv" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    copy_tree(folder / "tree")
    if not apply(row, folder / "tree"):
        return row, "no proof", "line not found", 0.0
    for old in [*folder.glob("work*"), *folder.glob("*.log")]:
        if old.is_dir():
            shutil.rmtree(old)
        else:
            old.unlink()

    # one eqy run per build that has its own configuration, one sby run for all tasks
    runs = []
    for config in eqy_configs:
        work = folder / f"work_{config.stem}"
        command = ["eqy", "-j", str(EQY_JOBS), "-f", "-d", str(work.relative_to(ROOT)),
                   str(config.relative_to(ROOT))]
        runs.append((command, folder / f"{config.stem}.log", [work]))
    if sby_config.exists():
        if not write_renamed(row, folder):
            return row, "no proof", "module of the mutated file not found", 0.0
        command = ["sby", "-f", "--prefix", str((folder / "work").relative_to(ROOT)),
                   str(sby_config.relative_to(ROOT))]
        if build:
            command += tasks
        runs.append((command, folder / "sby.log", None))

    def prove(command, log_path):
        with open(log_path, "w") as log:
            try:
                process = subprocess.Popen(
                    command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
                )
            except FileNotFoundError:
                print(f"{command[0]} not found", file=log)
                return None
            try:
                return process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                stop_tree(process.pid)
                process.wait()
                print(f"stopped after the budget of {timeout} s", file=log)
                return "budget"

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(runs)) as pool:
        codes = list(pool.map(lambda run: prove(run[0], run[1]), runs))
    seconds = time.monotonic() - start

    # every sby task leaves its own work_<task>, an sby file without tasks work
    taken = {path for _, _, works in runs if works for path in works}
    failed = []
    for (command, log_path, works), code in zip(runs, codes):
        if works is None:
            works = [path for path in folder.glob("work_*") if path not in taken]
            works = works or [folder / "work"]
        if code != 0 or not all((path / "PASS").exists() for path in works):
            failed.append(str(log_path.relative_to(ROOT)))
    if not failed:
        return row, "proved", "", seconds
    if "budget" in codes:
        return row, "undecided", "budget spent, see " + ", ".join(failed), seconds
    return row, "not proved", "see " + ", ".join(failed), seconds


def equiv(args):
    rows = [row for row in read_rows(TABLE) if row["status"] == "equivalent"]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    proved = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(prove_one, row, args.build, args.timeout) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome, why, seconds = job.result()
            print(f"{row['id']}  {row['unit']:<13} {outcome:<10} {seconds:6.0f} s  {why}".rstrip(), flush=True)
            proved += outcome == "proved"
    print(f"equivalence: {proved} proved, {len(rows) - proved} not proved")
    return 0 if proved == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--unit", help="draw only lines of this unit")
    draw_parser.add_argument("--since", help="draw only lines added since this revision")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--status", nargs="+", default=["ci"])
    run_parser.add_argument("--id", nargs="+", help="run only these rows")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("id")
    apply_parser.add_argument("dir")
    equiv_parser = commands.add_parser("equiv")
    equiv_parser.add_argument("id", nargs="*")
    equiv_parser.add_argument("--jobs", type=int, default=2)
    equiv_parser.add_argument("--build", help="run only the builds whose name matches this pattern")
    equiv_parser.add_argument("--timeout", type=int, help="wall-clock budget of each run in seconds")
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.command == "equiv":
        return equiv(args)
    if args.command == "apply":
        return apply_copy(args)
    if args.command == "draw":
        return draw(args) or 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
