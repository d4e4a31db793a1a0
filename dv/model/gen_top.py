#!/usr/bin/env python3
import argparse
import sys
import zlib
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import anp_model as m  # noqa: E402

ENERGY = (2, 10, 42, 170, 682)
RX_POWER = 0.0625
FULL_SCALE = 32768


def q16(v):
    return int(np.clip(np.round(v * FULL_SCALE), -FULL_SCALE, FULL_SCALE - 1))


def noise_field(snr_db, noise_exp=0, power=RX_POWER):
    return int(min(0xFFFF, round(power / 10 ** (snr_db / 10) * (1 << (20 + noise_exp)))))


class TrackedBlock(m.Block):
    # records per job the stream beats that bound its bank state and its statistics entry, so the
    # testbench can check register reads taken in traffic. Beat indices count from the last reset.
    def reset(self):
        self.phase = getattr(self, 'phase', -1) + 1
        self.jobs = getattr(self, 'jobs', [])
        self.job_stats = getattr(self, 'job_stats', [])
        self.chan_index = 0
        self.samp_index = 0
        self.job_count = 0
        self.bank_job = [None, None]
        super().reset()

    def chan_beat(self, data, user, last):
        taken = super().chan_beat(data, user, last)
        if taken:
            self.chan_index += 1
        return taken

    def samp_beat(self, y, slot, last):
        taken = super().samp_beat(y, slot, last)
        if taken:
            self.samp_index += 1
        return taken

    def start_job(self, slot):
        job = dict(phase=self.phase, number=self.job_count, chan_first=self.chan_index, chan_last=-1,
                   samp_first=-1, samp_last=-1, job_id=self.next_job_id, slot=slot, armed=self.armed)
        self.job_count += 1
        self.bank_job[self.ingest_bank] = job
        self.jobs.append(job)
        super().start_job(slot)

    def close_job(self):
        self.bank_job[self.ingest_job['bank']]['chan_last'] = self.chan_index
        super().close_job()

    def start_samp_job(self):
        self.bank_job[self.rotate_bank]['samp_first'] = self.samp_index
        super().start_samp_job()

    def finish_samp_job(self):
        job = self.samp_job
        self.bank_job[job['bank']]['samp_last'] = self.samp_index
        self.job_stats.append((self.phase, job['job_id'], job['clip'], job['sat']))
        super().finish_samp_job()


def cfg_words(cfg, build):
    # CFG3 is written in the 1024-qam build and wherever a case asks for its fields, and CFG4
    # for a job of 5 to 8 layers and wherever a case asks for its fields
    words = list(zip((m.REG_CFG0, m.REG_CFG1, m.REG_CFG2), m.pack_cfg(cfg)))
    cfg3 = m.pack_cfg3(cfg)
    if build['qam1024'] or cfg3 or cfg.get('write_cfg3'):
        words.append((m.REG_CFG3, cfg3))
    cfg4 = cfg.get('cfg4', m.pack_cfg4(cfg))
    if cfg4 or 'cfg4' in cfg or (build['layers_max'] > 4 and cfg['layers'] > 4):
        words.append((m.REG_CFG4, cfg4))
    return words


def group_beats(build):
    return m.beats_per_group(build['layers_max'])


def is_commit(addr, data, strb):
    return addr == m.REG_CTRL and strb & 1 and data & 2


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.run = m.Runner()
        self.run.block = TrackedBlock(self.run.block.build)
        self.annotate = False
        self.notes = {}
        self.width = self.run.block.build['layers_max']
        self.beats = group_beats(self.run.block.build)

    # registers

    def note_commit(self, addr, data, strb, reasons):
        if self.annotate and is_commit(addr, data, strb):
            self.notes[len(self.run.log) - 1] = 'K %02x' % reasons

    def shadow_reasons(self):
        block = self.run.block
        return m.commit_errors(block.shadow_cfg(), block.build)

    def write(self, addr, data, strb=0xF):
        self.run.barrier('write')
        reasons = self.shadow_reasons()
        self.run.do(('write', addr, data, strb))
        self.note_commit(addr, data, strb, reasons)

    # a write that the testbench issues while earlier samples still stream, ordered after the
    # s_chan beats listed ahead of it only
    def pwrite(self, addr, data, strb=0xF):
        self.write(addr, data, strb)
        event, result = self.run.log[-1]
        self.run.log[-1] = (('pwrite',) + event[1:], result)

    # a read checked by the testbench's register checker alone
    def vread(self, addr):
        self.run.do(('read', addr))
        self.run.log[-1] = (('vread', addr), None)

    def pset_cfg(self, cfg):
        for addr, word in cfg_words(cfg, self.run.block.build):
            self.pwrite(addr, word)

    def pcommit(self, cfg=None):
        if cfg is not None:
            self.pset_cfg(cfg)
        self.pwrite(m.REG_CTRL, 3)

    # an access that completes in the cycle in which s_chan takes the job's first beat. The model
    # has no cycles, so the outcome that the specification gives for the collision is set by the
    # order in which the two events enter it. The access always goes ahead of the beat in the file.
    def aligned(self, access, beat, access_first, lag=0):
        self.run.barrier('aligned access')
        reasons = self.shadow_reasons()
        if access_first:
            result = self.run.do(access)
            self.run.log.pop()
            self.run.do(beat)
            self.run.log.pop()
        else:
            self.run.do(beat)
            self.run.log.pop()
            result = self.run.do(access)
            self.run.log.pop()
        if self.run.chan:
            raise m.ScenarioError('aligned s_chan beat was not taken at once')
        # with a lag the beat is taken that many cycles after the access, which suits only an
        # access that the model takes first
        if lag and not access_first:
            raise m.ScenarioError('an access ahead of its s_chan beat is taken first')
        self.run.log.append((('aligned' if lag == 0 else 'aligned_next',) + access, result))
        if access[0] == 'write':
            self.note_commit(access[1], access[2], access[3], reasons)
        self.run.log.append((beat, None))

    # rst_n falls in the setup (phase 0) or access phase (phase 1) of an access. A held access
    # completes after the reset, so the model takes it after the reset.
    def reset_during(self, phase, hold, access):
        self.run.do(('drain',))
        self.run.barrier('reset')
        out = self.run.block.out
        self.run.block.reset()
        self.run.block.out = out
        reasons = self.shadow_reasons()
        result = None
        if hold:
            result = self.run.do(access)
            self.run.log.pop()
        self.run.log.append((('reset_access', phase, hold) + access, result))
        if hold and access[0] == 'write':
            self.note_commit(access[1], access[2], access[3], reasons)

    def read(self, addr):
        return self.run.do(('read', addr))

    def set_cfg(self, cfg):
        for addr, word in cfg_words(cfg, self.run.block.build):
            self.write(addr, word)

    def commit(self, cfg=None):
        if cfg is not None:
            self.set_cfg(cfg)
        self.write(m.REG_CTRL, 3)

    def check(self, irq_enable=None):
        self.run.do(('drain',))
        if irq_enable is not None:
            self.write(m.REG_IRQ_ENABLE, irq_enable)
            self.run.do(('irq',))
        for addr in (m.REG_IRQ_STATUS, m.REG_COMMIT_ERR, m.REG_JOB_INFO, m.REG_STATUS):
            self.read(addr)
        while self.run.block.stats:
            for addr in (m.REG_STAT_JOB, m.REG_STAT_CLIP, m.REG_STAT_SAT):
                self.read(addr)
            self.write(m.REG_STAT_POP, 0)
        self.read(m.REG_STAT_JOB)
        self.write(m.REG_IRQ_STATUS, m.IRQ_MASK)

    def reset(self):
        self.run.do(('drain',))
        self.run.do(('reset',))

    # channel and samples

    def channel(self, n_lay, n_ant, kind='rayleigh'):
        h = np.zeros((8, self.width), complex)
        if kind == 'rayleigh':
            std = np.sqrt(RX_POWER / n_lay / 2)
            h[:n_ant, :n_lay] = std * (self.rng.standard_normal((n_ant, n_lay))
                                       + 1j * self.rng.standard_normal((n_ant, n_lay)))
        elif kind == 'diagonal':
            for l in range(n_lay):
                h[l, l] = np.sqrt(RX_POWER)
        elif kind == 'zero':
            pass
        elif kind == 'rank1':
            col = np.sqrt(RX_POWER / n_lay / 2) * (self.rng.standard_normal(n_ant)
                                                   + 1j * self.rng.standard_normal(n_ant))
            for l in range(n_lay):
                h[:n_ant, l] = col * (1 if l % 2 == 0 else 1j)
        return h

    @staticmethod
    def h_ints(h):
        return [[(q16(h[a, l].real), q16(h[a, l].imag)) for l in range(h.shape[1])] for a in range(8)]

    def symbols(self, cfg):
        x = np.zeros(self.width, complex)
        for l in range(cfg['layers']):
            points = m.AXIS_POINTS[cfg['modulation'][l]]
            re, im = self.rng.integers(0, points, 2) * 2 - (points - 1)
            x[l] = (re + 1j * im) / np.sqrt(ENERGY[cfg['modulation'][l]])
        return x

    def sample(self, h, cfg, snr_db, scale=1.0):
        y = h @ self.symbols(cfg) * scale
        if snr_db is not None:
            std = np.sqrt(RX_POWER / 10 ** (snr_db / 10) / 2)
            y = y + std * (self.rng.standard_normal(8) + 1j * self.rng.standard_normal(8))
        y[cfg['antennas']:] = 0
        return [(q16(v.real), q16(v.imag)) for v in y]

    # beats past the group carry a count, and columns that h lacks are sent as zero
    def chan_group(self, h, noise, slot, last_group, beats=None, tlast_at=None):
        beats = self.beats if beats is None else beats
        tlast_at = self.beats - 1 if tlast_at is None else tlast_at
        for b in range(beats):
            if b >= self.beats:
                re, im = b, -b
            else:
                re, im = h[b % 8][b // 8] if b // 8 < len(h[b % 8]) else (0, 0)
            data = (re & 0xFFFF) | (im & 0xFFFF) << 16
            user = noise | last_group << 16 | slot << 17
            self.run.do(('chan', data, user, int(b == tlast_at)))

    def chan_beats(self, h, noise, slot, last_group):
        return m.chan_beats(h, noise, slot, last_group, self.width)

    def job_channels(self, cfg, kind='rayleigh'):
        groups = -(-cfg['subcarriers'] // cfg['group_size'])
        return [self.channel(cfg['layers'], cfg['antennas'], kind) for _ in range(groups)]

    def send_chan(self, cfg, slot, channels, noise, groups=None, last_flag_at=None):
        count = len(channels) if groups is None else groups
        flag_at = count - 1 if last_flag_at is None else last_flag_at
        for g in range(count):
            self.chan_group(self.h_ints(channels[g]), noise, slot, int(g == flag_at))

    def send_samp(self, cfg, slot, channels, snr_db, count=None, tlast_at=None, scale=1.0, start=0):
        total = cfg['subcarriers'] * cfg['symbols']
        count = total if count is None else count
        tlast_at = total - 1 if tlast_at is None else tlast_at
        for r in range(start, count):
            group = (r % cfg['subcarriers']) // cfg['group_size']
            h = channels[group] if group < len(channels) else self.channel(cfg['layers'], cfg['antennas'])
            self.run.do(('samp', self.sample(h, cfg, snr_db, scale), slot, int(r == tlast_at)))

    def job(self, cfg, slot, snr_db=20, kind='rayleigh', noise=None, commit=True, scale=1.0):
        if commit:
            self.commit(cfg)
        channels = self.job_channels(cfg, kind)
        noise = noise_field(snr_db, cfg['noise_exp']) if noise is None else noise
        self.send_chan(cfg, slot, channels, noise)
        self.send_samp(cfg, slot, channels, snr_db, scale=scale)
        return channels

    def start(self):
        self.read(m.REG_ID)
        self.read(m.REG_BUILD)
        self.write(m.REG_CTRL, 1)


def cfg_of(**fields):
    # the default clip is held inside the build's llr range
    clip = min(100, (1 << (m.DEFAULT_BUILD['llr_w'] - 1)) - 1)
    base = dict(layers=4, antennas=8, modulation=[1, 1, 1, 1], k=8, group_size=4, subcarriers=8,
                symbols=2, llr_scale=3, llr_clip=clip, bit_order=0, qam1024=m.DEFAULT_BUILD['qam1024'])
    base.update(fields)
    extra = {key: base.pop(key) for key in ('q1024', 'mod_field', 'write_cfg3', 'cfg4') if key in base}
    cfg = m.make_cfg(layers_max=m.DEFAULT_BUILD['layers_max'], **base)
    cfg.update(extra)
    return cfg


# cases

def case_basic(sc):
    sc.start()
    sc.job(cfg_of(subcarriers=12), slot=1, snr_db=20)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_modulation(sc):
    sc.start()
    for n, mod in enumerate(range(4)):
        sc.job(cfg_of(modulation=[mod] * 4, subcarriers=4, symbols=2, llr_scale=1 + 2 * n),
               slot=10 + n, snr_db=14 + 6 * mod)
    sc.check()


def case_mixed_modulation(sc):
    sc.start()
    sc.job(cfg_of(modulation=[0, 1, 2, 3], k=16, subcarriers=6, group_size=3), slot=3, snr_db=30)
    sc.job(cfg_of(modulation=[3, 2, 1, 0], k=16, subcarriers=6, group_size=3, bit_order=1), slot=4,
           snr_db=30)
    sc.check()


def case_layers(sc):
    sc.start()
    for n, (layers, antennas) in enumerate(((1, 1), (1, 4), (2, 2), (2, 8), (3, 3), (3, 6))):
        sc.job(cfg_of(layers=layers, antennas=antennas, modulation=[n % 4, 1, 2, 0], subcarriers=4),
               slot=20 + n, snr_db=18)
    sc.check()


def case_k1(sc):
    sc.start()
    sc.job(cfg_of(k=1, subcarriers=8), slot=7, snr_db=22)
    sc.job(cfg_of(k=1, layers=2, antennas=4, modulation=[2, 2, 0, 0]), slot=8, snr_db=26)
    sc.check()


def case_kmax(sc):
    sc.start()
    sc.job(cfg_of(k=32, modulation=[2] * 4, subcarriers=8), slot=30, snr_db=20)
    sc.check()


def case_k_large(sc):
    sc.start()
    sc.job(cfg_of(k=32, modulation=[0] * 4), slot=40, snr_db=8)
    sc.job(cfg_of(k=16, layers=1, antennas=2, modulation=[0] * 4), slot=41, snr_db=6)
    sc.job(cfg_of(k=24, layers=2, antennas=2, modulation=[1, 0, 0, 0]), slot=42, snr_db=10)
    sc.check()


def case_zero_channel(sc):
    sc.start()
    sc.job(cfg_of(k=8, subcarriers=4), slot=50, kind='zero', noise=0, snr_db=None)
    sc.job(cfg_of(k=4, layers=2, antennas=2, modulation=[0, 1, 0, 0], subcarriers=4), slot=51,
           kind='zero', noise=0, snr_db=None)
    sc.check()


# weak channels, every used component of A24 in 1 to 255 (integer port values up to weak_limit)

def weak_limit(mod):
    value = 0
    while m.rnd((value + 1) * m.NORM_CONST[mod], 8) <= 255:
        value += 1
    return value


def weak_channels(sc, cfg, least=1):
    channels = []
    for _ in range(-(-cfg['subcarriers'] // cfg['group_size'])):
        h = np.zeros((8, sc.width), complex)
        for l in range(cfg['layers']):
            top = weak_limit(cfg['modulation'][l])
            parts = sc.rng.integers(least, top + 1, (cfg['antennas'], 2))
            h[:cfg['antennas'], l] = (parts[:, 0] + 1j * parts[:, 1]) / FULL_SCALE
        channels.append(h)
    return channels


def require_weak(sc, cfg, channels, noise):
    for h in channels:
        entry = m.qr_group(sc.h_ints(h), noise, cfg)
        used = [entry['a24'][i][l] for i in range(12) for l in range(cfg['layers'])]
        if not all(0 <= part <= 255 for value in used for part in value) or entry['exponent'] != 13:
            raise m.ScenarioError('group that is not a weak matrix with g = 13')


def weak_job(sc, cfg, slot, noise=0, least=1, channels=None, scale=1.0):
    sc.commit(cfg)
    channels = weak_channels(sc, cfg, least) if channels is None else channels
    require_weak(sc, cfg, channels, noise)
    sc.send_chan(cfg, slot, channels, noise)
    sc.send_samp(cfg, slot, channels, None, scale=scale)


def case_weak_channel(sc):
    sc.start()
    weak_job(sc, cfg_of(k=8, modulation=[3] * 4, subcarriers=8, group_size=2), slot=52)
    weak_job(sc, cfg_of(k=16, layers=2, antennas=4, modulation=[1, 2, 0, 0], subcarriers=6, group_size=3,
                        bit_order=1), slot=53)
    weak_job(sc, cfg_of(k=32, layers=1, antennas=1, modulation=[0, 0, 0, 0], subcarriers=4, group_size=1),
             slot=54)
    weak_job(sc, cfg_of(k=4, layers=3, antennas=6, modulation=[2, 0, 3, 1], subcarriers=4, llr_scale=1),
             slot=55, least=0)
    # samples far above the channel drive the peds toward saturation
    weak_job(sc, cfg_of(k=16, layers=4, antennas=8, modulation=[0, 1, 2, 3], subcarriers=4, group_size=2),
             slot=56, scale=60.0)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_rank_deficient(sc):
    sc.start()
    sc.job(cfg_of(k=8, subcarriers=4), slot=60, kind='rank1', noise=0, snr_db=None)
    sc.job(cfg_of(k=16, layers=2, antennas=4, modulation=[0, 0, 0, 0], subcarriers=4), slot=61,
           kind='rank1', noise=0, snr_db=None)
    sc.check()


def case_saturated_ped(sc):
    sc.start()
    # strong samples far outside the grid drive every ped to 0xffff
    sc.job(cfg_of(k=8, modulation=[0] * 4, subcarriers=4), slot=70, kind='diagonal', snr_db=40, scale=4.0)
    sc.job(cfg_of(k=4, layers=2, antennas=2, modulation=[1, 1, 0, 0], subcarriers=4), slot=71,
           kind='diagonal', snr_db=None, noise=1, scale=3.8)
    sc.check()


def case_random_4layer(sc):
    sc.start()
    sc.job(cfg_of(k=16, modulation=[2] * 4, subcarriers=12, group_size=3), slot=80, snr_db=24)
    sc.job(cfg_of(k=8, modulation=[3] * 4, subcarriers=6, group_size=2), slot=81, snr_db=32)
    sc.check()


def case_back_to_back(sc):
    sc.start()
    plans = (dict(k=4, layers=4, modulation=[1, 1, 1, 1]),
             dict(k=16, layers=2, antennas=4, modulation=[2, 0, 0, 0]),
             dict(k=2, layers=3, modulation=[0, 3, 1, 0]),
             dict(k=32, layers=1, antennas=2, modulation=[3, 0, 0, 0]),
             dict(k=8, layers=4, modulation=[2, 2, 2, 2]),
             dict(k=1, layers=2, antennas=2, modulation=[1, 0, 0, 0]))
    cfgs = [cfg_of(subcarriers=2, symbols=1, group_size=1, **plan) for plan in plans]
    held = None
    sc.commit(cfgs[0])
    for n, cfg in enumerate(cfgs):
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, 90 + n, channels, noise_field(20))
        # commit the next job before these samples so the jobs overlap
        if n + 1 < len(cfgs):
            sc.commit(cfgs[n + 1])
        if held:
            sc.send_samp(*held)
        held = (cfg, 90 + n, channels, 20)
    sc.send_samp(*held)
    sc.check()


def clean_job(sc, slot, cfg=None):
    sc.job(cfg or cfg_of(subcarriers=4, symbols=1), slot=slot, snr_db=20, commit=cfg is None)


def case_frame_chan_tlast_early(sc):
    sc.start()
    cfg = cfg_of(subcarriers=8, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    noise = noise_field(20)
    sc.chan_group(sc.h_ints(channels[0]), noise, 1, 0, beats=20, tlast_at=19)
    sc.chan_group(sc.h_ints(channels[1]), noise, 1, 1)
    sc.send_samp(cfg, 1, channels, 20)
    sc.check()
    clean_job(sc, 2)
    sc.check()


def case_frame_chan_no_tlast(sc):
    sc.start()
    cfg = cfg_of(subcarriers=8, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    noise = noise_field(20)
    sc.chan_group(sc.h_ints(channels[0]), noise, 1, 0, beats=36, tlast_at=35)
    sc.chan_group(sc.h_ints(channels[1]), noise, 1, 1, beats=34, tlast_at=33)
    sc.send_samp(cfg, 1, channels, 20)
    clean_job(sc, 2)
    sc.check()


def case_frame_last_group_early(sc):
    sc.start()
    cfg = cfg_of(subcarriers=12, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20), groups=2, last_flag_at=1)
    sc.send_samp(cfg, 1, channels, 20)
    sc.check()
    clean_job(sc, 2)
    sc.check()


def case_frame_last_group_missing(sc):
    sc.start()
    cfg = cfg_of(subcarriers=8, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20), last_flag_at=5)
    sc.send_samp(cfg, 1, channels, 20)
    sc.check()
    clean_job(sc, 2)
    sc.check()


def case_frame_chan_old_slot(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=1)
    channels = sc.job(cfg, slot=1)
    sc.send_chan(cfg, 1, channels, noise_field(20))
    sc.check()
    clean_job(sc, 2)
    sc.check()


def case_frame_chan_slot_change(sc):
    sc.start()
    cfg = cfg_of(subcarriers=12, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    noise = noise_field(20)
    sc.chan_group(sc.h_ints(channels[0]), noise, 1, 0)
    sc.chan_group(sc.h_ints(channels[1]), noise, 1, 0, beats=10, tlast_at=40)
    sc.send_chan(cfg, 2, channels, noise)
    sc.send_samp(cfg, 1, channels, 20)
    sc.send_samp(cfg, 2, channels, 20)
    sc.check()
    clean_job(sc, 3)
    sc.check()


def case_frame_chan_drop_slot_change(sc):
    sc.start()
    cfg = cfg_of(subcarriers=12, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    noise = noise_field(20)
    sc.chan_group(sc.h_ints(channels[0]), noise, 1, 0)
    sc.chan_group(sc.h_ints(channels[1]), noise, 1, 0, beats=36, tlast_at=-1)
    sc.send_chan(cfg, 2, channels, noise)
    sc.send_samp(cfg, 1, channels, 20)
    sc.send_samp(cfg, 2, channels, 20)
    sc.check()
    clean_job(sc, 3)
    sc.check()


def case_frame_samp_old_slot(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=1)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 9, channels, noise_field(20))
    sc.send_samp(cfg, 8, channels, 20, count=2, tlast_at=1)
    sc.send_samp(cfg, 200, channels, 20, count=1)
    sc.send_samp(cfg, 9, channels, 20)
    sc.check()
    clean_job(sc, 10)
    sc.check()


def case_frame_samp_skip(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=1)
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.send_samp(cfg, 2, second, 20)
    sc.check()
    clean_job(sc, 3)
    sc.check()


def case_frame_samp_tlast_early(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20))
    clean = sc.job_channels(cfg)
    sc.send_chan(cfg, 2, clean, noise_field(20))
    sc.send_samp(cfg, 1, channels, 20, count=8, tlast_at=4)
    sc.send_samp(cfg, 2, clean, 20)
    sc.check()


def case_frame_samp_no_tlast(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20))
    clean = sc.job_channels(cfg)
    sc.send_chan(cfg, 2, clean, noise_field(20))
    sc.send_samp(cfg, 1, channels, 20, count=10, tlast_at=9)
    sc.send_samp(cfg, 2, clean, 20)
    sc.check()


def case_frame_samp_slot_change(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.send_samp(cfg, 1, first, 20, count=5)
    sc.send_samp(cfg, 2, second, 20)
    sc.check()
    clean_job(sc, 3)
    sc.check()


def case_frame_commit(sc):
    sc.start()
    good = cfg_of(subcarriers=4, symbols=1)
    bad = (dict(k=0), dict(k=33), dict(layers=0), dict(layers=5, antennas=8), dict(antennas=0),
           dict(antennas=9), dict(layers=4, antennas=3), dict(group_size=0), dict(group_size=13),
           dict(subcarriers=0), dict(symbols=0), dict(group_size=1, subcarriers=1025),
           dict(llr_clip=0),
           dict(k=0, layers=5, antennas=4, group_size=0, subcarriers=0, llr_clip=0))
    sc.commit(good)
    for fields in bad:
        sc.commit(cfg_of(**dict(dict(subcarriers=4, symbols=1), **fields)))
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
    sc.write(m.REG_CFG0, 0xFFFFFFFF, 0x3)
    sc.read(m.REG_CFG0)
    channels = sc.job_channels(good)
    sc.send_chan(good, 1, channels, noise_field(20))
    sc.send_samp(good, 1, channels, 20)
    sc.check()
    clean_job(sc, 2)
    sc.check()


def case_frame_apb(sc):
    sc.start()
    # 0x02c, 0x030 and 0x034 hold CFG3, BUILD1 and CFG4 since the later builds were defined
    for addr in (0x038, 0x03C, 0x050, 0x100, 0xFFC):
        sc.read(addr)
        sc.write(addr, 0x12345678)
    for addr in (m.REG_ID, m.REG_BUILD, m.REG_STATUS, m.REG_COMMIT_ERR, m.REG_JOB_INFO):
        sc.write(addr, 0xFFFFFFFF)
        sc.read(addr)
    sc.write(m.REG_CFG1, 0xFFFFFFFF, 0x4)
    sc.read(m.REG_CFG1)
    sc.write(m.REG_CFG2, 0xFFFFFFFF)
    sc.read(m.REG_CFG2)
    sc.write(m.REG_IRQ_ENABLE, 0xFFFFFFFF)
    sc.read(m.REG_IRQ_ENABLE)
    sc.write(m.REG_STAT_POP, 0)
    sc.read(m.REG_STAT_POP)
    clean_job(sc, 1)
    sc.check()


def case_slot_missing_tlast(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    third = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.send_samp(cfg, 1, first, 20, tlast_at=-1)
    sc.send_samp(cfg, 2, second, 20, count=6, tlast_at=-1)
    sc.send_chan(cfg, 3, third, noise_field(20))
    sc.send_samp(cfg, 3, third, 20)
    sc.check()


def case_slot_missing_last_group(sc):
    sc.start()
    cfg = cfg_of(subcarriers=12, symbols=1)
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20), groups=2, last_flag_at=-1)
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.send_samp(cfg, 1, first, 20)
    sc.send_samp(cfg, 2, second, 20)
    sc.check()


def case_slot_reset_leftover(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 5, channels, noise_field(20))
    sc.send_samp(cfg, 5, channels, 20, count=3)
    sc.check()
    sc.reset()
    sc.read(m.REG_STATUS)
    sc.read(m.REG_JOB_INFO)
    sc.write(m.REG_CTRL, 1)
    sc.commit(cfg)
    fresh = sc.job_channels(cfg)
    sc.send_chan(cfg, 6, fresh, noise_field(20))
    sc.send_samp(cfg, 5, channels, 20, start=3)
    sc.send_samp(cfg, 6, fresh, 20)
    sc.check()


def case_cfg_in_flight(sc):
    sc.start()
    first = cfg_of(k=16, modulation=[2] * 4, subcarriers=8, symbols=2)
    second = cfg_of(k=4, layers=2, antennas=4, modulation=[0, 1, 0, 0], subcarriers=4, symbols=3,
                    llr_scale=40, llr_clip=50, bit_order=1)
    sc.commit(first)
    channels = sc.job_channels(first)
    sc.send_chan(first, 1, channels, noise_field(24))
    sc.send_samp(first, 1, channels, 24, count=8)
    sc.commit(second)
    sc.set_cfg(cfg_of(k=2))
    sc.send_samp(first, 1, channels, 24, start=8)
    later = sc.job_channels(second)
    sc.send_chan(second, 2, later, noise_field(16))
    sc.send_samp(second, 2, later, 16)
    clean_job(sc, 3)
    sc.check()


def case_ml_k32(sc):
    sc.start()
    sc.job(cfg_of(k=32, layers=2, antennas=2, modulation=[0, 0, 0, 0], subcarriers=8, symbols=2), slot=1,
           snr_db=6)
    sc.job(cfg_of(k=32, layers=2, antennas=2, modulation=[1, 1, 0, 0], subcarriers=8, symbols=2), slot=2,
           snr_db=12)
    sc.check()


def case_throughput(sc):
    sc.start()
    sc.job(cfg_of(k=16, modulation=[3] * 4, group_size=12, subcarriers=96, symbols=8), slot=1,
           snr_db=30)
    sc.check()


def case_stats_overflow(sc):
    sc.start()
    cfg = cfg_of(subcarriers=1, symbols=1, group_size=1, modulation=[0] * 4, llr_scale=255)
    sc.commit(cfg)
    for n in range(10):
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, n + 1, channels, noise_field(10))
        sc.send_samp(cfg, n + 1, channels, 10)
    sc.check()


# resets in mid-traffic

def listed_beats(sc):
    listed = dict(chan=0, samp=0, prior=0)
    for event, _ in reversed(sc.run.log):
        if event[0] in ('cut', 'cut_access'):
            break
        if event[0] in listed:
            listed[event[0]] += 1
    return listed


def reset_in_traffic(sc, start, chan=0, samp=0, stall=0, irq=0, prior=0):
    # The testbench resets once chan s_chan, samp s_samp and prior s_prior beats listed after
    # start have been taken, and when stall is set, after s_samp has been refused for stall
    # cycles behind a held m_out. The model cannot say which beats leave before that, so it runs
    # the phase to its end and restarts as a fresh block. Beats of the phase that never left are
    # dropped by the testbench.
    listed = listed_beats(sc)
    chan_at = start['chan'] + chan if chan else 0
    samp_at = start['samp'] + samp if samp else 0
    prior_at = start.get('prior', 0) + prior if prior else 0
    if chan_at > listed['chan'] or samp_at > listed['samp'] or prior_at > listed['prior']:
        raise m.ScenarioError('reset waits for %d s_chan, %d s_samp and %d s_prior beats, %d, %d and %d listed'
                              % (chan_at, samp_at, prior_at, listed['chan'], listed['samp'],
                                 listed['prior']))
    sc.run.barrier('reset')
    sc.run.log.append((('cut', chan_at, samp_at, stall, irq, prior_at), len(sc.run.block.out)))
    sc.run.block.reset()


def chan_tail(sc, h, noise, slot, last_group, start):
    for beat in sc.chan_beats(h, noise, slot, last_group)[start:]:
        sc.run.do(beat)


def read_after_reset(sc):
    for addr in (m.REG_CTRL, m.REG_STATUS, m.REG_IRQ_STATUS, m.REG_IRQ_ENABLE, m.REG_JOB_INFO,
                 m.REG_STAT_JOB):
        sc.read(addr)


def case_reset_chan(sc):
    sc.start()
    cfg = cfg_of(subcarriers=12, symbols=2)
    sc.commit(cfg)
    for slot in (1, 2):
        clean_job(sc, slot, cfg)
    sc.check()
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 3, running, noise_field(20))
    sc.send_samp(cfg, 3, running, 20)
    cut = sc.job_channels(cfg)
    sc.send_chan(cfg, 4, cut, noise_field(20))
    # 12 beats into group 1 of slot 4, with group 0 in the QR unit
    reset_in_traffic(sc, start, chan=96 + 32 + 12)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    sc.commit(cfg)
    # both sources carry on where they stopped, so slot 4 restarts in mid-group
    chan_tail(sc, sc.h_ints(cut[1]), noise_field(20), 4, 0, 12)
    sc.chan_group(sc.h_ints(cut[2]), noise_field(20), 4, 1)
    sc.send_samp(cfg, 3, running, 20, start=12)
    sc.send_samp(cfg, 4, cut, 20)
    clean_job(sc, 5, cfg)
    sc.check(irq_enable=m.IRQ_JOB_DONE | m.IRQ_CHAN_FRAME)


