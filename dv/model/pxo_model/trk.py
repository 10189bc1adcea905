"""Bit-true model of the tracking loops of pxo_trk and their double-precision twin."""

import math
from dataclasses import dataclass

import numpy as np

from .chest import (CENTRE_WORD, SEL_DS_THR_RESET, SEL_SNR_THR_RESET, WINDOWS, choose_set,
                    group_position, intake, noise, occasion_measurements, theta_word)
from .common import ABS_SLOT_MOD, N_SYM, SC_PER_RB, SCS_HZ, cp_length, rnd, sat
from .dmrs import combos, gold_rho, occasions
from .eq import occ_starts
from .fram import effective_backoff

CORDIC_A = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
MASK44 = (1 << 44) - 1
Q_HZ = 28029.197

# Offsets of the tracking window
REG_TRK_CTRL = 0x1C0
REG_TRK_FLL_GAIN = 0x1C4
REG_TRK_DLL_GAIN = 0x1C8
REG_TRK_CP_THR = 0x1CC
REG_TRK_DL_SLOTS = 0x1D0
REG_TRK_DL_SPECIAL = 0x1D4
REG_TRK_DL_SYMS = 0x1D8
REG_TRK_DLL_TARGET = 0x1DC
REG_TRK_STATUS = 0x1E0
REG_TRK_NCO = 0x1E4
REG_TRK_TAU = 0x1E8
REG_TRK_RATE = 0x1EC

# A register write must lie this many vectors from every span start, so that it falls
# between two span reports and the loop updates that follow them, whatever the latency
WRITE_MARGIN = 64


def q_table(distance):
    """Q[D] = round(28,029.197 / D)."""
    return int(math.floor(Q_HZ / distance + 0.5))


@dataclass
class TrkRegs:
    """The registers of the tracking window that the loops read."""

    fll_en: int = 0
    dll_en: int = 0
    kp_f: int = 0
    ki_f: int = 0
    kp_t: int = 0
    ki_t: int = 0
    cp_thr: int = 0x40
    dl_slots: int = 0xFFFFF
    dl_special: int = 0
    dl_syms: int = 0
    dll_target: int = 0
    fll_bw_hz: float = None
    dll_bw_hz: float = None

    def loop_call(self):
        """(enable, FLL Hz, DLL Hz) of the call pxo_track that writes these gains and enables,
        or None when whole-Hz bandwidths and the rule do not give them."""
        if self.fll_bw_hz is None or self.dll_bw_hz is None:
            return None
        if self.fll_bw_hz != int(self.fll_bw_hz) or self.dll_bw_hz != int(self.dll_bw_hz):
            return None
        rule = TrkRegs.from_bandwidths(self.fll_bw_hz, self.dll_bw_hz)
        if (self.kp_f, self.ki_f, self.kp_t, self.ki_t) != (rule.kp_f, rule.ki_f, rule.kp_t,
                                                             rule.ki_t):
            return None
        if (self.fll_en, self.dll_en) == (rule.fll_en, rule.dll_en):
            enable = 1
        elif (self.fll_en, self.dll_en) == (0, 0):
            enable = 0
        else:
            return None
        return enable, int(self.fll_bw_hz), int(self.dll_bw_hz)

    @classmethod
    def from_bandwidths(cls, fll_bw_hz, dll_bw_hz, **fields):
        """Gains of ``pxo_trk_fll_gain`` and ``pxo_trk_dll_gain`` of the register header."""
        def gain(value):
            return 0 if value <= 0 else 65535 if value >= 65535 else int(value + 0.5)
        return cls(fll_en=int(fll_bw_hz > 0), dll_en=int(dll_bw_hz > 0),
                   kp_f=gain(6.2350222 * fll_bw_hz), ki_f=gain(1.2148594 * fll_bw_hz ** 2),
                   kp_t=gain(87.381333 * dll_bw_hz), ki_t=gain(17.043521 * dll_bw_hz ** 2),
                   fll_bw_hz=fll_bw_hz, dll_bw_hz=dll_bw_hz, **fields)

    def write(self, addr, value):
        """Take a write of the tracking window that is not TRK_CTRL."""
        value &= 0xFFFFFFFF
        if addr == REG_TRK_FLL_GAIN:
            self.kp_f, self.ki_f = value & 0xFFFF, value >> 16
        elif addr == REG_TRK_DLL_GAIN:
            self.kp_t, self.ki_t = value & 0xFFFF, value >> 16
        elif addr == REG_TRK_CP_THR:
            self.cp_thr = value & 0xFF
        elif addr == REG_TRK_DL_SLOTS:
            self.dl_slots = value & 0xFFFFF
        elif addr == REG_TRK_DL_SPECIAL:
            self.dl_special = value & 0xFFFFF
        elif addr == REG_TRK_DL_SYMS:
            self.dl_syms = value & 0x3FFF
        elif addr == REG_TRK_DLL_TARGET:
            self.dll_target = value & 0xFFFF
        else:
            raise ValueError("no writable tracking register at 0x%03x" % addr)

    def downlink(self, abs_slot, sym):
        j = abs_slot % 20
        return bool(self.dl_slots >> j & 1 or (self.dl_special >> j & 1 and self.dl_syms >> sym & 1))

    def target(self):
        value = self.dll_target & 0xFFFF
        return value - 0x10000 if value & 0x8000 else value


