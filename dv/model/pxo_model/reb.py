"""Model of the pxo_reb contents.

Need counts, claims and overruns depend on back-end timing and are not modelled.
"""

from dataclasses import dataclass, field

import numpy as np

from .common import N_ANT, N_SYM, SC_PER_RB


def subcarrier_bins(n_fft, n_rb):
    """FFT bin of every carrier subcarrier: bin (sc - N_sc/2) mod N."""
    n_sc = SC_PER_RB * n_rb
    if n_sc > n_fft:
        raise ValueError("%d RBs do not fit a %d-point FFT" % (n_rb, n_fft))
    return (np.arange(n_sc) - n_sc // 2) % n_fft


def beat_writes(n_fft, n_rb, k):
    """Where the two REs of beat bin k go: ((half, address) or None) for re[0] and re[1].

    Half 1 is the upper half-band, half 0 the lower.
    """
    half_sc = SC_PER_RB * n_rb // 2
    first = (1, k) if k < half_sc else None
    second = (0, half_sc - n_fft // 2 + k) if k >= n_fft // 2 - half_sc else None
    return first, second


@dataclass
class RebSymbol:
    """One symbol slot as the readers see it after the symbol is written.

    re/im: int64 (4, N_sc) REs per antenna and carrier subcarrier. exponent: the FFT
    exponent. sat_count: saturated REs of the symbol.
    """

    abs_slot: int
    sym: int
    exponent: int
    sat_count: int
    re: np.ndarray
    im: np.ndarray


@dataclass
class RebStore:
    """REB contents of every transformed symbol, keyed by (abs_slot, sym).

    The hardware holds one slot and overwrites symbol slot l with symbol l of the next
    slot. This store keeps every slot, so a back-end model reads ``get(slot, sym)`` as
    it would have read the REB while the symbol was held.
    """

    n_fft: int
    n_rb: int
    symbols: dict = field(default_factory=dict)
    order: list = field(default_factory=list)

    def write(self, abs_slot, sym, exponent, sat_count, bins_re, bins_im):
        index = subcarrier_bins(self.n_fft, self.n_rb)
        entry = RebSymbol(abs_slot=abs_slot, sym=sym, exponent=exponent, sat_count=sat_count,
                          re=bins_re[:, index].copy(), im=bins_im[:, index].copy())
        key = (abs_slot, sym)
        if key in self.symbols:
            raise ValueError("slot %d symbol %d written twice" % key)
        self.symbols[key] = entry
        self.order.append(key)

    def get(self, abs_slot, sym):
        return self.symbols.get((abs_slot, sym))

    def slots(self):
        """Absolute slot numbers in the order their first symbol was written."""
        seen = []
        for slot, _ in self.order:
            if slot not in seen:
                seen.append(slot)
        return seen

    def slot_arrays(self, abs_slot):
        """Arrays of one slot: re, im (14, 4, N_sc), exponent (14), sat_count (14), written (14).

        Symbols that were not transformed are zero and not written.
        """
        n_sc = SC_PER_RB * self.n_rb
        re = np.zeros((N_SYM, N_ANT, n_sc), dtype=np.int64)
        im = np.zeros((N_SYM, N_ANT, n_sc), dtype=np.int64)
        exponent = np.zeros(N_SYM, dtype=np.int64)
        sat_count = np.zeros(N_SYM, dtype=np.int64)
        written = np.zeros(N_SYM, dtype=bool)
        for sym in range(N_SYM):
            entry = self.get(abs_slot, sym)
            if entry is None:
                continue
            re[sym] = entry.re
            im[sym] = entry.im
            exponent[sym] = entry.exponent
            sat_count[sym] = entry.sat_count
            written[sym] = True
        return re, im, exponent, sat_count, written
