#!/usr/bin/env python3
"""Stimulus and expected vectors for the rotation unit testbench."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'model'))
import anp_model as model  # noqa: E402

NUM_ANT = 8
NUM_LAYERS_MAX = 8
NUM_OFFDIAG_MAX = 28
MOD_CODE_W = 3
LAYERS_W = 4
PERM_W = 3
Z_W_MAX = 24
NUM_BITS_MAX = 80
LLR_W_MAX = 8
AXIS_BITS_MAX = 5
PEN_W = 14
WM_W = 12
WM_FRAC = 5
PD_W = 5
RM_W = 9
RF_W = 4


class Packer:
    """Builds a packed SystemVerilog value, most significant field first."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        self.value = (self.value << width) | (value & ((1 << width) - 1))
        self.width += width

    def cplx(self, c, width):
        self.add(c[1], width)
        self.add(c[0], width)

    def hex(self):
        return format(self.value, 'x')


def padded(values, count, fill=0):
    return list(values) + [fill] * (count - len(values))


def pack_cfg(p, cfg):
    p.add(cfg.get('prior_en', 0), 1)
    p.add(cfg.get('prior_rm', 0), RM_W)
    p.add(cfg.get('prior_rf', 0), RF_W)
    p.add(cfg['layers'], LAYERS_W)
    p.add(cfg['antennas'], 4)
    for code in reversed(padded(cfg['modulation'], NUM_LAYERS_MAX)):
        p.add(code, MOD_CODE_W)
    p.add(cfg['k'], 6)
    p.add(cfg['group_size'], 4)
    p.add(cfg['subcarriers'], 12)
    p.add(cfg['symbols'], 8)
    p.add(cfg['llr_scale'], 8)
    p.add(cfg['llr_clip'], 7)
    p.add(cfg['bit_order'], 1)
    p.add(cfg.get('noise_exp', 0), 4)


def pack_desc(cfg, job_id, slot):
    p = Packer()
    pack_cfg(p, cfg)
    p.add(job_id, 8)
    p.add(slot, 8)
    return p.hex()


def pack_entry(entry):
    p = Packer()
    p.add(entry.get('prior_wm', 0), WM_W)
    p.add(entry.get('ped_down', 0), PD_W)
    for row in reversed(padded(entry['qh'], NUM_LAYERS_MAX, [(0, 0)] * NUM_ANT)):
        for ant in reversed(range(NUM_ANT)):
            p.cplx(row[ant], 16)
    for value in reversed(padded(entry['r_diag'], NUM_LAYERS_MAX)):
        p.add(value, 16)
    for value in reversed(padded(entry['r_off'], NUM_OFFDIAG_MAX, (0, 0))):
        p.cplx(value, 16)
    for value in reversed(padded(entry['perm'], NUM_LAYERS_MAX)):
        p.add(value, PERM_W)
    for value in reversed(padded(entry['beta'], NUM_LAYERS_MAX)):
        p.add(value, 30)
    for value in reversed(padded(entry['rho'], NUM_LAYERS_MAX)):
        p.add(value, 30)
    p.add(entry['ns_mant'], 16)
    p.add(entry['ns_exp'], 6)
    p.add(entry['exponent'], 5)
    p.add(entry.get('ped_unit', 0), 4)
    return p.hex()


