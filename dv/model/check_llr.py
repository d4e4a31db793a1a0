#!/usr/bin/env python3
import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import accuracy as a  # noqa: E402
import anp_vec as v  # noqa: E402

SNR_DB = 45.0
LLR_SCALE = 128
# the floor of each of the 8 PED increments moves a path by under 8 LSB, at most one
# natural unit with the noise at 8 or more LSB, and the output rounds to 1/16 of a unit
TOL_ABS = 1.5
TOL_REL = 0.01
CASES = (((4, 4, 4, 4), 16, 4), ((4, 4, 4, 4), 32, 4), ((4, 4, 4, 4), 16, 8), ((4, 4, 0, 0), 16, 4))


def float_metrics(hq, yq, x, view, mods, layers, antennas):
    """||y - H x||^2 of every list entry on the quantized inputs, x in layer order."""
    hf = (hq[..., 0] + 1j * hq[..., 1])[:, :antennas, :layers] / 32768
    yf = (yq[..., 0] + 1j * yq[..., 1])[:, :antennas] / 32768
    batch, k = x.shape[:2]
    sym = np.zeros((batch, k, layers), complex)
    rows = np.arange(batch)
    for j in range(layers):
        sym[rows, :, view['perm'][:, j]] = x[:, :, j, 0] + 1j * x[:, :, j, 1]
    scale = np.array([1 / np.sqrt(v.ENERGY[mod]) for mod in mods[:layers]])
    err = yf[:, None, :] - np.einsum('bal,bkl->bka', hf, sym * scale)
    return (np.abs(err) ** 2).sum(axis=-1)


def check_case(rng, mods, k, antennas, vectors, float_steps, step_bits=None):
    layers = 4
    h, y, sigma2, _ = a.draw(rng, vectors, mods, SNR_DB, layers, antennas)
    hq, yq = a.quantize(h, y)
    out = a.fixed_list(hq, yq, sigma2, mods, k, True, layers, antennas, float_steps, step_bits)
    view, ped, invalid, x = out['view'], out['ped'], out['invalid'], out['x']
    mag, has, bits, used = v.llr_magnitudes(view, ped, invalid, x, layers, mods, LLR_SCALE)
    fixed = mag * 16.0 / LLR_SCALE

    # float max-log over the same list, signed towards the fixed hard bit
    noise = out['noise'] / float(1 << (20 + out['noise_exp']))
    metric = float_metrics(hq, yq, x, view, mods, layers, antennas) / noise
    metric = np.where(invalid, np.inf, metric)[:, :, None, None, None]
    same = bits == bits[:, :1]
    best_same = np.where(same, metric, np.inf).min(axis=1)
    best_other = np.where(same, np.inf, metric).min(axis=1)
    floating = best_other - best_same

    sat = (ped == 0xFFFF) & ~invalid
    checked = has & ~sat.any(axis=1)[:, None, None, None]
    diff = np.abs(fixed - floating)
    bound = TOL_ABS + TOL_REL * np.abs(floating)
    fails = checked & (diff > bound)
    lsb_per_unit = np.exp2(out['entry']['ns_exp']) / out['entry']['ns_mant']
    rel = diff[checked] / np.maximum(np.abs(floating[checked]), 1)
    return dict(checked=int(checked.sum()), fails=int(fails.sum()), skipped_sat=int((has & ~checked).sum()),
                no_counter=int((used & ~has).sum()), worst_abs=float(diff[checked].max()),
                p99_abs=float(np.percentile(diff[checked], 99)), median_rel=float(np.median(rel)),
                worst_rel=float(rel.max()), vectors_failing=int(fails.any(axis=(1, 2, 3)).sum()),
                median_llr=float(np.median(np.abs(floating[checked]))),
                lsb=(float(lsb_per_unit.min()), float(lsb_per_unit.max())), noise_exp=out['noise_exp'],
                flips=int((checked & (floating < 0)).sum()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--vectors', type=int, default=2000)
    parser.add_argument('--seed', type=int, default=14)
    parser.add_argument('--out', help='folder for result.txt')
    parser.add_argument('--float-column-steps', action='store_true',
                        help='diagnosis: q and R of the fixed-point model from a floating-point QR')
    parser.add_argument('--column-step-bits', type=a.step_bits_arg, metavar='A,Q,R',
                        help="experiment: extra fraction bits of the working matrix, q' and t in the QR column "
                             "steps instead of the build's own")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    start = time.time()
    lines = []
    failed = False
    lines.append('LLR magnitudes before clipping against float max-log over the same final list, %.0f dB SNR, '
                 'LLR_SCALE %d, tolerance %.1f natural units + %.0f%% of the float LLR' % (SNR_DB, LLR_SCALE, TOL_ABS,
                                                                                         100 * TOL_REL)
                 + (', q and R from a floating-point QR (diagnosis)' if args.float_column_steps else '')
                 + (', column steps with %d, %d and %d extra fraction bits (experiment)' % args.column_step_bits
                    if args.column_step_bits is not None else ''))
    for mods, k, antennas in CASES:
        r = check_case(rng, mods, k, antennas, args.vectors, args.float_column_steps, args.column_step_bits)
        name = '4x%d %s K=%d' % (antennas, '1024-QAM' if len(set(mods)) == 1 else '1024-QAM with QPSK', k)
        ok = r['fails'] == 0
        failed |= not ok
        lines.append('%s  %s: %d vectors, NOISE_EXP %d, %.1f to %.1f PED LSB per natural unit, %d LLRs checked '
                     '(median %.0f), %d outside tolerance in %d vectors, worst %.2f units (%.2f%%), 99th percentile '
                     '%.2f units, median relative error %.4f%%, %d sign differences, %d skipped for a saturated PED, '
                     '%d without a counter-hypothesis'
                     % ('ok  ' if ok else 'FAIL', name, args.vectors, r['noise_exp'], r['lsb'][0], r['lsb'][1],
                        r['checked'], r['median_llr'], r['fails'], r['vectors_failing'], r['worst_abs'],
                        100 * r['worst_rel'], r['p99_abs'], 100 * r['median_rel'], r['flips'], r['skipped_sat'],
                        r['no_counter']))
    verdict = 'FAIL' if failed else 'PASS'
    lines.append('%s in %.0f s' % (verdict, time.time() - start))
    print('\n'.join(lines))
    if args.out:
        folder = Path(args.out)
        folder.mkdir(parents=True, exist_ok=True)
        (folder / 'result.txt').write_text(verdict + '\n' + '\n'.join(lines) + '\n')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
