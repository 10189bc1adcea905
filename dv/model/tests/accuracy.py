"""One slot through the bit-true model and its twin, for the accuracy measurements."""

import numpy as np

from pxo_model.case import Descriptor, Scenario
from pxo_model.common import f0_phase_word
from pxo_model.eq import hold_group, occ_ends, occ_starts
from pxo_model.front import run_front
from pxo_model.top import run_back
from pxo_model.twin import drift_phase, eq_twin, front_twin, mmse_twin, noise_load
from pxo_model.wavegen import WaveConfig, generate

CARRIER_RBS = {512: 24, 1024: 51, 2048: 106, 4096: 273}
GRID_OFFSET = 300
BACKOFF = 16


def full_band(n_rb, layers, qam, dmrs_type, cdm_no_data=2):
    return Descriptor(abs_slot=3, tag=1, rb_start=0, rb_count=n_rb, sym_start=0, sym_count=14,
                      layers=layers, qam=qam, dmrs_type=dmrs_type, cdm_no_data=cdm_no_data,
                      dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 1, 2, 3], n_id=501,
                      prg_size=2)


def run_slot(n_fft, desc, channel, seed, wiener_set=0, progress=None):
    """Waveform of one slot, then the bit-true model and the twin on the same samples.

    Returns dict with x (re_count, layers) transmitted symbols, z_bit and z_twin layer
    estimates in constellation units, and sinr_bit and sinr_twin, the SINR that each
    reports per RE and layer.
    """
    from pxo_model.chest import channel_twin

    n_rb = CARRIER_RBS[n_fft]
    f0_phase = f0_phase_word(3.5e9, n_fft)
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=desc.abs_slot, slots=[[desc]],
                               f0_phase=f0_phase, lead=GRID_OFFSET, tail=n_fft, channel=channel,
                               seed=seed))
    scenario = Scenario()
    scenario.carrier(n_fft, n_rb, f0_phase, 0)
    scenario.ingress(0, 0x1000, 0)
    scenario.timing(GRID_OFFSET, BACKOFF)
    scenario.abs_slot(desc.abs_slot)
    if wiener_set:
        scenario.add("chest", wiener_set)
    scenario.desc(desc)
    scenario.enable()
    scenario.end()

    # Bit-true model
    front = run_front(scenario, wave.re, wave.im)
    back = run_back(scenario, front)
    slot = back.slots[0]
    eq = slot.eq
    z_bit = (eq.z_re + 1j * eq.z_im) / 4096.0
    x = wave.slots[0]["txs"][0].symbols

    # Twin on the same samples
    reb = front_twin(scenario, wave.re, wave.im)[desc.abs_slot]
    regs = dict(noise_floor=0x10, drift=0)
    groups = channel_twin(desc, reb, n_fft, n_rb, BACKOFF, wiener_set)
    layers = desc.layers
    w_u = []
    sinr_twin_groups = []
    for h, nv in groups:
        w, s, _ = mmse_twin(h, noise_load(nv, regs["noise_floor"]), layers)
        w_u.append(w)
        sinr_twin_groups.append(s)
    sym, sc = eq.sym, eq.sc
    offset = sc - 12 * desc.rb_start
    group = np.array([hold_group(desc, l) for l in sym])
    weights = np.stack([w_u[g][k] for g, k in zip(group, offset)])
    sinr_twin = np.stack([sinr_twin_groups[g][k] for g, k in zip(group, offset)])
    y = reb[sym, :, sc]
    starts = np.array(occ_starts(desc))[group]
    ends = np.array(occ_ends(desc))[group]
    turns = drift_phase(sym, sc, starts, ends, regs["drift"], n_fft, n_rb)
    z_twin = eq_twin(weights, y, turns)
    if progress:
        progress("slot: %d REs of %d layers, %d clamped sets" % (eq.re_count, layers, slot.clamp_count))
    return dict(x=x, z_bit=z_bit, z_twin=z_twin, sinr_bit=eq.sinr / 16.0, sinr_twin=sinr_twin,
                wave=wave, scenario=scenario, front=front, slot=slot, reb_twin=reb, regs=regs)
