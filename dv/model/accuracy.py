#!/usr/bin/env python3
import argparse
import concurrent.futures
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402
import anp_vec as v  # noqa: E402

# mean received power per antenna, 12 dB below full scale, so I and Q
# have an rms of 0.177 and clip with negligible probability
RX_POWER = 0.0625
TARGET_BER = 1e-3
LAYERS = ANTENNAS = 4

SWEEPS = {
    1: np.arange(16.0, 29.0, 1.0),
    2: np.arange(22.0, 37.0, 1.0),
}


def q16(x):
    return np.clip(np.round(x * 32768), -32768, 32767).astype(np.int64)


def layer_mods(mod, size=4):
    return [mod] * size if np.ndim(mod) == 0 else list(mod) + [0] * (size - len(mod))


def draw(rng, batch, mod, snr_db, layers=LAYERS, antennas=ANTENNAS, size=4):
    mods = layer_mods(mod, size)
    h = np.zeros((batch, 8, size), complex)
    h[:, :antennas, :layers] = np.sqrt(RX_POWER / layers / 2) * (
        rng.standard_normal((batch, antennas, layers)) + 1j * rng.standard_normal((batch, antennas, layers)))
    points = np.array([v.AXIS_POINTS[mod] for mod in mods[:layers]])
    if len(set(points)) == 1:
        sym = rng.integers(0, points[0], (batch, layers, 2)) * 2 - (points[0] - 1)
    else:
        sym = np.stack([rng.integers(0, p, (batch, 2)) * 2 - (p - 1) for p in points], axis=1)
    energy = np.array([v.ENERGY[mod] for mod in mods[:layers]])
    x = np.zeros((batch, size), complex)
    x[:, :layers] = (sym[..., 0] + 1j * sym[..., 1]) / np.sqrt(energy)
    sigma2 = RX_POWER / 10 ** (snr_db / 10)
    y = np.einsum('bal,bl->ba', h, x)
    y[:, :antennas] += np.sqrt(sigma2 / 2) * (rng.standard_normal((batch, antennas))
                                              + 1j * rng.standard_normal((batch, antennas)))
    return h, y, sigma2, sym


def noise_field(sigma2, qam1024):
    """Noise value and NOISE_EXP, the largest exponent that keeps the value below 2^15."""
    exp = 0
    if qam1024:
        while exp < 15 and sigma2 * (1 << (21 + exp)) < 1 << 15:
            exp += 1
    return int(min(0xFFFF, round(sigma2 * (1 << (20 + exp))))), exp


def quantize(h, y):
    return np.stack([q16(h.real), q16(h.imag)], axis=-1), np.stack([q16(y.real), q16(y.imag)], axis=-1)


def fixed_list(hq, yq, sigma2, mod, k, qam1024, layers=LAYERS, antennas=ANTENNAS, float_steps=False,
               step_bits=None, layers_max=4):
    mods = layer_mods(mod, layers_max)
    value, exp = noise_field(sigma2, qam1024)
    noise = np.full(hq.shape[0], value, np.int64)
    entry = v.qr(hq, noise, layers, antennas, mods, exp, qam1024, step_bits, layers_max)
    if float_steps:
        entry = v.float_column_steps(entry, layers)
    z = v.rotate(entry, yq, layers, antennas, qam1024)
    view = v.detection_view(entry, z, layers)
    ped, invalid, x = v.search(view, layers, k, mods, qam1024=qam1024)
    return dict(entry=entry, z=z, view=view, ped=ped, invalid=invalid, x=x, noise=value, noise_exp=exp)


def detect_fixed(h, y, sigma2, mod, k, qam1024=False, float_steps=False, step_bits=None, layers=LAYERS,
                 antennas=ANTENNAS, layers_max=4):
    """ML symbols, clipped port values and the vectors whose final list holds a valid PED 0xFFFF."""
    hq, yq = quantize(h, y)
    out = fixed_list(hq, yq, sigma2, mod, k, qam1024, layers, antennas, float_steps, step_bits, layers_max)
    clipped = np.count_nonzero(np.abs(yq) >= 32767) + np.count_nonzero(np.abs(hq) >= 32767)
    saturated = np.count_nonzero(((out['ped'] == 0xFFFF) & ~out['invalid']).any(axis=1))
    return v.layer_symbols(out['view'], out['x'], layers), clipped, saturated


