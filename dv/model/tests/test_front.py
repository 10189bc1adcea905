#!/usr/bin/env python3
"""Front-end model: sample accounting, slip compensation, ingress twin, case files."""

import os
import tempfile

import numpy as np

from checks import Checks
from pxo_model.case import Descriptor, Scenario, load_case, write_case, Case
from pxo_model.common import RE_FRAC_W, cp_length, nco_word
from pxo_model.fram import FramConfig, effective_backoff, fram, grid
from pxo_model.front import run_front, run_front_double
from pxo_model.ingress import IngressConfig, block_configs, ingress, ingress_double
from pxo_model.wavegen import Channel, WaveConfig, generate


def check_accounting(t):
    for n_fft, offset, backoff, slips in ((512, 0, 0, []), (1024, 77, 9 * 8, []),
                                          (512, 33, 4, [(700, "retard"), (1300, "advance"),
                                                        (5200, "advance"), (8000, "retard"),
                                                        (9000, "retard")]),
                                          (2048, 5, 400, [(3000, "advance")])):
        config = FramConfig(n_fft=n_fft, grid_offset=offset, backoff=backoff, slips=slips,
                            abs_slot_writes=[(-1, 20478)])
        entries = grid(config, 4 * 15 * n_fft)
        b = effective_backoff(n_fft, backoff)
        position = offset
        applied = 0
        previous_d = 0
        for entry in entries:
            t.check(entry["start"] == position, "spans follow without gaps")
            span = cp_length(n_fft, entry["sym"]) + n_fft + entry["slip"]
            t.check(entry["span"] == span, "span of symbol %d" % entry["sym"])
            t.check(entry["window"] == position + cp_length(n_fft, entry["sym"]) - b, "window")
            t.check(entry["window"] + n_fft <= position + span, "window inside its span")
            if entry["sym"] == 0:
                t.check(entry["d"] == 0, "rotation restarts in symbol 0")
            else:
                t.check(abs(entry["d"] - previous_d) <= 1, "window moves at most one sample")
            if entry["slip"]:
                request = slips[applied][0]
                t.check(request <= position and (applied + 1 == len(slips)
                                                  or slips[applied + 1][0] > position),
                        "slip lands on the first symbol after its request")
                applied += 1
            previous_d = entry["d"] + entry["slip"]
            position += span
        t.check(applied == len(slips), "every slip applied")
        slots = [e["abs_slot"] for e in entries if e["sym"] == 0]
        t.check(slots[:3] == [20478, 20479, 0], "slot numbers wrap")
        print("accounting: N=%d offset %d back-off %d, %d symbols, %d slips"
              % (n_fft, offset, b, len(entries), len(slips)))


def check_restart(t):
    # Restarts into symbol 6 mid-slot, into symbol 0, and one inside the grid offset
    n_fft = 512
    span = [cp_length(n_fft, l) + n_fft for l in range(14)]
    b = 4
    for offset, at, sym in ((100, 100 + span[0] + span[1] + 300, 6),
                            (100, 100 + sum(span[:5]) + 40, 0), (5000, 1234, 6)):
        config = FramConfig(n_fft=n_fft, grid_offset=offset, backoff=b,
                            abs_slot_writes=[(-1, 700)], restarts=[(at, sym)])
        entries = grid(config, at + 3 * 15 * n_fft)
        before = [e for e in entries if e["start"] < at]
        after = [e for e in entries if e["start"] >= at]
        for e in before:
            t.check(e["window"] + n_fft <= at, "a window that ends after the restart is dropped")
        if offset < at:
            cut = offset + sum(span[:len(before) + 1])
            t.check(len(before) == 0 or cut > at or before[-1]["start"] + span[before[-1]["sym"]]
                    <= at, "spans before the restart follow the grid")
        first = after[0]
        t.check(first["start"] == at and first["sym"] == sym and first["d"] == 0,
                "restart span %s" % first)
        t.check(first["window"] == at + cp_length(n_fft, sym) - b, "restart window")
        expected_slot = (700 if before else 0) if sym else (701 if before else 700)
        t.check(first["abs_slot"] == expected_slot, "restart keeps or starts the slot number: %d"
                % first["abs_slot"])
        position = at
        for k, e in enumerate(after):
            t.check(e["start"] == position and e["sym"] == (sym + k) % 14, "grid after the restart")
            position += span[e["sym"]]
        next_zero = next(e for e in after if e["sym"] == 0 and e["start"] > at)
        t.check(next_zero["abs_slot"] == (700 if not before and sym else first["abs_slot"] + 1),
                "the next symbol 0 starts the next slot")
        print("restart: offset %d, vector %d into symbol %d, %d symbols kept before it, slot %d"
              % (offset, at, sym, len(before), first["abs_slot"]))


