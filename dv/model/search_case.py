#!/usr/bin/env python3
"""Make a cell-search case directory for a replay on pxo_top."""

import os
import sys

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "tests"))

import argparse  # noqa: E402
import time  # noqa: E402

import numpy as np  # noqa: E402

from pxo_model.search import (MASK32, PERIODS_MS, SearchConfig, delta_vectors,  # noqa: E402
                              search, start_vector)
from search_wave import search_waveform  # noqa: E402

# Carrier of every search case: 512-point FFT, 24 RB, SSB off the carrier centre
N_FFT = 512
FFT_CODE = 0
N_RB = 24
SSB_CENTER = 150
CP = 9 * N_FFT // 128
D = N_FFT // 128

# START is written when this many vectors have been accepted, so n0 is 1,024 whatever the
# latency from the ports to the ingress output
START_ACCEPTED = 800
FIRST_PSS = 2500

# Vectors that the testbench allows from a deadline tick to SEARCH_DONE
DONE_SLACK = 512

SEARCH_REGS = ("SRCH_START", "SRCH_PCI", "SRCH_CFO", "SRCH_CFO_PARTS", "SRCH_T_OFF",
               "SRCH_PSS_AT", "SRCH_SSS_METRIC", "SRCH_PBCH_METRIC", "SRCH_ACQ_AT",
               "SRCH_ACQ_METRIC")
STATES = dict(IDLE=0, ACQUIRE=1, CONFIRM=2, FOUND=3, NOT_FOUND=4, ABORTED=5)

# Case types: cell, search registers and channel
CASES = {
    "any_plus35": dict(pci=501, ssb_index=0, cfo_hz=34_800.0, snr_db=6.0, n_id2=3, bursts=2,
                       backoff=4, frame=(205, 1)),
    "fixed_minus35": dict(pci=17, ssb_index=5, cfo_hz=-34_600.0, snr_db=6.0, n_id2=2, bursts=2,
                          backoff=0, frame=(1000, 0), align=True),
    "cfo_15k": dict(pci=1007, ssb_index=2, cfo_hz=15_000.0, snr_db=3.0, n_id2=3, bursts=3,
                    backoff=4, frame=(7, 1)),
    "false_first": dict(pci=333, ssb_index=1, cfo_hz=-9_000.0, snr_db=6.0, n_id2=3, bursts=2,
                        backoff=0, frame=(0, 0), cell_period=2),
    "no_cell": dict(pci=None, n_id2=3, bursts=2, backoff=0, frame=(0, 0)),
}


def write_hex(path, re, im):
    words = ((im.astype(np.int64) & 0xFFFF) << 16) | (re.astype(np.int64) & 0xFFFF)
    with open(path, "w") as out:
        out.write("# antenna samples, one vector a line, Q in 31:16 and I in 15:0\n")
        for n in range(words.shape[1]):
            out.write("%08x %08x %08x %08x\n" % tuple(int(w) for w in words[:, n]))


