#!/usr/bin/env python3
"""Waveform generator against py3gpp, DMRS covers, RE map and a noiseless round trip."""

import numpy as np
from py3gpp import (nrCarrierConfig, nrOFDMModulate, nrPDSCHConfig, nrPDSCHDMRS,
                    nrPDSCHDMRSIndices, nrSymbolModulate)

from checks import Checks
from pxo_model.case import Descriptor, Scenario
from pxo_model.common import RE_FRAC_W, cp_length, f0_phase_word, sample_rate
from pxo_model.front import run_front, run_front_double
from pxo_model.wavegen import (Channel, Tdd, WaveConfig, WaveStream, data_mask, dmrs_port_res,
                               generate, ofdm_modulate, qam_map, resample)


def check_qam(t, rng):
    for qm, name in ((2, "QPSK"), (4, "16QAM"), (6, "64QAM"), (8, "256QAM")):
        bits = rng.integers(0, 2, 40 * qm)
        ours = qam_map(bits.reshape(-1, qm), qm)
        ref = nrSymbolModulate(bits, name)
        t.check(np.allclose(ours, ref, atol=1e-12), "%s mapping differs from py3gpp" % name)
        print("qam: %s matches py3gpp" % name)


def check_dmrs(t):
    for dmrs_type, n_rb, rb_start, rb_count, slot, n_id in ((1, 52, 3, 20, 5, 501),
                                                            (2, 51, 0, 51, 13, 77),
                                                            (1, 273, 100, 173, 19, 1007)):
        carrier = nrCarrierConfig(NSizeGrid=n_rb, SubcarrierSpacing=30, NSlot=slot)
        pdsch = nrPDSCHConfig()
        pdsch.NSizeBWP = n_rb
        pdsch.NStartBWP = 0
        pdsch.PRBSet = list(range(rb_start, rb_start + rb_count))
        pdsch.SymbolAllocation = [0, 14]
        pdsch.DMRS.DMRSConfigurationType = dmrs_type
        pdsch.DMRS.DMRSTypeAPosition = 2
        pdsch.DMRS.DMRSAdditionalPosition = 1
        pdsch.DMRS.NIDNSCID = n_id
        ref_values = nrPDSCHDMRS(pdsch, carrier)
        ref_index = nrPDSCHDMRSIndices(carrier, pdsch)
        desc = Descriptor(abs_slot=40 + slot, rb_start=rb_start, rb_count=rb_count, layers=1,
                          dmrs_type=dmrs_type - 1, cdm_no_data=1,
                          dmrs_sym_mask=(1 << 2) | (1 << 11), ports=[0, 0, 0, 0], n_id=n_id)
        values = []
        index = []
        for sym in (2, 11):
            sc, value = dmrs_port_res(desc, 0, sym)
            values.append(value)
            index.append(sym * 12 * n_rb + sc)
        values = np.concatenate(values)
        index = np.concatenate(index)
        t.check(np.array_equal(index, ref_index), "type %d DMRS indices differ" % dmrs_type)
        t.check(np.allclose(values, ref_values, atol=1e-12), "type %d DMRS values differ" % dmrs_type)
        print("dmrs: type %d, %d RB from %d, slot %d, N_ID %d matches py3gpp"
              % (dmrs_type, rb_count, rb_start, slot, n_id))


