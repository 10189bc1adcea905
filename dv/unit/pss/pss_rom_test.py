#!/usr/bin/env python3
"""PSS decimation filter and waveform tables against the search model's formulas."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

import rom_dump  # noqa: E402
from pxo_model.search import fir_taps, pss_waveform  # noqa: E402

FFT_SIZES = (512, 1024, 2048, 4096)
FIR_PHASE_W = 5
FIR_PHASES = 8
FIR_COEF_W = 16
PSS_CHUNK = 16
PSS_CHUNK_W = 3
PSS_Q_W = 8


def fir_words():
    """Address {FFT size code, phase}: h[r D + phase] for r = 0 to 7, r = 0 in the low bits."""
    words = {}
    for code, n_fft in enumerate(FFT_SIZES):
        taps, _ = fir_taps(n_fft)
        d = n_fft // 128
        if len(taps) != FIR_PHASES * d:
            raise rom_dump.CheckError(f"FFT {n_fft}: {len(taps)} taps, expected {FIR_PHASES * d}")
        for phase in range(d):
            coefficients = [taps[r * d + phase] for r in range(FIR_PHASES)]
            words[(code << FIR_PHASE_W) | phase] = rom_dump.pack(coefficients, FIR_COEF_W)
    return words


def seq_words():
    """Address {N_ID(2), chunk}: taps 16 chunk to 16 chunk + 15, tap 0 in the low bits, each
    tap with its imaginary part above its real part."""
    words = {}
    for n_id2 in range(3):
        q = pss_waveform(n_id2)
        for chunk in range(128 // PSS_CHUNK):
            parts = []
            for n in range(PSS_CHUNK * chunk, PSS_CHUNK * (chunk + 1)):
                parts += [int(q[n].real), int(q[n].imag)]
            words[(n_id2 << PSS_CHUNK_W) | chunk] = rom_dump.pack(parts, PSS_Q_W)
    return words


def expected_tables():
    return {"fir": fir_words(), "seq": seq_words()}


if __name__ == "__main__":
    sys.exit(rom_dump.main("pss_rom_unit", expected_tables, sys.argv[1:]))