def make(name, seed, out):
    spec = CASES[name]
    period_code = 0
    period = 30 * N_FFT * PERIODS_MS[period_code]
    n0 = start_vector(N_FFT, START_ACCEPTED)
    if start_vector(N_FFT, START_ACCEPTED - 200) != n0:
        raise SystemExit("search_case: the start vector depends on the ingress latency")
    bursts = spec["bursts"]

    # Waveform long enough for the search and, where asked, the slot alignment
    if spec["pci"] is None:
        length = n0 + 2 * period + 4 * DONE_SLACK
        rng = np.random.default_rng(seed)
        re = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
        im = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    else:
        first = n0 + FIRST_PSS
        hf_start = first - delta_vectors(N_FFT, spec["ssb_index"])
        length = first + (bursts - 1) * period + 6 * N_FFT * 15
        if spec.get("align"):
            length += period + 3 * 15 * N_FFT
        cell_period = spec.get("cell_period", period_code)
        re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, spec["pci"], spec["ssb_index"],
                                 cell_period, hf_start, length, cfo_hz=spec["cfo_hz"],
                                 snr_db=spec["snr_db"], seed=seed)

    # Bit-true search on the same vectors
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, start_count=START_ACCEPTED,
                       bursts=bursts, period=period_code, n_id2=spec["n_id2"],
                       backoff=spec["backoff"])
    result = search(re, im, cfg, exact=True)
    print("search_case %s: state %s, n0 %d, acquisition %s, confirmed %s"
          % (name, result.state, result.n0, None if result.acq is None else result.acq["pss_at"],
             result.confirmed))
    if result.state not in ("FOUND", "NOT_FOUND"):
        raise SystemExit("search_case: the waveform ends before the search does (%s)"
                         % result.state)
    if spec["pci"] is not None and name != "false_first":
        if result.state != "FOUND" or result.pci != spec["pci"] \
                or result.ssb_index != spec["ssb_index"]:
            raise SystemExit("search_case: the model does not find PCI %d SSB %d (%s, %d, %d)"
                             % (spec["pci"], spec["ssb_index"], result.state, result.pci,
                                result.ssb_index))
        print("search_case %s: PCI %d SSB %d CFO %d Hz (h %d, frac %d), T_OFF %d, true CFO %.0f"
              % (name, result.pci, result.ssb_index, result.cfo_hz, result.cfo_hyp,
                 result.cfo_frac, result.t_off, spec["cfo_hz"]))
    elif result.state != "NOT_FOUND":
        raise SystemExit("search_case: %s expected NOT_FOUND from the model, got %s"
                         % (name, result.state))

    # Bursts seen: the acquisition and every confirmation
    seen = 0 if result.acq is None else len(result.confirmed)

    os.makedirs(out, exist_ok=True)
    write_hex(os.path.join(out, "antenna.hex"), re, im)
    lines = ["# cell search case %s, seed %d" % (name, seed),
             "carrier %d %d %d" % (FFT_CODE, N_RB, SSB_CENTER),
             "timing 0 %d" % spec["backoff"],
             "pace %d" % (3 * 4096 // N_FFT),
             "start_at %d" % START_ACCEPTED,
             "frame %d %d" % spec["frame"],
             "search %d %d %d" % (spec["n_id2"], period_code, bursts),
             "state %d" % STATES[result.state],
             "bursts_seen %d" % seen]
    regs = result.registers()
    if result.state == "FOUND":
        for reg in SEARCH_REGS:
            lines.append("reg %s %08x" % (reg, regs[reg] & MASK32))
        lines.append("done_by %d" % (n0 + (bursts + 1) * period))
    else:
        lines.append("zero_results")
        if result.acq is None:
            deadline = n0 + 2 * period
        else:
            deadline = (result.confirmed[-1] + period + 272 * D)
        lines.append("done_after %d" % deadline)
        lines.append("done_by %d" % (deadline + DONE_SLACK))

    # Slot alignment: restart at a_f as symbol l_p of slot R, then slots R + 1 and R + 2
    if spec.get("align"):
        final_at, symbol = result.grid_loads[-1]
        sfn, half = spec["frame"]
        reference = 20 * sfn + 10 * half + result.ssb_index // 2
        slot_start = final_at + 15 * N_FFT - (symbol * (N_FFT + CP) + N_FFT // 64)
        lines.append("slot_at %d %d" % (slot_start + DONE_SLACK, (reference + 1) % 20480))
        lines.append("slot_at %d %d" % (slot_start + 15 * N_FFT + DONE_SLACK,
                                        (reference + 2) % 20480))
    lines.append("vectors %d" % length)
    with open(os.path.join(out, "search.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("search_case %s: %d vectors, %d expected lines" % (name, length, len(lines)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_type", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    start = time.time()
    make(args.case_type, args.seed, args.out)
    print("search_case: done in %.1f s" % (time.time() - start))


if __name__ == "__main__":
    main()
