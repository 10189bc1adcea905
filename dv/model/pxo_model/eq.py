"""Bit-true model of pxo_eq."""

from dataclasses import dataclass

import numpy as np

from .common import RE_FRAC_W
from .mmse import rnd_v, sat_v

N_ANT = 4
N_LAYER = 4
N_SYM = 14
SC_PER_RB = 12

# DMRS subcarrier masks inside an RB per CDM group
DMRS_MASKS = {0: (0x555, 0xAAA), 1: (0x0C3, 0x30C, 0xC30)}

# Per-modulation constants: Qm, P, K, C2
QAM_CONST = {0: (2, 2, 5793, 8388608), 1: (4, 4, 12953, 1677722), 2: (6, 8, 26545, 399458),
             3: (8, 16, 53405, 98690)}


# Occasions and symbol groups

def occ_starts(desc):
    """Symbols that start an occasion, as ``pxo_occ_starts``."""
    starts = []
    skip = False
    for sym in range(N_SYM):
        if skip:
            skip = False
        elif desc.dmrs_sym_mask >> sym & 1:
            starts.append(sym)
            skip = bool(desc.dmrs_double)
    return starts


def occ_ends(desc):
    return [s + 1 if desc.dmrs_double else s for s in occ_starts(desc)]


def occ_count(desc):
    return len(occ_starts(desc))


def hold_group(desc, sym):
    """Group of a symbol in HOLD mode, as ``pxo_hold_group``."""
    seen = sum(1 for end in occ_ends(desc) if end < sym and end < N_SYM)
    group = 0 if seen == 0 else seen - 1
    count = occ_count(desc)
    if group >= count:
        group = 0 if count == 0 else count - 1
    return group


def used_groups(desc):
    """Groups that serve REs, as ``pxo_used_groups``: up to the group of the last PDSCH
    symbol, at most the occasion count."""
    last = desc.sym_start + desc.sym_count - (1 if desc.sym_count else 0)
    return min(hold_group(desc, min(last, N_SYM - 1)) + 1, occ_count(desc))


# Resource-element map

def data_re_mask(desc):
    """Bool (14, 12 rb_count): data REs of the allocation by the rules of the equalizer page."""
    n = SC_PER_RB * desc.rb_count
    rb = desc.rb_start + np.arange(n) // SC_PER_RB
    i = np.arange(n) % SC_PER_RB
    dmrs_mask = 0
    for group in range(desc.cdm_no_data):
        if group < len(DMRS_MASKS[desc.dmrs_type]):
            dmrs_mask |= DMRS_MASKS[desc.dmrs_type][group]
    mask = np.zeros((N_SYM, n), dtype=bool)
    for sym in range(desc.sym_start, desc.sym_start + desc.sym_count):
        if sym >= N_SYM:
            break
        skip = np.zeros(n, dtype=bool)
        if desc.dmrs_sym_mask >> sym & 1:
            skip |= (dmrs_mask >> i) & 1 == 1
        if desc.ssb_sym_mask >> sym & 1:
            skip |= (rb >= desc.ssb_rb_start) & (rb < desc.ssb_rb_start + desc.ssb_rb_count)
        for pattern in desc.rm:
            if not pattern["enable"] or not pattern["sym_mask"] >> sym & 1:
                continue
            period = pattern["rb_period"] or 1
            start = pattern["rb_start"]
            hit = (rb >= start) & (rb < start + pattern["rb_count"]) & ((rb - start) % period == 0)
            skip |= hit & ((pattern["sc_mask"] >> i) & 1 == 1)
        mask[sym] = ~skip
    return mask


# Drift rotation tables

def trig_tables():
    """COS[i] and SIN[i] = round(16384 cos/sin(2 pi i / 1024)), which have no ties."""
    i = np.arange(1024, dtype=np.float64)
    cos = np.round(16384.0 * np.cos(2 * np.pi * i / 1024)).astype(np.int64)
    sin = np.round(16384.0 * np.sin(2 * np.pi * i / 1024)).astype(np.int64)
    return cos, sin


COS, SIN = trig_tables()


def drift_index(sym, sc, s_g, e_g, drift, fft_code, n_rb):
    """Table index of the drift phase for symbols ``sym`` and carrier subcarriers ``sc``."""
    dh = 2 * np.asarray(sym, dtype=np.int64) - s_g - e_g
    step = (-dh * int(drift) * (1 << (6 - fft_code))) & 0xFFFFFFFF
    kc = np.asarray(sc, dtype=np.int64) - 6 * n_rb
    phi = (kc * step) & 0xFFFFFFFF
    return ((phi + (1 << 21)) & 0xFFFFFFFF) >> 22


