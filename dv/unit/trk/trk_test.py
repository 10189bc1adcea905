#!/usr/bin/env python3
"""Tracking unit test against an evaluation of the loop rules of the pxo_trk page."""

import argparse
import os
import subprocess
import sys

import numpy as np

SIM_TIMEOUT = 1800
N_SYM = 14
SLOT_MOD = 20480
ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
CFO_SCALE = {d: int(28029.197 / d + 0.5) for d in range(1, 14)}
CENTRE_WIDE = 42467
CENTRE_NARROW = 15729

REG_CTRL, REG_FLL_GAIN, REG_DLL_GAIN, REG_CP_THR = 0x00, 0x04, 0x08, 0x0C
REG_DL_SLOTS, REG_DL_SPECIAL, REG_DL_SYMS, REG_DLL_TARGET = 0x10, 0x14, 0x18, 0x1C
REG_STATUS, REG_NCO, REG_TAU, REG_RATE = 0x20, 0x24, 0x28, 0x2C


class CheckError(Exception):
    pass


# Arithmetic of the microarchitecture page on Python integers
def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, value))


def bitlen(value):
    return int(value).bit_length()


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def angle(c_re, c_im):
    x, y, z = 4 * c_re, 4 * c_im, 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i in range(14):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    z %= 65536
    return z - 65536 if z >= 32768 else z


def meas_angle(re, im):
    s = max(0, bitlen(max(abs(re), abs(im))) - 15)
    return angle(re >> s, im >> s)


def timing_error(n, backoff, wset, type2, corr_re, corr_im, target):
    theta = meas_angle(corr_re, corr_im)
    centre = CENTRE_NARROW if wset >= 4 else CENTRE_WIDE
    lag = 6 if type2 else 4
    slope = (backoff * (1 << (20 - n)) + centre) % (1 << 20)
    phase = (16 * theta + lag * slope) % (1 << 20)
    phase = phase - (1 << 20) if phase >= 1 << 19 else phase
    if type2:
        d = -rnd(phase * 21845 * (1 << (n - 5)), 16)
    else:
        d = -phase * (1 << (n - 6))
    return d + centre * (1 << (n - 4)) - 256 * target


