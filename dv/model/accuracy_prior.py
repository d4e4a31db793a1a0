#!/usr/bin/env python3
import argparse
import concurrent.futures
import itertools
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import accuracy as a  # noqa: E402
import anp_model as m  # noqa: E402
import anp_vec as v  # noqa: E402

LAYERS = ANTENNAS = 4
K = 16
LLR_SCALE = 16
LLR_CLIP = 127
BIT_ORDER = 1
TARGET_BER = 1e-3
TARGET_LOSS = 0.3
TARGET_INFO = 0.02
ENERGY = {0: 2, 1: 10, 2: 42, 3: 170}
NAMES = {1: '16-QAM', 2: '64-QAM'}

# modulation, a-priori mutual information and sweep of each case
CASES = ((1, 0.5, np.arange(14.0, 25.0)), (1, 0.9, np.arange(10.0, 22.0)),
         (2, 0.5, np.arange(20.0, 31.0)), (2, 0.9, np.arange(15.0, 28.0)))


def set_scale(scale, clip):
    global LLR_SCALE, LLR_CLIP
    LLR_SCALE, LLR_CLIP = scale, clip


# gaussian priors

HERMITE = np.polynomial.hermite_e.hermegauss(80)


def j_function(sigma):
    # mutual information of a consistent gaussian llr of variance sigma^2
    nodes, weights = HERMITE
    llr = sigma * sigma / 2 + sigma * nodes
    return 1 - float(np.sum(weights * np.logaddexp(0, -llr)) / np.sqrt(2 * np.pi) / np.log(2))


def j_inverse(info):
    low, high = 0.0, 40.0
    for _ in range(80):
        mid = (low + high) / 2
        low, high = (mid, high) if j_function(mid) < info else (low, mid)
    return (low + high) / 2


def axis_labels(s, bits):
    # gray label bits of odd axis values, label index n last
    labels = [(s < 0).astype(np.int64)]
    rest = np.abs(s)
    for n in range(1, bits):
        step = 1 << (bits - n)
        labels.append((rest > step).astype(np.int64))
        rest = np.abs(rest - step)
    return np.stack(labels, axis=-1)


def prior_codes(rng, labels, sigma_a):
    mu = sigma_a * sigma_a / 2
    natural = mu * (1 - 2 * labels) + sigma_a * rng.standard_normal(labels.shape)
    return np.clip(np.rint(natural * LLR_SCALE / 16), -LLR_CLIP, LLR_CLIP).astype(np.int64)


def slot_of(layer, axis, n, bits):
    return 8 * layer + (axis * bits + n if BIT_ORDER else 2 * n + axis)


# floating-point k-best

def sorted_qr(h, sigma2, energy):
    """MMSE-extended QR of h (B, M, N) in grid units, pivot on the smallest remaining column norm."""
    batch, antennas, layers = h.shape
    work = np.zeros((batch, antennas + layers, layers), complex)
    work[:, :antennas] = h / np.sqrt(energy)
    work[:, antennas:] = np.sqrt(sigma2 / energy)[:, None, None] * np.eye(layers)
    rows = np.arange(batch)
    left = np.ones((batch, layers), bool)
    perm = np.zeros((batch, layers), np.int64)
    q = np.zeros((batch, antennas + layers, layers), complex)
    by_layer = np.zeros((batch, layers, layers), complex)
    for k in range(layers):
        norms = np.where(left, np.sum(np.abs(work) ** 2, axis=1), np.inf)
        pivot = np.argmin(norms, axis=1)
        perm[:, k] = pivot
        left[rows, pivot] = False
        column = work[rows, :, pivot]
        diag = np.sqrt(np.sum(np.abs(column) ** 2, axis=1))
        q[:, :, k] = column / diag[:, None]
        proj = np.where(left, np.einsum('bi,bil->bl', q[:, :, k].conj(), work), 0)
        work = work - q[:, :, k, None] * proj[:, None, :]
        by_layer[:, k] = proj
        by_layer[rows, k, pivot] = diag

    # columns into step order
    r = np.take_along_axis(by_layer, np.repeat(perm[:, None, :], layers, axis=1), axis=2)
    return q, r, perm


