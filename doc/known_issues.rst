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
- ``pxo_chest`` reports the correlation of each DMRS occasion with the previous one on
  ``chest_trk_meas`` for the DMRS frequency estimate, but the top level drops it until
  ``pxo_trk`` is built.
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
  LLR port. With the INTERP set rate of one per eight cycles about 256 us is expected, which no
  test measures yet. The 60 us target applies to HOLD.
- Timing at 368.64 MHz is not signed off. ``make synth`` of the whole design did not finish in
  44 minutes on a loaded machine, and ``make pnr`` was run only on a small block. Unplaced
  estimates of single units show paths that fail only on unbuffered enables with several
  hundred loads in ``pxo_ingress``, ``pxo_fram``, ``pxo_fft`` and ``pxo_eq``.
- CI takes longer than the ten minutes it aims at, mostly for the top-level testbench build
  and the end-to-end cases.

Weaknesses
----------

- With DC removal enabled, data on the carrier's DC subcarrier enter the block DC estimate of
  ``pxo_ingress``, and the step of the estimate at every block boundary spreads over all
  bins. On a noiseless full 1,024-point carrier of four layers of 256QAM the worst symbol's
  REB error rises from -55 dB to -40 dB below the signal. ``make test-model_front`` prints
  both figures.
- The noise estimate of ``pxo_chest`` is overstated at high SNR for noise windows with at most
  four REs of each FD cover: allocations of 1 RB, type 2 allocations of 2 RBs and type 2 with PRG
  size 2. For a 300 ns channel at 30 dB SNR it is high by about 12 dB (type 1, 6 REs), 14 dB
  (type 2, 8 REs) and 29 dB (type 2, 4 REs). Such a window has too few REs of one cover to
  separate the channel from the noise, so a fix needs REs from elsewhere (another occasion or
  the other TD component), which is not built.
- Type 2 extrapolation at the allocation edges is the weakest output. The worst single output
  of set 0 at 300 ns rms is -25.4 dB from the channel.
- The automatic coefficient set of a slot comes from the previous processed slot, so the first
  slot after a reset or clear uses set 0 and a change of channel is followed one slot late.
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
- ``mmse_unit`` and ``mmse_unit_full`` fail only on the bit-exact comparison with the model,
  which still clamps pivots at the absolute floor of 256 instead of the floor relative to each
  diagonal element. With a copy of the model changed to the page's rule both pass with no
  mismatch, every double-precision check passes, and all 99 four-layer sets with two identical
  antennas clamp.
- Every end-to-end case (``top_e2e_*``) waits for three model changes: the regenerated
  interpolator and noise ROMs, the automatic set choice (cases that do not write ``CHEST`` use
  it from their second slot on) and the relative pivot floor. Before the ROMs were regenerated,
  ``top_e2e_qpsk`` and ``top_e2e_16qam`` matched the model on every line, and the first slot of
  ``top_e2e_type2_double`` and ``top_e2e_bwp`` matched on every channel set.
- ``top_regs`` expects the old ``CHEST`` register (reset 0, three bits) and does not know the
  ``WIN_CHEST`` registers.
- The twelve longer end-to-end cases of ``make model-back-cases`` (64QAM, 256QAM, two and three
  layers, double-symbol type 1, four occasions, SSB and rate matching, random and long sink
  stalls, 10 ppm sampling offset, SIB1 with ``ref_rb``, a full 4,096-point carrier) run outside
  ``make test``. They matched the model on every LLR, record and interface line when last run,
  which was with an idle cycle between APB4 accesses and without random initial state, before
  the testbench fixes that ``make test`` now relies on. They have not been run since.