def detect_float(h, y, sigma2, mod, k, layers=LAYERS, antennas=ANTENNAS):
    mods = layer_mods(mod, h.shape[2])
    fq = v.float_qr(h[:, :antennas, :layers], np.full(h.shape[0], sigma2), mods[:layers])
    view = v.float_view(fq, y[:, :antennas])
    _, _, x = v.search(view, layers, k, mods, exact=False)
    return v.layer_symbols(view, x, layers)


# vectorized model against the scalar model

DEFAULT_CHECKS = ((1, 8, 16, 4, 4), (1, 16, 22, 4, 4), (2, 8, 24, 4, 4), (2, 16, 30, 4, 4))
QAM1024_CHECKS = (((4, 4, 4, 4), 16, 42, 4, 4), ((4, 4, 4, 4), 32, 48, 4, 8),
                  ((4, 4, 0, 0), 16, 36, 4, 4), ((4, 0, 3, 1), 8, 30, 4, 8),
                  ((4, 4, 4, 4), 32, 25, 2, 2), ((2, 4, 4, 4), 4, 20, 3, 5))
# rows of the 8-layer build, each run without and with 1024-QAM
LAYERS8_CHECKS = ((2, 16, 30, 8, 8), (3, 32, 38, 8, 8), ((3, 2, 1, 0, 3, 2, 1, 0), 8, 30, 8, 8),
                  (2, 4, 26, 6, 7), ((1, 3, 0, 2, 2, 1), 1, 24, 6, 6), (1, 16, 16, 5, 8),
                  (2, 32, 28, 7, 8), (2, 16, 24, 4, 8), ((0, 1, 2, 3), 3, 20, 3, 4), (1, 8, 14, 2, 2))
LAYERS8_QAM1024_CHECKS = (((4, 4, 4, 4, 4, 4, 4, 4), 16, 48, 8, 8), ((4, 0, 3, 1, 4, 2, 4, 4), 8, 42, 8, 8),
                          ((4, 4, 4, 4, 4, 4), 32, 45, 6, 8), ((4, 4, 4, 4), 16, 42, 4, 4))
ENTRY_KEYS = ('perm', 'r_diag', 'beta', 'rho', 'ns_mant', 'ns_exp', 'exponent', 'ped_unit')


def same_list(final, ped, invalid, x):
    same = True
    for n, cand in enumerate(final):
        if bool(cand['invalid']) != bool(invalid[n]):
            same = False
        elif not cand['invalid']:
            same &= cand['ped'] == ped[n]
            same &= all(tuple(cand['x'][j]) == tuple(x[n, j]) for j in range(x.shape[1]))
    return same


def compare_models(bad, hq, yq, noise, noise_exp, mods, k, layers, antennas, qam1024, layers_max=4):
    entry = v.qr(hq, noise, layers, antennas, mods, noise_exp, qam1024, layers_max=layers_max)
    z = v.rotate(entry, yq, layers, antennas, qam1024)
    view = v.detection_view(entry, z, layers)
    ped, invalid, x = v.search(view, layers, k, mods, qam1024=qam1024)
    mags, has, _, _ = v.llr_magnitudes(view, ped, invalid, x, layers, mods, 16)
    cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods, k=k, llr_scale=16, llr_clip=127,
                     bit_order=1, noise_exp=noise_exp, qam1024=int(qam1024), layers_max=layers_max)
    for b in range(hq.shape[0]):
        hs = [[tuple(int(c) for c in hq[b, a, l]) for l in range(layers_max)] for a in range(8)]
        ys = [tuple(int(c) for c in yq[b, a]) for a in range(8)]
        ref = m.qr_group(hs, int(noise[b]), cfg)
        z_ref = m.rotate(ref, ys, cfg)
        same = all(np.array_equal(np.asarray(ref.get(key, 0)), entry[key][b]) for key in ENTRY_KEYS)
        same &= len(z_ref) == z.shape[1] == layers_max
        same &= all(tuple(z_ref[n]) == tuple(z[b, n]) for n in range(layers_max))
        bad['entry'] += not same
        ctx = m.context(ref, cfg, 0, 0, 0)
        final = m.search(ctx, m.det_order(z_ref, layers))
        bad['search'] += not same_list(final, ped[b], invalid[b], x[b])
        expect = v.llr_values(view, mags, has, x, layers, mods, b, qam1024, 127)
        # a scalar model that cannot yet form these llrs counts as a mismatch
        try:
            bad['llr'] += m.llr(ctx, final)['llr'] != expect
        except IndexError:
            bad['llr'] += 1