def kbest(h, y, sigma2, mod, prior, k=K, full=False):
    """Hard label bits and extrinsic llrs (B, N, 2, b) in layer order, prior (B, N, 2, b) in natural units."""
    batch, antennas, layers = h.shape
    points = m.AXIS_POINTS[mod]
    bits = points.bit_length() - 1
    top = points - 1
    grid = np.arange(-top, top + 1, 2)
    grid_labels = axis_labels(grid, bits)
    energy = ENERGY[mod]
    q, r, perm = sorted_qr(h, sigma2, energy)
    z = np.einsum('bak,ba->bk', q[:, :antennas].conj(), y)
    beta = sigma2 / energy
    rows = np.arange(batch)[:, None]
    narrow = not full and layers == 2 and k >= 2 * points * points

    # penalty of every axis value per detection index
    det_prior = prior[np.arange(batch)[:, None], perm[:, ::-1]]
    disagree = grid_labels[None, None, None] != (det_prior < 0)[:, :, :, None, :].astype(np.int64)
    table = np.sum(np.abs(det_prior)[:, :, :, None, :] * disagree, axis=-1)

    ped = np.full((batch, 1), 0.0)
    sym = np.zeros((batch, 1, layers, 2), np.int64)
    u_im = np.zeros((batch, 1))
    for level in range(2 * layers):
        j, imag = divmod(level, 2)
        step = layers - 1 - j
        diag = r[:, step, step].real[:, None, None]
        if imag:
            v0 = u_im
            carry = u_im
        else:
            u = np.broadcast_to(z[:, step, None], ped.shape).astype(complex)
            for jj in range(j):
                x = sym[:, :, jj, 0] + 1j * sym[:, :, jj, 1]
                u = u - r[:, step, layers - 1 - jj, None] * x
            v0, carry = u.real, u.imag
        delta = (v0[..., None] - diag * grid) ** 2 + beta[:, None, None] * (top * top - grid * grid)
        order = np.argsort(delta, axis=-1, kind='stable')
        cap = points if full else min(8 if level < 2 else 4, points)
        order = order[..., :cap]
        penalty = table[:, j, imag][np.arange(batch)[:, None, None], order]
        child = ped[..., None] + np.take_along_axis(delta, order, axis=-1) / sigma2[:, None, None] + penalty
        if narrow and level == 2:
            keep = np.argsort(np.argsort(child, axis=-1, kind='stable'), axis=-1) < 2
            child = np.where(keep, child, np.inf)
        flat = child.reshape(batch, -1)
        pick = np.argsort(flat, axis=1, kind='stable')[:, :k]
        parent, rank = np.divmod(pick, cap)
        ped = flat[rows, pick]
        sym = sym[rows, parent].copy()
        sym[:, :, j, imag] = grid[order[rows, parent, rank]]
        u_im = carry[rows, parent]

    # extrinsic llrs over the final list
    valid = np.isfinite(ped)
    entry_labels = axis_labels(sym, bits)
    ml = entry_labels[:, 0]
    differ = (entry_labels != ml[:, None]) & valid[:, :, None, None, None]
    has = differ.any(axis=1)
    first = np.argmax(differ, axis=1)
    counter = np.take_along_axis(np.broadcast_to(ped[:, :, None, None, None], differ.shape), first[:, None],
                                 axis=1)[:, 0]
    sign = 1 - 2 * ml
    clip = LLR_CLIP * 16 / LLR_SCALE
    ext = np.where(has, sign * (counter - ped[:, :1, None, None]) - det_prior, sign * clip)
    ext = np.clip(ext, -clip, clip)

    # detection order back to layers
    layer_of = perm[:, ::-1]
    hard = np.zeros_like(ml)
    out = np.zeros(ext.shape)
    hard[rows, layer_of] = ml
    out[rows, layer_of] = ext
    return hard, out


# exhaustive max-log map for the self-check

def exhaustive(h, y, sigma2, mod, prior):
    batch, antennas, layers = h.shape
    points = m.AXIS_POINTS[mod]
    bits = points.bit_length() - 1
    grid = np.arange(-(points - 1), points, 2)
    axes = np.array(list(itertools.product(grid, repeat=2 * layers))).reshape(-1, layers, 2)
    x = (axes[..., 0] + 1j * axes[..., 1]) / np.sqrt(ENERGY[mod])
    labels = axis_labels(axes, bits)
    metric = np.sum(np.abs(y[:, None] - np.einsum('bal,cl->bca', h, x)) ** 2, axis=2) / sigma2[:, None]
    metric = metric + np.sum(np.abs(prior)[:, None] * (labels[None] != (prior < 0)[:, None]), axis=(2, 3, 4))
    best = np.argmin(metric, axis=1)
    hard = labels[best]
    sign = 1 - 2 * hard
    counter = np.where(labels[None] != hard[:, None], metric[..., None, None, None], np.inf).min(axis=1)
    ext = sign * (counter - metric[np.arange(batch), best][:, None, None, None]) - prior
    return hard, ext


