#!/usr/bin/env python3
import argparse
import itertools
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402
from check_independent import Report, h_ints, rayleigh, transmit, y_ints  # noqa: E402

RX_POWER = 0.0625
ENERGY = (2, 10, 42, 170, 682)
PRIOR_BUILD = dict(prior_input=1)


# stimulus

def grid_symbols(rng, mods):
    out = []
    for mod in mods:
        points = m.AXIS_POINTS[mod]
        re, im = rng.integers(0, points, 2) * 2 - (points - 1)
        out.append((int(re), int(im)))
    return out


def slot_labels(sym, mods, bit_order, qam1024=0, layers_max=4):
    # label bit of every slot of the sent vector, None where the job has no bit
    per_layer = m.bits_per_layer(qam1024)
    labels = [None] * m.out_bits(qam1024, layers_max)
    for layer, (s, mod) in enumerate(zip(sym, mods)):
        for b, bit in enumerate(m.layer_bits(s, mod, bit_order)):
            labels[per_layer * layer + b] = bit
    return labels


def gaussian_codes(rng, labels, sigma_a, scale, junk=True):
    # consistent gaussian a-priori llrs of the sent bits, in codes of scale/16 per natural unit
    codes = []
    for bit in labels:
        if bit is None:
            codes.append(int(rng.integers(-128, 128)) if junk else 0)
            continue
        nat = (1 - 2 * bit) * sigma_a ** 2 / 2 + sigma_a * rng.standard_normal()
        codes.append(int(np.clip(np.round(nat * scale / 16), -128, 127)))
    return codes


def prior_kind(rng, labels, scale, clip):
    kind = rng.choice(['gaussian', 'gaussian', 'uniform', 'agree', 'oppose', 'zero', 'sparse'])
    if kind == 'gaussian':
        return gaussian_codes(rng, labels, float(rng.uniform(0.5, 6)), scale)
    codes = [int(rng.integers(-128, 128)) for _ in labels]
    if kind == 'agree':
        codes = [clip * (1 - 2 * b) if b is not None else c for b, c in zip(labels, codes)]
    elif kind == 'oppose':
        codes = [-clip * (1 - 2 * b) if b is not None else c for b, c in zip(labels, codes)]
    elif kind == 'zero':
        codes = [0] * len(labels)
    elif kind == 'sparse':
        codes = [c if rng.random() < 0.2 else 0 for c in codes]
    return codes


def prepare(entry, yq, cfg, codes):
    ctx = m.context(entry, cfg, 0, 0, 0)
    z_det = m.det_order(m.rotate(entry, yq, cfg), cfg['layers'])
    pcode = m.clip_codes(codes, cfg)
    final = m.search(ctx, z_det, m.prior_map(pcode, entry, cfg))
    return ctx, z_det, pcode, final


# exhaustive max-log map with the fixed-point metric. The increments and penalties are never negative,
# so the level-by-level saturation equals one saturation of the whole sum.

def map_metric(ctx, z_det, entry, symbols, codes):
    width = m.u_width(*m.width_args(ctx.get('qam1024', 0), ctx.get('layers_max', 4)))
    shift = 17 - ctx['ped_unit'] + ctx.get('coarse', 0)
    total = 0
    for j in range(ctx['layers']):
        ur, ui = z_det[j]
        for jj in range(j):
            rr, ri = ctx['r_off'][m.det_off(j, jj)]
            xr, xi = symbols[jj]
            ur -= rr * xr - ri * xi
            ui -= rr * xi + ri * xr
        ur, ui = m.sat(ur, width), m.sat(ui, width)
        s_max = m.AXIS_POINTS[ctx['modulation'][j]] - 1
        for v0, s in ((ur, symbols[j][0]), (ui, symbols[j][1])):
            e = v0 - ctx['r_diag'][j] * s
            total += (e * e + ctx['beta'][j] * (s_max * s_max - s * s)) >> shift
    clip = ctx['llr_clip']
    for slot, bit in enumerate(m.symbol_bits(ctx, symbols)):
        if bit is None:
            continue
        code = max(-clip, min(clip, codes[slot]))
        if bit != int(code < 0):
            total += m.rnd(abs(code) * entry['prior_wm'], 5)
    return min(0xFFFF, total)


def all_points(mod):
    s_max = m.AXIS_POINTS[mod] - 1
    axis = range(-s_max, s_max + 1, 2)
    return [(a, b) for a in axis for b in axis]


