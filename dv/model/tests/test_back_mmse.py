#!/usr/bin/env python3
"""MMSE model against double precision within the bounds of the MMSE page."""

import numpy as np

from checks import Checks
from pxo_model.mmse import RECIP_TABLE, bitlen, mmse_sets, mmse_weight_set, recip, sh_v

N = 4
KAPPA_LIMIT = 1024.0


def check_helpers(t, rng):
    values = np.concatenate([np.arange(0, 70), (1 << np.arange(1, 62)) - 1, 1 << np.arange(0, 62),
                             rng.integers(0, 1 << 62, 2000)]).astype(np.int64)
    expect = np.array([int(v).bit_length() for v in values])
    t.check(np.array_equal(bitlen(values), expect), "bitlen differs from int.bit_length")
    x = rng.integers(-(1 << 40), 1 << 40, 5000)
    s = rng.integers(-10, 30, 5000)
    ref = np.array([(int(a) + (1 << (int(b) - 1))) >> int(b) if b > 0 else int(a) << -int(b)
                    for a, b in zip(x, s)])
    t.check(np.array_equal(sh_v(x, s), ref), "sh differs from its definition")
    print("helpers: bitlen and sh match their definitions")

    # Table: reciprocal of the interval centre, 19 bits
    centre = 2.0 ** 19 * 1024 / (1024 + 2 * np.arange(512) + 1)
    t.check(np.all(np.abs(RECIP_TABLE - centre) <= 0.5), "table entry off the rounded centre")
    t.check(RECIP_TABLE.max() < 1 << 19 and RECIP_TABLE.min() >= 1 << 18, "table width")

    # Reciprocal: r in (2^22, 2^23] and about 2^-20 relative error
    d = np.concatenate([np.arange(1, 5000), rng.integers(1, 1 << 24, 200000)]).astype(np.int64)
    r, k = recip(d)
    t.check(np.all((r > 1 << 22) & (r <= 1 << 23)), "recip result outside (2^22, 2^23]")
    rel = np.abs(r * 2.0 ** -(23 + k) * d - 1)
    t.check(rel.max() < 2.0 ** -19, "recip error %.3g" % rel.max())
    print("recip: %d operands, worst relative error 2^%.2f" % (d.size, np.log2(rel.max())))


def random_sets(rng, count, kind):
    h = (rng.standard_normal((count, N, N)) + 1j * rng.standard_normal((count, N, N))) / np.sqrt(2)
    if kind == "identical":
        h[:, 1, :] = h[:, 0, :]
    if kind == "correlated":
        h[:, 1, :] = h[:, 0, :] + 0.3 * h[:, 1, :]
    amp = 2.0 ** rng.uniform(6, 14, (count, 1, 1))
    h_re = np.clip(np.round(h.real * amp), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag * amp), -32768, 32767).astype(np.int64)
    h_exp = rng.integers(-30, 10, count)
    snr_db = rng.uniform(-5, 35, count) if kind != "identical" else np.full(count, 200.0)
    power = np.mean(h_re.astype(float) ** 2 + h_im.astype(float) ** 2, axis=(1, 2))
    noise = np.maximum(power, 1) * 10 ** (-snr_db / 10) * 2.0 ** (2 * h_exp)
    nv_exp = np.floor(np.log2(noise)).astype(np.int64) - rng.integers(2, 14, count)
    nv = np.clip(np.round(noise[:, None] * rng.uniform(0.7, 1.3, (count, N))
                          / 2.0 ** nv_exp[:, None]), 0, 65535).astype(np.int64)
    if kind == "identical":
        nv[:] = 0
    layers = rng.integers(1, 5, count)
    floor = rng.choice([0, 1, 16, 300], count)
    return h_re, h_im, h_exp, nv, nv_exp, floor, layers