def case_reset_samp(sc):
    sc.start()
    small = cfg_of(subcarriers=4, symbols=1)
    sc.commit(small)
    for slot in (1, 2):
        clean_job(sc, slot, small)
    sc.check()
    # long enough that the block fills behind the held m_out before the job ends
    cfg = cfg_of(k=32, modulation=[1] * 4, subcarriers=12, symbols=20)
    sc.commit(cfg)
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 3, running, noise_field(20))
    sc.send_samp(cfg, 3, running, 20)
    later = sc.job_channels(cfg)
    sc.send_chan(cfg, 4, later, noise_field(20))
    reset_in_traffic(sc, start, samp=60, stall=32)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    fresh_cfg = cfg_of(k=16, modulation=[2] * 4, subcarriers=8, symbols=2)
    sc.commit(fresh_cfg)
    fresh = sc.job_channels(fresh_cfg)
    sc.send_chan(fresh_cfg, 4, fresh, noise_field(24))
    sc.send_samp(cfg, 3, running, 20, count=200, start=180)
    sc.send_samp(fresh_cfg, 4, fresh, 24)
    clean_job(sc, 5, fresh_cfg)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_reset_stats(sc):
    sc.start()
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE)
    small = cfg_of(subcarriers=4, symbols=1)
    sc.commit(small)
    for slot in (1, 2, 3):
        clean_job(sc, slot, small)
    sc.run.do(('drain',))
    sc.run.do(('irq',))
    sc.read(m.REG_STATUS)
    sc.read(m.REG_STAT_JOB)
    cfg = cfg_of(k=16, modulation=[2] * 4, subcarriers=12, symbols=8)
    sc.commit(cfg)
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 4, running, noise_field(20))
    sc.send_samp(cfg, 4, running, 20)
    later = sc.job_channels(cfg)
    sc.send_chan(cfg, 5, later, noise_field(20))
    reset_in_traffic(sc, start, samp=80, irq=1)

    sc.write(m.REG_IRQ_STATUS, m.IRQ_MASK)
    sc.run.do(('irq',))
    read_after_reset(sc)
    for addr in (m.REG_STAT_CLIP, m.REG_STAT_SAT, m.REG_COMMIT_ERR, m.REG_CFG0, m.REG_CFG1,
                 m.REG_CFG2):
        sc.read(addr)
    sc.write(m.REG_CTRL, 1)
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE)
    sc.commit(small)
    fresh = sc.job_channels(small)
    sc.send_chan(small, 6, fresh, noise_field(20))
    sc.send_samp(cfg, 4, running, 20, count=90, start=84)
    sc.send_samp(small, 6, fresh, 20)
    clean_job(sc, 7, small)

def llr_clip_max(sc):
    return (1 << (sc.run.block.build['llr_w'] - 1)) - 1


def overlapped_jobs(sc, cfgs, first_slot, snrs, settle_last=False):
    # commit each job and send its channel ahead of the previous job's samples
    held = None
    sc.commit(cfgs[0])
    for n, (cfg, snr_db) in enumerate(zip(cfgs, snrs)):
        slot = (first_slot + n) % 256
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(snr_db, cfg['noise_exp']))
        if n + 1 < len(cfgs):
            sc.commit(cfgs[n + 1])
        elif settle_last:
            # the read waits for the last channel, as the commits do for the others, so the last
            # job's bank is ready while the previous job's vectors are still in flight
            sc.read(m.REG_JOB_INFO)
        if held:
            sc.send_samp(*held)
        held = (cfg, slot, channels, snr_db)
    sc.send_samp(*held)


# qpsk, 16-qam and 64-qam only, with 256-qam on unused layers, which a commit does not check
MIXED_PLANS = (
    dict(layers=4, antennas=8, modulation=[0, 1, 2, 1], group_size=3, subcarriers=6, symbols=2),
    dict(layers=3, antennas=4, modulation=[2, 0, 1, 3], group_size=4, subcarriers=8, symbols=1,
         bit_order=1),
    dict(layers=2, antennas=2, modulation=[1, 1, 3, 3], group_size=2, subcarriers=4, symbols=2),
    dict(layers=1, antennas=1, modulation=[2, 3, 3, 3], group_size=1, subcarriers=3, symbols=2),
    dict(layers=4, antennas=4, modulation=[2, 2, 0, 1], group_size=5, subcarriers=5, symbols=2,
         bit_order=1),
    dict(layers=2, antennas=6, modulation=[0, 2, 0, 0], group_size=12, subcarriers=12, symbols=1),
    dict(layers=2, antennas=2, modulation=[0, 0, 3, 3], group_size=2, subcarriers=4, symbols=1),
)
MIXED_SNR = (24, 26, 18, 24, 20, 22, 10)


def mixed_jobs(sc, k, first_slot):
    clip = llr_clip_max(sc)
    cfgs = [cfg_of(k=k, llr_scale=2 + 5 * n, llr_clip=clip - n % 3, **plan)
            for n, plan in enumerate(MIXED_PLANS)]
    overlapped_jobs(sc, cfgs, first_slot, MIXED_SNR)


def case_mixed_k32(sc):
    sc.start()
    mixed_jobs(sc, 32, 100)
    sc.check(irq_enable=m.IRQ_JOB_DONE)
    sc.job(cfg_of(k=32, modulation=[2, 1, 0, 2], subcarriers=4, llr_clip=llr_clip_max(sc)), slot=120,
           snr_db=16)
    sc.check()


def case_mixed_k1(sc):
    sc.start()
    mixed_jobs(sc, 1, 250)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# every modulation with the clip at and one below its largest value, and one clip above it
def case_mixed_llr_clip(sc):
    sc.start()
    clip = llr_clip_max(sc)
    if clip < 127:
        sc.commit(cfg_of(llr_clip=clip + 1))
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
    plans = (dict(k=16, modulation=[0, 1, 2, 3], llr_scale=4),
             dict(k=8, layers=2, antennas=4, modulation=[3, 1, 0, 0], llr_scale=200, bit_order=1),
             dict(k=32, layers=3, antennas=3, modulation=[1, 2, 0, 0], llr_scale=1),
             dict(k=4, layers=4, modulation=[3, 3, 2, 2], llr_scale=60))
    cfgs = [cfg_of(group_size=2, subcarriers=4, symbols=2, llr_clip=clip - n % 2, **plan)
            for n, plan in enumerate(plans)]
    overlapped_jobs(sc, cfgs, 30, (30, 20, 14, 34))
    sc.check(irq_enable=m.IRQ_JOB_DONE | m.IRQ_COMMIT_ERR)


# refused 256-qam commits leave the pending set, its arm and the active set as they were
def case_commit_qam256(sc):
    sc.start()
    sc.read(m.REG_STATUS)
    sc.commit(cfg_of(layers=2, antennas=2, modulation=[1, 3, 0, 0], subcarriers=4, symbols=1))
    sc.read(m.REG_COMMIT_ERR)
    sc.read(m.REG_STATUS)
    sc.read(m.REG_IRQ_STATUS)

    good = cfg_of(k=16, modulation=[2, 0, 1, 2], subcarriers=4, symbols=2)
    sc.commit(good)
    sc.read(m.REG_STATUS)
    sc.commit(cfg_of(k=16, modulation=[2, 0, 1, 3], subcarriers=4, symbols=2))
    sc.read(m.REG_COMMIT_ERR)
    sc.read(m.REG_STATUS)
    sc.read(m.REG_CFG0)
    sc.job(good, slot=1, snr_db=26, commit=False)
    sc.check(irq_enable=m.IRQ_COMMIT_ERR)

    sc.commit(cfg_of(k=0, modulation=[3] * 4, subcarriers=4, symbols=2))
    sc.read(m.REG_COMMIT_ERR)
    sc.read(m.REG_STATUS)
    sc.job(good, slot=2, snr_db=26, commit=False)
    sc.check()

    unused = cfg_of(k=8, layers=2, antennas=4, modulation=[1, 2, 3, 3], subcarriers=4, symbols=2)
    sc.commit(unused)
    sc.read(m.REG_COMMIT_ERR)
    sc.read(m.REG_STATUS)
    sc.job(unused, slot=3, snr_db=24, commit=False)
    sc.check()



# a two-beat job waits in the s_chan stage for bank 0 while its beats have all been taken
def case_commit_held_job(sc):
    sc.start()
    first = cfg_of(subcarriers=4, symbols=2)
    second = cfg_of(k=4, layers=2, antennas=4, modulation=[0, 1, 0, 0], subcarriers=4, symbols=2)
    third = cfg_of(k=16, layers=3, antennas=6, modulation=[2, 2, 2, 0], subcarriers=4, symbols=2,
                   bit_order=1)
    sc.commit(first)
    running = sc.job_channels(first)
    sc.send_chan(first, 1, running, noise_field(20))
    sc.commit(second)
    filled = sc.job_channels(second)
    sc.send_chan(second, 2, filled, noise_field(20))
    sc.send_samp(first, 1, running, 20)
    short = sc.job_channels(second)
    sc.chan_group(sc.h_ints(short[0]), noise_field(20), 3, 1, beats=2, tlast_at=1)
    sc.read(m.REG_JOB_INFO)
    sc.commit(third)
    sc.send_samp(second, 2, filled, 20)
    sc.send_samp(second, 3, short, 20)
    later = sc.job_channels(third)
    sc.send_chan(third, 4, later, noise_field(20))
    sc.send_samp(third, 4, later, 20)
    sc.check()


# a repeat of the last closed slot's group while the next bank still holds an earlier job
def case_chan_old_slot_held(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=1)
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.read(m.REG_IRQ_STATUS)
    sc.send_samp(cfg, 1, first, 20)
    sc.send_samp(cfg, 2, second, 20)
    sc.check()
    clean_job(sc, 3)
    sc.check()



# samples of slot 3 discard both filled banks, and slot 3's channel waits in the stage for bank 0
def case_skip_held(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    skipped = [sc.job_channels(cfg) for _ in range(2)]
    for slot, channels in zip((1, 2), skipped):
        sc.send_chan(cfg, slot, channels, noise_field(20))
    later = sc.job_channels(cfg)
    sc.send_chan(cfg, 3, later, noise_field(20))
    sc.send_samp(cfg, 3, later, 20)
    sc.check()
    clean_job(sc, 4)
    sc.check()


# a pad RE closes slot 1, which frees the bank that slot 3's channel waits for in the stage
def case_pad_held(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    jobs = [sc.job_channels(cfg) for _ in range(3)]
    for slot, channels in zip((1, 2, 3), jobs):
        sc.send_chan(cfg, slot, channels, noise_field(20))
    sc.send_samp(cfg, 1, jobs[0], 20, count=3)
    sc.send_samp(cfg, 2, jobs[1], 20)
    sc.send_samp(cfg, 3, jobs[2], 20)
    sc.check()


# resets while beats wait in the input stages, after which the stages must be empty
def case_reset_held(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    start = listed_beats(sc)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    sc.send_samp(cfg, 1, first, 20)
    short = sc.job_channels(cfg)
    sc.chan_group(sc.h_ints(short[0]), noise_field(20), 3, 1, beats=2, tlast_at=1)
    # both beats of slot 3 are in the s_chan stage, waiting for bank 0
    reset_in_traffic(sc, start, chan=66)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    sc.commit(cfg)
    fresh = sc.job_channels(cfg)
    sc.send_chan(cfg, 4, fresh, noise_field(20))
    sc.send_samp(cfg, 4, fresh, 20)
    sc.check()

    long_cfg = cfg_of(k=32, modulation=[1] * 4, subcarriers=12, symbols=20)
    sc.commit(long_cfg)
    start = listed_beats(sc)
    running = sc.job_channels(long_cfg)
    sc.send_chan(long_cfg, 5, running, noise_field(20))
    sc.send_samp(long_cfg, 5, running, 20)
    # m_out is held until s_samp is refused, so the last sample taken waits in the s_samp stage
    reset_in_traffic(sc, start, samp=60, stall=32)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    sc.commit(cfg)
    fresh = sc.job_channels(cfg)
    sc.send_chan(cfg, 6, fresh, noise_field(20))
    sc.send_samp(cfg, 6, fresh, 20)
    sc.check()



# the next job's first sample is offered as the previous job ends, while its channel is still
# in the QR unit
def late_channel_jobs(sc, first, second, snr_db, noise):
    sc.start()
    sc.commit(first)
    running = sc.job_channels(first)
    sc.send_chan(first, 1, running, noise)
    sc.commit(second)
    later = sc.job_channels(second)
    sc.send_chan(second, 2, later, noise)
    sc.send_samp(first, 1, running, snr_db)
    sc.send_samp(second, 2, later, snr_db)
    sc.check()


def case_latency_late_channel(sc):
    first = cfg_of(k=16, modulation=[3] * 4, group_size=4, subcarriers=4, symbols=1)
    second = cfg_of(k=16, modulation=[3] * 4, group_size=12, subcarriers=96, symbols=1)
    late_channel_jobs(sc, first, second, 30, noise_field(30))



# two jobs at the issue rate, the second one's channel sent ahead of the first one's samples
def case_throughput_two_jobs(sc):
    sc.start()
    cfg = cfg_of(k=16, modulation=[3] * 4, group_size=12, subcarriers=96, symbols=2)
    sc.commit(cfg)
    jobs = [sc.job_channels(cfg) for _ in range(2)]
    for slot, channels in zip((1, 2), jobs):
        sc.send_chan(cfg, slot, channels, noise_field(30))
    for slot, channels in zip((1, 2), jobs):
        sc.send_samp(cfg, slot, channels, 30)
    sc.check()


# register accesses in traffic, checked by the testbench's register checker

def apb_traffic_jobs(sc, first_slot, plans, snrs):
    cfgs = [cfg_of(llr_scale=3 + 7 * n, **plan) for n, plan in enumerate(plans)]
    overlapped_jobs(sc, cfgs, first_slot, snrs)


APB_READ_PLANS = (
    dict(k=8, modulation=[1, 1, 1, 1], group_size=4, subcarriers=8, symbols=3),
    dict(k=16, layers=2, antennas=4, modulation=[2, 0, 0, 0], group_size=6, subcarriers=12, symbols=2),
    dict(k=32, layers=3, antennas=6, modulation=[1, 2, 0, 0], group_size=3, subcarriers=6, symbols=4),
    dict(k=4, modulation=[3, 3, 2, 2], group_size=2, subcarriers=4, symbols=3),
    dict(k=2, layers=1, antennas=2, modulation=[3, 0, 0, 0], group_size=5, subcarriers=10, symbols=2),
    dict(k=16, modulation=[0, 1, 2, 3], group_size=12, subcarriers=12, symbols=2, bit_order=1),
)


def apb_final_reads(sc):
    # the testbench pops the statistics FIFO in the background, so its reads are left to the checker
    sc.run.do(('drain',))
    for addr in (m.REG_IRQ_STATUS, m.REG_COMMIT_ERR, m.REG_JOB_INFO, m.REG_CTRL, m.REG_IRQ_ENABLE,
                 m.REG_CFG0, m.REG_CFG1, m.REG_CFG2):
        sc.read(addr)
    sc.vread(m.REG_STATUS)
    sc.write(m.REG_IRQ_STATUS, m.IRQ_MASK)
    sc.run.do(('irq',))


def case_apb_read_traffic(sc):
    sc.annotate = True
    sc.start()
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE)
    sc.commit(cfg_of(k=40))
    apb_traffic_jobs(sc, 60, APB_READ_PLANS, (20, 24, 18, 30, 26, 28))
    apb_final_reads(sc)


def case_apb_error_traffic(sc):
    sc.annotate = True
    sc.start()
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE | m.IRQ_CFG_TAKEN)
    plans = APB_READ_PLANS[3:] + APB_READ_PLANS[:3]
    cfgs = [cfg_of(llr_scale=5 + 3 * n, **plan) for n, plan in enumerate(plans)]
    snrs = (30, 26, 28, 20, 24, 18)
    sc.commit(cfgs[0])
    held = None
    for n, cfg in enumerate(cfgs):
        slot = 200 + n
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(snrs[n]))
        if n + 1 < len(cfgs):
            sc.commit(cfgs[n + 1])
        # unmapped and misaligned writes whose data would disable, commit, clear or pop if decoded
        for addr, data in ((0x009, 0x00000002), (0x00A, 0x00000000), (0x00B, 0xFFFFFFFF),
                           (0x011, m.IRQ_MASK), (0x015, 0x00000000), (0x021, 0xFFFFFFFF),
                           (0x04D, 0x00000000), (0x04E, 0x00000001), (0x038, 0x00000003),
                           (0x03C, 0x00000001), (0x050, 0x00000000), (0x808, 0x00000003),
                           (0xFFC, 0xFFFFFFFF))[n::len(cfgs)]:
            sc.pwrite(addr, data)
        if held:
            sc.send_samp(*held)
        held = (cfg, slot, channels, snrs[n])
    sc.send_samp(*held)
    apb_final_reads(sc)


def send_chan_aligned(sc, cfg, slot, channels, noise, access, access_first):
    last = len(channels) - 1
    beats = sc.chan_beats(sc.h_ints(channels[0]), noise, slot, int(last == 0))
    sc.aligned(access, beats[0], access_first)
    for beat in beats[1:]:
        sc.run.do(beat)
    for g in range(1, len(channels)):
        sc.chan_group(sc.h_ints(channels[g]), noise, slot, int(g == last))


def case_apb_cfg_traffic(sc):
    sc.annotate = True
    sc.start()
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_CFG_TAKEN)
    first = cfg_of(k=16, modulation=[2] * 4, group_size=6, subcarriers=12, symbols=5)
    second = cfg_of(k=4, layers=2, antennas=4, modulation=[0, 1, 0, 0], group_size=4, subcarriers=8,
                    symbols=3, llr_scale=40, llr_clip=50, bit_order=1)
    third = cfg_of(k=8, layers=3, antennas=6, modulation=[1, 3, 2, 0], group_size=3, subcarriers=6,
                   symbols=4)
    fourth = cfg_of(k=32, layers=1, antennas=2, modulation=[3, 0, 0, 0], group_size=5, subcarriers=10,
                    symbols=3, llr_scale=9)
    fifth = cfg_of(k=2, layers=4, antennas=4, modulation=[1, 0, 1, 0], group_size=2, subcarriers=4,
                   symbols=4, bit_order=1)
    noise = noise_field(24)

    sc.commit(first)
    running = sc.job_channels(first)
    sc.send_chan(first, 1, running, noise)
    sc.send_samp(first, 1, running, 24)

    # the next set is written and committed while job 0 runs
    sc.pcommit(second)
    jobs = [sc.job_channels(cfg) for cfg in (second, third, fourth, fourth, fifth, fifth)]

    # a shadow write in the cycle of the job start leaves the armed set to the job
    send_chan_aligned(sc, second, 2, jobs[0], noise, ('write', m.REG_CFG0, m.pack_cfg(fifth)[0], 0xF),
                      access_first=False)
    sc.send_samp(second, 2, jobs[0], 24)
    # ENABLE cleared and set again while samples stream
    sc.pwrite(m.REG_CTRL, 0)
    for _ in range(4):
        sc.vread(m.REG_STATUS)
    sc.pwrite(m.REG_CTRL, 1)
    sc.pcommit(cfg_of(k=0, subcarriers=4, symbols=1))
    sc.pcommit(third)
    sc.pset_cfg(fourth)

    # a commit in the cycle of the job start arms the following job
    send_chan_aligned(sc, third, 3, jobs[1], noise, ('write', m.REG_CTRL, 3, 0xF), access_first=False)
    sc.send_samp(third, 3, jobs[1], 24)
    sc.vread(m.REG_IRQ_STATUS)
    sc.pwrite(m.REG_IRQ_STATUS, m.IRQ_CFG_TAKEN)
    sc.vread(m.REG_STATUS)

    # CFG_TAKEN set and cleared in one cycle stays set, and without a set the clear wins
    send_chan_aligned(sc, fourth, 4, jobs[2], noise, ('write', m.REG_IRQ_STATUS, m.IRQ_CFG_TAKEN, 0xF),
                      access_first=True)
    sc.vread(m.REG_IRQ_STATUS)
    sc.send_samp(fourth, 4, jobs[2], 24)
    send_chan_aligned(sc, fourth, 5, jobs[3], noise, ('write', m.REG_IRQ_STATUS, m.IRQ_CFG_TAKEN, 0xF),
                      access_first=True)
    sc.vread(m.REG_IRQ_STATUS)
    sc.send_samp(fourth, 5, jobs[3], 24)

    # reads in the cycle of the job start see the state before it
    sc.pcommit(fifth)
    send_chan_aligned(sc, fifth, 6, jobs[4], noise, ('read', m.REG_STATUS), access_first=True)
    sc.vread(m.REG_STATUS)
    sc.send_samp(fifth, 6, jobs[4], 24)
    send_chan_aligned(sc, fifth, 7, jobs[5], noise, ('read', m.REG_JOB_INFO), access_first=True)
    sc.vread(m.REG_JOB_INFO)
    sc.send_samp(fifth, 7, jobs[5], 24)
    sc.check()


