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
MOD_QAM1024 = 4


def axis_points(modulation):
    # 2, 4, 8, 16 and 32 points per axis for QPSK to 1024-QAM
    return 2 << modulation


def axis_values(modulation):
    s_max = axis_points(modulation) - 1
    return list(range(-s_max, s_max + 1, 2))


def random_symbol(rng, modulation):
    values = axis_values(modulation)
    return (rng.choice(values), rng.choice(values))


def make_ctx(rng, layers, modulation, perm, bit_order, llr_w, pad=0, noise=None, scale=None,
             clip=None, layers_max=NUM_LAYERS):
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
                r_diag=[0] * layers_max, r_off=[(0, 0)] * len(anp_model.off_pairs(layers_max)),
                beta=[0] * layers_max, rho=[0] * layers_max,
                llr_scale=scale, llr_clip=clip, bit_order=bit_order, ns_mant=noise[0],
                ns_exp=noise[1], job_id=rng.randrange(256), last=rng.randrange(2), pad=pad,
                spread=spread, layers_max=layers_max)


def make_list(rng, ctx, k, style, noise_range=15, ml=None):
    """A sorted final list of k entries with an invalid tail."""
    layers = ctx['layers']
    layers_max = ctx['layers_max']
    mods = ctx['modulation']
    if style == 'single':
        valid_count = 1
    elif style == 'full':
        valid_count = k
    else:
        valid_count = rng.randint(1, k)
    if ml is None:
        ml = [random_symbol(rng, mods[j]) if j < layers else (0, 0) for j in range(layers_max)]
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
                            x=[(rng.choice(range(-noise_range, noise_range + 1, 2)),
                                rng.choice(range(-noise_range, noise_range + 1, 2)))
                               for _ in range(layers_max)],
                            u_im=rng.randrange(-(1 << 21), 1 << 21)))
    return entries


def gray_bits(value, bits):
    """Label bits a0 to a(b-1) of one axis value, TS 38.211 clause 5.1."""
    label = [1 if value < 0 else 0]
    magnitude = -value if value < 0 else value
    for n in range(1, bits):
        threshold = 2 ** (bits - n)
        label.append(1 if magnitude > threshold else 0)
        magnitude = magnitude - threshold if magnitude > threshold else threshold - magnitude
    return label


def slot_bits(ctx, symbols, layer_slots):
    """Label bit of every m_out slot a layer fills, None for the others."""
    out = [None] * (ctx['layers_max'] * layer_slots)
    for index in range(ctx['layers']):
        layer = ctx['perm'][index]
        bits = axis_points(ctx['modulation'][index]).bit_length() - 1
        re_bits = gray_bits(symbols[index][0], bits)
        im_bits = gray_bits(symbols[index][1], bits)
        if ctx['bit_order']:
            ordered = re_bits + im_bits
        else:
            ordered = [label for pair in zip(re_bits, im_bits) for label in pair]
        for position, label in enumerate(ordered):
            out[layer_slots * layer + position] = label
    return out


def spec_llr(ctx, final, soft, layer_slots):
    """Results written from the LLR generation rules, apart from the model."""
    slots = ctx['layers_max'] * layer_slots
    valid = [entry for entry in final if not entry['invalid']]
    ml = valid[0]
    ml_bits = slot_bits(ctx, ml['x'], layer_slots)
    others = [(entry['ped'], slot_bits(ctx, entry['x'], layer_slots)) for entry in valid[1:]]
    result = dict(llr=[0] * slots, hard=[bit or 0 for bit in ml_bits],
                  ped_sat=int(any(entry['ped'] == PED_MAX for entry in valid)), clip_count=0)
    if not soft:
        return result
    clip = ctx['llr_clip']
    for slot, bit in enumerate(ml_bits):
        if bit is None:
            continue
        counter = [ped for ped, bits in others if bits[slot] != bit]
        if counter:
            delta = counter[0] - ml['ped']
            exponent = ctx['ns_exp']
            scaled = (delta * ctx['ns_mant'] * ctx['llr_scale'] + 2 ** (exponent + 3)) // 2 ** (
                exponent + 4)
            clipped = scaled > clip
            magnitude = clip if clipped else scaled
        else:
            clipped = True
            magnitude = clip
        result['clip_count'] += int(clipped)
        result['llr'][slot] = -magnitude if bit else magnitude
    return result


