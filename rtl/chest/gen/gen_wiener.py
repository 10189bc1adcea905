#!/usr/bin/env python3
"""Generate the constant tables of pxo_chest.

Writes pxo_chest_wiener_rom.sv (frequency interpolator rows), pxo_chest_noise_rom.sv
(leave-one-out noise predictor rows) and pxo_chest_sin_rom.sv (quarter-wave sine) into the
directory given with --out (default: the parent of this script). Import the module and call
tables() to get the same integers in Python.
"""

import argparse
import os
import shutil
import subprocess
import sys

import numpy as np

SCS_HZ = 30e3
PHASE_BITS = 20
COEF_FRAC = 13
COEF_W = 16
NW_FRAC = 12
NW_W = 16
TAPS = 16
NOISE_TAPS = 32
NOISE_SNR_DB = 60.0
SIN_ENTRIES = 1025
SIN_AMP = 32767

# Delay windows in seconds, one per window variant
WINDOWS = ((-0.3e-6, 3.0e-6), (-0.2e-6, 1.2e-6))
# Design delay profile inside a window: the mean of exponential profiles of these rms spreads,
# starting at the FFT window timing, plus a uniform floor over the whole window
PRIOR_RMS_S = (100e-9, 300e-9, 1000e-9)
PRIOR_FLOOR_DB = -20.0
PRIOR_STEP_S = 2e-9
# Design SNR in dB, by the two low bits of the set number
SNRS_DB = (50.0, 30.0, 20.0, 10.0)
N_SETS = len(WINDOWS) * len(SNRS_DB)

# Window lengths in pairs of DMRS REs, per DMRS type
PAIR_COUNTS = {1: (3, 6, 8), 2: (2, 4, 6, 8)}
# Noise window lengths in REs, per DMRS type
NOISE_LENGTHS = {1: (6, 12, 16), 2: (4, 8, 12, 16, 20, 24, 28, 32)}
# Windows with at most four REs of each FD cover get complex rows from the narrow window's
# profile, and their second prediction gets a row of its own after the real rows
COMPLEX_LENGTHS = {1: (6,), 2: (4, 8)}
COMPLEX_PRIOR = WINDOWS[1]
ROWS_PER_SET = 128
NOISE_ROWS_PER_VARIANT = 16


def pair_span(dmrs_type):
    """Subcarriers per pair of DMRS REs of one CDM group."""
    return 4 if dmrs_type == 1 else 6


def x_min(dmrs_type):
    """Lowest output offset from the first RE of a window."""
    return -1 if dmrs_type == 1 else -4


def positions(dmrs_type, n_res):
    """Subcarrier offsets of n_res consecutive DMRS REs from the first one."""
    pos = []
    for re_index in range(n_res):
        pair, kp = divmod(re_index, 2)
        pos.append(pair_span(dmrs_type) * pair + (2 * kp if dmrs_type == 1 else kp))
    return np.array(pos, dtype=float)


def mirror_total(dmrs_type, pairs):
    """Sum of the first and last RE offsets of a window, the mirror axis times two."""
    return 4 * pairs - 2 if dmrs_type == 1 else 6 * pairs - 5


def x_half(dmrs_type, pairs):
    """Highest output offset stored, higher offsets use the mirrored row."""
    return 2 * pairs - 1 if dmrs_type == 1 else 3 * pairs - 3


def row_bases():
    """Row address of the first stored offset of each (type, pairs) window."""
    bases = {}
    addr = 0
    for dmrs_type in (1, 2):
        for pairs in PAIR_COUNTS[dmrs_type]:
            bases[(dmrs_type, pairs)] = addr
            addr += x_half(dmrs_type, pairs) - x_min(dmrs_type) + 1
    return bases, addr


def prior_profile(window):
    """Delays and powers of the design profile of a window, powers summing to one."""
    count = int(round((window[1] - window[0]) / PRIOR_STEP_S))
    delays = window[0] + PRIOR_STEP_S * (np.arange(count) + 0.5)
    power = np.zeros(count)
    for rms in PRIOR_RMS_S:
        shape = np.where(delays >= 0.0, np.exp(-np.maximum(delays, 0.0) / rms), 0.0)
        power += shape / shape.sum()
    power /= power.sum()
    power += 10.0 ** (PRIOR_FLOOR_DB / 10.0) / count
    return delays, power / power.sum()


def correlation(delta_sc, window):
    """Real part of the frequency correlation of the design profile after centring. Real
    coefficients see only the real part, because the profile's imaginary part is odd."""
    delays, power = prior_profile(window)
    centre = (window[0] + window[1]) / 2.0
    phase = -2.0 * np.pi * SCS_HZ * np.multiply.outer(np.asarray(delta_sc, dtype=float),
                                                       delays - centre)
    return np.sum(power * np.cos(phase), axis=-1)