def check_slip_compensation(t):
    # With an exact cyclic prefix, slips inside a slot leave every FFT input unchanged
    n_fft, n_rb = 512, 24
    desc = Descriptor(rb_count=24, layers=4, qam=3, cdm_no_data=2, dmrs_sym_mask=(1 << 2) | (1 << 11))
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=2, slots=[[desc]] * 2,
                               f0_phase=0x12345678, lead=50, tail=n_fft,
                               channel=Channel(profile="identity"), seed=9))
    re, im = wave.re, wave.im
    base = FramConfig(n_fft=n_fft, grid_offset=50, backoff=3, f0_phase=0x12345678,
                      abs_slot_writes=[(-1, 2)])
    plain = fram(re, im, base)
    starts = [s.start for s in plain]
    plan = [(2, "retard"), (3, "retard"), (5, "advance"), (11, "advance"), (12, "advance"),
            (13, "advance")]
    slips = []
    shift = 0
    for sym, kind in plan:
        slips.append((starts[sym] + shift - 150, kind))
        shift += 1 if kind == "retard" else -1
    slipped = fram(re, im, FramConfig(n_fft=n_fft, grid_offset=50, backoff=3, f0_phase=0x12345678,
                                      abs_slot_writes=[(-1, 2)], slips=slips))
    t.check(len(slipped) == len(plain), "same symbols with slips")
    for a, b in zip(plain[:14], slipped[:14]):
        t.check(np.array_equal(a.x_re, b.x_re) and np.array_equal(a.x_im, b.x_im),
                "symbol %d with d=%d differs from the unslipped window" % (b.sym, b.d))
        t.check(a.peak == b.peak and a.energy == b.energy, "peak and energy")
    moved = slipped[14:]
    t.check(moved[0].window == plain[14].window - 2, "next slot starts at the new position")
    print("slips: six slips in one slot, every FFT input equal to the unslipped one")


