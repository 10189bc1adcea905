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
- INTERP cannot meet the 60 us latency target at full load when occasions are far apart. With
  DMRS at symbols 2 and 11 the ten data symbols wait for occasion 11, and their sink time alone
  puts the last LLR at least 210 us after the slot's last sample. This follows from the 128-bit
  LLR port. The 60 us target applies to HOLD. ``make load-interp`` runs the full load with every
  descriptor in INTERP mode and reports the figure, but neither the RTL that was run nor the
  model implements INTERP yet, so the run measures HOLD (worst 19,551 clocks at slot 107 and
  every slot exactly as in ``top_load``). The INTERP figure is therefore not measured.
- The full-load latency test ``top_load`` and the twelve longer end-to-end cases passed on the
  RTL before the ingress with the one-LSB DC rule and the control unit changes were merged.
  The model now follows the new DC rule. On the merged RTL ``top_load`` (same worst figure,
  19,551 clocks), ``top_overrun``, ``top_e2e_4l``, ``top_e2e_qpsk``, ``top_e2e_sco`` and
  ``top_e2e_full`` were run again and pass, which shows the model's DC rule matching the RTL bit
  for bit. The other cases were not run again on the merged RTL, because the testbench build
  took 35 to 60 minutes on the shared machine.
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
  ``pxo_ingress``, and the removed value follows it one LSB per block. The steps now stay
  under the rule's floor (-55.1 dB off the DC subcarrier against -55.0 dB), but the removed
  value itself, tens of LSB at times, is subtracted from the DC subcarrier's RE. On a
  noiseless full 1,024-point carrier of four layers of 256QAM that RE is 19.1 dB from its
  value, and the worst symbol's REB error is -47.9 dB below the signal where the rule's floor
  is -55.0 dB (-55.1 dB without DC removal). ``make test-model_front`` prints the figures and
  fails on this check, which it runs last.
- The noise estimate of ``pxo_chest`` is overstated at high SNR for windows shorter than 16
  REs (type 1) or 32 REs (type 2), that is for small allocations and PRG sizes of 2 or 4 RBs.
- Type 2 extrapolation at the allocation edges is weak. The worst single output of set 0 is
  -19.6 dB from the channel.
- PRG boundaries are aligned to ``ref_rb``, which is only approximate for a SIB1 allocation.

Failing tests
-------------

- ``top_irq`` fails on the discard count of a skew-buffer overflow. With the other ports 40
  samples ahead of a held port, 25 vectors are discarded on each of them where the test expects
  24 (40 less the 16 samples of skew the ports may have without loss).
- ``model_back_evm`` fails on the missed EVM target above.
- ``model_front`` fails on the error floor of DC removal with data on the DC subcarrier
  (weakness above). Its other checks run before that one and pass.
- ``top_e2e_bwp`` fails on the in-flight index of its fifth descriptor. The interface page
  now gives an eight-entry in-flight table, and the model allocates entry 4, while the RTL
  still has four entries and gives entry 0 (``chest_mmse`` line 1441, channel values equal).
- ``top_e2e_pdsch2`` (two PDSCHs per slot at full combined load, sink stalling 30%) fails the
  same way at ``chest_mmse`` line 2449, the fifth descriptor (slot 9, tag 0x14), after the LLRs
  of the first two slots matched. It cannot yet show whether the REB keeps a second PDSCH
  intact. It should pass once the REB ring and the eight-entry table land.
- ``top_e2e_pdsch3`` (three PDSCHs per slot) fails at ``chest_mmse`` line 1633, the fifth
  descriptor (slot 8, tag 0x14): the index is 0 instead of 4 and the channel values differ,
  because with four entries the RTL finds none free at the start of slot 8 and retires that
  descriptor LATE, where the interface page's eight entries dispatch it.
