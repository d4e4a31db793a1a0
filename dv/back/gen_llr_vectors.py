#!/usr/bin/env python3
"""Final lists and expected results for the LLR generator testbench."""

import argparse
import itertools
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))
import anp_model  # noqa: E402

PED_MAX = 0xFFFF
NUM_LAYERS = 4


def axis_values(modulation):
    s_max = anp_model.AXIS_POINTS[modulation] - 1
    return list(range(-s_max, s_max + 1, 2))


def random_symbol(rng, modulation):
    values = axis_values(modulation)
    return (rng.choice(values), rng.choice(values))


def make_ctx(rng, layers, modulation, perm, bit_order, llr_w, pad=0, noise=None, scale=None,
             clip=None):
    spread = rng.randint(1, 16)
    clip_max = (1 << (llr_w - 1)) - 1
    if scale is None:
        scale = rng.choice([rng.randrange(256), 16, 255, 1])
    if noise is None:
        mant = rng.randrange(1 << 16)
        if rng.random() < 0.3:
            exp = rng.randint(1, 49)
        else:
            # aim typical deltas of up to 2^spread at the clip range
            exp = (mant * scale).bit_length() + spread - 4 - rng.randint(2, 9)
            exp = min(49, max(1, exp))
        noise = (mant, exp)
    if clip is None:
        clip = rng.choice([clip_max, rng.randint(1, clip_max)])
    return dict(k=0, layers=layers, modulation=list(modulation), perm=list(perm), narrow=0,
                r_diag=[0] * 4, r_off=[(0, 0)] * 6, beta=[0] * 4, rho=[0] * 4,
                llr_scale=scale, llr_clip=clip, bit_order=bit_order, ns_mant=noise[0],
                ns_exp=noise[1], job_id=rng.randrange(256), last=rng.randrange(2), pad=pad,
                spread=spread)


def make_list(rng, ctx, k, style):
    """A sorted final list of k entries with an invalid tail."""
    layers = ctx['layers']
    mods = ctx['modulation']
    if style == 'single':
        valid_count = 1
    elif style == 'full':
        valid_count = k
    else:
        valid_count = rng.randint(1, k)
    ml = [random_symbol(rng, mods[j]) if j < layers else (0, 0) for j in range(NUM_LAYERS)]
    entries = []
    base = rng.choice([0, rng.randrange(1 << 12), rng.randrange(1 << 16)])
    if style == 'saturated':
        base = PED_MAX
    peds = sorted(min(PED_MAX, base + (0 if rng.random() < 0.1 else rng.randrange(1 << ctx['spread'])))
                  for _ in range(valid_count - 1))
    if style == 'ties':
        peds = sorted(rng.choice([base, PED_MAX]) for _ in range(valid_count - 1))
    for index in range(valid_count):
        if index == 0:
            x = list(ml)
            ped = base
        else:
            ped = peds[index - 1]
            x = list(ml)
            if style == 'close':
                # few axes change, so many bits lack a counter-hypothesis
                j = rng.randrange(max(layers, 1))
                x[j] = random_symbol(rng, mods[j]) if j < layers else (0, 0)
            else:
                for j in range(layers):
                    if rng.random() < 0.6:
                        x[j] = random_symbol(rng, mods[j])
        entries.append(dict(invalid=0, ped=ped, parent_slot=rng.randrange(32),
                            child_rank=rng.randrange(8), x=x,
                            u_im=rng.randrange(-(1 << 21), 1 << 21)))
    entries[1:] = sorted(entries[1:], key=lambda e: (e['ped'], e['parent_slot'], e['child_rank']))
    for _ in range(k - valid_count):
        # the payload of an invalid entry is noise that must be ignored
        entries.append(dict(invalid=1, ped=PED_MAX, parent_slot=rng.randrange(32),
                            child_rank=rng.randrange(8),
                            x=[(rng.choice(range(-15, 16, 2)), rng.choice(range(-15, 16, 2)))
                               for _ in range(NUM_LAYERS)],
                            u_im=rng.randrange(-(1 << 21), 1 << 21)))
    return entries


def expected(ctx, final, soft):
    if ctx['pad']:
        return dict(llr=[0] * 32, hard=[0] * 32, ped_sat=0, clip_count=0)
    return anp_model.llr(ctx, final, soft=bool(soft))


