"""Front end under a tracking loop, span by span."""

from dataclasses import dataclass

import numpy as np

from .common import N_SYM, ABS_SLOT_MOD, cp_length, phase_factor, rnd, sat
from .fft import fft_symbol
from .fram import effective_backoff, phase_word
from .ingress import IngressConfig, IngressRun


class VectorBuffer:
    """Ingress output vectors held from absolute index ``start`` on."""

    def __init__(self, n_ant=4, exact=True):
        self.exact = exact
        self.start = 0
        if exact:
            self.re = np.zeros((n_ant, 0), dtype=np.int64)
            self.im = np.zeros((n_ant, 0), dtype=np.int64)
        else:
            self.x = np.zeros((n_ant, 0), dtype=np.complex128)

    @property
    def end(self):
        return self.start + (self.re.shape[1] if self.exact else self.x.shape[1])

    def append(self, out):
        if self.exact:
            self.re = np.concatenate([self.re, out[0]], axis=1)
            self.im = np.concatenate([self.im, out[1]], axis=1)
        else:
            self.x = np.concatenate([self.x, out], axis=1)

    def get(self, lo, hi):
        if lo < self.start or hi > self.end:
            raise ValueError("vectors %d to %d are not held (%d to %d)" % (lo, hi, self.start, self.end))
        if self.exact:
            return self.re[:, lo - self.start:hi - self.start], self.im[:, lo - self.start:hi - self.start]
        return self.x[:, lo - self.start:hi - self.start]

    def trim(self, before):
        cut = before - self.start
        if cut <= 0:
            return
        if self.exact:
            self.re = self.re[:, cut:]
            self.im = self.im[:, cut:]
        else:
            self.x = self.x[:, cut:]
        self.start = before


class FramRun:
    """The symbol grid of pxo_fram one span at a time, from the grid offset and the slot
    number written before enable. The slip of each span is given by the caller."""

    def __init__(self, n_fft, grid_offset, backoff, f0_phase, abs_slot):
        self.n_fft = n_fft
        self.backoff = effective_backoff(n_fft, backoff)
        self.f0_phase = f0_phase
        self.pos = grid_offset
        self.sym = 0
        self.d = 0
        self.abs_slot = (abs_slot - 1) % ABS_SLOT_MOD
        self.slot_index = -1

    def next_span(self, slip=0):
        """Span of the next symbol with ``slip`` (+1 retard, -1 advance, 0 none)."""
        if self.sym == 0:
            self.abs_slot = (self.abs_slot + 1) % ABS_SLOT_MOD
            self.slot_index += 1
            self.d = 0
        cp = cp_length(self.n_fft, self.sym)
        entry = dict(slot_index=self.slot_index, abs_slot=self.abs_slot, sym=self.sym,
                     start=self.pos, window=self.pos + cp - self.backoff,
                     span=cp + self.n_fft + slip, slip=slip, d=self.d)
        self.d += slip
        self.pos += entry["span"]
        self.sym = (self.sym + 1) % N_SYM
        return entry

    def window(self, entry, buffer):
        """Framer output of one span: (x_re, x_im, peak, energy), or complex x for the twin."""
        n_fft = self.n_fft
        lo = entry["window"]
        word = phase_word(self.f0_phase, n_fft, entry["abs_slot"] % 2, entry["sym"])
        if not buffer.exact:
            x = buffer.get(lo, lo + n_fft) * np.exp(2j * np.pi * word / 2 ** 32)
            return np.roll(x, entry["d"], axis=1)
        v_re, v_im = buffer.get(lo, lo + n_fft)
        big_c, big_s = phase_factor(word)
        big_c = int(big_c)
        big_s = int(big_s)
        buf_re = sat(rnd(v_re * big_c - v_im * big_s, 15), 16)
        buf_im = sat(rnd(v_re * big_s + v_im * big_c, 15), 16)
        peak = int(max(np.abs(buf_re).max(), np.abs(buf_im).max()))
        energy = int((buf_re * buf_re + buf_im * buf_im).sum())
        return (np.roll(buf_re, entry["d"], axis=1), np.roll(buf_im, entry["d"], axis=1), peak,
                energy)


@dataclass
class TrackSetup:
    """Carrier, timing and ingress registers of a tracked run."""

    n_fft: int
    n_rb: int
    grid_offset: int = 0
    backoff: int = 16
    f0_phase: int = 0
    abs_slot: int = 0
    ingress: object = None


