#!/usr/bin/env python3
"""Channel estimation unit test: LS beats in, channel sets and reports against the model."""

import argparse
import subprocess
import sys
from dataclasses import replace
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import pxo_model.chest as chest  # noqa: E402
from pxo_model.case import Descriptor  # noqa: E402
from pxo_model.dmrs import combos, occasions  # noqa: E402
from pxo_model.eq import used_groups  # noqa: E402
from pxo_model.top import chest_line  # noqa: E402

RE_W = 19
N_ANT = 4
FFT_CODES = {512: 0, 1024: 1, 2048: 2, 4096: 3}


def log(message):
    print(message, flush=True)


def rnd(x, s):
    """rnd(x, s) of the architecture page on Python integers."""
    return (int(x) + (1 << (s - 1))) >> s


# Stimulus

def descriptors():
    """Descriptors that cover both DMRS types, double symbols, PRG sizes, INTERP, four
    layers and a last group without PDSCH symbols. The last two put combo 0 in CDM group 1,
    whose store region starts at 1,638 (type 1) or 1,092 (type 2), off a multiple of 16, with
    a count of REs that leaves a partial last row in the correlation walk."""
    return [
        Descriptor(abs_slot=1, rb_start=2, rb_count=12, layers=2, dmrs_type=0, ports=[0, 1, 2, 3],
                   dmrs_sym_mask=(1 << 2) | (1 << 11), prg_size=2, cdm_no_data=2, n_id=11),
        Descriptor(abs_slot=2, rb_start=0, rb_count=10, layers=4, dmrs_type=1, ports=[0, 1, 2, 3],
                   dmrs_sym_mask=(1 << 2) | (1 << 7) | (1 << 11), prg_size=1, cdm_no_data=2,
                   time_mode=1, n_id=12),
        Descriptor(abs_slot=3, rb_start=4, rb_count=8, layers=4, dmrs_type=0, dmrs_double=1,
                   ports=[0, 1, 4, 5], dmrs_sym_mask=(1 << 2) | (1 << 10), prg_size=0,
                   cdm_no_data=2, n_id=13),
        Descriptor(abs_slot=4, rb_start=1, rb_count=6, layers=3, dmrs_type=1, dmrs_double=1,
                   ports=[0, 2, 6, 0], dmrs_sym_mask=(1 << 2) | (1 << 9), prg_size=2,
                   cdm_no_data=3, time_mode=1, n_id=14),
        Descriptor(abs_slot=5, rb_start=0, rb_count=16, layers=1, dmrs_type=0, ports=[2, 0, 0, 0],
                   dmrs_sym_mask=(1 << 2) | (1 << 13), prg_size=0, cdm_no_data=1, n_id=15),
        Descriptor(abs_slot=6, rb_start=3, rb_count=1, layers=2, dmrs_type=1, ports=[0, 1, 0, 0],
                   dmrs_sym_mask=(1 << 3) | (1 << 8), sym_start=1, sym_count=9, prg_size=0,
                   cdm_no_data=1, time_mode=1, n_id=16),
        Descriptor(abs_slot=7, rb_start=5, rb_count=15, layers=1, dmrs_type=0, ports=[2, 0, 0, 0],
                   dmrs_sym_mask=(1 << 2) | (1 << 11), prg_size=2, cdm_no_data=2, n_id=17),
        Descriptor(abs_slot=8, rb_start=2, rb_count=7, layers=2, dmrs_type=1, ports=[3, 4, 0, 0],
                   dmrs_sym_mask=(1 << 2) | (1 << 7) | (1 << 11), prg_size=1, cdm_no_data=3,
                   n_id=18),
    ]


def channel(rng, n_sc, n_fft, spread):
    """Frequency response (n_sc,) of a few paths inside the cyclic prefix."""
    delays = rng.uniform(0, spread, 6)
    gains = (rng.standard_normal(6) + 1j * rng.standard_normal(6)) * np.exp(-delays / spread)
    k = np.arange(n_sc)
    return (gains[None, :] * np.exp(-2j * np.pi * k[:, None] * delays[None, :] / n_fft)).sum(1)


