#!/usr/bin/env python3
"""Reciprocal seed table against the model's table."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

import rom_dump  # noqa: E402
from pxo_model.mmse import RECIP_TABLE  # noqa: E402


def expected_tables():
    return {"recip": {i: int(v) for i, v in enumerate(RECIP_TABLE)}}


if __name__ == "__main__":
    sys.exit(rom_dump.main("mmse_rom_unit", expected_tables, sys.argv[1:]))