def weak_draw(rng, batch, mods, layers, antennas, qam1024, size=4):
    """Weak matrices, every used A24 component in 0 to 255, and noise that keeps the noise rows there."""
    hq = np.zeros((batch, 8, size, 2), np.int64)
    for l in range(layers):
        scaled = v.rnd(np.arange(40) * v.NORM[mods[l]], 8)
        top = int(np.flatnonzero(scaled <= 255).max())
        hq[:, :antennas, l] = rng.integers(0, top + 1, (batch, antennas, 2))
    hq[:, 0, 0, 0] = np.maximum(hq[:, 0, 0, 0], 1)
    points = np.array([v.AXIS_POINTS[mod] for mod in mods[:layers]])
    sym = rng.integers(0, points[None, :, None], (batch, layers, 2)) * 2 - (points[None, :, None] - 1)
    x = (sym[..., 0] + 1j * sym[..., 1]) / np.sqrt([v.ENERGY[mod] for mod in mods[:layers]])
    y = np.einsum('bal,bl->ba', hq[:, :, :layers, 0] + 1j * hq[:, :, :layers, 1], x)
    yq = np.stack([np.round(y.real), np.round(y.imag)], axis=-1).astype(np.int64)
    noise_exp = 15 if qam1024 else 0
    noise = np.zeros(batch, np.int64)
    if qam1024:
        rows = np.array([[v.rnd(v.isqrt(np.array([n << 11]))[0] * v.NORM[mod], 16) for mod in mods[:layers]]
                         for n in range(64)])
        top = int(np.flatnonzero(rows.max(axis=1) <= 255).max())
        noise = rng.integers(0, top + 1, batch)
    return hq, yq, noise, noise_exp


def check_rows(qam1024, layers_max):
    if layers_max == 8:
        return LAYERS8_QAM1024_CHECKS if qam1024 else LAYERS8_CHECKS
    return QAM1024_CHECKS if qam1024 else DEFAULT_CHECKS


def cross_check(rng, vectors, qam1024=False, layers_max=4):
    """Vectors whose entry and z, final list or LLRs differ from the scalar model."""
    checks = check_rows(qam1024, layers_max)
    per_case = vectors // len(checks)
    bad = dict(entry=0, search=0, llr=0)
    for mod, k, snr, layers, antennas in checks:
        mods = layer_mods(mod, layers_max)
        h, y, sigma2, _ = draw(rng, per_case, mods, snr, layers, antennas, layers_max)
        hq, yq = quantize(h, y)
        value, noise_exp = noise_field(sigma2, qam1024)
        compare_models(bad, hq, yq, np.full(per_case, value, np.int64), noise_exp, mods, k, layers, antennas,
                       qam1024, layers_max)
    return bad, per_case * len(checks)


