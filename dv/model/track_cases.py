#!/usr/bin/env python3
"""Make a tracked end-to-end case directory of a named type from a seed."""

import argparse
import copy
import os
import sys
import time
from dataclasses import dataclass, field
from types import SimpleNamespace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from back_cases import CARRIER_RBS, RING_BASE, RING_SIZE, pdsch  # noqa: E402
from pxo_model.case import Case, Scenario, front_setup, write_case  # noqa: E402
from pxo_model.common import (f0_phase_word, nco_word, sample_rate, slot_vectors,  # noqa: E402
                              symbol_offset)
from pxo_model.front import FrontResult, FrontSymbol  # noqa: E402
from pxo_model.records import STATUS_LATE, descriptor_errors, record_line  # noqa: E402
from pxo_model.top import run_back  # noqa: E402
from pxo_model.track import Lane, TrackSetup, run_lanes  # noqa: E402
from pxo_model.trk import (REG_TRK_CTRL, REG_TRK_DLL_GAIN, REG_TRK_FLL_GAIN,  # noqa: E402
                           REG_TRK_NCO, REG_TRK_RATE, REG_TRK_STATUS, REG_TRK_TAU, WRITE_MARGIN,
                           TrkModel, TrkRegs)
from pxo_model.wavegen import Channel, Tdd, WaveConfig, generate  # noqa: E402


@dataclass
class Event:
    """A register access at a vector of the nominal grid: ``offset`` vectors after the first
    vector of symbol ``sym`` of case slot ``slot``. A write sends ``value``. A read compares
    the register under the mask ``value`` with the loop state that the model gives."""

    slot: int
    sym: int
    offset: int
    command: str
    addr: int
    value: int = 0xFFFFFFFF
    comment: str = None


@dataclass
class Reset:
    """A soft or hard reset at a vector of the nominal grid, then a second enable from the
    first vector of case slot ``resume``. After a hard reset the firmware writes the carrier,
    timing, ring and ``regs`` again."""

    kind: str
    slot: int
    sym: int
    offset: int
    resume: int
    regs: TrkRegs = None


@dataclass
class TrackCase:
    """Parameters of one tracked case.

    slots: one descriptor template per slot, or None for a slot without one. nco_error_hz:
    NCO_FREQ against the carrier offset at the first sample. regs: the tracking window.
    tdd: optional TDD pattern of the waveform. events: register accesses while the loops run.
    reset: optional reset and second enable. n_rb: CARRIER.N_RB, by default the carrier of the
    FFT size. wiener_set: a Wiener set forced through CHEST, by default the automatic choice.
    """

    name: str
    n_fft: int = 512
    n_rb: int = None
    wiener_set: int = None
    first_slot: int = 38
    slots: list = field(default_factory=list)
    grid_offset: int = 211
    backoff: int = 16
    pace: int = 3
    channel: Channel = None
    nco_error_hz: float = 400.0
    regs: TrkRegs = None
    tdd: Tdd = None
    notes: list = field(default_factory=list)
    events: list = field(default_factory=list)
    reset: Reset = None
    dumps: bool = True
    air_only: tuple = ()
    dmrs_slip: bool = False


class ArrayStream:
    def __init__(self, re, im):
        self.re, self.im, self.position = re, im, 0

    def take(self, count):
        if self.position + count > self.re.shape[1]:
            raise ValueError("the loop needs vector %d, the waveform ends at %d"
                             % (self.position + count, self.re.shape[1]))
        lo = self.position
        self.position += count
        return self.re[:, lo:lo + count], self.im[:, lo:lo + count]


def nominal_vector(params, slot, sym, offset):
    """Vectors since the enable of the segment that starts at case slot ``slot0``."""
    return params.grid_offset + slot * slot_vectors(params.n_fft) + \
        symbol_offset(params.n_fft, sym) + offset


