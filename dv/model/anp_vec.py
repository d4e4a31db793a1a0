import numpy as np

import anp_model as m

I64 = np.int64
QAM1024 = 4
AXIS_POINTS = (2, 4, 8, 16, 32)
NORM = np.array((46341, 20724, 10112, 5026, 2510), I64)
SEED = np.array([m.SEED.get(i, 0) for i in range(64)], I64)
ENERGY = (2, 10, 42, 170, 682)
PED_UNIT_MAX = 15


def z_width(qam1024, layers_max=4):
    return 22 + int(bool(qam1024)) + int(layers_max > 4)


# fixed-point helpers on int64 arrays

def rnd(x, k):
    return (x + np.left_shift(I64(1), k - 1)) >> k


def sat(x, n):
    return np.clip(x, -(1 << (n - 1)), (1 << (n - 1)) - 1)


def bitlen(x):
    # exact for x below 2^53
    return np.where(x > 0, np.frexp(x.astype(np.float64))[1], 0).astype(I64)


def isqrt(x):
    r = np.floor(np.sqrt(x.astype(np.float64))).astype(I64)
    r = np.where(r * r > x, r - 1, r)
    r = np.where((r + 1) * (r + 1) <= x, r + 1, r)
    return r


def rsqrt(x):
    s = (34 - bitlen(x)) // 2
    m_ = np.where(s >= 0, np.left_shift(x, np.maximum(s, 0) * 2), x >> np.maximum(-s, 0) * 2)
    y = SEED[m_ >> 28]
    mm = m_ >> 17
    for _ in range(2):
        t = (y * y) >> 16
        w = (mm * t) >> 15
        d = np.maximum(0, 3 * (1 << 16) - w)
        y = (y * d) >> 17
    return y, s


# qr unit, one configuration for the whole batch

