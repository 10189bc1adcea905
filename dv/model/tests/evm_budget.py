#!/usr/bin/env python3
"""EVM budget of the noiseless 4x4 full carrier, one fixed-point stage at a time."""

import sys

import numpy as np

from checks import Checks
from pxo_model.common import RE_FRAC_W, RE_W
from pxo_model.twin import MMSE_STAGES, eq_twin, evm_db, mmse_staged, noise_load
from pxo_model.wavegen import Channel

TARGET_DB = -38.0

# Stages in pipeline order: name, label, roundings applied, counted for the limit
STAGES = (
    ("reb", "REB word", {"reb_chest", "reb_eq"}, True),
    ("reb_chest", "REB word, estimator input only", {"reb_chest"}, False),
    ("reb_eq", "REB word, equalizer input only", {"reb_eq"}, False),
    ("front", "REB as built (FFT and REB word)", {"front_chest", "front_eq"}, False),
    ("rotation", "Derotation (sine table)", {"rotation"}, True),
    ("store", "LS store", {"store"}, True),
    ("coeff", "Wiener coefficients", {"coeff"}, True),
    ("wiener", "Wiener output", {"wiener"}, True),
    ("gram", "Gram and block scaling", {"gram"}, True),
    ("floor", "Pivot floor", {"floor"}, True),
    ("ldl", "LDL rounding", {"ldl"}, True),
    ("solve", "Solve", {"solve"}, True),
    ("weights", "Weights", {"weights"}, True),
    ("eq", "Equalizer output", {"eq"}, True),
)
ALL_STAGES = {"reb_chest", "reb_eq", "rotation", "store", "coeff", "wiener", "gram", "floor", "ldl",
              "solve", "weights", "eq"}

# The chain with every stage applied must come this close to the bit-true model
ALL_AGREE_DB = 1.0


def word_grid(values, exponent):
    """REB values rounded to the 19-bit word of each symbol's exponent: (14, 4, N_sc)."""
    out = np.zeros_like(values)
    limit = (1 << (RE_W - 1)) - 1
    for sym in range(values.shape[0]):
        step = 2.0 ** (int(exponent[sym]) - RE_FRAC_W)
        re = np.clip(np.floor(np.real(values[sym]) / step + 0.5), -limit, limit)
        im = np.clip(np.floor(np.imag(values[sym]) / step + 0.5), -limit, limit)
        out[sym] = (re + 1j * im) * step
    return out


class Chain:
    """The twin of one slot with a chosen set of bit-true roundings."""

    def __init__(self, out, n_fft, backoff, wiener_set):
        from pxo_model.dmrs import occasions

        self.desc = out["slot"].desc
        self.out = out
        self.n_fft = n_fft
        self.n_rb = out["front"].n_rb
        self.backoff = backoff
        self.wiener_set = wiener_set
        re, im, exponent, _, _ = out["front"].reb[0].slot_arrays(self.desc.abs_slot)
        scale = 2.0 ** (exponent.astype(np.float64)[:, None, None] - RE_FRAC_W)
        self.reb = {"twin": out["reb_twin"], "front": (re + 1j * im) * scale,
                    "word": word_grid(out["reb_twin"], exponent)}
        stores = [o.exponent - RE_FRAC_W for o in occasions(self.desc, re, im, exponent)]
        self.exponents = [(e, int(sets.h_exp[0])) for e, sets in zip(stores, out["slot"].channel)]
        eq = out["slot"].eq
        self.sym = eq.sym
        self.sc = eq.sc
        self.offset = eq.sc - 12 * self.desc.rb_start

    def pick(self, stages, where):
        if "front_" + where in stages:
            return self.reb["front"]
        if "reb_" + where in stages:
            return self.reb["word"]
        return self.reb["twin"]

    def run(self, stages):
        """Layer estimates (re_count, layers) with the roundings of ``stages``."""
        from pxo_model.chest import channel_twin
        from pxo_model.eq import hold_group

        desc = self.desc
        layers = desc.layers
        groups = channel_twin(desc, self.pick(stages, "chest"), self.n_fft, self.n_rb,
                              self.backoff, self.wiener_set, stages, self.exponents)
        weights = []
        for (h, nv), (_, h_exp) in zip(groups, self.exponents):
            sigma2 = noise_load(nv, self.out["regs"]["noise_floor"])
            weights.append(mmse_staged(h, h_exp, sigma2, layers, stages))
        group = np.array([hold_group(desc, l) for l in self.sym])
        w = np.stack([weights[g][k] for g, k in zip(group, self.offset)])
        y = self.pick(stages, "eq")[self.sym, :, self.sc]
        z = eq_twin(w, y, np.zeros(self.sym.size))
        if "eq" in stages:
            z = (np.clip(np.floor(np.real(z) * 4096 + 0.5), -32767, 32767)
                 + 1j * np.clip(np.floor(np.imag(z) * 4096 + 0.5), -32767, 32767)) / 4096
        return z


def error_power(z, x):
    return np.mean(np.abs(z - x) ** 2) / np.mean(np.abs(x) ** 2)


