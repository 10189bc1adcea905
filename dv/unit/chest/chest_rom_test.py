#!/usr/bin/env python3
"""Channel estimator ROMs against the coefficient formulas of the bit-true model."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

import rom_dump  # noqa: E402
from pxo_model.chest import (NOISE_LENGTHS, COMPLEX_NOISE_LENGTHS, QUARTER, ROM_ROWS,  # noqa: E402
                             ROW_LAYOUT, WINDOWS, tables)

COEF_W = 16
ROWS_PER_SET = 128
NOISE_ROWS_PER_WINDOW = 16
NOISE_TAPS = 32
HALF_TAPS = 16


def wiener_words(rom):
    """Every row of a layout entry, at 128 set + base + x - x_min, zero from 2 Qw on."""
    words = {}
    for wiener_set in range(rom.shape[0]):
        for dmrs_type, layout in ROW_LAYOUT.items():
            for qw, base in layout["base"].items():
                for x in range(layout["x_min"], layout["x_half"](qw) + 1):
                    row = base + x - layout["x_min"]
                    coefficients = list(rom[wiener_set, row, :2 * qw]) + [0] * (16 - 2 * qw)
                    words[ROWS_PER_SET * wiener_set + row] = rom_dump.pack(coefficients, COEF_W)
    rows = {address % ROWS_PER_SET for address in words}
    if len(rows) != ROM_ROWS:
        raise rom_dump.CheckError(f"layout gives {len(rows)} rows, expected {ROM_ROWS}")
    return words


def noise_word(a_q, b_q, weight):
    taps = [0] * NOISE_TAPS
    taps[:len(a_q)] = list(a_q)
    if any(b_q):
        taps[HALF_TAPS:HALF_TAPS + len(b_q)] = list(b_q)
    return rom_dump.pack(taps, COEF_W) | (int(weight) << (NOISE_TAPS * COEF_W))


def noise_words(noise):
    """Rows of type 1 then type 2 by length, then the reversed and conjugated complex rows.

    The unit page gives the rows and the second prediction's reversal, and the address order
    and packing (real parts in taps 0 to 15 and imaginary parts in taps 16 to 31 of a complex
    row, weight above the 32 taps) follow the ROM's own layout."""
    words = {}
    for window in range(len(WINDOWS)):
        row = 0
        second = []
        for dmrs_type in (0, 1):
            for length in NOISE_LENGTHS[dmrs_type]:
                a_q, b_q, weight, _ = noise[(window, dmrs_type, length)]
                a_q = a_q[:length]
                b_q = b_q[:length]
                words[NOISE_ROWS_PER_WINDOW * window + row] = noise_word(a_q, b_q, weight)
                row += 1
                if length in COMPLEX_NOISE_LENGTHS[dmrs_type]:
                    second.append(noise_word(a_q[::-1], -b_q[::-1], weight))
        for word in second:
            words[NOISE_ROWS_PER_WINDOW * window + row] = word
            row += 1
    return words


def expected_tables():
    rom, _, noise = tables()
    return {
        "wiener": wiener_words(rom),
        "noise": noise_words(noise),
        "sin": {i: int(value) for i, value in enumerate(QUARTER)},
    }


if __name__ == "__main__":
    sys.exit(rom_dump.main("chest_rom_unit", expected_tables, sys.argv[1:]))
