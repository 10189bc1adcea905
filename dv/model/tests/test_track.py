#!/usr/bin/env python3
"""Tracking model: angle, the span-by-span front end, the loop rules and a short closed loop."""

import math

import numpy as np

from checks import Checks
from pxo_model.case import Descriptor, Scenario
from pxo_model.common import nco_word, sample_rate
from pxo_model.front import run_front, run_front_double
from pxo_model.ingress import IngressConfig
from pxo_model.track import Lane, TrackSetup, run_lanes
from pxo_model.trk import (REG_TRK_CTRL, REG_TRK_DLL_GAIN, REG_TRK_FLL_GAIN, REG_TRK_NCO,
                           REG_TRK_RATE, REG_TRK_STATUS, REG_TRK_TAU, WRITE_MARGIN, TrkModel,
                           TrkRegs, TrkTwin, cordic_angle, q_table)
from pxo_model.wavegen import Channel, WaveConfig, WaveStream, generate

N_FFT = 512
N_RB = 24


class ArrayStream:
    def __init__(self, re, im):
        self.re, self.im, self.position = re, im, 0

    def take(self, count):
        lo = self.position
        self.position += count
        return self.re[:, lo:lo + count], self.im[:, lo:lo + count]


class Open:
    """No loads and no slips."""

    def slip_for(self, pos, sym):
        return 0

    def on_span(self, entry, buffer):
        return []

    def on_slot(self, abs_slot, arrays, entry):
        return []


def band(abs_slot=0):
    return Descriptor(abs_slot=abs_slot, tag=1, rb_count=N_RB, layers=2, qam=1, cdm_no_data=2,
                      dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 1, 2, 3], n_id=77, prg_size=2)


def check_angle(t):
    rng = np.random.default_rng(3)
    worst_large = 0
    worst_any = 0.0
    points = [(1, 0), (0, 1), (-1, 0), (0, -1), (-32768, 0), (-32768, -1), (-32768, 1), (32767, 32767),
              (-5, 3), (1, -1)]
    points += [tuple(v) for v in rng.integers(-32768, 32768, (3000, 2))]
    points += [tuple(v) for v in rng.integers(-40, 41, (500, 2))]
    for c_re, c_im in points:
        if c_re == 0 and c_im == 0:
            continue
        got = cordic_angle(c_re, c_im)
        want = math.atan2(c_im, c_re) / (2 * math.pi) * 65536
        error = abs((got - want + 32768) % 65536 - 32768)
        if math.hypot(c_re, c_im) >= 4096:
            worst_large = max(worst_large, error)
        worst_any = max(worst_any, error / 65536)
    t.check(cordic_angle(0, 0) is None, "a zero input gives an angle")
    print("angle: %d inputs, worst %.2f units for abs(c) >= 2^12, %.4f turn for any"
          % (len(points), worst_large, worst_any))
    t.check(worst_large < 5, "angle error %.2f units at abs(c) >= 2^12" % worst_large)
    t.check(worst_any < 0.03, "angle error %.4f turn" % worst_any)
    t.check([q_table(d) for d in (1, 2, 9, 13)] == [28029, 14015, 3114, 2156], "Q[D] table")


def check_open_lanes(t):
    # Without loads or slips the lanes give the REB of run_front and of its twin
    desc = band(3)
    wave = generate(WaveConfig(n_fft=N_FFT, n_rb=N_RB, first_slot=3, slots=[[desc]] * 3, lead=300,
                               tail=N_FFT, channel=Channel(doppler_hz=100.0, snr_db=15.0,
                                                           sco_ppm=10.0, cfo_hz=300.0), seed=21))
    scenario = (Scenario().carrier(N_FFT, N_RB, 12345, 0).ingress(1, 0x1100, 777777).timing(300, 16)
                .abs_slot(3).enable().end())
    front = run_front(scenario, wave.re, wave.im)
    twin = run_front_double(scenario, wave.re, wave.im)
    setup = TrackSetup(n_fft=N_FFT, n_rb=N_RB, grid_offset=300, backoff=16, f0_phase=12345,
                       abs_slot=3, ingress=IngressConfig(1, 0x1100, 777777))
    seen = {}

    class Keep(Open):
        def __init__(self, name):
            self.name = name

        def on_slot(self, abs_slot, arrays, entry):
            seen[(self.name, abs_slot)] = arrays
            return []

    run_lanes(ArrayStream(wave.re, wave.im), [Lane(setup, Keep("bit")), Lane(setup, Keep("twin"),
                                                                              exact=False)], 3)
    for slot in (3, 4, 5):
        arrays = seen[("bit", slot)]
        t.check(all(np.array_equal(a, b) for a, b in zip(arrays, front.reb[0].slot_arrays(slot))),
                "slot %d differs from run_front" % slot)
        ours = seen[("twin", slot)]
        theirs = np.stack([twin[(slot, l)] for l in range(14)])
        t.check(np.abs(ours - theirs).max() <= 1e-6 * np.abs(theirs).max(),
                "twin slot %d differs from run_front_double" % slot)
    print("lanes: three slots without loads equal run_front bit for bit and its twin")


