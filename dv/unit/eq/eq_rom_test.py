#!/usr/bin/env python3
"""Equalizer ROMs against the drift tables and the max-log distance terms of the model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

import rom_dump  # noqa: E402
from pxo_model.eq import SIN, distance_terms  # noqa: E402

QUARTER_ENTRIES = 257
FIELD_W = 5


def demap_words():
    """Slope a and centre c with Dq = 4 a (u_q - 256 c) in every region of every bit.

    Both come from the exact distance terms at two points inside the region, so the table is
    checked against the max-log search and not against the nearest-amplitude rule."""
    slopes = {}
    centres = {}
    for qam in range(4):
        qm = 2 * (qam + 1)
        regions = 1 << (qam + 1)
        for region in range(regions):
            low = 256 * 2 * (region - regions // 2)
            u = np.array([low + 64, low + 192], dtype=np.int64)
            terms = distance_terms(u, qm)
            for level in range(qm // 2):
                d_low, d_high = (int(v) for v in terms[:, level])
                step = d_high - d_low
                if step % (4 * 128):
                    raise rom_dump.CheckError(f"qam {qam} level {level} region {region}: "
                                              f"slope {step} / 512 not an integer")
                a = step // (4 * 128)
                offset = int(u[0]) - d_low // (4 * a)
                if d_low % (4 * a) or offset % 256:
                    raise rom_dump.CheckError(f"qam {qam} level {level} region {region}: "
                                              "centre not an integer")
                address = (qam << 6) | (level << 4) | region
                slopes[address] = a & ((1 << FIELD_W) - 1)
                centres[address] = (offset // 256) & ((1 << FIELD_W) - 1)
    return slopes, centres


def expected_tables():
    slopes, centres = demap_words()
    return {
        "trig": {i: int(SIN[i]) for i in range(QUARTER_ENTRIES)},
        "demap_slope": slopes,
        "demap_centre": centres,
    }


if __name__ == "__main__":
    sys.exit(rom_dump.main("eq_rom_unit", expected_tables, sys.argv[1:]))