def configure(scenario, params, regs, abs_slot, nco, f0_phase, n_rb):
    scenario.carrier(params.n_fft, n_rb, f0_phase, 0)
    scenario.ingress(1, 0x1000, nco)
    scenario.timing(params.grid_offset, params.backoff)
    scenario.abs_slot(abs_slot)
    if params.wiener_set is not None:
        scenario.add("chest", params.wiener_set)
    scenario.ring(RING_BASE, RING_SIZE)
    scenario.pace(params.pace)
    scenario.track(regs)


class Segment:
    """One enable of a case: its slots, descriptors, register accesses and the model run."""

    def __init__(self, params, first, count, regs, line, descs, events):
        self.first = first
        self.count = count
        self.regs = regs
        self.line = line
        self.descs = descs
        self.events = sorted(events, key=lambda e: nominal_vector(params, e.slot - first, e.sym,
                                                                   e.offset))

    def vector(self, params, slot, sym, offset):
        return nominal_vector(params, slot - self.first, sym, offset)


def run_segment(params, segment, wave, nco, f0_phase, n_rb, progress):
    """Closed loop over one segment and the back end of its descriptors."""
    n_fft = params.n_fft
    abs_first = (params.first_slot + segment.first) % 20480
    scenario = Scenario()
    configure(scenario, params, segment.regs, abs_first, nco, f0_phase, n_rb)
    for desc in segment.descs:
        scenario.desc(desc)
    scenario.enable()
    scenario.end()

    writes = [(segment.vector(params, e.slot, e.sym, e.offset), e.addr, e.value)
              for e in segment.events if e.command == "write"]
    by_slot = {d.abs_slot: d for d in segment.descs}
    setups = front_setup(scenario)
    chest_reg = 0x8 if params.wiener_set is None else params.wiener_set
    trk = TrkModel(copy.deepcopy(segment.regs), n_fft, params.backoff, nco,
                   lambda slot: by_slot.get(slot), chest_reg=chest_reg, writes=writes)
    lane = Lane(TrackSetup(n_fft=n_fft, n_rb=n_rb, grid_offset=params.grid_offset,
                           backoff=params.backoff, f0_phase=f0_phase, abs_slot=abs_first,
                           ingress=setups[0].ingress_initial), trk, keep_slots=True)
    initial = trk.registers()
    stream = ArrayStream(wave.re[:, segment.line:], wave.im[:, segment.line:])
    run_lanes(stream, [lane], segment.count,
              progress=lambda done, entry: progress("track: slot %d of %d through the loop"
                                                    % (done, segment.count)))
    if trk.writes:
        raise ValueError("writes after the last modelled span: %s" % trk.writes)
    channel = params.channel
    for entry in trk.log:
        if entry["sym"] == 13:
            progress("track: slot %d, NCO %.1f Hz against %.1f Hz, tau %+.3f, drift %d, "
                     "loops %d%d, statistics %s"
                     % (entry["abs_slot"], trk.nco_hz(entry["word"], sample_rate(n_fft)),
                        float(channel.carrier_offset_hz((segment.line + entry["start"])
                                                        / sample_rate(n_fft))),
                        entry["tau"] / 2 ** 24, entry["drift"], entry["fll_en"], entry["dll_en"],
                        entry["stats"]))
    slips = [(s["abs_slot"], s["sym"], s["slip"]) for s in lane.spans if s["slip"]]
    progress("track: %d FLL loads, slips %s" % (len(trk.loads), slips))

    # Record figures and drift as pxo_ctl samples them when each slot starts
    dispatch = {e["abs_slot"]: e["dispatch"] for e in trk.log if e["dispatch"] is not None}
    front = FrontResult(n_fft=n_fft, n_rb=n_rb, reb=[lane.store], setups=setups)
    front.symbols = [FrontSymbol(segment=0, fram=SimpleNamespace(**span), fft=out)
                     for span, out in zip(lane.spans, lane.ffts)]
    back = run_back(scenario, front, progress=progress,
                    drift_of=lambda desc: dispatch[desc.abs_slot]["drift"])
    records = []
    for line in back.record_lines:
        fields = line.split()
        words = [int(w, 16) for w in fields[1:]]
        status = (words[0] >> 8) & 0xF
        abs_slot = (words[0] >> 16) & 0x7FFF
        stats = dispatch[abs_slot]["stats"]
        if status != STATUS_LATE:
            words[4] = (stats["residual_cfo"] & 0xFFFF) | (stats["timing_error"] & 0xFFFF) << 16
        records.append(words)

    # Register reads from the state after the report of the span that holds the read
    reads = []
    for e in segment.events:
        if e.command != "read":
            continue
        vector = segment.vector(params, e.slot, e.sym, e.offset)
        held = [entry for entry in trk.log if entry["start"] <= vector]
        if not held:
            if trk.log[0]["start"] - vector < WRITE_MARGIN:
                raise ValueError("read at vector %d is too close to the first span" % vector)
            value = initial[e.addr]
        elif vector - held[-1]["start"] < WRITE_MARGIN:
            raise ValueError("read at vector %d is not inside a span" % vector)
        else:
            value = held[-1]["registers"][e.addr]
        progress("track: read of 0x%03x at vector %d expects %08x" % (e.addr, vector, value))
        reads.append(value)
    return dict(front=front, back=back, records=records, reads=reads, trk=trk, lane=lane,
                slips=slips)


