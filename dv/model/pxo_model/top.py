"""Whole-slot back end from REB contents to LLRs, records and interface dumps."""

from dataclasses import dataclass, field

import numpy as np

from .common import FFT_SIZES, cp_length
from .eq import SlotWeights, equalize_slot, used_groups
from .fram import effective_backoff
from .mmse import mmse_sets
from .records import (STATUS_OK, Push, dispatch, grid_from_front, late_record_words,
                      llr_block, llr_sum_block, record_line, record_words)

INFLIGHT_DEPTH = 8

# Register reset values of the back end
RESET_REGS = dict(drift=0, chest=0x8, noise_floor=0x0010, llr_scale=0x0100)


@dataclass
class ChannelSets:
    """Channel sets of one group for allocation offsets 0 to n - 1 (``chest_set_t``).

    h_exp, nv_exp: int64 (n,). h_re, h_im: int64 (n, 4, 4) indexed [offset, layer, antenna].
    nv: int64 (n, 4).
    """

    h_exp: np.ndarray
    h_re: np.ndarray
    h_im: np.ndarray
    nv_exp: np.ndarray
    nv: np.ndarray


@dataclass
class BackSlot:
    """One dispatched descriptor through the back end."""

    desc: object
    seq: int
    idx: int
    channel: list
    weights: list
    eq: object
    clamp_count: int


@dataclass
class BackResult:
    """Expected files of a case and the per-slot detail."""

    slots: list = field(default_factory=list)
    outcomes: list = field(default_factory=list)
    llr_lines: list = field(default_factory=list)
    record_lines: list = field(default_factory=list)
    chest_lines: list = field(default_factory=list)
    wset_lines: list = field(default_factory=list)
    chest: object = None


def back_registers(scenario):
    """Back-end registers as every slot samples them. Writes must precede the first enable,
    because the instant a back-end unit samples them depends on its progress."""
    regs = dict(RESET_REGS)
    for segment, _, command, args in scenario.timeline():
        if command in regs:
            if segment >= 0:
                raise ValueError("%s written after enable, the slot that samples it depends on "
                                 "timing" % command)
            regs[command] = args[0]
        if command == "soft_reset":
            raise ValueError("the back-end model does not predict slots cut by a soft reset")
    drift = regs["drift"] & 0xFFFF
    regs["drift"] = drift - 0x10000 if drift & 0x8000 else drift
    return regs


def pushes_of(scenario):
    """Push list in push order with sequence numbers from 0 (after the testbench's reset)."""
    out = []
    for seq, (segment, vector, desc) in enumerate(scenario.descriptors()):
        if segment > 0:
            raise ValueError("pushes after a second enable are not modelled")
        out.append(Push(desc=desc, seq=seq, vector=None if segment < 0 else max(vector, 0)))
    return out


def chest_line(idx, group, sets, k):
    n = sets.h_exp.shape[0]
    fields = ["%d %d %d %d %d %d" % (idx, group, k, int(k == 0), int(k == n - 1), sets.h_exp[k])]
    words = ((sets.h_im[k] & 0xFFFF) << 16) | (sets.h_re[k] & 0xFFFF)
    fields.extend("%08x" % w for w in words.reshape(-1))
    fields.append("%d" % sets.nv_exp[k])
    fields.extend("%04x" % (x & 0xFFFF) for x in sets.nv[k])
    return " ".join(fields)


def wset_line(idx, group, k, weights):
    fields = ["%d %d %d %d" % (idx, group, k, weights.w_exp[k])]
    words = ((weights.w_im[k] & 0xFFFF) << 16) | (weights.w_re[k] & 0xFFFF)
    fields.extend("%08x" % w for w in words.reshape(-1))
    fields.extend("%04x" % (x & 0xFFFF) for x in weights.sinr[k])
    return " ".join(fields)


def solve_group(sets, layers, noise_floor):
    out = mmse_sets(sets.h_re, sets.h_im, sets.h_exp, sets.nv, sets.nv_exp, noise_floor, layers)
    return SlotWeights(w_exp=out["w_exp"], w_re=out["w_re"], w_im=out["w_im"], sinr=out["sinr"],
                       clamp=out["clamp"], flagged=out["flagged"])


