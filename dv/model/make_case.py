#!/usr/bin/env python3
"""Make a case directory of a named type from a seed."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pxo_model.case import write_case  # noqa: E402
from pxo_model.cases import CASE_TYPES, make  # noqa: E402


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
    if not args.out:
        parser.error("--out is required")
    start = time.time()
    print("make_case: %s seed %d into %s" % (args.case_type, args.seed, args.out))
    case, summary = make(args.case_type, args.seed)
    write_case(args.out, case)
    print("make_case: %s done in %.1f s, %d saturated FFT outputs, %d clipped samples"
          % (args.case_type, time.time() - start, summary["saturated"], summary["clipped"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