def cross_check_weak(rng, vectors, qam1024=False, layers_max=4):
    """The same on weak matrices, each check's modulations over 1 to LAYERS_MAX layers and 1 to 8 antennas."""
    checks = check_rows(qam1024, layers_max)
    shapes = [(layers, antennas) for layers in range(1, layers_max + 1) for antennas in range(1, 9)]
    per_shape = max(1, vectors // (len(checks) * len(shapes)))
    bad = dict(entry=0, search=0, llr=0)
    for mod, k, _, _, _ in checks:
        mods = layer_mods(mod, layers_max)
        for layers, antennas in shapes:
            hq, yq, noise, noise_exp = weak_draw(rng, per_shape, mods, layers, antennas, qam1024, layers_max)
            compare_models(bad, hq, yq, noise, noise_exp, mods, k, layers, antennas, qam1024, layers_max)
    return bad, per_shape * len(checks) * len(shapes)


def near_target(points):
    """Vectors with a saturated PED and vectors in all, over the two points around BER 1e-3 of the model."""
    for n in range(len(points) - 1):
        a, b = (points[i]['errors_fixed'] / points[i]['bits'] for i in (n, n + 1))
        if a >= TARGET_BER > b:
            pair = points[n:n + 2]
            return sum(p['saturated'] for p in pair), sum(p['vectors'] for p in pair)
    return 0, 0


def snr_at(snrs, bers, target):
    for n in range(len(snrs) - 1):
        a, b = bers[n], bers[n + 1]
        if a >= target > b and a > 0 and b > 0:
            t = (np.log10(a) - np.log10(target)) / (np.log10(a) - np.log10(b))
            return snrs[n] + t * (snrs[n + 1] - snrs[n])
        if a >= target and b == 0:
            return snrs[n + 1]
    return float('nan')


def label_bits(mods, measured):
    return sum(2 * (v.AXIS_POINTS[mods[l]].bit_length() - 1) for l in measured)


def count_errors(decided, sym, mods, measured):
    return sum(v.bit_errors(decided[:, l:l + 1], sym[:, l:l + 1], v.AXIS_POINTS[mods[l]]).sum()
               for l in measured)


def run_point(rng, curve, snr, min_errors, max_vectors, batch):
    mods, k, measured, qam1024 = curve['mods'], curve['k'], curve['measured'], curve['qam1024']
    float_steps = curve.get('float_steps', False)
    step_bits = curve.get('step_bits')
    layers, size = curve['layers'], curve['layers_max']
    errors_fixed = errors_float = vectors = clipped = saturated = 0
    while vectors < max_vectors and min(errors_fixed, errors_float) < min_errors:
        h, y, sigma2, sym = draw(rng, batch, mods, snr, layers, layers, size)
        fixed, clip, sat = detect_fixed(h, y, sigma2, mods, k, qam1024, float_steps, step_bits, layers, layers,
                                        size)
        floating = detect_float(h, y, sigma2, mods, k, layers, layers)
        errors_fixed += count_errors(fixed, sym, mods, measured)
        errors_float += count_errors(floating, sym, mods, measured)
        clipped += clip
        saturated += sat
        vectors += batch
    return dict(snr=snr, vectors=vectors, bits=vectors * label_bits(mods, measured), errors_fixed=errors_fixed,
                errors_float=errors_float, clipped=clipped, saturated=saturated,
                noise_exp=noise_field(RX_POWER / 10 ** (snr / 10), qam1024)[1])


def curve(name, mods, k, measured, sweep, qam1024, layers=LAYERS, layers_max=4, target=True):
    """A sweep over layers x layers Rayleigh channels. A curve without target is shown beside the others."""
    return dict(name=name, mods=layer_mods(mods, layers_max), k=k, measured=measured, sweep=sweep, qam1024=qam1024,
                layers=layers, layers_max=layers_max, target=target)


SETS = {
    'default': dict(
        curves=[curve(name, mod, k, range(4), sweep, False)
                for name, mod, sweep in (('16-QAM', 1, np.arange(16.0, 29.0)), ('64-QAM', 2, np.arange(22.0, 37.0)))
                for k in (8, 16)],
        min_errors=1000, max_vectors=400000, check_vectors=2000, out='build/model/accuracy.txt'),
    '1024': dict(
        curves=[curve('1024-QAM', 4, 16, range(4), np.arange(38.0, 48.0), True),
                curve('1024-QAM', 4, 32, range(4), np.arange(38.0, 48.0), True),
                curve('1024-QAM with QPSK', (4, 4, 0, 0), 16, (0, 1), np.arange(32.0, 44.0), True)],
        min_errors=2000, max_vectors=200000, check_vectors=600, out='build/model/accuracy_1024.txt'),
    # 8x8 in the 8-layer build, and 4x4 in the default build for its saturated-PED counts
    '8layer': dict(
        curves=[curve('8x8 64-QAM', 2, 16, range(8), np.arange(24.0, 42.0), False, 8, 8),
                curve('8x8 64-QAM', 2, 32, range(8), np.arange(24.0, 42.0), False, 8, 8),
                curve('8x8 256-QAM', 3, 32, range(8), np.arange(30.0, 50.0), False, 8, 8),
                curve('4x4 64-QAM', 2, 16, range(4), np.arange(22.0, 37.0), False, target=False),
                curve('4x4 64-QAM', 2, 32, range(4), np.arange(22.0, 37.0), False, target=False),
                curve('4x4 256-QAM', 3, 32, range(4), np.arange(28.0, 44.0), False, target=False)],
        min_errors=1000, max_vectors=200000, check_vectors=1000, layers_max=8,
        out='build/model/accuracy_8layer.txt'),
}


def run_curve(rng, spec, min_errors, max_vectors):
    points = []
    for snr in spec['sweep']:
        point = run_point(rng, spec, snr, min_errors, max_vectors, 4000)
        points.append(point)
        print('%s K=%d %.1f dB: %d vectors' % (spec['name'], spec['k'], snr, point['vectors']), flush=True)
        if max(point['errors_fixed'], point['errors_float']) < TARGET_BER / 4 * point['bits']:
            break
    return points


def run_seeded(seed, index, spec, min_errors, max_vectors):
    return run_curve(np.random.default_rng([seed, index]), spec, min_errors, max_vectors)


def step_bits_arg(text):
    bits = tuple(int(field) for field in text.split(','))
    if len(bits) != 3 or min(bits) < 0 or max(bits) > 6 or bits[2] > bits[0] + 2:
        raise argparse.ArgumentTypeError('three counts A,Q,R from 0 to 6 with R at most A + 2, for example 2,2,2')
    return bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--set', choices=sorted(SETS), default='default')
    parser.add_argument('--out')
    parser.add_argument('--seed', type=int, default=3)
    parser.add_argument('--min-errors', type=int)
    parser.add_argument('--max-vectors', type=int)
    parser.add_argument('--check-vectors', type=int)
    parser.add_argument('--jobs', type=int, default=1, help='curves run in parallel, 1024 set only')
    parser.add_argument('--float-column-steps', action='store_true',
                        help='diagnosis: q and R of the fixed-point model from a floating-point QR')
    parser.add_argument('--column-step-bits', type=step_bits_arg, metavar='A,Q,R',
                        help="experiment: extra fraction bits of the working matrix, q' and t in the QR column "
                             "steps instead of the build's own (0,0,0 is the default build's arithmetic)")
    args = parser.parse_args()
    spec = SETS[args.set]
    if args.float_column_steps:
        spec = dict(spec, curves=[dict(c, float_steps=True) for c in spec['curves']])
    if args.column_step_bits is not None:
        spec = dict(spec, curves=[dict(c, step_bits=args.column_step_bits) for c in spec['curves']])
    min_errors = args.min_errors or spec['min_errors']
    max_vectors = args.max_vectors or spec['max_vectors']
    qam1024 = args.set == '1024'
    layers_max = spec.get('layers_max', 4)
    rng = np.random.default_rng(args.seed)
    start = time.time()
    lines = []

    def say(text):
        print(text, flush=True)
        lines.append(text)

    check_vectors = args.check_vectors or spec['check_vectors']
    bad, total = cross_check(rng, check_vectors, qam1024)
    say('vectorized against scalar model, %d vectors: %d differ in entry or z, %d in the final list, %d in LLRs'
        % (total, bad['entry'], bad['search'], bad['llr']))
    # a stream of its own, so the sweep below draws as before
    weak_rng = np.random.default_rng([args.seed, 1])
    weak, total = cross_check_weak(weak_rng, check_vectors, qam1024)
    say('the same on weak matrices, %d vectors: %d differ in entry or z, %d in the final list, %d in LLRs'
        % (total, weak['entry'], weak['search'], weak['llr']))
    if layers_max == 8:
        # the 8-layer build, alone and with 1024-QAM, on streams of their own
        for build_qam1024 in (False, True):
            name = '8-layer build%s' % (' with 1024-QAM' if build_qam1024 else '')
            wide_rng = np.random.default_rng([args.seed, 2, int(build_qam1024)])
            wide, total = cross_check(wide_rng, check_vectors, build_qam1024, 8)
            say('%s, vectorized against scalar model, %d vectors: %d differ in entry or z, %d in the final '
                'list, %d in LLRs' % (name, total, wide['entry'], wide['search'], wide['llr']))
            weak8, total = cross_check_weak(wide_rng, check_vectors, build_qam1024, 8)
            say('%s, the same on weak matrices, %d vectors: %d differ in entry or z, %d in the final list, '
                '%d in LLRs' % (name, total, weak8['entry'], weak8['search'], weak8['llr']))
            for key in bad:
                bad[key] += wide[key] + weak8[key]
    shapes = sorted({'%dx%d' % (c['layers'], c['layers']) for c in spec['curves']})
    say('channel: %s Rayleigh, mean received power %.4f of full scale squared per antenna (I and Q at '
        '-15 dBFS rms), SNR = received signal power / noise variance per antenna'
        % (' and '.join(shapes), RX_POWER))
    if qam1024:
        say('NOISE_EXP: the largest value that keeps the 16-bit noise value below 2^15')
    if args.float_column_steps:
        say('diagnosis: q and R of the fixed-point model from a floating-point QR of its working matrix, '
            'rounded to the stored formats')
    if args.column_step_bits is not None:
        say("experiment: column steps with %d, %d and %d extra fraction bits in the working matrix, q' and t"
            % args.column_step_bits)
    say('')

    if qam1024 or layers_max == 8:
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_seeded, args.seed, n, c, min_errors, max_vectors)
                       for n, c in enumerate(spec['curves'])]
            results = [f.result() for f in futures]
    else:
        results = [run_curve(rng, c, min_errors, max_vectors) for c in spec['curves']]

    say('%-20s %3s %5s %3s %10s %10s %8s %9s %11s %7s %7s %9s'
        % ('layers measured', 'K', 'SNR', 'NE', 'BER fixed', 'BER float', 'vectors', 'bits', 'errors fixed',
           'float', 'clipped', 'sat PED'))
    summary = []
    for c, points in zip(spec['curves'], results):
        for p in points:
            say('%-20s %3d %5.1f %3d %10.3e %10.3e %8d %9d %11d %7d %7d %9d'
                % (c['name'], c['k'], p['snr'], p['noise_exp'], p['errors_fixed'] / p['bits'],
                   p['errors_float'] / p['bits'], p['vectors'], p['bits'], p['errors_fixed'], p['errors_float'],
                   p['clipped'], p['saturated']))
        sweep = [p['snr'] for p in points]
        snr_fixed = snr_at(sweep, [p['errors_fixed'] / p['bits'] for p in points], TARGET_BER)
        snr_float = snr_at(sweep, [p['errors_float'] / p['bits'] for p in points], TARGET_BER)
        summary.append((c, snr_fixed, snr_float, near_target(points)))

    say('')
    say('%-20s %3s %16s %16s %8s %22s' % ('layers measured', 'K', 'SNR fixed (dB)', 'SNR float (dB)', 'loss',
                                         'sat PED near 1e-3'))
    worst = 0.0
    for c, snr_fixed, snr_float, (sat, vectors) in summary:
        loss = snr_fixed - snr_float
        if c.get('target', True):
            worst = max(worst, loss) if not np.isnan(loss) else float('nan')
        say('%-20s %3d %16.2f %16.2f %8.2f %22s' % (c['name'] + ('' if c.get('target', True) else ' (ref)'),
                                                    c['k'], snr_fixed, snr_float, loss,
                                                    '%d of %d' % (sat, vectors)))
    say('')
    say('worst loss at BER 1e-3: %.2f dB (target 0.3 dB), %.0f s' % (worst, time.time() - start))
    out = Path(args.out or spec['out'])
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text('\n'.join(lines) + '\n')
    return 0 if worst <= 0.3 and not any(bad.values()) and not any(weak.values()) else 1


if __name__ == '__main__':
    sys.exit(main())
