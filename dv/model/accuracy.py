#!/usr/bin/env python3
import argparse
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


def draw(rng, batch, mod, snr_db):
    points = m.AXIS_POINTS[mod]
    std = np.sqrt(RX_POWER / LAYERS / 2)
    h = np.zeros((batch, 8, 4), complex)
    h[:, :ANTENNAS, :LAYERS] = std * (rng.standard_normal((batch, ANTENNAS, LAYERS))
                                      + 1j * rng.standard_normal((batch, ANTENNAS, LAYERS)))
    sym = rng.integers(0, points, (batch, LAYERS, 2)) * 2 - (points - 1)
    x = np.zeros((batch, 4), complex)
    x[:, :LAYERS] = (sym[..., 0] + 1j * sym[..., 1]) / np.sqrt(v.ENERGY[mod])
    sigma2 = RX_POWER / 10 ** (snr_db / 10)
    y = np.einsum('bal,bl->ba', h, x)
    y[:, :ANTENNAS] += np.sqrt(sigma2 / 2) * (rng.standard_normal((batch, ANTENNAS))
                                              + 1j * rng.standard_normal((batch, ANTENNAS)))
    return h, y, sigma2, sym


def detect_fixed(h, y, sigma2, mod, k):
    hq = np.stack([q16(h.real), q16(h.imag)], axis=-1)
    yq = np.stack([q16(y.real), q16(y.imag)], axis=-1)
    noise = np.full(h.shape[0], int(min(0xFFFF, round(sigma2 * (1 << 20)))), np.int64)
    entry = v.qr(hq, noise, LAYERS, ANTENNAS, [mod] * 4)
    z = v.rotate(entry, yq, LAYERS, ANTENNAS)
    view = v.detection_view(entry, z, LAYERS)
    _, _, x = v.search(view, LAYERS, k, mod)
    clipped = np.count_nonzero(np.abs(yq) >= 32767) + np.count_nonzero(np.abs(hq) >= 32767)
    return v.layer_symbols(view, x, LAYERS), clipped


def detect_float(h, y, sigma2, mod, k):
    fq = v.float_qr(h[:, :ANTENNAS, :LAYERS], np.full(h.shape[0], sigma2), [mod] * LAYERS)
    view = v.float_view(fq, y[:, :ANTENNAS])
    _, _, x = v.search(view, LAYERS, k, mod, exact=False)
    return v.layer_symbols(view, x, LAYERS)


def cross_check(rng, vectors):
    # the vectorized model must equal the scalar model exactly
    bad = 0
    per_case = vectors // 4
    for mod, k, snr in ((1, 8, 16), (1, 16, 22), (2, 8, 24), (2, 16, 30)):
        h, y, sigma2, _ = draw(rng, per_case, mod, snr)
        hq = np.stack([q16(h.real), q16(h.imag)], axis=-1)
        yq = np.stack([q16(y.real), q16(y.imag)], axis=-1)
        noise = np.full(per_case, int(round(sigma2 * (1 << 20))), np.int64)
        entry = v.qr(hq, noise, LAYERS, ANTENNAS, [mod] * 4)
        z = v.rotate(entry, yq, LAYERS, ANTENNAS)
        view = v.detection_view(entry, z, LAYERS)
        ped, invalid, x = v.search(view, LAYERS, k, mod)
        cfg = m.make_cfg(layers=LAYERS, antennas=ANTENNAS, modulation=[mod] * 4, k=k)
        for b in range(per_case):
            hs = [[tuple(int(c) for c in hq[b, a, l]) for l in range(4)] for a in range(8)]
            ys = [tuple(int(c) for c in yq[b, a]) for a in range(8)]
            ref = m.qr_group(hs, int(noise[b]), cfg)
            ctx = m.context(ref, cfg, 0, 0, 0)
            final = m.search(ctx, m.det_order(m.rotate(ref, ys, cfg), LAYERS))
            same = ref['perm'] == list(entry['perm'][b]) and ref['r_diag'] == list(entry['r_diag'][b])
            for n, cand in enumerate(final):
                if bool(cand['invalid']) != bool(invalid[b, n]):
                    same = False
                elif not cand['invalid']:
                    same &= cand['ped'] == ped[b, n]
                    same &= all(tuple(cand['x'][j]) == tuple(x[b, n, j]) for j in range(4))
            bad += not same
    return bad, per_case * 4


