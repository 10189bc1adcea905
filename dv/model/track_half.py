#!/usr/bin/env python3
"""Make the half-subcarrier case: a search of a cell exactly 15 kHz off, then tracked slots.

The search part is checked against the bit-true search model. The tracked slots are checked
independently of the model: the hard decisions of their LLRs against the transmitted bits, the
NCO word of pxo_trk against the true offset, and the residual CFO of the records.
"""

import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "tests"))

import argparse  # noqa: E402
import copy  # noqa: E402
import math  # noqa: E402
import time  # noqa: E402

import numpy as np  # noqa: E402

from back_cases import pdsch  # noqa: E402
from pxo_model.case import write_antenna  # noqa: E402
from pxo_model.common import slot_vectors  # noqa: E402
from pxo_model.search import (MASK32, PERIODS_MS, SearchConfig, delta_vectors,  # noqa: E402
                              search, start_vector)
from pxo_model.trk import TrkRegs  # noqa: E402
from pxo_model.wavegen import Channel, WaveConfig, generate  # noqa: E402
from search_wave import search_waveform  # noqa: E402

N_FFT = 512
N_RB = 24
SSB_CENTER = 150
PCI = 503
SSB_INDEX = 0
CFO_HZ = 15_000.0
SNR_DB = 30.0
PERIOD_CODE = 0
BURSTS = 2
N_ID2 = 3
BACKOFF = 4
START_ACCEPTED = 800
FIRST_PSS = 2500
PACE = 3 * 4096 // N_FFT
TRACK_PACE = 3
TRACKED_SLOTS = 8
FLL_BW_HZ = 100.0
DLL_BW_HZ = 20.0

# Bounds of the checks. The requirement's tracked residual of 150 Hz rms is the only figure
# the specification gives for the tracked frequency, so it bounds the NCO word, the search
# result and every record's residual CFO.
CFO_BOUND_HZ = 150