def bitlen(x):
    return int(x).bit_length()


def cordic_angle(c_re, c_im):
    """Angle of (c.re, c.im) in 2^-16 turn, signed 16 bits, or None for a zero input."""
    c_re = int(c_re)
    c_im = int(c_im)
    if c_re == 0 and c_im == 0:
        return None
    x, y, z = 4 * c_re, 4 * c_im, 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, a in enumerate(CORDIC_A):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + a
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - a
    z &= 0xFFFF
    return z - 0x10000 if z & 0x8000 else z


def cp_pairs(n_fft, entry):
    """Vector indices of the y samples of a span's CP correlation (x is N later)."""
    m = n_fft // 16
    first = entry["start"] + cp_length(n_fft, entry["sym"]) - m - 1
    return first, first + m


def cp_complete(n_fft, entry):
    return entry["span"] >= cp_length(n_fft, entry["sym"]) + n_fft - 1


def cp_sums(buffer, n_fft, entry):
    """(P.re, P.im, E) of a span as exact integers."""
    lo, hi = cp_pairs(n_fft, entry)
    y_re, y_im = buffer.get(lo, hi)
    x_re, x_im = buffer.get(lo + n_fft, hi + n_fft)
    p_re = int((x_re * y_re + x_im * y_im).sum())
    p_im = int((x_im * y_re - x_re * y_im).sum())
    energy = int((x_re * x_re + x_im * x_im + y_re * y_re + y_im * y_im).sum())
    return p_re, p_im, energy


def cp_normalize(p_re, p_im, energy):
    """(e, c.re, c.im) of the normalization."""
    sh = max(0, bitlen(energy) - 16)
    return energy >> sh, p_re >> sh, p_im >> sh


def cp_passes(e, c_re, c_im, thr):
    return e > 0 and (1 << 18) * (c_re * c_re + c_im * c_im) >= (thr * e) ** 2


def scale15(v_re, v_im):
    """Shift a complex sum so that its larger part fits 15 bits."""
    s = max(0, bitlen(max(abs(v_re), abs(v_im))) - 15)
    return v_re >> s, v_im >> s


# DMRS measurements of one slot