def extrinsic_llr(ctx, final, codes, layer_slots):
    """Extrinsic results of a prior vector, written from the rules of the a-priori input build."""
    slots = ctx['layers_max'] * layer_slots
    valid = [entry for entry in final if not entry['invalid']]
    ml = valid[0]
    ml_bits = slot_bits(ctx, ml['x'], layer_slots)
    others = [(entry['ped'], slot_bits(ctx, entry['x'], layer_slots)) for entry in valid[1:]]
    result = dict(llr=[0] * slots, hard=[bit or 0 for bit in ml_bits],
                  ped_sat=int(any(entry['ped'] == PED_MAX for entry in valid)), clip_count=0)
    clip = ctx['llr_clip']
    for slot, bit in enumerate(ml_bits):
        if bit is None:
            continue
        sign = -1 if bit else 1
        counter = [ped for ped, bits in others if bits[slot] != bit]
        if not counter or counter[0] == PED_MAX:
            result['llr'][slot] = sign * clip
            result['clip_count'] += 1
            continue
        delta = counter[0] - ml['ped']
        value = ((delta * ctx['ns_mant'] * ctx['llr_scale']) >> ctx['ns_exp']) - sign * 16 * codes[slot]
        magnitude = (abs(value) + 8) >> 4
        kept = min(magnitude, clip)
        result['llr'][slot] = sign * kept if value >= 0 else -sign * kept
        result['clip_count'] += int(magnitude > clip)
    return result


def prior_codes(rng, ctx, final, llr_w, layer_slots, style):
    """Clipped codes of the slots a prior vector reads, noise in the others."""
    slots = ctx['layers_max'] * layer_slots
    clip = ctx['llr_clip']
    ml_bits = slot_bits(ctx, [e for e in final if not e['invalid']][0]['x'], layer_slots)
    codes = []
    for slot in range(slots):
        bit = ml_bits[slot]
        if bit is None or not ctx['prior_en']:
            # slots a vector does not read carry noise that must be ignored
            codes.append(rng.randrange(-(1 << (llr_w - 1)), 1 << (llr_w - 1)))
        elif style == 'agree':
            codes.append(-clip if bit else clip)
        elif style == 'oppose':
            codes.append(clip if bit else -clip)
        elif style == 'zero':
            codes.append(0)
        elif style == 'small':
            codes.append(rng.randint(-min(clip, 3), min(clip, 3)))
        else:
            codes.append(rng.choice([0, clip, -clip, rng.randint(-clip, clip)]))
    return codes


def expected(ctx, final, soft, qam1024=0):
    slots = anp_model.out_bits(qam1024, ctx['layers_max'])
    if ctx['pad']:
        return dict(llr=[0] * slots, hard=[0] * slots, ped_sat=0, clip_count=0)
    result = anp_model.llr(dict(ctx, qam1024=qam1024), final, soft=bool(soft))
    # the model and the rules written out here must agree on every vector
    if result != spec_llr(ctx, final, soft, anp_model.bits_per_layer(qam1024)):
        sys.exit('the model and the rules of LLR generation disagree')
    return result


