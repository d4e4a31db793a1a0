#!/usr/bin/env python3
"""Stimulus and expected entries for the QR unit testbench.

Writes into the test folder:
  qr_stim.hex    per group a header line (bank group noise noise_exp layers
                 antennas mod0 to mod7 prior_en prior_rm prior_rf) and
                 8 x LAYERS_MAX beat lines (Q << 16 | I)
  qr_expect.hex  per group one line: bank group entry, the entry packed as
                 grp_entry_t, which has room for 8 steps in every build
  qr_cases.txt   the name of every group, in order
Expected values come from the reference model. The prior weight and PED unit of
a prior job's group are computed here from the specification and compared with
the model's wherever the model gives them. A NumPy check then rebuilds the
normalized augmented matrix from the model's Q and R, and floating-point checks
compare the noise scale with the noise variance it stands for and the prior
weight with 16 / LLR_SCALE natural units.
"""

import argparse
import itertools
import math
import pathlib
import random
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import anp_model as model  # noqa: E402

NUM_ANT = 8
NUM_LAYERS = 4
NUM_LAYERS_MAX = 8
GROUP_W = 10
BOUND = 2.0 ** -9
MOD_QAM1024 = 4
PED_UNIT_MAX = 15


# entry packing, most significant field first as in grp_entry_t, steps and
# off-diagonals past the build's size are zero
PERM_W = 3
WM_W = 12
PD_W = 5
NUM_OFFDIAG_MAX = NUM_LAYERS_MAX * (NUM_LAYERS_MAX - 1) // 2


def pack_entry(entry):
    value = 0
    width = 0

    def put(field, bits):
        nonlocal value, width
        value = (value << bits) | (field & ((1 << bits) - 1))
        width += bits

    def padded(values, count, zero):
        values = list(values)
        return values + [zero] * (count - len(values))

    put(entry.get("prior_wm", 0), WM_W)
    put(entry.get("ped_down", 0), PD_W)
    qh = padded(entry["qh"], NUM_LAYERS_MAX, [(0, 0)] * NUM_ANT)
    for k in reversed(range(NUM_LAYERS_MAX)):
        for a in reversed(range(NUM_ANT)):
            re, im = qh[k][a]
            put(im, 16)
            put(re, 16)
    for diag in reversed(padded(entry["r_diag"], NUM_LAYERS_MAX, 0)):
        put(diag, 16)
    for re, im in reversed(padded(entry["r_off"], NUM_OFFDIAG_MAX, (0, 0))):
        put(im, 16)
        put(re, 16)
    for perm in reversed(padded(entry["perm"], NUM_LAYERS_MAX, 0)):
        put(perm, PERM_W)
    for beta in reversed(padded(entry["beta"], NUM_LAYERS_MAX, 0)):
        put(beta, 30)
    for rho in reversed(padded(entry["rho"], NUM_LAYERS_MAX, 0)):
        put(rho, 30)
    put(entry["ns_mant"], 16)
    put(entry["ns_exp"], 6)
    put(entry["exponent"], 5)
    put(entry.get("ped_unit", 0), 4)
    return value, width


# channel makers, h[a][l] = (re, im)

def clip16(x):
    return max(-32768, min(32767, int(x)))


