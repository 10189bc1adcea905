"""Bit-true model of pxo_fram: symbol grid, window, slips, carrier phase, peak and energy."""

from dataclasses import dataclass, field

import numpy as np

from .common import ABS_SLOT_MOD, N_SYM, cp_length, phase_factor, rnd, sat


@dataclass
class FramConfig:
    """Framer settings and the firmware events that reach it.

    abs_slot_writes: list of (vector, slot). The first entry is the value written before
      enable (vector -1). A later write at vector V names the first slot that starts after V.
    slips: list of (vector, kind) with kind "advance" or "retard". A request made when V
      vectors have been accepted applies to the first symbol whose first vector is V or later.
    restarts: list of (vector, sym), grid restarts of pxo_trk.
    Requests must lie at least ``margin`` vectors from the boundary they refer to, so that
    the outcome does not depend on cycle timing.
    """

    n_fft: int
    grid_offset: int = 0
    backoff: int = 0
    f0_phase: int = 0
    abs_slot_writes: list = field(default_factory=lambda: [(-1, 0)])
    slips: list = field(default_factory=list)
    restarts: list = field(default_factory=list)
    margin: int = 64


@dataclass
class FramSymbol:
    """One symbol as the framer hands it to the FFT.

    start: vector index of the first vector of the span; window: index of the first
    window vector; span: the span length; slip: +1 retard, -1 advance or 0 applied to this
    symbol's span; d: rotation of the read; buf_re/buf_im: stored (rotated by the carrier
    phase) window samples, shape (4, N); x_re/x_im: FFT input x[n] = buf[(n - d) mod N].
    """

    abs_slot: int
    sym: int
    slot_index: int
    start: int
    window: int
    span: int
    slip: int
    d: int
    factor: tuple
    buf_re: np.ndarray
    buf_im: np.ndarray
    x_re: np.ndarray
    x_im: np.ndarray
    peak: int
    energy: int