def dmrs_measurement(desc, arrays, n_fft, backoff, wiener_set):
    """The fields of ``chest_trk_meas`` that the loops use, for occasions 0 and 1 of a
    descriptor: corr (occasion 0), X (occasion 1 against 0, or None), and the figures of
    occasion 0 for the set choice of the next slot."""
    reb_re, reb_im, exponent, _, _ = arrays
    fft_code = {512: 0, 1024: 1, 2048: 2, 4096: 3}[n_fft]
    theta = theta_word(backoff, fft_code, wiener_set)
    order, _ = combos(desc)
    beats = occasions(desc, reb_re, reb_im, exponent)
    stores = [intake(desc, beats[g], theta, order) for g in range(min(2, len(beats)))]
    count, power, corr_re, corr_im = occasion_measurements(beats[0], order)
    nv, nv_exp = noise(desc, stores[0], wiener_set)
    x = None
    if len(stores) > 1:
        s_re, s_im = stores[1].s_re[0], stores[1].s_im[0]
        t_re, t_im = stores[0].s_re[0], stores[0].s_im[0]
        x = (int(rnd(s_re * t_re + s_im * t_im, 16).sum()),
             int(rnd(s_im * t_re - s_re * t_im, 16).sum()))
    figures = (count, power, corr_re, corr_im, beats[0].exponent, nv, nv_exp)
    return dict(corr=(corr_re, corr_im), x=x, wiener_set=wiener_set, figures=figures)


def dmrs_measurement_twin(desc, reb, n_fft, backoff):
    """Double-precision twin of the measurement: exact LS values, the same lag and occasion
    correlations, and the window of the set choice from the exact lag correlation."""
    order, _ = combos(desc)
    g, t = order[0]
    const_r = 6 if desc.dmrs_type == 0 else 4
    j = np.arange(const_r * desc.rb_count)
    k = group_position(desc.dmrs_type, g, j)
    sc = SC_PER_RB * desc.rb_start + k
    values = []
    for sym in occ_starts(desc)[:2]:
        symbols = [sym, sym + 1] if desc.dmrs_double else [sym]
        ls = np.zeros((j.size, 4), dtype=complex)
        for index, s in enumerate(symbols):
            a, b = gold_rho(desc, s, j)
            z = reb[s][:, sc].T * (a - 1j * b)[:, None]
            ls += z if (index == 0 or t == 0) else -z
        values.append(ls)
    z = values[0]
    corr = np.sum(z[2:] * np.conj(z[:-2]))
    power = np.sum(np.abs(z) ** 2)
    t_ds = ((SEL_DS_THR_RESET >> (16 * desc.dmrs_type)) & 0xFFFF) / 2 ** 16
    narrow = power > 0 and abs(corr) ** 2 >= t_ds * power ** 2
    x = np.sum(values[1] * np.conj(values[0])) if len(values) > 1 else None
    return dict(corr=corr, x=x, narrow=narrow)