def random_channel(rng, amplitude):
    return [[(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
             for _ in range(NUM_LAYERS)] for _ in range(NUM_ANT)]


def gauss_channel(rng, sigma, column_scale=None):
    scale = column_scale or [1] * NUM_LAYERS
    return [[(clip16(rng.gauss(0, sigma) * scale[l]), clip16(rng.gauss(0, sigma) * scale[l]))
             for l in range(NUM_LAYERS)] for _ in range(NUM_ANT)]


def zero_channel():
    return [[(0, 0)] * NUM_LAYERS for _ in range(NUM_ANT)]


def random_noise(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return 0xFFFF
    if pick < 0.4:
        return rng.randint(1, 16)
    return rng.randint(1, 0xFFFF)


def random_mods(rng):
    return [rng.randint(0, 3) for _ in range(NUM_LAYERS)]


class Case:
    def __init__(self, name, h, noise, layers, antennas, mods, bank, noise_exp=0, qam1024=0,
                 llr_scale=0):
        self.name = name
        self.h = h
        self.noise = noise
        wide = {"layers_max": NUM_LAYERS} if NUM_LAYERS > 4 else {}
        self.cfg = model.make_cfg(layers=layers, antennas=antennas, modulation=mods,
                                  noise_exp=noise_exp, qam1024=qam1024,
                                  llr_scale=llr_scale or 16, **wide)
        self.bank = bank
        self.group = 0
        self.prior = int(llr_scale != 0)
        self.llr_scale = llr_scale
        self.rm = prior_rm(llr_scale) if self.prior else 0
        self.rf = llr_scale.bit_length() if self.prior else 0
        self.entry = model.qr_group(h, noise, self.cfg)
        self.model_prior = None
        if self.prior:
            self.entry = prior_entry(self.entry, noise, self.cfg, llr_scale)
            prior_cfg = dict(self.cfg, prior_en=1)
            self.model_prior = model.qr_group(h, noise, prior_cfg)


# prior weight and ped unit of a prior job's group

def prior_rm(llr_scale):
    f = llr_scale.bit_length()
    return ((1 << (f + 8)) + llr_scale) // (2 * llr_scale)


def prior_entry(entry, noise, cfg, llr_scale):
    f = llr_scale.bit_length()
    floor = max(noise, 1)
    x = floor * prior_rm(llr_scale)
    g = entry["exponent"]
    noise_exp = cfg["noise_exp"] if cfg.get("qam1024") else 0
    coarse = 1 if cfg["layers"] > 4 else 0
    k = 2 * g - noise_exp - coarse - f - 10
    p = min(15, max(-16, 3 - x.bit_length() - k))
    h = k + p + 5
    weight = x << h if h >= 0 else rnd(x, -h)
    y, s = model.rsqrt(floor)
    result = dict(entry)
    result.update(ns_mant=min(0xFFFF, (y * y) >> 16),
                  ns_exp=max(0, 41 + 2 * g - 2 * s - noise_exp + p - coarse),
                  ped_unit=max(p, 0), ped_down=max(-p, 0), prior_wm=min(4095, weight),
                  prior_unit=p, prior_saturation=saturation_kind(x, h))
    return result


# how the weight reaches 4095: shifted left, shifted right past 8191 before rounding, or
# rounded up from 4095.5 to 4096
def saturation_kind(x, h):
    if h >= 0:
        return "left" if x << h > 4095 else None
    if x >> (-h - 1) > 8191:
        return "right"
    return "rounded" if rnd(x, -h) > 4095 else None


PRIOR_FIELDS = ("ns_mant", "ns_exp", "ped_unit", "ped_down", "prior_wm")


def model_prior_mismatch(case):
    """Fields where the model's prior rule, if it has one, differs from the one here.

    The model gives the signed unit p as ped_unit and its positive part as ped_up.
    """
    model_entry = case.model_prior
    if model_entry is None or "prior_wm" not in model_entry:
        return None
    got = {field: model_entry.get(field, 0) for field in PRIOR_FIELDS}
    if "ped_up" in model_entry:
        got["ped_unit"] = model_entry["ped_up"]
    return [field for field in PRIOR_FIELDS if got[field] != case.entry[field]]


def saturated(entry):
    lim18 = (1 << 17) - 1
    for rows in (entry["a_norm"], entry["a_final"]):
        for row in rows:
            for re, im in row:
                if max(abs(re), abs(im)) >= lim18:
                    return True
    for q in entry["q_full"]:
        for re, im in q:
            if re in (32767, -32768) or im in (32767, -32768):
                return True
    for re, im in entry["r_off"]:
        if re in (32767, -32768) or im in (32767, -32768):
            return True
    return any(d >= 32767 for d in entry["r_diag"])


# case sets

def set_random(rng):
    cases = []
    for layers in range(1, NUM_LAYERS + 1):
        for antennas in range(layers, NUM_ANT + 1):
            for rep in range(2):
                amp = rng.choice((32767, 16384, 3000, 300, 40))
                cases.append((f"random n{layers} m{antennas} amp{amp}",
                              random_channel(rng, amp), random_noise(rng), layers, antennas,
                              random_mods(rng)))
    for layers in range(1, NUM_LAYERS + 1):
        for code in range(4 ** layers):
            mods = [(code >> (2 * l)) & 3 for l in range(layers)]
            mods += [rng.randint(0, 3) for _ in range(NUM_LAYERS - layers)]
            antennas = rng.randint(layers, NUM_ANT)
            sigma = rng.choice((8000, 2000, 200))
            cases.append((f"mix n{layers} m{antennas} mods{mods[:layers]}",
                          gauss_channel(rng, sigma), random_noise(rng), layers, antennas, mods))
    return cases


def set_corner(rng):
    cases = []

    # sorted columns
    for order in range(4):
        scale = [1.0, 0.25, 1 / 16, 1 / 64]
        rng.shuffle(scale)
        for noise in (0, 40, 0xFFFF):
            cases.append((f"sorted {scale} noise {noise}", gauss_channel(rng, 6000, scale), noise,
                          4, 8, random_mods(rng)))
    for layers in (2, 3):
        scale = [1.0, 1 / 256, 1 / 16, 1 / 4]
        cases.append((f"sorted n{layers}", gauss_channel(rng, 9000, scale), 3, layers, 6,
                      random_mods(rng)))

    # rank deficient
    for noise in (0, 2, 500):
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            h[a][2] = h[a][0]
        cases.append((f"equal columns 0 2 noise {noise}", h, noise, 4, 8, [1, 2, 1, 0]))
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            h[a][1] = (0, 0)
        cases.append((f"zero column 1 noise {noise}", h, noise, 4, 8, random_mods(rng)))
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            re, im = h[a][3]
            h[a][1] = (clip16(-im), clip16(re))
        cases.append((f"column 1 = j column 3 noise {noise}", h, noise, 4, 7, [2, 2, 2, 2]))
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            h[a][0] = h[a][1] = h[a][2]
        cases.append((f"three equal columns noise {noise}", h, noise, 3, 5, [0, 0, 0, 3]))
    h = gauss_channel(rng, 5000)
    for a in range(NUM_ANT):
        h[a][0] = (0, 0)
        h[a][3] = (0, 0)
    cases.append(("two zero columns", h, 0, 4, 8, [3, 3, 3, 3]))

    # zero channel and noise extremes
    for noise in (0, 1, 1000, 0xFFFF):
        cases.append((f"zero channel noise {noise}", zero_channel(), noise, 4, 8, random_mods(rng)))
        cases.append((f"zero channel n1 noise {noise}", zero_channel(), noise, 1, 1, [3, 0, 0, 0]))
    for noise in (0, 1, 2, 0xFFFE, 0xFFFF):
        for layers in (1, 4):
            cases.append((f"noise {noise} n{layers}", gauss_channel(rng, 4000), noise, layers, 8,
                          random_mods(rng)))

    # full scale and tiny channels, the saturation and rounding ends of g
    patterns = (
        lambda a, l: (32767, -32768),
        lambda a, l: (-32768, -32768),
        lambda a, l: (32767 if (a + l) % 2 else -32768, 32767),
        lambda a, l: (-32768 if a == l else 0, 0),
        lambda a, l: (0, -32768 if a == l else 0),
        lambda a, l: (0, 32767 if a == l else 0),
    )
    for index, pattern in enumerate(patterns):
        h = [[pattern(a, l) for l in range(NUM_LAYERS)] for a in range(NUM_ANT)]
        for mods in ([0, 0, 0, 0], [3, 2, 1, 0]):
            cases.append((f"full scale {index} mods {mods}", h, 0xFFFF, 4, 8, mods))
            cases.append((f"full scale {index} n2 mods {mods}", h, 0, 2, 8, mods))
    # A24 = 510 has T = 1, so P underestimates the norm by almost 4 and R(0,0) nears 2^15
    for count in (16, 15, 12):
        h = zero_channel()
        for index in range(count):
            a = index % 8
            re, im = h[a][0]
            h[a][0] = (26, im) if index < 8 else (re, 26)
        for layers, noise in ((1, 0), (3, 1), (4, 0)):
            cases.append((f"largest norm {count} n{layers}", h, noise, layers, 8, [3, 0, 1, 2]))
    for amp in (0, 1, 2, 5, 40, 200):
        cases.append((f"tiny amp {amp}", random_channel(rng, amp), rng.choice((0, 1, 7)), 4, 8,
                      random_mods(rng)))
    return cases


def set_banks(rng):
    cases = []
    for index in range(40):
        layers = rng.randint(1, 4)
        antennas = rng.randint(layers, 8)
        cases.append((f"banks {index}", gauss_channel(rng, rng.choice((9000, 1500))),
                      random_noise(rng), layers, antennas, random_mods(rng)))
    return cases


# 1024-qam build, cases carry the noise exponent as a seventh item

def q1024_mods(rng):
    return [MOD_QAM1024 if rng.random() < 0.5 else rng.randint(0, 3) for _ in range(NUM_LAYERS)]


def with_qam1024(rng, mods, layers):
    if MOD_QAM1024 not in mods[:layers]:
        mods[rng.randrange(layers)] = MOD_QAM1024
    return mods


def set_q1024_random(rng):
    cases = []
    for layers in range(1, NUM_LAYERS + 1):
        for antennas in range(layers, NUM_ANT + 1):
            for rep in range(2):
                amp = rng.choice((32767, 16384, 3000, 300, 40))
                cases.append((f"q1024 random n{layers} m{antennas} amp{amp}",
                              random_channel(rng, amp), random_noise(rng), layers, antennas,
                              q1024_mods(rng), rng.randint(0, 15)))

    # every mix with 1024-QAM on a used layer up to three layers, then random mixes of four
    for layers in range(1, NUM_LAYERS):
        for code in range(5 ** layers):
            mods = [(code // 5 ** l) % 5 for l in range(layers)]
            if MOD_QAM1024 not in mods:
                continue
            mods += [rng.randint(0, 4) for _ in range(NUM_LAYERS - layers)]
            antennas = rng.randint(layers, NUM_ANT)
            sigma = rng.choice((8000, 2000, 200))
            cases.append((f"q1024 mix n{layers} m{antennas} mods{mods[:layers]}",
                          gauss_channel(rng, sigma), random_noise(rng), layers, antennas, mods,
                          rng.randint(0, 15)))
    for index in range(64):
        mods = with_qam1024(rng, [rng.randint(0, 4) for _ in range(NUM_LAYERS)], NUM_LAYERS)
        antennas = rng.randint(NUM_LAYERS, NUM_ANT)
        cases.append((f"q1024 mix n4 m{antennas} mods{mods}",
                      gauss_channel(rng, rng.choice((8000, 2000, 200))), random_noise(rng),
                      NUM_LAYERS, antennas, mods, rng.randint(0, 15)))
    return cases


def set_q1024_noise(rng):
    cases = []

    # every noise exponent with zero, tiny, middle and full-scale noise values
    for noise_exp in range(16):
        for noise in (0, 1, 2, 5, 0x155, 0x8000, 0xFFFF, rng.randint(1, 0xFFFF)):
            layers = rng.randint(1, NUM_LAYERS)
            mods = with_qam1024(rng, q1024_mods(rng), layers)
            cases.append((f"q1024 ne{noise_exp} noise {noise}",
                          gauss_channel(rng, rng.choice((12000, 4000, 600))), noise, layers,
                          rng.randint(layers, NUM_ANT), mods, noise_exp))

    # both clamps of the ped unit and the ends of the noise-scale exponent
    full = [[(32767 if (a + l) % 2 else -32768, 32767) for l in range(NUM_LAYERS)]
            for a in range(NUM_ANT)]
    for noise_exp in (0, 1, 8, 14, 15):
        for noise in (1, 3, 0x1000, 0xFFFF):
            cases.append((f"q1024 full scale ne{noise_exp} noise {noise}", full, noise, 4, 8,
                          [MOD_QAM1024, 3, MOD_QAM1024, 0], noise_exp))
            cases.append((f"q1024 tiny channel ne{noise_exp} noise {noise}",
                          random_channel(rng, 2), noise, 2, 8, [MOD_QAM1024, 1, 0, 0], noise_exp))

    # zero channel where the noise rows reach the exponent (see set_q1024_zero)
    for noise_exp, noise in ((0, 0), (0, 1), (0, 0xFFFF), (15, 0), (15, 0xFFFF)):
        cases.append((f"q1024 zero channel ne{noise_exp} noise {noise}", zero_channel(), noise, 4,
                      8, [MOD_QAM1024] * 4, noise_exp))

    # samples at -15 dBFS rms over 4 layers, from 20 to 50 dB SNR
    sigma = math.sqrt(10 ** -1.5 / (2 * NUM_LAYERS)) * 32768
    for snr in (20, 30, 40, 45, 50):
        for noise_exp in (0, 5, 9, 12, 15):
            variance = 10 ** (-1.5 - snr / 10)
            noise = min(0xFFFF, round(variance * 2 ** (20 + noise_exp)))
            cases.append((f"q1024 snr {snr} ne{noise_exp} noise {noise}",
                          gauss_channel(rng, sigma), noise, 4, 8, [MOD_QAM1024] * 4, noise_exp))

    # rank-deficient channels without noise
    for noise_exp in (0, 9):
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            h[a][2] = h[a][0]
        cases.append((f"q1024 equal columns 0 2 ne{noise_exp}", h, 0, 4, 8,
                       [MOD_QAM1024, 2, MOD_QAM1024, 0], noise_exp))
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            h[a][1] = (0, 0)
        cases.append((f"q1024 zero column 1 ne{noise_exp}", h, 0, 4, 8, [MOD_QAM1024] * 4,
                      noise_exp))
    return cases


# a zero channel whose noise rows are below 256 is a weak matrix
def set_q1024_zero(rng):
    cases = []
    for noise_exp in (0, 1, 8, 14, 15):
        for noise in (0, 1, 3, 0x1000, 0xFFFF):
            cases.append((f"q1024 zero channel ne{noise_exp} noise {noise}", zero_channel(),
                          noise, 4, 8, [MOD_QAM1024] * 4, noise_exp))
            cases.append((f"q1024 zero channel n1 ne{noise_exp} noise {noise}", zero_channel(),
                          noise, 1, 1, [MOD_QAM1024, 0, 0, 0], noise_exp))
    return cases


# weak matrices, every used component of A24 in 0 to 255 but not all zero

def scaled(value, mod):
    return rnd(value * model.NORM_CONST[mod], 8)


def weak_limit(mod):
    value = 0
    while scaled(value + 1, mod) <= 255:
        value += 1
    return value


def weak_channel(rng, layers, antennas, mods, least=1, junk=False):
    h = [[(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) if junk else (0, 0)
          for _ in range(NUM_LAYERS)] for _ in range(NUM_ANT)]
    for l in range(layers):
        top = weak_limit(mods[l])
        for a in range(antennas):
            h[a][l] = (rng.randint(least, top), rng.randint(least, top))
    return h


def weak_noise_rows(noise, noise_exp, mods, layers):
    sigma = math.isqrt(noise << (26 - noise_exp))
    return [rnd(sigma * model.NORM_CONST[mods[l]], 16) for l in range(layers)]


def weak_cases(rng, mods_of, noise_of, modulations):
    cases = []
    for layers in range(1, NUM_LAYERS + 1):
        for antennas in range(1, NUM_ANT + 1):
            for rep in range(2):
                mods = mods_of(rng, layers)
                noise, noise_exp = noise_of(rng, mods, layers)
                outside = " full scale outside" if rep else ""
                cases.append((f"weak n{layers} m{antennas} mods{mods[:layers]}{outside}",
                              weak_channel(rng, layers, antennas, mods, junk=rep == 1),
                              noise, layers, antennas, mods, noise_exp))

    # every modulation on every layer count, with zeros among the components
    for mod in range(modulations):
        mods = [mod] * NUM_LAYERS
        top = weak_limit(mod)
        ramp = [[((4 * a + l) % top + 1, (4 * a + l + 5) % top + 1) for l in range(NUM_LAYERS)]
                for a in range(NUM_ANT)]
        noise, noise_exp = noise_of(rng, mods, NUM_LAYERS)
        cases.append((f"weak ramp mod {mod}", ramp, noise, NUM_LAYERS, NUM_ANT, mods, noise_exp))
        for layers in range(1, NUM_LAYERS + 1):
            noise, noise_exp = noise_of(rng, mods, layers)
            cases.append((f"weak sparse n{layers} mod {mod}",
                          weak_channel(rng, layers, NUM_ANT, mods, least=0), noise, layers, NUM_ANT,
                          mods, noise_exp))
    return cases


def default_weak_mods(rng, layers):
    return random_mods(rng)


def q1024_weak_mods(rng, layers):
    return with_qam1024(rng, q1024_mods(rng), layers)


def set_weak(rng):
    cases = weak_cases(rng, default_weak_mods, lambda rng, mods, layers: (0, 0), 4)

    # the smallest component the ports can give is 20, from 256-qam
    for layers, antennas in ((1, 1), (4, 8), (2, 5)):
        for a, l, part in ((0, 0, 0), (antennas - 1, layers - 1, 1)):
            h = zero_channel()
            h[a][l] = (1, 0) if part == 0 else (0, 1)
            cases.append((f"single component n{layers} m{antennas} row {a} column {l} {'IQ'[part]}", h, 0,
                          layers, antennas, [3] * NUM_LAYERS))
    h = zero_channel()
    h[3][2] = (1, 0)
    cases.append(("single component qpsk", h, 0, 4, 8, [0] * NUM_LAYERS))

    # every component 255
    top = weak_limit(3)
    full = [[(top, top)] * NUM_LAYERS for _ in range(NUM_ANT)]
    for layers, antennas in ((4, 8), (1, 1), (2, 8), (3, 4)):
        cases.append((f"all 255 n{layers} m{antennas}", full, 0, layers, antennas, [3] * NUM_LAYERS))

    # one weak column, the others zero
    for l in range(NUM_LAYERS):
        mods = random_mods(rng)
        weak = weak_channel(rng, NUM_LAYERS, NUM_ANT, mods)
        h = zero_channel()
        for a in range(NUM_ANT):
            h[a][l] = weak[a][l]
        cases.append((f"one weak column {l}", h, 0, 4, 8, mods))
    h = zero_channel()
    for a in range(NUM_ANT):
        h[a][0] = (top, top)
    cases.append(("one weak column 0 of 255, n2", h, 0, 2, 8, [3] * NUM_LAYERS))

    # zero in use, full scale outside the used rows and columns
    h = [[(32767, -32768)] * NUM_LAYERS for _ in range(NUM_ANT)]
    for a in range(3):
        for l in range(2):
            h[a][l] = (0, 0)
    cases.append(("zero in use, full scale outside", h, 0, 2, 3, random_mods(rng)))
    h = [row[:] for row in h]
    h[2][1] = (0, top)
    cases.append(("weak in use, full scale outside", h, 0, 2, 3, [3] * NUM_LAYERS))

    # just past weak, 275 or -20 in one component, which gives P = 1 and g = 13 as well
    for value in (top + 1, -1):
        h = weak_channel(rng, NUM_LAYERS, NUM_ANT, [3] * NUM_LAYERS)
        h[5][1] = (value, top)
        cases.append((f"weak but one of {scaled(value, 3)}", h, 0, 4, 8, [3] * NUM_LAYERS))
    return cases


# weak, zero and ordinary groups in every order, some with full-scale values outside the used part
def set_weak_mixed(rng):
    kinds = ("weak", "zero", "ordinary")
    order = [rng.choice(kinds) for _ in range(60)]
    pairs = set(zip(order, order[1:]))
    if len(pairs) != len(kinds) ** 2:
        raise AssertionError(f"weak_mixed misses the orders {set(itertools.product(kinds, kinds)) - pairs}")
    cases = []
    for index, kind in enumerate(order):
        layers = rng.randint(1, NUM_LAYERS)
        antennas = rng.randint(1, NUM_ANT)
        mods = random_mods(rng)
        junk = rng.random() < 0.5
        if kind == "weak":
            h = weak_channel(rng, layers, antennas, mods, least=0, junk=junk)
            h[0][0] = (h[0][0][0], max(1, h[0][0][1]))
            noise = 0
        elif kind == "zero":
            h = weak_channel(rng, layers, antennas, mods, least=0, junk=junk)
            for a in range(antennas):
                for l in range(layers):
                    h[a][l] = (0, 0)
            noise = 0
        else:
            h = gauss_channel(rng, rng.choice((6000, 300)))
            noise = random_noise(rng)
        cases.append((f"{index} {kind} n{layers} m{antennas}", h, noise, layers, antennas, mods))
    return cases


def q1024_weak_noise(rng, mods, layers):
    # noise rows below 256 need NOISE_EXP above 0, and noise 0 gives none
    noise_exp = rng.randint(1, 15)
    noise = rng.choice((1, 2, 3, rng.randint(1, 40)))
    if max(weak_noise_rows(noise, noise_exp, mods, layers)) > 255:
        noise = 0
    return noise, noise_exp


def set_q1024_weak(rng):
    cases = weak_cases(rng, q1024_weak_mods, q1024_weak_noise, 5)

    # noise rows alone, 2 the smallest
    for noise_exp, noise in ((15, 1), (15, 3), (12, 2), (9, 1)):
        mods = [MOD_QAM1024] * NUM_LAYERS
        if max(weak_noise_rows(noise, noise_exp, mods, NUM_LAYERS)) > 255:
            raise AssertionError(f"noise {noise} at NOISE_EXP {noise_exp} is not weak")
        cases.append((f"q1024 noise rows only ne{noise_exp} noise {noise}", zero_channel(), noise,
                      NUM_LAYERS, NUM_ANT, mods, noise_exp))

    # every component 255 with noise rows
    top = weak_limit(MOD_QAM1024)
    full = [[(top, top)] * NUM_LAYERS for _ in range(NUM_ANT)]
    for noise_exp, noise in ((15, 0), (15, 1), (13, 5)):
        cases.append((f"q1024 all 255 ne{noise_exp} noise {noise}", full, noise, NUM_LAYERS, NUM_ANT,
                      [MOD_QAM1024] * NUM_LAYERS, noise_exp))
    return cases


def set_q1024_banks(rng):
    cases = []
    for index in range(40):
        layers = rng.randint(1, NUM_LAYERS)
        antennas = rng.randint(layers, NUM_ANT)
        cases.append((f"q1024 banks {index}", gauss_channel(rng, rng.choice((9000, 1500))),
                      random_noise(rng), layers, antennas, q1024_mods(rng), rng.randint(0, 15)))
    return cases


# 8-layer build, 16 x 8 working matrix

def any_mods(rng, qam1024=False):
    top = MOD_QAM1024 if qam1024 else 3
    return [rng.randint(0, top) for _ in range(NUM_LAYERS)]


def set_l8_random(rng):
    cases = []
    for layers in range(1, NUM_LAYERS + 1):
        for antennas in range(layers, NUM_ANT + 1):
            for rep in range(2):
                amp = rng.choice((32767, 16384, 3000, 300, 40))
                cases.append((f"l8 random n{layers} m{antennas} amp{amp}",
                              random_channel(rng, amp), random_noise(rng), layers, antennas,
                              any_mods(rng)))

    # every modulation on every layer of every layer count
    for layers in range(1, NUM_LAYERS + 1):
        for mod in range(4):
            for shift in range(2):
                mods = [(mod + shift * l) % 4 for l in range(NUM_LAYERS)]
                antennas = rng.randint(layers, NUM_ANT)
                sigma = rng.choice((8000, 2000, 200))
                cases.append((f"l8 mix n{layers} m{antennas} mods{mods[:layers]}",
                              gauss_channel(rng, sigma), random_noise(rng), layers, antennas, mods))
        for rep in range(6):
            mods = any_mods(rng)
            antennas = rng.randint(layers, NUM_ANT)
            cases.append((f"l8 mix n{layers} m{antennas} mods{mods[:layers]}",
                          gauss_channel(rng, rng.choice((8000, 2000, 200))), random_noise(rng),
                          layers, antennas, mods))
    return cases


def set_l8_corner(rng):
    cases = []

    # sorted columns, the pivot order from every end
    scales = [4.0 ** -index for index in range(NUM_LAYERS)]
    for rep in range(4):
        scale = scales[:]
        rng.shuffle(scale)
        for noise in (0, 40, 0xFFFF):
            cases.append((f"l8 sorted {rep} noise {noise}", gauss_channel(rng, 6000, scale), noise,
                          8, 8, any_mods(rng)))
    for layers in (5, 6, 7):
        scale = [1.0, 1 / 256, 1 / 16, 1 / 4, 1 / 64, 1 / 2, 1 / 8, 1 / 32]
        cases.append((f"l8 sorted n{layers}", gauss_channel(rng, 9000, scale), 3, layers, 8,
                      any_mods(rng)))

    # rank deficient, 8 columns over 8 antennas and 5 to 7 columns over fewer
    for noise in (0, 2, 500):
        for layers, antennas in ((8, 8), (6, 6), (5, 8)):
            h = gauss_channel(rng, 7000)
            for a in range(NUM_ANT):
                h[a][4] = h[a][0]
            cases.append((f"l8 equal columns 0 4 n{layers} m{antennas} noise {noise}", h, noise,
                          layers, antennas, any_mods(rng)))
            h = gauss_channel(rng, 7000)
            for a in range(NUM_ANT):
                h[a][layers - 1] = (0, 0)
                h[a][1] = (0, 0)
            cases.append((f"l8 zero columns 1 {layers - 1} n{layers} m{antennas} noise {noise}",
                          h, noise, layers, antennas, any_mods(rng)))
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            re, im = h[a][7]
            h[a][5] = (clip16(-im), clip16(re))
        cases.append((f"l8 column 5 = j column 7 noise {noise}", h, noise, 8, 8, [2] * 8))
        h = gauss_channel(rng, 7000)
        for a in range(NUM_ANT):
            h[a][0] = h[a][3] = h[a][6] = h[a][2]
        cases.append((f"l8 four equal columns noise {noise}", h, noise, 7, 7, any_mods(rng)))
    # more layers than antennas leave the noise rows to fill the rank
    for noise in (0, 100):
        cases.append((f"l8 8 layers over 5 antennas noise {noise}", gauss_channel(rng, 7000),
                      noise, 8, 5, any_mods(rng)))

    # zero channel and noise extremes
    for noise in (0, 1, 1000, 0xFFFF):
        for layers, antennas in ((8, 8), (5, 3), (1, 1)):
            cases.append((f"l8 zero channel n{layers} m{antennas} noise {noise}", zero_channel(),
                          noise, layers, antennas, any_mods(rng)))
    for noise in (0, 1, 2, 0xFFFE, 0xFFFF):
        for layers in (1, 4, 5, 8):
            cases.append((f"l8 noise {noise} n{layers}", gauss_channel(rng, 4000), noise, layers,
                          8, any_mods(rng)))

    # full scale and tiny channels
    patterns = (
        lambda a, l: (32767, -32768),
        lambda a, l: (32767 if (a + l) % 2 else -32768, 32767),
        lambda a, l: (-32768 if a == l else 0, 0),
        lambda a, l: (0, 32767 if a == l else 0),
    )
    for index, pattern in enumerate(patterns):
        h = [[pattern(a, l) for l in range(NUM_LAYERS)] for a in range(NUM_ANT)]
        for mods in ([0] * 8, [3, 2, 1, 0, 3, 2, 1, 0]):
            cases.append((f"l8 full scale {index} mods {mods}", h, 0xFFFF, 8, 8, mods))
            cases.append((f"l8 full scale {index} n6 mods {mods}", h, 0, 6, 8, mods))
    for amp in (0, 1, 2, 5, 40, 200):
        cases.append((f"l8 tiny amp {amp}", random_channel(rng, amp), rng.choice((0, 1, 7)), 8, 8,
                      any_mods(rng)))

    # weak matrices, every used component of A24 in 0 to 255
    for layers in range(1, NUM_LAYERS + 1):
        for antennas in (1, 5, 8):
            for rep in range(2):
                mods = any_mods(rng)
                outside = " full scale outside" if rep else ""
                cases.append((f"l8 weak n{layers} m{antennas}{outside}",
                              weak_channel(rng, layers, antennas, mods, junk=rep == 1), 0, layers,
                              antennas, mods))
    for layers, antennas in ((8, 8), (5, 2)):
        h = zero_channel()
        h[antennas - 1][layers - 1] = (0, 1)
        cases.append((f"l8 single component n{layers} m{antennas}", h, 0, layers, antennas,
                      [3] * 8))
    top = weak_limit(3)
    full = [[(top, top)] * NUM_LAYERS for _ in range(NUM_ANT)]
    for layers, antennas in ((8, 8), (6, 3)):
        cases.append((f"l8 all 255 n{layers} m{antennas}", full, 0, layers, antennas, [3] * 8))
    return cases


def set_l8_banks(rng):
    kinds = ("weak", "zero", "ordinary", "ordinary")
    cases = []
    for index in range(60):
        kind = rng.choice(kinds)
        layers = rng.randint(1, NUM_LAYERS)
        antennas = rng.randint(1, NUM_ANT) if kind != "ordinary" else rng.randint(layers, NUM_ANT)
        mods = any_mods(rng)
        if kind == "weak":
            h = weak_channel(rng, layers, antennas, mods, least=1, junk=rng.random() < 0.5)
            noise = 0
        elif kind == "zero":
            h = zero_channel()
            noise = rng.choice((0, 0, 5))
        else:
            h = gauss_channel(rng, rng.choice((9000, 1500)))
            noise = random_noise(rng)
        cases.append((f"l8 banks {index} {kind} n{layers} m{antennas}", h, noise, layers,
                      antennas, mods))
    return cases


def set_l8_q1024(rng):
    cases = []
    for layers in range(1, NUM_LAYERS + 1):
        for rep in range(8):
            mods = with_qam1024(rng, any_mods(rng, qam1024=True), layers)
            antennas = rng.randint(layers, NUM_ANT)
            cases.append((f"l8 q1024 n{layers} m{antennas} mods{mods[:layers]}",
                          gauss_channel(rng, rng.choice((12000, 4000, 600))), random_noise(rng),
                          layers, antennas, mods, rng.randint(0, 15)))

    # every noise exponent, and both clamps of the ped unit with 4 and 8 layers
    full = [[(32767 if (a + l) % 2 else -32768, 32767) for l in range(NUM_LAYERS)]
            for a in range(NUM_ANT)]
    for noise_exp in range(16):
        for noise in (0, 1, 0x155, 0xFFFF):
            layers = rng.choice((4, 5, 8))
            mods = with_qam1024(rng, any_mods(rng, qam1024=True), layers)
            cases.append((f"l8 q1024 ne{noise_exp} noise {noise} n{layers}",
                          gauss_channel(rng, rng.choice((12000, 600))), noise, layers, 8, mods,
                          noise_exp))
    for noise_exp in (0, 15):
        for noise in (1, 0xFFFF):
            for layers in (4, 8):
                cases.append((f"l8 q1024 full scale ne{noise_exp} noise {noise} n{layers}", full,
                              noise, layers, 8, [MOD_QAM1024, 3] * 4, noise_exp))
                cases.append((f"l8 q1024 tiny ne{noise_exp} noise {noise} n{layers}",
                              random_channel(rng, 2), noise, layers, 8, [MOD_QAM1024] * 8,
                              noise_exp))

    # zero, weak and rank-deficient channels
    for noise_exp, noise in ((0, 0), (15, 1), (15, 0xFFFF)):
        cases.append((f"l8 q1024 zero channel ne{noise_exp} noise {noise}", zero_channel(), noise,
                      8, 8, [MOD_QAM1024] * 8, noise_exp))
    for layers in (3, 6, 8):
        mods = with_qam1024(rng, any_mods(rng, qam1024=True), layers)
        noise, noise_exp = q1024_weak_noise(rng, mods, layers)
        cases.append((f"l8 q1024 weak n{layers}", weak_channel(rng, layers, 8, mods), noise,
                      layers, 8, mods, noise_exp))
    h = gauss_channel(rng, 7000)
    for a in range(NUM_ANT):
        h[a][6] = h[a][1]
    cases.append(("l8 q1024 equal columns 1 6", h, 0, 8, 8, [MOD_QAM1024] * 8, 9))
    return cases


# a-priori input build, cases carry the noise exponent and LLR_SCALE (0 for a job without
# priors) as seventh and eighth items

def random_scale(rng):
    return rng.choice((1, 16, 255, rng.randint(1, 255)))


def prior_mods(rng, qam1024):
    return any_mods(rng, qam1024=qam1024)


def prior_cases(rng, qam1024, share=0.7):
    cases = []
    top_exp = 15 if qam1024 else 0

    # random groups, most of them with priors
    for layers in range(1, NUM_LAYERS + 1):
        for rep in range(6):
            antennas = rng.randint(layers, NUM_ANT)
            scale = random_scale(rng) if rng.random() < share else 0
            h = rng.choice((random_channel(rng, rng.choice((32767, 3000, 300, 40))),
                            gauss_channel(rng, rng.choice((8000, 2000, 200)))))
            cases.append((f"prior random n{layers} m{antennas} F{scale}", h, random_noise(rng),
                          layers, antennas, prior_mods(rng, qam1024), rng.randint(0, top_exp),
                          scale))

    # zero, tiny and huge noise against the extremes of LLR_SCALE
    for noise in (0, 1, 2, 3, 5, 0x155, 0x8000, 0xFFFE, 0xFFFF):
        for scale in (1, 2, 16, 127, 128, 255):
            layers = rng.randint(1, NUM_LAYERS)
            cases.append((f"prior noise {noise} F{scale}",
                          gauss_channel(rng, rng.choice((12000, 2000, 300))), noise, layers,
                          rng.randint(layers, NUM_ANT), prior_mods(rng, qam1024),
                          rng.randint(0, top_exp), scale))

    # every LLR_SCALE once
    for scale in range(1, 256):
        layers = rng.randint(1, NUM_LAYERS)
        cases.append((f"prior F{scale}", gauss_channel(rng, rng.choice((6000, 600))),
                      random_noise(rng), layers, rng.randint(layers, NUM_ANT),
                      prior_mods(rng, qam1024), rng.randint(0, top_exp), scale))

    # both clamps of p: a full-scale channel at the noise floor, and a weak matrix at full noise
    full = [[(32767 if (a + l) % 2 else -32768, 32767) for l in range(NUM_LAYERS)]
            for a in range(NUM_ANT)]
    for noise in (0, 1, 7):
        for scale in (255, 129, 16, 1):
            cases.append((f"prior full scale noise {noise} F{scale}", full, noise, NUM_LAYERS, 8,
                          prior_mods(rng, qam1024), top_exp, scale))
    for noise in (0xFFFF, 0x4000, 0x155):
        for scale in (1, 3, 16, 255):
            mods = [3] * NUM_LAYERS
            cases.append((f"prior weak noise {noise} F{scale}",
                          weak_channel(rng, NUM_LAYERS, NUM_ANT, mods), noise, NUM_LAYERS,
                          NUM_ANT, mods, 0, scale))
            cases.append((f"prior tiny noise {noise} F{scale}", random_channel(rng, 2), noise,
                          NUM_LAYERS, NUM_ANT, prior_mods(rng, qam1024), 0, scale))

    # a 1024-QAM noise row of 1 LSB at the noise floor gives g = 13 and the largest weight
    # and high noise with it shifts X right past 8191 or rounds X >> 11 = 8191 up to 4096
    if qam1024:
        for noise in (1, 2, 0, 0xFFFF, 0xFFF8, 0x3FFF, 43630):
            cases.append((f"prior zero channel q1024 noise {noise}", zero_channel(), noise, 1, 1,
                          [MOD_QAM1024] + [0] * (NUM_LAYERS - 1), 0, 1))

    # zero channel with zero noise, and a noise-free channel
    for scale in (1, 16, 255):
        cases.append((f"prior zero channel noise 0 F{scale}", zero_channel(), 0, NUM_LAYERS,
                      NUM_ANT, prior_mods(rng, qam1024), 0, scale))
        cases.append((f"prior zero channel noise 1 F{scale}", zero_channel(), 1, 1, 1,
                      prior_mods(rng, qam1024), top_exp, scale))
        cases.append((f"prior noise-free F{scale}", gauss_channel(rng, 4000), 0, NUM_LAYERS,
                      NUM_ANT, prior_mods(rng, qam1024), 0, scale))

    # the same groups without priors keep the rule of the build
    for index in range(24):
        layers = rng.randint(1, NUM_LAYERS)
        cases.append((f"no prior {index} n{layers}", gauss_channel(rng, rng.choice((9000, 500))),
                      random_noise(rng), layers, rng.randint(layers, NUM_ANT),
                      prior_mods(rng, qam1024), rng.randint(0, top_exp), 0))
    rng.shuffle(cases)
    return cases


def set_prior(rng):
    return prior_cases(rng, qam1024=False)


def set_prior_q1024(rng):
    cases = prior_cases(rng, qam1024=True)

    # every noise exponent with and without priors
    for noise_exp in range(16):
        for noise in (0, 1, 0x155, 0xFFFF):
            for scale in (0, 1, 255, random_scale(rng)):
                layers = rng.randint(1, NUM_LAYERS)
                mods = with_qam1024(rng, q1024_mods(rng), layers)
                cases.append((f"prior q1024 ne{noise_exp} noise {noise} F{scale}",
                              gauss_channel(rng, rng.choice((12000, 600))), noise, layers,
                              rng.randint(layers, NUM_ANT), mods, noise_exp, scale))
    return cases


def set_prior_l8(rng):
    cases = prior_cases(rng, qam1024=False)

    # c = 1 from 5 layers on, at the clamps and between them
    full = [[(32767 if (a + l) % 2 else -32768, 32767) for l in range(NUM_LAYERS)]
            for a in range(NUM_ANT)]
    for layers in (4, 5, 8):
        for noise in (0, 1, 0x155, 0xFFFF):
            for scale in (1, 16, 255):
                cases.append((f"prior l8 n{layers} noise {noise} F{scale}",
                              gauss_channel(rng, rng.choice((8000, 500))), noise, layers, 8,
                              any_mods(rng), 0, scale))
            cases.append((f"prior l8 full scale n{layers} noise {noise}", full, noise, layers, 8,
                          any_mods(rng), 0, 255))
    return cases


def set_prior_l8_q1024(rng):
    cases = prior_cases(rng, qam1024=True, share=0.8)
    for noise_exp in (0, 7, 15):
        for layers in (4, 5, 8):
            for noise in (0, 1, 0xFFFF):
                mods = with_qam1024(rng, any_mods(rng, qam1024=True), layers)
                cases.append((f"prior l8 q1024 ne{noise_exp} n{layers} noise {noise}",
                              gauss_channel(rng, rng.choice((12000, 600))), noise, layers, 8, mods,
                              noise_exp, random_scale(rng)))
    return cases


def set_prior_banks(rng):
    cases = []
    for index in range(60):
        layers = rng.randint(1, NUM_LAYERS)
        antennas = rng.randint(layers, NUM_ANT)
        scale = random_scale(rng) if rng.random() < 0.5 else 0
        cases.append((f"prior banks {index} F{scale}", gauss_channel(rng, rng.choice((9000, 1500))),
                      random_noise(rng), layers, antennas, random_mods(rng), 0, scale))
    return cases


SETS = {
    "random": set_random,
    "corner": set_corner,
    "banks": set_banks,
    "gaps": set_banks,
    "q1024_random": set_q1024_random,
    "q1024_noise": set_q1024_noise,
    "q1024_zero": set_q1024_zero,
    "q1024_banks": set_q1024_banks,
    "weak": set_weak,
    "weak_mixed": set_weak_mixed,
    "q1024_weak": set_q1024_weak,
    "l8_random": set_l8_random,
    "l8_corner": set_l8_corner,
    "l8_banks": set_l8_banks,
    "l8_q1024": set_l8_q1024,
    "prior": set_prior,
    "prior_q1024": set_prior_q1024,
    "prior_l8": set_prior_l8,
    "prior_l8_q1024": set_prior_l8_q1024,
    "prior_banks": set_prior_banks,
}

# every group of these sets is weak but for the named neighbours, and none may skip the QR check
WEAK_SETS = ("weak", "q1024_weak")
NOT_WEAK = ("zero in use", "weak but one")


def weak_values_missed(cases, modulations):
    seen = {part for case in cases for a in range(case.cfg["antennas"])
            for l in range(case.cfg["layers"]) for part in case.entry["a24"][a][l]}
    wanted = {scaled(value, mod) for mod in range(modulations) for value in range(1, weak_limit(mod) + 1)}
    return sorted(wanted - seen)


def is_weak(case):
    cfg = case.cfg
    used = [case.entry["a24"][i][l] for i in range(num_rows()) for l in range(cfg["layers"])]
    return all(0 <= part <= 255 for value in used for part in value) and any(v != (0, 0) for v in used)

# what a set must reach in the 1024-QAM build: noise exponents, ped units, both clamps
COVERAGE_SETS = ("q1024_noise",)

# what a prior set must reach: every clamp of p, both signs, LLR_SCALE ends, noise ends
PRIOR_COVERAGE_SETS = ("prior", "prior_q1024", "prior_l8", "prior_l8_q1024")


def build(set_name, seed):
    global NUM_LAYERS
    tokens = set_name.split("_")
    NUM_LAYERS = NUM_LAYERS_MAX if "l8" in tokens else 4
    if NUM_LAYERS > 4 and not hasattr(model, "off_index"):
        raise SystemExit(f"{set_name}: the reference model has no 8-layer QR")
    rng = random.Random(seed)
    raw = SETS[set_name](rng)
    cases = []
    group = [rng.randint(0, 900), rng.randint(0, 900)]
    qam1024 = int("q1024" in tokens)
    for index, (name, h, noise, layers, antennas, mods, *rest) in enumerate(raw):
        # alternate banks in runs so that both descriptors are live at once
        bank = (index // rng.choice((1, 1, 2, 3))) % 2 if set_name != "random" else index % 2
        noise_exp = rest[0] if rest else 0
        llr_scale = rest[1] if len(rest) > 1 else 0
        case = Case(name, h, noise, layers, antennas, mods, bank, noise_exp, qam1024, llr_scale)
        case.group = group[bank] % (1 << GROUP_W)
        group[bank] += 1
        cases.append(case)
    return cases


# independent check: Q R against the normalized augmented matrix

def num_rows():
    return NUM_ANT + NUM_LAYERS


def offdiag_index(k, j):
    return k * NUM_LAYERS - k * (k + 1) // 2 + (j - k - 1)


def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def augmented(case, exact_scaling):
    """Normalized augmented matrix in real units, antenna rows then noise rows.

    With exact_scaling the channel is scaled in floating point. Otherwise A24 is
    rounded to integers as the unit does, which is what the bound refers to, since
    for channels of a few LSB that rounding alone is near 2^-9.
    """
    cfg = case.cfg
    g = case.entry["exponent"]
    noise_exp = cfg["noise_exp"]
    a_n = np.zeros((num_rows(), NUM_LAYERS), dtype=complex)
    sigma = math.isqrt(case.noise << (26 - noise_exp))
    for l in range(cfg["layers"]):
        c = model.NORM_CONST[cfg["modulation"][l]]
        for a in range(cfg["antennas"]):
            re, im = case.h[a][l]
            if exact_scaling:
                value = complex(re, im) * c / 256
            else:
                value = complex(rnd(re * c, 8), rnd(im * c, 8))
            a_n[a, l] = value * 2.0 ** (g - 6 - 17)
        noise_row = (math.sqrt(case.noise * 2.0 ** (26 - noise_exp)) * c / 65536 if exact_scaling
                     else rnd(sigma * c, 16))
        a_n[8 + l, l] = noise_row * 2.0 ** (g - 6 - 17)
    return a_n


def accuracy(case, exact_scaling=False):
    entry = case.entry
    layers = case.cfg["layers"]
    a_n = augmented(case, exact_scaling)
    perm = entry["perm"][:layers]
    a_perm = a_n[:, perm]
    q = np.zeros((num_rows(), layers), dtype=complex)
    for k in range(layers):
        for i in range(num_rows()):
            re, im = entry["q_full"][k][i]
            q[i, k] = complex(re, im) * 2.0 ** -14
        for a in range(NUM_ANT):
            if tuple(entry["qh"][k][a]) != tuple(entry["q_full"][k][a]):
                raise AssertionError(f"{case.name}: qh differs from q rows")
    r = np.zeros((layers, layers), dtype=complex)
    for k in range(layers):
        if entry["r_diag"][k] < 0:
            raise AssertionError(f"{case.name}: negative diagonal")
        r[k, k] = entry["r_diag"][k] * 2.0 ** -15
        for j in range(k + 1, layers):
            re, im = entry["r_off"][offdiag_index(k, j)]
            r[k, j] = complex(re, im) * 2.0 ** -15
    largest = max(np.linalg.norm(a_n[:, l]) for l in range(layers))
    if largest == 0:
        return 0.0
    error = np.max(np.abs(a_perm - q @ r))
    return error / largest


# independent check: the noise scale stands for 2^(7 - 2g + NE - p + c) / noise

NOISE_SCALE_BOUND = 2.0 ** -10


def noise_scale_error(case):
    entry = case.entry
    unit = entry.get("ped_unit", 0)
    if case.prior:
        # signed unit, and the noise floor stands in for zero noise
        unit = entry["prior_unit"]
        coarse = 1 if case.cfg["layers"] > 4 else 0
        if not 0 <= entry["ns_exp"] < 64:
            return math.inf
        want = (2.0 ** (7 - 2 * entry["exponent"] + case.cfg["noise_exp"] - unit + coarse)
                / max(case.noise, 1))
        got = entry["ns_mant"] * 2.0 ** -entry["ns_exp"]
        return abs(got / want - 1)
    if case.noise == 0:
        exact = entry["ns_mant"] == 0xFFFF and entry["ns_exp"] == 0 and unit == 0
        return 0.0 if exact else math.inf
    coarse = 1 if case.cfg["layers"] > 4 else 0
    if not 1 - coarse <= entry["ns_exp"] <= 49 - coarse or not 0 <= unit <= PED_UNIT_MAX:
        return math.inf
    want = 2.0 ** (7 - 2 * entry["exponent"] + case.cfg["noise_exp"] - unit + coarse) / case.noise
    got = entry["ns_mant"] * 2.0 ** -entry["ns_exp"]
    return abs(got / want - 1)


# independent check: one prior code is worth 16 / LLR_SCALE natural units, a natural unit being
# 1 / noise scale in ped lsb. Weights below 32 are too coarse to compare.

WEIGHT_BOUND = 2.0 ** -4


def prior_weight_error(case):
    entry = case.entry
    weight = entry["prior_wm"]
    if weight < 32 or weight == 4095:
        return None
    natural = 2.0 ** entry["ns_exp"] / entry["ns_mant"]
    want = 16 * natural / case.llr_scale
    return abs(weight / 32 / want - 1)


def prior_coverage_misses(cases):
    units = {case.entry["prior_unit"] for case in cases if case.prior}
    misses = []
    for unit, what in ((-16, "p clamped at -16"), (15, "p clamped at 15"), (0, "p = 0")):
        if unit not in units:
            misses.append(what)
    if not units & set(range(-15, 0)):
        misses.append("p between -16 and 0")
    if not units & set(range(1, 15)):
        misses.append("p between 0 and 15")
    scales = {case.llr_scale for case in cases if case.prior}
    misses += [f"LLR_SCALE {scale}" for scale in (1, 16, 255) if scale not in scales]
    noises = {case.noise for case in cases if case.prior}
    misses += [f"noise {noise}" for noise in (0, 1, 0xFFFF) if noise not in noises]
    if not any(not case.prior for case in cases):
        misses.append("a group without priors")
    # only the 1024-QAM build reaches both ends of the weight
    weights = {case.entry["prior_wm"] for case in cases if case.prior}
    kinds = {case.entry["prior_saturation"] for case in cases if case.prior}
    if any(case.cfg.get("qam1024") for case in cases):
        misses += [f"prior weight {weight}" for weight in (0, 4095) if weight not in weights]
        misses += [f"prior weight saturated {kind}" for kind in ("left", "right", "rounded")
                   if kind not in kinds]
    return misses


def coverage_misses(cases):
    noise_exps = {case.cfg["noise_exp"] for case in cases}
    units = {case.entry["ped_unit"] for case in cases if case.noise != 0}
    misses = [f"noise exponent {ne}" for ne in range(16) if ne not in noise_exps]
    if 0 not in units:
        misses.append("ped unit clamped at 0")
    if PED_UNIT_MAX not in units:
        misses.append("ped unit clamped at 15")
    if not units & set(range(1, PED_UNIT_MAX)):
        misses.append("ped unit between the clamps")
    if not any(case.noise == 0 for case in cases):
        misses.append("noise 0")
    if not any(case.noise == 0xFFFF for case in cases):
        misses.append("noise 0xFFFF")
    return misses


def check_tables():
    """The RTL seed table equals the model's, and y stays below 2^17 (Y_W).

    y depends on m >> 17 alone, so every value of it is tried.
    """
    text = (ROOT / "rtl" / "qr" / "anp_qr_seed.sv").read_text()
    table = {int(index): int(value)
             for index, value in re.findall(r"6'd(\d+):\s*seed = 16'd(\d+);", text)}
    if table != model.SEED:
        raise AssertionError("rtl/qr/anp_qr_seed.sv differs from the model's SEED")
    largest = 0
    for mm in range(1 << 15, 1 << 17):
        y = model.SEED[mm >> 11]
        for _ in range(2):
            t = (y * y) >> 16
            w = (mm * t) >> 15
            d = max(0, 3 * (1 << 16) - w)
            y = (y * d) >> 17
        largest = max(largest, y)
    if largest >= 1 << 17:
        raise AssertionError(f"rsqrt result {largest} needs more than 17 bits")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--set", choices=sorted(SETS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    check_tables()
    cases = build(args.set, args.seed)

    worst = 0.0
    worst_name = ""
    worst_exact = 0.0
    worst_exact_name = ""
    checked = 0
    failed = []
    worst_scale = 0.0
    worst_scale_name = ""
    for case in cases:
        error = noise_scale_error(case)
        if error > worst_scale:
            worst_scale, worst_scale_name = error, case.name
        if error >= NOISE_SCALE_BOUND:
            failed.append((case.name, f"noise scale off by {error:.3g}"))
        if saturated(case.entry):
            continue
        ratio = accuracy(case)
        exact = accuracy(case, exact_scaling=True)
        checked += 1
        if ratio > worst:
            worst, worst_name = ratio, case.name
        if exact > worst_exact:
            worst_exact, worst_exact_name = exact, case.name
        if ratio >= BOUND:
            failed.append((case.name, f"accuracy bound missed: {ratio * 512:.4f} x 2^-9"))
    if args.set in WEAK_SETS:
        if checked != len(cases):
            failed.append((args.set, f"{len(cases) - checked} groups skipped the QR check"))
        for case in cases:
            if is_weak(case) == case.name.startswith(NOT_WEAK):
                failed.append((case.name, "weak" if is_weak(case) else "not weak"))
        missed = weak_values_missed(cases, 5 if args.set.startswith("q1024") else 4)
        if missed:
            failed.append((args.set, f"components of A24 never driven: {missed}"))
    if args.set == "weak_mixed":
        for case in cases:
            if is_weak(case) != (case.name.split()[1] == "weak"):
                failed.append((case.name, "weak" if is_weak(case) else "not weak"))
    if args.set in COVERAGE_SETS:
        failed += [(args.set, f"not reached: {miss}") for miss in coverage_misses(cases)]
    if args.set in PRIOR_COVERAGE_SETS:
        failed += [(args.set, f"not reached: {miss}") for miss in prior_coverage_misses(cases)]
    worst_weight = 0.0
    worst_weight_name = ""
    model_compared = 0
    for case in cases:
        if not case.prior:
            continue
        error = prior_weight_error(case)
        if error is not None and error > worst_weight:
            worst_weight, worst_weight_name = error, case.name
        if error is not None and error >= WEIGHT_BOUND:
            failed.append((case.name, f"prior weight off by {error:.3g}"))
        mismatch = model_prior_mismatch(case)
        if mismatch is not None:
            model_compared += 1
            if mismatch:
                failed.append((case.name, f"model differs in {', '.join(mismatch)}"))

    with open(out / "qr_stim.hex", "w") as stim, open(out / "qr_expect.hex", "w") as expect, \
            open(out / "qr_cases.txt", "w") as names:
        for case in cases:
            cfg = case.cfg
            mods = cfg["modulation"]
            mods = list(mods) + [0] * (NUM_LAYERS_MAX - len(mods))
            stim.write(f"{case.bank:x} {case.group:x} {case.noise:x} {cfg['noise_exp']:x} "
                       f"{cfg['layers']:x} {cfg['antennas']:x} "
                       + " ".join(f"{mod:x}" for mod in mods)
                       + f" {case.prior:x} {case.rm:x} {case.rf:x}\n")
            for beat in range(NUM_ANT * NUM_LAYERS):
                re, im = case.h[beat % 8][beat // 8]
                stim.write(f"{((im & 0xFFFF) << 16) | (re & 0xFFFF):08x}\n")
            value, width = pack_entry(case.entry)
            expect.write(f"{case.bank:x} {case.group:x} {value:0{(width + 3) // 4}x}\n")
            names.write(case.name + "\n")

    summary = (f"{args.set}: {len(cases)} groups, {checked} checked against QR, worst "
               f"max|A_n - QR| = {worst * 512:.4f} x 2^-9 of the largest column norm "
               f"({worst_name}); against the unrounded channel "
               f"{worst_exact * 512:.4f} x 2^-9 ({worst_exact_name}); noise scale within "
               f"{worst_scale:.2g} ({worst_scale_name or 'no noise'})")
    priors = sum(case.prior for case in cases)
    if priors:
        model_note = (f"{model_compared} compared with the model's prior rule" if model_compared
                      else "the model has no prior rule yet, none compared with it")
        summary += (f"; {priors} groups with priors, prior weight within {worst_weight:.2g} "
                    f"({worst_weight_name or 'none compared'}), {model_note}")
    (out / "qr_accuracy.txt").write_text(summary + "\n")
    print(summary)
    for name, message in failed:
        print(f"{name}: {message}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
