"""Double-precision twin of the receiver."""

import numpy as np

from .case import front_setup
from .front import run_front_double

N_SYM = 14


def front_twin(scenario, re, im):
    """REB contents in double precision: dict abs_slot -> complex (14, 4, N_sc)."""
    if len(front_setup(scenario)) != 1:
        raise ValueError("the twin takes one enable segment")
    slots = {}
    for (abs_slot, sym), values in run_front_double(scenario, re, im).items():
        grid = slots.setdefault(abs_slot, np.zeros((N_SYM, 4, values.shape[1]), complex))
        grid[sym] = values
    return slots


def noise_load(nv, noise_floor):
    """sigma^2 from the per-antenna noise variances nv (4,) and NOISE_FLOOR.

    The floor is in the format of the noise variance, whose exponent the channel estimator
    picks so that the largest mantissa has 16 bits, and the twin places it the same way.
    """
    nv = np.asarray(nv, dtype=np.float64)
    largest = nv.max()
    exponent = np.floor(np.log2(largest)) - 15 if largest > 0 else 0.0
    return max(nv.sum(), 4 * noise_floor * 2.0 ** exponent) / 4


def mmse_twin(h, sigma2, layers):
    """Unbiased MMSE weights and SINR in double precision.

    h: complex (n, 4, 4) indexed [set, layer, antenna] in absolute units, sigma2: (n,)
    noise load. Returns (w_u (n, layers, 4), sinr (n, layers), beta (n, layers)).
    """
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=np.float64), (np.shape(h)[0],))
    hm = np.transpose(np.asarray(h)[:, :layers, :], (0, 2, 1))
    gram = np.conj(np.transpose(hm, (0, 2, 1))) @ hm
    a = gram + np.asarray(sigma2)[:, None, None] * np.eye(layers)[None]
    w = np.linalg.solve(a, np.conj(np.transpose(hm, (0, 2, 1))))
    beta = np.real(np.einsum("nva,nav->nv", w, hm))
    w_u = w / beta[:, :, None]
    with np.errstate(divide="ignore"):
        sinr = beta / (1 - beta)
    return w_u, sinr, beta


def drift_phase(sym, sc, s_g, e_g, drift, n_fft, n_rb):
    """Exact drift angle in turns, -kc (dh / 2) (d / 2^16) / N."""
    dh = 2 * np.asarray(sym) - s_g - e_g
    kc = np.asarray(sc) - 6 * n_rb
    return -kc * (dh / 2.0) * (drift / 2.0 ** 16) / n_fft


def eq_twin(w_u, y, turns):
    """Layer estimates z = W_u y rotated by the drift angle: w_u (n, L, 4), y (n, 4)."""
    z = np.einsum("nva,na->nv", w_u, y)
    return z * np.exp(2j * np.pi * np.asarray(turns))[:, None]


def evm_db(z, x):
    """EVM in dB of estimates z against unit-energy symbols x (same shape)."""
    err = np.mean(np.abs(np.asarray(z) - np.asarray(x)) ** 2)
    ref = np.mean(np.abs(np.asarray(x)) ** 2)
    return 10 * np.log10(err / ref) if err > 0 else -np.inf


def measured_sinr_db(z, x):
    """Mean post-equalization SINR per layer in dB from the error of z against x: (L,)."""
    err = np.mean(np.abs(np.asarray(z) - np.asarray(x)) ** 2, axis=0)
    return 10 * np.log10(1.0 / err)


# Error budget: the twin with chosen fixed-point stages of the page arithmetic

MMSE_STAGES = ("gram", "floor", "ldl", "solve", "weights")


def _bitlen_float(x):
    """bitlen(floor(x)) for non-negative floats."""
    x = np.asarray(x, dtype=np.float64)
    with np.errstate(divide="ignore"):
        return np.where(x >= 1, np.floor(np.log2(np.maximum(x, 1))) + 1, 0).astype(np.int64)


def _round_parts(z, on):
    """Round the real and imaginary parts to integers when ``on``."""
    if not on:
        return z
    return np.floor(np.real(z) + 0.5) + 1j * np.floor(np.imag(z) + 0.5)


def _clip_parts(z, width, on):
    if not on:
        return z
    limit = float((1 << (width - 1)) - 1)
    return np.clip(np.real(z), -limit, limit) + 1j * np.clip(np.imag(z), -limit, limit)


def _recip_float(d, on):
    """(1/d, k) with k = floor(log2 d), through the page's recip() when ``on``."""
    from .mmse import recip

    d = np.asarray(d, dtype=np.float64)
    if not on:
        return 1.0 / d, np.floor(np.log2(d)).astype(np.int64)
    d_int = np.clip(np.floor(d + 0.5), 1, (1 << 24) - 1).astype(np.int64)
    r, k = recip(d_int)
    return r.astype(np.float64) * 2.0 ** (-(23 + k)), k


