#!/usr/bin/env python3
"""DMRS estimates of pxo_trk against a known delay and carrier offset."""

import numpy as np

from checks import Checks
from pxo_model.common import nco_word, sample_rate
from pxo_model.ingress import IngressConfig
from pxo_model.track import Lane, TrackSetup, run_lanes
from pxo_model.trk import TrkModel, TrkRegs, TrkTwin
from pxo_model.wavegen import Channel, WaveConfig, WaveStream
from test_track import N_FFT, N_RB, band

DELAY = 5
OFFSET_HZ = 200.0

# BACKOFF and CHEST: the automatic set choice, and a narrow set held by the register
SETUPS = ((16, 0x8), (30, 0x4))


def main():
    t = Checks("model_track_dmrs")
    fs = sample_rate(N_FFT)
    delay_ns = DELAY * 1e9 / fs
    results = []
    for (backoff, chest_reg), dmrs_type in [(setup, kind) for setup in SETUPS for kind in (0, 1)]:
        def desc_of(abs_slot, dmrs_type=dmrs_type):
            desc = band(abs_slot)
            desc.dmrs_type = dmrs_type
            return desc

        # One tap DELAY samples late, the NCO OFFSET_HZ below the carrier, no loop gains
        channel = Channel(profile=[(delay_ns, 0.0)], doppler_hz=0.0, snr_db=None, cfo_hz=1000.0)
        config = WaveConfig(n_fft=N_FFT, n_rb=N_RB, first_slot=0, slots=[[desc_of(0)]], lead=200,
                            tail=0, channel=channel, seed=41)
        nco = nco_word(channel.cfo_hz - OFFSET_HZ, N_FFT)
        regs = TrkRegs(fll_en=0, dll_en=1)
        models = {"bit": TrkModel(regs, N_FFT, backoff, nco, desc_of, chest_reg),
                  "twin": TrkTwin(regs, N_FFT, backoff, nco, desc_of, chest_reg)}
        setup = TrackSetup(n_fft=N_FFT, n_rb=N_RB, grid_offset=200, backoff=backoff, abs_slot=0,
                           ingress=IngressConfig(0, 0x1000, nco))
        run_lanes(WaveStream(config), [Lane(setup, models["bit"]),
                                       Lane(setup, models["twin"], exact=False)], 4)
        figures = {}
        for name, model in models.items():
            applied = [e["applied"] for e in model.log if e["applied"] is not None]
            scale = 2 ** 16 if name == "bit" else 1
            figures[name] = (np.mean([a["e_t"] / scale for a in applied]),
                             np.mean([a["f"] for a in applied]), len(applied))
        bit_t, bit_f, count = figures["bit"]
        twin_t, twin_f, _ = figures["twin"]
        name = "type %d, BACKOFF %d, CHEST 0x%x" % (dmrs_type + 1, backoff, chest_reg)
        print("dmrs: %s, %d slots, timing error %.3f samples (twin %.3f) for a tap %d samples "
              "after the cyclic prefix, CFO %.1f Hz (twin %.1f) for %.0f Hz"
              % (name, count, bit_t, twin_t, DELAY, bit_f, twin_f, OFFSET_HZ))
        results.append((name, count, bit_t, twin_t, bit_f, twin_f))

    for name, count, bit_t, twin_t, bit_f, twin_f in results:
        t.check(count >= 2, "%s: only %d slots with estimates" % (name, count))
        t.check(abs(bit_f - OFFSET_HZ) < 10.0, "%s: CFO estimate %.1f Hz" % (name, bit_f))
        t.check(abs(bit_f - twin_f) < 5.0, "%s: CFO bit-true and twin differ" % name)
        t.check(abs(bit_t - twin_t) < 0.1, "%s: timing bit-true and twin differ" % name)

    # The page defines e_T as the delay after the end of the cyclic prefix
    for name, count, bit_t, twin_t, bit_f, twin_f in results:
        t.check(abs(bit_t - DELAY) < 0.25, "%s: timing error %.2f samples for a delay of %d"
                % (name, bit_t, DELAY))
    t.done()


if __name__ == "__main__":
    main()