def closed_run(dll_bw, channel, slots, nco_error_hz, seed, estimates=None, fll_bw=200.0):
    desc = band()
    config = WaveConfig(n_fft=N_FFT, n_rb=N_RB, first_slot=0, slots=[[desc]], lead=200, tail=0,
                        channel=channel, seed=seed)
    stream = WaveStream(config)
    nco = nco_word(channel.cfo_hz + nco_error_hz, N_FFT)
    regs = TrkRegs.from_bandwidths(fll_bw, dll_bw)

    models = [TrkModel(regs, N_FFT, 16, nco, band), TrkTwin(regs, N_FFT, 16, nco, band)]
    if estimates is not None:
        for model in models:
            model.estimates = estimates
    setup = TrackSetup(n_fft=N_FFT, n_rb=N_RB, grid_offset=200, backoff=16, abs_slot=0,
                       ingress=IngressConfig(0, 0x1000, nco))
    lanes = [Lane(setup, models[0]), Lane(setup, models[1], exact=False)]
    run_lanes(stream, lanes, slots)
    return models, lanes, stream


def check_fll(t):
    # The FLL pulls a 1.5 kHz error in, and its loads land two spans after their report
    channel = Channel(profile="flat", doppler_hz=0.0, snr_db=20.0, cfo_hz=2000.0)
    models, lanes, stream = closed_run(0.0, channel, 30, -1500.0, 31)
    fs = sample_rate(N_FFT)
    bit, twin = models
    for at, word, report in bit.loads:
        if report + 1 == len(bit.log):
            continue
        t.check(bit.log[report + 1]["start"] == at,
                "FLL load of report %d names vector %d, not the span after the next" % (report, at))
    for index, span in enumerate(lanes[0].spans):
        loaded = [w for at, w, _ in bit.loads if at == span["start"]]
        if loaded:
            t.check(span["word"] == loaded[-1], "span %d runs with word %08x, the load was %08x"
                    % (index, span["word"], loaded[-1]))
    t.check(len(bit.loads) > 100, "only %d FLL loads" % len(bit.loads))
    final = [bit.nco_hz(e["word"], fs) for e in bit.log[-28:]]
    final_twin = [twin.nco_hz(e["word"], fs) for e in twin.log[-28:]]
    error = np.mean(final) - channel.cfo_hz
    error_twin = np.mean(final_twin) - channel.cfo_hz
    print("fll: %d loads, each for the span after the next, last slot's NCO %.1f Hz off the "
          "carrier (twin %.1f Hz)" % (len(bit.loads), error, error_twin))
    t.check(abs(error) < 60.0, "FLL ends %.1f Hz off" % error)
    t.check(abs(error - error_twin) < 20.0, "bit-true and twin FLL differ by %.1f Hz" % (error - error_twin))
    t.check(bit.fll_updates == len(bit.loads), "FLL update count")


def check_dll(t):
    # A fixed late timing estimate: decisions, slips two spans later, drift and statistics
    fixed = (20 * 2 ** 16, 123)

    def estimates(desc, meas):
        return fixed

    channel = Channel(profile="flat", doppler_hz=0.0, snr_db=30.0, cfo_hz=0.0)
    models, lanes, _ = closed_run(20.0, channel, 6, 0.0, 32, estimates=estimates)
    bit = models[0]
    log = bit.log
    decided = [i for i, e in enumerate(log) if e["decided"]]
    t.check(len(decided) > 0, "no slip decided on a late signal")
    for i in decided:
        if i + 2 < len(log):
            t.check(log[i + 2]["slip"] == log[i]["decided"],
                    "decision at report %d is not the slip of span %d" % (i, i + 2))
    slips = [i for i, e in enumerate(log) if e["slip"]]
    t.check(all(log[i - 2]["decided"] == log[i]["slip"] for i in slips),
            "a slip without a decision two reports earlier")
    t.check(all(log[i]["slip"] == 1 for i in slips), "a late signal gave an advance")
    print("dll: %d decisions and %d retards over %d spans, each two spans after its report"
          % (len(decided), len(slips), len(log)))

    # Slot m's estimates act at symbol 13 of slot m + 1
    applied = [(e["abs_slot"], e["sym"]) for e in log if e["applied"] is not None]
    t.check(all(sym == 13 for _, sym in applied), "estimates applied outside symbol 13")
    t.check([slot for slot, _ in applied] == list(range(1, 1 + len(applied))),
            "estimates applied at slots %s" % [slot for slot, _ in applied])
    first = next(i for i, e in enumerate(log) if e["applied"] is not None)
    t.check(log[first - 1]["stats"] == dict(residual_cfo=0, timing_error=0), "statistics before any slot")
    t.check(log[first]["stats"] == dict(residual_cfo=123, timing_error=20 * 256),
            "statistics %s" % log[first]["stats"])
    t.check(log[first]["rate"] == (6817 * fixed[0] + (1 << 19)) >> 20, "rate after the first estimate")
    t.check(log[first]["drift"] == (-log[first]["rate"] + 128) >> 8, "drift from the rate")
    print("dll: estimates of slot m act at symbol 13 of slot m + 1, statistics and drift follow")


