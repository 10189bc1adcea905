"""Bit-true model of the cell search: pxo_pss, pxo_sss and the acquisition loads of pxo_trk.

Every function takes ``exact=True`` for the bit-true numerics and ``exact=False`` for the
double-precision twin, which keeps the structure and drops the rounding, saturation and
quantized tables.

Top-level use
-------------
``search(re, im, cfg, exact=True)`` runs one search and returns a ``SearchResult``.

- ``re``, ``im``: int arrays (4, n), sample n of every antenna port since enable, fed at the
  carrier's real rate. ``cfg``: a ``SearchConfig`` with the register values of the search.
- ``state``: FOUND, NOT_FOUND or ABORTED, and ``reason`` for an end other than FOUND.
  INCOMPLETE means that the samples end before the search does, which is no design outcome,
  so a test must not use such a case. ``cfg.lmax4`` selects the ``LMAX4`` rule, and the SSB
  index is then ``ssb_index`` with ``half_frame`` beside it.
- ``registers()``: every register of the search window once the search has ended, by name
  (``SRCH_CTRL`` with ``START`` clear, ``SRCH_THR``, ``SRCH_STATUS``, ``SRCH_START``,
  ``SRCH_PCI``, ``SRCH_CFO``, ``SRCH_CFO_PARTS``, ``SRCH_T_OFF``, ``SRCH_PSS_AT``,
  ``SRCH_FRAME``, ``SRCH_SSS_METRIC``, ``SRCH_PBCH_METRIC``, ``SRCH_ACQ_AT``,
  ``SRCH_ACQ_METRIC``). ``status()`` is ``SRCH_STATUS`` alone.
- ``status_history``: (vector, ``SRCH_STATUS``) in order. Each value holds from shortly after
  that vector has left ``pxo_ingress`` (``TICK_LATENCY`` clocks) until the next entry.
- ``irq_window``: (first, last). ``IRQ_STATUS.SEARCH_DONE`` is set after vector ``first``
  has left ``pxo_ingress`` and before vector ``last`` does. None when it is not set
  (ABORTED). A found cell ends at the slot alignment, so ``first`` is then ``align_at``.
- ``nco_loads`` [(at, freq)] and ``grid_loads`` [(at, sym)]: the loads that ``pxo_trk``
  issues, the first NCO load being ``NCO_FREQ`` (plus 15 kHz with ``SSB_CENTER.HALF``) at n0
  and the last grid load the final restart. A found cell ends with the alignment load of the
  whole estimate at ``align_at``, whose word with 12 fraction bits is ``fll_word``. With
  ``HALF``, a search that ends ``NOT_FOUND`` ends with the load that takes the shift out,
  and ``unshift`` is (e_lo, e_hi, word): its vector lies from e_lo to e_hi, because it
  depends on the cycle of the decision. An aborted search lists the loads requested before
  the abort.
- ``align_at``: the vector of the final restart, ``reference_slot`` R, and ``slots``: every
  slot start from enable on the framer's grid as (vector, number that ``pxo_ctl`` gives the
  slot), provisional before ``align_at`` and R + 1, R + 2, ... after it, for at least four
  slots past ``align_at``. ``slot_number(start, srch_frame)`` gives the number after a later
  ``SRCH_FRAME`` write for the slots that start after the write.
- Rounds: ``cfg.restarts`` is ``MAX_RESTARTS``. Each round accepts the strongest detection of
  its acquisition window (``acq``, with ``tick_at`` the closing tick and ``p_hat`` the first
  image not yet received), confirms bursts 0 to B - 1 from p_hat on and processes bursts 1 to
  B - 1. A round that fails its end checks enters (r_(B-1), u) into ``exclusions`` (entries with
  their strike count and the round of their last rejection) and starts the next round, whose
  start vector is in ``pss_starts`` with the search-start load of the NCO. A round whose
  acquisition window holds no detection starts the next round with the list unchanged. Either
  failure of round R ends the search ``NOT_FOUND``. ``rounds`` logs each round (an empty one
  with ``acq_at`` None and ``bursts`` ""), ``round_exclusions`` the entries in force in each
  round, and ``restarts`` counts the returns. The start vector after a failed round depends on the
  decision's cycle. Where the allowance of the decision spans two start vectors,
  ``ambiguous`` says so and the model takes the earlier, so a test case must have no such
  entry. The decision after a processed last burst lies anywhere in the burst's budget, so a
  case whose round fails on a processed burst is always ambiguous.
- For debugging: ``acq`` (of the last round that acquired), ``detections`` (the detections of ``pxo_pss`` on the corrected
  input), ``references`` (r_b), ``confirmed`` (the p'_b), ``burst_log`` (each burst after the
  acquisition with its outcome: processed, missed or dropped), ``bursts`` (the processed
  ones with n_b, S_b, T_b, the slot number and the vector after their last SSB window),
  ``sss_share`` (S(n) over the sum of S) and ``end_at``.

Choices where the pages are silent: ``BURSTS_SEEN`` counts the confirmed bursts of the round,
not the accepted detection or the missed bursts. A detection whose tick is the closing tick of
the acquisition window is outside the window. A second strike makes an exclusion entry the
newest. ``SRCH_ACQ_*`` read zero before the first accepted timing of the search. Exclusion
windows are tested modulo T on indices that do not wrap, which is the 32-bit rule of the page
for a search shorter than 2^32 vectors. The burst processor is taken to be idle at
every confirmation and to find the four SSB symbols written before its deadline whenever the
framer has their spans, because the symbols are written within about 5N vectors of the PSS and
the deadline is 16N. A burst ends within one slot (15N vectors) of its last SSB window, the
budget of the ``pxo_sss`` page. A stop (``abort_at``, ``rate_error_at``) must lie more than
``TICK_LATENCY`` clocks of samples from every event of the search and outside the window of
its end, else ``ValueError`` is raised, because the outcome then depends on cycle timing. A
rate error after the bursts have ended is ignored, because ``pxo_pss`` is stopped then.
"""

import math
from dataclasses import dataclass, field

import numpy as np
from scipy.signal import fftconvolve

from .common import ABS_SLOT_MOD, RE_FRAC_W, SC_PER_RB, phase_factor, rnd, sat, to_signed
from .fft import fft_symbol
from .fram import FramConfig, effective_backoff, grid, phase_word
from .common import INGRESS_BLOCK
from .ingress import (IngressBlocks, IngressConfig, block_configs, ingress, ingress_double,
                      nco_phases, nco_words)

# Search constants
PSS_LEN = 127
PSS_START = 56
N_HYP = 5
HYPS = (-2, -1, 0, 1, 2)
SQRT_HALF_Q15 = 23170
THR_RESET = 0x0900
PERIODS_MS = (5, 10, 20, 40, 80, 160)
CORDIC_STEPS = 14
FRAC_SCALE = 14015
HALF_FRAME = 150
MASK32 = 0xFFFFFFFF
TICK_LATENCY = 1000
BURST_BUDGET_SLOTS = 1
HALF_PHI = 4608
HALF_PSI = 35072
FRAC_TO_NCO = 586406201
FLL_MOD = 1 << 44
EXCLUSIONS = 4
RESTARTS_RESET = 4


# Sequences of TS 38.211
def m_sequence(taps, init):
    x = list(init) + [0] * (PSS_LEN - 7)
    for i in range(PSS_LEN - 7):
        x[i + 7] = sum(x[i + t] for t in taps) % 2
    return np.array(x, dtype=np.int64)