def qr(h, noise, layers, antennas, mods, noise_exp=0, qam1024=False, step_bits=None, layers_max=4):
    """h is (B, 8, L, 2) int64 with L at least the job's layers, noise (B,)
    int64, noise_exp a scalar or (B,). layers_max sizes the entry as the build does.

    step_bits (A, Q, R) replaces the build's column-step arithmetic for
    experiments: A more fraction bits in the working matrix, Q more in q'
    than in the stored q, R more in t than in the stored r. The default build
    is (0, 0, 0) and the 1024-QAM build (0, 0, T_EXTRA_BITS).
    """
    if step_bits is None:
        step_bits = (0, 0, m.t_extra_bits(qam1024))
    extra_a, extra_q, extra_r = step_bits
    assert extra_r <= extra_a + 2
    size = m.check_layers_max(layers_max)
    batch = h.shape[0]
    rows = np.arange(batch)
    a24 = np.zeros((batch, m.qr_rows(size), size, 2), I64)
    noise_exp = np.broadcast_to(np.asarray(noise_exp, I64), (batch,))
    assert qam1024 or not noise_exp.any()
    sigma = isqrt(np.left_shift(noise, 26 - noise_exp))
    for l in range(layers):
        c = NORM[mods[l]]
        a24[:, :antennas, l, :] = rnd(h[:, :antennas, l, :] * c, 8)
        a24[:, 8 + l, l, 0] = rnd(sigma * c, 16)

    t = a24 >> 8
    power = (t * t).sum(axis=(1, 3))[:, :layers].max(axis=1)
    weak = (a24[:, :, :layers, :] != 0).any(axis=(1, 2, 3))
    g = np.where(power > 0, (28 - bitlen(power)) // 2, np.where(weak, m.G_WEAK, 0))
    shift = g[:, None, None, None] + extra_a - 6
    up = np.left_shift(a24, np.maximum(shift, 0))
    down = rnd(a24, np.maximum(-shift, 1))
    work_w = 18 + extra_a
    a = sat(np.where(shift >= 0, up, down), work_w)
    a_norm = a.copy()
    nu = (a * a).sum(axis=(1, 3))
    bias = np.stack([a[:, 8 + l, l, 0] ** 2 >> (4 + 2 * extra_a) for l in range(size)], axis=1)

    null_norm = m.NULL_NORM << (2 * extra_a)
    dot_shift = 16 + extra_a + extra_q - extra_r
    store_shift = 16 + extra_a + extra_q
    project_shift = 12 + extra_q + extra_r - extra_a
    remaining = np.zeros((batch, size), bool)
    remaining[:, :layers] = True
    perm = np.tile(np.arange(size, dtype=I64), (batch, 1))
    q_all = np.zeros((batch, size, m.qr_rows(size), 2), I64)
    r_row = np.zeros((batch, size, size, 2), I64)
    r_diag = np.zeros((batch, size), I64)
    beta = np.zeros((batch, size), I64)
    rho = np.zeros((batch, size), I64)
    big = np.iinfo(I64).max
    for k in range(layers):
        p = np.argmin(np.where(remaining, nu, big), axis=1)
        perm[:, k] = p
        remaining[rows, p] = False
        col = a[rows, :, p, :]
        n = (col * col).sum(axis=(1, 2))
        live = n >= null_norm
        y, s = rsqrt(np.maximum(n, 1))
        prod = col * y[:, None, None]
        q_shift = (18 - s)[:, None, None]
        q_all[:, k] = np.where(live[:, None, None], sat(rnd(prod, q_shift), 16), 0)
        q = np.where(live[:, None, None], sat(rnd(prod, q_shift - extra_q), 16 + extra_q), 0)
        diag = np.clip(rnd((q * col).sum(axis=(1, 2)), store_shift), 0, (1 << 15) - 1)
        r_diag[:, k] = diag

        # row k of r as stored, and t as the projection takes it
        qr_, qi = q[:, :, 0, None], q[:, :, 1, None]
        ar, ai = a[..., 0], a[..., 1]
        dot_re = (qr_ * ar + qi * ai).sum(axis=1)
        dot_im = (qr_ * ai - qi * ar).sum(axis=1)
        keep = remaining & live[:, None]
        r_row[:, k, :, 0] = np.where(keep, sat(rnd(dot_re, store_shift), 16), 0)
        r_row[:, k, :, 1] = np.where(keep, sat(rnd(dot_im, store_shift), 16), 0)
        t_re = np.where(keep, sat(rnd(dot_re, dot_shift), 16 + extra_r), 0)
        t_im = np.where(keep, sat(rnd(dot_im, dot_shift), 16 + extra_r), 0)

        # projection
        pr = qr_ * t_re[:, None, :] - qi * t_im[:, None, :]
        pi = qr_ * t_im[:, None, :] + qi * t_re[:, None, :]
        a[..., 0] = sat(ar - rnd(pr, project_shift), work_w)
        a[..., 1] = sat(ai - rnd(pi, project_shift), work_w)
        nu = np.maximum(0, nu - np.left_shift(t_re * t_re + t_im * t_im, 4 + 2 * extra_a - 2 * extra_r))
        beta[:, k] = np.minimum(bias[rows, p], diag * diag)
        rho[:, k] = diag * diag - beta[:, k]

    r_full = np.zeros((batch, size, size, 2), I64)
    for k in range(layers):
        for j in range(k + 1, layers):
            r_full[:, k, j] = r_row[rows, k, perm[:, j]]

    ped_unit = np.zeros(batch, I64)
    if qam1024:
        unit = np.clip(11 + noise_exp - bitlen(noise) - 2 * g, 0, PED_UNIT_MAX)
        ped_unit = np.where(noise == 0, 0, unit)
    ns_mant = np.full(batch, 0xFFFF, I64)
    ns_exp = np.zeros(batch, I64)
    y, s = rsqrt(np.maximum(noise, 1))
    ns_mant = np.where(noise == 0, ns_mant, np.minimum((y * y) >> 16, 0xFFFF))
    ns_exp = np.where(noise == 0, ns_exp, 41 + 2 * g - 2 * s - noise_exp + ped_unit - m.coarse_of(layers))
    return dict(q=q_all, r_diag=r_diag, r_full=r_full, perm=perm, beta=beta, rho=rho,
                ns_mant=ns_mant, ns_exp=ns_exp, exponent=g, ped_unit=ped_unit, a_norm=a_norm,
                work_bits=extra_a)


def rotate(entry, y, layers, antennas, qam1024=False, width=None):
    """y is (B, 8, 2); returns z (B, 4, 2) in step order, (B, 8, 2) in the 8-layer build.

    width, when given, replaces the build's z width for experiments.
    """
    size = entry['q'].shape[1]
    q = entry['q'][:, :, :antennas, :]
    yr = y[:, None, :antennas, 0]
    yi = y[:, None, :antennas, 1]
    re = (q[..., 0] * yr + q[..., 1] * yi).sum(axis=2)
    im = (q[..., 0] * yi - q[..., 1] * yr).sum(axis=2)
    shift = (14 - entry['exponent'])[:, None]
    z = np.zeros((y.shape[0], size, 2), I64)
    width = width or z_width(qam1024, size)
    z[:, :layers, 0] = sat(rnd(re, shift), width)[:, :layers]
    z[:, :layers, 1] = sat(rnd(im, shift), width)[:, :layers]
    return z


def detection_view(entry, z, layers):
    """Context fields in detection order as arrays."""
    steps = [layers - 1 - j for j in range(layers)]
    view = dict(r_diag=entry['r_diag'][:, steps], beta=entry['beta'][:, steps],
                rho=entry['rho'][:, steps], perm=entry['perm'][:, steps], z=z[:, steps],
                ped_unit=entry['ped_unit'], ns_mant=entry['ns_mant'], ns_exp=entry['ns_exp'],
                layers_max=entry['q'].shape[1])
    r_off = {}
    for j in range(layers):
        for jj in range(j):
            r_off[(j, jj)] = entry['r_full'][:, layers - 1 - j, layers - 1 - jj]
    view['r_off'] = r_off
    return view


# search, fixed point or floating point with the same tree

def _order(s0, up, s_max):
    order = [s0]
    for d in range(2, 2 * s_max + 1, 2):
        for s in ((s0 + d, s0 - d) if up else (s0 - d, s0 + d)):
            if -s_max <= s <= s_max:
                order.append(s)
    return order


def _order_table():
    # child symbols by modulation, nearest-point index, side and rank, 0 past the last point
    table = np.zeros((len(AXIS_POINTS), 32, 2, 32), I64)
    for mod, points in enumerate(AXIS_POINTS):
        s_max = points - 1
        for index in range(points):
            for up in (0, 1):
                order = _order(-s_max + 2 * index, up, s_max)
                table[mod, index, up, :len(order)] = order
    return table


ORDER = _order_table()


def axis_orders(points, count):
    mod = AXIS_POINTS.index(points)
    return ORDER[mod, :points, :, :count]


def narrow_flag(layers, k, mod_top):
    return mod_top != QAM1024 and layers == 2 and k >= 2 * AXIS_POINTS[mod_top] ** 2


def level_caps(layers, k, mod_top, narrow_rule=True, caps=(8, 4)):
    out = []
    narrow = narrow_rule and narrow_flag(layers, k, mod_top)
    for level in range(2 * layers):
        if level < 2:
            out.append(caps[0])
        elif level == 2 and narrow:
            out.append(2)
        else:
            out.append(caps[1])
    return out


def detection_mods(view, mod):
    """Modulation per vector and detection index from one code or a code per layer."""
    perm = view['perm']
    if np.ndim(mod) == 0:
        return np.full(perm.shape, int(mod), I64)
    return np.asarray(mod, I64)[perm]


def search(view, layers, k, mod, exact=True, caps=None, qam1024=False, width=None):
    """K-best over the detection-order view.

    mod is one modulation code for every layer or a list of codes in layer
    order. caps, when given, replaces the child caps of every level, and
    width the build's u width. Returns
    ped (B, K), invalid (B, K) and x (B, K, L, 2) of the final list, L being
    the build's layers (at least 4 for a floating-point view).
    """
    batch = view['z'].shape[0]
    size = view.get('layers_max', max(m.LAYERS_MAX_DEF, layers))
    mods = detection_mods(view, mod)
    points_all = np.asarray(AXIS_POINTS, I64)[mods]
    if caps is None:
        narrow = np.zeros(batch, bool)
        if layers == 2:
            top = mods[:, 0]
            narrow = (top != QAM1024) & (k >= 2 * points_all[:, 0] ** 2)
        cap_levels = []
        for level in range(2 * layers):
            cap = np.full(batch, 8 if level < 2 else 4, I64)
            if level == 2:
                cap = np.where(narrow, 2, cap)
            cap_levels.append(cap)
    else:
        cap_levels = [np.full(batch, c, I64) for c in caps]
    shift = m.PED_SHIFT - view.get('ped_unit', np.zeros(batch, I64))[:, None, None] + m.coarse_of(layers)
    width_sat = width or z_width(qam1024, size)
    dtype = I64 if exact else np.float64
    ped = np.zeros((batch, k), dtype)
    invalid = np.ones((batch, k), bool)
    invalid[:, 0] = False
    x = np.zeros((batch, k, size, 2), I64)
    u_im = np.zeros((batch, k), dtype)
    t_values = np.arange(-30, 31, 2)
    rows = np.arange(batch)[:, None]

    for level in range(2 * layers):
        j, imag = divmod(level, 2)
        if imag:
            v0 = u_im
            carry = u_im
        else:
            ur = np.broadcast_to(view['z'][:, None, j, 0], (batch, k)).astype(dtype)
            ui = np.broadcast_to(view['z'][:, None, j, 1], (batch, k)).astype(dtype)
            for jj in range(j):
                rr = view['r_off'][(j, jj)][:, None, 0]
                ri = view['r_off'][(j, jj)][:, None, 1]
                xr = x[:, :, jj, 0]
                xi = x[:, :, jj, 1]
                ur = ur - (rr * xr - ri * xi)
                ui = ui - (rr * xi + ri * xr)
            if exact:
                ur, ui = sat(ur, width_sat), sat(ui, width_sat)
            v0, carry = ur, ui
        points = points_all[:, j, None]
        s_max = points - 1
        r = view['r_diag'][:, j, None]
        beta = view['beta'][:, j, None]
        rho = view['rho'][:, j, None]
        w = v0 * r
        inside = np.abs(t_values) <= s_max[..., None] - 1
        count = (inside & (w[..., None] > rho[..., None] * t_values)).sum(axis=-1)
        s0 = -s_max + 2 * count
        up = (w > rho * s0).astype(I64)
        children = np.minimum(cap_levels[level], points_all[:, j])
        width = int(children.max())
        s = ORDER[mods[:, j, None], count, up][..., :width]
        e = v0[..., None] - r[..., None] * s
        delta = e * e + beta[..., None] * (s_max[..., None] ** 2 - s * s)
        if exact:
            child_ped = np.minimum(0xFFFF, ped[..., None] + np.minimum(0xFFFF, delta >> shift))
        else:
            child_ped = ped[..., None] + delta
        child_invalid = invalid[..., None] | (np.arange(width) >= children[:, None, None])

        flat_ped = child_ped.reshape(batch, -1)
        flat_invalid = child_invalid.reshape(batch, -1)
        key = np.where(flat_invalid, np.inf if not exact else 0x10000, flat_ped)
        pick = np.argsort(key, axis=1, kind='stable')[:, :k]
        keep = pick.shape[1]
        parent = pick // width
        rank = pick % width
        new_ped = np.full((batch, k), 0xFFFF if exact else np.inf, dtype)
        new_invalid = np.ones((batch, k), bool)
        new_ped[:, :keep] = flat_ped[rows, pick]
        new_invalid[:, :keep] = flat_invalid[rows, pick]
        new_ped[:, :keep] = np.where(new_invalid[:, :keep], 0xFFFF if exact else np.inf, new_ped[:, :keep])
        new_x = np.zeros_like(x)
        new_x[:, :keep] = x[rows, parent]
        new_x[:, :keep, j, imag] = s[rows, parent, rank]
        new_u = np.zeros_like(u_im)
        new_u[:, :keep] = carry[rows, parent]
        ped, invalid, x, u_im = new_ped, new_invalid, new_x, new_u
    return ped, invalid, x


# floating-point reference QR with the same pivot rule

def float_qr(h, sigma2, mods):
    """h (B, M, N) complex in unit-energy symbol scale, sigma2 (B,).

    Returns the detection view in grid units plus q (B, M+N, N) for rotation.
    """
    batch, antennas, layers = h.shape
    c = np.array([1 / np.sqrt(ENERGY[mods[l]]) for l in range(layers)])
    a = np.zeros((batch, antennas + layers, layers), complex)
    a[:, :antennas] = h * c
    for l in range(layers):
        a[:, antennas + l, l] = np.sqrt(sigma2) * c[l]
    bias = (np.sqrt(sigma2)[:, None] * c[None, :]) ** 2
    rows = np.arange(batch)
    nu = (np.abs(a) ** 2).sum(axis=1)
    remaining = np.ones((batch, layers), bool)
    perm = np.zeros((batch, layers), I64)
    q = np.zeros((batch, antennas + layers, layers), complex)
    r = np.zeros((batch, layers, layers), complex)
    r_cols = np.zeros((batch, layers, layers), complex)
    beta = np.zeros((batch, layers))
    rho = np.zeros((batch, layers))
    for k in range(layers):
        p = np.argmin(np.where(remaining, nu, np.inf), axis=1)
        perm[:, k] = p
        remaining[rows, p] = False
        col = a[rows, :, p]
        norm = np.sqrt((np.abs(col) ** 2).sum(axis=1))
        qk = col / np.where(norm > 0, norm, 1)[:, None]
        q[:, :, k] = qk
        r[:, k, k] = norm
        proj = np.einsum('bi,bil->bl', qk.conj(), a)
        proj = np.where(remaining, proj, 0)
        r_cols[:, k] = proj
        a = a - qk[:, :, None] * proj[:, None, :]
        nu = (np.abs(a) ** 2).sum(axis=1)
        beta[:, k] = np.minimum(bias[rows, p], norm ** 2)
        rho[:, k] = norm ** 2 - beta[:, k]
    for k in range(layers):
        for j in range(k + 1, layers):
            r[:, k, j] = r_cols[rows, k, perm[:, j]]
    return dict(q=q, r=r, perm=perm, beta=beta, rho=rho, antennas=antennas)


def float_view(fq, y):
    layers = fq['r'].shape[1]
    z = np.einsum('bik,bi->bk', fq['q'][:, :fq['antennas']].conj(), y)
    steps = [layers - 1 - j for j in range(layers)]
    zz = z[:, steps]
    view = dict(r_diag=fq['r'][:, steps, steps].real, beta=fq['beta'][:, steps], rho=fq['rho'][:, steps],
                perm=fq['perm'][:, steps], z=np.stack([zz.real, zz.imag], axis=-1))
    r_off = {}
    for j in range(layers):
        for jj in range(j):
            v = fq['r'][:, layers - 1 - j, layers - 1 - jj]
            r_off[(j, jj)] = np.stack([v.real, v.imag], axis=-1)
    view['r_off'] = r_off
    return view


def layer_symbols(view, x, layers):
    """ML symbols (B, layers, 2) in layer order from slot 0 of the final list."""
    out = np.zeros((x.shape[0], layers, 2), I64)
    rows = np.arange(x.shape[0])
    for j in range(layers):
        out[rows, view['perm'][:, j]] = x[:, 0, j]
    return out


def axis_label_table(points):
    b = points.bit_length() - 1
    table = np.zeros(2 * points, I64)
    for s in range(-(points - 1), points, 2):
        bits = m.axis_bits(s, b)
        table[s + points] = sum(bit << n for n, bit in enumerate(bits))
    return table


def bit_errors(sym_a, sym_b, points):
    table = axis_label_table(points)
    diff = table[sym_a + points] ^ table[sym_b + points]
    total = np.zeros(diff.shape, I64)
    for n in range(points.bit_length() - 1):
        total += (diff >> n) & 1
    return total.sum(axis=(-1, -2))


# llr magnitudes from a final list

def _label_table():
    # axis label per modulation and symbol + 31, bit n is a_n
    table = np.zeros((len(AXIS_POINTS), 64), I64)
    for mod, points in enumerate(AXIS_POINTS):
        b = points.bit_length() - 1
        for s in range(-(points - 1), points, 2):
            table[mod, s + 31] = sum(bit << n for n, bit in enumerate(m.axis_bits(s, b)))
    return table


LABEL = _label_table()
LABEL_BITS = np.array([points.bit_length() - 1 for points in AXIS_POINTS], I64)


def list_bits(view, x, layers, mod):
    """Label bits of every list entry, (B, K, layers, 2, 5) in detection order, and their mask."""
    mods = detection_mods(view, mod)[:, :layers]
    labels = LABEL[mods[:, None, :, None], x[:, :, :layers, :] + 31]
    bits = (labels[..., None] >> np.arange(5)) & 1
    used = np.arange(5) < LABEL_BITS[mods][:, None, :, None, None]
    return bits, np.broadcast_to(used, bits.shape)


def llr_magnitudes(view, ped, invalid, x, layers, mod, scale):
    """Unclipped LLR magnitudes and counter-hypothesis positions per label bit."""
    bits, used = list_bits(view, x, layers, mod)
    batch, k = ped.shape
    differ = (bits != bits[:, :1]) & ~invalid[:, :, None, None, None]
    differ[:, 0] = False
    has = differ.any(axis=1)
    first = np.argmax(differ, axis=1)
    counter = np.take_along_axis(ped[:, :, None, None, None], first[:, None], axis=1)[:, 0]
    delta = counter - ped[:, 0, None, None, None]
    mant = view['ns_mant'][:, None, None, None]
    exp = view['ns_exp'][:, None, None, None]
    mag = (delta * mant * scale + np.left_shift(I64(1), exp + 3)) >> (exp + 4)
    return mag, has & used[:, 0], bits, used[:, 0]


def llr_values(view, mag, has, x, layers, mod, b, qam1024, clip):
    """Signed LLRs of vector b in m_out slot order with BIT_ORDER 1, clipped to clip."""
    stride = 10 if qam1024 else 8
    out = [0] * (x.shape[2] * stride)
    mods = detection_mods(view, mod)
    for j in range(layers):
        layer = int(view['perm'][b, j])
        bits = LABEL_BITS[mods[b, j]]
        for axis in (0, 1):
            label = LABEL[mods[b, j], x[b, 0, j, axis] + 31]
            for n in range(bits):
                size = min(int(mag[b, j, axis, n]), clip) if has[b, j, axis, n] else clip
                out[stride * layer + axis * bits + n] = -size if (label >> n) & 1 else size
    return out


# diagnosis: column steps in floating point

def float_column_steps(entry, layers):
    """The entry with q, R, beta and rho from a floating-point QR of the same
    working matrix in the same pivot order, rounded to the stored formats."""
    batch = entry['q'].shape[0]
    rows = np.arange(batch)
    extra_a = entry['work_bits']
    work = (entry['a_norm'][..., 0] + 1j * entry['a_norm'][..., 1]) / 2 ** (17 + extra_a)
    perm = entry['perm']
    q_f, r_f = np.linalg.qr(np.stack([work[rows, :, perm[:, k]] for k in range(layers)], axis=2))
    diag = np.diagonal(r_f, axis1=1, axis2=2)
    phase = np.where(np.abs(diag) > 0, diag / np.maximum(np.abs(diag), 1e-300), 1)
    q_f = q_f * phase.conj()[:, None, :]
    r_f = r_f * phase[:, :, None]
    out = dict(entry)
    out['q'] = np.zeros_like(entry['q'])
    out['q'][:, :layers] = sat(np.round(np.stack([q_f.real, q_f.imag], -1) * 2 ** 14), 16).astype(I64).transpose(0, 2, 1, 3)
    r_int = sat(np.round(np.stack([r_f.real, r_f.imag], -1) * 2 ** 15), 16).astype(I64)
    steps = np.arange(layers)
    out['r_full'] = np.zeros_like(entry['r_full'])
    out['r_full'][:, :layers, :layers] = r_int
    out['r_diag'] = np.zeros_like(entry['r_diag'])
    out['r_diag'][:, :layers] = np.clip(r_int[:, steps, steps, 0], 0, (1 << 15) - 1)
    size = perm.shape[1]
    bias = np.stack([entry['a_norm'][:, 8 + l, l, 0] ** 2 >> (4 + 2 * extra_a) for l in range(size)], axis=1)
    square = out['r_diag'] ** 2
    out['beta'] = np.where(np.arange(size) < layers, np.minimum(np.take_along_axis(bias, perm, axis=1), square), 0)
    out['rho'] = square - out['beta']
    return out
