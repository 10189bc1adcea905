"""Front-end case types.

No descriptor is pushed, so the back end stays idle and the LLR and record files are empty.
"""

from dataclasses import dataclass, field

import numpy as np

from .case import Case, Descriptor, Scenario
from .common import f0_phase_word, nco_word, sample_rate, slot_vectors, symbol_offset
from .front import run_front
from .wavegen import Channel, WaveConfig, generate

# Largest carrier of each FFT size at 30 kHz
CARRIER_RBS = {512: 24, 1024: 51, 2048: 106, 4096: 273}
F0_HZ = 3.5e9


@dataclass
class FrontCase:
    """Parameters of one front-end case."""

    name: str
    n_fft: int
    n_rb: int = None
    slots: int = 1
    first_slot: int = 7
    grid_offset: int = 100
    backoff: int = 16
    f0_hz: float = F0_HZ
    pace: int = 3
    descriptors: list = None
    channel: Channel = field(default_factory=lambda: Channel(delay_spread_ns=300.0,
                                                             doppler_hz=100.0, snr_db=30.0))
    backoff_db: float = 15.0
    ssb: list = None
    dc: list = None
    ingress: tuple = (1, 0x1000, 0)
    ingress_changes: list = field(default_factory=list)
    slips: list = field(default_factory=list)
    holds: list = field(default_factory=list)
    expect_no_saturation: bool = False
    notes: list = field(default_factory=list)


def full_band(n_rb, layers=4, qam=3, dmrs_type=0, dmrs_mask=(1 << 2) | (1 << 11),
              cdm_no_data=2, n_id=501, dmrs_double=0, ports=(0, 1, 2, 3), ref_rb=0):
    return Descriptor(rb_start=0, rb_count=n_rb, sym_start=0, sym_count=14, layers=layers,
                      qam=qam, dmrs_type=dmrs_type, dmrs_double=dmrs_double,
                      cdm_no_data=cdm_no_data, dmrs_sym_mask=dmrs_mask, ports=list(ports),
                      n_id=n_id, ref_rb=ref_rb)


def symbol_start(params, slot, sym, net_slip=0):
    """Vector of the first sample of a symbol of the grid, without slips of its slot."""
    return (params.grid_offset + slot * slot_vectors(params.n_fft)
            + symbol_offset(params.n_fft, sym) + net_slip)