def build(params, seed, progress=print):
    """Waveform, closed-loop front end, back end and the records with the tracking figures."""
    n_fft = params.n_fft
    n_rb = params.n_rb or CARRIER_RBS[n_fft]
    f0_phase = f0_phase_word(3.5e9, n_fft)
    descs = []
    on_air = []
    tag = 0x40
    for k, template in enumerate(params.slots):
        if template is None:
            on_air.append([])
            descs.append(None)
            continue
        desc = copy.deepcopy(template)
        desc.abs_slot = (params.first_slot + k) % 20480
        if k in params.air_only:
            # Transmitted, so the loops see a signal, but never pushed
            on_air.append([desc])
            descs.append(None)
            continue
        desc.tag = tag
        tag += 1
        errors = descriptor_errors(desc, n_rb)
        if errors:
            raise ValueError("descriptor for slot %d breaks the checks: %s"
                             % (desc.abs_slot, ", ".join(errors)))
        descs.append(desc)
        on_air.append([desc])
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=params.first_slot,
                               slots=on_air, f0_phase=f0_phase, lead=params.grid_offset,
                               tail=2 * n_fft, channel=params.channel, tdd=params.tdd,
                               seed=seed), progress=progress)
    nco = nco_word(params.channel.cfo_hz + params.nco_error_hz, n_fft)

    # Segments of the enables
    reset = params.reset
    total = len(params.slots)
    stop = total if reset is None else reset.slot + 1
    segments = [Segment(params, 0, stop, params.regs, 0, [d for d in descs[:stop] if d],
                        [e for e in params.events if e.slot < stop])]
    if reset is not None:
        segments.append(Segment(params, reset.resume, total - reset.resume, None,
                                reset.resume * slot_vectors(n_fft),
                                [d for d in descs[reset.resume:] if d],
                                [e for e in params.events if e.slot >= reset.resume]))

    # Scenario: configuration, tracking window, pushes, enable, accesses, end
    scenario = Scenario()
    scenario.note("Tracked case %s, seed %d" % (params.name, seed))
    channel = params.channel
    scenario.note("FFT %d, %d RB, first slot %d, %d slots, %d descriptors, back-off %d"
                  % (n_fft, n_rb, params.first_slot, total, len([d for d in descs if d]),
                     params.backoff))
    scenario.note("channel rms delay %.1f ns, Doppler %g Hz, SCO %g ppm, SNR %s dB, carrier %g Hz "
                  "walking %g Hz/s, NCO_FREQ %g Hz off"
                  % (wave.rms_delay_ns, channel.doppler_hz, channel.sco_ppm,
                     "none" if channel.snr_db is None else "%g" % channel.snr_db, channel.cfo_hz,
                     channel.cfo_rate_hz_s, params.nco_error_hz))
    for line in params.notes:
        scenario.note(line)
    configure(scenario, params, params.regs, params.first_slot, nco, f0_phase, n_rb)
    for index, segment in enumerate(segments):
        if index == 1:
            if reset.kind == "hard":
                segment.regs = reset.regs
                configure(scenario, params, reset.regs, params.first_slot + segment.first, nco,
                          f0_phase, n_rb)
            else:
                # The tracking window keeps its values across a soft reset
                segment.regs = copy.deepcopy(segments[0].regs)
                for e in segments[0].events:
                    if e.command == "write":
                        if e.addr == REG_TRK_CTRL:
                            segment.regs.fll_en, segment.regs.dll_en = e.value & 1, e.value >> 1 & 1
                        else:
                            segment.regs.write(e.addr, e.value)
                scenario.abs_slot(params.first_slot + segment.first)
        for desc in segment.descs:
            scenario.desc(desc, comment="slot %d tag %02x" % (desc.abs_slot, desc.tag))
        scenario.enable(None if index == 0 else segment.line)
        for e in segment.events:
            scenario.wait(segment.vector(params, e.slot, e.sym, e.offset),
                          comment="slot %d symbol %d" % (params.first_slot + e.slot, e.sym))
            if e.command == "write":
                scenario.add("write", e.addr, e.value, comment=e.comment)
            else:
                scenario.add("read", e.addr, 0, e.value, comment=e.comment)
        if index == 0 and reset is not None:
            scenario.wait(segment.vector(params, reset.slot, reset.sym, reset.offset),
                          comment="slot %d symbol %d" % (params.first_slot + reset.slot, reset.sym))
            scenario.add("soft_reset" if reset.kind == "soft" else "hard_reset")
    scenario.end()

    # Closed loop and back end of each segment
    llr_lines = []
    record_lines = []
    reads = []
    results = []
    seq = 0
    for index, segment in enumerate(segments):
        progress("track: segment %d, slots %d to %d from line %d"
                 % (index, params.first_slot + segment.first,
                    params.first_slot + segment.first + segment.count - 1, segment.line))
        result = run_segment(params, segment, wave, nco, f0_phase, n_rb, progress)
        results.append(result)
        if index == 1 and reset.kind == "hard":
            seq = 0
        for words in result["records"]:
            words[9] = (words[9] & ~0xFFFF) | (seq & 0xFFFF)
            seq += 1
            record_lines.append(record_line(words))
        llr_lines.extend(result["back"].llr_lines)
        reads.extend(result["reads"])
        if params.dmrs_slip:
            pushed = {d.abs_slot: d for d in segment.descs}
            hits = [(slot, sym) for slot, sym, _ in result["slips"]
                    if slot in pushed and pushed[slot].dmrs_sym_mask >> sym & 1]
            if not hits:
                raise ValueError("no slip falls in a DMRS symbol of a pushed slot")
            progress("track: slips in DMRS symbols %s" % hits)
    read_commands = [args for command, args, _ in scenario.commands if command == "read"]
    if len(read_commands) != len(reads):
        raise ValueError("%d reads in the scenario, %d modelled" % (len(read_commands), len(reads)))
    for args, value in zip(read_commands, reads):
        args[1] = value

    single = len(segments) == 1 and params.dumps
    back = results[0]["back"]
    case = Case(scenario=scenario, re=wave.re, im=wave.im, expect_llr=llr_lines,
                expect_records=record_lines,
                expect_fft_reb=results[0]["front"].fft_reb_lines() if single else None,
                expect_chest_mmse=back.chest_lines if single else None,
                expect_wset=back.wset_lines if single else None)
    return case, dict(wave=wave, back=back, results=results, trk=results[0]["trk"],
                      lane=results[0]["lane"], llr_lines=llr_lines, record_lines=record_lines)