def check_map(report, rng, vectors):
    for mod in (0, 1):
        points = all_points(mod)
        worse = ties = hard_diff = narrow = 0
        for n in range(vectors):
            scale = int(rng.choice([1, 3, 16, 40, 64, 128, 255]))
            clip = int(rng.choice([127, 60, 12]))
            bit_order = int(rng.integers(0, 2))
            cfg = m.make_cfg(layers=2, antennas=2, modulation=[mod] * 4, k=32, llr_scale=scale, llr_clip=clip,
                             bit_order=bit_order, prior_en=1)
            snr = [None, -3, 0, 4, 8, 12, 16, 20, 30][n % 9]
            h = rayleigh(rng, 2, 2) * float(rng.choice([1.0, 1.0, 0.25, 2.0]))
            sym = grid_symbols(rng, [mod, mod])
            y, noise = transmit(rng, h, sym, [mod, mod], snr)
            hq, yq = h_ints(h), y_ints(y)
            codes = prior_kind(rng, slot_labels(sym, [mod, mod], bit_order), scale, clip)
            entry = m.qr_group(hq, noise, cfg)
            ctx, z_det, pcode, final = prepare(entry, yq, cfg, codes)
            narrow += ctx['narrow']
            metrics = {pair: map_metric(ctx, z_det, entry, list(pair), codes)
                       for pair in itertools.product(points, points)}
            best = min(metrics.values())
            winners = [pair for pair, val in metrics.items() if val == best]
            if final[0]['ped'] != best or tuple(final[0]['x'][:2]) not in winners:
                worse += 1
            ties += len(winners) > 1
            if len(winners) == 1:
                hard = m.llr(ctx, final, True, pcode)['hard']
                want = [b if b is not None else 0 for b in m.symbol_bits(ctx, list(winners[0]))]
                hard_diff += hard != want
        name = ('QPSK', '16-QAM')[mod]
        report.expect(worse == 0 and hard_diff == 0,
                      'map: 2x2 %s K=32 (narrow in %d), %d vectors at zero noise and -3 to 30 dB, LLR_SCALE 1 to '
                      '255, gaussian, uniform, agreeing, opposing, zero and sparse priors: first entry reaches the '
                      'exhaustive max-log MAP minimum of the fixed-point metric in every vector (%d with tied '
                      'minima), hard bits equal the unique MAP vector; %d differ'
                      % (name, narrow, vectors, ties, worse + hard_diff))


def check_finding28(report):
    # 2x2 16-QAM at K=32 (narrow). Layer 0 is weak and detected second, its real axis at -0.8 with a gain of
    # one natural unit per squared symbol unit, and priors of 10 natural units towards -3 on both of its bits.
    sigma2 = 2.0 ** -10
    noise = int(round(sigma2 * (1 << 20)))
    gain0 = np.sqrt(sigma2 * ENERGY[1])
    h = np.array([[gain0, 0], [0, 0.5]], complex)
    x = np.array([(-0.8 + 1j) / np.sqrt(ENERGY[1]), (3 + 3j) / np.sqrt(ENERGY[1])])
    y = h @ x
    cfg = m.make_cfg(layers=2, antennas=2, modulation=[1] * 4, k=32, llr_scale=16, llr_clip=127, prior_en=1)
    codes = [0] * 32
    codes[0] = codes[2] = -10
    entry = m.qr_group(h_ints(h), noise, cfg)
    ctx, z_det, pcode, final = prepare(entry, y_ints(y), cfg, codes)
    points = all_points(1)
    metrics = {pair: map_metric(ctx, z_det, entry, list(pair), codes) for pair in itertools.product(points, points)}
    best = min(metrics.values())
    winners = [pair for pair, val in metrics.items() if val == best]
    j = ctx['perm'].index(0)
    parent = dict(invalid=0, ped=0, parent_slot=0, child_rank=0, x=[(3, 3), (0, 0), (0, 0), (0, 0)], u_im=0)
    v0 = m.residual(ctx, z_det, 1, parent['x'])[0]
    order = m.axis_order(v0 * ctx['r_diag'][1], ctx['rho'][1], 3)
    layer_x = final[0]['x'][j]
    report.expect(ctx['narrow'] == 1 and j == 1 and layer_x[0] == -3 and tuple(final[0]['x'][:2]) in winners
                  and order[:2] == [-1, 1] and order[2] == -3,
                  'finding 33: 2x2 16-QAM K=32 with narrow, layer 0 at -0.8 and priors of 10 units towards -3: the '
                  'model decides %+d on that axis, the exhaustive MAP minimum; the two nearest points %s would '
                  'have left it out' % (layer_x[0], order[:2]))


# extrinsic llrs against floating-point max-log over the same final list

def float_metric(hq, yq, ctx, x, layers, antennas, sigma2):
    hf = np.array([[complex(*hq[a][l]) for l in range(layers)] for a in range(antennas)]) / 32768
    yf = np.array([complex(*yq[a]) for a in range(antennas)]) / 32768
    sym = np.zeros(layers, complex)
    for j in range(layers):
        sym[ctx['perm'][j]] = complex(*x[j]) / np.sqrt(ENERGY[ctx['modulation'][j]])
    return float(np.sum(np.abs(yf - hf @ sym) ** 2) / sigma2)


