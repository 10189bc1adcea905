"""SSB bursts of one cell through the project's channel, for the search tests."""

import functools
import math

import numpy as np
from py3gpp import nrPBCHDMRS, nrPBCHDMRSIndices, nrPSS, nrSSS

from pxo_model.common import N_SYM, SC_PER_RB, cp_length, sample_rate, slot_vectors
from pxo_model.search import PERIODS_MS, delta_vectors
from pxo_model.wavegen import fading_gains, ofdm_modulate, qam_map


@functools.lru_cache(maxsize=16)
def ssb_sequences(pci, dmrs_index):
    """PSS, SSS, PBCH DMRS indices and values of one cell from py3gpp, kept for every burst."""
    index = np.asarray(nrPBCHDMRSIndices(pci), dtype=np.int64).ravel()
    return nrPSS(pci), nrSSS(pci), index, nrPBCHDMRS(pci, dmrs_index)


def ssb_block(pci, ssb_index, rng, sss=True, dmrs_index=None):
    """The 4 x 240 SSB of TS 38.211 section 7.4.3.1, sequences and DMRS from py3gpp."""
    dmrs_index = ssb_index % 8 if dmrs_index is None else dmrs_index
    pss, sss_values, index, dmrs = ssb_sequences(pci, dmrs_index)
    block = np.zeros((4, 240), dtype=np.complex128)
    k = np.arange(56, 183)
    block[0, k] = pss
    if sss:
        block[2, k] = sss_values
    pbch = np.zeros((4, 240), dtype=bool)
    pbch[1, :] = True
    pbch[3, :] = True
    pbch[2, :48] = True
    pbch[2, 192:] = True
    bits = rng.integers(0, 2, (int(pbch.sum()), 2))
    block[pbch] = qam_map(bits, 2)
    block[index // 240, index % 240] = dmrs
    return block


def search_waveform(n_fft, n_rb, ssb_center, pci, ssb_index, period_code, hf_start, length,
                    cfo_hz=0.0, channel=None, snr_db=None, seed=1, backoff_db=15.0,
                    f0_phase=0, omit=(), sss=True, dmrs_index=None, half=False, traffic=None,
                    raw=False):
    """Antenna samples (re, im) of SSB bursts whose half-frames start at hf_start + kT.

    Without a channel every antenna sees the bursts with unit gain (AWGN only). The
    fading gains are held over each burst slot. ``f0_phase`` is the ``F0_PHASE`` word of the
    upconversion phase, whose slot parity is that of the burst's slot in its half-frame.
    ``omit`` lists bursts to leave out, counted from 0 for the first burst whose slot starts
    at or after vector 0, and ``sss`` False leaves the SSS out of every burst. ``dmrs_index``
    replaces the SSB index in the PBCH DMRS, as i + 4 n_hf of a band with four SSBs.
    ``traffic``, a ``Tdd``, adds one layer of 64QAM PDSCH on every downlink RE of the carrier
    outside the SSB at the SSB's power per RE, through the same channel, and the TDD
    pattern's uplink in its uplink symbols (slot s of the half-frame follows the pattern).
    ``raw`` returns the complex samples after the carrier offset, before noise and quantization.
    ``half`` puts the SSB half a subcarrier (15 kHz) above the grid, an odd k_SSB. Each
    symbol's phase is referenced to the start of its useful part (TS 38.211 section 5.3.1).
    """
    rng = np.random.default_rng(seed)
    n_rx = channel.n_rx if channel is not None else 4
    period = 30 * n_fft * PERIODS_MS[period_code]
    per_slot = slot_vectors(n_fft)
    n_sc = SC_PER_RB * n_rb
    first_sym = 2 + 6 * (ssb_index % 2)
    slot_in_hf = ssb_index // 2
    fs = sample_rate(n_fft)

    # Burst slots that touch the span
    rx = np.zeros((n_rx, length), dtype=np.complex128)
    starts = []
    k = -((hf_start + per_slot * (slot_in_hf + 1)) // period) - 1
    while True:
        slot_start = hf_start + k * period + slot_in_hf * per_slot
        if slot_start >= length:
            break
        if slot_start + per_slot > 0:
            starts.append(slot_start)
        k += 1
    if channel is None:
        delays = np.array([0])
        gains = np.ones((n_rx, 1, 1, len(starts)), dtype=np.complex128)
    else:
        delays, gains = fading_gains(channel, n_fft, 1, [s / fs for s in starts], rng)
    depth = int(delays.max())
    first_whole = next(k for k, start in enumerate(starts) if start >= 0)
    for index, slot_start in enumerate(starts):
        grid = np.zeros((1, 14, n_sc), dtype=np.complex128)
        block = ssb_block(pci, ssb_index, rng, sss, dmrs_index)
        if index - first_whole in omit:
            continue
        grid[0, first_sym:first_sym + 4, ssb_center - 120:ssb_center + 120] = block
        tx = ofdm_modulate(grid, n_fft, slot_in_hf, f0_phase)[0]
        if half:
            tx = tx * half_ramp(n_fft)
        for a in range(n_rx):
            out = np.zeros(per_slot + depth, dtype=np.complex128)
            for t, delay in enumerate(delays):
                out[delay:delay + per_slot] += gains[a, 0, t, index] * tx
            lo = max(slot_start, 0)
            hi = min(slot_start + per_slot + depth, length)
            rx[a, lo:hi] += out[lo - slot_start:hi - slot_start]

    # Downlink traffic around the SSB and the TDD uplink
    if traffic is not None:
        add_traffic(rx, n_fft, n_rb, ssb_center, ssb_index, hf_start, traffic, channel, rng)

    # Carrier offset, noise per RE and quantization
    n = np.arange(length)
    rx *= np.exp(2j * np.pi * cfo_hz * n / fs)[None, :]
    if raw:
        return rx
    return noise_and_quantize(rx, n_fft, snr_db, rng, backoff_db)


def noise_and_quantize(rx, n_fft, snr_db, rng, backoff_db=15.0):
    """Noise at the per-antenna SNR per RE of unit-power REs, then 16-bit samples."""
    if snr_db is not None:
        sigma = math.sqrt(10 ** (-snr_db / 10) / n_fft / 2)
        rx += sigma * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
    rms = math.sqrt(np.mean(np.abs(rx) ** 2))
    scale = 2 ** 15 * 10 ** (-backoff_db / 20) / rms
    re = np.clip(np.rint(rx.real * scale), -32767, 32767).astype(np.int64)
    im = np.clip(np.rint(rx.imag * scale), -32767, 32767).astype(np.int64)
    return re, im


def add_traffic(rx, n_fft, n_rb, ssb_center, ssb_index, hf_start, tdd, channel, rng):
    """Add one layer of PDSCH on every downlink RE but the SSB's, then the uplink, in place."""
    per_slot = slot_vectors(n_fft)
    n_sc = SC_PER_RB * n_rb
    n_rx, length = rx.shape
    fs = sample_rate(n_fft)
    first_sym = 2 + 6 * (ssb_index % 2)
    first = -(-(0 - hf_start) // per_slot) - 1
    last = -(-(length - hf_start) // per_slot)
    slots = list(range(first, last + 1))
    if channel is None:
        delays = np.array([0])
        gains = np.ones((n_rx, 1, 1, len(slots)), dtype=np.complex128)
    else:
        delays, gains = fading_gains(channel, n_fft, 1,
                                     [(hf_start + m * per_slot) / fs for m in slots], rng)
    depth = int(delays.max())
    for index, m in enumerate(slots):
        slot = m % 10
        bits = rng.integers(0, 2, (14 * n_sc, 6))
        grid = qam_map(bits, 6).reshape(1, 14, n_sc)
        if slot == ssb_index // 2:
            grid[0, first_sym:first_sym + 4, ssb_center - 120:ssb_center + 120] = 0
        tdd.apply(grid, slot)
        tx = ofdm_modulate(grid, n_fft, slot)[0]
        start = hf_start + m * per_slot
        for a in range(n_rx):
            out = np.zeros(per_slot + depth, dtype=np.complex128)
            for t, delay in enumerate(delays):
                out[delay:delay + per_slot] += gains[a, 0, t, index] * tx
            lo = max(start, 0)
            hi = min(start + per_slot + depth, length)
            if hi > lo:
                rx[a, lo:hi] += out[lo - start:hi - start]
    power = float(np.mean(np.abs(rx) ** 2))
    for m in slots:
        part = tdd.uplink_content(n_fft, n_rb, n_rx, m % 10, power, rng)
        start = hf_start + m * per_slot
        if part is None:
            continue
        lo = max(start, 0)
        hi = min(length, start + part.shape[1])
        if hi > lo:
            rx[:, lo:hi] += part[:, lo - start:hi - start]


def half_ramp(n_fft):
    """Half a subcarrier over one slot, zero phase at the useful start of every symbol."""
    parts = []
    for l in range(N_SYM):
        cp = cp_length(n_fft, l)
        parts.append(np.exp(1j * np.pi * (np.arange(cp + n_fft) - cp) / n_fft))
    return np.concatenate(parts)


def true_pss_at(n_fft, ssb_index, hf_start, period_code, after):
    """First useful sample of the first PSS at or after ``after``."""
    period = 30 * n_fft * PERIODS_MS[period_code]
    first = hf_start + delta_vectors(n_fft, ssb_index)
    k = -(-(after - first) // period)
    return first + k * period


def return_waveform(n_fft, n_rb, ssb_center, period_code, first_a, pci_a, pci_b, ssb_index_b,
                    offset_b, length, cfo_hz=0.0, snr_db=None, seed=1, gain_a_db=6.0):
    """A lone SSB of cell A with its first PSS at ``first_a``, and cell B every period.

    A is ``gain_a_db`` stronger than B, and the PSS of B lies ``offset_b`` vectors after that of
    A in every period. A search accepts A, misses its next bursts and returns to acquisition,
    then finds B.
    """
    period = 30 * n_fft * PERIODS_MS[period_code]
    hf_a = first_a - delta_vectors(n_fft, 0)
    whole = 0 if first_a - delta_vectors(n_fft, 0) >= 0 else 1
    omit_a = [b - whole for b in range(1, length // period + 3)]
    rx_a = search_waveform(n_fft, n_rb, ssb_center, pci_a, 0, period_code, hf_a, length,
                           cfo_hz=cfo_hz, seed=seed, omit=omit_a, raw=True)
    hf_b = (first_a + offset_b - delta_vectors(n_fft, ssb_index_b)) % period
    rx_b = search_waveform(n_fft, n_rb, ssb_center, pci_b, ssb_index_b, period_code, hf_b,
                           length, cfo_hz=cfo_hz, seed=seed + 1, raw=True)
    rx = rx_a * 10 ** (gain_a_db / 20) + rx_b
    return noise_and_quantize(rx, n_fft, snr_db, np.random.default_rng(seed + 2))
