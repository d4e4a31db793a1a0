#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'model'))
import anp_model  # noqa: E402
import gen_top  # noqa: E402

BUILD_KEYS = {'NUM_LANES': 'num_lanes', 'SOFT_OUTPUT': 'soft', 'QAM256': 'qam256', 'KMAX': 'kmax',
              'LLR_W': 'llr_w', 'GROUPS_PER_BANK': 'groups_per_bank', 'QAM1024': 'qam1024'}


def main():
    # gen_top always writes the default build, so the build is set in the model before it runs
    parser = argparse.ArgumentParser(description='top-level case files for one build')
    parser.add_argument('--build', action='append', default=[], metavar='NAME=VALUE',
                        help='build parameter as in the testbench')
    args, rest = parser.parse_known_args()
    for item in args.build:
        name, _, value = item.partition('=')
        if name not in BUILD_KEYS:
            parser.error('unknown build parameter %s' % name)
        anp_model.DEFAULT_BUILD[BUILD_KEYS[name]] = int(value)
    sys.argv = [sys.argv[0]] + rest
    return gen_top.main()


if __name__ == '__main__':
    sys.exit(main())
