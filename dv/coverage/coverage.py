#!/usr/bin/env python3
"""Line, branch and functional coverage of the RTL from Verilator runs of the declared tests."""

import argparse
import collections
import itertools
import os
import pathlib
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from summarize import read_known_failing  # noqa: E402

TARGET = 90.0
TOP_BENCH = 'tb_top'
COVER_SOURCES = ['dv/coverage/anp_top_cov.sv', 'dv/coverage/anp_top_cov_bind.sv']
COVER_FILE = 'dv/coverage/anp_top_cov.sv'
BRANCH_ARMS = {'if', 'elsif', 'else', 'case'}
CONDITION_ARMS = {'cond_then', 'cond_else'}
BUILD_TIMEOUT = 1800
# a run is limited by its own processor time, so that a loaded machine does not fail it;
# the wall-clock limit only stops a run that waits on nothing
RUN_CPU_LIMIT = 900
RUN_TIMEOUT = 4 * RUN_CPU_LIMIT
# builds skip c++ optimization because compiling the testbench coroutines takes far longer
# than the runs, but the saturation tests stream 16.7 and 1.7 million beats and are built optimized
FAST_COMPILE = ['-MAKEFLAGS', 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0']
LONG_TESTS = {'back_out_pack_saturate', 'back_out_pack_l8_saturate'}
L8_OPTION_REASON = ('it needs a coverage build of the 8-layer top of its own, about 5 CPU '
                    'minutes of compiling each, for lines that other builds count. The 8-layer '
                    'lines are counted by the LAYERS_MAX=8 and the 1024-QAM 8-layer builds, and '
                    'the lines of its option by the 4-layer build of that option')
REVIEW_LATENCY_REASON = ('it is listed in dv/known_failing.txt, because one of its vectors exceeds '
                         'the latency target. Its beats match the model, and the same units and '
                         'job changes are counted by the other top-level cases')
# tests that the simulator runs but the coverage run leaves out, with the reason
SKIPPED = {
    'top_stat_clip_saturation':
        'its 1.09 million cycles ran past the 15-minute run limit in the unoptimized coverage '
        'build of the top. The statistics saturation it reaches is counted by '
        'back_out_pack_saturate',
    'top_l8_basic_one_lane': L8_OPTION_REASON,
    'top_l8_basic_hard': L8_OPTION_REASON,
    'top_l8_basic_no_qam256': L8_OPTION_REASON,
    'top_l8_basic_llr_w4': L8_OPTION_REASON,
    'top_l8_basic_kmax4': L8_OPTION_REASON,
    'top_prior_zero_equal':
        'it is listed in dv/known_failing.txt, because its expected beats are those of the jobs '
        'without priors. top_prior_zero runs the same kind of jobs against the model',
    'top_review_k32_to_k16': REVIEW_LATENCY_REASON,
    'top_review_prior_one_re_k32_to_k16': REVIEW_LATENCY_REASON,
    'top_l8_full_rate_k4_one_lane': L8_OPTION_REASON,
    'top_l8_rate_k2_one_lane': L8_OPTION_REASON,
}
# unit tests that the merge may leave out, with the reason, beside dv/known_failing.txt;
# any other unit test that does not pass in Verilator fails the target
UNSUPPORTED = ('Verilator refuses a construct of its checker (doc/known_issues.rst, simulation '
               'forms of the reorder and configuration proofs)')
LEFT_OUT = {
    'formal_sim_reorder': UNSUPPORTED,
    'formal_sim_reorder_small': UNSUPPORTED,
    'formal_sim_config': UNSUPPORTED,
}
KNOWN_FAILING = pathlib.Path('dv/known_failing.txt')
VERILATOR_FLAGS = ['--binary', '--timing', '--assert', '--coverage-line', '--coverage-user',
                   '-Wno-fatal', '-Wno-lint', '-Wno-style']


class Test:

    def __init__(self, name, fields):
        self.name = name
        self.file_list = fields.get('f', '')
        self.top = fields.get('top', '')
        self.seed = fields.get('seed', '')
        self.params = fields.get('params', '').split()
        self.plusargs = fields.get('plusargs', '').split()
        self.gen = fields.get('gen', '')
        self.passed = False
        self.verdict = 'not run'
        self.data = None
        self.seconds = 0.0

    @property
    def top_level(self):
        return self.top == TOP_BENCH


class Config:

    def __init__(self, file_list, top, params):
        self.file_list = file_list
        self.top = top
        self.params = params
        self.tests = []
        self.built = False
        self.verdict = 'not built'
        self.seconds = 0.0
        stem = pathlib.Path(file_list).stem
        name = stem if stem == top else f'{stem}.{top}'
        if params:
            name += '.' + '.'.join(param.replace('=', '') for param in params)
        self.name = name

    @property
    def top_level(self):
        return self.top == TOP_BENCH

    @property
    def optimized(self):
        return any(test.name in LONG_TESTS for test in self.tests)


def read_tests(path):
    fields = collections.defaultdict(dict)
    order = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        key, _, value = line.partition(' ')
        name, _, field = key.rpartition('.')
        if name not in fields:
            order.append(name)
        fields[name][field] = value.strip()
    return [Test(name, fields[name]) for name in order]


def group_configs(tests):
    configs = {}
    for test in tests:
        key = (test.file_list, test.top, tuple(test.params))
        if key not in configs:
            configs[key] = Config(test.file_list, test.top, test.params)
        configs[key].tests.append(test)
    return list(configs.values())


def tail(path, count=12):
    try:
        lines = path.read_text(errors='replace').splitlines()
    except OSError:
        return ''
    return '\n'.join(lines[-count:])


def first_error(path):
    try:
        lines = path.read_text(errors='replace').splitlines()
    except OSError:
        return 'no log'
    for line in lines:
        if re.search(r'%Error|%Fatal|error:|TEST FAILED', line):
            return line.strip()[:200]
    return lines[-1].strip()[:200] if lines else 'empty log'


def build(config, out, threads):
    folder = out / 'build' / config.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    command = ['verilator', *VERILATOR_FLAGS, '-j', str(threads), '--top-module', config.top,
               '-Mdir', str(folder / 'obj'), '-o', 'sim', '-f', config.file_list]
    command += ['-G' + param for param in config.params]
    if not config.optimized:
        command += FAST_COMPILE
    if config.top_level:
        command += COVER_SOURCES
    log = folder / 'build.log'
    start = time.monotonic()
    with open(log, 'w') as handle:
        handle.write(' '.join(command) + '\n')
        handle.flush()
        try:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=BUILD_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            status = 'timeout'
    config.seconds = time.monotonic() - start
    config.binary = folder / 'obj' / 'sim'
    if status == 0 and config.binary.exists():
        config.built = True
        config.verdict = 'built'
        # objects dropped, binary kept
        for item in (folder / 'obj').iterdir():
            if item != config.binary:
                if item.is_dir():
                    shutil.rmtree(item, ignore_errors=True)
                else:
                    item.unlink()
    else:
        config.verdict = f'build failed ({status}): {first_error(log)}'


def run(test, config, out):
    folder = out / 'run' / test.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    log = folder / 'log'
    data = folder / 'coverage.dat'
    start = time.monotonic()
    with open(log, 'w') as handle:
        if test.gen:
            handle.write(f'gen: {test.gen}\n')
            handle.flush()
            environment = dict(os.environ, TEST_DIR=str(folder))
            status = subprocess.run(['bash', '-c', test.gen], stdout=handle,
                                    stderr=subprocess.STDOUT, env=environment).returncode
            if status != 0:
                test.verdict = f'gen step failed ({status})'
                return
        command = ['prlimit', f'--cpu={RUN_CPU_LIMIT}', '--', str(config.binary),
                   f'+test_dir={folder}', *test.plusargs,
                   f'+verilator+seed+{test.seed}', f'+verilator+coverage+file+{data}']
        handle.write(' '.join(command) + '\n')
        handle.flush()
        try:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=RUN_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            status = 'timeout'
    test.seconds = time.monotonic() - start
    lines = [line.strip() for line in log.read_text(errors='replace').splitlines()]
    if status in (-9, 128 + 9):
        test.verdict = f'processor time limit of {RUN_CPU_LIMIT} s reached'
    elif status != 0:
        test.verdict = f'exit {status}: {first_error(log)}'
    elif 'TEST PASSED' not in lines:
        test.verdict = f'no TEST PASSED line: {first_error(log)}'
    elif not data.exists():
        test.verdict = 'no coverage.dat written'
    else:
        test.passed = True
        test.verdict = 'passed'
        test.data = data


def simulate(configs, out, jobs):
    work = queue.PriorityQueue()
    order = itertools.count()

    # compiler processes are limited to the job count, because the top-level
    # builds of the 8-layer build and the register testbench each take several
    # GB a process and ran the machine out of memory side by side
    slots = threading.Condition()
    free_slots = [jobs]

    def weight(config):
        if config.top_level:
            return max(1, jobs // 2)
        return min(jobs, 2) if config.top.startswith('tb_regs') else 1

    # runs go ahead of builds, and the top-level and register testbench builds ahead of the
    # short unit builds, so that their long compiles start early
    configs = sorted(configs, key=lambda config: (not config.optimized, not config.top_level,
                                                  -weight(config), config.name))

    def built(config):
        need = weight(config)
        with slots:
            slots.wait_for(lambda: free_slots[0] >= need)
            free_slots[0] -= need
        try:
            build(config, out, max(1, jobs // 2) if config.top_level else 1)
        finally:
            with slots:
                free_slots[0] += need
                slots.notify_all()
        print(f'build {config.name}: {config.verdict} ({config.seconds:.0f} s)', flush=True)
        if not config.built:
            for test in config.tests:
                test.verdict = 'not run, ' + config.verdict
            return
        for test in config.tests:
            work.put((0, next(order), lambda test=test: ran(test, config)))

    def ran(test, config):
        run(test, config, out)
        state = 'PASS' if test.passed else 'FAIL'
        print(f'run {state} {test.name} ({test.seconds:.1f} s)', flush=True)

    def worker():
        while True:
            _, _, task = work.get()
            if task is None:
                work.task_done()
                return
            try:
                task()
            except Exception as error:
                print(f'error: {error!r}', flush=True)
            finally:
                work.task_done()

    for config in configs:
        work.put((1, next(order), lambda config=config: built(config)))
    workers = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    work.join()
    for _ in workers:
        work.put((2, next(order), None))
    for thread in workers:
        thread.join()


def parse_point(line):
    match = re.match(r"C '(.*)' (\d+)\s*$", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split('\x01')[1:]:
        key, _, value = item.partition('\x02')
        fields[key] = value
    fields['count'] = int(match.group(2))
    return fields


def span(text, line):
    lines = set()
    for part in (text or '').split(','):
        if not part:
            continue
        first, _, last = part.partition('-')
        lines.update(range(int(first), int(last or first) + 1))
    lines.add(line)
    return lines


def in_scope(path):
    return (path.startswith('rtl/') and path.endswith('.sv') and
            not path.endswith(('_chk.sv', '_bind.sv', '/anp_chk_reset.sv')) and
            not path.startswith('rtl/common/models/'))


def relative(path, root):
    try:
        return os.path.relpath(path, root) if os.path.isabs(path) else os.path.normpath(path)
    except ValueError:
        return path


def read_exclusions(path):
    exclusions = []
    problems = []
    if not path.exists():
        return exclusions, [f'{path} is missing']
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith('#'):
            continue
        match = re.match(r'(\S+):(\d+)(?:-(\d+))?\s+(.*\S)?\s*$', text)
        if not match or not match.group(4):
            problems.append(f'{path}:{number}: expected FILE:LINE[-LINE] REASON')
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append({'file': match.group(1), 'first': first, 'last': last,
                           'reason': match.group(4), 'lines': 0, 'branches': 0, 'hit': 0})
    return exclusions, problems


def excluded_by(exclusions, path, line):
    for exclusion in exclusions:
        if exclusion['file'] == path and exclusion['first'] <= line <= exclusion['last']:
            return exclusion
    return None


def analyse(merged, root, exclusions):
    # one point per source location, hit when any instance in any build hit it
    line_points = collections.defaultdict(int)
    branch_points = collections.defaultdict(int)
    condition_points = collections.defaultdict(int)
    line_owner = collections.defaultdict(lambda: collections.defaultdict(int))
    covers = collections.defaultdict(int)
    unit_covers = collections.defaultdict(int)
    for text in merged.read_text(errors='replace').splitlines():
        point = parse_point(text)
        if point is None:
            continue
        path = relative(point.get('f', ''), root)
        line = int(point.get('l', 0))
        kind = point.get('t', '')
        comment = point.get('o', '')
        count = point['count']
        if kind == 'user':
            if path == COVER_FILE:
                covers[comment] += count
            elif path.startswith('rtl/'):
                unit_covers[f'{path}:{comment}'] += count
            continue
        if not in_scope(path):
            continue
        key = (path, line, point.get('n', ''), comment)
        if comment in BRANCH_ARMS:
            branch_points[key] += count
        elif comment in CONDITION_ARMS:
            condition_points[key] += count
        line_points[key] += count
        for number in span(point.get('S'), line):
            line_owner[path][number] = max(line_owner[path][number], count)

    files = collections.defaultdict(lambda: {
        'lines': [0, 0], 'branches': [0, 0], 'conditions': [0, 0],
        'line_miss': [], 'branch_miss': [], 'excluded_lines': 0, 'excluded_branches': 0})
    for path, owners in line_owner.items():
        entry = files[path]
        for number, count in sorted(owners.items()):
            exclusion = excluded_by(exclusions, path, number)
            if exclusion:
                exclusion['lines'] += 1
                exclusion['hit'] += count > 0
                entry['excluded_lines'] += 1
                continue
            entry['lines'][1] += 1
            if count:
                entry['lines'][0] += 1
            else:
                entry['line_miss'].append(number)
    for (path, line, column, comment), count in sorted(branch_points.items()):
        entry = files[path]
        exclusion = excluded_by(exclusions, path, line)
        if exclusion:
            exclusion['branches'] += 1
            exclusion['hit'] += count > 0
            entry['excluded_branches'] += 1
            continue
        entry['branches'][1] += 1
        if count:
            entry['branches'][0] += 1
        else:
            entry['branch_miss'].append(f'{line} {comment}')
    for (path, line, column, comment), count in condition_points.items():
        if excluded_by(exclusions, path, line):
            continue
        files[path]['conditions'][1] += 1
        files[path]['conditions'][0] += count > 0
    return files, covers, unit_covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    parts = []
    for number in numbers:
        if parts and number == parts[-1][1] + 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ', '.join(str(a) if a == b else f'{a}-{b}' for a, b in parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--tests', type=pathlib.Path, default=pathlib.Path('build/coverage/tests.txt'))
    parser.add_argument('--out', type=pathlib.Path, default=pathlib.Path('build/coverage'))
    parser.add_argument('--exclusions', type=pathlib.Path,
                        default=pathlib.Path('dv/coverage/exclusions.txt'))
    parser.add_argument('--jobs', type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument('--only', nargs='*', help='run only these tests')
    parser.add_argument('--report-only', action='store_true',
                        help='merge and report the coverage files of the last run')
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    report = []

    def say(text=''):
        print(text)
        report.append(text)

    if not args.tests.exists():
        print(f'coverage: {args.tests} is missing, run make coverage', file=sys.stderr)
        return 1
    tests = read_tests(args.tests)
    if args.only:
        tests = [test for test in tests if test.name in args.only]
    skipped = [test for test in tests if test.name in SKIPPED]
    tests = [test for test in tests if test.name not in SKIPPED]
    if not tests:
        problems.append('no tests declared')
    configs = group_configs(tests)

    # simulate
    start = time.monotonic()
    if args.report_only:
        for test in tests:
            data = out / 'run' / test.name / 'coverage.dat'
            log = out / 'run' / test.name / 'log'
            lines = log.read_text(errors='replace').splitlines() if log.exists() else []
            test.passed = data.exists() and 'TEST PASSED' in [line.strip() for line in lines]
            test.verdict = 'passed' if test.passed else first_error(log)
            test.data = data if test.passed else None
        for config in configs:
            config.built = all(test.passed for test in config.tests)
    else:
        simulate(configs, out, max(1, args.jobs))
    elapsed = time.monotonic() - start

    # verdicts
    failed = [test for test in tests if not test.passed and test.top_level]
    left_out = [test for test in tests if not test.passed and not test.top_level]
    say(f'{len(configs)} builds, {len(tests)} tests, {elapsed / 60:.1f} minutes')
    say('top-level builds: ' + ', '.join(config.name for config in configs if config.top_level))
    for test in failed:
        say(f'FAIL {test.name}: {test.verdict}')
    if skipped:
        say('')
        say('Tests not run in the coverage build:')
        for test in skipped:
            say(f'  {test.name}: {SKIPPED[test.name]}')
    if left_out:
        say('')
        say('Unit tests left out of the merge (they do not pass in Verilator):')
        for test in left_out:
            say(f'  {test.name}: {test.verdict}')
    allowed = {**LEFT_OUT, **read_known_failing(KNOWN_FAILING)}
    for test in left_out:
        if test.name not in allowed:
            problems.append(f'unit test {test.name} did not pass in Verilator and has no reason '
                            f'to be left out: {test.verdict}')

    # merge and annotate
    data = [str(test.data) for test in tests if test.data]
    merged = out / 'merged.dat'
    if merged.exists():
        merged.unlink()
    if not data:
        problems.append('no coverage data to merge')
    else:
        status = subprocess.run(['verilator_coverage', '--write', str(merged), *data],
                                capture_output=True, text=True)
        if status.returncode != 0 or not merged.exists():
            problems.append(f'verilator_coverage --write failed: {status.stderr.strip()[:300]}')
        annotated = out / 'annotated'
        shutil.rmtree(annotated, ignore_errors=True)
        status = subprocess.run(['verilator_coverage', '--annotate', str(annotated),
                                 '--annotate-min', '1', str(merged)], capture_output=True, text=True)
        if status.returncode != 0:
            problems.append(f'verilator_coverage --annotate failed: {status.stderr.strip()[:300]}')

    exclusions, exclusion_problems = read_exclusions(args.exclusions)
    problems += exclusion_problems
    files, covers, unit_covers = ({}, {}, {})
    if merged.exists():
        files, covers, unit_covers = analyse(merged, root, exclusions)
    if not files:
        problems.append('no RTL coverage points found')

    # per-file table
    say('')
    say(f'{"file":42} {"lines":>16} {"branches":>16} {"?: arms":>10} {"excluded":>9}')
    totals = {'lines': [0, 0], 'branches': [0, 0], 'conditions': [0, 0]}
    excluded_lines = excluded_branches = 0
    for path in sorted(files):
        entry = files[path]
        for name in totals:
            totals[name][0] += entry[name][0]
            totals[name][1] += entry[name][1]
        excluded_lines += entry['excluded_lines']
        excluded_branches += entry['excluded_branches']
        lines = f'{percent(*entry["lines"]):5.1f}% {entry["lines"][0]:4}/{entry["lines"][1]:<4}'
        branches = (f'{percent(*entry["branches"]):5.1f}% '
                    f'{entry["branches"][0]:4}/{entry["branches"][1]:<4}')
        conditions = f'{entry["conditions"][0]}/{entry["conditions"][1]}'
        excluded = f'{entry["excluded_lines"]}/{entry["excluded_branches"]}'
        say(f'{path:42} {lines:>16} {branches:>16} {conditions:>10} {excluded:>9}')
    line_hit, line_total = totals['lines']
    branch_hit, branch_total = totals['branches']
    condition_hit, condition_total = totals['conditions']
    say(f'{"total":42} {percent(line_hit, line_total):5.1f}% {line_hit:4}/{line_total:<4} '
        f'{percent(branch_hit, branch_total):5.1f}% {branch_hit:4}/{branch_total:<4} '
        f'{condition_hit:>5}/{condition_total:<4} {excluded_lines:>4}/{excluded_branches}')

    # uncovered lines and arms, worst files first
    detail = ['', 'Uncovered lines and branch arms:']
    for path in sorted(files, key=lambda path: -(len(files[path]['line_miss']) +
                                                 len(files[path]['branch_miss']))):
        entry = files[path]
        if not entry['line_miss'] and not entry['branch_miss']:
            continue
        detail.append(f'  {path}')
        if entry['line_miss']:
            detail.append(f'    lines: {ranges(entry["line_miss"])}')
        if entry['branch_miss']:
            detail.append(f'    arms: {", ".join(entry["branch_miss"])}')

    # exclusions
    detail += ['', 'Exclusions (excluded lines/arms, of which hit):']
    for exclusion in exclusions:
        where = f'{exclusion["file"]}:{exclusion["first"]}'
        if exclusion['last'] != exclusion['first']:
            where += f'-{exclusion["last"]}'
        detail.append(f'  {where} ({exclusion["lines"]}/{exclusion["branches"]}, '
                      f'{exclusion["hit"]} hit): {exclusion["reason"]}')
        if not exclusion['lines'] and not exclusion['branches']:
            detail.append('    matches no coverage point')

    # functional covers
    missed = sorted(name for name, count in covers.items() if not count)
    detail += ['', f'Top-level cover points ({len(covers) - len(missed)} of {len(covers)} hit):']
    for name in sorted(covers):
        detail.append(f'  {"hit " if covers[name] else "MISS"} {covers[name]:9} {name}')
    detail += ['', 'Cover points of the unit checkers:']
    for name in sorted(unit_covers):
        detail.append(f'  {"hit " if unit_covers[name] else "MISS"} {unit_covers[name]:9} {name}')

    detail += ['', 'Runs:']
    for test in tests:
        detail.append(f'  {"PASS" if test.passed else "FAIL"} {test.name} '
                      f'({test.seconds:.1f} s): {test.verdict}')
    for line in detail:
        report.append(line)
    say('')
    say(f'top-level cover points: {len(covers) - len(missed)} of {len(covers)} hit'
        + (f', missed: {" ".join(missed)}' if missed else ''))
    if not covers:
        problems.append('no top-level cover points found')
    for problem in problems:
        say(f'ERROR: {problem}')
    say(f'coverage: lines {percent(line_hit, line_total):.1f}% ({line_hit}/{line_total}), '
        f'branches {percent(branch_hit, branch_total):.1f}% ({branch_hit}/{branch_total}), '
        f'target {TARGET:.0f}%')
    (out / 'report.txt').write_text('\n'.join(report) + '\n')
    print(f'report in {out / "report.txt"}, annotated sources in {out / "annotated"}')

    low = (percent(line_hit, line_total) < TARGET or percent(branch_hit, branch_total) < TARGET)
    return 1 if low or failed or problems or not line_total else 0


if __name__ == '__main__':
    sys.exit(main())