def cases(rng, llr_w, count, qam256=1):
    out = []

    def add(ctx, k, style, gap=None):
        if gap is None:
            gap = rng.choice([0, 0, 0, 1, 2, rng.randrange(8)])
        if not qam256:
            # a build without 256-QAM takes 64-QAM in its place
            ctx['modulation'] = [min(mod, 2) for mod in ctx['modulation']]
        ctx['k'] = k
        out.append((ctx, make_list(rng, ctx, k, style), gap))

    # every modulation, both bit orders
    for modulation in range(4):
        for bit_order in range(2):
            for style in ('random', 'close', 'full'):
                ctx = make_ctx(rng, 4, [modulation] * 4, [0, 1, 2, 3], bit_order, llr_w)
                add(ctx, 16, style)

    # every permutation of four layers
    for perm in itertools.permutations(range(4)):
        ctx = make_ctx(rng, 4, [rng.randrange(4) for _ in range(4)], perm, rng.randrange(2),
                       llr_w)
        add(ctx, rng.choice([8, 16, 32]), rng.choice(['random', 'close']))

    # fewer layers
    for layers in (1, 2, 3):
        for perm in itertools.permutations(range(layers)):
            mods = [rng.randrange(4) for _ in range(layers)] + [0] * (4 - layers)
            ctx = make_ctx(rng, layers, mods, list(perm) + [0] * (4 - layers),
                           rng.randrange(2), llr_w)
            add(ctx, rng.choice([4, 7, 16]), rng.choice(['random', 'close', 'full']))

    # lists of one entry and odd lengths
    for k in (1, 2, 3, 5, 31):
        ctx = make_ctx(rng, 4, [rng.randrange(4) for _ in range(4)], [3, 1, 0, 2], 0, llr_w)
        add(ctx, k, 'random')
    ctx = make_ctx(rng, 2, [3, 3, 0, 0], [1, 0, 0, 0], 1, llr_w)
    add(ctx, 16, 'single')

    # zero noise, scale limits and saturated peds
    for noise in ((0xFFFF, 0), (0xFFFF, 1), (1, 49), (0xFFFF, 49)):
        ctx = make_ctx(rng, 4, [3, 2, 1, 0], [2, 3, 0, 1], 0, llr_w, noise=noise)
        add(ctx, 32, 'random')
    for scale in (0, 1, 255):
        ctx = make_ctx(rng, 4, [1, 1, 1, 1], [0, 1, 2, 3], 1, llr_w, scale=scale)
        add(ctx, 16, 'random')
    for style in ('saturated', 'ties'):
        for _ in range(3):
            ctx = make_ctx(rng, 4, [rng.randrange(4) for _ in range(4)], [1, 2, 3, 0],
                           rng.randrange(2), llr_w)
            add(ctx, 16, style)

    # pad vectors between ordinary ones
    for _ in range(4):
        ctx = make_ctx(rng, 4, [2, 2, 2, 2], [0, 1, 2, 3], 0, llr_w, pad=1)
        ctx['last'] = 1
        add(ctx, 16, 'random')

    # back-to-back short lists
    for _ in range(6):
        ctx = make_ctx(rng, rng.randint(1, 4), [rng.randrange(4) for _ in range(4)], [0, 1, 2, 3],
                       0, llr_w)
        ctx['perm'] = list(range(ctx['layers'])) + [0] * (4 - ctx['layers'])
        add(ctx, rng.choice([1, 2]), 'random', gap=0)

    # random mix
    while len(out) < count:
        layers = rng.randint(1, 4)
        perm = rng.sample(range(layers), layers) + [0] * (4 - layers)
        mods = [rng.randrange(4) for _ in range(layers)] + [0] * (4 - layers)
        ctx = make_ctx(rng, layers, mods, perm, rng.randrange(2), llr_w,
                       pad=int(rng.random() < 0.05))
        k = rng.choice([1, 2, 4, 8, 16, 32, rng.randint(1, 32)])
        add(ctx, k, rng.choice(['random', 'random', 'close', 'full', 'ties', 'saturated']))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--llr-w', type=int, default=8)
    parser.add_argument('--soft', type=int, default=1)
    parser.add_argument('--qam256', type=int, default=1)
    parser.add_argument('--count', type=int, default=600)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    vectors = cases(rng, args.llr_w, args.count, args.qam256)
    lines.append(str(len(vectors)))
    for ctx, final, gap in vectors:
        stream = list(final)
        if len(stream) % 2:
            stream.append(anp_model.invalid_entry())
        head = [gap, len(stream) // 2, ctx['layers']] + ctx['modulation'] + ctx['perm'] + [
            ctx['llr_scale'], ctx['llr_clip'], ctx['bit_order'], ctx['ns_mant'], ctx['ns_exp'],
            ctx['job_id'], ctx['last'], ctx['pad']]
        lines.append(' '.join(str(v) for v in head))
        for entry in stream:
            fields = [entry['invalid'], entry['ped'], entry['parent_slot'], entry['child_rank']]
            for re, im in entry['x']:
                fields += [re, im]
            fields.append(entry['u_im'])
            lines.append(' '.join(str(v) for v in fields))
        result = expected(ctx, final, args.soft)
        tail = result['llr'] + result['hard'] + [result['ped_sat'], result['clip_count']]
        lines.append(' '.join(str(int(v)) for v in tail))
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
