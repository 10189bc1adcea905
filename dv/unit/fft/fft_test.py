#!/usr/bin/env python3
"""FFT unit test against numpy.fft."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import unit_run  # noqa: E402
from unit_run import CheckError  # noqa: E402
from pxo_model import fft as fft_model  # noqa: E402

SIZE_CODES = {512: 0, 1024: 1, 2048: 2, 4096: 3}
STAGES = 12
FULL_SCALE = 32767
RE_W = 19
RE_FRAC_W = RE_W - 16
OUT_FULL_SCALE = (1 << (RE_W - 1)) - 1
RMS_MARGIN = 1.25
GROWTH_MARGIN = 1.001
TWIDDLE_ERROR = 2.0 ** -14.5
SIM_TIMEOUT = 1200


class Symbol:
    """One symbol of four antennas and how it is sent."""

    def __init__(self, name, samples, noise_like, gaps):
        self.name = name
        self.samples = samples
        self.noise_like = noise_like
        self.gaps = gaps
        self.slot = 0
        self.sym = 0
        self.cut = False
        real = samples.real.astype(np.int64)
        imag = samples.imag.astype(np.int64)
        self.peak = int(max(np.abs(real).max(), np.abs(imag).max()))
        self.energy = int((real * real + imag * imag).sum())

    @property
    def size(self):
        return self.samples.shape[1]


# Block exponent rule of the unit page
def lead_one(value):
    return value.bit_length() - 1 if value > 0 else 0


def exponent_rule(peak, energy):
    shift_in = 14 - lead_one(peak)
    level = (lead_one(energy) - 17) >> 1
    shift = min(max(level + shift_in, 0), 15)
    return shift_in, shift, shift - shift_in


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def to_int_samples(values):
    real = np.clip(np.round(values.real), -FULL_SCALE, FULL_SCALE)
    imag = np.clip(np.round(values.imag), -FULL_SCALE, FULL_SCALE)
    return real.astype(np.int64) + 1j * imag.astype(np.int64)


# Waveforms
def noise(rng, size, rms):
    values = rng.normal(0.0, rms / math.sqrt(2), (4, size)) \
        + 1j * rng.normal(0.0, rms / math.sqrt(2), (4, size))
    return to_int_samples(values)


def qam256(rng, count):
    levels = np.arange(-15, 16, 2)
    points = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return points / math.sqrt(170.0)


def ofdm(rng, size, rb_start, rb_count, peak_target):
    carrier_rb = int(size * 0.8) // 12
    subcarriers = 12 * carrier_rb
    grid = np.zeros((4, size), dtype=complex)
    for ant in range(4):
        taps = rng.normal(0, 1, 3) + 1j * rng.normal(0, 1, 3)
        delays = np.array([0, 3, 11])
        carriers = np.arange(12 * rb_start, 12 * (rb_start + rb_count))
        bins = np.where(carriers < subcarriers // 2, carriers - subcarriers // 2 + size,
                        carriers - subcarriers // 2) % size
        response = (taps[None, :] * np.exp(-2j * np.pi * np.outer(bins, delays) / size)).sum(1)
        grid[ant, bins] = qam256(rng, len(carriers)) * response
    time = np.fft.ifft(grid, axis=1)
    time *= peak_target / max(np.abs(time.real).max(), np.abs(time.imag).max())
    return to_int_samples(time)


def tone(size, cycles, amplitude):
    n = np.arange(size)
    values = amplitude * np.exp(2j * np.pi * cycles * n / size)
    return to_int_samples(np.tile(values, (4, 1)) * np.array([1, 1j, -1, -1j])[:, None])


def one_antenna(samples):
    samples = samples.copy()
    samples[1:] = 0
    return samples


def cases_for_size(rng, size):
    carrier_rb = int(size * 0.8) // 12
    back_to_back = [0, 0, 0, 0]
    impulse = np.zeros((4, size), dtype=complex)
    impulse[:, 0] = FULL_SCALE + 1j * FULL_SCALE
    alternate = np.tile(np.where(np.arange(size) % 2 == 0, FULL_SCALE, -FULL_SCALE), (4, 1))
    signs = rng.choice([-FULL_SCALE, FULL_SCALE], (4, size)) \
        + 1j * rng.choice([-FULL_SCALE, FULL_SCALE], (4, size))

    def gaps():
        return [int(value) for value in rng.integers(0, 40, 4)]

    return [
        Symbol("noise", noise(rng, size, 5000.0), True, back_to_back),
        Symbol("full-band 256QAM", ofdm(rng, size, 0, carrier_rb, 20000.0), True, back_to_back),
        Symbol("full-band 256QAM", ofdm(rng, size, 0, carrier_rb, 9000.0), True, gaps()),
        Symbol("single RB", ofdm(rng, size, int(rng.integers(0, carrier_rb)), 1, 15000.0),
               True, gaps()),
        Symbol("tone on a bin", tone(size, 5, 2000.0), False, back_to_back),
        Symbol("tone on antenna 0 only", one_antenna(tone(size, 9, 20000.0)), False, gaps()),
        Symbol("negative tone on antenna 0 only", one_antenna(tone(size, -9, 20000.0)), False,
               back_to_back),
        Symbol("single RB on antenna 0 only",
               one_antenna(ofdm(rng, size, int(rng.integers(0, carrier_rb)), 1, 20000.0)),
               True, gaps()),
        Symbol("tone between bins", tone(size, 17.37, 12000.0), False, gaps()),
        Symbol("full-scale impulse", to_int_samples(impulse), False, back_to_back),
        Symbol("full-scale DC", to_int_samples(np.full((4, size), FULL_SCALE * (1 + 1j))),
               False, back_to_back),
        Symbol("full-scale alternation", to_int_samples(alternate + 0j), False, gaps()),
        Symbol("full-scale random signs", to_int_samples(signs), True, back_to_back),
        Symbol("all zero", np.zeros((4, size), dtype=complex), False, gaps()),
        Symbol("tiny noise", noise(rng, size, 2.0), True, back_to_back),
        Symbol("noise", noise(rng, size, 300.0), True, back_to_back),
    ]


# Stimulus
def write_stimulus(path, plan):
    with open(path, "w", encoding="ascii") as handle:
        for step in plan:
            kind = step[0]
            if kind == "size":
                handle.write(f"size {SIZE_CODES[step[1]]}\n")
            elif kind == "symbol":
                symbol, antennas = step[1], step[2]
                handle.write(f"sym {symbol.slot} {symbol.sym} {symbol.peak} {symbol.energy:x}\n")
                half = symbol.size // 2
                real = symbol.samples.real.astype(np.int64) & 0xFFFF
                imag = symbol.samples.imag.astype(np.int64) & 0xFFFF
                words = (imag << 16) | real
                for ant in range(antennas):
                    handle.write(f"ant {ant} {symbol.gaps[ant]}\n")
                    for n in range(half):
                        handle.write(f"{words[ant, n]:08x} {words[ant, n + half]:08x}\n")
            else:
                handle.write(" ".join(str(item) for item in step) + "\n")
        handle.write("end\n")


def build_plan(rng):
    plan = []
    symbols = []
    slot = 0
    sym = 0

    def add(symbol, antennas=4):
        nonlocal slot, sym
        symbol.slot = slot
        symbol.sym = sym
        sym += 1
        if sym == 14:
            sym = 0
            slot += 1
        symbols.append(symbol)
        plan.append(("symbol", symbol, antennas))

    for size in (512, 1024, 2048, 4096):
        plan.append(("drain",))
        plan.append(("size", size))
        for symbol in cases_for_size(rng, size):
            add(symbol)
            if rng.integers(0, 3) == 0:
                plan.append(("idle", int(rng.integers(1, 200))))

    # Cut symbols by a clear and by a reset, then restart at once
    for size, event in ((1024, "clear"), (2048, "reset")):
        plan.append(("drain",))
        plan.append(("size", size))
        add(Symbol("noise", noise(rng, size, 5000.0), True, [0, 0, 0, 0]))
        cut = Symbol("cut noise", noise(rng, size, 5000.0), True, [0, 0, 0, 0])
        cut.cut = True
        add(cut, antennas=2)
        plan.append((event,))
        add(Symbol("noise after " + event, noise(rng, size, 5000.0), True, [0, 0, 0, 0]))
        add(Symbol("full-band 256QAM", ofdm(rng, size, 0, int(size * 0.8) // 12, 20000.0),
                   True, [0, 0, 0, 0]))
    return plan, symbols


# Output parsing
def read_output(path):
    beats = {}
    dones = {}
    order = []
    events = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "beat":
                key = (int(fields[1]), int(fields[2]))
                word0 = int(fields[6], 16)
                word1 = int(fields[7], 16)
                beats.setdefault(key, []).append(
                    (int(fields[3]), int(fields[4]), int(fields[5]), word0, word1))
                if key not in order:
                    order.append(key)
            elif fields[0] == "done":
                key = (int(fields[1]), int(fields[2]))
                if key in dones:
                    raise CheckError(f"symbol {key}: second done")
                dones[key] = (int(fields[3]), int(fields[4]))
            elif fields[0] in ("mark", "end"):
                events.append(fields)
            else:
                raise CheckError(f"unparsed output line: {line.strip()}")
    if not events or events[-1][0] != "end":
        raise CheckError("output ends without the end marker")
    return beats, dones


def signed_part(word):
    return word - (1 << RE_W) if word >> (RE_W - 1) & 1 else word


def unpack(word):
    """(re, im) of a 38-bit RE word, I in bits 18:0 and Q in bits 37:19."""
    mask = (1 << RE_W) - 1
    return signed_part(word & mask), signed_part((word >> RE_W) & mask)


# Checks of one symbol
def check_symbol(symbol, beats, done):
    size = symbol.size
    half = size // 2
    log_size = size.bit_length() - 1
    first_stage = 13 - log_size
    shift_in, shift, exponent = exponent_rule(symbol.peak, symbol.energy)

    if len(beats) != 4 * half:
        raise CheckError(f"{len(beats)} beats instead of {4 * half}")
    out = np.zeros((4, size), dtype=complex)
    beat_values = []
    for number, (ant, bin_index, beat_exp, word0, word1) in enumerate(beats):
        expect_ant = number // half
        expect_bin = bit_reverse(number % half, log_size - 1)
        if ant != expect_ant or bin_index != expect_bin:
            raise CheckError(f"beat {number}: antenna {ant} bin {bin_index}, "
                             f"expected antenna {expect_ant} bin {expect_bin}")
        if beat_exp != exponent:
            raise CheckError(f"beat {number}: exponent {beat_exp}, expected {exponent}")
        re0, im0 = unpack(word0)
        re1, im1 = unpack(word1)
        out[ant, bin_index] = re0 + 1j * im0
        out[ant, bin_index + half] = re1 + 1j * im1
        beat_values.append((re0 + 1j * im0, re1 + 1j * im1))

    if done is None:
        raise CheckError("no done")
    if done[0] != exponent:
        raise CheckError(f"done exponent {done[0]}, expected {exponent}")

    # Bit-true model, beat t holding a[2t] and a[2t + 1]
    model = fft_model.fft_symbol(symbol.samples.real.astype(np.int64),
                                 symbol.samples.imag.astype(np.int64), symbol.peak,
                                 symbol.energy)
    if model.exponent != exponent or model.sat_count != done[1]:
        raise CheckError(f"model exponent {model.exponent} and count {model.sat_count}, "
                         f"design {exponent} and {done[1]}")
    model_out = model.out_re + 1j * model.out_im
    for number in range(4 * half):
        ant, beat = divmod(number, half)
        expect = (model_out[ant, 2 * beat], model_out[ant, 2 * beat + 1])
        got = (beat_values[number][0], beat_values[number][1])
        if expect != got:
            raise CheckError(f"antenna {ant} beat {beat}: design {got}, bit-true model {expect}")

    # Output level of the exponent rule, in 19-bit output LSBs
    level = 4.0 ** RE_FRAC_W * symbol.energy / 4.0 ** (exponent + 1)
    unclamped = 0 < exponent + shift_in < 15
    if symbol.energy > 0 and unclamped and not 2.0 ** 21 <= level < 2.0 ** 23:
        raise CheckError(f"mean output power {level:.1f} outside 2^21 to 2^23")

    # Error bounds that the exponent predicts
    rotation_stages = [s for s in range(first_stage, 11) if s % 2 == 0]
    scale = 2.0 ** -shift
    normalized = symbol.samples * 2.0 ** (shift_in + RE_FRAC_W)
    abs_sum = np.abs(normalized).sum(axis=1)
    internal = GROWTH_MARGIN * scale * (
        sum(2.0 ** (12 - s) * math.sqrt(0.5) for s in rotation_stages)
        + len(rotation_stages) * TWIDDLE_ERROR * abs_sum)

    reference = np.fft.fft(symbol.samples, axis=1) * 2.0 ** (RE_FRAC_W - exponent)
    ref_max = np.maximum(np.abs(reference.real), np.abs(reference.imag))
    limit = OUT_FULL_SCALE + 0.5
    must_clip = ref_max > limit + internal[:, None]
    may_clip = ref_max >= limit - internal[:, None]
    out_max = np.maximum(np.abs(out.real), np.abs(out.imag))

    low, high = int(must_clip.sum()), int(may_clip.sum())
    if not low <= done[1] <= high:
        raise CheckError(f"saturation count {done[1]} outside {low} to {high}")
    if np.any(out_max[must_clip] != OUT_FULL_SCALE):
        raise CheckError("an RE that must saturate is not at full scale")

    error = out - reference
    error_max = np.maximum(np.abs(error.real), np.abs(error.imag))
    hard = 0.5 + internal[:, None]
    inside = ~may_clip
    ambiguous = may_clip & ~must_clip
    bad = inside & (error_max > hard)
    bad |= ambiguous & (error_max > hard) & (out_max != OUT_FULL_SCALE)
    if np.any(bad):
        ant, bin_index = np.argwhere(bad)[0]
        raise CheckError(f"antenna {ant} bin {bin_index}: output {out[ant, bin_index]}, "
                         f"exact {reference[ant, bin_index]:.3f}, error "
                         f"{error_max[ant, bin_index]:.3f} above {hard[ant, 0]:.3f}")

    worst_ratio = 0.0
    if symbol.noise_like:
        for ant in range(4):
            keep = inside[ant]
            if keep.sum() < 256:
                continue
            power = np.mean(np.abs(reference[ant]) ** 2)
            bound = RMS_MARGIN * (1.0 / 6.0
                                  + sum(2.0 ** (12 - s) / 6.0 for s in rotation_stages) * scale ** 2
                                  + len(rotation_stages) * 2.0 ** -29 * power)
            measured = np.mean(np.abs(error[ant, keep]) ** 2)
            worst_ratio = max(worst_ratio, measured / bound)
            if measured > bound:
                raise CheckError(f"antenna {ant}: mean squared error {measured:.4f} above "
                                 f"bound {bound:.4f}")
    rms_dbfs = 10 * math.log10(max(np.mean(np.abs(out) ** 2), 1e-30) / 2.0 ** (2 * (RE_W - 1)))
    return exponent, done[1], float(error_max[inside].max(initial=0.0)), worst_ratio, rms_dbfs


def run(args):
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.work, exist_ok=True)
    stim_path = os.path.join(args.work, "stimulus.txt")
    out_path = os.path.join(args.work, "fft_reb.txt")

    plan, symbols = build_plan(rng)
    print(f"fft test: {len(symbols)} symbols, seed {args.seed}", flush=True)
    write_stimulus(stim_path, plan)
    print(f"fft test: stimulus written to {stim_path}", flush=True)

    command = [args.sim, f"+stim={stim_path}", f"+out={out_path}"] + args.plusargs
    print("fft test: running " + " ".join(command), flush=True)
    unit_run.run_checked(command, SIM_TIMEOUT)

    beats, dones = read_output(out_path)
    failures = 0
    for symbol in symbols:
        key = (symbol.slot, symbol.sym)
        label = f"N={symbol.size} slot {symbol.slot} sym {symbol.sym} {symbol.name}"
        if symbol.cut:
            if key in dones:
                print(f"FAIL {label}: cut symbol reported done")
                failures += 1
            else:
                print(f"ok   {label}: cut, {len(beats.get(key, []))} beats before the cut")
            continue
        try:
            exponent, sat_count, error_max, ratio, rms = check_symbol(
                symbol, beats.get(key, []), dones.get(key))
        except CheckError as error:
            print(f"FAIL {label}: {error}")
            failures += 1
            continue
        print(f"ok   {label}: exponent {exponent}, {sat_count} saturated, max error "
              f"{error_max:.3f} LSB, mse/bound {ratio:.2f}, RMS {rms:.2f} dBFS", flush=True)
    unknown = set(beats) - {(symbol.slot, symbol.sym) for symbol in symbols}
    if unknown:
        print(f"FAIL beats of unknown symbols {sorted(unknown)}")
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="Verilator binary of the testbench")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("--seed", type=int, default=1, help="stimulus seed")
    parser.add_argument("--name", default=os.environ.get("PXO_TEST", "fft_unit"))
    parser.add_argument("plusargs", nargs="*", help="extra simulator arguments")
    args = parser.parse_args()
    return unit_run.finish(args.name, run, args, "symbols failed")


if __name__ == "__main__":
    sys.exit(main())