# Page formula against the delay of a synthetic lag correlation
def check_page_delay():
    failures = 0
    for fft in (512, 1024, 2048, 4096):
        n = fft.bit_length() - 1
        cp = cp_len(fft, 1)
        for wset in (0, 4):
            for type2 in (0, 1):
                lag = 6 if type2 else 4
                for backoff in (0, cp // 2, cp - 1):
                    for delay in (-cp / 8, 0.0, 1.5, cp / 4, cp / 2):
                        turn = -lag * (delay + backoff) / fft
                        value = (1 << 30) * np.exp(2j * np.pi * turn)
                        got = timing_error(n, backoff, wset, type2, int(round(value.real)),
                                           int(round(value.imag)), 0) / 65536
                        if abs(got - delay) > 0.01 * fft / 512:
                            print(f"  page delay: FFT {fft}, set {wset}, type {type2 + 1}, back-off {backoff}, "
                                  f"delay {delay:.3f}: got {got:.3f}")
                            failures += 1
    print(f"page delay check: {'pass' if failures == 0 else 'FAIL'}")
    return failures


def cp_len(fft, sym):
    return (11 if sym == 0 else 9) * fft // 128


def occ_starts(mask, double):
    starts, skip = [], False
    for sym in range(N_SYM):
        if skip:
            skip = False
        elif mask >> sym & 1:
            starts.append(sym)
            skip = double
    return starts


def slot_after(a, b):
    diff = (a - b) % SLOT_MOD
    return diff != 0 and diff < SLOT_MOD // 2


# Loop model written from the unit page
class Model:
    def __init__(self, case):
        self.case = case
        self.fft = case["fft"]
        self.n = self.fft.bit_length() - 1
        self.reg = case["regs"]
        self.vec = case["vectors"]
        self.word = 0
        self.rate = 0
        self.own = False
        self.tau = 0
        self.rate_t = 0
        self.waiting = 0
        self.request = 0
        self.entries = {0: None, 1: None}
        self.due_slot = None
        self.stats_cfo = 0
        self.stats_timing = 0
        self.late = 0
        self.updates = 0
        self.last_nco = 0
        self.loads = []
        self.spans = []

    def enabled(self, bit):
        return (self.reg[REG_CTRL] >> bit) & 1 == 1

    def downlink(self, slot, sym):
        j = slot % 20
        slots, special, syms = self.reg[REG_DL_SLOTS], self.reg[REG_DL_SPECIAL], self.reg[REG_DL_SYMS]
        return bool(slots >> j & 1) or (bool(special >> j & 1) and bool(syms >> sym & 1))

    def cp_measure(self, start, sym):
        fft = self.fft
        pairs = fft // 16
        head = start + cp_len(fft, sym) - pairs - 1
        y = self.vec[head:head + pairs].astype(np.int64)
        x = self.vec[head + fft:head + fft + pairs].astype(np.int64)
        yr, yi, xr, xi = y[:, :, 0], y[:, :, 1], x[:, :, 0], x[:, :, 1]
        p_re = int((xr * yr + xi * yi).sum())
        p_im = int((xi * yr - xr * yi).sum())
        energy = int((xr * xr + xi * xi + yr * yr + yi * yi).sum())
        return p_re, p_im, energy

    def fll_update(self, span, next_span):
        p_re, p_im, energy = self.cp_measure(span["start"], span["sym"])
        sh = max(0, bitlen(energy) - 16)
        e, c_re, c_im = energy >> sh, p_re >> sh, p_im >> sh
        thr = self.reg[REG_CP_THR] & 0xFF
        if not (e > 0 and (c_re * c_re + c_im * c_im) << 18 >= (thr * e) ** 2):
            return
        if c_re == 0 and c_im == 0:
            return
        theta = angle(c_re, c_im)
        if not self.own:
            self.word = self.case["nco_freq"] << 12
            self.rate = 0
        e_f = theta << (16 - self.n)
        kp, ki = self.reg[REG_FLL_GAIN] & 0xFFFF, self.reg[REG_FLL_GAIN] >> 16
        self.rate = sat(self.rate + rnd(ki * e_f, 16), 40)
        self.word = (self.word + rnd(kp * e_f, 4) + self.rate) % (1 << 44)
        self.updates += 1
        at = next_span["start"] + next_span["length"]
        self.loads.append((at % (1 << 32), self.word >> 12))
        self.last_nco = self.word >> 12
        self.own = True

    def load(self, at, word):
        """A load of the search with its FLL state, F given with its 12 fraction bits."""
        self.word = word % (1 << 44)
        self.rate = 0
        self.own = True
        self.loads.append((at % (1 << 32), self.word >> 12))
        self.last_nco = self.word >> 12

    def dmrs(self, meas):
        desc = self.case["descs"][meas["idx"]]
        slot = desc["slot"]
        if self.due_slot is not None and not slot_after(slot, self.due_slot):
            self.late += 1
            return
        if meas["occ"] == 0 and (meas["corr_re"] or meas["corr_im"]):
            target = self.reg[REG_DLL_TARGET] & 0xFFFF
            target = target - 65536 if target >= 32768 else target
            self.store(slot, "timing", timing_error(self.n, self.case["backoff"], meas["set"], desc["type2"],
                                                    meas["corr_re"], meas["corr_im"], target))
        if meas["occ"] == 1 and meas["occ_valid"] and (meas["occ_re"] or meas["occ_im"]):
            theta = self.meas_angle(meas["occ_re"], meas["occ_im"])
            starts = occ_starts(desc["mask"], desc["double"])
            dist = starts[1] - starts[0]
            self.store(slot, "cfo", sat(rnd(theta * CFO_SCALE[dist], 16), 16))

    @staticmethod
    def meas_angle(re, im):
        return meas_angle(re, im)

    def store(self, slot, kind, value):
        side = slot % 2
        entry = self.entries[side]
        if entry is None or entry["slot"] != slot:
            entry = {"slot": slot}
            self.entries[side] = entry
        entry[kind] = value

    def report(self, j):
        span = self.spans[j]
        dll = self.enabled(1)
        stats_on = self.enabled(0) or dll
        drift = sat(rnd(-self.rate_t, 8), 16) if dll else 0
        line = (span["start"], span["sym"], span["slot"], int(span["slip"] < 0), int(span["slip"] > 0),
                self.stats_cfo if stats_on else 0, self.stats_timing if stats_on else 0, drift)
        # Frequency loop on the previous span
        if j > 0 and self.enabled(0):
            prev = self.spans[j - 1]
            if self.downlink(prev["slot"], prev["sym"]):
                self.fll_update(prev, span)
        # Timing loop steps 1 to 4
        if dll and self.waiting and not self.request:
            self.request, self.waiting = self.waiting, 0
        if span["sym"] == N_SYM - 1:
            due = (span["slot"] - 1) % SLOT_MOD
            entry = self.entries[due % 2]
            if entry is not None and entry["slot"] == due:
                if "timing" in entry:
                    self.stats_timing = sat(rnd(entry["timing"], 8), 16)
                    if dll:
                        kp, ki = self.reg[REG_DLL_GAIN] & 0xFFFF, self.reg[REG_DLL_GAIN] >> 16
                        self.rate_t = sat(self.rate_t + rnd(ki * entry["timing"], 20), 32)
                        self.tau = sat(self.tau + rnd(kp * entry["timing"], 8), 32)
                if "cfo" in entry:
                    self.stats_cfo = entry["cfo"]
            self.entries[due % 2] = None
            self.due_slot = due
        if dll:
            self.tau = sat(self.tau + self.rate_t, 32)
            if not self.waiting:
                if self.tau >= 1 << 23:
                    self.waiting, self.tau = +1, self.tau - (1 << 24)
                elif self.tau < -(1 << 23):
                    self.waiting, self.tau = -1, self.tau + (1 << 24)
        return line

    def run(self):
        events = self.case["events"]
        lines = []
        fft = self.fft
        start, sym, slot = 0, 0, self.case["slot0"]
        total = len(self.vec)
        event_pos = 0
        j = 0
        while True:
            slip = self.request
            self.request = 0
            length = cp_len(fft, sym) + fft + slip
            if start >= total:
                break
            self.spans.append({"start": start, "sym": sym, "slot": slot, "slip": slip, "length": length})
            # Events placed before this report happen first
            while event_pos < len(events) and events[event_pos][0] <= start:
                self.dmrs(events[event_pos][1])
                event_pos += 1
            lines.append(self.report(j))
            j += 1
            start += length
            sym += 1
            if sym == N_SYM:
                sym, slot = 0, (slot + 1) % SLOT_MOD
        while event_pos < len(events):
            self.dmrs(events[event_pos][1])
            event_pos += 1
        return lines


# Stimulus
def make_case(rng, fft, slots):
    n_vec = slots * 15 * fft + 64
    vec = np.zeros((n_vec, 4, 2), dtype=np.int64)
    eps = rng.uniform(-0.45, 0.45)
    pos = 0
    sym = 0
    slot = 0
    empty_slot = 3
    while pos < n_vec:
        cp = cp_len(fft, sym)
        data = (rng.choice([-1, 1], (4, fft)) + 1j * rng.choice([-1, 1], (4, fft)))
        data[:, fft // 2 - 40:fft // 2 + 40] = 0
        wave = np.fft.ifft(data, axis=1) * np.sqrt(fft) * 6000
        if slot == empty_slot:
            wave *= 0
        wave = np.concatenate([wave[:, -cp:], wave], axis=1)
        noise = 300 * (rng.normal(size=wave.shape) + 1j * rng.normal(size=wave.shape))
        count = min(wave.shape[1], n_vec - pos)
        n_idx = np.arange(pos, pos + count)
        rot = np.exp(2j * np.pi * eps * n_idx / fft)
        samples = (wave[:, :count] + noise[:, :count]) * rot
        vec[pos:pos + count, :, 0] = np.clip(np.round(samples.real), -32767, 32767).T
        vec[pos:pos + count, :, 1] = np.clip(np.round(samples.imag), -32767, 32767).T
        pos += count
        sym += 1
        if sym == N_SYM:
            sym, slot = 0, slot + 1
    return vec, eps


def cases(seed):
    rng = np.random.default_rng(seed)
    out = []
    for number, (fft, slots) in enumerate(((512, 9), (512, 9), (2048, 6))):
        vec, eps = make_case(rng, fft, slots)
        slot0 = int(rng.integers(0, SLOT_MOD)) if number else 20470
        regs = {
            REG_CTRL: 3,
            REG_FLL_GAIN: (int(rng.integers(2000, 20000)) << 16) | int(rng.integers(200, 4000)),
            REG_DLL_GAIN: (int(rng.integers(500, 6000)) << 16) | int(rng.integers(2000, 30000)),
            REG_CP_THR: int(rng.integers(40, 120)),
            REG_DL_SLOTS: 0xFFFFF & ~(1 << ((slot0 + 5) % 20)),
            REG_DL_SPECIAL: 1 << ((slot0 + 5) % 20),
            REG_DL_SYMS: int(rng.integers(0, 1 << 14)),
            REG_DLL_TARGET: int(rng.integers(-3000, 3000)) & 0xFFFF,
        }
        descs = {}
        events = []
        slot_len = 15 * fft
        for s in range(slots - 1):
            idx = s % 8
            mask = [0x0804, 0x0888, 0x1004, 0x2044][int(rng.integers(0, 4))]
            double = int(rng.integers(0, 2)) if mask == 0x0804 else 0
            if double:
                mask = 0x180C
            desc = {"slot": (slot0 + s) % SLOT_MOD, "type2": int(rng.integers(0, 2)), "mask": mask,
                    "double": double}
            descs[idx] = desc
            wset = int(rng.integers(0, 8))
            base = (s + 1) * slot_len + 3 * (fft + 36) + 100
            late = (s == 2)
            if late:
                base = (s + 2) * slot_len + 100
            big = 1 << int(rng.integers(12, 35))
            events.append((base, {"idx": idx, "occ": 0, "corr_re": int(rng.integers(-big, big)),
                                  "corr_im": int(rng.integers(-big, big)), "occ_valid": 0, "occ_re": 0,
                                  "occ_im": 0, "set": wset}))
            big = 1 << int(rng.integers(12, 35))
            events.append((base + 60, {"idx": idx, "occ": 1, "corr_re": 0, "corr_im": 0, "occ_valid": 1,
                                       "occ_re": int(rng.integers(-big, big)),
                                       "occ_im": int(rng.integers(-big, big)), "set": wset}))
        events.sort(key=lambda item: item[0])
        out.append({"fft": fft, "nco_freq": int(rng.integers(0, 1 << 32)), "slot0": slot0, "regs": regs,
                    "vectors": vec, "descs": descs, "events": events, "eps": eps,
                    "backoff": int(rng.integers(1, 9 * fft // 128 + 1))})
    return out


def word(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def write_stimulus(path, case):
    codes = {512: 0, 1024: 1, 2048: 2, 4096: 3}
    descs_by_slot = {}
    with open(path, "w") as handle:
        handle.write(f"cfg {codes[case['fft']]} {case['nco_freq']} {case['slot0']} {case['backoff']}\n")
        for addr, value in case["regs"].items():
            handle.write(f"wr {addr} {value}\n")
        handle.write(f"wr {REG_STATUS} 1\n")
        for idx, desc in case["descs"].items():
            handle.write(f"desc {idx} {desc['slot']} {desc['type2']} {desc['mask']} {desc['double']}\n")
        handle.write("en\n")
        events = case["events"]
        event_pos = 0
        vec = case["vectors"]
        for n in range(len(vec)):
            while event_pos < len(events) and events[event_pos][0] == n:
                m = events[event_pos][1]
                handle.write(f"meas {m['idx']} {m['occ']} {m['corr_re']} {m['corr_im']} {m['occ_valid']} "
                             f"{m['occ_re']} {m['occ_im']} {m['set']}\n")
                event_pos += 1
            row = vec[n]
            handle.write("v " + " ".join(f"{word(row[a, 0], row[a, 1]):08x}" for a in range(4)) + "\n")
        for addr in (REG_STATUS, REG_NCO, REG_TAU, REG_RATE, REG_CTRL, 0x30):
            handle.write(f"rd {addr}\n")
        handle.write("end\n")
    del descs_by_slot


def read_output(path):
    spans, loads, reads, errors, closed = [], [], {}, [], []
    ended = False
    with open(path) as handle:
        for raw in handle:
            part = raw.split()
            if not part:
                continue
            if part[0] == "span":
                spans.append(tuple(int(v) for v in part[1:]))
            elif part[0] == "nco":
                loads.append((int(part[1]), int(part[2])))
            elif part[0] == "rd":
                reads[int(part[1])] = (int(part[2]), int(part[3]))
            elif part[0] == "wrerr":
                errors.append(int(part[1]))
            elif part[0] == "closed":
                closed.append(int(part[1]))
            elif part[0] == "end":
                ended = True
            else:
                raise CheckError(f"unparsed output line: {raw.strip()}")
    if not ended:
        raise CheckError("simulation output has no end marker")
    return spans, loads, reads, errors, closed


def check(case, model, lines, spans, loads, reads, errors, closed):
    failures = 0
    want_closed = [at + 1 for at, _ in loads if at + 1 <= len(case["vectors"])]
    if closed != want_closed:
        print(f"  open loads closed at {closed[:8]}, expected {want_closed[:8]}")
        failures += 1
    count = min(len(lines), len(spans))
    if count < 14 * (len(case["vectors"]) // (15 * case["fft"])):
        raise CheckError(f"only {count} span reports")
    for j in range(count):
        if lines[j] != spans[j]:
            print(f"  span {j}: expected {lines[j]}, got {spans[j]}")
            failures += 1
            if failures > 10:
                break
    fll_loads = [item for item in loads]
    expected = model.loads
    if fll_loads[:len(expected)] != expected or len(fll_loads) < len(expected):
        for k, (exp, got) in enumerate(zip(expected, fll_loads)):
            if exp != got:
                print(f"  NCO load {k}: expected {exp}, got {got}")
                break
        print(f"  NCO loads: expected {len(expected)}, got {len(fll_loads)}")
        failures += 1
    if errors != [REG_STATUS]:
        print(f"  refused writes: expected [{REG_STATUS}], got {errors}")
        failures += 1
    status = (model.updates & 0xFFFF) << 16 | model.late
    want = {REG_STATUS: (status, 0), REG_NCO: (model.last_nco, 0), REG_TAU: (model.tau & 0xFFFFFFFF, 0),
            REG_RATE: (model.rate_t & 0xFFFFFFFF, 0), REG_CTRL: (3, 0)}
    for addr, value in want.items():
        if reads.get(addr) != value:
            print(f"  register 0x{addr:02x}: expected {value}, got {reads.get(addr)}")
            failures += 1
    if reads.get(0x30, (0, 0))[1] != 1:
        print("  unmapped offset 0x30 was answered")
        failures += 1
    slips = sum(1 for line in lines if line[3] or line[4])
    print(f"  {count} spans, {len(expected)} NCO loads, {slips} slips, {model.updates} FLL updates, "
          f"{model.late} late measurements")
    if slips == 0 or model.updates == 0 or model.late == 0 or model.updates == count - 1:
        print("  the case does not exercise slips, updates, holds and late measurements")
        failures += 1
    return failures


# Search loads and the hold of the loops, from the acquisition and search-start sections
class SearchModel(Model):
    def __init__(self, case):
        super().__init__(case)
        self.hold = False
        self.runs = []
        self.grids = []
        self.unshifts = []

    def step(self, n):
        return 1 << (31 - self.n)

    def event(self, item):
        kind = item["kind"]
        if kind == "hold":
            self.hold = item["on"]
            if self.hold:
                # The detector starts when the vector of the last load has left
                open_at = self.loads[-1][0] if self.loads else -1
                c = max(item["at"], open_at + 1)
                self.runs.append(c)
                n0 = -(-(c + 32) // self.fft) * self.fft
                base = self.case["nco_freq"] + self.case["half"] * self.step(self.n)
                self.load(n0, (base % (1 << 32)) << 12)
        elif kind == "acq":
            at = item["pss_at"] + 4 * self.fft + 27 * self.fft // 128
            base = self.case["nco_freq"] + (item["hyp"] + self.case["half"]) * self.step(self.n)
            self.load(at, (base % (1 << 32)) << 12)
            self.grids.append((at, 6))
        elif kind == "align":
            base = (self.case["nco_freq"] + item["hyp"] * self.step(self.n)) % (1 << 32)
            self.load(item["to"], (base << 12) + rnd(item["frac"] * 586406201, self.n))
        elif kind == "unshift":
            open_at = self.loads[-1][0]
            c = max(item["at"], open_at + 1)
            e = -(-(c + 32) // self.fft) * self.fft
            self.unshifts.append(e)
            self.load(e, ((self.last_nco - self.step(self.n)) % (1 << 32)) << 12)

    def run_search(self):
        fft = self.fft
        events = list(self.case["search"])
        start, sym, slot = 0, 0, self.case["slot0"]
        total = len(self.vec)
        while start < total:
            while events and events[0]["at"] <= start:
                self.event(events.pop(0))
            length = cp_len(fft, sym) + fft
            self.spans.append({"start": start, "sym": sym, "slot": slot, "slip": 0, "length": length,
                               "search": self.hold})
            j = len(self.spans) - 1
            if j > 0 and self.enabled(0) and not self.hold and not self.spans[j - 1]["search"]:
                prev = self.spans[j - 1]
                if self.downlink(prev["slot"], prev["sym"]):
                    self.fll_update(prev, self.spans[j])
            start += length
            sym += 1
            if sym == N_SYM:
                sym, slot = 0, (slot + 1) % SLOT_MOD
        for item in events:
            self.event(item)


def span_starts(fft, total):
    starts, start, sym = [], 0, 0
    while start < total:
        starts.append(start)
        start += cp_len(fft, sym) + fft
        sym = (sym + 1) % N_SYM
    return starts


def mid_span(starts, near):
    """The vector 200 after the span start nearest to near, away from every report."""
    return min(starts, key=lambda s: abs(s - near)) + 200


def search_case(rng):
    fft = 512
    vec, eps = make_case(rng, fft, 9)
    regs = {REG_CTRL: 1, REG_FLL_GAIN: (3000 << 16) | 1500, REG_DLL_GAIN: 0, REG_CP_THR: 40,
            REG_DL_SLOTS: 0xFFFFF, REG_DL_SPECIAL: 0, REG_DL_SYMS: 0, REG_DLL_TARGET: 0}
    case = {"fft": fft, "nco_freq": int(rng.integers(0, 1 << 32)), "slot0": 100, "regs": regs,
            "vectors": vec, "descs": {}, "events": [], "eps": eps, "backoff": 1, "half": 1,
            "search": []}
    total = len(vec)
    starts = span_starts(fft, total)
    # Search start 30 vectors after a report, while that report's FLL load is open
    probe = Model(case)
    probe.run()
    first = next(at for at, _ in probe.loads if at > 9000)
    hold_at = starts[starts.index(first) - 1] + 30
    c = first + 1
    n0 = -(-(c + 32) // fft) * fft
    frac = int(rng.integers(-20000, 20000))
    release = mid_span(starts, n0 + 12000)
    second = mid_span(starts, release + 16000) - 170
    case["search"] = [
        {"kind": "hold", "at": hold_at, "on": True},
        {"kind": "acq", "at": n0 + 1500, "pss_at": n0 + 600, "hyp": -1},
        {"kind": "align", "at": n0 + 6000, "to": n0 + 9000, "hyp": -1, "frac": frac},
        {"kind": "hold", "at": release, "on": False},
        {"kind": "hold", "at": second, "on": True},
        {"kind": "unshift", "at": second + 5000},
        {"kind": "hold", "at": mid_span(starts, second + 9000), "on": False},
    ]
    return case


def write_search_stimulus(path, case):
    with open(path, "w") as handle:
        handle.write(f"cfg 0 {case['nco_freq']} {case['slot0']} 0\n")
        for addr, value in case["regs"].items():
            handle.write(f"wr {addr} {value}\n")
        handle.write(f"half {case['half']}\nen\n")
        events = list(case["search"])
        vec = case["vectors"]
        for n in range(len(vec)):
            while events and events[0]["at"] == n:
                item = events.pop(0)
                if item["kind"] == "hold":
                    handle.write(f"hold {int(item['on'])}\n")
                elif item["kind"] == "acq":
                    handle.write(f"acq {item['pss_at']} {item['hyp']}\n")
                elif item["kind"] == "align":
                    handle.write(f"align {item['to']} {item['hyp']} {item['frac']}\n")
                else:
                    handle.write("unshift\n")
            row = vec[n]
            handle.write("v " + " ".join(f"{word(row[a, 0], row[a, 1]):08x}" for a in range(4)) + "\n")
        handle.write(f"rd {REG_NCO}\nend\n")


def check_search(case, model, path):
    failures = 0
    loads, runs, closed, grids, unshifts, reads = [], [], [], [], [], {}
    with open(path) as handle:
        for raw in handle:
            part = raw.split()
            if part[0] == "nco":
                loads.append((int(part[1]), int(part[2])))
            elif part[0] == "run":
                runs.append(int(part[1]))
            elif part[0] == "closed":
                closed.append(int(part[1]))
            elif part[0] == "grid":
                grids.append((int(part[1]), int(part[2])))
            elif part[0] == "unshifted":
                unshifts.append(int(part[1]))
            elif part[0] == "rd":
                reads[int(part[1])] = int(part[2])
    for name, got, want in (("NCO loads", loads, model.loads), ("run rises", runs, model.runs),
                            ("grid restarts", grids, model.grids), ("unshift vectors", unshifts,
                                                                     model.unshifts)):
        if got != want:
            print(f"  {name}: expected {want[:8]}, got {got[:8]}")
            failures += 1
    total = len(case["vectors"])
    want_closed = [at + 1 for at, _ in loads if at + 1 <= total]
    if closed != want_closed:
        print(f"  open loads closed at {closed[:8]}, expected {want_closed[:8]}")
        failures += 1
    if reads.get(REG_NCO) != model.last_nco:
        print(f"  TRK_NCO: expected {model.last_nco}, got {reads.get(REG_NCO)}")
        failures += 1
    kinds = {"fll": len(model.loads) - 5}
    print(f"  {len(loads)} NCO loads ({kinds['fll']} of the FLL), search starts at c = {runs}, "
          f"unshift at {unshifts}")
    if len(runs) != 2 or runs[0] <= case["search"][0]["at"] or kinds["fll"] < 10:
        print("  the case does not start a search over an open FLL load, or has few FLL loads")
        failures += 1
    return failures


def run(args):
    os.makedirs(args.work, exist_ok=True)
    failures = check_page_delay()

    # Search loads, the hold of the loops and the half-subcarrier shift
    case = search_case(np.random.default_rng(args.seed + 1000))
    stim = os.path.join(args.work, "search.stim")
    out = os.path.join(args.work, "search.out")
    print("search case: FFT 512, HALF set, a search started over an open FLL load")
    write_search_stimulus(stim, case)
    result = subprocess.run([args.sim, f"+stim={stim}", f"+out={out}"] + args.plusargs,
                            timeout=SIM_TIMEOUT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-2000:])
        print(result.stderr[-2000:])
        raise CheckError(f"simulator exited with {result.returncode}")
    model = SearchModel(case)
    model.run_search()
    bad = check_search(case, model, out)
    print(f"search case: {'pass' if bad == 0 else 'FAIL'}")
    failures += bad

    for number, case in enumerate(cases(args.seed)):
        stim = os.path.join(args.work, f"case{number}.stim")
        out = os.path.join(args.work, f"case{number}.out")
        print(f"case {number}: FFT {case['fft']}, CFO {case['eps']:.3f} subcarrier, slot {case['slot0']}, "
              f"back-off {case['backoff']}")
        write_stimulus(stim, case)
        command = [args.sim, f"+stim={stim}", f"+out={out}"] + args.plusargs
        result = subprocess.run(command, timeout=SIM_TIMEOUT, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout[-2000:])
            print(result.stderr[-2000:])
            raise CheckError(f"simulator exited with {result.returncode}")
        model = Model(case)
        lines = model.run()
        spans, loads, reads, errors, closed = read_output(out)
        bad = check(case, model, lines, spans, loads, reads, errors, closed)
        print(f"case {number}: {'pass' if bad == 0 else 'FAIL'}")
        failures += bad
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default=os.environ.get("PXO_TEST", "trk_unit"))
    parser.add_argument("plusargs", nargs="*", help="extra simulator arguments")
    args = parser.parse_args()
    try:
        failures = run(args)
    except (CheckError, subprocess.TimeoutExpired, OSError) as error:
        print(f"FAIL {error}")
        return 1
    if failures:
        print(f"FAIL {args.name}: {failures} mismatches")
        return 1
    print(f"PASS {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
