"""Bit-true model of pxo_chest and its double-precision twin."""

import math
from dataclasses import dataclass

import numpy as np

from .common import RE_FRAC_W, RE_W
from .dmrs import combos, gold_rho, occasions
from .eq import occ_starts, used_groups
from .fram import effective_backoff
from .mmse import bitlen, rnd_v, sat_v

SC_PER_RB = 12

# Per DMRS type: REs per RB and group, pairs per RB, subcarriers per pair, group offset step
TYPE_CONST = {0: dict(R=6, Q_RB=3, S=4, D=1), 1: dict(R=4, Q_RB=2, S=6, D=2)}

# Delay windows of sets 0 to 3 and 4 to 7 in seconds, their centre words and design SNRs
WINDOWS = ((-0.3e-6, 3.0e-6), (-0.2e-6, 1.2e-6))
CENTRE_WORD = (42467, 15729)
DESIGN_SNR_DB = (50.0, 30.0, 20.0, 10.0)
NOISE_SNR_DB = 60.0
SCS_HZ = 30e3
FFT_CODES = {512: 0, 1024: 1, 2048: 2, 4096: 3}

# Design profile: tap spacing, exponential decay constants and floor
PROFILE_STEP_S = 2e-9
PROFILE_RMS_S = (100e-9, 300e-9, 1000e-9)
PROFILE_FLOOR_DB = 20.0

# Interpolator rows: x_min, x_half, X and the row base per Qw
ROW_LAYOUT = {0: dict(x_min=-1, x_half=lambda q: 2 * q - 1, X=lambda q: 4 * q - 2,
                      base={3: 0, 6: 7, 8: 20}),
              1: dict(x_min=-4, x_half=lambda q: 3 * q - 3, X=lambda q: 6 * q - 5,
                      base={2: 37, 4: 45, 6: 59, 8: 79})}
ROM_ROWS = 105
NOISE_LENGTHS = {0: (6, 12, 16), 1: (4, 8, 12, 16, 20, 24, 28, 32)}

# Noise windows with at most four REs of a cover predict with complex rows
COMPLEX_NOISE_LENGTHS = {0: (6,), 1: (4, 8)}

# DMRS scale K = round(2^15 / (sqrt(2) beta)) by CDM groups without data
DMRS_SCALE = {1: 23170, 2: 16384, 3: 13378}


# Coefficient tables, generated here from the formulas of the unit page

