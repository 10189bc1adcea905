Known issues
============

This is the one list of failing tests, missed targets, features not yet built and known
weaknesses. Each line gives the item and the reason. A test named under failing tests still
runs in ``make test`` and is reported as a known failure without failing the run, and it is
also listed in ``dv/tests/known_failures.list``.

Features not built
------------------

- ``pxo_pss``, ``pxo_sss`` and ``pxo_trk`` (cell search and tracking) are not built. The grid
  comes from the known-timing registers, the NCO word from ``NCO_FREQ``, and the completion
  record reports zero residual CFO and timing error. The search and tracking targets (PCI in
  99% of 200 searches, 150 Hz rms residual CFO) are therefore not measured.
- INTERP time mode is not built. A descriptor that asks for it is processed in HOLD mode.
- The delay-spread and SNR based choice of the Wiener coefficient set is not built in
  hardware. The set comes from ``CHEST.WIENER_SET``, and firmware can read the measurements
  from the ``MEAS_*`` registers.
- ``make formal`` proves the framer's sample accounting and the in-order retirement of
  ``pxo_ctl`` by k-induction, but not the path through ``pxo_fft`` into ``pxo_reb``, not
  progress, and not the stored buffer contents. Several of the proved properties (the record
  sequence, tag and LATE checks of ``pxo_ctl`` and the write-once and read-once checks of the
  framer) have no concurrent twin in a bound checker yet, so simulation does not run them.
- Of the 30 mutants, the shares of ``pxo_fft`` and ``pxo_mmse`` (6 rows) are drawn and run in
  CI. The shares of the other built units were not drawn, because their top-level tests did
  not pass when the draw was made. The shares of the three units not built wait for them.

Missed targets and unmeasured figures
-------------------------------------

- Post-equalization EVM of the noiseless 4x4 channel at 300 ns rms, 273 RB, 256QAM, with the
  automatic set choice is -22.8 dB for DMRS type 1 and -24.7 dB for type 2 on the bit-true
  model, in HOLD and in INTERP alike (``make test-model_back_evm``), against -38 dB. The twin
  reaches -51.3 dB and -43.1 dB on the same samples. The pivot floor of ``pxo_mmse`` is the
  limit: relative to each layer's own diagonal element it clamps 79 (type 1) and 53 (type 2)
  sets of this slot, and on its own it adds -22.5 dB and -25.0 dB of error, all of it on the
  clamped sets (``make model-evm-budget``, table in :doc:`verification`). On the same slot the
  earlier floor of 256 gives -35.3 dB and -34.2 dB, so the relative floor costs about 12 dB
  (type 1) and 10 dB (type 2) here. The 16-bit REB word is the next limit, with -36.8 dB
  (type 1) and -37.0 dB (type 2) added on its own, about equally through the channel estimate
  and the data REs. Every other stage adds less than -43 dB. Because the type 2 twin reaches
  only -43.1 dB, type 2 also needs the fixed-point stages together below about -40 dB. Earlier
  attempts made the LS values and the LS store keep the REB's resolution.
- The latency from a slot's last sample to its last LLR at full load with a 30% stalling sink
  (target 60 us) has no test yet and is not measured.
- INTERP cannot meet the 60 us latency target at full load when occasions are far apart. With
  DMRS at symbols 2 and 11 the ten data symbols wait for occasion 11, and their sink time alone
  puts the last LLR at least 210 us after the slot's last sample. This follows from the 128-bit
  LLR port. The 60 us target applies to HOLD.
- Timing at 368.64 MHz is not signed off. ``make synth`` of the whole design did not finish in
  44 minutes on a loaded machine, and ``make pnr`` was run only on a small block. Unplaced
  estimates of single units show paths that fail only on unbuffered enables with several
  hundred loads in ``pxo_ingress``, ``pxo_fram``, ``pxo_fft`` and ``pxo_eq``.
- CI takes longer than the ten minutes it aims at, mostly for the top-level testbench build
  and the end-to-end cases.

Weaknesses
----------

- Sets flagged for a lost rank report a high SINR. In ``e2e_same_antennas`` (four layers, no
  noise, antenna 1 a copy of antenna 0) 557 of 576 sets are flagged, and their REs report 15
  to 21 dB per layer while their errors against the transmitted symbols give -3.8 to 2.1 dB.
  The LLRs of those REs are small (mean magnitude 12.6 against 84.4 with four antennas) but
  overconfident for their error. The MMSE page does not say what SINR a flagged set reports,
  and the clamped solve reports the SINR of the raised pivot. ``model_back_same_antennas``
  fails on this. The 19 unflagged sets carry the REB's rounding
  noise, which keeps the estimated noise above zero.
