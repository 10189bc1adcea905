#!/usr/bin/env python3
"""Equalizer model: RE map, layer estimates, drift rotation, demapper and LLR framing."""

import math

import numpy as np

from checks import Checks
from pxo_model.case import Descriptor
from pxo_model.eq import (COS, QAM_CONST, SIN, amplitudes, data_re_mask, demap, distance_terms,
                          drift_index, hold_group, layer_estimates, llr_gain, occ_count,
                          used_groups)
from pxo_model.records import llr_block, parse_llr_blocks
from pxo_model.wavegen import data_mask, qam_map


def random_desc(rng, n_rb):
    dmrs_type = int(rng.integers(0, 2))
    double = int(rng.integers(0, 2))
    sym_start = int(rng.integers(0, 4))
    sym_count = int(rng.integers(6, 15 - sym_start))
    candidates = list(range(sym_start, sym_start + sym_count - double))
    starts = sorted(rng.choice(candidates, size=min(len(candidates), int(rng.integers(1, 5))),
                               replace=False))
    mask = 0
    last = -2
    for s in starts:
        if s <= last + double:
            continue
        mask |= 1 << s
        if double:
            mask |= 1 << (s + 1)
        last = s
    rb_start = int(rng.integers(0, n_rb))
    rm = []
    for _ in range(4):
        rm.append(dict(enable=int(rng.integers(0, 2)), rb_start=int(rng.integers(0, n_rb)),
                       rb_count=int(rng.integers(0, n_rb)), rb_period=int(rng.integers(0, 16)),
                       sc_mask=int(rng.integers(0, 4096)), sym_mask=int(rng.integers(0, 1 << 14))))
    return Descriptor(rb_start=rb_start, rb_count=int(rng.integers(1, n_rb - rb_start + 1)),
                      sym_start=sym_start, sym_count=sym_count, layers=int(rng.integers(1, 5)),
                      qam=int(rng.integers(0, 4)), dmrs_type=dmrs_type, dmrs_double=double,
                      cdm_no_data=int(rng.integers(1, 3 + dmrs_type)), dmrs_sym_mask=mask,
                      ssb_sym_mask=int(rng.integers(0, 1 << 14)),
                      ssb_rb_start=int(rng.integers(0, n_rb)),
                      ssb_rb_count=int(rng.integers(0, 21)), rm=rm)


def check_re_map(t, rng):
    total = 0
    for _ in range(300):
        desc = random_desc(rng, 51)
        ours = data_re_mask(desc)
        other = data_mask(desc)
        t.check(np.array_equal(ours, other), "RE map differs from the waveform generator's")
        total += int(ours.sum())
    print("re map: 300 random descriptors agree with the waveform generator (%d REs)" % total)

    # Groups: HOLD rules on the example slot and on double symbols
    desc = Descriptor(sym_start=0, sym_count=14, dmrs_sym_mask=(1 << 2) | (1 << 11))
    groups = [hold_group(desc, l) for l in range(14)]
    t.check(groups == [0] * 12 + [1] * 2, "groups of DMRS 2 and 11: %s" % groups)
    desc = Descriptor(sym_start=0, sym_count=14, dmrs_double=1,
                      dmrs_sym_mask=(3 << 2) | (3 << 6) | (3 << 10))
    groups = [hold_group(desc, l) for l in range(14)]
    t.check(groups == [0] * 8 + [1] * 4 + [2] * 2 and occ_count(desc) == 3,
            "groups of double DMRS 2, 6, 10: %s" % groups)
    print("groups: HOLD groups as the microarchitecture page describes")

    # Groups that serve REs end at the group of the last PDSCH symbol
    for mask, double, start, count, want in (((1 << 2) | (1 << 11), 0, 0, 14, 2),
                                             ((1 << 2) | (1 << 13), 0, 0, 14, 1),
                                             ((1 << 2) | (1 << 11), 0, 2, 9, 1),
                                             ((3 << 2) | (3 << 6) | (3 << 10), 1, 0, 14, 3),
                                             ((3 << 2) | (3 << 12), 1, 0, 14, 1),
                                             (1 << 5, 0, 3, 0, 1)):
        desc = Descriptor(sym_start=start, sym_count=count, dmrs_double=double, dmrs_sym_mask=mask)
        t.check(used_groups(desc) == want, "used groups of mask %04x, symbols %d to %d: %d, not %d"
                % (mask, start, start + count - 1, used_groups(desc), want))
    print("groups: the groups that serve REs end at the group of the last PDSCH symbol")


