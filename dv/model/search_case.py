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

from pxo_model.search import (MASK32, PERIODS_MS, RESTARTS_RESET, SearchConfig,  # noqa: E402
                              delta_vectors, search, start_vector)
from pxo_model.slots import dispatch_status, half_states  # noqa: E402
from search_rate import TRAFFIC  # noqa: E402
from search_wave import return_waveform, search_waveform  # noqa: E402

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

PACE = 3 * 4096 // N_FFT

# ABS_SLOT is read this many vectors after a slot start, and the soft reset comes this many
# vectors after the acquisition tick, far from any event of the search
SLOT_READ_DELAY = 256
ABORT_DELAY = 1000

# SRCH_FRAME written while FOUND: first a long step (700, 0), then the same write refused with a
# slot in flight, then accepted as a short step forward (701, 0). NCO_FREQ is written before.
FRAME_FIRST = 700
FRAME_SECOND = 701
NCO_AFTER = 0x0001_1111

# Case types: cell, search registers and channel
CASES = {
    "any_plus35": dict(pci=501, ssb_index=0, cfo_hz=34_800.0, snr_db=6.0, n_id2=3, bursts=2,
                       backoff=4, frame=(205, 1)),
    "fixed_minus35": dict(pci=17, ssb_index=5, cfo_hz=-34_600.0, snr_db=6.0, n_id2=2, bursts=2,
                          backoff=0, frame=(1000, 0)),
    "cfo_15k": dict(pci=1007, ssb_index=2, cfo_hz=15_000.0, snr_db=3.0, n_id2=3, bursts=3,
                    backoff=4, frame=(7, 1)),
    # The first burst is accepted and the next two are left out, so round 0 fails, the cell is
    # excluded from round 1, whose window is empty, and round 2 finds it
    "false_first": dict(pci=333, ssb_index=1, cfo_hz=-9_000.0, snr_db=6.0, n_id2=3, bursts=2,
                        backoff=0, frame=(0, 0), omit=[1, 2], periods=8),
    "skip_middle": dict(pci=250, ssb_index=7, cfo_hz=21_300.0, snr_db=6.0, n_id2=3, bursts=3,
                        backoff=4, frame=(512, 0), omit=[2]),
    "no_cell": dict(pci=None, n_id2=3, bursts=2, backoff=0, frame=(0, 0)),

    # The only SSB of the first acquisition window is left out, so round 0 closes an empty
    # window and returns with the list unchanged, and round 1 finds the cell
    "empty_first": dict(pci=812, ssb_index=2, cfo_hz=-27_500.0, snr_db=6.0, n_id2=3, bursts=2,
                        backoff=4, frame=(64, 1), omit=[0], whole_search=True),
    "half_plus12k": dict(pci=733, ssb_index=6, cfo_hz=12_700.0, snr_db=6.0, n_id2=3, bursts=2,
                         backoff=4, frame=(300, 0), half=1),
    "backoff_half": dict(pci=614, ssb_index=3, cfo_hz=-18_400.0, snr_db=6.0, n_id2=3, bursts=2,
                         backoff=CP // 2, frame=(88, 0)),
    "frame_found": dict(pci=501, ssb_index=0, cfo_hz=34_800.0, snr_db=6.0, n_id2=3, bursts=2,
                        backoff=4, frame=(205, 1), slots_after=9),

    # A lone SSB of PCI 100, 6 dB stronger, is accepted and its next bursts missed, so the
    # search returns to acquisition and finds PCI 203, whose PSS lies 4,500 vectors later in
    # every period
    "return_found": dict(pci=203, ssb_index=3, cfo_hz=8_000.0, snr_db=6.0, n_id2=3, bursts=2,
                         backoff=4, frame=(40, 0), lone=100, lone_offset=4500),

    # One layer of PDSCH on every other RE and a terminal's own uplink in DDDSU, with and
    # without a cell
    "traffic_cell": dict(pci=390, ssb_index=4, cfo_hz=-21_000.0, snr_db=6.0, n_id2=3, bursts=2,
                         backoff=4, frame=(9, 0), traffic=True, restarts=1),
    "traffic_no_cell": dict(pci=None, n_id2=3, bursts=2, backoff=4, frame=(0, 0), traffic=True,
                            restarts=1),
}


def write_hex(path, re, im):
    words = ((im.astype(np.int64) & 0xFFFF) << 16) | (re.astype(np.int64) & 0xFFFF)
    with open(path, "w") as out:
        out.write("# antenna samples, one vector a line, Q in 31:16 and I in 15:0\n")
        for n in range(words.shape[1]):
            out.write("%08x %08x %08x %08x\n" % tuple(int(w) for w in words[:, n]))


def frame_value(sfn):
    return sfn & 0x3FF


def frame_steps(result, starts, length):
    """Writes and reads after the search, in vector order, with the outcomes of the pages."""
    if starts[7] + 15 * N_FFT > length:
        raise SystemExit("search_case: the waveform ends before the slots after the writes")
    first = frame_value(FRAME_FIRST)
    second = frame_value(FRAME_SECOND)
    aligned = result.slot_number(starts[0])

    # Numbers the slot starts take: the first write lands in slot 0, the accepted second in slot 4
    numbers = [aligned] + [result.slot_number(s, first) for s in starts[1:5]] \
        + [result.slot_number(s, second) for s in starts[5:7]]
    renumbered = [False, True, False, False, False, True, False]
    halves = half_states(list(zip(numbers, renumbered)))
    status = {number: dispatch_status(stale, number) for number, stale in halves}
    for number, stale in halves:
        print("search_case: slot %d starts with its ring half %s" % (number,
              "stale" if stale else "clean" if stale is False else "unknown"))
    # LATE records expected once each slot has started, counting the slots that get a descriptor
    late = [0] * 7
    for k in range(1, 7):
        late[k] = late[k - 1] + int(k != 4 and status[numbers[k]] == "LATE")

    steps = [
        # NCO_FREQ after the search: taken, the search's word stays in force
        (starts[0] + 512, "nco_write %d %08x" % (starts[0] + 512, NCO_AFTER)),
        # Long step with nothing in flight, then descriptors for the next three slots
        (starts[0] + 1024, "frame_write %d %08x 0 %08x" % (starts[0] + 1024, first, first)),
        (starts[0] + 1536, "push %d %d %s" % (starts[0] + 1536, numbers[1], status[numbers[1]])),
        (starts[0] + 1537, "push %d %d %s" % (starts[0] + 1537, numbers[2], status[numbers[2]])),
        (starts[0] + 1538, "push %d %d %s" % (starts[0] + 1538, numbers[3], status[numbers[3]])),
        # Refused while the descriptor of slot 3 is in flight, numbering unchanged after it
        (starts[3] + 1024, "frame_write %d %08x 1 %08x" % (starts[3] + 1024, second, first)),
        # Short step forward over clean halves once that slot has completed, then two more
        # descriptors under the new numbering
        (starts[4] + 3840, "frame_write %d %08x 0 %08x" % (starts[4] + 3840, second, second)),
        (starts[4] + 4096, "slot_read %d %d %d" % (starts[4] + 4096, numbers[4], late[4])),
        (starts[4] + 4352, "push %d %d %s" % (starts[4] + 4352, numbers[5], status[numbers[5]])),
        (starts[4] + 4353, "push %d %d %s" % (starts[4] + 4353, numbers[6], status[numbers[6]])),
    ]
    for k in range(1, 7):
        at = starts[k] + SLOT_READ_DELAY
        steps.append((at, "slot_read %d %d %d" % (at, numbers[k], late[k])))
    steps.sort(key=lambda step: step[0])
    return [line for _, line in steps] + ["trk_nco %08x" % result.nco_loads[-1][1]]


def make(name, seed, out):
    spec = CASES[name]
    period_code = 0
    period = 30 * N_FFT * PERIODS_MS[period_code]
    n0 = start_vector(N_FFT, START_ACCEPTED)
    if start_vector(N_FFT, START_ACCEPTED - 200) != n0:
        raise SystemExit("search_case: the start vector depends on the ingress latency")
    bursts = spec["bursts"]
    restarts = spec.get("restarts", RESTARTS_RESET)
    longest = (restarts + 1) * (bursts + 3) + 1

    # Waveform long enough for the search and the slots after its alignment
    if spec["pci"] is None and spec.get("traffic"):
        length = n0 + longest * period + 2048
        re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, 0, 0, period_code, 0, length,
                                 snr_db=6.0, seed=seed, omit=range(length // period + 2),
                                 traffic=TRAFFIC)
    elif spec["pci"] is None:
        length = n0 + (restarts + 1) * (period + 2048) + 2048
        rng = np.random.default_rng(seed)
        re = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
        im = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    else:
        first = n0 + FIRST_PSS
        hf_start = first - delta_vectors(N_FFT, spec["ssb_index"])
        length = first + (bursts + 1) * period + spec.get("slots_after", 4) * 15 * N_FFT
        if "omit" in spec:
            length = first + spec.get("periods", 6 if spec.get("whole_search") else 5) * period
        if "lone" in spec:
            length = first + 5 * period + 4 * 15 * N_FFT
        if spec.get("traffic"):
            length = n0 + longest * period + 2048
        # Bursts to leave out, counted from the first whose slot starts at vector 0 or later
        whole = 0 if first - delta_vectors(N_FFT, spec["ssb_index"] % 2) >= 0 else 1
        omit = [b - whole for b in spec.get("omit", [])]
        if "lone" in spec:
            re, im = return_waveform(N_FFT, N_RB, SSB_CENTER, period_code, first, spec["lone"],
                                     spec["pci"], spec["ssb_index"], spec["lone_offset"], length,
                                     cfo_hz=spec["cfo_hz"], snr_db=spec["snr_db"], seed=seed)
        else:
            re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, spec["pci"], spec["ssb_index"],
                                     period_code, hf_start, length, cfo_hz=spec["cfo_hz"],
                                     snr_db=spec["snr_db"], seed=seed, omit=omit,
                                     half=bool(spec.get("half", 0)),
                                     traffic=TRAFFIC if spec.get("traffic") else None)

    # Bit-true search on the same vectors
    frame = spec["frame"][0] | spec["frame"][1] << 16
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, start_count=START_ACCEPTED,
                       bursts=bursts, period=period_code, n_id2=spec["n_id2"],
                       backoff=spec["backoff"], srch_frame=frame, ssb_half=spec.get("half", 0),
                       restarts=restarts)
    result = search(re, im, cfg, exact=True)
    print("search_case %s: rounds %s, restarts %d, exclusion list %s, pxo_pss starts %s"
          % (name, result.rounds, result.restarts, result.exclusions, result.pss_starts))
    if result.ambiguous:
        raise SystemExit("search_case: the model cannot place a restart: %s"
                         % "; ".join(result.ambiguous))
    print("search_case %s: state %s (%s), n0 %d, acquisition %s, confirmed %s, SEARCH_DONE in %s"
          % (name, result.state, result.reason, result.n0,
             None if result.acq is None else result.acq["pss_at"], result.confirmed,
             result.irq_window))
    if result.state not in ("FOUND", "NOT_FOUND"):
        raise SystemExit("search_case: the model ends the search %s (%s)"
                         % (result.state, result.reason))
    if spec["pci"] is not None:
        if result.state != "FOUND" or result.pci != spec["pci"] \
                or result.ssb_index != spec["ssb_index"]:
            raise SystemExit("search_case: the model does not find PCI %d SSB %d (%s, %d, %d)"
                             % (spec["pci"], spec["ssb_index"], result.state, result.pci,
                                result.ssb_index))
        if result.registers()["SRCH_SSS_METRIC"] == 0:
            raise SystemExit("search_case: SRCH_SSS_METRIC of the found cell reads zero")
        if spec.get("whole_search") and (result.restarts != 1 or result.exclusions
                                         or result.rounds[0]["acq_at"] is not None):
            raise SystemExit("search_case: %s does not return from an empty first window "
                             "(rounds %s)" % (name, result.rounds))
        if name == "false_first" and (result.restarts != 2 or len(result.exclusions) != 1
                                      or result.rounds[1]["acq_at"] is not None):
            raise SystemExit("search_case: %s does not find the cell after its excluded "
                             "round (rounds %s)" % (name, result.rounds))
        print("search_case %s: PCI %d SSB %d CFO %d Hz (h %d, frac %d), T_OFF %d, true CFO %.0f"
              % (name, result.pci, result.ssb_index, result.cfo_hz, result.cfo_hyp,
                 result.cfo_frac, result.t_off, spec["cfo_hz"]))
    elif result.state != "NOT_FOUND":
        raise SystemExit("search_case: %s expected NOT_FOUND from the model, got %s"
                         % (name, result.state))

    lines = ["# cell search case %s, seed %d" % (name, seed),
             "carrier %d %d %d" % (FFT_CODE, N_RB, SSB_CENTER),
             "ssb_half %d" % spec.get("half", 0),
             "timing 0 %d" % spec["backoff"],
             "pace %d" % PACE,
             "start_at %d" % START_ACCEPTED,
             "frame %d %d" % spec["frame"],
             "search %d %d %d" % (spec["n_id2"], period_code, bursts),
             "restarts %d" % restarts]
    for reg, value in sorted(result.registers().items()):
        lines.append("reg %s %08x" % (reg, value & MASK32))
    lines.append("done_window %d %d" % result.irq_window)

    # Slot numbers of the first slots after the final grid restart
    if result.state == "FOUND":
        after = [(start, number) for start, number in result.slots if start > result.align_at]
        reads = 1 if "slots_after" in spec else 2
        for start, number in after[:reads]:
            lines.append("slot_at %d %d" % (start + SLOT_READ_DELAY, number))
        if after[1][0] + SLOT_READ_DELAY > length:
            raise SystemExit("search_case: the waveform ends before the aligned slots")
        if "slots_after" in spec:
            lines += frame_steps(result, [start for start, _ in after], length)

    # The same search stopped once it has acquired, for the soft-reset abort
    if result.acq is not None:
        abort_at = result.acq["tick_at"] + ABORT_DELAY
        cfg.abort_at = abort_at
        stopped = search(re, im, cfg, exact=True)
        if stopped.state != "ABORTED":
            raise SystemExit("search_case: a stop at vector %d gives %s" % (abort_at,
                                                                            stopped.state))
        lines.append("abort_at %d" % abort_at)
        for reg, value in sorted(stopped.registers().items()):
            lines.append("abort_reg %s %08x" % (reg, value & MASK32))

    os.makedirs(out, exist_ok=True)
    write_hex(os.path.join(out, "antenna.hex"), re, im)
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