# Case types

def _tracked():
    n_rb = CARRIER_RBS[512]
    channel = Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=25.0, sco_ppm=10.0,
                      cfo_hz=1500.0, cfo_rate_hz_s=2000.0)
    regs = TrkRegs.from_bandwidths(200.0, 20.0)
    return TrackCase(name="e2e_track", slots=[pdsch(0, n_rb, layers=2, qam=2, prg_size=2)] * 6,
                     channel=channel, regs=regs, notes=["two layers of 64QAM, FLL 200 Hz, DLL 20 Hz"])


def _tracked_tdd():
    n_rb = CARRIER_RBS[512]
    channel = Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=20.0, sco_ppm=10.0,
                      cfo_hz=-2500.0, cfo_rate_hz_s=-3000.0)
    tdd = Tdd(pattern="DDSU", special_dl=10, special_ul=2, uplink="self", uplink_db=15.0,
              uplink_delay=8, uplink_cfo_hz=900.0)
    slots = 40
    masks = dict(dl_slots=sum(1 << j for j in range(20) if j % 4 < 2),
                 dl_special=sum(1 << j for j in range(20) if j % 4 == 2), dl_syms=(1 << 10) - 1)
    regs = TrkRegs.from_bandwidths(200.0, 20.0, **masks)
    templates = [pdsch(0, n_rb, layers=1, qam=1, prg_size=2) if (slots + k) % 4 < 2 else None
                 for k in range(8)]
    return TrackCase(name="e2e_track_tdd", first_slot=slots, slots=templates, channel=channel,
                     regs=regs, tdd=tdd, nco_error_hz=-500.0,
                     notes=["TDD DDSU, special slot 10 downlink and 2 uplink symbols, the "
                            "terminal's own uplink 15 dB above the downlink",
                            "one layer of 16QAM in the downlink slots, FLL 200 Hz, DLL 20 Hz"])