def check_covers(t):
    base = dict(abs_slot=3, rb_start=2, rb_count=4, layers=4, cdm_no_data=2, n_id=9,
                dmrs_double=1, dmrs_sym_mask=(1 << 2) | (1 << 3))
    for dmrs_type, ports in ((0, [0, 1, 4, 5]), (1, [0, 1, 6, 7])):
        desc = Descriptor(dmrs_type=dmrs_type, ports=ports, **base)
        for sym, sign in ((2, 1), (3, -1)):
            sc0, v0 = dmrs_port_res(desc, 0, sym)
            sc1, v1 = dmrs_port_res(desc, 1, sym)
            sc2, v2 = dmrs_port_res(desc, 2, sym)
            sc3, v3 = dmrs_port_res(desc, 3, sym)
            t.check(all(np.array_equal(sc0, s) for s in (sc1, sc2, sc3)), "CDM ports share REs")
            alternate = np.where(np.arange(sc0.size) % 2 == 0, 1, -1)
            t.check(np.allclose(v1, v0 * alternate), "FD cover of the second port")
            t.check(np.allclose(v2, v0 * sign), "TD cover of the third port, symbol %d" % sym)
            t.check(np.allclose(v3, v0 * alternate * sign), "both covers of the fourth port")
            t.check(np.allclose(np.abs(v0), np.sqrt(2)), "beta_DMRS of two CDM groups")
        print("dmrs: type %d FD and TD covers and beta" % (dmrs_type + 1))

    # n_SCID selects another sequence
    desc = Descriptor(abs_slot=3, rb_count=4, layers=1, n_id=9)
    other = Descriptor(abs_slot=3, rb_count=4, layers=1, n_id=9, n_scid=1)
    t.check(not np.allclose(dmrs_port_res(desc, 0, 2)[1], dmrs_port_res(other, 0, 2)[1]), "n_SCID")

    # Type 2 CDM groups sit at 0-1, 2-3 and 4-5 of every six subcarriers
    desc = Descriptor(rb_count=2, layers=3, dmrs_type=1, cdm_no_data=3, ports=[0, 2, 4, 0])
    for v, offset in ((0, 0), (1, 2), (2, 4)):
        sc = dmrs_port_res(desc, v, 2)[0]
        t.check(np.array_equal(sc % 6, np.tile([offset, offset + 1], sc.size // 2)), "type 2 groups")
        t.check(np.allclose(np.abs(dmrs_port_res(desc, v, 2)[1]), np.sqrt(3)), "beta of three groups")

    # The sequence is counted from the reference RB
    shifted = Descriptor(rb_start=5, rb_count=2, layers=1, ref_rb=10)
    plain = Descriptor(rb_start=15, rb_count=2, layers=1, ref_rb=0)
    t.check(np.allclose(dmrs_port_res(shifted, 0, 2)[1], dmrs_port_res(plain, 0, 2)[1]), "ref_rb")


def check_re_map(t):
    desc = Descriptor(rb_count=24, dmrs_sym_mask=(1 << 2) | (1 << 11), cdm_no_data=2)
    t.check(data_mask(desc).sum() == 12 * 288, "type 1 with two CDM groups without data")
    desc.cdm_no_data = 1
    t.check(data_mask(desc).sum() == 12 * 288 + 2 * 144, "type 1 with one CDM group without data")
    desc = Descriptor(rb_count=24, sym_start=2, sym_count=12, dmrs_type=1, cdm_no_data=2,
                      dmrs_sym_mask=1 << 2, ssb_sym_mask=0b1111 << 4, ssb_rb_start=4,
                      ssb_rb_count=20)
    desc.rm[1] = dict(enable=1, rb_start=1, rb_count=10, rb_period=3, sc_mask=0b100100100100,
                      sym_mask=1 << 9)
    expected = 11 * 288 + 96 - 4 * 240 - 4 * 4
    t.check(data_mask(desc).sum() == expected, "SSB and rate-matching exclusions")
    print("re map: DMRS, SSB and rate-matching exclusions counted")


def check_ofdm(t, rng):
    for n_fft, n_rb in ((512, 24), (2048, 106)):
        grid = (rng.standard_normal((12 * n_rb, 14)) + 1j * rng.standard_normal((12 * n_rb, 14)))
        word = 0x6D3A0F17
        f0 = word / 2 ** 32 * sample_rate(n_fft) + 7 * sample_rate(n_fft)
        carrier = nrCarrierConfig(NSizeGrid=n_rb, SubcarrierSpacing=30, NSlot=0)
        ref, info = nrOFDMModulate(carrier, grid, Nfft=n_fft, SampleRate=sample_rate(n_fft),
                                   CarrierFrequency=f0)
        ours = ofdm_modulate(grid.T[None, :, :], n_fft, abs_slot=40, f0_phase=word)[0]
        t.check(ref.size == ours.size, "OFDM length %d against %d" % (ours.size, ref.size))
        t.check(np.allclose(ours, ref, atol=1e-9 * np.abs(ref).max()),
                "OFDM at N=%d differs from py3gpp" % n_fft)
        print("ofdm: N=%d even slot with f0 matches py3gpp nrOFDMModulate" % n_fft)


def check_round_trip(t):
    # Noiseless identity channel, odd and even slots, f0 phase, all RE kinds
    n_fft, n_rb = 1024, 51
    descs = [Descriptor(rb_start=0, rb_count=20, layers=4, qam=3, cdm_no_data=2,
                        dmrs_sym_mask=(1 << 2) | (1 << 3) | (1 << 9) | (1 << 10), dmrs_double=1,
                        ports=[0, 1, 4, 5], n_id=3, ref_rb=7, ssb_sym_mask=0b1111 << 4,
                        ssb_rb_start=10, ssb_rb_count=20),
             Descriptor(rb_start=20, rb_count=31, layers=2, qam=1, dmrs_type=1, cdm_no_data=3,
                        dmrs_sym_mask=1 << 2, ports=[2, 5, 0, 0], n_id=1000, n_scid=1)]
    descs[1].rm[0] = dict(enable=1, rb_start=21, rb_count=30, rb_period=2, sc_mask=0xF0F,
                          sym_mask=0b11 << 12)
    f0 = 3.5e9
    word = f0_phase_word(f0, n_fft)
    wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=20479, slots=[descs, descs],
                               f0_phase=word, lead=123, tail=n_fft,
                               ssb=[(10, 20, 0b1111 << 4, 1.0)] * 2,
                               channel=Channel(profile="identity"), backoff_db=15.0, seed=3),
                    progress=print)
    # DC removal off: the estimate of a block holds data of the DC subcarrier
    scenario = (Scenario().carrier(n_fft, n_rb, word).ingress(0).timing(123, 10).abs_slot(20479)
                .enable().end())
    front = run_front(scenario, wave.re, wave.im)
    store = front.reb[0]
    t.check(store.slots() == [20479, 0], "slots %s" % store.slots())
    for info in wave.slots:
        re, im, exponent, _, written = store.slot_arrays(info["abs_slot"])
        t.check(written.all(), "every symbol written")
        got = (re + 1j * im) * 2.0 ** (exponent[:, None, None] - RE_FRAC_W)
        # The window starts BACKOFF samples early, a linear phase across the bins
        bins = np.arange(12 * n_rb) - 6 * n_rb
        ramp = np.exp(-2j * np.pi * bins * 10 / n_fft)
        want = info["grid"].transpose(1, 0, 2) * wave.scale * ramp
        err = np.abs(got - want) ** 2
        ratio = 10 * np.log10(err.sum() / (np.abs(want) ** 2).sum())
        print("round trip: slot %d, error %.1f dB below the signal" % (info["abs_slot"], ratio))
        t.check(ratio < -50, "round trip error %.1f dB" % ratio)
        excluded = np.abs(info["grid"]).sum(axis=0) == 0
        excluded = np.broadcast_to(excluded[:, None, :], got.shape)
        t.check(np.sqrt(np.mean(np.abs(got[excluded]) ** 2)) < 1e-3 * np.sqrt(np.mean(np.abs(want) ** 2)),
                "empty REs stay empty")


def check_channel(t):
    # Received REs are H x X per symbol, at the requested SNR over the occupied REs
    n_fft, n_rb, backoff = 1024, 51, 10
    desc = Descriptor(rb_count=n_rb, layers=4, qam=2, cdm_no_data=2, dmrs_sym_mask=(1 << 2) | (1 << 11))
    bins = np.arange(12 * n_rb) - 6 * n_rb
    ramp = np.exp(-2j * np.pi * bins * backoff / n_fft)
    for snr in (None, 20.0):
        channel = Channel(delay_spread_ns=300.0, doppler_hz=300.0, snr_db=snr)
        wave = generate(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=4, slots=[[desc]] * 2,
                                   lead=50, tail=n_fft, channel=channel, backoff_db=18.0, seed=8))
        scenario = (Scenario().carrier(n_fft, n_rb, 0).ingress(0).timing(50, backoff).abs_slot(4)
                    .enable().end())
        twin = run_front_double(scenario, wave.re, wave.im)
        signal = 0.0
        noise = 0.0
        for info in wave.slots:
            for l in range(14):
                want = np.einsum("avk,vk->ak", info["H"][:, :, l, :], info["grid"][:, l, :])
                want = want * wave.scale * ramp
                got = twin[(info["abs_slot"], l)]
                signal += np.sum(np.abs(want) ** 2)
                noise += np.sum(np.abs(got - want) ** 2)
        ratio = 10 * np.log10(signal / noise)
        print("channel: SNR %s, received REs against H x X at %.2f dB" % (snr, ratio))
        if snr is None:
            t.check(ratio > 60, "noiseless received REs differ from H x X by %.1f dB" % ratio)
        else:
            t.check(abs(ratio - snr) < 0.5, "measured SNR %.2f dB for %.1f dB" % (ratio, snr))
            measured = noise / (2 * 14 * 4 * 12 * n_rb)
            t.check(abs(10 * np.log10(measured / wave.noise_var_re)) < 0.3, "noise_var_re")

    # Resampling moves a tone by the clock offset
    n = np.arange(20000)
    tone = np.exp(2j * np.pi * 0.01 * n)[None, :]
    shifted = resample(tone, 50.0)
    want = np.exp(2j * np.pi * 0.01 * n * (1 + 50e-6))
    inner = slice(100, 19900)
    t.check(np.abs(shifted[0, inner] - want[inner]).max() < 1e-3, "resampling by 50 ppm")
    print("channel: resampling by 50 ppm within %.1e" % np.abs(shifted[0, inner] - want[inner]).max())


