"""Run a unit testbench from its test script and report the script's result."""

import subprocess
import sys
from pathlib import Path


class CheckError(Exception):
    pass


def stream(command, prefix, timeout=None):
    """Run the testbench, echo each output line behind prefix as it comes, and return the exit
    code and whether a line reported a failure."""
    failed = False
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as process:
        for line in process.stdout:
            line = line.rstrip()
            print(prefix + line, flush=True)
            if line.startswith("FAIL") or "%Error" in line or "%Fatal" in line:
                failed = True
        process.wait(timeout=timeout)
    return process.returncode, failed


def run_logged(command, out_path, name, log):
    """Run the testbench, and tell whether it ended cleanly with no failure line and wrote its
    output file. Every failure is logged."""
    log(f"{name}: running the testbench")
    code, failed = stream(command, "  ")
    if code != 0 or failed:
        log(f"FAIL {name}: testbench exit code {code}")
        return False
    if not Path(out_path).exists():
        log(f"FAIL {name}: no testbench output")
        return False
    return True


def report(name, failures, log):
    """Log the first 30 failures and the result line, and return the script's exit code."""
    if failures:
        for failure in failures[:30]:
            log(f"FAIL {name}: {failure}")
        log(f"FAIL {name}: {len(failures)} failed checks")
        return 1
    log(f"PASS {name}")
    return 0


def run_checked(command, timeout):
    """Run the testbench, and raise CheckError unless it exits with code 0."""
    code, _ = stream(command, "  sim: ", timeout)
    if code != 0:
        raise CheckError(f"simulation exited with code {code}")


def run_captured(command, timeout):
    """Run the testbench to its end, print its output, and raise CheckError unless it exits
    with code 0, in which case its error output is printed too."""
    result = subprocess.run(command, timeout=timeout, capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    if result.returncode != 0:
        sys.stdout.write(result.stderr)
        raise CheckError(f"simulator exit code {result.returncode}")


def finish(name, run, args, failed):
    """Call run(args), which returns its count of failures, and print the result line, with
    failed naming what the count counts. Return the script's exit code."""
    try:
        failures = run(args)
    except CheckError as error:
        print(f"FAIL {error}")
        return 1
    if failures:
        print(f"FAIL {name}: {failures} {failed}")
        return 1
    print(f"PASS {name}")
    return 0
