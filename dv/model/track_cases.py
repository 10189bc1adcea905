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
from pxo_model.common import f0_phase_word, nco_word, sample_rate  # noqa: E402
from pxo_model.front import FrontResult, FrontSymbol  # noqa: E402
from pxo_model.records import STATUS_LATE, descriptor_errors, record_line  # noqa: E402
from pxo_model.top import run_back  # noqa: E402
from pxo_model.track import Lane, TrackSetup, run_lanes  # noqa: E402
from pxo_model.trk import TrkModel, TrkRegs  # noqa: E402
from pxo_model.wavegen import Channel, Tdd, WaveConfig, generate  # noqa: E402


@dataclass
class TrackCase:
    """Parameters of one tracked case.

    slots: one descriptor template per slot, or None for a slot without one. nco_error_hz:
    NCO_FREQ against the carrier offset at the first sample. regs: the tracking window.
    tdd: optional TDD pattern of the waveform.
    """

    name: str
    n_fft: int = 512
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


def build(params, seed, progress=print):
    """Waveform, closed-loop front end, back end and the records with the tracking figures."""
    n_fft = params.n_fft
    n_rb = CARRIER_RBS[n_fft]
    regs = params.regs
    f0_phase = f0_phase_word(3.5e9, n_fft)
    descs = []
    on_air = []
    tag = 0x40
    for k, template in enumerate(params.slots):
        if template is None:
            on_air.append([])
            continue
        desc = copy.deepcopy(template)
        desc.abs_slot = (params.first_slot + k) % 20480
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

    # Scenario: configuration, tracking window, pushes, enable, end
    scenario = Scenario()
    scenario.note("Tracked case %s, seed %d" % (params.name, seed))
    channel = params.channel
    scenario.note("FFT %d, %d RB, first slot %d, %d slots, %d descriptors, back-off %d"
                  % (n_fft, n_rb, params.first_slot, len(params.slots), len(descs), params.backoff))
    scenario.note("channel rms delay %.1f ns, Doppler %g Hz, SCO %g ppm, SNR %s dB, carrier %g Hz "
                  "walking %g Hz/s, NCO_FREQ %g Hz off"
                  % (wave.rms_delay_ns, channel.doppler_hz, channel.sco_ppm,
                     "none" if channel.snr_db is None else "%g" % channel.snr_db, channel.cfo_hz,
                     channel.cfo_rate_hz_s, params.nco_error_hz))
    for line in params.notes:
        scenario.note(line)
    scenario.carrier(n_fft, n_rb, f0_phase, 0)
    scenario.ingress(1, 0x1000, nco)
    scenario.timing(params.grid_offset, params.backoff)
    scenario.abs_slot(params.first_slot)
    scenario.ring(RING_BASE, RING_SIZE)
    scenario.pace(params.pace)
    scenario.track(regs)
    for desc in descs:
        scenario.desc(desc, comment="slot %d tag %02x" % (desc.abs_slot, desc.tag))
    scenario.enable()
    scenario.end()

    # Closed loop over the front end, every slot kept for the back end
    by_slot = {d.abs_slot: d for d in descs}
    setups = front_setup(scenario)
    setup = setups[0]
    trk = TrkModel(regs, n_fft, params.backoff, nco, lambda slot: by_slot.get(slot))
    lane = Lane(TrackSetup(n_fft=n_fft, n_rb=n_rb, grid_offset=params.grid_offset,
                           backoff=params.backoff, f0_phase=f0_phase, abs_slot=params.first_slot,
                           ingress=setup.ingress_initial), trk, keep_slots=True)
    run_lanes(ArrayStream(wave.re, wave.im), [lane], len(params.slots),
              progress=lambda done, entry: progress("track: slot %d of %d through the loop"
                                                    % (done, len(params.slots))))
    front = FrontResult(n_fft=n_fft, n_rb=n_rb, reb=[lane.store], setups=setups)
    front.symbols = [FrontSymbol(segment=0, fram=SimpleNamespace(**span), fft=out)
                     for span, out in zip(lane.spans, lane.ffts)]
    for entry in trk.log:
        if entry["sym"] == 13:
            progress("track: slot %d, NCO %.1f Hz against %.1f Hz, tau %+.3f, drift %d, "
                     "statistics %s"
                     % (entry["abs_slot"], trk.nco_hz(entry["word"], sample_rate(n_fft)),
                        float(channel.carrier_offset_hz(entry["start"] / sample_rate(n_fft))),
                        entry["tau"] / 2 ** 24, entry["drift"], entry["stats"]))
    slips = [(s["abs_slot"], s["sym"], s["slip"]) for s in lane.spans if s["slip"]]
    progress("track: %d FLL loads, slips %s" % (len(trk.loads), slips))
    # A slot's drift and record figures are those in force at its dispatch, set at symbol 13
    # of the slot before
    stats_at = {}
    drift_at = {}
    for entry in trk.log:
        if entry["sym"] == 13:
            stats_at[(entry["abs_slot"] + 1) % 20480] = entry["stats"]
            drift_at[(entry["abs_slot"] + 1) % 20480] = entry["drift"]
    back = run_back(scenario, front, progress=progress,
                    drift_of=lambda desc: drift_at.get(desc.abs_slot, 0))
    lines = []
    for line in back.record_lines:
        fields = line.split()
        words = [int(w, 16) for w in fields[1:]]
        status = (words[0] >> 8) & 0xF
        abs_slot = (words[0] >> 16) & 0x7FFF
        stats = stats_at.get(abs_slot, dict(residual_cfo=0, timing_error=0))
        if status != STATUS_LATE:
            words[4] = (stats["residual_cfo"] & 0xFFFF) | (stats["timing_error"] & 0xFFFF) << 16
        lines.append(record_line(words, flag=fields[0]))
    case = Case(scenario=scenario, re=wave.re, im=wave.im, expect_llr=back.llr_lines,
                expect_records=lines, expect_fft_reb=front.fft_reb_lines(),
                expect_chest_mmse=back.chest_lines, expect_wset=back.wset_lines)
    return case, dict(wave=wave, back=back, trk=trk, lane=lane)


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


CASE_TYPES = {
    "e2e_track": _tracked,
    "e2e_track_tdd": _tracked_tdd,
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
    back = summary["back"]
    print("track_cases: %s done in %.1f s, %d slots dispatched, %d records, %d LLR lines"
          % (args.case_type, time.time() - start, len(back.slots), len(back.record_lines),
             len(back.llr_lines)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
