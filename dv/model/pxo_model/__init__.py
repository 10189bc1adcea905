"""Bit-true NumPy model of the Proximate-OFDM receiver and its waveform generator.

Modules:
  common    rnd, sat, tables, numerology and case-file formats
  wavegen   NR slots with PDSCH and DMRS, OFDM, the project's channel, TDD, quantization,
            and a slot-by-slot stream for long runs
  ingress   pxo_ingress (DC, gain, NCO) on whole blocks or as a stream, and its
            double-precision twin
  fram      pxo_fram (grid, window, slips, carrier phase, peak, energy) and its twin
  fft       pxo_fft (block exponent, radix-2^2 stages, rounding), twin and error bounds
  reb       REB bin map and slot store
  front     run_front: scenario plus antenna samples to REB contents and fft_reb lines
  case      scenario commands, descriptors, case directories
  cases     the front-end case types of make_case.py
  search    pxo_pss, pxo_sss and the acquisition loads of pxo_trk, and their twin
  trk       the tracking loops of pxo_trk and their twin
  track     the closed loop: the ingress stream and the framer run span by span under
            a loop model
"""
