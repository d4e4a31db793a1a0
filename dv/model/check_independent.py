#!/usr/bin/env python3
import argparse
import itertools
import sys
import time
from pathlib import Path

import numpy as np
import scipy.linalg

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402
import anp_vec as v  # noqa: E402

RX_POWER = 0.0625
QR_BOUND = 2.0 ** -9


class Report:
    def __init__(self):
        self.lines = []
        self.failed = False

    def say(self, text):
        print(text, flush=True)
        self.lines.append(text)

    def expect(self, ok, text):
        self.say(('ok    ' if ok else 'FAIL  ') + text)
        self.failed |= not ok


def q16(x):
    return np.clip(np.round(np.asarray(x) * 32768), -32768, 32767).astype(np.int64)


def rayleigh(rng, layers, antennas):
    std = np.sqrt(RX_POWER / layers / 2)
    return std * (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))


def grid_symbols(rng, mods):
    out = []
    for mod in mods:
        points = m.AXIS_POINTS[mod]
        re, im = rng.integers(0, points, 2) * 2 - (points - 1)
        out.append((int(re), int(im)))
    return out


def h_ints(h):
    antennas, layers = h.shape
    hq = [[(0, 0)] * 4 for _ in range(8)]
    for a in range(antennas):
        for l in range(layers):
            hq[a][l] = (int(q16(h[a, l].real)), int(q16(h[a, l].imag)))
    return hq


def y_ints(y):
    out = [(0, 0)] * 8
    for a, val in enumerate(y):
        out[a] = (int(q16(val.real)), int(q16(val.imag)))
    return out


def transmit(rng, h, sym, mods, snr_db):
    x = np.array([complex(*s) / np.sqrt(v.ENERGY[mod]) for s, mod in zip(sym, mods)])
    y = h @ x
    sigma2 = RX_POWER / 10 ** (snr_db / 10) if snr_db is not None else 0.0
    if sigma2:
        y = y + np.sqrt(sigma2 / 2) * (rng.standard_normal(len(y)) + 1j * rng.standard_normal(len(y)))
    return y, int(min(0xFFFF, round(sigma2 * (1 << 20))))


# qr against floating point

def saturated(entry):
    limit18 = (1 << 17) - 1
    for rows in (entry['a_norm'], entry['a_final']):
        if any(abs(c) >= limit18 for row in rows for val in row for c in val):
            return True
    if any(abs(c) >= (1 << 15) - 1 for col in entry['q_full'] for val in col for c in val):
        return True
    if any(d >= (1 << 15) - 1 for d in entry['r_diag']):
        return True
    return any(abs(c) >= (1 << 15) - 1 for val in entry['r_off'] for c in val)


def check_qr(report, rng, groups):
    worst_recon = worst_r = worst_q = 0.0
    skipped = checked = 0
    sign_ok = True
    for _ in range(groups):
        layers = int(rng.integers(1, 5))
        antennas = int(rng.integers(layers, 9))
        mods = [int(x) for x in rng.integers(0, 4, 4)]
        snr = None if rng.random() < 0.1 else float(rng.uniform(-5, 45))
        gain = float(rng.choice([1.0, 0.2, 0.02, 2.5]))
        h = rayleigh(rng, layers, antennas) * gain
        noise = 0 if snr is None else int(min(0xFFFF, round(RX_POWER / 10 ** (snr / 10) * (1 << 20))))
        cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods)
        entry = m.qr_group(h_ints(h), noise, cfg)
        perm = entry['perm'][:layers]
        sign_ok &= all(d >= 0 for d in entry['r_diag'])
        live = all(sum(c * c for val in entry['q_full'][k] for c in val) > 0 for k in range(layers))
        if saturated(entry) or not live:
            skipped += 1
            continue
        checked += 1
        a_n = np.array([[complex(*entry['a_norm'][i][p]) for p in perm] for i in range(12)])
        q = np.array([[complex(*entry['q_full'][k][i]) for k in range(layers)] for i in range(12)]) / 2 ** 14
        r = np.array([[complex(*entry['r_full'][k][j]) for j in range(layers)] for k in range(layers)]) / 2 ** 15
        a_real = a_n / 2 ** 17
        scale = np.sqrt((np.abs(a_real) ** 2).sum(axis=0)).max()
        worst_recon = max(worst_recon, np.abs(a_real - q @ r).max() / scale)

        qf, rf = scipy.linalg.qr(a_real, mode='economic')
        signs = np.where(np.abs(np.diag(rf)) > 0, np.diag(rf) / np.abs(np.diag(rf)), 1)
        qf = qf * signs.conj()[None, :]
        rf = rf * signs[:, None]
        worst_r = max(worst_r, np.abs(rf - r).max() / scale)
        worst_q = max(worst_q, np.abs(qf - q).max())
    report.expect(worst_recon < QR_BOUND and sign_ok,
                  'qr: %d groups, worst max|A_n - QR| = 2^%.2f of the largest column norm (bound 2^-9), '
                  'diagonal real and non-negative' % (checked, np.log2(worst_recon)))
    report.say('      float QR: worst R deviation 2^%.2f of the column norm, worst Q deviation 2^%.2f, '
               '%d groups skipped (saturation or null column)' % (np.log2(worst_r), np.log2(worst_q), skipped))


