#!/usr/bin/env python3
"""Make an end-to-end case directory of a named type from a seed."""

import argparse
import copy
import os
import sys
import time
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pxo_model.case import Case, Descriptor, Scenario, replayed, write_case  # noqa: E402
from pxo_model.common import (f0_phase_word, slot_vectors, symbol_offset)  # noqa: E402
from pxo_model.front import run_front  # noqa: E402
from pxo_model.records import descriptor_errors  # noqa: E402
from pxo_model.top import ReplayChest, run_back  # noqa: E402
from pxo_model.wavegen import Channel, WaveConfig, generate  # noqa: E402

CARRIER_RBS = {512: 24, 1024: 51, 2048: 106, 4096: 273}
RING_BASE = 0x10000
RING_SIZE = 256
QUEUE_DEPTH = 16
FRAME_SLOTS = 20

# Last LLR of a slot within 60 us of its last sample, in clocks of 368.64 MHz
LATENCY_LIMIT = 22118


@dataclass
class TimedPush:
    """A descriptor pushed ``delay`` vectors after the start of symbol ``sym`` of case slot
    ``slot`` (counted from 0). It is meant for case slot ``target`` (``slot`` by default),
    and the waveform carries it when ``on_air`` is set."""

    slot: int
    sym: int
    desc: Descriptor
    delay: int = 0
    target: int = None
    on_air: bool = True


@dataclass
class BackCase:
    """Parameters of one end-to-end case.

    slots: one list of descriptors per slot, pushed before enable; abs_slot and tag are
    filled in. extra: descriptors pushed before enable but not carried by the waveform
    (their abs_slot is kept). timed: TimedPush list. sink: scenario sink arguments.
    drift_ppm: sampling offset of the channel, with DRIFT written to match.
    reads: (slot, sym) points at which the MEAS_* and SEL_* registers are read and compared
    with the model, which must lie before the first DMRS symbol of slot ``slot``, so that
    they hold the last occasion and the choice of the descriptor before. classes: a function
    (back, wave) giving the lines of expect_llr_classes.txt.
    """

    name: str
    n_fft: int = 512
    n_rb: int = None
    first_slot: int = 7
    slots: list = field(default_factory=list)
    extra: list = field(default_factory=list)
    timed: list = field(default_factory=list)
    grid_offset: int = 211
    backoff: int = 8
    pace: int = 3
    channel: Channel = field(default_factory=lambda: Channel(delay_spread_ns=300.0,
                                                             doppler_hz=100.0, snr_db=30.0))
    backoff_db: float = 15.0
    ssb: list = None
    sink: tuple = ("ready",)
    axi: tuple = None
    drift: int = None
    llr_scale: int = None
    noise_floor: int = None
    wiener_set: int = None
    notes: list = field(default_factory=list)
    same_antennas: list = field(default_factory=list)
    report: object = None
    reads: list = field(default_factory=list)
    classes: object = None


def pdsch(rb_start, rb_count, layers=1, qam=3, dmrs_type=0, dmrs_double=0,
          dmrs_sym_mask=(1 << 2) | (1 << 11), cdm_no_data=2, ports=None, sym_start=0,
          sym_count=14, n_id=501, n_scid=0, ssb=None, rm=None, ref_rb=0, prg_size=0, time_mode=0):
    """A descriptor template. ``ssb`` is (rb_start, rb_count, sym_mask)."""
    desc = Descriptor(rb_start=rb_start, rb_count=rb_count, sym_start=sym_start,
                      sym_count=sym_count, layers=layers, qam=qam, dmrs_type=dmrs_type,
                      dmrs_double=dmrs_double, cdm_no_data=cdm_no_data,
                      dmrs_sym_mask=dmrs_sym_mask,
                      ports=list(ports) if ports is not None else [0, 1, 2, 3][:layers]
                      + [0] * (4 - layers), n_id=n_id, n_scid=n_scid, ref_rb=ref_rb,
                      prg_size=prg_size, time_mode=time_mode)
    if ssb is not None:
        desc.ssb_rb_start, desc.ssb_rb_count, desc.ssb_sym_mask = ssb
    if rm is not None:
        for p, pattern in enumerate(rm):
            desc.rm[p] = dict(pattern)
    return desc


def same_antennas(wave, slot, n_fft):
    """Give antenna 1 the samples of antenna 0 over case slot ``slot``."""
    start = wave.slots[slot]["start"]
    stop = min(start + slot_vectors(n_fft), wave.re.shape[1])
    wave.re[1, start:stop] = wave.re[0, start:stop]
    wave.im[1, start:stop] = wave.im[0, start:stop]


def symbol_vector(params, slot, sym):
    """Vector of the first sample of symbol ``sym`` of case slot ``slot`` (no slips)."""
    return params.grid_offset + slot * slot_vectors(params.n_fft) + symbol_offset(params.n_fft, sym)


