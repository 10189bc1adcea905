#!/usr/bin/env python3
"""EVM of the noiseless 4x4 full carrier at 300 ns over channel draws."""

import argparse
import time

import numpy as np

from checks import Checks
from pxo_model.wavegen import Channel

TARGET_DB = -38.0
DRAWS = 64
BASE_SEED = 5000
TYPES = {"1": 0, "2": 1}


def largest_condition(h):
    """Largest 2-norm condition number of a stack of matrices (..., rows, columns)."""
    return float(np.max(np.linalg.cond(h)))


def true_condition(out, desc):
    """Largest condition number of the generator's channel over the allocation and symbols."""
    response = out["wave"].slots[-1]["H"]
    first = 12 * desc.rb_start
    h = response[:, :desc.layers, :, first:first + 12 * desc.rb_count]
    return largest_condition(np.moveaxis(h, (0, 1), (-2, -1)))


def estimate_condition(out, desc):
    """Largest condition number of the channel sets that pxo_mmse solved, every group."""
    worst = 0.0
    for sets in out["slot"].channel:
        h = (sets.h_re + 1j * sets.h_im)[:, :desc.layers, :]
        worst = max(worst, largest_condition(h))
    return worst


def power_db(error, reference):
    return 10 * np.log10(error / reference)


class Ensemble:
    """Per-draw figures of one DMRS type and the error sums over every draw."""

    def __init__(self):
        self.rows = []
        self.error = {"bit": 0.0, "twin": 0.0, "unflagged": 0.0}
        self.reference = {"bit": 0.0, "twin": 0.0, "unflagged": 0.0}

    def add(self, row, out):
        """Add the error sums of one draw and set its EVMs in ``row`` from the same sums."""
        x = out["x"]
        kept = out["sinr_bit"] != 0
        for name, z, mask in (("bit", out["z_bit"], None), ("twin", out["z_twin"], None),
                              ("unflagged", out["z_bit"], kept)):
            error = np.abs(z - x) ** 2
            reference = np.abs(x) ** 2
            if mask is not None:
                error, reference = error[mask], reference[mask]
            row[name] = power_db(error.sum(), reference.sum())
            self.error[name] += float(error.sum())
            self.reference[name] += float(reference.sum())
        self.rows.append(row)

    def evm(self, name):
        return power_db(self.error[name], self.reference[name])


def run_type(dmrs_type, draws, base):
    from accuracy import full_band, run_slot

    label = "type %d" % (dmrs_type + 1)
    desc = full_band(273, 4, 3, dmrs_type)
    ensemble = Ensemble()
    print("draws: DMRS %s, FFT 4096, 273 RB, 4 layers of 256QAM, HOLD, automatic Wiener set, "
          "300 ns exponential profile, no Doppler, no noise, %d draws, seeds %d to %d"
          % (label, draws, base, base + draws - 1))
    print("draws: %-6s %4s %5s %9s %9s %7s %14s %10s %10s %6s"
          % ("type", "draw", "seed", "bit (dB)", "twin (dB)", "clamps", "unflagged (dB)",
             "cond true", "cond sets", "time"))

    # Measure each draw on its own seed
    for draw in range(draws):
        seed = base + draw
        start = time.time()
        channel = Channel(delay_spread_ns=300.0, doppler_hz=0.0, snr_db=None)
        out = run_slot(4096, desc, channel, seed=seed)
        row = dict(draw=draw, seed=seed, clamps=out["slot"].clamp_count,
                   cond=true_condition(out, desc), cond_sets=estimate_condition(out, desc),
                   wiener_set=out["wiener_set"])
        ensemble.add(row, out)
        print("draws: %-6s %4d %5d %9.2f %9.2f %7d %14.2f %10.1f %10.1f %5.1fs"
              % (label, draw, seed, row["bit"], row["twin"], row["clamps"], row["unflagged"],
                 row["cond"], row["cond_sets"], time.time() - start), flush=True)
    return label, ensemble


