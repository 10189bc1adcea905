"""NR downlink waveform generator with the project's own channel.

The Gold sequence comes from py3gpp. The modulation mapper and the OFDM modulator are
vectorized here and checked against py3gpp by the model self-tests, because py3gpp's
modulator refers the f0 phase to the slot rather than the subframe.
"""

from dataclasses import dataclass, field
import functools
import math

import numpy as np

from .common import N_SYM, SC_PER_RB, SLOTS_PER_FRAME, cp_length, sample_rate, slot_vectors

# CDM group, delta and covers of the DMRS ports, TS 38.211 Tables 7.4.1.1.2-1 and -2
_TYPE1 = [(0, 0, (1, 1), (1, 1)), (0, 0, (1, -1), (1, 1)), (1, 1, (1, 1), (1, 1)),
          (1, 1, (1, -1), (1, 1)), (0, 0, (1, 1), (1, -1)), (0, 0, (1, -1), (1, -1)),
          (1, 1, (1, 1), (1, -1)), (1, 1, (1, -1), (1, -1))]
_TYPE2 = [(0, 0, (1, 1), (1, 1)), (0, 0, (1, -1), (1, 1)), (1, 2, (1, 1), (1, 1)),
          (1, 2, (1, -1), (1, 1)), (2, 4, (1, 1), (1, 1)), (2, 4, (1, -1), (1, 1)),
          (0, 0, (1, 1), (1, -1)), (0, 0, (1, -1), (1, -1)), (1, 2, (1, 1), (1, -1)),
          (1, 2, (1, -1), (1, -1)), (2, 4, (1, 1), (1, -1)), (2, 4, (1, -1), (1, -1))]

QAM_NAMES = ("QPSK", "16QAM", "64QAM", "256QAM")


def port_table(dmrs_type, port):
    """(CDM group, delta, w_f, w_t) of DMRS port 1000 + ``port``."""
    return (_TYPE1 if dmrs_type == 0 else _TYPE2)[port]


def beta_dmrs(cdm_no_data):
    """DMRS amplitude scaling from the CDM groups without data (TS 38.214 Table 4.1-1)."""
    return math.sqrt(cdm_no_data)


@functools.lru_cache(maxsize=512)
def _gold_cached(c_init, length):
    from py3gpp import nrPRBS
    sequence = np.asarray(nrPRBS(c_init, length), dtype=np.int64)
    sequence.flags.writeable = False
    return sequence


def gold(c_init, length):
    """Pseudo-random sequence c(n) of TS 38.211 section 5.2.1, from py3gpp.

    The sequences repeat every frame, so they are kept for long runs.
    """
    return _gold_cached(int(c_init), int(length))


def dmrs_cinit(abs_slot, sym, n_id, n_scid):
    """c_init of the PDSCH DMRS of TS 38.211 section 7.4.1.1.1 (without the Rel-16 term)."""
    slot = abs_slot % SLOTS_PER_FRAME
    return (2 ** 17 * (N_SYM * slot + sym + 1) * (2 * n_id + 1) + 2 * n_id + n_scid) % 2 ** 31


def dmrs_cdm_group_of_sc(dmrs_type, sc):
    """CDM group whose DMRS occupies carrier subcarrier ``sc`` (pattern period divides 12)."""
    sc = np.asarray(sc)
    return sc % 2 if dmrs_type == 0 else (sc % 6) // 2