def check_layer_estimates(t, rng):
    n = 3000
    w_re = rng.integers(-32767, 32768, (n, 4, 4))
    w_im = rng.integers(-32767, 32768, (n, 4, 4))
    y_re = rng.integers(-(1 << 18) + 1, 1 << 18, (n, 4))
    y_im = rng.integers(-(1 << 18) + 1, 1 << 18, (n, 4))
    w_exp = rng.integers(-40, 20, n)
    e_y = rng.integers(-20, 10, n)
    z_re, z_im = layer_estimates(w_re, w_im, w_exp, y_re, y_im, e_y)
    for i in range(0, n, 7):
        for v in range(4):
            acc = sum(complex(int(w_re[i, v, a]), int(w_im[i, v, a]))
                      * complex(int(y_re[i, a]), int(y_im[i, a])) for a in range(4))
            big_e = int(w_exp[i] + e_y[i] + 9)
            for part, got in ((int(acc.real), z_re[i, v]), (int(acc.imag), z_im[i, v])):
                if big_e >= 0:
                    value = part * 2 ** big_e
                else:
                    value = (part + 2 ** (-big_e - 1)) // 2 ** -big_e
                t.check(got == max(-32767, min(32767, value)), "z differs at RE %d layer %d" % (i, v))
    print("layer estimates: %d REs against Python integers" % n)

    # Check that a shift of 63 or more rounds a negative sum to 0
    y_re = np.full((4, 4), -(1 << 18) + 1)
    w_re = np.full((4, 4, 4), 32767)
    zeros = np.zeros((4, 4, 4), dtype=np.int64)
    z_re, z_im = layer_estimates(w_re, zeros, np.array([-63, -72, -100, -128]), y_re,
                                 np.zeros((4, 4), dtype=np.int64), np.full(4, -9))
    t.check(not z_re.any() and not z_im.any(), "E of -63 and below does not give 0: %s" % z_re)
    print("layer estimates: E of -63 to -128 give 0 for negative sums")


def check_rotation(t, rng):
    t.check(COS[0] == 16384 and SIN[0] == 0 and SIN[256] == 16384, "table corners")
    exact = 16384 * np.sin(2 * np.pi * np.arange(1024) / 1024)
    t.check(np.all(np.abs(np.abs(exact - np.floor(exact)) - 0.5) > 1e-6), "a table entry is a tie")
    for f in range(4):
        n_fft = 512 << f
        n_rb = (24, 51, 106, 273)[f]
        sc = np.arange(12 * n_rb)
        index = drift_index(np.full(sc.size, 2), sc, 2, 2, 1234, f, n_rb)
        t.check(np.all(index == 0), "no rotation on the occasion's own symbol")
        for drift in (1000, -2621, 32767):
            for sym, s_g, e_g in ((9, 2, 2), (0, 2, 3), (13, 10, 11)):
                index = drift_index(np.full(sc.size, sym), sc, s_g, e_g, drift, f, n_rb)
                dh = 2 * sym - s_g - e_g
                turns = -(sc - 6 * n_rb) * (dh / 2) * (drift / 2 ** 16) / n_fft
                want = np.mod(np.round(np.mod(turns, 1.0) * 1024), 1024)
                err = np.minimum(np.abs(index - want), 1024 - np.abs(index - want))
                t.check(err.max() <= 1, "drift phase off by %d steps (FFT %d, drift %d)"
                        % (err.max(), n_fft, drift))
    print("rotation: drift phase within one table step of -kc (dh/2) (d/2^16) / N")