def cp_turns(re, im, n_fft, starts):
    """Phase in turns of the CP correlation of the symbols that start at ``starts``."""
    x = re + 1j * im
    out = []
    for start in starts:
        cp = cp_length(n_fft, 1)
        head = x[:, start:start + cp]
        tail = x[:, start + n_fft:start + n_fft + cp]
        out.append(np.angle(np.sum(tail * np.conj(head))) / (2 * np.pi))
    return np.array(out)


def check_walk(t):
    # The CP correlation of every symbol turns by the walking offset over N samples
    n_fft, n_rb = 512, 24
    desc = Descriptor(rb_count=n_rb, layers=1, qam=1, dmrs_sym_mask=1 << 2)
    channel = Channel(profile="identity", cfo_hz=-1500.0, cfo_rate_hz_s=2.0e5, cfo_wander_hz=300.0,
                      cfo_wander_s=2e-3)
    config = WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=6, slots=[[desc]] * 6, lead=0,
                        tail=0, channel=channel, seed=4)
    fs = sample_rate(n_fft)
    waves = {"generate": generate(config)}
    stream = WaveStream(config)
    whole = stream.take(6 * 15 * n_fft)
    waves["stream"] = type("W", (), dict(re=whole[0], im=whole[1]))
    starts = np.array([k * 15 * n_fft + cp_length(n_fft, 0) + n_fft + l * (cp_length(n_fft, 1) + n_fft)
                       for k in range(6) for l in range(13)])
    for name, wave in waves.items():
        got = cp_turns(wave.re, wave.im, n_fft, starts)
        middle = (starts + n_fft / 2 + cp_length(n_fft, 1) / 2) / fs
        want = channel.carrier_offset_hz(middle) * n_fft / fs
        error = np.abs(np.angle(np.exp(2j * np.pi * (got - want)))).max() / (2 * np.pi) * fs / n_fft
        print("walk: %s, CP phase against the walking offset within %.1f Hz" % (name, error))
        t.check(error < 5.0, "%s: walking offset off by %.1f Hz" % (name, error))

    # The stream is the same in any cut, with noise and uplink content
    config.channel = Channel(delay_spread_ns=100.0, doppler_hz=100.0, snr_db=5.0, sco_ppm=10.0,
                             cfo_hz=700.0, cfo_rate_hz_s=1e4)
    config.tdd = Tdd(pattern="DSU", special_dl=6, special_ul=4, uplink_delay=30)
    whole = WaveStream(config).take(6 * 15 * n_fft)
    parts = WaveStream(config)
    pieces = [parts.take(c) for c in (1000, 7, 20000, 6 * 15 * n_fft - 21007)]
    re = np.concatenate([p[0] for p in pieces], axis=1)
    im = np.concatenate([p[1] for p in pieces], axis=1)
    t.check(np.array_equal(re, whole[0]) and np.array_equal(im, whole[1]), "stream depends on the cut")
    print("stream: the same samples in four cuts")


