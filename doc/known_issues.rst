Known issues
============

This is the one list of failing tests, missed targets, features not yet built and known
weaknesses. Each line gives the item and the reason. A test named under failing tests still
runs in ``make test`` and is reported as a known failure without failing the run, and it is
also listed in ``dv/tests/known_failures.list``.

Features not built
------------------

- ``pxo_pss``, ``pxo_sss`` and ``pxo_trk`` (cell search and tracking) are not built on this
  branch. The grid comes from the known-timing registers, the NCO word from ``NCO_FREQ``, and
  the completion record reports zero residual CFO and timing error. The tracking target
  (150 Hz rms residual CFO) is not measured. The search target is measured on the bit-true
  model only (see below), and no top-level search test compares the design with the model.
- The search model does not cover the slot alignment (``srch_ctl_slot``, ``SRCH_FRAME``),
  ``SRCH_STATUS.BURSTS_SEEN``, the rate error, an aborted search or a soft reset during a
  search. It reads the SSB symbols with the framer's carrier phase of a given slot parity,
  because it does not follow the framer's slot numbers, so it is exact only for
  ``F0_PHASE`` = 0 or a known parity.
- INTERP time mode is not built. A descriptor that asks for it is processed in HOLD mode.
- The delay-spread and SNR based choice of the Wiener coefficient set is not built in
  hardware. The set comes from ``CHEST.WIENER_SET``, and firmware can read the measurements
  from the ``MEAS_*`` registers.
- ``make formal`` proves the framer's sample accounting and the in-order retirement of
  ``pxo_ctl`` by k-induction, but not the path through ``pxo_fft`` into ``pxo_reb``, not
  progress, and not the stored buffer contents. The write-once and read-once checks of the
  framer have no concurrent twin in a bound checker yet, so simulation does not run them.
- ``make formal-ctl-prove`` can exceed its 300 s time-out on a loaded machine and then
  fails. On the last run it needed 586 s (150 s of process time) and passed only with a longer
  time-out.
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
- The search target (correct PCI and SSB index in 99% of 200 searches at -3 dB) is missed on
  the 300 ns rms, 100 Hz Doppler channel: 169 of 200 searches on the bit-true model and 169 of
  200 on its twin (``make model-search``). AWGN gives 200 of 200. Every failure is a
  ``NOT_FOUND``. In the one examined in detail a later burst fell below the detector threshold
  in a fade, and the sequence ends at the first burst it cannot confirm. ``model_search_rate`` fails on this.
- The latency from a slot's last sample to its last LLR at full load with a 30% stalling sink
  (target 60 us) has no test yet and is not measured.
- The lifetime budget of the resource-element ring (see :doc:`units/pxo_reb`) is worked out by
  hand. No test yet runs two or three PDSCHs per slot at full combined load with a 30%
  stalling sink, forces an overrun by holding the sink, or runs 40 slots at full load. The
  bit-true model still refuses cases in which two consecutive slots dispatch more than four
  descriptors, so three PDSCHs per slot cannot be modelled until it has the eight-entry
  in-flight table.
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

Failing tests
-------------

- ``top_inflight`` expects the four-entry in-flight table: it holds the sink, pushes four slots
  and two more descriptors for a fifth and expects the last two to be ``LATE``. With the
  eight-entry table all six are dispatched, and ``STATUS.INFLIGHT_COUNT`` reads 6. The test
  needs eight held slots and then two more.
- ``top_e2e_bwp`` dispatches five descriptors, and the bit-true model numbers in-flight entries
  modulo four, so the fifth descriptor's channel sets carry index 0 in the expected
  ``chest_mmse`` and ``wset`` dumps where the design gives 4. With that index column renumbered modulo
  eight, the case matches on every LLR, record and dump line.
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