def _loop_reads(slot, sym, offset=300):
    """Reads of the loop state registers in one symbol."""
    return [Event(slot, sym, offset + 8 * k, "read", addr, comment=name)
            for k, (addr, name) in enumerate([(REG_TRK_STATUS, "TRK_STATUS"), (REG_TRK_NCO, "TRK_NCO"),
                                              (REG_TRK_TAU, "TRK_TAU"), (REG_TRK_RATE, "TRK_RATE")])]


def _gain_words(fll_bw_hz, dll_bw_hz):
    regs = TrkRegs.from_bandwidths(fll_bw_hz, dll_bw_hz)
    return regs.kp_f | regs.ki_f << 16, regs.kp_t | regs.ki_t << 16


def _walking_channel():
    return Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=25.0, sco_ppm=10.0,
                   cfo_hz=1500.0, cfo_rate_hz_s=2000.0)


def _track_enable():
    n_rb = CARRIER_RBS[512]
    regs = TrkRegs.from_bandwidths(200.0, 20.0)
    regs.fll_en = regs.dll_en = 0
    events = _loop_reads(1, 2) + [Event(1, 6, 250, "write", REG_TRK_CTRL, 3, "TRK_CTRL both loops on")] \
        + _loop_reads(1, 9) + _loop_reads(4, 4)
    return TrackCase(name="e2e_track_enable", slots=[pdsch(0, n_rb, layers=2, qam=2, prg_size=2)] * 6,
                     channel=_walking_channel(), regs=regs, events=events,
                     notes=["gains of FLL 200 Hz and DLL 20 Hz written with both loops off,",
                            "both loops switched on at symbol 6 of slot 39"])


