#!/usr/bin/env python3
"""Two identical antennas without noise: flagged sets, their SINR, LLRs and the record."""

import os
import sys

import numpy as np

from checks import Checks

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

# Reported SINR of flagged sets may exceed the SINR measured from their errors by this much
OVERSTATE_DB = 3.0
# Flagged LLRs must average below this share of the four-antenna slot's LLRs
LLR_SHARE = 0.25


def main():
    t = Checks("model_back_same_antennas")
    import back_cases

    params = back_cases.CASE_TYPES["e2e_same_antennas"]()
    _, summary = back_cases.build(params, 421, progress=print)
    normal, same = back_cases.same_antennas_figures(summary["back"], summary["wave"])

    # Counts and LLR size first, then the SINR that the flagged sets report
    t.check(same["flagged"] is not None, "no set of the slot with identical antennas is flagged")
    t.check(same["clamp_count"] == same["flagged_sets"],
            "the record counts %d clamped sets of %d flagged" % (same["clamp_count"],
                                                                 same["flagged_sets"]))
    share = same["flagged"]["mean_llr"] / normal["unflagged"]["mean_llr"]
    print("same antennas: flagged mean |LLR| %.1f is %.2f of the four-antenna slot's %.1f, "
          "limit %.2f" % (same["flagged"]["mean_llr"], share, normal["unflagged"]["mean_llr"],
                          LLR_SHARE))
    t.check(share <= LLR_SHARE, "flagged LLRs are not small")
    # Reported and measured SINR both come from the mean error power over the REs, once over
    # every flagged RE and once over the REs whose set reports the layer above 0
    flagged = same["flagged"]
    over = flagged["reported_db"] - flagged["measured_db"]
    print("same antennas: flagged sets report %s dB more SINR than their errors show, limit "
          "%.1f dB" % (np.round(over, 1), OVERSTATE_DB))
    t.check(np.all(over <= OVERSTATE_DB),
            "flagged sets overstate the SINR by up to %.1f dB on layer %d"
            % (over.max(), int(np.argmax(over))))
    live = flagged["live_res"] > 0
    over_live = (flagged["live_reported_db"] - flagged["live_measured_db"])[live]
    print("same antennas: over the REs that report the layer above 0, flagged sets report %s dB "
          "more, limit %.1f dB" % (np.round(over_live, 1), OVERSTATE_DB))
    t.check(np.all(over_live <= OVERSTATE_DB),
            "flagged sets that report a layer above 0 overstate its SINR by up to %.1f dB"
            % over_live.max())
    unflagged = same["unflagged"]
    if unflagged is not None:
        gap = np.abs(unflagged["reported_db"] - unflagged["measured_db"])
        print("same antennas: unflagged REs of the slot: reported and measured SINR %s dB apart"
              % np.round(gap, 1))
    t.done()


if __name__ == "__main__":
    main()
