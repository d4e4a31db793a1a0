import functools
import math

NUM_ANT = 8
NUM_LAYERS = 4
NUM_LEVELS = 8
NUM_LAYERS_MAX = 8
LAYERS_MAX_DEF = 4
PED_MAX = 0xFFFF
PED_SHIFT = 17
NULL_NORM = 1 << 10
G_WEAK = 13
PED_UNIT_MAX = 15
PED_UNIT_MIN = -16
WM_W = 12
WM_FRAC = 5
AXIS_BITS_MAX = 5

MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM256, MOD_QAM1024 = range(5)
AXIS_POINTS = (2, 4, 8, 16, 32)
NORM_CONST = (46341, 20724, 10112, 5026, 2510)

isqrt = math.isqrt


# fixed-point helpers

def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def sat(x, n):
    top = (1 << (n - 1)) - 1
    return max(-top - 1, min(top, x))


def usat(x, n):
    return max(0, min((1 << n) - 1, x))


def bitlen(x):
    return x.bit_length()


# widths that differ in the 1024-qam and 8-layer builds

def z_width(qam1024, layers_max=LAYERS_MAX_DEF):
    return 22 + int(bool(qam1024)) + int(layers_max > NUM_LAYERS)


def u_width(qam1024, layers_max=LAYERS_MAX_DEF):
    return 22 + int(bool(qam1024)) + int(layers_max > NUM_LAYERS)


def bits_per_layer(qam1024):
    return 10 if qam1024 else 8


def out_bits(qam1024, layers_max=LAYERS_MAX_DEF):
    return layers_max * bits_per_layer(qam1024)


# default-build calls pass one argument, so a one-argument stand-in for z_width or u_width still works there
def width_args(qam1024, layers_max):
    return (qam1024,) if layers_max == LAYERS_MAX_DEF else (qam1024, layers_max)


# sizes of the 8-layer build

def check_layers_max(layers_max):
    if layers_max not in (4, 8):
        raise ValueError('layers_max %r is not 4 or 8' % (layers_max,))
    return layers_max


def levels(layers_max=LAYERS_MAX_DEF):
    return 2 * layers_max


def qr_rows(layers_max=LAYERS_MAX_DEF):
    return NUM_ANT + layers_max


def beats_per_group(layers_max=LAYERS_MAX_DEF):
    return NUM_ANT * layers_max


def off_pairs(layers_max=LAYERS_MAX_DEF):
    return [(k, j) for k in range(layers_max) for j in range(k + 1, layers_max)]


def off_index(k, j, layers_max=LAYERS_MAX_DEF):
    return k * layers_max - k * (k + 1) // 2 + (j - k - 1)


def coarse_of(layers):
    return int(layers > NUM_LAYERS)


def stat_clip_max(layers_max=LAYERS_MAX_DEF):
    return (1 << (27 if layers_max > NUM_LAYERS else 24)) - 1


def layers_max_of(cfg):
    return check_layers_max(cfg.get('layers_max', LAYERS_MAX_DEF))


def padded(values, size, fill=0):
    return list(values)[:size] + [fill] * (size - len(values))


# extra fraction bits of t, the r that the projection of the column steps takes
T_EXTRA_BITS = 2


def t_extra_bits(qam1024):
    return T_EXTRA_BITS if qam1024 else 0


