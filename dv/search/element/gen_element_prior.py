#!/usr/bin/env python3
"""Stimulus and expected blocks for the level element in the build with priors.

The expected children are formed here from the interface specification (A-priori input build,
Metric): the penalty table of the axis, the child PED with the signed PED unit and the narrow
rule at level 2. The residual, the Schnorr-Euchner order and the Gray labels come from the
reference model. Where the model takes priors in children(), every block is compared with it too.
"""

import argparse
import inspect
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', 'level'))
sys.path.insert(0, os.path.join(HERE, '..', '..', 'model'))
import anp_model as model  # noqa: E402
import gen_search as search  # noqa: E402

PED_MAX = 0xFFFF
PED_SHIFT = 17
PEN_W = 14
PD_W = 5
AXIS_BITS_MAX = 5
PEN_LIMIT = 16252
P_MIN = -16
P_MAX = 15


def axis_bit_count(modulation):
    return model.AXIS_POINTS[modulation].bit_length() - 1


def pack_prior_ctx(ctx, z_det, j, prior):
    """lvl_ctx_t with the prior fields above the fields of the build without priors."""
    fields = [(ctx['prior_en'], 1), (ctx['ped_down'], PD_W)]
    for axis in (1, 0):
        for n in reversed(range(AXIS_BITS_MAX)):
            neg, pen = prior[axis][n]
            fields += [(neg, 1), (pen, PEN_W)]
    return (search.pack(fields) << search.LVL_CTX_W) | search.level_slice(ctx, z_det, j)


# expected values from the specification

def penalty(aprior, s, bits):
    labels = model.axis_bits(s, bits)
    total = sum(pen for n, (neg, pen) in enumerate(aprior[:bits]) if labels[n] != neg)
    return min(PED_MAX, total)


def prior_cap(ctx, level):
    if level < 2:
        return 8
    if level == 2 and ctx['narrow']:
        return 4 if ctx['prior_en'] else 2
    return 4


TALLY = dict(prior_children=0, saturated=0, down_increments=0, up_children=0, cut=0,
             table_saturated=0)


def expected_children(ctx, z_det, level, parent, slot, prior):
    width = model.level_width(level)
    size = search.layers_max()
    j = level // 2
    imag = level % 2
    if parent['invalid']:
        return [model.invalid_entry(slot, rank, size) for rank in range(width)]
    if j >= ctx['layers']:
        child = dict(parent, parent_slot=slot, child_rank=0, x=list(parent['x']))
        return [child] + [model.invalid_entry(slot, rank, size) for rank in range(1, width)]
    if imag:
        v0 = u_im = parent['u_im']
    else:
        v0, u_im = model.residual(ctx, z_det, j, parent['x'])
    r = ctx['r_diag'][j]
    beta = ctx['beta'][j]
    rho = ctx['rho'][j]
    points = model.AXIS_POINTS[ctx['modulation'][j]]
    s_max = points - 1
    bits = axis_bit_count(ctx['modulation'][j])
    order = model.axis_order(v0 * r, rho, s_max)
    count = min(prior_cap(ctx, level), points)
    shift = PED_SHIFT - ctx['ped_up'] + ctx['ped_down'] + ctx.get('coarse', 0)
    out = []
    for rank in range(width):
        if rank >= count:
            out.append(model.invalid_entry(slot, rank, size))
            continue
        s = order[rank]
        e = v0 - r * s
        delta = e * e + beta * (s_max * s_max - s * s)
        table = penalty(prior[imag], s, bits)
        ped = min(PED_MAX, parent['ped'] + (delta >> shift) + table)
        if ctx['prior_en']:
            TALLY['prior_children'] += 1
            TALLY['saturated'] += ped == PED_MAX
            TALLY['down_increments'] += ctx['ped_down'] > 0 and 0 < (delta >> shift) and ped < PED_MAX
            TALLY['up_children'] += ctx['ped_up'] > 0 and ped < PED_MAX
            TALLY['table_saturated'] += table == PED_MAX
        x = list(parent['x'])
        x[j] = (x[j][0], s) if imag else (s, x[j][1])
        out.append(dict(invalid=0, ped=ped, parent_slot=slot, child_rank=rank, x=x, u_im=u_im))
    if level == 2 and ctx['narrow'] and ctx['prior_en']:
        valid = sorted((child for child in out if not child['invalid']),
                       key=lambda child: (child['ped'], child['child_rank']))
        for child in valid[2:]:
            out[child['child_rank']] = model.invalid_entry(slot, child['child_rank'], size)
            TALLY['cut'] += 1
    return out