class TrkModel:
    """Bit-true tracking loops, driven by a Lane (see ``track.Lane``).

    desc_of(abs_slot) gives the descriptor that is demodulated in a slot, or None.
    """

    def __init__(self, regs, n_fft, backoff, nco_freq, desc_of, chest_reg=0x8, writes=()):
        self.regs = regs
        self.writes = sorted(writes, key=lambda item: item[0])
        self.n_fft = n_fft
        self.log2n = n_fft.bit_length() - 1

        # The derotation of pxo_chest and the lag phase use B, never the raw field
        self.backoff = effective_backoff(n_fft, backoff)
        self.desc_of = desc_of
        self.chest_reg = chest_reg
        self.next_set = 0

        # Loop state
        self.f = (int(nco_freq) & 0xFFFFFFFF) << 12
        self.r = 0
        self.tau = 0
        self.r_t = 0
        self.decision = 0
        self.request = 0
        self.own = False
        self.measure = None
        self.entries = {}
        self.last_due = None
        self.stats = dict(residual_cfo=0, timing_error=0)
        self.late = 0
        self.fll_updates = 0
        self.nco = 0
        self.log = []
        self.loads = []

    # Register writes, each (vector, offset, value)
    def take_writes(self, start):
        """Apply the writes made before the report of the span that starts at ``start``."""
        while self.writes and self.writes[0][0] < start:
            vector, addr, value = self.writes.pop(0)
            if start - vector < WRITE_MARGIN:
                raise ValueError("write of 0x%03x at vector %d is %d vectors before the span at %d"
                                 % (addr, vector, start - vector, start))
            self.write(addr, value)
        if self.writes and self.writes[0][0] - start < WRITE_MARGIN:
            raise ValueError("write of 0x%03x at vector %d is %d vectors after the span at %d"
                             % (self.writes[0][1], self.writes[0][0], self.writes[0][0] - start,
                                start))

    def write(self, addr, value):
        regs = self.regs
        if addr != REG_TRK_CTRL:
            regs.write(addr, value)
            return
        fll_en, dll_en = value & 1, value >> 1 & 1

        # Setting an enable restarts its loop from the word in force and zero timing
        if fll_en and not regs.fll_en:
            self.start_fll()
        if dll_en and not regs.dll_en:
            self.tau = 0
            self.r_t = 0
            self.decision = 0
        regs.fll_en, regs.dll_en = fll_en, dll_en

    def start_fll(self):
        self.r = 0
        self.f &= ~0xFFF

    def registers(self):
        """TRK_STATUS, TRK_NCO, TRK_TAU and TRK_RATE as the loop state gives them."""
        return {REG_TRK_STATUS: (self.late & 0xFFFF) | (self.fll_updates & 0xFFFF) << 16,
                REG_TRK_NCO: self.nco & 0xFFFFFFFF, REG_TRK_TAU: int(self.tau) & 0xFFFFFFFF,
                REG_TRK_RATE: int(self.r_t) & 0xFFFFFFFF}

    # Framer side
    def slip_for(self, pos, sym):
        slip, self.request = self.request, 0
        return slip

    def on_span(self, entry, buffer):
        loads = []
        regs = self.regs
        n_fft = self.n_fft
        self.take_writes(entry["start"])

        # State that pxo_ctl samples when a slot starts
        dispatch = dict(stats=self.reported(), drift=self.drift()) if entry["sym"] == 0 else None

        # Frequency loop on the previous span's measurement
        previous, self.measure = self.measure, None
        if regs.fll_en and previous is not None and regs.downlink(previous["abs_slot"], previous["sym"]):
            e, c_re, c_im = previous["norm"]
            theta = cordic_angle(c_re, c_im)
            if cp_passes(e, c_re, c_im, regs.cp_thr) and theta is not None:
                e_f = theta << (16 - self.log2n)
                self.r = sat(self.r + rnd(regs.ki_f * e_f, 16), 40)
                self.f = (self.f + rnd(regs.kp_f * e_f, 4) + self.r) & MASK44
                at = entry["start"] + entry["span"]
                loads.append((at, self.f >> 12))
                self.loads.append((at, self.f >> 12, len(self.log)))
                self.nco = self.f >> 12
                self.own = True
                self.fll_updates = (self.fll_updates + 1) & 0xFFFF

        # DMRS estimates of the slot before, at symbol 13
        applied = None
        if entry["sym"] == N_SYM - 1:
            due = (entry["abs_slot"] - 1) % ABS_SLOT_MOD
            slot_entry = self.entries.get(due % 2)
            self.last_due = due
            if slot_entry is not None and slot_entry["slot"] == due:
                applied = slot_entry
                del self.entries[due % 2]
                if applied.get("f") is not None:
                    self.stats["residual_cfo"] = applied["f"]
                if applied.get("e_t") is not None:
                    self.stats["timing_error"] = sat(rnd(applied["e_t"], 8), 16)

        # Timing loop
        decided = 0
        if regs.dll_en:
            if self.decision and not self.request:
                self.request, self.decision = self.decision, 0
            if applied is not None and applied.get("e_t") is not None:
                e_t = applied["e_t"]
                self.r_t = sat(self.r_t + rnd(regs.ki_t * e_t, 20), 32)
                self.tau = sat(self.tau + rnd(regs.kp_t * e_t, 8), 32)
            self.tau = sat(self.tau + self.r_t, 32)
            if not self.decision:
                if self.tau >= 1 << 23:
                    self.decision = decided = 1
                    self.tau -= 1 << 24
                elif self.tau < -(1 << 23):
                    self.decision = decided = -1
                    self.tau += 1 << 24

        # Measure this span for the next report
        if cp_complete(n_fft, entry):
            self.measure = dict(abs_slot=entry["abs_slot"], sym=entry["sym"],
                                norm=cp_normalize(*cp_sums(buffer, n_fft, entry)))
        self.log.append(dict(start=entry["start"], sym=entry["sym"], abs_slot=entry["abs_slot"],
                             tau=self.tau, rate=self.r_t, word=self.f >> 12, slip=entry["slip"],
                             applied=applied, decided=decided, stats=self.reported(),
                             drift=self.drift(), dispatch=dispatch, request=self.request,
                             fll_en=regs.fll_en, dll_en=regs.dll_en, registers=self.registers()))
        return loads

    def drift(self):
        return sat(rnd(-self.r_t, 8), 16) if self.regs.dll_en else 0

    def reported(self):
        """``trk_ctl_stats``, zero while both loops are disabled."""
        if not (self.regs.fll_en or self.regs.dll_en):
            return dict(residual_cfo=0, timing_error=0)
        return dict(self.stats)

    # Back-end side
    def on_slot(self, abs_slot, arrays, last_entry):
        desc = self.desc_of(abs_slot)
        if desc is None:
            return []
        wiener_set = self.next_set if self.chest_reg & 0x8 else self.chest_reg & 7
        meas = dmrs_measurement(desc, arrays, self.n_fft, self.backoff, wiener_set)
        chosen, _, _ = choose_set(desc.dmrs_type, *meas["figures"], ds_thr=SEL_DS_THR_RESET,
                                  snr_thr=SEL_SNR_THR_RESET)
        self.next_set = chosen
        self.take_measurement(abs_slot, desc, meas)
        return []

    def estimates(self, desc, meas):
        """(e_T, f) of a slot's measurements, each None when it does not exist."""
        n = self.log2n
        e_t = None
        corr_re, corr_im = meas["corr"]
        if corr_re or corr_im:
            c_re, c_im = scale15(corr_re, corr_im)
            theta_t = cordic_angle(c_re, c_im)

            # Put back the derotation that pxo_chest applies after the lag correlation
            z = CENTRE_WORD[meas["wiener_set"] // 4]
            slope = (self.backoff * (1 << (20 - n)) + z) % (1 << 20)
            lag = 4 if desc.dmrs_type == 0 else 6
            u = (16 * theta_t + lag * slope) % (1 << 20)
            u = u - (1 << 20) if u >= 1 << 19 else u
            if desc.dmrs_type == 0:
                d = -u * (1 << (n - 6))
            else:
                d = -rnd(u * 21845 * (1 << (n - 5)), 16)
            e_t = d + (z << (n - 4)) - 256 * self.regs.target()
        f = None
        if meas["x"] is not None and (meas["x"][0] or meas["x"][1]):
            c_re, c_im = scale15(*meas["x"])
            theta_f = cordic_angle(c_re, c_im)
            starts = occ_starts(desc)
            f = sat(rnd(theta_f * q_table(starts[1] - starts[0]), 16), 16)
        return e_t, f

    def take_measurement(self, abs_slot, desc, meas):
        if self.last_due is not None and (abs_slot - self.last_due) % ABS_SLOT_MOD >= ABS_SLOT_MOD // 2 \
                or abs_slot == self.last_due:
            self.late = min(self.late + 1, 0xFFFF)
            return
        e_t, f = self.estimates(desc, meas)
        self.entries[abs_slot % 2] = dict(slot=abs_slot, e_t=e_t, f=f)

    def nco_hz(self, word, fs):
        word = int(word) & 0xFFFFFFFF
        return (word - (1 << 32) if word >> 31 else word) * fs / 2 ** 32


class TrkTwin(TrkModel):
    """Double-precision twin: exact angles, real-valued loop state and NCO frequency in
    turns per vector, the same update points, gains, slips and masks."""

    def __init__(self, regs, n_fft, backoff, nco_freq, desc_of, chest_reg=0x8, writes=()):
        super().__init__(regs, n_fft, backoff, nco_freq, desc_of, chest_reg, writes)
        word = int(nco_freq) & 0xFFFFFFFF
        self.f = (word - (1 << 32) if word >> 31 else word) / 2 ** 32
        self.r = 0.0
        self.tau = 0.0
        self.r_t = 0.0
        self.narrow = False

    def start_fll(self):
        self.r = 0.0

    def on_span(self, entry, buffer):
        loads = []
        regs = self.regs
        n_fft = self.n_fft
        self.take_writes(entry["start"])
        previous, self.measure = self.measure, None
        if regs.fll_en and previous is not None and regs.downlink(previous["abs_slot"], previous["sym"]):
            p, energy = previous["sums"]
            if energy > 0 and 2 * abs(p) / energy >= regs.cp_thr / 256 and p != 0:
                e_f = np.angle(p) / (2 * np.pi) / n_fft
                self.r = self.r + regs.ki_f / 2 ** 28 * e_f
                self.f = self.f + regs.kp_f / 2 ** 16 * e_f + self.r
                loads.append((entry["start"] + entry["span"], self.f))
                self.loads.append(loads[-1] + (len(self.log),))
                self.own = True

        applied = None
        if entry["sym"] == N_SYM - 1:
            due = (entry["abs_slot"] - 1) % ABS_SLOT_MOD
            slot_entry = self.entries.get(due % 2)
            self.last_due = due
            if slot_entry is not None and slot_entry["slot"] == due:
                applied = slot_entry
                del self.entries[due % 2]
                if applied.get("f") is not None:
                    self.stats["residual_cfo"] = applied["f"]
                if applied.get("e_t") is not None:
                    self.stats["timing_error"] = applied["e_t"] * 256

        decided = 0
        if regs.dll_en:
            if self.decision and not self.request:
                self.request, self.decision = self.decision, 0
            if applied is not None and applied.get("e_t") is not None:
                e_t = applied["e_t"]
                self.r_t = self.r_t + regs.ki_t / 2 ** 28 * e_t
                self.tau = self.tau + regs.kp_t / 2 ** 16 * e_t
            self.tau = self.tau + self.r_t
            if not self.decision:
                if self.tau >= 0.5:
                    self.decision = decided = 1
                    self.tau -= 1.0
                elif self.tau < -0.5:
                    self.decision = decided = -1
                    self.tau += 1.0

        if cp_complete(n_fft, entry):
            lo, hi = cp_pairs(n_fft, entry)
            y = buffer.get(lo, hi)
            x = buffer.get(lo + n_fft, hi + n_fft)
            self.measure = dict(abs_slot=entry["abs_slot"], sym=entry["sym"],
                                sums=(np.sum(x * np.conj(y)),
                                      float(np.sum(np.abs(x) ** 2 + np.abs(y) ** 2))))
        self.log.append(dict(start=entry["start"], sym=entry["sym"], abs_slot=entry["abs_slot"],
                             tau=self.tau, rate=self.r_t, word=self.f, slip=entry["slip"],
                             applied=applied, decided=decided, stats=self.reported(),
                             drift=self.drift()))
        return loads

    def drift(self):
        return -self.r_t * 2 ** 16 if self.regs.dll_en else 0.0

    def on_slot(self, abs_slot, reb, last_entry):
        desc = self.desc_of(abs_slot)
        if desc is None or reb is None:
            return []
        meas = dmrs_measurement_twin(desc, reb, self.n_fft, self.backoff)
        meas["narrow"], self.narrow = self.narrow, meas["narrow"]
        self.take_measurement(abs_slot, desc, meas)
        return []

    def estimates(self, desc, meas):
        """(e_T, f) in samples and Hz."""
        n_fft = self.n_fft
        e_t = None
        if meas["corr"] != 0:
            lag = 4 if desc.dmrs_type == 0 else 6
            window = WINDOWS[1 if meas["narrow"] else 0]
            centre = SCS_HZ * (window[0] + window[1]) / 2 * n_fft

            # Lag phase of the channel seen from the window centre, wrapped to half a turn
            phase = np.angle(meas["corr"]) / (2 * np.pi) + lag * (self.backoff + centre) / n_fft
            phase -= np.floor(phase + 0.5)
            e_t = -phase * n_fft / lag + centre - self.regs.target() / 256
        f = None
        if meas["x"] is not None and meas["x"] != 0:
            starts = occ_starts(desc)
            f = np.angle(meas["x"]) / (2 * np.pi) * Q_HZ / (starts[1] - starts[0])
        return e_t, f

    def nco_hz(self, word, fs):
        return word * fs
