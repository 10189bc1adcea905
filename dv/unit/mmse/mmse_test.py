#!/usr/bin/env python3
"""MMSE unit test: generate channel sets, run the testbench, check the weights."""

import argparse
import importlib
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import unit_run  # noqa: E402

N = 4
KAPPA_LIMIT = 1024.0
SINR_MAX = 65535 / 16
# A noise load below this share of the largest Gram diagonal rounds to a scaled load of 0
NOISE_ZERO = 2.0 ** -22
# A flagged set may report at most twice the SINR of its written weights, plus this
FLAG_SINR_SLACK = 1 / 8


def log(message):
    print(message, flush=True)


# Stimulus

def quantize(values, amp):
    """Round a complex array to 16-bit pairs."""
    re = np.clip(np.round(values.real * amp), -32768, 32767).astype(int)
    im = np.clip(np.round(values.imag * amp), -32768, 32767).astype(int)
    return re, im


def make_set(rng, kind):
    """One channel set: h[v][a] as (re, im), exponents, noise and a label."""
    h = (rng.standard_normal((N, N)) + 1j * rng.standard_normal((N, N))) / np.sqrt(2)
    amp = 2.0 ** rng.uniform(9, 14)
    snr_db = rng.uniform(0, 30)
    h_exp = int(rng.integers(-24, 8))
    if kind == "identical":
        h[:, 1] = h[:, 0]
        snr_db = 90
    elif kind == "same_antenna":
        h[1, :] = h[0, :]
        snr_db = 90
    elif kind == "same_antenna_weak":
        # Layer 2 close to the sum of layers 0 and 1, which leaves the last pivot of a
        # four-layer set more rounding error than the floor catches
        h[:, 2] = h[:, 0] + h[:, 1] + 0.05 * h[:, 2]
        h[1, :] = h[0, :]
        snr_db = 90
    elif kind == "correlated":
        h[:, 1] = h[:, 0] + 0.2 * h[:, 1]
    elif kind == "diagonal":
        h = np.diag(np.exp(1j * rng.uniform(0, 2 * np.pi, N)) * 10 ** rng.uniform(-1, 0, N))
    elif kind == "orthogonal":
        q, _ = np.linalg.qr(h)
        h = q
    elif kind == "zero":
        h[:] = 0
    elif kind == "extreme":
        h = np.where(rng.random((N, N)) < 0.5, -1, 1) * (1 + 1j)
        amp = 32768
    elif kind == "small":
        amp = 2.0 ** rng.uniform(1, 5)
    elif kind == "low_snr":
        snr_db = rng.uniform(-10, 0)
    elif kind == "high_snr":
        snr_db = rng.uniform(30, 40)
    elif kind == "wide_exp":
        h_exp = int(rng.integers(-100, 60))
    re, im = quantize(h, amp)
    # h[v][a]: layer v, antenna a, so transpose the antenna-by-layer matrix
    hv = [[(int(re[a, v]), int(im[a, v])) for a in range(N)] for v in range(N)]
    signal = max(np.mean(np.abs(re + 1j * im) ** 2), 1.0)
    noise = signal * 10 ** (-snr_db / 10) * 2.0 ** (2 * h_exp)
    nv_exp = int(np.floor(np.log2(noise))) - int(rng.integers(1, 14))
    nv_exp = int(np.clip(nv_exp, -128, 127))
    nv = [int(np.clip(np.round(noise * rng.uniform(0.6, 1.4) / 2.0 ** nv_exp), 0, 65535))
          for _ in range(N)]
    if kind in ("identical", "same_antenna", "same_antenna_weak"):
        nv = [int(x) for x in rng.integers(0, 3, N)]
    return dict(h=hv, h_exp=h_exp, nv=nv, nv_exp=nv_exp, kind=kind)


KINDS = ["random"] * 8 + ["identical", "same_antenna", "same_antenna_weak", "correlated",
                          "diagonal", "orthogonal", "zero", "extreme", "small", "low_snr",
                          "high_snr", "wide_exp"]


