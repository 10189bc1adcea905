"""One slot through the bit-true model and its twin, for the accuracy measurements."""

import copy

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


def full_band(n_rb, layers, qam, dmrs_type, cdm_no_data=2, time_mode=0):
    return Descriptor(abs_slot=3, tag=1, rb_start=0, rb_count=n_rb, sym_start=0, sym_count=14,
                      layers=layers, qam=qam, dmrs_type=dmrs_type, cdm_no_data=cdm_no_data,
                      dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 1, 2, 3], n_id=501,
                      prg_size=2, time_mode=time_mode)


def run_slot(n_fft, desc, channel, seed, wiener_set=None, progress=None):
    """Waveform of one slot, then the bit-true model and the twin on the same samples.

    With ``wiener_set`` None the unit chooses the set, and because it chooses from the
    previous slot, a copy of the descriptor in the slot before runs first and only the
    second slot is measured. Otherwise ``CHEST`` forces the given set.

    Returns dict with x (re_count, layers) transmitted symbols, z_bit and z_twin layer
    estimates in constellation units, sinr_bit and sinr_twin, the SINR that each reports
    per RE and layer, and the set used.
    """
    from pxo_model.chest import channel_twin

    n_rb = CARRIER_RBS[n_fft]
    f0_phase = f0_phase_word(3.5e9, n_fft)
    descs = [desc]
    if wiener_set is None:
        warm = copy.deepcopy(desc)
        warm.abs_slot = desc.abs_slot - 1
        warm.tag = desc.tag + 1
        descs = [warm, desc]
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=descs[0].abs_slot,
                               slots=[[d] for d in descs], f0_phase=f0_phase, lead=GRID_OFFSET,
                               tail=n_fft, channel=channel, seed=seed))
    scenario = Scenario()
    scenario.carrier(n_fft, n_rb, f0_phase, 0)
    scenario.ingress(0, 0x1000, 0)
    scenario.timing(GRID_OFFSET, BACKOFF)
    scenario.abs_slot(descs[0].abs_slot)
    if wiener_set is not None:
        scenario.add("chest", wiener_set)
    for d in descs:
        scenario.desc(d)
    scenario.enable()
    scenario.end()

    # Bit-true model
    front = run_front(scenario, wave.re, wave.im)
    back = run_back(scenario, front)
    slot = back.slots[-1]
    used = back.chest.choices[-1]["used"]
    eq = slot.eq
    z_bit = (eq.z_re + 1j * eq.z_im) / 4096.0
    x = wave.slots[-1]["txs"][0].symbols

    # Twin on the same samples
    reb = front_twin(scenario, wave.re, wave.im)[desc.abs_slot]
    regs = dict(noise_floor=0x10, drift=0)
    groups = channel_twin(desc, reb, n_fft, n_rb, BACKOFF, used)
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
        progress("slot: %d REs of %d layers, %d clamped sets, Wiener set %d%s"
                 % (eq.re_count, layers, slot.clamp_count, used,
                    " (automatic, m %d)" % back.chest.choices[-2]["m"] if wiener_set is None
                    else ""))
    return dict(x=x, z_bit=z_bit, z_twin=z_twin, sinr_bit=eq.sinr / 16.0, sinr_twin=sinr_twin,
                wave=wave, scenario=scenario, front=front, slot=slot, reb_twin=reb, regs=regs,
                wiener_set=used)