def fill(rng, desc, occasion, n_fft, amplitude, snr_db):
    """The occasion with LS values of two ports per CDM group and TD component plus noise."""
    n_sc = 12 * (desc.rb_start + desc.rb_count)
    ls = np.zeros((occasion.re.size, N_ANT), dtype=complex)
    for g in range(3):
        for t in range(2):
            pick = (occasion.group == g) & (occasion.td == t)
            if not pick.any():
                continue
            j = occasion.re[pick]
            k = chest.group_position(desc.dmrs_type, g, j)
            cover = np.where(j % 2 == 0, 1.0, -1.0)
            for a in range(N_ANT):
                h0 = channel(rng, n_sc, n_fft, n_fft / 40)
                h1 = channel(rng, n_sc, n_fft, n_fft / 40)
                ls[pick, a] = h0[k] + cover * h1[k]
    ls *= amplitude / max(np.abs(ls).max(), 1e-9)
    noise = amplitude * 10 ** (-snr_db / 20) / np.sqrt(2)
    ls += noise * (rng.standard_normal(ls.shape) + 1j * rng.standard_normal(ls.shape))
    limit = (1 << (RE_W - 1)) - 1
    ls_re = np.clip(np.round(ls.real), -limit, limit).astype(np.int64)
    ls_im = np.clip(np.round(ls.imag), -limit, limit).astype(np.int64)
    return replace(occasion, exponent=int(rng.integers(-6, 6)), ls_re=ls_re, ls_im=ls_im)


def occasion_correlation(store, previous):
    """X of the page for combo 0 of two occasions, summed over REs and antennas."""
    x_re = 0
    x_im = 0
    for j in range(store.s_re[0].shape[0]):
        for a in range(N_ANT):
            s_re, s_im = int(store.s_re[0][j, a]), int(store.s_im[0][j, a])
            p_re, p_im = int(previous.s_re[0][j, a]), int(previous.s_im[0][j, a])
            x_re += rnd(s_re * p_re + s_im * p_im, 16)
            x_im += rnd(s_im * p_re - s_re * p_im, 16)
    return x_re, x_im


def meas_line(kind, idx, occ, report, corr=None, wiener_set=0):
    fields = [kind, idx, occ, report["count"], report["exponent"]]
    fields += [int(p) for p in report["power"]]
    fields += [report["corr_re"], report["corr_im"], report["nv_exp"]]
    fields += [int(n) for n in report["nv"]]
    if corr is None:
        fields += [0, 0, 0, 0]
    else:
        fields += [1 if corr[0] is not None else 0, corr[0] or 0, corr[1] or 0, wiener_set]
    return " ".join(str(f) for f in fields)


def build(rng, n_fft, backoff, wiener_set, amplitude, snr_db):
    """Beats, descriptors and the expected lines of one run."""
    fft_code = FFT_CODES[n_fft]
    theta = chest.theta_word(backoff, fft_code, wiener_set)
    beats = []
    words = []
    sets = []
    reports = []
    for idx, desc in enumerate(descriptors()):
        n_sc = 12 * (desc.rb_start + desc.rb_count)
        zeros = np.zeros((14, N_ANT, n_sc), dtype=np.int64)
        filled = [fill(rng, desc, occ, n_fft, amplitude, snr_db)
                  for occ in occasions(desc, zeros, zeros, np.zeros(14, dtype=np.int64))]
        words.append((idx, desc.words()))
        for occ in filled:
            n = occ.re.size
            for b in range(n):
                ls = ["%010x" % (((int(occ.ls_im[b, a]) & 0x7FFFF) << 19)
                                 | (int(occ.ls_re[b, a]) & 0x7FFFF)) for a in range(N_ANT)]
                beats.append("B %d %d %d %d %d %d %d %d %s" % (
                    idx, occ.occ, int(b == 0), int(b == n - 1), occ.group[b], occ.td[b],
                    occ.re[b], occ.exponent, " ".join(ls)))

        # Expected sets and reports from the model on these beats
        saved = chest.occasions
        chest.occasions = lambda *_: filled
        try:
            context = SimpleNamespace(n_fft=n_fft, backoff=backoff, reb_re=None, reb_im=None,
                                      exponent=None, regs={})
            out, _, per_occasion = chest.channel_sets(desc, idx, context, wiener_set,
                                                      measurements=True)
        finally:
            chest.occasions = saved
        for group, group_sets in enumerate(out):
            sets.extend(chest_line(idx, group, group_sets, k)
                        for k in range(group_sets.h_exp.shape[0]))
        order, _ = combos(desc)
        stores = [chest.intake(desc, occ, theta, order) for occ in filled]
        for occ, report in enumerate(per_occasion):
            corr = (None, None) if occ == 0 else occasion_correlation(stores[occ], stores[occ - 1])
            reports.append(("M", meas_line("M", idx, occ, report)))
            reports.append(("T", meas_line("T", idx, occ, report, corr, wiener_set)))
        log("chest_unit: slot %d idx %d, %d occasions, %d of them with channel sets"
            % (desc.abs_slot, idx, len(filled), used_groups(desc)))
    return beats, words, sets, reports