def mmse_staged(h, h_exp, sigma2, layers, stages=()):
    """Unbiased MMSE weights of the pxo_mmse page in floating point, with the rounding of
    each stage named in ``stages`` applied and every other stage exact.

    h: complex (n, 4, 4) [set, layer, antenna] in absolute units, h_exp: the group's channel
    exponent, which fixes the integer units, sigma2: noise load (scalar or (n,)). Stages are
    "gram" (block scaling of A and B), "floor" (the pivot floor), "ldl"
    (reciprocal, multipliers, Schur update), "solve" (substitutions and diagonal scaling) and "weights" (bias, unbiasing and
    the 16-bit output). Returns w_u (n, layers, 4) in absolute units.
    """
    stages = set(stages)
    gram_q = "gram" in stages
    ldl_q = "ldl" in stages
    solve_q = "solve" in stages
    out_q = "weights" in stages
    n = np.shape(h)[0]
    hu = np.asarray(h)[:, :layers, :] / 2.0 ** h_exp
    s = np.broadcast_to(np.asarray(sigma2, dtype=np.float64), (n,)) / 2.0 ** (2 * h_exp)

    # Block scaling
    g = np.einsum("nia,nja->nij", np.conj(hu), hu)
    m_g = np.max(np.real(np.einsum("nii->ni", g)), axis=1)
    with np.errstate(divide="ignore"):
        b_s = np.where(s > 0, np.floor(np.log2(np.where(s > 0, s, 1))) + 1, -(1 << 30))
    p = np.maximum(_bitlen_float(m_g), b_s.astype(np.int64))
    e = p - 21
    e_b = -((-p) // 2) - 21
    scale = 2.0 ** (-e)[:, None, None]
    a = _round_parts(g * scale, gram_q)
    s_n = _round_parts(s * 2.0 ** (-e), gram_q)
    a = a + s_n[:, None, None] * np.eye(layers)[None]
    b = _round_parts(np.conj(hu) * 2.0 ** (-e_b)[:, None, None], gram_q)

    # LDL factorization
    diagonal = np.real(np.einsum("nii->ni", a))
    big_s = np.tril(a)
    l_mat = np.zeros_like(a)
    inv_d = np.zeros((n, layers))
    k = np.zeros((n, layers), dtype=np.int64)
    for j in range(layers):
        d = np.real(big_s[:, j, j])
        if "floor" in stages:
            floor = np.maximum(256.0, np.floor(diagonal[:, j] / 4096))
            d = np.where(d < floor, floor, d)
        inv_d[:, j], k[:, j] = _recip_float(np.maximum(d, 2.0 ** -60), ldl_q)
        for i in range(j + 1, layers):
            l_mat[:, i, j] = _clip_parts(_round_parts(big_s[:, i, j] * inv_d[:, j] * 2.0 ** 18,
                                                      ldl_q), 26, ldl_q) / 2.0 ** 18
        old = big_s.copy()
        for kk in range(j + 1, layers):
            for i in range(kk, layers):
                prod = l_mat[:, i, j] * np.conj(old[:, kk, j])
                value = old[:, i, kk] - _round_parts(prod, ldl_q)
                if i == kk:
                    value = np.real(value) + 0j
                big_s[:, i, kk] = _clip_parts(value, 24, ldl_q)

    # Solve the antenna columns and the unit columns
    f = np.minimum(k.min(axis=1), 21)
    x = np.zeros((n, 4 + layers, layers), dtype=complex)
    x[:, :4, :] = np.transpose(b, (0, 2, 1))
    for v in range(layers):
        x[:, 4 + v, v] = 1 << 21
    for j in range(layers - 1):
        for i in range(j + 1, layers):
            prod = l_mat[:, i, j, None] * x[:, :, j]
            x[:, :, i] = _clip_parts(x[:, :, i] - _round_parts(prod, solve_q), 32, solve_q)
    y = np.zeros_like(x)
    for j in range(layers):
        factor = (inv_d[:, j] * 2.0 ** f)[:, None]
        y[:, :, j] = _clip_parts(_round_parts(x[:, :, j] * factor, solve_q), 32, solve_q)
    for j in range(layers - 1, 0, -1):
        for i in range(j):
            prod = np.conj(l_mat[:, j, i, None]) * y[:, :, j]
            y[:, :, i] = _clip_parts(y[:, :, i] - _round_parts(prod, solve_q), 32, solve_q)
    w = np.transpose(y[:, :4, :], (0, 2, 1))
    q = np.maximum(np.real(np.stack([y[:, 4 + v, v] for v in range(layers)], axis=1)), 0)

    # Bias and unbiased weights
    e_v = s[:, None] * q * 2.0 ** (2 - f - e)[:, None]
    if out_q:
        e_v = np.minimum(np.floor(e_v + 0.5), 2.0 ** 23)
        beta = np.maximum(2.0 ** 23 - e_v, 2.0 ** 11)
    else:
        beta = 2.0 ** 23 - e_v
    inv_beta, _ = _recip_float(beta, out_q)
    u = _round_parts(w * (inv_beta * 2.0 ** 23)[:, :, None], out_q)
    unit = 2.0 ** (-(p // 2) - h_exp - f)[:, None, None]
    if not out_q:
        return u * unit

    # Output scaling to 16 bits with one exponent per set
    big = np.max(np.maximum(np.abs(np.real(u)), np.abs(np.imag(u))).reshape(n, -1), axis=1)
    t = _bitlen_float(big) - 15
    raw = t - p // 2 - h_exp - f
    w_exp = np.clip(raw, -128, 127)
    shift = np.clip(t + w_exp - raw, -16, 48)
    out = _clip_parts(_round_parts(u * 2.0 ** (-shift)[:, None, None], True), 16, True)
    return out * 2.0 ** w_exp[:, None, None]