def build(params, seed, progress=print):
    """Generate the waveform, run the front-end model and assemble the Case."""
    n_fft = params.n_fft
    n_rb = params.n_rb or CARRIER_RBS[n_fft]
    f0_phase = f0_phase_word(params.f0_hz, n_fft)
    descriptors = params.descriptors if params.descriptors is not None else [full_band(n_rb)]
    tail = n_fft
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=params.first_slot,
                               slots=[descriptors] * params.slots, f0_phase=f0_phase,
                               lead=params.grid_offset, tail=tail, ssb=params.ssb,
                               channel=params.channel, backoff_db=params.backoff_db,
                               dc=params.dc, seed=seed), progress=progress)

    # Scenario: configuration, enable, timed events, end
    scenario = Scenario()
    scenario.note("Front-end case %s, seed %d" % (params.name, seed))
    scenario.note("FFT %d, %d RB, f0 %.6g Hz, first slot %d, %d slots, pace %d"
                  % (n_fft, n_rb, params.f0_hz, params.first_slot, params.slots, params.pace))
    channel = params.channel
    scenario.note("channel %s, rms delay %.1f ns, Doppler %g Hz, CFO %g Hz, SCO %g ppm, SNR %s dB"
                  % (channel.profile if isinstance(channel.profile, str) else "taps",
                     wave.rms_delay_ns, channel.doppler_hz, channel.cfo_hz, channel.sco_ppm,
                     "none" if channel.snr_db is None else "%g" % channel.snr_db))
    scenario.note("quantized at %.1f dB back-off, %d components clipped"
                  % (params.backoff_db, wave.clipped))
    for desc in descriptors:
        scenario.note("waveform allocation (not pushed): " + " ".join("%08x" % w for w in desc.words()))
    for line in params.notes:
        scenario.note(line)
    scenario.carrier(n_fft, n_rb, f0_phase, 0)
    scenario.ingress(*params.ingress)
    scenario.timing(params.grid_offset, params.backoff)
    scenario.abs_slot(params.first_slot)
    scenario.pace(params.pace)
    scenario.enable()
    events = []
    for vector, config in params.ingress_changes:
        events.append((vector, "ingress", config))
    for vector, kind in params.slips:
        events.append((vector, "slip", kind))
    for vector, port, count in params.holds:
        events.append((vector, "hold", (port, count)))
    for vector, command, args in sorted(events, key=lambda item: item[0]):
        scenario.wait(vector)
        if command == "ingress":
            scenario.ingress(*args)
        elif command == "slip":
            scenario.slip(args)
        else:
            scenario.hold(*args)
    scenario.end()

    # Expected fft_reb beats from the bit-true front end
    result = run_front(scenario, wave.re, wave.im, progress=progress)
    last = result.symbols[-1].fram
    drain = wave.re.shape[1] - (last.window + n_fft)
    if drain < n_fft:
        raise ValueError("only %d vectors follow the last window, the FFT would not drain" % drain)
    if len(result.symbols) != 14 * params.slots:
        raise ValueError("%d symbols transformed, %d expected" % (len(result.symbols), 14 * params.slots))
    sat_total = result.sat_total()
    if params.expect_no_saturation and (sat_total or wave.clipped):
        raise ValueError("%d saturated FFT outputs and %d clipped samples" % (sat_total, wave.clipped))
    levels = []
    for symbol in result.symbols:
        out = symbol.fft
        power = np.mean(out.out_re.astype(float) ** 2 + out.out_im.astype(float) ** 2)
        levels.append(10 * np.log10(power / 2 ** 30) if power > 0 else -np.inf)
    peak = max(max(np.abs(s.fft.out_re).max(), np.abs(s.fft.out_im).max()) for s in result.symbols)
    progress("model: %d symbols, exponents %s, %d saturated REs, output level %.2f to %.2f dBFS, "
             "largest component %d" % (len(result.symbols),
                                       sorted({s.fft.exponent for s in result.symbols}),
                                       sat_total, min(levels), max(levels), peak))
    case = Case(scenario=scenario, re=wave.re, im=wave.im, expect_llr=[], expect_records=[],
                expect_fft_reb=result.fft_reb_lines())
    summary = dict(saturated=sat_total, clipped=wave.clipped, levels=(min(levels), max(levels)),
                   peak=int(peak), result=result, wave=wave)
    return case, summary