def check_stream_channel(t):
    # Sampling offset, fading, SNR and the uplink symbols of a TDD pattern
    n_fft, n_rb = 1024, 51
    desc = Descriptor(rb_count=n_rb, layers=2, qam=1, cdm_no_data=2, dmrs_sym_mask=(1 << 2) | (1 << 11))
    for uplink in ("self", "noise"):
        tdd = Tdd(pattern="DDSU", special_dl=10, special_ul=2, uplink=uplink, uplink_db=20.0,
                  uplink_delay=40)
        channel = Channel(delay_spread_ns=300.0, doppler_hz=100.0, snr_db=10.0, sco_ppm=10.0)
        config = WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=8, slots=[[desc]], lead=0, tail=0,
                            channel=channel, tdd=tdd, seed=5)
        stream = WaveStream(config)
        re, im = stream.take(8 * 15 * n_fft)
        x = (re + 1j * im).astype(np.complex128)
        power = {"D": [], "G": [], "U": []}
        for k in range(8):
            directions = tdd.directions(8 + k)
            for l, d in enumerate(directions):
                lo = k * 15 * n_fft + sum(cp_length(n_fft, s) + n_fft for s in range(l))
                lo += 40 if d == "U" else 0
                hi = lo + n_fft
                power[d].append(np.mean(np.abs(x[:, lo:hi]) ** 2))
        noise = stream.noise_var_re / n_fft
        dl = np.mean(power["D"]) - noise
        snr = 10 * np.log10(dl * n_fft ** 2 / (12 * n_rb) / stream.noise_var_re)
        ul = 10 * np.log10((np.mean(power["U"]) - noise) / dl)
        guard = 10 * np.log10(np.mean(power["G"]) / noise)
        print("stream: %s uplink %.1f dB over the downlink, guard %.2f dB over the noise, "
              "downlink SNR %.1f dB, %d clipped" % (uplink, ul, guard, snr, stream.clipped))
        t.check(abs(ul - 20.0) < 1.5, "uplink content at %.1f dB" % ul)
        t.check(abs(guard) < 0.3, "guard symbols carry %.2f dB over the noise" % guard)
        t.check(abs(snr - 10.0) < 1.0, "downlink SNR %.1f dB" % snr)

    # A 10 ppm offset moves the symbols by 10^-5 of their distance
    channel = Channel(profile="identity", sco_ppm=10.0)
    config = WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=0, slots=[[desc]], lead=0, tail=0,
                        channel=channel, seed=6)
    stream = WaveStream(config)
    stream.take(40 * 15 * n_fft)
    re, im = stream.take(15 * n_fft)
    reference = WaveStream(WaveConfig(n_fft=n_fft, n_rb=n_rb, first_slot=0, slots=[[desc]], lead=0,
                                      tail=0, channel=Channel(profile="identity"), seed=6))
    reference.take(40 * 15 * n_fft)
    ref_re, ref_im = reference.take(15 * n_fft)
    lag = 40 * 15 * n_fft * 10e-6
    spectrum = (np.fft.fft(re[0, :n_fft] + 1j * im[0, :n_fft])
                * np.conj(np.fft.fft(ref_re[0, :n_fft] + 1j * ref_im[0, :n_fft])))
    used = np.abs(spectrum) > 0.1 * np.abs(spectrum).max()
    pairs = used[1:] & used[:-1]
    step = np.sum((spectrum[1:] * np.conj(spectrum[:-1]))[pairs])
    measured = np.angle(step) * n_fft / (2 * np.pi)
    print("stream: 10 ppm after %d vectors moves the waveform by %.2f vectors (expected %.2f)"
          % (40 * 15 * n_fft, measured, lag))
    t.check(abs(measured - lag) < 0.1, "sampling offset moved %.2f vectors" % measured)


def main():
    t = Checks("model_wavegen")
    rng = np.random.default_rng(11)
    check_qam(t, rng)
    check_dmrs(t)
    check_covers(t)
    check_re_map(t)
    check_ofdm(t, rng)
    check_round_trip(t)
    check_channel(t)
    check_walk(t)
    check_stream_channel(t)
    t.done()


if __name__ == "__main__":
    main()