def pack_vec(z_det, ctx):
    p = Packer()
    for value in reversed(padded(z_det, NUM_LAYERS_MAX, (0, 0))):
        p.cplx(value, Z_W_MAX)
    p.add(ctx.get('prior_en', 0), 1)
    p.add(ctx.get('ped_down', 0), PD_W)
    p.add(ctx['k'], 6)
    p.add(ctx['layers'], LAYERS_W)
    for value in reversed(padded(ctx['modulation'], NUM_LAYERS_MAX)):
        p.add(value, MOD_CODE_W)
    for value in reversed(padded(ctx['perm'], NUM_LAYERS_MAX)):
        p.add(value, PERM_W)
    p.add(ctx['narrow'], 1)
    for value in reversed(padded(ctx['r_diag'], NUM_LAYERS_MAX)):
        p.add(value, 16)
    for value in reversed(padded(ctx['r_off'], NUM_OFFDIAG_MAX, (0, 0))):
        p.cplx(value, 16)
    for value in reversed(padded(ctx['beta'], NUM_LAYERS_MAX)):
        p.add(value, 30)
    for value in reversed(padded(ctx['rho'], NUM_LAYERS_MAX)):
        p.add(value, 30)
    p.add(ctx['llr_scale'], 8)
    p.add(ctx['llr_clip'], 7)
    p.add(ctx['bit_order'], 1)
    p.add(ctx['ns_mant'], 16)
    p.add(ctx['ns_exp'], 6)
    p.add(ctx.get('ped_unit', 0), 4)
    p.add(ctx['job_id'], 8)
    p.add(ctx['last'], 1)
    p.add(ctx['pad'], 1)
    return p.hex()


def pack_samples(y):
    p = Packer()
    for ant in reversed(range(NUM_ANT)):
        p.cplx(y[ant], 16)
    return p.hex()


def s16(rng):
    return rng.randint(-32768, 32767)