def build(params, seed, progress=print, chest_dump=None):
    """Generate the waveform, run the front-end and back-end models and assemble the Case."""
    n_fft = params.n_fft
    n_rb = params.n_rb or CARRIER_RBS[n_fft]
    f0_phase = f0_phase_word(3.5e9, n_fft)
    tag = 0x10
    slots = []
    for k, template in enumerate(params.slots):
        descs = []
        for desc in template:
            desc = copy.deepcopy(desc)
            desc.abs_slot = (params.first_slot + k) % 20480
            desc.tag = tag
            tag += 1
            descs.append(desc)
        slots.append(descs)
    extra = []
    for desc in params.extra:
        desc = copy.deepcopy(desc)
        desc.tag = tag
        tag += 1
        extra.append(desc)
    timed = []
    for push in sorted(params.timed, key=lambda p: symbol_vector(params, p.slot, p.sym) + p.delay):
        desc = copy.deepcopy(push.desc)
        target = push.slot if push.target is None else push.target
        desc.abs_slot = (params.first_slot + target) % 20480
        desc.tag = tag
        tag += 1
        timed.append((symbol_vector(params, push.slot, push.sym) + push.delay, push, desc))
        if push.on_air:
            slots[target].append(desc)
    on_air = [[d for d in descs] for descs in slots]
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=params.first_slot,
                               slots=on_air, f0_phase=f0_phase, lead=params.grid_offset,
                               tail=n_fft, ssb=params.ssb, channel=params.channel,
                               backoff_db=params.backoff_db, seed=seed), progress=progress)
    for k in params.same_antennas:
        same_antennas(wave, k, n_fft)

    # Scenario: configuration, pushes, enable, timed pushes, end
    scenario = Scenario()
    scenario.note("End-to-end case %s, seed %d" % (params.name, seed))
    channel = params.channel
    scenario.note("FFT %d, %d RB, first slot %d, %d slots, pace %d, back-off %d"
                  % (n_fft, n_rb, params.first_slot, len(slots), params.pace, params.backoff))
    scenario.note("channel rms delay %.1f ns, Doppler %g Hz, SCO %g ppm, SNR %s dB"
                  % (wave.rms_delay_ns, channel.doppler_hz, channel.sco_ppm,
                     "none" if channel.snr_db is None else "%g" % channel.snr_db))
    for line in params.notes:
        scenario.note(line)
    scenario.carrier(n_fft, n_rb, f0_phase, 0)
    scenario.ingress(1, 0x1000, 0)
    scenario.timing(params.grid_offset, params.backoff)
    scenario.abs_slot(params.first_slot)
    for name, value in (("drift", params.drift), ("llr_scale", params.llr_scale),
                        ("noise_floor", params.noise_floor), ("chest", params.wiener_set)):
        if value is not None:
            scenario.add(name, value & 0xFFFF if name != "chest" else value)
    scenario.ring(RING_BASE, RING_SIZE)
    scenario.pace(params.pace)
    if params.sink != ("ready",):
        scenario.add("sink", *params.sink)
    if params.axi is not None:
        scenario.add("axi", *params.axi)
    timed_descs = [desc for _, _, desc in timed]
    for desc in extra + [d for descs in slots for d in descs]:
        errors = descriptor_errors(desc, n_rb)
        if errors:
            raise ValueError("descriptor for slot %d tag %02x breaks the checks: %s"
                             % (desc.abs_slot, desc.tag, ", ".join(errors)))
    for desc in extra + [d for descs in slots for d in descs if d not in timed_descs]:
        scenario.desc(desc, comment="slot %d tag %02x" % (desc.abs_slot, desc.tag))
    scenario.enable()
    for vector, push, desc in timed:
        scenario.wait(vector, comment="slot %d symbol %d"
                      % ((params.first_slot + push.slot) % 20480, push.sym))
        scenario.desc(desc, comment="slot %d tag %02x" % (desc.abs_slot, desc.tag))
    if params.reads and timed:
        raise ValueError("register reads and timed pushes are not combined")
    read_points = []
    for slot, sym in params.reads:
        if any(sym >= min(d.dmrs_symbols()) for d in slots[slot]) or slot == 0:
            raise ValueError("read at slot %d symbol %d is not before the slot's first DMRS symbol"
                             % (slot, sym))
        scenario.wait(symbol_vector(params, slot, sym),
                      comment="slot %d symbol %d" % ((params.first_slot + slot) % 20480, sym))
        first = len(scenario.commands)
        for address in READ_MASKS:
            scenario.reg(address, 0, READ_MASKS[address])
        read_points.append((slot, first))
    scenario.end()

    # Expected files from the bit-true model
    front = run_front(scenario, wave.re, wave.im, progress=progress)
    chest = ReplayChest(chest_dump) if chest_dump else None
    if chest is None:
        back = run_back(scenario, front, progress=progress)
    else:
        back = run_back(scenario, front, chest=chest, progress=progress)
    if params.report is not None:
        params.report(back, wave, progress)
    for slot, first in read_points:
        fill_reads(scenario, first, back.chest, (params.first_slot + slot) % 20480, progress)
    classes = params.classes(back, wave) if params.classes else None
    for choice in back.chest.choices if hasattr(back.chest, "choices") else []:
        progress("chest: slot %d tag %02x used Wiener set %d, chose set %d for the next slot "
                 "(m %d, %s window)" % (choice["abs_slot"], choice["tag"], choice["used"],
                                        choice["chosen"], choice["m"],
                                        "narrow" if choice["narrow"] else "wide"))
    case = Case(scenario=scenario, re=wave.re, im=wave.im, expect_llr=back.llr_lines,
                expect_records=back.record_lines, expect_fft_reb=front.fft_reb_lines(),
                expect_chest_mmse=None if chest else back.chest_lines,
                expect_wset=back.wset_lines, expect_llr_classes=classes)
    return case, dict(wave=wave, front=front, back=back)


# Masks of the measurement and set-choice registers a read compares
READ_MASKS = {0x100: 0xFF037FFF, 0x104: 0x7FF, 0x108: 0xFFFFFFFF, 0x10C: 0xFFFFFFFF,
              0x110: 0xFFFFFFFF, 0x114: 0xFFFFFFFF, 0x118: 0xFFFFFFFF, 0x11C: 0xFFFFFFFF,
              0x120: 0xFFFFFFFF, 0x124: 0xFFFFFFFF, 0x128: 0xFF, 0x148: 0x7FFFFF1F,
              0x14C: 0xFFFFFFFF, 0x150: 0xFFFFFFFF}
READ_NAMES = {0x100: "MEAS_INFO", 0x104: "MEAS_COUNT", 0x108: "MEAS_POWER0",
              0x10C: "MEAS_POWER1", 0x110: "MEAS_POWER2", 0x114: "MEAS_POWER3",
              0x118: "MEAS_CORR_RE", 0x11C: "MEAS_CORR_IM", 0x120: "MEAS_NV01",
              0x124: "MEAS_NV23", 0x128: "MEAS_NV_EXP", 0x148: "SEL_STATUS",
              0x14C: "SEL_DS_MEAS", 0x150: "SEL_DS_CORR"}


def fill_reads(scenario, first, chest, abs_slot, progress):
    """Put the model's register values into the reads placed at ``first``: the report of the
    last occasion and the last choice, both from the last descriptor before slot
    ``abs_slot``."""
    from pxo_model.chest import meas_registers, sel_registers

    def before(entry):
        return 0 < (abs_slot - entry["abs_slot"]) % 20480 < 10240

    meas = [m for m in chest.meas if before(m)]
    choices = [c for c in chest.choices if before(c)]
    if not meas or not choices:
        raise ValueError("no measurement before slot %d to read" % abs_slot)
    values = dict(meas_registers(meas[-1]))
    values.update(sel_registers(choices[-1]))
    for k, address in enumerate(READ_MASKS):
        command, args, _ = scenario.commands[first + k]
        if command != "read" or args[0] != address:
            raise ValueError("register read %d is not in its place" % k)
        scenario.commands[first + k] = ("read", [address, values[address], READ_MASKS[address]],
                                        READ_NAMES[address])
    progress("reads: before slot %d: MEAS of slot %d occasion %d (nv %s, nv_exp %d), SEL from "
             "slot %d (set %d, m %d)" % (abs_slot, meas[-1]["abs_slot"], meas[-1]["occ"],
                                        list(int(x) for x in meas[-1]["nv"]), meas[-1]["nv_exp"],
                                        choices[-1]["abs_slot"], choices[-1]["chosen"],
                                        choices[-1]["m"]))