def _track_disable():
    n_rb = CARRIER_RBS[512]
    regs = TrkRegs.from_bandwidths(200.0, 20.0)
    events = [Event(2, 4, 250, "write", REG_TRK_CTRL, 2, "TRK_CTRL FLL off")] + _loop_reads(2, 8) \
        + [Event(3, 9, 250, "write", REG_TRK_CTRL, 0, "TRK_CTRL DLL off")] + _loop_reads(3, 12) \
        + _loop_reads(5, 5)
    return TrackCase(name="e2e_track_disable", slots=[pdsch(0, n_rb, layers=2, qam=2, prg_size=2)] * 6,
                     channel=_walking_channel(), regs=regs, events=events,
                     notes=["FLL 200 Hz and DLL 20 Hz, the FLL switched off at symbol 4 of slot 40",
                            "and the DLL at symbol 9 of slot 41"])


def _track_bandwidth():
    n_rb = CARRIER_RBS[512]
    regs = TrkRegs.from_bandwidths(200.0, 20.0)
    fll_gain, _ = _gain_words(50.0, 0.0)
    _, dll_gain = _gain_words(0.0, 60.0)
    events = [Event(2, 5, 250, "write", REG_TRK_FLL_GAIN, fll_gain, "TRK_FLL_GAIN 50 Hz"),
              Event(3, 3, 250, "write", REG_TRK_DLL_GAIN, dll_gain, "TRK_DLL_GAIN 60 Hz")] \
        + _loop_reads(5, 6)
    return TrackCase(name="e2e_track_bw", slots=[pdsch(0, n_rb, layers=2, qam=2, prg_size=2)] * 6,
                     channel=_walking_channel(), regs=regs, events=events,
                     notes=["FLL 200 Hz and DLL 20 Hz, the FLL narrowed to 50 Hz at symbol 5 of "
                            "slot 40", "and the DLL widened to 60 Hz at symbol 3 of slot 41"])


def _track_dmrs_slip():
    n_rb = CARRIER_RBS[512]
    regs = TrkRegs.from_bandwidths(200.0, 20.0)
    # A proportional gain that turns the timing error of about 5 samples into a step of
    # about 2.2 samples, so the DLL decides at symbols 13 and 0 and slips symbols 1 and 2
    step = 28000 | regs.ki_t << 16
    _, normal = _gain_words(0.0, 20.0)
    events = [Event(2, 7, 250, "write", REG_TRK_DLL_GAIN, step, "TRK_DLL_GAIN KP 28,000"),
              Event(3, 7, 250, "write", REG_TRK_DLL_GAIN, normal, "TRK_DLL_GAIN 20 Hz")] \
        + _loop_reads(4, 6)
    return TrackCase(name="e2e_track_dmrs_slip",
                     slots=[pdsch(0, n_rb, layers=2, qam=2, prg_size=2)] * 5,
                     channel=_walking_channel(), regs=regs, events=events, dmrs_slip=True,
                     notes=["FLL 200 Hz and DLL 20 Hz, the DLL's proportional gain raised for "
                            "slot 40 so that it slips", "symbols 1 and 2 of slot 41, DMRS at "
                            "symbols 2 and 11"])


def _track_reset(kind):
    n_rb = CARRIER_RBS[512]
    regs = TrkRegs.from_bandwidths(200.0, 20.0)
    template = pdsch(0, n_rb, layers=2, qam=2, prg_size=2)
    slots = [template] * 11
    events = _loop_reads(4, 6) + _loop_reads(7, 0, 100) + _loop_reads(8, 6)
    return TrackCase(name="e2e_track_%s_reset" % kind, slots=slots, channel=_walking_channel(),
                     regs=regs, events=events, air_only=(3, 4, 5, 6),
                     reset=Reset(kind, 5, 6, 250, 7, TrkRegs.from_bandwidths(200.0, 20.0)),
                     notes=["FLL 200 Hz and DLL 20 Hz, descriptors for slots 38 to 40 and 45 to 48, "
                            "a PDSCH on the air in every slot,",
                            "a %s reset at symbol 6 of slot 43 with no slot in flight, enabled "
                            "again from slot 45 with the loops on" % kind])


def _zero_gains():
    """Both loops on with zero gains, so that the NCO word and the window hold and the records
    carry the DMRS estimates of the slot two slots earlier."""
    return TrkRegs(fll_en=1, dll_en=1)


