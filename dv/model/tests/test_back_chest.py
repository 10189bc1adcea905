#!/usr/bin/env python3
"""DMRS extraction and channel-estimation models: Gold sequence, tables, LS values, estimates."""

import math

import numpy as np
from py3gpp import nrPRBS

from checks import Checks
from pxo_model.case import Descriptor
from pxo_model.chest import (ROW_LAYOUT, TYPE_CONST, WINDOWS, intake, noise, re_positions, tables,
                             theta_word, group_sets)
from pxo_model.dmrs import c_init, combos, gold, occasions, port_fields
from pxo_model.wavegen import dmrs_port_res

# Expected interpolation error at 300 ns rms of the channel-estimation page (centre, worst)
PAGE_ERROR_DB = {(0, 0): (-67.7, -36.5), (0, 1): (-60.8, -19.6), (1, 0): (-49.3, -25.9),
                 (1, 1): (-47.9, -15.9), (2, 0): (-40.1, -20.6), (2, 1): (-40.6, -12.2),
                 (3, 0): (-35.1, -14.6), (3, 1): (-31.2, -8.1)}


def check_gold(t, rng):
    for _ in range(20):
        init = int(rng.integers(0, 1 << 31))
        t.check(np.array_equal(gold(init, 5000), np.asarray(nrPRBS(init, 5000), dtype=np.int64)),
                "Gold sequence differs from py3gpp for c_init %d" % init)
    ref = (2 ** 17 * (14 * 7 + 3 + 1) * (2 * 1007 + 1) + 2 * 1007 + 1) % 2 ** 31
    t.check(c_init(20487, 3, 1007, 1) == ref, "c_init")
    print("gold: 20 sequences match py3gpp, c_init with the slot taken modulo 20")


def check_ports(t):
    t.check([port_fields(0, p) for p in range(8)] ==
            [(0, 0, 0), (0, 1, 0), (1, 0, 0), (1, 1, 0), (0, 0, 1), (0, 1, 1), (1, 0, 1), (1, 1, 1)],
            "type 1 port fields")
    t.check([port_fields(1, p)[0] for p in range(12)] == [0, 0, 1, 1, 2, 2, 0, 0, 1, 1, 2, 2],
            "type 2 CDM groups")
    desc = Descriptor(layers=4, dmrs_type=0, ports=[4, 0, 2, 5])
    order, per_layer = combos(desc)
    t.check(order == [(0, 1), (0, 0), (1, 0)] and per_layer == [(0, 0), (1, 0), (2, 0), (0, 1)],
            "combo order %s %s" % (order, per_layer))
    print("ports: CDM groups, covers and combo numbering")