# Max-log demapper

def amplitudes(qm):
    """Amplitude of each combination of the bits of one dimension (TS 38.211 section 5.1).

    Returns (m, bits): m (2^(qm/2),) odd integers, bits (2^(qm/2), qm/2) with bits[:, j]
    the dimension's bit j (b(2j) for the real part, b(2j + 1) for the imaginary part).
    """
    half = qm // 2
    codes = np.arange(1 << half)
    bits = (codes[:, None] >> np.arange(half)[None, :]) & 1
    c = 1 - 2 * bits
    if half == 1:
        m = c[:, 0]
    elif half == 2:
        m = c[:, 0] * (2 - c[:, 1])
    elif half == 3:
        m = c[:, 0] * (4 - c[:, 1] * (2 - c[:, 2]))
    else:
        m = c[:, 0] * (8 - c[:, 1] * (4 - c[:, 2] * (2 - c[:, 3])))
    return m.astype(np.int64), bits


def distance_terms(u, qm):
    """Dq of every bit of one dimension: int64 (..., qm/2), exact max-log in 1/256 units."""
    m, bits = amplitudes(qm)
    u = np.asarray(u, dtype=np.int64)
    dist = (u[..., None] - 256 * m) ** 2
    big = np.iinfo(np.int64).max
    out = []
    for j in range(qm // 2):
        one = np.where(bits[:, j] == 1, dist, big).min(axis=-1)
        zero = np.where(bits[:, j] == 0, dist, big).min(axis=-1)
        diff = one - zero
        if np.any(diff % 256):
            raise ArithmeticError("distance difference not a multiple of 256")
        out.append(diff // 256)
    return np.stack(out, axis=-1)


def llr_gain(sinr, llr_scale, qam):
    """G_v = min(rnd(sinr T, 12), 2^25 - 1) with T = rnd(llr_scale C2, 12)."""
    big_t = rnd_v(np.int64(llr_scale) * QAM_CONST[qam][3], 12)
    return np.minimum(rnd_v(np.asarray(sinr, dtype=np.int64) * big_t, 12), (1 << 25) - 1)


def demap(z_re, z_im, sinr, llr_scale, qam):
    """LLRs of layer estimates z' (..., 12 fraction bits): int64 (..., Qm), b(0) first."""
    qm, _, k, _ = QAM_CONST[qam]
    u_re = sat_v(rnd_v(np.asarray(z_re, dtype=np.int64) * k, 16), 16)
    u_im = sat_v(rnd_v(np.asarray(z_im, dtype=np.int64) * k, 16), 16)
    d_re = distance_terms(u_re, qm)
    d_im = distance_terms(u_im, qm)
    g = llr_gain(sinr, llr_scale, qam)[..., None]
    llr_re = sat_v(rnd_v(d_re * g, 20), 8)
    llr_im = sat_v(rnd_v(d_im * g, 20), 8)
    out = np.empty(np.shape(llr_re)[:-1] + (qm,), dtype=np.int64)
    out[..., 0::2] = llr_re
    out[..., 1::2] = llr_im
    return out


@dataclass
class SlotWeights:
    """Weight sets of one group: w_exp (n,), w_re/w_im (n, 4, 4) [offset, layer, antenna],
    sinr (n, 4), clamp (n,) bool (the set is flagged), for the allocation offsets 0 to n - 1,
    and flagged (n, 4) bool, the flagged pivots, when the model gives them."""

    w_exp: np.ndarray
    w_re: np.ndarray
    w_im: np.ndarray
    sinr: np.ndarray
    clamp: np.ndarray
    flagged: np.ndarray = None


@dataclass
class EqResult:
    """One slot through the equalizer.

    llrs: int64 (llr_count,) in stream order. re_count, fft_sat_count, sinr_sum (4,).
    sym, sc: symbol and carrier subcarrier of each data RE. z_re/z_im: the rotated layer
    estimates z' (re_count, layers) with 12 fraction bits. sinr: the weight set SINR of
    each RE and layer. wset_order: (group, offset) of the first read of every offset of
    every group, in the order of first reads.
    """

    llrs: np.ndarray
    re_count: int
    llr_count: int
    fft_sat_count: int
    sinr_sum: np.ndarray
    sym: np.ndarray
    sc: np.ndarray
    z_re: np.ndarray
    z_im: np.ndarray
    sinr: np.ndarray
    wset_order: list


def layer_estimates(w_re, w_im, w_exp, y_re, y_im, e_y):
    """z = sat(floor(sum_a w[v][a] y_a 2^E + 1/2), 16), E = w_exp + e_y + 12 - RE_FRAC_W.

    w: (n, L, 4), y: (n, 4) 19-bit REs, w_exp and e_y: (n,). Returns z_re, z_im (n, L).
    """
    acc_re = (w_re * y_re[:, None, :] - w_im * y_im[:, None, :]).sum(axis=-1)
    acc_im = (w_re * y_im[:, None, :] + w_im * y_re[:, None, :]).sum(axis=-1)
    big_e = (np.asarray(w_exp, dtype=np.int64) + np.asarray(e_y, dtype=np.int64)
             + 12 - RE_FRAC_W)[:, None]

    # A shift of 15 or more saturates any non-zero value, so 20 stands for all of them
    left = np.minimum(np.maximum(big_e, 0), 20)
    right = np.maximum(-big_e, 0)
    z_re = np.where(big_e >= 0, acc_re << left, rnd_v(acc_re, right))
    z_im = np.where(big_e >= 0, acc_im << left, rnd_v(acc_im, right))
    return sat_v(z_re, 16), sat_v(z_im, 16)


def rotate(z_re, z_im, index):
    c = COS[index]
    s = SIN[index]
    out_re = sat_v(rnd_v(z_re * c - z_im * s, 14), 16)
    out_im = sat_v(rnd_v(z_re * s + z_im * c, 14), 16)
    return out_re, out_im


def equalize_slot(desc, reb_re, reb_im, exponent, sat_count, weights, fft_code, n_rb, drift,
                  llr_scale):
    """Equalize and demap one descriptor.

    reb_re/reb_im: int64 (14, 4, N_sc) of the slot, exponent and sat_count (14,).
    weights: list of SlotWeights per group. drift: signed DRIFT, llr_scale: LLR_SCALE as
    sampled at the slot start.
    """
    layers = min(max(desc.layers, 1), N_LAYER)
    qm = QAM_CONST[desc.qam][0]
    mask = data_re_mask(desc)
    sym, offset = np.nonzero(mask)
    sc = offset + SC_PER_RB * desc.rb_start
    n_re = sym.size
    starts = occ_starts(desc)
    ends = occ_ends(desc)
    group_of = np.array([hold_group(desc, l) for l in range(N_SYM)], dtype=np.int64)
    group = group_of[sym]
    pdsch = range(desc.sym_start, min(desc.sym_start + desc.sym_count, N_SYM))
    fft_sat = min(int(sum(int(sat_count[l]) for l in pdsch)), 65535)

    # Gather y, e_y and the weight set of every data RE
    y_re = reb_re[sym, :, sc]
    y_im = reb_im[sym, :, sc]
    e_y = np.asarray(exponent, dtype=np.int64)[sym]
    w_re = np.zeros((n_re, N_LAYER, N_ANT), dtype=np.int64)
    w_im = np.zeros((n_re, N_LAYER, N_ANT), dtype=np.int64)
    w_exp = np.zeros(n_re, dtype=np.int64)
    sinr = np.zeros((n_re, N_LAYER), dtype=np.int64)
    for g in np.unique(group):
        pick = group == g
        k = offset[pick]
        wg = weights[g]
        w_re[pick] = wg.w_re[k]
        w_im[pick] = wg.w_im[k]
        w_exp[pick] = wg.w_exp[k]
        sinr[pick] = wg.sinr[k]

    # Layer estimates and drift rotation
    z_re, z_im = layer_estimates(w_re[:, :layers], w_im[:, :layers], w_exp, y_re, y_im, e_y)
    s_g = np.array(starts, dtype=np.int64)[group] if starts else np.zeros(n_re, dtype=np.int64)
    e_g = np.array(ends, dtype=np.int64)[group] if ends else np.zeros(n_re, dtype=np.int64)
    index = drift_index(sym, sc, s_g, e_g, drift, fft_code, n_rb)
    z_re, z_im = rotate(z_re, z_im, index[:, None])

    # Demap every layer
    llrs = demap(z_re, z_im, sinr[:, :layers], llr_scale, desc.qam)
    sinr_sum = np.zeros(N_LAYER, dtype=np.int64)
    sinr_sum[:layers] = np.minimum(sinr[:, :layers].sum(axis=0), (1 << 32) - 1)

    # First weight read of every offset of every group
    order = []
    seen = set()
    for g, k in zip(group.tolist(), offset.tolist()):
        if (g, k) not in seen:
            seen.add((g, k))
            order.append((g, k))
    return EqResult(llrs=llrs.reshape(-1), re_count=n_re, llr_count=n_re * layers * qm,
                    fft_sat_count=fft_sat, sinr_sum=sinr_sum, sym=sym, sc=sc, z_re=z_re,
                    z_im=z_im, sinr=sinr[:, :layers], wset_order=order)
