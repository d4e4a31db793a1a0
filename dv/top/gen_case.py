#!/usr/bin/env python3
import argparse
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'model'))
import anp_model  # noqa: E402
import gen_top  # noqa: E402

BUILD_KEYS = {'NUM_LANES': 'num_lanes', 'SOFT_OUTPUT': 'soft', 'QAM256': 'qam256', 'KMAX': 'kmax',
              'LLR_W': 'llr_w', 'GROUPS_PER_BANK': 'groups_per_bank', 'QAM1024': 'qam1024',
              'LAYERS_MAX': 'layers_max', 'PRIOR_INPUT': 'prior_input'}


def build_item(parser, item):
    name, _, value = item.partition('=')
    if name not in BUILD_KEYS:
        parser.error('unknown build parameter %s' % name)
    return BUILD_KEYS[name], int(value)


# the testbench of a build with longer groups pads each group of the file with zero beats
def widened(lines, case_beats, beats):
    if beats == case_beats:
        return list(lines)
    out = []
    index = 0
    for line in lines:
        if not line.startswith('C '):
            out.append(line)
            continue
        _, data, user, last = line.split()
        if index == case_beats - 1 and last == '1':
            out.append('C %s %s 0' % (data, user))
            out += ['C %08x %s %d' % (0, user, int(n == beats - case_beats - 1))
                    for n in range(beats - case_beats)]
            index = 0
        else:
            out.append(line)
            index = 0 if last == '1' else index + 1
    return out


def out_layout(build):
    slots = anp_model.out_bits(build['qam1024'], build['layers_max'])
    width = slots * build['llr_w'] + slots if build['soft'] else slots
    return slots, width


# and its m_out holds the same LLRs and hard bits at the slots of a wider beat
def widened_out(lines, build, other):
    slots, _ = out_layout(build)
    other_slots, other_width = out_layout(other)
    llr_w = build['llr_w'] if build['soft'] else 0
    out = []
    for line in lines:
        if not line.startswith('O '):
            out.append(line)
            continue
        _, data, user, last = line.split()
        data = int(data, 16)
        llrs = data & ((1 << (slots * llr_w)) - 1)
        hard = data >> (slots * llr_w)
        wide = llrs | hard << (other_slots * llr_w)
        out.append('O %0*x %s %s' % ((other_width + 3) // 4, wide, user, last))
    return out


def same_files(name, folder, other, seed):
    # both builds must give the same register reads and m_out beats for the same case
    with tempfile.TemporaryDirectory() as scratch:
        base = dict(anp_model.DEFAULT_BUILD)
        anp_model.DEFAULT_BUILD.update(other)
        try:
            gen_top.write_case(name, Path(scratch), seed)
        finally:
            anp_model.DEFAULT_BUILD.clear()
            anp_model.DEFAULT_BUILD.update(base)
        stim = (folder / (name + '.stim')).read_text().splitlines()[1:]
        other_stim = (Path(scratch) / (name + '.stim')).read_text().splitlines()[1:]
        case_beats = anp_model.beats_per_group(base['layers_max'])
        beats = anp_model.beats_per_group(other.get('layers_max', base['layers_max']))
        if widened(stim, case_beats, beats) != other_stim:
            print('%s: the stimulus differs in the other build' % name, file=sys.stderr)
            return False
        exp = (folder / (name + '.exp')).read_text().splitlines()
        other_exp = (Path(scratch) / (name + '.exp')).read_text().splitlines()
        if widened_out(exp, base, dict(base, **other)) != other_exp:
            print('%s: the expected beats differ in the other build' % name, file=sys.stderr)
            return False
    print('%s: same register reads and m_out beats with %s' % (name, other))
    return True


def main():
    # gen_top always writes the default build, so the build is set in the model before it runs
    parser = argparse.ArgumentParser(description='top-level case files for one build')
    parser.add_argument('--build', action='append', default=[], metavar='NAME=VALUE',
                        help='build parameter as in the testbench')
    parser.add_argument('--same-as', action='append', default=[], metavar='NAME=VALUE',
                        help='build parameter of a second build that must give the same files')
    parser.add_argument('--seed', type=int, default=1)
    args, rest = parser.parse_known_args()
    for item in args.build:
        key, value = build_item(parser, item)
        anp_model.DEFAULT_BUILD[key] = value
    other = dict(build_item(parser, item) for item in args.same_as)
    sys.argv = [sys.argv[0]] + rest + ['--seed', str(args.seed)]
    status = gen_top.main()
    if status or not other:
        return status
    folder = Path(rest[0])
    names = [line.split()[0] for line in (folder / 'cases.txt').read_text().splitlines()]
    for name in names:
        seed = args.seed * 1000003 + gen_top.zlib.crc32(name.encode())
        if not same_files(name, folder, other, seed):
            return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())