def _track_backoff_min():
    n_rb = CARRIER_RBS[512]
    return TrackCase(name="e2e_track_backoff_min", backoff=0, wiener_set=1,
                     slots=[pdsch(0, n_rb, layers=1, qam=0)] * 3,
                     channel=Channel(delay_spread_ns=100.0, snr_db=30.0, cfo_hz=300.0),
                     nco_error_hz=0.0, regs=_zero_gains(),
                     notes=["BACKOFF 0, so the effective back-off B is 1, one layer of QPSK, "
                            "DMRS type 1 at symbols 2 and 11,",
                            "both loops on with zero gains, Wiener set 1 forced, the record of "
                            "slot 40 carries the timing error of slot 38"])


def _track_xcorr(dmrs_type):
    """One CDM group 1 port, so that the group's region of the LS store does not start on a
    multiple of 16, with allocations whose REs per group are no multiple of 16."""
    def make():
        if dmrs_type == 0:
            first = pdsch(3, 18, layers=1, qam=0, ports=[2, 0, 0, 0], cdm_no_data=2)
            second = pdsch(10, 27, layers=1, qam=0, ports=[2, 0, 0, 0], cdm_no_data=2)
            text = "DMRS type 1 on port 1002, 18 RBs from RB 3 and 27 RBs from RB 10"
        else:
            first = pdsch(3, 18, layers=1, qam=0, dmrs_type=1, ports=[2, 0, 0, 0], cdm_no_data=2)
            second = pdsch(7, 22, layers=4, qam=0, dmrs_type=1, ports=[2, 3, 4, 5],
                           cdm_no_data=3)
            text = ("DMRS type 2 on port 1002 over 18 RBs from RB 3, and on ports 1002 to 1005 "
                    "over 22 RBs from RB 7")
        return TrackCase(name="e2e_track_xcorr_type%d" % (dmrs_type + 1), n_rb=42,
                         slots=[first, second] * 2,
                         channel=Channel(delay_spread_ns=100.0, snr_db=30.0, cfo_hz=-146.0),
                         nco_error_hz=146.0, regs=_zero_gains(),
                         notes=[text + ", QPSK, DMRS at symbols 2 and 11,",
                                "a carrier offset of -146 Hz that the NCO leaves in, both loops "
                                "on with zero gains, the records of slots 40 and 41 carry the "
                                "residual CFO of slots 38 and 39"])
    return make


CASE_TYPES = {
    "e2e_track": _tracked,
    "e2e_track_tdd": _tracked_tdd,
    "e2e_track_enable": _track_enable,
    "e2e_track_disable": _track_disable,
    "e2e_track_bw": _track_bandwidth,
    "e2e_track_dmrs_slip": _track_dmrs_slip,
    "e2e_track_soft_reset": lambda: _track_reset("soft"),
    "e2e_track_hard_reset": lambda: _track_reset("hard"),
    "e2e_track_backoff_min": _track_backoff_min,
    "e2e_track_xcorr_type1": _track_xcorr(0),
    "e2e_track_xcorr_type2": _track_xcorr(1),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_type", nargs="?", help="case type, see --list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="case directory to write")
    parser.add_argument("--list", action="store_true", help="list the case types")
    args = parser.parse_args()
    if args.list or not args.case_type:
        for name in CASE_TYPES:
            print(name)
        return 0
    if args.case_type not in CASE_TYPES:
        parser.error("unknown case type %s" % args.case_type)
    if not args.out:
        parser.error("--out is required")
    start = time.time()
    print("track_cases: %s seed %d into %s" % (args.case_type, args.seed, args.out))
    case, summary = build(CASE_TYPES[args.case_type](), args.seed)
    write_case(args.out, case)
    print("track_cases: %s done in %.1f s, %d records, %d LLR lines"
          % (args.case_type, time.time() - start, len(summary["record_lines"]),
             len(summary["llr_lines"])))
    return 0


if __name__ == "__main__":
    sys.exit(main())