def write_case(path, n_fft, backoff, wiener_set, n_sets, gap, stall, words, beats):
    with open(path, "w") as handle:
        handle.write("C %d %d %d %d %d %d\n" % (FFT_CODES[n_fft], backoff, wiener_set, n_sets,
                                                gap, stall))
        for idx, w in words:
            handle.write("D %d %s\n" % (idx, " ".join("%08x" % x for x in w)))
        for line in beats:
            handle.write(line + "\n")


def compare(label, expected, actual):
    """Failures of one stream of lines, compared in order."""
    failures = []
    for n, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            failures.append("%s line %d\n  expected: %s\n  actual:   %s" % (label, n + 1, want, got))
            if len(failures) >= 5:
                break
    if len(expected) != len(actual):
        failures.append("%s: %d lines expected, %d seen" % (label, len(expected), len(actual)))
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="testbench binary")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="chest_unit")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # Runs: FFT size, back-off, set, LS amplitude, SNR, input gaps and output stalls (%)
    runs = [(1024, 1, 0, 2.0 ** 11, 30.0, 10, 20),
            (4096, 37, 5, 2.0 ** 14, 50.0, 0, 60),
            (512, 5, 2, 2.0 ** 17.9, 10.0, 40, 0),
            (2048, 12, 7, 2.0 ** 8, 200.0, 20, 30)]
    failures = []
    for number, (n_fft, backoff, wiener_set, amplitude, snr_db, gap, stall) in enumerate(runs):
        label = "%s run %d" % (args.name, number)
        log("%s: FFT %d, back-off %d, set %d, LS amplitude 2^%.1f, SNR %.0f dB"
            % (label, n_fft, backoff, wiener_set, np.log2(amplitude), snr_db))
        beats, words, sets, reports = build(rng, n_fft, backoff, wiener_set, amplitude, snr_db)
        case = work / ("case%d.txt" % number)
        out = work / ("out%d.txt" % number)
        write_case(case, n_fft, backoff, wiener_set, len(sets), gap, stall, words, beats)
        cmd = [args.sim, "+verilator+seed+%d" % (args.seed + number), "+verilator+rand+reset+2",
               "+case=%s" % case, "+out=%s" % out]
        log("%s: running the testbench on %d beats" % (label, len(beats)))
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        sim_fail = False
        for line in proc.stdout:
            line = line.rstrip()
            print("  " + line, flush=True)
            if line.startswith("FAIL") or "%Error" in line or "%Fatal" in line:
                sim_fail = True
        rc = proc.wait()
        if rc != 0 or sim_fail or not out.exists():
            failures.append("%s: testbench exit code %d" % (label, rc))
            continue
        lines = [l.rstrip("\n") for l in open(out)]
        got_sets = [l[2:] for l in lines if l.startswith("S ")]
        got_m = [l for l in lines if l.startswith("M ")]
        got_t = [l for l in lines if l.startswith("T ")]
        run_failures = (compare(label + " sets", sets, got_sets)
                        + compare(label + " noise reports",
                                  [l for k, l in reports if k == "M"], got_m)
                        + compare(label + " tracking reports",
                                  [l for k, l in reports if k == "T"], got_t))
        log("%s: %d sets, %d noise and %d tracking reports compared, %d failures"
            % (label, len(got_sets), len(got_m), len(got_t), len(run_failures)))
        failures += run_failures
    if failures:
        for f in failures[:30]:
            log("FAIL %s: %s" % (args.name, f))
        return 1
    log("PASS %s" % args.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
