"""Bit-true model of pxo_mmse."""

import numpy as np

N_ANT = 4
N_LAYER = 4
D_FLOOR = 256
UNIT = 1 << 21


# Integer helpers shared by the back-end units

def bitlen(x):
    """Number of bits of a non-negative int64 array (bitlen(0) = 0)."""
    x = np.asarray(x, dtype=np.int64)
    _, e = np.frexp(x.astype(np.float64))
    e = e.astype(np.int64)

    # Correct the float rounding near powers of two
    e = np.where((e > 0) & (e <= 62) & ((np.int64(1) << np.clip(e - 1, 0, 62)) > x), e - 1, e)
    e = np.where((e >= 0) & (e < 62) & (x >= (np.int64(1) << np.clip(e, 0, 62))), e + 1, e)
    return np.where(x > 0, e, 0)


def rnd_v(x, s):
    """rnd(x, s) with an element-wise shift s >= 0."""
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    if np.any(s < 0):
        raise ValueError("negative rounding shift")
    big = s >= 63
    low = (s == 63) & (x < -(np.int64(1) << np.int64(62)))
    s = np.minimum(s, 62)
    bias = np.where(s > 0, np.left_shift(np.int64(1), np.maximum(s - 1, 0)), 0)

    # Round a shift of 63 or more without overflow, to 0 except below -2^62 at 63
    return np.where(big, np.where(low, -1, 0), (x + bias) >> s)


def sh_v(x, t):
    """sh(x, t): rnd(x, t) for t > 0, a left shift by -t for t <= 0, element-wise."""
    x = np.asarray(x, dtype=np.int64)
    t = np.asarray(t, dtype=np.int64)
    right = rnd_v(x, np.maximum(t, 0))
    left_by = np.minimum(np.maximum(-t, 0), 62)
    left = np.where(x == 0, 0, x << left_by)
    if np.any((t < 0) & (x != 0) & (np.abs(x) >= (np.int64(1) << np.maximum(62 - left_by, 0)))):
        raise OverflowError("left shift leaves 63 bits")
    return np.where(t > 0, right, left)


def sat_v(x, w):
    limit = (1 << (w - 1)) - 1
    return np.clip(x, -limit, limit)


# Reciprocal table and recip()

def recip_table():
    """RECIP_TABLE[i] = floor(2^29 / (1025 + 2 i) + 1/2), i = 0 to 511, in integers."""
    d = 1025 + 2 * np.arange(512, dtype=np.int64)
    return ((1 << 30) + d) // (2 * d)


RECIP_TABLE = recip_table()


def recip(d):
    """(r, k) with 1/d close to r 2^-(23 + k), for int64 arrays 1 <= d < 2^24."""
    d = np.asarray(d, dtype=np.int64)
    if np.any((d < 1) | (d >= 1 << 24)):
        raise ValueError("recip operand outside 1 to 2^24 - 1")
    k = bitlen(d) - 1
    m = d << (23 - k)
    y0 = RECIP_TABLE[(m >> 14) & 0x1FF]
    t = m * y0
    u = rnd_v((np.int64(1) << 43) - t, 19)
    r = rnd_v(y0 * u, 19)
    return r, k


# Complex helpers on (re, im) pairs

def cmul(a_re, a_im, b_re, b_im):
    return a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re


def cmul_conj_b(a_re, a_im, b_re, b_im):
    """a x conj(b)."""
    return a_re * b_re + a_im * b_im, a_im * b_re - a_re * b_im