# job 2's first beat waits in the s_chan stage behind a slow job 0, while later commits arm job 3
def case_apb_cfg_held(sc):
    sc.annotate = True
    sc.start()
    cfgs = (cfg_of(k=32, modulation=[1] * 4, group_size=6, subcarriers=12, symbols=10),
            cfg_of(k=4, layers=2, antennas=4, modulation=[0, 1, 0, 0], group_size=4, subcarriers=8,
                   symbols=2, bit_order=1),
            cfg_of(k=8, layers=3, antennas=6, modulation=[2, 1, 0, 0], group_size=3, subcarriers=6,
                   symbols=3, llr_scale=11),
            cfg_of(k=16, layers=1, antennas=2, modulation=[3, 0, 0, 0], group_size=5, subcarriers=10,
                   symbols=2, llr_scale=7),
            cfg_of(k=2, layers=4, antennas=4, modulation=[1, 0, 1, 0], group_size=2, subcarriers=4,
                   symbols=3, llr_scale=30))
    jobs = [sc.job_channels(cfg) for cfg in cfgs[:4]]
    noise = noise_field(24)
    sc.commit(cfgs[0])
    sc.send_chan(cfgs[0], 1, jobs[0], noise)
    sc.pcommit(cfgs[1])
    sc.send_chan(cfgs[1], 2, jobs[1], noise)
    sc.send_samp(cfgs[0], 1, jobs[0], 24)
    sc.pcommit(cfgs[2])
    sc.pset_cfg(cfgs[3])
    send_chan_aligned(sc, cfgs[2], 3, jobs[2], noise, ('write', m.REG_CTRL, 3, 0xF),
                      access_first=False)
    for addr in (m.REG_JOB_INFO, m.REG_STATUS, m.REG_IRQ_STATUS):
        sc.vread(addr)
    # job 3 must take the last commit, whatever job 2's beat waits for
    sc.pcommit(cfgs[4])
    sc.vread(m.REG_STATUS)
    sc.send_samp(cfgs[1], 2, jobs[1], 24)
    sc.send_samp(cfgs[2], 3, jobs[2], 24)
    later = sc.job_channels(cfgs[4])
    sc.send_chan(cfgs[4], 4, later, noise)
    sc.send_samp(cfgs[4], 4, later, 24)
    sc.check()


def case_apb_irq_traffic(sc):
    sc.annotate = True
    sc.start()
    cfgs = [cfg_of(k=8, group_size=4, subcarriers=8, symbols=2 + n % 2, llr_scale=5 + 4 * n,
                   modulation=[n % 4, 1, 2, 0]) for n in range(6)]
    jobs = [sc.job_channels(cfg) for cfg in cfgs]
    noise = noise_field(22)
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE)
    sc.commit(cfgs[0])
    sc.send_chan(cfgs[0], 1, jobs[0], noise)
    sc.send_samp(cfgs[0], 1, jobs[0], 22)

    # mask, clear and unmask while job 0 runs
    sc.pwrite(m.REG_IRQ_ENABLE, 0)
    sc.pcommit(cfgs[1])
    sc.send_chan(cfgs[1], 2, jobs[1], noise)
    sc.send_samp(cfgs[1], 2, jobs[1], 22)
    sc.pwrite(m.REG_IRQ_STATUS, m.IRQ_JOB_DONE)
    sc.pwrite(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE | m.IRQ_CFG_TAKEN | m.IRQ_COMMIT_ERR)
    sc.pcommit(cfg_of(layers=4, antennas=2, subcarriers=4, symbols=1))
    sc.pwrite(m.REG_IRQ_STATUS, m.IRQ_COMMIT_ERR)
    sc.pcommit(cfgs[2])

    # a clear of CFG_TAKEN and JOB_DONE in the cycle that sets CFG_TAKEN
    send_chan_aligned(sc, cfgs[2], 3, jobs[2], noise,
                      ('write', m.REG_IRQ_STATUS, m.IRQ_CFG_TAKEN | m.IRQ_JOB_DONE, 0xF),
                      access_first=True)
    sc.vread(m.REG_IRQ_STATUS)
    sc.send_samp(cfgs[2], 3, jobs[2], 22)

    # CFG_TAKEN masked in the cycle that sets it
    sc.pcommit(cfgs[3])
    send_chan_aligned(sc, cfgs[3], 4, jobs[3], noise, ('write', m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE, 0xF),
                      access_first=True)
    sc.vread(m.REG_IRQ_STATUS)
    sc.send_samp(cfgs[3], 4, jobs[3], 22)
    sc.pwrite(m.REG_IRQ_STATUS, m.IRQ_CFG_TAKEN | m.IRQ_JOB_DONE)
    sc.pwrite(m.REG_IRQ_ENABLE, m.IRQ_CFG_TAKEN)

    # CFG_TAKEN unmasked in the cycle that sets it, and JOB_DONE cleared then
    sc.pcommit(cfgs[4])
    send_chan_aligned(sc, cfgs[4], 5, jobs[4], noise,
                      ('write', m.REG_IRQ_ENABLE, m.IRQ_CFG_TAKEN | m.IRQ_JOB_DONE, 0xF),
                      access_first=True)
    sc.send_samp(cfgs[4], 5, jobs[4], 22)
    sc.pcommit(cfgs[5])
    send_chan_aligned(sc, cfgs[5], 6, jobs[5], noise, ('write', m.REG_IRQ_STATUS, m.IRQ_JOB_DONE, 0xF),
                      access_first=True)
    sc.vread(m.REG_IRQ_STATUS)
    sc.send_samp(cfgs[5], 6, jobs[5], 22)

    sc.run.do(('drain',))
    sc.vread(m.REG_IRQ_STATUS)
    sc.run.do(('irq',))
    sc.write(m.REG_IRQ_STATUS, m.IRQ_MASK)
    sc.run.do(('irq',))
    sc.check(irq_enable=m.IRQ_MASK)


# rst_n asserted with an APB transfer in its setup or access phase
def case_apb_reset_access(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=2)
    sc.commit(cfg)
    clean_job(sc, 1, cfg)
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE)

    # a commit in its setup phase, dropped by a requester that is reset as well
    sc.reset_during(0, 0, ('write', m.REG_CTRL, 3, 0xF))
    read_after_reset(sc)
    for addr in (m.REG_COMMIT_ERR, m.REG_CFG0, m.REG_CFG1, m.REG_CFG2):
        sc.read(addr)

    # a JOB_INFO read held in its access phase through the reset returns the reset value
    sc.write(m.REG_CTRL, 1)
    sc.commit(cfg)
    clean_job(sc, 2, cfg)
    sc.run.do(('drain',))
    sc.read(m.REG_JOB_INFO)
    sc.reset_during(1, 1, ('read', m.REG_JOB_INFO))
    read_after_reset(sc)

    # a commit held in its access phase completes after the reset on the zero shadow set
    sc.reset_during(1, 1, ('write', m.REG_CTRL, 3, 0xF))
    for addr in (m.REG_CTRL, m.REG_COMMIT_ERR, m.REG_IRQ_STATUS, m.REG_STATUS):
        sc.read(addr)

    # a shadow write held from its setup phase
    sc.reset_during(0, 1, ('write', m.REG_CFG1, m.pack_cfg(cfg)[1], 0xF))
    sc.read(m.REG_CFG1)
    read_after_reset(sc)

    # a pop in its access phase, dropped, with an entry in the FIFO
    sc.write(m.REG_CTRL, 1)
    sc.commit(cfg)
    clean_job(sc, 3, cfg)
    sc.run.do(('drain',))
    sc.read(m.REG_STAT_JOB)
    sc.reset_during(1, 0, ('write', m.REG_STAT_POP, 0, 0xF))
    read_after_reset(sc)
    sc.read(m.REG_STAT_CLIP)

    sc.write(m.REG_CTRL, 1)
    sc.commit(cfg)
    clean_job(sc, 4, cfg)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# an access that completes in the cycle after m_out takes the last beat of the job that the
# sample beat ends, so that it meets the job's statistics entry. The model takes the access
# first, which gives the outcome that the specification fixes for a pop or a read in that cycle.
def at_job_end(sc, access, beat):
    sc.run.barrier('access at a job end')
    result = sc.run.do(access)
    sc.run.log.pop()
    sc.run.do(beat)
    sc.run.log.pop()
    out = sc.run.block.out
    if sc.run.samp or not out or not out[-1]['last']:
        raise m.ScenarioError('the sample beat does not end a job')
    sc.run.log.append((beat, None))
    sc.run.log.append((('at_end', len(out) - 1) + access, result))


def samp_beats(sc, cfg, slot, channels, snr_db):
    total = cfg['subcarriers'] * cfg['symbols']
    beats = []
    for r in range(total):
        group = (r % cfg['subcarriers']) // cfg['group_size']
        beats.append(('samp', sc.sample(channels[group], cfg, snr_db), slot, int(r == total - 1)))
    return beats


def stat_entries(sc):
    sc.run.do(('drain',))
    sc.read(m.REG_IRQ_STATUS)
    sc.read(m.REG_STATUS)
    while sc.run.block.stats:
        for addr in (m.REG_STAT_JOB, m.REG_STAT_CLIP, m.REG_STAT_SAT):
            sc.read(addr)
        sc.write(m.REG_STAT_POP, 0)
    sc.read(m.REG_STAT_JOB)
    sc.write(m.REG_IRQ_STATUS, m.IRQ_MASK)


def stat_job(sc, cfg, slot, access=None):
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, slot, channels, noise_field(12))
    beats = samp_beats(sc, cfg, slot, channels, 12)
    for beat in beats[:-1]:
        sc.run.do(beat)
    if access is None:
        sc.run.do(beats[-1])
    else:
        at_job_end(sc, access, beats[-1])


# a statistics entry meets a pop and a read of the head at an empty, a partly full and a full
# FIFO, and a full FIFO without a pop drops the entry with STATS_OVF
def case_stat_push_pop(sc):
    sc.start()
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_STATS_OVF)
    cfg = cfg_of(k=4, subcarriers=2, group_size=2, symbols=2, modulation=[0, 1, 0, 1], llr_scale=200)
    sc.commit(cfg)
    pop = ('write', m.REG_STAT_POP, 0, 0xF)
    head = ('read', m.REG_STAT_JOB)
    slot = iter(range(1, 200))

    stat_job(sc, cfg, next(slot), pop)
    stat_entries(sc)
    stat_job(sc, cfg, next(slot), head)
    stat_entries(sc)

    for _ in range(3):
        stat_job(sc, cfg, next(slot))
    stat_job(sc, cfg, next(slot), pop)
    stat_entries(sc)
    for _ in range(3):
        stat_job(sc, cfg, next(slot))
    stat_job(sc, cfg, next(slot), head)
    stat_entries(sc)

    for _ in range(8):
        stat_job(sc, cfg, next(slot))
    stat_job(sc, cfg, next(slot), pop)
    sc.run.do(('drain',))
    sc.read(m.REG_IRQ_STATUS)
    sc.run.do(('irq',))
    stat_job(sc, cfg, next(slot), head)
    sc.run.do(('irq',))
    stat_entries(sc)
    sc.check()


# the first beats of each job wait in the s_chan stage for the bank of the job two before, and
# the testbench checks the cycle in which s_chan_tready rises against STATUS read back to back
def case_bank_release(sc):
    sc.start()
    cfg = cfg_of(k=8, modulation=[1, 2, 0, 1], group_size=4, subcarriers=4, symbols=16)
    sc.commit(cfg)
    noise = noise_field(22)
    jobs = [sc.job_channels(cfg) for _ in range(12)]
    for n in (0, 1):
        sc.send_chan(cfg, n + 1, jobs[n], noise)
    sc.send_samp(cfg, 1, jobs[0], 22)
    for n in range(2, len(jobs)):
        beats = sc.chan_beats(sc.h_ints(jobs[n][0]), noise, n + 1, 1)
        for beat in beats[:2]:
            sc.run.do(beat)
        sc.run.log.append((('release', n % 2, n // 2 % 2), None))
        for beat in beats[2:]:
            sc.run.do(beat)
        sc.send_samp(cfg, n, jobs[n - 1], 22)
    sc.send_samp(cfg, len(jobs), jobs[-1], 22)
    sc.check()


# ENABLE cleared or set by an access, with the next beats of each stream offered from the cycle
# after it. The model takes the beat that the specification lets in after a clear ahead of it.
def enable_edge(sc, value, beats):
    mark = len(sc.run.log)
    chan = [beat for beat in beats if beat[0] == 'chan']
    samp = [beat for beat in beats if beat[0] == 'samp']
    if value:
        sc.run.block.write(m.REG_CTRL, value)
        sc.run.advance()
        for beat in beats:
            sc.run.do(beat)
    else:
        firsts = chan[:1] + samp[:1]
        for beat in firsts:
            sc.run.do(beat)
        if sc.run.chan or sc.run.samp:
            raise m.ScenarioError('a beat offered with the clear was not taken')
        sc.run.block.write(m.REG_CTRL, value)
        for beat in beats:
            if beat not in firsts:
                sc.run.do(beat)
    entries = sc.run.log[mark:]
    del sc.run.log[mark:]
    sc.run.log.append((('edge', value, len(chan), len(samp)), None))
    sc.run.log.extend(entries)


def case_enable_edges(sc):
    sc.start()
    cfg = cfg_of(k=8, modulation=[2, 1, 1, 0], group_size=4, subcarriers=4, symbols=4)
    sc.commit(cfg)
    noise = noise_field(22)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise)
    samples = samp_beats(sc, cfg, 1, first, 22)
    chan = sc.chan_beats(sc.h_ints(second[0]), noise, 2, 1)
    for beat in samples[:2]:
        sc.run.do(beat)
    sc.run.do(('drain',))
    sc.write(m.REG_CTRL, 0)

    # set with both stages empty, the second job's first beat and a mid-job sample waiting
    enable_edge(sc, 1, [chan[0], samples[2]])
    sc.run.do(chan[1])
    sc.run.do(samples[3])
    sc.run.do(('drain',))

    # cleared with idle ports, then set with a beat held in each stage and one more offered
    enable_edge(sc, 0, [chan[2], samples[4], chan[3], samples[5]])
    enable_edge(sc, 1, [])
    for beat in chan[4:]:
        sc.run.do(beat)
    for beat in samples[6:]:
        sc.run.do(beat)
    sc.send_samp(cfg, 2, second, 22)
    sc.check()
    sc.read(m.REG_CTRL)


# rst_n falls in the setup or the access phase of an access while both lanes hold vectors
# behind a held m_out. The model runs the traffic ahead to its end and restarts, and a held
# access completes after the reset.
def reset_in_traffic_access(sc, start, phase, hold, access, chan=0, samp=0, stall=0, state=0,
                            delay=0):
    listed = listed_beats(sc)
    chan_at = start['chan'] + chan if chan else 0
    # with the channel in the QR unit, the samples listed before the job are exactly those taken
    samp_at = start['samp'] + samp if samp or state == CUT_QR else 0
    if chan_at > listed['chan'] or samp_at > listed['samp']:
        raise m.ScenarioError('reset waits for %d s_chan and %d s_samp beats, %d and %d listed'
                              % (chan_at, samp_at, listed['chan'], listed['samp']))
    sc.run.barrier('reset')
    cut_at = len(sc.run.block.out)
    sc.run.block.reset()
    result = None
    if hold:
        result = sc.run.do(access)
        sc.run.log.pop()
    event = ('cut_access', chan_at, samp_at, stall, 0, state, delay, phase, hold) + access
    sc.run.log.append((event, (cut_at, result)))


def traffic_to_cut(sc, slot):
    cfg = cfg_of(k=32, modulation=[1] * 4, subcarriers=12, symbols=20)
    sc.commit(cfg)
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, slot, running, noise_field(20))
    sc.send_samp(cfg, slot, running, 20)
    later = sc.job_channels(cfg)
    sc.send_chan(cfg, slot + 1, later, noise_field(20))
    return start


def fresh_jobs(sc, slot):
    cfg = cfg_of(k=16, modulation=[2] * 4, subcarriers=8, symbols=2)
    sc.write(m.REG_CTRL, 1)
    sc.commit(cfg)
    for n in range(2):
        clean_job(sc, slot + n, cfg)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_reset_access_traffic(sc):
    sc.start()
    small = cfg_of(subcarriers=4, symbols=1)
    sc.commit(small)
    clean_job(sc, 1, small)
    sc.check()
    cfg1 = m.pack_cfg(cfg_of(subcarriers=8, symbols=3))[1]

    # a shadow write held from its setup phase completes after the reset
    start = traffic_to_cut(sc, 2)
    reset_in_traffic_access(sc, start, 0, 1, ('write', m.REG_CFG1, cfg1, 0xF), samp=60, stall=32)
    sc.read(m.REG_CFG1)
    read_after_reset(sc)
    fresh_jobs(sc, 4)

    # a commit cut in its access phase is dropped, and a read follows at once
    start = traffic_to_cut(sc, 10)
    reset_in_traffic_access(sc, start, 1, 0, ('write', m.REG_CTRL, 3, 0xF), samp=60, stall=32)
    read_after_reset(sc)
    sc.read(m.REG_COMMIT_ERR)
    fresh_jobs(sc, 12)

    # a JOB_INFO read held from its access phase returns the reset value
    start = traffic_to_cut(sc, 20)
    reset_in_traffic_access(sc, start, 1, 1, ('read', m.REG_JOB_INFO), samp=60, stall=32)
    read_after_reset(sc)
    fresh_jobs(sc, 22)

    # a pop cut in its setup phase is dropped with a statistics entry in the FIFO
    start = traffic_to_cut(sc, 30)
    reset_in_traffic_access(sc, start, 0, 0, ('write', m.REG_STAT_POP, 0, 0xF), samp=60, stall=32)
    read_after_reset(sc)
    fresh_jobs(sc, 32)


# states that the testbench waits for and checks before a cut access, besides those of the beat
# counts, the held m_out and irq
CUT_QR = 1
CUT_CHAN_FULL = 2
CUT_ENABLE_HELD = 3

READABLE = (m.REG_ID, m.REG_BUILD, m.REG_CTRL, m.REG_STATUS, m.REG_IRQ_STATUS, m.REG_IRQ_ENABLE,
            m.REG_COMMIT_ERR, m.REG_JOB_INFO, m.REG_CFG0, m.REG_CFG1, m.REG_CFG2, m.REG_STAT_JOB,
            m.REG_STAT_CLIP, m.REG_STAT_SAT, m.REG_STAT_POP)


def read_every_register(sc):
    for addr in READABLE:
        sc.read(addr)


def first_job(sc):
    small = cfg_of(subcarriers=4, symbols=1)
    sc.commit(small)
    clean_job(sc, 1, small)
    sc.check()


# rst_n falls delay cycles after the last s_chan beat of a job, 2 to 32 cycles, while s_samp
# offers the job's first sample and refuses it. That beat left the s_chan stage by the cycle
# after it was taken, because no group is padded and the bank is FILL, and s_samp takes the
# first sample of a job only once its bank is READY, which needs the QR unit to have written the
# last group. So the last group is past the stage and not yet in the store, and no RE of the job
# has entered the block.
def case_reset_access_qr(sc):
    sc.start()
    first_job(sc)
    cfg0 = m.pack_cfg(cfg_of(layers=2, k=4))[0]
    plans = ((0, 1, ('write', m.REG_CFG0, cfg0, 0xF), 3, 3),
             (1, 0, ('write', m.REG_CTRL, 3, 0xF), 1, 12),
             (1, 1, ('read', m.REG_STATUS), 2, 20),
             (0, 0, ('read', m.REG_JOB_INFO), 3, 28),
             (0, 1, ('read', m.REG_IRQ_STATUS), 1, 6),
             (1, 0, ('read', m.REG_CFG0), 3, 16),
             (1, 1, ('write', m.REG_CTRL, 3, 0xF), 2, 24),
             (0, 0, ('write', m.REG_IRQ_STATUS, m.IRQ_MASK, 0xF), 1, 32))
    for n, (phase, hold, access, groups, delay) in enumerate(plans):
        slot = 10 * n + 2
        cfg = cfg_of(k=16, modulation=[2] * 4, group_size=4, subcarriers=4 * groups, symbols=2)
        sc.commit(cfg)
        start = listed_beats(sc)
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(20))
        sc.send_samp(cfg, slot, channels, 20)
        reset_in_traffic_access(sc, start, phase, hold, access, chan=32 * groups, state=CUT_QR,
                                delay=delay)
        read_every_register(sc)
        fresh_jobs(sc, slot + 1)


# Two 240-RE jobs fill both banks, and the third job's first two beats wait in the s_chan stage
# for bank 0, which the first job keeps while its samples stream. ENABLE and CONFIGURED are set
# and every group ends at beat 31, so s_chan refuses a beat only when its stage is full. rst_n
# falls once the third job's third beat has been refused for delay cycles.
def case_reset_access_chan_stage(sc):
    sc.start()
    first_job(sc)
    plans = ((0, 1, ('read', m.REG_JOB_INFO), 20, 0),
             (1, 0, ('read', m.REG_STATUS), 60, 32),
             (1, 1, ('write', m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE | m.IRQ_CFG_TAKEN, 0xF), 100, 0),
             (0, 0, ('write', m.REG_CFG1, 0x00030008, 0xF), 40, 32))
    cfg = cfg_of(k=32, modulation=[1] * 4, subcarriers=12, symbols=20)
    for n, (phase, hold, access, samp, stall) in enumerate(plans):
        slot = 10 * n + 2
        sc.commit(cfg)
        start = listed_beats(sc)
        jobs = [sc.job_channels(cfg) for _ in range(3)]
        sc.send_chan(cfg, slot, jobs[0], noise_field(20))
        sc.send_chan(cfg, slot + 1, jobs[1], noise_field(20))
        sc.send_samp(cfg, slot, jobs[0], 20)
        sc.send_chan(cfg, slot + 2, jobs[2], noise_field(20))
        reset_in_traffic_access(sc, start, phase, hold, access, chan=96 + 96 + 2, samp=samp,
                                stall=stall, state=CUT_CHAN_FULL, delay=32)
        read_every_register(sc)
        fresh_jobs(sc, slot + 3)


# ENABLE is cleared inside a job with the next beat of each stream offered from the cycle after
# the access, so each port takes that beat in that cycle and it waits in its stage until ENABLE
# is set. rst_n falls delay cycles after the check of the clear ends, with the lanes still busy on
# the REs taken before it (delay 0) or idle (delay 400).
def case_reset_access_enable_held(sc):
    sc.start()
    first_job(sc)
    plans = ((0, 1, ('write', m.REG_CTRL, 1, 0xF), 20, 40, 0),
             (1, 0, ('write', m.REG_CFG2, 0x00003F10, 0xF), 9, 70, 400),
             (1, 1, ('read', m.REG_CTRL), 33, 5, 0),
             (0, 0, ('read', m.REG_IRQ_STATUS), 50, 95, 400))
    cfg = cfg_of(k=16, modulation=[2] * 4, subcarriers=12, symbols=6)
    for n, (phase, hold, access, samp_count, chan_count, delay) in enumerate(plans):
        slot = 10 * n + 2
        noise = noise_field(20)
        sc.commit(cfg)
        start = listed_beats(sc)
        running = sc.job_channels(cfg)
        later = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, running, noise)
        samples = samp_beats(sc, cfg, slot, running, 20)
        chan = [beat for g, h in enumerate(later)
                for beat in sc.chan_beats(sc.h_ints(h), noise, slot + 1, int(g == len(later) - 1))]
        for beat in samples[:samp_count] + chan[:chan_count]:
            sc.run.do(beat)
        enable_edge(sc, 0, [chan[chan_count], samples[samp_count]])
        reset_in_traffic_access(sc, start, phase, hold, access, state=CUT_ENABLE_HELD,
                                delay=delay)
        read_every_register(sc)
        fresh_jobs(sc, slot + 2)


# the largest modulation and K of the build
def top_modulation(sc):
    if sc.run.block.build['qam1024']:
        return m.MOD_QAM1024
    return 3 if sc.run.block.build['qam256'] else 2


def kmax_of(sc):
    return sc.run.block.build['kmax']


# framing errors of both streams, run on every build, so that the pad RE, the cut jobs and
# their statistics are seen in each output format
def case_frame_mix(sc):
    sc.start()
    top = top_modulation(sc)
    cfg = cfg_of(k=min(16, kmax_of(sc)), modulation=[top, 0, 1, 2], group_size=2, subcarriers=4,
                 symbols=2, llr_scale=40)
    sc.commit(cfg)
    noise = noise_field(18)
    jobs = [sc.job_channels(cfg) for _ in range(7)]

    # a group cut to its first beat, then a job cut to its first RE whose later samples are dropped
    sc.chan_group(sc.h_ints(jobs[0][0]), noise, 1, 0, beats=1, tlast_at=0)
    sc.chan_group(sc.h_ints(jobs[0][1]), noise, 1, 1)
    sc.send_chan(cfg, 2, jobs[1], noise)
    sc.send_samp(cfg, 1, jobs[0], 18, tlast_at=0)

    # a job cut by the next slot closes with a pad RE, and the next one ends by count
    sc.send_chan(cfg, 3, jobs[2], noise)
    sc.send_samp(cfg, 2, jobs[1], 18, count=5)
    sc.send_samp(cfg, 3, jobs[2], 18, tlast_at=-1)
    sc.check(irq_enable=m.IRQ_SAMP_FRAME | m.IRQ_CHAN_FRAME)

    # a skipped bank, then a job whose first RE carries tlast and whose second is a new slot
    sc.send_chan(cfg, 4, jobs[3], noise)
    sc.send_chan(cfg, 5, jobs[4], noise)
    sc.send_samp(cfg, 5, jobs[4], 18, count=1, tlast_at=0)
    sc.send_chan(cfg, 6, jobs[5], noise)
    sc.send_samp(cfg, 6, jobs[5], 18, count=1, tlast_at=-1)
    sc.send_chan(cfg, 7, jobs[6], noise)
    sc.send_samp(cfg, 7, jobs[6], 18)
    sc.check(irq_enable=m.IRQ_JOB_SKIPPED)
    clean_job(sc, 8, cfg)
    sc.check()