def covers(n_res):
    """FD-OCC sign of the second port of the CDM group on each RE."""
    return np.array([1.0 if i % 2 == 0 else -1.0 for i in range(n_res)])


def interp_row(dmrs_type, pairs, x, window, snr_db):
    """Wiener interpolator of the first port at offset x, both ports present."""
    pos = positions(dmrs_type, 2 * pairs)
    sign = covers(len(pos))
    r_hh = correlation(pos[:, None] - pos[None, :], window)
    r_zz = r_hh * (1.0 + np.outer(sign, sign)) + 10.0 ** (-snr_db / 10.0) * np.eye(len(pos))
    r_hz = correlation(x - pos, window)
    return np.linalg.solve(r_zz, r_hz)


def noise_row(dmrs_type, n_res, window):
    """Leave-one-out predictor of RE n_res/2 - 1 from the other REs of its window."""
    pos = positions(dmrs_type, n_res)
    sign = covers(n_res)
    r_zz = correlation(pos[:, None] - pos[None, :], window) * (1.0 + np.outer(sign, sign))
    self_index = n_res // 2 - 1
    others = [i for i in range(n_res) if i != self_index]
    a = r_zz[np.ix_(others, others)] + 10.0 ** (-NOISE_SNR_DB / 10.0) * np.eye(n_res - 1)
    w = np.linalg.solve(a, r_zz[others, self_index])
    coef = np.zeros(n_res)
    coef[others] = w
    return coef


def complex_correlation(delta_sc, prior, centre):
    """Full frequency correlation of the profile of window prior, derotated by centre."""
    delays, power = prior_profile(prior)
    phase = -2.0 * np.pi * SCS_HZ * np.multiply.outer(np.asarray(delta_sc, dtype=float),
                                                       delays - centre)
    return np.sum(power * np.exp(1j * phase), axis=-1)


def complex_noise_row(dmrs_type, n_res, window):
    """Complex leave-one-out predictor of RE n_res/2 - 1, for the stored values of a set of
    window, from the profile of COMPLEX_PRIOR."""
    pos = positions(dmrs_type, n_res)
    sign = covers(n_res)
    centre = (window[0] + window[1]) / 2.0
    r_zz = complex_correlation(pos[:, None] - pos[None, :], COMPLEX_PRIOR, centre) * (
        1.0 + np.outer(sign, sign))
    self_index = n_res // 2 - 1
    others = [i for i in range(n_res) if i != self_index]
    a = r_zz[np.ix_(others, others)] + 10.0 ** (-NOISE_SNR_DB / 10.0) * np.eye(n_res - 1)
    w = np.linalg.solve(a, r_zz[others, self_index])
    coef = np.zeros(n_res, dtype=complex)
    coef[others] = np.conj(w)
    return coef


def quantize(values, frac, width):
    q = np.round(np.asarray(values) * (1 << frac)).astype(np.int64)
    limit = (1 << (width - 1)) - 1
    if np.any(np.abs(q) > limit):
        raise ValueError("coefficient out of range")
    return q