def load_maps(time_mode=0):
    """Full-load RE maps: the example slot, type 2 with data on the third CDM group, and
    double-symbol DMRS at symbols 10 and 11 with data in the DMRS symbols."""
    common = dict(layers=4, qam=3, sym_start=2, sym_count=12, prg_size=2, time_mode=time_mode)
    return [
        ("type 1 at symbols 2 and 11, two CDM groups without data",
         pdsch(0, 273, **common)),
        ("type 2 at symbols 2 and 11, data on the third CDM group",
         pdsch(0, 273, dmrs_type=1, cdm_no_data=2, **common)),
        ("type 1 double symbol at 2-3 and 10-11, data on the second CDM group",
         pdsch(0, 273, dmrs_double=1, dmrs_sym_mask=(3 << 2) | (3 << 10), cdm_no_data=1,
               ports=[0, 1, 4, 5], **common)),
    ]


def build_load(seed, time_mode=0, n_slots=40, first_slot=100, sink_seed=61, limit=LATENCY_LIMIT,
               progress=print):
    """Full four-layer load on a 4,096-point carrier for ``n_slots`` slots.

    The waveform holds one frame of 20 slots and the case replays it, which keeps the DMRS of
    every slot right because the sequence depends only on the slot number inside the frame.
    Slot k carries RE map (k mod 20) mod 3. Sixteen descriptors are pushed before enable and one
    more early in every slot, so the queue stays full. Every slot is compared by LLR count and
    checksum, every record exactly, and the latency of every slot is checked against ``limit``
    clocks (0 reports it only)."""
    if first_slot % FRAME_SLOTS:
        raise ValueError("the replayed frame must start at slot 0 of a frame")
    n_fft = 4096
    n_rb = CARRIER_RBS[n_fft]
    per_slot = slot_vectors(n_fft)
    grid_offset = 0
    backoff = 100
    f0_phase = f0_phase_word(3.5e9, n_fft)
    maps = load_maps(time_mode)
    channel = Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=35.0)

    descs = []
    for k in range(n_slots):
        desc = copy.deepcopy(maps[(k % FRAME_SLOTS) % len(maps)][1])
        desc.abs_slot = (first_slot + k) % 20480
        desc.tag = (0x10 + k) & 0xFF
        descs.append(desc)
    for desc in descs:
        errors = descriptor_errors(desc, n_rb)
        if errors:
            raise ValueError("load descriptor breaks the checks: %s" % ", ".join(errors))
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=first_slot,
                               slots=[[d] for d in descs[:FRAME_SLOTS]], f0_phase=f0_phase,
                               lead=0, tail=0, channel=channel, backoff_db=15.0, seed=seed),
                    progress=progress)
    if wave.re.shape[1] != FRAME_SLOTS * per_slot:
        raise ValueError("frame waveform has %d vectors" % wave.re.shape[1])

    # Scenario: queue filled before enable, one push early in every slot
    scenario = Scenario()
    scenario.note("Full-load case, seed %d: %d slots of four layers of 256QAM on 273 RB, FFT 4096"
                  % (seed, n_slots))
    scenario.note("one frame of 20 slots replayed, %s, sink stalls 30%% of cycles on seed %d"
                  % ("INTERP" if time_mode else "HOLD", sink_seed))
    for k, (text, _) in enumerate(maps):
        scenario.note("RE map %d: %s" % (k, text))
    scenario.note("channel rms delay %.1f ns, Doppler %g Hz, SNR %g dB"
                  % (wave.rms_delay_ns, channel.doppler_hz, channel.snr_db))
    scenario.carrier(n_fft, n_rb, f0_phase, 0)
    scenario.ingress(1, 0x1000, 0)
    scenario.timing(grid_offset, backoff)
    scenario.abs_slot(first_slot)
    scenario.ring(RING_BASE, RING_SIZE)
    scenario.pace(3)
    scenario.add("sink", "random", 30, sink_seed)
    scenario.replay(grid_offset + n_slots * per_slot + 1024)
    scenario.latency(limit)
    for desc in descs[:QUEUE_DEPTH]:
        scenario.desc(desc, comment="slot %d tag %02x" % (desc.abs_slot, desc.tag))
    scenario.enable()
    for k, desc in enumerate(descs[QUEUE_DEPTH:]):
        scenario.wait(grid_offset + k * per_slot + 2000,
                      comment="slot %d started" % ((first_slot + k) % 20480))
        scenario.desc(desc, comment="slot %d tag %02x" % (desc.abs_slot, desc.tag))
    scenario.end()

    # Expected counts, checksums and records from the bit-true model
    re, im = replayed(scenario, wave.re, wave.im)
    front = run_front(scenario, re, im, progress=progress, light=True)
    del re, im
    back = run_back(scenario, front, progress=progress, sums=True, reuse=True, dumps=False)
    del front
    if len(back.slots) != n_slots:
        raise ValueError("%d of %d slots dispatched in the model" % (len(back.slots), n_slots))
    case = Case(scenario=scenario, re=wave.re, im=wave.im, expect_llr=back.llr_lines,
                expect_records=back.record_lines)
    return case, dict(wave=wave, back=back)


# Case types

def _one_layer(qam, n_fft, snr_db, prg_size=0, wiener_set=0, llr_scale=None, noise_floor=None):
    def make():
        n_rb = CARRIER_RBS[n_fft]
        notes = ["one layer of %s at %g dB, DMRS type 1 at symbols 2 and 11, two CDM groups "
                 "without data, PRG %s, Wiener set %d"
                 % (("QPSK", "16QAM", "64QAM", "256QAM")[qam], snr_db,
                    ("2 RB", "4 RB", "wideband")[prg_size], wiener_set)]
        if llr_scale or noise_floor:
            notes.append("LLR_SCALE %s, NOISE_FLOOR %s" % (llr_scale, noise_floor))
        return BackCase(name="e2e_1l_%d" % qam, n_fft=n_fft,
                        slots=[[pdsch(0, n_rb, layers=1, qam=qam, prg_size=prg_size)]] * 2,
                        channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=snr_db),
                        wiener_set=wiener_set, llr_scale=llr_scale, noise_floor=noise_floor,
                        notes=notes)
    return make


def _layers(count):
    def make():
        qam = {2: 1, 3: 2, 4: 3}[count]
        return BackCase(name="e2e_%dl" % count, n_fft=512,
                        slots=[[pdsch(0, 24, layers=count, qam=qam)]] * 2,
                        channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=35.0),
                        notes=["%d layers on ports 1000 to %d" % (count, 999 + count)])
    return make


def _type2_double():
    desc = pdsch(2, 20, layers=4, qam=2, dmrs_type=1, dmrs_double=1,
                 dmrs_sym_mask=(3 << 2) | (3 << 10), cdm_no_data=3, ports=[0, 1, 6, 7],
                 sym_start=2, sym_count=12, n_id=77, n_scid=1)
    return BackCase(name="e2e_type2_double", n_fft=512, slots=[[desc]] * 2,
                    channel=Channel(delay_spread_ns=100.0, doppler_hz=100.0, snr_db=35.0),
                    notes=["DMRS type 2, double symbol at 2-3 and 10-11, ports 1000, 1001, 1006 "
                           "and 1007, three CDM groups without data"])


