#!/usr/bin/env python3
"""EVM of a noiseless 4x4 full carrier at 300 ns on the bit-true model and its twin."""

import sys

import numpy as np

from checks import Checks
from pxo_model.twin import evm_db
from pxo_model.wavegen import Channel

TARGET_DB = -38.0


def main():
    t = Checks("model_back_evm")
    try:
        from accuracy import full_band, run_slot
        import pxo_model.chest  # noqa: F401
    except ImportError as error:
        print("FAIL %s: the channel estimation has no bit-true model (%s)" % (t.name, error))
        sys.exit(1)
    results = []
    for time_mode, mode in ((0, "HOLD"), (1, "INTERP")):
        for dmrs_type, name in ((0, "type 1"), (1, "type 2")):
            desc = full_band(273, 4, 3, dmrs_type, time_mode=time_mode)
            channel = Channel(delay_spread_ns=300.0, doppler_hz=0.0, snr_db=None)
            label = "%s, DMRS %s" % (mode, name)
            print("evm: %s, FFT 4096, 273 RB, 4 layers of 256QAM, 300 ns, no noise, automatic "
                  "Wiener set" % label)
            out = run_slot(4096, desc, channel, seed=61 + dmrs_type, progress=print)
            bit = evm_db(out["z_bit"], out["x"])
            twin = evm_db(out["z_twin"], out["x"])
            print("evm: %s: bit-true %.2f dB, twin %.2f dB, target %.1f dB or better"
                  % (label, bit, twin, TARGET_DB))
            per_re = np.mean(np.abs(out["z_bit"] - out["x"]) ** 2, axis=1)
            worst = np.sort(per_re)[::-1][:per_re.size // 100].sum() / per_re.sum()
            print("evm: %s: median RE error %.1f dB, the worst 1%% of REs carry %.0f%% of the "
                  "error" % (label, 10 * np.log10(np.median(per_re)), 100 * worst))
            results.append((label, bit))

    # Check only after every figure is printed
    for label, bit in results:
        t.check(bit <= TARGET_DB, "%s EVM %.2f dB misses %.1f dB" % (label, bit, TARGET_DB))
    t.done()


if __name__ == "__main__":
    main()