def tables():
    """All tables as integers."""
    bases, used = row_bases()
    interp = np.zeros((N_SETS, ROWS_PER_SET, TAPS), dtype=np.int64)
    for set_index in range(N_SETS):
        window = WINDOWS[set_index >> 2]
        snr_db = SNRS_DB[set_index & 3]
        for (dmrs_type, pairs), base in bases.items():
            for x in range(x_min(dmrs_type), x_half(dmrs_type, pairs) + 1):
                coef = interp_row(dmrs_type, pairs, x, window, snr_db)
                interp[set_index, base + x - x_min(dmrs_type), :len(coef)] = quantize(
                    coef, COEF_FRAC, COEF_W)
    noise = np.zeros((len(WINDOWS), NOISE_ROWS_PER_VARIANT, NOISE_TAPS), dtype=np.int64)
    noise_weight = np.zeros((len(WINDOWS), NOISE_ROWS_PER_VARIANT), dtype=np.int64)
    for variant, window in enumerate(WINDOWS):
        row = 0
        mirror_row = sum(len(v) for v in NOISE_LENGTHS.values())
        for dmrs_type in (1, 2):
            for n_res in NOISE_LENGTHS[dmrs_type]:
                if n_res in COMPLEX_LENGTHS[dmrs_type]:
                    coef = complex_noise_row(dmrs_type, n_res, window)
                    q_re = quantize(coef.real, COEF_FRAC, COEF_W)
                    q_im = quantize(coef.imag, COEF_FRAC, COEF_W)
                    factor = 1.0 + float(np.sum((q_re ** 2 + q_im ** 2) / float(1 << (2 * COEF_FRAC))))
                    weight = int(np.round((1 << NW_FRAC) / factor))
                    # Real parts in taps 0 to 15, imaginary parts in 16 to 31
                    noise[variant, row, :n_res] = q_re
                    noise[variant, row, TAPS:TAPS + n_res] = q_im
                    noise_weight[variant, row] = weight
                    # Second prediction: reversed and conjugated
                    noise[variant, mirror_row, :n_res] = q_re[::-1]
                    noise[variant, mirror_row, TAPS:TAPS + n_res] = -q_im[::-1]
                    noise_weight[variant, mirror_row] = weight
                    mirror_row += 1
                else:
                    coef = noise_row(dmrs_type, n_res, window)
                    qcoef = quantize(coef, COEF_FRAC, COEF_W)
                    noise[variant, row, :n_res] = qcoef
                    factor = 1.0 + float(np.sum((qcoef / (1 << COEF_FRAC)) ** 2))
                    noise_weight[variant, row] = int(np.round((1 << NW_FRAC) / factor))
                row += 1
    sine = np.round(SIN_AMP * np.sin(2.0 * np.pi * np.arange(SIN_ENTRIES) / 4096.0))
    centre = [int(np.round((w[0] + w[1]) / 2.0 * SCS_HZ * (1 << PHASE_BITS))) for w in WINDOWS]
    return {
        "interp": interp,
        "interp_bases": bases,
        "interp_rows_used": used,
        "noise": noise,
        "noise_weight": noise_weight,
        "sine": sine.astype(np.int64),
        "centre": centre,
    }


def expected_error(dmrs_type, pairs, x, coef, window, rms_s):
    """Noiseless mean square error relative to the port power, exponential delay profile."""
    delays = np.arange(0.0, 10.0 * rms_s, rms_s / 50.0)
    power = np.exp(-delays / rms_s)
    power /= power.sum()
    centre = (window[0] + window[1]) / 2.0
    pos = positions(dmrs_type, 2 * pairs)
    sign = covers(len(pos))

    def corr(delta):
        return np.sum(power * np.exp(-2j * np.pi * SCS_HZ * np.multiply.outer(delta, delays - centre)),
                      axis=-1)

    r_zz = corr(pos[:, None] - pos[None, :]) * (1.0 + np.outer(sign, sign))
    r_hz = corr(x - pos)
    err = np.real(coef @ r_zz @ coef - 2.0 * np.real(coef @ r_hz) + 1.0)
    return max(err, 1e-30)