def _type1_double():
    desc = pdsch(0, 24, layers=4, qam=1, dmrs_type=0, dmrs_double=1,
                 dmrs_sym_mask=(3 << 3) | (3 << 9), cdm_no_data=1, ports=[0, 1, 4, 5])
    return BackCase(name="e2e_type1_double", n_fft=512, slots=[[desc]] * 2,
                    notes=["DMRS type 1, double symbol at 3-4 and 9-10, ports with time-domain "
                           "covers, data in the DMRS symbols"])


def _positions():
    desc = pdsch(0, 51, layers=2, qam=2, dmrs_sym_mask=(1 << 2) | (1 << 5) | (1 << 8) | (1 << 11),
                 cdm_no_data=2, ports=[0, 2, 0, 0])
    return BackCase(name="e2e_positions", n_fft=1024, slots=[[desc]] * 2,
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=30.0),
                    notes=["four occasions at 2, 5, 8 and 11, two layers in two CDM groups"])


def _ssb_rm():
    trs = dict(enable=1, rb_start=0, rb_count=51, rb_period=1, sc_mask=0x111,
               sym_mask=(1 << 5) | (1 << 9))
    zp = dict(enable=1, rb_start=3, rb_count=40, rb_period=3, sc_mask=0x00F, sym_mask=1 << 12)
    desc = pdsch(0, 51, layers=2, qam=3, ssb=(16, 20, 0xF << 4), rm=[trs, zp],
                 dmrs_sym_mask=(1 << 2) | (1 << 11), cdm_no_data=2)
    return BackCase(name="e2e_ssb_rm", n_fft=1024, slots=[[desc]] * 2,
                    ssb=[(16, 20, 0xF << 4, 1.0)] * 2,
                    notes=["SSB in RBs 16 to 35 of symbols 4 to 7, a TRS-like pattern on every "
                           "fourth subcarrier of symbols 5 and 9, a ZP pattern every third RB"])


def _rm_offset():
    # Patterns that start before the allocation, so that each one's first RB in it depends on
    # the period, with a period of 0 (taken as 1) and one of 15
    patterns = [dict(enable=1, rb_start=0, rb_count=24, rb_period=3, sc_mask=0x003,
                     sym_mask=(1 << 3) | (1 << 4)),
                dict(enable=1, rb_start=2, rb_count=10, rb_period=4, sc_mask=0x0F0,
                     sym_mask=1 << 6),
                dict(enable=1, rb_start=1, rb_count=23, rb_period=0, sc_mask=0x800,
                     sym_mask=1 << 8),
                dict(enable=1, rb_start=4, rb_count=20, rb_period=15, sc_mask=0xFFF,
                     sym_mask=1 << 13)]
    desc = pdsch(5, 19, layers=2, qam=1, rm=patterns, cdm_no_data=2)
    return BackCase(name="e2e_rm_offset", n_fft=512, slots=[[desc]] * 2,
                    notes=["four rate-matching patterns from RBs 0, 2, 1 and 4 with periods "
                           "3, 4, 0 and 15 over an allocation from RB 5"])


def _far_groups():
    # No layer in CDM group 0, so the DMRS walk starts at the first RE of a later group
    type1 = pdsch(3, 12, layers=2, qam=2, cdm_no_data=2, ports=[2, 3, 0, 0])
    type2 = pdsch(3, 12, layers=2, qam=2, dmrs_type=1, cdm_no_data=3, ports=[4, 5, 0, 0])
    type2_mid = pdsch(3, 12, layers=1, qam=1, dmrs_type=1, cdm_no_data=2, ports=[3, 0, 0, 0])
    return BackCase(name="e2e_far_groups", n_fft=512, slots=[[type1], [type2], [type2_mid]],
                    notes=["type 1 on ports 1002 and 1003, type 2 on ports 1004 and 1005, "
                           "type 2 on port 1003"])


def _chest_edges():
    # Type 2 with PRG size 4, two RBs split by a PRG boundary so that no noise window fits, a
    # PDSCH that ends before the last occasion's group would, and a DMRS occasion at symbol 13.
    # The group of that last occasion serves no RE, so it streams no channel sets.
    type2_prg4 = pdsch(3, 12, layers=2, qam=2, dmrs_type=1, prg_size=1)
    split = pdsch(5, 2, layers=1, qam=1, prg_size=0)
    short = pdsch(2, 16, layers=2, qam=1, sym_start=1, sym_count=10,
                  dmrs_sym_mask=(1 << 2) | (1 << 7), time_mode=1)
    last_symbol = pdsch(0, 24, layers=1, qam=2, dmrs_sym_mask=(1 << 2) | (1 << 13))
    return BackCase(name="e2e_chest_edges", n_fft=512,
                    slots=[[type2_prg4], [split], [short], [last_symbol]],
                    notes=["type 2 with PRG size 4, two RBs across a PRG boundary (no noise "
                           "window), INTERP on symbols 1 to 10 with DMRS at 2 and 7, DMRS at "
                           "symbols 2 and 13 as the last slot"])


def _bwp():
    slots = [[pdsch(0, 24, layers=1, qam=0)],
             [pdsch(4, 12, layers=4, qam=3, sym_start=0, dmrs_sym_mask=(1 << 2) | (1 << 9))],
             [pdsch(10, 14, layers=2, qam=1, dmrs_type=1, cdm_no_data=2, ports=[0, 2, 0, 0]),
              pdsch(0, 10, layers=3, qam=2, dmrs_type=1, cdm_no_data=3, ports=[0, 1, 4, 0])],
             [pdsch(2, 20, layers=3, qam=2, sym_start=0, dmrs_sym_mask=1 << 2, cdm_no_data=2,
                    time_mode=1)]]
    return BackCase(name="e2e_bwp", n_fft=512, slots=slots,
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=30.0),
                    notes=["back-to-back slots changing layer count, RB range, DMRS type and "
                           "modulation, two PDSCHs in one slot, PDSCH from symbol 0, INTERP "
                           "requested in the last slot"])


def _sink(kind):
    def make():
        params = _layers(4)()
        params.name = "e2e_sink_%s" % kind
        params.slots = [[pdsch(0, 24, layers=4, qam=3)]] * 3
        if kind == "random":
            params.sink = ("random", 30, 77)
            params.axi = (3, 5, 7)
            params.notes = ["sink ready 70% of cycles on seed 77, AXI delays"]
        else:
            params.sink = ("periodic", 3000, 4000)
            params.notes = ["sink ready 3,000 cycles then held 4,000, repeatedly"]
        return params
    return make


def _sco():
    n_fft = 512
    ppm = 10.0
    drift = int(round(ppm * 1e-6 * 137 * n_fft / 128 * 2 ** 16))
    return BackCase(name="e2e_sco", n_fft=n_fft, slots=[[pdsch(0, 24, layers=2, qam=2)]] * 3,
                    channel=Channel(delay_spread_ns=100.0, doppler_hz=100.0, snr_db=35.0,
                                    sco_ppm=ppm),
                    drift=drift,
                    notes=["sampling offset of %g ppm, DRIFT %d (2^-16 sample per normal symbol)"
                           % (ppm, drift)])


