#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402
import anp_vec as v  # noqa: E402

QAM1024 = v.QAM1024
LAYERS = ANTENNAS = 4
# normalized units, every column norm below 0.5, scaled down by 2^7 at the ports
PORT_SHIFT = 7
SENT = np.array([[31, 1], [31, 31], [31, 31], [31, 31]])


def channel():
    """Columns 0.449 e1 and 0.399 e^(-i pi/4) e1 + 0.299 e(j+1), correlation 0.8."""
    a = np.zeros((ANTENNAS, LAYERS), complex)
    a[0, 0] = 0.449
    for j in range(1, LAYERS):
        a[0, j] = 0.399 * np.exp(-1j * np.pi / 4)
        a[j, j] = 0.299
    return a


def port_values():
    a = channel()
    h = a * np.sqrt(v.ENERGY[QAM1024]) / 2 ** PORT_SHIFT
    y = a @ (SENT[:, 0] + 1j * SENT[:, 1]) / 2 ** PORT_SHIFT
    hq = np.zeros((1, 8, 4, 2), np.int64)
    yq = np.zeros((1, 8, 2), np.int64)
    hq[0, :ANTENNAS, :LAYERS] = np.stack([np.round(h.real * 32768), np.round(h.imag * 32768)], axis=-1)
    yq[0, :ANTENNAS] = np.stack([np.round(y.real * 32768), np.round(y.imag * 32768)], axis=-1)
    assert np.abs(hq).max() < 32768 and np.abs(yq).max() < 32768
    return hq, yq, a


def vec_detect(hq, yq, k, qam1024):
    entry = v.qr(hq, np.zeros(1, np.int64), LAYERS, ANTENNAS, [QAM1024] * 4, 0, True)
    z = v.rotate(entry, yq, LAYERS, ANTENNAS, qam1024)
    view = v.detection_view(entry, z, LAYERS)
    _, _, x = v.search(view, LAYERS, k, QAM1024, qam1024=qam1024)
    return v.layer_symbols(view, x, LAYERS)[0], entry, z[0]


def scalar_detect(hq, yq, k):
    cfg = m.make_cfg(layers=LAYERS, antennas=ANTENNAS, modulation=[QAM1024] * 4, k=k, qam1024=1)
    hs = [[tuple(int(c) for c in hq[0, a, l]) for l in range(4)] for a in range(8)]
    ys = [tuple(int(c) for c in yq[0, a]) for a in range(8)]
    entry = m.qr_group(hs, 0, cfg)
    ctx = m.context(entry, cfg, 0, 0, 0)
    final = m.search(ctx, m.det_order(m.rotate(entry, ys, cfg), LAYERS))
    out = np.zeros((LAYERS, 2), np.int64)
    for j in range(LAYERS):
        out[ctx['perm'][j]] = final[0]['x'][j]
    return out


def float_detect(hq, yq, k):
    hf = (hq[..., 0] + 1j * hq[..., 1])[:, :ANTENNAS, :LAYERS] / 32768
    yf = (yq[..., 0] + 1j * yq[..., 1])[:, :ANTENNAS] / 32768
    fq = v.float_qr(hf, np.zeros(1), [QAM1024] * LAYERS)
    view = v.float_view(fq, yf)
    _, _, x = v.search(view, LAYERS, k, QAM1024, exact=False)
    return v.layer_symbols(view, x, LAYERS)[0]


def sliced_solution(hq, yq):
    # least squares on the quantized ports, then the nearest 1024-QAM point per axis
    hf = (hq[0, ..., 0] + 1j * hq[0, ..., 1])[:ANTENNAS, :LAYERS] / 32768
    yf = (yq[0, ..., 0] + 1j * yq[0, ..., 1])[:ANTENNAS] / 32768
    x = np.linalg.solve(hf, yf) * np.sqrt(v.ENERGY[QAM1024])
    grid = np.stack([x.real, x.imag], axis=-1)
    return np.clip(2 * np.round((grid - 1) / 2) + 1, -31, 31).astype(np.int64), grid


def text(sym):
    return ' '.join('%+d%+di' % tuple(s) for s in sym)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', help='folder for result.txt')
    args = parser.parse_args()
    hq, yq, a = port_values()
    lines = []
    failed = False

    def expect(ok, line):
        nonlocal failed
        failed |= not ok
        lines.append(('ok    ' if ok else 'FAIL  ') + line)

    cols = np.sqrt((np.abs(a) ** 2).sum(axis=0))
    corr = np.abs(a[:, 0].conj() @ a[:, 1]) / (cols[0] * cols[1])
    lines.append('channel: column norms %s, correlation %.3f, sent %s, zero noise'
                 % (' '.join('%.4f' % c for c in cols), corr, text(SENT)))
    sliced, grid = sliced_solution(hq, yq)
    expect((sliced == SENT).all() and np.abs(grid - SENT).max() < 0.5,
           'least squares on the quantized ports: %s, worst distance to the grid %.3f'
           % (text(sliced), np.abs(grid - SENT).max()))
    for k in (16, 32):
        floating = float_detect(hq, yq, k)
        expect((floating == SENT).all(), 'K=%d floating-point K-best: %s' % (k, text(floating)))
        fixed, entry, z = vec_detect(hq, yq, k, True)
        expect((fixed == floating).all(),
               'K=%d vectorized model, 23-bit z and u: %s, z of step 0 = %+d%+di (%.2f), exponent %d, perm %s'
               % (k, text(fixed), z[0, 0], z[0, 1], z[0, 0] / 2 ** 15, entry['exponent'][0],
                  entry['perm'][0].tolist()))
        try:
            scalar = scalar_detect(hq, yq, k)
            expect((scalar == floating).all(), 'K=%d scalar model: %s' % (k, text(scalar)))
        except (IndexError, KeyError, TypeError) as error:
            expect(False, 'K=%d scalar model cannot run the 1024-QAM build: %r' % (k, error))
        narrow, _, z22 = vec_detect(hq, yq, k, False)
        expect(not (narrow == SENT).all(),
               'K=%d control, the same search with 22-bit z and u: %s, z of step 0 = %+d, so the check '
               'sees a saturation' % (k, text(narrow), z22[0, 0]))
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
