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


def fill_words(count, word, changes, start=0, dtype=np.int64):
    """Word of each of ``count`` vectors from vector ``start``: ``word``, then the word of
    every change (at, word) from vector ``at`` on. Returns the words and the last word."""
    words = np.empty(count, dtype=dtype)
    lo = 0
    for at, new in changes:
        words[lo:at - start] = word
        lo = at - start
        word = new
    words[lo:] = word
    return words, word


def nco_words(n, configs, loads=(), own=None):
    """NCO word W(n) of every vector: the word of a load at that vector, else the block's
    NCO_FREQ at a block start while tracking does not own the word, else the word before.

    loads: (at, word) pairs, each taking effect exactly from vector ``at``. own: per block,
    whether pxo_trk owns the word (O_b), all low when None.
    """
    starts = {}
    for b, config in enumerate(configs):
        if b * INGRESS_BLOCK < n and not (own is not None and own[b]):
            starts[b * INGRESS_BLOCK] = int(config.nco_freq) & 0xFFFFFFFF
    for at, word in loads:
        if 0 <= at < n:
            starts[at] = int(word) & 0xFFFFFFFF
    words, _ = fill_words(n, 0, sorted(starts.items()))
    return words


def nco_phases(words, phase=0):
    """32-bit NCO phase of every vector from the phase and word of the vector before, and
    the phase of the vector after the last."""
    if not len(words):
        return words, phase
    steps = np.concatenate([[phase], words[:-1]])
    phases = np.cumsum(steps, dtype=np.int64) & 0xFFFFFFFF
    return phases, int((phases[-1] + words[-1]) & 0xFFFFFFFF)


def dc_target(d):
    """Removed-value target of a DC estimate with 16 fraction bits."""
    return sat(rnd(d, 16), 16)


def dc_update(d, block_sum):
    """DC estimate after a complete block, time constant 8,192 blocks."""
    return d + rnd(64 * block_sum - d, 13)


def dc_update_double(d, block_sum):
    """Twin of ``dc_update`` on the unscaled block sum."""
    return d + (block_sum - d) / 8192.0


class IngressBlocks:
    """DC removal, gain and derotation of pxo_ingress over runs of vectors that may split
    a block, bit-true (exact) or the double-precision twin.

    The twin keeps the same DC average and one-LSB steps of the removed value towards the
    unrounded target, the same gain and an exact derotation. ``history`` holds the removed
    value and its target at every block start of the bit-true numerics.
    """

    def __init__(self, n_ant, exact=True):
        self.exact = exact
        self.position = 0
        self.history = []
        if exact:
            self.d_re = np.zeros(n_ant, dtype=np.int64)
            self.d_im = np.zeros(n_ant, dtype=np.int64)
            self.r_re = np.zeros(n_ant, dtype=np.int64)
            self.r_im = np.zeros(n_ant, dtype=np.int64)
            self.sum_re = np.zeros(n_ant, dtype=np.int64)
            self.sum_im = np.zeros(n_ant, dtype=np.int64)
        else:
            self.d = np.zeros(n_ant, dtype=np.complex128)
            self.removed = np.zeros(n_ant, dtype=np.complex128)
            self.block_sum = np.zeros(n_ant, dtype=np.complex128)

    def run(self, x_re, x_im, phases, config):
        """Output of the next ``x_re.shape[1]`` input vectors under ``config``.

        phases: the NCO phase of every vector, a 32-bit word, or turns for the twin.
        Returns (re, im) int arrays, or a complex array for the twin.
        """
        count = x_re.shape[1]
        if self.exact:
            out = [np.zeros_like(x_re), np.zeros_like(x_im)]
        else:
            out = np.zeros(x_re.shape, dtype=np.complex128)
        lo = 0
        while lo < count:
            offset = self.position % INGRESS_BLOCK
            hi = min(count, lo + INGRESS_BLOCK - offset)
            part = self._exact_part if self.exact else self._double_part
            part(x_re[:, lo:hi], x_im[:, lo:hi], phases[lo:hi], config, out, lo, hi, offset)
            self.position += hi - lo
            lo = hi
        return (out[0], out[1]) if self.exact else out

    def _exact_part(self, x_re, x_im, phases, config, out, lo, hi, offset):
        # Step the removed value towards the previous blocks' estimate at a block start
        if offset == 0:
            target_re = dc_target(self.d_re)
            target_im = dc_target(self.d_im)
            self.use_re = self.r_re.copy()
            self.use_im = self.r_im.copy()
            self.history.append(((self.use_re, self.use_im), (target_re, target_im)))
            self.r_re = self.r_re + np.sign(target_re - self.r_re)
            self.r_im = self.r_im + np.sign(target_im - self.r_im)
            self.sum_re[:] = 0
            self.sum_im[:] = 0

        # Remove the DC value
        if config.dc_enable:
            y_re = sat(x_re - self.use_re[:, None], 16)
            y_im = sat(x_im - self.use_im[:, None], 16)
        else:
            y_re = sat(x_re, 16)
            y_im = sat(x_im, 16)

        # Apply the gain
        gain = int(config.gain) & 0xFFFF
        z_re = sat(rnd(y_re * gain, 12), 16)
        z_im = sat(rnd(y_im * gain, 12), 16)

        # Derotate by the NCO phase of every vector
        big_c, big_s = phase_factor(phases)
        out[0][:, lo:hi] = sat(rnd(z_re * big_c + z_im * big_s, 15), 16)
        out[1][:, lo:hi] = sat(rnd(z_im * big_c - z_re * big_s, 15), 16)

        # Update the estimate from a complete block
        self.sum_re += x_re.sum(axis=1)
        self.sum_im += x_im.sum(axis=1)
        if offset + hi - lo == INGRESS_BLOCK:
            self.d_re = dc_update(self.d_re, self.sum_re)
            self.d_im = dc_update(self.d_im, self.sum_im)

    def _double_part(self, x_re, x_im, phases, config, out, lo, hi, offset):
        x = x_re.astype(np.float64) + 1j * x_im.astype(np.float64)

        # Step the removed value towards the unrounded target at a block start
        if offset == 0:
            self.use = self.removed.copy()
            target = self.d / 1024.0
            self.removed = (self.removed.real + np.clip(target.real - self.removed.real, -1, 1)
                            + 1j * (self.removed.imag + np.clip(target.imag - self.removed.imag, -1, 1)))
            self.block_sum[:] = 0

        # Remove the DC value, apply the gain and derotate
        y = x - (self.use[:, None] if config.dc_enable else 0.0)
        gain = int(config.gain) & 0xFFFF
        out[:, lo:hi] = y * (gain / 4096.0) * np.exp(-2j * np.pi * phases)

        # Update the estimate from a complete block
        self.block_sum += x.sum(axis=1)
        if offset + hi - lo == INGRESS_BLOCK:
            self.d = dc_update_double(self.d, self.block_sum)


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
    words = nco_words(n, configs, loads, own)
    phases, _ = nco_phases(words)
    blocks = IngressBlocks(re.shape[0])
    for b, config in enumerate(configs):
        lo = b * INGRESS_BLOCK
        hi = min(n, lo + INGRESS_BLOCK)
        if lo >= n:
            break
        out_re[:, lo:hi], out_im[:, lo:hi] = blocks.run(re[:, lo:hi], im[:, lo:hi], phases[lo:hi],
                                                        config)
    dc_values = [removed for removed, _ in blocks.history]
    targets = [target for _, target in blocks.history]
    return out_re, out_im, {"dc": dc_values, "target": targets, "phase": phases, "word": words}


