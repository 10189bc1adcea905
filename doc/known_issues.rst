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
  carry 79% (type 1) and 58% (type 2) of the error. The budget by stage
  (``make model-evm-budget``, table in :doc:`verification`) shows that type 1 is limited by the
  pivot floor of ``pxo_mmse`` (-31.9 dB added on its own, all of it on the clamped sets) and
  type 2 by the 16-bit REB word (-36.0 dB added on its own). The REB word also adds -34.6 dB
  to type 1, about equally through the channel estimate and the data REs, so both changes are
  needed for type 1. The LS store adds -41.6 dB (type 1) and -42.5 dB (type 2), and every other
  stage less than -48 dB. Because the type 2 twin reaches only -41.7 dB, type 2 also needs the
  fixed-point stages together below about -44 dB. Two attempts were made earlier: the LS values
  and the LS store now keep the REB's resolution, which moved the figures from -26.6 dB and
  -27.0 dB.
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
  ``pxo_ingress``. The removed value now moves by at most one LSB per block towards the
  estimate (see the ingress page), so it no longer steps by the estimate's jitter inside FFT
  windows, but it still follows the data on the DC subcarrier slowly. The model still removes
  the block estimate itself, so ``make test-model_front`` still prints the old rule's figures
  (-55.1 dB without DC removal, -40.2 dB with it), and the new rule's REB error has not been
  measured.
- Until the model follows the ingress page's DC rule, the top-level cases that are compared
  with the model mismatch, because all of them enable DC removal. All 14 ``top_fe_*`` cases
  fail on the first differing ``fft_reb`` line (line 1, 23, 1,025, 1,038 or 8,193). With the
  ingress subtracting the block estimate again and every other change kept, all 14 passed. The ``top_e2e_*`` cases have not been run on the new rule and are
  expected to fail the same way.
- A change of the DC offset by K LSB takes K blocks to remove, about 8.3 ms for 1,000 LSB at
  122.88 Msps.
- The tracking and search ports of ``pxo_ingress`` and ``pxo_fram`` are tied idle or left
  unread in ``pxo_top`` until ``pxo_trk`` exists. Only ``test-front_trk_unit`` drives them (one
  NCO load, one grid restart at symbol 5 and one tracking advance, with the bound checkers),
  and the framer proof assumes that no grid restart is presented. The model does not follow
  NCO loads or grid restarts yet.
- A skew between ports that stays above 16 samples discards every vector, because each new
  sample of the leading port is again 17 or more samples ahead.
- The noise estimate of ``pxo_chest`` is overstated at high SNR for windows shorter than 16
  REs (type 1) or 32 REs (type 2), that is for small allocations and PRG sizes of 2 or 4 RBs.
- Type 2 extrapolation at the allocation edges is weak. The worst single output of set 0 is
  -19.6 dB from the channel.
- PRG boundaries are aligned to ``ref_rb``, which is only approximate for a SIB1 allocation.
- ``ABS_SLOT`` and descriptor slot numbers above 20,479 are accepted, because no rule refuses
  them.
- The descriptor queue and the completion FIFO of ``pxo_ctl`` are about 17,000 flops, which
  could move to register-file macros.

Failing tests
-------------

- ``top_irq`` fails on the discard count of a skew-buffer overflow: 25 vectors are discarded on
  each of the other ports where the test expects 24 for a lead of 40 samples. The antenna BFM
  takes the lead in the cycle in which the held port offers its next sample again and counts
  that sample as already accepted, so the lead in accepted samples is 41, and 41 less 16 is 25.
  A run of ``pxo_ingress`` alone with the same BFM gives 24 discards where the BFM reports 39 and
  25 where it reports 40 (the old occupancy rule also gave 24 where it reported 39). The test's
  lead needs to count accepted samples only.
- ``model_back_evm`` fails on the missed EVM target above.
- The twelve longer end-to-end cases of ``make model-back-cases`` (64QAM, 256QAM, two and three
  layers, double-symbol type 1, four occasions, SSB and rate matching, random and long sink
  stalls, 10 ppm sampling offset, SIB1 with ``ref_rb``, a full 4,096-point carrier) run outside
  ``make test``. They matched the model on every LLR, record and interface line when last run,
  which was with an idle cycle between APB4 accesses and without random initial state, before
  the testbench fixes that ``make test`` now relies on. They have not been run since.
