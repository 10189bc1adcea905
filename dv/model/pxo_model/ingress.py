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


def nco_words(n, configs, loads=(), own=None):
    """NCO word W(n) of every vector: the word of a load at that vector, else the block's
    NCO_FREQ at a block start while tracking does not own the word, else the word before.

    loads: (at, word) pairs, each taking effect exactly from vector ``at``. own: per block,
    whether pxo_trk owns the word (O_b), all low when None.
    """
    words = np.zeros(n, dtype=np.int64)
    starts = {}
    for b, config in enumerate(configs):
        if b * INGRESS_BLOCK < n and not (own is not None and own[b]):
            starts[b * INGRESS_BLOCK] = int(config.nco_freq) & 0xFFFFFFFF
    for at, word in loads:
        if 0 <= at < n:
            starts[at] = int(word) & 0xFFFFFFFF
    word = 0
    previous = 0
    for at in sorted(starts):
        words[previous:at] = word
        word = starts[at]
        previous = at
    words[previous:] = word
    return words


def dc_target(d):
    """Removed-value target of a DC estimate with 16 fraction bits."""
    return sat(rnd(d, 16), 16)


def dc_update(d, block_sum):
    """DC estimate after a complete block, time constant 8,192 blocks."""
    return d + rnd(64 * block_sum - d, 13)


def dc_update_double(d, block_sum):
    """Twin of ``dc_update`` on the unscaled block sum."""
    return d + (block_sum - d) / 8192.0


def ingress(re, im, configs, loads=(), own=None):
    """Run the ingress numerics.

    re, im: int arrays of shape (4, n), the input samples of antennas 0 to 3.
    configs: IngressConfig per block of 1,024 vectors (see ``block_configs``).
    loads, own: tracking loads of the NCO word and the per-block ownership (see ``nco_words``).
    Returns (re, im, info), the derotated vectors as int64 arrays of shape (4, n) and a
    dict with the per-block removed DC values, their targets and the NCO phase of every
    vector.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    n = re.shape[1]
    out_re = np.zeros_like(re)
    out_im = np.zeros_like(im)

    # Per-antenna DC estimates with 16 fraction bits, and the removed values
    d_re = np.zeros(re.shape[0], dtype=np.int64)
    d_im = np.zeros(re.shape[0], dtype=np.int64)
    r_re = np.zeros(re.shape[0], dtype=np.int64)
    r_im = np.zeros(re.shape[0], dtype=np.int64)
    dc_values = []
    targets = []

    # Phase of every vector from the word of the vector before
    words = nco_words(n, configs, loads, own)
    steps = np.concatenate([[0], words[:-1]]) if n else words
    phases = np.cumsum(steps, dtype=np.int64) & 0xFFFFFFFF

    for b, config in enumerate(configs):
        lo = b * INGRESS_BLOCK
        hi = min(n, lo + INGRESS_BLOCK)
        if lo >= n:
            break
        x_re = re[:, lo:hi]
        x_im = im[:, lo:hi]

        # Remove the value that steps towards the previous blocks' estimate
        t_re = dc_target(d_re)
        t_im = dc_target(d_im)
        dc_values.append((r_re.copy(), r_im.copy()))
        targets.append((t_re.copy(), t_im.copy()))
        if config.dc_enable:
            y_re = sat(x_re - r_re[:, None], 16)
            y_im = sat(x_im - r_im[:, None], 16)
        else:
            y_re = sat(x_re, 16)
            y_im = sat(x_im, 16)

        # Apply the gain
        gain = int(config.gain) & 0xFFFF
        z_re = sat(rnd(y_re * gain, 12), 16)
        z_im = sat(rnd(y_im * gain, 12), 16)

        # Derotate by the NCO phase of every vector
        big_c, big_s = phase_factor(phases[lo:hi])
        out_re[:, lo:hi] = sat(rnd(z_re * big_c + z_im * big_s, 15), 16)
        out_im[:, lo:hi] = sat(rnd(z_im * big_c - z_re * big_s, 15), 16)

        # Step the removed value by one LSB, and update the estimate from a complete block
        r_re = r_re + np.sign(t_re - r_re)
        r_im = r_im + np.sign(t_im - r_im)
        if hi - lo == INGRESS_BLOCK:
            s_re = x_re.sum(axis=1)
            s_im = x_im.sum(axis=1)
            d_re = dc_update(d_re, s_re)
            d_im = dc_update(d_im, s_im)

    return out_re, out_im, {"dc": dc_values, "target": targets, "phase": phases, "word": words}


def ingress_double(re, im, configs, loads=(), own=None):
    """Double-precision twin: the same DC average and one-LSB steps of the removed value
    towards the unrounded target, the same gain and an exact NCO phase."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    n = x.shape[1]
    out = np.zeros_like(x)
    d = np.zeros(x.shape[0], dtype=np.complex128)
    removed = np.zeros(x.shape[0], dtype=np.complex128)
    words = nco_words(n, configs, loads, own)
    steps = np.concatenate([[0], words[:-1]]) if n else words
    phases = np.cumsum(steps, dtype=np.int64) & 0xFFFFFFFF
    for b, config in enumerate(configs):
        lo = b * INGRESS_BLOCK
        hi = min(n, lo + INGRESS_BLOCK)
        if lo >= n:
            break
        block = x[:, lo:hi]
        y = block - (removed[:, None] if config.dc_enable else 0.0)
        z = y * (int(config.gain) / 4096.0)
        out[:, lo:hi] = z * np.exp(-2j * np.pi * phases[lo:hi] / 2 ** 32)
        target = d / 1024.0
        removed = (removed.real + np.clip(target.real - removed.real, -1, 1)
                   + 1j * (removed.imag + np.clip(target.imag - removed.imag, -1, 1)))
        if hi - lo == INGRESS_BLOCK:
            d = dc_update_double(d, block.sum(axis=1))
    return out