def worst_share(z, x):
    """Share of the error power carried by the worst 1% of REs."""
    per_re = np.mean(np.abs(z - x) ** 2, axis=1)
    return np.sort(per_re)[::-1][:per_re.size // 100].sum() / per_re.sum()


def db(power):
    return 10 * np.log10(power) if power > 0 else -np.inf


def added_text(power):
    """Added error in dB, or "none" when the stage leaves the twin's error unchanged or lower."""
    return "%13.2f" % db(power) if power > 0 else "%13s" % "none"


def check_mmse_emulation(t, out, label):
    """Compare the staged MMSE with every stage on against the bit-true weights."""
    from pxo_model.mmse import mmse_sets

    layers = out["slot"].desc.layers
    sets = out["slot"].channel[0]
    h = (sets.h_re + 1j * sets.h_im) * 2.0 ** sets.h_exp[:, None, None]
    nv = sets.nv[0] * 2.0 ** int(sets.nv_exp[0])
    n_m = max(int(sets.nv[0].sum()), 4 * out["regs"]["noise_floor"])
    sigma2 = n_m * 2.0 ** (int(sets.nv_exp[0]) - 2)
    staged = mmse_staged(h, int(sets.h_exp[0]), sigma2, layers, MMSE_STAGES)
    bit = mmse_sets(sets.h_re, sets.h_im, sets.h_exp, sets.nv, sets.nv_exp,
                    out["regs"]["noise_floor"], layers)
    w_bit = (bit["w_re"] + 1j * bit["w_im"])[:, :layers] * 2.0 ** bit["w_exp"][:, None, None]
    ulp = np.abs(w_bit).max(axis=(1, 2)) * 2.0 ** -15
    diff = np.abs(staged - w_bit).max(axis=(1, 2)) / ulp
    exact = np.mean(diff == 0)
    print("budget: %s: staged MMSE against the bit-true weights of group 0: %.1f%% of sets "
          "identical, median %.2f and 99th percentile %.1f output steps apart (nv %s)"
          % (label, 100 * exact, np.median(diff), np.percentile(diff, 99),
             np.array2string(nv, precision=3)))
    t.check(np.median(diff) <= 1.0, "%s: the staged MMSE is more than one output step from the "
            "bit-true weights on half of the sets" % label)


def budget(t, dmrs_type, label):
    from accuracy import BACKOFF, full_band, run_slot

    desc = full_band(273, 4, 3, dmrs_type)
    channel = Channel(delay_spread_ns=300.0, doppler_hz=0.0, snr_db=None)
    print("budget: DMRS %s, FFT 4096, 273 RB, 4 layers of 256QAM, 300 ns, no noise, automatic Wiener set"
          % label)
    out = run_slot(4096, desc, channel, seed=61 + dmrs_type, progress=print)
    x = out["x"]
    chain = Chain(out, 4096, BACKOFF, out["wiener_set"])
    check_mmse_emulation(t, out, label)

    # Twin alone, then one stage at a time
    twin = chain.run(set())
    base = error_power(twin, x)
    print("budget: %s: twin %.2f dB (as measured by model_back_evm %.2f dB)"
          % (label, db(base), evm_db(out["z_twin"], x)))
    t.check(abs(db(base) - evm_db(out["z_twin"], x)) < 0.01,
            "%s: the staged chain without stages is not the twin" % label)
    rows = []
    print("budget: %s: %-34s %9s %13s %10s" % (label, "stage", "EVM (dB)", "added (dB)",
                                               "worst 1%"))
    for name, text, stages, counted in STAGES:
        z = chain.run(stages)
        power = error_power(z, x)
        added = power - base
        rows.append((name, text, db(power), db(added), worst_share(z, x), counted))
        print("budget: %s: %-34s %9.2f %s %9.0f%%" % (label, text, db(power), added_text(added),
                                                     100 * worst_share(z, x)))

    # Every stage together against the bit-true model
    z_all = chain.run(ALL_STAGES)
    all_db = db(error_power(z_all, x))
    bit_db = evm_db(out["z_bit"], x)
    print("budget: %s: %-34s %9.2f %s %9.0f%%" % (label, "every stage above together", all_db,
                                                 added_text(error_power(z_all, x) - base),
                                                 100 * worst_share(z_all, x)))
    print("budget: %s: %-34s %9.2f %s %9.0f%%" % (label, "bit-true model", bit_db,
                                                 added_text(error_power(out["z_bit"], x) - base),
                                                 100 * worst_share(out["z_bit"], x)))
    t.check(abs(all_db - bit_db) <= ALL_AGREE_DB,
            "%s: every stage together gives %.2f dB, the bit-true model %.2f dB" % (label, all_db,
                                                                                   bit_db))
    counted = [r for r in rows if r[5]]
    limit = max(counted, key=lambda r: r[3])
    over = [r[1] for r in counted if r[3] > TARGET_DB]
    print("budget: %s: limiting stage: %s, adding %.2f dB (target %.1f dB for the whole chain)"
          % (label, limit[1], limit[3], TARGET_DB))
    print("budget: %s: stages that alone add more error than the target: %s"
          % (label, ", ".join(over) if over else "none"))
    return limit


def main():
    t = Checks("model_back_evm_budget")
    limits = []
    for dmrs_type, label in ((0, "type 1"), (1, "type 2")):
        limits.append((label, budget(t, dmrs_type, label)))
    for label, limit in limits:
        print("budget: DMRS %s is limited by the %s" % (label, limit[1]))
    t.done()


if __name__ == "__main__":
    sys.exit(main())