def self_check(rng):
    """Float K-best with every child and K at least the candidate count against exhaustive max-log MAP."""
    worst = 0.0
    wrong = 0
    for mod, layers, snr in ((0, 2, 0.0), (0, 2, 12.0), (1, 2, 8.0), (1, 2, 20.0), (0, 3, 6.0)):
        h, y, sigma2, sym = a.draw(rng, 200, mod, snr, layers, layers)
        h = h[:, :layers, :layers]
        y = y[:, :layers]
        points = m.AXIS_POINTS[mod]
        labels = axis_labels(sym, points.bit_length() - 1)
        prior = 2.0 * (1 - 2 * labels) + 2.0 * rng.standard_normal(labels.shape)
        prior = np.rint(prior * LLR_SCALE / 16) * 16 / LLR_SCALE
        count = points ** (2 * layers)
        hard, ext = kbest(h, y, np.full(200, sigma2), mod, prior, k=count, full=True)
        ref_hard, ref_ext = exhaustive(h, y, np.full(200, sigma2), mod, prior)
        wrong += int(np.count_nonzero(hard != ref_hard))
        clip = LLR_CLIP * 16 / LLR_SCALE
        worst = max(worst, float(np.max(np.abs(ext - np.clip(ref_ext, -clip, clip)))))
    return wrong, worst


# one chunk of one point

def mutual_information(hist):
    """Histogram estimate from counts (2, bins) of the llr per sent bit value."""
    p = hist / np.maximum(hist.sum(axis=1, keepdims=True), 1)
    mix = p.sum(axis=0)
    terms = np.where(p > 0, p * np.log2(np.where(p > 0, 2 * p / np.where(mix > 0, mix, 1), 1)), 0.0)
    return 0.5 * float(terms.sum())


def code_hist(codes, labels):
    return np.stack([np.bincount(codes[labels == bit] + LLR_CLIP, minlength=2 * LLR_CLIP + 1) for bit in (0, 1)])


def to_codes(natural):
    return np.clip(np.rint(natural * LLR_SCALE / 16), -LLR_CLIP, LLR_CLIP).astype(np.int64)


def scalar_detect(hq, yq, noise, mod, codes):
    """The model's own detect, one RE at a time."""
    batch = hq.shape[0]
    bits = m.AXIS_POINTS[mod].bit_length() - 1
    cfg = m.make_cfg(layers=LAYERS, antennas=ANTENNAS, modulation=[mod] * 4, k=K, llr_scale=LLR_SCALE,
                     llr_clip=LLR_CLIP, bit_order=BIT_ORDER, prior_en=1)
    index = [(layer, axis, n, slot_of(layer, axis, n, bits))
             for layer in range(LAYERS) for axis in range(2) for n in range(bits)]
    hard = np.zeros(codes.shape, np.int64)
    llr = np.zeros(codes.shape, np.int64)
    saturated = 0
    for b in range(batch):
        hs = [[tuple(int(c) for c in hq[b, ant, l]) for l in range(4)] for ant in range(8)]
        ys = [tuple(int(c) for c in yq[b, ant]) for ant in range(8)]
        slots = [0] * m.out_bits(0, 4)
        for layer, axis, n, slot in index:
            slots[slot] = int(codes[b, layer, axis, n])
        out = m.detect(m.qr_group(hs, noise, cfg), ys, cfg, prior=slots)
        for layer, axis, n, slot in index:
            hard[b, layer, axis, n] = out['hard'][slot]
            llr[b, layer, axis, n] = out['llr'][slot]
        saturated += out['ped_sat']
    return hard, llr, saturated