def extrinsic_errors(hq, yq, noise, entry, cfg, codes, stats):
    """Fixed-point extrinsic llrs before the clip against float max-log over the model's final list, in
    natural units. The tolerance of each bit follows from the arithmetic:
    * the floors of the 2N increments put each path below its exact sum by less than 2N PED LSB,
    * each penalty is within half an LSB of |L| W,
    * the output rounds to half a code, which is 8/F natural units,
    * the QR and the quantized R move the channel part by up to 0.5 units and 1% (as for model_llr_1024),
    * rm and Wm are rounded at 128 or more, which moves the prior part by 0.4% each, and by 0.5/Wm where
      the PED unit clamps and Wm is small."""
    layers, antennas, scale = cfg['layers'], cfg['antennas'], cfg['llr_scale']
    ctx, z_det, pcode, final = prepare(entry, yq, cfg, codes)
    wide = dict(ctx, llr_clip=1 << 40)
    fixed = m.llr(wide, final, True, pcode)['llr']
    valid = [e for e in final if not e['invalid']]
    if any(e['ped'] == 0xFFFF for e in valid):
        stats['skipped_sat'] += 1
        return []
    noise_exp = cfg['noise_exp'] if cfg.get('qam1024', 0) else 0
    sigma2 = max(noise, 1) / float(1 << (20 + noise_exp))
    lsb_per_unit = 2.0 ** ctx['ns_exp'] / ctx['ns_mant']
    labels = [m.symbol_bits(ctx, e['x']) for e in valid]
    channel = [float_metric(hq, yq, ctx, e['x'], layers, antennas, sigma2) for e in valid]
    penalized = [[bit is not None and bit != int(pcode[s] < 0) and pcode[s] != 0 for s, bit in enumerate(lab)]
                 for lab in labels]
    prior = [sum(abs(pcode[s]) * 16.0 / scale for s, pen in enumerate(p) if pen) for p in penalized]
    total = [c + p for c, p in zip(channel, prior)]
    errors = []
    for slot, bit in enumerate(labels[0]):
        if bit is None:
            continue
        others = [i for i in range(len(valid)) if labels[i][slot] != bit]
        if not others:
            stats['no_counter'] += 1
            continue
        same = [i for i in range(len(valid)) if labels[i][slot] == bit]
        best_other = min(others, key=lambda i: total[i])
        best_same = min(same, key=lambda i: total[i])
        sg = -1 if bit else 1
        want = sg * (total[best_other] - total[best_same]) - pcode[slot] * 16.0 / scale
        got = fixed[slot] * 16.0 / scale
        counter = others[0]
        n_pen = sum(penalized[0]) + sum(penalized[counter])
        d_channel = abs(channel[best_other] - channel[best_same])
        d_prior = abs(prior[best_other] - prior[best_same])
        bound = ((2 * layers + 0.5 * n_pen) / lsb_per_unit + 8.0 / scale + 0.5 + 0.01 * d_channel
                 + (0.008 + 0.5 / max(entry['prior_wm'], 1)) * d_prior)
        errors.append((abs(got - want), bound, want, got, bit))
    return errors


def coded_noise(snr, qam1024):
    # the 1024-qam build takes the largest NOISE_EXP that keeps the noise value below 2^15
    sigma2 = RX_POWER / 10 ** (snr / 10)
    noise_exp = 0
    while qam1024 and noise_exp < 15 and sigma2 * (1 << (21 + noise_exp)) < 1 << 15:
        noise_exp += 1
    return int(min(0xFFFF, round(sigma2 * (1 << (20 + noise_exp))))), noise_exp


def run_extrinsic(rng, name, mods, layers, antennas, k, snrs, scale, vectors, prior, report, qam1024=0):
    stats = dict(skipped_sat=0, no_counter=0)
    checked = fails = flips = 0
    worst = 0.0
    worst_ratio = 0.0
    clamped = 0
    for n in range(vectors):
        snr = snrs[n % len(snrs)]
        bit_order = int(rng.integers(0, 2))
        noise, noise_exp = coded_noise(snr, qam1024)
        cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods, k=k, llr_scale=scale, llr_clip=127,
                         bit_order=bit_order, noise_exp=noise_exp, qam1024=qam1024, prior_en=1)
        h = rayleigh(rng, layers, antennas)
        sym = grid_symbols(rng, mods[:layers])
        y, _ = transmit(rng, h, sym, mods[:layers], snr)
        hq, yq = h_ints(h), y_ints(y)
        labels = slot_labels(sym, mods[:layers], bit_order, qam1024)
        codes = prior(rng, labels)
        entry = m.qr_group(hq, noise, cfg)
        clamped += entry['ped_unit'] in (m.PED_UNIT_MIN, m.PED_UNIT_MAX)
        for err, bound, want, got, bit in extrinsic_errors(hq, yq, noise, entry, cfg, codes, stats):
            checked += 1
            fails += err > bound
            flips += (want > 2 and got < -2) or (want < -2 and got > 2)
            worst = max(worst, err)
            worst_ratio = max(worst_ratio, err / bound)
    report.expect(fails == 0 and checked > 0,
                  'extrinsic: %s, %d vectors, LLR_SCALE %d, %d LLRs checked, %d outside the bound, worst %.2f '
                  'natural units (%.0f%% of its bound), %d sign flips beyond 2 units, %d bits without a '
                  'counter-hypothesis, %d lists with a saturated PED left out, %d groups with a clamped PED unit'
                  % (name, vectors, scale, checked, fails, worst, 100 * worst_ratio, flips, stats['no_counter'],
                     stats['skipped_sat'], clamped))
    return checked, fails


def check_extrinsic(report, rng, vectors):
    def gaussian(sigma_a, scale):
        return lambda rng, labels: gaussian_codes(rng, labels, sigma_a, scale)

    run_extrinsic(rng, '4x4 16-QAM K=16, 8 to 16 dB, gaussian priors sigma_A 2.5', [1] * 4, 4, 4, 16,
                  [8, 10, 12, 14, 16], 64, vectors, gaussian(2.5, 64), report)
    run_extrinsic(rng, '4x4 64-QAM K=16, 16 to 24 dB, gaussian priors sigma_A 4', [2] * 4, 4, 4, 16,
                  [16, 20, 24], 64, vectors, gaussian(4.0, 64), report)
    run_extrinsic(rng, '2x2 16-QAM K=32, 4 to 20 dB, gaussian priors sigma_A 1.5', [1] * 4, 2, 2, 32,
                  [4, 8, 12, 16, 20], 16, vectors, gaussian(1.5, 16), report)
    run_extrinsic(rng, '4x8 QPSK K=8, 0 to 8 dB, gaussian priors sigma_A 3', [0] * 4, 4, 8, 8,
                  [0, 4, 8], 128, vectors, gaussian(3.0, 128), report)
    run_extrinsic(rng, '4x4 1024-QAM K=32 in the 1024-QAM build, 34 to 40 dB, gaussian priors sigma_A 3',
                  [m.MOD_QAM1024] * 4, 4, 4, 32, [34, 37, 40], 64, vectors, gaussian(3.0, 64), report, qam1024=1)


