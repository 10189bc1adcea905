#!/usr/bin/env python3
"""Equalizer join and W y unit test: random and extreme resource elements against the model."""

import argparse
import importlib
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import unit_run  # noqa: E402

N_ANT = 4
N_LAYER = 4
RE_W = 19
W_W = 16
# Join (pop, item) and mac stages of the pipeline table of the unit page
POP_TO_ITEM = 2 + 6


def log(message):
    print(message, flush=True)


# Stimulus

def full_scale(bits):
    return (1 << (bits - 1)) - 1


def exponents_for(rng, big_e, wide):
    """A symbol exponent and a weight exponent whose sum with the page's offset is big_e."""
    offset = 9
    total = big_e - offset
    limit = 127 if wide else 40
    low = max(-128, total - 127, -limit)
    high = min(127, total + 128, limit)
    e_y = int(rng.integers(low, high + 1))
    return e_y, total - e_y


def make_re(rng, kind, wide):
    ymax = full_scale(RE_W)
    wmax = full_scale(W_W)
    y = np.zeros((N_ANT, 2), dtype=np.int64)
    w = np.zeros((N_LAYER, N_ANT, 2), dtype=np.int64)
    if kind == "random":
        y[:] = rng.integers(-ymax - 1, ymax + 1, y.shape)
        w[:] = rng.integers(-wmax - 1, wmax + 1, w.shape)
        big_e = int(rng.integers(-45, 19))
    elif kind == "gauss":
        rms_y = 2.0 ** rng.uniform(8, 16)
        rms_w = 2.0 ** rng.uniform(8, 14)
        y[:] = np.clip(np.round(rng.standard_normal(y.shape) * rms_y), -ymax - 1, ymax)
        w[:] = np.clip(np.round(rng.standard_normal(w.shape) * rms_w), -wmax - 1, wmax)
        big_e = int(np.round(12 - np.log2(4 * rms_y * rms_w))) + int(rng.integers(-2, 3))
    elif kind == "extreme":
        # Largest sums: every real product at +2^33 and every imaginary one at -2^33
        sign = int(rng.choice([-1, 1]))
        y[:, 0] = -(ymax + 1)
        y[:, 1] = ymax
        w[:, :, 0] = -(wmax + 1)
        w[:, :, 1] = wmax + 1 if sign > 0 else -(wmax + 1)
        w[:, :, 1] = np.clip(w[:, :, 1], -wmax - 1, wmax)
        big_e = int(rng.choice([-38, -37, -36, -35, -30, -22, -21, 0]))
    elif kind == "small":
        y[:] = rng.integers(-8, 9, y.shape)
        w[:] = rng.integers(-8, 9, w.shape)
        big_e = int(rng.integers(0, 17))
    elif kind == "tie":
        # One product per sum, so acc 2^E lands on a half
        y[0, 0] = int(rng.choice([-1, 1])) * int(rng.integers(1, 9))
        w[:, 0, 0] = rng.integers(-wmax - 1, wmax + 1, N_LAYER) | 1
        w[:, 0, 1] = rng.integers(-wmax - 1, wmax + 1, N_LAYER) | 1
        big_e = -int(rng.integers(1, 4))
    elif kind == "low_bits":
        # Only the three fraction bits of the 19-bit word
        y[:] = rng.integers(-7, 8, y.shape)
        w[:] = rng.integers(-wmax - 1, wmax + 1, w.shape)
        big_e = int(rng.integers(-8, 1))
    else:
        raise ValueError(kind)
    e_y, w_exp = exponents_for(rng, big_e, wide)
    if wide and kind == "random":
        e_y = int(rng.integers(-128, 128))
        w_exp = int(rng.integers(-128, 128))
    return dict(kind=kind, e_y=e_y, w_exp=w_exp, y=y, w=w, end=False)


KINDS = ["random"] * 6 + ["gauss"] * 6 + ["extreme", "small", "tie", "low_bits"]


def generate(rng, count, wide):
    cases = []
    for _ in range(count):
        if rng.random() < 0.03:
            cases.append(dict(kind="end", e_y=0, w_exp=0, y=np.zeros((N_ANT, 2), np.int64),
                              w=np.zeros((N_LAYER, N_ANT, 2), np.int64), end=True))
        else:
            cases.append(make_re(rng, str(rng.choice(KINDS)), wide))
    return cases


def write_cases(path, cases, gap_percent):
    with open(path, "w") as f:
        f.write(f"config {gap_percent}\n")
        for c in cases:
            fields = [c["e_y"], c["w_exp"], *c["y"].reshape(-1), *c["w"].reshape(-1)]
            f.write(("end " if c["end"] else "re ") + " ".join(str(int(x)) for x in fields) + "\n")


# Expected values

def model_z(cases):
    """z of every layer of every data RE from the bit-true model."""
    model_dir = Path(__file__).resolve().parents[2] / "model"
    sys.path.insert(0, str(model_dir))
    try:
        model = importlib.import_module("pxo_model.eq")
    except ImportError as error:
        return None, f"model not importable: {error}"
    estimate = getattr(model, "layer_estimates", None)
    if estimate is None:
        return None, "pxo_model.eq has no layer_estimates"
    data = [c for c in cases if not c["end"]]
    w = np.array([c["w"] for c in data], dtype=np.int64)
    y = np.array([c["y"] for c in data], dtype=np.int64)
    z_re, z_im = estimate(w[..., 0], w[..., 1], np.array([c["w_exp"] for c in data]),
                          y[..., 0], y[..., 1], np.array([c["e_y"] for c in data]))
    return (np.asarray(z_re), np.asarray(z_im)), "compared"