def generate(rng, n_slots):
    """Slots of one to four groups, each group a run of subcarrier offsets from 0. Every
    eighth slot ends with a group that a clear or a reset cuts while its sets are in flight."""
    sets = []
    for slot in range(n_slots):
        idx = slot % 4
        layers = int(rng.integers(1, 5))
        noise_floor = int(rng.choice([0, 0, 1, 16, 300]))
        n_groups = int(rng.integers(1, 5))
        for group in range(n_groups):
            size = int(rng.choice([1, 2, 3, 5, 12, 24, 48, 96]))
            kind_group = rng.choice(KINDS)
            for sc in range(size):
                kind = kind_group if rng.random() < 0.7 else rng.choice(KINDS)
                entry = make_set(rng, kind)
                entry.update(idx=idx, group=group, sc=sc, first=int(sc == 0),
                             last=int(sc == size - 1), layers=layers, floor=noise_floor,
                             group_seq=None)
                sets.append(entry)
        if slot % 8 == 7:
            size = int(rng.integers(3, 20))
            for sc in range(size):
                entry = make_set(rng, "random")
                entry.update(idx=idx, group=0, sc=sc, first=int(sc == 0), last=0,
                             layers=layers, floor=noise_floor, group_seq=None)
                sets.append(entry)
            sets[-1]["cut"] = "reset" if slot % 16 == 15 else "clear"
    return sets


def write_cases(path, sets, stall, release_delay):
    with open(path, "w") as f:
        f.write(f"config {stall} {release_delay}\n")
        for s in sets:
            fields = [s["idx"], s["group"], s["sc"], s["first"], s["last"], s["layers"],
                      s["h_exp"], s["nv_exp"], *s["nv"], s["floor"]]
            for v in range(N):
                for a in range(N):
                    fields += list(s["h"][v][a])
            f.write("set " + " ".join(str(x) for x in fields) + "\n")
            if "cut" in s:
                f.write(f"cut {s['cut']}\n")


# Double-precision reference

def reference(s):
    """Exact A, H, beta and SINR of the active layers."""
    L = s["layers"]
    H = np.zeros((N, L), complex)
    for v in range(L):
        for a in range(N):
            H[a, v] = complex(*s["h"][v][a]) * 2.0 ** s["h_exp"]
    sigma2 = max(sum(s["nv"]), 4 * s["floor"]) * 2.0 ** (s["nv_exp"] - 2)
    A = H.conj().T @ H + sigma2 * np.eye(L)
    return A, H, sigma2


# Checks

def check(sets, results, written):
    cut_groups = {s["group_seq"] for s in sets if "cut" in s}
    failures = []
    stats = dict(residual_worst=0.0, sinr_worst=0.0, checked_res=0, checked_sinr=0, clamped=0,
                 deficient={L: 0 for L in range(1, N + 1)},
                 deficient_flagged={L: 0 for L in range(1, N + 1)},
                 flagged_layers=0, flagged_sinr_worst=0.0)
    for n, s in enumerate(sets):
        if s["group_seq"] in cut_groups:
            continue
        key = (s["group_seq"], s["sc"])
        if key not in results:
            failures.append(f"set {n} (group {key[0]} offset {key[1]}) never read back")
            continue
        if key not in written:
            failures.append(f"set {n} (group {key[0]} offset {key[1]}) write not seen")
            continue
        w_exp, w, sinr = results[key]
        clamp, clamp_idx, _ = written[key]
        L = s["layers"]
        label = f"set {n} ({s['kind']}, {L} layers, group {key[0]} offset {key[1]})"
        if clamp:
            stats["clamped"] += 1
            if clamp_idx != s["idx"]:
                failures.append(f"{label}: clamp index {clamp_idx}, expected {s['idx']}")
        # Inactive layers are zero
        if np.any(w[L:] != 0) or any(sinr[L:]):
            failures.append(f"{label}: inactive layer not zero")
        # Output scaling keeps the largest component in the top bit unless the exponent clipped
        mag = max(np.max(np.abs(w.real)), np.max(np.abs(w.imag)))
        if mag != 0 and not (16384 <= mag <= 32767) and -128 < w_exp < 127:
            failures.append(f"{label}: largest weight {mag} not normalized (w_exp {w_exp})")
        A, H, sigma2 = reference(s)
        # Every channel of lower rank than its layer count without noise is flagged
        gram_max = float(np.max(np.real(np.diag(H.conj().T @ H))))
        if np.linalg.matrix_rank(H) < L and sigma2 <= NOISE_ZERO * gram_max:
            stats["deficient"][L] += 1
            stats["deficient_flagged"][L] += int(clamp)
            if not clamp:
                failures.append(f"{label}: rank {np.linalg.matrix_rank(H)} of {L} layers without "
                                f"noise not flagged")
        # A flagged set reports no more SINR than its weights give
        if clamp and -128 < w_exp < 127:
            failures += check_flagged_sinr(label, w[:L] * 2.0 ** w_exp, H, sigma2, sinr, stats)
        if s["kind"] == "zero":
            if mag != 0:
                failures.append(f"{label}: zero channel gave non-zero weights")
            continue
        if clamp or not (-128 < w_exp < 127):
            continue
        kappa = np.linalg.cond(A)
        W_true = np.linalg.solve(A, H.conj().T)
        beta = np.real(np.einsum("va,av->v", W_true, H))
        Wu = w[:L] * 2.0 ** w_exp
        Wb = np.diag(beta) @ Wu
        residual = np.linalg.norm(A @ Wb - H.conj().T) / np.linalg.norm(H.conj().T)
        bound = 2.0 ** -12 * kappa / beta.min()
        stats["checked_res"] += 1
        stats["residual_worst"] = max(stats["residual_worst"], residual / bound)
        if residual > bound:
            failures.append(f"{label}: residual {residual:.3e} above bound {bound:.3e}")
        if np.any(beta >= 1.0):
            # No noise load at all: the SINR is unbounded and must read as the largest code
            for v in range(L):
                if beta[v] >= 1.0 and sinr[v] != 65535:
                    failures.append(f"{label}: SINR of layer {v} without noise is {sinr[v]}")
        elif kappa <= KAPPA_LIMIT:
            true_sinr = beta / (1 - beta)
            for v in range(L):
                tol = 1 / 32 + 2.0 ** -9 * true_sinr[v] + 2.0 ** -18 * kappa * (1 + true_sinr[v]) ** 2
                err = abs(sinr[v] / 16 - min(true_sinr[v], SINR_MAX))
                stats["checked_sinr"] += 1
                stats["sinr_worst"] = max(stats["sinr_worst"], err / tol)
                if err > tol:
                    failures.append(f"{label}: SINR of layer {v} {sinr[v] / 16:.4f}, "
                                    f"double precision {true_sinr[v]:.4f}, tolerance {tol:.4f}")
    return failures, stats


