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

- Post-equalization EVM of the noiseless 4x4 channel at 300 ns rms, 273 RB, 256QAM, is
  -31.4 dB for DMRS type 1 and -33.8 dB for type 2 on the bit-true model
  (``make test-model_back_evm``), against -38 dB. The double-precision twin reaches -50.0 dB
  and -41.7 dB on the same samples. The worst 1% of REs, on badly conditioned subcarriers,
  carry 79% (type 1) and 58% (type 2) of the error. The REB holds 16-bit values at -45 to -39
  dBFS RMS, which the one-RB case needs, so the REB alone limits the estimate to about -54 dB
  and the ill-conditioned subcarriers amplify it. Two attempts were made: the LS values and the
  LS store now keep the REB's resolution, which moved the figures from -26.6 dB and -27.0 dB.
  The next step is a 19-bit REB word, which still fits the 39-bit macro.
- The latency from a slot's last sample to its last LLR at full load with a 30% stalling sink
  (target 60 us) has no test yet and is not measured.
- INTERP cannot meet the 60 us latency target at full load when occasions are far apart. With
  DMRS at symbols 2 and 11 the ten data symbols wait for occasion 11, and their sink time alone
  puts the last LLR at least 210 us after the slot's last sample. This follows from the 128-bit
  LLR port. The 60 us target applies to HOLD.
- Timing at 368.64 MHz is not signed off. ``make synth-<unit>`` met setup before placement on
  ``pxo_ctl``, ``pxo_dmrs``, ``pxo_eq``, ``pxo_fft``, ``pxo_fram``, ``pxo_ingress`` and
  ``pxo_reb``, with at least 357 ps of slack. ``pxo_chest`` fails by 216 ps on 79 endpoints in
  ``u_noise`` (a shift and a long adder into ``nv_q`` in one stage, and a ROM row into a
  multiplier into ``product_q``). The Yosys run of ``pxo_mmse`` was stopped by the
  kernel for lack of memory three times on a loaded machine (near 4 GB), so its timing and the
  whole-design run of ``make synth``, which times the paths between units, have no result yet,
  and the hour that ``make synth`` must stay under has not been shown. These figures exclude
  wires and the clock tree, and ``make pnr`` was run only on a small block.
- CI takes longer than the ten minutes it aims at, mostly for the top-level testbench build
  and the end-to-end cases.

Weaknesses
----------

- Two identical antennas with the noise near zero do not always give a clamped, flagged solve
  at four layers. When the leading 3 x 3 block of the Gram matrix is itself badly conditioned,
  rounding can leave the last pivot above the clamp floor, and the set is written unflagged
  with large weights that saturation keeps in range. A sweep of 3,000 random such channels
  missed the flag on 6. ``test-mmse_unit`` reports the count without failing on it.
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
- The drift rotation of ``pxo_eq`` counts symbols and ignores the longer cyclic prefix of
  symbol 0.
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
- The twelve longer end-to-end cases of ``make model-back-cases`` (64QAM, 256QAM, two and three
  layers, double-symbol type 1, four occasions, SSB and rate matching, random and long sink
  stalls, 10 ppm sampling offset, SIB1 with ``ref_rb``, a full 4,096-point carrier) run outside
  ``make test``. They matched the model on every LLR, record and interface line when last run,
  which was with an idle cycle between APB4 accesses and without random initial state, before
  the testbench fixes that ``make test`` now relies on. They have not been run since.
