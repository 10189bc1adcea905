"""Shared arithmetic, tables and case-file formats."""

import math

import numpy as np

# Carrier sizes
FFT_SIZES = (512, 1024, 2048, 4096)
N_ANT = 4
N_LAYER = 4
N_SYM = 14
SC_PER_RB = 12
SLOTS_PER_FRAME = 20
ABS_SLOT_MOD = 20480
SCS_HZ = 30000
SKEW_DEPTH = 16
INGRESS_BLOCK = 1024

# Resource-element word: the 16-bit sample scale with three more fraction bits
SAMPLE_W = 16
RE_W = 19
RE_FRAC_W = RE_W - SAMPLE_W


def rnd(x, s):
    """Round half up and shift right arithmetically by s (s >= 0)."""
    if s == 0:
        return x
    if isinstance(x, np.ndarray):
        return (x + (np.int64(1) << np.int64(s - 1))) >> np.int64(s)
    return (x + (1 << (s - 1))) >> s


def rnd_array(x, s):
    """rnd with a per-element shift array s (s >= 0), for int64 arrays."""
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    bias = np.where(s > 0, np.left_shift(np.int64(1), np.maximum(s - 1, 0)), 0)
    return (x + bias) >> s


def sat(x, w):
    """Clamp to the symmetric signed range of width w."""
    limit = (1 << (w - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, -limit, limit)
    return max(-limit, min(limit, x))


def leading_one(x):
    """Position of the leading one of a non-negative int (0 for 0), element-wise."""
    if isinstance(x, np.ndarray):
        return np.array([leading_one(int(v)) for v in x.ravel()], dtype=np.int64).reshape(x.shape)
    x = int(x)
    return x.bit_length() - 1 if x > 0 else 0


def bitrev(values, bits):
    """Reverse the low ``bits`` bits of every element."""
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def fft_code(n_fft):
    """CARRIER.FFT_SIZE code (0 to 3) of an FFT size."""
    return FFT_SIZES.index(n_fft)


def cp_length(n_fft, sym):
    """Cyclic prefix of symbol ``sym`` of a slot: 11N/128 for symbol 0, else 9N/128."""
    return (11 if sym == 0 else 9) * n_fft // 128


def symbol_span(n_fft, sym):
    return cp_length(n_fft, sym) + n_fft


def slot_vectors(n_fft):
    """Vectors per slot without slips, 15N."""
    return 15 * n_fft


def symbol_offset(n_fft, sym):
    """Offset of the first vector of symbol ``sym`` from the slot start, without slips."""
    return sum(symbol_span(n_fft, s) for s in range(sym))


def sample_rate(n_fft):
    return n_fft * SCS_HZ


def f0_phase_word(f0_hz, n_fft):
    """F0_PHASE register value, round(2^32 frac(f0 / (N x 30 kHz)))."""
    ratio = math.fmod(f0_hz / sample_rate(n_fft), 1.0)
    if ratio < 0:
        ratio += 1.0
    return int(math.floor(ratio * 2 ** 32 + 0.5)) % (1 << 32)


def nco_word(freq_hz, n_fft):
    """NCO_FREQ value that derotates a tone at ``freq_hz``, as an unsigned 32-bit word."""
    return int(round(freq_hz / sample_rate(n_fft) * 2 ** 32)) % (1 << 32)


def to_signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


# Quarter-wave table of the ingress NCO and the framer phase
def _sincos_table():
    i = np.arange(1024, dtype=np.float64)
    cos = np.floor(32767.0 * np.cos(2 * np.pi * i / 4096) + 0.5).astype(np.int64)
    sin = np.floor(32767.0 * np.sin(2 * np.pi * i / 4096) + 0.5).astype(np.int64)
    return cos, sin


SINCOS_COS, SINCOS_SIN = _sincos_table()


def phase_factor(phase):
    """(C, S) of a 32-bit phase word: index rounded to 4,096 steps, quadrant map of TABLE."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFFFF
    k = ((phase + (1 << 19)) & 0xFFFFFFFF) >> 20
    quadrant = k >> 10
    index = k & 1023
    c = SINCOS_COS[index]
    s = SINCOS_SIN[index]
    big_c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    big_s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    return big_c, big_s


# Twiddle table of the FFT, W(e) for e = 0 to 3,071
def _twiddle_table():
    i = np.arange(513, dtype=np.float64)
    c = np.floor(2.0 ** 14 * np.cos(2 * np.pi * i / 4096) + 0.5).astype(np.int64)
    s = np.floor(2.0 ** 14 * np.sin(2 * np.pi * i / 4096) + 0.5).astype(np.int64)
    e = np.arange(3072)
    octant = e // 512
    r = e % 512
    w_re = np.select([octant == 0, octant == 1, octant == 2, octant == 3, octant == 4],
                     [c[r], s[512 - r], -s[r], -c[512 - r], -c[r]], -s[512 - r])
    w_im = np.select([octant == 0, octant == 1, octant == 2, octant == 3, octant == 4],
                     [-s[r], -c[512 - r], -c[r], -s[512 - r], s[r]], c[512 - r])
    return w_re.astype(np.int64), w_im.astype(np.int64)


TWIDDLE_RE, TWIDDLE_IM = _twiddle_table()


# Text formats of the case files
def cplx_word(re, im):
    """32-bit word of a complex 16-bit value, imaginary part in the upper half."""
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def cplx_hex(re, im):
    """8-digit lower-case hexadecimal of a complex 16-bit value."""
    return "%08x" % cplx_word(re, im)


def cplx_hex_array(re, im):
    """Vectorized ``cplx_hex`` for int arrays, returned as an array of str."""
    words = ((np.asarray(im, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(re, dtype=np.int64) & 0xFFFF)
    return np.char.mod("%08x", words)


def re_hex_array(re, im):
    """10-digit lower-case hexadecimal of complex 19-bit REs, imaginary part in bits 37:19."""
    mask = (1 << RE_W) - 1
    words = (((np.asarray(im, dtype=np.int64) & mask) << RE_W)
             | (np.asarray(re, dtype=np.int64) & mask))
    return np.char.mod("%010x", words)


def split_word(word):
    """(re, im) of a 32-bit sample word, I in bits 15:0 and Q in bits 31:16."""
    word = np.asarray(word, dtype=np.int64)
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    re = np.where(re >= 0x8000, re - 0x10000, re)
    im = np.where(im >= 0x8000, im - 0x10000, im)
    return re, im