def noise_bias(dmrs_type, n_res, coef, weight, window, rms_s, snr_db):
    """Expected noise estimate over the true noise for the first prediction of a window, both
    ports present with the same exponential profile, noise snr_db below the power of z."""
    delays = np.arange(0.0, 10.0 * rms_s, rms_s / 50.0)
    power = np.exp(-delays / rms_s)
    power /= power.sum()
    centre = (window[0] + window[1]) / 2.0
    pos = positions(dmrs_type, n_res)
    sign = covers(n_res)
    delta = pos[:, None] - pos[None, :]
    r_zz = np.sum(power * np.exp(-2j * np.pi * SCS_HZ * np.multiply.outer(delta, delays - centre)),
                  axis=-1) * (1.0 + np.outer(sign, sign))
    u = -np.asarray(coef, dtype=complex)
    u[n_res // 2 - 1] = 1.0
    noise = 2.0 * 10.0 ** (-snr_db / 10.0)
    residual = np.real(u @ r_zz @ np.conj(u)) + noise * np.sum(np.abs(u) ** 2)
    return residual * weight / (1 << NW_FRAC) / noise


def best_noise_row(dmrs_type, n_res, window, rms_s, snr_db):
    """Complex predictor designed for the true exponential profile and SNR, for comparison."""
    delays = np.arange(0.0, 10.0 * rms_s, rms_s / 50.0)
    power = np.exp(-delays / rms_s)
    power /= power.sum()
    centre = (window[0] + window[1]) / 2.0
    pos = positions(dmrs_type, n_res)
    sign = covers(n_res)
    delta = pos[:, None] - pos[None, :]
    r_zz = np.sum(power * np.exp(-2j * np.pi * SCS_HZ * np.multiply.outer(delta, delays - centre)),
                  axis=-1) * (1.0 + np.outer(sign, sign))
    self_index = n_res // 2 - 1
    others = [i for i in range(n_res) if i != self_index]
    a = r_zz[np.ix_(others, others)] + 2.0 * 10.0 ** (-snr_db / 10.0) * np.eye(n_res - 1)
    coef = np.zeros(n_res, dtype=complex)
    coef[others] = np.conj(np.linalg.solve(a, r_zz[others, self_index]))
    return coef


def noise_report(t):
    """Print the expected noise estimate of every noise row at 300 ns rms and 30 dB SNR, of a
    real row of the same window and of a row designed for that channel."""
    print("variant type length noise_estimate_db real_row_db best_row_db")
    for variant, window in enumerate(WINDOWS):
        row = 0
        for dmrs_type in (1, 2):
            for n_res in NOISE_LENGTHS[dmrs_type]:
                words = t["noise"][variant, row]
                coef = words[:n_res] / float(1 << COEF_FRAC)
                if n_res in COMPLEX_LENGTHS[dmrs_type]:
                    coef = coef + 1j * words[TAPS:TAPS + n_res] / float(1 << COEF_FRAC)
                bias = noise_bias(dmrs_type, n_res, coef, t["noise_weight"][variant, row], window,
                                  300e-9, 30.0)
                real = noise_row(dmrs_type, n_res, window)
                real_bias = noise_bias(dmrs_type, n_res, real, (1 << NW_FRAC) / (1 + np.sum(real ** 2)),
                                       window, 300e-9, 30.0)
                best = best_noise_row(dmrs_type, n_res, window, 300e-9, 30.0)
                best_bias = noise_bias(dmrs_type, n_res, best,
                                       (1 << NW_FRAC) / (1 + np.sum(np.abs(best) ** 2)), window,
                                       300e-9, 30.0)
                print(f"{variant} {dmrs_type} {n_res} {10 * np.log10(bias):.1f} "
                      f"{10 * np.log10(real_bias):.1f} {10 * np.log10(best_bias):.1f}", flush=True)
                row += 1


def report(t):
    """Print the expected interpolation error of every set and the noise estimate."""
    noise_report(t)
    rms_s = 300e-9
    print("set window_us snr_db type interior_db edge_db noise_gain_db")
    for set_index in range(N_SETS):
        window = WINDOWS[set_index >> 2]
        bases = t["interp_bases"]
        for dmrs_type in (1, 2):
            pairs = 8
            base = bases[(dmrs_type, pairs)]
            span = pair_span(dmrs_type)
            interior = []
            for x in range(span * 4 - 4, span * 5):
                sel = x if x <= x_half(dmrs_type, pairs) else mirror_total(dmrs_type, pairs) - x
                coef = t["interp"][set_index, base + sel - x_min(dmrs_type), :2 * pairs] / 2.0 ** COEF_FRAC
                if sel != x:
                    coef = coef[::-1]
                interior.append(expected_error(dmrs_type, pairs, x, coef, window, rms_s))
            edge = []
            gain = []
            for x in range(x_min(dmrs_type), span * pairs):
                sel = x if x <= x_half(dmrs_type, pairs) else mirror_total(dmrs_type, pairs) - x
                coef = t["interp"][set_index, base + sel - x_min(dmrs_type), :2 * pairs] / 2.0 ** COEF_FRAC
                if sel != x:
                    coef = coef[::-1]
                edge.append(expected_error(dmrs_type, pairs, x, coef, window, rms_s))
                gain.append(np.sum(coef ** 2))
            print(f"{set_index} {window[0] * 1e6:.1f}..{window[1] * 1e6:.1f} {SNRS_DB[set_index & 3]:.0f} "
                  f"{dmrs_type} {10 * np.log10(np.mean(interior)):.1f} {10 * np.log10(max(edge)):.1f} "
                  f"{10 * np.log10(max(gain)):.1f}", flush=True)


def hex_word(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return word


def header(title):
    return (f"// {title}\n"
            "// Generated by rtl/chest/gen/gen_wiener.py, do not edit\n\n")


def write_interp_rom(path, t):
    row_w = TAPS * COEF_W
    lines = [header("Wiener interpolator coefficient ROM")]
    lines.append("module pxo_chest_wiener_rom (\n")
    lines.append("    input  logic             clk,\n")
    lines.append("    input  logic             rom_en,\n")
    lines.append("    input  logic [      9:0] rom_addr,\n")
    lines.append(f"    output logic [{row_w - 1}:0] rom_row\n")
    lines.append(");\n\n")
    lines.append("  // Look up and register one row\n")
    lines.append("  always_ff @(posedge clk) begin\n")
    lines.append("    if (rom_en) begin\n")
    lines.append("      case (rom_addr)\n")
    used = t["interp_rows_used"]
    for set_index in range(N_SETS):
        for row in range(used):
            addr = set_index * ROWS_PER_SET + row
            word = hex_word(t["interp"][set_index, row], COEF_W)
            lines.append(f"        10'd{addr}: rom_row <= {row_w}'h{word:0{row_w // 4}x};\n")
    lines.append(f"        default: rom_row <= '0;\n")
    lines.append("      endcase\n")
    lines.append("    end\n")
    lines.append("  end\n\n")
    lines.append("endmodule\n")
    with open(path, "w") as f:
        f.writelines(lines)


def write_noise_rom(path, t):
    row_w = NOISE_TAPS * COEF_W + NW_W
    lines = [header("Noise predictor coefficient ROM")]
    lines.append("module pxo_chest_noise_rom (\n")
    lines.append("    input  logic             clk,\n")
    lines.append("    input  logic             rom_en,\n")
    lines.append("    input  logic [      4:0] rom_addr,\n")
    lines.append(f"    output logic [{row_w - 1}:0] rom_row\n")
    lines.append(");\n\n")
    lines.append("  // Look up and register one row, weight in the top bits\n")
    lines.append("  always_ff @(posedge clk) begin\n")
    lines.append("    if (rom_en) begin\n")
    lines.append("      case (rom_addr)\n")
    n_rows = sum(len(v) for v in NOISE_LENGTHS.values()) + sum(
        len(v) for v in COMPLEX_LENGTHS.values())
    for variant in range(len(WINDOWS)):
        for row in range(n_rows):
            addr = variant * NOISE_ROWS_PER_VARIANT + row
            word = hex_word(t["noise"][variant, row], COEF_W)
            word |= int(t["noise_weight"][variant, row]) << (NOISE_TAPS * COEF_W)
            lines.append(f"        5'd{addr}: rom_row <= {row_w}'h{word:0{row_w // 4}x};\n")
    lines.append("        default: rom_row <= '0;\n")
    lines.append("      endcase\n")
    lines.append("    end\n")
    lines.append("  end\n\n")
    lines.append("endmodule\n")
    with open(path, "w") as f:
        f.writelines(lines)


def write_sin_rom(path, t):
    lines = [header("Quarter-wave sine ROM")]
    lines.append("module pxo_chest_sin_rom (\n")
    lines.append("    input  logic        clk,\n")
    lines.append("    input  logic        rom_en,\n")
    lines.append("    input  logic [10:0] rom_addr,\n")
    lines.append("    output logic [14:0] rom_value\n")
    lines.append(");\n\n")
    lines.append("  // Look up and register one value\n")
    lines.append("  always_ff @(posedge clk) begin\n")
    lines.append("    if (rom_en) begin\n")
    lines.append("      case (rom_addr)\n")
    for i, value in enumerate(t["sine"]):
        lines.append(f"        11'd{i}: rom_value <= 15'd{int(value)};\n")
    lines.append("        default: rom_value <= '0;\n")
    lines.append("      endcase\n")
    lines.append("    end\n")
    lines.append("  end\n\n")
    lines.append("endmodule\n")
    with open(path, "w") as f:
        f.writelines(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), ".."))
    parser.add_argument("--report", action="store_true",
                        help="print the expected interpolation errors and noise estimates instead "
                        "of writing files")
    args = parser.parse_args()
    print("gen_wiener: solving coefficient sets", flush=True)
    t = tables()
    if args.report:
        report(t)
        return 0
    print(f"gen_wiener: {t['interp_rows_used']} interpolator rows per set, {N_SETS} sets")
    print(f"gen_wiener: largest coefficient {np.abs(t['interp']).max()} "
          f"of {(1 << (COEF_W - 1)) - 1}")
    print(f"gen_wiener: window centres {t['centre']} in 2^-{PHASE_BITS} turn per subcarrier")
    paths = [os.path.join(args.out, name) for name in
             ("pxo_chest_wiener_rom.sv", "pxo_chest_noise_rom.sv", "pxo_chest_sin_rom.sv")]
    write_interp_rom(paths[0], t)
    write_noise_rom(paths[1], t)
    write_sin_rom(paths[2], t)
    print("gen_wiener: wrote the three ROM files")
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        print("gen_wiener: verible-verilog-format not found, files left unformatted")
        return 1
    subprocess.run([formatter, "--inplace"] + paths, check=True)
    print("gen_wiener: formatted with verible-verilog-format")
    return 0


if __name__ == "__main__":
    sys.exit(main())
