"""Bit-true model of pxo_ingress.

Without skew-buffer overflow (holds of 16 vectors or fewer) vector n is sample n of every
port since enable, so the model starts after vector alignment.
"""

from dataclasses import dataclass

import numpy as np

from .common import INGRESS_BLOCK, phase_factor, rnd, sat


@dataclass
class IngressConfig:
    """INGRESS and NCO_FREQ as sampled for one block."""

    dc_enable: int = 1
    gain: int = 0x1000
    nco_freq: int = 0


def block_configs(n_vectors, changes, initial):
    """Configuration of every block.

    ``changes`` is a list of (block, IngressConfig): the configuration holds from that
    block on. ``initial`` holds from block 0.
    """
    n_blocks = -(-n_vectors // INGRESS_BLOCK)
    configs = [initial] * n_blocks
    for block, config in sorted(changes, key=lambda item: item[0]):
        for b in range(block, n_blocks):
            configs[b] = config
    return configs


def ingress(re, im, configs):
    """Run the ingress numerics.

    re, im: int arrays of shape (4, n), the input samples of antennas 0 to 3.
    configs: IngressConfig per block of 1,024 vectors (see ``block_configs``).
    Returns (re, im, info), the derotated vectors as int64 arrays of shape (4, n) and a
    dict with the per-block DC values and the NCO phase of every vector.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    n = re.shape[1]
    out_re = np.zeros_like(re)
    out_im = np.zeros_like(im)

    # Per-antenna DC estimates with 10 fraction bits
    d_re = np.zeros(re.shape[0], dtype=np.int64)
    d_im = np.zeros(re.shape[0], dtype=np.int64)
    phase = 0
    dc_values = []
    phases = np.zeros(n, dtype=np.int64)

    for b, config in enumerate(configs):
        lo = b * INGRESS_BLOCK
        hi = min(n, lo + INGRESS_BLOCK)
        if lo >= n:
            break
        x_re = re[:, lo:hi]
        x_im = im[:, lo:hi]

        # Remove the DC of the previous blocks' estimate
        dc_re = sat(rnd(d_re, 10), 16)
        dc_im = sat(rnd(d_im, 10), 16)
        dc_values.append((dc_re.copy(), dc_im.copy()))
        if config.dc_enable:
            y_re = sat(x_re - dc_re[:, None], 16)
            y_im = sat(x_im - dc_im[:, None], 16)
        else:
            y_re = sat(x_re, 16)
            y_im = sat(x_im, 16)

        # Apply the gain
        gain = int(config.gain) & 0xFFFF
        z_re = sat(rnd(y_re * gain, 12), 16)
        z_im = sat(rnd(y_im * gain, 12), 16)

        # Derotate by the NCO phase of every vector
        step = int(config.nco_freq) & 0xFFFFFFFF
        count = hi - lo
        block_phase = (phase + step * np.arange(count, dtype=np.int64)) & 0xFFFFFFFF
        phases[lo:hi] = block_phase
        phase = (phase + step * count) & 0xFFFFFFFF
        big_c, big_s = phase_factor(block_phase)
        out_re[:, lo:hi] = sat(rnd(z_re * big_c + z_im * big_s, 15), 16)
        out_im[:, lo:hi] = sat(rnd(z_im * big_c - z_re * big_s, 15), 16)

        # Update the estimate from a complete block
        if hi - lo == INGRESS_BLOCK:
            s_re = x_re.sum(axis=1)
            s_im = x_im.sum(axis=1)
            d_re = d_re + rnd(s_re - d_re, 4)
            d_im = d_im + rnd(s_im - d_im, 4)

    return out_re, out_im, {"dc": dc_values, "phase": phases}


def ingress_double(re, im, configs):
    """Double-precision twin: the same DC average, gain and an exact NCO phase."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    n = x.shape[1]
    out = np.zeros_like(x)
    d = np.zeros(x.shape[0], dtype=np.complex128)
    phase = 0
    for b, config in enumerate(configs):
        lo = b * INGRESS_BLOCK
        hi = min(n, lo + INGRESS_BLOCK)
        if lo >= n:
            break
        block = x[:, lo:hi]
        y = block - (d[:, None] / 1024.0 if config.dc_enable else 0.0)
        z = y * (int(config.gain) / 4096.0)
        step = int(config.nco_freq) & 0xFFFFFFFF
        count = hi - lo
        ph = (phase + step * np.arange(count, dtype=np.int64)) & 0xFFFFFFFF
        phase = (phase + step * count) & 0xFFFFFFFF
        out[:, lo:hi] = z * np.exp(-2j * np.pi * ph / 2 ** 32)
        if count == INGRESS_BLOCK:
            d = d + (block.sum(axis=1) - d) / 16.0
    return out
