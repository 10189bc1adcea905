"""Check counting and the verdict line shared by the model self-tests."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))


class Checks:
    """Counts checks, stops at the first failure with a FAIL line."""

    def __init__(self, default_name):
        self.name = os.environ.get("PXO_TEST", default_name)
        self.count = 0

    def check(self, condition, message):
        self.count += 1
        if not condition:
            print("FAIL %s: %s" % (self.name, message))
            sys.exit(1)

    def done(self):
        if self.count == 0:
            print("FAIL %s: no check ran" % self.name)
            sys.exit(1)
        print("checks: %d" % self.count)
        print("PASS %s" % self.name)