def check_flagged_sinr(label, Wu, H, sigma2, sinr, stats):
    """SINR of each layer of the written weights: own symbol over the other layers and noise."""
    failures = []
    WH = Wu @ H
    for v in range(WH.shape[0]):
        signal = abs(WH[v, v]) ** 2
        other = np.sum(np.abs(WH[v]) ** 2) - signal + sigma2 * np.sum(np.abs(Wu[v]) ** 2)
        measured = signal / other if other > 0 else (np.inf if signal > 0 else 0.0)
        reported = sinr[v] / 16
        stats["flagged_layers"] += 1
        if np.isfinite(measured):
            stats["flagged_sinr_worst"] = max(stats["flagged_sinr_worst"],
                                              reported / (2 * measured + FLAG_SINR_SLACK))
        if reported > 2 * measured + FLAG_SINR_SLACK:
            failures.append(f"{label}: flagged set reports SINR {reported:.3f} on layer {v}, its "
                            f"weights give {measured:.3f}")
    return failures


def bit_exact(sets, results, written):
    """Compare with the bit-true model when the package provides the MMSE solve."""
    model_dir = Path(__file__).resolve().parents[2] / "model"
    sys.path.insert(0, str(model_dir))
    try:
        model = importlib.import_module("pxo_model.mmse")
    except ImportError as error:
        return None, f"model not importable: {error}"
    solve = getattr(model, "mmse_weight_set", None)
    if solve is None:
        return None, "pxo_model.mmse has no mmse_weight_set"
    failures = []
    for n, s in enumerate(sets):
        key = (s["group_seq"], s["sc"])
        if "cut" in s or key not in results or key not in written:
            continue
        expect = solve(s["h"], s["h_exp"], s["nv"], s["nv_exp"], s["floor"], s["layers"])
        w_exp, w, sinr = results[key]
        got = (w_exp, [[(int(w[v, a].real), int(w[v, a].imag)) for a in range(N)] for v in range(N)],
               [int(x) for x in sinr], int(written[key][0]))
        if tuple(expect) != got:
            failures.append(f"set {n}: model {expect}, design {got}")
    return failures, "compared"