def _seed(i):
    # largest r with (r - 0.5)^2 <= 2^36 / (i + 0.5), found exactly
    r = isqrt((1 << 39) // (2 * i + 1)) // 2 + 2
    while (2 * r - 1) ** 2 * (2 * i + 1) > (1 << 39):
        r -= 1
    return r


SEED = {i: _seed(i) for i in range(16, 64)}


def rsqrt(x):
    assert x >= 1
    s = (34 - x.bit_length()) // 2
    m = x << (2 * s) if s >= 0 else x >> (-2 * s)
    y = SEED[m >> 28]
    mm = m >> 17
    for _ in range(2):
        t = (y * y) >> 16
        w = (mm * t) >> 15
        d = max(0, 3 * (1 << 16) - w)
        y = (y * d) >> 17
    return y, s


# configuration

def make_cfg(layers=4, antennas=8, modulation=(1, 1, 1, 1), k=8, group_size=12,
             subcarriers=12, symbols=1, llr_scale=16, llr_clip=127, bit_order=0, noise_exp=0,
             qam1024=0, layers_max=LAYERS_MAX_DEF, prior_en=0):
    check_layers_max(layers_max)
    return dict(layers=layers, antennas=antennas, modulation=padded(modulation, layers_max), k=k,
                group_size=group_size, subcarriers=subcarriers, symbols=symbols,
                llr_scale=llr_scale, llr_clip=llr_clip, bit_order=bit_order,
                noise_exp=noise_exp, qam1024=qam1024, layers_max=layers_max, prior_en=prior_en)


# 16 / F = rm * 2^-(f+3), from the constant table that the commit reads
def prior_scale(llr_scale):
    if llr_scale == 0:
        return 0, 0
    f = bitlen(llr_scale)
    return ((1 << (f + 8)) + llr_scale) // (2 * llr_scale), f


# signed ped unit p and prior weight mantissa Wm of a group of a prior job
def prior_unit(noise, g, noise_exp, coarse, llr_scale):
    rm, f = prior_scale(llr_scale)
    x = max(noise, 1) * rm
    k = 2 * g - noise_exp - coarse - f - 10
    p = min(PED_UNIT_MAX, max(PED_UNIT_MIN, 3 - bitlen(x) - k))
    h = k + p + WM_FRAC
    wm = usat(x << h, WM_W) if h >= 0 else usat(rnd(x, -h), WM_W)
    return p, wm


# qr unit

def zero_entry(size=LAYERS_MAX_DEF):
    return dict(qh=[[(0, 0)] * NUM_ANT for _ in range(size)],
                r_diag=[0] * size, r_off=[(0, 0)] * (size * (size - 1) // 2), perm=list(range(size)),
                beta=[0] * size, rho=[0] * size, ns_mant=0, ns_exp=0, exponent=0, ped_unit=0,
                ped_up=0, ped_down=0, prior_wm=0)


OFF_PAIRS = tuple(off_pairs(NUM_LAYERS))
OFF_INDEX = {pair: n for n, pair in enumerate(OFF_PAIRS)}


def qr_group(h, noise, cfg):
    n_lay = cfg['layers']
    n_ant = cfg['antennas']
    mods = cfg['modulation']
    qam1024 = cfg.get('qam1024', 0)
    noise_exp = cfg.get('noise_exp', 0) if qam1024 else 0
    size = layers_max_of(cfg)
    rows = qr_rows(size)

    # scaling
    a24 = [[(0, 0)] * size for _ in range(rows)]
    sigma = isqrt(noise << (26 - noise_exp))
    for l in range(n_lay):
        c = NORM_CONST[mods[l]]
        for a in range(n_ant):
            re, im = h[a][l]
            a24[a][l] = (rnd(re * c, 8), rnd(im * c, 8))
        a24[8 + l][l] = (rnd(sigma * c, 16), 0)

    # exponent
    power = 0
    for l in range(n_lay):
        col = sum((v[0] >> 8) ** 2 + (v[1] >> 8) ** 2 for v in (a24[i][l] for i in range(rows)))
        power = max(power, col)
    weak = any(v != (0, 0) for row in a24 for v in row[:n_lay])
    if power > 0:
        g = (28 - bitlen(power)) // 2
    else:
        # weak matrix, every component in 0 to 255
        g = G_WEAK if weak else 0

    # working matrix
    def norm(v):
        if g >= 6:
            return sat(v << (g - 6), 18)
        return sat(rnd(v, 6 - g), 18)

    a = [[(norm(a24[i][l][0]), norm(a24[i][l][1])) for l in range(size)] for i in range(rows)]
    a_norm = [row[:] for row in a]
    nu = [sum(a[i][l][0] ** 2 + a[i][l][1] ** 2 for i in range(rows)) for l in range(size)]
    bias = [(a[8 + l][l][0] ** 2) >> 4 for l in range(size)]

    # column steps
    extra = t_extra_bits(qam1024)
    q_full = [[(0, 0)] * rows for _ in range(size)]
    r_row = [dict() for _ in range(size)]
    r_diag = [0] * size
    perm = list(range(size))
    beta = [0] * size
    rho = [0] * size
    remaining = list(range(n_lay))
    for k in range(n_lay):
        p = min(remaining, key=lambda l: (nu[l], l))
        perm[k] = p
        remaining.remove(p)
        n = sum(a[i][p][0] ** 2 + a[i][p][1] ** 2 for i in range(rows))
        if n < NULL_NORM:
            for l in remaining:
                r_row[k][l] = (0, 0)
            continue
        y, s = rsqrt(n)
        q = [(sat(rnd(a[i][p][0] * y, 18 - s), 16), sat(rnd(a[i][p][1] * y, 18 - s), 16))
             for i in range(rows)]
        q_full[k] = q
        diag = sum(q[i][0] * a[i][p][0] + q[i][1] * a[i][p][1] for i in range(rows))
        r_diag[k] = usat(rnd(diag, 16), 15)
        for l in remaining:
            re = sum(q[i][0] * a[i][l][0] + q[i][1] * a[i][l][1] for i in range(rows))
            im = sum(q[i][0] * a[i][l][1] - q[i][1] * a[i][l][0] for i in range(rows))
            r_row[k][l] = (sat(rnd(re, 16), 16), sat(rnd(im, 16), 16))
            t = (sat(rnd(re, 16 - extra), 16 + extra), sat(rnd(im, 16 - extra), 16 + extra))
            for i in range(rows):
                pr = q[i][0] * t[0] - q[i][1] * t[1]
                pi = q[i][0] * t[1] + q[i][1] * t[0]
                a[i][l] = (sat(a[i][l][0] - rnd(pr, 12 + extra), 18), sat(a[i][l][1] - rnd(pi, 12 + extra), 18))
            nu[l] = max(0, nu[l] - ((t[0] ** 2 + t[1] ** 2) << (4 - 2 * extra)))
        beta[k] = min(bias[p], r_diag[k] ** 2)
        rho[k] = r_diag[k] ** 2 - beta[k]

    r_full = [[(0, 0)] * size for _ in range(size)]
    for k in range(n_lay):
        r_full[k][k] = (r_diag[k], 0)
        for j in range(k + 1, n_lay):
            r_full[k][j] = r_row[k][perm[j]]
    r_off = [r_full[k][j] for k, j in off_pairs(size)]

    # ped unit and noise scale
    ped_unit = 0
    prior_wm = 0
    if cfg.get('prior_en', 0):
        # the noise floor of 1 sets the unit and the noise scale of a group with zero noise
        ped_unit, prior_wm = prior_unit(noise, g, noise_exp, coarse_of(n_lay), cfg['llr_scale'])
        y, s = rsqrt(max(noise, 1))
        ns_mant = usat((y * y) >> 16, 16)
        ns_exp = max(0, 41 + 2 * g - 2 * s - noise_exp + ped_unit - coarse_of(n_lay))
    else:
        if qam1024 and noise:
            ped_unit = min(PED_UNIT_MAX, max(0, 11 + noise_exp - bitlen(noise) - 2 * g))
        if noise == 0:
            ns_mant, ns_exp = 0xFFFF, 0
        else:
            y, s = rsqrt(noise)
            ns_mant = usat((y * y) >> 16, 16)
            ns_exp = 41 + 2 * g - 2 * s - noise_exp + ped_unit - coarse_of(n_lay)

    return dict(qh=[q_full[k][:NUM_ANT] for k in range(size)], r_diag=r_diag, r_off=r_off,
                perm=perm, beta=beta, rho=rho, ns_mant=ns_mant, ns_exp=ns_exp, exponent=g,
                ped_unit=ped_unit, ped_up=max(ped_unit, 0), ped_down=max(-ped_unit, 0), prior_wm=prior_wm,
                q_full=q_full, r_full=r_full, a24=a24, a_norm=a_norm, a_final=a, bias=bias)


# rotation

def rotate(entry, y, cfg):
    n_lay = cfg['layers']
    n_ant = cfg['antennas']
    shift = 14 - entry['exponent']
    size = layers_max_of(cfg)
    width = z_width(*width_args(cfg.get('qam1024', 0), size))
    z = [(0, 0)] * size
    for k in range(n_lay):
        re = im = 0
        for a in range(n_ant):
            qr_, qi = entry['qh'][k][a]
            yr, yi = y[a]
            re += qr_ * yr + qi * yi
            im += qr_ * yi - qi * yr
        z[k] = (sat(rnd(re, shift), width), sat(rnd(im, shift), width))
    return z


def narrow_flag(n_lay, k, mod_top):
    if mod_top == MOD_QAM1024:
        return 0
    return int(n_lay == 2 and k >= 2 * AXIS_POINTS[mod_top] ** 2)


def context(entry, cfg, job_id, last, pad):
    n_lay = cfg['layers']
    size = layers_max_of(cfg)
    ctx = dict(k=cfg['k'], layers=n_lay, modulation=[0] * size, perm=[0] * size, narrow=0,
               r_diag=[0] * size, r_off=[(0, 0)] * (size * (size - 1) // 2), beta=[0] * size,
               rho=[0] * size, llr_scale=cfg['llr_scale'], llr_clip=cfg['llr_clip'],
               bit_order=cfg['bit_order'], ns_mant=entry['ns_mant'], ns_exp=entry['ns_exp'],
               ped_unit=entry.get('ped_unit', 0), qam1024=cfg.get('qam1024', 0), job_id=job_id,
               last=int(last), pad=int(pad), prior_en=int(bool(cfg.get('prior_en', 0))),
               ped_up=max(entry.get('ped_unit', 0), 0), ped_down=max(-entry.get('ped_unit', 0), 0))
    if size != LAYERS_MAX_DEF:
        ctx.update(layers_max=size, coarse=coarse_of(n_lay))
    for j in range(n_lay):
        k = n_lay - 1 - j
        layer = entry['perm'][k]
        ctx['perm'][j] = layer
        ctx['modulation'][j] = cfg['modulation'][layer]
        ctx['r_diag'][j] = entry['r_diag'][k]
        ctx['beta'][j] = entry['beta'][k]
        ctx['rho'][j] = entry['rho'][k]
        for jj in range(j):
            ctx['r_off'][det_off(j, jj)] = entry['r_off'][off_index(k, n_lay - 1 - jj, size)]
    if n_lay >= 1:
        ctx['narrow'] = narrow_flag(n_lay, cfg['k'], ctx['modulation'][0])
    return ctx


def det_off(j, jj):
    # r_off position of Rd(j, jj) with jj < j
    return j * (j - 1) // 2 + jj


def det_order(z, layers):
    return [z[layers - 1 - j] if j < layers else (0, 0) for j in range(len(z))]


# priors

def axis_bit_count(modulation):
    return AXIS_POINTS[modulation].bit_length() - 1


def label_position(b, bits, bit_order):
    # axis (0 real, 1 imaginary) and label index of bit b of a layer with `bits` bits an axis
    if bit_order:
        return (0, b) if b < bits else (1, b - bits)
    return b % 2, b // 2


def clip_codes(codes, cfg):
    # codes of unread slots are zero, the others clipped to the job's LLR_CLIP
    size = layers_max_of(cfg)
    qam1024 = cfg.get('qam1024', 0)
    per_layer = bits_per_layer(qam1024)
    clip = cfg['llr_clip']
    codes = list(codes)
    pcode = [0] * out_bits(qam1024, size)
    for layer in range(min(cfg['layers'], size)):
        for b in range(2 * axis_bit_count(cfg['modulation'][layer])):
            slot = per_layer * layer + b
            code = codes[slot] if slot < len(codes) else 0
            pcode[slot] = max(-clip, min(clip, code))
    return pcode


def zero_prior(size=LAYERS_MAX_DEF):
    return [[[(0, 0)] * AXIS_BITS_MAX for _ in range(2)] for _ in range(size)]


def prior_map(pcode, entry, cfg):
    # sign and penalty of every label bit, per detection index and axis
    size = layers_max_of(cfg)
    dprior = zero_prior(size)
    if not cfg.get('prior_en', 0):
        return dprior
    n_lay = cfg['layers']
    per_layer = bits_per_layer(cfg.get('qam1024', 0))
    wm = entry.get('prior_wm', 0)
    for j in range(n_lay):
        layer = entry['perm'][n_lay - 1 - j]
        bits = axis_bit_count(cfg['modulation'][layer])
        for b in range(2 * bits):
            axis, n = label_position(b, bits, cfg['bit_order'])
            code = pcode[per_layer * layer + b]
            dprior[j][axis][n] = (int(code < 0), rnd(abs(code) * wm, WM_FRAC))
    return dprior


@functools.lru_cache(maxsize=4096)
def _penalty_table(aprior, modulation):
    bits = axis_bit_count(modulation)
    s_max = AXIS_POINTS[modulation] - 1
    table = []
    for s in range(-s_max, s_max + 1, 2):
        label = axis_bits(s, bits)
        table.append(min(PED_MAX, sum(pen for n, (neg, pen) in enumerate(aprior[:bits]) if label[n] != neg)))
    return tuple(table)


def penalty_table(aprior, modulation):
    # entry i is the penalty of axis value -S + 2i
    return list(_penalty_table(tuple(tuple(bit) for bit in aprior), modulation))


# search

def invalid_entry(slot=0, rank=0, layers_max=LAYERS_MAX_DEF):
    return dict(invalid=1, ped=PED_MAX, parent_slot=slot, child_rank=rank,
                x=[(0, 0)] * layers_max, u_im=0)


def root_list(k, layers_max=LAYERS_MAX_DEF):
    root = dict(invalid=0, ped=0, parent_slot=0, child_rank=0, x=[(0, 0)] * layers_max, u_im=0)
    return [root] + [invalid_entry(i, 0, layers_max) for i in range(1, k)]


def axis_order(w, rho, s_max):
    count = sum(1 for t in range(-(s_max - 1), s_max, 2) if w > rho * t)
    s0 = -s_max + 2 * count
    up = w > rho * s0
    order = [s0]
    for d in range(2, 2 * s_max + 1, 2):
        for s in ((s0 + d, s0 - d) if up else (s0 - d, s0 + d)):
            if -s_max <= s <= s_max:
                order.append(s)
    return order


CAP_TOP, CAP_LOW, CAP_NARROW = 8, 4, 2


def level_width(level):
    return 8 if level < 2 else 4


def level_cap(ctx, level):
    if level < 2:
        return 8
    if level == 2 and ctx['narrow']:
        return 2
    return 4


def residual(ctx, z_det, j, x):
    re, im = z_det[j]
    for jj in range(j):
        rr, ri = ctx['r_off'][det_off(j, jj)]
        xr, xi = x[jj]
        re -= rr * xr - ri * xi
        im -= rr * xi + ri * xr
    width = u_width(*width_args(ctx.get('qam1024', 0), ctx.get('layers_max', LAYERS_MAX_DEF)))
    return sat(re, width), sat(im, width)


def children(ctx, z_det, level, parent, slot, prior=None):
    width = level_width(level)
    size = ctx.get('layers_max', LAYERS_MAX_DEF)
    j = level // 2
    imag = level % 2
    if parent['invalid']:
        return [invalid_entry(slot, rank, size) for rank in range(width)]
    if j >= ctx['layers']:
        child = dict(parent, parent_slot=slot, child_rank=0, x=list(parent['x']))
        return [child] + [invalid_entry(slot, rank, size) for rank in range(1, width)]

    if imag:
        v0 = parent['u_im']
        u_im = parent['u_im']
    else:
        v0, u_im = residual(ctx, z_det, j, parent['x'])
    r = ctx['r_diag'][j]
    beta = ctx['beta'][j]
    rho = ctx['rho'][j]
    p_axis = AXIS_POINTS[ctx['modulation'][j]]
    s_max = p_axis - 1
    order = axis_order(v0 * r, rho, s_max)
    count = min(level_cap(ctx, level), p_axis)
    shift = PED_SHIFT - ctx.get('ped_unit', 0) + ctx.get('coarse', 0)
    prior_job = ctx.get('prior_en', 0)
    narrow_prior = prior_job and level == 2 and ctx['narrow']
    if prior_job:
        aprior = prior[j][imag] if prior is not None else [(0, 0)] * AXIS_BITS_MAX
        table = penalty_table(aprior, ctx['modulation'][j])
    if narrow_prior:
        count = min(CAP_LOW, p_axis)

    out = []
    for rank in range(width):
        if rank >= count:
            out.append(invalid_entry(slot, rank, size))
            continue
        s = order[rank]
        e = v0 - r * s
        delta = e * e + beta * (s_max * s_max - s * s)
        if prior_job:
            ped = min(PED_MAX, parent['ped'] + (delta >> shift) + table[(s + s_max) // 2])
        else:
            ped = min(PED_MAX, parent['ped'] + min(PED_MAX, delta >> shift))
        x = list(parent['x'])
        x[j] = (x[j][0], s) if imag else (s, x[j][1])
        out.append(dict(invalid=0, ped=ped, parent_slot=slot, child_rank=rank, x=x, u_im=u_im))

    # a narrow level 2 keeps the two best of the four nearest by their penalized peds
    if narrow_prior:
        kept = sorted(range(count), key=lambda rank: (out[rank]['ped'], rank))[:CAP_NARROW]
        for rank in range(count):
            if rank not in kept:
                out[rank] = invalid_entry(slot, rank, size)
    return out


def sort_key(entry):
    return (entry['invalid'], entry['ped'], entry['parent_slot'], entry['child_rank'])


def search_level(ctx, z_det, level, parents, prior=None):
    cands = []
    for slot, parent in enumerate(parents):
        cands.extend(children(ctx, z_det, level, parent, slot, prior))
    cands.sort(key=sort_key)
    return cands[:ctx['k']]


def search(ctx, z_det, prior=None):
    size = ctx.get('layers_max', LAYERS_MAX_DEF)
    survivors = root_list(ctx['k'], size)
    # a job without priors calls search_level with its release arguments, which wrappers in the
    # generators rely on
    for level in range(levels(size)):
        if prior is None:
            survivors = search_level(ctx, z_det, level, survivors)
        else:
            survivors = search_level(ctx, z_det, level, survivors, prior)
    return survivors


# llr generation

def axis_bits(s, b):
    bits = [int(s < 0)]
    m = abs(s)
    for n in range(1, b):
        step = 1 << (b - n)
        bits.append(int(m > step))
        m = abs(m - step)
    return bits


def layer_bits(sym, modulation, bit_order):
    b = AXIS_POINTS[modulation].bit_length() - 1
    bi = axis_bits(sym[0], b)
    bq = axis_bits(sym[1], b)
    if bit_order:
        return bi + bq
    out = []
    for n in range(b):
        out += [bi[n], bq[n]]
    return out


def symbol_bits(ctx, x):
    # label bits per llr slot, none for unused slots
    qam1024 = ctx.get('qam1024', 0)
    per_layer = bits_per_layer(qam1024)
    bits = [None] * out_bits(qam1024, ctx.get('layers_max', LAYERS_MAX_DEF))
    for j in range(ctx['layers']):
        layer = ctx['perm'][j]
        for n, bit in enumerate(layer_bits(x[j], ctx['modulation'][j], ctx['bit_order'])):
            bits[per_layer * layer + n] = bit
    return bits


def llr(ctx, final, soft=True, prior=None):
    valid = [e for e in final if not e['invalid']]
    ped_sat = int(any(e['ped'] == PED_MAX for e in valid))
    ml = valid[0]
    ml_bits = symbol_bits(ctx, ml['x'])
    hard = [b if b is not None else 0 for b in ml_bits]
    llrs = [0] * len(ml_bits)
    clip_count = 0
    if soft:
        others = [(e['ped'], symbol_bits(ctx, e['x'])) for e in valid[1:]]
        clip = ctx['llr_clip']
        mant, exp, scale = ctx['ns_mant'], ctx['ns_exp'], ctx['llr_scale']
        codes = list(prior) if prior is not None else [0] * len(ml_bits)
        for slot, bit in enumerate(ml_bits):
            if bit is None:
                continue
            counter = next((ped for ped, bits in others if bits[slot] != bit), None)
            if ctx.get('prior_en', 0):
                llrs[slot], clipped = extrinsic(counter, ml['ped'], bit, codes[slot], mant, exp, scale, clip)
                clip_count += clipped
                continue
            if counter is None:
                mag, clipped = clip, True
            else:
                delta = counter - ml['ped']
                full = (delta * mant * scale + (1 << (exp + 3))) >> (exp + 4)
                mag, clipped = min(full, clip), full > clip
            clip_count += clipped
            llrs[slot] = -mag if bit else mag
    return dict(llr=llrs, hard=hard, ped_sat=ped_sat, clip_count=clip_count)


def extrinsic(counter, ml_ped, bit, code, mant, exp, scale, clip):
    # a counter at the saturated ped only bounds the a-posteriori llr, so it counts as missing
    sg = -1 if bit else 1
    if counter is None or counter == PED_MAX:
        return sg * clip, True
    v = (((counter - ml_ped) * mant * scale) >> exp) - sg * 16 * code
    mag = (abs(v) + 8) >> 4
    value = min(mag, clip)
    return (sg if v >= 0 else -sg) * value, mag > clip


def detect(entry, y, cfg, job_id=0, last=0, pad=0, soft=True, prior=None):
    ctx = context(entry, cfg, job_id, last, pad)
    z_det = det_order(rotate(entry, y, cfg), cfg['layers'])
    if not ctx['prior_en']:
        if prior is not None:
            raise ValueError('priors given for a job without PRIOR_EN')
        return llr(ctx, search(ctx, z_det), soft)
    pcode = clip_codes(prior if prior is not None else [], cfg)
    final = search(ctx, z_det, prior_map(pcode, entry, cfg))
    return llr(ctx, final, soft, pcode)


# block level

REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_COMMIT_ERR = 0x018
REG_JOB_INFO = 0x01C
REG_CFG0 = 0x020
REG_CFG1 = 0x024
REG_CFG2 = 0x028
REG_CFG3 = 0x02C
REG_BUILD1 = 0x030
REG_CFG4 = 0x034
REG_STAT_JOB = 0x040
REG_STAT_CLIP = 0x044
REG_STAT_SAT = 0x048
REG_STAT_POP = 0x04C

ID_VALUE = 0x414E5001
CFG_MASK = {REG_CFG0: 0x1F3FFFFF, REG_CFG1: 0x00FF0FFF, REG_CFG2: 0x00007FFF, REG_CFG3: 0x00001FFF,
            REG_CFG4: 0x000000FF}
CFG_REGS = (REG_CFG0, REG_CFG1, REG_CFG2, REG_CFG3, REG_CFG4)

IRQ_CFG_TAKEN = 1 << 0
IRQ_JOB_DONE = 1 << 1
IRQ_COMMIT_ERR = 1 << 2
IRQ_CHAN_FRAME = 1 << 3
IRQ_SAMP_FRAME = 1 << 4
IRQ_STATS_OVF = 1 << 5
IRQ_JOB_SKIPPED = 1 << 6
IRQ_PRIOR_FRAME = 1 << 7
# release 1.0 status bits, which existing stimulus writes to clear them
IRQ_MASK = 0x7F
IRQ_BITS = 0xFF
ERR_PRIOR = 1 << 10

BANK_FREE, BANK_FILL, BANK_READY, BANK_READ = range(4)
STATS_DEPTH = 8
STAT_MAX = (1 << 24) - 1

DEFAULT_BUILD = dict(num_lanes=2, soft=1, qam256=1, kmax=32, llr_w=8, groups_per_bank=1024, qam1024=0,
                     layers_max=LAYERS_MAX_DEF, prior_input=0)


class ScenarioError(Exception):
    pass


def sext(v, n):
    v &= (1 << n) - 1
    return v - (1 << n) if v >> (n - 1) else v


def unpack_cfg(cfg0, cfg1, cfg2, cfg3=0, qam1024=0, cfg4=0, layers_max=LAYERS_MAX_DEF):
    # modulation is the effective code, MODn or 1024-qam where the build has it and Q1024 asks
    mod_field = [(cfg0 >> (8 + 2 * n)) & 0x3 for n in range(4)] + [(cfg4 >> (2 * n)) & 0x3 for n in range(4)]
    q1024 = cfg3 & 0xFF
    modulation = [MOD_QAM1024 if qam1024 and q1024 >> n & 1 else mod for n, mod in enumerate(mod_field)]
    llr_scale = cfg2 & 0xFF
    prior_rm, prior_rf = prior_scale(llr_scale)
    return dict(layers=cfg0 & 0xF, antennas=(cfg0 >> 4) & 0xF, modulation=modulation,
                k=(cfg0 >> 16) & 0x3F, group_size=(cfg0 >> 24) & 0xF, bit_order=(cfg0 >> 28) & 1,
                subcarriers=cfg1 & 0xFFF, symbols=(cfg1 >> 16) & 0xFF,
                llr_scale=llr_scale, llr_clip=(cfg2 >> 8) & 0x7F,
                noise_exp=(cfg3 >> 8) & 0xF, qam1024=qam1024, q1024=q1024, mod_field=mod_field,
                layers_max=layers_max, prior_en=(cfg3 >> 12) & 1, prior_rm=prior_rm, prior_rf=prior_rf)


def mod_fields(cfg):
    # a 1024-qam layer writes mod_field (0 when absent) to MODn and sets its Q1024 bit in CFG3
    fields = []
    for n, mod in enumerate(cfg['modulation'][:NUM_LAYERS_MAX]):
        if mod == MOD_QAM1024:
            mod = padded(cfg.get('mod_field', []), NUM_LAYERS_MAX)[n]
        fields.append(mod)
    return padded(fields, NUM_LAYERS_MAX)


def pack_cfg(cfg):
    cfg0 = (cfg['layers'] | cfg['antennas'] << 4 | cfg['k'] << 16 | cfg['group_size'] << 24
            | cfg['bit_order'] << 28)
    for n, mod in enumerate(mod_fields(cfg)[:4]):
        cfg0 |= mod << (8 + 2 * n)
    cfg1 = cfg['subcarriers'] | cfg['symbols'] << 16
    cfg2 = cfg['llr_scale'] | cfg['llr_clip'] << 8
    return cfg0, cfg1, cfg2


def pack_cfg4(cfg):
    return sum(mod << (2 * n) for n, mod in enumerate(mod_fields(cfg)[4:]))


def pack_cfg3(cfg):
    q1024 = cfg.get('q1024', 0)
    for n, mod in enumerate(cfg['modulation']):
        q1024 |= int(mod == MOD_QAM1024) << n
    return q1024 | cfg.get('noise_exp', 0) << 8 | cfg.get('prior_en', 0) << 12


def commit_errors(cfg, build):
    reasons = 0
    n_lay = cfg['layers']
    used = min(n_lay, NUM_LAYERS_MAX)
    if cfg['k'] == 0 or cfg['k'] > build['kmax']:
        reasons |= 1 << 0
    if not 1 <= n_lay <= build.get('layers_max', LAYERS_MAX_DEF) or not 1 <= cfg['antennas'] <= 8:
        reasons |= 1 << 1
    if n_lay > cfg['antennas']:
        reasons |= 1 << 2
    if not build['qam256'] and any(mod == 3 for mod in cfg['modulation'][:used]):
        reasons |= 1 << 3
    if not 1 <= cfg['group_size'] <= 12:
        reasons |= 1 << 4
    if cfg['subcarriers'] == 0 or cfg['symbols'] == 0:
        reasons |= 1 << 5
    if cfg['subcarriers'] > cfg['group_size'] * build['groups_per_bank']:
        reasons |= 1 << 6
    if build['soft'] and not 1 <= cfg['llr_clip'] <= (1 << (build['llr_w'] - 1)) - 1:
        reasons |= 1 << 7
    if not build.get('qam1024', 0):
        if cfg.get('q1024', 0) & ((1 << used) - 1):
            reasons |= 1 << 8
        if cfg.get('noise_exp', 0):
            reasons |= 1 << 9
    if cfg.get('prior_en', 0) and (not build.get('prior_input', 0) or cfg['llr_scale'] == 0):
        reasons |= ERR_PRIOR
    return reasons


def copy_cfg(cfg):
    return dict(cfg, modulation=list(cfg['modulation']), mod_field=list(cfg['mod_field']))


def slot_older(s, t):
    return 1 <= (t - s) % 256 <= 127


def prior_data(codes, llr_w):
    mask = (1 << llr_w) - 1
    return sum((code & mask) << (s * llr_w) for s, code in enumerate(codes))


def prior_codes(data, build):
    # signed codes of one s_prior beat in slot order
    width = build['llr_w']
    slots = out_bits(build.get('qam1024', 0), build.get('layers_max', LAYERS_MAX_DEF))
    if isinstance(data, int):
        return [sext(data >> (s * width), width) for s in range(slots)]
    codes = [sext(code, width) for code in data]
    if len(codes) != slots:
        raise ValueError('s_prior beat has %d codes, the build has %d slots' % (len(codes), slots))
    return codes


def pack_out(beat, build):
    width = build['llr_w']
    data = 0
    hard_base = 0
    if build['soft']:
        for s, v in enumerate(beat['llr']):
            data |= (v & ((1 << width) - 1)) << (s * width)
        hard_base = out_bits(build.get('qam1024', 0), build.get('layers_max', LAYERS_MAX_DEF)) * width
    for s, b in enumerate(beat['hard']):
        data |= b << (hard_base + s)
    user = beat['job_id'] | beat['ped_sat'] << 8 | beat['clipped'] << 9 | beat['pad'] << 10
    return data, user


class Block:
    def __init__(self, build=None):
        self.build = dict(DEFAULT_BUILD, **(build or {}))
        check_layers_max(self.build['layers_max'])
        if self.build['prior_input'] and not self.build['soft']:
            raise ValueError('PRIOR_INPUT needs SOFT_OUTPUT')
        self.out = []
        self.reset()

    def reset(self):
        self.enable = 0
        self.configured = 0
        self.armed = 0
        self.shadow = {addr: 0 for addr in CFG_REGS}
        self.pending = self.shadow_cfg()
        self.active = self.shadow_cfg()
        self.irq_status = 0
        self.irq_enable = 0
        self.commit_err = 0
        self.job_info = 0
        self.next_job_id = 0
        self.stats = []
        self.banks = [dict(state=BANK_FREE, desc=None, entries={}, count=0) for _ in range(2)]
        self.ingest_bank = 0
        self.ingest_job = None
        self.closed_slot = None
        self.dropping = False
        self.rotate_bank = 0
        self.samp_job = None
        self.groups_since_drain = 0
        self.prior_stage = None
        self.prior_drop = None

    # registers

    def shadow_cfg(self):
        return unpack_cfg(*(self.shadow[addr] for addr in (REG_CFG0, REG_CFG1, REG_CFG2, REG_CFG3)),
                          qam1024=self.build['qam1024'], cfg4=self.shadow[REG_CFG4],
                          layers_max=self.build['layers_max'])

    def build_word(self):
        b = self.build
        gpb = b['groups_per_bank'] & 0xFFFF
        return (b['num_lanes'] | b['soft'] << 2 | b['qam256'] << 3 | b['llr_w'] << 4
                | b['kmax'] << 8 | gpb << 16)

    def status_word(self):
        return (self.armed | self.configured << 1 | self.banks[0]['state'] << 2
                | self.banks[1]['state'] << 4 | int(bool(self.stats)) << 6)

    def read(self, addr):
        head = self.stats[0] if self.stats else None
        values = {
            REG_ID: ID_VALUE,
            REG_BUILD: self.build_word(),
            REG_CTRL: self.enable,
            REG_STATUS: self.status_word(),
            REG_IRQ_STATUS: self.irq_status,
            REG_IRQ_ENABLE: self.irq_enable,
            REG_COMMIT_ERR: self.commit_err,
            REG_JOB_INFO: self.job_info,
            REG_CFG0: self.shadow[REG_CFG0],
            REG_CFG1: self.shadow[REG_CFG1],
            REG_CFG2: self.shadow[REG_CFG2],
            REG_CFG3: self.shadow[REG_CFG3],
            REG_CFG4: self.shadow[REG_CFG4],
            REG_BUILD1: (self.build['qam1024'] | int(self.build['layers_max'] > NUM_LAYERS) << 1
                         | self.build.get('prior_input', 0) << 2),
            REG_STAT_JOB: (head[0] | 1 << 8) if head else 0,
            REG_STAT_CLIP: head[1] if head else 0,
            REG_STAT_SAT: head[2] if head else 0,
            REG_STAT_POP: 0,
        }
        if addr not in values:
            return 0, 1
        return values[addr], 0

    def write(self, addr, data, strb=0xF):
        mask = sum(0xFF << (8 * n) for n in range(4) if strb >> n & 1)
        if addr in CFG_MASK:
            old = self.shadow[addr]
            self.shadow[addr] = ((old & ~mask) | (data & mask)) & CFG_MASK[addr]
        elif addr == REG_CTRL:
            if strb & 1:
                self.enable = data & 1
                if data & 2:
                    self.commit()
        elif addr == REG_IRQ_STATUS:
            self.irq_status &= ~(data & mask & IRQ_BITS)
        elif addr == REG_IRQ_ENABLE:
            self.irq_enable = ((self.irq_enable & ~mask) | (data & mask)) & IRQ_BITS
        elif addr == REG_STAT_POP:
            if self.stats:
                self.stats.pop(0)
        elif addr in (REG_ID, REG_BUILD, REG_BUILD1, REG_STATUS, REG_COMMIT_ERR, REG_JOB_INFO,
                      REG_STAT_JOB, REG_STAT_CLIP, REG_STAT_SAT):
            pass
        else:
            return 1
        return 0

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def commit(self):
        cfg = self.shadow_cfg()
        reasons = commit_errors(cfg, self.build)
        if reasons:
            self.irq_status |= IRQ_COMMIT_ERR
            self.commit_err = reasons
            return
        self.pending = cfg
        self.armed = 1
        self.configured = 1

    # channel ingest

    def chan_beat(self, data, user, last):
        if not (self.enable and self.configured):
            return False
        noise = user & 0xFFFF
        last_group = (user >> 16) & 1
        slot = (user >> 17) & 0xFF
        job = self.ingest_job

        if job is not None and slot != job['slot']:
            if self.banks[self.ingest_bank]['state'] != BANK_FREE:
                return False
            self.irq_status |= IRQ_CHAN_FRAME
            if job['beat'] > 0:
                self.end_group()
            if self.ingest_job is not None:
                self.close_job()
            self.dropping = False
            job = None
        elif job is not None:
            if self.dropping:
                self.dropping = not last
                return True
            self.add_beat(data, noise, last_group, last)
            return True
        elif self.closed_slot is not None and slot == self.closed_slot:
            self.irq_status |= IRQ_CHAN_FRAME
            if self.dropping and last:
                self.dropping = False
            return True

        if self.banks[self.ingest_bank]['state'] != BANK_FREE:
            return False
        self.dropping = False
        self.start_job(slot)
        self.add_beat(data, noise, last_group, last)
        return True

    def start_job(self, slot):
        if self.armed:
            self.active = copy_cfg(self.pending)
            self.armed = 0
            self.irq_status |= IRQ_CFG_TAKEN
        job_id = self.next_job_id
        self.next_job_id = (job_id + 1) % 256
        self.job_info = job_id | 1 << 8 | slot << 16
        cfg = copy_cfg(self.active)
        bank = self.banks[self.ingest_bank]
        bank.update(state=BANK_FILL, desc=dict(cfg=cfg, job_id=job_id, slot=slot), entries={}, count=0)
        groups = -(-cfg['subcarriers'] // cfg['group_size'])
        self.ingest_job = dict(bank=self.ingest_bank, slot=slot, groups=groups, group=0, beat=0,
                               h=self.empty_group(), noise=0, last_group=0)
        self.ingest_bank ^= 1

    def empty_group(self):
        return [[(0, 0)] * self.build['layers_max'] for _ in range(NUM_ANT)]

    def add_beat(self, data, noise, last_group, last):
        job = self.ingest_job
        b = job['beat']
        final = beats_per_group(self.build['layers_max']) - 1
        if b == 0:
            job['noise'] = noise
            job['last_group'] = last_group
        job['h'][b % 8][b // 8] = (sext(data, 16), sext(data >> 16, 16))
        job['beat'] = b + 1
        if b < final and last:
            self.irq_status |= IRQ_CHAN_FRAME
            self.end_group()
        elif b == final:
            if not last:
                self.irq_status |= IRQ_CHAN_FRAME
                self.dropping = True
            self.end_group()

    def end_group(self):
        job = self.ingest_job
        bank = self.banks[job['bank']]
        index = job['group']
        bank['entries'][index] = qr_group(job['h'], job['noise'], bank['desc']['cfg'])
        bank['count'] = index + 1
        self.groups_since_drain += 1
        job.update(group=index + 1, beat=0, h=self.empty_group())
        final = index == job['groups'] - 1
        if job['last_group'] != final:
            self.irq_status |= IRQ_CHAN_FRAME
        if job['last_group'] or final:
            self.close_job()

    def close_job(self):
        job = self.ingest_job
        self.banks[job['bank']]['state'] = BANK_READY
        self.closed_slot = job['slot']
        self.ingest_job = None

    # rotation, search and output

    def samp_beat(self, y, slot, last):
        if not self.enable:
            return False
        while True:
            job = self.samp_job
            if job is not None:
                if slot != job['slot']:
                    self.irq_status |= IRQ_SAMP_FRAME
                    self.emit_pad()
                    continue
                if not self.prior_ready():
                    return False
                self.process_re(y, last)
                return True
            bank = self.banks[self.rotate_bank]
            if bank['state'] != BANK_READY:
                return False
            bank_slot = bank['desc']['slot']
            if slot == bank_slot:
                self.start_samp_job()
            elif slot_older(slot, bank_slot):
                self.irq_status |= IRQ_SAMP_FRAME
                return True
            else:
                self.irq_status |= IRQ_JOB_SKIPPED
                bank['state'] = BANK_FREE
                self.rotate_bank ^= 1

    def start_samp_job(self):
        bank = self.banks[self.rotate_bank]
        bank['state'] = BANK_READ
        desc = bank['desc']
        cfg = desc['cfg']
        self.samp_job = dict(bank=self.rotate_bank, slot=desc['slot'], job_id=desc['job_id'], cfg=cfg,
                             total=cfg['subcarriers'] * cfg['symbols'], count=0, clip=0, sat=0,
                             prior=cfg.get('prior_en', 0), cut=False)

    # prior stream

    def prior_take(self, data, slot, last):
        # the s_prior stage holds one beat
        if not (self.build.get('prior_input', 0) and self.enable) or self.prior_stage is not None:
            return False
        self.prior_stage = (prior_codes(data, self.build), slot, int(bool(last)))
        self.prior_examine()
        return True

    def prior_open(self):
        job = self.samp_job
        return job is not None and job['prior'] and not job['cut']

    def prior_examine(self):
        # drops and cuts decided at the stage output while a prior job is open, uncut
        dropped = False
        while self.enable and self.prior_open() and self.prior_stage is not None:
            job = self.samp_job
            _, slot, last = self.prior_stage
            if self.prior_drop is not None:
                if slot == self.prior_drop:
                    self.prior_stage = None
                    self.prior_drop = None if last else self.prior_drop
                    dropped = True
                    continue
                self.prior_drop = None
            if slot == job['slot']:
                break
            self.irq_status |= IRQ_PRIOR_FRAME
            if slot_older(slot, job['slot']):
                self.prior_stage = None
                dropped = True
            else:
                job['cut'] = True
        return dropped

    def prior_ready(self):
        if not self.prior_open():
            return True
        self.prior_examine()
        return not self.prior_open() or self.prior_stage is not None

    def prior_for_re(self, end):
        # clipped codes of the RE, zero for a job without priors and after a cut
        job = self.samp_job
        cfg = job['cfg']
        if not self.prior_open():
            return clip_codes([], cfg)
        codes, _, last = self.prior_stage
        self.prior_stage = None
        if last and not end:
            self.irq_status |= IRQ_PRIOR_FRAME
            job['cut'] = True
        elif end and not last:
            self.prior_end_without_tlast()
        return clip_codes(codes, cfg)

    def prior_end_without_tlast(self):
        self.irq_status |= IRQ_PRIOR_FRAME
        self.prior_drop = self.samp_job['slot']

    def process_re(self, y, last):
        job = self.samp_job
        cfg = job['cfg']
        bank = self.banks[job['bank']]
        index = job['count']
        job['count'] = index + 1
        group = (index % cfg['subcarriers']) // cfg['group_size']
        written = group < bank['count']
        entry = bank['entries'][group] if written else zero_entry(self.build['layers_max'])
        by_count = job['count'] == job['total']
        end = last or by_count
        if last != by_count:
            self.irq_status |= IRQ_SAMP_FRAME

        # an unwritten group of a prior job takes its prior beat and is detected without priors
        pcode = self.prior_for_re(end)
        if not written:
            cfg = dict(cfg, prior_en=0)
            pcode = clip_codes([], cfg)
        ctx = context(entry, cfg, job['job_id'], end, 0)
        z_det = det_order(rotate(entry, y, cfg), cfg['layers'])
        if ctx['prior_en']:
            final = search(ctx, z_det, prior_map(pcode, entry, cfg))
            res = llr(ctx, final, bool(self.build['soft']), pcode)
        else:
            final = search(ctx, z_det)
            res = llr(ctx, final, bool(self.build['soft']))
        beat = dict(llr=res['llr'], hard=res['hard'], job_id=job['job_id'], ped_sat=res['ped_sat'],
                    clipped=int(res['clip_count'] > 0), pad=0, last=int(end),
                    clip_count=res['clip_count'], prior=pcode)
        self.out.append(beat)
        job['clip'] = min(stat_clip_max(self.build['layers_max']), job['clip'] + res['clip_count'])
        job['sat'] = min(STAT_MAX, job['sat'] + res['ped_sat'])
        if end:
            self.finish_samp_job()

    def emit_pad(self):
        job = self.samp_job
        slots = out_bits(self.build['qam1024'], self.build['layers_max'])
        if self.prior_open():
            self.prior_end_without_tlast()
        self.out.append(dict(llr=[0] * slots, hard=[0] * slots, job_id=job['job_id'], ped_sat=0, clipped=0,
                             pad=1, last=1, clip_count=0, prior=[0] * slots))
        self.finish_samp_job()

    def finish_samp_job(self):
        job = self.samp_job
        if len(self.stats) < STATS_DEPTH:
            self.stats.append((job['job_id'], job['clip'], job['sat']))
        else:
            self.irq_status |= IRQ_STATS_OVF
        self.irq_status |= IRQ_JOB_DONE
        self.banks[job['bank']]['state'] = BANK_FREE
        self.rotate_bank ^= 1
        self.samp_job = None


class Runner:
    """Feeds a scenario to the block model in order.

    Stream beats are queued per stream and accepted as soon as the block
    can take them, so the two inputs run concurrently as in the RTL. Every
    other event (APB access, drain, reset) is a barrier: it takes effect
    after every earlier beat of both streams has been accepted and before
    any later beat is presented. The testbench must keep the same ordering,
    which fixes every outcome that would otherwise depend on timing:

    * a commit listed before a job's first s_chan beat arms that job, and a
      commit listed after it arms a later job,
    * statistics entries are popped only by STAT_POP writes in the list, so
      an overflow happens exactly when more than 8 jobs end between pops,
    * a drain waits until every m_out beat expected so far has arrived and
      the block is idle, so register reads after it see the final state,
    * a reset follows a drain, so no accepted RE is lost.

    Beats that can never be accepted before the next barrier (for example
    samples of a job whose channel comes later in the list) raise
    ScenarioError, because the testbench would hang there.
    """

    def __init__(self, build=None):
        self.block = Block(build)
        self.chan = []
        self.samp = []
        self.prior = []
        self.log = []

    def advance(self):
        moved = True
        while moved:
            moved = self.block.prior_examine()
            while self.chan and self.block.chan_beat(*self.chan[0]):
                self.chan.pop(0)
                moved = True
            while self.prior and self.block.prior_take(*self.prior[0]):
                self.prior.pop(0)
                moved = True
            while self.samp and self.block.samp_beat(*self.samp[0]):
                self.samp.pop(0)
                moved = True

    def barrier(self, what):
        # one s_prior beat may wait in its stage
        self.advance()
        if self.chan or self.samp or self.prior:
            raise ScenarioError('%d s_chan, %d s_samp and %d s_prior beats stuck before %s'
                                % (len(self.chan), len(self.samp), len(self.prior), what))

    def do(self, event):
        kind = event[0]
        result = None
        if kind == 'chan':
            self.chan.append(event[1:4])
            self.advance()
        elif kind == 'samp':
            self.samp.append(event[1:4])
            self.advance()
        elif kind == 'prior':
            self.prior.append(event[1:4])
            self.advance()
        elif kind == 'write':
            self.barrier(kind)
            strb = event[3] if len(event) > 3 else 0xF
            result = self.block.write(event[1], event[2], strb)
        elif kind == 'read':
            self.barrier(kind)
            result = self.block.read(event[1])
        elif kind == 'irq':
            self.barrier(kind)
            result = self.block.irq()
        elif kind == 'drain':
            self.barrier(kind)
            result = (len(self.block.out), self.block.groups_since_drain)
            self.block.groups_since_drain = 0
        elif kind == 'reset':
            self.barrier(kind)
            out = self.block.out
            self.block.reset()
            self.block.out = out
        else:
            raise ValueError(kind)
        self.log.append((event, result))
        return result

    def snapshot(self):
        b = self.block
        return dict(irq_status=b.irq_status, commit_err=b.commit_err, job_info=b.job_info,
                    status=b.status_word(), stats=list(b.stats), irq=b.irq())


def run_block(scenario, build=None):
    """Expected m_out beats and APB results of a scenario.

    A scenario is a list of events:

    ('chan', tdata, tuser, tlast)      one s_chan beat
    ('samp', y, slot, tlast)           one s_samp beat, y = 8 of (re, im)
    ('prior', data, slot, tlast)       one s_prior beat, data packed or signed codes in slot order
    ('write', addr, data[, strb])      APB write
    ('read', addr)                     APB read, result (prdata, pslverr)
    ('irq',)                           sample the irq output, result 0 or 1
    ('drain',)                         wait for every output, result (beats so far, groups)
    ('reset',)                         rst_n pulse after a drain

    Returns the output beats (dicts with the m_out fields, plus tdata and
    tuser packed for the build), the per-event results and the final
    register state. The ordering rules are those of Runner.
    """
    run = Runner(build)
    for event in scenario:
        run.do(event)
    run.barrier('end')
    beats = []
    for beat in run.block.out:
        data, user = pack_out(beat, run.block.build)
        beats.append(dict(beat, tdata=data, tuser=user))
    return dict(out=beats, log=run.log, final=run.snapshot())


# stimulus helpers

def chan_beats(h, noise, slot, last_group, layers_max=LAYERS_MAX_DEF):
    # columns that h lacks are sent as zero
    count = beats_per_group(layers_max)
    beats = []
    for b in range(count):
        re, im = h[b % 8][b // 8] if b // 8 < len(h[b % 8]) else (0, 0)
        data = (re & 0xFFFF) | (im & 0xFFFF) << 16
        user = noise | (last_group << 16) | (slot << 17)
        beats.append(('chan', data, user, int(b == count - 1)))
    return beats


def samp_data(y):
    data = 0
    for a, (re, im) in enumerate(y):
        data |= ((re & 0xFFFF) | (im & 0xFFFF) << 16) << (32 * a)
    return data