def dmrs_port_res(desc, v, sym):
    """DMRS REs of layer v in symbol ``sym``: (subcarriers, values) in carrier subcarriers.

    The sequence element of carrier subcarrier sc is counted from k = sc + 12 ref_rb.
    """
    port = desc.ports[v]
    group, delta, w_f, w_t = port_table(desc.dmrs_type, port)
    occasion = [occ for occ in desc.occasions() if sym in occ][0]
    l_prime = occasion.index(sym)
    sc = np.arange(SC_PER_RB * desc.rb_start, SC_PER_RB * (desc.rb_start + desc.rb_count))
    k = sc + SC_PER_RB * desc.ref_rb
    if desc.dmrs_type == 0:
        use = (k - delta) % 2 == 0
        k_prime = ((k - delta) // 2) % 2
        n = (k - delta) // 4
    else:
        use = (k - delta) % 6 < 2
        k_prime = (k - delta) % 6
        n = (k - delta) // 6
    sc, k_prime, n = sc[use], k_prime[use], n[use]
    m = 2 * n + k_prime
    c = gold(dmrs_cinit(desc.abs_slot, sym, desc.n_id, desc.n_scid), 2 * (int(m.max()) + 1))
    r = ((1 - 2 * c[2 * m]) + 1j * (1 - 2 * c[2 * m + 1])) / math.sqrt(2)
    wf = np.where(k_prime % 2 == 0, w_f[0], w_f[1])
    value = beta_dmrs(desc.cdm_no_data) * wf * w_t[l_prime] * r
    return sc, value


def data_mask(desc):
    """Boolean (14, N_sc_alloc) mask of the data REs of a descriptor in its RBs.

    Follows the LLR stream rules: DMRS REs of CDM groups without data, SSB RBs of SSB
    symbols and REs of enabled rate-matching patterns are excluded.
    """
    n = SC_PER_RB * desc.rb_count
    sc = np.arange(n) + SC_PER_RB * desc.rb_start
    rb = sc // SC_PER_RB
    within = sc % SC_PER_RB
    mask = np.zeros((N_SYM, n), dtype=bool)
    group = dmrs_cdm_group_of_sc(desc.dmrs_type, sc)
    for sym in range(desc.sym_start, min(desc.sym_start + desc.sym_count, N_SYM)):
        keep = np.ones(n, dtype=bool)
        if desc.dmrs_sym_mask >> sym & 1:
            keep &= group >= desc.cdm_no_data
        if desc.ssb_sym_mask >> sym & 1:
            keep &= ~((rb >= desc.ssb_rb_start) & (rb < desc.ssb_rb_start + desc.ssb_rb_count))
        for pattern in desc.rm:
            if not pattern["enable"] or not pattern["sym_mask"] >> sym & 1:
                continue
            period = pattern["rb_period"] or 1
            lo = pattern["rb_start"]
            hit = (rb >= lo) & (rb < lo + pattern["rb_count"]) & ((rb - lo) % period == 0)
            hit &= (pattern["sc_mask"] >> within) & 1 == 1
            keep &= ~hit
        mask[sym] = keep
    return mask


def qam_map(bits, qm):
    """Modulation mapper of TS 38.211 section 5.1, bits (n, qm) of 0/1 to unit-energy symbols."""
    b = 1 - 2 * np.asarray(bits, dtype=np.int64)
    if qm == 2:
        return (b[:, 0] + 1j * b[:, 1]) / math.sqrt(2)
    if qm == 4:
        return (b[:, 0] * (2 - b[:, 2]) + 1j * b[:, 1] * (2 - b[:, 3])) / math.sqrt(10)
    if qm == 6:
        return (b[:, 0] * (4 - b[:, 2] * (2 - b[:, 4]))
                + 1j * b[:, 1] * (4 - b[:, 3] * (2 - b[:, 5]))) / math.sqrt(42)
    if qm == 8:
        return (b[:, 0] * (8 - b[:, 2] * (4 - b[:, 4] * (2 - b[:, 6])))
                + 1j * b[:, 1] * (8 - b[:, 3] * (4 - b[:, 5] * (2 - b[:, 7])))) / math.sqrt(170)
    raise ValueError("bits per symbol %d" % qm)


@dataclass
class PdschTx:
    """What one descriptor put on the air.

    bits: codeword bits in LLR stream order, shape (re_count, layers, Qm). mask: data RE
    mask (14, N_sc of the allocation). symbols: the data symbols (re_count, layers).
    dmrs: dict sym -> list per layer of (subcarriers, values).
    """

    desc: object
    bits: np.ndarray
    mask: np.ndarray
    symbols: np.ndarray
    dmrs: dict


def slot_grid(n_rb, descriptors, rng, ssb=None, streams=4):
    """Transmit grid of one slot, complex (streams, 14, N_sc), and the PdschTx list.

    ssb: optional (rb_start, rb_count, sym_mask, amplitude) of SSB-like QPSK on stream 0.
    """
    n_sc = SC_PER_RB * n_rb
    grid = np.zeros((streams, N_SYM, n_sc), dtype=np.complex128)
    txs = []
    if ssb is not None:
        rb_start, rb_count, sym_mask, amplitude = ssb
        for sym in range(N_SYM):
            if sym_mask >> sym & 1:
                sc = np.arange(SC_PER_RB * rb_start, SC_PER_RB * (rb_start + rb_count))
                bits = rng.integers(0, 2, (sc.size, 2))
                grid[0, sym, sc] = amplitude * qam_map(bits, 2)
    for desc in descriptors:
        if desc.rb_start + desc.rb_count > n_rb:
            raise ValueError("allocation beyond the carrier")
        mask = data_mask(desc)
        count = int(mask.sum())
        bits = rng.integers(0, 2, (count, desc.layers, desc.qm), dtype=np.int64)
        symbols = qam_map(bits.reshape(-1, desc.qm), desc.qm).reshape(count, desc.layers)
        sym_index, sc_index = np.nonzero(mask)
        sc_index = sc_index + SC_PER_RB * desc.rb_start
        for v in range(desc.layers):
            grid[v, sym_index, sc_index] = symbols[:, v]
        dmrs = {}
        for sym in desc.dmrs_symbols():
            dmrs[sym] = []
            for v in range(desc.layers):
                sc, value = dmrs_port_res(desc, v, sym)
                grid[v, sym, sc] = value
                dmrs[sym].append((sc, value))
        txs.append(PdschTx(desc=desc, bits=bits, mask=mask, symbols=symbols, dmrs=dmrs))
    return grid, txs


def ofdm_symbol_phase(f0_phase, n_fft, abs_slot, sym):
    """Phase of TS 38.211 section 5.4 for a symbol, 2 pi W n(l) / 2^32, subframe based."""
    p = abs_slot % 2
    m = 1920 * p + 137 * sym + 11
    word = (int(f0_phase) * m * (n_fft // 128)) % 2 ** 32
    return 2 * np.pi * word / 2 ** 32


def ofdm_modulate(grid, n_fft, abs_slot, f0_phase=0):
    """OFDM-modulate one slot grid (streams, 14, N_sc) into (streams, 15N) samples.

    Subcarrier sc goes to bin (sc - N_sc/2) mod N, the symbol is the inverse DFT (1/N)
    with its cyclic prefix, and the upconversion phase exp(-j phi(l)) is applied.
    """
    streams, _, n_sc = grid.shape
    bins = (np.arange(n_sc) - n_sc // 2) % n_fft
    full = np.zeros((streams, N_SYM, n_fft), dtype=np.complex128)
    full[:, :, bins] = grid
    phase = np.array([ofdm_symbol_phase(f0_phase, n_fft, abs_slot, l) for l in range(N_SYM)])
    full *= np.exp(-1j * phase)[None, :, None]
    body = np.fft.ifft(full, axis=-1)
    parts = []
    for l in range(N_SYM):
        cp = cp_length(n_fft, l)
        parts.append(body[:, l, n_fft - cp:])
        parts.append(body[:, l, :])
    return np.concatenate(parts, axis=-1)


@dataclass
class Channel:
    """The project's channel.

    profile: "exp" (exponential power-delay profile with ``delay_spread_ns`` rms, taps at
    the sample spacing up to ``max_delay_ns``, default 4 rms delay spreads), "flat" (one
    Rayleigh tap), "identity" (receive antenna a gets layer a, no fading) or a list of
    (delay_ns, power_db) taps rounded to the sample grid. doppler_hz: maximum Doppler of
    the sum-of-sinusoids taps, held constant over each OFDM symbol. cfo_hz: carrier
    offset applied after the channel. sco_ppm: sampling-clock offset, receive sample n is
    taken at transmit time n (1 + sco_ppm 10^-6). snr_db: per-antenna SNR, the mean
    noiseless received power per occupied RE over the antennas divided by the noise power
    per RE, None for no noise.

    The carrier offset walks when ``cfo_rate_hz_s`` or ``cfo_wander_hz`` is set. At transmit
    time t it is cfo_hz + cfo_rate_hz_s t + cfo_wander_hz sin(2 pi t / cfo_wander_s), and
    its phase is the integral of that from t = 0, the first sample of the waveform.
    """

    n_rx: int = 4
    profile: object = "exp"
    delay_spread_ns: float = 300.0
    max_delay_ns: float = None
    doppler_hz: float = 0.0
    cfo_hz: float = 0.0
    sco_ppm: float = 0.0
    snr_db: float = None
    cfo_rate_hz_s: float = 0.0
    cfo_wander_hz: float = 0.0
    cfo_wander_s: float = 0.1

    def carrier_offset_hz(self, t):
        """Carrier offset at transmit times t in seconds."""
        t = np.asarray(t, dtype=np.float64)
        offset = self.cfo_hz + self.cfo_rate_hz_s * t
        if self.cfo_wander_hz:
            offset = offset + self.cfo_wander_hz * np.sin(2 * np.pi * t / self.cfo_wander_s)
        return offset

    def carrier_turns(self, t):
        """Phase of the carrier offset in turns at transmit times t, zero at t = 0."""
        t = np.asarray(t, dtype=np.float64)
        turns = self.cfo_hz * t + 0.5 * self.cfo_rate_hz_s * t * t
        if self.cfo_wander_hz:
            turns = turns + (self.cfo_wander_hz * self.cfo_wander_s / (2 * np.pi)
                             * (1 - np.cos(2 * np.pi * t / self.cfo_wander_s)))
        return turns

    def walks(self):
        return bool(self.cfo_rate_hz_s or self.cfo_wander_hz)

    def taps(self, n_fft):
        """(delays in samples, linear powers summing to 1)."""
        ts_ns = 1e9 / sample_rate(n_fft)
        if self.profile in ("flat", "identity"):
            return np.array([0]), np.array([1.0])
        if self.profile == "exp":
            limit = self.max_delay_ns if self.max_delay_ns is not None else 4 * self.delay_spread_ns
            count = max(1, int(math.floor(limit / ts_ns)) + 1)
            delays = np.arange(count)
            target = self.delay_spread_ns
            if count == 1 or target <= 0:
                return delays[:1], np.array([1.0])

            # Find the decay that gives the rms delay spread after truncation
            low, high = 1e-3 * target, 1e3 * target
            for _ in range(100):
                decay = math.sqrt(low * high)
                power = np.exp(-delays * ts_ns / decay)
                if rms_delay_ns(delays, power / power.sum(), n_fft) < target:
                    low = decay
                else:
                    high = decay
            return delays, power / power.sum()
        delays = np.array([int(round(d / ts_ns)) for d, _ in self.profile])
        power = np.array([10 ** (p / 10) for _, p in self.profile])
        return delays, power / power.sum()


def rms_delay_ns(delays, power, n_fft):
    ts_ns = 1e9 / sample_rate(n_fft)
    mean = (delays * power).sum()
    return math.sqrt(max(((delays - mean) ** 2 * power).sum(), 0.0)) * ts_ns


class Fading:
    """Tap gains of the channel, drawn once and evaluated at any symbol time."""

    def __init__(self, channel, n_fft, streams, rng):
        self.channel = channel
        self.delays, power = channel.taps(n_fft)
        self.power = power
        n_taps = self.delays.size
        self.streams = streams
        shape = (channel.n_rx, streams, n_taps)
        self.static = None
        if channel.profile == "identity":
            return
        if channel.doppler_hz == 0:
            self.static = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / math.sqrt(2)
        else:
            sinusoids = 16
            self.alpha = (2 * np.pi * (np.arange(sinusoids) + rng.uniform(size=shape + (sinusoids,)))
                          / sinusoids)
            self.phi = rng.uniform(0, 2 * np.pi, size=shape + (sinusoids,))

    def gains(self, symbol_times):
        """Gains (n_rx, streams, taps, n_symbols) at the given times in seconds."""
        channel = self.channel
        count = len(symbol_times)
        if channel.profile == "identity":
            gains = np.zeros((channel.n_rx, self.streams, 1, count), dtype=np.complex128)
            for a in range(min(channel.n_rx, self.streams)):
                gains[a, a, 0, :] = 1.0
            return gains
        if self.static is not None:
            gains = np.repeat(self.static[..., None], count, axis=-1)
        else:
            sinusoids = self.alpha.shape[-1]
            t = np.asarray(symbol_times)[None, None, None, None, :]
            arg = 2 * np.pi * channel.doppler_hz * np.cos(self.alpha)[..., None] * t + self.phi[..., None]
            gains = np.exp(1j * arg).sum(axis=-2) / math.sqrt(sinusoids)
        return gains * np.sqrt(self.power)[None, None, :, None]


def fading_gains(channel, n_fft, streams, symbol_times, rng):
    """Tap gains (n_rx, streams, taps, n_symbols) at the given symbol times in seconds."""
    fading = Fading(channel, n_fft, streams, rng)
    return fading.delays, fading.gains(symbol_times)


def resample(x, ppm, taps=32):
    """Band-limited resampling: y[n] = x(n (1 + ppm 10^-6)), Kaiser-windowed sinc."""
    if ppm == 0:
        return x.copy()
    n = x.shape[-1]
    position = np.arange(n) * (1 + ppm * 1e-6)
    base = np.floor(position).astype(np.int64)
    frac = position - base
    out = np.zeros_like(x)
    window = np.kaiser(2 * taps, 8.0)
    for i, k in enumerate(range(-taps + 1, taps + 1)):
        index = base + k
        valid = (index >= 0) & (index < n)
        weight = np.sinc(frac - k) * window[i]
        out[..., valid] += x[..., index[valid]] * weight[valid]
    return out


@dataclass
class Tdd:
    """TDD pattern of the carrier.

    pattern: one letter per slot, D downlink, U uplink and S special, repeating with the
    absolute slot number (slot s follows pattern[s mod len]). A special slot has
    ``special_dl`` downlink symbols, then guard symbols, then ``special_ul`` uplink symbols.
    Downlink descriptors put nothing on guard or uplink symbols. uplink: what the receiver
    sees in uplink symbols besides its own noise, "noise" (white noise) or "self" (the
    terminal's own OFDM transmission, QPSK on every subcarrier of the carrier, coupled into
    every antenna with the same power and a random phase per slot).
    uplink_db: its power per sample against the mean received downlink power per sample,
    None for nothing. uplink_delay: vectors by which the uplink symbols lag the receive grid.
    uplink_cfo_hz: frequency of the self-interference against the receiver's carrier.
    """

    pattern: str = "DDDSU"
    special_dl: int = 10
    special_ul: int = 2
    uplink: str = "self"
    uplink_db: float = 20.0
    uplink_delay: int = 0
    uplink_cfo_hz: float = 0.0

    def directions(self, abs_slot):
        """Letter per symbol of a slot: D downlink, G guard, U uplink."""
        kind = self.pattern[abs_slot % len(self.pattern)]
        if kind == "D":
            return "D" * N_SYM
        if kind == "U":
            return "U" * N_SYM
        guard = N_SYM - self.special_dl - self.special_ul
        if guard < 0:
            raise ValueError("special slot has more than 14 symbols")
        return "D" * self.special_dl + "G" * guard + "U" * self.special_ul

    def downlink_mask(self, abs_slot):
        """14-bit mask of the downlink symbols of a slot."""
        return sum(1 << l for l, d in enumerate(self.directions(abs_slot)) if d == "D")

    def downlink_share(self, n_fft, abs_slot):
        """Share of the slot's vectors that lie in downlink symbols."""
        spans = [cp_length(n_fft, l) + n_fft for l in range(N_SYM)]
        return sum(span for span, d in zip(spans, self.directions(abs_slot)) if d == "D") / sum(spans)

    def apply(self, grid, abs_slot):
        """Clear the guard and uplink symbols of a transmit grid (streams, 14, N_sc)."""
        for l, d in enumerate(self.directions(abs_slot)):
            if d != "D":
                grid[:, l, :] = 0

    def uplink_content(self, n_fft, n_rb, n_rx, abs_slot, reference_power, rng):
        """Uplink content of one slot in receive time, (n_rx, 15N + uplink_delay), or None."""
        directions = self.directions(abs_slot)
        if self.uplink_db is None or "U" not in directions:
            return None
        per_slot = slot_vectors(n_fft)
        out = np.zeros((n_rx, per_slot + self.uplink_delay), dtype=np.complex128)
        power = reference_power * 10 ** (self.uplink_db / 10)
        n_sc = SC_PER_RB * n_rb
        bins = (np.arange(n_sc) - n_sc // 2) % n_fft
        gain = np.exp(2j * np.pi * rng.uniform(size=n_rx))
        fs = sample_rate(n_fft)
        for l, d in enumerate(directions):
            if d != "U":
                continue
            lo = self.uplink_delay + sum(cp_length(n_fft, s) + n_fft for s in range(l))
            span = cp_length(n_fft, l) + n_fft
            if self.uplink == "noise":
                shape = (n_rx, span)
                part = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * math.sqrt(power / 2)
            elif self.uplink == "self":
                full = np.zeros(n_fft, dtype=np.complex128)
                full[bins] = qam_map(rng.integers(0, 2, (n_sc, 2)), 2)
                body = np.fft.ifft(full)
                symbol = np.concatenate([body[n_fft - cp_length(n_fft, l):], body])
                symbol *= math.sqrt(power / (n_sc / n_fft ** 2))
                symbol *= np.exp(2j * np.pi * self.uplink_cfo_hz * np.arange(span) / fs)
                part = gain[:, None] * symbol[None, :]
            else:
                raise ValueError("uplink content %r" % self.uplink)
            out[:, lo:lo + span] += part
        return out


@dataclass
class WaveConfig:
    """A sequence of slots and the channel.

    first_slot: absolute number of the first slot. slots: one list of Descriptor per slot
    (their abs_slot fields are set from first_slot). lead: vectors before the first slot
    (the grid offset). tail: vectors after the last slot. Lead and tail come from the
    neighbouring slots, generated with the same allocations. ssb: optional per-slot list
    of (rb_start, rb_count, sym_mask, amplitude) or None. backoff_db: RMS of the quantized
    waveform below full scale (2^15), over all antennas and samples. dc: optional
    per-antenna complex DC offsets in LSB added after scaling. tdd: optional Tdd pattern,
    whose uplink content is added after the noise.
    """

    n_fft: int
    n_rb: int
    first_slot: int = 0
    slots: list = field(default_factory=lambda: [[]])
    f0_phase: int = 0
    lead: int = 0
    tail: int = 0
    ssb: list = None
    channel: Channel = field(default_factory=Channel)
    backoff_db: float = 15.0
    dc: list = None
    seed: int = 1
    tdd: Tdd = None


@dataclass
class Waveform:
    """Generated waveform and what it carries.

    re, im: quantized int64 (n_rx, n) antenna samples. rx: the received complex waveform
    before scaling (n_rx, n). scale: factor from rx to the quantized units. clipped:
    components clipped to the 16-bit range. slots: per slot dict with abs_slot, start
    (vector of its first sample), grid, txs (PdschTx), channel response H (n_rx, streams,
    14, N_sc) of the block fading. noise_var_re: noise power per RE in the units of the
    receiver's unnormalized DFT of the quantized samples.
    """

    config: WaveConfig
    re: np.ndarray
    im: np.ndarray
    rx: np.ndarray
    scale: float
    clipped: int
    slots: list
    delays: np.ndarray
    noise_var_re: float
    rms_delay_ns: float


def generate(config, progress=None):
    """Generate the slots of a WaveConfig, pass them through the channel and quantize.

    Layer v of every descriptor and the SSB (on stream 0) go out on transmit stream v.
    Each receive antenna sums the streams through its tapped delay lines, whose gains are
    held over each OFDM symbol (block fading per symbol). CFO, the sampling-clock offset
    and AWGN follow, then scaling to the back-off, the DC offsets and rounding to 16 bits
    with clipping at +/-32,767.
    """
    rng = np.random.default_rng(config.seed)
    n_fft = config.n_fft
    per_slot = slot_vectors(n_fft)
    n_slots = len(config.slots)
    streams = 4

    # Slots with one neighbour on each side for the lead and the tail
    numbers = [(config.first_slot + k) % 20480 for k in range(-1, n_slots + 1)]
    templates = [config.slots[0]] + list(config.slots) + [config.slots[-1]]
    tx_parts = []
    slot_info = []
    for index, (number, template) in enumerate(zip(numbers, templates)):
        descriptors = []
        for desc in template:
            copy = type(desc).from_words(desc.words())
            copy.abs_slot = number
            descriptors.append(copy)
        ssb = None
        if config.ssb is not None:
            ssb = config.ssb[min(max(index - 1, 0), n_slots - 1)]
        grid, txs = slot_grid(config.n_rb, descriptors, rng, ssb=ssb, streams=streams)
        if config.tdd is not None:
            config.tdd.apply(grid, number)
        tx_parts.append(ofdm_modulate(grid, n_fft, number, config.f0_phase))
        slot_info.append(dict(abs_slot=number, grid=grid, txs=txs))
        if progress:
            progress("wavegen: slot %d modulated (%d descriptors)" % (number, len(descriptors)))
    tx = np.concatenate(tx_parts, axis=-1)

    # Symbol boundaries of the whole transmit sequence
    starts = []
    for k in range(len(numbers)):
        offset = k * per_slot
        for l in range(N_SYM):
            starts.append(offset + sum(cp_length(n_fft, s) + n_fft for s in range(l)))
    starts = np.array(starts)
    fs = sample_rate(n_fft)
    delays, gains = fading_gains(config.channel, n_fft, streams, starts / fs, rng)

    # Tapped delay line with per-symbol gains, by fast convolution over each symbol
    total = tx.shape[-1]
    depth = int(delays.max())
    bounds = list(starts) + [total]
    rx = np.zeros((config.channel.n_rx, total), dtype=np.complex128)
    padded = np.concatenate([np.zeros((streams, depth), dtype=np.complex128), tx], axis=-1)
    for k in range(len(starts)):
        lo, hi = bounds[k], bounds[k + 1]
        size = 1 << int(np.ceil(np.log2(hi - lo + depth)))
        impulse = np.zeros((config.channel.n_rx, streams, size), dtype=np.complex128)
        impulse[:, :, delays] = gains[:, :, :, k]
        spectrum = np.fft.fft(padded[:, lo:hi + depth], size, axis=-1)
        out = np.fft.ifft(np.einsum("avl,vl->al", np.fft.fft(impulse, axis=-1), spectrum), axis=-1)
        rx[:, lo:hi] = out[:, depth:depth + hi - lo]

    # Channel response per RE of every symbol
    n_sc = SC_PER_RB * config.n_rb
    bins = (np.arange(n_sc) - n_sc // 2) % n_fft
    steering = np.exp(-2j * np.pi * np.outer(delays, bins) / n_fft)
    response = np.einsum("avts,tk->avsk", gains, steering)
    for k, info in enumerate(slot_info):
        info["H"] = response[:, :, k * N_SYM:(k + 1) * N_SYM, :]

    # Carrier and clock offsets
    n = np.arange(total)
    if config.channel.walks():
        turns = config.channel.carrier_turns((n - (per_slot - config.lead)) / fs)
        rx *= np.exp(2j * np.pi * (turns - np.floor(turns)))[None, :]
    elif config.channel.cfo_hz:
        rx *= np.exp(2j * np.pi * config.channel.cfo_hz * n / fs)[None, :]
    rx = resample(rx, config.channel.sco_ppm)

    # Noise at the per-antenna SNR over the occupied REs of the real slots
    noise_var_re = 0.0
    sigma_t = 0.0
    lo = per_slot
    hi = per_slot * (n_slots + 1)
    if config.tdd is not None:
        share = np.mean([config.tdd.downlink_share(n_fft, info["abs_slot"]) for info in slot_info[1:-1]])
        downlink_power = float(np.mean(np.abs(rx[:, lo:hi]) ** 2)) / max(share, 1e-9)
    used_counts = []
    for info in slot_info[1:-1]:
        used_counts.extend((np.abs(info["grid"]).sum(axis=0) > 0).sum(axis=1))
    mean_used = float(np.mean(used_counts)) if used_counts else 0.0
    if config.channel.snr_db is not None and mean_used > 0:
        # Time power is the mean over symbols of the RE power sum over N^2
        power_re = np.mean(np.abs(rx[:, lo:hi]) ** 2) * n_fft ** 2 / mean_used
        noise_var_re = power_re / 10 ** (config.channel.snr_db / 10)
        sigma_t = math.sqrt(noise_var_re / n_fft)
        noise = rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape)
        rx = rx + sigma_t * noise / math.sqrt(2)

    # Uplink symbols of the TDD pattern
    if config.tdd is not None and config.tdd.uplink_db is not None:
        reference = downlink_power
        for k, info in enumerate(slot_info):
            part = config.tdd.uplink_content(n_fft, config.n_rb, config.channel.n_rx,
                                             info["abs_slot"], reference, rng)
            if part is not None:
                start = k * per_slot
                stop = min(total, start + part.shape[1])
                rx[:, start:stop] += part[:, :stop - start]

    # Cut the lead and tail
    first = per_slot - config.lead
    last = per_slot * (n_slots + 1) + config.tail
    if first < 0 or config.tail > per_slot:
        raise ValueError("lead and tail must be at most one slot")
    rx = rx[:, first:last]
    for k, info in enumerate(slot_info):
        info["start"] = (k - 1) * per_slot + config.lead

    # Quantize at the back-off
    rms = math.sqrt(np.mean(np.abs(rx) ** 2)) if rx.size else 0.0
    scale = (2 ** 15 * 10 ** (-config.backoff_db / 20) / rms) if rms > 0 else 1.0
    scaled = rx * scale
    if config.dc is not None:
        scaled = scaled + np.asarray(config.dc, dtype=np.complex128)[:, None]
    re = np.rint(scaled.real)
    im = np.rint(scaled.imag)
    clipped = int((np.abs(re) > 32767).sum() + (np.abs(im) > 32767).sum())
    re = np.clip(re, -32767, 32767).astype(np.int64)
    im = np.clip(im, -32767, 32767).astype(np.int64)
    if progress:
        progress("wavegen: %d vectors, scale %.4g, %d components clipped"
                 % (re.shape[1], scale, clipped))
    return Waveform(config=config, re=re, im=im, rx=rx, scale=scale, clipped=clipped,
                    slots=slot_info[1:-1], delays=delays,
                    noise_var_re=noise_var_re * scale ** 2,
                    rms_delay_ns=rms_delay_ns(delays, config.channel.taps(n_fft)[1], n_fft))


def resample_at(x, x_start, positions, taps=32):
    """x(p) at real positions p by the Kaiser-windowed sinc of ``resample``, with x
    holding the samples from index x_start on."""
    base = np.floor(positions).astype(np.int64)
    frac = positions - base
    out = np.zeros((x.shape[0], positions.size), dtype=np.complex128)
    window = np.kaiser(2 * taps, 8.0)
    for i, k in enumerate(range(-taps + 1, taps + 1)):
        index = base + k - x_start
        valid = (index >= 0) & (index < x.shape[1])
        weight = np.sinc(frac - k) * window[i]
        out[:, valid] += x[:, index[valid]] * weight[valid]
    return out


class WaveStream:
    """A long waveform of a WaveConfig, made slot by slot so that runs of hundreds of slots
    fit in memory.

    The channel is that of ``generate``: the slots of ``config.slots`` repeat in turn,
    every slot goes through its own tapped delay line with per-symbol fading gains, then
    the walking carrier, the sampling offset, the noise and the uplink content of the TDD
    pattern follow, and the samples are scaled and rounded. The noise power and the scale
    are fixed from the first ``reference_slots`` slots, because the whole waveform is never
    held. Vector 0 is ``config.lead`` vectors before the first sample of the first slot,
    which has the absolute number ``config.first_slot``. SSB and DC options are not taken.
    """

    def __init__(self, config, reference_slots=None, progress=None):
        if config.ssb is not None or config.dc is not None:
            raise ValueError("the stream takes neither SSB nor DC offsets")
        self.config = config
        self.channel = config.channel
        self.n_fft = config.n_fft
        self.per_slot = slot_vectors(config.n_fft)
        self.fs = sample_rate(config.n_fft)
        self.progress = progress
        # Separate generators keep the samples independent of how they are taken
        self.rng = np.random.default_rng([config.seed, 0])
        self.noise_rng = np.random.default_rng([config.seed, 1])
        self.noise_blocks = {}
        self.streams = 4
        self.fading = Fading(self.channel, self.n_fft, self.streams, self.rng)
        self.delays = self.fading.delays
        self.depth = int(self.delays.max())
        self.ratio = 1 + self.channel.sco_ppm * 1e-6

        # Transmit time of the first sample of slot k is lead + k x 15N
        self.next_slot = -1
        self.tx_tail = np.zeros((self.streams, self.depth), dtype=np.complex128)
        self.pre = np.zeros((self.channel.n_rx, 0), dtype=np.complex128)
        self.pre_start = config.lead - self.per_slot
        self.slots = []
        self.uplink = {}
        self.position = 0
        self.reference_slots = reference_slots or max(2, len(config.tdd.pattern) if config.tdd else 2)
        self.sigma_t = 0.0
        self.noise_var_re = 0.0
        self.scale = None
        self.downlink_power = 0.0
        self.clipped = 0

    def slot_number(self, k):
        return (self.config.first_slot + k) % 20480

    def slot_start(self, k):
        """Vector of the first sample of slot k on the receive grid without sampling offset."""
        return self.config.lead + k * self.per_slot

    def true_offset_hz(self, vectors):
        """Carrier offset of the channel at the transmit time of receive vectors."""
        t = np.asarray(vectors, dtype=np.float64) * self.ratio / self.fs
        return self.channel.carrier_offset_hz(t)

    def directions(self, abs_slot):
        if self.config.tdd is None:
            return "D" * N_SYM
        return self.config.tdd.directions(abs_slot)

    def _make_slot(self):
        """Modulate the next slot and append its faded, offset samples to the buffer."""
        k = self.next_slot
        self.next_slot += 1
        number = self.slot_number(k)
        template = self.config.slots[max(k, 0) % len(self.config.slots)]
        descriptors = []
        for desc in template:
            copy = type(desc).from_words(desc.words())
            copy.abs_slot = number
            descriptors.append(copy)
        grid, txs = slot_grid(self.config.n_rb, descriptors, self.rng, streams=self.streams)
        if self.config.tdd is not None:
            self.config.tdd.apply(grid, number)
        tx = ofdm_modulate(grid, self.n_fft, number, self.config.f0_phase)
        used = (np.abs(grid).sum(axis=0) > 0).sum(axis=1)
        self.slots.append(dict(k=k, abs_slot=number, start=self.slot_start(k), txs=txs,
                               used=used, directions=self.directions(number)))

        # Tapped delay line with per-symbol gains
        first = self.slot_start(k)
        offsets = [sum(cp_length(self.n_fft, s) + self.n_fft for s in range(l)) for l in range(N_SYM)]
        gains = self.fading.gains([(first + o) / self.fs for o in offsets])
        padded = np.concatenate([self.tx_tail, tx], axis=-1)
        self.tx_tail = padded[:, padded.shape[1] - self.depth:] if self.depth else self.tx_tail
        bounds = offsets + [self.per_slot]
        rx = np.zeros((self.channel.n_rx, self.per_slot), dtype=np.complex128)
        for l in range(N_SYM):
            lo, hi = bounds[l], bounds[l + 1]
            size = 1 << int(np.ceil(np.log2(hi - lo + self.depth)))
            impulse = np.zeros((self.channel.n_rx, self.streams, size), dtype=np.complex128)
            impulse[:, :, self.delays] = gains[:, :, :, l]
            spectrum = np.fft.fft(padded[:, lo:hi + self.depth], size, axis=-1)
            response = np.fft.fft(impulse, axis=-1)
            out = np.fft.ifft((response * spectrum[None, :, :]).sum(axis=1), axis=-1)
            rx[:, lo:hi] = out[:, self.depth:self.depth + hi - lo]

        # Walking carrier in transmit time
        n = np.arange(first, first + self.per_slot, dtype=np.float64)
        turns = self.channel.carrier_turns(n / self.fs)
        rx *= np.exp(2j * np.pi * (turns - np.floor(turns)))[None, :]
        self.pre = np.concatenate([self.pre, rx], axis=-1)
        if self.progress:
            self.progress("wavegen: slot %d modulated (%d descriptors)" % (number, len(descriptors)))

    def _fix_levels(self):
        """Noise power and scale from the first slots."""
        while self.next_slot < self.reference_slots:
            self._make_slot()
        real = [s for s in self.slots if s["k"] >= 0]
        lo = self.slot_start(0) - self.pre_start
        x = self.pre[:, lo:lo + len(real) * self.per_slot]
        power = float(np.mean(np.abs(x) ** 2))
        mean_used = float(np.mean(np.concatenate([s["used"] for s in real])))
        share = 1.0
        if self.config.tdd is not None:
            share = np.mean([self.config.tdd.downlink_share(self.n_fft, s["abs_slot"]) for s in real])
        self.downlink_power = power / max(share, 1e-9)
        if self.channel.snr_db is not None and mean_used > 0:
            power_re = power * self.n_fft ** 2 / mean_used
            self.noise_var_re = power_re / 10 ** (self.channel.snr_db / 10)
            self.sigma_t = math.sqrt(self.noise_var_re / self.n_fft)
        total = power + self.sigma_t ** 2
        tdd = self.config.tdd
        if tdd is not None and tdd.uplink_db is not None:
            total += (1 - share) * self.downlink_power * 10 ** (tdd.uplink_db / 10)
        self.scale = 2 ** 15 * 10 ** (-self.config.backoff_db / 20) / math.sqrt(total)
        self.noise_var_re *= self.scale ** 2

    def _uplink_of(self, k):
        if k not in self.uplink:
            tdd = self.config.tdd
            rng = np.random.default_rng([self.config.seed, 2, k + 1])
            self.uplink[k] = tdd.uplink_content(self.n_fft, self.config.n_rb, self.channel.n_rx,
                                                self.slot_number(k), self.downlink_power, rng)
        return self.uplink[k]

    def _noise(self, lo, hi):
        """Receiver noise of vectors lo to hi, drawn in blocks of 15N vectors in order."""
        size = self.per_slot
        out = np.zeros((self.channel.n_rx, hi - lo), dtype=np.complex128)
        for block in range(lo // size, (hi - 1) // size + 1):
            while block not in self.noise_blocks:
                index = max(self.noise_blocks) + 1 if self.noise_blocks else 0
                shape = (self.channel.n_rx, size)
                self.noise_blocks[index] = self.sigma_t * (
                    self.noise_rng.standard_normal(shape)
                    + 1j * self.noise_rng.standard_normal(shape)) / math.sqrt(2)
            start = block * size
            a = max(lo, start)
            b = min(hi, start + size)
            out[:, a - lo:b - lo] = self.noise_blocks[block][:, a - start:b - start]
        for block in [b for b in self.noise_blocks if b < lo // size]:
            del self.noise_blocks[block]
        return out

    def take(self, count):
        """The next ``count`` vectors as int64 (n_rx, count) re and im."""
        if self.scale is None:
            self._fix_levels()
        n = np.arange(self.position, self.position + count, dtype=np.float64)
        positions = n * self.ratio
        need = int(np.floor(positions[-1])) + 33
        while self.pre_start + self.pre.shape[1] < need:
            self._make_slot()
        x = resample_at(self.pre, self.pre_start, positions)

        # Receiver noise and the uplink content of the TDD pattern
        if self.sigma_t:
            x += self._noise(self.position, self.position + count)
        tdd = self.config.tdd
        if tdd is not None and tdd.uplink_db is not None:
            k_lo = (self.position - self.config.lead - self.per_slot - tdd.uplink_delay) // self.per_slot
            k_hi = (self.position + count - self.config.lead) // self.per_slot
            for k in range(max(k_lo, -1), k_hi + 1):
                part = self._uplink_of(k)
                if part is None:
                    continue
                start = self.slot_start(k)
                lo = max(start, self.position)
                hi = min(start + part.shape[1], self.position + count)
                if lo < hi:
                    x[:, lo - self.position:hi - self.position] += part[:, lo - start:hi - start]
            for k in [k for k in self.uplink if k < k_lo]:
                del self.uplink[k]

        # Drop what no later vector needs
        keep = int(np.floor((self.position + count) * self.ratio)) - 40
        if keep > self.pre_start:
            self.pre = self.pre[:, keep - self.pre_start:]
            self.pre_start = keep
        self.position += count

        scaled = x * self.scale
        re = np.rint(scaled.real)
        im = np.rint(scaled.imag)
        self.clipped += int((np.abs(re) > 32767).sum() + (np.abs(im) > 32767).sum())
        re = np.clip(re, -32767, 32767).astype(np.int64)
        im = np.clip(im, -32767, 32767).astype(np.int64)
        return re, im