def effective_backoff(n_fft, backoff):
    """B = min(max(BACKOFF, 1), 9N/128)."""
    return min(max(int(backoff), 1), 9 * n_fft // 128)


def phase_word(f0_phase, n_fft, p, sym):
    """P(l) = (W x m(l) x N/128) mod 2^32 with m(l) = 1,920p + 137l + 11."""
    m = 1920 * p + 137 * sym + 11
    return (int(f0_phase) * m * (n_fft // 128)) & 0xFFFFFFFF


def grid(config, n_vectors):
    """Walk the symbol grid over ``n_vectors`` vectors.

    Returns a list of dicts (slot_index, abs_slot, sym, start, window, span, slip, d) for
    every symbol whose window ends inside the vectors. A grid restart (at, sym) makes vector
    ``at`` the first vector of the span of symbol ``sym``. The symbol in progress keeps its
    window only if the window ended before ``at``, and its span is then cut at ``at``.
    """
    n_fft = config.n_fft
    b = effective_backoff(n_fft, config.backoff)
    slips = sorted(config.slips, key=lambda item: item[0])
    writes = sorted(config.abs_slot_writes, key=lambda item: item[0])
    restarts = sorted(config.restarts, key=lambda item: item[0])
    symbols = []
    pos = config.grid_offset
    sym = 0
    d = 0
    slot_index = -1
    abs_slot = None
    write_index = 0
    slip_index = 0
    restart_index = 0

    # A restart during the grid offset ends the offset at its vector
    if restarts and restarts[0][0] <= pos:
        pos, sym = restarts[0]
        restart_index = 1

    while True:
        # A restart at the first vector of a span gives that span the restart's symbol
        if restart_index < len(restarts) and restarts[restart_index][0] == pos:
            sym = restarts[restart_index][1]
            d = 0
            restart_index += 1

        if sym == 0:
            # Number the slot from the last write before its start
            slot_start = pos
            slot_index += 1
            d = 0
            written = None
            while write_index < len(writes) and writes[write_index][0] < slot_start:
                vector, value = writes[write_index]
                if vector >= 0 and slot_start - vector < config.margin:
                    raise ValueError("ABS_SLOT write at vector %d is within %d of the slot start %d"
                                     % (vector, config.margin, slot_start))
                written = value % ABS_SLOT_MOD
                write_index += 1
            if write_index < len(writes) and writes[write_index][0] - slot_start < config.margin:
                raise ValueError("ABS_SLOT write at vector %d is within %d of the slot start %d"
                                 % (writes[write_index][0], config.margin, slot_start))
            if written is not None:
                abs_slot = written
            elif abs_slot is None:
                abs_slot = 0
            else:
                abs_slot = (abs_slot + 1) % ABS_SLOT_MOD
        elif abs_slot is None:
            # A restart into a later symbol before any slot start carries the slot number that
            # ABS_SLOT reads before the first slot, and the written number waits for symbol 0
            abs_slot = 0
            slot_index = 0

        cp = cp_length(n_fft, sym)
        window = pos + cp - b
        if window + n_fft > n_vectors:
            return symbols

        # Apply the first pending slip requested before this symbol starts
        slip = 0
        if slip_index < len(slips):
            vector, kind = slips[slip_index]
            if abs(pos - vector) < config.margin:
                raise ValueError("slip request at vector %d is within %d of the symbol start %d"
                                 % (vector, config.margin, pos))
            if vector <= pos:
                slip = 1 if kind == "retard" else -1
                slip_index += 1
                if slip_index < len(slips) and slips[slip_index][0] <= pos:
                    raise ValueError("slip request at vector %d while the previous one is "
                                     "pending" % slips[slip_index][0])
        span = cp + n_fft + slip

        # Cut the span at a restart inside it
        if restart_index < len(restarts) and restarts[restart_index][0] < pos + span:
            at, restart_sym = restarts[restart_index]
            restart_index += 1
            if at <= pos:
                raise ValueError("grid restart at vector %d is not after the span start %d"
                                 % (at, pos))
            if window + n_fft <= at:
                symbols.append(dict(slot_index=slot_index, abs_slot=abs_slot, sym=sym, start=pos,
                                    window=window, span=at - pos, slip=slip, d=d))
            pos = at
            sym = restart_sym
            d = 0
            continue

        symbols.append(dict(slot_index=slot_index, abs_slot=abs_slot, sym=sym, start=pos,
                            window=window, span=span, slip=slip, d=d))
        d += slip
        pos += span
        sym = (sym + 1) % N_SYM


def fram(re, im, config):
    """Run the framer on ingress vectors re, im of shape (4, n).

    Returns the list of FramSymbol in the order they are streamed to the FFT.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    n_fft = config.n_fft
    out = []
    for entry in grid(config, re.shape[1]):
        lo = entry["window"]
        v_re = re[:, lo:lo + n_fft]
        v_im = im[:, lo:lo + n_fft]

        # Rotate by the carrier phase of the symbol
        big_c, big_s = phase_factor(phase_word(config.f0_phase, n_fft, entry["abs_slot"] % 2,
                                               entry["sym"]))
        big_c = int(big_c)
        big_s = int(big_s)
        buf_re = sat(rnd(v_re * big_c - v_im * big_s, 15), 16)
        buf_im = sat(rnd(v_re * big_s + v_im * big_c, 15), 16)

        # Measure the symbol over the four antennas
        peak = int(max(np.abs(buf_re).max(), np.abs(buf_im).max()))
        energy = int((buf_re * buf_re + buf_im * buf_im).sum())

        # Read back rotated by the slips of the slot so far
        d = entry["d"]
        x_re = np.roll(buf_re, d, axis=1)
        x_im = np.roll(buf_im, d, axis=1)
        out.append(FramSymbol(abs_slot=entry["abs_slot"], sym=entry["sym"],
                              slot_index=entry["slot_index"], start=entry["start"],
                              window=entry["window"], span=entry["span"], slip=entry["slip"],
                              d=d, factor=(big_c, big_s), buf_re=buf_re, buf_im=buf_im,
                              x_re=x_re, x_im=x_im, peak=peak, energy=energy))
    return out


def fram_double(x, config):
    """Double-precision twin: exact carrier phase exp(+j 2 pi P / 2^32) and the same grid.

    x: complex array (4, n) of ingress vectors. Returns a list of (entry, samples) with the
    rotated FFT input of every symbol.
    """
    n_fft = config.n_fft
    out = []
    for entry in grid(config, x.shape[1]):
        lo = entry["window"]
        word = phase_word(config.f0_phase, n_fft, entry["abs_slot"] % 2, entry["sym"])
        buf = x[:, lo:lo + n_fft] * np.exp(2j * np.pi * word / 2 ** 32)
        out.append((entry, np.roll(buf, entry["d"], axis=1)))
    return out