def check_finding25(report, rng, vectors):
    # a converged decoder: priors at the clip equal to the sent bits, 4x4 16-QAM at 10 dB, LLR_SCALE 16
    stats = dict(skipped_sat=0, no_counter=0)
    hard_errors = sat = checked = fails = toward = nonzero = 0
    worst = 0.0
    for _ in range(vectors):
        cfg = m.make_cfg(layers=4, antennas=4, modulation=[1] * 4, k=16, llr_scale=16, llr_clip=127, prior_en=1)
        h = rayleigh(rng, 4, 4)
        sym = grid_symbols(rng, [1] * 4)
        y, noise = transmit(rng, h, sym, [1] * 4, 10)
        hq, yq = h_ints(h), y_ints(y)
        labels = slot_labels(sym, [1] * 4, 0)
        codes = [127 * (1 - 2 * b) if b is not None else 0 for b in labels]
        entry = m.qr_group(hq, noise, cfg)
        res = m.detect(entry, yq, cfg, prior=codes)
        hard_errors += sum(res['hard'][s] != b for s, b in enumerate(labels) if b is not None)
        sat += res['ped_sat']
        signed = [(res['llr'][s], b) for s, b in enumerate(labels) if b is not None and res['llr'][s] != 0]
        nonzero += len(signed)
        toward += sum((value > 0) == (b == 0) for value, b in signed)
        for err, bound, want, got, bit in extrinsic_errors(hq, yq, noise, entry, cfg, codes, stats):
            checked += 1
            fails += err > bound
            worst = max(worst, err)
    report.expect(hard_errors == 0 and sat == 0 and fails == 0,
                  'finding 30: 4x4 16-QAM K=16 at 10 dB, LLR_SCALE 16, priors at 127 equal to the sent bits, %d '
                  'vectors: %d hard bit errors, %d REs with a saturated PED, %d extrinsic LLRs against float '
                  'max-log with %d outside the bound (worst %.2f units), %d bits without a counter-hypothesis; '
                  '%d of %d nonzero extrinsic LLRs point towards the sent bit'
                  % (vectors, hard_errors, sat, checked, fails, worst, stats['no_counter'], toward, nonzero))


def check_finding29(report, rng, vectors):
    # zero channel and zero noise: every bit with a counter-hypothesis has extrinsic 0
    worst = 0
    missing = 0
    equal_ok = True
    for n in range(vectors):
        scale = int(rng.choice([1, 5, 16, 48, 128, 255]))
        equal = n % 2 == 0
        cfg = m.make_cfg(layers=4, antennas=4, modulation=[int(rng.integers(0, 2))] * 4, k=32, llr_scale=scale,
                         llr_clip=127, bit_order=int(rng.integers(0, 2)), prior_en=1)
        mag = int(rng.integers(1, 128))
        codes = [(mag if equal else int(rng.integers(1, 128))) * int(rng.choice([-1, 1])) for _ in range(32)]
        entry = m.qr_group([[(0, 0)] * 4 for _ in range(8)], 0, cfg)
        res = m.detect(entry, [(0, 0)] * 8, cfg, prior=codes)
        bits = m.bits_per_layer(0)
        for s in range(32):
            used = s % bits < 2 * (m.AXIS_POINTS[cfg['modulation'][0]].bit_length() - 1)
            if not used:
                continue
            if abs(res['llr'][s]) == 127 and res['clip_count']:
                missing += 1
                equal_ok &= not equal
                continue
            worst = max(worst, abs(res['llr'][s]))
            equal_ok &= res['hard'][s] == int(codes[s] < 0)
    report.expect(worst <= 1 and equal_ok,
                  'finding 34: zero channel and zero noise, 4x4 QPSK and 16-QAM K=32, %d vectors, LLR_SCALE 1 to 255: '
                  'every extrinsic LLR with a counter-hypothesis within 1 code of 0 (worst %d), hard bits follow the '
                  'priors, and with equal magnitudes every bit has a counter-hypothesis; %d bits without one at '
                  'unequal magnitudes give the clip' % (vectors, worst, missing))

    # noise-free orthogonal channel and zero noise: the channel decides and every llr is the clip towards it
    bad = 0
    for n in range(vectors):
        mod = int(rng.integers(0, 4))
        cfg = m.make_cfg(layers=4, antennas=4, modulation=[mod] * 4, k=int(rng.choice([1, 4, 8, 16, 32])),
                         llr_scale=int(rng.choice([16, 64, 255])), llr_clip=int(rng.choice([127, 50])),
                         bit_order=int(rng.integers(0, 2)), prior_en=1)
        h = np.diag(np.exp(2j * np.pi * rng.random(4))) * np.sqrt(RX_POWER)
        sym = grid_symbols(rng, [mod] * 4)
        y, _ = transmit(rng, h, sym, [mod] * 4, None)
        labels = slot_labels(sym, [mod] * 4, cfg['bit_order'])
        clip = cfg['llr_clip']
        sign = [1, -1, 0][n % 3]
        codes = [sign * clip * (1 - 2 * b) if b is not None else 0 for b in labels]
        entry = m.qr_group(h_ints(h), 0, cfg)
        res = m.detect(entry, y_ints(y), cfg, prior=codes)
        want = [clip * (1 - 2 * b) if b is not None else 0 for b in labels]
        bad += res['llr'] != want
    report.expect(bad == 0, 'finding 34: noise-free diagonal channel and zero noise, 4x4 QPSK to 256-QAM, K=1 to 32, '
                  'priors agreeing, opposing and zero at the clip, %d vectors: every LLR is the clip towards the sent '
                  'bit in all but %d' % (vectors, bad))


