"""Bit-true model of pxo_fft.

Arrays hold one symbol of four antennas as int64 (4, N) real and imaginary parts.
"""

from dataclasses import dataclass

import numpy as np

from .common import RE_FRAC_W, RE_W, TWIDDLE_IM, TWIDDLE_RE, bitrev, leading_one, rnd, sat


@dataclass
class FftSymbol:
    """One transformed symbol.

    out_re/out_im: 19-bit output components in the FFT's own order, a[i] holding bin
    bitrev_L(i) of antenna a, shape (4, N). bins_re/bins_im: the same in natural bin order.
    exponent: e on the 16-bit scale, so that the true DFT is out x 2^(e - 3). sat_count:
    saturated REs over the four
    antennas. s_in, shift: input and output shifts. stage_max: largest magnitude after every
    stage, for the width check. saturated: (4, N) REs in natural bin order whose real or
    imaginary part was changed by the output saturation.
    """

    out_re: np.ndarray
    out_im: np.ndarray
    bins_re: np.ndarray
    bins_im: np.ndarray
    exponent: int
    sat_count: int
    s_in: int
    shift: int
    stage_max: dict
    saturated: np.ndarray = None


def block_exponent(peak, energy):
    """(s_in, shift, e) from the symbol's peak and energy."""
    q = leading_one(int(peak))
    s_in = 14 - q
    p = leading_one(int(energy))
    e0 = (p - 17) >> 1
    shift = min(max(e0 + s_in, 0), 15)
    return s_in, shift, shift - s_in


def rotate(z_re, z_im, index):
    """R(z, W(index)) with the single rounding after the full-precision sums."""
    w_re = TWIDDLE_RE[index]
    w_im = TWIDDLE_IM[index]
    return rnd(z_re * w_re - z_im * w_im, 14), rnd(z_re * w_im + z_im * w_re, 14)


def stages(a_re, a_im, n_fft):
    """Run stages s0 to 12 on the normalized input 8 x'. Returns a, bin bitrev(i) at i."""
    log2n = n_fft.bit_length() - 1
    s0 = 13 - log2n
    a_re = a_re.copy()
    a_im = a_im.copy()
    lead = a_re.shape[:-1]
    stage_max = {}
    for s in range(s0, 13):
        h = 1 << (12 - s)
        blocks = n_fft // (2 * h)
        shape = lead + (blocks, 2, h)
        r = a_re.reshape(shape)
        i = a_im.reshape(shape)
        u_re = r[..., 0, :] + r[..., 1, :]
        u_im = i[..., 0, :] + i[..., 1, :]
        v_re = r[..., 0, :] - r[..., 1, :]
        v_im = i[..., 0, :] - i[..., 1, :]
        m = np.arange(h)
        if s % 2 == 1:
            # Rotate the lower half of the block by -j
            turn = m >= h // 2
            v_re, v_im = np.where(turn, v_im, v_re), np.where(turn, -v_re, v_im)
        else:
            # Multiply by the twiddles of the pair's second stage
            k1 = (np.arange(blocks) % 2)[:, None]
            scale = 1 << (s - 2)
            u_re, u_im = rotate(u_re, u_im, m[None, :] * k1 * scale)
            v_re, v_im = rotate(v_re, v_im, m[None, :] * (k1 + 2) * scale)
        r = np.stack([u_re, v_re], axis=-2)
        i = np.stack([u_im, v_im], axis=-2)
        a_re = r.reshape(lead + (n_fft,))
        a_im = i.reshape(lead + (n_fft,))
        stage_max[s] = int(max(np.abs(a_re).max(), np.abs(a_im).max()))
    return a_re, a_im, stage_max


def fft_symbol(x_re, x_im, peak, energy):
    """Transform one symbol of four antennas with the block exponent of its metadata."""
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    n_fft = x_re.shape[-1]
    log2n = n_fft.bit_length() - 1
    s_in, shift, exponent = block_exponent(peak, energy)

    # Normalize the input from the peak, then carry three fraction bits through the stages
    a_re = sat(x_re << s_in, 16) << RE_FRAC_W
    a_im = sat(x_im << s_in, 16) << RE_FRAC_W
    a_re, a_im, stage_max = stages(a_re, a_im, n_fft)

    # Round and saturate the output, counting saturated REs
    v_re = rnd(a_re, shift)
    v_im = rnd(a_im, shift)
    out_re = sat(v_re, RE_W)
    out_im = sat(v_im, RE_W)
    clipped = (out_re != v_re) | (out_im != v_im)
    sat_count = int(clipped.sum())

    order = bitrev(np.arange(n_fft), log2n)
    bins_re = np.empty_like(out_re)
    bins_im = np.empty_like(out_im)
    bins_re[..., order] = out_re
    bins_im[..., order] = out_im
    saturated = np.empty_like(clipped)
    saturated[..., order] = clipped
    return FftSymbol(out_re=out_re, out_im=out_im, bins_re=bins_re, bins_im=bins_im,
                     exponent=exponent, sat_count=sat_count, s_in=s_in, shift=shift,
                     stage_max=stage_max, saturated=saturated)


def beat_bins(n_fft):
    """``bin`` field of output beats t = 0 to N/2 - 1, bitrev over log2(N) - 1 bits."""
    return bitrev(np.arange(n_fft // 2), n_fft.bit_length() - 2)


def fft_double(x_re, x_im, exponent):
    """Double-precision twin: numpy.fft of the framer samples in output LSBs, 2^-(e - 3),
    natural order."""
    x = np.asarray(x_re, dtype=np.float64) + 1j * np.asarray(x_im, dtype=np.float64)
    return np.fft.fft(x, axis=-1) * 2.0 ** (RE_FRAC_W - exponent)


def error_bounds(n_fft, s_in, shift, x_re, x_im, mean_power):
    """Hard and RMS error bounds of the FFT page, per antenna.

    Returns (hard, rms2): hard[a] bounds abs(err) of every component of antenna a, and
    rms2[a] bounds the mean of abs(err)^2 over its non-saturated REs for noise-like input,
    both in 19-bit output LSBs. ``mean_power`` is the mean of abs(Y 2^-(e - 3))^2 per antenna.
    """
    log2n = n_fft.bit_length() - 1
    s0 = 13 - log2n
    twiddle_stages = [s for s in range(s0, 11) if s % 2 == 0]
    n_r = len(twiddle_stages)
    xs_re = sat(np.asarray(x_re, dtype=np.int64) << s_in, 16) << RE_FRAC_W
    xs_im = sat(np.asarray(x_im, dtype=np.int64) << s_in, 16) << RE_FRAC_W
    total = np.sqrt(xs_re.astype(np.float64) ** 2 + xs_im.astype(np.float64) ** 2).sum(axis=-1)
    rounding = sum(2.0 ** (12 - s) * np.sqrt(2) / 2 for s in twiddle_stages)
    scale = 2.0 ** (-shift)
    hard = 0.5 + 1.001 * scale * (rounding + n_r * 2.0 ** -14.5 * total)
    variance = sum(2.0 ** (12 - s) / 6 for s in twiddle_stages) * scale ** 2
    rms2 = 1.25 * (1.0 / 6 + variance + n_r * 2.0 ** -29 * np.asarray(mean_power))
    return hard, rms2