def cases(rng, llr_w, count, qam256=1, qam1024=0):
    out = []
    modulations = 5 if qam1024 else 4
    noise_range = 31 if qam1024 else 15

    def add(ctx, k, style, gap=None, ml=None):
        if gap is None:
            gap = rng.choice([0, 0, 0, 1, 2, rng.randrange(8)])
        if not qam256:
            # a build without 256-QAM takes 64-QAM in its place
            ctx['modulation'] = [min(mod, 2) for mod in ctx['modulation']]
        ctx['k'] = k
        out.append((ctx, make_list(rng, ctx, k, style, noise_range, ml), gap))

    # every modulation, both bit orders
    for modulation in range(modulations):
        for bit_order in range(2):
            for style in ('random', 'close', 'full'):
                ctx = make_ctx(rng, 4, [modulation] * 4, [0, 1, 2, 3], bit_order, llr_w)
                add(ctx, 16, style)

    # every permutation of four layers
    for perm in itertools.permutations(range(4)):
        ctx = make_ctx(rng, 4, [rng.randrange(modulations) for _ in range(4)], perm, rng.randrange(2),
                       llr_w)
        add(ctx, rng.choice([8, 16, 32]), rng.choice(['random', 'close']))

    # fewer layers
    for layers in (1, 2, 3):
        for perm in itertools.permutations(range(layers)):
            mods = [rng.randrange(modulations) for _ in range(layers)] + [0] * (4 - layers)
            ctx = make_ctx(rng, layers, mods, list(perm) + [0] * (4 - layers),
                           rng.randrange(2), llr_w)
            add(ctx, rng.choice([4, 7, 16]), rng.choice(['random', 'close', 'full']))

    # lists of one entry and odd lengths
    for k in (1, 2, 3, 5, 31):
        ctx = make_ctx(rng, 4, [rng.randrange(modulations) for _ in range(4)], [3, 1, 0, 2], 0, llr_w)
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
            ctx = make_ctx(rng, 4, [rng.randrange(modulations) for _ in range(4)], [1, 2, 3, 0],
                           rng.randrange(2), llr_w)
            add(ctx, 16, style)

    if qam1024:
        # 1024-QAM beside every other modulation, in every layer position
        for modulation in range(4):
            for position in range(4):
                mods = [MOD_QAM1024] * 4
                mods[position] = modulation
                ctx = make_ctx(rng, 4, mods, rng.sample(range(4), 4), rng.randrange(2), llr_w)
                add(ctx, rng.choice([8, 16, 32]), rng.choice(['random', 'close', 'full']))
        # lists too short or too alike to give every bit a counter-hypothesis
        for bit_order in range(2):
            for style in ('single', 'close', 'close'):
                ctx = make_ctx(rng, rng.randint(1, 4), [MOD_QAM1024] * 4, [0, 1, 2, 3], bit_order,
                               llr_w)
                ctx['perm'] = list(range(ctx['layers'])) + [0] * (4 - ctx['layers'])
                add(ctx, rng.choice([2, 3, 4]), style)
        # every axis value as the ML candidate's, on both axes of every layer
        for value in axis_values(MOD_QAM1024):
            ctx = make_ctx(rng, 4, [MOD_QAM1024] * 4, [3, 2, 1, 0], rng.randrange(2), llr_w)
            ml = [(value, -value), (-value, value), (value, value), (-value, -value)]
            add(ctx, 16, rng.choice(['random', 'full']), ml=ml)
        for noise in ((0xFFFF, 0), (1, 49), (0xFFFF, 49)):
            ctx = make_ctx(rng, 4, [MOD_QAM1024, 3, MOD_QAM1024, 0], [0, 2, 1, 3], 1, llr_w,
                           noise=noise)
            add(ctx, 32, 'random')

    # pad vectors between ordinary ones
    for _ in range(4):
        ctx = make_ctx(rng, 4, [2, 2, 2, 2], [0, 1, 2, 3], 0, llr_w, pad=1)
        ctx['last'] = 1
        add(ctx, 16, 'random')

    # back-to-back short lists
    for _ in range(6):
        ctx = make_ctx(rng, rng.randint(1, 4), [rng.randrange(modulations) for _ in range(4)], [0, 1, 2, 3],
                       0, llr_w)
        ctx['perm'] = list(range(ctx['layers'])) + [0] * (4 - ctx['layers'])
        add(ctx, rng.choice([1, 2]), 'random', gap=0)

    # random mix
    while len(out) < count:
        layers = rng.randint(1, 4)
        perm = rng.sample(range(layers), layers) + [0] * (4 - layers)
        mods = [rng.randrange(modulations) for _ in range(layers)] + [0] * (4 - layers)
        ctx = make_ctx(rng, layers, mods, perm, rng.randrange(2), llr_w,
                       pad=int(rng.random() < 0.05))
        k = rng.choice([1, 2, 4, 8, 16, 32, rng.randint(1, 32)])
        add(ctx, k, rng.choice(['random', 'random', 'close', 'full', 'ties', 'saturated']))
    return out