# K at 1, 2, 3 and the build's largest, the narrow flag on either side of its threshold, and
# the smallest and largest modulations side by side
def case_mod_corners(sc):
    sc.start()
    top = top_modulation(sc)
    kmax = kmax_of(sc)
    plans = (dict(k=kmax, layers=4, antennas=8, modulation=[top, 0, top, 0]),
             dict(k=1, layers=4, antennas=4, modulation=[0, top, 0, top], bit_order=1),
             dict(k=kmax, layers=1, antennas=1, modulation=[top, 3, 3, 3]),
             dict(k=1, layers=1, antennas=8, modulation=[0, 3, 3, 3]),
             dict(k=8, layers=2, antennas=2, modulation=[0, 0, 3, 3]),
             dict(k=7, layers=2, antennas=2, modulation=[0, 0, 0, 0]),
             dict(k=32, layers=2, antennas=3, modulation=[1, 1, 0, 0]),
             dict(k=31, layers=2, antennas=3, modulation=[1, 1, 0, 0], bit_order=1),
             dict(k=kmax, layers=2, antennas=4, modulation=[0, top, 0, 0]),
             dict(k=2, layers=3, antennas=4, modulation=[top, 1, 0, 0]),
             dict(k=3, layers=4, antennas=4, modulation=[2, 2, 1, 1], bit_order=1),
             dict(k=kmax, layers=4, antennas=4, modulation=[top] * 4))
    plans = [plan for plan in plans if plan['k'] <= kmax]
    snrs = (30, 16, 28, 6, 8, 8, 14, 14, 26, 24, 20, 34)
    cfgs = [cfg_of(group_size=2, subcarriers=4, symbols=2, llr_scale=6 + 9 * n, **plan)
            for n, plan in enumerate(plans)]
    overlapped_jobs(sc, cfgs, 60, snrs[:len(cfgs)])
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# slot numbers 127 behind a bank are older and 128 ahead are newer, and they wrap at 256
def case_slot_boundary(sc):
    sc.start()
    cfg = cfg_of(subcarriers=4, symbols=1)
    sc.commit(cfg)
    noise = noise_field(20)
    first = sc.job_channels(cfg)
    sc.send_chan(cfg, 10, first, noise)
    sc.send_samp(cfg, (10 - 127) % 256, first, 20, count=2, tlast_at=1)
    sc.send_samp(cfg, 10, first, 20)
    sc.check()

    skipped = sc.job_channels(cfg)
    ahead = sc.job_channels(cfg)
    sc.send_chan(cfg, 11, skipped, noise)
    sc.send_chan(cfg, 11 + 128, ahead, noise)
    sc.send_samp(cfg, 11 + 128, ahead, 20)
    sc.check()

    # 255 then 0 in order, then 1 newer than 254 and 255 older than 2 across the wrap
    wrapped = [sc.job_channels(cfg) for _ in range(5)]
    for slot, channels in zip((255, 0), wrapped):
        sc.send_chan(cfg, slot, channels, noise)
        sc.send_samp(cfg, slot, channels, 20)
    sc.check()
    sc.send_chan(cfg, 254, wrapped[2], noise)
    sc.send_chan(cfg, 1, wrapped[3], noise)
    sc.send_samp(cfg, 1, wrapped[3], 20)
    sc.send_chan(cfg, 2, wrapped[4], noise)
    sc.send_samp(cfg, 255, wrapped[4], 20, count=1)
    sc.send_samp(cfg, 2, wrapped[4], 20)
    sc.check()


# a discarded bank sets JOB_SKIPPED only, and the job after it shows JOB_DONE at its own end
def case_skip_no_done(sc):
    sc.start()
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_SKIPPED)
    cfg = cfg_of(subcarriers=4, symbols=1)
    sc.commit(cfg)
    skipped = sc.job_channels(cfg)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, skipped, noise_field(20))
    sc.send_chan(cfg, 2, running, noise_field(20))
    sc.send_samp(cfg, 2, running, 20, count=1)
    sc.run.do(('drain',))
    sc.run.do(('irq',))
    for addr in (m.REG_IRQ_STATUS, m.REG_STATUS, m.REG_STAT_JOB, m.REG_STAT_CLIP, m.REG_JOB_INFO):
        sc.read(addr)
    sc.write(m.REG_IRQ_STATUS, m.IRQ_JOB_SKIPPED | m.IRQ_CFG_TAKEN)
    sc.run.do(('irq',))
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE)
    sc.run.do(('irq',))
    sc.send_samp(cfg, 2, running, 20, start=1)
    sc.run.do(('drain',))
    sc.run.do(('irq',))
    sc.check()


# job ids run past 255 and slot numbers past 255, popping the statistics with empty strobes
def case_job_id_wrap(sc):
    sc.start()
    cfg = cfg_of(k=1, layers=1, antennas=2, modulation=[0, 0, 0, 0], group_size=1, subcarriers=1,
                 symbols=1, llr_scale=255)
    sc.commit(cfg)
    for n in range(258):
        slot = (200 + n) % 256
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(12))
        sc.send_samp(cfg, slot, channels, 12)
        if n % 8 == 7 or n >= 253:
            sc.run.do(('drain',))
            sc.read(m.REG_JOB_INFO)
            while sc.run.block.stats:
                for addr in (m.REG_STAT_JOB, m.REG_STAT_CLIP, m.REG_STAT_SAT):
                    sc.read(addr)
                sc.write(m.REG_STAT_POP, 0, 0)
    sc.check()


# a job that fills every group entry of its bank, in both banks
def case_bank_full(sc):
    sc.start()
    groups = sc.run.block.build['groups_per_bank']
    # 4093 subcarriers in groups of 4 need exactly 1024 groups
    subcarriers = 4 * groups if 4 * groups <= 4095 else 4093
    cfg = cfg_of(k=1, layers=1, antennas=1, modulation=[0, 0, 0, 0], group_size=4,
                 subcarriers=subcarriers, symbols=1)
    sc.commit(cfg)
    for slot in (1, 2):
        sc.job(cfg, slot=slot, snr_db=20, commit=False)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# the commit limits of K and of the groups a bank holds at the build's own values
def case_build_limits(sc):
    sc.start()
    kmax = kmax_of(sc)
    groups = sc.run.block.build['groups_per_bank']
    group_size = 1 if groups <= 4095 else 4
    for k in (kmax + 1, kmax):
        sc.commit(cfg_of(k=k, subcarriers=4, symbols=1))
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
    if group_size * groups < 4095:
        sc.commit(cfg_of(k=kmax, group_size=group_size, subcarriers=group_size * groups + 1))
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
    largest = cfg_of(k=kmax, modulation=[top_modulation(sc), 0, 1, 0], group_size=4, subcarriers=8,
                     symbols=2)
    sc.commit(largest)
    sc.read(m.REG_STATUS)
    sc.job(largest, slot=1, snr_db=24, commit=False)
    sc.check(irq_enable=m.IRQ_COMMIT_ERR)


# ENABLE cleared between and inside groups and jobs holds both inputs, and the beats held then
# are taken once it is set again
def pause(sc, cycles, beats, ctrl=0):
    sc.write(m.REG_CTRL, ctrl)
    beats()
    sc.run.log.append((('pause', cycles), None))
    sc.run.block.write(m.REG_CTRL, 1)
    sc.run.advance()


def case_enable_pause(sc):
    sc.start()
    cfg = cfg_of(k=16, modulation=[2, 1, 0, 3], group_size=2, subcarriers=4, symbols=3)
    sc.commit(cfg)
    noise = noise_field(22)
    jobs = [sc.job_channels(cfg) for _ in range(3)]
    h = [sc.h_ints(group) for group in jobs[0]]

    sc.chan_group(h[0], noise, 1, 0, beats=20, tlast_at=-1)
    pause(sc, 60, lambda: chan_tail(sc, h[0], noise, 1, 0, 20))
    sc.chan_group(h[1], noise, 1, 1)
    sc.send_chan(cfg, 2, jobs[1], noise)
    sc.send_samp(cfg, 1, jobs[0], 22, count=5)
    pause(sc, 80, lambda: sc.send_samp(cfg, 1, jobs[0], 22, start=5))
    # a commit in the write that clears ENABLE configures the next job
    later = cfg_of(k=4, layers=2, antennas=4, modulation=[3, 0, 0, 0], subcarriers=2, symbols=2)
    sc.set_cfg(later)
    jobs[2] = sc.job_channels(later)
    pause(sc, 40, lambda: (sc.send_chan(later, 3, jobs[2], noise),
                           sc.send_samp(cfg, 2, jobs[1], 22)), ctrl=2)
    sc.send_samp(later, 3, jobs[2], 22)
    sc.check()
    fresh = sc.job_channels(later)
    sc.send_chan(later, 4, fresh, noise)
    sc.send_samp(later, 4, fresh, 22)
    sc.check()


# fields the block must ignore carry random values: noise and the last-group flag on every
# beat but the first, channel rows of unused antennas, columns of unused layers and samples of
# unused antennas
def chan_group_fields(sc, h, noise, slot, last_group, cfg):
    for b in range(sc.beats):
        layer, antenna = b // 8, b % 8
        if layer < cfg['layers'] and antenna < cfg['antennas']:
            re, im = h[antenna][layer]
        else:
            re, im = (int(v) for v in sc.rng.integers(-32768, 32768, 2))
        data = (re & 0xFFFF) | (im & 0xFFFF) << 16
        if b == 0:
            user = noise | last_group << 16 | slot << 17
        else:
            user = int(sc.rng.integers(0, 1 << 16)) | (1 - last_group) << 16 | slot << 17
        sc.run.do(('chan', data, user, int(b == sc.beats - 1)))


def samp_fields(sc, cfg, slot, channels, snr_db):
    for r in range(cfg['subcarriers'] * cfg['symbols']):
        group = (r % cfg['subcarriers']) // cfg['group_size']
        y = sc.sample(channels[group], cfg, snr_db)
        for a in range(cfg['antennas'], 8):
            y[a] = tuple(int(v) for v in sc.rng.integers(-32768, 32768, 2))
        last = int(r == cfg['subcarriers'] * cfg['symbols'] - 1)
        sc.run.do(('samp', y, slot, last))


def case_chan_fields(sc):
    sc.start()
    plans = ((cfg_of(k=8, layers=2, antennas=3, modulation=[1, 2, 0, 0], group_size=2, subcarriers=5,
                     symbols=2), 0xFFFF, 6),
             (cfg_of(k=16, layers=3, antennas=5, modulation=[0, 1, 2, 0], group_size=3, subcarriers=6,
                     symbols=1, bit_order=1), 1, 30),
             (cfg_of(k=4, layers=1, antennas=1, modulation=[top_modulation(sc), 0, 0, 0], group_size=1,
                     subcarriers=3, symbols=2), noise_field(24), 24),
             (cfg_of(k=8, layers=2, antennas=6, modulation=[1, 0, 0, 0], group_size=4, subcarriers=4,
                     symbols=2, llr_scale=0), noise_field(12), 12))
    for n, (cfg, noise, snr_db) in enumerate(plans):
        sc.commit(cfg)
        channels = sc.job_channels(cfg)
        for g, h in enumerate(channels):
            chan_group_fields(sc, sc.h_ints(h), noise, 20 + n, int(g == len(channels) - 1), cfg)
        samp_fields(sc, cfg, 20 + n, channels, snr_db)
    # full-scale channel entries of both signs, and LLR_SCALE 0 above
    cfg = cfg_of(k=8, modulation=[0, 1, 2, 3], group_size=4, subcarriers=4, symbols=2)
    sc.commit(cfg)
    h = [[(32767 if (a + l) % 2 else -32768, -32768 if a % 3 else 32767) for l in range(4)]
         for a in range(8)]
    sc.chan_group(h, 0xFFFF, 30, 1)
    for r in range(8):
        y = [(32767 if (r + a) % 2 else -32768, -32768 if (r * a) % 3 else 32767) for a in range(8)]
        sc.run.do(('samp', y, 30, int(r == 7)))
    sc.check()


# a last group narrower than GROUP_SIZE, the largest SUBCARRIERS and the largest SYMBOLS
def case_partial_group(sc):
    sc.start()
    plans = (dict(group_size=12, subcarriers=13, symbols=3),
             dict(group_size=3, subcarriers=7, symbols=2, layers=2, antennas=4),
             dict(group_size=5, subcarriers=11, symbols=2, k=4, modulation=[2, 0, 1, 0]),
             dict(group_size=1, subcarriers=2, symbols=255, k=1, layers=1, antennas=2,
                  modulation=[0, 0, 0, 0]),
             dict(group_size=12, subcarriers=4095, symbols=1, k=1, layers=1, antennas=1,
                  modulation=[0, 0, 0, 0]))
    cfgs = [cfg_of(**plan) for plan in plans]
    overlapped_jobs(sc, cfgs, 40, (20, 18, 22, 12, 12))
    sc.check(irq_enable=m.IRQ_JOB_DONE | m.IRQ_SAMP_FRAME)


# framing errors that follow one another: a pad RE followed by a skip, a pad RE followed by a
# drop, a slot change whose beat carries tlast, and a drop after beat 31 of a job's last group
# that the next job's first beat ends
def case_frame_chain(sc):
    sc.start()
    cfg = cfg_of(k=8, modulation=[2, 1, 0, 1], group_size=2, subcarriers=4, symbols=2)
    sc.commit(cfg)
    noise = noise_field(20)
    jobs = [sc.job_channels(cfg) for _ in range(8)]
    for slot in (1, 2):
        sc.send_chan(cfg, slot, jobs[slot], noise)
    sc.send_samp(cfg, 1, jobs[1], 20, count=3)
    sc.send_samp(cfg, 3, jobs[3], 20, count=1, tlast_at=0)
    sc.send_chan(cfg, 3, jobs[3], noise)
    for slot in (4, 5):
        sc.send_chan(cfg, slot, jobs[slot], noise)
    sc.send_samp(cfg, 4, jobs[4], 20, count=2)
    sc.send_samp(cfg, 3, jobs[3], 20, count=2, start=1)
    sc.send_samp(cfg, 5, jobs[5], 20)
    sc.check(irq_enable=m.IRQ_JOB_SKIPPED | m.IRQ_SAMP_FRAME)

    sc.chan_group(sc.h_ints(jobs[6][0]), noise, 6, 0)
    sc.chan_group(sc.h_ints(jobs[6][1]), noise, 6, 1, beats=40, tlast_at=-1)
    sc.send_chan(cfg, 7, jobs[7], noise)
    sc.send_samp(cfg, 6, jobs[6], 20)
    sc.send_samp(cfg, 7, jobs[7], 20)
    sc.check(irq_enable=m.IRQ_CHAN_FRAME)


# A commit that completes in the cycle in which s_chan takes a job's first beat arms the job
# after it, and that job takes the pending set as it was before the commit, so the model takes
# the beat first.
def commit_at_start(sc, cfg, slot, h, noise):
    sc.set_cfg(cfg)
    sc.run.do(('drain',))
    re, im = h[0][0]
    beat = ('chan', (re & 0xFFFF) | (im & 0xFFFF) << 16, noise | 1 << 16 | slot << 17, 0)
    sc.aligned(('write', m.REG_CTRL, 3, 0xF), beat, access_first=False)
    chan_tail(sc, h, noise, slot, 1, 1)
    sc.run.do(('drain',))


def case_commit_at_start(sc):
    sc.start()
    cfgs = [cfg_of(k=4, layers=2, antennas=4, modulation=[1, 0, 0, 0], subcarriers=4, symbols=1),
            cfg_of(k=16, modulation=[2, 2, 1, 3], subcarriers=4, symbols=2, bit_order=1),
            cfg_of(k=8, layers=3, antennas=3, modulation=[0, 3, 1, 0], subcarriers=4, symbols=1),
            cfg_of(k=2, layers=1, antennas=2, modulation=[3, 0, 0, 0], subcarriers=4, symbols=2)]
    noise = noise_field(22)
    sc.commit(cfgs[0])
    jobs = [sc.job_channels(cfg_of(subcarriers=4)) for _ in range(4)]

    # an armed set goes to the job whose start meets the commit, the committed set to the next one
    commit_at_start(sc, cfgs[1], 1, sc.h_ints(jobs[0][0]), noise)
    sc.read(m.REG_STATUS)
    sc.read(m.REG_IRQ_STATUS)
    sc.send_samp(cfgs[0], 1, jobs[0], 22)
    sc.send_chan(cfgs[1], 2, jobs[1], noise)
    sc.send_samp(cfgs[1], 2, jobs[1], 22)
    sc.check()

    # without an armed set the job reuses the active set
    commit_at_start(sc, cfgs[2], 3, sc.h_ints(jobs[2][0]), noise)
    sc.read(m.REG_STATUS)
    sc.read(m.REG_IRQ_STATUS)
    sc.read(m.REG_JOB_INFO)
    sc.send_samp(cfgs[1], 3, jobs[2], 22)
    sc.check()

    # a refused commit at a job start leaves the armed set to the job after it
    sc.commit(cfgs[3])
    commit_at_start(sc, cfg_of(k=0), 4, sc.h_ints(jobs[3][0]), noise)
    sc.read(m.REG_STATUS)
    sc.read(m.REG_COMMIT_ERR)
    sc.send_samp(cfgs[3], 4, jobs[3], 22)
    sc.check()
    later = sc.job_channels(cfgs[2])
    sc.send_chan(cfgs[2], 5, later, noise)
    sc.send_samp(cfgs[3], 5, later, 22)
    sc.check()


# STAT_CLIP saturates at 2^24 - 1. At K=1 every LLR lacks a counter-hypothesis and counts as
# clipped, so 4095 x 129 REs of 32 LLRs reach 16,904,160. Every group and RE repeats one channel
# and one sample, and the search and LLR results of the model are reused between equal calls.
def memoized(func):
    results = {}

    def call(*args, **kwargs):
        key = repr((args, sorted(kwargs.items())))
        if key not in results:
            results[key] = func(*args, **kwargs)
        return results[key]
    return call


def case_stat_clip_saturation(sc):
    sc.start()
    saved = {name: getattr(m, name) for name in ('qr_group', 'rotate', 'search', 'llr')}
    for name, func in saved.items():
        setattr(m, name, memoized(func))
    try:
        top = top_modulation(sc)
        symbols = 129 if sc.run.block.build['qam256'] else 171
        cfg = cfg_of(k=1, modulation=[top] * 4, group_size=12, subcarriers=4095, symbols=symbols,
                     llr_scale=16, llr_clip=1)
        sc.commit(cfg)
        h = sc.h_ints(sc.channel(4, 8))
        noise = noise_field(20)
        groups = -(-cfg['subcarriers'] // cfg['group_size'])
        for g in range(groups):
            sc.chan_group(h, noise, 1, int(g == groups - 1))
        y = [(1200 * (a + 1), -900 * (a + 1)) for a in range(8)]
        total = cfg['subcarriers'] * cfg['symbols']
        for r in range(total):
            sc.run.do(('samp', y, 1, int(r == total - 1)))
        sc.check()
    finally:
        for name, func in saved.items():
            setattr(m, name, func)


# 1024-qam build. Noise exponents are chosen so that the noise field keeps 8 bits or more.

class SearchRecord:
    # records, for every RE that the block model searches, the number of valid candidates in
    # each level's list and the final list, so a case can assert what its stimulus reaches
    def __enter__(self):
        self.searches = []
        self.saved = (m.search, m.search_level)
        search, search_level = self.saved

        def record_level(ctx, z_det, level, parents, prior=None):
            survivors = search_level(ctx, z_det, level, parents, prior)
            self.searches[-1]['valid'].append(sum(1 for e in survivors if not e['invalid']))
            return survivors

        def record(ctx, z_det, prior=None):
            self.searches.append(dict(ctx=ctx, z_det=z_det, valid=[]))
            final = search(ctx, z_det, prior)
            self.searches[-1]['final'] = final
            return final

        m.search, m.search_level = record, record_level
        return self.searches

    def __exit__(self, *exc):
        m.search, m.search_level = self.saved


def saturated_ties(final):
    return sum(1 for e in final if not e['invalid'] and e['ped'] == m.PED_MAX)


def require(count, least, what):
    if count < least:
        raise m.ScenarioError('%s: %d, at least %d wanted' % (what, count, least))

Q = m.MOD_QAM1024


def case_q1024_random_k16(sc):
    sc.start()
    sc.job(cfg_of(k=16, modulation=[Q] * 4, subcarriers=12, group_size=3, noise_exp=5), slot=1, snr_db=36)
    sc.job(cfg_of(k=16, modulation=[Q] * 4, subcarriers=8, group_size=4, bit_order=1, noise_exp=7), slot=2,
           snr_db=40)
    sc.job(cfg_of(k=16, modulation=[Q] * 4, subcarriers=8, group_size=2, noise_exp=2), slot=3, snr_db=28)
    sc.check()


def case_q1024_random_k32(sc):
    sc.start()
    sc.job(cfg_of(k=32, modulation=[Q] * 4, subcarriers=12, group_size=3, noise_exp=6), slot=1, snr_db=38)
    sc.job(cfg_of(k=32, modulation=[Q] * 4, subcarriers=8, group_size=4, noise_exp=3), slot=2, snr_db=32)
    sc.job(cfg_of(k=32, modulation=[Q] * 4, subcarriers=8, group_size=2, noise_exp=1), slot=3, snr_db=27)
    sc.check()


def case_q1024_k1(sc):
    sc.start()
    sc.job(cfg_of(k=1, modulation=[Q] * 4, subcarriers=8, noise_exp=6), slot=7, snr_db=38)
    sc.job(cfg_of(k=1, layers=2, antennas=4, modulation=[Q, 0, 0, 0], noise_exp=4), slot=8, snr_db=34)
    sc.check()


# level 0 gives 8 candidates, fewer than K. With the qpsk layer detected first, levels 0 to 2
# give 2, 4 and 16, and the 1024-qam layer below takes a list with invalid parents. In the last
# job two 1024-qam layers at K=32 must leave the narrow flag clear, and a set flag would change
# the final list of some RE.
def case_q1024_k_large(sc):
    sc.start()
    with SearchRecord() as searches:
        sc.job(cfg_of(k=32, modulation=[Q] * 4, noise_exp=2), slot=40, snr_db=30)
        sc.job(cfg_of(k=16, layers=1, antennas=2, modulation=[Q] * 4, noise_exp=4), slot=41, snr_db=34)
        sc.job(cfg_of(k=32, layers=2, antennas=2, modulation=[0, Q, 0, 0], noise_exp=4), slot=42, snr_db=34)
        sc.job(cfg_of(k=32, layers=2, antennas=2, modulation=[Q, Q, 0, 0], noise_exp=4), slot=43, snr_db=34)
    require(sum(1 for r in searches if r['valid'][0] < r['ctx']['k']), len(searches),
            'REs with fewer candidates than K at level 0')
    require(sum(1 for r in searches if max(r['valid'][:3]) < r['ctx']['k']), 16,
            'REs with fewer candidates than K at levels 0 to 2')
    wide = [r for r in searches if r['ctx']['layers'] == 2 and r['ctx']['modulation'][0] == Q]
    if any(r['ctx']['narrow'] for r in wide):
        raise m.ScenarioError('narrow flag set with 1024-qam detected first')
    require(sum(1 for r in wide if m.search(dict(r['ctx'], narrow=1), r['z_det']) != r['final']), 1,
            'REs whose final list depends on the narrow flag')
    sc.check()


def case_q1024_mixed(sc):
    sc.start()
    sc.job(cfg_of(modulation=[Q, 0, Q, 0], k=16, subcarriers=6, group_size=3, noise_exp=6), slot=3,
           snr_db=38)
    sc.job(cfg_of(modulation=[0, Q, 3, 1], k=16, subcarriers=6, group_size=3, bit_order=1, noise_exp=6),
           slot=4, snr_db=38)
    sc.job(cfg_of(modulation=[2, 0, 1, Q], k=8, layers=4, antennas=6, subcarriers=4, noise_exp=5,
                  mod_field=[0, 0, 0, 3]), slot=5, snr_db=36)
    sc.check()


# jobs alternate between 1024-qam and qpsk, each committed while the previous one runs. The last
# job's channel can go in only after the fourth job's samples, so the fifth job is long enough to
# keep vectors in flight until the last job's groups have left the QR unit.
def case_q1024_job_change(sc):
    sc.start()
    plans = (dict(k=16, layers=4, modulation=[Q] * 4, noise_exp=6),
             dict(k=16, layers=4, modulation=[0] * 4),
             dict(k=32, layers=2, antennas=4, modulation=[Q, Q, 0, 0], noise_exp=5),
             dict(k=4, layers=2, antennas=4, modulation=[0, 0, 0, 0], bit_order=1),
             dict(k=8, layers=4, modulation=[Q, 0, Q, 0], noise_exp=6, bit_order=1, symbols=6),
             dict(k=1, layers=4, modulation=[0] * 4))
    snrs = (38, 12, 36, 10, 38, 14)
    cfgs = [cfg_of(**dict(dict(subcarriers=8, symbols=2, group_size=4), **plan)) for plan in plans]
    overlapped_jobs(sc, cfgs, 90, snrs, settle_last=True)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def null_steps(sc, cfg, channels):
    return [sum(1 for k in range(cfg['layers']) if m.qr_group(sc.h_ints(h), 0, cfg)['r_diag'][k] == 0)
            for h in channels]


# overlapped jobs on configurations drawn at random, with 1024-qam beside every other modulation,
# any K, noise exponent and bit order, and small LLR scales under large clips
def case_q1024_random_cfg(sc):
    sc.start()
    rng = sc.rng
    cfgs = []
    snrs = []
    for _ in range(8):
        layers = int(rng.integers(1, 5))
        antennas = int(rng.integers(layers, 9))
        modulation = [int(rng.choice([0, 1, 2, 3, Q, Q])) for _ in range(4)]
        group_size = int(rng.integers(1, 13))
        noise_exp = int(rng.integers(0, 16))
        snr_db = int(rng.integers(20, 51))
        # keep the noise field at 8 bits or more
        while noise_field(snr_db, noise_exp) < 256 and noise_exp < 15:
            noise_exp += 1
        cfgs.append(cfg_of(layers=layers, antennas=antennas, modulation=modulation, k=int(rng.integers(1, 33)),
                           group_size=group_size, subcarriers=int(rng.integers(1, 2 * group_size + 1)),
                           symbols=int(rng.integers(1, 3)), llr_scale=int(rng.integers(1, 4)),
                           llr_clip=int(rng.integers(64, 128)), bit_order=int(rng.integers(0, 2)),
                           noise_exp=noise_exp))
        snrs.append(snr_db)
    overlapped_jobs(sc, cfgs, int(rng.integers(0, 256)), snrs)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# every column step is null
def case_q1024_zero_channel(sc):
    sc.start()
    for slot, cfg in ((50, cfg_of(k=8, modulation=[Q] * 4, subcarriers=4)),
                      (51, cfg_of(k=32, layers=2, antennas=2, modulation=[Q, 0, 0, 0], subcarriers=4))):
        channels = sc.job(cfg, slot=slot, kind='zero', noise=0, snr_db=None)
        if null_steps(sc, cfg, channels) != [cfg['layers']] * len(channels):
            raise m.ScenarioError('zero channel with a column step that is not null')
    sc.check()


# zero and weak channels whose noise rows stay below 256, with NOISE_EXP above 0
def case_q1024_weak_channel(sc):
    sc.start()
    zero = cfg_of(k=8, modulation=[Q] * 4, subcarriers=4, noise_exp=15)
    weak_job(sc, zero, slot=60, noise=1, channels=sc.job_channels(zero, 'zero'))
    zero = cfg_of(k=16, layers=2, antennas=2, modulation=[Q, 3, 0, 0], subcarriers=4, noise_exp=12)
    weak_job(sc, zero, slot=61, noise=300, channels=sc.job_channels(zero, 'zero'))
    weak_job(sc, cfg_of(k=16, modulation=[Q] * 4, subcarriers=8, group_size=4, noise_exp=15), slot=62,
             noise=5000)
    weak_job(sc, cfg_of(k=32, layers=3, antennas=5, modulation=[0, Q, 2, 0], subcarriers=6, group_size=3,
                        bit_order=1, noise_exp=14), slot=63, noise=20)
    weak_job(sc, cfg_of(k=4, layers=1, antennas=8, modulation=[Q, 0, 0, 0], subcarriers=4, group_size=1,
                        noise_exp=9), slot=64, noise=40, least=0)
    weak_job(sc, cfg_of(k=16, layers=4, antennas=8, modulation=[Q, 1, Q, 3], subcarriers=4, group_size=2,
                        noise_exp=15), slot=65, noise=30, scale=60.0)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# the first column step of each group has a column and the later ones are null
def case_q1024_rank_deficient(sc):
    sc.start()
    for slot, cfg in ((60, cfg_of(k=8, modulation=[Q] * 4, subcarriers=4)),
                      (61, cfg_of(k=32, layers=2, antennas=4, modulation=[Q, Q, 0, 0], subcarriers=4))):
        channels = sc.job(cfg, slot=slot, kind='rank1', noise=0, snr_db=None)
        for steps in null_steps(sc, cfg, channels):
            if not 1 <= steps < cfg['layers']:
                raise m.ScenarioError('rank-one channel with %d null column steps' % steps)
    sc.check()


# samples far outside the grid, and a noise of 1 at the largest exponent, whose fine ped unit
# makes every ped saturate and tie. Every final list holds two or more valid entries at 0xFFFF,
# and in most the ML entry ties with a second entry whose bits differ.
def case_q1024_saturated_ped(sc):
    sc.start()
    with SearchRecord() as searches:
        sc.job(cfg_of(k=8, modulation=[Q] * 4, subcarriers=4), slot=70, kind='diagonal', snr_db=40, scale=4.0)
        sc.job(cfg_of(k=16, layers=2, antennas=2, modulation=[Q, 1, 0, 0], subcarriers=4, noise_exp=15),
               slot=71, kind='diagonal', snr_db=None, noise=1, scale=3.8)
        sc.job(cfg_of(k=32, layers=4, antennas=8, modulation=[Q] * 4, subcarriers=4, noise_exp=15), slot=72,
               snr_db=None, noise=1, scale=2.0)
    require(sum(1 for r in searches if saturated_ties(r['final']) >= 2), len(searches),
            'REs with a tie at PED 0xFFFF')
    ml_ties = 0
    for r in searches:
        first, second = r['final'][:2]
        if (first['ped'] == second['ped'] == m.PED_MAX and not second['invalid']
                and m.symbol_bits(r['ctx'], first['x']) != m.symbol_bits(r['ctx'], second['x'])):
            ml_ties += 1
    require(ml_ties, len(searches) // 2, 'REs whose ML entry ties at 0xFFFF with other bits')
    sc.check()


# PED units from 1 to the clamp at 15, from 46 dB up to a noise field of 2 at NOISE_EXP 15. The
# smallest LLR scale leaves LLRs unclipped at the lower SNRs, so the noise scale is seen.
def case_q1024_ped_unit(sc):
    sc.start()
    for slot, snr_db in enumerate((46, 50, 55, 70, 90), start=1):
        cfg = cfg_of(k=16, modulation=[Q] * 4, subcarriers=4, symbols=2, noise_exp=15, llr_scale=1, llr_clip=127)
        sc.job(cfg, slot=slot, snr_db=snr_db)
    cfg = cfg_of(k=32, layers=2, antennas=4, modulation=[1, Q, 0, 0], subcarriers=4, symbols=2, noise_exp=15,
                 llr_scale=1, llr_clip=127)
    sc.job(cfg, slot=6, snr_db=60)
    sc.check()


# correlation 0.8 between the first detected column and the others, noise free. With every
# normalized column norm just below 0.5, Re z of that column's step reaches about 66, beyond
# the 22-bit range and inside the 23-bit range.
FINDING_SCALE = 0.2035


def finding_channel():
    h = np.zeros((8, 4), complex)
    h[0, 0] = 0.449
    for j in (1, 2, 3):
        h[0, j] = 0.399 * np.exp(-1j * np.pi / 4)
        h[j, j] = 0.299
    return h * FINDING_SCALE


def ml_symbols(entry, samples, cfg, width):
    saved = m.z_width, m.u_width
    m.z_width = m.u_width = lambda *args: width
    try:
        ctx = m.context(entry, cfg, 0, 0, 0)
        final = m.search(ctx, m.det_order(m.rotate(entry, samples, cfg), cfg['layers']))
    finally:
        m.z_width, m.u_width = saved
    x = [None] * cfg['layers']
    for j in range(cfg['layers']):
        x[ctx['perm'][j]] = final[0]['x'][j]
    return x


# zero forcing in floating point on the port values, sliced to the 1024-qam grid
def sliced_zf(h_ints, samples, antennas, layers):
    hf = np.array([[complex(*h_ints[a][l]) for l in range(layers)] for a in range(antennas)])
    yf = np.array([complex(*samples[a]) for a in range(antennas)])
    x = np.linalg.lstsq(hf, yf, rcond=None)[0] * np.sqrt(ENERGY[Q])
    axis = [np.clip(2 * np.round((v - 1) / 2) + 1, -31, 31) for v in (x.real, x.imag)]
    return [(int(re), int(im)) for re, im in zip(*axis)]


# The sent symbols of the directed vectors are checked against the model's ML candidate and a
# floating-point zero-forcing detector, and the same search with 22-bit z and u must miss them.
def case_q1024_correlated(sc):
    sc.start()
    h = finding_channel()
    vectors = ([31 + 31j] * 4, [-31 - 31j] * 4, [31 - 31j] + [31 + 31j] * 3, [-31 + 31j] + [-31 - 31j] * 3)
    for slot, (antennas, k) in enumerate(((4, 16), (8, 32)), start=1):
        cfg = cfg_of(k=k, antennas=antennas, modulation=[Q] * 4, group_size=4, subcarriers=4, symbols=2)
        sc.commit(cfg)
        sc.send_chan(cfg, slot, [h], 0)
        entry = m.qr_group(sc.h_ints(h), 0, cfg)
        rows = [np.array(x) / np.sqrt(ENERGY[Q]) for x in vectors]
        rows += [sc.symbols(cfg) for _ in range(4)]
        for n, x in enumerate(rows):
            y = h @ x
            y[antennas:] = 0
            samples = [(q16(v.real), q16(v.imag)) for v in y]
            if n < len(vectors):
                z = m.rotate(entry, samples, cfg)
                peak = max(abs(c) for c in z[0])
                if not (1 << 21) <= peak < (1 << 22) - 1:
                    raise m.ScenarioError('correlated channel gives |z| %d, outside the intended range' % peak)
                sent = [(int(v.real), int(v.imag)) for v in vectors[n]]
                if sliced_zf(sc.h_ints(h), samples, antennas, 4) != sent:
                    raise m.ScenarioError('zero forcing misses the sent vector %d' % n)
                if ml_symbols(entry, samples, cfg, m.z_width(1, sc.width)) != sent:
                    raise m.ScenarioError('the model misses the sent vector %d' % n)
                if ml_symbols(entry, samples, cfg, 22) == sent:
                    raise m.ScenarioError('vector %d is found with 22-bit z and u as well' % n)
            sc.run.do(('samp', samples, slot, int(n == len(rows) - 1)))
        sc.check()


# 45 dB at -15 dBFS rms per antenna, with the noise exponent of 50 dB and the largest that fits
DBFS_15 = 10 ** (-15 / 10)


def case_q1024_snr45(sc):
    sc.start()
    scale = np.sqrt(DBFS_15 / RX_POWER)
    for slot, noise_exp in ((1, 9), (2, 15)):
        cfg = cfg_of(k=16, modulation=[Q] * 4, subcarriers=8, group_size=4, symbols=2, noise_exp=noise_exp,
                     llr_scale=2)
        sc.commit(cfg)
        channels = [h * scale for h in sc.job_channels(cfg)]
        noise = noise_field(45, noise_exp, DBFS_15)
        sc.send_chan(cfg, slot, channels, noise)
        sc.send_samp(cfg, slot, channels, 45 + 10 * np.log10(RX_POWER / DBFS_15))
    sc.check()


def case_q1024_throughput(sc):
    sc.start()
    sc.job(cfg_of(k=16, modulation=[Q] * 4, group_size=12, subcarriers=96, symbols=8, noise_exp=6), slot=1,
           snr_db=38)
    sc.check()


def case_q1024_latency_late_channel(sc):
    first = cfg_of(k=16, modulation=[Q] * 4, group_size=4, subcarriers=4, symbols=1, noise_exp=6)
    second = cfg_of(k=16, modulation=[Q] * 4, group_size=12, subcarriers=96, symbols=1, noise_exp=6)
    late_channel_jobs(sc, first, second, 38, noise_field(38, 6))


# CFG3 and BUILD1 in any build. Without QAM1024 a used 1024-qam layer and a noise exponent are
# refused, while Q1024 on unused layers is not checked.
def case_cfg3(sc):
    sc.start()
    sc.read(m.REG_BUILD1)
    sc.read(m.REG_CFG3)
    sc.write(m.REG_CFG3, 0xFFFFFFFF)
    sc.read(m.REG_CFG3)
    sc.write(m.REG_CFG3, 0x00000000, 0x2)
    sc.read(m.REG_CFG3)
    sc.write(m.REG_BUILD1, 0xFFFFFFFF)
    sc.read(m.REG_BUILD1)
    for fields in (dict(modulation=[Q, 1, 1, 1]), dict(layers=2, antennas=2, modulation=[1, Q, 1, 1]),
                   dict(noise_exp=3), dict(k=0, noise_exp=15, modulation=[Q] * 4),
                   dict(layers=2, antennas=2, modulation=[1, 1, Q, Q])):
        cfg = cfg_of(subcarriers=4, symbols=1, **fields)
        sc.commit(cfg)
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
        sc.read(m.REG_CFG3)
    # a 1024-qam request written as MOD 3 with its Q1024 bit, refused while a set is armed in a
    # build without QAM1024, so the job runs on the armed set
    request = cfg_of(subcarriers=4, symbols=1, modulation=[Q, 3, 3, 3], mod_field=[3, 0, 0, 0])
    sc.set_cfg(request)
    refused = sc.shadow_reasons()
    sc.write(m.REG_CTRL, 3)
    sc.read(m.REG_COMMIT_ERR)
    sc.read(m.REG_STATUS)
    sc.read(m.REG_CFG0)
    if not refused:
        cfg = request
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20))
    sc.send_samp(cfg, 1, channels, 20)
    sc.check()
    sc.job(cfg_of(subcarriers=4, symbols=1, write_cfg3=True), slot=2, snr_db=20)
    sc.read(m.REG_CFG3)
    sc.check()