def page_z(c):
    """The formula of the unit page in exact integers, to tell a model fault from a design one."""
    big_e = c["w_exp"] + c["e_y"] + 9
    limit = full_scale(16)
    out = []
    for v in range(N_LAYER):
        acc_re = sum(int(c["w"][v, a, 0]) * int(c["y"][a, 0]) - int(c["w"][v, a, 1]) * int(c["y"][a, 1])
                     for a in range(N_ANT))
        acc_im = sum(int(c["w"][v, a, 0]) * int(c["y"][a, 1]) + int(c["w"][v, a, 1]) * int(c["y"][a, 0])
                     for a in range(N_ANT))
        pair = []
        for acc in (acc_re, acc_im):
            if big_e >= 0:
                value = acc << big_e
            else:
                value = (acc + (1 << (-big_e - 1))) >> -big_e
            pair.append(max(-limit, min(limit, value)))
        out.append(tuple(pair))
    return out


# Output

def parse(path):
    pops = []
    items = []
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "pop":
                pops.append(int(fields[1]))
            elif fields[0] == "item":
                cycle, tag, end, hi, z0r, z0i, z1r, z1i = (int(x) for x in fields[1:])
                items.append(dict(cycle=cycle, tag=tag, end=end, hi=hi,
                                  z=[(z0r, z0i), (z1r, z1i)]))
            else:
                raise ValueError(f"unknown output line: {line.strip()}")
    return pops, items


def check(cases, pops, items, expect):
    failures = []
    page_failures = 0
    per_kind = {}
    if len(pops) != len(cases):
        failures.append(f"{len(pops)} token pops for {len(cases)} cases")
    want = sum(1 if c["end"] else 2 for c in cases)
    if len(items) != want:
        failures.append(f"{len(items)} items for {want} expected")
    position = 0
    data_index = 0
    for n, c in enumerate(cases):
        halves = [0] if c["end"] else [0, 1]
        for hi in halves:
            if position >= len(items):
                return failures, page_failures, per_kind
            item = items[position]
            position += 1
            label = f"case {n} ({c['kind']}) half {hi}"
            if item["tag"] != n % 256 or item["end"] != int(c["end"]) or item["hi"] != hi:
                failures.append(f"{label}: item tag {item['tag']} end {item['end']} hi "
                                f"{item['hi']} out of order")
                continue
            if n < len(pops) and item["cycle"] - pops[n] != POP_TO_ITEM + hi:
                failures.append(f"{label}: {item['cycle'] - pops[n]} cycles from pop, expected "
                                f"{POP_TO_ITEM + hi}")
            if c["end"]:
                continue
            page = page_z(c)
            for l in range(2):
                v = 2 * hi + l
                got = item["z"][l]
                model = (int(expect[0][data_index, v]), int(expect[1][data_index, v]))
                if got != page[v]:
                    page_failures += 1
                if got != model:
                    per_kind[c["kind"]] = per_kind.get(c["kind"], 0) + 1
                    big_e = c["w_exp"] + c["e_y"] + 9
                    per_kind["E min"] = min(per_kind.get("E min", big_e), big_e)
                    per_kind["E max"] = max(per_kind.get("E max", big_e), big_e)
                    failures.append(f"{label} layer {v}: design z {got}, model {model}, page "
                                    f"formula {page[v]}, E {c['w_exp'] + c['e_y'] + 9}")
        if not c["end"]:
            data_index += 1
    return failures, page_failures, per_kind


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="testbench binary")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--gaps", type=int, default=30, help="percent of idle driver cycles")
    parser.add_argument("--wide", action="store_true", help="exponents over their whole range")
    parser.add_argument("--name", default="eq_mac_unit")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    cases = generate(rng, args.count, args.wide)
    cases_path = work / "cases.txt"
    out_path = work / "items.txt"
    write_cases(cases_path, cases, args.gaps)
    kinds = {}
    for c in cases:
        kinds[c["kind"]] = kinds.get(c["kind"], 0) + 1
    log(f"{args.name}: {len(cases)} cases, seed {args.seed}, "
        + ", ".join(f"{k} {v}" for k, v in sorted(kinds.items())))

    cmd = [args.sim, f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2",
           f"+cases={cases_path}", f"+out={out_path}"]
    if not unit_run.run_logged(cmd, out_path, args.name, log):
        return 1

    pops, items = parse(out_path)
    log(f"{args.name}: {len(pops)} pops and {len(items)} items read back")
    expect, note = model_z(cases)
    if expect is None:
        log(f"FAIL {args.name}: bit-exact comparison could not run, {note}")
        return 1
    failures, page_failures, per_kind = check(cases, pops, items, expect)
    log(f"{args.name}: {page_failures} layer values differ from the page formula")
    if failures:
        log(f"{args.name}: mismatches by kind and their range of E: "
            + ", ".join(f"{k} {v}" for k, v in sorted(per_kind.items())))
    return unit_run.report(args.name, failures, log)


if __name__ == "__main__":
    sys.exit(main())