# ranges of the prior unit over realistic inputs

def check_ranges(report, rng, groups):
    builds = ((0, 4), (1, 4), (0, 8))
    seen = {}
    pen_max = 0
    fits = True
    for qam1024, layers_max in builds:
        for n in range(groups):
            layers = int(rng.integers(1, layers_max + 1))
            antennas = int(rng.integers(layers, 9))
            mods = [m.MOD_QAM1024 if qam1024 and rng.random() < 0.5 else int(rng.integers(0, 4))
                    for _ in range(layers_max)]
            scale = int(rng.choice([1, 2, 4, 8, 16, 32, 64, 128, 255, int(rng.integers(1, 256))]))
            snr = float(rng.uniform(-5, 50))
            level = float(rng.choice([1.0, 1.0, 0.3, 3.0]))
            realistic = -5 <= snr <= 45 and level == 1.0 and 4 <= scale <= 128 and n % 50 and n % 97
            h = np.zeros((8, layers_max), complex)
            h[:antennas, :layers] = rayleigh(rng, layers, antennas) * level
            sigma2 = RX_POWER * level ** 2 / 10 ** (snr / 10)
            if n % 50 == 0:
                sigma2 = 0.0
            if n % 97 == 0:
                h[:] = 0
            # the 1024-qam build codes the noise with the largest exponent that keeps it below 2^15
            noise_exp = 0
            if qam1024:
                noise_exp = max([e for e in range(16) if sigma2 * (1 << (20 + e)) < 1 << 15] or [0])
                if n % 3 == 0:
                    noise_exp = int(rng.integers(0, 16))
                    realistic = False
            noise = int(min(0xFFFF, round(sigma2 * (1 << (20 + noise_exp)))))
            cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods, k=8, llr_scale=scale,
                             noise_exp=noise_exp, qam1024=qam1024, layers_max=layers_max, prior_en=1)
            hq = [[(int(np.clip(round(h[a, l].real * 32768), -32768, 32767)),
                    int(np.clip(round(h[a, l].imag * 32768), -32768, 32767))) for l in range(layers_max)]
                  for a in range(8)]
            entry = m.qr_group(hq, noise, cfg)
            names = ['all'] + (['realistic'] if realistic else []) + (['zero noise'] if noise == 0 else [])
            for name in names:
                rec = seen.setdefault(name, dict(p=[], wm=[], e=[], n=0))
                rec['p'].append(entry['ped_unit'])
                rec['wm'].append(entry['prior_wm'])
                rec['e'].append(entry['ns_exp'])
                rec['n'] += 1
            pen_max = max(pen_max, m.rnd(127 * entry['prior_wm'], 5))
            fits &= 0 <= entry['ns_exp'] < 64 and 0 <= entry['prior_wm'] < 4096 and entry['ped_down'] <= 16
    for name in ('realistic', 'zero noise', 'all'):
        rec = seen[name]
        p, wm, e = np.array(rec['p']), np.array(rec['wm']), np.array(rec['e'])
        unclamped = (p > m.PED_UNIT_MIN) & (p < m.PED_UNIT_MAX)
        report.say('      ranges, %s (%d groups): p %d to %d (%.1f%% at -16, %.1f%% at 15), Wm %d to %d '
                   '(%d to %d where p does not clamp, %.1f%% below 128, %.1f%% at 0), E %d to %d (%.1f%% at 0)'
                   % (name, rec['n'], p.min(), p.max(), 100 * np.mean(p == m.PED_UNIT_MIN),
                      100 * np.mean(p == m.PED_UNIT_MAX), wm.min(), wm.max(), wm[unclamped].min(),
                      wm[unclamped].max(), 100 * np.mean(wm < 128), 100 * np.mean(wm == 0), e.min(), e.max(),
                      100 * np.mean(e == 0)))
        if name == 'realistic':
            in_range = bool(np.all((wm[unclamped] >= 128) & (wm[unclamped] <= 256)))
    report.expect(fits and pen_max <= 16252 and in_range,
                  'ranges: the noise-scale exponent fits 6 bits, Wm 12 bits, the downward unit 0 to 16 and the '
                  'penalty at most 16,252 (largest %d) over realistic inputs (noise at -5 to 45 dB below -15 dBFS '
                  'rms, LLR_SCALE 4 to 128) and the rest (-5 to 50 dB, +-10 dB signal level, LLR_SCALE 1 to 255, '
                  'zero noise, zero channel, the 1024-QAM and 8-layer builds); Wm in 128 to 256 wherever p does '
                  'not clamp' % pen_max)


# the mapping to detection order against the penalties of the slot labels