class ReplayChest:
    """Channel sets read from a ``chest_mmse`` dump, served slot by slot in dump order."""

    def __init__(self, path):
        self.groups = []
        current = None
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if not fields:
                    continue
                idx, group, k, first = (int(x) for x in fields[:4])
                h_exp = int(fields[5])
                words = np.array([int(w, 16) for w in fields[6:22]], dtype=np.int64)
                nv_exp = int(fields[22])
                nv = [int(x, 16) for x in fields[23:27]]
                if first:
                    current = dict(idx=idx, group=group, rows=[])
                    self.groups.append(current)
                if current is None or k != len(current["rows"]):
                    raise ValueError("chest_mmse dump breaks the offset order at %s" % line)
                current["rows"].append((h_exp, words, nv_exp, nv))
        self.position = 0

    def __call__(self, desc, idx, context):
        out = []
        for group in range(used_groups(desc)):
            if self.position >= len(self.groups):
                raise ValueError("chest_mmse dump ends before slot %d group %d" % (desc.abs_slot, group))
            entry = self.groups[self.position]
            self.position += 1
            if entry["idx"] != idx or entry["group"] != group:
                raise ValueError("chest_mmse dump has entry %d group %d where %d group %d is due"
                                 % (entry["idx"], entry["group"], idx, group))
            rows = entry["rows"]
            words = np.stack([r[1] for r in rows])
            re = words & 0xFFFF
            im = (words >> 16) & 0xFFFF
            re = np.where(re >= 0x8000, re - 0x10000, re).reshape(-1, 4, 4)
            im = np.where(im >= 0x8000, im - 0x10000, im).reshape(-1, 4, 4)
            out.append(ChannelSets(h_exp=np.array([r[0] for r in rows], dtype=np.int64),
                                   h_re=re, h_im=im,
                                   nv_exp=np.array([r[2] for r in rows], dtype=np.int64),
                                   nv=np.array([r[3] for r in rows], dtype=np.int64)))
        return out


@dataclass
class SlotContext:
    """What the back-end units read for one slot besides its descriptor."""

    reb_re: np.ndarray
    reb_im: np.ndarray
    exponent: np.ndarray
    sat_count: np.ndarray
    written: np.ndarray
    n_fft: int
    n_rb: int
    backoff: int  # the effective back-off B, not the TIMING field
    regs: dict


def _same_input(entry, desc, arrays):
    if entry["words"] != desc_key(desc):
        return False
    return all(np.array_equal(a, b) for a, b in zip(entry["arrays"], arrays))


def desc_key(desc):
    """Descriptor words without the tag and with the slot number inside its frame, which is
    all of the slot number that the DMRS sequence uses."""
    words = list(desc.words())
    words[0] = (words[0] & ~0x00FF7FFF) | (desc.abs_slot % 20)
    return tuple(words)