def _drift_max():
    # The largest DRIFT turns the band edges by more than a turn over a slot, so the rotation
    # passes through every quadrant. The channel has no sampling offset to match it.
    return BackCase(name="e2e_drift_max", n_fft=512, slots=[[pdsch(0, 24, layers=2, qam=1)]] * 2,
                    channel=Channel(delay_spread_ns=100.0, doppler_hz=100.0, snr_db=35.0),
                    drift=32767,
                    notes=["DRIFT 32,767 (half a sample per normal symbol) without a matching "
                           "sampling offset"])


def _sib1():
    desc = pdsch(4, 16, layers=1, qam=0, cdm_no_data=2, n_id=301, ref_rb=-4,
                 dmrs_sym_mask=(1 << 2) | (1 << 7) | (1 << 11))
    return BackCase(name="e2e_sib1", n_fft=512, slots=[[desc]] * 2,
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=5.0),
                    notes=["SIB1-like PDSCH in CORESET 0 from carrier RB 4, ref_rb -4, "
                           "N_ID 301, QPSK at 5 dB"])


def _clamp():
    return BackCase(name="e2e_clamp", n_fft=512,
                    slots=[[pdsch(0, 24, layers=4, qam=3, prg_size=2)]] * 3,
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=0.0, snr_db=None),
                    noise_floor=0,
                    notes=["four layers without noise and NOISE_FLOOR 0, so that badly "
                           "conditioned subcarriers clamp pivots and the records count them"])


def re_flags(slot, per_layer=False):
    """Per data RE of a dispatched slot, whether its weight set is flagged, or with
    ``per_layer`` the flagged pivots (re_count, layers)."""
    from pxo_model.eq import hold_group

    eq = slot.eq
    group = np.array([hold_group(slot.desc, l) for l in eq.sym], dtype=np.int64)
    offset = eq.sc - 12 * slot.desc.rb_start
    if per_layer:
        layers = eq.sinr.shape[1]
        return np.array([slot.weights[g].flagged[o, :layers] for g, o in zip(group, offset)],
                        dtype=bool).reshape(-1, layers)
    return np.array([slot.weights[g].clamp[o] for g, o in zip(group, offset)], dtype=bool)


def class_lines(tag, classes):
    """``range`` lines for the runs of equal class in a per-LLR class array (-1 for none)."""
    lines = []
    edges = np.flatnonzero(np.diff(classes)) + 1
    starts = np.concatenate([[0], edges])
    stops = np.concatenate([edges, [classes.size]])
    for start, stop in zip(starts, stops):
        if classes[start] >= 0:
            lines.append("range %02x %d %d %d" % (tag, classes[start], start, stop - start))
    return lines


def same_antennas_figures(back, wave):
    """Per slot of the identical-antennas case: flags, reported and measured SINR per layer
    over the REs with flagged and with unflagged sets, and the mean |LLR| of each."""
    from pxo_model.eq import hold_group

    out = []
    for k, slot in enumerate(back.slots):
        eq = slot.eq
        x = wave.slots[k]["txs"][0].symbols
        z = (eq.z_re + 1j * eq.z_im) / 4096.0
        group = np.array([hold_group(slot.desc, l) for l in eq.sym])
        offset = eq.sc - 12 * slot.desc.rb_start
        flag = np.array([slot.weights[g].clamp[o] for g, o in zip(group, offset)], dtype=bool)
        qm = eq.llr_count // max(eq.re_count * slot.desc.layers, 1)
        llr = np.abs(eq.llrs.reshape(eq.re_count, -1)).astype(float)
        figures = dict(sets=sum(w.clamp.size for w in slot.weights),
                       flagged_sets=int(sum(w.clamp.sum() for w in slot.weights)),
                       clamp_count=slot.clamp_count, qm=qm)
        for name, pick in (("flagged", flag), ("unflagged", ~flag)):
            if not pick.any():
                figures[name] = None
                continue
            err = np.mean(np.abs(z[pick] - x[pick]) ** 2, axis=0)

            # Reported SINR as the measured one is formed, from the mean error power 1 / SINR
            with np.errstate(divide="ignore"):
                reported_err = np.mean(16.0 / eq.sinr[pick], axis=0)
                figures[name] = dict(res=int(pick.sum()),
                                     measured_db=10 * np.log10(1 / err),
                                     reported_db=10 * np.log10(1 / reported_err),
                                     mean_llr=float(llr[pick].mean()))

            # The same per layer over the REs whose set reports that layer above 0
            live_measured = np.full(err.shape, np.nan)
            live_reported = np.full(err.shape, np.nan)
            live = np.zeros(err.shape, dtype=np.int64)
            for v in range(err.size):
                keep = pick & (eq.sinr[:, v] > 0)
                live[v] = int(keep.sum())
                if keep.any():
                    live_measured[v] = 10 * np.log10(1 / np.mean(np.abs(z[keep, v] - x[keep, v]) ** 2))
                    live_reported[v] = 10 * np.log10(1 / np.mean(16.0 / eq.sinr[keep, v]))
            figures[name].update(live_res=live, live_measured_db=live_measured,
                                 live_reported_db=live_reported)
        out.append(figures)
    return out


def _report_same_antennas(back, wave, progress):
    for k, figures in enumerate(same_antennas_figures(back, wave)):
        progress("same antennas: slot %d: %d of %d sets flagged, clamp count %d"
                 % (k, figures["flagged_sets"], figures["sets"], figures["clamp_count"]))
        for name in ("flagged", "unflagged"):
            f = figures[name]
            if f is None:
                continue
            progress("same antennas: slot %d: %s REs %d, SINR per layer measured %s dB, "
                     "reported %s dB, mean |LLR| %.1f"
                     % (k, name, f["res"], np.round(f["measured_db"], 1),
                        np.round(f["reported_db"], 1), f["mean_llr"]))
            progress("same antennas: slot %d: %s REs with the layer reported above 0: %s, "
                     "measured %s dB, reported %s dB"
                     % (k, name, [int(x) for x in f["live_res"]], np.round(f["live_measured_db"], 1),
                        np.round(f["live_reported_db"], 1)))


# Flagged LLRs average at most this share of the four-antenna slot's
FLAGGED_LLR_SHARE = 0.25


