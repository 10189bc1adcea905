#!/usr/bin/env python3
"""Mean post-equalization SINR of the bit-true model against its twin over SNR and delay."""

import argparse
import sys

import numpy as np

from checks import Checks
from pxo_model.wavegen import Channel

LIMIT_DB = 0.2
SWEEPS = {
    "reduced": dict(n_fft=1024, snr=(0, 10, 20, 30), delays=(30, 100, 300), slots=1),
    "full": dict(n_fft=4096, snr=tuple(range(0, 31, 3)), delays=(30, 100, 300), slots=1),
}


def mean_db(values):
    return 10 * np.log10(np.mean(values))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sweep", choices=sorted(SWEEPS), default="reduced")
    parser.add_argument("--delays", type=int, nargs="+", help="run only these rms delays (ns)")
    args = parser.parse_args()
    t = Checks("model_back_sinr" if args.sweep == "reduced" else "model_back_sinr_full")
    try:
        from accuracy import CARRIER_RBS, full_band, run_slot
        import pxo_model.chest  # noqa: F401
    except ImportError as error:
        print("FAIL %s: the channel estimation has no bit-true model (%s)" % (t.name, error))
        sys.exit(1)
    sweep = dict(SWEEPS[args.sweep])
    if args.delays:
        sweep["delays"] = tuple(args.delays)
    n_fft = sweep["n_fft"]
    print("sinr: %s sweep, FFT %d, SNR %s dB, rms delay %s ns, 100 Hz Doppler, 4 layers, "
          "automatic Wiener set, HOLD and INTERP" % (args.sweep, n_fft, sweep["snr"],
                                                     sweep["delays"]))
    worst = 0.0
    points = []
    for time_mode, mode in ((0, "HOLD"), (1, "INTERP")):
        for delay in sweep["delays"]:
            for snr in sweep["snr"]:
                measured = {"bit": [], "twin": []}
                reported = {"bit": [], "twin": []}
                sets = []
                for k in range(sweep["slots"]):
                    desc = full_band(CARRIER_RBS[n_fft], 4, 1, 0, time_mode=time_mode)
                    channel = Channel(delay_spread_ns=float(delay), doppler_hz=100.0,
                                      snr_db=float(snr))
                    out = run_slot(n_fft, desc, channel, seed=1000 * delay + 10 * snr + k)
                    x = out["x"]
                    sets.append(out["wiener_set"])
                    measured["bit"].append(1.0 / np.mean(np.abs(out["z_bit"] - x) ** 2, axis=0))
                    measured["twin"].append(1.0 / np.mean(np.abs(out["z_twin"] - x) ** 2, axis=0))
                    reported["bit"].append(np.mean(out["sinr_bit"], axis=0))
                    reported["twin"].append(np.mean(out["sinr_twin"], axis=0))
                m_bit = mean_db(measured["bit"])
                m_twin = mean_db(measured["twin"])
                r_bit = mean_db(reported["bit"])
                r_twin = mean_db(reported["twin"])
                print("sinr: %-6s %4d ns %3d dB, set %s: measured bit-true %.2f dB, twin %.2f dB "
                      "(%+.3f); reported bit-true %.2f dB, twin %.2f dB (%+.3f)"
                      % (mode, delay, snr, "/".join(str(x) for x in sets), m_bit, m_twin,
                         m_bit - m_twin, r_bit, r_twin, r_bit - r_twin))
                worst = max(worst, abs(m_bit - m_twin), abs(r_bit - r_twin))
                points.append(("%s %d ns %d dB" % (mode, delay, snr), m_bit - m_twin,
                               r_bit - r_twin))
    print("sinr: largest difference %.3f dB, limit %.1f dB" % (worst, LIMIT_DB))

    # Check only after every point is printed
    for point, measured_diff, reported_diff in points:
        t.check(abs(measured_diff) <= LIMIT_DB,
                "%s: measured SINR %+.3f dB from the twin" % (point, measured_diff))
        t.check(abs(reported_diff) <= LIMIT_DB,
                "%s: reported SINR %+.3f dB from the twin" % (point, reported_diff))
    t.done()


if __name__ == "__main__":
    main()