# exhaustive ml

def fixed_metric(ctx, z_det, symbols):
    width = m.u_width(ctx.get('qam1024', 0))
    shift = 17 - ctx.get('ped_unit', 0)
    ped = 0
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
            delta = e * e + ctx['beta'][j] * (s_max * s_max - s * s)
            ped = min(0xFFFF, ped + min(0xFFFF, delta >> shift))
    return ped


def all_points(mod):
    s_max = m.AXIS_POINTS[mod] - 1
    axis = range(-s_max, s_max + 1, 2)
    return [(a, b) for a in axis for b in axis]


def check_ml(report, rng, vectors):
    for mod in (0, 1):
        points = all_points(mod)
        cfg = m.make_cfg(layers=2, antennas=2, modulation=[mod] * 4, k=32)
        worse = ties = 0
        float_match = {}
        for n in range(vectors):
            snr = [4, 8, 12, 16, 20, 25, 30][n % 7] + (0 if mod == 0 else 6)
            h = rayleigh(rng, 2, 2)
            sym = grid_symbols(rng, [mod, mod])
            y, noise = transmit(rng, h, sym, [mod, mod], snr)
            hq, yq = h_ints(h), y_ints(y)
            entry = m.qr_group(hq, noise, cfg)
            ctx = m.context(entry, cfg, 0, 0, 0)
            z_det = m.det_order(m.rotate(entry, yq, cfg), 2)
            final = m.search(ctx, z_det)
            metrics = {pair: fixed_metric(ctx, z_det, list(pair)) for pair in itertools.product(points, points)}
            best = min(metrics.values())
            winners = [pair for pair, val in metrics.items() if val == best]
            model_pair = tuple(final[0]['x'][:2])
            if final[0]['ped'] != best or model_pair not in winners:
                worse += 1
            ties += len(winners) > 1

            # floating-point ml on the quantized inputs
            hf = np.array([[complex(*hq[a][l]) for l in range(2)] for a in range(2)]) / 32768
            yf = np.array([complex(*yq[a]) for a in range(2)]) / 32768
            scale = 1 / np.sqrt(v.ENERGY[mod])
            best_f, best_x = None, None
            for x0 in points:
                for x1 in points:
                    xv = np.array([complex(*x0), complex(*x1)]) * scale
                    val = np.sum(np.abs(yf - hf @ xv) ** 2)
                    if best_f is None or val < best_f:
                        best_f, best_x = val, (x0, x1)
            layer_x = [None, None]
            for j in range(2):
                layer_x[ctx['perm'][j]] = tuple(final[0]['x'][j])
            band = 'moderate' if snr < 16 + 6 * mod else 'high'
            hit, total = float_match.get(band, (0, 0))
            float_match[band] = (hit + (tuple(layer_x) == best_x), total + 1)
        name = ('QPSK', '16-QAM')[mod]
        report.expect(worse == 0, 'ml: 2x2 %s K=32, %d vectors, model equals exhaustive fixed-point ML '
                      '(%d with tied minima, model picked one of them), %d differ' % (name, vectors, ties, worse))
        for band, (hit, total) in sorted(float_match.items()):
            report.say('      floating-point ML agreement at %s SNR: %d of %d (%.2f%%)'
                       % (band, hit, total, 100.0 * hit / total))
        high_hit, high_total = float_match['high']
        report.expect(high_hit >= 0.99 * high_total, 'ml: floating-point ML agreement at high SNR at least 99%')