# Release 1.0 values for the default build (2 lanes, soft output, 256-QAM, 8-bit LLRs, KMAX 32 and
# 1024 groups a bank), written out from the release 1.0 register table rather than taken from the
# model, and the COMMIT_ERR word that each refused shadow set gives.
RELEASE_ID = 0x414E5001
RELEASE_BUILD = 0x0400208E
RELEASE_REFUSALS = (
    (dict(k=0), 0x01),
    (dict(k=33), 0x01),
    (dict(layers=0), 0x02),
    (dict(layers=5), 0x02),
    (dict(antennas=9), 0x02),
    (dict(antennas=0), 0x06),
    (dict(layers=4, antennas=3), 0x04),
    (dict(group_size=13), 0x10),
    (dict(group_size=0), 0x50),
    (dict(subcarriers=0), 0x20),
    (dict(symbols=0), 0x20),
    (dict(subcarriers=3073, group_size=3), 0x40),
    (dict(llr_clip=0), 0x80),
    (dict(k=0, layers=0, group_size=0, symbols=0, llr_clip=0), 0xF3),
)


def release_read(sc, addr, value):
    got = sc.read(addr)[0]
    if got != value:
        raise m.ScenarioError('model reads %08x at 0x%03x where release 1.0 gives %08x' % (got, addr, value))


# a release 1.0 register sequence in the default build, which never touches CFG3, BUILD1 or CFG4
def case_release_regs(sc):
    if sc.run.block.build['qam1024'] or sc.width != 4:
        raise m.ScenarioError('release_regs is a case of the default build')
    release_read(sc, m.REG_ID, RELEASE_ID)
    release_read(sc, m.REG_BUILD, RELEASE_BUILD)
    for addr in (m.REG_CTRL, m.REG_STATUS, m.REG_IRQ_STATUS, m.REG_IRQ_ENABLE, m.REG_COMMIT_ERR,
                 m.REG_JOB_INFO, m.REG_CFG0, m.REG_CFG1, m.REG_CFG2, m.REG_STAT_JOB):
        release_read(sc, addr, 0)

    # read-only registers, byte strobes and unmapped addresses
    for addr in (m.REG_ID, m.REG_BUILD, m.REG_STATUS, m.REG_COMMIT_ERR, m.REG_JOB_INFO):
        sc.write(addr, 0xFFFFFFFF)
        sc.read(addr)
    sc.write(m.REG_CFG0, 0xFFFFFFFF, 0x5)
    sc.read(m.REG_CFG0)
    sc.write(m.REG_CFG1, 0xFFFFFFFF, 0xA)
    sc.read(m.REG_CFG1)
    sc.write(m.REG_CFG2, 0xFFFFFFFF)
    sc.read(m.REG_CFG2)
    for addr in (0x038, 0x03C, 0x050, 0x0FC, 0x021):
        sc.write(addr, 0xFFFFFFFF)
        sc.read(addr)
    sc.write(m.REG_STAT_POP, 0)
    sc.write(m.REG_CTRL, 1)
    sc.read(m.REG_CTRL)

    # refused commits before and after the first accepted one
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_COMMIT_ERR | m.IRQ_JOB_DONE)
    good = cfg_of(k=16, modulation=[3, 2, 1, 0], subcarriers=8, group_size=4, symbols=2, llr_scale=40,
                  bit_order=1)
    for n, (fields, reasons) in enumerate(RELEASE_REFUSALS):
        if n == len(RELEASE_REFUSALS) // 2:
            sc.commit(good)
            sc.read(m.REG_STATUS)
        sc.commit(cfg_of(**fields))
        release_read(sc, m.REG_COMMIT_ERR, reasons)
        sc.read(m.REG_STATUS)
        sc.read(m.REG_IRQ_STATUS)
        sc.run.do(('irq',))
        sc.write(m.REG_IRQ_STATUS, m.IRQ_COMMIT_ERR)
        sc.run.do(('irq',))

    # jobs on the armed set and on later commits
    channels = sc.job_channels(good)
    sc.send_chan(good, 1, channels, noise_field(28))
    sc.send_samp(good, 1, channels, 28)
    sc.check(irq_enable=m.IRQ_JOB_DONE)
    sc.job(cfg_of(k=32, layers=2, antennas=4, modulation=[0, 3, 3, 3], subcarriers=6, group_size=3,
                  llr_scale=12), slot=2, snr_db=24)
    sc.job(cfg_of(k=1, layers=3, antennas=3, modulation=[1, 1, 2, 3], subcarriers=4, llr_clip=127), slot=3,
           snr_db=20)
    sc.job(cfg_of(k=8, layers=1, antennas=8, modulation=[3, 0, 0, 0], subcarriers=4, llr_scale=255,
                  llr_clip=1), slot=4, snr_db=30)
    sc.check()
    release_read(sc, m.REG_COMMIT_ERR, RELEASE_REFUSALS[-1][1])
    sc.write(m.REG_CTRL, 0)
    sc.read(m.REG_CTRL)
    sc.read(m.REG_STATUS)

    touched = {event[1] for event, _ in sc.run.log if event[0] in ('read', 'write')}
    if touched & {m.REG_CFG3, m.REG_BUILD1, m.REG_CFG4}:
        raise m.ScenarioError('release_regs accessed CFG3, BUILD1 or CFG4')



# 8-layer build. A case of that build stops unless the model runs it with LAYERS_MAX 8.

def require_layers_max(sc, layers_max):
    if sc.width != layers_max:
        raise m.ScenarioError('a case of the build with LAYERS_MAX %d' % layers_max)


def top_modulations(sc):
    mods = list(range(top_modulation(sc) + 1))
    return mods if mods[-1] != Q else [0, 1, 2, 3, Q]


def noise_exp_of(modulation):
    return 6 if Q in modulation else 0


SNR_8X8 = {0: 10, 1: 18, 2: 24, 3: 32, Q: 38}


def l8_cfg(modulation, **fields):
    plan = dict(layers=len(modulation), antennas=8, modulation=modulation,
                noise_exp=noise_exp_of(modulation))
    plan.update(fields)
    return cfg_of(**plan)


def l8_snr(cfg):
    return max(SNR_8X8[mod] for mod in cfg['modulation'][:cfg['layers']])


def l8_random(sc, k):
    require_layers_max(sc, 8)
    sc.start()
    for n, mod in enumerate(top_modulations(sc)):
        cfg = l8_cfg([mod] * 8, k=k, group_size=3, subcarriers=6, symbols=2, bit_order=n % 2)
        sc.job(cfg, slot=1 + n, snr_db=SNR_8X8[mod])
    sc.check()


def case_l8_random_k16(sc):
    l8_random(sc, 16)


def case_l8_random_k32(sc):
    l8_random(sc, 32)


# the build's largest modulation replaces T
T = -1


def fitted(sc, modulation):
    return [top_modulation(sc) if mod == T else mod for mod in modulation]


def case_l8_mixed(sc):
    require_layers_max(sc, 8)
    sc.start()
    plans = (dict(modulation=[0, 1, 2, T, T, 2, 1, 0], k=16),
             dict(modulation=[T, 0, 2, 1, 1, T, 0, 2], k=16, bit_order=1),
             dict(modulation=[2, 2, 0, 0, T, 1, 1, T], k=32, antennas=8))
    for n, plan in enumerate(plans):
        cfg = l8_cfg(**dict(plan, modulation=fitted(sc, plan['modulation']), group_size=3, subcarriers=6,
                            symbols=2))
        sc.job(cfg, slot=3 + n, snr_db=l8_snr(cfg))
    sc.check()


