#!/usr/bin/env python3
"""Drift rotation against a sampling offset of the waveform generator."""

import os
import sys

import numpy as np

from checks import Checks

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import back_cases  # noqa: E402
from pxo_model.wavegen import Channel  # noqa: E402

PPM = 40.0


def slot_evm(drift):
    params = back_cases.BackCase(name="drift", n_fft=512,
                                 slots=[[back_cases.pdsch(0, 24, layers=1, qam=2, prg_size=2)]] * 2,
                                 channel=Channel(delay_spread_ns=100.0, doppler_hz=0.0, snr_db=None,
                                                 sco_ppm=PPM),
                                 drift=drift)
    _, summary = back_cases.build(params, 415, progress=lambda message: None)
    errors = []
    for slot, info in zip(summary["back"].slots, summary["wave"].slots):
        z = (slot.eq.z_re + 1j * slot.eq.z_im) / 4096.0
        errors.append(np.abs(z - info["txs"][0].symbols) ** 2)
    return 10 * np.log10(np.mean(np.concatenate(errors)))


def main():
    t = Checks("model_back_drift")
    matched = int(round(PPM * 1e-6 * 137 * 512 / 128 * 2 ** 16))
    results = {}
    for drift in (matched, 0, -matched):
        results[drift] = slot_evm(drift)
        print("drift: %g ppm offset, DRIFT %+d: EVM %.1f dB" % (PPM, drift, results[drift]))
    t.check(results[matched] < results[0] - 10, "matching DRIFT gains less than 10 dB")
    t.check(results[-matched] > results[0], "DRIFT of the wrong sign does not lose")
    t.done()


if __name__ == "__main__":
    main()