def expected_error(wiener_set, dmrs_type, rows):
    """Noiseless MSE of the rounded rows of a window of 8 pairs, both ports present, for taps
    every 6 ns from 0 to 3 us with power exp(-delay / 300 ns), first tap at the window timing:
    (mean over x = 4S - 4 to 5S - 1, worst over every output of the window) in dB."""
    const = TYPE_CONST[dmrs_type]
    layout = ROW_LAYOUT[dmrs_type]
    qw = 8
    window = WINDOWS[wiener_set // 4]
    centre = (window[0] + window[1]) / 2
    p = re_positions(dmrs_type, 2 * qw)
    s = (-1.0) ** np.arange(2 * qw)
    delays = np.arange(0, 3001, 6) * 1e-9
    power = np.exp(-delays / 300e-9)
    power /= power.sum()

    def corr(d):
        d = np.asarray(d, dtype=np.float64)[..., None]
        return (power * np.exp(-2j * np.pi * d * 30e3 * (delays - centre))).sum(axis=-1)

    def mse(x):
        x_half = layout["x_half"](qw)
        if x > x_half:
            row = rows[layout["base"][qw] + layout["X"](qw) - x - layout["x_min"]][:2 * qw][::-1]
        else:
            row = rows[layout["base"][qw] + x - layout["x_min"]][:2 * qw]
        c = row / 8192.0
        cross = np.sum(c * corr(x - p))
        auto = c @ (corr(p[:, None] - p[None, :]) * (1 + np.outer(s, s))) @ c
        return float(np.real(1 - 2 * cross + auto))

    centre_x = range(4 * const["S"] - 4, 5 * const["S"])
    mean = np.mean([mse(x) for x in centre_x])
    worst = max(mse(x) for x in range(layout["x_min"], const["S"] * qw))
    return 10 * math.log10(mean), 10 * math.log10(worst)


def check_tables(t):
    rom, _, noise_rows = tables()
    t.check(np.abs(rom).max() == 24620, "largest coefficient %d, the page says 24,620"
            % np.abs(rom).max())
    for (wiener_set, dmrs_type), (centre, worst) in sorted(PAGE_ERROR_DB.items()):
        got = expected_error(wiener_set, dmrs_type, rom[wiener_set])
        print("tables: set %d type %d: centre %.1f dB (page %.1f), worst %.1f dB (page %.1f)"
              % (wiener_set, dmrs_type + 1, got[0], centre, got[1], worst))
        t.check(abs(got[0] - centre) <= 0.1 and abs(got[1] - worst) <= 0.1,
                "set %d type %d expected error differs from the page" % (wiener_set, dmrs_type + 1))
    for key, (c, weight, _) in noise_rows.items():
        length = key[2]
        t.check(c[length // 2 - 1] == 0 and c.size == length, "noise row %s" % (key,))
        t.check(weight == round(4096 / (1 + np.sum((c / 8192.0) ** 2))), "noise weight %s" % (key,))


def flat_reb(desc, n_rb, gains, exponent=0):
    """REB arrays of a noiseless flat channel: antenna a receives sum_v gains[a][v] x_v."""
    reb = np.zeros((14, 4, 12 * n_rb), dtype=complex)
    for sym in desc.dmrs_symbols():
        for v in range(desc.layers):
            sc, value = dmrs_port_res(desc, v, sym)
            for a in range(4):
                reb[sym, a, sc] += gains[a][v] * value
    scale = 2.0 ** -exponent
    re = np.round(reb.real * scale).astype(np.int64)
    im = np.round(reb.imag * scale).astype(np.int64)
    return re, im, np.full(14, exponent, dtype=np.int64)


def check_estimates(t, rng):
    cases = [dict(dmrs_type=0, dmrs_double=0, cdm_no_data=2, ports=[0, 1, 2, 3], mask=(1 << 2) | (1 << 11)),
             dict(dmrs_type=1, dmrs_double=1, cdm_no_data=3, ports=[0, 7, 2, 10], mask=(3 << 2) | (3 << 9)),
             dict(dmrs_type=0, dmrs_double=1, cdm_no_data=1, ports=[0, 1, 4, 5], mask=3 << 3)]
    for case in cases:
        n_rb = 20
        desc = Descriptor(abs_slot=5, rb_start=2, rb_count=16, layers=4, dmrs_type=case["dmrs_type"],
                          dmrs_double=case["dmrs_double"], cdm_no_data=case["cdm_no_data"],
                          dmrs_sym_mask=case["mask"], ports=case["ports"], n_id=123, prg_size=2,
                          ref_rb=3)
        gains = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * 1000
        re, im, exponent = flat_reb(desc, n_rb, gains)
        theta = theta_word(0, 0, 0)
        order, per_layer = combos(desc)
        for occasion in occasions(desc, re, im, exponent):
            store = intake(desc, occasion, theta, order)
            h_exp, h_re, h_im = group_sets(desc, store, theta, 0, order, per_layer)
            h = (h_re + 1j * h_im) * 2.0 ** h_exp
            err = (np.abs(h - gains.T[None, :, :]) / np.abs(gains).max()).max(axis=(1, 2))

            # The filter extrapolates at the allocation edges
            t.check(np.median(err) < 2e-3 and err.max() < 0.2,
                    "type %d double %d: channel error %.2e median, %.2e at worst"
                    % (desc.dmrs_type + 1, desc.dmrs_double, np.median(err), err.max()))
            nv, nv_exp = noise(desc, store, 0)
            level = nv.max() * 2.0 ** nv_exp / np.mean(np.abs(gains) ** 2)
            t.check(level < 1e-4, "noise of a noiseless flat channel %.2e" % level)
        print("estimates: type %d, %s symbol, %d CDM groups without data: flat channel within 2e-3 (median)"
              % (desc.dmrs_type + 1, "double" if desc.dmrs_double else "single", desc.cdm_no_data))


def main():
    t = Checks("model_back_chest")
    rng = np.random.default_rng(51)
    check_gold(t, rng)
    check_ports(t)
    check_tables(t)
    check_estimates(t, rng)
    t.done()


if __name__ == "__main__":
    main()