def _same_antennas_classes(back, wave):
    """Magnitude classes of the identical-antennas case. In the second slot, the layers of
    flagged pivots of flagged sets (class 3), the other layers of flagged sets (class 0) and
    the unflagged sets (class 1), and every RE of the four-antenna first slot (class 2). The
    MMSE page gives a flagged pivot's layer an SINR of 0 and so LLRs of 0. The other layers
    of flagged sets must average at most a quarter of the first slot's magnitude. The model's
    own LLRs must meet both."""
    normal, same = back.slots
    flags = re_flags(same)
    lost = re_flags(same, per_layer=True) & flags[:, None]
    qm = same.eq.llr_count // max(same.eq.re_count * lost.shape[1], 1)
    if not flags.any() or not lost.any():
        raise ValueError("no RE of the slot with identical antennas has a flagged set")
    if same.clamp_count != int(sum(w.clamp.sum() for w in same.weights)):
        raise ValueError("the record counts %d of %d flagged sets"
                         % (same.clamp_count, sum(w.clamp.sum() for w in same.weights)))
    per_layer = np.where(lost, 3, np.where(flags[:, None], 0, 1))
    classes = np.repeat(per_layer, qm, axis=1).reshape(-1)
    llrs = np.abs(same.eq.llrs)
    reference = np.abs(normal.eq.llrs).mean()
    share = llrs[classes == 0].mean() / reference
    print("classes: %d LLRs of flagged pivots' layers, largest |LLR| %d; other layers of "
          "flagged sets mean |LLR| %.2f, %.3f of the four-antenna slot's %.2f, limit %.2f"
          % ((classes == 3).sum(), llrs[classes == 3].max(), llrs[classes == 0].mean(), share,
             reference, FLAGGED_LLR_SHARE))
    if llrs[classes == 3].max() != 0:
        raise ValueError("the model gives a flagged pivot's layer a non-zero LLR")
    if share > FLAGGED_LLR_SHARE:
        raise ValueError("the model's flagged LLRs are not small: share %.3f" % share)
    lines = class_lines(same.desc.tag, classes)
    lines += class_lines(normal.desc.tag, np.full(normal.eq.llr_count, 2, dtype=np.int64))
    lines += ["count %d %d" % (c, int((classes == c).sum())) for c in (0, 1, 3)]
    lines.append("count 2 %d" % normal.eq.llr_count)
    lines.append("abs_max 3 0")
    lines.append("ratio_max 0 2 %d" % int(FLAGGED_LLR_SHARE * 1000))
    return lines


def _same_antennas():
    return BackCase(name="e2e_same_antennas", n_fft=512,
                    slots=[[pdsch(0, 24, layers=4, qam=3)]] * 2,
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=0.0, snr_db=None),
                    noise_floor=0, same_antennas=[1], report=_report_same_antennas,
                    classes=_same_antennas_classes,
                    notes=["four layers without noise and NOISE_FLOOR 0, antenna 1 a copy of "
                           "antenna 0 in the second slot"])


def noise_ratios(back, wave):
    """Per measured occasion: (abs_slot, occ, estimate over true noise per antenna)."""
    out = []
    for meas in back.chest.meas:
        estimate = np.asarray(meas["nv"], dtype=float) * 2.0 ** meas["nv_exp"]
        out.append((meas["abs_slot"], meas["occ"], estimate / wave.noise_var_re))
    return out


# Expected noise estimate over the true noise of the channel-estimation page at 300 ns rms and
# 30 dB for the short windows of sets 0 to 3, by DMRS type, in dB
SHORT_NOISE_EXPECTED_DB = {0: 4.2, 1: 5.3}

# Each descriptor's figure is the mean over its two occasions and four antennas, 16 complex
# residuals, whose 99.9% point lies 2.7 dB above the mean for noise alone
SHORT_NOISE_SCATTER_DB = 2.7


def _report_short_noise(back, wave, progress):
    per_slot = {}
    for abs_slot, occ, ratio in noise_ratios(back, wave):
        per_slot.setdefault(abs_slot, []).append(ratio)
        progress("short noise: slot %d occasion %d: estimate over true noise %s dB per antenna"
                 % (abs_slot, occ, np.round(10 * np.log10(np.maximum(ratio, 1e-30)), 1)))
    for slot in back.slots:
        choice = next(c for c in back.chest.choices if c["abs_slot"] == slot.desc.abs_slot)
        if choice["used"] >= 4:
            raise ValueError("slot %d used set %d, the bound is given for sets 0 to 3"
                             % (slot.desc.abs_slot, choice["used"]))
        figure = 10 * np.log10(np.mean(per_slot[slot.desc.abs_slot]))
        limit = SHORT_NOISE_EXPECTED_DB[slot.desc.dmrs_type] + SHORT_NOISE_SCATTER_DB
        progress("short noise: slot %d, DMRS type %d, %d RB: estimate %.1f dB over the true noise, "
                 "page %.1f dB, limit %.1f dB" % (slot.desc.abs_slot, slot.desc.dmrs_type + 1,
                                                  slot.desc.rb_count, figure,
                                                  SHORT_NOISE_EXPECTED_DB[slot.desc.dmrs_type],
                                                  limit))
        if figure > limit:
            raise ValueError("slot %d: noise estimate %.1f dB above the true noise, limit %.1f dB"
                             % (slot.desc.abs_slot, figure, limit))


def _short_noise():
    type1 = pdsch(5, 1, layers=2, qam=2, prg_size=2)
    type2 = pdsch(9, 2, layers=2, qam=2, dmrs_type=1, prg_size=2)
    return BackCase(name="e2e_short_noise", n_fft=512, slots=[[type1], [type2], []],
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=30.0),
                    reads=[(1, 1), (2, 1)], report=_report_short_noise,
                    notes=["short noise windows at 30 dB: 1 RB of DMRS type 1, then 2 RB of type "
                           "2, two layers of 64QAM, the measurement and set-choice registers "
                           "read after each slot"])


def _interp_sco():
    n_fft = 512
    ppm = 10.0
    drift = int(round(ppm * 1e-6 * 137 * n_fft / 128 * 2 ** 16))
    desc = pdsch(0, 24, layers=2, qam=2, dmrs_sym_mask=(1 << 2) | (1 << 7) | (1 << 11),
                 time_mode=1)
    return BackCase(name="e2e_interp_sco", n_fft=n_fft, slots=[[desc]] * 2,
                    channel=Channel(delay_spread_ns=100.0, doppler_hz=100.0, snr_db=35.0,
                                    sco_ppm=ppm),
                    drift=drift,
                    notes=["INTERP with DMRS at 2, 7 and 11 and a sampling offset of %g ppm, "
                           "DRIFT %d" % (ppm, drift)])


def _auto_narrow_later():
    type2 = pdsch(0, 51, layers=1, qam=1, dmrs_type=1, time_mode=1)
    type1 = pdsch(0, 51, layers=1, qam=1, dmrs_type=0, time_mode=1)
    return BackCase(name="e2e_auto_narrow_later", n_fft=1024,
                    slots=[[type2], [type1], [type2]],
                    channel=Channel(delay_spread_ns=30.0, doppler_hz=100.0, snr_db=35.0),
                    report=_report_narrow_later,
                    notes=["automatic Wiener set at 30 ns rms and 35 dB on 51 RB: DMRS type 2, "
                           "then type 1, then type 2, so that a later descriptor of the other "
                           "type uses the narrow window chosen on type 2"])


