#!/usr/bin/env python3
"""Stimulus and expected values for the level element and search lane testbenches."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import anp_model as model  # noqa: E402

KMAX = 32
BUILD_KEYS = {'QAM256': 'qam256', 'QAM1024': 'qam1024', 'LAYERS_MAX': 'layers_max'}
BUILD = {'qam256': 1, 'qam1024': 0, 'layers_max': 4}
PED_MAX = 0xFFFF
MOD_QAM1024 = 4


def layers_max():
    return BUILD['layers_max']


def offdiag_count():
    return layers_max() * (layers_max() - 1) // 2


def residual_width():
    """Residual bits of the build, 22 plus one for 1024-QAM and one for 8 layers."""
    return 22 + BUILD['qam1024'] + int(layers_max() > 4)


def u_max():
    return (1 << (residual_width() - 1)) - 1


# packing, most significant field first

def pack(fields):
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def hex_word(value, width):
    return format(value, '0{}x'.format((width + 3) // 4))


# the shared formats are sized for 8 layers in every build, a narrower value is sign-extended
# and the elements of layers beyond the build are zero
NUM_LAYERS_MAX = 8
NUM_OFFDIAG_MAX = 28
SYM_W = 6
U_W = 24
Z_W = 24
MOD_W = 3
PERM_W = 3
LAYERS_W = 4
PU_W = 4
SURV_W = 25 + 2 * NUM_LAYERS_MAX * SYM_W + U_W
LVL_CTX_W = (1 + MOD_W + 1 + 16 + 32 * (NUM_LAYERS_MAX - 1) + 30 + 30 + PU_W + 1 + 2 * Z_W)
LCTX_W = LAYERS_W + NUM_LAYERS_MAX * (MOD_W + PERM_W) + 8 + 7 + 1 + 16 + 6 + 8 + 1 + 1
PD_W = 5
VEC_W = (NUM_LAYERS_MAX * 2 * Z_W + 1 + PD_W + 6 + LAYERS_W + NUM_LAYERS_MAX * (MOD_W + PERM_W) + 1
         + NUM_LAYERS_MAX * (16 + 30 + 30) + NUM_OFFDIAG_MAX * 32 + 8 + 7 + 1 + 16 + 6 + PU_W
         + 8 + 1 + 1)


def padded(values, count, fill=0):
    return list(values) + [fill] * (count - len(values))


def pack_entry(entry):
    key = [(entry['invalid'], 1), (entry['ped'], 16), (entry['parent_slot'], 5),
           (entry['child_rank'], 3)]
    x = []
    for symbol in reversed(padded(entry['x'], NUM_LAYERS_MAX, (0, 0))):
        x += [(symbol[1], SYM_W), (symbol[0], SYM_W)]
    return pack(key + x + [(entry['u_im'], U_W)])


def level_slice(ctx, z_det, j):
    base = j * (j - 1) // 2
    r_off = [ctx['r_off'][base + jj] if jj < j else (0, 0) for jj in range(NUM_LAYERS_MAX - 1)]
    fields = [(int(j < ctx['layers']), 1), (ctx['modulation'][j], MOD_W),
              (ctx['narrow'], 1), (ctx['r_diag'][j], 16)]
    for c in reversed(r_off):
        fields += [(c[1], 16), (c[0], 16)]
    fields += [(ctx['beta'][j], 30), (ctx['rho'][j], 30), (ctx['ped_unit'], PU_W),
               (ctx.get('coarse', 0), 1), (z_det[j][1], Z_W), (z_det[j][0], Z_W)]
    return pack(fields)


def llr_fields(ctx):
    return ([(m, MOD_W) for m in reversed(padded(ctx['modulation'], NUM_LAYERS_MAX))]
            + [(p, PERM_W) for p in reversed(padded(ctx['perm'], NUM_LAYERS_MAX))])


def tail_fields(ctx, ped_unit=False):
    fields = [(ctx['llr_scale'], 8), (ctx['llr_clip'], 7), (ctx['bit_order'], 1),
              (ctx['ns_mant'], 16), (ctx['ns_exp'], 6)]
    if ped_unit:
        fields.append((ctx['ped_unit'], PU_W))
    return fields + [(ctx['job_id'], 8), (ctx['last'], 1), (ctx['pad'], 1)]


def pack_lctx(ctx):
    return pack([(ctx['layers'], LAYERS_W)] + llr_fields(ctx) + tail_fields(ctx))


def pack_vec(ctx, z_det):
    fields = []
    for z in reversed(padded(z_det, NUM_LAYERS_MAX, (0, 0))):
        fields += [(z[1], Z_W), (z[0], Z_W)]
    fields += [(ctx.get('prior_en', 0), 1), (ctx.get('ped_down', 0), PD_W)]
    fields += [(ctx['k'], 6), (ctx['layers'], LAYERS_W)] + llr_fields(ctx) + [(ctx['narrow'], 1)]
    fields += [(r, 16) for r in reversed(padded(ctx['r_diag'], NUM_LAYERS_MAX))]
    for c in reversed(padded(ctx['r_off'], NUM_OFFDIAG_MAX, (0, 0))):
        fields += [(c[1], 16), (c[0], 16)]
    fields += [(b, 30) for b in reversed(padded(ctx['beta'], NUM_LAYERS_MAX))]
    fields += [(r, 30) for r in reversed(padded(ctx['rho'], NUM_LAYERS_MAX))]
    return pack(fields + tail_fields(ctx, ped_unit=True))


# random contexts

def used_modulation(rng):
    """A modulation the build accepts at commit, 256-QAM and 1024-QAM only where built."""
    if BUILD['qam1024']:
        return rng.choice([0, 1, 2, 3, 4, 4, 4, 0])
    return rng.randrange(4 if BUILD['qam256'] else 3)


def odd(rng, modulation):
    s_max = model.AXIS_POINTS[modulation] - 1
    return rng.randrange(-s_max, s_max + 1, 2)


def make_ctx(rng, layers, k, modulation, narrow=None, style='random'):
    count = layers_max()
    ctx = dict(k=k, layers=layers, modulation=list(modulation), perm=[0] * count, narrow=0,
               r_diag=[0] * count, r_off=[(0, 0)] * offdiag_count(), beta=[0] * count,
               rho=[0] * count,
               llr_scale=rng.randrange(256), llr_clip=rng.randrange(128),
               bit_order=rng.randrange(2), ns_mant=rng.randrange(1 << 16),
               ns_exp=rng.randrange(64), job_id=rng.randrange(256), last=rng.randrange(2),
               pad=rng.randrange(2))
    ctx['perm'] = rng.sample(range(count), count)
    ped_unit = 0
    if BUILD['qam1024']:
        ped_unit = rng.choice([0, 15, rng.randrange(16), rng.randrange(16)])
    for j in range(count):
        r = rng.choice([rng.randrange(1, 1 << 15), rng.randrange(1, 1 << 10), (1 << 15) - 1,
                        rng.randrange(1 << 12, 1 << 14)])
        # half the diagonals, with a small bias, keep the PEDs of a large PED unit in range
        small = BUILD['qam1024'] and rng.randrange(2)
        if small:
            r = rng.randrange(1, 1 << min(15, (33 - ped_unit) // 2))
        if style == 'grid':
            beta = 0
        elif style == 'flat':
            beta = r * r
        elif style == 'divisible':
            beta = r * r - r * rng.randrange(0, r + 1)
        else:
            beta = rng.choice([0, r * r, rng.randrange(r * r + 1), rng.randrange(r * r // 8 + 1)])
        if small and style in ('random', 'flat'):
            beta >>= 10
        ctx['r_diag'][j] = r
        ctx['beta'][j] = beta
        ctx['rho'][j] = r * r - beta
    for index in range(offdiag_count()):
        scale = rng.choice([0, 1 << 6, 1 << 12, 1 << 15])
        ctx['r_off'][index] = (rng.randrange(-scale, scale) if scale else 0,
                               rng.randrange(-scale, scale) if scale else 0)
    if narrow is None or modulation[0] == MOD_QAM1024:
        narrow = model.narrow_flag(layers, k, modulation[0])
    ctx['narrow'] = narrow
    ctx['qam1024'] = BUILD['qam1024']
    ctx['ped_unit'] = ped_unit
    if layers_max() > 4:
        ctx['layers_max'] = layers_max()
        ctx['coarse'] = int(layers > 4)
    return ctx


def centre(rng, ctx, j):
    """An axis value placed on, between or beyond the grid points of layer j."""
    r = ctx['r_diag'][j]
    rho = ctx['rho'][j]
    s_max = model.AXIS_POINTS[ctx['modulation'][j]] - 1
    kind = rng.randrange(8)
    if kind == 0:
        return rng.randrange(-u_max() - 1, u_max() + 1)
    if kind == 1:
        return rng.choice([u_max(), -u_max() - 1])
    if kind == 2:
        return 0
    if rho and r and rho % r == 0:
        t = rng.randrange(-s_max - 4, s_max + 5)
        v0 = rho // r * t
        return max(-u_max() - 1, min(u_max(), v0 + rng.choice([0, 0, 0, -1, 1])))
    s = rng.randrange(-s_max - 4, s_max + 5)
    return max(-u_max() - 1, min(u_max(), r * s + rng.randrange(-r, r + 1)))


def random_parent(rng, ctx, level, slot, saturated=False):
    j = level // 2
    x = [(0, 0)] * layers_max()
    for jj in range(j):
        x[jj] = (odd(rng, ctx['modulation'][jj]), odd(rng, ctx['modulation'][jj]))
    if level % 2:
        x[j] = (odd(rng, ctx['modulation'][j]), 0)
    if saturated:
        ped = rng.choice([PED_MAX, PED_MAX, PED_MAX - rng.randrange(16)])
    else:
        ped = rng.choice([0, rng.randrange(1 << 16), rng.randrange(256), PED_MAX])
    u_im = rng.randrange(-u_max() - 1, u_max() + 1)
    if level % 2 and j < ctx['layers']:
        u_im = centre(rng, ctx, j)
    return dict(invalid=0, ped=ped, parent_slot=slot, child_rank=rng.randrange(8), x=x,
                u_im=u_im)


def invalid_parent():
    return dict(invalid=1, ped=PED_MAX, parent_slot=31, child_rank=7, x=[(-1, -1)] * layers_max(),
                u_im=-1)


# element test

def pe_vectors(rng, level, count):
    j = level // 2
    vectors = []
    for index in range(count):
        kind = index % 8
        k = rng.choice([1, 2, 3, 4, 7, 8, 16, 31, 32, rng.randrange(1, KMAX + 1)])
        if kind == 0:
            modulation = [0] * layers_max()
        else:
            modulation = [used_modulation(rng) for _ in range(layers_max())]
        if level >= 2 and kind == 7:
            layers = rng.randrange(1, j + 1)
        else:
            layers = rng.randrange(j + 1, layers_max() + 1)
        style = rng.choice(['random', 'grid', 'flat', 'divisible', 'divisible'])
        narrow = rng.randrange(2) if level == 2 else None
        ctx = make_ctx(rng, layers, k, modulation, narrow, style)
        if rng.randrange(3) == 0:
            ctx['r_off'] = [(0, 0)] * offdiag_count()
        z_det = [(rng.randrange(-u_max() - 1, u_max() + 1), rng.randrange(-u_max() - 1, u_max() + 1))
                 for _ in range(layers_max())]
        if j < layers and level % 2 == 0:
            z_det[j] = (centre(rng, ctx, j), z_det[j][1])
        # the imaginary residual at its limits, carried to every child
        if BUILD['qam1024'] and level % 2 == 0 and rng.randrange(4) == 0:
            z_det[j] = (z_det[j][0], rng.choice([u_max(), -u_max() - 1]))
        saturated = kind == 5
        parents = []
        for slot in range(2 * ((k + 1) // 2)):
            if slot >= k or rng.randrange(5) == 0:
                parents.append(invalid_parent())
            else:
                parents.append(random_parent(rng, ctx, level, slot, saturated))
        gap = rng.choice([0, 0, 0, 1, 3])
        vectors.append((ctx, z_det, parents, gap))
    return vectors


def write_lines(path, words, width):
    with open(path, 'w') as handle:
        for word in words:
            handle.write(hex_word(word, width) + '\n')


def generate_pe(args):
    rng = random.Random(args.seed * 1000 + args.level)
    width = model.level_width(args.level)
    vectors = pe_vectors(rng, args.level, args.vectors)
    info, ctx_words, parent_words, expect_words = [], [], [], []
    for ctx, z_det, parents, gap in vectors:
        info.append(pack([(ctx['k'], 8), (gap, 8)]))
        ctx_words.append(level_slice(ctx, z_det, args.level // 2))
        for slot, parent in enumerate(parents):
            parent_words.append(pack_entry(parent))
            for child in model.children(ctx, z_det, args.level, parent, slot):
                expect_words.append(pack_entry(child))
        assert len(expect_words) == len(parent_words) * width
    os.makedirs(args.out, exist_ok=True)
    write_lines(os.path.join(args.out, 'count.hex'), [len(vectors)], 32)
    write_lines(os.path.join(args.out, 'info.hex'), info, 16)
    write_lines(os.path.join(args.out, 'ctx.hex'), ctx_words, LVL_CTX_W)
    write_lines(os.path.join(args.out, 'parent.hex'), parent_words, SURV_W)
    write_lines(os.path.join(args.out, 'expect.hex'), expect_words, SURV_W)


# lane test

def realistic_z(rng, ctx):
    x = [(odd(rng, ctx['modulation'][j]), odd(rng, ctx['modulation'][j]))
         for j in range(layers_max())]
    z_det = []
    for j in range(layers_max()):
        if j >= ctx['layers']:
            z_det.append((0, 0))
            continue
        re = ctx['r_diag'][j] * x[j][0]
        im = ctx['r_diag'][j] * x[j][1]
        for jj in range(j):
            rr, ri = ctx['r_off'][model.det_off(j, jj)]
            re += rr * x[jj][0] - ri * x[jj][1]
            im += rr * x[jj][1] + ri * x[jj][0]
        noise = ctx['r_diag'][j] // rng.choice([1, 2, 4, 16])
        re += rng.randrange(-noise, noise + 1)
        im += rng.randrange(-noise, noise + 1)
        z_det.append((model.sat(re, residual_width()), model.sat(im, residual_width())))
    return z_det


def correlated_vector(rng, k):
    """Every layer at the corner symbol and every off-diagonal entry in phase with it, no noise.

    The cancelled observation then reaches most of the widened z range, and the true vector
    must come out first."""
    count = layers_max()
    top = MOD_QAM1024 if BUILD['qam1024'] else (3 if BUILD['qam256'] else 2)
    ctx = make_ctx(rng, count, k, [top] * count, style='random')
    s_max = model.AXIS_POINTS[top] - 1
    magnitude = (1 << 14) - 1
    axis = rng.randrange(2)
    for index in range(offdiag_count()):
        ctx['r_off'][index] = (magnitude, -magnitude) if axis == 0 else (magnitude, magnitude)
    for j in range(count):
        r = rng.randrange(1 << 13, 1 << 14)
        ctx['r_diag'][j] = r
        ctx['beta'][j] = r * r
        ctx['rho'][j] = 0
    x = [(s_max, s_max)] * count
    z_det = []
    for j in range(count):
        re = ctx['r_diag'][j] * x[j][0]
        im = ctx['r_diag'][j] * x[j][1]
        for jj in range(j):
            rr, ri = ctx['r_off'][model.det_off(j, jj)]
            re += rr * x[jj][0] - ri * x[jj][1]
            im += rr * x[jj][1] + ri * x[jj][0]
        assert model.sat(re, residual_width()) == re and model.sat(im, residual_width()) == im
        z_det.append((re, im))
    return ctx, z_det, x


def lane_plan(rng, count):
    """K per vector: runs that rise directly and fall after the lane is empty."""
    plan = [16, 16, 1, 1, 2, 3, 4, 8, 16, 32, 32, 5, 9, 12, 31, 2, 2, 2, 6, 6, 16]
    while len(plan) < count:
        if rng.randrange(3) == 0:
            run = sorted(rng.randrange(1, KMAX + 1) for _ in range(rng.randrange(2, 6)))
        else:
            run = [rng.randrange(1, KMAX + 1)] * rng.randrange(1, 5)
        plan.extend(run)
    return plan[:count]


def layer_choices():
    """Layer counts of the lane test, the largest twice as often."""
    top = layers_max()
    return list(range(1, top + 1)) + [top]


def default_view(ctx, z_det):
    """The context and observation of a job of up to 4 layers as the default build sees them."""
    view = dict(ctx)
    view.pop('layers_max', None)
    view.pop('coarse', None)
    for key in ('modulation', 'perm', 'r_diag', 'beta', 'rho'):
        view[key] = ctx[key][:4]
    view['r_off'] = ctx['r_off'][:6]
    return view, z_det[:4]


def same_list(first, second):
    """Equal final lists as the lane gives them, without the parent slot, rank and u_im.

    The pass-through levels renumber the slot and rank. A residual beyond 22 bits saturates at
    22 or 23 bits, so the carried u_im of such an entry differs between the builds, but its PED
    saturates in both."""
    def key(entry):
        return (entry['invalid'], entry['ped'], padded(entry['x'], NUM_LAYERS_MAX, (0, 0)))
    return [key(entry) for entry in first] == [key(entry) for entry in second]


def generate_lane(args):
    rng = random.Random(args.seed)
    count = layers_max()
    plan = [args.k] * args.vectors if args.k else lane_plan(rng, args.vectors)
    vec_words, info, expect_words, lctx_words = [], [], [], []
    for index, k in enumerate(plan):
        if args.correlated:
            ctx, z_det, x = correlated_vector(rng, k)
            final = model.search(ctx, z_det)
            assert final[0]['x'] == x, 'the true vector is not the first survivor'
            info.append(pack([(k, 8), (0, 8)]))
            vec_words.append(pack_vec(ctx, z_det))
            lctx_words.append(pack_lctx(ctx))
            for position in range(2 * ((k + 1) // 2)):
                entry = final[position] if position < k else model.invalid_entry(position)
                expect_words.append(pack_entry(entry))
            continue
        if index < 4:
            layers, modulation = (4 if args.up_to_4 else count), [0] * count
        else:
            layers = rng.choice([1, 2, 3, 4, 4] if args.up_to_4 else layer_choices())
            modulation = [used_modulation(rng) for _ in range(count)]
            if index % 5 == 0:
                modulation = [modulation[0]] * count
        ctx = make_ctx(rng, layers, k, modulation,
                       style=rng.choice(['random', 'random', 'grid', 'divisible']))
        for j in range(layers, count):
            ctx['modulation'][j] = rng.randrange(5 if BUILD['qam1024'] else 4)
        if index % 3 == 0:
            z_det = [(rng.randrange(-u_max() - 1, u_max() + 1), rng.randrange(-u_max() - 1, u_max() + 1))
                     if j < layers else (0, 0) for j in range(count)]
        else:
            z_det = realistic_z(rng, ctx)
        if args.up_to_4:
            # the default build's rotation saturates z at 22 bits
            z_det = [(model.sat(re, 22), model.sat(im, 22)) for re, im in z_det]
            final = model.search(*default_view(ctx, z_det))
            assert same_list(final, model.search(ctx, z_det)), 'the builds differ'
        else:
            final = model.search(ctx, z_det)
        gap = rng.choice([0, 0, 0, 0, 1, 2, 7])
        if args.full_rate:
            gap = 0
        info.append(pack([(k, 8), (gap, 8)]))
        vec_words.append(pack_vec(ctx, z_det))
        lctx_words.append(pack_lctx(ctx))
        for position in range(2 * ((k + 1) // 2)):
            entry = final[position] if position < k else model.invalid_entry(position)
            expect_words.append(pack_entry(entry))
    os.makedirs(args.out, exist_ok=True)
    write_lines(os.path.join(args.out, 'count.hex'), [len(info)], 32)
    write_lines(os.path.join(args.out, 'info.hex'), info, 16)
    write_lines(os.path.join(args.out, 'vec.hex'), vec_words, VEC_W)
    write_lines(os.path.join(args.out, 'lctx.hex'), lctx_words, LCTX_W)
    write_lines(os.path.join(args.out, 'expect.hex'), expect_words, SURV_W)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('unit', choices=['pe', 'lane'])
    parser.add_argument('--level', type=int, default=0)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--vectors', type=int, default=200)
    parser.add_argument('--k', type=int, default=0, help='one K for every lane vector')
    parser.add_argument('--full-rate', action='store_true',
                        help='every lane vector offered as soon as the lane takes it')
    parser.add_argument('--up-to-4', action='store_true',
                        help='jobs of 1 to 4 layers, expected from the default build')
    parser.add_argument('--correlated', action='store_true',
                        help='noise-free lane vectors with the largest cancelled observation')
    parser.add_argument('--out', required=True)
    parser.add_argument('--build', action='append', default=[], metavar='NAME=VALUE',
                        help='build parameter as in the testbench')
    args = parser.parse_args()
    for item in args.build:
        name, _, value = item.partition('=')
        if name not in BUILD_KEYS:
            parser.error('unknown build parameter %s' % name)
        model.DEFAULT_BUILD[BUILD_KEYS[name]] = int(value)
        BUILD[BUILD_KEYS[name]] = int(value)
    if args.unit == 'pe':
        generate_pe(args)
    else:
        generate_lane(args)


if __name__ == '__main__':
    main()
