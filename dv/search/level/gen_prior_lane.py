#!/usr/bin/env python3
"""Stimulus and expected final lists for the search lane of the a-priori input build.

The expected lists come from the reference model's search with priors. A second search with
priors, written here from the specification (Metric, in the a-priori input build) on top of the
model's residual, enumeration order and labels, must agree with it on every vector."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_search as base  # noqa: E402
from gen_search import model  # noqa: E402

PED_MAX = 0xFFFF
PED_SHIFT = 17
PEN_W = 14
PEN_MAX = 16252
AXIS_BITS_MAX = 5
PED_DOWN_MAX = 16
PED_UNIT_MAX = 15
DPRIOR_W = base.NUM_LAYERS_MAX * 2 * AXIS_BITS_MAX * (1 + PEN_W)


# search with priors

def zero_prior():
    return [[[(0, 0)] * AXIS_BITS_MAX for _ in range(2)] for _ in range(base.NUM_LAYERS_MAX)]


def axis_penalty(prior_axis, s, label_bits):
    """T[s]: the penalties of the label bits of s that disagree with their prior's sign."""
    labels = model.axis_bits(s, label_bits)
    total = sum(pen for n, (neg, pen) in enumerate(prior_axis[:label_bits]) if labels[n] != neg)
    return min(PED_MAX, total)


def prior_children(ctx, z_det, level, parent, slot, prior):
    width = model.level_width(level)
    size = ctx.get('layers_max', model.LAYERS_MAX_DEF)
    j = level // 2
    imag = level % 2
    if parent['invalid']:
        return [model.invalid_entry(slot, rank, size) for rank in range(width)]
    if j >= ctx['layers']:
        child = dict(parent, parent_slot=slot, child_rank=0, x=list(parent['x']))
        return [child] + [model.invalid_entry(slot, rank, size) for rank in range(1, width)]

    if imag:
        v0 = parent['u_im']
        u_im = parent['u_im']
    else:
        v0, u_im = model.residual(ctx, z_det, j, parent['x'])
    r = ctx['r_diag'][j]
    beta = ctx['beta'][j]
    rho = ctx['rho'][j]
    p_axis = model.AXIS_POINTS[ctx['modulation'][j]]
    s_max = p_axis - 1
    label_bits = p_axis.bit_length() - 1
    order = model.axis_order(v0 * r, rho, s_max)
    narrow_prior = ctx['prior_en'] and level == 2 and ctx['narrow']
    cap = 4 if narrow_prior else model.level_cap(ctx, level)
    count = min(cap, p_axis)
    # signed ped unit p as ped_unit (left) and ped_down (right)
    shift = PED_SHIFT + ctx.get('coarse', 0) + ctx['ped_down'] - ctx['ped_unit']

    out = []
    for rank in range(width):
        if rank >= count:
            out.append(model.invalid_entry(slot, rank, size))
            continue
        s = order[rank]
        e = v0 - r * s
        delta = e * e + beta * (s_max * s_max - s * s)
        penalty = axis_penalty(prior[j][imag], s, label_bits)
        ped = min(PED_MAX, parent['ped'] + (delta >> shift) + penalty)
        x = list(parent['x'])
        x[j] = (x[j][0], s) if imag else (s, x[j][1])
        out.append(dict(invalid=0, ped=ped, parent_slot=slot, child_rank=rank, x=x, u_im=u_im))

    # the narrow level of a prior job keeps the 2 first of its 4 by PED and rank
    if narrow_prior:
        ranked = sorted((child for child in out if not child['invalid']),
                        key=lambda child: (child['ped'], child['child_rank']))
        kept = {child['child_rank'] for child in ranked[:2]}
        out = [child if child['child_rank'] in kept or child['invalid']
               else model.invalid_entry(slot, child['child_rank'], size) for child in out]
    return out


def prior_search(ctx, z_det, prior):
    size = ctx.get('layers_max', model.LAYERS_MAX_DEF)
    survivors = model.root_list(ctx['k'], size)
    for level in range(model.levels(size)):
        candidates = []
        for slot, parent in enumerate(survivors):
            candidates.extend(prior_children(ctx, z_det, level, parent, slot, prior))
        candidates.sort(key=model.sort_key)
        survivors = candidates[:ctx['k']]
    return survivors


# stimulus

