#!/usr/bin/env python3
"""Tracked residual CFO of the closed loops, bit-true model and twin side by side."""

import argparse
import copy
import sys
import time

import numpy as np

from checks import Checks
from pxo_model.case import Descriptor
from pxo_model.common import nco_word, sample_rate
from pxo_model.ingress import IngressConfig
from pxo_model.track import Lane, TrackSetup, run_lanes
from pxo_model.trk import TrkModel, TrkRegs, TrkTwin
from pxo_model.wavegen import Channel, Tdd, WaveConfig, WaveStream

LIMIT_HZ = 150.0
CARRIER_RBS = {512: 24, 1024: 51, 2048: 106, 4096: 273}
LEAD = 400


def full_band(n_rb):
    return Descriptor(abs_slot=0, tag=1, rb_start=0, rb_count=n_rb, sym_start=0, sym_count=14,
                      layers=4, qam=1, dmrs_type=0, cdm_no_data=2,
                      dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 1, 2, 3], n_id=501,
                      prg_size=2)


def dl_registers(tdd):
    """TRK_DL_SLOTS, TRK_DL_SPECIAL and TRK_DL_SYMS of a pattern that divides 20 slots."""
    if tdd is None:
        return dict(dl_slots=0xFFFFF, dl_special=0, dl_syms=0)
    if 20 % len(tdd.pattern):
        raise ValueError("pattern period %d does not divide 20 slots" % len(tdd.pattern))
    slots = sum(1 << j for j in range(20) if tdd.pattern[j % len(tdd.pattern)] == "D")
    special = sum(1 << j for j in range(20) if tdd.pattern[j % len(tdd.pattern)] == "S")
    return dict(dl_slots=slots, dl_special=special, dl_syms=(1 << tdd.special_dl) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--fft", type=int, default=4096)
    parser.add_argument("--slots", type=int, default=260)
    parser.add_argument("--settle", type=int, default=60, help="slots left out of the figure")
    parser.add_argument("--backoff", type=int, default=16)
    parser.add_argument("--snr", type=float, default=10.0)
    parser.add_argument("--uplink", choices=("self", "noise"), default="self")
    parser.add_argument("--fll-bw", type=float, default=100.0)
    parser.add_argument("--dll-bw", type=float, default=20.0)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--name", default="model_track_cfo")
    args = parser.parse_args()
    t = Checks(args.name)

    n_fft = args.fft
    n_rb = CARRIER_RBS[n_fft]
    fs = sample_rate(n_fft)
    tdd = Tdd(pattern="DDDSU", special_dl=10, special_ul=2, uplink=args.uplink, uplink_db=20.0,
              uplink_delay=n_fft // 64, uplink_cfo_hz=1200.0)
    channel = Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=args.snr, sco_ppm=10.0,
                      cfo_hz=2500.0, cfo_rate_hz_s=1000.0, cfo_wander_hz=200.0, cfo_wander_s=0.5)
    desc = full_band(n_rb)
    config = WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=0, slots=[[desc]], lead=LEAD, tail=0,
                        channel=channel, tdd=tdd, seed=args.seed)
    stream = WaveStream(config)

    # Firmware: NCO_FREQ 1 kHz off the starting offset, then the loops of pxo_track
    start_error_hz = 1000.0
    nco_freq = nco_word(channel.cfo_hz + start_error_hz, n_fft)
    regs = TrkRegs.from_bandwidths(args.fll_bw, args.dll_bw, **dl_registers(tdd))
    print("track: FFT %d, %d RB, %d slots (first %d settle), %.0f dB SNR, 300 ns, 100 Hz Doppler, "
          "10 ppm, carrier from %.0f Hz at %.0f Hz/s with %.0f Hz wander, TDD %s with %s uplink"
          % (n_fft, n_rb, args.slots, args.settle, args.snr, channel.cfo_hz, channel.cfo_rate_hz_s,
             channel.cfo_wander_hz, tdd.pattern, args.uplink))
    print("track: FLL %g Hz (KP %d, KI %d), DLL %g Hz (KP %d, KI %d), NCO starts %.0f Hz off, "
          "BACKOFF %d" % (args.fll_bw, regs.kp_f, regs.ki_f, args.dll_bw, regs.kp_t, regs.ki_t,
                          start_error_hz, args.backoff))

    def desc_of(abs_slot):
        if tdd.pattern[abs_slot % len(tdd.pattern)] != "D":
            return None
        copy_desc = copy.deepcopy(desc)
        copy_desc.abs_slot = abs_slot
        return copy_desc

    setup = TrackSetup(n_fft=n_fft, n_rb=n_rb, grid_offset=LEAD, backoff=args.backoff, abs_slot=0,
                       ingress=IngressConfig(dc_enable=0, gain=0x1000, nco_freq=nco_freq))
    models = {"bit": TrkModel(regs, n_fft, args.backoff, nco_freq, desc_of),
              "twin": TrkTwin(regs, n_fft, args.backoff, nco_freq, desc_of)}
    lanes = [Lane(setup, models["bit"], exact=True), Lane(setup, models["twin"], exact=False)]
    began = time.time()

    def progress(done, entry):
        if done % 10 == 0:
            bit = models["bit"].log[-1]
            timing = [e["applied"]["e_t"] for e in models["bit"].log
                      if e["applied"] is not None and e["applied"].get("e_t") is not None]
            print("track: %d slots in %.0f s, bit-true NCO %.1f Hz against %.1f Hz, tau %+.3f, "
                  "%d slips, last DMRS timing error %s samples"
                  % (done, time.time() - began, models["bit"].nco_hz(bit["word"], fs),
                     float(stream.true_offset_hz(entry["start"])), bit["tau"] / 2 ** 24,
                     sum(1 for e in models["bit"].log if e["slip"]),
                     "%+.2f" % (timing[-1] / 2 ** 16) if timing else "none"))
            sys.stdout.flush()

    run_lanes(stream, lanes, args.slots, progress=progress)
    for name, model in models.items():
        applied = [e["applied"] for e in model.log if e["applied"] is not None]
        timing = [a["e_t"] / (2 ** 16 if name == "bit" else 1) for a in applied if a["e_t"] is not None]
        cfo = [a["f"] for a in applied if a["f"] is not None]
        if timing:
            print("track: %s DMRS timing error %.2f samples mean, %.2f rms; DMRS CFO %.1f Hz mean, "
                  "%.1f Hz rms, over %d slots" % (name, np.mean(timing), np.sqrt(np.mean(np.square(timing))),
                                                  np.mean(cfo), np.sqrt(np.mean(np.square(cfo))), len(timing)))

    # Residual per downlink span after the settling slots, at the centre of its window
    figures = {}
    for (name, model), lane in zip(models.items(), lanes):
        residual = []
        for span in lane.spans:
            if span["abs_slot"] < args.settle or not regs.downlink(span["abs_slot"], span["sym"]):
                continue
            middle = span["window"] + n_fft // 2
            residual.append(float(stream.true_offset_hz(middle)) - model.nco_hz(span["word"], fs))
        residual = np.array(residual)
        figures[name] = residual
        slips = [e["slip"] for e in model.log if e["slip"]]
        print("track: %s residual CFO %.1f Hz rms, mean %+.1f Hz, largest %.1f Hz over %d spans, "
              "%d retards and %d advances, record figure %s Hz, %d late"
              % (name, np.sqrt(np.mean(residual ** 2)), residual.mean(), np.abs(residual).max(),
                 residual.size, slips.count(1), slips.count(-1), model.stats["residual_cfo"],
                 model.late))
    bit_rms = float(np.sqrt(np.mean(figures["bit"] ** 2)))
    twin_rms = float(np.sqrt(np.mean(figures["twin"] ** 2)))
    print("track: residual CFO rms %.1f Hz bit-true, %.1f Hz twin, limit %.0f Hz, clipped %d"
          % (bit_rms, twin_rms, LIMIT_HZ, stream.clipped))
    t.check(figures["bit"].size > 0, "no downlink span after the settling slots")
    t.check(bit_rms <= LIMIT_HZ, "bit-true residual CFO %.1f Hz rms above %.0f Hz" % (bit_rms, LIMIT_HZ))
    t.done()


if __name__ == "__main__":
    main()
