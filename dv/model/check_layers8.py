#!/usr/bin/env python3
import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402

RX_POWER = 0.0625
ENERGY = (2, 10, 42, 170, 682)
QR_BOUND = 2.0 ** -9

# build pairs that differ only in LAYERS_MAX
BUILDS = (
    dict(),
    dict(qam1024=1),
    dict(qam256=0),
    dict(soft=0, num_lanes=1),
    dict(kmax=8, llr_w=5),
)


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
    return int(np.clip(np.round(x * 32768), -32768, 32767))


def largest_mod(build):
    if build.get('qam1024'):
        return m.MOD_QAM1024
    return m.MOD_QAM256 if build.get('qam256', 1) else m.MOD_QAM64


def random_cfg(rng, build, layers):
    kmax = build.get('kmax', 32)
    llr_w = build.get('llr_w', 8)
    top = largest_mod(build)
    antennas = int(rng.integers(layers, 9))
    mods = [int(x) for x in rng.integers(0, top + 1, layers)]
    group_size = int(rng.integers(1, 13))
    subcarriers = int(rng.integers(1, 2 * group_size + 1))
    cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods, k=int(rng.integers(1, kmax + 1)),
                     group_size=group_size, subcarriers=subcarriers, symbols=int(rng.integers(1, 3)),
                     llr_scale=int(rng.integers(0, 49)), llr_clip=(1 << (llr_w - 1)) - 1,
                     bit_order=int(rng.integers(0, 2)))
    if rng.random() < 0.3:
        cfg['llr_clip'] = int(rng.integers(1, 1 << (llr_w - 1)))
    return cfg


def noise_field(rng, cfg, sigma2, qam1024):
    # largest NOISE_EXP that keeps the noise value below 2^15, or a random one
    noise_exp = 0
    if qam1024:
        noise_exp = int(rng.integers(0, 16))
        if rng.random() < 0.7:
            noise_exp = max([0] + [e for e in range(16) if sigma2 * (1 << (20 + e)) < 1 << 15])
    cfg['noise_exp'] = noise_exp
    return int(min(0xFFFF, round(sigma2 * (1 << (20 + noise_exp)))))