def snr_at(snrs, bers, target):
    for n in range(len(snrs) - 1):
        a, b = bers[n], bers[n + 1]
        if a >= target > b and a > 0 and b > 0:
            t = (np.log10(a) - np.log10(target)) / (np.log10(a) - np.log10(b))
            return snrs[n] + t * (snrs[n + 1] - snrs[n])
        if a >= target and b == 0:
            return snrs[n + 1]
    return float('nan')


def run_point(rng, mod, k, snr, min_errors, max_vectors, batch):
    points = m.AXIS_POINTS[mod]
    bits_per_vector = LAYERS * 2 * (points.bit_length() - 1)
    errors_fixed = errors_float = vectors = clipped = 0
    while vectors < max_vectors and min(errors_fixed, errors_float) < min_errors:
        h, y, sigma2, sym = draw(rng, batch, mod, snr)
        fixed, clip = detect_fixed(h, y, sigma2, mod, k)
        floating = detect_float(h, y, sigma2, mod, k)
        errors_fixed += v.bit_errors(fixed, sym, points).sum()
        errors_float += v.bit_errors(floating, sym, points).sum()
        clipped += clip
        vectors += batch
    bits = vectors * bits_per_vector
    return errors_fixed / bits, errors_float / bits, vectors, clipped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', default='build/model/accuracy.txt')
    parser.add_argument('--seed', type=int, default=3)
    parser.add_argument('--min-errors', type=int, default=1000)
    parser.add_argument('--max-vectors', type=int, default=400000)
    parser.add_argument('--check-vectors', type=int, default=2000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    start = time.time()
    lines = []

    def say(text):
        print(text, flush=True)
        lines.append(text)

    bad, total = cross_check(rng, args.check_vectors)
    say('vectorized against scalar model: %d of %d vectors differ' % (bad, total))
    say('channel: 4x4 Rayleigh, mean received power %.4f of full scale squared per antenna, '
        'SNR = received signal power / noise variance per antenna' % RX_POWER)
    say('')
    say('%-8s %3s %6s %10s %10s %9s' % ('mod', 'K', 'SNR', 'BER fixed', 'BER float', 'vectors'))

    summary = []
    for mod in (1, 2):
        for k in (8, 16):
            fixed_curve, float_curve, sweep = [], [], []
            for snr in SWEEPS[mod]:
                ber_fixed, ber_float, vectors, clipped = run_point(rng, mod, k, snr, args.min_errors,
                                                                    args.max_vectors, 4000)
                sweep.append(snr)
                fixed_curve.append(ber_fixed)
                float_curve.append(ber_float)
                say('%-8s %3d %6.1f %10.3e %10.3e %9d%s' % (('QPSK', '16-QAM', '64-QAM')[mod], k, snr,
                                                          ber_fixed, ber_float, vectors,
                                                          '  clipped %d' % clipped if clipped else ''))
                if ber_fixed < TARGET_BER / 4 and ber_float < TARGET_BER / 4:
                    break
            snr_fixed = snr_at(sweep, fixed_curve, TARGET_BER)
            snr_float = snr_at(sweep, float_curve, TARGET_BER)
            summary.append((mod, k, snr_fixed, snr_float))

    say('')
    say('%-8s %3s %16s %16s %8s' % ('mod', 'K', 'SNR fixed (dB)', 'SNR float (dB)', 'loss'))
    worst = 0.0
    for mod, k, snr_fixed, snr_float in summary:
        loss = snr_fixed - snr_float
        worst = max(worst, loss)
        say('%-8s %3d %16.2f %16.2f %8.2f' % (('QPSK', '16-QAM', '64-QAM')[mod], k, snr_fixed, snr_float, loss))
    say('')
    say('worst loss at BER 1e-3: %.2f dB (target 0.3 dB), %.0f s' % (worst, time.time() - start))
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text('\n'.join(lines) + '\n')
    return 0 if worst <= 0.3 and bad == 0 else 1


if __name__ == '__main__':
    sys.exit(main())
