#!/usr/bin/env python3
"""DMRS LS value unit test against the bit-true model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import unit_run  # noqa: E402
from unit_run import CheckError  # noqa: E402
from pxo_model.case import Descriptor  # noqa: E402
from pxo_model.dmrs import occasions  # noqa: E402
from pxo_model.eq import occ_starts  # noqa: E402

RE_W = 19
RE_MAX = (1 << (RE_W - 1)) - 1
N_SYM = 14
N_ANT = 4
INFLIGHT_DEPTH = 8
SIM_TIMEOUT = 1200

SINGLE_MASKS = [1 << 2, (1 << 2) | (1 << 11), (1 << 2) | (1 << 7) | (1 << 11),
                (1 << 2) | (1 << 5) | (1 << 8) | (1 << 11), 1 << 3]
DOUBLE_MASKS = [0b1100, 0b1100 | (0b11 << 10), 0b11 << 10, 0b1100 | (0b11 << 7)]


def re_word(re_value, im_value):
    mask = (1 << RE_W) - 1
    return (int(re_value) & mask) | ((int(im_value) & mask) << RE_W)


def signed_part(word):
    return word - (1 << RE_W) if word >> (RE_W - 1) & 1 else word


def unpack(word):
    mask = (1 << RE_W) - 1
    return signed_part(word & mask), signed_part((word >> RE_W) & mask)


# Build the cases
def random_desc(rng, number):
    dmrs_type = int(rng.integers(0, 2))
    double = int(rng.integers(0, 2))
    rb_start = int(rng.integers(0, 13))
    rb_count = int(rng.integers(1, 25))
    layers = int(rng.integers(1, 5))
    # Ports with a TD cover need double-symbol DMRS (interface page, descriptor checks)
    port_max = (8 if dmrs_type == 0 else 12) if double else (4 if dmrs_type == 0 else 6)
    ports = [int(p) for p in rng.choice(port_max, 4, replace=False)]
    masks = DOUBLE_MASKS if double else SINGLE_MASKS
    return Descriptor(abs_slot=int(rng.integers(0, 20480)), tag=number, rb_start=rb_start,
                      rb_count=rb_count, sym_start=0, sym_count=14, layers=layers, qam=3,
                      dmrs_type=dmrs_type, dmrs_double=double, cdm_no_data=2 + dmrs_type,
                      n_scid=int(rng.integers(0, 2)),
                      dmrs_sym_mask=masks[int(rng.integers(0, len(masks)))], ports=ports,
                      n_id=int(rng.integers(0, 65536)),
                      ref_rb=int(rng.integers(-rb_start, 60)))


def random_grid(rng, n_sc, level):
    shape = (N_SYM, N_ANT, n_sc)
    if level == "full":
        re_part = rng.integers(-RE_MAX, RE_MAX + 1, shape)
        im_part = rng.integers(-RE_MAX, RE_MAX + 1, shape)
    elif level == "edge":
        re_part = rng.choice([-RE_MAX, -RE_MAX + 1, RE_MAX - 1, RE_MAX], shape)
        im_part = rng.choice([-RE_MAX, -RE_MAX + 1, RE_MAX - 1, RE_MAX], shape)
    else:
        scale = 2.0 ** 14 if level == "typical" else 300.0
        re_part = np.clip(np.round(rng.normal(0, scale, shape)), -RE_MAX, RE_MAX)
        im_part = np.clip(np.round(rng.normal(0, scale, shape)), -RE_MAX, RE_MAX)
    return re_part.astype(np.int64), im_part.astype(np.int64)


def random_exponents(rng, double):
    exponent = rng.integers(-20, 21, N_SYM)
    if double and rng.integers(0, 3) == 0:
        # Exponent steps beyond the cap of the alignment shift
        exponent[1::2] = exponent[0::2] - rng.choice([21, 25, -22])
    return exponent.astype(np.int64)


def build(rng, count):
    cases = []
    levels = ["typical", "full", "small", "edge"]
    for number in range(count):
        desc = random_desc(rng, number)
        n_sc = 12 * (desc.rb_start + desc.rb_count)
        reb_re, reb_im = random_grid(rng, n_sc, levels[number % len(levels)])
        exponent = random_exponents(rng, desc.dmrs_double)
        starts = occ_starts(desc)
        symbols = sorted({s + d for s in starts for d in range(1 + desc.dmrs_double)})
        expected = occasions(desc, reb_re, reb_im, exponent)
        cases.append(dict(desc=desc, n_sc=n_sc, re=reb_re, im=reb_im, exponent=exponent,
                          symbols=symbols, expected=expected,
                          clear_after=(number % 9 == 4), level=levels[number % len(levels)]))
    return cases


def write_stimulus(path, cases):
    with open(path, "w", encoding="ascii") as handle:
        for case in cases:
            words = case["desc"].words()
            handle.write(f"case {len(case['symbols'])} {case['n_sc']}\n")
            handle.write(" ".join(f"{w & 0xFFFFFFFF:08x}" for w in words) + "\n")
            for sym in case["symbols"]:
                handle.write(f"sym {sym} {int(case['exponent'][sym])}\n")
                for k in range(case["n_sc"]):
                    handle.write(" ".join(
                        f"{re_word(case['re'][sym, a, k], case['im'][sym, a, k]):010x}"
                        for a in range(N_ANT)) + "\n")
            handle.write("run\n")
            if case["clear_after"]:
                handle.write("clear\n")


def read_output(path):
    runs = []
    ended = False
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "case":
                runs.append(dict(entry=int(fields[2]), beats=[], releases=[]))
            elif fields[0] == "beat":
                if not runs:
                    raise CheckError("beat before the first case")
                values = [int(f) for f in fields[1:9]]
                ls = [unpack(int(f, 16)) for f in fields[9:13]]
                runs[-1]["beats"].append(values + [ls])
            elif fields[0] == "release":
                if not runs:
                    raise CheckError("release before the first case")
                runs[-1]["releases"].append(int(fields[1]))
                runs[-1].setdefault("release_entries", []).append(int(fields[2]))
            elif fields[0] == "watchdog":
                raise CheckError("testbench watchdog")
            elif fields[0] == "end":
                ended = True
            else:
                raise CheckError(f"unparsed output line: {line.strip()}")
    if not ended:
        raise CheckError("output ends without the end marker")
    return runs


# Compare one case with the model
def check_case(case, run):
    desc = case["desc"]
    expected = []
    for occ in case["expected"]:
        count = occ.group.size
        for n in range(count):
            ls = [(int(occ.ls_re[n, a]), int(occ.ls_im[n, a])) for a in range(N_ANT)]
            expected.append([run["entry"], occ.occ, int(n == 0), int(n == count - 1),
                             int(occ.group[n]), int(occ.td[n]), int(occ.re[n]), occ.exponent,
                             ls])
    got = run["beats"]
    if len(got) != len(expected):
        raise CheckError(f"{len(got)} beats, model {len(expected)}")
    for number, (design, model) in enumerate(zip(got, expected)):
        if design != model:
            raise CheckError(f"beat {number}: design {design}, model {model}")
    parity = 14 * (desc.abs_slot % 2)
    expect_releases = [parity + s for s in case["symbols"]]
    if run["releases"] != expect_releases:
        raise CheckError(f"releases {run['releases']}, expected {expect_releases}")
    entries = run.get("release_entries", [])
    if any(entry != run["entry"] for entry in entries):
        raise CheckError(f"releases name entries {entries}, expected {run['entry']}")
    saturated = sum(int(np.sum(np.abs(o.ls_re) == RE_MAX) + np.sum(np.abs(o.ls_im) == RE_MAX))
                    for o in case["expected"])
    return len(got), saturated


def run(args):
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.work, exist_ok=True)
    stim_path = os.path.join(args.work, "stimulus.txt")
    out_path = os.path.join(args.work, "dmrs_chest.txt")

    cases = build(rng, args.cases)
    print(f"dmrs ls test: {len(cases)} cases, seed {args.seed}", flush=True)
    write_stimulus(stim_path, cases)
    print(f"dmrs ls test: stimulus written to {stim_path}", flush=True)

    command = [args.sim, f"+stim={stim_path}", f"+out={out_path}"] + args.plusargs
    print("dmrs ls test: running " + " ".join(command), flush=True)
    unit_run.run_checked(command, SIM_TIMEOUT)

    runs = read_output(out_path)
    if len(runs) != len(cases):
        raise CheckError(f"{len(runs)} cases ran, {len(cases)} sent")
    failures = 0
    for number, (case, result) in enumerate(zip(cases, runs)):
        desc = case["desc"]
        label = (f"case {number}: type {desc.dmrs_type + 1}, "
                 f"{'double' if desc.dmrs_double else 'single'}, {desc.layers} layers, "
                 f"{desc.rb_count} RB, {case['level']} values")
        try:
            beats, saturated = check_case(case, result)
        except CheckError as error:
            print(f"FAIL {label}: {error}")
            failures += 1
            continue
        print(f"ok   {label}: {beats} beats, {saturated} saturated components", flush=True)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="Verilator binary of the testbench")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("--seed", type=int, default=1, help="stimulus seed")
    parser.add_argument("--cases", type=int, default=40, help="number of descriptors")
    parser.add_argument("--name", default=os.environ.get("PXO_TEST", "dmrs_ls_unit"))
    parser.add_argument("plusargs", nargs="*", help="extra simulator arguments")
    args = parser.parse_args()
    return unit_run.finish(args.name, run, args, "cases failed")


if __name__ == "__main__":
    sys.exit(main())