# cross-check with the reference model, where it takes priors

def model_takes_priors():
    return 'prior' in inspect.signature(model.children).parameters


def model_children(ctx, z_det, level, parent, slot, prior):
    view = dict(ctx)
    view['ped_unit'] = ctx['ped_up'] - ctx['ped_down']
    dprior = [[[(0, 0)] * AXIS_BITS_MAX for _ in range(2)] for _ in range(search.layers_max())]
    dprior[level // 2] = prior
    return model.children(view, z_det, level, parent, slot, prior=dprior)


def same_children(first, second):
    def key(entry):
        if entry['invalid']:
            return (1,)
        return (0, entry['ped'], entry['parent_slot'], entry['child_rank'],
                search.padded(entry['x'], search.NUM_LAYERS_MAX, (0, 0)), entry['u_im'])
    return [key(entry) for entry in first] == [key(entry) for entry in second]


# stimulus

def random_prior(rng, bits, style):
    axis = []
    for n in range(AXIS_BITS_MAX):
        if n >= bits or style == 'zero':
            axis.append((0, 0))
            continue
        if style == 'large':
            pen = rng.choice([PEN_LIMIT, PEN_LIMIT - rng.randrange(64), 1 << 13])
        elif style == 'small':
            pen = rng.randrange(0, 64)
        else:
            pen = rng.choice([0, rng.randrange(PEN_LIMIT + 1), rng.randrange(2048), PEN_LIMIT,
                              rng.randrange(16)])
        neg = rng.randrange(2) if pen else rng.choice([0, 0, 1])
        axis.append((neg, pen if n < bits else 0))
    return axis


def signed_unit(rng, index):
    """Every unit from -16 to 15 in turn on even vectors, the limits more often on odd ones."""
    if index % 2 == 0:
        return P_MIN + (index // 2) % (P_MAX - P_MIN + 1)
    return rng.choice([P_MIN, P_MIN, P_MIN + 1, -8, -1, 0, 1, 7, P_MAX, P_MAX,
                       rng.randrange(P_MIN, P_MAX + 1)])


def prior_vectors(rng, level, count):
    j = level // 2
    vectors = []
    for index in range(count):
        kind = index % 8
        k = rng.choice([1, 2, 3, 4, 7, 8, 16, 31, 32, rng.randrange(1, search.KMAX + 1)])
        if kind == 0:
            modulation = [0] * search.layers_max()
        else:
            modulation = [search.used_modulation(rng) for _ in range(search.layers_max())]
        if level >= 2 and kind == 7:
            layers = rng.randrange(1, j + 1)
        else:
            layers = rng.randrange(j + 1, search.layers_max() + 1)
        style = rng.choice(['random', 'grid', 'flat', 'divisible', 'divisible'])
        narrow = rng.randrange(2) if level == 2 else None
        ctx = search.make_ctx(rng, layers, k, modulation, narrow, style)
        if rng.randrange(3) == 0:
            ctx['r_off'] = [(0, 0)] * search.offdiag_count()

        # one job in six has no priors and the PED unit of its build
        ctx['prior_en'] = int(rng.randrange(6) != 0)
        if ctx['prior_en']:
            p = signed_unit(rng, index)
            ctx['ped_up'] = max(p, 0)
            ctx['ped_down'] = max(-p, 0)
        else:
            ctx['ped_up'] = ctx['ped_unit']
            ctx['ped_down'] = 0
        ctx['ped_unit'] = ctx['ped_up']

        prior = [[(0, 0)] * AXIS_BITS_MAX for _ in range(2)]
        if ctx['prior_en'] and j < layers:
            bits = axis_bit_count(modulation[j])
            prior_style = rng.choice(['random', 'random', 'random', 'large', 'small', 'zero'])
            prior = [random_prior(rng, bits, prior_style) for _ in range(2)]

        z_det = [(rng.randrange(-search.u_max() - 1, search.u_max() + 1),
                  rng.randrange(-search.u_max() - 1, search.u_max() + 1))
                 for _ in range(search.layers_max())]
        if j < layers and level % 2 == 0:
            z_det[j] = (search.centre(rng, ctx, j), z_det[j][1])
        saturated = kind == 5
        parents = []
        for slot in range(2 * ((k + 1) // 2)):
            if slot >= k or rng.randrange(5) == 0:
                parents.append(search.invalid_parent())
            else:
                parents.append(search.random_parent(rng, ctx, level, slot, saturated))
        gap = rng.choice([0, 0, 0, 1, 3])
        vectors.append((ctx, z_det, prior, parents, gap))
    return vectors


def generate(args):
    rng = random.Random(args.seed * 1000 + args.level)
    width = model.level_width(args.level)
    vectors = prior_vectors(rng, args.level, args.vectors)
    cross = model_takes_priors()
    compared = 0
    info, ctx_words, parent_words, expect_words = [], [], [], []
    for ctx, z_det, prior, parents, gap in vectors:
        info.append(search.pack([(ctx['k'], 8), (gap, 8)]))
        ctx_words.append(pack_prior_ctx(ctx, z_det, args.level // 2, prior))
        for slot, parent in enumerate(parents):
            parent_words.append(search.pack_entry(parent))
            children = expected_children(ctx, z_det, args.level, parent, slot, prior)
            if cross:
                reference = model_children(ctx, z_det, args.level, parent, slot, prior)
                if not same_children(children, reference):
                    sys.exit('the reference model differs from the specification at slot %d' % slot)
                compared += 1
            for child in children:
                expect_words.append(search.pack_entry(child))
        assert len(expect_words) == len(parent_words) * width
    if cross:
        print('children of %d parents equal to the reference model' % compared)
    else:
        print('the reference model takes no priors, children from the specification only')
    print('children of prior jobs %(prior_children)d: saturated %(saturated)d, below saturation with '
          'a right shift and a nonzero increment %(down_increments)d, below saturation with a left '
          'shift %(up_children)d, table entries at 0xFFFF %(table_saturated)d, cut by the narrow rule '
          '%(cut)d' % TALLY)
    os.makedirs(args.out, exist_ok=True)
    ctx_w = search.LVL_CTX_W + 1 + PD_W + 2 * AXIS_BITS_MAX * (1 + PEN_W)
    search.write_lines(os.path.join(args.out, 'count.hex'), [len(vectors)], 32)
    search.write_lines(os.path.join(args.out, 'info.hex'), info, 16)
    search.write_lines(os.path.join(args.out, 'ctx.hex'), ctx_words, ctx_w)
    search.write_lines(os.path.join(args.out, 'parent.hex'), parent_words, search.SURV_W)
    search.write_lines(os.path.join(args.out, 'expect.hex'), expect_words, search.SURV_W)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--level', type=int, default=0)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--vectors', type=int, default=300)
    parser.add_argument('--out', required=True)
    parser.add_argument('--build', action='append', default=[], metavar='NAME=VALUE',
                        help='build parameter as in the testbench')
    args = parser.parse_args()
    for item in args.build:
        name, _, value = item.partition('=')
        if name not in search.BUILD_KEYS:
            parser.error('unknown build parameter %s' % name)
        model.DEFAULT_BUILD[search.BUILD_KEYS[name]] = int(value)
        search.BUILD[search.BUILD_KEYS[name]] = int(value)
    generate(args)


if __name__ == '__main__':
    main()
