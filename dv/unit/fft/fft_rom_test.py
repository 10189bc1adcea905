#!/usr/bin/env python3
"""FFT twiddle octant table against the model's twiddles W(e)."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

import rom_dump  # noqa: E402
from pxo_model.common import TWIDDLE_IM, TWIDDLE_RE  # noqa: E402

OCTANT = 512


def expected_tables():
    """C[i] and S[i] for i = 0 to 512, read from octants 0 and 1 of W(e), which must agree."""
    cos = {}
    sin = {}
    for i in range(OCTANT + 1):
        # Octant 1: W(512 + r) = (S[512 - r], -C[512 - r])
        from_second = (-int(TWIDDLE_IM[2 * OCTANT - i]), int(TWIDDLE_RE[2 * OCTANT - i]))
        if i < OCTANT:
            # Octant 0: W(r) = (C[r], -S[r])
            from_first = (int(TWIDDLE_RE[i]), -int(TWIDDLE_IM[i]))
            if i > 0 and from_first != from_second:
                raise rom_dump.CheckError(f"octants 0 and 1 of W(e) disagree at {i}")
        else:
            from_first = from_second
        cos[i], sin[i] = from_first
    return {"cos": cos, "sin": sin}


if __name__ == "__main__":
    sys.exit(rom_dump.main("fft_rom_unit", expected_tables, sys.argv[1:]))