def fixed_detect(hq, yq, noise, mod, codes):
    """The same over a batch: the vectorized QR and rotation of accuracy.py, and the prior job's unit,
    penalties, search and extrinsic LLRs as specified. The run compares it with scalar_detect first."""
    batch = hq.shape[0]
    points = m.AXIS_POINTS[mod]
    bits = points.bit_length() - 1
    top = points - 1
    if v.narrow_flag(LAYERS, K, mod):
        raise ValueError('the batch search has no narrow rule')
    entry = v.qr(hq, np.full(batch, noise, np.int64), LAYERS, ANTENNAS, [mod] * 4)

    # prior unit and noise scale of each group
    unit = np.zeros(batch, np.int64)
    weight = np.zeros(batch, np.int64)
    for g in np.unique(entry['exponent']):
        unit[entry['exponent'] == g], weight[entry['exponent'] == g] = m.prior_unit(noise, int(g), 0, 0, LLR_SCALE)
    y, s = m.rsqrt(max(noise, 1))
    entry['ped_unit'] = unit
    entry['ns_mant'] = np.full(batch, m.usat((y * y) >> 16, 16), np.int64)
    entry['ns_exp'] = np.maximum(0, 41 + 2 * entry['exponent'] - 2 * s + unit)
    z = v.rotate(entry, yq, LAYERS, ANTENNAS)
    view = v.detection_view(entry, z, LAYERS)

    # penalty tables per detection index and axis
    rows = np.arange(batch)[:, None]
    det_codes = codes[rows, view['perm']]
    pen = (np.abs(det_codes) * weight[:, None, None, None] + 16) >> 5
    grid = np.arange(-top, top + 1, 2)
    disagree = axis_labels(grid, bits)[None, None, None] != (det_codes < 0)[:, :, :, None, :]
    table = np.minimum(0xFFFF, np.sum(pen[:, :, :, None, :] * disagree, axis=-1))

    # search
    shift = (m.PED_SHIFT - unit)[:, None, None]
    width_sat = v.z_width(False)
    t_values = np.arange(-(top - 1), top, 2)
    ped = np.full((batch, K), 0xFFFF, np.int64)
    ped[:, 0] = 0
    invalid = np.ones((batch, K), bool)
    invalid[:, 0] = False
    x = np.zeros((batch, K, LAYERS, 2), np.int64)
    u_im = np.zeros((batch, K), np.int64)
    for level in range(2 * LAYERS):
        j, imag = divmod(level, 2)
        if imag:
            v0 = carry = u_im
        else:
            ur = np.repeat(view['z'][:, None, j, 0], K, axis=1)
            ui = np.repeat(view['z'][:, None, j, 1], K, axis=1)
            for jj in range(j):
                rr, ri = view['r_off'][(j, jj)][:, None, 0], view['r_off'][(j, jj)][:, None, 1]
                ur = ur - (rr * x[:, :, jj, 0] - ri * x[:, :, jj, 1])
                ui = ui - (rr * x[:, :, jj, 1] + ri * x[:, :, jj, 0])
            v0, carry = v.sat(ur, width_sat), v.sat(ui, width_sat)
        r = view['r_diag'][:, j, None]
        rho = view['rho'][:, j, None]
        w = v0 * r
        count = np.sum(w[..., None] > rho[..., None] * t_values, axis=-1)
        up = (w > rho * (-top + 2 * count)).astype(np.int64)
        width = 8 if level < 2 else 4
        children = min(width, points)
        child = v.ORDER[mod, count, up][..., :width]
        e = v0[..., None] - r[..., None] * child
        delta = e * e + view['beta'][:, j, None, None] * (top * top - child * child)
        penalty = table[:, j, imag][np.arange(batch)[:, None, None], (child + top) // 2]
        child_ped = np.minimum(0xFFFF, ped[..., None] + (delta >> shift) + penalty)
        child_invalid = invalid[..., None] | (np.arange(width) >= children)
        child_ped = np.where(child_invalid, 0xFFFF, child_ped)
        key = np.where(child_invalid, 0x10000, child_ped).reshape(batch, -1)
        pick = np.argsort(key, axis=1, kind='stable')[:, :K]
        parent, rank = np.divmod(pick, width)
        ped = child_ped.reshape(batch, -1)[rows, pick]
        invalid = child_invalid.reshape(batch, -1)[rows, pick]
        x = x[rows, parent].copy()
        x[:, :, j, imag] = child[rows, parent, rank]
        u_im = carry[rows, parent]

    # extrinsic llrs
    labels = axis_labels(x, bits)
    ml = labels[:, 0]
    differ = (labels != ml[:, None]) & ~invalid[:, :, None, None, None]
    has = differ.any(axis=1)
    counter = np.take_along_axis(np.broadcast_to(ped[:, :, None, None, None], differ.shape),
                                 np.argmax(differ, axis=1)[:, None], axis=1)[:, 0]
    sign = 1 - 2 * ml
    value = (((counter - ped[:, :1, None, None]) * view['ns_mant'][:, None, None, None] * LLR_SCALE)
             >> view['ns_exp'][:, None, None, None]) - sign * 16 * det_codes
    size = np.minimum((np.abs(value) + 8) >> 4, LLR_CLIP)
    llr = np.where(value >= 0, sign, -sign) * size
    llr = np.where(has & (counter != 0xFFFF), llr, sign * LLR_CLIP)

    hard = np.zeros_like(ml)
    out = np.zeros_like(llr)
    hard[rows, view['perm']] = ml
    out[rows, view['perm']] = llr
    saturated = int(np.count_nonzero(np.any((ped == 0xFFFF) & ~invalid, axis=1)))
    return hard, out, saturated


def cross_check(seed, vectors):
    """Vectors whose hard bits or extrinsic LLRs differ between fixed_detect and the model's detect."""
    bad = total = 0
    for case, (mod, info, sweep) in enumerate(CASES):
        for point in (0, len(sweep) // 2, len(sweep) - 1):
            rng = np.random.default_rng([seed, 1000 + case, point])
            h, y, sigma2, sym = a.draw(rng, vectors, mod, float(sweep[point]))
            codes = prior_codes(rng, axis_labels(sym, m.AXIS_POINTS[mod].bit_length() - 1), j_inverse(info))
            hq, yq = a.quantize(h, y)
            noise = a.noise_field(sigma2, False)[0]
            batch = fixed_detect(hq, yq, noise, mod, codes)
            scalar = scalar_detect(hq, yq, noise, mod, codes)
            same = np.all(batch[0] == scalar[0], axis=(1, 2, 3)) & np.all(batch[1] == scalar[1], axis=(1, 2, 3))
            bad += int(np.count_nonzero(~same)) + int(batch[2] != scalar[2])
            total += vectors
    return bad, total


def run_chunk(seed, case, point, chunk, vectors):
    mod, info, sweep = CASES[case]
    snr = float(sweep[point])
    rng = np.random.default_rng([seed, case, point, chunk])
    bits = m.AXIS_POINTS[mod].bit_length() - 1
    h, y, sigma2, sym = a.draw(rng, vectors, mod, snr)
    labels = axis_labels(sym, bits)
    codes = prior_codes(rng, labels, j_inverse(info))
    prior = codes * 16.0 / LLR_SCALE
    hq, yq = a.quantize(h, y)
    noise = a.noise_field(sigma2, False)[0]
    sigma = np.full(vectors, sigma2)

    hard, llr, saturated = fixed_detect(hq, yq, noise, mod, codes)
    float_hard, float_ext = kbest(h[:, :ANTENNAS, :LAYERS], y[:, :ANTENNAS], sigma, mod, prior)
    full_hard, full_ext = kbest(h[:, :ANTENNAS, :LAYERS], y[:, :ANTENNAS], sigma, mod, prior, full=True)
    return dict(vectors=vectors, bits=labels.size, saturated=saturated,
                errors=dict(fixed=int(np.count_nonzero(hard != labels)),
                            float=int(np.count_nonzero(float_hard != labels)),
                            full=int(np.count_nonzero(full_hard != labels))),
                hist=dict(fixed=code_hist(llr, labels), float=code_hist(to_codes(float_ext), labels),
                          full=code_hist(to_codes(full_ext), labels), prior=code_hist(codes, labels)))


# sweep

class Point:
    def __init__(self, case, index, min_errors, max_vectors, chunk):
        self.case = case
        self.chunk = chunk
        self.index = index
        self.min_errors = min_errors
        self.max_vectors = max_vectors
        self.results = {}
        self.issued = 0
        self.used = None

    def settle(self):
        # the point is the sum of its chunks in order up to the stop rule, so the figures do not depend on
        # the order in which the workers finish
        total = None
        for n in range(len(self.results)):
            if n not in self.results:
                return
            total = add(total, self.results[n])
            if min(total['errors']['fixed'], total['errors']['float']) >= self.min_errors \
                    or total['vectors'] >= self.max_vectors:
                self.used = total
                return

    def estimate(self):
        total = None
        for result in self.results.values():
            total = add(total, result)
        return total


def add(total, result):
    if total is None:
        return dict(result, errors=dict(result['errors']),
                    hist={key: value.copy() for key, value in result['hist'].items()})
    for key in ('vectors', 'bits', 'saturated'):
        total[key] += result[key]
    for key in total['errors']:
        total['errors'][key] += result['errors'][key]
    for key in total['hist']:
        total['hist'][key] += result['hist'][key]
    return total


def ber(total, key):
    return total['errors'][key] / total['bits']


def ends_sweep(total):
    return max(ber(total, 'fixed'), ber(total, 'float')) < TARGET_BER / 4


def curve_points(curve):
    """The settled points of a finished sweep, or None while it runs."""
    points = []
    for point in curve:
        if point.used is None:
            return None
        points.append(point)
        if ends_sweep(point.used):
            break
    return points


def open_points(curve):
    # a point opens once the point below it has a first estimate that does not end the sweep
    out = []
    for point in curve:
        if point.used is not None:
            if ends_sweep(point.used):
                break
            continue
        if point.issued * point.chunk < point.max_vectors:
            out.append(point)
        estimate = point.estimate()
        if estimate is None or ends_sweep(estimate):
            break
    return out


def run_sweeps(seed, jobs, min_errors, max_vectors, chunk):
    curves = [[Point(case, n, min_errors, max_vectors, chunk) for n in range(len(sweep))]
              for case, (_, _, sweep) in enumerate(CASES)]
    pending = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs, initializer=set_scale,
                                                initargs=(LLR_SCALE, LLR_CLIP)) as pool:
        while any(curve_points(curve) is None for curve in curves):
            while len(pending) < 2 * jobs:
                candidates = [p for curve in curves if curve_points(curve) is None for p in open_points(curve)]
                if not candidates:
                    break
                point = min(candidates, key=lambda p: (p.issued, p.case, p.index))
                pending[pool.submit(run_chunk, seed, point.case, point.index, point.issued, chunk)] = \
                    (point, point.issued)
                point.issued += 1
            if not pending:
                raise RuntimeError('sweep stalled with unsettled points')
            finished, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                point, number = pending.pop(future)
                point.results[number] = future.result()
                if point.used is None:
                    point.settle()
                    if point.used is not None:
                        mod, info, sweep = CASES[point.case]
                        print('%s I_A %.1f %4.1f dB: %6d vectors, BER fixed %.2e float %.2e'
                              % (NAMES[mod], info, sweep[point.index], point.used['vectors'],
                                 ber(point.used, 'fixed'), ber(point.used, 'float')), flush=True)
        for future in pending:
            future.cancel()
    return [curve_points(curve) for curve in curves]


def interpolate(sweep, values, at):
    return float('nan') if np.isnan(at) else float(np.interp(at, sweep, values))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', default='build/model/accuracy_prior.txt')
    parser.add_argument('--seed', type=int, default=3)
    parser.add_argument('--jobs', type=int, default=6)
    parser.add_argument('--min-errors', type=int, default=1000)
    parser.add_argument('--max-vectors', type=int, default=200000)
    parser.add_argument('--check-vectors', type=int, default=100, help='per case and SNR in the cross-check')
    parser.add_argument('--llr-scale', type=int, default=LLR_SCALE,
                        help='diagnosis: LLR_SCALE of every job; the target is judged at 16 only')
    parser.add_argument('--llr-clip', type=int, default=LLR_CLIP, help='diagnosis: LLR_CLIP of every job')
    parser.add_argument('--chunk', type=int, default=1000, help='vectors a worker takes at a time')
    args = parser.parse_args()
    diagnosis = (args.llr_scale, args.llr_clip) != (LLR_SCALE, LLR_CLIP)
    set_scale(args.llr_scale, args.llr_clip)
    start = time.time()
    lines = []

    def say(text=''):
        print(text, flush=True)
        lines.append(text)

    wrong, worst = self_check(np.random.default_rng([args.seed, 99]))
    say('float K-best with every child against exhaustive max-log MAP, 1,000 vectors of 2x2 and 3x3 QPSK and '
        '16-QAM: %d hard bits differ, largest extrinsic difference %.2e' % (wrong, worst))
    check_ok = wrong == 0 and worst < 1e-6
    bad, total = cross_check(args.seed, args.check_vectors)
    say('batch model against the model\'s detect, %d vectors of prior jobs at three SNRs of every case: %d differ '
        'in hard bits, extrinsic LLRs or saturated PEDs' % (total, bad))
    check_ok &= bad == 0
    say('channel: 4x4 Rayleigh, K=%d, LLR_SCALE %d, LLR_CLIP %d, BIT_ORDER %d, received power %.4f of full scale '
        'squared per antenna, SNR = received power / noise variance per antenna'
        % (K, LLR_SCALE, LLR_CLIP, BIT_ORDER, a.RX_POWER))
    say('priors: consistent gaussian llrs of the sent bits, sigma_A = J^-1(I_A), rounded to codes and clipped; '
        'the float detectors take the same codes in natural units')
    say('I_E: histogram estimate over the output code grid, at the SNR where the model reaches BER 1e-3')
    if diagnosis:
        say('diagnosis: LLR_SCALE and LLR_CLIP differ from those of the target, which the run does not judge')
    say()

    curves = run_sweeps(args.seed, args.jobs, args.min_errors, args.max_vectors, args.chunk)
    say()
    say('%-8s %4s %5s %8s %10s %10s %10s %8s %8s %8s %8s %4s'
        % ('case', 'I_A', 'SNR', 'vectors', 'BER fixed', 'BER float', 'BER full', 'I_E fix', 'I_E flt', 'I_E full',
           'I_A', 'sat'))
    summary = []
    spread = (0.0, '')
    for (mod, info, sweep), points in zip(CASES, curves):
        snrs = [sweep[p.index] for p in points]
        rows = []
        for p, snr in zip(points, snrs):
            t = p.used
            row = dict(ber={key: ber(t, key) for key in t['errors']},
                       info={key: mutual_information(t['hist'][key]) for key in t['hist']})
            rows.append(row)
            gap = row['info']['fixed'] - row['info']['float']
            if abs(gap) > abs(spread[0]):
                spread = (gap, '%s I_A %.1f at %.1f dB' % (NAMES[mod], info, snr))
            say('%-8s %4.1f %5.1f %8d %10.3e %10.3e %10.3e %8.4f %8.4f %8.4f %8.4f %4d'
                % (NAMES[mod], info, snr, t['vectors'], row['ber']['fixed'], row['ber']['float'], row['ber']['full'],
                   row['info']['fixed'], row['info']['float'], row['info']['full'], row['info']['prior'],
                   t['saturated']))
        at = {key: a.snr_at(snrs, [row['ber'][key] for row in rows], TARGET_BER) for key in ('fixed', 'float', 'full')}
        info_at = {key: interpolate(snrs, [row['info'][key] for row in rows], at['fixed'])
                   for key in ('fixed', 'float')}
        summary.append((mod, info, at, info_at))

    say()
    say('%-8s %4s %10s %10s %10s %9s %9s %9s %10s %10s'
        % ('case', 'I_A', 'fixed dB', 'float dB', 'diff dB', 'I_E fix', 'I_E flt', 'I_E diff', 'full dB',
           'caps loss'))
    ok = check_ok
    for mod, info, at, info_at in summary:
        loss = at['fixed'] - at['float']
        diff = info_at['fixed'] - info_at['float']
        ok &= bool(abs(loss) <= TARGET_LOSS and abs(diff) <= TARGET_INFO)
        say('%-8s %4.1f %10.2f %10.2f %10.2f %9.4f %9.4f %9.4f %10.2f %10.2f'
            % (NAMES[mod], info, at['fixed'], at['float'], loss, info_at['fixed'], info_at['float'], diff,
               at['full'], at['float'] - at['full']))
    say()
    say('largest I_E difference of a sweep point: %.4f bit (%s)' % spread)
    verdict = ('not judged' if diagnosis else 'PASS') if ok else 'FAIL'
    say('target: model within %.1f dB of the float K-best at BER 1e-3 and within %.2f bit in I_E: %s, %.0f s'
        % (TARGET_LOSS, TARGET_INFO, verdict, time.time() - start))
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text('\n'.join(lines) + '\n')
    return 0 if ok and not diagnosis else 1


if __name__ == '__main__':
    sys.exit(main())