def build(seed, out, progress=print):
    n_fft = N_FFT
    per_slot = slot_vectors(n_fft)
    period = 30 * n_fft * PERIODS_MS[PERIOD_CODE]
    n0 = start_vector(n_fft, START_ACCEPTED)
    first = n0 + FIRST_PSS
    hf_start = first - delta_vectors(n_fft, SSB_INDEX)

    # Slot k of the waveform starts at lead + k per_slot, with numbers from first_number
    lead = hf_start % per_slot
    k_half = hf_start // per_slot
    first_number = (-k_half) % 20
    length = first + (BURSTS + 1) * period + (TRACKED_SLOTS + 4) * per_slot
    progress("track_half: %d vectors, half-frame at %d, slot 0 at %d numbered %d"
             % (length, hf_start, lead, first_number))

    # SSB bursts and the search model, before any PDSCH is on the air
    ssb_re, ssb_im = search_waveform(n_fft, N_RB, SSB_CENTER, PCI, SSB_INDEX, PERIOD_CODE,
                                     hf_start, length, cfo_hz=CFO_HZ, snr_db=SNR_DB, seed=seed,
                                     backoff_db=30.0)
    cfg = SearchConfig(n_fft=n_fft, n_rb=N_RB, ssb_center=SSB_CENTER, start_count=START_ACCEPTED,
                       bursts=BURSTS, period=PERIOD_CODE, n_id2=N_ID2, backoff=BACKOFF,
                       dc_enable=0)
    first_search = search(ssb_re, ssb_im, cfg, exact=True)
    if first_search.state != "FOUND":
        raise SystemExit("track_half: the model does not find the cell (%s)" % first_search.reason)
    after = [(s, n) for s, n in first_search.slots if s > first_search.align_at]
    progress("track_half: model search FOUND, alignment at vector %d, slots after it %s"
             % (first_search.align_at, after[:3]))

    # SRCH_FRAME that gives the slots after the alignment the waveform's numbers
    start, number = after[0]
    k = int(round((start - lead) / per_slot))
    if abs(start - lead - k * per_slot) > 64:
        raise SystemExit("track_half: aligned slot at %d is not near a slot start" % start)
    delta = (first_number + k - number) % 20480
    if delta % 10:
        raise SystemExit("track_half: numbering differs by %d, not a half-frame" % delta)
    frame = (delta // 20) | ((delta % 20) // 10) << 16

    # PDSCH in the slots from two after the alignment on, except those holding an SSB
    k_first = k + 2
    wanted = []
    kk = k_first
    while len(wanted) < TRACKED_SLOTS:
        if (first_number + kk) % 10 != SSB_INDEX // 2:
            wanted.append(kk)
        kk += 1
    template = pdsch(0, N_RB, layers=1, qam=0, prg_size=2)
    slots = []
    descs = []
    tag = 0x60
    for kk in range(k_first, wanted[-1] + 1):
        if kk not in wanted:
            slots.append([])
            continue
        desc = copy.deepcopy(template)
        desc.abs_slot = (first_number + kk) % 20480
        desc.tag = tag
        tag += 1
        slots.append([desc])
        descs.append(desc)
    channel = Channel(profile="flat", doppler_hz=0.0, snr_db=SNR_DB, cfo_hz=CFO_HZ)
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=N_RB, first_slot=(first_number + k_first) % 20480,
                               slots=slots, lead=0, tail=0, channel=channel, seed=seed + 1),
                    progress=progress)

    # Put the slots in place and add. The SSB waveform is scaled over its whole length, of
    # which the bursts fill about 3%, so its back-off leaves the SSB symbols near the level
    # of the PDSCH symbols.
    lo = lead + k_first * per_slot
    hi = lo + wave.re.shape[1]
    length = hi + 2 * per_slot
    if length > ssb_re.shape[1]:
        raise SystemExit("track_half: the PDSCH slots end after the waveform")
    re = ssb_re[:, :length].astype(np.int64)
    im = ssb_im[:, :length].astype(np.int64)

    # Turn the slots onto the carrier phase they would have had from vector 0
    part = (wave.re + 1j * wave.im) * np.exp(2j * np.pi * CFO_HZ * lo / (n_fft * 30e3))
    re[:, lo:hi] += np.rint(part.real).astype(np.int64)
    im[:, lo:hi] += np.rint(part.imag).astype(np.int64)
    clipped = int((np.abs(re) > 32767).sum() + (np.abs(im) > 32767).sum())
    if clipped:
        raise SystemExit("track_half: %d components clipped" % clipped)
    progress("track_half: PDSCH slots %d to %d at vectors %d to %d, SSB rms %.0f, PDSCH rms %.0f"
             % (descs[0].abs_slot, descs[-1].abs_slot, lo, hi,
                math.sqrt(np.mean(ssb_re[:, first:first + n_fft].astype(float) ** 2)),
                math.sqrt(np.mean(wave.re.astype(float) ** 2))))

    # The search again on the final waveform, with the frame
    cfg.srch_frame = frame
    result = search(re, im, cfg, exact=True)
    if result.state != "FOUND" or result.pci != PCI or result.ssb_index != SSB_INDEX:
        raise SystemExit("track_half: the model search on the final waveform gives %s"
                         % result.state)
    if result.align_at != first_search.align_at:
        raise SystemExit("track_half: the PDSCH moved the alignment")
    if result.cfo_hyp != 1:
        raise SystemExit("track_half: the model takes hypothesis %d for +15 kHz" % result.cfo_hyp)
    numbers = {s: result.slot_number(s, frame) for s, _ in result.slots if s > result.align_at}
    progress("track_half: PCI %d SSB %d CFO %d Hz (h %d, frac %d), T_OFF %d, frame %05x, slots %s"
             % (result.pci, result.ssb_index, result.cfo_hz, result.cfo_hyp, result.cfo_frac,
                result.t_off, frame, sorted(numbers.items())[:3]))
    for s, number in numbers.items():
        kk = int(round((s - lead) / per_slot))
        if number != (first_number + kk) % 20480:
            raise SystemExit("track_half: slot at %d numbered %d, the waveform has %d"
                             % (s, number, first_number + kk))

    # Files of the case
    os.makedirs(out, exist_ok=True)
    write_antenna(os.path.join(out, "antenna.hex"), re, im)
    regs = TrkRegs.from_bandwidths(FLL_BW_HZ, DLL_BW_HZ)
    lines = ["# half-subcarrier case, seed %d: PCI %d, SSB %d, CFO %.0f Hz, %g dB, flat channel"
             % (seed, PCI, SSB_INDEX, CFO_HZ, SNR_DB),
             "carrier %d %d %d" % (0, N_RB, SSB_CENTER),
             "timing 0 %d" % BACKOFF,
             "pace %d %d" % (PACE, TRACK_PACE),
             "start_at %d" % START_ACCEPTED,
             "frame %d %d" % (frame & 0x3FF, frame >> 16),
             "search %d %d %d" % (N_ID2, PERIOD_CODE, BURSTS),
             "cell %d %d %d" % (PCI, SSB_INDEX, int(CFO_HZ)),
             "bound %d" % CFO_BOUND_HZ,
             "loops %d %d %d" % regs.loop_call()]
    for reg in ("SRCH_PCI", "SRCH_CFO", "SRCH_CFO_PARTS", "SRCH_T_OFF", "SRCH_PSS_AT"):
        lines.append("reg %s %08x" % (reg, result.registers()[reg] & MASK32))
    for desc in descs:
        lines.append("desc " + " ".join("%x" % w for w in desc.words()))
    lines.append("vectors %d" % length)
    with open(os.path.join(out, "half.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Transmitted bits in LLR stream order, 128 a line, LLR 128j + i in bit i of line j
    txs = {info["abs_slot"]: info["txs"] for info in wave.slots}
    with open(os.path.join(out, "expect_bits.txt"), "w") as handle:
        for desc in descs:
            bits = txs[desc.abs_slot][0].bits.reshape(-1)
            handle.write("slot %x %d %d\n" % (desc.tag, desc.abs_slot, bits.size))
            for base in range(0, bits.size, 128):
                chunk = bits[base:base + 128]
                value = sum(int(b) << i for i, b in enumerate(chunk))
                handle.write("%032x\n" % value)
    progress("track_half: wrote %d descriptors, %d vectors" % (len(descs), length))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_type", nargs="?", default="half_sc", choices=["half_sc"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    start = time.time()
    build(args.seed, args.out)
    print("track_half: done in %.1f s" % (time.time() - start))


if __name__ == "__main__":
    main()