def random_job(rng, cfg, snr_db, gain, qam1024):
    """Channels and samples of one job, h as port integers per group, 8 antennas by the build's layers."""
    layers, antennas = cfg['layers'], cfg['antennas']
    groups = -(-cfg['subcarriers'] // cfg['group_size'])
    std = np.sqrt(RX_POWER / layers / 2)
    channels = [std * (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
                for _ in range(groups)]
    sigma2 = RX_POWER / 10 ** (snr_db / 10)
    noise = noise_field(rng, cfg, sigma2, qam1024)
    hq = []
    for h in channels:
        rows = [[(0, 0)] * m.layers_max_of(cfg) for _ in range(8)]
        for a in range(antennas):
            for l in range(layers):
                rows[a][l] = (q16(h[a, l].real), q16(h[a, l].imag))
        hq.append(rows)
    samples = []
    for _ in range(cfg['symbols']):
        for sub in range(cfg['subcarriers']):
            h = channels[sub // cfg['group_size']]
            x = []
            for mod in cfg['modulation'][:layers]:
                points = m.AXIS_POINTS[mod]
                re, im = rng.integers(0, points, 2) * 2 - (points - 1)
                x.append(complex(re, im) / np.sqrt(ENERGY[mod]))
            y = gain * (h @ np.array(x))
            y = y + np.sqrt(sigma2 / 2) * (rng.standard_normal(antennas) + 1j * rng.standard_normal(antennas))
            y = np.concatenate([y, np.zeros(8 - antennas)])
            samples.append([(q16(val.real), q16(val.imag)) for val in y])
    return hq, noise, samples


def scenario(jobs, layers_max):
    events = []
    for slot, (cfg, hq, noise, samples) in enumerate(jobs, start=1):
        words = dict(zip((m.REG_CFG0, m.REG_CFG1, m.REG_CFG2), m.pack_cfg(cfg)))
        words[m.REG_CFG3] = m.pack_cfg3(cfg)
        words[m.REG_CFG4] = m.pack_cfg4(cfg)
        events += [('write', addr, data) for addr, data in words.items()]
        events.append(('write', m.REG_CTRL, 3))
        for g, h in enumerate(hq):
            events += m.chan_beats(h, noise, slot, int(g == len(hq) - 1), layers_max)
        events += [('samp', y, slot, int(n == len(samples) - 1)) for n, y in enumerate(samples)]
        events.append(('drain',))
        events += [('read', addr) for addr in (m.REG_STAT_JOB, m.REG_STAT_CLIP, m.REG_STAT_SAT)]
        events.append(('write', m.REG_STAT_POP, 1))
    return events


def outputs(result, slots):
    beats = [(b['llr'][:slots], b['hard'][:slots], b['job_id'], b['ped_sat'], b['clipped'], b['pad'], b['last'])
             for b in result['out']]
    tails = [b['llr'][slots:] + b['hard'][slots:] for b in result['out']]
    reads = [res for event, res in result['log'] if event[0] == 'read']
    return beats, tails, reads


def check_same_outputs(report, rng, jobs_per_build):
    """Jobs of 1 to 4 layers give the same beats and statistics with LAYERS_MAX 4 and 8."""
    for build in BUILDS:
        jobs = []
        for n in range(jobs_per_build):
            layers = 1 + n % 4
            cfg = random_cfg(rng, build, layers)
            kind = rng.random()
            snr_db = float(rng.uniform(-5, 45)) if kind > 0.1 else 90.0
            gain = 8.0 if kind < 0.05 else 1.0
            jobs.append((cfg,) + random_job(rng, cfg, snr_db, gain, build.get('qam1024', 0)))
        slots = m.out_bits(build.get('qam1024', 0))
        base = m.run_block(scenario(jobs, 4), dict(build, layers_max=4))
        wide = m.run_block(scenario(jobs, 8), dict(build, layers_max=8))
        beats4, _, reads4 = outputs(base, slots)
        beats8, tails8, reads8 = outputs(wide, slots)
        same = beats4 == beats8 and reads4 == reads8
        empty = all(not any(t) for t in tails8)
        count = sum(len(job[3]) for job in jobs)
        sat = sum(b[3] for b in beats4)
        clipped = sum(b[4] for b in beats4)
        name = ' '.join('%s=%d' % kv for kv in build.items()) or 'default'
        report.expect(same and empty and len(beats4) == count,
                      'same outputs, %s: %d jobs of 1 to 4 layers, %d REs (%d with a saturated PED, '
                      '%d clipped), slots above %d zero' % (name, len(jobs), count, sat, clipped, slots - 1))


def rayleigh_group(rng, layers, antennas, gain=1.0):
    std = np.sqrt(RX_POWER / layers / 2) * gain
    h = std * (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
    rows = [[(0, 0)] * 8 for _ in range(8)]
    for a in range(antennas):
        for l in range(layers):
            rows[a][l] = (q16(h[a, l].real), q16(h[a, l].imag))
    return h, rows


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


def check_qr8(report, rng, groups):
    """Column steps over 16 rows against the accuracy bound, noise scale exponent in 0 to 49."""
    worst = 0.0
    checked = skipped = 0
    exps = []
    ok = True
    for n in range(groups):
        qam1024 = n % 2
        layers = int(rng.integers(5, 9)) if n % 3 else int(rng.integers(1, 9))
        antennas = int(rng.integers(layers, 9))
        top = m.MOD_QAM1024 if qam1024 else m.MOD_QAM256
        mods = [int(x) for x in rng.integers(0, top + 1, layers)]
        _, hq = rayleigh_group(rng, layers, antennas, float(rng.choice([1.0, 0.2, 0.02, 2.5])))
        noise_exp = int(rng.integers(0, 16)) if qam1024 else 0
        snr = float(rng.uniform(-5, 50))
        noise = int(min(0xFFFF, round(RX_POWER / 10 ** (snr / 10) * (1 << (20 + noise_exp)))))
        if rng.random() < 0.1:
            noise = 0
        cfg = m.make_cfg(layers=layers, antennas=antennas, modulation=mods, qam1024=qam1024,
                         noise_exp=noise_exp, layers_max=8)
        entry = m.qr_group(hq, noise, cfg)
        ok &= all(d >= 0 for d in entry['r_diag'])
        ok &= entry['perm'][layers:] == list(range(layers, 8))
        ok &= all(entry['r_diag'][k] == 0 and entry['beta'][k] == 0 for k in range(layers, 8))
        if noise:
            exps.append(entry['ns_exp'])
        perm = entry['perm'][:layers]
        live = all(any(val != (0, 0) for val in entry['q_full'][k]) for k in range(layers))
        if saturated(entry) or not live:
            skipped += 1
            continue
        checked += 1
        a_n = np.array([[complex(*entry['a_norm'][i][p]) for p in perm] for i in range(16)]) / 2 ** 17
        q = np.array([[complex(*entry['q_full'][k][i]) for k in range(layers)] for i in range(16)]) / 2 ** 14
        r = np.array([[complex(*entry['r_full'][k][j]) for j in range(layers)] for k in range(layers)]) / 2 ** 15
        scale = np.sqrt((np.abs(a_n) ** 2).sum(axis=0)).max()
        worst = max(worst, np.abs(a_n - q @ r).max() / scale)
    in_range = all(0 <= e <= 49 for e in exps)
    report.expect(worst < QR_BOUND and ok and in_range,
                  'qr, 8-layer build: %d groups of 1 to 8 layers, worst max|A_n - QR| = 2^%.2f of the largest '
                  'column norm (bound 2^-9), %d skipped (saturation or null column), noise-scale exponent '
                  '%d to %d' % (checked, np.log2(worst), skipped, min(exps), max(exps)))


def check_decisions8(report, rng, vectors):
    """Eight layers at 45 dB decide the sent symbols, with 1024-QAM in the combined build."""
    errors = total = 0
    for n in range(vectors):
        qam1024 = n % 2
        top = m.MOD_QAM1024 if qam1024 else m.MOD_QAM256
        mods = [int(x) for x in rng.integers(0, top + 1, 8)]
        h, hq = rayleigh_group(rng, 8, 8)
        snr = 55.0 if qam1024 else 45.0
        sigma2 = RX_POWER / 10 ** (snr / 10)
        noise_exp = 9 if qam1024 else 0
        noise = int(round(sigma2 * (1 << (20 + noise_exp))))
        cfg = m.make_cfg(layers=8, antennas=8, modulation=mods, k=16, qam1024=qam1024, noise_exp=noise_exp,
                         layers_max=8)
        entry = m.qr_group(hq, noise, cfg)
        sent = []
        for mod in mods:
            points = m.AXIS_POINTS[mod]
            sent.append(tuple(int(c) for c in rng.integers(0, points, 2) * 2 - (points - 1)))
        x = np.array([complex(*s) / np.sqrt(ENERGY[mod]) for s, mod in zip(sent, mods)])
        y = h @ x + np.sqrt(sigma2 / 2) * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
        samples = [(q16(val.real), q16(val.imag)) for val in y]
        ctx = m.context(entry, cfg, 0, 0, 0)
        final = m.search(ctx, m.det_order(m.rotate(entry, samples, cfg), 8))
        decided = [None] * 8
        for j in range(8):
            decided[ctx['perm'][j]] = final[0]['x'][j]
        errors += sum(d != s for d, s in zip(decided, sent))
        total += 8
    report.expect(errors <= total // 100,
                  'decisions, 8x8 at K=16, 256-QAM at 45 dB and 1024-QAM at 55 dB: %d of %d symbols wrong'
                  % (errors, total))


def check_block8(report):
    """Registers of the 8-layer build and the limits of the default build."""
    ok = True
    for layers_max in (4, 8):
        build = dict(m.DEFAULT_BUILD, layers_max=layers_max)
        block = m.Block(build)
        ok &= block.read(m.REG_BUILD1) == ((layers_max == 8) << 1, 0)
        block.write(m.REG_CFG0, 0xFFFFFFFF)
        block.write(m.REG_CFG3, 0xFFFFFFFF)
        block.write(m.REG_CFG4, 0xFFFFFFFF)
        ok &= block.read(m.REG_CFG0) == (0x1F3FFFFF, 0)
        ok &= block.read(m.REG_CFG3) == (0x1FFF, 0)
        ok &= block.read(m.REG_CFG4) == (0xFF, 0)
        for layers in range(16):
            cfg = m.make_cfg(layers=layers, antennas=8, layers_max=layers_max)
            refused = m.commit_errors(cfg, build) >> 1 & 1
            ok &= refused == int(not 1 <= layers <= layers_max)
        for layer in range(8):
            mods = [1] * 8
            mods[layer] = m.MOD_QAM256
            cfg = m.make_cfg(layers=8, antennas=8, modulation=mods, layers_max=8)
            ok &= m.commit_errors(cfg, dict(build, qam256=0, layers_max=8)) == 1 << 3
            cfg = m.make_cfg(layers=layer, antennas=8, modulation=mods, layers_max=8)
            ok &= not m.commit_errors(cfg, dict(build, qam256=0, layers_max=8)) >> 3 & 1
            cfg = m.make_cfg(layers=8, antennas=8, layers_max=8)
            cfg['q1024'] = 1 << layer
            ok &= m.commit_errors(cfg, dict(build, layers_max=8)) == 1 << 8
    word = m.pack_cfg4(dict(modulation=[0, 0, 0, 0, 3, 2, 1, m.MOD_QAM1024], mod_field=[0] * 7 + [2]))
    ok &= word == 0b10011011
    ok &= m.unpack_cfg(0, 0, 0, 0x80, 1, word, 8)['modulation'][4:] == [3, 2, 1, m.MOD_QAM1024]
    report.expect(ok, 'registers: BUILD1, CFG0 LAYERS [3:0], CFG3 Q1024 [7:0], CFG4, COMMIT_ERR reasons 1, 3 '
                      'and 8 over layers 0 to 7 in both builds')


def check_k1_clip(report, rng):
    """K=1 with 8 layers leaves every bit without a counter-hypothesis, so every LLR is clipped."""
    ok = True
    figures = []
    for qam1024 in (0, 1):
        mod = m.MOD_QAM1024 if qam1024 else m.MOD_QAM256
        slots = m.out_bits(qam1024, 8)
        build = dict(m.DEFAULT_BUILD, qam1024=qam1024, layers_max=8)
        cfg = m.make_cfg(layers=8, antennas=8, modulation=[mod] * 8, k=1, group_size=4, subcarriers=4,
                         llr_scale=16, llr_clip=100, layers_max=8)
        job = (cfg,) + random_job(rng, cfg, 40.0, 1.0, qam1024)
        events = scenario([job], 8)
        split = max(n for n, event in enumerate(events) if event[0] == 'samp')
        run = m.Runner(build)
        for event in events[:split]:
            run.do(event)
        for beat in run.block.out:
            ok &= beat['clipped'] == 1 and beat['clip_count'] == slots
            ok &= all(abs(value) == 100 for value in beat['llr'])
        ok &= run.block.samp_job['clip'] == 3 * slots
        # the counter starts near its limit, so the last RE saturates STAT_CLIP
        run.block.samp_job['clip'] = m.stat_clip_max(8) - slots // 2
        for event in events[split:]:
            run.do(event)
        reads = [result for event, result in run.log if event[0] == 'read']
        ok &= reads[1] == (m.stat_clip_max(8), 0) == ((1 << 27) - 1, 0)
        figures.append('%d clipped LLRs a RE with %s' % (slots, '1024-QAM' if qam1024 else '256-QAM'))
    report.expect(ok, 'K=1, 8 layers: %s, clipped flag set, STAT_CLIP saturates at 2^27 - 1' % ', '.join(figures))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', help='folder for result.txt')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=40, help='jobs per build pair')
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    report = Report()
    start = time.time()
    check_block8(report)
    check_qr8(report, rng, 300)
    check_decisions8(report, rng, 60)
    check_k1_clip(report, rng)
    check_same_outputs(report, rng, args.jobs)
    verdict = 'FAIL' if report.failed else 'PASS'
    report.say('%s in %.0f s' % (verdict, time.time() - start))
    if args.out:
        folder = Path(args.out)
        folder.mkdir(parents=True, exist_ok=True)
        (folder / 'result.txt').write_text(verdict + '\n' + '\n'.join(report.lines) + '\n')
    return 1 if report.failed else 0


if __name__ == '__main__':
    sys.exit(main())