def summarize(label, ensemble):
    rows = ensemble.rows
    count = len(rows)
    print("draws: %s summary over %d draws (target %.1f dB or better)" % (label, count, TARGET_DB))
    sets = sorted({r["wiener_set"] for r in rows})
    print("draws: %s: Wiener sets used %s" % (label, ", ".join(str(s) for s in sets)))
    for name, text in (("bit", "bit-true"), ("twin", "twin")):
        values = [r[name] for r in rows]
        worst = max(rows, key=lambda r: r[name])
        best = min(rows, key=lambda r: r[name])
        met = sum(v <= TARGET_DB for v in values)
        print("draws: %s: %-8s ensemble %.2f dB, mean of draws %.2f dB, worst %.2f dB (seed %d), "
              "best %.2f dB (seed %d), %d of %d draws meet %.1f dB"
              % (label, text, ensemble.evm(name), np.mean(values), worst[name], worst["seed"],
                 best[name], best["seed"], met, count, TARGET_DB))
    print("draws: %s: bit-true without the REs and layers that report SINR 0: ensemble %.2f dB, "
          "%d of %d draws meet %.1f dB"
          % (label, ensemble.evm("unflagged"), sum(r["unflagged"] <= TARGET_DB for r in rows),
             count, TARGET_DB))
    clamps = [r["clamps"] for r in rows]
    print("draws: %s: flagged sets per slot %d to %d, mean %.1f"
          % (label, min(clamps), max(clamps), np.mean(clamps)))

    # Find the condition bound below which every draw met
    missed = [r for r in rows if r["bit"] > TARGET_DB]
    if not missed:
        print("draws: %s: every draw met %.1f dB, so no condition bound is needed (largest "
              "true condition number %.1f)" % (label, TARGET_DB, max(r["cond"] for r in rows)))
    else:
        bound = min(r["cond"] for r in missed)
        below = [r for r in rows if r["cond"] < bound]
        if below:
            print("draws: %s: K = %.1f, the %d draws whose worst true condition number lies below "
                  "it met %.1f dB" % (label, bound, len(below), TARGET_DB))
        else:
            print("draws: %s: no K exists, the draw with the best-conditioned channel (%.1f, "
                  "seed %d) missed %.1f dB" % (label, bound, min(missed, key=lambda r: r["cond"])
                                               ["seed"], TARGET_DB))

    # Count the draws without a flagged set
    clean = [r for r in rows if r["clamps"] == 0]
    if clean:
        met = sum(r["bit"] <= TARGET_DB for r in clean)
        print("draws: %s: %d draws had no flagged set, %d of them met %.1f dB, so %s"
              % (label, len(clean), met, TARGET_DB,
                 "every one met" if met == len(clean) else "not every one met"))
    else:
        print("draws: %s: no draw was without a flagged set" % label)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draws", type=int, default=DRAWS, help="channel draws per DMRS type")
    parser.add_argument("--types", nargs="+", choices=sorted(TYPES), default=sorted(TYPES),
                        help="DMRS types to run")
    parser.add_argument("--base", type=int, default=BASE_SEED,
                        help="seed of draw 0, draw i uses base + i")
    args = parser.parse_args()
    t = Checks("model_back_evm_draws")
    start = time.time()

    # Run every type, then print the summaries
    results = [run_type(TYPES[name], args.draws, args.base) for name in args.types]
    for label, ensemble in results:
        summarize(label, ensemble)
    for label, ensemble in results:
        print("draws: %s: ensemble EVM of the bit-true model %.2f dB, target %.1f dB %s"
              % (label, ensemble.evm("bit"), TARGET_DB,
                 "met" if ensemble.evm("bit") <= TARGET_DB else "missed"))
    print("draws: %d slot pairs in %.0f s" % (args.draws * len(results), time.time() - start))

    # Check only after every figure is printed
    for label, ensemble in results:
        t.check(ensemble.evm("bit") <= TARGET_DB, "DMRS %s ensemble EVM %.2f dB misses %.1f dB"
                % (label, ensemble.evm("bit"), TARGET_DB))
    t.done()


if __name__ == "__main__":
    main()
