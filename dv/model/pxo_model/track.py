"""Closed tracking loop over the bit-true front end and the DMRS measurements.

The ingress and the framer run here vector range by vector range and symbol by symbol, so
that the NCO loads and window slips of pxo_trk take effect at the vectors that the loop
names, as the hardware applies them.
"""

from dataclasses import dataclass, field

import numpy as np

from .common import INGRESS_BLOCK, N_SYM, ABS_SLOT_MOD, cp_length, phase_factor, rnd, sat
from .fft import fft_symbol
from .fram import effective_backoff, phase_word


class IngressRun:
    """pxo_ingress over consecutive vector ranges, with NCO words from ``load`` calls.

    exact: bit-true numerics of ``ingress.ingress``. Otherwise the twin of
    ``ingress.ingress_double`` with a real-valued NCO frequency in turns per vector.
    """

    def __init__(self, config, n_ant=4, exact=True):
        self.exact = exact
        self.dc_enable = int(config.dc_enable)
        self.gain = int(config.gain) & 0xFFFF
        self.position = 0
        self.word = int(config.nco_freq) & 0xFFFFFFFF if exact else \
            ((int(config.nco_freq) + 2 ** 31) % 2 ** 32 - 2 ** 31) / 2 ** 32
        self.phase = 0 if exact else 0.0
        self.loads = []
        self.d_re = np.zeros(n_ant, dtype=np.int64)
        self.d_im = np.zeros(n_ant, dtype=np.int64)
        self.r_re = np.zeros(n_ant, dtype=np.int64)
        self.r_im = np.zeros(n_ant, dtype=np.int64)
        self.sum_re = np.zeros(n_ant, dtype=np.int64)
        self.sum_im = np.zeros(n_ant, dtype=np.int64)
        self.d = np.zeros(n_ant, dtype=np.complex128)
        self.removed = np.zeros(n_ant, dtype=np.complex128)
        self.block_sum = np.zeros(n_ant, dtype=np.complex128)

    def load(self, at, word):
        """NCO word (32-bit, or turns per vector for the twin) from vector ``at`` on."""
        if at < self.position:
            raise ValueError("NCO load for vector %d after vector %d was derotated"
                             % (at, self.position))
        self.loads.append((at, word))
        self.loads.sort(key=lambda item: item[0])

    def words(self, count):
        """Word of every vector of the next ``count`` and the word after them."""
        out = np.empty(count, dtype=np.int64 if self.exact else np.float64)
        word = self.word
        lo = 0
        while self.loads and self.loads[0][0] < self.position + count:
            at, new = self.loads.pop(0)
            out[lo:at - self.position] = word
            lo = at - self.position
            word = new
        out[lo:] = word
        return out, word

    def run(self, re, im):
        """Derotated vectors of the next ``re.shape[1]`` input vectors."""
        count = re.shape[1]
        words, last = self.words(count)
        if self.exact:
            steps = np.concatenate([[self.phase], words[:-1]])
            phases = np.cumsum(steps, dtype=np.int64) & 0xFFFFFFFF
            self.phase = int((phases[-1] + words[-1]) & 0xFFFFFFFF) if count else self.phase
        else:
            steps = np.concatenate([[self.phase], words[:-1]])
            phases = np.cumsum(steps)
            self.phase = float(phases[-1] + words[-1]) % 1.0 if count else self.phase
        self.word = last
        out = [np.zeros_like(re), np.zeros_like(im)] if self.exact else \
            np.zeros(re.shape, dtype=np.complex128)
        lo = 0
        while lo < count:
            offset = self.position % INGRESS_BLOCK
            hi = min(count, lo + INGRESS_BLOCK - offset)
            if self.exact:
                self._exact_part(re[:, lo:hi], im[:, lo:hi], phases[lo:hi], out, lo, hi, offset)
            else:
                self._double_part(re[:, lo:hi], im[:, lo:hi], phases[lo:hi], out, lo, hi, offset)
            self.position += hi - lo
            lo = hi
        return out if not self.exact else (out[0], out[1])

    def _exact_part(self, x_re, x_im, phases, out, lo, hi, offset):
        if offset == 0:
            # Step the removed value at the block start
            self.t_re = sat(rnd(self.d_re, 10), 16)
            self.t_im = sat(rnd(self.d_im, 10), 16)
            self.use_re = self.r_re.copy()
            self.use_im = self.r_im.copy()
            self.r_re = self.r_re + np.sign(self.t_re - self.r_re)
            self.r_im = self.r_im + np.sign(self.t_im - self.r_im)
            self.sum_re[:] = 0
            self.sum_im[:] = 0
        if self.dc_enable:
            y_re = sat(x_re - self.use_re[:, None], 16)
            y_im = sat(x_im - self.use_im[:, None], 16)
        else:
            y_re = sat(x_re, 16)
            y_im = sat(x_im, 16)
        z_re = sat(rnd(y_re * self.gain, 12), 16)
        z_im = sat(rnd(y_im * self.gain, 12), 16)
        big_c, big_s = phase_factor(phases)
        out[0][:, lo:hi] = sat(rnd(z_re * big_c + z_im * big_s, 15), 16)
        out[1][:, lo:hi] = sat(rnd(z_im * big_c - z_re * big_s, 15), 16)
        self.sum_re += x_re.sum(axis=1)
        self.sum_im += x_im.sum(axis=1)
        if offset + hi - lo == INGRESS_BLOCK:
            self.d_re = self.d_re + rnd(self.sum_re - self.d_re, 4)
            self.d_im = self.d_im + rnd(self.sum_im - self.d_im, 4)

    def _double_part(self, x_re, x_im, phases, out, lo, hi, offset):
        x = x_re.astype(np.float64) + 1j * x_im.astype(np.float64)
        if offset == 0:
            self.use = self.removed.copy()
            target = self.d / 1024.0
            self.removed = (self.removed.real + np.clip(target.real - self.removed.real, -1, 1)
                            + 1j * (self.removed.imag + np.clip(target.imag - self.removed.imag, -1, 1)))
            self.block_sum[:] = 0
        y = x - (self.use[:, None] if self.dc_enable else 0.0)
        out[:, lo:hi] = y * (self.gain / 4096.0) * np.exp(-2j * np.pi * phases)
        self.block_sum += x.sum(axis=1)
        if offset + hi - lo == INGRESS_BLOCK:
            self.d = self.d + (self.block_sum - self.d) / 16.0