def parse(path):
    results = {}
    written = {}
    accepted = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "wset":
                g, sc, w_exp = int(fields[1]), int(fields[2]), int(fields[3])
                vals = [int(x) for x in fields[4:4 + 32]]
                w = np.array(vals[0::2]) + 1j * np.array(vals[1::2])
                sinr = [int(x) for x in fields[36:40]]
                if (g, sc) in results:
                    raise ValueError(f"group {g} offset {sc} reported twice")
                results[(g, sc)] = (w_exp, w.reshape(N, N), sinr)
            elif fields[0] == "written":
                g, sc, clamp, idx, cycle = (int(x) for x in fields[1:6])
                if (g, sc) in written:
                    raise ValueError(f"group {g} offset {sc} written twice")
                written[(g, sc)] = (clamp, idx, cycle)
            elif fields[0] == "accept":
                g, sc, cycle = (int(x) for x in fields[1:4])
                accepted[(g, sc)] = cycle
            else:
                raise ValueError(f"unparsed output line: {line.strip()}")
    return results, written, accepted


def check_timing(sets, written, accepted, stall):
    """Every set takes the same number of cycles from accept to write, and with the input
    always valid the sets of a group are accepted 6 cycles apart."""
    failures = []
    cut_groups = {s["group_seq"] for s in sets if "cut" in s}
    latencies = set()
    for key, cycle in accepted.items():
        if key[0] in cut_groups:
            continue
        if key not in written:
            failures.append(f"group {key[0]} offset {key[1]} accepted but not written")
            continue
        latencies.add(written[key][2] - cycle)
    if len(latencies) != 1:
        failures.append(f"accept-to-write latency varies: {sorted(latencies)}")
    gaps = []
    if stall == 0:
        for key, cycle in accepted.items():
            previous = (key[0], key[1] - 1)
            if key[1] > 0 and previous in accepted:
                gaps.append(cycle - accepted[previous])
        if gaps and max(gaps) != 6:
            failures.append(f"sets of a group accepted up to {max(gaps)} cycles apart, expected 6")
    return failures, sorted(latencies), gaps


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="testbench binary")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--slots", type=int, default=24)
    parser.add_argument("--stall", type=int, default=20)
    parser.add_argument("--release-delay", type=int, default=40)
    parser.add_argument("--name", default="mmse_unit")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    sets = generate(rng, args.slots)
    group_seq = -1
    for s in sets:
        if s["first"]:
            group_seq += 1
        s["group_seq"] = group_seq
    cases = work / "cases.txt"
    out = work / "wsets.txt"
    write_cases(cases, sets, args.stall, args.release_delay)
    log(f"{args.name}: {len(sets)} sets in {group_seq + 1} groups, seed {args.seed}")

    cmd = [args.sim, f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2",
           f"+cases={cases}", f"+out={out}"]
    if not unit_run.run_logged(cmd, out, args.name, log):
        return 1

    results, written, accepted = parse(out)
    log(f"{args.name}: {len(results)} weight sets read back, checking against double precision")
    failures, stats = check(sets, results, written)
    timing_failures, latencies, gaps = check_timing(sets, written, accepted, args.stall)
    failures += timing_failures
    log(f"{args.name}: accept-to-write latency {latencies} cycles"
        + (f", {len(gaps)} in-group accepts at most {max(gaps)} cycles apart" if gaps else ""))
    log(f"{args.name}: residual checked on {stats['checked_res']} sets, worst {stats['residual_worst']:.3f} "
        f"of the bound; SINR checked on {stats['checked_sinr']} layers, worst "
        f"{stats['sinr_worst']:.3f} of the tolerance; {stats['clamped']} sets clamped")
    for L in range(1, N + 1):
        log(f"{args.name}: {L} layers, {stats['deficient_flagged'][L]} of {stats['deficient'][L]} "
            f"rank-deficient sets without noise flagged")
    log(f"{args.name}: SINR of {stats['flagged_layers']} layers of flagged sets checked, worst "
        f"{stats['flagged_sinr_worst']:.3f} of the limit")
    model_failures, model_note = bit_exact(sets, results, written)
    if model_failures is None:
        failures.append(f"bit-exact comparison could not run, {model_note}")
    else:
        log(f"{args.name}: bit-exact comparison with the model, {len(model_failures)} mismatches")
        failures += model_failures
    return unit_run.report(args.name, failures, log)


if __name__ == "__main__":
    sys.exit(main())