def check_demapper(t, rng):
    for qam, (qm, p, k, c2) in QAM_CONST.items():
        c = 1 / math.sqrt((2, 10, 42, 170)[qam])
        t.check(k == round(4096 / c) and c2 == round(2 ** 24 * c * c), "constants of qam %d" % qam)
        u = np.arange(-32767, 32768, dtype=np.int64)
        d = distance_terms(u, qm)
        t.check(np.all(d % 4 == 0), "Dq not a multiple of 4")
        if qm == 2:
            t.check(np.array_equal(d[:, 0], 4 * u), "QPSK Dq is not 4 u")
        if qm == 4:
            t.check(np.array_equal(d[:, 1], 4 * (512 - np.abs(u))), "16QAM b(2) Dq")

        # Linear between consecutive even amplitudes
        for j in range(qm // 2):
            second = d[2:, j] - 2 * d[1:-1, j] + d[:-2, j]
            kinks = (u[1:-1] % 512 == 0)
            t.check(np.all(second[~kinks] == 0), "Dq not linear inside a region (qam %d bit %d)"
                    % (qam, j))

        # Noiseless symbols decide every bit right
        bits = rng.integers(0, 2, (4000, qm))
        symbols = qam_map(bits, qm)
        z_re = np.round(symbols.real * 4096).astype(np.int64)
        z_im = np.round(symbols.imag * 4096).astype(np.int64)
        llr = demap(z_re, z_im, np.full(4000, 16 * 1000), 0x100, qam)
        t.check(np.all(np.sign(llr) == 1 - 2 * bits), "hard decisions of qam %d" % qam)
        t.check(np.abs(llr).max() <= 127, "LLR range")
        m, _ = amplitudes(qm)
        t.check(sorted(m.tolist()) == list(range(-(p - 1), p, 2)), "amplitudes of qam %d" % qam)

        # LLR scale: rho c^2 D x LLR_SCALE
        sinr = rng.integers(0, 65536, 200)
        g = llr_gain(sinr, 0x100, qam)
        want = sinr / 16 * c * c * 2 ** 12
        t.check(np.all(np.abs(g - np.minimum(want, 2 ** 25 - 1)) <= 2 + want * 2 ** -12),
                "layer gain of qam %d" % qam)
    print("demapper: Dq exact, linear per region, hard decisions and gains for QPSK to 256QAM")


def check_framing(t, rng):
    for count in (0, 1, 15, 16, 17, 400):
        llrs = rng.integers(-127, 128, count)
        lines = llr_block(0xA5, 20479, llrs)
        t.check(lines[0] == "slot a5 20479 %d req" % count, "header %s" % lines[0])
        t.check(len(lines) == 1 + (count + 15) // 16, "beat count for %d LLRs" % count)
        blocks = parse_llr_blocks(lines)
        back = []
        for beat in blocks[0][4]:
            word = int(beat, 16)
            back.extend(((word >> (8 * i)) & 0xFF) for i in range(16))
        back = [b - 256 if b > 127 else b for b in back[:count]]
        t.check(back == [int(x) for x in llrs], "framing round trip of %d LLRs" % count)
        if count % 16:
            t.check(int(lines[-1], 16) >> (8 * (count % 16)) == 0, "unused bytes not zero")
    first = llr_block(1, 2, [1, -1, 127])[1]
    t.check(first == "%032x" % (0x7FFF01), "LLR 0 in the last two digits: %s" % first)
    print("framing: beats, byte order and unused bytes")


def main():
    t = Checks("model_back_eq")
    rng = np.random.default_rng(41)
    check_re_map(t, rng)
    check_layer_estimates(t, rng)
    check_rotation(t, rng)
    check_demapper(t, rng)
    check_framing(t, rng)
    t.done()


if __name__ == "__main__":
    main()
