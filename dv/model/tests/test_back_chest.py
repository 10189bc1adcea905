#!/usr/bin/env python3
"""DMRS extraction and channel-estimation models: Gold sequence, tables, LS values, estimates."""

import math

import numpy as np
from py3gpp import nrPRBS

from checks import Checks
from pxo_model.case import Descriptor
from pxo_model.common import RE_FRAC_W
from pxo_model.chest import (ROW_LAYOUT, TYPE_CONST, WINDOWS, intake, noise, re_positions, tables,
                             theta_word, group_sets)
from pxo_model.dmrs import c_init, combos, gold, occasions, port_fields
from pxo_model.wavegen import dmrs_port_res

# Expected interpolation error at 300 ns rms of the channel-estimation page (centre, worst)
PAGE_ERROR_DB = {(0, 0): (-71.3, -41.6), (0, 1): (-67.6, -25.4), (1, 0): (-50.9, -30.2),
                 (1, 1): (-52.1, -20.3), (2, 0): (-40.8, -23.4), (2, 1): (-40.0, -15.9),
                 (3, 0): (-29.9, -15.9), (3, 1): (-28.2, -11.1)}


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


# Expected noise estimate over the true noise at 300 ns rms and 30 dB, sets 0 to 3, of the
# channel-estimation page, by (type, L_n) in dB
PAGE_NOISE_DB = {(0, 6): 4.2, (0, 12): 0.0, (0, 16): 0.0, (1, 4): 17.4, (1, 8): 5.3,
                 (1, 12): 2.7, (1, 16): 0.1, (1, 20): 0.0, (1, 24): 0.0, (1, 28): 0.0,
                 (1, 32): 0.0}


