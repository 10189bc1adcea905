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
