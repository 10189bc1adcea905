#!/usr/bin/env python3
"""Shared cosine and sine table against the quarter-wave table of the model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rom_dump  # noqa: E402
from pxo_model.common import SINCOS_COS, SINCOS_SIN  # noqa: E402

WORD_MASK = 0xFFFF


def expected_tables():
    return {
        "cos": {i: int(v) & WORD_MASK for i, v in enumerate(SINCOS_COS)},
        "sin": {i: int(v) & WORD_MASK for i, v in enumerate(SINCOS_SIN)},
    }


if __name__ == "__main__":
    sys.exit(rom_dump.main("common_sincos_rom", expected_tables, sys.argv[1:]))