# 5 to 7 layers over 5 to 8 antennas, and 8 over 8
def case_l8_layers(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    for n, (layers, antennas) in enumerate(((5, 5), (5, 7), (6, 6), (6, 8), (7, 7), (7, 8), (8, 8))):
        modulation = [min(top, (n + l) % 4) for l in range(layers)]
        cfg = l8_cfg(modulation, antennas=antennas, k=16, group_size=2, subcarriers=4, symbols=2,
                     bit_order=n % 2)
        sc.job(cfg, slot=20 + n, snr_db=l8_snr(cfg))
    sc.check()


# At K=1 no bit has a counter-hypothesis, so every LLR of a vector of 8 layers of the largest
# modulation is clipped, 64 or 80 of them, which the per-RE count must hold.
def case_l8_k1_clip(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    for slot, (layers, antennas) in enumerate(((8, 8), (5, 6)), start=1):
        cfg = l8_cfg([top] * layers, antennas=antennas, k=1, group_size=4, subcarriers=8, symbols=2)
        first = len(sc.run.block.out)
        sc.job(cfg, slot=slot, snr_db=l8_snr(cfg))
        if sc.run.block.build['soft']:
            want = layers * m.bits_per_layer(top == Q)
            counts = {beat['clip_count'] for beat in sc.run.block.out[first:]}
            if counts != {want}:
                raise m.ScenarioError('clip counts %s at K=1, %d wanted' % (sorted(counts), want))
    sc.check()


# lane 0 takes a vector every 2 cycles, so each context FIFO holds as many records as its own
# level's latency allows. Both channels go in ahead of the samples, so that s_samp is offered in
# every cycle across the job change and the issue interval holds there too.
def l8_full_rate(sc, k):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    cfgs = (l8_cfg([top, 2, 1, 0, top, 2, 1, 0], k=k, group_size=12, subcarriers=48, symbols=4),
            l8_cfg([1] * 6, antennas=7, k=k, group_size=12, subcarriers=24, symbols=2, bit_order=1))
    jobs = []
    for slot, cfg in enumerate(cfgs, start=1):
        sc.commit(cfg)
        jobs.append(sc.job_channels(cfg))
        sc.send_chan(cfg, slot, jobs[-1], noise_field(l8_snr(cfg), cfg['noise_exp']))
    for slot, (cfg, channels) in enumerate(zip(cfgs, jobs), start=1):
        sc.send_samp(cfg, slot, channels, l8_snr(cfg))
    sc.check()


def case_l8_full_rate_k3(sc):
    l8_full_rate(sc, 3)


def case_l8_full_rate_k4(sc):
    l8_full_rate(sc, 4)


def case_l8_rank_deficient(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    for slot, cfg in ((60, l8_cfg([1] * 8, k=16, subcarriers=4)),
                      (61, l8_cfg([top, 0, 1, 2, 0], antennas=6, k=32, subcarriers=4))):
        channels = sc.job(cfg, slot=slot, kind='rank1', noise=0, snr_db=None)
        for steps in null_steps(sc, cfg, channels):
            if not 1 <= steps < cfg['layers']:
                raise m.ScenarioError('rank-one channel with %d null column steps' % steps)
    sc.check()


def case_l8_zero_channel(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    for slot, cfg in ((50, l8_cfg([top] * 8, k=8, subcarriers=4)),
                      (51, l8_cfg([0, 1, top, 2, 0, 1], antennas=6, k=32, subcarriers=4))):
        channels = sc.job(cfg, slot=slot, kind='zero', noise=0, snr_db=None)
        if null_steps(sc, cfg, channels) != [cfg['layers']] * len(channels):
            raise m.ScenarioError('zero channel with a column step that is not null')
    sc.check()


# Noise free, column 0 alone on antenna 0 and every other column j on antennas 0 and j, with
# correlation 0.9 to column 0 and its antenna 0 part turned by -45 degrees, so that the symbols
# S+Si of all layers add up in Re z of column 0's step. Parallel columns would make the channel
# rank one, so 0.9 is the largest correlation that still lets the sent vector be found. Column 0
# is a little shorter than the others, so the column steps take it first. Of a fixed list of
# channel scales, the one whose directed vectors give the largest |z| is taken.
def correlated_channel(width, scale):
    h = np.zeros((8, width), complex)
    h[0, 0] = 0.48
    for j in range(1, width):
        h[0, j] = 0.49 * 0.9 * np.exp(-1j * np.pi / 4)
        h[j, j] = 0.49 * np.sqrt(1 - 0.9 ** 2)
    return h * scale


def sliced_zf_grid(h_ints, samples, antennas, layers, modulation):
    hf = np.array([[complex(*h_ints[a][l]) for l in range(layers)] for a in range(antennas)])
    yf = np.array([complex(*samples[a]) for a in range(antennas)])
    x = np.linalg.lstsq(hf, yf, rcond=None)[0] * np.sqrt(ENERGY[modulation])
    top = m.AXIS_POINTS[modulation] - 1
    axis = [np.clip(2 * np.round((v - 1) / 2) + 1, -top, top) for v in (x.real, x.imag)]
    return [(int(re), int(im)) for re, im in zip(*axis)]


def port_samples(h, x, antennas):
    y = h @ x
    y[antennas:] = 0
    if max(max(abs(v.real), abs(v.imag)) for v in y) >= 1.0:
        return None
    return [(q16(v.real), q16(v.imag)) for v in y]


def case_l8_correlated(sc):
    require_layers_max(sc, 8)
    sc.start()
    mod = top_modulation(sc)
    s_max = m.AXIS_POINTS[mod] - 1
    width = m.z_width(mod == Q, 8)
    layers = 8
    vectors = ([complex(s_max, s_max)] * layers, [complex(-s_max, -s_max)] * layers,
               [complex(s_max, -s_max)] + [complex(s_max, s_max)] * (layers - 1),
               [complex(-s_max, s_max)] + [complex(-s_max, -s_max)] * (layers - 1))
    cfg = l8_cfg([mod] * layers, k=16, group_size=4, subcarriers=4, symbols=2)
    chosen = None
    for scale in np.linspace(0.02, 0.2, 91):
        h = correlated_channel(sc.width, scale)
        entry = m.qr_group(sc.h_ints(h), 0, cfg)
        rows = [port_samples(h, np.array(x) / np.sqrt(ENERGY[mod]), 8) for x in vectors]
        if None in rows:
            continue
        peak = min(max(abs(c) for c in m.rotate(entry, y, cfg)[0]) for y in rows)
        if chosen is None or peak > chosen[0]:
            chosen = (peak, h, entry, rows)
    peak, h, entry, rows = chosen
    if not (1 << (width - 2)) <= peak < (1 << (width - 1)) - 1 or entry['perm'][0] != 0:
        raise m.ScenarioError('|z| %d is not between %d and %d bits, or column 0 is not taken first'
                              % (peak, width - 1, width))
    sc.commit(cfg)
    sc.send_chan(cfg, 1, [h], 0)
    for n, samples in enumerate(rows):
        sent = [(int(v.real), int(v.imag)) for v in vectors[n]]
        if sliced_zf_grid(sc.h_ints(h), samples, 8, layers, mod) != sent:
            raise m.ScenarioError('zero forcing misses the sent vector %d' % n)
        if ml_symbols(entry, samples, cfg, width) != sent:
            raise m.ScenarioError('the model misses the sent vector %d' % n)
        if ml_symbols(entry, samples, cfg, width - 1) == sent:
            raise m.ScenarioError('vector %d is found with %d-bit z and u as well' % (n, width - 1))
    rows += [sc.sample(h, cfg, None) for _ in range(4)]
    for n, samples in enumerate(rows):
        sc.run.do(('samp', samples, 1, int(n == len(rows) - 1)))
    sc.check()


# Jobs alternate between 8 and 2 layers, each committed while the previous one runs, with m_out
# held so that vectors of both kinds are in flight at every change. A job's channel goes into
# the bank that the job two before frees, and its groups take several hundred cycles through the
# QR unit of this build, so the jobs ahead of a change run for longer than that.
def case_l8_job_change(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    plans = (dict(k=16, layers=8, modulation=[top] * 8),
             dict(k=16, layers=2, antennas=4, modulation=[0, 0], symbols=14),
             dict(k=32, layers=8, modulation=[2, 1, 0, top, 1, 2, 0, 1]),
             dict(k=4, layers=2, antennas=2, modulation=[1, 1], bit_order=1, symbols=14),
             dict(k=8, layers=8, modulation=[0] * 8, bit_order=1, symbols=16),
             dict(k=1, layers=2, antennas=8, modulation=[2, 2]))
    cfgs = [l8_cfg(**dict(dict(subcarriers=8, symbols=2, group_size=4), **plan)) for plan in plans]
    snrs = [l8_snr(cfg) for cfg in cfgs]
    overlapped_jobs(sc, cfgs, 90, snrs, settle_last=True)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# framing of the 64-beat group: tlast at beat 31 and at 62, beat 63 without tlast, a slot change
# inside a group and a last-group flag one group early
def case_l8_frame_group(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    cfg = l8_cfg([top, 1, 0, 2, 1, 0, 2, 1], k=8, group_size=2, subcarriers=6, symbols=1)
    sc.commit(cfg)
    noise = noise_field(l8_snr(cfg))
    snr = l8_snr(cfg)
    jobs = [sc.job_channels(cfg) for _ in range(5)]
    h = [[sc.h_ints(group) for group in job] for job in jobs]

    sc.chan_group(h[0][0], noise, 1, 0, tlast_at=31)
    sc.chan_group(h[0][1], noise, 1, 0)
    sc.chan_group(h[0][2], noise, 1, 1, beats=70, tlast_at=69)
    sc.send_samp(cfg, 1, jobs[0], snr)
    sc.check(irq_enable=m.IRQ_CHAN_FRAME)

    sc.chan_group(h[1][0], noise, 2, 0)
    sc.chan_group(h[1][1], noise, 2, 0, beats=50, tlast_at=-1)
    sc.send_chan(cfg, 3, jobs[2], noise)
    sc.send_samp(cfg, 2, jobs[1], snr)
    sc.send_samp(cfg, 3, jobs[2], snr)
    sc.check(irq_enable=m.IRQ_CHAN_FRAME)

    sc.chan_group(h[3][0], noise, 4, 0, beats=63, tlast_at=62)
    sc.chan_group(h[3][1], noise, 4, 1)
    sc.send_samp(cfg, 4, jobs[3], snr)
    sc.check(irq_enable=m.IRQ_CHAN_FRAME)
    clean_job(sc, 5, cfg)
    sc.check()


# a reset with the channel 12 beats into the second group of a job of 8 layers
def case_l8_reset_chan(sc):
    require_layers_max(sc, 8)
    sc.start()
    cfg = l8_cfg([1] * 8, subcarriers=12, symbols=2)
    sc.commit(cfg)
    for slot in (1, 2):
        clean_job(sc, slot, cfg)
    sc.check()
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 3, running, noise_field(20))
    sc.send_samp(cfg, 3, running, 20)
    cut = sc.job_channels(cfg)
    sc.send_chan(cfg, 4, cut, noise_field(20))
    reset_in_traffic(sc, start, chan=len(running) * sc.beats + sc.beats + 12)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    sc.commit(cfg)
    chan_tail(sc, sc.h_ints(cut[1]), noise_field(20), 4, 0, 12)
    sc.chan_group(sc.h_ints(cut[2]), noise_field(20), 4, 1)
    sc.send_samp(cfg, 3, running, 20, start=12)
    sc.send_samp(cfg, 4, cut, 20)
    clean_job(sc, 5, cfg)
    sc.check(irq_enable=m.IRQ_JOB_DONE | m.IRQ_CHAN_FRAME)


# a reset with both lanes full of 8-layer vectors behind a held m_out
def case_l8_reset_samp(sc):
    require_layers_max(sc, 8)
    sc.start()
    small = l8_cfg([1] * 8, subcarriers=4, symbols=1)
    sc.commit(small)
    for slot in (1, 2):
        clean_job(sc, slot, small)
    sc.check()
    # longer than the result entries of both lanes, so the block fills behind the held m_out
    cfg = l8_cfg([1] * 8, k=32, subcarriers=12, symbols=60)
    sc.commit(cfg)
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 3, running, noise_field(20))
    sc.send_samp(cfg, 3, running, 20)
    later = sc.job_channels(cfg)
    sc.send_chan(cfg, 4, later, noise_field(20))
    reset_in_traffic(sc, start, samp=60, stall=32)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    fresh_cfg = l8_cfg([2, 2, 2, 2, 1, 1], antennas=6, k=16, subcarriers=8, symbols=2)
    sc.commit(fresh_cfg)
    fresh = sc.job_channels(fresh_cfg)
    sc.send_chan(fresh_cfg, 4, fresh, noise_field(24))
    sc.send_samp(cfg, 3, running, 20, count=200, start=180)
    sc.send_samp(fresh_cfg, 4, fresh, 24)
    clean_job(sc, 5, fresh_cfg)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# Commits of more layers than the build takes, with MOD4 to MOD7 written, are refused with
# COMMIT_ERR bit 1 and leave the armed set to the job. In the default build that is 5 to 8
# layers, in the 8-layer build 9 to 15 and 0, and 8 layers over 7 antennas give bit 2 there.
def case_layers_commit(sc):
    sc.start()
    good = cfg_of(k=8, modulation=[2, 1, 0, 3], subcarriers=4, symbols=2)
    sc.commit(good)
    sc.read(m.REG_STATUS)
    refused = (5, 6, 7, 8) if sc.width == 4 else (9, 12, 15, 0)
    for n, layers in enumerate(refused):
        sc.set_cfg(cfg_of(layers=layers, antennas=8, subcarriers=4, symbols=1, cfg4=0x55 << (n % 2)))
        if not sc.shadow_reasons() & 2:
            raise m.ScenarioError('%d layers not refused for the layer count' % layers)
        sc.write(m.REG_CTRL, 3)
        for addr in (m.REG_COMMIT_ERR, m.REG_STATUS, m.REG_CFG0, m.REG_CFG4):
            sc.read(addr)
    sc.commit(cfg_of(layers=8, antennas=7, subcarriers=4, symbols=1, cfg4=0xFF))
    sc.read(m.REG_COMMIT_ERR)
    sc.read(m.REG_STATUS)
    channels = sc.job_channels(good)
    sc.send_chan(good, 1, channels, noise_field(26))
    sc.send_samp(good, 1, channels, 26)
    sc.check(irq_enable=m.IRQ_COMMIT_ERR)
    sc.read(m.REG_CFG4)
    sc.job(cfg_of(k=16, layers=2, antennas=4, modulation=[3, 1, 0, 0], subcarriers=4, cfg4=0), slot=2,
           snr_db=26)
    sc.read(m.REG_CFG4)
    sc.check()


# Jobs of 1 to 4 layers that both builds must run alike, written for the build without the
# 8-layer option. The case writer runs them on both and compares the files (gen_case.py
# --same-as). Unclipped LLRs at high SNR show the PED unit, and the saturated job STAT_SAT.
def case_same_jobs(sc):
    sc.start()
    rng = sc.rng
    mods = top_modulations(sc)
    cfgs = []
    snrs = []
    for _ in range(8):
        layers = int(rng.integers(1, 5))
        modulation = [int(rng.choice(mods)) for _ in range(4)]
        snr_db = int(rng.integers(14, 41))
        noise_exp = noise_exp_of(modulation[:layers]) if sc.run.block.build['qam1024'] else 0
        cfgs.append(cfg_of(layers=layers, antennas=int(rng.integers(layers, 9)), modulation=modulation,
                           k=int(rng.integers(1, 33)), group_size=int(rng.integers(1, 13)),
                           subcarriers=int(rng.integers(1, 13)), symbols=int(rng.integers(1, 3)),
                           llr_scale=int(rng.integers(1, 4)), llr_clip=llr_clip_max(sc),
                           bit_order=int(rng.integers(0, 2)), noise_exp=noise_exp))
        snrs.append(snr_db)
    overlapped_jobs(sc, cfgs, 140, snrs)
    sc.check(irq_enable=m.IRQ_JOB_DONE)
    fine = cfg_of(k=16, modulation=[1] * 4, subcarriers=8, symbols=2, llr_scale=1, llr_clip=llr_clip_max(sc))
    sc.job(fine, slot=160, snr_db=40)
    sc.job(cfg_of(k=8, modulation=[0] * 4, subcarriers=4), slot=161, kind='diagonal', snr_db=40, scale=4.0)
    sc.check()


SAME_SCALES = (1, 200, 3, 60, 16, 2, 100)


# seven overlapping jobs at K of 1 to 32, each made by job(n, k) as its configuration and SNR
def same_jobs_run(sc, gap, job):
    rng = sc.rng
    ks = (1, 4, 8, 16, 32, int(rng.integers(2, 32)), int(rng.integers(1, 33)))
    cfgs, snrs = zip(*(job(n, k) for n, k in enumerate(ks)))
    overlapped_jobs(sc, list(cfgs), gap, list(snrs))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# Jobs without priors that the builds with and without the a-priori input must run alike, for
# gen_case.py --same-as PRIOR_INPUT=0. Each job but the last has a 1024-qam layer beside layers of
# the other modulations, and K runs from 1 to 32.
def case_same_jobs_q1024(sc):
    if not sc.run.block.build['qam1024']:
        raise m.ScenarioError('a case of the build with QAM1024')
    sc.start()
    rng = sc.rng

    def job(n, k):
        layers = 1 + n % 4
        modulation = [(n + layer) % 4 for layer in range(layers)]
        if n < 6:
            modulation[int(rng.integers(0, layers))] = Q
        cfg = cfg_of(layers=layers, antennas=int(rng.integers(layers, 9)),
                     modulation=modulation + [0] * (4 - layers), k=k, group_size=int(rng.integers(1, 13)),
                     subcarriers=int(rng.integers(1, 13)), symbols=int(rng.integers(1, 3)),
                     llr_scale=SAME_SCALES[n], llr_clip=llr_clip_max(sc) - n % 2,
                     bit_order=n % 2, noise_exp=noise_exp_of(modulation))
        return cfg, int(rng.integers(30, 41))

    same_jobs_run(sc, 180, job)


# the same for jobs of 5 to 8 layers in the 8-layer build
def case_same_jobs_l8(sc):
    require_layers_max(sc, 8)
    sc.start()
    rng = sc.rng
    mods = top_modulations(sc)

    def job(n, k):
        layers = 5 + n % 4
        modulation = [int(rng.choice(mods)) for _ in range(layers)]
        cfg = l8_cfg(modulation, antennas=int(rng.integers(layers, 9)), k=k, group_size=int(rng.integers(1, 9)),
                     subcarriers=int(rng.integers(1, 9)), symbols=int(rng.integers(1, 3)),
                     llr_scale=SAME_SCALES[n], llr_clip=llr_clip_max(sc) - n % 2,
                     bit_order=n % 2)
        return cfg, l8_snr(cfg) + int(rng.integers(-4, 3))

    same_jobs_run(sc, 190, job)


def l8_throughput_cfg(sc, layers=8, symbols=8):
    require_layers_max(sc, 8)
    return l8_cfg([3] * layers, k=16, group_size=12, subcarriers=96, symbols=symbols)


def case_l8_throughput(sc):
    cfg = l8_throughput_cfg(sc)
    sc.start()
    sc.job(cfg, slot=1, snr_db=32)
    sc.check()


# both channels go in back to back, 16 groups of 64 beats, ahead of the first job's samples
def case_l8_throughput_two_jobs(sc):
    cfg = l8_throughput_cfg(sc, symbols=2)
    sc.start()
    sc.commit(cfg)
    jobs = [sc.job_channels(cfg) for _ in range(2)]
    for slot, channels in zip((1, 2), jobs):
        sc.send_chan(cfg, slot, channels, noise_field(32))
    for slot, channels in zip((1, 2), jobs):
        sc.send_samp(cfg, slot, channels, 32)
    sc.check()


def case_l8_latency_4layer(sc):
    cfg = l8_throughput_cfg(sc, layers=4, symbols=4)
    sc.start()
    sc.job(cfg, slot=1, snr_db=30)
    sc.check()


# two 8-layer jobs and a 5-layer one at the build's largest modulation and K
def case_l8_basic(sc):
    require_layers_max(sc, 8)
    sc.start()
    top = top_modulation(sc)
    k = min(16, kmax_of(sc))
    for n, (layers, antennas) in enumerate(((8, 8), (5, 6), (8, 8))):
        modulation = [top if l % 3 == n else l % 3 for l in range(layers)]
        cfg = l8_cfg(modulation, antennas=antennas, k=k, group_size=3, subcarriers=6, symbols=2,
                     bit_order=n % 2, llr_clip=llr_clip_max(sc))
        sc.job(cfg, slot=30 + n, snr_db=l8_snr(cfg))
    sc.check(irq_enable=m.IRQ_JOB_DONE)

# a-priori input build. Cases of that build stop unless the model runs it with PRIOR_INPUT.

def require_prior(sc):
    if not sc.run.block.build.get('prior_input', 0):
        raise m.ScenarioError('a case of the build with PRIOR_INPUT')


# CFG3 is written for every job of these cases, so PRIOR_EN never stays set from the job before
def pcfg(prior_en=1, **fields):
    return cfg_of(prior_en=prior_en, write_cfg3=True, **fields)


# Gaussian priors of a given a-priori mutual information have mean sigma^2/2 and spread sigma in
# natural units, with sigma from the inverse of ten Brink's fit of the J function
def prior_sigma(mutual_info):
    h1, h2, h3 = 0.3073, 0.8935, 1.1064
    return float((-np.log2(1 - mutual_info ** (1 / h3)) / h1) ** (1 / (2 * h2)))


PRIOR_SNR = {0: 8, 1: 14, 2: 20, 3: 26, Q: 32}


def code_limits(sc):
    width = sc.run.block.build['llr_w']
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def sent_symbols(sc, cfg):
    # transmitted symbols with their label bits in m_out slot order, None where no bit is sent
    build = sc.run.block.build
    per_layer = m.bits_per_layer(build['qam1024'])
    bits = [None] * m.out_bits(build['qam1024'], build['layers_max'])
    x = np.zeros(sc.width, complex)
    for l in range(cfg['layers']):
        mod = cfg['modulation'][l]
        points = m.AXIS_POINTS[mod]
        re, im = (int(v) * 2 - (points - 1) for v in sc.rng.integers(0, points, 2))
        x[l] = (re + 1j * im) / np.sqrt(ENERGY[mod])
        for n, bit in enumerate(m.layer_bits((re, im), mod, cfg['bit_order'])):
            bits[per_layer * l + n] = bit
    return x, bits


def received(sc, h, x, cfg, snr_db, scale=1.0):
    y = h @ x * scale
    if snr_db is not None:
        std = np.sqrt(RX_POWER / 10 ** (snr_db / 10) / 2)
        y = y + std * (sc.rng.standard_normal(8) + 1j * sc.rng.standard_normal(8))
    y[cfg['antennas']:] = 0
    return [(q16(v.real), q16(v.imag)) for v in y]


# Codes of the sent bits: zero, the sent bit or its opposite at a fixed magnitude, or Gaussian
# with spread value. Slots that the job does not read carry random codes.
def prior_codes(sc, cfg, bits, kind, value=0):
    low, high = code_limits(sc)
    codes = []
    for bit in bits:
        if bit is None:
            codes.append(int(sc.rng.integers(low, high + 1)))
            continue
        sign = 1 - 2 * bit
        if kind == 'zero':
            code = 0
        elif kind == 'sent':
            code = sign * value
        elif kind == 'opposite':
            code = -sign * value
        elif kind == 'gauss':
            natural = sign * value * value / 2 + value * sc.rng.standard_normal()
            code = int(round(natural * cfg['llr_scale'] / 16))
        else:
            code = int(sc.rng.integers(low, high + 1))
        codes.append(max(low, min(high, code)))
    return codes


def prior_res(sc, cfg, channels, snr_db, kind, value=0, scale=1.0):
    # per RE the sample and the prior codes of its sent bits
    res = []
    for r in range(cfg['subcarriers'] * cfg['symbols']):
        group = (r % cfg['subcarriers']) // cfg['group_size']
        x, bits = sent_symbols(sc, cfg)
        res.append((received(sc, channels[group], x, cfg, snr_db, scale), prior_codes(sc, cfg, bits, kind, value),
                    bits))
    return res


def send_res(sc, slot, res, start=0, count=None, tlast_at=None, samples=True, priors=True):
    count = len(res) if count is None else count
    tlast_at = len(res) - 1 if tlast_at is None else tlast_at
    for r in range(start, count):
        y, codes, _ = res[r]
        if samples:
            sc.run.do(('samp', y, slot, int(r == tlast_at)))
        if priors:
            sc.run.do(('prior', codes, slot, int(r == tlast_at)))


def prior_job(sc, cfg, slot, snr_db=20, kind='gauss', value=None, commit=True, channel='rayleigh', noise=None,
              scale=1.0):
    if commit:
        sc.commit(cfg)
    if value is None and kind == 'gauss':
        value = prior_sigma(0.9)
    channels = sc.job_channels(cfg, channel)
    noise = noise_field(snr_db, cfg['noise_exp']) if noise is None else noise
    sc.send_chan(cfg, slot, channels, noise)
    res = prior_res(sc, cfg, channels, snr_db, kind, value, scale)
    send_res(sc, slot, res, priors=bool(cfg['prior_en']))
    return channels, res


def job_outputs(sc, first):
    return [beat for beat in sc.run.block.out[first:] if not beat['pad']]


def used_slots(res):
    return [[slot for slot, bit in enumerate(bits) if bit is not None] for _, _, bits in res]


def require_hard(sc, first, res, what):
    # the model's decisions must be the sent bits, or the case does not test what it names
    for beat, (_, _, bits) in zip(job_outputs(sc, first), res):
        if any(bit is not None and beat['hard'][slot] != bit for slot, bit in enumerate(bits)):
            raise m.ScenarioError('%s: the model decides other bits than the sent ones' % what)


def prior_modulations(sc):
    return top_modulations(sc)


# 4x4 and 4x8 jobs at K=16 over every modulation of the build
def prior_random(sc, mutual_info):
    require_prior(sc)
    sc.start()
    sigma = prior_sigma(mutual_info)
    clip = llr_clip_max(sc)
    slot = 1
    for antennas in (4, 8):
        for n, mod in enumerate(prior_modulations(sc)):
            cfg = pcfg(k=min(16, kmax_of(sc)), antennas=antennas, modulation=[mod] * 4, group_size=2,
                       subcarriers=4, symbols=2, llr_scale=16 + 24 * n, llr_clip=clip - n % 2,
                       bit_order=n % 2, noise_exp=noise_exp_of([mod]))
            prior_job(sc, cfg, slot, PRIOR_SNR[mod] - (6 if antennas == 4 else 9), 'gauss', sigma)
            slot += 1
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_prior_random_mi05(sc):
    prior_random(sc, 0.5)


def case_prior_random_mi09(sc):
    prior_random(sc, 0.9)


# Zero priors in prior jobs, then the same REs in jobs without priors. The prior jobs keep
# their own PED unit and weight, so the two halves are each checked against the model, and the
# generator prints how far apart the model puts them.
def case_prior_zero(sc):
    require_prior(sc)
    sc.start()
    plans = (dict(modulation=[1] * 4), dict(modulation=[2, 0, 3, 1], bit_order=1),
             dict(layers=2, antennas=4, modulation=[3, 2, 0, 0]))
    runs = []
    for n, plan in enumerate(plans):
        cfg = pcfg(k=16, group_size=2, subcarriers=4, symbols=2, llr_scale=16, **plan)
        first = len(sc.run.block.out)
        channels, res = prior_job(sc, cfg, 1 + n, 20, 'zero')
        runs.append((cfg, channels, res, first))
    for n, (cfg, channels, res, first) in enumerate(runs):
        plain = dict(cfg, prior_en=0)
        sc.commit(plain)
        sc.send_chan(plain, 10 + n, channels, noise_field(20))
        start = len(sc.run.block.out)
        send_res(sc, 10 + n, res, priors=False)
        differ = hard = 0
        for with_prior, without in zip(job_outputs(sc, first)[:len(res)], job_outputs(sc, start)):
            differ += sum(a != b for a, b in zip(with_prior['llr'], without['llr']))
            hard += sum(a != b for a, b in zip(with_prior['hard'], without['hard']))
        print('prior_zero job %d: %d LLRs and %d hard bits differ from the job without priors'
              % (n, differ, hard))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# Zero priors as in prior_zero, with the expected beats and statistics of each prior job taken from
# its twin without priors, so that the test fails wherever the two differ
def case_prior_zero_equal(sc):
    require_prior(sc)
    sc.start()
    plans = (dict(modulation=[1] * 4), dict(modulation=[2, 0, 3, 1], bit_order=1),
             dict(layers=2, antennas=4, modulation=[3, 2, 0, 0]), dict(modulation=[0, 1, 1, 2], llr_scale=100))
    pairs = []
    for n, plan in enumerate(plans):
        cfg = pcfg(**dict(dict(k=16, group_size=2, subcarriers=4, symbols=2, llr_scale=16), **plan))
        first = len(sc.run.block.out)
        channels, res = prior_job(sc, cfg, 1 + 2 * n, 20, 'zero')
        plain = dict(cfg, prior_en=0)
        sc.commit(plain)
        sc.send_chan(plain, 2 + 2 * n, channels, noise_field(20))
        start = len(sc.run.block.out)
        send_res(sc, 2 + 2 * n, res, priors=False)
        pairs.append((first, start, len(res)))
    sc.run.do(('drain',))

    block = sc.run.block
    stats = {entry[0]: entry for entry in block.stats}
    for n, (first, start, count) in enumerate(pairs):
        differ = hard = 0
        for offset in range(count):
            with_prior, without = block.out[first + offset], block.out[start + offset]
            differ += sum(a != b for a, b in zip(with_prior['llr'], without['llr']))
            hard += sum(a != b for a, b in zip(with_prior['hard'], without['hard']))
            for key in ('llr', 'hard', 'ped_sat', 'clipped'):
                with_prior[key] = without[key]
        job_id, twin_id = block.out[first]['job_id'], block.out[start]['job_id']
        stats[job_id] = (job_id,) + stats[twin_id][1:]
        print('prior_zero_equal job %d: %d LLRs and %d hard bits of the model differ from the job without priors'
              % (n, differ, hard))
    block.stats[:] = [stats[entry[0]] for entry in block.stats]
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# finding 30: a converged decoder at 10 dB, and priors against the sent bits at the clip
def case_prior_converged(sc):
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    cfg = pcfg(k=16, modulation=[1] * 4, group_size=4, subcarriers=8, symbols=2, llr_scale=16, llr_clip=clip)
    first = len(sc.run.block.out)
    _, res = prior_job(sc, cfg, 1, 10, 'sent', clip)
    require_hard(sc, first, res, 'prior_converged')
    wide = pcfg(k=16, antennas=4, modulation=[2, 1, 2, 1], group_size=2, subcarriers=4, symbols=2,
                llr_scale=40, llr_clip=clip, bit_order=1)
    prior_job(sc, wide, 2, 12, 'sent', code_limits(sc)[1])
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# finding 30 as the review gave it: 4x4 16-QAM at 10 dB, LLR_SCALE 16 and priors of 127 equal to the sent bits
def case_prior_converged_4x4(sc):
    require_prior(sc)
    sc.start()
    high = code_limits(sc)[1]
    for n in range(2):
        cfg = pcfg(k=16, antennas=4, modulation=[1] * 4, group_size=4, subcarriers=8, symbols=3, llr_scale=16,
                   llr_clip=llr_clip_max(sc), bit_order=n)
        first = len(sc.run.block.out)
        _, res = prior_job(sc, cfg, 1 + n, 10, 'sent', high)
        sc.run.barrier('the check of the converged job')
        require_hard(sc, first, res, 'prior_converged_4x4')
        if any(beat['ped_sat'] for beat in job_outputs(sc, first)):
            raise m.ScenarioError('prior_converged_4x4: the model keeps an entry at the saturated PED')
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_prior_opposite(sc):
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    for n, snr_db in enumerate((10, 20)):
        cfg = pcfg(k=16, modulation=[1, 1, 2, 0], group_size=4, subcarriers=8, symbols=1, llr_scale=16,
                   llr_clip=clip, bit_order=n)
        prior_job(sc, cfg, 1 + n, snr_db, 'opposite', clip)
    cfg = pcfg(k=8, layers=2, antennas=2, modulation=[3, 1, 0, 0], group_size=2, subcarriers=4, symbols=1,
               llr_scale=255, llr_clip=clip)
    prior_job(sc, cfg, 3, 24, 'opposite', code_limits(sc)[0])
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# finding 34: with zero noise a zero channel gives extrinsic LLRs of 0 and a noise-free channel
# the clip, the priors entering the metric through the noise floor. The first three jobs keep
# every candidate in the list, so every bit has a counter-hypothesis. The last one, at K=8, lacks
# many and gives the clip for those.
def case_prior_zero_channel(sc):
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    plans = (('sent', clip, dict(k=32, layers=2, antennas=2, modulation=[0, 0, 0, 0])),
             ('gauss', prior_sigma(0.9), dict(k=16, layers=1, antennas=1, modulation=[1, 0, 0, 0], bit_order=1)),
             ('random', 0, dict(k=min(32, kmax_of(sc)), layers=1, antennas=4, modulation=[2, 0, 0, 0])),
             ('gauss', prior_sigma(0.5), dict(k=8, modulation=[0, 1, 2, 0])))
    for n, (kind, value, plan) in enumerate(plans):
        cfg = pcfg(group_size=2, subcarriers=4, symbols=1, llr_scale=16 + 50 * n, llr_clip=clip, **plan)
        first = len(sc.run.block.out)
        prior_job(sc, cfg, 1 + n, None, kind, value, channel='zero', noise=0)
        sc.run.barrier('the check of the zero channel')
        if n < 3 and any(value for beat in job_outputs(sc, first) for value in beat['llr']):
            raise m.ScenarioError('prior_zero_channel: the model gives extrinsic LLRs other than 0')
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_prior_noise_free(sc):
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    for n, (kind, value) in enumerate((('gauss', prior_sigma(0.5)), ('sent', clip), ('opposite', clip))):
        cfg = pcfg(k=16, modulation=[2, 1, 3, 0][n:] + [1] * n, group_size=2, subcarriers=4, symbols=1,
                   llr_scale=16 + 30 * n, llr_clip=clip)
        first = len(sc.run.block.out)
        _, res = prior_job(sc, cfg, 1 + n, None, kind, value, noise=0)
        for beat, slots in zip(job_outputs(sc, first), used_slots(res)):
            if any(abs(beat['llr'][slot]) != clip for slot in slots):
                raise m.ScenarioError('prior_noise_free: the model gives an extrinsic LLR below the clip')
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# finding 33: 2x2 16-QAM at K=32 sets the narrow flag. Both layers have the real centre at -0.8
# grid units, r^2 equal to the noise and priors of 10 natural units on the two bits of the real
# axis that favour -3, which has the lowest total metric and is third nearest.
FINDING28_SCALE = 160


def finding28_res(sc, cfg):
    d = 1 / np.sqrt(ENERGY[1])
    gain = np.sqrt(RX_POWER)
    label = m.axis_bits(-3, 2)
    res = []
    for r in range(cfg['subcarriers'] * cfg['symbols']):
        x = np.zeros(sc.width, complex)
        bits = [None] * m.out_bits(sc.run.block.build['qam1024'], sc.width)
        codes = [0] * len(bits)
        per_layer = m.bits_per_layer(sc.run.block.build['qam1024'])
        for l in range(2):
            im = int(sc.rng.integers(0, 4)) * 2 - 3
            x[l] = (-0.8 + 1j * im) * d
            for b in range(4):
                axis, n = (b % 2, b // 2) if not cfg['bit_order'] else (b // 2, b % 2)
                if axis == 0:
                    codes[per_layer * l + b] = (1 - 2 * label[n]) * 10 * FINDING28_SCALE // 16
        y = np.zeros(8, complex)
        y[:2] = gain * x[:2]
        res.append(([(q16(v.real), q16(v.imag)) for v in y], codes, bits))
    return res


def case_prior_narrow(sc):
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    cfg = pcfg(k=32, layers=2, antennas=2, modulation=[1, 1, 0, 0], group_size=2, subcarriers=4, symbols=2,
               llr_scale=FINDING28_SCALE, llr_clip=clip)
    sc.commit(cfg)
    channels = sc.job_channels(cfg, 'diagonal')
    # sigma^2 equals the squared half spacing of 16-QAM on the diagonal gain
    sc.send_chan(cfg, 1, channels, int(round(RX_POWER / ENERGY[1] * (1 << 20))))
    first = len(sc.run.block.out)
    res = finding28_res(sc, cfg)
    send_res(sc, 1, res)
    per_layer = m.bits_per_layer(sc.run.block.build['qam1024'])
    for beat in job_outputs(sc, first):
        for l in range(2):
            if beat['hard'][per_layer * l:per_layer * l + 4:2] != m.axis_bits(-3, 2):
                raise m.ScenarioError('prior_narrow: the model does not decide the MAP point -3')
    for n, (mod, k) in enumerate(((1, 32), (0, 8), (1, 32))):
        plain = pcfg(k=k, layers=2, antennas=2, modulation=[mod, mod, 0, 0], group_size=2, subcarriers=4,
                     symbols=2, llr_scale=24, llr_clip=clip, bit_order=n % 2)
        prior_job(sc, plain, 2 + n, 8 + 4 * mod, 'gauss', prior_sigma(0.5 + 0.2 * n))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def prior_plans(sc, k):
    clip = llr_clip_max(sc)
    top = top_modulation(sc)
    plans = [dict(plan, modulation=[top if mod == 3 else mod for mod in plan['modulation']]) for plan in MIXED_PLANS]
    return [pcfg(prior_en=int(n != 2), k=min(k, kmax_of(sc)), llr_scale=16 + 19 * n, llr_clip=clip - n % 3,
                 noise_exp=noise_exp_of(plan['modulation'][:plan['layers']]), **plan)
            for n, plan in enumerate(plans)]


# jobs overlapped as in mixed_jobs, each with its priors after its samples
def overlapped_prior_jobs(sc, cfgs, first_slot, snrs, kinds):
    held = None
    sc.commit(cfgs[0])
    for n, (cfg, snr_db) in enumerate(zip(cfgs, snrs)):
        slot = (first_slot + n) % 256
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(snr_db, cfg['noise_exp']))
        if n + 1 < len(cfgs):
            sc.commit(cfgs[n + 1])
        else:
            # the read waits for the last channel, as the commits do for the others
            sc.read(m.REG_JOB_INFO)
        if held:
            send_res(sc, held[0], held[1], priors=held[2])
        kind, value = kinds[n % len(kinds)]
        held = (slot, prior_res(sc, cfg, channels, snr_db, kind, value), bool(cfg['prior_en']))
    send_res(sc, held[0], held[1], priors=held[2])


MIXED_KINDS = (('gauss', 3.9), ('gauss', 2.0), ('sent', 40), ('random', 0), ('opposite', 20), ('zero', 0))


def case_prior_mixed(sc):
    require_prior(sc)
    sc.start()
    overlapped_prior_jobs(sc, prior_plans(sc, 16), 100, MIXED_SNR, MIXED_KINDS)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_prior_k1(sc):
    require_prior(sc)
    sc.start()
    overlapped_prior_jobs(sc, prior_plans(sc, 1), 250, MIXED_SNR, MIXED_KINDS)
    sc.check(irq_enable=m.IRQ_JOB_DONE)
    cfg = pcfg(k=2, modulation=[2, 1, 0, 1], group_size=2, subcarriers=4, symbols=1, llr_scale=16)
    prior_job(sc, cfg, 7, 20, 'gauss', prior_sigma(0.9))
    sc.check()


# PRIOR_EN alternates from job to job, with many vectors in flight at each change
def case_prior_alternate(sc):
    require_prior(sc)
    sc.start()
    top = top_modulation(sc)
    cfgs = [pcfg(prior_en=(n + 1) % 2, k=16, modulation=[top, 1, 2, 0][n % 4:] + [1] * (n % 4), group_size=4,
                 subcarriers=8, symbols=3, llr_scale=16 + 11 * n, llr_clip=llr_clip_max(sc), bit_order=n % 2,
                 noise_exp=noise_exp_of([top]))
            for n in range(8)]
    overlapped_prior_jobs(sc, cfgs, 40, [22] * 8, (('gauss', 3.9), ('gauss', 2.0)))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# long prior jobs for the rate tests, in which either stream can be the slower one
def case_prior_rates(sc):
    require_prior(sc)
    sc.start()
    cfg = pcfg(k=8, modulation=[2] * 4, group_size=6, subcarriers=24, symbols=4, llr_scale=32)
    prior_job(sc, cfg, 1, 22, 'gauss', prior_sigma(0.9))
    plain = pcfg(prior_en=0, k=8, modulation=[1] * 4, group_size=6, subcarriers=12, symbols=2)
    prior_job(sc, plain, 2, 20)
    cfg = pcfg(k=16, layers=2, antennas=4, modulation=[3, 1, 0, 0], group_size=3, subcarriers=12, symbols=4,
               llr_scale=20, bit_order=1)
    prior_job(sc, cfg, 3, 26, 'gauss', prior_sigma(0.5))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# prior framing. Each error is followed by a clean prior job checked bit for bit.

def frame_cfg(**fields):
    plan = dict(k=8, modulation=[1, 2, 0, 1], group_size=2, subcarriers=4, symbols=2, llr_scale=24)
    plan.update(fields)
    return pcfg(**plan)


# The job takes the set committed for the job with the error, so that no commit waits for the
# error's trailing beats, which are dropped only once this job is open.
def clean_prior_job(sc, slot):
    prior_job(sc, frame_cfg(), slot, 20, 'gauss', prior_sigma(0.9), commit=False)


def framed_job(sc, cfg, slot):
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, slot, channels, noise_field(20))
    return channels, prior_res(sc, cfg, channels, 20, 'gauss', prior_sigma(0.9))


# PRIOR_FRAME is read after the drain, in which JOB_DONE is set, and cleared after the check
def prior_check(sc):
    sc.check(irq_enable=m.IRQ_PRIOR_FRAME | m.IRQ_JOB_DONE)
    sc.write(m.REG_IRQ_STATUS, m.IRQ_BITS)


# tlast on the fourth prior beat of an 8-RE job: its later REs have zero priors and take no beat
def case_prior_frame_tlast_early(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    _, res = framed_job(sc, cfg, 1)
    send_res(sc, 1, res, samples=False, count=4, tlast_at=3)
    send_res(sc, 1, res, priors=False)
    clean_prior_job(sc, 2)
    prior_check(sc)
    # the same on the first beat, and on the beat before the last
    _, res = framed_job(sc, cfg, 3)
    send_res(sc, 3, res, samples=False, count=1, tlast_at=0)
    send_res(sc, 3, res, priors=False)
    _, res = framed_job(sc, cfg, 4)
    send_res(sc, 4, res, samples=False, count=7, tlast_at=6)
    send_res(sc, 4, res, priors=False)
    clean_prior_job(sc, 5)
    prior_check(sc)


# the job ends without tlast on s_prior, and the beats up to the next tlast are dropped
def case_prior_frame_no_tlast(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    _, res = framed_job(sc, cfg, 1)
    send_res(sc, 1, res, priors=False)
    send_res(sc, 1, res, samples=False, tlast_at=-1)
    extra = prior_res(sc, cfg, sc.job_channels(cfg), 20, 'random')
    send_res(sc, 1, extra, samples=False, count=3, tlast_at=2)
    clean_prior_job(sc, 2)
    prior_check(sc)
    # a beat of the next slot ends the drop
    _, res = framed_job(sc, cfg, 3)
    send_res(sc, 3, res, priors=False)
    send_res(sc, 3, res, samples=False, tlast_at=-1)
    send_res(sc, 3, extra, samples=False, count=2, tlast_at=-1)
    clean_prior_job(sc, 4)
    prior_check(sc)


# The job ends by its count with no tlast on either stream. Its later beats come after PRIOR_FRAME is
# cleared and must be dropped up to their tlast without setting it again, which the slot rule would do.
def case_prior_frame_count(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    _, res = framed_job(sc, cfg, 1)
    send_res(sc, 1, res, tlast_at=-1)
    prior_check(sc)
    extra = prior_res(sc, cfg, sc.job_channels(cfg), 20, 'random')
    send_res(sc, 1, extra, samples=False, count=2, tlast_at=1)
    clean_prior_job(sc, 2)
    sc.run.barrier('the status of the drop')
    if sc.run.block.irq_status & m.IRQ_PRIOR_FRAME:
        raise m.ScenarioError('prior_frame_count: the model sets PRIOR_FRAME for the dropped beats')
    prior_check(sc)


# beats of an older slot ahead of the job's own are dropped
def case_prior_frame_old_slot(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    _, res = framed_job(sc, cfg, 9)
    stale = prior_res(sc, cfg, sc.job_channels(cfg), 20, 'random')
    send_res(sc, 8, stale, samples=False, count=3, tlast_at=2)
    send_res(sc, 200, stale, samples=False, count=1, tlast_at=-1)
    send_res(sc, 9, res)
    clean_prior_job(sc, 10)
    prior_check(sc)


# a beat of the next slot while a prior job is open cuts that job's priors and waits
def case_prior_frame_new_slot(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, first, noise_field(20))
    sc.send_chan(cfg, 2, second, noise_field(20))
    res = prior_res(sc, cfg, first, 20, 'gauss', prior_sigma(0.9))
    later = prior_res(sc, cfg, second, 20, 'gauss', prior_sigma(0.9))
    send_res(sc, 1, res, samples=False, count=3, tlast_at=-1)
    send_res(sc, 2, later, samples=False)
    send_res(sc, 1, res, priors=False)
    send_res(sc, 2, later, priors=False)
    clean_prior_job(sc, 3)
    prior_check(sc)


# s_samp framing errors in prior jobs: an early tlast, a job ended by the count without tlast, and
# a slot change that closes the job with a pad RE
def case_prior_frame_samp(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    _, res = framed_job(sc, cfg, 1)
    send_res(sc, 1, res, samples=False)
    send_res(sc, 1, res, priors=False, count=5, tlast_at=4)
    clean_prior_job(sc, 2)
    prior_check(sc)
    _, res = framed_job(sc, cfg, 3)
    send_res(sc, 3, res, samples=False)
    send_res(sc, 3, res, priors=False, tlast_at=-1)
    clean_prior_job(sc, 4)
    prior_check(sc)
    sc.commit(cfg)
    first = sc.job_channels(cfg)
    second = sc.job_channels(cfg)
    sc.send_chan(cfg, 5, first, noise_field(20))
    sc.send_chan(cfg, 6, second, noise_field(20))
    res = prior_res(sc, cfg, first, 20, 'gauss', prior_sigma(0.9))
    later = prior_res(sc, cfg, second, 20, 'gauss', prior_sigma(0.9))
    send_res(sc, 5, res, count=5)
    send_res(sc, 6, later)
    clean_prior_job(sc, 7)
    prior_check(sc)


# samples of slot 2 skip the bank of slot 1, whose priors are then older than the open job's
def case_prior_frame_skip(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg()
    sc.commit(cfg)
    skipped = sc.job_channels(cfg)
    kept = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, skipped, noise_field(20))
    sc.send_chan(cfg, 2, kept, noise_field(20))
    send_res(sc, 1, prior_res(sc, cfg, skipped, 20, 'random'), samples=False)
    send_res(sc, 2, prior_res(sc, cfg, kept, 20, 'gauss', prior_sigma(0.9)))
    clean_prior_job(sc, 3)
    prior_check(sc)


# finding 31: reset after 100 of the 336 prior beats of a job, the source sending the rest after
# it, and jobs of the same length after that
def case_prior_reset(sc):
    require_prior(sc)
    sc.start()
    cfg = frame_cfg(k=4, group_size=12, subcarriers=12, symbols=28)
    small = frame_cfg()
    sc.commit(small)
    for slot in (1, 2):
        clean_prior_job(sc, slot)
    sc.check()
    sc.commit(cfg)
    start = listed_beats(sc)
    running = sc.job_channels(cfg)
    sc.send_chan(cfg, 3, running, noise_field(20))
    res = prior_res(sc, cfg, running, 20, 'gauss', prior_sigma(0.9))
    send_res(sc, 3, res)
    reset_in_traffic(sc, start, prior=100)

    sc.write(m.REG_CTRL, 1)
    read_after_reset(sc)
    sc.commit(cfg)
    send_res(sc, 3, res, start=120, samples=False)
    for slot in (4, 5):
        prior_job(sc, cfg, slot, 20, 'gauss', prior_sigma(0.9), commit=False)
    prior_check(sc)


# finding 32: a job whose first s_chan beat is taken in the cycle after the commit that changes
# LLR_SCALE takes the new prior weight
def case_prior_commit_scale(sc):
    require_prior(sc)
    sc.start()
    # s_chan_tready rises only after the first accepted commit
    prior_job(sc, frame_cfg(llr_scale=100), 0, 16, 'gauss', prior_sigma(0.9))
    noise = noise_field(16)
    for n, scale in enumerate((16, 200, 1, 255, 7)):
        cfg = frame_cfg(llr_scale=scale, bit_order=n % 2)
        sc.set_cfg(cfg)
        sc.run.do(('drain',))
        channels = sc.job_channels(cfg)
        h = sc.h_ints(channels[0])
        re, im = h[0][0]
        last = int(len(channels) == 1)
        beat = ('chan', (re & 0xFFFF) | (im & 0xFFFF) << 16, noise | last << 16 | (1 + n) << 17, 0)
        sc.aligned(('write', m.REG_CTRL, 3, 0xF), beat, access_first=True, lag=1)
        chan_tail(sc, h, noise, 1 + n, last, 1)
        for g in range(1, len(channels)):
            sc.chan_group(sc.h_ints(channels[g]), noise, 1 + n, int(g == len(channels) - 1))
        send_res(sc, 1 + n, prior_res(sc, cfg, channels, 16, 'gauss', prior_sigma(0.9)))
        sc.check()


# PRIOR_EN refused with LLR_SCALE 0, alone and with other reasons, in the prior build
def case_prior_commit(sc):
    require_prior(sc)
    sc.start()
    sc.read(m.REG_BUILD1)
    sc.write(m.REG_IRQ_ENABLE, 0xFFFFFFFF)
    sc.read(m.REG_IRQ_ENABLE)
    sc.write(m.REG_CFG3, 0xFFFFFFFF)
    sc.read(m.REG_CFG3)
    good = frame_cfg()
    sc.commit(good)
    for fields in (dict(llr_scale=0), dict(llr_scale=0, k=0), dict(llr_scale=0, llr_clip=0, layers=5),
                   dict(llr_scale=0, prior_en=0), dict(llr_scale=1)):
        sc.commit(frame_cfg(**fields))
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
        sc.read(m.REG_CFG3)
    sc.write(m.REG_IRQ_STATUS, m.IRQ_BITS)
    prior_job(sc, frame_cfg(llr_scale=1), 1, 20, 'gauss', prior_sigma(0.9), commit=False)
    sc.commit(frame_cfg(llr_scale=0))
    sc.read(m.REG_COMMIT_ERR)
    prior_job(sc, frame_cfg(llr_scale=0, prior_en=0), 2, 20)
    sc.check()


# PRIOR_EN refused in a build without the option, where CFG3 bit 12, IRQ_ENABLE bit 7 and
# BUILD1 still read as in the specification
def case_prior_refused(sc):
    if sc.run.block.build.get('prior_input', 0):
        raise m.ScenarioError('prior_refused is a case of a build without PRIOR_INPUT')
    sc.start()
    sc.read(m.REG_BUILD1)
    sc.write(m.REG_IRQ_ENABLE, 0xFFFFFFFF)
    sc.read(m.REG_IRQ_ENABLE)
    sc.write(m.REG_IRQ_ENABLE, 0)
    good = cfg_of(k=16, modulation=[2, 1, 0, 3], subcarriers=4, symbols=2, write_cfg3=True)
    sc.commit(good)
    for fields in (dict(prior_en=1), dict(prior_en=1, llr_scale=0), dict(prior_en=1, k=0, group_size=13),
                   dict(prior_en=1, noise_exp=2)):
        sc.commit(cfg_of(subcarriers=4, symbols=2, write_cfg3=True, **fields))
        sc.read(m.REG_COMMIT_ERR)
        sc.read(m.REG_STATUS)
        sc.read(m.REG_CFG3)
    sc.job(good, slot=1, snr_db=24, commit=False)
    sc.check(irq_enable=m.IRQ_JOB_DONE | m.IRQ_COMMIT_ERR)
    sc.job(cfg_of(k=8, layers=2, antennas=2, modulation=[1, 3, 0, 0], subcarriers=4, symbols=1, write_cfg3=True),
           slot=2, snr_db=24)
    sc.check()


def case_prior_basic(sc):
    require_prior(sc)
    sc.start()
    top = top_modulation(sc)
    clip = llr_clip_max(sc)
    prior_job(sc, pcfg(k=min(16, kmax_of(sc)), modulation=[top, 2, 1, 0], group_size=3, subcarriers=6,
                       llr_clip=clip, llr_scale=16, noise_exp=noise_exp_of([top])), 1, 24, 'gauss', prior_sigma(0.9))
    prior_job(sc, pcfg(prior_en=0, k=min(8, kmax_of(sc)), modulation=[1] * 4, subcarriers=4, llr_clip=clip), 2, 20)
    prior_job(sc, pcfg(k=min(32, kmax_of(sc)), layers=2, antennas=4, modulation=[1, 0, 0, 0], subcarriers=4,
                       symbols=2, llr_clip=clip, llr_scale=64, bit_order=1), 3, 14, 'sent', clip)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# register accesses in traffic with prior jobs, checked by the testbench's register checker
def case_prior_apb_traffic(sc):
    require_prior(sc)
    sc.annotate = True
    sc.start()
    plans = (dict(k=16, modulation=[2] * 4, group_size=3, subcarriers=6, symbols=3),
             dict(prior_en=0, k=4, layers=2, antennas=4, modulation=[0, 1, 0, 0], group_size=2, subcarriers=4,
                  symbols=4, bit_order=1),
             dict(k=8, layers=3, antennas=6, modulation=[1, 3, 2, 0], group_size=4, subcarriers=8, symbols=2),
             dict(k=32, layers=1, antennas=2, modulation=[3, 0, 0, 0], group_size=5, subcarriers=10, symbols=2))
    cfgs = [pcfg(**dict(dict(llr_scale=16 + 9 * n), **plan)) for n, plan in enumerate(plans)]
    sc.write(m.REG_IRQ_ENABLE, m.IRQ_JOB_DONE | m.IRQ_PRIOR_FRAME)
    overlapped_prior_jobs(sc, cfgs, 60, (24, 20, 22, 26), (('gauss', 3.9), ('gauss', 2.0)))

    # ENABLE cleared and set again while samples and priors stream
    cfg = pcfg(k=8, modulation=[1, 2, 1, 0], group_size=4, subcarriers=8, symbols=4, llr_scale=30)
    sc.pcommit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 64, channels, noise_field(22))
    res = prior_res(sc, cfg, channels, 22, 'gauss', prior_sigma(0.9))
    send_res(sc, 64, res, count=12)
    sc.pwrite(m.REG_CTRL, 0)
    for _ in range(4):
        sc.vread(m.REG_STATUS)
    sc.pwrite(m.REG_CTRL, 1)
    send_res(sc, 64, res, start=12)
    apb_final_reads(sc)


def prior_throughput_cfg(sc, layers=4, symbols=8):
    require_prior(sc)
    mod = top_modulation(sc) if layers == 8 else 3
    return pcfg(k=16, layers=layers, antennas=8, modulation=[mod] * layers, group_size=12, subcarriers=96,
                symbols=symbols, llr_scale=16, llr_clip=llr_clip_max(sc), noise_exp=noise_exp_of([mod]))


def case_prior_throughput(sc):
    cfg = prior_throughput_cfg(sc)
    sc.start()
    prior_job(sc, cfg, 1, 30, 'gauss', prior_sigma(0.9))
    sc.check()


def case_prior_latency_late_channel(sc):
    require_prior(sc)
    sc.start()
    first = prior_throughput_cfg(sc, symbols=1)
    first.update(subcarriers=4, group_size=4)
    second = prior_throughput_cfg(sc, symbols=1)
    sc.commit(first)
    running = sc.job_channels(first)
    sc.send_chan(first, 1, running, noise_field(30))
    sc.commit(second)
    later = sc.job_channels(second)
    sc.send_chan(second, 2, later, noise_field(30))
    send_res(sc, 1, prior_res(sc, first, running, 30, 'gauss', prior_sigma(0.9)))
    send_res(sc, 2, prior_res(sc, second, later, 30, 'gauss', prior_sigma(0.9)))
    sc.check()


def case_prior_l8_throughput(sc):
    require_layers_max(sc, 8)
    cfg = prior_throughput_cfg(sc, layers=8)
    sc.start()
    prior_job(sc, cfg, 1, 32 + 6 * int(cfg['noise_exp'] != 0), 'gauss', prior_sigma(0.9))
    sc.check()


# Prior jobs of the throughput cases (120 subcarriers x 2 symbols) whose s_samp and s_prior beats
# start at a phase that the testbench sets with +samp_delay and +prior_delay. The drain lets
# the channels through the QR unit, so the first bank is READY and the first sample and its
# priors are listed together and taken when offered. The third job's channel is listed behind
# the first job's beats and waits for its bank, which is READY before the second job ends.
def prior_phase_jobs(sc, layers, jobs):
    cfg = prior_throughput_cfg(sc, layers=layers, symbols=2)
    cfg.update(subcarriers=120)
    snr_db = 30 if layers == 4 else 32 + 6 * int(cfg['noise_exp'] != 0)
    sc.start()
    sc.commit(cfg)
    sent = []
    for slot in range(1, jobs + 1):
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(snr_db, cfg['noise_exp']))
        sent.append((slot, prior_res(sc, cfg, channels, snr_db, 'gauss', prior_sigma(0.9))))
        if slot == min(jobs, 2):
            sc.run.do(('drain',))
        if slot >= 2:
            send_res(sc, *sent[slot - 2])
    send_res(sc, *sent[-1])
    sc.check()


def case_prior_phase(sc):
    prior_phase_jobs(sc, 4, 1)


def case_prior_phase_three_jobs(sc):
    prior_phase_jobs(sc, 4, 3)


def case_prior_l8_phase(sc):
    require_layers_max(sc, 8)
    prior_phase_jobs(sc, 8, 1)


def case_prior_l8_random(sc):
    require_layers_max(sc, 8)
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    for n, mod in enumerate(top_modulations(sc)):
        cfg = dict(l8_cfg([mod] * 8, k=16, group_size=3, subcarriers=6, symbols=2, bit_order=n % 2, llr_clip=clip,
                          llr_scale=16 + 20 * n), prior_en=1, write_cfg3=True)
        prior_job(sc, cfg, 1 + n, SNR_8X8[mod] - 4, 'gauss', prior_sigma(0.5 + 0.4 * (n % 2)))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


def case_prior_l8_mixed(sc):
    require_layers_max(sc, 8)
    require_prior(sc)
    sc.start()
    clip = llr_clip_max(sc)
    top = top_modulation(sc)
    plans = ((8, 8, [top, 0, 1, 2, 3, 2, 1, 0]), (5, 6, [1, 2, 0, top, 1]), (3, 4, [2, top, 1]),
             (6, 8, [0, 0, 1, 1, 2, 2]), (1, 1, [top]))
    cfgs = []
    for n, (layers, antennas, modulation) in enumerate(plans):
        base = l8_cfg(modulation, antennas=antennas, k=16, group_size=2, subcarriers=4, symbols=2, bit_order=n % 2,
                      llr_clip=clip - n % 2, llr_scale=20 + 13 * n)
        cfgs.append(dict(base, prior_en=int(n != 3), write_cfg3=True))
    overlapped_prior_jobs(sc, cfgs, 70, [l8_snr(cfg) - 2 for cfg in cfgs], MIXED_KINDS)
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# Prior jobs closed early on s_chan by the last-group flag. The REs of the unwritten groups take their
# prior beats and are detected without priors, so each job is run again without priors on the same
# samples, channel and early close, and their beats must be the same in both jobs.

# codes on every slot, none zero, of both signs, about a third at the ends of the range or at the clip
def nonzero_codes(sc, cfg, count):
    low, high = code_limits(sc)
    clip = cfg['llr_clip']
    strong = (low, high, low + 1, -clip, clip)
    codes = []
    for _ in range(count):
        if sc.rng.random() < 0.35:
            codes.append(strong[int(sc.rng.integers(len(strong)))])
        else:
            codes.append(int(sc.rng.integers(1, high + 1)) * (1 if sc.rng.random() < 0.5 else -1))
    return codes


def nonzero_res(sc, cfg, channels, snr_db):
    res = []
    for r in range(cfg['subcarriers'] * cfg['symbols']):
        group = (r % cfg['subcarriers']) // cfg['group_size']
        x, bits = sent_symbols(sc, cfg)
        res.append((received(sc, channels[group], x, cfg, snr_db), nonzero_codes(sc, cfg, len(bits)), bits))
    return res


def early_closed_chan(sc, cfg, slot, channels, written, snr_db):
    sc.commit(cfg)
    sc.send_chan(cfg, slot, channels, noise_field(snr_db, cfg['noise_exp']), groups=written,
                 last_flag_at=written - 1)


def unwritten_res(cfg, written, count=None):
    total = cfg['subcarriers'] * cfg['symbols'] if count is None else count
    return [r for r in range(total) if (r % cfg['subcarriers']) // cfg['group_size'] >= written]


# the beats of the unwritten groups against the twin without priors, which follows the job, and the LLR
# rule of the zero entry. A job ended by a slot change has count REs and then its pad RE.
def compare_twins(sc, name, cfg, first, res, unwritten, count=None):
    sc.run.barrier('the comparison with the job without priors')
    out = sc.run.block.out
    twin = next(n for n in range(first, len(out)) if out[n]['job_id'] != out[first]['job_id'])
    clip = cfg['llr_clip']
    count = len(res) if count is None else count
    if not unwritten or len(unwritten) == count:
        raise m.ScenarioError('%s: the job needs REs in written and in unwritten groups' % name)
    if count < len(res) and not (out[first + count]['pad'] and out[first + count] == dict(
            out[twin + count], job_id=out[first + count]['job_id'])):
        raise m.ScenarioError('%s: the pad RE differs from the one of the job without priors' % name)
    for r in unwritten:
        with_prior, without = out[first + r], out[twin + r]
        for key in ('llr', 'hard', 'ped_sat', 'clipped', 'clip_count', 'pad', 'last'):
            if with_prior[key] != without[key]:
                raise m.ScenarioError('%s: RE %d of an unwritten group differs from the job without priors in %s'
                                      % (name, r, key))
        for slot, bit in enumerate(res[r][2]):
            if bit is None:
                continue
            sign = -1 if with_prior['hard'][slot] else 1
            if with_prior['llr'][slot] not in (0, sign * clip):
                raise m.ScenarioError('%s: RE %d slot %d of an unwritten group has the LLR %d'
                                      % (name, r, slot, with_prior['llr'][slot]))
    return sum(out[first + r]['llr'] != out[twin + r]['llr'] for r in range(count) if r not in unwritten)


def zero_entry_plans(sc):
    top = top_modulation(sc)
    clip = llr_clip_max(sc)
    plans = [(dict(k=min(16, kmax_of(sc)), modulation=[top, 2, 1, 0], group_size=2, subcarriers=8, symbols=2,
                   llr_scale=16, llr_clip=clip, noise_exp=noise_exp_of([top])), 1),
             (dict(k=8, layers=2, antennas=4, modulation=[1, top, 0, 0], group_size=3, subcarriers=9, symbols=2,
                   llr_scale=40, llr_clip=clip // 2, bit_order=1, noise_exp=noise_exp_of([top])), 2),
             (dict(k=8, layers=2, antennas=2, modulation=[0, 0, 0, 0], group_size=2, subcarriers=6, symbols=2,
                   llr_scale=100, llr_clip=clip - 1), 1)]
    if sc.width == 8:
        plans += [(dict(k=16, layers=8, antennas=8, modulation=[top, 0, 1, 2, 3, 2, 1, 0], group_size=2, subcarriers=6,
                        symbols=2, llr_scale=24, llr_clip=clip, noise_exp=noise_exp_of([top])), 1),
                  (dict(k=16, layers=5, antennas=6, modulation=[1, 2, 0, top, 1], group_size=1, subcarriers=4,
                        symbols=2, llr_scale=60, llr_clip=clip - 3, bit_order=1, noise_exp=noise_exp_of([top])), 2)]
    return [(pcfg(**fields), written) for fields, written in plans]


def zero_entry_snr(cfg):
    mods = cfg['modulation'][:cfg['layers']]
    return l8_snr(cfg) if cfg['layers'] > 4 else PRIOR_SNR[max(mods)]


def case_prior_zero_entry(sc):
    require_prior(sc)
    sc.start()
    for n, (cfg, written) in enumerate(zero_entry_plans(sc)):
        slot = 1 + 2 * n
        snr_db = zero_entry_snr(cfg)
        channels = sc.job_channels(cfg)
        early_closed_chan(sc, cfg, slot, channels, written, snr_db)
        res = nonzero_res(sc, cfg, channels, snr_db)
        first = len(sc.run.block.out)
        send_res(sc, slot, res)
        sc.run.barrier('the prior job')
        if sc.run.block.prior_stage is not None or sc.run.block.irq_status & m.IRQ_PRIOR_FRAME:
            raise m.ScenarioError('prior_zero_entry: job %d leaves a prior beat or a framing error' % n)

        plain = dict(cfg, prior_en=0)
        early_closed_chan(sc, plain, slot + 1, channels, written, snr_db)
        send_res(sc, slot + 1, res, priors=False)
        unwritten = unwritten_res(cfg, written)
        moved = compare_twins(sc, 'prior_zero_entry', cfg, first, res, unwritten)
        print('prior_zero_entry job %d: %d REs of unwritten groups as without priors, %d of %d others moved by priors'
              % (n, len(unwritten), moved, len(res) - len(unwritten)))
        prior_check(sc)


# A prior job after an early close, with the channel of its twin without priors. The REs sent, the prior
# beats sent and the RE whose prior beat carries tlast (-1 for none) set its framing.
def framed_twins(sc, cfg, slot, written, samp_count, prior_count, prior_tlast):
    snr_db = PRIOR_SNR[max(cfg['modulation'][:cfg['layers']])]
    channels = sc.job_channels(cfg)
    early_closed_chan(sc, cfg, slot, channels, written, snr_db)
    res = nonzero_res(sc, cfg, channels, snr_db)
    first = len(sc.run.block.out)
    send_res(sc, slot, res, samples=False, count=prior_count, tlast_at=prior_tlast)
    send_res(sc, slot, res, count=samp_count, priors=False)
    early_closed_chan(sc, dict(cfg, prior_en=0), slot + 1, channels, written, snr_db)
    return res, first, snr_db


def zero_entry_check(sc, name, cfg, written, first, res, count=None):
    unwritten = unwritten_res(cfg, written, count)
    moved = compare_twins(sc, name, cfg, first, res, unwritten, count)
    print('%s: %d REs of unwritten groups as without priors, %d others moved by priors' % (name, len(unwritten), moved))


def case_prior_q1024_zero_entry(sc):
    require_prior(sc)
    if not sc.run.block.build['qam1024']:
        raise m.ScenarioError('prior_q1024_zero_entry is a case of the build with QAM1024')
    sc.start()
    clip = llr_clip_max(sc)
    sigma = prior_sigma(0.9)

    # tlast on the prior beat of an unwritten group's RE cuts the priors of the written groups after it
    cfg = pcfg(k=16, modulation=[Q, 2, Q, 1], group_size=2, subcarriers=6, symbols=2, llr_scale=16, llr_clip=clip,
               noise_exp=noise_exp_of([Q]))
    res, first, snr_db = framed_twins(sc, cfg, 1, 1, 12, 4, 3)
    send_res(sc, 2, res, priors=False)
    zero_entry_check(sc, 'prior_q1024_zero_entry cut', cfg, 1, first, res)
    if not sc.run.block.irq_status & m.IRQ_PRIOR_FRAME:
        raise m.ScenarioError('prior_q1024_zero_entry: the cut sets no PRIOR_FRAME')
    prior_job(sc, cfg, 3, snr_db, 'gauss', sigma)
    prior_check(sc)

    # the last RE, in an unwritten group, without a beat that carries tlast, and the drop after it
    cfg = pcfg(k=8, layers=2, antennas=4, modulation=[Q, Q, 0, 0], group_size=3, subcarriers=9, symbols=1,
               llr_scale=48, llr_clip=clip - 7, bit_order=1, noise_exp=noise_exp_of([Q]))
    res, first, snr_db = framed_twins(sc, cfg, 4, 1, 9, 9, -1)
    send_res(sc, 5, res, priors=False)
    zero_entry_check(sc, 'prior_q1024_zero_entry unended', cfg, 1, first, res)
    if sc.run.block.prior_drop != 4:
        raise m.ScenarioError('prior_q1024_zero_entry: the job ends without the drop of its later beats')
    # the dropped beats wait in the stage until the next prior job opens, so they follow its commit
    sc.commit(cfg)
    stale = nonzero_res(sc, cfg, sc.job_channels(cfg), snr_db)
    send_res(sc, 4, stale, samples=False, count=2, tlast_at=1)
    prior_job(sc, cfg, 6, snr_db, 'gauss', sigma, commit=False)
    prior_check(sc)

    # a slot change after REs of unwritten groups ends the job with a pad RE, and its later beats are dropped
    cfg = pcfg(k=16, layers=3, antennas=6, modulation=[1, Q, 3, 0], group_size=2, subcarriers=8, symbols=2,
               llr_scale=90, llr_clip=clip, noise_exp=noise_exp_of([Q]))
    res, first, snr_db = framed_twins(sc, cfg, 7, 2, 7, 7, -1)
    send_res(sc, 8, res, count=7, priors=False)
    if sc.run.block.prior_drop != 7 or not sc.run.block.out[first + 7]['pad']:
        raise m.ScenarioError('prior_q1024_zero_entry: the slot change leaves no pad RE and drop')
    sc.commit(cfg)
    send_res(sc, 7, res, start=7, samples=False)
    prior_job(sc, cfg, 9, snr_db, 'gauss', sigma, commit=False)
    zero_entry_check(sc, 'prior_q1024_zero_entry pad', cfg, 2, first, res, 7)
    prior_check(sc)


# issue rate below K=16

def rate_job(sc, k):
    sc.start()
    cfg = cfg_of(layers=2, antennas=4, modulation=[1] * 4, k=k, group_size=12, subcarriers=120, symbols=2)
    sc.job(cfg, slot=1, snr_db=20)
    sc.check()


def case_rate_k1(sc):
    rate_job(sc, 1)


def case_rate_k2(sc):
    rate_job(sc, 2)


def case_rate_k4(sc):
    rate_job(sc, 4)


def case_rate_k6(sc):
    rate_job(sc, 6)


def case_rate_k8(sc):
    rate_job(sc, 8)


def case_rate_k10(sc):
    rate_job(sc, 10)


def case_rate_k12(sc):
    rate_job(sc, 12)


def case_rate_k14(sc):
    rate_job(sc, 14)


# The job of rate_k2 with priors. The drain lets its channel through the QR unit, so the bank is
# READY when the first sample and its priors are listed, and paced streams keep their phase.
def case_prior_rate_k2(sc):
    require_prior(sc)
    cfg = pcfg(layers=2, antennas=4, modulation=[1] * 4, k=2, group_size=12, subcarriers=120, symbols=2,
               llr_scale=16, llr_clip=llr_clip_max(sc))
    sc.start()
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20))
    sc.run.do(('drain',))
    send_res(sc, 1, prior_res(sc, cfg, channels, 20, 'gauss', prior_sigma(0.9)))
    sc.check()


# one 768-RE job of 8 layers at K=8 with its bank READY, long enough that a gap every 128
# vectors stands above the window's resolution
def case_l8_rate_k8(sc):
    require_layers_max(sc, 8)
    sc.start()
    cfg = l8_cfg([top_modulation(sc)] * 8, k=8, group_size=12, subcarriers=96, symbols=8)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(l8_snr(cfg), cfg['noise_exp']))
    sc.run.do(('drain',))
    sc.send_samp(cfg, 1, channels, l8_snr(cfg))
    sc.check()


# one 480-RE 2x4 16-QAM job at K=2 with its bank READY
def case_l8_rate_k2(sc):
    require_layers_max(sc, 8)
    sc.start()
    cfg = l8_cfg([1, 1], antennas=4, k=2, group_size=12, subcarriers=120, symbols=4, llr_scale=16)
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(20, cfg['noise_exp']))
    sc.run.do(('drain',))
    sc.send_samp(cfg, 1, channels, 20)
    sc.check()


def case_prior_l8_rate_k8(sc):
    require_layers_max(sc, 8)
    cfg = prior_throughput_cfg(sc, layers=8)
    cfg.update(k=8)
    snr_db = 32 + 6 * int(cfg['noise_exp'] != 0)
    sc.start()
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(snr_db, cfg['noise_exp']))
    sc.run.do(('drain',))
    send_res(sc, 1, prior_res(sc, cfg, channels, snr_db, 'gauss', prior_sigma(0.9)))
    sc.check()


# 4x8 64-QAM at K=16, alone and behind a 4-RE job while its channel is in the QR unit

def qam64_cfg(**fields):
    plan = dict(k=16, modulation=[2] * 4, group_size=12, subcarriers=240, symbols=4)
    plan.update(fields)
    return cfg_of(**plan)


def case_latency_qam64(sc):
    sc.start()
    sc.job(qam64_cfg(), slot=1, snr_db=24)
    sc.check()


def case_latency_qam64_late_channel(sc):
    late_channel_jobs(sc, qam64_cfg(group_size=4, subcarriers=4, symbols=1), qam64_cfg(), 24,
                      noise_field(24))


# a 240-RE job at another K ahead of one at K=16, both channels sent ahead of the samples

def k_change_jobs(sc, k):
    sc.start()
    cfgs = (qam64_cfg(k=k, symbols=1), qam64_cfg(symbols=1))
    jobs = []
    for slot, cfg in enumerate(cfgs, start=1):
        sc.commit(cfg)
        jobs.append(sc.job_channels(cfg))
        sc.send_chan(cfg, slot, jobs[-1], noise_field(24))
    for slot, (cfg, channels) in enumerate(zip(cfgs, jobs), start=1):
        sc.send_samp(cfg, slot, channels, 24)
    sc.check()


def case_latency_k12_to_k16(sc):
    k_change_jobs(sc, 12)


def case_latency_k32_to_k16(sc):
    k_change_jobs(sc, 32)


# prior jobs of 4 REs, 1 RE and 96 REs, all three channels sent ahead of the samples
def case_prior_latency_one_re_job(sc):
    require_prior(sc)
    sc.start()
    cfgs = [prior_throughput_cfg(sc, symbols=1) for _ in range(3)]
    cfgs[0].update(subcarriers=4, group_size=4)
    cfgs[1].update(subcarriers=1, group_size=1)
    jobs = []
    for slot, cfg in enumerate(cfgs, start=1):
        sc.commit(cfg)
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(30))
        jobs.append((slot, cfg, channels))
    for slot, cfg, channels in jobs:
        send_res(sc, slot, prior_res(sc, cfg, channels, 30, 'gauss', prior_sigma(0.9)))
    sc.check()


# A 1-RE prior job whose bank is READY, then a 96-RE prior job. The commit of the second job
# ends the drain, so its channel and the samples and priors of both jobs are offered from the
# same cycle, and its channel is still arriving when its first sample is offered.
def case_prior_one_re_late_channel(sc):
    require_prior(sc)
    sc.start()
    single = prior_throughput_cfg(sc, symbols=1)
    single.update(subcarriers=1)
    later = prior_throughput_cfg(sc, symbols=1)
    noise = noise_field(30, single['noise_exp'])
    sc.commit(single)
    first = sc.job_channels(single)
    sc.send_chan(single, 1, first, noise)
    sc.run.do(('drain',))
    sc.commit(later)
    second = sc.job_channels(later)
    sc.send_chan(later, 2, second, noise)
    send_res(sc, 1, prior_res(sc, single, first, 30, 'gauss', prior_sigma(0.9)))
    send_res(sc, 2, prior_res(sc, later, second, 30, 'gauss', prior_sigma(0.9)))
    sc.check()


# K=16 prior jobs of 1 to 8 layers, four of them of one RE. Each job's commit waits only for the
# channel before it, so a job's channel enters as the job two places ahead ends and its samples
# queue behind those of the job ahead. A job behind a 1-RE job thus meets its channel still
# arriving.
def case_prior_l8_one_re_random(sc):
    require_layers_max(sc, 8)
    require_prior(sc)
    sc.start()
    mods = top_modulations(sc)
    for n in range(8):
        layers = int(sc.rng.integers(1, 9))
        modulation = [int(mod) for mod in sc.rng.choice(mods, layers)]
        subcarriers = 1 if n in (1, 3, 4, 6) else int(sc.rng.integers(6, 97))
        cfg = pcfg(k=16, layers=layers, antennas=8, modulation=modulation, group_size=12, subcarriers=subcarriers,
                   symbols=1, llr_scale=16, llr_clip=llr_clip_max(sc), bit_order=n % 2,
                   noise_exp=noise_exp_of(modulation))
        snr_db = l8_snr(cfg)
        if n == 0:
            sc.commit(cfg)
        else:
            sc.pcommit(cfg)
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, 1 + n, channels, noise_field(snr_db, cfg['noise_exp']))
        send_res(sc, 1 + n, prior_res(sc, cfg, channels, snr_db, 'gauss', prior_sigma(0.9)))
    sc.check(irq_enable=m.IRQ_JOB_DONE)


# one 960-RE job of 4x8 256-QAM at K=16 with its bank READY, with and without priors
def long_prior_job(sc, prior_en):
    cfg = prior_throughput_cfg(sc, symbols=4)
    cfg.update(subcarriers=240, prior_en=prior_en)
    sc.start()
    sc.commit(cfg)
    channels = sc.job_channels(cfg)
    sc.send_chan(cfg, 1, channels, noise_field(30, cfg['noise_exp']))
    sc.run.do(('drain',))
    send_res(sc, 1, prior_res(sc, cfg, channels, 30, 'gauss', prior_sigma(0.9)), priors=bool(prior_en))
    sc.check()


def case_prior_long_job(sc):
    long_prior_job(sc, 1)


def case_prior_long_job_without_priors(sc):
    long_prior_job(sc, 0)


# a 1-RE prior job at K=32, then a 96-RE prior job at K=16, both banks READY
def case_prior_one_re_k32_to_k16(sc):
    require_prior(sc)
    single = prior_throughput_cfg(sc, symbols=1)
    single.update(subcarriers=1, k=32)
    jobs = []
    sc.start()
    for slot, cfg in enumerate((single, prior_throughput_cfg(sc, symbols=1)), start=1):
        sc.commit(cfg)
        channels = sc.job_channels(cfg)
        sc.send_chan(cfg, slot, channels, noise_field(30, cfg['noise_exp']))
        jobs.append((slot, cfg, channels))
    sc.run.do(('drain',))
    for slot, cfg, channels in jobs:
        send_res(sc, slot, prior_res(sc, cfg, channels, 30, 'gauss', prior_sigma(0.9)))
    sc.check()


# Prior jobs of 4x8 256-QAM at K=16 in groups of 12, one symbol each. The channels of the settled
# jobs pass the QR unit before any sample is listed. The late jobs are committed after the drain,
# so their channels are sent from the cycle in which the first sample is offered.
def late_cfg(sc, subcarriers, prior_en=1):
    cfg = prior_throughput_cfg(sc, symbols=1)
    cfg.update(subcarriers=subcarriers, prior_en=prior_en)
    return cfg


def behind_settled(sc, settled, late):
    sc.start()
    channels = []
    for n, cfg in enumerate(settled + late):
        if n == len(settled):
            sc.run.do(('drain',))
        sc.commit(cfg)
        channels.append(sc.job_channels(cfg))
        sc.send_chan(cfg, n + 1, channels[-1], noise_field(30, cfg['noise_exp']))
    return [(n + 1, cfg, prior_res(sc, cfg, job, 30, 'gauss', prior_sigma(0.9)))
            for n, (cfg, job) in enumerate(zip(settled + late, channels))]


def send_jobs(sc, jobs):
    for slot, cfg, res in jobs:
        send_res(sc, slot, res, priors=bool(cfg['prior_en']))


def late_behind(sc, sizes, late_sizes=(96,)):
    require_prior(sc)
    send_jobs(sc, behind_settled(sc, [late_cfg(sc, size) for size in sizes],
                                 [late_cfg(sc, size) for size in late_sizes]))
    sc.check()


def case_prior_two_one_re_late_channel(sc):
    late_behind(sc, (1, 1))


def case_prior_five_one_re_late_channel(sc):
    late_behind(sc, (5, 1))


def case_prior_two_re_late_channel(sc):
    late_behind(sc, (2,))


def case_prior_three_re_late_channel(sc):
    late_behind(sc, (3,))


def case_prior_two_three_re_late_channel(sc):
    late_behind(sc, (2, 3))


# the 1-RE job's channel is also sent after the drain, and the 96-RE job's waits for the bank of
# the 5-RE job
def case_prior_late_one_re_late_channel(sc):
    late_behind(sc, (5,), (1, 96))


# one job of the pair without priors, which takes no s_prior beat
def case_prior_one_re_without_priors_late_channel(sc):
    require_prior(sc)
    send_jobs(sc, behind_settled(sc, [late_cfg(sc, 1, prior_en=0)], [late_cfg(sc, 96)]))
    sc.check()


def case_prior_one_re_late_channel_without_priors(sc):
    require_prior(sc)
    send_jobs(sc, behind_settled(sc, [late_cfg(sc, 1)], [late_cfg(sc, 96, prior_en=0)]))
    sc.check()


# the 1-RE job ends by count, its sample without tlast and its s_prior beat with it
def case_prior_one_re_no_tlast_late_channel(sc):
    require_prior(sc)
    jobs = behind_settled(sc, [late_cfg(sc, 1)], [late_cfg(sc, 96)])
    y, codes, _ = jobs[0][2][0]
    sc.run.do(('samp', y, 1, 0))
    sc.run.do(('prior', codes, 1, 1))
    send_jobs(sc, jobs[1:])
    sc.check()


# the last sample of the 5-RE job is sent twice, and the second copy is dropped by its slot number
def case_prior_stale_sample_late_channel(sc):
    require_prior(sc)
    jobs = behind_settled(sc, [late_cfg(sc, 5), late_cfg(sc, 1)], [late_cfg(sc, 96)])
    send_jobs(sc, jobs[:1])
    sc.run.do(('samp', jobs[0][2][-1][0], 1, 1))
    send_jobs(sc, jobs[1:])
    sc.check()


# The first job ends after the REs taken, by tlast on both streams or by the slot number of the
# job behind it. Only the job behind such a job may have a sample taken early.
def cut_job_behind(sc, sizes, taken, tlast):
    require_prior(sc)
    jobs = behind_settled(sc, [late_cfg(sc, size) for size in sizes], [late_cfg(sc, 96)])
    send_res(sc, 1, jobs[0][2], count=taken, tlast_at=taken - 1 if tlast else -1)
    send_jobs(sc, jobs[1:])
    sc.check()


def case_prior_tlast_early_late_channel(sc):
    cut_job_behind(sc, (5,), 2, True)


def case_prior_tlast_early_one_re_late_channel(sc):
    cut_job_behind(sc, (5, 1), 2, True)


def case_prior_slot_change_late_channel(sc):
    cut_job_behind(sc, (5,), 2, False)


def case_prior_slot_change_one_re_late_channel(sc):
    cut_job_behind(sc, (5, 1), 2, False)


def case_prior_two_re_tlast_early_one_re_late_channel(sc):
    cut_job_behind(sc, (2, 1), 1, True)


def case_prior_two_re_slot_change_one_re_late_channel(sc):
    cut_job_behind(sc, (2, 1), 1, False)


CASES = {name[5:]: func for name, func in sorted(globals().items()) if name.startswith('case_')}


# files

def write_case(name, folder, seed):
    sc = Scenario(name, seed)
    CASES[name](sc)
    sc.run.barrier('end')
    build = sc.run.block.build
    slots = m.out_bits(build['qam1024'], build['layers_max'])
    digits = ((slots * build['llr_w'] + slots) if build['soft'] else slots + 3) // 4
    # qam1024 and layers_max are named only where they are set, so the files of other builds stay
    # as they were
    shown = [(key, value) for key, value in build.items()
             if (key not in ('qam1024', 'prior_input') or value) and (key != 'layers_max' or value != 4)]
    prior_digits = (slots * build['llr_w'] + 3) // 4
    stim = ['# %s seed %d build %s' % (name, seed, ' '.join('%s=%d' % kv for kv in shown))]
    if sc.annotate:
        for job in sc.run.block.jobs:
            stim.append('J %(phase)d %(number)d %(chan_first)d %(chan_last)d %(samp_first)d '
                        '%(samp_last)d %(job_id)d %(slot)d %(armed)d' % job)
        for entry in sc.run.block.job_stats:
            stim.append('T %d %d %d %d' % entry)
    for index, (event, result) in enumerate(sc.run.log):
        kind = event[0]
        if kind == 'chan':
            stim.append('C %08x %07x %d' % event[1:4])
        elif kind == 'samp':
            stim.append('S %064x %02x %d' % (m.samp_data(event[1]), event[2], event[3]))
        elif kind == 'prior':
            data = event[1] if isinstance(event[1], int) else m.prior_data(event[1], build['llr_w'])
            stim.append('B %0*x %02x %d' % (prior_digits, data, event[2], event[3]))
        elif kind == 'write':
            stim.append('W %03x %08x %x %d' % (event[1], event[2], event[3], result))
        elif kind == 'read':
            stim.append('R %03x %08x %d' % (event[1], result[0], result[1]))
        elif kind == 'irq':
            stim.append('Q %d' % result)
        elif kind == 'drain':
            stim.append('D %d %d' % (result[0], 500 + 40 * result[1]))
        elif kind == 'reset':
            stim.append('X')
        elif kind == 'cut':
            # the s_prior count is left out where it is zero, so the files of other builds stay
            stim.append('Y %d %d %d %d' % event[1:5] + (' %d' % event[5] if event[5:] and event[5] else ''))
        elif kind == 'pwrite':
            stim.append('P %03x %08x %x %d' % (event[1], event[2], event[3], result))
        elif kind == 'vread':
            stim.append('V %03x' % event[1])
        elif kind in ('aligned', 'aligned_next', 'reset_access'):
            head = {'aligned': 'A', 'aligned_next': 'N'}.get(kind) or 'Z %d %d' % event[1:3]
            access = event[3:] if kind == 'reset_access' else event[1:]
            if access[0] == 'write':
                stim.append('%s 1 %03x %08x %x %d' % (head, access[1], access[2], access[3],
                                                      result or 0))
            elif result is None:
                stim.append('%s 0 %03x 00000000 0 0' % (head, access[1]))
            else:
                stim.append('%s 0 %03x %08x 0 %d' % (head, access[1], result[0], result[1]))
        elif kind == 'pause':
            stim.append('E %d 1' % event[1])
        elif kind == 'at_end':
            if event[2] == 'write':
                stim.append('L %d 1 %03x %08x %x %d' % (event[1], event[3], event[4], event[5], result))
            else:
                stim.append('L %d 0 %03x %08x 0 %d' % (event[1], event[3], result[0], result[1]))
        elif kind == 'release':
            stim.append('F %d %d' % event[1:3])
        elif kind == 'edge':
            stim.append('G %d %d %d' % event[1:4])
        elif kind == 'cut_access':
            access = event[9:]
            head = 'U %d %d %d %d %d %d %d %d' % event[1:9]
            result = result[1]
            if access[0] == 'write':
                stim.append('%s 1 %03x %08x %x %d' % (head, access[1], access[2], access[3],
                                                      result or 0))
            elif result is None:
                stim.append('%s 0 %03x 00000000 0 0' % (head, access[1]))
            else:
                stim.append('%s 0 %03x %08x 0 %d' % (head, access[1], result[0], result[1]))
        if index in sc.notes:
            stim.append(sc.notes[index])
    exp = []
    for beat in sc.run.block.out:
        data, user = m.pack_out(beat, build)
        exp.append('O %0*x %04x %d' % (digits, data, user, beat['last']))
    # a reset in traffic ends a phase, whose beats may be cut short
    for event, result in reversed(sc.run.log):
        if event[0] == 'cut':
            exp.insert(result, 'X')
        elif event[0] == 'cut_access':
            exp.insert(result[0], 'X')
    (folder / (name + '.stim')).write_text('\n'.join(stim) + '\n')
    (folder / (name + '.exp')).write_text('\n'.join(exp) + '\n')
    return len(sc.run.block.out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('folder')
    parser.add_argument('--case', action='append', help='case name, all cases when absent')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--list', action='store_true')
    args = parser.parse_args()
    if args.list:
        print('\n'.join(CASES))
        return 0
    folder = Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    names = args.case or list(CASES)
    for name in names:
        if name not in CASES:
            print('unknown case %s' % name, file=sys.stderr)
            return 1
    index = []
    for name in names:
        count = write_case(name, folder, args.seed * 1000003 + zlib.crc32(name.encode()))
        index.append('%s %d' % (name, count))
        print('%-28s %5d beats' % (name, count))
    (folder / 'cases.txt').write_text('\n'.join(index) + '\n')
    return 0


if __name__ == '__main__':
    sys.exit(main())