def adversarial_ctx(narrow):
    unit = 1 << 12
    cfg = m.make_cfg(layers=2, antennas=2, modulation=[1] * 4, k=32)
    ctx = m.context(m.zero_entry(), cfg, 0, 0, 0)
    ctx['r_diag'] = [unit // 2, unit, 0, 0]
    ctx['rho'] = [(unit // 2) ** 2, unit ** 2, 0, 0]
    ctx['beta'] = [0] * 4
    ctx['r_off'] = [(3 * unit // 2, 3 * unit // 2)] + [(0, 0)] * 5
    ctx['perm'] = [1, 0, 0, 0]
    ctx['narrow'] = narrow
    z_det = [(-3 * unit, -3 * unit), (int(0.1 * unit), int(12.5 * unit)), (0, 0), (0, 0)]
    return ctx, z_det


def check_adversarial(report):
    ctx, z_det = adversarial_ctx(1)
    final = m.search(ctx, z_det)
    points = all_points(1)
    metrics = {pair: fixed_metric(ctx, z_det, list(pair)) for pair in itertools.product(points, points)}
    best = min(metrics, key=metrics.get)
    report.expect(ctx['narrow'] == m.narrow_flag(2, 32, 1) == 1 and final[0]['x'][:2] == [(3, 3), (1, 3)]
                  and best == ((3, 3), (1, 3)),
                  'adversarial: R = [1, 1.5+1.5j; 0, 0.5], z = [0.1+12.5j; -3-3j], K=32, narrow keeps ML '
                  'top 3+3j, lower 1+3j (PED %d)' % final[0]['ped'])
    ctx, z_det = adversarial_ctx(0)
    wide = m.search(ctx, z_det)[0]
    report.say('      without narrow the model would pick top %s, lower %s (PED %d)'
               % (wide['x'][0], wide['x'][1], wide['ped']))


# child caps against full expansion

def batch_channel(rng, batch, layers, antennas, mod, snr_db):
    h = np.zeros((batch, 8, 4), complex)
    std = np.sqrt(RX_POWER / layers / 2)
    h[:, :antennas, :layers] = std * (rng.standard_normal((batch, antennas, layers))
                                      + 1j * rng.standard_normal((batch, antennas, layers)))
    points = m.AXIS_POINTS[mod]
    sym = np.zeros((batch, layers, 2), np.int64)
    sym[...] = rng.integers(0, points, (batch, layers, 2)) * 2 - (points - 1)
    x = np.zeros((batch, 4), complex)
    x[:, :layers] = (sym[..., 0] + 1j * sym[..., 1]) / np.sqrt(v.ENERGY[mod])
    sigma2 = RX_POWER / 10 ** (snr_db / 10)
    y = np.einsum('bal,bl->ba', h, x)
    y[:, :antennas] += np.sqrt(sigma2 / 2) * (rng.standard_normal((batch, antennas))
                                              + 1j * rng.standard_normal((batch, antennas)))
    hq = np.stack([q16(h.real), q16(h.imag)], axis=-1)
    yq = np.stack([q16(y.real), q16(y.imag)], axis=-1)
    noise = np.full(batch, int(min(0xFFFF, round(sigma2 * (1 << 20)))), np.int64)
    return hq, yq, noise, sym


def float_decide(hq, yq, noise, layers, antennas, mod, k, caps):
    hf = (hq[..., 0] + 1j * hq[..., 1])[:, :antennas, :layers] / 32768
    yf = (yq[..., 0] + 1j * yq[..., 1])[:, :antennas] / 32768
    fq = v.float_qr(hf, noise / float(1 << 20), [mod] * layers)
    view = v.float_view(fq, yf)
    _, _, x = v.search(view, layers, k, mod, exact=False, caps=caps)
    return v.layer_symbols(view, x, layers)


def fixed_decide(hq, yq, noise, layers, antennas, mod, k):
    entry = v.qr(hq, noise, layers, antennas, [mod] * 4)
    z = v.rotate(entry, yq, layers, antennas)
    view = v.detection_view(entry, z, layers)
    _, _, x = v.search(view, layers, k, mod)
    return v.layer_symbols(view, x, layers)


def check_caps(report, rng, batch):
    for mod, k, snr in ((1, 8, 18), (1, 16, 18), (2, 16, 25), (3, 16, 32)):
        layers = antennas = 4
        hq, yq, noise, sym = batch_channel(rng, batch, layers, antennas, mod, snr)
        points = m.AXIS_POINTS[mod]
        full = float_decide(hq, yq, noise, layers, antennas, mod, k, [points] * 8)
        capped = float_decide(hq, yq, noise, layers, antennas, mod, k, v.level_caps(layers, k, mod))
        fixed = fixed_decide(hq, yq, noise, layers, antennas, mod, k)
        bits = batch * layers * 2 * (points.bit_length() - 1)
        ber = [v.bit_errors(d, sym, points).sum() / bits for d in (full, capped, fixed)]
        differ_cap = np.mean(np.any(full != capped, axis=(1, 2)))
        differ_fix = np.mean(np.any(capped != fixed, axis=(1, 2)))
        name = ('QPSK', '16-QAM', '64-QAM', '256-QAM')[mod]
        ok = ber[1] <= ber[0] * 1.1 + 2e-4 and ber[2] <= ber[1] * 1.1 + 2e-4
        report.expect(ok, 'caps: 4x4 %s K=%d at %d dB, %d vectors, BER full %.2e capped %.2e fixed %.2e, '
                      'decisions differ capped/full %.2f%% fixed/capped %.2f%%'
                      % (name, k, snr, batch, ber[0], ber[1], ber[2], 100 * differ_cap, 100 * differ_fix))


# 1024-qam build

ENERGY_1024 = 682
QAM1024 = m.MOD_QAM1024


def noise_field(sigma2, noise_exp):
    return int(min(0xFFFF, round(sigma2 * (1 << (20 + noise_exp)))))


def suitable_noise_exp(sigma2):
    # largest exponent that keeps the noise field within 16 bits
    for noise_exp in range(15, -1, -1):
        if sigma2 * (1 << (20 + noise_exp)) < 0xFFFF:
            return noise_exp
    return 0


def check_q1024_qr(report, rng, groups):
    worst = 0.0
    checked = 0
    sign_ok = True
    exp_lo, exp_hi = 99, 0
    for _ in range(groups):
        layers = int(rng.integers(1, 5))
        antennas = int(rng.integers(layers, 9))
        mods = [QAM1024 if rng.random() < 0.6 else int(rng.integers(0, 4)) for _ in range(4)]
        snr = float(rng.uniform(15, 55))
        gain = float(rng.choice([1.0, 0.2, 0.02, 2.5]))
        h = rayleigh(rng, layers, antennas) * gain
        sigma2 = RX_POWER / 10 ** (snr / 10)
        noise_exp = int(rng.integers(0, 16)) if rng.random() < 0.3 else suitable_noise_exp(sigma2)
        noise = noise_field(sigma2, noise_exp)
        cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods, noise_exp=noise_exp, qam1024=1)
        entry = m.qr_group(h_ints(h), noise, cfg)
        if noise:
            exp_lo, exp_hi = min(exp_lo, entry['ns_exp']), max(exp_hi, entry['ns_exp'])
        sign_ok &= all(d >= 0 for d in entry['r_diag']) and 0 <= entry['ped_unit'] <= 15
        live = all(sum(c * c for val in entry['q_full'][k] for c in val) > 0 for k in range(layers))
        if saturated(entry) or not live:
            continue
        checked += 1
        perm = entry['perm'][:layers]
        a_n = np.array([[complex(*entry['a_norm'][i][p]) for p in perm] for i in range(12)]) / 2 ** 17
        q = np.array([[complex(*entry['q_full'][k][i]) for k in range(layers)] for i in range(12)]) / 2 ** 14
        r = np.array([[complex(*entry['r_full'][k][j]) for j in range(layers)] for k in range(layers)]) / 2 ** 15
        scale = np.sqrt((np.abs(a_n) ** 2).sum(axis=0)).max()
        worst = max(worst, np.abs(a_n - q @ r).max() / scale)
    report.expect(worst < QR_BOUND and sign_ok and 1 <= exp_lo and exp_hi <= 49,
                  'q1024 qr: %d groups with NOISE_EXP, worst max|A_n - QR| = 2^%.2f of the largest column norm, '
                  'noise-scale exponent %d to %d (limit 1 to 49)' % (checked, np.log2(worst), exp_lo, exp_hi))


def gray_38211(bits):
    # 1024-qam point of TS 38.211 clause 5.1.7, unnormalized
    def axis(b):
        return (1 - 2 * b[0]) * (16 - (1 - 2 * b[1]) * (8 - (1 - 2 * b[2]) * (4 - (1 - 2 * b[3])
                                                                      * (2 - (1 - 2 * b[4])))))
    return axis(bits[0::2]), axis(bits[1::2])


def check_q1024_labels(report):
    table_ok = True
    for word in range(1024):
        bits = [(word >> (9 - n)) & 1 for n in range(10)]
        point = gray_38211(bits)
        table_ok &= m.layer_bits(point, QAM1024, 0) == bits
        table_ok &= m.layer_bits(point, QAM1024, 1) == bits[0::2] + bits[1::2]
    adjacent_ok = True
    for s in range(-31, 31, 2):
        a, b = m.axis_bits(s, 5), m.axis_bits(s + 2, 5)
        adjacent_ok &= sum(x != y for x, y in zip(a, b)) == 1
    report.expect(table_ok, 'q1024 labels: all 1024 points match TS 38.211 clause 5.1.7 in both bit orders')
    report.expect(adjacent_ok, 'q1024 labels: neighbouring axis points differ in exactly one bit')

    # slots 10l + b in the 1024-qam build, any modulation
    cfg = m.make_cfg(layers=4, antennas=4, modulation=[QAM1024, 0, 3, 1], k=4, qam1024=1)
    ctx = m.context(m.zero_entry(), cfg, 0, 0, 0)
    ctx['perm'] = [2, 0, 3, 1]
    ctx['modulation'] = [cfg['modulation'][layer] for layer in ctx['perm']]
    x = [(-31, 29), (1, -3), (-7, 15), (-1, 1)]
    bits = m.symbol_bits(ctx, x)
    expect = [None] * 40
    for j, layer in enumerate(ctx['perm']):
        mod = cfg['modulation'][layer]
        b = m.AXIS_POINTS[mod].bit_length() - 1
        axis_i, axis_q = m.axis_bits(x[j][0], b), m.axis_bits(x[j][1], b)
        for n in range(b):
            expect[10 * layer + 2 * n] = axis_i[n]
            expect[10 * layer + 2 * n + 1] = axis_q[n]
    report.expect(bits == expect, 'q1024 labels: bit b of layer l in slot 10l+b for 1024-QAM, QPSK, '
                  '256-QAM and 16-QAM layers')


def exhaustive_q1024(ctx, z_det):
    # fixed-point ml, the metric of the second layer is separable per axis
    width = m.u_width(1)
    shift = 17 - ctx['ped_unit']
    axis = np.arange(-31, 32, 2, dtype=object)
    best = None
    layers = ctx['layers']

    def axis_ped(v0, j):
        r, beta = ctx['r_diag'][j], ctx['beta'][j]
        e = v0 - r * axis
        return [min(0xFFFF, int(d) >> shift) for d in e * e + beta * (31 * 31 - axis * axis)]

    def add(ped, inc):
        return min(0xFFFF, ped + inc)

    top_re = axis_ped(m.sat(z_det[0][0], width), 0)
    top_im = axis_ped(m.sat(z_det[0][1], width), 0)
    for a, xr in enumerate(axis):
        for b, xi in enumerate(axis):
            ped = add(add(0, top_re[a]), top_im[b])
            if layers == 2:
                rr, ri = ctx['r_off'][0]
                ur = m.sat(z_det[1][0] - (rr * int(xr) - ri * int(xi)), width)
                ui = m.sat(z_det[1][1] - (rr * int(xi) + ri * int(xr)), width)
                ped = add(add(ped, min(axis_ped(ur, 1))), min(axis_ped(ui, 1)))
            if best is None or ped < best:
                best = ped
    return best


def check_q1024_ml(report, rng, vectors):
    for layers in (1, 2):
        cfg_base = dict(layers=layers, antennas=layers + 2, modulation=[QAM1024] * 4, k=32, qam1024=1)
        worse = float_hit = 0
        for n in range(vectors):
            snr = 45 + 5 * (n % 2)
            sigma2 = RX_POWER / 10 ** (snr / 10)
            noise_exp = suitable_noise_exp(sigma2)
            cfg = m.make_cfg(noise_exp=noise_exp, **cfg_base)
            h = rayleigh(rng, layers, layers + 2)
            mods = [QAM1024] * layers
            sym = grid_symbols(rng, mods)
            x = np.array([complex(*s) / np.sqrt(ENERGY_1024) for s in sym])
            y = h @ x + np.sqrt(sigma2 / 2) * (rng.standard_normal(layers + 2)
                                               + 1j * rng.standard_normal(layers + 2))
            hq, yq = h_ints(h), y_ints(y)
            entry = m.qr_group(hq, noise_field(sigma2, noise_exp), cfg)
            ctx = m.context(entry, cfg, 0, 0, 0)
            z_det = m.det_order(m.rotate(entry, yq, cfg), layers)
            final = m.search(ctx, z_det)
            best = exhaustive_q1024(ctx, z_det)
            chosen = fixed_metric(ctx, z_det, final[0]['x'])
            if final[0]['ped'] != best or chosen != best:
                worse += 1
            layer_x = [None] * layers
            for j in range(layers):
                layer_x[ctx['perm'][j]] = tuple(final[0]['x'][j])
            float_hit += layer_x == sym
        report.expect(worse == 0, 'q1024 ml: %dx%d 1024-QAM K=32 at 45 and 50 dB, %d vectors, model equals '
                      'exhaustive fixed-point ML, %d differ' % (layers + 2, layers, vectors, worse))
        report.say('      transmitted symbols recovered in %d of %d vectors' % (float_hit, vectors))


def check_q1024_noise_exp(report, rng, vectors):
    # the same job at NOISE_EXP 0 and at a larger exponent gives nearly the same llrs
    diffs = []
    flips = 0
    for n in range(vectors):
        layers = 2
        snr = float(rng.uniform(28, 34))
        sigma2 = RX_POWER / 10 ** (snr / 10)
        h = rayleigh(rng, layers, 4)
        sym = grid_symbols(rng, [QAM1024] * layers)
        x = np.array([complex(*s) / np.sqrt(ENERGY_1024) for s in sym])
        y = h @ x + np.sqrt(sigma2 / 2) * (rng.standard_normal(4) + 1j * rng.standard_normal(4))
        hq, yq = h_ints(h), y_ints(y)
        out = []
        for noise_exp in (0, suitable_noise_exp(sigma2)):
            cfg = m.make_cfg(layers=layers, antennas=4, modulation=[QAM1024] * 4, k=16, llr_scale=16,
                             llr_clip=127, noise_exp=noise_exp, qam1024=1)
            entry = m.qr_group(hq, noise_field(sigma2, noise_exp), cfg)
            out.append(m.detect(entry, yq, cfg))
        flips += out[0]['hard'] != out[1]['hard']
        diffs += [abs(a - b) for a, b in zip(out[0]['llr'], out[1]['llr']) if abs(a) < 127 and abs(b) < 127]
    diffs = np.array(diffs)
    close = np.mean(diffs <= 1)
    report.expect(close >= 0.9, 'q1024 noise exponent: 4x2 1024-QAM at 28 to 34 dB, %d vectors at NOISE_EXP 0 '
                  'and at the largest exponent that fits, %.1f%% of unclipped LLRs within 1 (at least 90%%), '
                  'mean difference %.2f, %d vectors with other hard bits'
                  % (vectors, 100 * close, diffs.mean(), flips))


def check_q1024_block(report):
    # output layout
    beat = dict(llr=[(7 * s) % 255 - 127 for s in range(40)], hard=[(s * 5 // 3) % 2 for s in range(40)],
                job_id=0x5A, ped_sat=1, clipped=0, pad=0)
    layout_ok = True
    for soft in (1, 0):
        build = dict(m.DEFAULT_BUILD, qam1024=1, soft=soft)
        data, user = m.pack_out(beat, build)
        width = (40 * 8 + 40) if soft else 40
        layout_ok &= data >> width == 0 and user == 0x15A
        for s in range(40):
            if soft:
                layout_ok &= (data >> (8 * s)) & 0xFF == beat['llr'][s] & 0xFF
            layout_ok &= (data >> ((320 if soft else 0) + s)) & 1 == beat['hard'][s]
    report.expect(layout_ok, 'q1024 block: m_out holds LLR s at tdata[8s +: 8] and hard bit s at '
                  'tdata[320 + s] (tdata[s] without soft output) for 40 slots')

    # registers and commit reasons
    regs_ok = True
    reasons = {}
    for qam1024 in (0, 1):
        block = m.Block(dict(qam1024=qam1024))
        regs_ok &= block.read(m.REG_BUILD1) == (qam1024, 0)
        block.write(m.REG_CFG3, 0xFFFFFFFF)
        regs_ok &= block.read(m.REG_CFG3) == (0x1FFF, 0)
        block.write(m.REG_CFG3, 0, 0x2)
        regs_ok &= block.read(m.REG_CFG3) == (0x00FF, 0)
        cfg0 = m.pack_cfg(m.make_cfg(layers=2, antennas=2, modulation=[3, 1, 2, 0]))[0]
        block.write(m.REG_CFG0, cfg0)
        block.write(m.REG_CFG1, 0x00010004)
        block.write(m.REG_CFG2, 0x00006410)
        for name, cfg3 in (('used', 0x0002), ('unused', 0x000C), ('exponent', 0x0100), ('both', 0x0F01)):
            block.commit_err = 0
            block.write(m.REG_CFG3, cfg3)
            block.write(m.REG_CTRL, 3)
            reasons[(qam1024, name)] = block.read(m.REG_COMMIT_ERR)[0]
            if name == 'used' and qam1024:
                regs_ok &= block.pending['modulation'][:4] == [3, m.MOD_QAM1024, 2, 0]
                regs_ok &= block.pending['noise_exp'] == 0
    regs_ok &= reasons == {(0, 'used'): 0x100, (0, 'unused'): 0, (0, 'exponent'): 0x200, (0, 'both'): 0x300,
                           (1, 'used'): 0, (1, 'unused'): 0, (1, 'exponent'): 0, (1, 'both'): 0}
    report.expect(regs_ok, 'q1024 block: CFG3 keeps bits 0x1FFF, BUILD1 gives the build, a build without '
                  'QAM1024 refuses Q1024 on a used layer (bit 8) and NOISE_EXP (bit 9), the 1024-QAM '
                  'build takes Q1024 over MODn')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--quick', action='store_true')
    parser.add_argument('--out', help='folder for result.txt')
    parser.add_argument('--seed', type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    report = Report()
    start = time.time()

    check_qr(report, rng, 1000 if args.quick else 10000)
    check_ml(report, rng, 700 if args.quick else 7000)
    check_adversarial(report)
    check_caps(report, rng, 20000 if args.quick else 200000)

    rng = np.random.default_rng(args.seed + 1)
    check_q1024_qr(report, rng, 500 if args.quick else 5000)
    check_q1024_labels(report)
    check_q1024_block(report)
    check_q1024_ml(report, rng, 100 if args.quick else 1000)
    check_q1024_noise_exp(report, rng, 200 if args.quick else 2000)

    report.say('%s in %.0f s' % ('FAIL' if report.failed else 'PASS', time.time() - start))
    if args.out:
        folder = Path(args.out)
        folder.mkdir(parents=True, exist_ok=True)
        (folder / 'result.txt').write_text(('FAIL' if report.failed else 'PASS') + '\n'
                                           + '\n'.join(report.lines) + '\n')
    return 1 if report.failed else 0


if __name__ == '__main__':
    sys.exit(main())