def run_back(scenario, front, chest=None, progress=None, sums=False, reuse=False, dumps=True,
             drift_of=None):
    """Back end of a case. ``front`` is the FrontResult of the same scenario and waveform.

    ``chest`` gives the channel sets of a descriptor, by default a fresh bit-true
    ``chest.ModelChest``, which the result keeps. sums: expect_llr.txt carries one checksum
    line per slot instead of its beats. reuse: a slot whose descriptor (tag and frame number
    aside), REB contents and channel-estimator state (the set that the automatic choice
    carries) equal those of an earlier slot takes that slot's channel sets, weights, LLRs and
    estimator state instead of computing them again, which is exact because the results
    depend on nothing else. dumps: keep the channel and weight dumps. drift_of: the drift of
    a dispatched descriptor when the timing loop supplies it, in place of ``DRIFT``."""
    if chest is None:
        from .chest import ModelChest
        chest = ModelChest()
    if len(front.setups) != 1:
        raise ValueError("the back-end model takes one enable segment")
    regs = back_registers(scenario)
    setup = front.setups[0]
    n_fft = front.n_fft
    fft_code = FFT_SIZES.index(n_fft)
    store = front.reb[0]
    pushes = pushes_of(scenario)
    grid = grid_from_front([s.fram for s in front.symbols if s.segment == 0])
    outcomes = dispatch(pushes, grid, n_fft + cp_length(n_fft, 1))
    result = BackResult(outcomes=outcomes, chest=chest)

    records = {}
    dispatched = 0
    computed = []
    for outcome in outcomes:
        push = outcome.push
        desc = push.desc
        if not outcome.dispatched:
            records[push.seq] = late_record_words(desc, push.seq)
            if progress:
                progress("back: seq %d for slot %d LATE, %s" % (push.seq, desc.abs_slot, outcome.reason))
            continue
        idx = dispatched % INFLIGHT_DEPTH
        dispatched += 1
        re, im, exponent, sat_count, written = store.slot_arrays(desc.abs_slot)
        needed = [l for l in range(desc.sym_start, desc.sym_start + desc.sym_count)]
        missing = [l for l in needed if not written[l]]
        if missing:
            raise ValueError("slot %d symbols %s are not in the waveform" % (desc.abs_slot, missing))
        context = SlotContext(reb_re=re, reb_im=im, exponent=exponent, sat_count=sat_count,
                              written=written, n_fft=n_fft, n_rb=front.n_rb,
                              backoff=effective_backoff(n_fft, setup.fram.backoff), regs=regs)

        # Channel sets, weights and LLRs of the slot
        arrays = (re, im, exponent, sat_count, written)
        earlier = None
        state = getattr(chest, "next_set", None)
        if reuse:
            earlier = next((entry for entry in computed
                            if entry["state"] == state and _same_input(entry, desc, arrays)), None)
        if earlier is not None:
            channel, weights, eq = earlier["channel"], earlier["weights"], earlier["eq"]
            if earlier["choice"] is not None:
                chest.next_set = earlier["state_after"]
                chest.choices.append(dict(earlier["choice"], abs_slot=desc.abs_slot, tag=desc.tag,
                                          measured_slot=desc.abs_slot))
            if progress:
                progress("back: seq %d slot %d has the input of slot %d, results reused"
                         % (push.seq, desc.abs_slot, earlier["abs_slot"]))
        else:
            channel = chest(desc, idx, context)
            layers = min(max(desc.layers, 1), 4)
            weights = [solve_group(sets, layers, regs["noise_floor"]) for sets in channel]
            drift = regs["drift"] if drift_of is None else drift_of(desc)
            eq = equalize_slot(desc, re, im, exponent, sat_count, weights, fft_code, front.n_rb,
                               drift, regs["llr_scale"])
            if reuse:
                choices = getattr(chest, "choices", None)
                computed.append(dict(words=desc_key(desc), arrays=arrays, channel=channel,
                                     weights=weights, eq=eq, abs_slot=desc.abs_slot, state=state,
                                     state_after=getattr(chest, "next_set", None),
                                     choice=choices[-1] if choices else None))
        clamp_count = min(int(sum(int(w.clamp.sum()) for w in weights)), 0xFFFF)
        slot = BackSlot(desc=desc, seq=push.seq, idx=idx, channel=channel, weights=weights,
                        eq=eq, clamp_count=clamp_count)
        result.slots.append(slot)
        records[push.seq] = record_words(desc, push.seq, STATUS_OK, llr_count=eq.llr_count,
                                         re_count=eq.re_count, fft_sat_count=eq.fft_sat_count,
                                         clamp_count=clamp_count, sinr_sum=eq.sinr_sum)

        # Expected streams and dumps
        block = llr_sum_block if sums else llr_block
        result.llr_lines.extend(block(desc.tag, desc.abs_slot, eq.llrs))
        if dumps:
            for group, sets in enumerate(channel):
                result.chest_lines.extend(chest_line(idx, group, sets, k)
                                          for k in range(sets.h_exp.shape[0]))
            result.wset_lines.extend(wset_line(idx, g, k, weights[g]) for g, k in eq.wset_order)
        if progress:
            progress("back: seq %d slot %d tag %02x idx %d: %d groups, %d REs, %d LLRs, %d clamped "
                     "sets, mean SINR %s dB" % (push.seq, desc.abs_slot, desc.tag, idx, len(channel),
                                                eq.re_count, eq.llr_count, clamp_count,
                                                mean_sinr_text(eq)))
    result.record_lines = [record_line(records[p.seq]) for p in pushes]
    return result


def mean_sinr_text(eq):
    if eq.re_count == 0:
        return "-"
    mean = eq.sinr_sum[:eq.sinr.shape[1]] / 16.0 / eq.re_count
    return "/".join("%.1f" % (10 * np.log10(m)) if m > 0 else "-inf" for m in mean)

