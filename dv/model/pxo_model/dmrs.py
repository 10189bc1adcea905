"""Bit-true model of pxo_dmrs."""

from dataclasses import dataclass

import numpy as np

from .common import RE_W
from .eq import occ_starts
from .mmse import rnd_v, sat_v

SC_PER_RB = 12
NC = 1600


# Gold sequence of TS 38.211 section 5.2.1

def _lfsr(init_bits, taps, length):
    """Bits 0 to length - 1 of x(n + 31) = XOR of x(n + t) for t in taps, 28 bits per step."""
    x = np.zeros(length + 31, dtype=np.uint8)
    x[:31] = init_bits
    for n in range(0, length, 28):
        stop = min(n + 28, length)
        acc = np.zeros(stop - n, dtype=np.uint8)
        for t in taps:
            acc ^= x[n + t:stop + t]
        x[n + 31:stop + 31] = acc
    return x[:length]


_X1_CACHE = {}


def gold(c_init, length):
    """c(n), n = 0 to length - 1, with N_C = 1600."""
    total = length + NC
    x1 = _X1_CACHE.get("x1")
    if x1 is None or x1.size < total:
        x1 = _lfsr(np.eye(1, 31, 0, dtype=np.uint8)[0], (0, 3), max(total, 1 << 17))
        _X1_CACHE["x1"] = x1
    init = ((int(c_init) >> np.arange(31)) & 1).astype(np.uint8)
    x2 = _lfsr(init, (0, 1, 2, 3), total)
    return (x1[NC:total] ^ x2[NC:total]).astype(np.int64)


def c_init(abs_slot, sym, n_id, n_scid):
    n_s = abs_slot % 20
    first = ((14 * n_s + sym + 1) * (2 * n_id + 1)) % (1 << 14)
    return (first * (1 << 17) + 2 * n_id + n_scid) % (1 << 31)


# Ports, combos and the read order

def port_fields(dmrs_type, port):
    """(CDM group g, FD cover bit f, TD cover bit t) of DMRS port 1000 + ``port``."""
    if dmrs_type == 0:
        return (port >> 1) & 1, port & 1, (port >> 2) & 1
    return (port % 6) // 2, port & 1, int(port >= 6)


def combos(desc):
    """Combos (g, t) in the order the layers first use them, and per layer (combo, f)."""
    order = []
    per_layer = []
    for v in range(min(max(desc.layers, 1), 4)):
        g, f, t = port_fields(desc.dmrs_type, desc.ports[v])
        if (g, t) not in order:
            order.append((g, t))
        per_layer.append((order.index((g, t)), f))
    return order, per_layer


def read_positions(desc, used_groups):
    """Positions of the read walk: arrays (r, p, group, j) in read order."""
    p = np.arange(SC_PER_RB)
    group = p % 2 if desc.dmrs_type == 0 else (p % 6) // 2
    keep = np.isin(group, list(used_groups))
    r = np.repeat(np.arange(desc.rb_count), keep.sum())
    pp = np.tile(p[keep], desc.rb_count)
    gg = np.tile(group[keep], desc.rb_count)
    if desc.dmrs_type == 0:
        j = 6 * r + 2 * (pp // 4) + (pp // 2) % 2
    else:
        j = 4 * r + 2 * (pp >= 6) + (pp % 2)
    return r, pp, gg, j


@dataclass
class Occasion:
    """The beats of one occasion, in order: group, td, re (j) and ls (n, 4) as re/im, 19-bit
    values that stand for ls x 2^(E - 3), with the exponent E, the occasion number and its
    first symbol."""

    occ: int
    sym: int
    exponent: int
    group: np.ndarray
    td: np.ndarray
    re: np.ndarray
    ls_re: np.ndarray
    ls_im: np.ndarray


def gold_rho(desc, sym, j):
    """(a, b) = (1 - 2 c(2m), 1 - 2 c(2m + 1)) for RE indices j of a symbol."""
    m0 = (6 if desc.dmrs_type == 0 else 4) * (desc.rb_start + desc.ref_rb)
    m = np.asarray(j, dtype=np.int64) + m0
    if m.size and m.min() < 0:
        raise ValueError("DMRS index below the reference point (ref_rb + rb_start negative)")
    length = 2 * (int(m.max()) + 1) if m.size else 0
    c = gold(c_init(desc.abs_slot, sym, desc.n_id, desc.n_scid), length)
    return 1 - 2 * c[2 * m], 1 - 2 * c[2 * m + 1]


def remove_gold(y_re, y_im, a, b):
    """z = y conj(rho) for y (n, 4) and per-RE signs a, b."""
    a = a[:, None]
    b = b[:, None]
    return a * y_re + b * y_im, a * y_im - b * y_re


def occasions(desc, reb_re, reb_im, exponent):
    """Every occasion of a descriptor from the slot's REB arrays (14, 4, N_sc)."""
    order, _ = combos(desc)
    used_groups = sorted({g for g, _ in order})
    used_td = {g: sorted({t for gg, t in order if gg == g}) for g in used_groups}
    r, p, group, j = read_positions(desc, used_groups)
    sc = SC_PER_RB * (desc.rb_start + r) + p
    out = []
    for number, sym in enumerate(occ_starts(desc)):
        if not desc.dmrs_double:
            a, b = gold_rho(desc, sym, j)
            z_re, z_im = remove_gold(reb_re[sym][:, sc].T, reb_im[sym][:, sc].T, a, b)
            ls_re = sat_v(z_re, RE_W)
            ls_im = sat_v(z_im, RE_W)
            out.append(Occasion(occ=number, sym=sym, exponent=int(exponent[sym]), group=group,
                                td=np.zeros_like(group), re=j, ls_re=ls_re, ls_im=ls_im))
            continue

        # Align the two symbols' exponents, remove the Gold bits, despread the TD cover
        e1, e2 = int(exponent[sym]), int(exponent[sym + 1])
        e_max = max(e1, e2)
        zs = []
        for s, e_s in ((sym, e1), (sym + 1, e2)):
            shift = min(e_max - e_s, RE_W + 1)
            y_re = rnd_v(reb_re[s][:, sc].T, shift)
            y_im = rnd_v(reb_im[s][:, sc].T, shift)
            a, b = gold_rho(desc, s, j)
            zs.append(remove_gold(y_re, y_im, a, b))
        (z1_re, z1_im), (z2_re, z2_im) = zs
        beats = []
        for n in range(j.size):
            for t in used_td[int(group[n])]:
                beats.append((n, t))
        index = np.array([n for n, _ in beats], dtype=np.int64)
        td = np.array([t for _, t in beats], dtype=np.int64)
        sign = np.where(td == 0, 1, -1)[:, None]
        ls_re = sat_v(rnd_v(z1_re[index] + sign * z2_re[index], 1), RE_W)
        ls_im = sat_v(rnd_v(z1_im[index] + sign * z2_im[index], 1), RE_W)
        out.append(Occasion(occ=number, sym=sym, exponent=e_max + 1, group=group[index], td=td,
                            re=j[index], ls_re=ls_re, ls_im=ls_im))
    return out
