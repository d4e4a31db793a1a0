#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402
import anp_vec as v  # noqa: E402

LAYERS = ANTENNAS = 8
NORM = 0.49
# column 0 is a little shorter, so the quantized ports keep it as the first pivot
FIRST_NORM = 0.48
# share of each column 1 to 7 along antenna 0, the rest lies on antenna j alone
ALONG = 0.42

# 256-QAM in the 8-layer build and 1024-QAM in the build with both options
CASES = (
    dict(name='256-QAM', mod=m.MOD_QAM256, symbol=15, qam1024=0, port_shift=7),
    dict(name='1024-QAM', mod=m.MOD_QAM1024, symbol=31, qam1024=1, port_shift=8),
)


def channel():
    """Column 0 is 0.48 e0, column j is 0.42 e^(-i pi/4) e0 + 0.252 ej with norm 0.49."""
    a = np.zeros((ANTENNAS, LAYERS), complex)
    a[0, 0] = FIRST_NORM
    for j in range(1, LAYERS):
        a[0, j] = ALONG * np.exp(-1j * np.pi / 4)
        a[j, j] = np.sqrt(NORM ** 2 - ALONG ** 2)
    return a


def port_values(case):
    a = channel()
    sent = np.full((LAYERS, 2), case['symbol'])
    scale = 2.0 ** -case['port_shift']
    h = a * np.sqrt(v.ENERGY[case['mod']]) * scale
    y = a @ (sent[:, 0] + 1j * sent[:, 1]) * scale
    hq = np.zeros((1, 8, LAYERS, 2), np.int64)
    yq = np.zeros((1, 8, 2), np.int64)
    hq[0, :, :] = np.stack([np.round(h.real * 32768), np.round(h.imag * 32768)], axis=-1)
    yq[0, :] = np.stack([np.round(y.real * 32768), np.round(y.imag * 32768)], axis=-1)
    assert np.abs(hq).max() < 32768 and np.abs(yq).max() < 32768
    return hq, yq, sent


def vec_detect(case, hq, yq, k, width=None):
    mods = [case['mod']] * LAYERS
    entry = v.qr(hq, np.zeros(1, np.int64), LAYERS, ANTENNAS, mods, 0, case['qam1024'], layers_max=8)
    z = v.rotate(entry, yq, LAYERS, ANTENNAS, case['qam1024'], width)
    view = v.detection_view(entry, z, LAYERS)
    _, _, x = v.search(view, LAYERS, k, mods, qam1024=case['qam1024'], width=width)
    return v.layer_symbols(view, x, LAYERS)[0], entry, z[0]


def scalar_detect(case, hq, yq, k):
    cfg = m.make_cfg(layers=LAYERS, antennas=ANTENNAS, modulation=[case['mod']] * LAYERS, k=k,
                     qam1024=case['qam1024'], layers_max=8)
    hs = [[tuple(int(c) for c in hq[0, a, l]) for l in range(LAYERS)] for a in range(8)]
    ys = [tuple(int(c) for c in yq[0, a]) for a in range(8)]
    entry = m.qr_group(hs, 0, cfg)
    ctx = m.context(entry, cfg, 0, 0, 0)
    final = m.search(ctx, m.det_order(m.rotate(entry, ys, cfg), LAYERS))
    out = np.zeros((LAYERS, 2), np.int64)
    for j in range(LAYERS):
        out[ctx['perm'][j]] = final[0]['x'][j]
    return out, final[0]['ped']


def float_detect(case, hq, yq, k):
    hf = (hq[..., 0] + 1j * hq[..., 1]) / 32768
    yf = (yq[..., 0] + 1j * yq[..., 1]) / 32768
    mods = [case['mod']] * LAYERS
    fq = v.float_qr(hf, np.zeros(1), mods)
    view = v.float_view(fq, yf)
    _, _, x = v.search(view, LAYERS, k, mods, exact=False)
    return v.layer_symbols(view, x, LAYERS)[0]


def sliced_solution(case, hq, yq):
    # least squares on the quantized ports, then the nearest point per axis
    hf = (hq[0, ..., 0] + 1j * hq[0, ..., 1]) / 32768
    yf = (yq[0, ..., 0] + 1j * yq[0, ..., 1]) / 32768
    x = np.linalg.solve(hf, yf) * np.sqrt(v.ENERGY[case['mod']])
    grid = np.stack([x.real, x.imag], axis=-1)
    s_max = m.AXIS_POINTS[case['mod']] - 1
    return np.clip(2 * np.round((grid - 1) / 2) + 1, -s_max, s_max).astype(np.int64), grid


def text(sym):
    return ' '.join('%+d%+di' % tuple(s) for s in sym)


def run_case(case, expect, lines):
    hq, yq, sent = port_values(case)
    width = m.z_width(case['qam1024'], 8)
    lines.append('%s: 8x8 noise-free, column 0 of norm %.2f on antenna 0, columns 1 to 7 of norm %.2f with '
                 '%.2f e^(-i pi/4) on antenna 0, every symbol %+d%+di, ports scaled by 2^-%d'
                 % (case['name'], FIRST_NORM, NORM, ALONG, case['symbol'], case['symbol'], case['port_shift']))
    sliced, grid = sliced_solution(case, hq, yq)
    expect((sliced == sent).all() and np.abs(grid - sent).max() < 0.5,
           '%s least squares on the quantized ports: worst distance to the grid %.3f'
           % (case['name'], np.abs(grid - sent).max()))
    for k in (16, 32):
        floating = float_detect(case, hq, yq, k)
        expect((floating == sent).all(), '%s K=%d floating-point K-best: %s' % (case['name'], k, text(floating)))
        fixed, entry, z = vec_detect(case, hq, yq, k)
        peak = np.abs(z).max()
        expect((fixed == sent).all() and (1 << (width - 2)) <= peak < (1 << (width - 1)) - 1,
               '%s K=%d vectorized model, %d-bit z and u: %s, z of step 0 = %+d%+di (%.2f), |z| needs %d bits, '
               'perm %s' % (case['name'], k, width, 'sent vector' if (fixed == sent).all() else text(fixed),
                            z[0, 0], z[0, 1], z[0, 0] / 2 ** 15, int(peak).bit_length() + 1,
                            entry['perm'][0].tolist()))
        scalar, ped = scalar_detect(case, hq, yq, k)
        expect((scalar == sent).all() and ped < m.PED_MAX,
               '%s K=%d scalar model: %s, PED of the first entry %d'
               % (case['name'], k, 'sent vector' if (scalar == sent).all() else text(scalar), ped))
        narrow, _, narrow_z = vec_detect(case, hq, yq, k, width - 1)
        expect(not (narrow == sent).all(),
               '%s K=%d control, the same search with %d-bit z and u: %s, z of step 0 = %+d, so the check sees '
               'a saturation' % (case['name'], k, width - 1, text(narrow), narrow_z[0, 0]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', help='folder for result.txt')
    args = parser.parse_args()
    lines = []
    failed = False

    def expect(ok, line):
        nonlocal failed
        failed |= not ok
        lines.append(('ok    ' if ok else 'FAIL  ') + line)

    for case in CASES:
        run_case(case, expect, lines)
    verdict = 'FAIL' if failed else 'PASS'
    lines.append(verdict)
    print('\n'.join(lines))
    if args.out:
        folder = Path(args.out)
        folder.mkdir(parents=True, exist_ok=True)
        (folder / 'result.txt').write_text(verdict + '\n' + '\n'.join(lines) + '\n')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