def _report_narrow_later(back, wave, progress):
    """The narrow window must be chosen on a type 2 descriptor and used by the type 1
    descriptor after it, and the choice measured on each descriptor must follow the threshold
    of its own DMRS type."""
    from pxo_model.chest import SEL_DS_THR_RESET

    choices = back.chest.choices
    types = [slot.desc.dmrs_type for slot in back.slots]
    narrow_used = [k for k in range(1, len(choices))
                   if choices[k]["used"] >= 4 and types[k] != types[k - 1]]
    for k, choice in enumerate(choices):
        t_ds = [(SEL_DS_THR_RESET >> (16 * t)) & 0xFFFF for t in (0, 1)]
        power = choice["c_re"] ** 2 + choice["c_im"] ** 2
        verdict = ["narrow" if choice["p"] > 0 and power * 65536 >= t * choice["p"] ** 2
                   else "wide" for t in t_ds]
        progress("narrow later: slot %d type %d used set %d, chose %d (%s); the type 1 "
                 "threshold gives %s and the type 2 threshold %s"
                 % (choice["abs_slot"], types[k] + 1, choice["used"], choice["chosen"],
                    "narrow" if choice["narrow"] else "wide", verdict[0], verdict[1]))
    if not narrow_used:
        raise ValueError("no descriptor uses a narrow window chosen on a descriptor of the "
                         "other DMRS type")


def _interp(name, layers, qam, dmrs_type, mask, double=0, ports=None, cdm_no_data=2,
            delay=300.0, snr_db=30.0, slots=2, note=""):
    def make():
        desc = pdsch(0, 24, layers=layers, qam=qam, dmrs_type=dmrs_type, dmrs_double=double,
                     dmrs_sym_mask=mask, cdm_no_data=cdm_no_data, ports=ports, time_mode=1)
        return BackCase(name=name, n_fft=512, slots=[[desc]] * slots,
                        channel=Channel(delay_spread_ns=delay, doppler_hz=300.0, snr_db=snr_db),
                        notes=["INTERP, %d layers, DMRS type %d, %s" % (layers, dmrs_type + 1,
                                                                        note)])
    return make


def _interp_double():
    type1 = pdsch(0, 24, layers=4, qam=2, dmrs_type=0, dmrs_double=1,
                  dmrs_sym_mask=(3 << 2) | (3 << 10), cdm_no_data=2, ports=[0, 1, 4, 5],
                  time_mode=1)
    type2 = pdsch(2, 20, layers=4, qam=2, dmrs_type=1, dmrs_double=1,
                  dmrs_sym_mask=(3 << 2) | (3 << 10), cdm_no_data=3, ports=[0, 1, 6, 7],
                  sym_start=2, sym_count=12, time_mode=1)
    return BackCase(name="e2e_interp_double", n_fft=512, slots=[[type1], [type2]],
                    channel=Channel(delay_spread_ns=100.0, doppler_hz=300.0, snr_db=30.0),
                    notes=["INTERP with double-symbol DMRS at 2-3 and 10-11, type 1 with "
                           "time-domain covers, then type 2 with three CDM groups"])


def _interp_switch():
    hold_one = pdsch(0, 24, layers=1, qam=2)
    interp_four = pdsch(0, 24, layers=4, qam=3, time_mode=1,
                        dmrs_sym_mask=(1 << 2) | (1 << 7) | (1 << 11))
    hold_four = pdsch(0, 24, layers=4, qam=2, dmrs_type=1, ports=[0, 1, 2, 3])
    interp_one = pdsch(0, 24, layers=1, qam=1, time_mode=1)
    return BackCase(name="e2e_interp_switch", n_fft=512,
                    slots=[[hold_one], [interp_four], [hold_four], [interp_one]],
                    channel=Channel(delay_spread_ns=100.0, doppler_hz=300.0, snr_db=30.0),
                    notes=["slots alternating HOLD and INTERP and one and four layers"])


def _auto(name, delay, snr_db, layers=2, qam=2, n_fft=512, dmrs_type=0):
    def make():
        n_rb = CARRIER_RBS[n_fft]
        desc = pdsch(0, n_rb, layers=layers, qam=qam, dmrs_type=dmrs_type, time_mode=1)
        return BackCase(name=name, n_fft=n_fft, slots=[[desc]] * 2,
                        channel=Channel(delay_spread_ns=delay, doppler_hz=100.0, snr_db=snr_db),
                        notes=["automatic Wiener set at %g ns rms and %g dB, INTERP, the second "
                               "slot uses the first slot's choice" % (delay, snr_db)])
    return make


def _full():
    return BackCase(name="e2e_full", n_fft=4096, slots=[[pdsch(0, 273, layers=4, qam=3, prg_size=2)]],
                    grid_offset=1500, backoff=100,
                    channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=35.0),
                    notes=["full carrier of 273 RB, four layers of 256QAM, wideband PRG"])


def _multi(count):
    """Two or three PDSCHs that together fill a 1,024-point carrier with four layers of
    256QAM in every slot, fed at the full rate, with the sink stalling 30% of cycles. Each
    PDSCH of a slot has its own DMRS configuration."""
    def make():
        example = dict(layers=4, qam=3, sym_start=2, sym_count=12, prg_size=2)
        if count == 2:
            group = [pdsch(0, 25, n_id=501, **example),
                     pdsch(25, 26, dmrs_type=1, cdm_no_data=2, n_id=77, **example)]
            notes = ["two PDSCHs per slot: RBs 0 to 24 type 1 at 2 and 11, RBs 25 to 50 type 2 "
                     "at 2 and 11 with data on the third CDM group"]
        else:
            group = [pdsch(0, 17, n_id=501, **example),
                     pdsch(17, 17, dmrs_type=1, cdm_no_data=2, n_id=77, **example),
                     pdsch(34, 17, dmrs_double=1, dmrs_sym_mask=(3 << 2) | (3 << 10),
                           cdm_no_data=1, ports=[0, 1, 4, 5], n_id=9, **example)]
            notes = ["three PDSCHs per slot: RBs 0 to 16 type 1, RBs 17 to 33 type 2 with data "
                     "on the third CDM group, RBs 34 to 50 double-symbol type 1 at 2-3 and 10-11"]
        return BackCase(name="e2e_pdsch%d" % count, n_fft=1024, slots=[group] * 4,
                        channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=35.0),
                        sink=("random", 30, 83 + count),
                        notes=notes + ["sink ready 70% of cycles, full-rate feed"])
    return make


