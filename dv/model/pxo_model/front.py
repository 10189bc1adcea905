"""Front end of the receiver, from antenna samples to REB contents."""

from dataclasses import dataclass, field

import numpy as np

from .case import front_setup
from .common import re_hex_array
from .fft import beat_bins, fft_symbol
from .fram import fram
from .ingress import block_configs, ingress, ingress_double
from .reb import RebStore


@dataclass
class FrontSymbol:
    """One symbol through the front end: framer output, FFT result and its metadata."""

    segment: int
    fram: object
    fft: object

    @property
    def abs_slot(self):
        return self.fram.abs_slot

    @property
    def sym(self):
        return self.fram.sym


@dataclass
class FrontResult:
    """Result of ``run_front``.

    symbols: FrontSymbol in FFT order. reb: one RebStore per enable segment (segment 0
    is the usual single one). setups: the FrontSetup per segment. ingress_out: the
    ingress output vectors (re, im) per segment.
    """

    n_fft: int
    n_rb: int
    symbols: list = field(default_factory=list)
    reb: list = field(default_factory=list)
    setups: list = field(default_factory=list)
    ingress_out: list = field(default_factory=list)

    def sat_total(self):
        return sum(s.fft.sat_count for s in self.symbols)

    def fft_reb_lines(self):
        """The ``fft_reb`` dump, one line per beat, in the order the FFT sends them."""
        if len(self.setups) > 1:
            raise ValueError("the fft_reb dump across a soft reset depends on cycle timing")
        lines = []
        bins = beat_bins(self.n_fft)
        half = self.n_fft // 2
        for symbol in self.symbols:
            out = symbol.fft
            first = re_hex_array(out.out_re[:, 0::2], out.out_im[:, 0::2])
            second = re_hex_array(out.out_re[:, 1::2], out.out_im[:, 1::2])
            for ant in range(out.out_re.shape[0]):
                prefix = "%d %d %d " % (symbol.abs_slot, symbol.sym, ant)
                suffix = " %d " % out.exponent
                lines.extend(prefix + str(bins[t]) + suffix + first[ant, t] + " " + second[ant, t]
                             for t in range(half))
        return lines


def segment_input(setup, re, im):
    """Samples of one enable segment and the ingress configuration of its blocks."""
    stop = re.shape[1] if setup.end_vector is None else setup.start_line + setup.end_vector
    seg_re = re[:, setup.start_line:stop]
    seg_im = im[:, setup.start_line:stop]
    return seg_re, seg_im, block_configs(seg_re.shape[1], setup.ingress_changes,
                                         setup.ingress_initial)


def run_front(scenario, re, im, progress=None, light=False):
    """Run the bit-true front end on a scenario and its antenna samples.

    This is the entry point for a back-end model: ``result.reb[0].slot_arrays(slot)``
    gives the REB values per symbol, antenna and carrier subcarrier with the symbol
    exponents and saturation counts, and ``result.fft_reb_lines()`` the interface dump.

    re, im: int arrays (4, n) of antenna.hex, line n being sample n of every antenna.
    Returns a FrontResult. Each enable segment starts at its line and, when a soft reset
    ends it, stops at the last vector the scenario waited for. With ``light`` only the REB
    contents and the symbol timing are kept, which long cases need to fit in memory, and
    ``fft_reb_lines`` is not available.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    setups = front_setup(scenario)
    if not setups:
        raise ValueError("scenario has no enable")
    result = FrontResult(n_fft=setups[0].n_fft, n_rb=setups[0].n_rb, setups=setups)
    for index, setup in enumerate(setups):
        in_re, in_im, _ = ingress(*segment_input(setup, re, im))
        if not light:
            result.ingress_out.append((in_re, in_im))
        store = RebStore(n_fft=setup.n_fft, n_rb=setup.n_rb)
        symbols = fram(in_re, in_im, setup.fram)
        del in_re, in_im
        for count, fs in enumerate(symbols):
            out = fft_symbol(fs.x_re, fs.x_im, fs.peak, fs.energy)
            store.write(fs.abs_slot, fs.sym, out.exponent, out.sat_count, out.bins_re, out.bins_im)
            if light:
                fs.buf_re = fs.buf_im = fs.x_re = fs.x_im = None
                out = None
            result.symbols.append(FrontSymbol(segment=index, fram=fs, fft=out))
            if progress and (count % 14 == 13 or count == len(symbols) - 1):
                progress("front: segment %d, %d of %d symbols transformed"
                         % (index, count + 1, len(symbols)))
        result.reb.append(store)
    return result


def run_front_double(scenario, re, im):
    """Double-precision twin of ``run_front`` with no quantization after the input.

    Returns a dict (abs_slot, sym) -> complex (4, N_sc) REB values in absolute units (the
    unnormalized DFT of the exactly derotated samples), for the first enable segment.
    """
    from .fram import fram_double
    from .reb import subcarrier_bins

    setup = front_setup(scenario)[0]
    vectors = ingress_double(*segment_input(setup, np.asarray(re), np.asarray(im)))
    index = subcarrier_bins(setup.n_fft, setup.n_rb)
    out = {}
    for entry, samples in fram_double(vectors, setup.fram):
        out[(entry["abs_slot"], entry["sym"])] = np.fft.fft(samples, axis=-1)[:, index]
    return out