def _known(n_fft, slots):
    def make():
        return FrontCase(name="fe_%d" % n_fft, n_fft=n_fft, slots=slots,
                         grid_offset={512: 37, 1024: 301, 2048: 1000, 4096: 2049}[n_fft],
                         backoff={512: 4, 1024: 16, 2048: 40, 4096: 100}[n_fft],
                         ssb=[(CARRIER_RBS[n_fft] // 2 - 10, 20, 0b11110000, 1.0)] * slots
                         if n_fft == 4096 else None)
    return make


def _long_cp():
    # Window at the start of the cyclic prefix of symbols 1 to 13, two slots
    return FrontCase(name="fe_long_cp", n_fft=1024, slots=2, grid_offset=77,
                     backoff=9 * 1024 // 128, first_slot=10,
                     notes=["BACKOFF equal to the normal cyclic prefix"])


def _backoff_min():
    return FrontCase(name="fe_backoff_min", n_fft=512, slots=2, grid_offset=5, backoff=0,
                     notes=["BACKOFF 0, effective back-off 1"])


def _backoff_max():
    return FrontCase(name="fe_backoff_max", n_fft=512, slots=2, grid_offset=513, backoff=300,
                     notes=["BACKOFF 300, clamped to 9N/128"])


def _slips():
    params = FrontCase(name="fe_slips", n_fft=512, slots=2, grid_offset=60, backoff=6,
                       first_slot=20478)
    plan = [(0, 2, "retard"), (0, 3, "retard"), (0, 6, "advance"), (0, 11, "advance"),
            (0, 12, "advance"), (0, 13, "advance"), (1, 0, "advance"), (1, 2, "advance"),
            (1, 5, "retard"), (1, 11, "retard"), (1, 13, "retard")]
    net = 0
    slips = []
    for slot, sym, kind in plan:
        # Request well inside the symbol before, so the slip lands on this one
        start = symbol_start(params, slot, sym, net)
        slips.append((start - 200, kind))
        net += 1 if kind == "retard" else -1
    params.slips = slips
    params.notes = ["slips (slot, symbol, kind): " + ", ".join("%d %d %s" % p for p in plan),
                    "DMRS symbols 2 and 11 carry slips in both slots"]
    return params


def _f0():
    return FrontCase(name="fe_f0", n_fft=1024, slots=3, first_slot=20479, grid_offset=901,
                     backoff=20, f0_hz=3.6012345e9,
                     notes=["slot parity 1, 0, 1 across the wrap from 20,479 to 0"])


def _ingress():
    n_fft = 1024
    rate = sample_rate(n_fft)
    cfo = 7123.0
    return FrontCase(name="fe_ingress", n_fft=n_fft, slots=2, grid_offset=300, backoff=12,
                     channel=Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=30.0,
                                     cfo_hz=cfo),
                     dc=[300 - 200j, -150 + 75j, 1000 + 0j, -20 - 900j],
                     ingress=(1, 0x1800, nco_word(cfo, n_fft)),
                     ingress_changes=[(1024 * 9 + 500, (0, 0x0C00, nco_word(cfo - 500.0, n_fft))),
                                      (1024 * 17 + 300, (1, 0x1000, nco_word(cfo, n_fft)))],
                     notes=["DC offsets on every antenna, CFO %g Hz (%.1f ppm of the rate)"
                            % (cfo, cfo / rate * 1e6),
                            "gain 1.5 with DC removal, then gain 0.75 without DC removal and "
                            "500 Hz of NCO error, then unity gain with DC removal"])


def _one_rb(one_antenna):
    def make():
        desc = Descriptor(rb_start=200, rb_count=1, sym_start=0, sym_count=14, layers=1, qam=3,
                          dmrs_type=0, cdm_no_data=1, dmrs_sym_mask=(1 << 2) | (1 << 11),
                          ports=[0, 1, 2, 3], n_id=17)
        channel = (Channel(n_rx=4, profile="identity") if one_antenna
                   else Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=None))
        name = "fe_one_rb_one_ant" if one_antenna else "fe_one_rb"
        return FrontCase(name=name, n_fft=4096, slots=1, grid_offset=4000, backoff=64,
                         descriptors=[desc], channel=channel,
                         backoff_db=18.0 if one_antenna else 12.0,
                         expect_no_saturation=True,
                         notes=["one RB of 256QAM on an empty carrier, no noise"
                                + (", reaching antenna 0 only" if one_antenna else "")])
    return make


def _real_rate():
    params = _known(512, 2)()
    params.name = "fe_real_rate"
    params.pace = 24
    params.notes = ["same carrier as fe_512, fed at the real rate of one vector per 24 clocks"]
    return params


def _skew():
    params = _known(512, 2)()
    params.name = "fe_skew"
    # The other ports can run one sample more than the hold ahead
    params.holds = [(1000, 1, 10), (5000, 3, 15), (9000, 0, 15), (12000, 2, 5)]
    params.notes = ["ports held for up to 15 vectors, within the skew buffers"]
    return params


CASE_TYPES = {
    "fe_512": _known(512, 2),
    "fe_1024": _known(1024, 2),
    "fe_2048": _known(2048, 1),
    "fe_4096": _known(4096, 1),
    "fe_long_cp": _long_cp,
    "fe_backoff_min": _backoff_min,
    "fe_backoff_max": _backoff_max,
    "fe_slips": _slips,
    "fe_f0": _f0,
    "fe_ingress": _ingress,
    "fe_one_rb": _one_rb(False),
    "fe_one_rb_one_ant": _one_rb(True),
    "fe_real_rate": _real_rate,
    "fe_skew": _skew,
}


def make(case_type, seed, progress=print):
    """Build a case of a named type. Returns (Case, summary)."""
    if case_type not in CASE_TYPES:
        raise KeyError("unknown case type %s (known: %s)" % (case_type, ", ".join(CASE_TYPES)))
    return build(CASE_TYPES[case_type](), seed, progress=progress)