def cases_wide(rng, llr_w, count, qam256=1, qam1024=0, layers_max=8):
    out = []
    modulations = 5 if qam1024 else 4
    largest = MOD_QAM1024 if qam1024 else (3 if qam256 else 2)
    noise_range = 31 if qam1024 else 15

    def ctx_of(layers, modulation, perm, bit_order, **options):
        modulation = list(modulation) + [0] * (layers_max - len(modulation))
        perm = list(perm) + [0] * (layers_max - len(perm))
        return make_ctx(rng, layers, modulation, perm, bit_order, llr_w, layers_max=layers_max,
                        **options)

    def add(ctx, k, style, gap=None, ml=None):
        if gap is None:
            gap = rng.choice([0, 0, 0, 1, 2, rng.randrange(8)])
        if not qam256:
            ctx['modulation'] = [min(mod, 2) for mod in ctx['modulation']]
        ctx['k'] = k
        out.append((ctx, make_list(rng, ctx, k, style, noise_range, ml), gap))

    def random_mods(layers):
        return [rng.randrange(modulations) for _ in range(layers)]

    # K=1 with every layer at the largest modulation, so that every llr is clipped
    for bit_order in range(2):
        for _ in range(3):
            ctx = ctx_of(layers_max, [largest] * layers_max, rng.sample(range(layers_max), layers_max),
                         bit_order)
            add(ctx, 1, 'random')
        ctx = ctx_of(layers_max, [largest] * layers_max, range(layers_max), bit_order)
        add(ctx, rng.choice([2, 3, 16]), 'single')

    # every modulation, both bit orders
    for modulation in range(modulations):
        for bit_order in range(2):
            for style in ('random', 'close', 'full'):
                ctx = ctx_of(layers_max, [modulation] * layers_max, range(layers_max), bit_order)
                add(ctx, 16, style)

    # permutations of all layers, the reversal among them
    perms = [list(reversed(range(layers_max)))]
    perms += [rng.sample(range(layers_max), layers_max) for _ in range(40)]
    for perm in perms:
        ctx = ctx_of(layers_max, random_mods(layers_max), perm, rng.randrange(2))
        add(ctx, rng.choice([8, 16, 32]), rng.choice(['random', 'close']))

    # every layer count, with layers placed past the fourth
    for layers in range(1, layers_max + 1):
        for _ in range(4):
            perm = rng.sample(range(layers_max), layers)
            ctx = ctx_of(layers, random_mods(layers), perm, rng.randrange(2))
            add(ctx, rng.choice([1, 4, 7, 16]), rng.choice(['random', 'close', 'full']))

    # lists of one entry and odd lengths
    for k in (1, 2, 3, 5, 31):
        ctx = ctx_of(layers_max, random_mods(layers_max), rng.sample(range(layers_max), layers_max),
                     0)
        add(ctx, k, 'random')

    # zero noise, the lowest exponent, scale limits and saturated peds
    for noise in ((0xFFFF, 0), (0xFFFF, 1), (1, 49), (0xFFFF, 49), (rng.randrange(1 << 16), 0)):
        ctx = ctx_of(layers_max, random_mods(layers_max), rng.sample(range(layers_max), layers_max),
                     0, noise=noise)
        add(ctx, 32, 'random')
    for scale in (0, 1, 255):
        ctx = ctx_of(layers_max, [1] * layers_max, range(layers_max), 1, scale=scale)
        add(ctx, 16, 'random')
    for style in ('saturated', 'ties'):
        for _ in range(3):
            ctx = ctx_of(layers_max, random_mods(layers_max),
                         rng.sample(range(layers_max), layers_max), rng.randrange(2))
            add(ctx, 16, style)

    if qam1024:
        # 1024-QAM beside every other modulation, in every layer position
        for modulation in range(4):
            for position in range(layers_max):
                mods = [MOD_QAM1024] * layers_max
                mods[position] = modulation
                ctx = ctx_of(layers_max, mods, rng.sample(range(layers_max), layers_max),
                             rng.randrange(2))
                add(ctx, rng.choice([8, 16, 32]), rng.choice(['random', 'close', 'full']))
        # every axis value as the ML candidate's
        for value in axis_values(MOD_QAM1024):
            ctx = ctx_of(layers_max, [MOD_QAM1024] * layers_max,
                         list(reversed(range(layers_max))), rng.randrange(2))
            ml = [(value, -value), (-value, value), (value, value), (-value, -value)] * (
                layers_max // 4)
            add(ctx, 16, rng.choice(['random', 'full']), ml=ml)

    # pad vectors between ordinary ones
    for _ in range(4):
        ctx = ctx_of(layers_max, [2] * layers_max, range(layers_max), 0, pad=1)
        ctx['last'] = 1
        add(ctx, 16, 'random')

    # back-to-back short lists
    for _ in range(8):
        layers = rng.randint(1, layers_max)
        ctx = ctx_of(layers, random_mods(layers), rng.sample(range(layers_max), layers), 0)
        add(ctx, rng.choice([1, 2]), 'random', gap=0)

    # random mix
    while len(out) < count:
        layers = rng.randint(1, layers_max)
        ctx = ctx_of(layers, random_mods(layers), rng.sample(range(layers_max), layers),
                     rng.randrange(2), pad=int(rng.random() < 0.05))
        k = rng.choice([1, 2, 4, 8, 16, 32, rng.randint(1, 32)])
        add(ctx, k, rng.choice(['random', 'random', 'close', 'full', 'ties', 'saturated']))
    return out


def add_priors(rng, vectors, llr_w, qam1024):
    """Prior flags and codes for every vector of a prior build."""
    layer_slots = anp_model.bits_per_layer(qam1024)
    out = []
    for index, (ctx, final, gap) in enumerate(vectors):
        ctx = dict(ctx, prior_en=int(rng.random() < 0.75))
        style = ('agree', 'oppose', 'zero', 'small', 'mixed')[index % 5]
        codes = prior_codes(rng, ctx, final, llr_w, layer_slots, style)
        out.append((ctx, final, gap, codes))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--llr-w', type=int, default=8)
    parser.add_argument('--soft', type=int, default=1)
    parser.add_argument('--qam256', type=int, default=1)
    parser.add_argument('--qam1024', type=int, default=0)
    parser.add_argument('--layers-max', type=int, default=NUM_LAYERS, choices=(4, 8))
    parser.add_argument('--prior', type=int, default=0)
    parser.add_argument('--count', type=int, default=600)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    if args.layers_max > NUM_LAYERS:
        vectors = cases_wide(rng, args.llr_w, args.count, args.qam256, args.qam1024, args.layers_max)
    else:
        vectors = cases(rng, args.llr_w, args.count, args.qam256, args.qam1024)
    if args.prior:
        vectors = add_priors(rng, vectors, args.llr_w, args.qam1024)
    else:
        vectors = [(ctx, final, gap, None) for ctx, final, gap in vectors]
    lines.append(str(len(vectors)))
    for ctx, final, gap, codes in vectors:
        stream = list(final)
        if len(stream) % 2:
            stream.append(anp_model.invalid_entry(layers_max=ctx['layers_max']))
        head = [gap, len(stream) // 2, ctx['layers']] + ctx['modulation'] + ctx['perm'] + [
            ctx['llr_scale'], ctx['llr_clip'], ctx['bit_order'], ctx['ns_mant'], ctx['ns_exp'],
            ctx['job_id'], ctx['last'], ctx['pad']]
        if codes is not None:
            head += [ctx['prior_en']] + codes
        lines.append(' '.join(str(v) for v in head))
        for entry in stream:
            fields = [entry['invalid'], entry['ped'], entry['parent_slot'], entry['child_rank']]
            for re, im in entry['x']:
                fields += [re, im]
            fields.append(entry['u_im'])
            lines.append(' '.join(str(v) for v in fields))
        if codes is not None and ctx['prior_en'] and not ctx['pad']:
            result = extrinsic_llr(ctx, final, codes, anp_model.bits_per_layer(args.qam1024))
            # zero priors give the rule of LLR generation
            if not any(codes[slot] for slot, bit in enumerate(
                    slot_bits(ctx, final[0]['x'], anp_model.bits_per_layer(args.qam1024)))
                       if bit is not None):
                if not any(entry['ped'] == PED_MAX for entry in final[1:] if not entry['invalid']):
                    if result != expected(ctx, final, args.soft, args.qam1024):
                        sys.exit('zero priors and the rule of LLR generation disagree')
        else:
            result = expected(ctx, final, args.soft, args.qam1024)
        tail = result['llr'] + result['hard'] + [result['ped_sat'], result['clip_count']]
        lines.append(' '.join(str(int(v)) for v in tail))
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