- The automatic set choice rarely picks the narrow window for small allocations. The lag
  correlation sums N0 - 2 products against N0 powers, so c^2 / p^2 is about (1 - 2 / N0)^2 lower
  than the channel's own value. On 24 RB of type 1 a noiseless 30 ns channel measures 0.973
  against the threshold 0.987, so type 1 needs about 53 RB and type 2 about 36 RB before the
  narrow window can be chosen at any delay spread.
- In INTERP the drift rotation of ``pxo_eq`` is still taken relative to occasion g of each
  group, while the channel of the group is interpolated towards occasion g + 1. With a
  non-zero ``DRIFT`` the two disagree by the drift between the group's centre and occasion g.
  No case combines INTERP with ``DRIFT``.
- The measured post-equalization SINR falls well below the reported one at high SNR, in the
  twin as in the bit-true model. At 30 dB per-antenna SNR with four layers and 100 Hz Doppler
  the layers report 23 to 25 dB and measure 10 to 17 dB (``make test-model_back_sinr``).
- A second PDSCH in a slot is read only after the first one has finished, and the first one's
  last group waits for its last occasion, so the second one's first symbols are read late in
  the next slot. On a 512-point carrier at full rate, a second PDSCH behind a 24-RB two-layer
  PDSCH with DMRS at symbols 2 and 11 differed from the model from LLR 128 of its symbol 0 on,
  while its weight sets and the REB contents matched, which points to symbol 0 being
  overwritten by the next slot before it was read. The end-to-end cases keep the first PDSCH
  of such a slot small.
- With DC removal enabled, data on the carrier's DC subcarrier enter the block DC estimate of
  ``pxo_ingress``, and the step of the estimate at every block boundary spreads over all
  bins. On a noiseless full 1,024-point carrier of four layers of 256QAM the worst symbol's
  REB error rises from -55 dB to -40 dB below the signal. ``make test-model_front`` prints
  both figures.
- The noise estimate of ``pxo_chest`` is overstated at high SNR for windows shorter than 16
  REs (type 1) or 32 REs (type 2), that is for small allocations and PRG sizes of 2 or 4 RBs.
- Type 2 extrapolation at the allocation edges is weak. The worst single output of set 0 is
  -19.6 dB from the channel.
- PRG boundaries are aligned to ``ref_rb``, which is only approximate for a SIB1 allocation.
- The framer does not clear its last input tag while the datapath is disabled. A disable of a
  single cycle, which ``pxo_ctl`` never produces, writes the vector taken just before it into
  the symbol buffer again after the re-enable. The framer proof assumes disables of at least
  two cycles.
- ``ABS_SLOT`` and descriptor slot numbers above 20,479 are accepted, because no rule refuses
  them.
- The descriptor queue and the completion FIFO of ``pxo_ctl`` are about 17,000 flops, which
  could move to register-file macros.

Failing tests
-------------

- ``top_irq`` fails on the discard count of a skew-buffer overflow. With the other ports 40
  samples ahead of a held port, 25 vectors are discarded on each of them where the test expects
  24 (40 less the 16 samples of skew the ports may have without loss).
- ``model_back_evm`` fails on the missed EVM target above.
- ``model_back_same_antennas`` fails because flagged sets overstate their SINR (see
  Weaknesses).
- Fifteen end-to-end cases differ from the model, each at its first differing set, because the RTL does
  not yet follow the current channel-estimation and MMSE pages. Each difference was reproduced
  exactly by the model with the earlier rule:

  - INTERP: the RTL sends the HOLD channel set of an INTERP group (``top_e2e_interp_2occ``,
    ``_3occ``, ``_4occ``, ``_double``, ``_switch`` and the four ``top_e2e_auto_*`` cases, which
    use INTERP).
  - Automatic set choice: the RTL keeps set 0 in later slots when ``CHEST`` is not written
    (``top_e2e_type2_double``, ``top_e2e_bwp``, ``top_e2e_dispatch``).
  - Pivot floor: the RTL floors pivots at 256 rather than at 1/256 of their own diagonal
    element (``top_e2e_4l``, ``top_e2e_clamp``, ``top_e2e_same_antennas``). The unit tests
    ``mmse_unit`` and ``mmse_unit_full`` fail their bit-exact comparison with the model for
    the same reason (267 and 74 sets, every shown one a set that the model clamps), while
    their residual, SINR and clamp checks pass.

  These runs used a testbench build at ``-O0`` because the default build did not finish on the
  loaded machine. The longer cases of ``make model-back-cases`` were not run.
- The twelve longer end-to-end cases of ``make model-back-cases`` (64QAM, 256QAM, two and three
  layers, double-symbol type 1, four occasions, SSB and rate matching, random and long sink
  stalls, 10 ppm sampling offset, SIB1 with ``ref_rb``, a full 4,096-point carrier) run outside
  ``make test``. They matched the model on every LLR, record and interface line when last run,
  which was with an idle cycle between APB4 accesses and without random initial state, before
  the testbench fixes that ``make test`` now relies on. They have not been run since.