def check_writes(t):
    # Enables, gains and the register view of the loop state, on a model without spans
    regs = TrkRegs.from_bandwidths(0.0, 0.0)
    trk = TrkModel(regs, N_FFT, 16, 0x12345, lambda slot: None)
    t.check(trk.registers() == {REG_TRK_STATUS: 0, REG_TRK_NCO: 0, REG_TRK_TAU: 0, REG_TRK_RATE: 0},
            "loop registers not zero at enable")
    trk.f, trk.r, trk.tau, trk.r_t, trk.decision, trk.request = 0x54321ABC, -77, 5 << 20, -9, 1, -1
    trk.write(REG_TRK_CTRL, 1)
    t.check(trk.f == 0x54321000 and trk.r == 0, "setting FLL_EN leaves F %x and R %d" % (trk.f, trk.r))
    t.check((trk.tau, trk.r_t, trk.decision) == (5 << 20, -9, 1), "setting FLL_EN moved the DLL")
    trk.write(REG_TRK_CTRL, 3)
    t.check((trk.tau, trk.r_t, trk.decision, trk.request) == (0, 0, 0, -1),
            "setting DLL_EN leaves tau %d, rate %d, decision %d, request %d"
            % (trk.tau, trk.r_t, trk.decision, trk.request))
    trk.f, trk.r, trk.tau, trk.r_t = 0x54321ABC, 5, -3, 4
    trk.write(REG_TRK_CTRL, 3)
    t.check((trk.f, trk.r, trk.tau, trk.r_t) == (0x54321ABC, 5, -3, 4),
            "a write that finds the enables set restarted a loop")
    trk.write(REG_TRK_CTRL, 0)
    t.check((trk.f, trk.r, trk.tau, trk.r_t, trk.request) == (0x54321ABC, 5, -3, 4, -1),
            "clearing the enables changed the loop state")
    t.check(trk.reported() == dict(residual_cfo=0, timing_error=0) and trk.drift() == 0,
            "statistics or drift not zero with both enables clear")
    trk.write(REG_TRK_FLL_GAIN, 0xABCD1234)
    trk.write(REG_TRK_DLL_GAIN, 0x00070008)
    t.check((regs.kp_f, regs.ki_f, regs.kp_t, regs.ki_t) == (0x1234, 0xABCD, 8, 7), "gain fields")
    t.check(trk.registers()[REG_TRK_TAU] == 0xFFFFFFFD, "TRK_TAU of a negative tau")

    # A write takes effect at the first report after it and keeps 64 vectors from a report
    trk = TrkModel(TrkRegs(), N_FFT, 16, 0, lambda slot: None,
                   writes=[(1000, REG_TRK_CTRL, 2), (2000, REG_TRK_DLL_GAIN, 5)])
    trk.take_writes(900)
    t.check(trk.regs.dll_en == 0, "write applied before its vector")
    trk.take_writes(1000 + WRITE_MARGIN)
    t.check(trk.regs.dll_en == 1 and trk.regs.kp_t == 0, "write not applied at the next report")
    for start in (2000 - WRITE_MARGIN + 1, 2000 + WRITE_MARGIN - 1):
        late = TrkModel(TrkRegs(), N_FFT, 16, 0, lambda slot: None,
                        writes=[(2000, REG_TRK_DLL_GAIN, 5)])
        try:
            late.take_writes(start)
            if start > 2000:
                late.take_writes(start + 600)
            t.check(False, "write %d vectors from a report taken" % (start - 2000))
        except ValueError:
            t.check(True, "")
    print("writes: enables restart and hold the loops, gains apply, 64-vector margin enforced")


def main():
    t = Checks("model_track")
    check_angle(t)
    check_open_lanes(t)
    check_fll(t)
    check_dll(t)
    check_writes(t)
    t.done()


if __name__ == "__main__":
    main()