class Lane:
    """One receiver, bit-true (exact) or its double-precision twin, with its tracking model.

    ``trk`` is asked for the slip of every span before the span starts, is shown every span
    once its vectors are in, and every finished slot. It answers with NCO loads as
    (vector, word) pairs. Only the last slot's REB contents are held unless ``keep_slots``,
    which also keeps every FFT result.
    """

    def __init__(self, setup, trk, exact=True, keep_slots=False):
        from .reb import RebStore

        self.setup = setup
        self.exact = exact
        self.trk = trk
        self.ingress = IngressRun(setup.ingress or IngressConfig(dc_enable=0), exact=exact)
        self.buffer = VectorBuffer(exact=exact)
        self.fram = FramRun(setup.n_fft, setup.grid_offset, setup.backoff, setup.f0_phase,
                            setup.abs_slot)
        self.store = RebStore(n_fft=setup.n_fft, n_rb=setup.n_rb)
        self.twin_reb = {}
        self.pending = None
        self.spans = []
        self.keep_slots = keep_slots
        self.ffts = []

    def need(self):
        """Vectors the next span needs in the buffer."""
        if self.pending is None:
            self.pending = self.fram.next_span(self.trk.slip_for(self.fram.pos, self.fram.sym))
        return self.pending["start"] + self.pending["span"]

    def feed(self, raw_re, raw_im, raw_start):
        """Derotate the raw vectors from the buffer's end up to ``need``."""
        hi = self.need()
        lo = self.buffer.end
        if hi <= lo:
            return
        part_re = raw_re[:, lo - raw_start:hi - raw_start]
        part_im = raw_im[:, lo - raw_start:hi - raw_start]
        self.buffer.append(self.ingress.run(part_re, part_im))

    def step(self):
        """Process the pending span. Returns the entry and, at a slot end, True."""
        from .reb import subcarrier_bins

        entry = self.pending
        self.pending = None
        setup = self.setup
        if self.exact:
            x_re, x_im, peak, energy = self.fram.window(entry, self.buffer)
            out = fft_symbol(x_re, x_im, peak, energy)
            self.store.write(entry["abs_slot"], entry["sym"], out.exponent, out.sat_count,
                             out.bins_re, out.bins_im)
            if self.keep_slots:
                self.ffts.append(out)
        else:
            x = self.fram.window(entry, self.buffer)
            index = subcarrier_bins(setup.n_fft, setup.n_rb)
            self.twin_reb.setdefault(entry["abs_slot"], np.zeros((N_SYM, 4, index.size), dtype=complex))
            self.twin_reb[entry["abs_slot"]][entry["sym"]] = np.fft.fft(x, axis=-1)[:, index]
        entry["word"] = self.ingress.word
        for at, word in self.trk.on_span(entry, self.buffer):
            self.ingress.load(at, word)
        self.spans.append(entry)
        self.buffer.trim(entry["start"] + entry["span"] - 2 * setup.n_fft)
        return entry, entry["sym"] == N_SYM - 1

    def slot_done(self, abs_slot):
        """Hand the finished slot to the tracking model and drop slots it no longer needs."""
        if self.exact:
            arrays = self.store.slot_arrays(abs_slot)
        else:
            arrays = self.twin_reb.get(abs_slot)
        for at, word in self.trk.on_slot(abs_slot, arrays, self.spans[-1]):
            self.ingress.load(at, word)
        if self.keep_slots:
            return
        if self.exact:
            for key in [k for k in self.store.symbols if k[0] != abs_slot]:
                del self.store.symbols[key]
            self.store.order = [k for k in self.store.order if k[0] == abs_slot]
        else:
            for key in [k for k in self.twin_reb if k != abs_slot]:
                del self.twin_reb[key]


def run_lanes(stream, lanes, n_slots, progress=None):
    """Feed the stream's vectors to every lane until each has finished ``n_slots`` slots."""
    raw_re = np.zeros((4, 0), dtype=np.int64)
    raw_im = np.zeros((4, 0), dtype=np.int64)
    raw_start = 0
    done = [0] * len(lanes)
    while min(done) < n_slots:
        # Fetch what the furthest lane needs
        need = max(lane.need() for lane, count in zip(lanes, done) if count < n_slots)
        have = raw_start + raw_re.shape[1]
        if need > have:
            re, im = stream.take(need - have)
            raw_re = np.concatenate([raw_re, re], axis=1)
            raw_im = np.concatenate([raw_im, im], axis=1)
        for index, lane in enumerate(lanes):
            while done[index] < n_slots and lane.need() <= raw_start + raw_re.shape[1]:
                lane.feed(raw_re, raw_im, raw_start)
                entry, slot_end = lane.step()
                if slot_end:
                    lane.slot_done(entry["abs_slot"])
                    done[index] += 1
                    if progress and index == 0:
                        progress(done[0], entry)
        low = min(lane.buffer.end for lane in lanes)
        if low > raw_start:
            raw_re = raw_re[:, low - raw_start:]
            raw_im = raw_im[:, low - raw_start:]
            raw_start = low