def re_positions(dmrs_type, count):
    """Subcarrier offset of RE i of a group from the group's RE 0, i = 0 to count - 1."""
    i = np.arange(count)
    if dmrs_type == 0:
        return 4 * (i // 2) + 2 * (i % 2)
    return 6 * (i // 2) + (i % 2)


def design_profile(window):
    """Tap delays and normalized powers of the design profile of a delay window."""
    low, high = window
    count = int(round((high - low) / PROFILE_STEP_S))
    tau = low + PROFILE_STEP_S * (np.arange(count) + 0.5)
    q = np.zeros(count)
    for rho in PROFILE_RMS_S:
        e = np.where(tau >= 0, np.exp(-np.maximum(tau, 0.0) / rho), 0.0)
        q += e / e.sum()
    w = q / q.sum() + 10 ** (-PROFILE_FLOOR_DB / 10) / count
    return tau, w / w.sum()


def correlation(d, window):
    """Real part of the design profile's correlation at d subcarriers, centred on the window."""
    tau, w = design_profile(window)
    centre = (window[0] + window[1]) / 2
    d = np.asarray(d, dtype=np.float64)[..., None]
    return (w * np.cos(2 * np.pi * SCS_HZ * d * (tau - centre))).sum(axis=-1)


def interpolator_row(dmrs_type, qw, x, window, snr_db):
    """Wiener coefficients (double) of the first port at offset x from 2 Qw REs."""
    p = re_positions(dmrs_type, 2 * qw)
    s = (-1.0) ** np.arange(2 * qw)
    r_zz = correlation(p[:, None] - p[None, :], window) * (1 + np.outer(s, s))
    r_zz += 10 ** (-snr_db / 10) * np.eye(2 * qw)
    return np.linalg.solve(r_zz, correlation(x - p, window))


def noise_row(dmrs_type, length, window):
    """Predictor (double) of RE length/2 - 1 of the combined value from the other REs."""
    p = re_positions(dmrs_type, length)
    s = (-1.0) ** np.arange(length)
    target = length // 2 - 1
    others = np.array([i for i in range(length) if i != target])
    full = correlation(p[:, None] - p[None, :], window) * (1 + np.outer(s, s))
    r_zz = full[np.ix_(others, others)] + 10 ** (-NOISE_SNR_DB / 10) * np.eye(others.size)
    c = np.zeros(length)
    c[others] = np.linalg.solve(r_zz, full[others, target])
    return c


def noise_row_complex(dmrs_type, length, window):
    """Complex predictor (double) of RE length/2 - 1 from the other REs, designed with the
    full correlation of the narrow window's profile, centred on ``window``."""
    tau, w = design_profile(WINDOWS[1])
    centre = (window[0] + window[1]) / 2

    def rc(d):
        d = np.asarray(d, dtype=np.float64)[..., None]
        return (w * np.exp(-2j * np.pi * SCS_HZ * d * (tau - centre))).sum(axis=-1)

    p = re_positions(dmrs_type, length)
    s = (-1.0) ** np.arange(length)
    target = length // 2 - 1
    others = np.array([i for i in range(length) if i != target])
    r_full = rc(p[:, None] - p[None, :]) * (1 + np.outer(s, s))
    r_zz = r_full[np.ix_(others, others)] + 10 ** (-NOISE_SNR_DB / 10) * np.eye(others.size)
    rhs = rc(p[others] - p[target]) * (1 + s[others] * s[target])
    c = np.zeros(length, dtype=complex)
    c[others] = np.conj(np.linalg.solve(r_zz, rhs))
    return c


def q313(c):
    return np.round(np.asarray(c) * 8192.0).astype(np.int64)


def build_tables():
    """Interpolator ROM (8, 105, 16) in Q3.13 and its double rows, noise rows per
    (window, type, length) as (real parts a in Q3.13, imaginary parts b in Q3.13, W, complex
    double coefficients). Real rows have b = 0."""
    rom = np.zeros((8, ROM_ROWS, 16), dtype=np.int64)
    rom_double = np.zeros((8, ROM_ROWS, 16))
    for wiener_set in range(8):
        window = WINDOWS[wiener_set // 4]
        snr = DESIGN_SNR_DB[wiener_set % 4]
        for dmrs_type, layout in ROW_LAYOUT.items():
            for qw, base in layout["base"].items():
                for x in range(layout["x_min"], layout["x_half"](qw) + 1):
                    c = interpolator_row(dmrs_type, qw, x, window, snr)
                    row = base + x - layout["x_min"]
                    rom_double[wiener_set, row, :2 * qw] = c
                    rom[wiener_set, row, :2 * qw] = q313(c)
    noise = {}
    for w_index, window in enumerate(WINDOWS):
        for dmrs_type, lengths in NOISE_LENGTHS.items():
            for length in lengths:
                if length in COMPLEX_NOISE_LENGTHS[dmrs_type]:
                    c = noise_row_complex(dmrs_type, length, window)
                else:
                    c = noise_row(dmrs_type, length, window).astype(complex)
                a_q = q313(c.real)
                b_q = q313(c.imag)
                weight = int(np.round(4096.0 / (1 + np.sum((a_q / 8192.0) ** 2)
                                                + np.sum((b_q / 8192.0) ** 2))))
                noise[(w_index, dmrs_type, length)] = (a_q, b_q, weight, c)
    return rom, rom_double, noise


_TABLES = {}


def tables():
    if not _TABLES:
        _TABLES["rom"], _TABLES["rom_double"], _TABLES["noise"] = build_tables()
    return _TABLES["rom"], _TABLES["rom_double"], _TABLES["noise"]


# Derotation

QUARTER = np.round(32767.0 * np.sin(2 * np.pi * np.arange(1025) / 4096)).astype(np.int64)


def rotation(phi):
    """(CS, SN) of a phase in 2^-20 turns, from the quarter-wave table."""
    i = ((np.asarray(phi, dtype=np.int64) + 128) >> 8) % 4096
    q = i // 1024
    r = i % 1024
    a = QUARTER[1024 - r]
    b = QUARTER[r]
    cs = np.select([q == 0, q == 1, q == 2], [a, -b, -a], b)
    sn = np.select([q == 0, q == 1, q == 2], [b, a, -b], -a)
    return cs, sn


def theta_word(backoff, fft_code, wiener_set):
    n = 9 + fft_code
    return (int(backoff) * (1 << (20 - n)) + CENTRE_WORD[wiener_set // 4]) % (1 << 20)


def group_position(dmrs_type, group, j):
    """Allocation subcarrier pos(j) of RE j of a CDM group."""
    j = np.asarray(j, dtype=np.int64)
    if dmrs_type == 0:
        return 4 * (j // 2) + 2 * (j % 2) + group
    return 6 * (j // 2) + (j % 2) + 2 * group


# Occasion intake

@dataclass
class Store:
    """Stored values of one occasion per combo: s_re, s_im (J, 4) of 19 bits, with the store
    exponent E_s (the beats' exponent E less 3) and the peak."""

    s_re: list
    s_im: list
    exponent: int
    peak: int


def intake(desc, occasion, theta, order):
    const = TYPE_CONST[desc.dmrs_type]
    n_re = const["R"] * desc.rb_count
    k = group_position(desc.dmrs_type, occasion.group, occasion.re)
    cs, sn = rotation((k * theta) % (1 << 20))
    cs = cs[:, None]
    sn = sn[:, None]
    s_re_all = sat_v(rnd_v(occasion.ls_re * cs - occasion.ls_im * sn, 15), RE_W)
    s_im_all = sat_v(rnd_v(occasion.ls_re * sn + occasion.ls_im * cs, 15), RE_W)
    magnitude = np.bitwise_or.reduce(np.concatenate([np.abs(s_re_all).ravel(),
                                                     np.abs(s_im_all).ravel(), [0]]))
    s_re = []
    s_im = []
    for g, t in order:
        pick = (occasion.group == g) & (occasion.td == t)
        re = np.zeros((n_re, 4), dtype=np.int64)
        im = np.zeros((n_re, 4), dtype=np.int64)
        re[occasion.re[pick]] = s_re_all[pick]
        im[occasion.re[pick]] = s_im_all[pick]
        if pick.sum() != n_re:
            raise ValueError("combo (%d, %d) has %d of %d REs" % (g, t, pick.sum(), n_re))
        s_re.append(re)
        s_im.append(im)
    return Store(s_re=s_re, s_im=s_im, exponent=occasion.exponent - RE_FRAC_W,
                 peak=int(bitlen(np.array([magnitude]))[0]))


# Segments and the noise walk

def segments(desc):
    """Allocation RB segments [r0, r1) of the PRG size."""
    if desc.prg_size == 2:
        return [(0, desc.rb_count)]
    if desc.prg_size not in (0, 1):
        raise ValueError("prg_size %d is not defined" % desc.prg_size)
    size = 2 if desc.prg_size == 0 else 4
    starts = [r for r in range(desc.rb_count)
              if r == 0 or (desc.rb_start + r + desc.ref_rb) % size == 0]
    return [(s, e) for s, e in zip(starts, starts[1:] + [desc.rb_count])]


def noise_length(desc):
    const = TYPE_CONST[desc.dmrs_type]
    n_re = const["R"] * desc.rb_count
    limit = 16 if desc.dmrs_type == 0 else 32
    if desc.prg_size == 0:
        limit = min(limit, 12 if desc.dmrs_type == 0 else 8)
    elif desc.prg_size == 1:
        limit = min(limit, 24 if desc.dmrs_type == 0 else 16)
    return min(limit, n_re)


def noise_windows(desc, length):
    const = TYPE_CONST[desc.dmrs_type]
    starts = []
    for r0, r1 in segments(desc):
        w = const["R"] * r0
        while w + length <= const["R"] * r1 and len(starts) < 512:
            starts.append(w)
            w += 2
    return np.array(starts, dtype=np.int64)


def noise(desc, store, wiener_set):
    """(nv (4,), nv_exp) of a group from combo 0 of its occasion."""
    length = noise_length(desc)
    a, b, weight, _ = tables()[2][(wiener_set // 4, desc.dmrs_type, length)]
    starts = noise_windows(desc, length)
    if starts.size == 0:
        return np.zeros(4, dtype=np.int64), 0
    s_re = store.s_re[0]
    s_im = store.s_im[0]
    taps = starts[:, None] + np.arange(length)[None, :]
    sums = []

    # The second prediction uses the row reversed and conjugated
    for (ca, cb), target in (((a, b), length // 2 - 1), ((a[::-1], -b[::-1]), length // 2)):
        j = starts + target
        p_re = np.einsum("i,wia->wa", ca, s_re[taps]) - np.einsum("i,wia->wa", cb, s_im[taps])
        p_im = np.einsum("i,wia->wa", ca, s_im[taps]) + np.einsum("i,wia->wa", cb, s_re[taps])
        r_re = rnd_v(s_re[j] * 8192 - p_re, 12)
        r_im = rnd_v(s_im[j] * 8192 - p_im, 12)
        sums.append(rnd_v((r_re * r_re + r_im * r_im) * weight, 12))
    per_window = sums[0] + sums[1]
    count = starts.size
    k = 1 << (count.bit_length() - 1)
    total = per_window[:k].sum(axis=0)
    sh = max(0, int(bitlen(np.array([total.max()]))[0]) - 16)
    nv = np.minimum(rnd_v(total, sh), 65535)
    nv_exp = sh - 2 - int(math.log2(2 * k)) + 2 * store.exponent - 1 - int(desc.dmrs_double)
    return nv, nv_exp


# Frames

def frame_windows(desc):
    """Per allocation subcarrier k: window first pair w and pair count Qw."""
    const = TYPE_CONST[desc.dmrs_type]
    n = SC_PER_RB * desc.rb_count
    w = np.zeros(n, dtype=np.int64)
    qw = np.zeros(n, dtype=np.int64)
    for r0, r1 in segments(desc):
        q0 = const["Q_RB"] * r0
        q1 = const["Q_RB"] * r1
        width = min(8, q1 - q0)
        k = np.arange(SC_PER_RB * r0, SC_PER_RB * r1)
        w[k] = np.minimum(np.maximum(k // const["S"] - 4, q0), q1 - width)
        qw[k] = width
    return w, qw


def frame_rows(desc, group, w, qw, rom):
    """Coefficients (n, 16) of a group's combo for every subcarrier, mirrored where needed."""
    const = TYPE_CONST[desc.dmrs_type]
    layout = ROW_LAYOUT[desc.dmrs_type]
    n = w.size
    k = np.arange(n)
    x = k - const["S"] * w - const["D"] * group
    coeff = np.zeros((n, 16), dtype=rom.dtype)
    for width in np.unique(qw):
        pick = qw == width
        x_half = layout["x_half"](int(width))
        mirror = pick & (x > x_half)
        xm = np.where(mirror, layout["X"](int(width)) - x, x)
        if np.any(pick & ((xm < layout["x_min"]) | (xm > x_half))):
            raise ValueError("interpolator offset outside the stored rows")
        rows = rom[layout["base"][int(width)] + xm[pick] - layout["x_min"]]
        span = 2 * int(width)
        flipped = rows.copy()
        flipped[:, :span] = rows[:, :span][:, ::-1]
        coeff[pick] = np.where(mirror[pick][:, None], flipped, rows)
    return coeff


def gather(values, w, span=16):
    """values (J, 4) at REs 2w + i for i < 16, zero past the end: (n, 16, 4)."""
    index = 2 * w[:, None] + np.arange(span)[None, :]
    inside = index < values.shape[0]
    out = values[np.minimum(index, values.shape[0] - 1)]
    return np.where(inside[:, :, None], out, 0)


@dataclass
class GroupSets:
    h_exp: np.ndarray
    h_re: np.ndarray
    h_im: np.ndarray
    nv_exp: np.ndarray
    nv: np.ndarray


def group_sets(desc, store, theta, wiener_set, order, per_layer):
    rom = tables()[0][wiener_set]
    n = SC_PER_RB * desc.rb_count
    layers = min(max(desc.layers, 1), 4)
    w, qw = frame_windows(desc)
    k = np.arange(n)
    cs, sn = rotation((k * theta) % (1 << 20))
    scale = DMRS_SCALE[desc.cdm_no_data]
    u_re = rnd_v(scale * cs, 15)[:, None]
    u_im = rnd_v(scale * sn, 15)[:, None]
    even = (np.arange(16) % 2 == 0)[None, :, None]
    shift = store.peak + 2
    h_re = np.zeros((n, 4, 4), dtype=np.int64)
    h_im = np.zeros((n, 4, 4), dtype=np.int64)
    for v in range(layers):
        combo, f = per_layer[v]
        g, _ = order[combo]
        coeff = frame_rows(desc, g, w, qw, rom)[:, :, None]
        s_re = gather(store.s_re[combo], w)
        s_im = gather(store.s_im[combo], w)
        a_re = np.where(even, coeff * s_re, 0).sum(axis=1)
        a_im = np.where(even, coeff * s_im, 0).sum(axis=1)
        b_re = np.where(even, 0, coeff * s_re).sum(axis=1)
        b_im = np.where(even, 0, coeff * s_im).sum(axis=1)
        sign = -1 if f else 1
        p_re = rnd_v(a_re + sign * b_re, 12)
        p_im = rnd_v(a_im + sign * b_im, 12)
        h_re[:, v, :] = sat_v(rnd_v(p_re * u_re + p_im * u_im, shift), 16)
        h_im[:, v, :] = sat_v(rnd_v(p_im * u_re - p_re * u_im, shift), 16)
    h_exp = store.exponent + store.peak - 14 - int(desc.dmrs_double)
    return h_exp, h_re, h_im


# Automatic set choice

SEL_DS_THR_RESET = 0xF8D6FCC5
SEL_SNR_THR_RESET = 0x000E141D
CHEST_AUTO = 1 << 3


def occasion_measurements(occasion, order):
    """(N0, power (4,), corr_re, corr_im) of combo 0 of an occasion from its beats."""
    g, t = order[0]
    pick = (occasion.group == g) & (occasion.td == t)
    z_re = occasion.ls_re[pick]
    z_im = occasion.ls_im[pick]
    power = rnd_v(z_re * z_re + z_im * z_im, 16).sum(axis=0)
    corr_re = int(rnd_v(z_re[2:] * z_re[:-2] + z_im[2:] * z_im[:-2], 16).sum())
    corr_im = int(rnd_v(z_im[2:] * z_re[:-2] - z_re[2:] * z_im[:-2], 16).sum())
    return int(pick.sum()), power, corr_re, corr_im


def half_log(x):
    """L(x): twice log2(x) rounded down to a half, for x >= 1."""
    x = int(x)
    bits = x.bit_length()
    below = (x >> (bits - 2)) & 1 if bits >= 2 else 0
    return 2 * (bits - 1) + below


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def choose_set(dmrs_type, count, power, corr_re, corr_im, exponent, nv, nv_exp,
               ds_thr=SEL_DS_THR_RESET, snr_thr=SEL_SNR_THR_RESET):
    """(set, narrow, m) of the automatic choice from one occasion's figures."""
    figures = choice_figures(dmrs_type, count, power, corr_re, corr_im, exponent, nv, nv_exp,
                             ds_thr, snr_thr)
    return figures["set"], figures["narrow"], figures["m"]


def choice_figures(dmrs_type, count, power, corr_re, corr_im, exponent, nv, nv_exp,
                   ds_thr=SEL_DS_THR_RESET, snr_thr=SEL_SNR_THR_RESET):
    """The automatic choice with the figures of the SEL_* registers: set, narrow, m, p, sh,
    c_re and c_im."""
    total = int(np.sum(power))
    sh = max(0, total.bit_length() - 15)
    p = total >> sh
    c_re = max(-32767, min(32767, corr_re >> sh))
    c_im = max(-32767, min(32767, corr_im >> sh))
    t_ds = (ds_thr >> (16 * dmrs_type)) & 0xFFFF
    narrow = p > 0 and (c_re * c_re + c_im * c_im) * (1 << 16) >= t_ds * p * p
    noise_sum = int(np.sum(nv))
    if total == 0 or count == 0:
        m = -128
    elif noise_sum == 0:
        m = 127
    else:
        m = (half_log(total) - half_log(count) + 20 + 4 * exponent - half_log(noise_sum)
             - 2 * nv_exp)
        m = min(max(m, -128), 127)
    t0, t1, t2 = (signed8(snr_thr >> shift) for shift in (0, 8, 16))
    index = 0 if m >= t0 else 1 if m >= t1 else 2 if m >= t2 else 3
    return dict(set=(4 + index if narrow else index), narrow=bool(narrow), m=m, p=p, sh=sh,
                c_re=c_re, c_im=c_im)


def sel_registers(choice):
    """SEL_STATUS, SEL_DS_MEAS and SEL_DS_CORR after an automatic choice, by address."""
    status = (choice["chosen"] | 1 << 3 | int(choice["narrow"]) << 4 | (choice["m"] & 0xFF) << 8
              | (choice["measured_slot"] & 0x7FFF) << 16)
    return {0x148: status, 0x14C: (choice["p"] & 0xFFFF) | (choice["sh"] & 0xFFFF) << 16,
            0x150: (choice["c_re"] & 0xFFFF) | (choice["c_im"] & 0xFFFF) << 16}


def meas_registers(meas):
    """MEAS_* registers after the measurement report of one occasion, by address."""
    regs = {0x100: (meas["abs_slot"] & 0x7FFF) | (meas["occ"] & 3) << 16
            | (meas["exponent"] & 0xFF) << 24,
            0x104: meas["count"] & 0x7FF,
            0x118: (meas["corr_re"] >> 4) & 0xFFFFFFFF,
            0x11C: (meas["corr_im"] >> 4) & 0xFFFFFFFF,
            0x120: (int(meas["nv"][0]) & 0xFFFF) | (int(meas["nv"][1]) & 0xFFFF) << 16,
            0x124: (int(meas["nv"][2]) & 0xFFFF) | (int(meas["nv"][3]) & 0xFFFF) << 16,
            0x128: meas["nv_exp"] & 0xFF}
    for a in range(4):
        regs[0x108 + 4 * a] = int(meas["power"][a]) & 0xFFFFFFFF
    return regs


# Time modes

def interp_alpha(desc, group):
    """Weight of occasion group + 1 in 1/256, or None when the group holds."""
    starts = occ_starts(desc)
    count = len(starts)
    if not desc.time_mode or group >= count - 1:
        return None
    d = int(desc.dmrs_double)
    ends = [start + d for start in starts]
    t_g = 2 * starts[group] + d
    t_next = 2 * starts[group + 1] + d
    low = 0 if group == 0 else ends[group] + 1
    high = ends[group + 1]
    first = max(low, desc.sym_start)
    last = min(high, desc.sym_start + desc.sym_count - 1)
    span = t_next - t_g
    n = first + last - t_g if first <= last else 0
    recip = (65536 + span // 2) // span if span else 0
    return min(max((n * recip + 128) >> 8, 0), 256)


def interp_exact(desc, group):
    """The exact weight (first + last - T(g)) / D of the twin, or None when the group holds."""
    starts = occ_starts(desc)
    if not desc.time_mode or group >= len(starts) - 1:
        return None
    d = int(desc.dmrs_double)
    t_g = 2 * starts[group] + d
    low = 0 if group == 0 else starts[group] + d + 1
    first = max(low, desc.sym_start)
    last = min(starts[group + 1] + d, desc.sym_start + desc.sym_count - 1)
    if first > last:
        return 0.0
    return min(max((first + last - t_g) / (2 * (starts[group + 1] - starts[group])), 0.0), 1.0)


def blend(alpha, h_exp_a, h_re_a, h_im_a, h_exp_b, h_re_b, h_im_b):
    """Channel of a group between two occasions, as (h_exp, h_re, h_im)."""
    h_exp = max(h_exp_a, h_exp_b)
    s_a = min(h_exp - h_exp_a, 17)
    s_b = min(h_exp - h_exp_b, 17)
    h_re = rnd_v((256 - alpha) * rnd_v(h_re_a, s_a) + alpha * rnd_v(h_re_b, s_b), 8)
    h_im = rnd_v((256 - alpha) * rnd_v(h_im_a, s_a) + alpha * rnd_v(h_im_b, s_b), 8)
    return h_exp, h_re, h_im


class ModelChest:
    """Bit-true pxo_chest over the descriptors of a run, in processing order.

    The automatic set choice carries from one processed slot to the next, so one instance
    serves one run from reset. ``choices`` records per descriptor the set used, the choice
    made from it and the figures of that choice.
    """

    def __init__(self):
        self.next_set = 0
        self.choices = []
        self.meas = []

    def __call__(self, desc, idx, context):
        regs = context.regs
        chest_reg = int(regs["chest"])
        wiener_set = self.next_set if chest_reg & CHEST_AUTO else chest_reg & 7
        sets, figures, per_occasion = channel_sets(desc, idx, context, wiener_set,
                                                   measurements=True)
        choice = choice_figures(desc.dmrs_type, *figures,
                                ds_thr=regs.get("sel_ds_thr", SEL_DS_THR_RESET),
                                snr_thr=regs.get("sel_snr_thr", SEL_SNR_THR_RESET))
        self.choices.append(dict(abs_slot=desc.abs_slot, tag=desc.tag, used=wiener_set,
                                 chosen=choice["set"], narrow=choice["narrow"], m=choice["m"],
                                 p=choice["p"], sh=choice["sh"], c_re=choice["c_re"],
                                 c_im=choice["c_im"], measured_slot=desc.abs_slot))
        for occ, entry in enumerate(per_occasion):
            self.meas.append(dict(entry, abs_slot=desc.abs_slot, tag=desc.tag, occ=occ))
        self.next_set = choice["set"]
        return sets


def channel_sets(desc, idx, context, wiener_set, measurements=False):
    """Channel sets of every group that serves REs (list of top.ChannelSets) with one set,
    and the figures of occasion 0 for the set choice (N0, power, corr_re, corr_im, E, nv,
    nv_exp). With ``measurements`` also the report of every occasion as a dict of count,
    exponent, power, corr_re, corr_im, nv and nv_exp."""
    from .top import ChannelSets

    fft_code = {512: 0, 1024: 1, 2048: 2, 4096: 3}[context.n_fft]
    theta = theta_word(context.backoff, fft_code, wiener_set)
    order, per_layer = combos(desc)
    n = SC_PER_RB * desc.rb_count

    # Intake, noise and the channel of every occasion
    per_occasion = []
    figures = None
    reports = []
    for number, occasion in enumerate(occasions(desc, context.reb_re, context.reb_im,
                                                context.exponent)):
        store = intake(desc, occasion, theta, order)
        nv, nv_exp = noise(desc, store, wiener_set)
        h = group_sets(desc, store, theta, wiener_set, order, per_layer)
        per_occasion.append((nv, nv_exp, h))
        measured = occasion_measurements(occasion, order)
        if number == 0:
            figures = measured + (occasion.exponent, nv, nv_exp)
        reports.append(dict(count=measured[0], exponent=int(occasion.exponent),
                            power=measured[1], corr_re=measured[2], corr_im=measured[3],
                            nv=nv, nv_exp=int(nv_exp)))

    # One group per occasion up to the last group that serves REs, holding or interpolating
    out = []
    for g, (nv, nv_exp, (h_exp, h_re, h_im)) in enumerate(per_occasion[:used_groups(desc)]):
        alpha = interp_alpha(desc, g)
        if alpha is not None:
            h_exp, h_re, h_im = blend(alpha, h_exp, h_re, h_im, *per_occasion[g + 1][2])
        out.append(ChannelSets(h_exp=np.full(n, h_exp, dtype=np.int64), h_re=h_re, h_im=h_im,
                               nv_exp=np.full(n, nv_exp, dtype=np.int64),
                               nv=np.repeat(nv[None, :], n, axis=0)))
    if measurements:
        return out, figures, reports
    return out, figures


# Double-precision twin

def _quantize(values, step, width=16):
    """Values rounded to a grid of ``step`` per real and imaginary part, saturated to width bits."""
    limit = (1 << (width - 1)) - 1
    re = np.clip(np.floor(np.real(values) / step + 0.5), -limit, limit)
    im = np.clip(np.floor(np.imag(values) / step + 0.5), -limit, limit)
    return (re + 1j * im) * step


def channel_twin(desc, reb, n_fft, n_rb, backoff, wiener_set, stages=(), exponents=None):
    """Per group (h (n, 4, 4) [offset, layer, antenna], nv (4,)) in double precision.

    reb: complex (14, 4, N_sc) REB values of the slot in absolute units. The same walk as
    the bit-true model with exact DMRS removal, exact derotation, the coefficients before
    rounding and no rounding of values.

    For the error budget, ``stages`` may name roundings of the bit-true model to apply:
    "rotation" (the derotation of the stored values and of the channel from the sine table
    at the phase word of the window centre, with the DMRS scale K), "store" (19-bit LS
    store), "coeff" (Q3.13 coefficients and noise weights) and "wiener" (16-bit channel
    sets). ``exponents`` then gives per group the bit-true store exponent and channel
    exponent as (E_s, h_exp).
    """
    stages = set(stages)
    rom_int, rom_double, noise_rows = tables()
    rom = rom_int[wiener_set] / 8192.0 if "coeff" in stages else rom_double[wiener_set]
    const = TYPE_CONST[desc.dmrs_type]
    order, per_layer = combos(desc)
    layers = min(max(desc.layers, 1), 4)
    n_re = const["R"] * desc.rb_count
    n = SC_PER_RB * desc.rb_count
    window = WINDOWS[wiener_set // 4]
    backoff = effective_backoff(n_fft, backoff)
    turns_per_sc = backoff / n_fft + SCS_HZ * (window[0] + window[1]) / 2
    beta = math.sqrt(desc.cdm_no_data)
    theta = theta_word(backoff, FFT_CODES[n_fft], wiener_set)

    def forward(k):
        """The derotation that the store applies at subcarriers k of the allocation."""
        if "rotation" not in stages:
            return np.exp(2j * np.pi * turns_per_sc * k)
        cs, sn = rotation((k * theta) % (1 << 20))
        return (cs + 1j * sn) / 32768.0

    per_occasion = []
    for number, sym in enumerate(occ_starts(desc)):
        # LS values in absolute units, one array per combo
        stores = []
        for g, t in order:
            j = np.arange(n_re)
            k = group_position(desc.dmrs_type, g, j)
            sc = SC_PER_RB * desc.rb_start + k
            symbols = [sym, sym + 1] if desc.dmrs_double else [sym]
            ls = np.zeros((n_re, 4), dtype=complex)
            for index, s in enumerate(symbols):
                a, b = gold_rho(desc, s, j)
                z = reb[s][:, sc].T * (a - 1j * b)[:, None]
                ls += z if (index == 0 or t == 0) else -z
            stored = ls * forward(k)[:, None]
            if "store" in stages:
                stored = _quantize(stored, 2.0 ** exponents[number][0], RE_W)
            stores.append(stored)

        # Noise from combo 0
        length = noise_length(desc)
        a_q, b_q, weight, c = noise_rows[(wiener_set // 4, desc.dmrs_type, length)]
        gain = 1 / (1 + np.sum(np.abs(c) ** 2))
        if "coeff" in stages:
            c = (a_q + 1j * b_q) / 8192.0
            gain = weight / 4096.0
        starts = noise_windows(desc, length)
        nv = np.zeros(4)
        if starts.size:
            count = 1 << (starts.size.bit_length() - 1)
            taps = starts[:count, None] + np.arange(length)[None, :]
            total = np.zeros(4)
            for coeff, target in ((c, length // 2 - 1), (np.conj(c[::-1]), length // 2)):
                r = stores[0][starts[:count] + target] - np.einsum("i,wia->wa", coeff,
                                                                   stores[0][taps])
                total += (np.abs(r) ** 2).sum(axis=0) * gain
            nv = total / (2 * count) / 2 ** (1 + int(desc.dmrs_double))

        # Interpolation per layer
        w, qw = frame_windows(desc)
        k = np.arange(n)
        if "rotation" in stages:
            cs, sn = rotation((k * theta) % (1 << 20))
            scale = DMRS_SCALE[desc.cdm_no_data]
            u = rnd_v(scale * cs, 15) + 1j * rnd_v(scale * sn, 15)
            back = np.conj(u) / 32768.0 / 2 ** int(desc.dmrs_double)
        else:
            back = np.exp(-2j * np.pi * turns_per_sc * k) / (math.sqrt(2) * beta
                                                              * 2 ** int(desc.dmrs_double))
        h = np.zeros((n, 4, 4), dtype=complex)
        for v in range(layers):
            combo, f = per_layer[v]
            g, _ = order[combo]
            coeff = frame_rows(desc, g, w, qw, rom)
            cover = np.where(np.arange(16) % 2 == 0, 1.0, -1.0 if f else 1.0)
            values = gather(stores[combo], w)
            h[:, v, :] = np.einsum("ni,nia->na", coeff * cover, values) * back[:, None]
        per_occasion.append((h, nv))

    # Hold, or interpolate with the exact weight
    out = []
    for g, (h, nv) in enumerate(per_occasion):
        alpha = interp_exact(desc, g)
        if alpha is not None:
            h = (1 - alpha) * h + alpha * per_occasion[g + 1][0]
        if "wiener" in stages:
            h = _quantize(h, 2.0 ** exponents[g][1])
        out.append((h, nv))
    return out