_PSS_X = m_sequence((4, 0), (0, 1, 1, 0, 1, 1, 1))
_SSS_X0 = m_sequence((4, 0), (1, 0, 0, 0, 0, 0, 0))
_SSS_X1 = m_sequence((1, 0), (1, 0, 0, 0, 0, 0, 0))


def pss_sequence(n_id2):
    """d_PSS(n) of section 7.4.2.2.1, +/-1."""
    m = (np.arange(PSS_LEN) + 43 * n_id2) % PSS_LEN
    return 1 - 2 * _PSS_X[m]


def sss_sequence(n_id1, n_id2):
    """d_SSS(n) of section 7.4.2.3.1, +/-1."""
    m0 = 15 * (n_id1 // 112) + 5 * n_id2
    m1 = n_id1 % 112
    n = np.arange(PSS_LEN)
    return (1 - 2 * _SSS_X0[(n + m0) % PSS_LEN]) * (1 - 2 * _SSS_X1[(n + m1) % PSS_LEN])


def gold(c_init, length):
    """c(n) of section 5.2.1."""
    nc = 1600
    total = nc + length + 31
    x1 = np.zeros(total, dtype=np.int64)
    x2 = np.zeros(total, dtype=np.int64)
    x1[0] = 1
    for i in range(31):
        x2[i] = (c_init >> i) & 1
    for n in range(total - 31):
        x1[n + 31] = (x1[n + 3] + x1[n]) % 2
        x2[n + 31] = (x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) % 2
    return (x1[nc:nc + length] + x2[nc:nc + length]) % 2


def pbch_dmrs(n_id, ssb_index):
    """rho_i(m) = (1 - 2c(2m)) + j (1 - 2c(2m + 1)), m = 0 to 143, unscaled."""
    c_init = ((1 << 11) * (ssb_index + 1) * (n_id // 4 + 1) + (1 << 6) * (ssb_index + 1)
              + n_id % 4)
    c = gold(c_init, 288)
    return (1 - 2 * c[0::2]) + 1j * (1 - 2 * c[1::2])


def pbch_dmrs_positions(n_id):
    """(SSB symbol, SSB subcarrier) of DMRS index m = 0 to 143."""
    v = n_id % 4
    out = [(1, v + 4 * i) for i in range(60)]
    out += [(2, v + 4 * i) for i in range(12)]
    out += [(2, 192 + v + 4 * i) for i in range(12)]
    out += [(3, v + 4 * i) for i in range(60)]
    return np.array(out, dtype=np.int64)


# Tables of pxo_pss
def fir_taps(n_fft, exact=True):
    """Quantized coefficients h[i] (exact) or 2 g[i] / sum(g) (twin), and G."""
    s = 4096 // n_fft
    d = n_fft // 128
    taps = 8 * d
    i = np.arange(taps, dtype=np.float64)
    w = 0.54 - 0.46 * np.cos(2 * np.pi * i / (taps - 1))
    fc = 23.0 * s / 1024.0
    g = w * np.sinc(2 * fc * (i - (taps - 1) / 2.0))
    gain_bits = 19 - int(math.log2(s))
    if not exact:
        return 2.0 * g / g.sum(), gain_bits
    return np.floor(2.0 ** gain_bits * g / g.sum() + 0.5).astype(np.int64), gain_bits


def pss_waveform(n_id2, exact=True):
    """c_u[n] at 3.84 Msps, quantized as floor(6 c + 0.5) per part (exact) or 6 c (twin)."""
    d = pss_sequence(n_id2).astype(np.float64)
    m = np.arange(PSS_LEN) - 63
    n = np.arange(128)
    c = (d[None, :] * np.exp(2j * np.pi * np.outer(n, m) / 128)).sum(axis=1)
    if not exact:
        return 6.0 * c
    return np.floor(6 * c.real + 0.5) + 1j * np.floor(6 * c.imag + 0.5)


@dataclass
class SearchConfig:
    """Carrier, ingress, framer and search registers of one search.

    ``start_count`` is c, the vectors out of the ingress before the first cycle in which the
    search runs. ``bursts``, ``period`` and ``n_id2`` are the ``SRCH_CTRL`` fields (``n_id2``
    3 allows any), ``thr`` is ``SRCH_THR``. ``grid_offset`` is ``TIMING.GRID_OFFSET``,
    ``abs_slot`` the ``ABS_SLOT`` value written before enable, and ``srch_frame`` the
    ``SRCH_FRAME`` value in force at the final grid restart. ``abort_at`` is the vector index
    at which a disable or the first clear cycle of a soft reset stops the search (None for
    none), and ``rate_error_at`` the vector at which ``pxo_pss`` reports a rate error.
    ``ssb_half`` is ``SSB_CENTER.HALF``. ``open_load_at`` is the vector A of an NCO load of
    ``pxo_trk`` that is still open in the cycle of the ``START`` write (an FLL load), None for
    none: the search then starts with c = A + 1 if that is later than ``start_count``.
    ``loads_before`` lists the NCO loads (at, word) in force before the search, such as that
    FLL load, which set the NCO phase at n0.
    """

    n_fft: int
    n_rb: int
    ssb_center: int
    nco_freq: int = 0
    dc_enable: int = 0
    gain: int = 0x1000
    start_count: int = 0
    bursts: int = 4
    period: int = 2
    n_id2: int = 3
    thr: int = THR_RESET
    backoff: int = 0
    f0_phase: int = 0
    grid_offset: int = 0
    abs_slot: int = 0
    srch_frame: int = 0
    abort_at: int = None
    rate_error_at: int = None
    lmax4: int = 0
    restarts: int = RESTARTS_RESET
    ssb_half: int = 0
    open_load_at: int = None
    loads_before: list = field(default_factory=list)

    def start_count_run(self):
        """c of the first cycle in which pxo_pss runs, after the wait for an open load."""
        if self.open_load_at is not None and self.open_load_at + 1 > self.start_count:
            return self.open_load_at + 1
        return self.start_count

    def ctrl(self):
        """SRCH_CTRL as it reads once the search has ended."""
        return ((self.n_id2 & 3) << 2 | (self.bursts & 15) << 4 | (self.period & 7) << 8
                | (self.lmax4 & 1) << 11 | (self.restarts & 15) << 12)


STATE_CODES = dict(IDLE=0, ACQUIRE=1, CONFIRM=2, FOUND=3, NOT_FOUND=4, ABORTED=5)
RESULT_REGISTERS = ("SRCH_PCI", "SRCH_CFO", "SRCH_CFO_PARTS", "SRCH_T_OFF", "SRCH_PSS_AT",
                    "SRCH_SSS_METRIC", "SRCH_PBCH_METRIC")


@dataclass
class SearchResult:
    """Outcome of one search, see ``search``."""

    state: str
    n0: int
    cfg: SearchConfig = None
    detections: list = field(default_factory=list)
    acq: dict = None
    confirmed: list = field(default_factory=list)
    references: list = field(default_factory=list)
    burst_log: list = field(default_factory=list)
    bursts: list = field(default_factory=list)
    sss_share: float = 0.0
    bursts_seen: int = 0
    rate_error: bool = False
    restarts: int = 0
    round_start: int = 0
    writes: int = 0
    exclusions: list = field(default_factory=list)
    round_exclusions: list = field(default_factory=list)
    rounds: list = field(default_factory=list)
    pss_starts: list = field(default_factory=list)
    ambiguous: list = field(default_factory=list)
    pbch_share: float = 0.0
    pci: int = 0
    ssb_index: int = 0
    half_frame: int = 0
    hypothesis: int = 0
    n_id2: int = 0
    cfo_hyp: int = 0
    cfo_frac: int = 0
    cfo_hz: float = 0
    t_off: int = 0
    pss_at: int = 0
    sss_metric: int = 0
    pbch_metric: int = 0
    acq_at: int = 0
    acq_metric: int = 0
    nco_loads: list = field(default_factory=list)
    grid_loads: list = field(default_factory=list)
    fll_word: int = None
    unshift: tuple = None
    status_history: list = field(default_factory=list)
    irq_window: tuple = None
    end_at: int = None
    align_at: int = None
    reference_slot: int = None
    slots: list = field(default_factory=list)
    reason: str = ""

    def status(self):
        """SRCH_STATUS after the end."""
        return (STATE_CODES.get(self.state, 0) | min(self.bursts_seen, 15) << 4
                | int(self.rate_error) << 8 | (self.restarts & 15) << 12)

    def registers(self):
        """Every register of the search window after the end, by name."""
        found = self.state == "FOUND"
        regs = dict(SRCH_CTRL=self.cfg.ctrl(),
                    SRCH_THR=self.cfg.thr & 0xFFFF,
                    SRCH_STATUS=self.status(),
                    SRCH_START=self.round_start & MASK32,
                    SRCH_FRAME=self.cfg.srch_frame & 0x103FF,
                    SRCH_ACQ_AT=self.acq_at & MASK32 if self.acq else 0,
                    SRCH_ACQ_METRIC=(int(self.acq_metric) >> 11) & MASK32 if self.acq else 0)
        if found:
            regs.update(SRCH_PCI=(self.pci & 0x3FF) | (self.ssb_index & 7) << 16
                        | (self.half_frame & 1) << 19 | (self.n_id2 & 3) << 20,
                        SRCH_CFO=int(self.cfo_hz) & MASK32,
                        SRCH_CFO_PARTS=(self.cfo_hyp & 7) | (int(self.cfo_frac) & 0xFFFF) << 16,
                        SRCH_T_OFF=self.t_off & 0xFFFFF,
                        SRCH_PSS_AT=self.pss_at & MASK32,
                        SRCH_SSS_METRIC=(int(self.sss_metric) >> 8) & MASK32,
                        SRCH_PBCH_METRIC=int(self.pbch_metric) & MASK32)
        else:
            regs.update({name: 0 for name in RESULT_REGISTERS})
        return regs

    def slot_number(self, start, srch_frame=None):
        """Number of the slot that starts at vector ``start`` after the final restart.

        With ``srch_frame`` the numbers follow a later write of ``SRCH_FRAME`` with that value,
        for the slots that start after the write.
        """
        starts = [s for s, _ in self.slots if s > self.align_at]
        k = starts.index(start)
        if srch_frame is None:
            return dict(self.slots)[start]
        return (reference_slot(srch_frame, self.ssb_index) + 1 + k) % ABS_SLOT_MOD


# Ingress with the NCO loads of pxo_trk
def ingress_loaded(re, im, cfg, loads, exact=True, horizon=None):
    """Ingress output of vectors 0 to ``horizon`` with NCO_FREQ, the loads before the search
    and loads [(at, freq)].

    The word is ``NCO_FREQ`` from vector 0 and changes at the vector ``at`` of every load, the
    phase continuous. DC removal and gain follow the ingress page.
    """
    n = re.shape[1] if horizon is None else min(horizon, re.shape[1])
    configs = block_configs(n, [], IngressConfig(cfg.dc_enable, cfg.gain, cfg.nco_freq & MASK32))
    words = [(0, cfg.nco_freq & MASK32)] + sorted(cfg.loads_before) + list(loads)
    own = [True] * len(configs)
    if cfg.dc_enable:
        if not exact:
            return ingress_double(re[:, :n], im[:, :n], configs, loads=words, own=own)
        out_re, out_im, _ = ingress(re[:, :n], im[:, :n], configs, loads=words, own=own)
        return out_re + 1j * out_im
    return _INGRESS_CACHE.output(re, im, n, configs, words, own, exact)


class IngressCache:
    """Ingress output kept from the previous call on the same samples.

    Without DC removal every output vector depends only on its input, the gain and its NCO
    phase, so a call recomputes only the blocks from the first vector whose word differs
    from the kept call's. The blocks are those of ``ingress``, so the twin rounds alike.
    """

    def __init__(self):
        self.kept = {}

    def output(self, re, im, n, configs, loads, own, exact):
        words = nco_words(n, configs, loads, own)
        phases, _ = nco_phases(words)
        kept = self.kept.get(exact)
        first = 0
        if kept is not None and kept["re"] is re and kept["im"] is im \
                and kept["gain"] == configs[0].gain:
            common = min(n, kept["words"].size)
            differ = np.flatnonzero(words[:common] != kept["words"][:common])
            first = int(differ[0]) if differ.size else common
            first -= first % INGRESS_BLOCK
        out = np.zeros((re.shape[0], n), dtype=np.complex128)
        if first:
            out[:, :first] = kept["out"][:, :first]
        blocks = IngressBlocks(re.shape[0], exact=exact)
        blocks.position = first
        config = configs[0]
        for lo in range(first, n, INGRESS_BLOCK):
            hi = min(n, lo + INGRESS_BLOCK)
            if exact:
                part_re, part_im = blocks.run(np.asarray(re[:, lo:hi], dtype=np.int64),
                                              np.asarray(im[:, lo:hi], dtype=np.int64),
                                              phases[lo:hi], config)
                out[:, lo:hi] = part_re + 1j * part_im
            else:
                out[:, lo:hi] = blocks.run(re[:, lo:hi], im[:, lo:hi], phases[lo:hi] / 2 ** 32,
                                           config)
        self.kept[exact] = dict(re=re, im=im, gain=config.gain, words=words, out=out)
        return out


_INGRESS_CACHE = IngressCache()


# pxo_pss
def start_vector(n_fft, start_count):
    return -(-(start_count + 32) // n_fft) * n_fft


def ssb_shift(x, cfg, n0, exact=True, first=0):
    """v_a[t]: vectors from n0 + ``first`` on, turned by -k(t) 2^-12 turn."""
    s = 4096 // cfg.n_fft
    d = cfg.ssb_center - 1 - 6 * cfg.n_rb
    u = (d * s) % 4096
    v = x[:, n0 + first:]
    t = first + np.arange(v.shape[1], dtype=np.int64)
    k = (t * u) % 4096
    if not exact:
        return v * np.exp(-2j * np.pi * k / 4096)
    big_c, big_s = phase_factor(k << 20)
    re = v.real.astype(np.int64)
    im = v.imag.astype(np.int64)
    return (sat(rnd(re * big_c + im * big_s, 15), 16)
            + 1j * sat(rnd(im * big_c - re * big_s, 15), 16))


def decimate(v, n_fft, exact=True):
    """y_a[j] for every j with jD inside the vectors."""
    d = n_fft // 128
    h, gain_bits = fir_taps(n_fft, exact)
    taps = h.size
    count = (v.shape[1] - 1) // d + 1
    padded = np.concatenate([np.zeros((v.shape[0], taps - 1), dtype=v.dtype), v], axis=1)
    windows = np.lib.stride_tricks.sliding_window_view(padded, taps, axis=1)[:, ::d][:, :count]
    acc = windows @ h[::-1].astype(np.float64)
    if not exact:
        return acc
    re = np.rint(acc.real).astype(np.int64)
    im = np.rint(acc.imag).astype(np.int64)
    return sat(rnd(re, gain_bits - 1), 16) + 1j * sat(rnd(im, gain_bits - 1), 16)


def turn_eighths(z_re, z_im, r, exact=True):
    """R(z, r): z turned by r eighths of a turn."""
    if not exact:
        w = np.exp(1j * np.pi * r / 4)
        z = (z_re + 1j * z_im) * w
        return z.real, z.imag
    if r % 2:
        z_re, z_im = rnd((z_re - z_im) * SQRT_HALF_Q15, 15), rnd((z_re + z_im) * SQRT_HALF_Q15, 15)
        r -= 1
    for _ in range(r // 2):
        z_re, z_im = -z_im, z_re
    return z_re, z_im


def pss_metrics(y, exact=True, sequences=(0, 1, 2)):
    """M[j, u, h] (h index 0 to 4 for -2 to 2) and E[j].

    Only the metrics of ``sequences`` are computed, the others read zero.
    """
    count = y.shape[1]
    metric = np.zeros((count, 3, N_HYP), dtype=np.int64 if exact else np.float64)
    q = np.stack([pss_waveform(u, exact) for u in range(3)], axis=1)
    for a in range(y.shape[0]):
        parts = []
        for p in range(4):
            # Correlate by FFT, then round. The sums are integers below 2^31, so the
            # rounding restores them exactly while the FFT error stays far below 0.5.
            taps = np.conj(q[32 * p:32 * p + 32, :])[::-1]
            zero = np.zeros(count, dtype=np.complex128)
            acc = np.stack([fftconvolve(y[a], taps[:, k])[:count] if k in sequences else zero
                            for k in range(3)], axis=1)
            shift = 127 - 32 * p - 31
            acc = np.concatenate([np.zeros((shift, 3), dtype=acc.dtype), acc[:count - shift]])
            if exact:
                whole = np.rint(acc)
                if np.abs(acc - whole).max() > 0.05:
                    raise ArithmeticError("correlation lost integer precision")
                parts.append((whole.real.astype(np.int64), whole.imag.astype(np.int64)))
            else:
                parts.append((acc.real, acc.imag))
        for hi, h in enumerate(HYPS):
            c_re = 0
            c_im = 0
            for p in range(4):
                r_re, r_im = turn_eighths(parts[p][0], parts[p][1], (-h * p) % 8, exact)
                c_re = c_re + r_re
                c_im = c_im + r_im
            if exact:
                z_re = sat(rnd(c_re, 8), 20)
                z_im = sat(rnd(c_im, 8), 20)
            else:
                z_re = c_re / 256.0
                z_im = c_im / 256.0
            metric[:, :, hi] += z_re * z_re + z_im * z_im
    if exact:
        power = (y.real.astype(np.int64) ** 2 + y.imag.astype(np.int64) ** 2).sum(axis=0)
    else:
        power = (np.abs(y) ** 2).sum(axis=0)
    return metric, power


def pss_detect(metric, power, thr, n_id2_sel, exact=True, accept=None, excluded=None):
    """Detections of the peak detector: dicts with report, peak, u, h, metric, level.

    Until the accept the candidate runs over the allowed sequences with the factor THR. From
    the sample after ``accept`` = (j_a, u) on, only u is allowed and the factor is
    floor(THR / 2), and a window open at the accept keeps its best. ``excluded`` (count, 3)
    marks the metrics that the exclusion list drops, which neither open nor extend a window.
    """
    count = metric.shape[0]
    allowed = [0, 1, 2] if n_id2_sel == 3 else [n_id2_sel]
    if excluded is not None and excluded.any():
        metric = metric.copy()
        metric[excluded] = -1
    flat = metric[:, allowed, :].reshape(count, -1)
    pick = np.argmax(flat, axis=1)
    first_best = flat[np.arange(count), pick]
    first_u = np.array(allowed)[pick // N_HYP]
    first_h = pick % N_HYP - 2
    per_u_best = metric.max(axis=2)
    per_u_h = np.argmax(metric, axis=2) - 2

    # Energy of the 128 correlated samples
    if exact:
        energy = np.concatenate([[0], np.cumsum(power.astype(np.int64))])
    else:
        energy = np.concatenate([[0.0], np.cumsum(power)])
    index = np.arange(count)
    window = energy[index + 1] - energy[np.maximum(index - 127, 0)]

    # Candidate and factor of every sample, the accepted sequence at half the factor after
    # the accept
    candidate = first_best.copy()
    cand_u = first_u.copy()
    cand_h = first_h.copy()
    if exact:
        factor = np.full(count, thr, dtype=np.int64)
    else:
        factor = np.full(count, float(thr))
    if accept is not None and accept[0] + 1 < count:
        later = slice(accept[0] + 1, count)
        candidate[later] = per_u_best[later, accept[1]]
        cand_u[later] = accept[1]
        cand_h[later] = per_u_h[later, accept[1]]
        factor[later] = thr // 2

    # Samples that open a peak window from the idle detector
    if exact:
        opens = np.flatnonzero(4096 * candidate > factor * window)
    else:
        opens = np.flatnonzero(4096.0 * candidate > factor * window)
    opens = opens[opens >= 256]

    # Follow the best until 127 samples pass without a larger candidate
    detections = []
    position = 256
    while True:
        k = np.searchsorted(opens, position)
        if k == opens.size:
            break
        peak = int(opens[k])
        while True:
            stretch = candidate[peak + 1:min(count, peak + 128)]
            larger = np.flatnonzero(stretch > candidate[peak])
            if larger.size == 0:
                break
            peak = peak + 1 + int(larger[0])
        if peak + 127 >= count:
            break
        detections.append(dict(report=peak + 127, peak=peak, u=int(cand_u[peak]),
                               h=int(cand_h[peak]), metric=candidate[peak],
                               level=window[peak]))
        position = peak + 128
    return detections, count


def exclusion_mask(entries, n0, count, period, d):
    """(count, 3) True where the metric of sequence u at sample j is excluded."""
    mask = np.zeros((count, 3), dtype=bool)
    v = n0 + (np.arange(count, dtype=np.int64) - 131) * d
    for x, u in entries:
        offset = (v - x) % period
        mask[:, u] |= (offset <= 8 * d) | (offset >= period - 8 * d)
    return mask


def run_pss(x, cfg, n0, exact=True, accept=None, exclusions=(), kept=None):
    """Detections of pxo_pss started at n0 on the ingress output x, and the last tick.

    ``kept`` (metric, power) of an earlier run from the same n0 on the same vectors, which a
    later NCO load leaves unchanged, spares their correlation. The bit-true run then
    correlates only the later samples, and after the accept only the accepted sequence. The
    metrics and energies of the run are left in ``kept`` when it is a list.
    """
    d = cfg.n_fft // 128
    period = 30 * cfg.n_fft * PERIODS_MS[cfg.period]
    sequences = (0, 1, 2) if cfg.n_id2 == 3 else (cfg.n_id2,)
    reuse = exact and kept is not None and len(kept) == 2 and kept[0].shape[0] > 135
    if reuse:
        # Samples from j_from on need y from j_from - 127 and the filter 8 samples earlier
        old_metric, old_power = kept
        j_from = old_metric.shape[0]
        start = j_from - 135
        v = ssb_shift(x, cfg, n0, exact, first=start * d)
        y = decimate(v, cfg.n_fft, exact)[:, 8:]
        later = sequences
        if accept is not None and accept[0] < j_from:
            later = (accept[1],)
        metric, power = pss_metrics(y, exact, later)
        metric = np.concatenate([old_metric, metric[127:]])
        power = np.concatenate([old_power, power[127:]])
    else:
        v = ssb_shift(x, cfg, n0, exact)
        y = decimate(v, cfg.n_fft, exact)
        metric, power = pss_metrics(y, exact, sequences)
    if isinstance(kept, list):
        kept[:] = [metric, power]
    excluded = exclusion_mask(exclusions, n0, metric.shape[0], period, d) if exclusions else None
    detections, count = pss_detect(metric, power, cfg.thr, cfg.n_id2, exact, accept, excluded)
    for det in detections:
        det["pss_at"] = (n0 + (det["peak"] - 131) * d) & MASK32
        det["tick_at"] = n0 + det["report"] * d
    return detections, n0 + (count - 1) * d


# SSB resource elements of one burst
def ssb_elements(x, cfg, entries, exact=True):
    """Y[a][l][k] of SSB symbols l = 0 to 3 from the framer spans of symbols 2 to 5."""
    n_fft = cfg.n_fft
    n_sc = SC_PER_RB * cfg.n_rb
    sc = cfg.ssb_center - 120 + np.arange(240)
    bins = (sc - n_sc // 2) % n_fft
    out = np.zeros((x.shape[0], 4, 240), dtype=np.complex128)
    for l, entry in enumerate(entries):
        lo = entry["window"]
        word = phase_word(cfg.f0_phase, n_fft, entry["abs_slot"] % 2, entry["sym"])
        if not exact:
            spectrum = np.fft.fft(x[:, lo:lo + n_fft] * np.exp(2j * np.pi * word / 2 ** 32), axis=1)
            out[:, l, :] = spectrum[:, bins] / n_fft
            continue
        re = x[:, lo:lo + n_fft].real.astype(np.int64)
        im = x[:, lo:lo + n_fft].imag.astype(np.int64)
        big_c, big_s = phase_factor(word)
        buf_re = sat(rnd(re * int(big_c) - im * int(big_s), 15), 16)
        buf_im = sat(rnd(re * int(big_s) + im * int(big_c), 15), 16)
        peak = int(max(np.abs(buf_re).max(), np.abs(buf_im).max()))
        energy = int((buf_re * buf_re + buf_im * buf_im).sum())
        sym = fft_symbol(buf_re, buf_im, peak, energy)

        # Take the 16-bit value of each RE component at the input of pxo_sss
        out[:, l, :] = (sym.bins_re[:, bins] >> RE_FRAC_W) + 1j * (sym.bins_im[:, bins] >> RE_FRAC_W)
    return out


# pxo_sss
_SSS_TABLE = {u: np.stack([sss_sequence(n, u) for n in range(336)]) for u in range(3)}


def sss_pass(y, u, exact=True):
    """S_b(n) for n = 0 to 335 and X_b(n)."""
    seg = y[:, :, PSS_START:PSS_START + PSS_LEN]
    h = seg[:, 0, :] * pss_sequence(u)[None, :]
    if exact:
        y_re = seg[:, 2, :].real.astype(np.int64)
        y_im = seg[:, 2, :].imag.astype(np.int64)
        h_re = h.real.astype(np.int64)
        h_im = h.imag.astype(np.int64)
        g_re = sat(rnd((y_re * h_re + y_im * h_im).sum(axis=0), 15), 20)
        g_im = sat(rnd((y_im * h_re - y_re * h_im).sum(axis=0), 15), 20)
        x_re = _SSS_TABLE[u] @ g_re
        x_im = _SSS_TABLE[u] @ g_im
        return np.minimum(x_re * x_re + x_im * x_im, (1 << 40) - 1), x_re + 1j * x_im
    g = (seg[:, 2, :] * np.conj(h)).sum(axis=0) / 2 ** 15
    x = _SSS_TABLE[u] @ g
    return np.abs(x) ** 2, x


def coarse_pass(y, u, n_id, hypothesis, exact=True):
    """V_b: symbol 1 DMRS REs inside the PSS band against the channel of the PSS."""
    m = np.arange(60)
    k = n_id % 4 + 4 * m
    inside = (k >= PSS_START) & (k < PSS_START + PSS_LEN)
    m = m[inside]
    k = k[inside]
    h = y[:, 0, k] * pss_sequence(u)[k - PSS_START][None, :]
    rho = pbch_dmrs(n_id, hypothesis)[m]
    if not exact:
        p = (y[:, 1, k] * np.conj(h)).sum(axis=0) / 2 ** 15
        return complex((p * np.conj(rho)).sum())
    y_re = y[:, 1, k].real.astype(np.int64)
    y_im = y[:, 1, k].imag.astype(np.int64)
    h_re = h.real.astype(np.int64)
    h_im = h.imag.astype(np.int64)
    p_re = sat(rnd((y_re * h_re + y_im * h_im).sum(axis=0), 15), 20)
    p_im = sat(rnd((y_im * h_re - y_re * h_im).sum(axis=0), 15), 20)
    r_re = rho.real.astype(np.int64)
    r_im = rho.imag.astype(np.int64)
    return complex(int((p_re * r_re + p_im * r_im).sum()), int((p_im * r_re - p_re * r_im).sum()))


def frequency_branch(phi, psi):
    """q from the two-symbol angle phi and the one-symbol angle psi, 2^-16 turn."""
    e = to_signed((psi - (phi >> 1)) & 0xFFFF, 16)
    if abs(e) < 16384:
        return 0
    return 1 if phi < 0 else -1


def backoff_rotation(n_fft, backoff, exact=True):
    """(C, S) that turn RE j = 0 to 5 of a PBCH DMRS block back by 4jB/N turn.

    Exact: the index (j d) mod 4,096 with d = (B 2^(5 - f)) mod 4,096 and the quarter-wave
    table of the ingress page. Twin: exp(j 2 pi 4jB/N).
    """
    b = effective_backoff(n_fft, backoff)
    j = np.arange(6, dtype=np.int64)
    if not exact:
        return np.exp(2j * np.pi * 4 * j * b / n_fft)
    f = int(math.log2(n_fft // 512))
    step = (b << (5 - f)) % 4096
    return phase_factor(((j * step) % 4096) << 20)


def pbch_pass(y, n_id, n_fft, backoff, exact=True):
    """T_b(i) for SSB index i = 0 to 7, each RE turned back by the window back-off."""
    pos = pbch_dmrs_positions(n_id)
    values = y[:, pos[:, 0], pos[:, 1]]
    rotation = backoff_rotation(n_fft, backoff, exact)
    if exact:
        big_c = np.tile(np.asarray(rotation[0], dtype=np.int64), 24)
        big_s = np.tile(np.asarray(rotation[1], dtype=np.int64), 24)
        y_re = values.real.astype(np.int64)
        y_im = values.imag.astype(np.int64)
        v_re = rnd(y_re * big_c - y_im * big_s, 15)
        v_im = rnd(y_im * big_c + y_re * big_s, 15)
    else:
        values = values * np.tile(rotation, 24)[None, :]
    out = []
    for i in range(8):
        rho = pbch_dmrs(n_id, i)
        if exact:
            r_re = rho.real.astype(np.int64)
            r_im = rho.imag.astype(np.int64)
            w_re = (v_re * r_re + v_im * r_im).reshape(-1, 24, 6).sum(axis=2)
            w_im = (v_im * r_re - v_re * r_im).reshape(-1, 24, 6).sum(axis=2)
            out.append(int(rnd(w_re * w_re + w_im * w_im, 16).sum()))
        else:
            w = (values * np.conj(rho)).reshape(-1, 24, 6).sum(axis=2)
            out.append(float((np.abs(w) ** 2).sum() / 2 ** 16))
    return out


def cordic_angle(z_re, z_im):
    """phi in 2^-16 turn, signed 16 bits, by the vectoring CORDIC of the page."""
    x = to_signed(z_re, 34)
    y = to_signed(z_im, 34)
    theta = 0
    if x < 0:
        x, y = -x, -y
        theta = 32768
    for i in range(CORDIC_STEPS):
        step = int(math.floor(65536 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5))
        if y >= 0:
            x, y = x + (y >> i), y - (x >> i)
            theta += step
        else:
            x, y = x - (y >> i), y + (x >> i)
            theta -= step
    return to_signed(theta & 0xFFFF, 16)


def delta_vectors(n_fft, ssb_index):
    cp = 9 * n_fft // 128
    symbol = 2 + 6 * (ssb_index % 2)
    return (15 * n_fft * (ssb_index // 2) + n_fft + 11 * n_fft // 128
            + (symbol - 1) * (n_fft + cp) + cp)


# Search sequence
def reference_slot(srch_frame, ssb_index):
    """R = 20 SFN + 10 HALF + floor(i / 2)."""
    sfn = srch_frame & 0x3FF
    half = (srch_frame >> 16) & 1
    return (20 * sfn + 10 * half + ssb_index // 2) % ABS_SLOT_MOD


def search_grid(cfg, restarts, writes, n_vectors):
    """Framer spans from enable with the search's grid restarts and slot loads."""
    config = FramConfig(n_fft=cfg.n_fft, grid_offset=cfg.grid_offset, backoff=cfg.backoff,
                        f0_phase=cfg.f0_phase, abs_slot_writes=[(-1, cfg.abs_slot)] + writes,
                        restarts=sorted(restarts))
    return grid(config, n_vectors)


def burst_spans(spans, start):
    """The spans of framer symbols 2 to 5 of the slot whose symbol 2 starts at ``start``."""
    for k, entry in enumerate(spans):
        if entry["sym"] == 2 and entry["start"] == start:
            out = [e for e in spans[k:k + 4] if e["slot_index"] == entry["slot_index"]]
            return out if [e["sym"] for e in out] == [2, 3, 4, 5] else None
    return None


def tick_vectors(n_fft, cycles):
    """Vectors that arrive at the real rate in ``cycles`` clocks, rounded up."""
    per_vector = 3 * 4096 // n_fft
    return -(-cycles // per_vector)


def restart_vector(cfg, window, result, what):
    """Start vector of pxo_pss after a decision between the vectors of ``window``.

    ``srch_pss_run`` rises a few cycles after the decision, so c lies from window[0] + 1 to
    window[1] + 1. A start vector that depends on where in that span the decision falls is
    recorded in ``result.ambiguous``, because the NCO phase of the next round depends on it.
    """
    first = start_vector(cfg.n_fft, window[0] + 1)
    last = start_vector(cfg.n_fft, window[1] + 1)
    if first != last:
        result.ambiguous.append("%s: start vector %d to %d" % (what, first, last))
    result.pss_starts.append(first)
    return first


def in_window(v, x, period, d):
    offset = (v - x) % period
    return offset <= 8 * d or offset >= period - 8 * d


def reject(result, x, u, period, d):
    """Enter the rejection (x, u) of the current round into the exclusion list.

    The lowest-index entry of u whose window holds x takes the strike. Otherwise the new entry
    goes into the lowest-index free entry, else over the oldest-written entry of one strike,
    else over the oldest-written entry. The list index of an entry is its place in the list.
    """
    entries = result.exclusions
    result.writes += 1
    for entry in entries:
        if entry["u"] == u and in_window(x, entry["x"], period, d):
            entry.update(x=x, strikes=2, round=result.restarts, written=result.writes)
            return
    entry = dict(x=x, u=u, strikes=1, round=result.restarts, written=result.writes)
    if len(entries) < EXCLUSIONS:
        entries.append(entry)
        return
    pool = [k for k in range(len(entries)) if entries[k]["strikes"] == 1] \
        or list(range(len(entries)))
    oldest = min(pool, key=lambda k: entries[k]["written"])
    entries[oldest] = entry


def active_exclusions(result):
    """(x, u) of the entries that exclude in the current round."""
    return [(e["x"], e["u"]) for e in result.exclusions
            if e["strikes"] == 2 or e["round"] + 1 == result.restarts]


def search_round(re, im, cfg, result, round_start, exact, stopped, incomplete):
    """One round from its start vector: acquisition window, confirmation, processing and end
    checks.

    Returns None when the search stopped or the samples ended, else a dict whose ``kind`` is
    ``empty`` (no detection in the acquisition window), ``fail`` (end checks failed) or
    ``pass``.
    """
    n_fft = cfg.n_fft
    d = n_fft // 128
    cp = 9 * n_fft // 128
    period = 30 * n_fft * PERIODS_MS[cfg.period]
    n_vectors = re.shape[1]
    half = 1 if cfg.ssb_half else 0
    step = (1 << 31) // n_fft
    slack = tick_vectors(n_fft, TICK_LATENCY)
    budget = BURST_BUDGET_SLOTS * 15 * n_fft
    close_at = round_start + period + 383 * d
    close_index = (period + 383 * d) // d
    exclusions = active_exclusions(result)
    result.round_exclusions.append(list(exclusions))

    # Acquisition window of one period, the strongest detection accepted at its close
    horizon = min(n_vectors, close_at + 8 * d)
    x = ingress_loaded(re, im, cfg, result.nco_loads, exact, horizon)
    kept = []
    detections, last_tick = run_pss(x, cfg, round_start, exact, exclusions=exclusions, kept=kept)
    if last_tick < close_at:
        incomplete("samples end inside the acquisition window of round %d" % result.restarts)
        return None
    window = [det for det in detections if det["tick_at"] < close_at]
    if stopped(close_at):
        return None
    if not window:
        reason = "no detection in the acquisition window of round %d" % result.restarts
        result.rounds.append(dict(round=result.restarts, start=round_start, acq_at=None,
                                  bursts="", reason=reason))
        return dict(kind="empty", window=(close_at, close_at + slack), reason=reason)
    best = window[0]
    for det in window[1:]:
        if exact:
            stronger = int(det["metric"]) * int(best["level"]) > int(best["metric"]) * int(det["level"])
        else:
            stronger = det["metric"] * best["level"] > best["metric"] * det["level"]
        if stronger:
            best = det
    p_0 = best["pss_at"]
    u = best["u"]
    h = best["h"]
    p_hat = p_0 + period if to_signed((p_0 + period - close_at) & MASK32, 32) >= 0 \
        else p_0 + 2 * period
    acq = dict(best, tick_at=close_at, detected_at=best["tick_at"], p_hat=p_hat)
    result.acq = acq
    result.acq_at = p_0
    result.acq_metric = best["metric"]
    result.bursts_seen = 0
    result.status_history.append((close_at, result.status() & ~7 | STATE_CODES["CONFIRM"]))
    at = p_hat + 4 * n_fft + 27 * n_fft // 128
    freq = (cfg.nco_freq + (h + half) * step) & MASK32
    result.nco_loads.append((at, freq))
    result.grid_loads.append((at, 6))

    # Detections on the corrected input, only u at half the factor after the accept
    horizon = min(n_vectors, p_hat + (cfg.bursts - 1) * period + 2048 * d + 8 * n_fft)
    x = ingress_loaded(re, im, cfg, result.nco_loads, exact, horizon)
    detections, last_tick = run_pss(x, cfg, round_start, exact, accept=(close_index, u),
                                    exclusions=exclusions, kept=kept)
    if [det["peak"] for det in detections if det["tick_at"] < close_at] \
            != [det["peak"] for det in window]:
        raise ArithmeticError("the NCO load changed the acquisition window")
    later = [det for det in detections if det["tick_at"] > close_at]
    result.detections = detections

    # Confirmation of bursts 0 to B - 1, a missed burst keeps its prediction as reference
    references = []
    result.references = references
    result.confirmed = []
    result.burst_log = []
    result.bursts = []
    position = 0
    for b in range(cfg.bursts):
        predicted = p_hat if b == 0 else references[-1] + period
        limit = predicted + 272 * d
        found = None
        while position < len(later) and later[position]["tick_at"] <= limit:
            det = later[position]
            position += 1
            offset = to_signed((det["pss_at"] - predicted) & MASK32, 32)
            if det["u"] == u and -8 * d <= offset <= 8 * d:
                found = det
                break
        if found is None:
            if last_tick < limit:
                incomplete("samples end before burst %d" % b)
                return None
            if stopped(limit):
                return None
            references.append(predicted)
            result.burst_log.append(dict(b=b, outcome="missed", predicted=predicted, at=limit))
            continue
        if stopped(found["tick_at"]):
            return None
        references.append(found["pss_at"])
        result.confirmed.append(found["pss_at"])
        result.bursts_seen += 1
        result.status_history.append((found["tick_at"], result.status() & ~7
                                      | STATE_CODES["CONFIRM"]))
        result.grid_loads.append((found["pss_at"] + 5 * n_fft + 36 * n_fft // 128, 7))
        result.burst_log.append(dict(b=b, outcome="confirmed", predicted=predicted,
                                     pss_at=found["pss_at"], at=found["tick_at"]))

    # Burst processing and accumulation on the framer's spans, burst 0 never processed
    spans = search_grid(cfg, result.grid_loads, [], horizon)
    total_s = None
    total_t = None
    z = 0
    v = 0
    previous = None
    previous_hypothesis = None
    end_window = None
    for entry in result.burst_log:
        if entry["outcome"] == "missed":
            end_window = (entry["at"], entry["at"] + slack)
            continue
        if entry["b"] == 0:
            entry["outcome"] = "first"
            continue
        sym_start = entry["predicted"] - cp
        if sym_start + 4 * (n_fft + cp) > n_vectors:
            incomplete("samples end inside burst %d" % entry["b"])
            return None
        spans_b = burst_spans(spans, sym_start)
        if spans_b is None:
            entry["outcome"] = "dropped"
            at = entry["pss_at"] + 2048 * d
            end_window = (at, at + slack)
            if stopped(*end_window):
                return None
            continue
        y = ssb_elements(x, cfg, spans_b, exact)
        s_b, x_b = sss_pass(y, u, exact)
        if total_s is None:
            total_s = s_b
        else:
            total_s = total_s + s_b
            if exact:
                total_s = np.minimum(total_s, (1 << 40) - 1)
        n_b = int(np.argmax(total_s))
        n_id = 3 * n_b + u
        t_b = pbch_pass(y, n_id, n_fft, cfg.backoff, exact)
        if previous is None or n_b != previous:
            total_t = list(t_b)
            z = x_b[n_b]
        else:
            total_t = [a + c for a, c in zip(total_t, t_b)]
            z = z + x_b[n_b]
            if exact:
                total_t = [min(v, MASK32) for v in total_t]
                z = sat(int(z.real), 32) + 1j * sat(int(z.imag), 32)

        # Coarse phase on the chosen hypothesis
        hypothesis = int(np.argmax(total_t))
        v_b = coarse_pass(y, u, n_id, hypothesis, exact)
        if previous is None or n_b != previous or hypothesis != previous_hypothesis:
            v = v_b
        else:
            v = v + v_b
            if exact:
                v = sat(int(v.real), 32) + 1j * sat(int(v.imag), 32)
        previous = n_b
        previous_hypothesis = hypothesis
        written = spans_b[-1]["window"] + n_fft
        end_window = (written, written + budget)
        if stopped(*end_window):
            return None
        entry["outcome"] = "processed"
        result.bursts.append(dict(b=entry["b"], n_b=n_b, sss=s_b, pbch=t_b,
                                  slot=spans_b[0]["abs_slot"], written=written))

    # End checks on the last processed burst
    out = dict(kind="fail", window=end_window, x=references[-1], u=u, h=h)
    log = dict(round=result.restarts, start=round_start, acq_at=p_0, p_hat=p_hat, u=u, h=h,
               bursts="".join(e["outcome"][0] for e in result.burst_log))
    result.rounds.append(log)
    if total_s is None:
        out["reason"] = log["reason"] = "no burst processed"
        return out
    if exact:
        sss_ok = 21 * int(total_s[previous]) > int(total_s.sum())
    else:
        sss_ok = 21 * total_s[previous] > total_s.sum()
    hypothesis = int(np.argmax(total_t))
    pbch_ok = 16 * total_t[hypothesis] > 3 * sum(total_t)
    result.sss_share = float(total_s[previous]) / max(float(total_s.sum()), 1e-30)
    result.pbch_share = float(total_t[hypothesis]) / max(float(sum(total_t)), 1e-30)
    log.update(sss_share=result.sss_share, pbch_share=result.pbch_share)
    if not sss_ok or not pbch_ok:
        out["reason"] = log["reason"] = "%s check failed, SSS share %.4f, PBCH share %.4f" % (
            "SSS" if not sss_ok else "PBCH", result.sss_share, result.pbch_share)
        return out
    log["reason"] = "passed"
    out.update(kind="pass", total_s=total_s, total_t=total_t, n=previous, z=z, v=v)
    return out


def search(re, im, cfg, exact=True):
    """Run one search over antenna samples re, im of shape (4, n), vector 0 at enable.

    Returns a SearchResult whose ``state`` is FOUND, NOT_FOUND or ABORTED, or INCOMPLETE when
    the samples end before the search does. See the module docstring for the fields.
    """
    n_fft = cfg.n_fft
    d = n_fft // 128
    cp = 9 * n_fft // 128
    period = 30 * n_fft * PERIODS_MS[cfg.period]
    start_count = cfg.start_count_run()
    n0 = start_vector(n_fft, start_count)
    n_vectors = re.shape[1]
    half = 1 if cfg.ssb_half else 0
    step = (1 << 31) // n_fft
    result = SearchResult(state="NOT_FOUND", n0=n0, cfg=cfg)
    result.nco_loads.append((n0, (cfg.nco_freq + half * step) & MASK32))
    result.status_history.append((cfg.start_count, STATE_CODES["ACQUIRE"]))
    slack = tick_vectors(n_fft, TICK_LATENCY)
    budget = BURST_BUDGET_SLOTS * 15 * n_fft

    # Stops that do not come from the samples
    stop_at = None
    for at in (cfg.abort_at, cfg.rate_error_at):
        if at is not None:
            if at <= n0:
                raise ValueError("a stop at vector %d comes before the start vector %d" % (at, n0))
            stop_at = at if stop_at is None else min(stop_at, at)

    def stopped(first, last=None):
        """True when the stop comes before an event seen between vectors first and last."""
        last = first if last is None else last
        if stop_at is None or stop_at > last + slack:
            return False
        if stop_at >= first - slack:
            raise ValueError("the stop at vector %d falls within %d vectors of the event "
                             "window %d to %d" % (stop_at, slack, first, last))
        rate = stop_at == cfg.rate_error_at and stop_at != cfg.abort_at
        result.state = "NOT_FOUND" if rate else "ABORTED"
        result.rate_error = rate
        result.end_at = stop_at
        result.irq_window = (stop_at, stop_at + slack) if rate else None
        result.reason = "rate error" if rate else "aborted"
        if rate and half:
            if cfg.abort_at is not None:
                raise ValueError("an abort beside a rate error with SSB_CENTER.HALF is not modelled")
            result.irq_window = unshift_window(stop_at, stop_at + slack)
            result.end_at = result.irq_window[0]
        result.status_history.append((result.end_at, result.status()))
        return True

    def unshift_window(first, last):
        """End window of a search with HALF that decides NOT_FOUND between first and last."""
        count_lo, count_hi = first, last
        for at, _ in result.nco_loads:
            count_lo = max(count_lo, at + 1) if at >= count_lo else count_lo
            count_hi = max(count_hi, at + 1) if at >= count_hi else count_hi
        e_lo = start_vector(n_fft, count_lo)
        e_hi = start_vector(n_fft, count_hi)
        word = (result.nco_loads[-1][1] - step) & MASK32
        result.nco_loads.append((e_lo, word))
        result.unshift = (e_lo, e_hi, word)
        horizon = max(n_vectors, e_hi + 2 * 15 * n_fft)
        starts = [e["start"] for e in search_grid(cfg, result.grid_loads, [], horizon)
                  if e["sym"] == 0]
        end_lo = next(v for v in starts if v >= e_lo)
        end_hi = next(v for v in starts if v >= e_hi)
        return (end_lo, end_hi + slack)

    def finish_not_found(window, reason):
        """NOT_FOUND, after the wait for the load that takes the shift out with HALF."""
        if half:
            window = unshift_window(*window)
            if stopped(*window):
                return
        finish("NOT_FOUND", window, reason)

    def finish(state, window, reason=""):
        result.state = state
        result.end_at = window[0]
        result.irq_window = window
        result.reason = reason
        result.status_history.append((window[0], result.status()))

    def incomplete(reason):
        result.state = "INCOMPLETE"
        result.reason = reason

    # Rounds until a pass or the failure of the last allowed round
    w_0 = (cfg.nco_freq + half * step) & MASK32
    round_start = n0
    while True:
        result.round_start = round_start
        outcome = search_round(re, im, cfg, result, round_start, exact, stopped, incomplete)
        if outcome is None:
            return result
        if outcome["kind"] == "pass":
            break
        if result.restarts >= cfg.restarts:
            finish_not_found(outcome["window"], outcome["reason"])
            return result

        # Return to acquisition, the timing and N_ID(2) of failed end checks excluded
        decided = outcome["window"]
        if stopped(*decided):
            return result
        if outcome["kind"] == "fail":
            reject(result, outcome["x"], outcome["u"], period, d)
        result.restarts += 1
        result.bursts_seen = 0
        result.status_history.append((decided[0], result.status() & ~7
                                      | STATE_CODES["ACQUIRE"]))
        round_start = restart_vector(cfg, decided, result, "return after round %d"
                                     % (result.restarts - 1))
        result.nco_loads.append((round_start, w_0))
    total_s = outcome["total_s"]
    total_t = outcome["total_t"]
    previous = outcome["n"]
    z = outcome["z"]
    v = outcome["v"]
    u = outcome["u"]
    h = outcome["h"]
    references = result.references

    # Results of the last processed burst
    hypothesis = int(np.argmax(total_t))
    if cfg.lmax4:
        ssb_index = hypothesis % 4
        half_frame = hypothesis // 4
    else:
        ssb_index = hypothesis
        half_frame = 0
    if exact:
        phi = cordic_angle(int(z.real), int(z.imag))
        psi = cordic_angle(int(v.real), int(v.imag))
        if half:
            phi = to_signed((phi + HALF_PHI) & 0xFFFF, 16)
            psi = to_signed((psi + HALF_PSI) & 0xFFFF, 16)
        frac = int(rnd(phi * FRAC_SCALE, 16)) + FRAC_SCALE * frequency_branch(phi, psi)
    else:
        t_2 = 2 * (n_fft + cp) / (30000.0 * n_fft)
        phi = float(np.angle(z) / (2 * np.pi))
        psi = float(np.angle(v) / (2 * np.pi))
        if half:
            phi = (phi + HALF_PHI / 65536.0 + 0.5) % 1.0 - 0.5
            psi = (psi + HALF_PSI / 65536.0 + 0.5) % 1.0 - 0.5
        e = (psi - phi / 2 + 0.5) % 1.0 - 0.5
        q = 0 if abs(e) < 0.25 else (1 if phi < 0 else -1)
        frac = (phi + q) / t_2
    reference = references[-1]

    # Final restart, then FOUND when the framer reports its span
    symbol = 2 + 6 * (ssb_index % 2)
    result.align_at = reference + period - cp
    result.grid_loads.append((result.align_at, symbol))

    # Alignment load of the whole estimate, the shift of HALF left out
    shift = n_fft.bit_length() - 1
    integer = (cfg.nco_freq + h * (1 << (31 - shift))) << 12
    if exact:
        result.fll_word = (integer + rnd(frac * FRAC_TO_NCO, shift)) % FLL_MOD
    else:
        result.fll_word = int(round(integer + frac * 2.0 ** 44 / (30000.0 * n_fft))) % FLL_MOD
    result.nco_loads.append((result.align_at, result.fll_word >> 12))
    if cfg.abort_at is None or cfg.abort_at > result.align_at + slack:
        stop_at = None
    else:
        stop_at = cfg.abort_at
    if stopped(result.align_at):
        return result
    result.pci = 3 * previous + u
    result.ssb_index = ssb_index
    result.half_frame = half_frame
    result.hypothesis = hypothesis
    result.n_id2 = u
    result.cfo_hyp = h
    result.cfo_frac = frac
    result.cfo_hz = 15000 * h + frac
    result.pss_at = reference & MASK32
    result.t_off = ((reference - result.round_start - delta_vectors(n_fft, ssb_index))
                    % (HALF_FRAME * n_fft))
    result.sss_metric = total_s[previous]
    result.pbch_metric = total_t[hypothesis]
    finish("FOUND", (result.align_at, result.align_at + slack))

    # Slot numbers on the aligned grid
    result.reference_slot = reference_slot(cfg.srch_frame, ssb_index)
    horizon = max(n_vectors, result.align_at + 4 * 15 * n_fft)
    spans = search_grid(cfg, result.grid_loads,
                        [(result.align_at, (result.reference_slot + 1) % ABS_SLOT_MOD)], horizon)
    result.slots = [(e["start"], e["abs_slot"]) for e in spans if e["sym"] == 0]
    return result