def _backoff(backoff):
    """The same waveform at every BACKOFF, so that a value above the normal cyclic prefix
    (36 at FFT 512) gives the LLRs and records of 36."""
    def make():
        desc = pdsch(0, 42, layers=2, qam=1, sym_start=2, sym_count=12)
        return BackCase(name="e2e_backoff_%d" % backoff, n_fft=512, n_rb=42, slots=[[desc]],
                        backoff=backoff, llr_scale=0x0030,
                        channel=Channel(profile="flat", doppler_hz=0.0, snr_db=None),
                        notes=["BACKOFF %d, effective back-off %d, two layers of 16QAM on RBs 0 "
                               "to 41, symbols 2 to 13, DMRS type 1 at symbols 2 and 11"
                               % (backoff, min(max(backoff, 1), 36)),
                               "flat noiseless channel, LLR_SCALE 0x0030"])
    return make


def _dispatch():
    late = pdsch(0, 24, layers=1, qam=1)
    late.abs_slot = 20470
    return BackCase(name="e2e_dispatch", n_fft=512, first_slot=20479,
                    slots=[[], [], []],
                    extra=[late],
                    timed=[TimedPush(slot=0, sym=12, target=1, desc=pdsch(0, 12, layers=1, qam=2)),
                           TimedPush(slot=1, sym=0, delay=300,
                                     desc=pdsch(12, 12, layers=1, qam=1, n_id=9)),
                           TimedPush(slot=1, sym=7, desc=pdsch(12, 12, layers=1, qam=1),
                                     on_air=False),
                           TimedPush(slot=1, sym=10, target=2,
                                     desc=pdsch(0, 24, layers=1, qam=3))],
                    notes=["a descriptor for a past slot retired LATE at the first slot start",
                           "a push for the next slot that waits, a push for the slot in progress "
                           "before its cut-off and one past it",
                           "slots 20,479, 0 and 1 across the wrap, the first slot without a "
                           "descriptor"])


def _first_slot_high():
    return BackCase(name="e2e_first_slot_high", n_fft=512, first_slot=20479,
                    slots=[[pdsch(0, 24, layers=2, qam=2)]],
                    notes=["the first slot after reset is 20,479, which the reset value of the "
                           "REB symbol table (slot 0) counts as earlier than that table's slot"])


CASE_TYPES = {
    "e2e_qpsk": _one_layer(0, 512, 10.0, wiener_set=3),
    "e2e_16qam": _one_layer(1, 512, 20.0, wiener_set=2, llr_scale=0x180, noise_floor=0x40),
    "e2e_64qam": _one_layer(2, 1024, 28.0, prg_size=1, wiener_set=5),
    "e2e_256qam": _one_layer(3, 1024, 35.0, prg_size=2),
    "e2e_2l": _layers(2),
    "e2e_3l": _layers(3),
    "e2e_4l": _layers(4),
    "e2e_type2_double": _type2_double,
    "e2e_type1_double": _type1_double,
    "e2e_positions": _positions,
    "e2e_ssb_rm": _ssb_rm,
    "e2e_bwp": _bwp,
    "e2e_rm_offset": _rm_offset,
    "e2e_far_groups": _far_groups,
    "e2e_drift_max": _drift_max,
    "e2e_chest_edges": _chest_edges,
    "e2e_sink_random": _sink("random"),
    "e2e_sink_long": _sink("long"),
    "e2e_sco": _sco,
    "e2e_sib1": _sib1,
    "e2e_clamp": _clamp,
    "e2e_full": _full,
    "e2e_same_antennas": _same_antennas,
    "e2e_interp_2occ": _interp("e2e_interp_2occ", 2, 2, 0, (1 << 2) | (1 << 11),
                               note="occasions at 2 and 11"),
    "e2e_interp_3occ": _interp("e2e_interp_3occ", 3, 2, 1, (1 << 2) | (1 << 7) | (1 << 11),
                               ports=[0, 1, 2, 0], note="occasions at 2, 7 and 11"),
    "e2e_interp_4occ": _interp("e2e_interp_4occ", 4, 1, 0,
                               (1 << 2) | (1 << 5) | (1 << 8) | (1 << 11),
                               note="occasions at 2, 5, 8 and 11"),
    "e2e_interp_double": _interp_double,
    "e2e_interp_switch": _interp_switch,
    "e2e_auto_30ns": _auto("e2e_auto_30ns", 30.0, 35.0, layers=1, qam=0, n_fft=1024,
                           dmrs_type=1),
    "e2e_auto_100ns": _auto("e2e_auto_100ns", 100.0, 20.0),
    "e2e_auto_300ns": _auto("e2e_auto_300ns", 300.0, 5.0, qam=0),
    "e2e_auto_300ns_high": _auto("e2e_auto_300ns_high", 300.0, 35.0, layers=4, qam=3),
    "e2e_dispatch": _dispatch,
    "e2e_pdsch2": _multi(2),
    "e2e_pdsch3": _multi(3),
    "e2e_first_slot_high": _first_slot_high,
    "e2e_short_noise": _short_noise,
    "e2e_interp_sco": _interp_sco,
    "e2e_auto_30ns_low": _auto("e2e_auto_30ns_low", 30.0, 5.0, layers=1, qam=0, n_fft=1024,
                               dmrs_type=1),
    "e2e_auto_narrow_later": _auto_narrow_later,
    "e2e_backoff_36": _backoff(36),
    "e2e_backoff_80": _backoff(80),
}

# Full-load cases: HOLD, checked against 60 us, and INTERP, whose latency is only reported
LOAD_TYPES = {
    "e2e_load": dict(time_mode=0, limit=LATENCY_LIMIT),
    "e2e_load_interp": dict(time_mode=1, limit=0),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_type", nargs="?", help="case type, see --list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="case directory to write")
    parser.add_argument("--chest-dump", help="take the channel sets from a chest_mmse dump")
    parser.add_argument("--list", action="store_true", help="list the case types")
    parser.add_argument("--slots", type=int, default=40, help="slots of a load case")
    args = parser.parse_args()
    if args.list or not args.case_type:
        for name in list(CASE_TYPES) + list(LOAD_TYPES):
            print(name)
        return 0
    if args.case_type in LOAD_TYPES:
        if not args.out:
            parser.error("--out is required")
        start = time.time()
        print("back_cases: %s seed %d into %s" % (args.case_type, args.seed, args.out))
        case, summary = build_load(args.seed, n_slots=args.slots, **LOAD_TYPES[args.case_type])
        write_case(args.out, case)
        print("back_cases: %s done in %.1f s, %d slots dispatched, %d records"
              % (args.case_type, time.time() - start, len(summary["back"].slots),
                 len(summary["back"].record_lines)))
        return 0
    if args.case_type not in CASE_TYPES:
        parser.error("unknown case type %s" % args.case_type)
    if not args.out:
        parser.error("--out is required")
    start = time.time()
    print("back_cases: %s seed %d into %s" % (args.case_type, args.seed, args.out))
    case, summary = build(CASE_TYPES[args.case_type](), args.seed, chest_dump=args.chest_dump)
    write_case(args.out, case)
    back = summary["back"]
    print("back_cases: %s done in %.1f s, %d slots dispatched, %d records, %d LLR lines"
          % (args.case_type, time.time() - start, len(back.slots), len(back.record_lines),
             len(back.llr_lines)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