def mmse_sets(h_re, h_im, h_exp, nv, nv_exp, noise_floor, layers):
    """Weight sets of a batch of n channel sets, as the pxo_mmse page computes them.

    h_re, h_im: int64 (n, 4, 4) indexed [set, layer, antenna]. h_exp, nv_exp, noise_floor,
    layers: (n,) or scalars. nv: (n, 4). Returns a dict with the ``wset_t`` fields w_exp
    (n,), w_re and w_im (n, 4, 4) [set, layer, antenna], sinr (n, 4), the clamp flag (n,)
    and the intermediate P, E, F and n_m.
    """
    h_re = np.array(h_re, dtype=np.int64).reshape(-1, N_LAYER, N_ANT)
    h_im = np.array(h_im, dtype=np.int64).reshape(-1, N_LAYER, N_ANT)
    n = h_re.shape[0]
    h_exp = np.broadcast_to(np.asarray(h_exp, dtype=np.int64), (n,)).copy()
    nv_exp = np.broadcast_to(np.asarray(nv_exp, dtype=np.int64), (n,)).copy()
    nv = np.broadcast_to(np.asarray(nv, dtype=np.int64).reshape(-1, N_ANT), (n, N_ANT))
    noise_floor = np.broadcast_to(np.asarray(noise_floor, dtype=np.int64), (n,))
    layers = np.clip(np.broadcast_to(np.asarray(layers, dtype=np.int64), (n,)), 1, 4)

    # Accept: inactive layers zeroed
    active = np.arange(N_LAYER)[None, :] < layers[:, None]
    h_re = np.where(active[:, :, None], h_re, 0)
    h_im = np.where(active[:, :, None], h_im, 0)

    # Gram matrix, lower triangle, exact
    g_re = np.zeros((n, N_LAYER, N_LAYER), dtype=np.int64)
    g_im = np.zeros((n, N_LAYER, N_LAYER), dtype=np.int64)
    for i in range(N_LAYER):
        for j in range(i + 1):
            # conj(h[i][a]) x h[j][a]
            re = (h_re[:, i] * h_re[:, j] + h_im[:, i] * h_im[:, j]).sum(axis=1)
            im = (h_re[:, i] * h_im[:, j] - h_im[:, i] * h_re[:, j]).sum(axis=1)
            g_re[:, i, j] = re
            g_im[:, i, j] = im

    # Noise load and floor
    n_m = np.maximum(nv.sum(axis=1), 4 * noise_floor)
    e_s = nv_exp - 2 - 2 * h_exp

    # Block scaling
    diag = np.stack([g_re[:, v, v] for v in range(N_LAYER)], axis=1)
    m_g = np.where(active, diag, 0).max(axis=1)
    b_g = bitlen(m_g)
    b_s = np.where(n_m > 0, bitlen(n_m) + e_s, np.iinfo(np.int64).min // 2)
    p = np.maximum(b_g, b_s)
    e = p - 21
    e_b = -((-p) // 2) - 21
    shift_g = np.minimum(e, 40)
    s_n = np.where(n_m > 0, sh_v(n_m, np.minimum(e - e_s, 24)), 0)
    a_re = np.zeros_like(g_re)
    a_im = np.zeros_like(g_im)
    for i in range(N_LAYER):
        for j in range(i):
            a_re[:, i, j] = sh_v(g_re[:, i, j], shift_g)
            a_im[:, i, j] = sh_v(g_im[:, i, j], shift_g)
        a_re[:, i, i] = np.where(active[:, i], sh_v(g_re[:, i, i], shift_g) + s_n, UNIT)
    shift_b = np.minimum(e_b, 24)[:, None, None]
    b_re = sh_v(h_re, shift_b)
    b_im = sh_v(-h_im, shift_b)

    # LDL factorization, S starts as the lower triangle of A
    s_re = a_re.copy()
    s_im = a_im.copy()
    l_re = np.zeros_like(g_re)
    l_im = np.zeros_like(g_im)
    r = np.zeros((n, N_LAYER), dtype=np.int64)
    k = np.zeros((n, N_LAYER), dtype=np.int64)
    clamped = np.zeros((n, N_LAYER), dtype=bool)
    pivot = np.zeros((n, N_LAYER), dtype=np.int64)
    for j in range(N_LAYER):
        # Floor each pivot against its own scaled diagonal element, noise load included
        floor = np.maximum(D_FLOOR, a_re[:, j, j] >> 12)
        d = s_re[:, j, j]
        low = active[:, j] & (d < floor)
        clamped[:, j] = low
        d = np.where(low, floor, d)
        pivot[:, j] = d
        r[:, j], k[:, j] = recip(d)
        for i in range(j + 1, N_LAYER):
            l_re[:, i, j] = sat_v(rnd_v(s_re[:, i, j] * r[:, j], 5 + k[:, j]), 26)
            l_im[:, i, j] = sat_v(rnd_v(s_im[:, i, j] * r[:, j], 5 + k[:, j]), 26)
        old_re = s_re.copy()
        old_im = s_im.copy()
        for kk in range(j + 1, N_LAYER):
            for i in range(kk, N_LAYER):
                p_re, p_im = cmul_conj_b(l_re[:, i, j], l_im[:, i, j], old_re[:, kk, j], old_im[:, kk, j])
                s_re[:, i, kk] = sat_v(old_re[:, i, kk] - rnd_v(p_re, 18), 24)
                if i == kk:
                    s_im[:, i, kk] = 0
                else:
                    s_im[:, i, kk] = sat_v(old_im[:, i, kk] - rnd_v(p_im, 18), 24)

    # Flag pivots that are clamped or within the rounding bound of their row of L^-1
    row_norm = rounding_bound(l_re, l_im)
    flagged = active & (clamped | ((pivot << 15) < row_norm))
    clamp = flagged.any(axis=1)
    b_flag = np.where(flagged, bitlen(pivot), 0).max(axis=1)

    # Solve eight columns: four antennas of B, then four unit vectors
    f = k.min(axis=1)
    x_re = np.zeros((n, 8, N_LAYER), dtype=np.int64)
    x_im = np.zeros((n, 8, N_LAYER), dtype=np.int64)
    for c in range(N_ANT):
        x_re[:, c, :] = b_re[:, :, c]
        x_im[:, c, :] = b_im[:, :, c]
    for v in range(N_LAYER):
        x_re[:, N_ANT + v, v] = UNIT

    # Forward substitution
    for j in range(N_LAYER - 1):
        for i in range(j + 1, N_LAYER):
            p_re, p_im = cmul(l_re[:, i, j, None], l_im[:, i, j, None], x_re[:, :, j], x_im[:, :, j])
            x_re[:, :, i] = sat_v(x_re[:, :, i] - rnd_v(p_re, 18), 32)
            x_im[:, :, i] = sat_v(x_im[:, :, i] - rnd_v(p_im, 18), 32)

    # Diagonal scaling
    y_re = np.zeros_like(x_re)
    y_im = np.zeros_like(x_im)
    for j in range(N_LAYER):
        shift = (23 + k[:, j] - f)[:, None]
        y_re[:, :, j] = sat_v(rnd_v(x_re[:, :, j] * r[:, j, None], shift), 32)
        y_im[:, :, j] = sat_v(rnd_v(x_im[:, :, j] * r[:, j, None], shift), 32)

    # Backward substitution
    for j in range(N_LAYER - 1, 0, -1):
        for i in range(j):
            p_re, p_im = cmul_conj_b(y_re[:, :, j], y_im[:, :, j], l_re[:, j, i, None], l_im[:, j, i, None])
            y_re[:, :, i] = sat_v(y_re[:, :, i] - rnd_v(p_re, 18), 32)
            y_im[:, :, i] = sat_v(y_im[:, :, i] - rnd_v(p_im, 18), 32)

    # w[v][a] from the antenna columns, q_v from the unit columns
    w_re = np.transpose(y_re[:, :N_ANT, :], (0, 2, 1))
    w_im = np.transpose(y_im[:, :N_ANT, :], (0, 2, 1))
    q = np.maximum(np.stack([y_re[:, N_ANT + v, v] for v in range(N_LAYER)], axis=1), 0)

    # Bias and SINR
    shift_e = (f + e - 2 - e_s)[:, None]
    product = n_m[:, None] * q
    shift_e = np.where(product == 0, 0, shift_e)
    e_v = np.minimum(sh_v(product, shift_e), 1 << 23)
    beta = np.maximum((1 << 23) - e_v, 1 << 11)

    # A flagged set adds 2^b times the diagonal of the inverse to the reported error
    c_v = np.where(b_flag[:, None] == 0, 0,
                   sh_capped(q, (f - 2 - b_flag)[:, None], 1 << 23))
    e_report = np.minimum(e_v + c_v, 1 << 23)
    r_e, k_e = recip(np.maximum(e_report, 1))
    sinr_coded = np.clip(rnd_v(r_e, np.maximum(k_e - 4, 0)) - 16, 0, 65535)
    sinr = np.where((e_report == 0) | (k_e < 4), 65535, sinr_coded)
    sinr = np.where(active, sinr, 0)
    r_b, k_b = recip(beta)
    u_re = rnd_v(w_re * r_b[:, :, None], k_b[:, :, None])
    u_im = rnd_v(w_im * r_b[:, :, None], k_b[:, :, None])
    u_re = np.where(active[:, :, None], u_re, 0)
    u_im = np.where(active[:, :, None], u_im, 0)

    # Output scaling to 16 bits with one exponent
    big = np.maximum(np.abs(u_re).reshape(n, -1).max(axis=1), np.abs(u_im).reshape(n, -1).max(axis=1))
    t = bitlen(big) - 15
    raw = t - (p // 2) - h_exp - f
    w_exp = np.clip(raw, -128, 127)
    shift_o = np.clip(t + w_exp - raw, -16, 48)[:, None, None]
    out_re = sat_v(sh_v(u_re, shift_o), 16)
    out_im = sat_v(sh_v(u_im, shift_o), 16)
    zero = big == 0
    w_exp = np.where(zero, 0, w_exp)
    out_re = np.where(zero[:, None, None], 0, out_re)
    out_im = np.where(zero[:, None, None], 0, out_im)
    return dict(w_exp=w_exp, w_re=out_re, w_im=out_im, sinr=sinr, clamp=clamp, p=p, e=e, f=f,
                n_m=n_m, clamped=clamped.any(axis=1), flagged=flagged, b=b_flag)


def sh_capped(x, t, cap):
    """min(sh(x, t), cap) for non-negative x, without overflow on a large left shift."""
    x = np.asarray(x, dtype=np.int64)
    t = np.broadcast_to(np.asarray(t, dtype=np.int64), x.shape)
    right = np.minimum(rnd_v(x, np.maximum(t, 0)), cap)
    left_by = np.minimum(np.maximum(-t, 0), 62)
    too_big = (x > 0) & ((left_by >= 62) | (x >= (np.int64(cap) >> np.minimum(left_by, 62)) + 1))
    left = np.where(too_big, cap, np.minimum(x << np.where(too_big, 0, left_by), cap))
    return np.where(t > 0, right, left)


def rounding_bound(l_re, l_im):
    """N_j of every pivot: the squared norm of row j of L^-1 from the multipliers at 9
    fraction bits, in units of 2^-18, as (n, 4)."""
    n = l_re.shape[0]
    t_re = rnd_v(l_re, 9)
    t_im = rnd_v(l_im, 9)
    m_re = np.zeros((n, N_LAYER, N_LAYER), dtype=np.int64)
    m_im = np.zeros((n, N_LAYER, N_LAYER), dtype=np.int64)
    for j in range(N_LAYER):
        m_re[:, j, j] = 1 << 9
        for c in range(j):
            sum_re = np.zeros(n, dtype=np.int64)
            sum_im = np.zeros(n, dtype=np.int64)
            for kk in range(c, j):
                p_re, p_im = cmul(t_re[:, j, kk], t_im[:, j, kk], m_re[:, kk, c], m_im[:, kk, c])
                sum_re += rnd_v(p_re, 9)
                sum_im += rnd_v(p_im, 9)
            m_re[:, j, c] = sat_v(-sum_re, 20)
            m_im[:, j, c] = sat_v(-sum_im, 20)
    return (m_re * m_re + m_im * m_im).sum(axis=2)


def mmse_weight_set(h, h_exp, nv, nv_exp, noise_floor, layers):
    """One weight set, in the form of the MMSE unit test.

    h: h[v][a] as (re, im) ints. Returns (w_exp, w[v][a] as (re, im) ints, sinr[4], clamp).
    """
    h_re = np.array([[h[v][a][0] for a in range(N_ANT)] for v in range(N_LAYER)], dtype=np.int64)
    h_im = np.array([[h[v][a][1] for a in range(N_ANT)] for v in range(N_LAYER)], dtype=np.int64)
    out = mmse_sets(h_re[None], h_im[None], [h_exp], [nv], [nv_exp], [noise_floor], [layers])
    w = [[(int(out["w_re"][0, v, a]), int(out["w_im"][0, v, a])) for a in range(N_ANT)]
         for v in range(N_LAYER)]
    return (int(out["w_exp"][0]), w, [int(x) for x in out["sinr"][0]], int(out["clamp"][0]))
