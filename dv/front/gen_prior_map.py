#!/usr/bin/env python3
"""Stimulus and expected priors for the prior mapper testbench."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))
import anp_model as model  # noqa: E402

MOD_CODE_W = 3
PEN_W = 14
AXIS_BITS_MAX = 5
WM_W = 12
WM_EDGES = (0, 1, 2, 15, 16, 31, 32, 33, 127, 128, 129, 255, 256, 257, 2047, 2048, 4094, 4095)


class Packer:
    """Builds a packed SystemVerilog value, most significant field first."""

    def __init__(self):
        self.value = 0

    def add(self, value, width):
        self.value = (self.value << width) | (value & ((1 << width) - 1))

    def hex(self):
        return format(self.value, 'x')


def perm_width(layers_max):
    return 3 if layers_max > 4 else 2


def pick_wm(rng):
    roll = rng.random()
    if roll < 0.3:
        return rng.choice(WM_EDGES)
    if roll < 0.6:
        return rng.randint(128, 256)
    return rng.randint(0, (1 << WM_W) - 1)


def pick_clip(rng, llr_w):
    top = (1 << (llr_w - 1)) - 1
    roll = rng.random()
    if roll < 0.5:
        return top
    if roll < 0.6:
        return rng.choice((0, 1))
    return rng.randint(0, top)


def pick_codes(rng, slots, llr_w, clip, mode):
    low = -(1 << (llr_w - 1))
    high = (1 << (llr_w - 1)) - 1
    if mode == 'zero':
        return [0] * slots
    if mode == 'edge':
        return [rng.choice((low, high, clip, -clip, 0, 1, -1)) for _ in range(slots)]
    if mode == 'inside':
        return [rng.randint(-clip, clip) for _ in range(slots)]
    return [rng.randint(low, high) for _ in range(slots)]


def make_job(rng, args, index):
    size = args.layers_max
    mod_top = 4 if args.qam1024 else 3
    layers = 1 + index % size if index < 2 * size else rng.randint(1, size)
    if index < 2 * (mod_top + 1):
        modulation = [index % (mod_top + 1)] * layers
    else:
        modulation = [rng.randint(0, mod_top) for _ in range(layers)]
    perm = list(range(layers))
    rng.shuffle(perm)
    kind = rng.choices(('prior', 'plain', 'pad'), weights=(85, 8, 7))[0]
    cfg = model.make_cfg(layers=layers, modulation=modulation, llr_clip=pick_clip(rng, args.llr_w),
                         bit_order=index % 2 if index < 4 else rng.randint(0, 1),
                         qam1024=int(args.qam1024), layers_max=size, prior_en=int(kind != 'plain'))
    entry = model.zero_entry(size)
    entry['perm'] = model.padded(perm, size)
    entry['prior_wm'] = pick_wm(rng) if kind == 'prior' else 0
    return kind, cfg, entry


def write_re(stim, expected, args, kind, cfg, entry, codes, gap):
    size = args.layers_max
    qam1024 = int(args.qam1024)
    slots = model.out_bits(qam1024, size)
    axis_bits = AXIS_BITS_MAX if qam1024 else AXIS_BITS_MAX - 1
    layers = cfg['layers']

    pcode = model.clip_codes(codes, cfg) if kind == 'prior' else [0] * slots
    dprior = model.prior_map(pcode, entry, cfg)

    # ports as the rotation unit drives them, detection order, zero beyond the layer count
    det_perm = [0] * size
    det_mod = [0] * size
    if kind != 'pad':
        for j in range(layers):
            det_perm[j] = entry['perm'][layers - 1 - j]
            det_mod[j] = cfg['modulation'][det_perm[j]]

    code_word = Packer()
    for slot in reversed(range(slots)):
        code_word.add(pcode[slot], args.llr_w)
    perm_word = Packer()
    for j in reversed(range(size)):
        perm_word.add(det_perm[j], perm_width(size))
    mod_word = Packer()
    for j in reversed(range(size)):
        mod_word.add(det_mod[j], MOD_CODE_W)
    stim.write('%d %d %d %d %s %s %s\n' % (gap, layers, cfg['bit_order'], entry['prior_wm'],
                                             perm_word.hex(), mod_word.hex(), code_word.hex()))

    prior_word = Packer()
    for j in reversed(range(size)):
        for axis in (1, 0):
            for n in reversed(range(axis_bits)):
                neg, pen = dprior[j][axis][n]
                prior_word.add(neg, 1)
                prior_word.add(pen, PEN_W)
    for j in range(size):
        for axis in (0, 1):
            for n in range(axis_bits, AXIS_BITS_MAX):
                assert dprior[j][axis][n] == (0, 0)
    expected.write('%s\n' % prior_word.hex())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=200)
    parser.add_argument('--qam1024', action='store_true')
    parser.add_argument('--layers-max', type=int, default=4)
    parser.add_argument('--llr-w', type=int, default=8)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    slots = model.out_bits(int(args.qam1024), args.layers_max)
    count = 0
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, 'stim.txt'), 'w') as stim, \
            open(os.path.join(args.out, 'expected.txt'), 'w') as expected:
        for index in range(args.jobs):
            kind, cfg, entry = make_job(rng, args, index)
            for _ in range(rng.randint(1, 8)):
                mode = rng.choices(('full', 'inside', 'edge', 'zero'), weights=(50, 25, 20, 5))[0]
                codes = pick_codes(rng, slots, args.llr_w, cfg['llr_clip'], mode)
                gap = 0 if rng.random() < 0.8 else rng.randint(1, 4)
                write_re(stim, expected, args, kind, cfg, entry, codes, gap)
                count += 1
    with open(os.path.join(args.out, 'counts.txt'), 'w') as counts:
        counts.write('%d\n' % count)


if __name__ == '__main__':
    main()