def check_accuracy(t, rng):
    worst_res = 0.0
    worst_sinr = 0.0
    checked = 0
    for kind in ("random", "correlated"):
        h_re, h_im, h_exp, nv, nv_exp, floor, layers = random_sets(rng, 3000, kind)
        out = mmse_sets(h_re, h_im, h_exp, nv, nv_exp, floor, layers)
        for n in range(h_re.shape[0]):
            big_l = int(layers[n])
            w_exp = int(out["w_exp"][n])
            t.check(np.all(out["w_re"][n, big_l:] == 0) and np.all(out["sinr"][n, big_l:] == 0),
                    "set %d: inactive layer not zero" % n)
            if out["clamp"][n] or not -128 < w_exp < 127:
                continue
            hm = (h_re[n, :big_l] + 1j * h_im[n, :big_l]).T * 2.0 ** h_exp[n]
            sigma2 = max(int(nv[n].sum()), 4 * int(floor[n])) * 2.0 ** (nv_exp[n] - 2)
            a = hm.conj().T @ hm + sigma2 * np.eye(big_l)
            kappa = np.linalg.cond(a)
            w_true = np.linalg.solve(a, hm.conj().T)
            beta = np.real(np.einsum("va,av->v", w_true, hm))
            wu = (out["w_re"][n, :big_l] + 1j * out["w_im"][n, :big_l]) * 2.0 ** w_exp
            residual = np.linalg.norm(a @ np.diag(beta) @ wu - hm.conj().T) / np.linalg.norm(hm)
            bound = 2.0 ** -12 * kappa / beta.min()
            worst_res = max(worst_res, residual / bound)
            t.check(residual <= bound, "set %d (%s): residual %.3g above %.3g" % (n, kind, residual, bound))
            if kappa <= KAPPA_LIMIT and np.all(beta < 1):
                true = beta / (1 - beta)
                tol = 1 / 32 + 2.0 ** -9 * true + 2.0 ** -18 * kappa * (1 + true) ** 2
                err = np.abs(out["sinr"][n, :big_l] / 16 - np.minimum(true, 65535 / 16))
                worst_sinr = max(worst_sinr, float((err / tol).max()))
                t.check(np.all(err <= tol), "set %d (%s): SINR error %s above %s" % (n, kind, err, tol))
            checked += 1
    print("accuracy: %d sets, worst residual %.3f of the bound, worst SINR %.3f of the tolerance"
          % (checked, worst_res, worst_sinr))


def check_flagged_sinr(t, out, h_re, h_im, h_exp, nv, nv_exp, floor, layers, what):
    """Every layer of a flagged set must report at most twice the SINR that its written
    weights give in double precision, plus 1/8."""
    worst = -np.inf
    flagged = 0
    for n in np.flatnonzero(out["clamp"]):
        big_l = int(np.broadcast_to(layers, out["clamp"].shape)[n])
        hm = (h_re[n, :big_l] + 1j * h_im[n, :big_l]).T * 2.0 ** h_exp[n]
        sigma2 = max(int(nv[n].sum()), 4 * int(floor[n])) * 2.0 ** (nv_exp[n] - 2)
        wu = (out["w_re"][n, :big_l] + 1j * out["w_im"][n, :big_l]) * 2.0 ** int(out["w_exp"][n])
        g = wu @ hm
        own = np.abs(np.diag(g)) ** 2
        other = (np.abs(g) ** 2).sum(axis=1) - own + sigma2 * (np.abs(wu) ** 2).sum(axis=1)
        measured = np.where(other > 0, own / np.maximum(other, 1e-300), np.inf)
        reported = out["sinr"][n, :big_l] / 16.0
        limit = 2 * measured + 1 / 8
        worst = max(worst, float(np.max(reported - limit)))
        t.check(np.all(reported <= limit), "%s set %d: flagged SINR %s above %s"
                % (what, n, reported, limit))
        flagged += 1
    print("flagged SINR: %s: %d flagged sets, reported SINR at most twice the measured plus "
          "1/8, largest excess %.3f" % (what, flagged, worst))