def check_ingress(t):
    rng = np.random.default_rng(4)
    n = 1024 * 40

    # DC estimate, target and removed value against the page's recursion, block by block
    n = 1024 * 2100
    offsets_re = [123, -77, 5, 0]
    offsets_im = [-9, 300, -1, 2000]
    re = np.zeros((4, n), dtype=np.int64) + np.array(offsets_re)[:, None]
    im = np.zeros((4, n), dtype=np.int64) + np.array(offsets_im)[:, None]
    out_re, out_im, info = ingress(re, im, block_configs(n, [], IngressConfig()))
    for part, offsets in ((0, offsets_re), (1, offsets_im)):
        for a, offset in enumerate(offsets):
            estimate = 0
            removed = 0
            for b in range(n // 1024):
                target = max(-32767, min(32767, (estimate + (1 << 15)) >> 16))
                if info["target"][b][part][a] != target or info["dc"][b][part][a] != removed:
                    t.check(False, "block %d antenna %d part %d: target %d removed %d, the page "
                            "gives %d and %d" % (b, a, part, info["target"][b][part][a],
                                                 info["dc"][b][part][a], target, removed))
                removed += (target > removed) - (target < removed)
                estimate += (64 * 1024 * offset - estimate + (1 << 12)) >> 13
    t.check(True, "DC recursion of the page")
    removed = np.array([np.concatenate(pair) for pair in info["dc"]])
    t.check(np.abs(np.diff(removed, axis=0)).max() == 1, "removed DC moves one LSB per block")
    blocks = np.repeat(removed, 1024, axis=0)[:n].T
    t.check((out_re == re - blocks[:4]).all() and (out_im == im - blocks[4:]).all(),
            "each block loses its removed value")
    t.check((out_re[:, :1024] == re[:, :1024]).all(), "first block keeps its DC")
    print("ingress: after %d blocks of a constant offset of 2,000 LSB the target is %d and the "
          "removed value %d, as the 8,192-block recursion of the page gives"
          % (n // 1024, info["target"][-1][1][3], info["dc"][-1][1][3]))
    n = 1024 * 40

    # NCO load: the word changes exactly from the named vector and the phase is continuous
    loads = [(5000, nco_word(-40000.0, 1024)), (5001, nco_word(7000.0, 1024)),
             (17000, nco_word(0.0, 1024))]
    own = [b >= 3 for b in range(n // 1024)]
    configs = block_configs(n, [], IngressConfig(0, 0x1000, nco_word(1000.0, 1024)))
    zero = np.zeros((4, n), dtype=np.int64)
    _, _, info = ingress(zero + 1000, zero, configs, loads=loads, own=own)
    word = np.full(n, nco_word(1000.0, 1024), dtype=np.int64)
    word[5000] = loads[0][1]
    word[5001:17000] = loads[1][1]
    word[17000:] = loads[2][1]
    phase = np.zeros(n, dtype=np.int64)
    acc = 0
    for k in range(1, n):
        acc = (acc + int(word[k - 1])) & 0xFFFFFFFF
        phase[k] = acc
    t.check((info["word"] == word).all(), "NCO words around the loads")
    t.check((info["phase"] == phase).all(), "NCO phase continuous across the loads")
    print("ingress: NCO loads at vectors 5000, 5001 and 17000 while tracking owns the word")

    # NCO derotates a tone at its frequency to a constant
    word = nco_word(123456.0, 1024)
    phase = 2 * np.pi * word / 2 ** 32 * np.arange(n)
    re = np.rint(20000 * np.cos(phase)).astype(np.int64)[None, :].repeat(4, 0)
    im = np.rint(20000 * np.sin(phase)).astype(np.int64)[None, :].repeat(4, 0)
    out_re, out_im, _ = ingress(re, im, block_configs(n, [], IngressConfig(0, 0x1000, word)))
    error = np.abs(out_re - 20000) + np.abs(out_im)
    t.check(error.max() < 20000 * 2 * np.pi / 4096 + 4, "NCO residual %d" % error.max())

    # Bit-true against the double twin with DC, gain and NCO changes
    re = rng.integers(-9000, 9000, (4, n)) + 400
    im = rng.integers(-9000, 9000, (4, n)) - 250
    configs = block_configs(n, [(7, IngressConfig(0, 0x0C00, 0x80000000 - 12345)),
                                (20, IngressConfig(1, 0x1FFF, 98765))],
                            IngressConfig(1, 0x1400, 4444444))
    out_re, out_im, _ = ingress(re, im, configs)
    twin = ingress_double(re, im, configs)
    error = np.abs(out_re + 1j * out_im - twin)
    bound = 1.5 + np.abs(twin) * (2 * np.pi / 8192 + 2 ** -14) + 2.0
    t.check((error <= bound).all(), "ingress against its twin, error %.2f" % error.max())
    t.check(np.abs(out_re).max() <= 32767 and np.abs(out_im).max() <= 32767, "no -32768")
    print("ingress: DC estimate, NCO derotation and twin within %.2f LSB" % error.max())


def check_dc_leak(t):
    # Full band with data on the DC subcarrier, noiseless identity channel
    n_fft, n_rb, backoff = 1024, 51, 16
    desc = Descriptor(rb_count=n_rb, layers=4, qam=3, cdm_no_data=2, dmrs_sym_mask=(1 << 2) | (1 << 11))
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=2, slots=[[desc]] * 3, lead=100,
                               tail=n_fft, channel=Channel(profile="identity"), seed=5))
    bins = np.arange(12 * n_rb) - 6 * n_rb
    figures = []
    off_dc_figures = []
    dc_figures = []
    for dc_enable in (0, 1):
        scenario = (Scenario().carrier(n_fft, n_rb, 0).ingress(dc_enable).timing(100, backoff)
                    .abs_slot(2).enable().end())
        store = run_front(scenario, wave.re, wave.im).reb[0]
        info = wave.slots[2]
        re, im, exponent, _, _ = store.slot_arrays(info["abs_slot"])
        got = (re + 1j * im) * 2.0 ** (exponent[:, None, None] - RE_FRAC_W)
        want = info["grid"].transpose(1, 0, 2) * wave.scale * np.exp(-2j * np.pi * bins * backoff / n_fft)
        worst = max(10 * np.log10(np.sum(np.abs(got[l] - want[l]) ** 2) / np.sum(np.abs(want[l]) ** 2))
                    for l in range(14))
        figures.append(worst)

        # The same without the DC subcarrier, which a removed constant hits directly
        off_dc = bins != 0
        worst = max(10 * np.log10(np.sum(np.abs(got[l][:, off_dc] - want[l][:, off_dc]) ** 2)
                                  / np.sum(np.abs(want[l][:, off_dc]) ** 2)) for l in range(14))
        dc_error = max(10 * np.log10(np.sum(np.abs(got[l][:, ~off_dc] - want[l][:, ~off_dc]) ** 2)
                                     / np.sum(np.abs(want[l][:, ~off_dc]) ** 2)) for l in range(14))
        off_dc_figures.append(worst)
        dc_figures.append(dc_error)
        if dc_enable:
            # The twin agrees with the bit-true front end to its quantization
            twin = run_front_double(scenario, wave.re, wave.im)
            exact = np.stack([twin[(info["abs_slot"], l)] for l in range(14)])
            error = max(10 * np.log10(np.sum(np.abs(got[l] - exact[l]) ** 2) / np.sum(np.abs(exact[l]) ** 2))
                        for l in range(14))
            print("twin: bit-true front end within %.1f dB of the double-precision twin" % error)
            t.check(error < -50, "bit-true front end against its twin %.1f dB" % error)
    t.check(figures[0] < -50, "front-end error without DC removal %.1f dB" % figures[0])

    # A one-LSB step of the removed value adds 20 log10(r) dB below the signal at most
    r = np.sqrt(np.mean(wave.re.astype(float) ** 2 + wave.im.astype(float) ** 2) / 2)
    floor = 10 * np.log10(10 ** (figures[0] / 10) + 10 ** (-20 * np.log10(r) / 10))
    off_floor = 10 * np.log10(10 ** (off_dc_figures[0] / 10) + 10 ** (-20 * np.log10(r) / 10))
    print("dc removal: worst symbol error %.1f dB without DC removal, %.1f dB with it, floor of "
          "the one-LSB rule %.1f dB (signal %.0f LSB rms per part)"
          % (figures[0], figures[1], floor, r))
    print("dc removal: without the DC subcarrier %.1f dB and %.1f dB, floor %.1f dB. The DC "
          "subcarrier's own error is %.1f dB and %.1f dB of its power"
          % (off_dc_figures[0], off_dc_figures[1], off_floor, dc_figures[0], dc_figures[1]))
    t.check(off_dc_figures[1] <= off_floor + 0.5, "error off the DC subcarrier with DC removal "
            "%.1f dB above the floor %.1f dB" % (off_dc_figures[1], off_floor))
    return figures[1], floor


def check_dc_floor(t, figure, floor):
    # Run last, so that a miss leaves every other check run
    t.check(figure <= floor + 0.5, "front-end error with DC removal %.1f dB above the floor "
            "%.1f dB of the one-LSB rule, from the DC subcarrier" % (figure, floor))


def check_case_files(t):
    desc = Descriptor(abs_slot=20479, tag=0xA5, time_mode=1, rb_start=17, rb_count=256,
                      sym_start=1, sym_count=13, layers=3, qam=2, dmrs_type=1, dmrs_double=1,
                      cdm_no_data=3, prg_size=2, n_scid=1, dmrs_sym_mask=0b11 << 2,
                      ssb_sym_mask=0b1111 << 8, ports=[11, 10, 6, 0], n_id=65535,
                      ssb_rb_start=300, ssb_rb_count=20, ref_rb=-17)
    desc.rm[3] = dict(enable=1, rb_start=511, rb_count=511, rb_period=15, sc_mask=0xFFF,
                      sym_mask=0x3FFF)
    t.check(Descriptor.from_words(desc.words()) == desc, "descriptor words round trip")
    t.check(desc.words()[6] == 0x1FEF, "ref_rb is 13-bit two's complement")
    scenario = (Scenario().carrier(2048, 106, 0xDEADBEEF, 700).ingress(0, 0x1234, -5)
                .timing(65535, 511).abs_slot(20479).ring(0x10000000, 64).pace(7)
                .desc(desc).enable().wait(3000).slip("retard").hold(2, 15).wait(9000).end())
    again = Scenario.parse(scenario.text())
    t.check([c[:2] for c in again.commands] == [c[:2] for c in scenario.commands],
            "scenario text round trip")
    t.check(again.descriptors()[0][2] == desc, "descriptor through scenario.txt")
    n_fft, n_rb = 512, 24
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, slots=[[Descriptor(rb_count=24)]],
                               lead=10, tail=n_fft, seed=2))
    small = Scenario().carrier(n_fft, n_rb, 77).ingress().timing(10, 2).abs_slot(5).enable().end()
    lines = run_front(small, wave.re, wave.im).fft_reb_lines()
    with tempfile.TemporaryDirectory() as directory:
        write_case(directory, Case(scenario=small, re=wave.re, im=wave.im, expect_llr=[],
                                   expect_records=[], expect_fft_reb=lines), progress=lambda m: None)
        loaded, re, im = load_case(directory)
        t.check(np.array_equal(re, wave.re) and np.array_equal(im, wave.im), "antenna.hex round trip")
        t.check(run_front(loaded, re, im).fft_reb_lines() == lines, "model from the case directory")
        with open(os.path.join(directory, "expect_fft_reb.txt")) as handle:
            first = handle.readline().split()
    t.check(len(lines) == 14 * 4 * n_fft // 2, "one line per beat")
    t.check(first[:4] == ["5", "0", "0", "0"] and len(first[5]) == 10, "fft_reb line format")
    print("case files: descriptor, scenario, antenna.hex and fft_reb lines")


def main():
    t = Checks("model_front")
    check_accounting(t)
    check_restart(t)
    check_slip_compensation(t)
    check_ingress(t)
    figure, floor = check_dc_leak(t)
    check_case_files(t)
    check_dc_floor(t, figure, floor)
    t.done()


if __name__ == "__main__":
    main()