def random_entry(rng, exponent, qam1024, layers_max):
    entry = dict(
        qh=[[(s16(rng), s16(rng)) for _ in range(NUM_ANT)] for _ in range(layers_max)],
        r_diag=[rng.randint(0, 32767) for _ in range(layers_max)],
        r_off=[(s16(rng), s16(rng)) for _ in range(layers_max * (layers_max - 1) // 2)],
        perm=rng.sample(range(layers_max), layers_max),
        beta=[rng.getrandbits(30) for _ in range(layers_max)],
        rho=[rng.getrandbits(30) for _ in range(layers_max)],
        ns_mant=rng.getrandbits(16),
        ns_exp=rng.randint(1, 49),
        exponent=exponent)
    if qam1024:
        entry['ped_unit'] = rng.randint(0, 15)
    return entry


def random_samples(rng, scale):
    if scale == 0:
        return [(s16(rng), s16(rng)) for _ in range(NUM_ANT)]
    return [(rng.randint(-scale, scale), rng.randint(-scale, scale)) for _ in range(NUM_ANT)]


def groups_of(cfg):
    return -(-cfg['subcarriers'] // cfg['group_size'])


def older(s, t):
    return 1 <= (t - s) % 256 <= 127


def newer(s, t):
    return 1 <= (s - t) % 256 <= 128


def random_cfg(rng, short, qam1024, layers_max):
    layers = rng.randint(1, layers_max)
    if short:
        subcarriers = rng.randint(1, 3)
        symbols = rng.randint(1, 2)
    else:
        subcarriers = rng.randint(1, 30)
        symbols = rng.randint(1, 3)
    top_code = model.MOD_QAM1024 if qam1024 else model.MOD_QAM256
    cfg = model.make_cfg(
        layers_max=layers_max, layers=layers, antennas=rng.randint(layers, 8),
        modulation=[rng.randint(0, top_code) for _ in range(layers_max)], k=rng.randint(1, 63),
        group_size=rng.randint(1, 12), subcarriers=subcarriers, symbols=symbols,
        llr_scale=rng.getrandbits(8), llr_clip=rng.randint(1, 127), bit_order=rng.randint(0, 1))
    if qam1024:
        cfg['qam1024'] = 1
        cfg['noise_exp'] = rng.randint(0, 15)
    return cfg


# samples that rotate to chosen values at the largest exponent, where the shift is 1. Every
# row of qh is 32767 on antennas 0 to 6 and 1 on antenna 7, times 1, -1, i or -i, so step 0
# gives z = (re, im) and the others its negation and its quarter turns
EDGE_VALUES = (2097151, 2097152, 4194303, 4194304, -2097152, -2097153, -4194304, -4194305)
EDGE_VALUES_WIDE = (8388607, 8388608, -8388608, -8388609)
EDGE_SIGNS = ((1, 0), (-1, 0), (0, 1), (0, -1))
EDGE_PERM = {4: [3, 1, 0, 2], 8: [3, 6, 1, 0, 7, 5, 2, 4]}


def edge_entry(qam1024, layers_max):
    entry = model.zero_entry(layers_max)
    entry['qh'] = [[(32767 * sr, 32767 * si) for _ in range(NUM_ANT - 1)] + [(sr, si)]
                   for sr, si in EDGE_SIGNS * (layers_max // 4)]
    entry['perm'] = EDGE_PERM[layers_max]
    entry['exponent'] = 13
    if qam1024:
        entry['ped_unit'] = 9
    return entry


def edge_axis(value):
    # 2 * value = 32767 * coarse + fine, spread over antennas 0 to 6 and antenna 7
    coarse = round(2 * value / 32767)
    fine = 2 * value - 32767 * coarse
    parts = []
    for _ in range(NUM_ANT - 1):
        part = max(-32768, min(32767, coarse))
        parts.append(part)
        coarse -= part
    assert coarse == 0 and -32768 <= fine <= 32767
    return parts + [fine]


def edge_samples(value_re, value_im):
    return list(zip(edge_axis(value_re), edge_axis(value_im)))


def edge_job(rng, job_id, slot, qam1024, layers_max):
    values = [(re, im) for re in EDGE_VALUES for im in EDGE_VALUES[::3]]
    values += [(-4194305 * 8, 4194304 * 8), (rng.randint(-2 ** 22, 2 ** 22), 2 ** 25)]
    modulation = [4 if qam1024 else 3, 3, 2, 0]
    if layers_max > 4:
        values += [(re, im) for re in EDGE_VALUES_WIDE for im in EDGE_VALUES_WIDE]
        modulation += [1, 3, 4 if qam1024 else 0, 2]
    cfg = model.make_cfg(layers=layers_max, antennas=8, modulation=modulation, k=32, group_size=12,
                         subcarriers=len(values), symbols=1, layers_max=layers_max)
    if qam1024:
        cfg['qam1024'] = 1
    groups = groups_of(cfg)
    job = dict(cfg=cfg, job_id=job_id & 0xFF, slot=slot, count=groups,
               entries=[edge_entry(qam1024, layers_max) for _ in range(groups)])
    beats = [(slot, int(index == len(values) - 1), edge_samples(*pair))
             for index, pair in enumerate(values)]
    return job, beats


def log2(value):
    return value.bit_length() - 1


def axis_bits(modulation):
    return log2(model.AXIS_POINTS[modulation])


class PriorSource:
    """Prior jobs, their group weights and the s_prior stream, drawn from their own generator
    so that the sample stream of a seed is the same with and without priors."""

    FAULTS = ['none'] * 5 + ['early', 'midlast', 'short', 'notlast', 'extra', 'stale', 'missing',
                             'as_sent']

    def __init__(self, rng, qam1024, layers_max, llr_w, share=0.7):
        self.rng = rng
        self.share = share
        self.qam1024 = qam1024
        self.layers_max = layers_max
        self.llr_w = llr_w
        self.slots = model.out_bits(qam1024, layers_max)
        self.beats = []

    def clip_limit(self):
        return (1 << (self.llr_w - 1)) - 1

    def random_code(self):
        top = 1 << (self.llr_w - 1)
        pick = self.rng.random()
        if pick < 0.15:
            return self.rng.choice([-top, top - 1, -top + 1])
        if pick < 0.3:
            return 0
        if pick < 0.6:
            return self.rng.randint(-4, 4)
        return self.rng.randint(-top, top - 1)

    def beat(self, slot, tlast, codes=None):
        if codes is None:
            codes = [self.random_code() for _ in range(self.slots)]
        self.beats.append((slot, tlast, codes))

    def random_wm(self):
        pick = self.rng.random()
        if pick < 0.1:
            return self.rng.choice([0, 1, (1 << WM_W) - 1])
        if pick < 0.7:
            return self.rng.randint(128, 256)
        return self.rng.randint(0, (1 << WM_W) - 1)

    def set_job(self, job, prior_en):
        cfg = job['cfg']
        if self.llr_w < LLR_W_MAX:
            cfg['llr_clip'] = self.rng.randint(1, self.clip_limit())
        cfg['prior_en'] = prior_en
        if prior_en:
            if cfg['llr_scale'] == 0:
                cfg['llr_scale'] = self.rng.randint(1, 255)
            scale = cfg['llr_scale']
            cfg['prior_rf'] = scale.bit_length()
            cfg['prior_rm'] = ((1 << (scale.bit_length() + 8)) // scale + 1) // 2
            for entry in job['entries']:
                unit = self.rng.randint(-16, 15)
                entry['prior_wm'] = self.random_wm()
                entry['ped_unit'] = max(unit, 0)
                entry['ped_down'] = max(-unit, 0)

    def job(self, job, res, sent, clean=False, final=False):
        slot = job['slot']
        prior_en = final or self.rng.random() < self.share
        self.set_job(job, int(prior_en))
        if not prior_en:
            # a source that sends priors for a job without them
            if not clean and self.rng.random() < 0.1:
                for _ in range(self.rng.randint(1, 2)):
                    self.beat(slot, self.rng.randint(0, 1))
            return
        fault = 'none' if clean else self.rng.choice(self.FAULTS)
        if not clean and sent < res and self.rng.random() < 0.5:
            fault = 'as_sent'
        if res == 1 and fault in ('early', 'midlast', 'short'):
            fault = 'none'
        # as many beats as the samples sent, none with tlast, so that the next job's beat can
        # wait at the stage when a slot change closes this one
        if fault == 'as_sent':
            for _ in range(sent):
                self.beat(slot, 0)
            return
        if fault == 'missing':
            return
        if fault == 'stale':
            for _ in range(self.rng.randint(1, 3)):
                self.beat((slot - self.rng.randint(1, 100)) % 256, self.rng.randint(0, 1))
        length = res
        if fault in ('early', 'short'):
            length = self.rng.randint(1 if fault == 'early' else 0, res - 1)
        # a tlast inside a full stream leaves beats of the job that its later REs must not read
        middle = self.rng.randint(0, res - 2) if fault == 'midlast' else -1
        for index in range(length):
            self.beat(slot, int(index == middle or
                                (index == length - 1 and fault not in ('short', 'notlast'))))
        if fault == 'notlast':
            extra = self.rng.randint(0, 2)
            for index in range(extra):
                self.beat(slot, int(index == extra - 1))
        if fault == 'extra':
            for _ in range(self.rng.randint(1, 3)):
                self.beat(slot, self.rng.randint(0, 1))

    def edge(self, job, res):
        # the largest penalty, 127 * 4095
        self.set_job(job, 1)
        top = 1 << (self.llr_w - 1)
        job['cfg']['llr_clip'] = self.clip_limit()
        for entry in job['entries']:
            entry['prior_wm'] = (1 << WM_W) - 1
        for index in range(res):
            codes = [self.rng.choice([-top, top - 1, -top + 1, 0, 1, -1]) for _ in range(self.slots)]
            self.beat(job['slot'], int(index == res - 1), codes)


def prior_codes(cfg, data, qam1024):
    """Codes of the slots a job reads, clipped to its LLR_CLIP, in m_out slot order."""
    codes = [0] * NUM_BITS_MAX
    clip = cfg['llr_clip']
    per_layer = model.bits_per_layer(qam1024)
    for layer in range(cfg['layers']):
        for bit in range(2 * axis_bits(cfg['modulation'][layer])):
            slot = per_layer * layer + bit
            codes[slot] = max(-clip, min(clip, data[slot]))
    return codes


def prior_map(cfg, entry, codes, qam1024):
    """Sign and penalty of each label bit in detection order, from the mapping rule."""
    prior = [[[(0, 0)] * AXIS_BITS_MAX for _ in range(2)] for _ in range(NUM_LAYERS_MAX)]
    layers = cfg['layers']
    per_layer = model.bits_per_layer(qam1024)
    weight = entry.get('prior_wm', 0)
    for index in range(layers):
        layer = entry['perm'][layers - 1 - index]
        bits = axis_bits(cfg['modulation'][layer])
        for bit in range(2 * bits):
            if cfg['bit_order'] == 0:
                axis, label = bit % 2, bit // 2
            elif bit < bits:
                axis, label = 0, bit
            else:
                axis, label = 1, bit - bits
            code = codes[per_layer * layer + bit]
            prior[index][axis][label] = (int(code < 0), model.rnd(abs(code) * weight, WM_FRAC))
    return prior


def pack_prior(prior):
    p = Packer()
    for index in reversed(range(NUM_LAYERS_MAX)):
        for axis in (1, 0):
            for label in reversed(range(AXIS_BITS_MAX)):
                neg, pen = prior[index][axis][label]
                assert 0 <= pen < (1 << PEN_W)
                p.add(neg, 1)
                p.add(pen, PEN_W)
    return p.hex()


def pack_codes(codes):
    p = Packer()
    for code in reversed(codes):
        p.add(code, LLR_W_MAX)
    return p.hex()


def pack_prior_beat(codes, llr_w):
    p = Packer()
    for code in reversed(codes):
        p.add(code, llr_w)
    return p.hex()


class PriorFraming:
    """The prior framing rules, applied to the jobs as the sample stream frames them."""

    def __init__(self, beats):
        self.beats = beats
        self.next = 0
        self.errors = 0
        self.drop = False
        self.drop_slot = 0
        self.cut = False
        self.cases = dict(taken=0, older=0, newer=0, early=0, unended=0, dropped=0)

    def start(self):
        self.cut = False

    def take(self, slot, last):
        """Codes of the beat that an RE of an uncut prior job takes, None once its priors are cut."""
        while True:
            if self.next >= len(self.beats):
                raise RuntimeError('an RE of slot %d waits for a prior beat that never comes' % slot)
            beat_slot, tlast, data = self.beats[self.next]
            if self.drop and beat_slot == self.drop_slot:
                self.cases['dropped'] += 1
                self.next += 1
                self.drop = not tlast
                continue
            self.drop = False
            if older(beat_slot, slot):
                self.cases['older'] += 1
                self.errors += 1
                self.next += 1
                continue
            if newer(beat_slot, slot):
                self.cases['newer'] += 1
                self.errors += 1
                self.cut = True
                return None
            self.next += 1
            self.cases['taken'] += 1
            if tlast and not last:
                self.cases['early'] += 1
                self.errors += 1
                self.cut = True
            if last and not tlast:
                self.unended(slot)
            return data

    def unended(self, slot):
        self.cases['unended'] += 1
        self.errors += 1
        self.drop = True
        self.drop_slot = slot


def build(rng, scenario, job_total, qam1024, layers_max, source=None):
    jobs = []
    beats = []
    slot = rng.randint(0, 255)
    exponent = -4
    first = 0
    if scenario == 'edge':
        job, edge_beats = edge_job(rng, 0, slot, qam1024, layers_max)
        jobs.append(job)
        beats += edge_beats
        if source:
            source.edge(job, len(edge_beats))
        slot = (slot + 1) % 256
        first = 1
    for job_id in range(first, job_total):
        short = scenario == 'short'
        rate = scenario == 'rate'
        cfg = random_cfg(rng, short, qam1024, layers_max)
        if rate:
            # long clean jobs, mostly of the build's full layer count
            layers = layers_max if job_id % 3 != 1 else rng.randint(1, layers_max)
            cfg.update(layers=layers, antennas=8, group_size=12, subcarriers=48, symbols=5)
        elif job_id % 7 == 3 and not short:
            cfg['layers'] = 2
            cfg['modulation'][0] = cfg['modulation'][1] = rng.randint(0, 1)
            cfg['k'] = rng.choice([8, 32, 40, 63])
            if qam1024 and rng.randint(0, 1):
                cfg['modulation'][0] = cfg['modulation'][1] = model.MOD_QAM1024
        groups = groups_of(cfg)
        count = groups
        if not short and not rate and rng.random() < 0.3:
            count = rng.randint(0, groups - 1)
        entries = []
        for _ in range(count):
            entries.append(random_entry(rng, exponent, qam1024, layers_max))
            exponent = -4 if exponent == 13 else exponent + 1
        job = dict(cfg=cfg, job_id=job_id & 0xFF, slot=slot, count=count, entries=entries)
        jobs.append(job)
        res = cfg['subcarriers'] * cfg['symbols']
        fault = 'none' if short or rate else rng.choice(
            ['none'] * 6 + ['early_tlast', 'no_tlast', 'extra', 'cut', 'skip', 'stale_before'])
        scale = rng.choice([0, 0, 300, 4000])
        sent = res
        if fault == 'skip':
            job['skipped'] = True
        else:
            if fault == 'stale_before':
                for _ in range(rng.randint(1, 3)):
                    beats.append(((slot - rng.randint(1, 100)) % 256, rng.randint(0, 1),
                                  random_samples(rng, 0)))
            length = res
            if fault == 'early_tlast' and res > 1:
                length = rng.randint(1, res - 1)
            if fault == 'cut' and res > 1:
                length = rng.randint(1, res - 1)
            sent = length
            for index in range(length):
                tlast = int(index == length - 1)
                if fault in ('no_tlast', 'extra', 'cut'):
                    tlast = 0
                beats.append((slot, tlast, random_samples(rng, scale)))
            if fault == 'extra':
                for _ in range(rng.randint(1, 3)):
                    beats.append((slot, rng.randint(0, 1), random_samples(rng, 0)))
        if source:
            source.job(job, res, sent, clean=short or rate)
        slot = (slot + 1) % 256
    # a final clean job closes the stream
    cfg = random_cfg(rng, True, qam1024, layers_max)
    jobs.append(dict(cfg=cfg, job_id=job_total & 0xFF, slot=slot, count=groups_of(cfg),
                     entries=[random_entry(rng, 0, qam1024, layers_max)
                              for _ in range(groups_of(cfg))]))
    if source:
        res = cfg['subcarriers'] * cfg['symbols']
        source.job(jobs[-1], res, res, clean=True, final=True)
    for index in range(cfg['subcarriers'] * cfg['symbols']):
        beats.append((slot, int(index == cfg['subcarriers'] * cfg['symbols'] - 1),
                      random_samples(rng, 0)))
    return jobs, beats


def vector(job, entry, y, last, pad, data=None, written=True):
    cfg = job['cfg']
    qam1024 = cfg.get('qam1024', 0)
    prior_en = cfg.get('prior_en', 0) if written else 0
    z = model.rotate(entry, y, cfg)
    z_det = [z[cfg['layers'] - 1 - j] for j in range(cfg['layers'])]
    ctx = model.context(entry, cfg, job['job_id'], last, pad)
    ctx['prior_en'] = prior_en
    ctx['ped_down'] = entry.get('ped_down', 0) if prior_en else 0
    ctx['ped_unit'] = entry.get('ped_unit', 0) if qam1024 or prior_en else 0
    codes = [0] * NUM_BITS_MAX if data is None or not prior_en else prior_codes(cfg, data, qam1024)
    prior = prior_map(cfg, entry, codes, qam1024)
    return '%s %s %s' % (pack_vec(z_det, ctx), pack_prior(prior), pack_codes(codes))


def expect(jobs, beats, layers_max, framing):
    vectors = []
    frame_errors = 0
    skips = 0
    next_job = 0
    job = None
    for slot, tlast, y in beats:
        while True:
            if job is not None:
                cfg = job['cfg']
                live = cfg.get('prior_en', 0) and not framing.cut
                if slot != job['slot']:
                    if live:
                        framing.unended(job['slot'])
                    vectors.append(vector(job, model.zero_entry(layers_max), [(0, 0)] * NUM_ANT,
                                          1, 1))
                    frame_errors += 1
                    job = None
                    continue
                group = subcarrier // cfg['group_size']
                written = group < job['count']
                entry = job['entries'][group] if written else model.zero_entry(layers_max)
                by_count = subcarrier == cfg['subcarriers'] - 1 and symbol == cfg['symbols'] - 1
                last = by_count or tlast
                if tlast != by_count:
                    frame_errors += 1
                data = framing.take(job['slot'], last) if live else None
                # the prior beat of an unwritten group is taken and its codes are not used
                vectors.append(vector(job, entry, y, int(last), 0, data, written))
                subcarrier += 1
                if subcarrier == cfg['subcarriers']:
                    subcarrier = 0
                    symbol += 1
                if last:
                    job = None
                break
            candidate = jobs[next_job]
            if older(slot, candidate['slot']):
                frame_errors += 1
                break
            if newer(slot, candidate['slot']):
                skips += 1
                next_job += 1
                continue
            job = candidate
            next_job += 1
            framing.start()
            subcarrier = 0
            symbol = 0
    return vectors, frame_errors, skips


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--scenario', default='mixed')
    parser.add_argument('--jobs', type=int, default=60)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--qam1024', action='store_true', help='the 1024-QAM build')
    parser.add_argument('--layers-max', type=int, choices=(4, 8), default=4)
    parser.add_argument('--prior', action='store_true', help='the a-priori input build')
    parser.add_argument('--llr-w', type=int, choices=range(4, 9), default=LLR_W_MAX)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    source = None
    if args.prior:
        # every job of the rate case reads priors
        source = PriorSource(random.Random(args.seed * 7919 + 1), int(args.qam1024),
                             args.layers_max, args.llr_w, 1.0 if args.scenario == 'rate' else 0.7)
    jobs, beats = build(rng, args.scenario, args.jobs, int(args.qam1024), args.layers_max, source)
    priors = source.beats if source else []
    framing = PriorFraming([(slot, tlast, data) for slot, tlast, data in priors])
    vectors, frame_errors, skips = expect(jobs, beats, args.layers_max, framing)

    if args.prior:
        print('prior beats: ' + ', '.join('%s %d' % item for item in framing.cases.items()))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, 'jobs.txt'), 'w') as f:
        for job in jobs:
            f.write('%s %d\n' % (pack_desc(job['cfg'], job['job_id'], job['slot']), job['count']))
            for entry in job['entries']:
                f.write('%s\n' % pack_entry(entry))
    with open(os.path.join(args.out, 'samples.txt'), 'w') as f:
        for slot, tlast, y in beats:
            f.write('%x %d %s\n' % (slot, tlast, pack_samples(y)))
    with open(os.path.join(args.out, 'expected.txt'), 'w') as f:
        for line in vectors:
            f.write(line + '\n')
    with open(os.path.join(args.out, 'priors.txt'), 'w') as f:
        for slot, tlast, codes in priors:
            f.write('%x %d %s\n' % (slot, tlast, pack_prior_beat(codes, args.llr_w)))
    with open(os.path.join(args.out, 'counts.txt'), 'w') as f:
        f.write('%d %d %d %d\n' % (len(jobs), len(beats), len(vectors), frame_errors))
        f.write('%d %d %d %d\n' % (skips, len(priors), framing.errors, framing.next))


if __name__ == '__main__':
    main()