def expected_noise(wiener_set, dmrs_type, length):
    """Estimate over true noise in dB of the rounded noise row of a window, for taps every 6 ns
    from 0 to 3 us with power exp(-delay / 300 ns), first tap at the window timing, both ports
    present and the noise 30 dB below the power of z, for the first prediction of the row."""
    a_q, b_q, weight, _ = tables()[2][(wiener_set // 4, dmrs_type, length)]
    c = (a_q + 1j * b_q) / 8192.0
    window = WINDOWS[wiener_set // 4]
    centre = (window[0] + window[1]) / 2
    delays = np.arange(0, 3001, 6) * 1e-9
    power = np.exp(-delays / 300e-9)
    power /= power.sum()
    p = re_positions(dmrs_type, length)
    s = (-1.0) ** np.arange(length)

    # Correlation of the derotated z = H1 + s H2, and the residual z_t - sum c_i z_i
    d = (p[:, None] - p[None, :]).astype(float)[..., None]
    r_zz = (power * np.exp(-2j * np.pi * 30e3 * d * (delays - centre))).sum(axis=-1)
    r_zz *= 1 + np.outer(s, s)
    sigma2 = 2 * 10 ** (-30 / 10)
    g = -c.astype(complex)
    g[length // 2 - 1] += 1
    channel = float(np.real(g @ r_zz @ np.conj(g)))
    estimate = (channel + sigma2 * np.sum(np.abs(g) ** 2)) * weight / 4096.0
    return 10 * math.log10(estimate / sigma2)


def check_tables(t):
    rom, _, noise_rows = tables()
    t.check(np.abs(rom).max() == 28819, "largest coefficient %d, the page says 28,819"
            % np.abs(rom).max())
    for (wiener_set, dmrs_type), (centre, worst) in sorted(PAGE_ERROR_DB.items()):
        got = expected_error(wiener_set, dmrs_type, rom[wiener_set])
        print("tables: set %d type %d: centre %.1f dB (page %.1f), worst %.1f dB (page %.1f)"
              % (wiener_set, dmrs_type + 1, got[0], centre, got[1], worst))
        t.check(abs(got[0] - centre) <= 0.1 and abs(got[1] - worst) <= 0.1,
                "set %d type %d expected error differs from the page" % (wiener_set, dmrs_type + 1))
    for key, (a, b, weight, _) in noise_rows.items():
        length = key[2]
        complex_row = length in (6,) if key[1] == 0 else length in (4, 8)
        t.check(a[length // 2 - 1] == 0 and b[length // 2 - 1] == 0 and a.size == length,
                "noise row %s" % (key,))
        t.check(complex_row == bool(np.any(b)), "noise row %s is %s" % (key, "real" if complex_row
                                                                         else "complex"))
        t.check(weight == round(4096 / (1 + np.sum((a / 8192.0) ** 2) + np.sum((b / 8192.0) ** 2))),
                "noise weight %s" % (key,))
    for (dmrs_type, length), page in sorted(PAGE_NOISE_DB.items()):
        got = expected_noise(0, dmrs_type, length)
        print("tables: noise row type %d, %d REs: estimate %.1f dB over the noise (page %.1f)"
              % (dmrs_type + 1, length, got, page))
        t.check(abs(got - page) <= 0.1, "noise row type %d, %d REs: %.1f dB, the page says %.1f"
                % (dmrs_type + 1, length, got, page))


def flat_reb(desc, n_rb, gains, exponent=0):
    """REB arrays of a noiseless flat channel: antenna a receives sum_v gains[a][v] x_v."""
    reb = np.zeros((14, 4, 12 * n_rb), dtype=complex)
    for sym in desc.dmrs_symbols():
        for v in range(desc.layers):
            sc, value = dmrs_port_res(desc, v, sym)
            for a in range(4):
                reb[sym, a, sc] += gains[a][v] * value
    scale = 2.0 ** (RE_FRAC_W - exponent)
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


def check_time_modes(t, rng):
    from types import SimpleNamespace

    from pxo_model.chest import blend, channel_sets, interp_alpha

    # The page's example: DMRS at 2 and 11, PDSCH 2 to 13, alpha 128, the last group holds
    desc = Descriptor(abs_slot=5, rb_start=2, rb_count=16, layers=4, dmrs_type=0,
                      dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 1, 2, 3], n_id=123,
                      prg_size=2, sym_start=2, sym_count=12, time_mode=1)
    t.check(interp_alpha(desc, 0) == 128 and interp_alpha(desc, 1) is None,
            "alpha of the page's example")
    desc.time_mode = 0
    t.check(interp_alpha(desc, 0) is None, "HOLD interpolates")

    # Four occasions and double symbols against the exact centre position
    for mask, double, start, count in (((1 << 2) | (1 << 5) | (1 << 8) | (1 << 11), 0, 0, 14),
                                       ((3 << 2) | (3 << 10), 1, 2, 12),
                                       ((1 << 3) | (1 << 7) | (1 << 11), 0, 1, 13)):
        desc = Descriptor(rb_count=4, dmrs_sym_mask=mask, dmrs_double=double, sym_start=start,
                          sym_count=count, time_mode=1)
        starts = [s for s in range(14) if mask >> s & 1][::2 if double else 1]
        for g in range(len(starts) - 1):
            low = 0 if g == 0 else starts[g] + double + 1
            first = max(low, start)
            last = min(starts[g + 1] + double, start + count - 1)
            exact = (first + last - 2 * starts[g] - double) / (2 * (starts[g + 1] - starts[g]))
            alpha = interp_alpha(desc, g)
            t.check(abs(alpha / 256 - min(max(exact, 0), 1)) <= 1 / 256,
                    "alpha %d of group %d against %.4f" % (alpha, g, exact))

    # Blend end points and exponent alignment
    a = rng.integers(-32767, 32768, (50, 4, 4))
    b = rng.integers(-32767, 32768, (50, 4, 4))
    h_exp, h_re, _ = blend(0, -3, a, a, -3, b, b)
    t.check(h_exp == -3 and np.array_equal(h_re, a), "alpha 0 is not occasion g")
    h_exp, h_re, _ = blend(256, -5, a, a, -3, b, b)
    t.check(h_exp == -3 and np.array_equal(h_re, b), "alpha 256 is not occasion g + 1")
    t.check(np.abs(blend(128, -3, a, a, -3, b, b)[1]).max() <= 32767, "blend range")

    # Interpolation of a channel that changes between two occasions
    desc = Descriptor(abs_slot=5, rb_start=2, rb_count=16, layers=4, dmrs_type=0,
                      dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 1, 2, 3], n_id=123,
                      prg_size=2, sym_start=2, sym_count=12, time_mode=1)
    first = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * 1000
    second = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * 1000
    re_a, im_a, exponent = flat_reb(desc, 20, first)
    re_b, im_b, _ = flat_reb(desc, 20, second)
    re_a[11], im_a[11] = re_b[11], im_b[11]
    context = SimpleNamespace(reb_re=re_a, reb_im=im_a, exponent=exponent, n_fft=512, backoff=0,
                              regs={})
    sets, _ = channel_sets(desc, 0, context, 0)
    expect = [(first + second) / 2, second]
    for g, group in enumerate(sets):
        h = (group.h_re + 1j * group.h_im) * 2.0 ** group.h_exp[:, None, None]
        err = np.median(np.abs(h - expect[g].T[None]) / np.abs(expect[g]).max())
        t.check(err < 2e-3, "INTERP group %d: median channel error %.2e" % (g, err))
    print("time modes: alpha of the page's example and of 7 groups, blend end points, and an "
          "interpolated flat channel within 2e-3")


def check_set_choice(t):
    from pxo_model.chest import choose_set, half_log

    for x in list(range(1, 600)) + [2 ** 40 + 5, 3 * 2 ** 39]:
        k = x.bit_length() - 1
        t.check(half_log(x) == 2 * k + (x >= 1.5 * 2 ** k), "L(%d)" % x)

    # Reset thresholds: T0 29, T1 20, T2 14, T_DS 0xFCC5 (type 1) and 0xF8D6 (type 2)
    power = [1 << 20] * 4
    for m_target, index in ((29, 0), (28, 1), (20, 1), (19, 2), (14, 2), (13, 3)):
        # m = L(P) - L(N0) + 20 + 4 E - L(NV) - 2 nv_exp with P = 2^22, N0 = 1, L(NV) 4 or 5
        nv = [1, 1, 1, 1] if m_target % 2 == 0 else [2, 2, 1, 1]
        nv_exp = (64 - half_log(sum(nv)) - m_target) // 2
        chosen, narrow, m = choose_set(0, 1, power, 0, 0, 0, nv, nv_exp)
        t.check(m == m_target and chosen == index and not narrow,
                "m %d chose %d (m %d)" % (m_target, chosen, m))
    t.check(choose_set(0, 0, power, 0, 0, 0, [1] * 4, 0)[2] == -128, "no count gives m -128")
    t.check(choose_set(0, 4, [0] * 4, 0, 0, 0, [1] * 4, 0)[0] == 3, "no power gives set 3")
    t.check(choose_set(0, 4, power, 0, 0, 0, [0] * 4, 0)[:2] == (0, False), "no noise gives set 0")

    # Narrow window at the threshold: p = 2^14 needs no shift, |c|^2 2^16 against T_DS p^2
    total = 1 << 14
    for dmrs_type, t_ds in ((0, 0xFCC5), (1, 0xF8D6)):
        c = int(np.ceil(np.sqrt(t_ds * total * total / 65536.0)))
        while c * c * 65536 >= t_ds * total * total:
            c -= 1
        below = choose_set(dmrs_type, 4, [total // 4] * 4, c, 0, 0, [0] * 4, 0)
        above = choose_set(dmrs_type, 4, [total // 4] * 4, c + 1, 0, 0, [0] * 4, 0)
        t.check(not below[1] and below[0] == 0 and above[1] and above[0] == 4,
                "type %d narrow-window threshold" % (dmrs_type + 1))
    print("set choice: L(x), the SNR thresholds, the empty cases and the narrow-window threshold")


def main():
    t = Checks("model_back_chest")
    rng = np.random.default_rng(51)
    check_gold(t, rng)
    check_ports(t)
    check_tables(t)
    check_estimates(t, rng)
    check_time_modes(t, rng)
    check_set_choice(t)
    t.done()


if __name__ == "__main__":
    main()