def random_penalty(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return 0
    if kind == 1:
        return rng.randrange(1, 64)
    if kind == 2:
        return PEN_MAX
    if kind == 3:
        return rng.randrange(1 << 10, 1 << 13)
    return rng.randrange(PEN_MAX + 1)


def random_prior(rng, ctx):
    prior = zero_prior()
    style = rng.randrange(4)
    for j in range(ctx['layers']):
        label_bits = model.AXIS_POINTS[ctx['modulation'][j]].bit_length() - 1
        for axis in range(2):
            for n in range(label_bits):
                if style == 0 and rng.randrange(2):
                    continue
                pen = random_penalty(rng)
                if style == 1:
                    pen = rng.choice([0, PEN_MAX])
                prior[j][axis][n] = (rng.randrange(2), pen)
    return prior


def pack_prior(prior):
    fields = []
    for j in reversed(range(base.NUM_LAYERS_MAX)):
        for axis in (1, 0):
            for n in reversed(range(AXIS_BITS_MAX)):
                neg, pen = prior[j][axis][n]
                fields += [(neg, 1), (pen, PEN_W)]
    return base.pack(fields)


def ped_unit_of_job(rng):
    p = rng.choice([0, 0, -16, 15, rng.randrange(-16, 16), rng.randrange(-4, 5),
                    rng.randrange(-16, 0)])
    return max(p, 0), max(-p, 0)


def generate(args):
    rng = random.Random(args.seed)
    count = base.layers_max()
    plan = [args.k] * args.vectors if args.k else base.lane_plan(rng, args.vectors)
    if args.narrow:
        plan = sorted(rng.randrange(8, base.KMAX + 1) for _ in range(args.vectors))
    vec_words, info, expect_words, lctx_words, prior_words = [], [], [], [], []
    for index, k in enumerate(plan):
        prior_en = int(rng.randrange(5) != 0)
        if index < 4:
            layers, modulation = count, [0] * count
        else:
            layers = rng.choice(base.layer_choices())
            modulation = [base.used_modulation(rng) for _ in range(count)]
            if index % 5 == 0:
                modulation = [modulation[0]] * count
        # two layers with a QPSK top layer at K of 8 and more, so that level 2 is narrow
        if (index % 7 == 3 or args.narrow) and k >= 8:
            layers = 2
            modulation[0] = 0
        if args.narrow:
            prior_en = int(rng.randrange(8) != 0)
            modulation[1] = rng.randrange(1, 5 if base.BUILD['qam1024'] else 4)
        ctx = base.make_ctx(rng, layers, k, modulation,
                            style=rng.choice(['random', 'random', 'grid', 'divisible']))
        for j in range(layers, count):
            ctx['modulation'][j] = rng.randrange(5 if base.BUILD['qam1024'] else 4)
        ctx['prior_en'] = prior_en
        ctx['ped_down'] = 0
        if prior_en:
            ctx['ped_unit'], ctx['ped_down'] = ped_unit_of_job(rng)
        if index % 3 == 0 and not args.narrow:
            z_det = [(rng.randrange(-base.u_max() - 1, base.u_max() + 1),
                      rng.randrange(-base.u_max() - 1, base.u_max() + 1))
                     if j < layers else (0, 0) for j in range(count)]
        else:
            z_det = base.realistic_z(rng, ctx)
        prior = random_prior(rng, ctx) if prior_en and not ctx['pad'] else zero_prior()
        # the model takes the signed ped unit of a prior job
        model_ctx = dict(ctx, ped_unit=ctx['ped_unit'] - ctx['ped_down'])
        final = model.search(model_ctx, z_det, prior if prior_en else None)
        assert final == prior_search(ctx, z_det, prior), 'the two searches with priors differ'
        gap = 0 if args.full_rate else rng.choice([0, 0, 0, 0, 1, 2, 7])
        info.append(base.pack([(k, 8), (gap, 8)]))
        vec_words.append(base.pack_vec(ctx, z_det))
        lctx_words.append((prior_en << base.LCTX_W) | base.pack_lctx(ctx))
        prior_words.append(pack_prior(prior))
        for position in range(2 * ((k + 1) // 2)):
            entry = final[position] if position < k else model.invalid_entry(position)
            expect_words.append(base.pack_entry(entry))
    os.makedirs(args.out, exist_ok=True)
    base.write_lines(os.path.join(args.out, 'count.hex'), [len(info)], 32)
    base.write_lines(os.path.join(args.out, 'info.hex'), info, 16)
    base.write_lines(os.path.join(args.out, 'vec.hex'), vec_words, base.VEC_W)
    base.write_lines(os.path.join(args.out, 'lctx.hex'), lctx_words, base.LCTX_W + 1)
    base.write_lines(os.path.join(args.out, 'prior.hex'), prior_words, DPRIOR_W)
    base.write_lines(os.path.join(args.out, 'expect.hex'), expect_words, base.SURV_W)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--vectors', type=int, default=200)
    parser.add_argument('--k', type=int, default=0, help='one K for every vector')
    parser.add_argument('--full-rate', action='store_true',
                        help='every vector offered as soon as the lane takes it')
    parser.add_argument('--narrow', action='store_true',
                        help='jobs of 2 layers whose level 2 keeps 2 children a parent')
    parser.add_argument('--out', required=True)
    parser.add_argument('--build', action='append', default=[], metavar='NAME=VALUE',
                        help='build parameter as in the testbench')
    args = parser.parse_args()
    for item in args.build:
        name, _, value = item.partition('=')
        if name not in base.BUILD_KEYS:
            parser.error('unknown build parameter %s' % name)
        model.DEFAULT_BUILD[base.BUILD_KEYS[name]] = int(value)
        base.BUILD[base.BUILD_KEYS[name]] = int(value)
    generate(args)


if __name__ == '__main__':
    main()
