"""Run a ROM dump testbench and compare its words with reference tables."""

import os
import subprocess
import sys

SIM_TIMEOUT = 300

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))


class CheckError(Exception):
    pass


def run_dump(sim, work, plusargs):
    """Run the testbench and return {table: {address: value}} from its dump."""
    os.makedirs(work, exist_ok=True)
    out = os.path.join(work, "dump.txt")
    if os.path.exists(out):
        os.remove(out)
    print(f"running {sim}", flush=True)
    result = subprocess.run([sim, f"+out={out}"] + list(plusargs), timeout=SIM_TIMEOUT,
                            capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    if result.returncode != 0:
        sys.stdout.write(result.stderr)
        raise CheckError(f"simulator exit code {result.returncode}")
    if not os.path.exists(out):
        raise CheckError("the testbench wrote no dump")
    words = {}
    with open(out) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 3:
                raise CheckError(f"dump line {number} unreadable: {line.strip()}")
            try:
                value = int(fields[2], 16)
            except ValueError as error:
                message = f"dump line {number} has an unknown value: {line.strip()}"
                raise CheckError(message) from error
            words.setdefault(fields[0], {})[int(fields[1])] = value
    return words


def pack(values, width):
    """Pack signed values into one word, value 0 in the low bits."""
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return word


def compare(name, got, expected):
    """Compare every expected address of one table and return the count of wrong words."""
    if name not in got:
        print(f"FAIL {name}: no words in the dump")
        return 1
    wrong = 0
    for address in sorted(expected):
        if address not in got[name]:
            print(f"FAIL {name}: address {address} missing from the dump")
            wrong += 1
        elif got[name][address] != expected[address]:
            if wrong < 5:
                print(f"FAIL {name}: address {address} reads {got[name][address]:x}, "
                      f"expected {expected[address]:x}")
            wrong += 1
    if wrong:
        print(f"FAIL {name}: {wrong} of {len(expected)} words wrong")
    else:
        print(f"{name}: {len(expected)} words match")
    return wrong


def main(name, expected_tables, argv):
    """Command line of a ROM test: --sim, --work and simulator arguments after --."""
    import argparse
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="Verilator binary of the testbench")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("plusargs", nargs="*", help="extra simulator arguments")
    args = parser.parse_args(argv)
    try:
        print(f"{name}: computing the reference tables", flush=True)
        expected = expected_tables()
        got = run_dump(args.sim, args.work, args.plusargs)
    except (CheckError, subprocess.TimeoutExpired) as error:
        print(f"FAIL {name}: {error}")
        return 1
    wrong = sum(compare(table, got, words) for table, words in expected.items())
    if wrong:
        print(f"FAIL {name}: {wrong} words wrong")
        return 1
    print(f"PASS {name}")
    return 0