def check_clamp(t, rng):
    h_re, h_im, h_exp, nv, nv_exp, floor, layers = random_sets(rng, 500, "identical")
    layers[:] = rng.integers(2, 5, layers.size)
    floor[:] = 0
    out = mmse_sets(h_re, h_im, h_exp, nv, nv_exp, floor, layers)
    t.check(out["clamp"].all(), "two identical layers without noise did not clamp")
    check_flagged_sinr(t, out, h_re, h_im, h_exp, nv, nv_exp, floor, layers, "identical layers")
    one = mmse_sets(h_re[:50], h_im[:50], h_exp[:50], nv[:50], nv_exp[:50], floor[:50], 1)
    t.check(not one["clamp"].any(), "one layer of a repeated channel clamped")
    print("clamp: 500 identical-layer sets clamped, single layers did not")

    # Two identical antennas at four layers without noise: singular, always flagged
    h_re, h_im, h_exp, nv, nv_exp, floor, layers = random_sets(rng, 3000, "random")
    h_re[:, :, 1] = h_re[:, :, 0]
    h_im[:, :, 1] = h_im[:, :, 0]
    nv[:] = 0
    floor[:] = 0
    four = mmse_sets(h_re, h_im, h_exp, nv, nv_exp, floor, 4)
    missed = int((~four["clamp"]).sum())
    print("clamp: %d of 3000 four-layer sets with two identical antennas and no noise flagged"
          % (3000 - missed))
    t.check(missed == 0, "%d four-layer sets with two identical antennas were not flagged"
            % missed)
    check_flagged_sinr(t, four, h_re, h_im, h_exp, nv, nv_exp, floor, 4, "identical antennas")
    three = mmse_sets(h_re, h_im, h_exp, nv, nv_exp, floor, 3)
    print("clamp: %d of 3000 three-layer sets with two identical antennas flagged (not required)"
          % int(three["clamp"].sum()))

    # A floor below the diagonal over 256: no flag while kappa stays under 256
    h_re, h_im, h_exp, nv, nv_exp, floor, layers = random_sets(rng, 3000, "random")
    out = mmse_sets(h_re, h_im, h_exp, nv, nv_exp, floor, layers)
    low = 0
    for n in range(h_re.shape[0]):
        big_l = int(layers[n])
        hm = (h_re[n, :big_l] + 1j * h_im[n, :big_l]).T * 2.0 ** h_exp[n]
        sigma2 = max(int(nv[n].sum()), 4 * int(floor[n])) * 2.0 ** (nv_exp[n] - 2)
        if np.linalg.cond(hm.conj().T @ hm + sigma2 * np.eye(big_l)) < 256:
            low += 1
            t.check(not out["clamp"][n], "set %d with kappa below 256 flagged" % n)
    print("clamp: none of %d sets with kappa below 256 flagged" % low)

    # Zero channel and no noise give zero weights
    zero = mmse_sets(np.zeros((1, 4, 4)), np.zeros((1, 4, 4)), 0, np.zeros((1, 4)), 0, 0, 4)
    t.check(zero["w_exp"][0] == 0 and not zero["w_re"].any() and not zero["w_im"].any(),
            "zero set has non-zero weights")


def check_single(t, rng):
    h_re, h_im, h_exp, nv, nv_exp, floor, layers = random_sets(rng, 200, "random")
    batch = mmse_sets(h_re, h_im, h_exp, nv, nv_exp, floor, layers)
    for n in range(200):
        h = [[(int(h_re[n, v, a]), int(h_im[n, v, a])) for a in range(N)] for v in range(N)]
        w_exp, w, sinr, clamp = mmse_weight_set(h, int(h_exp[n]), [int(x) for x in nv[n]],
                                                int(nv_exp[n]), int(floor[n]), int(layers[n]))
        same = (w_exp == batch["w_exp"][n] and sinr == list(batch["sinr"][n])
                and clamp == int(batch["clamp"][n])
                and all(w[v][a] == (batch["w_re"][n, v, a], batch["w_im"][n, v, a])
                        for v in range(N) for a in range(N)))
        t.check(same, "set %d: one-set form differs from the batch" % n)
    t.check(isinstance(w_exp, int) and isinstance(w, list) and isinstance(w[0][0], tuple),
            "mmse_weight_set types")
    print("single: mmse_weight_set agrees with the batch form on 200 sets")


def main():
    t = Checks("model_back_mmse")
    rng = np.random.default_rng(31)
    check_helpers(t, rng)
    check_accuracy(t, rng)
    check_clamp(t, rng)
    check_single(t, rng)
    t.done()


if __name__ == "__main__":
    main()