def check_mapping(report, rng, vectors):
    bad = 0
    for qam1024, layers_max in ((0, 4), (1, 4), (0, 8), (1, 8)):
        for _ in range(vectors):
            layers = int(rng.integers(1, layers_max + 1))
            mods = [m.MOD_QAM1024 if qam1024 and rng.random() < 0.4 else int(rng.integers(0, 4))
                    for _ in range(layers_max)]
            cfg = m.make_cfg(layers=layers, antennas=8, modulation=mods, llr_clip=int(rng.integers(1, 128)),
                             bit_order=int(rng.integers(0, 2)), qam1024=qam1024, layers_max=layers_max, prior_en=1)
            entry = m.zero_entry(layers_max)
            entry['perm'] = [int(x) for x in rng.permutation(layers)] + list(range(layers, layers_max))
            entry['prior_wm'] = int(rng.integers(0, 4096))
            ctx = m.context(entry, cfg, 0, 0, 0)
            codes = [int(rng.integers(-128, 128)) for _ in range(m.out_bits(qam1024, layers_max))]
            pcode = m.clip_codes(codes, cfg)
            dprior = m.prior_map(pcode, entry, cfg)
            x = grid_symbols(rng, ctx['modulation'][:layers]) + [(0, 0)] * (layers_max - layers)
            tables = 0
            for j in range(layers):
                for axis in range(2):
                    table = m.penalty_table(dprior[j][axis], ctx['modulation'][j])
                    s_max = m.AXIS_POINTS[ctx['modulation'][j]] - 1
                    tables += table[(x[j][axis] + s_max) // 2]
            labels = m.symbol_bits(ctx, x)
            clip = cfg['llr_clip']
            direct = 0
            for slot, bit in enumerate(labels):
                if bit is None:
                    continue
                code = max(-clip, min(clip, codes[slot]))
                direct += m.rnd(abs(code) * entry['prior_wm'], 5) * (bit != int(code < 0))
            unread = [pcode[s] for s, bit in enumerate(labels) if bit is None]
            bad += tables != direct or any(unread)
    report.expect(bad == 0, 'mapping: %d random symbol vectors over 1 to 8 layers, every modulation, both bit orders '
                  'and random permutations in four builds: the penalties of the detection-order tables sum to those '
                  'of the slot labels against the clipped codes, and unread slots are zero; %d differ'
                  % (4 * vectors, bad))


# zero priors against the same job without priors

def check_zero_priors(report, rng, vectors):
    # one natural unit is F/16 codes of 4 to 8 PED LSB, so a small LLR_SCALE coarsens the channel metric
    for scale in (1, 3, 16, 64):
        same_hard = llr_close = 0
        lsb = []
        for n in range(vectors):
            cfg = m.make_cfg(layers=4, antennas=4, modulation=[1] * 4, k=8, llr_scale=scale, llr_clip=100)
            h = rayleigh(rng, 4, 4)
            sym = grid_symbols(rng, cfg['modulation'])
            y, noise = transmit(rng, h, sym, cfg['modulation'], 12.0)
            hq, yq = h_ints(h), y_ints(y)
            plain = m.detect(m.qr_group(hq, noise, cfg), yq, cfg)
            pcfg = dict(cfg, prior_en=1)
            entry = m.qr_group(hq, noise, pcfg)
            prior = m.detect(entry, yq, pcfg, prior=[0] * 32)
            lsb.append(2.0 ** entry['ns_exp'] / entry['ns_mant'])
            same_hard += plain['hard'] == prior['hard']
            llr_close += max(abs(a - b) for a, b in zip(plain['llr'], prior['llr'])) <= 2
        report.say('      zero priors, LLR_SCALE %d: %d 4x4 16-QAM vectors at 12 dB, K=8, %.2f to %.2f PED LSB per '
                   'natural unit: hard bits equal to the job without priors in %d, every LLR within 2 codes in %d'
                   % (scale, vectors, min(lsb), max(lsb), same_hard, llr_close))


# block model of the prior stream

class Job:
    def __init__(self, rng, slot, res=4, prior_en=1, scale=16, clip=100, layers=2):
        self.slot = slot
        self.cfg = m.make_cfg(layers=layers, antennas=4, modulation=[1] * 4, k=4, group_size=4, subcarriers=res,
                              symbols=1, llr_scale=scale, llr_clip=clip, prior_en=prior_en)
        self.h = h_ints(rayleigh(rng, 4, 4))
        self.noise = 200
        self.samples = []
        self.codes = []
        for _ in range(res):
            sym = grid_symbols(rng, [1] * 4)
            y, _ = transmit(rng, np.array([[complex(*self.h[a][l]) / 32768 for l in range(4)] for a in range(4)]),
                            sym, [1] * 4, 20)
            self.samples.append(y_ints(y))
            self.codes.append([int(rng.integers(-128, 128)) for _ in range(32)])

    def commit(self):
        words = list(zip((m.REG_CFG0, m.REG_CFG1, m.REG_CFG2), m.pack_cfg(self.cfg)))
        words.append((m.REG_CFG3, m.pack_cfg3(self.cfg)))
        return [('write', addr, data) for addr, data in words] + [('write', m.REG_CTRL, 3)]

    def chan(self):
        return m.chan_beats(self.h, self.noise, self.slot, 1)

    def samp(self, index, slot=None, last=None):
        last = index == len(self.samples) - 1 if last is None else last
        return ('samp', self.samples[index], self.slot if slot is None else slot, int(last))

    def prior(self, index, slot=None, last=None):
        last = index == len(self.codes) - 1 if last is None else last
        return ('prior', self.codes[index], self.slot if slot is None else slot, int(last))

    def expect(self, index, used):
        entry = m.qr_group(self.h, self.noise, self.cfg)
        codes = self.codes[index] if used else []
        return m.detect(entry, self.samples[index], self.cfg, job_id=0, prior=codes if self.cfg['prior_en'] else None)


def run(events, build=PRIOR_BUILD):
    return m.run_block([('write', m.REG_CTRL, 1)] + events + [('drain',)], build)


def beats_match(out, jobs_used):
    # jobs_used: list of (job, index, used) in output order
    if len(out) != len(jobs_used):
        return False
    for beat, (job, index, used) in zip(out, jobs_used):
        if job is None:
            if not beat['pad']:
                return False
            continue
        want = job.expect(index, used)
        pcode = m.clip_codes(job.codes[index], job.cfg) if used else [0] * 32
        if beat['llr'] != want['llr'] or beat['hard'] != want['hard'] or beat['prior'] != pcode:
            return False
    return True


def frame_bit(result):
    return bool(result['final']['irq_status'] & m.IRQ_PRIOR_FRAME)


def check_block(report, rng):
    results = {}

    # clean jobs, priors sent ahead of the samples and after them
    a, b = Job(rng, 1), Job(rng, 2)
    events = a.commit() + a.chan() + [a.prior(i) for i in range(4)] + [a.samp(i) for i in range(4)]
    events += b.chan() + [x for i in range(4) for x in (b.samp(i), b.prior(i))]
    r = run(events)
    results['clean jobs, priors ahead of and behind the samples'] = (
        beats_match(r['out'], [(a, i, True) for i in range(4)] + [(b, i, True) for i in range(4)])
        and not frame_bit(r))

    # tlast early
    a, b = Job(rng, 3), Job(rng, 4)
    events = a.commit() + a.chan() + b.chan() + [a.prior(0), a.prior(1, last=1)] + [a.samp(i) for i in range(4)]
    events += [b.prior(i) for i in range(4)] + [b.samp(i) for i in range(4)]
    r = run(events)
    results['tlast before the last RE: beat used, later REs zero, next job clean'] = (
        beats_match(r['out'], [(a, 0, True), (a, 1, True), (a, 2, False), (a, 3, False)]
                    + [(b, i, True) for i in range(4)]) and frame_bit(r))

    # last RE without tlast, drop up to the next tlast
    a, b = Job(rng, 5), Job(rng, 6)
    extra = Job(rng, 5)
    events = a.commit() + a.chan() + b.chan() + [a.prior(i, last=0) for i in range(4)]
    events += [extra.prior(0, last=0), extra.prior(1, last=1)] + [a.samp(i) for i in range(4)]
    events += [b.prior(i) for i in range(4)] + [b.samp(i) for i in range(4)]
    r = run(events)
    results['last RE without tlast: beats to the next tlast dropped'] = (
        beats_match(r['out'], [(a, i, True) for i in range(4)] + [(b, i, True) for i in range(4)]) and frame_bit(r))

    # the drop sets nothing further once the status bit is cleared
    events = a.commit() + a.chan() + b.chan() + [a.prior(i, last=0) for i in range(4)] + [a.samp(i) for i in range(4)]
    events += [('drain',), ('write', m.REG_IRQ_STATUS, m.IRQ_BITS)]
    events += [extra.prior(0, last=0), extra.prior(1, last=1)]
    events += [b.prior(i) for i in range(4)] + [b.samp(i) for i in range(4)]
    r = run(events)
    results['drop of the rest of a job without a new PRIOR_FRAME'] = (
        beats_match(r['out'], [(a, i, True) for i in range(4)] + [(b, i, True) for i in range(4)])
        and not frame_bit(r))

    # older slot dropped
    a = Job(rng, 8)
    old = Job(rng, 7)
    events = a.commit() + a.chan() + [old.prior(0), old.prior(1, last=1)] + [a.prior(i) for i in range(4)]
    events += [a.samp(i) for i in range(4)]
    r = run(events)
    results['older slot dropped'] = beats_match(r['out'], [(a, i, True) for i in range(4)]) and frame_bit(r)

    # newer slot cuts and waits for its job
    a, b = Job(rng, 9), Job(rng, 10)
    events = a.commit() + a.chan() + b.chan() + [a.prior(0), a.prior(1, last=0)] + [b.prior(i) for i in range(4)]
    events += [a.samp(i) for i in range(4)] + [b.samp(i) for i in range(4)]
    r = run(events)
    results['newer slot cuts the open job and waits'] = (
        beats_match(r['out'], [(a, 0, True), (a, 1, True), (a, 2, False), (a, 3, False)]
                    + [(b, i, True) for i in range(4)]) and frame_bit(r))

    # slot change on s_samp: pad RE, the rest of the job's priors dropped
    a, b = Job(rng, 11), Job(rng, 12)
    events = a.commit() + a.chan() + b.chan() + [a.prior(i) for i in range(4)] + [b.prior(i) for i in range(4)]
    events += [a.samp(0), a.samp(1)] + [b.samp(i) for i in range(4)]
    r = run(events)
    results['slot change on s_samp: pad RE, the rest dropped'] = (
        beats_match(r['out'], [(a, 0, True), (a, 1, True), (None, 0, False)] + [(b, i, True) for i in range(4)])
        and frame_bit(r))

    # skipped job: its priors are older than the next job's
    a, b = Job(rng, 13), Job(rng, 14)
    events = a.commit() + a.chan() + b.chan() + [a.prior(i) for i in range(4)] + [b.prior(i) for i in range(4)]
    events += [b.samp(i) for i in range(4)]
    r = run(events)
    results['skipped job: its beats dropped by the slot rule'] = (
        beats_match(r['out'], [(b, i, True) for i in range(4)]) and frame_bit(r)
        and r['final']['irq_status'] & m.IRQ_JOB_SKIPPED)

    # a job without priors leaves the beats of the next job waiting and matches the build without the option
    a, b = Job(rng, 15, prior_en=0), Job(rng, 16)
    events = a.commit() + a.chan() + b.commit() + b.chan() + [b.prior(i) for i in range(4)]
    events += [a.samp(i) for i in range(4)] + [b.samp(i) for i in range(4)]
    r = run(events)
    plain = run(a.commit() + a.chan() + [a.samp(i) for i in range(4)], {})
    same = [(x['tdata'], x['tuser']) for x in r['out'][:4]] == [(x['tdata'], x['tuser']) for x in plain['out']]
    results['job without priors: beats wait, output equal to the build without the option'] = (
        same and beats_match(r['out'][4:], [(b, i, True) for i in range(4)]) and not frame_bit(r))

    # reset empties the stage
    a, b = Job(rng, 17), Job(rng, 18)
    events = a.commit() + a.chan() + [a.prior(0)] + [('drain',), ('reset',), ('write', m.REG_CTRL, 1)]
    events += b.commit() + b.chan() + [b.prior(i) for i in range(4)] + [b.samp(i) for i in range(4)]
    r = run(events)
    results['reset empties the stage'] = beats_match(r['out'], [(b, i, True) for i in range(4)]) and not frame_bit(r)

    # registers
    regs = []
    for build in ({}, PRIOR_BUILD):
        block = m.Block(build)
        regs.append(block.read(m.REG_BUILD1)[0])
        block.write(m.REG_CFG3, 0xFFFFFFFF)
        regs.append(block.read(m.REG_CFG3)[0])
        block.write(m.REG_IRQ_ENABLE, 0xFFFFFFFF)
        regs.append(block.read(m.REG_IRQ_ENABLE)[0])
        cfg = m.make_cfg(layers=2, antennas=2, k=4, group_size=4, subcarriers=4, llr_scale=16, llr_clip=100,
                         prior_en=1)
        for scale in (16, 0):
            words = m.pack_cfg(dict(cfg, llr_scale=scale)) + (m.pack_cfg3(cfg),)
            for addr, data in zip((m.REG_CFG0, m.REG_CFG1, m.REG_CFG2, m.REG_CFG3), words):
                block.write(addr, data)
            block.commit_err = 0
            block.write(m.REG_CTRL, 3)
            regs.append(block.read(m.REG_COMMIT_ERR)[0])
    results['BUILD1, CFG3 and IRQ_ENABLE bits, COMMIT_ERR bit 10 in both builds'] = (
        regs == [0, 0x1FFF, 0xFF, m.ERR_PRIOR, m.ERR_PRIOR, 4, 0x1FFF, 0xFF, 0, m.ERR_PRIOR])

    # irq on PRIOR_FRAME
    a = Job(rng, 20)
    old = Job(rng, 19)
    events = a.commit() + a.chan() + [old.prior(0)] + [a.prior(i) for i in range(4)] + [a.samp(i) for i in range(4)]
    events += [('drain',), ('write', m.REG_IRQ_ENABLE, m.IRQ_PRIOR_FRAME), ('irq',)]
    r = run(events)
    results['irq follows PRIOR_FRAME and its enable'] = r['log'][-2][1] == 1

    # a build without the option never takes s_prior
    a = Job(rng, 21, prior_en=0)
    try:
        m.run_block([('write', m.REG_CTRL, 1)] + a.commit() + a.chan() + [a.prior(0)] + [('drain',)], {})
        results['build without the option never takes s_prior'] = False
    except m.ScenarioError:
        results['build without the option never takes s_prior'] = True

    try:
        m.Block(dict(prior_input=1, soft=0))
        results['no prior build without soft output'] = False
    except ValueError:
        results['no prior build without soft output'] = True

    for name, ok in results.items():
        report.expect(bool(ok), 'block: ' + name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=5)
    parser.add_argument('--quick', action='store_true', help='fewer vectors, for the per-landing checks')
    parser.add_argument('--out', help='folder for result.txt')
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    start = time.time()
    report = Report()
    size = 1 if args.quick else 4

    check_block(report, rng)
    check_mapping(report, rng, 200 * size)
    check_map(report, rng, 150 * size)
    check_finding28(report)
    check_finding25(report, rng, 100 * size)
    check_finding29(report, rng, 60 * size)
    check_extrinsic(report, rng, 100 * size)
    check_ranges(report, rng, 300 * size)
    check_zero_priors(report, rng, 100 * size)

    report.say('%s in %.0f s' % ('FAIL' if report.failed else 'PASS', time.time() - start))
    if args.out:
        folder = Path(args.out)
        folder.mkdir(parents=True, exist_ok=True)
        (folder / 'result.txt').write_text(('FAIL' if report.failed else 'PASS') + '\n'
                                           + '\n'.join(report.lines) + '\n')
    return 1 if report.failed else 0


if __name__ == '__main__':
    sys.exit(main())