def ingress_double(re, im, configs, loads=(), own=None):
    """Double-precision twin of ``ingress`` with an exact NCO phase."""
    re = np.asarray(re)
    im = np.asarray(im)
    n = re.shape[1]
    out = np.zeros(re.shape, dtype=np.complex128)
    phases, _ = nco_phases(nco_words(n, configs, loads, own))
    blocks = IngressBlocks(re.shape[0], exact=False)
    for b, config in enumerate(configs):
        lo = b * INGRESS_BLOCK
        hi = min(n, lo + INGRESS_BLOCK)
        if lo >= n:
            break
        out[:, lo:hi] = blocks.run(re[:, lo:hi], im[:, lo:hi], phases[lo:hi] / 2 ** 32, config)
    return out


class IngressRun:
    """pxo_ingress over consecutive vector ranges under one configuration, with NCO words
    from ``load`` calls.

    exact: bit-true numerics of ``ingress``. Otherwise the twin of ``ingress_double`` with
    a real-valued NCO frequency in turns per vector.
    """

    def __init__(self, config, n_ant=4, exact=True):
        self.exact = exact
        self.config = config
        self.word = int(config.nco_freq) & 0xFFFFFFFF if exact else \
            ((int(config.nco_freq) + 2 ** 31) % 2 ** 32 - 2 ** 31) / 2 ** 32
        self.phase = 0 if exact else 0.0
        self.loads = []
        self.blocks = IngressBlocks(n_ant, exact=exact)

    @property
    def position(self):
        return self.blocks.position

    def load(self, at, word):
        """NCO word (32-bit, or turns per vector for the twin) from vector ``at`` on."""
        if at < self.position:
            raise ValueError("NCO load for vector %d after vector %d was derotated"
                             % (at, self.position))
        self.loads.append((at, word))
        self.loads.sort(key=lambda item: item[0])

    def words(self, count):
        """Word of every vector of the next ``count`` and the word after them."""
        due = []
        while self.loads and self.loads[0][0] < self.position + count:
            due.append(self.loads.pop(0))
        return fill_words(count, self.word, due, self.position,
                          dtype=np.int64 if self.exact else np.float64)

    def run(self, re, im):
        """Derotated vectors of the next ``re.shape[1]`` input vectors."""
        count = re.shape[1]
        words, self.word = self.words(count)
        if self.exact:
            phases, self.phase = nco_phases(words, self.phase)
        else:
            # Accumulate the twin's phase in turns, wrapped only between runs
            phases = np.cumsum(np.concatenate([[self.phase], words[:-1]]))
            self.phase = float(phases[-1] + words[-1]) % 1.0 if count else self.phase
        return self.blocks.run(re, im, phases, self.config)
