Known issues
============

This is the one list of failing tests, missed targets, features not yet built and known
weaknesses. Each line gives the item and the reason. A test named under failing tests still
runs in ``make test`` and is reported as a known failure without failing the run, and it is
also listed in ``dv/tests/known_failures.list``.

Features not built
------------------

- The tracking loops of ``pxo_trk`` (CP correlation, DMRS phase slope, FLL, DLL, drift) are
  not built. Only its acquisition loader is. The completion record reports zero residual CFO
  and timing error, and the fractional CFO of a search comes from the SSS-to-PSS phase of
  ``pxo_sss`` instead of CP correlation.
- A search cannot complete at the top level yet. ``pxo_pss``, ``pxo_sss`` and the loader of
  ``pxo_trk`` are in ``pxo_top``, but the NCO and grid load ports of ``pxo_ingress`` and
  ``pxo_fram`` and the framer's span reports are not on this build, so the loads go nowhere
  and by the sequence rules a search ends NOT_FOUND at its first confirmation, because the span
  of the predicted PSS symbol is never reported. This was not run. The search units are
  checked by ``pss_unit``, ``sss_proc_unit`` and ``sss_unit`` only. No top-level search test
  exists, and the search targets (PCI and SSB index in 99% of 200 searches at -3 dB and
  +/-35 kHz) are not measured, on the model or the RTL.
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
- ``pxo_pss``, ``pxo_sss`` and ``pxo_trk`` (cell search and tracking) are not built. The grid
  comes from the known-timing registers, the NCO word from ``NCO_FREQ``, and the completion
  record reports zero residual CFO and timing error. The search and tracking targets (PCI in
  99% of 200 searches, 150 Hz rms residual CFO) are therefore not measured.
- ``pxo_chest`` reports the correlation of each DMRS occasion with the previous one on
  ``chest_trk_meas`` for the DMRS frequency estimate, but the top level drops it until
  ``pxo_trk`` is built.
- ``make formal`` proves the framer's sample accounting and the in-order retirement of
  ``pxo_ctl`` by k-induction, but not the path through ``pxo_fft`` into ``pxo_reb``, not
  progress, and not the stored buffer contents.
- ``make formal-ctl-prove`` can exceed its 300 s time-out on a loaded machine and then
  fails. It passed in 169 s with a load of about 20 and needed 586 s (150 s of process time)
  with a load of about 30.
- Of the 30 mutants, the shares of ``pxo_fft``, ``pxo_mmse``, ``pxo_pss`` and ``pxo_sss`` (10
  rows) are drawn. The shares of the other built units were not drawn, because their top-level
  tests did not pass when the draw was made. The share of ``pxo_trk`` waits for its loops.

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

- ``pxo_pss`` does not meet 368.64 MHz in the unplaced estimate. Synthesized alone
  (``make synth SYNTH_TOP=pxo_pss`` with the common and PSS file lists, before the pipeline
  enables were dropped) it has 303,748 cells and 42,728 um2 and a worst setup slack of
  -155.8 ns. The 4,000 worst endpoints start at one flop that drives 7,054 loads through one
  unbuffered inverter, and with it excluded the next 3,000 start at a flop that drives 15,336
  loads: the delay line's shift enable and clear and its 32-to-1 chunk select. Synthesized
  alone after the mixer, filter and combiner pipeline registers lost their enables,
  ``pxo_pss_mix`` meets the clock (+409 ps), ``pxo_pss_det`` meets it (+8.8 ps, before the
  change, which did not touch it), ``pxo_pss_comb`` meets it (+452 ps) once its odd-turn
  product was split into two stages, and ``pxo_pss_fir`` (118,793 cells) fails by 16.5 ns on
  the shared update enable of its 64 accumulators (2,560 flops).
  ``pxo_pss_corr`` was not synthesized alone, and the whole unit was not synthesized again
  after the change.
- With ``SRCH_CTRL.N_ID2`` fixed, a strong PSS of another N_ID(2) can pass the threshold
  through its cross-correlation with the fixed sequence (``pss_unit`` case 4, at full scale
  and 20 dB SNR, detects N_ID(2) 2 nine decimated samples before an N_ID(2) 0 PSS). The
  search would then acquire on a wrong timing.
- The peak window of ``pxo_pss`` closes 127 samples after its best, so a metric that keeps
  growing keeps it open. Nothing bounds it except the search deadlines.
- The PBCH DMRS metric is non-coherent over blocks of six REs, and the fractional CFO comes
  from one SSS-to-PSS phase per burst. Their error rates at -3 dB have not been measured.
- The search's timing offset and PSS vector index carry the 4D-sample quantization of the
  decimated correlator (32 samples at N = 4,096). No fine timing step follows it.
- Acquisition uses the first detection over the threshold. With several SSBs per burst it
  takes the first beam, not the strongest.
- Two identical antennas with the noise near zero do not always give a clamped, flagged solve
  at four layers. When the leading 3 x 3 block of the Gram matrix is itself badly conditioned,
  rounding can leave the last pivot above the clamp floor, and the set is written unflagged
  with large weights that saturation keeps in range. A sweep of 3,000 random such channels
  missed the flag on 6. ``test-mmse_unit`` reports the count without failing on it.
- With DC removal enabled, data on the carrier's DC subcarrier enter the block DC estimate of
  ``pxo_ingress``, and the removed value follows it one LSB per block. The steps now stay
  under the rule's floor (-55.1 dB off the DC subcarrier against -55.0 dB), but the removed
  value itself, tens of LSB at times, is subtracted from the DC subcarrier's RE. On a
  noiseless full 1,024-point carrier of four layers of 256QAM that RE is 19.1 dB from its
  value, and the worst symbol's REB error is -47.9 dB below the signal where the rule's floor
  is -55.0 dB (-55.1 dB without DC removal). ``make test-model_front`` prints the figures and
  fails on this check, which it runs last.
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
- ``top_irq`` fails on the discard count of a skew-buffer overflow: 25 vectors are discarded on
  each of the other ports where the test expects 24 for a lead of 40 samples. The antenna BFM
  takes the lead in the cycle in which the held port offers its next sample again and counts
  that sample as already accepted, so the lead in accepted samples is 41, and 41 less 16 is 25.
  A run of ``pxo_ingress`` alone with the same BFM gives 24 discards where the BFM reports 39 and
  25 where it reports 40 (the old occupancy rule also gave 24 where it reported 39). The test's
  lead needs to count accepted samples only.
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
- ``mmse_unit`` and ``mmse_unit_full`` fail only on the bit-exact comparison with the model,
  which still clamps pivots at the absolute floor of 256 instead of the floor relative to each
  diagonal element. With a copy of the model changed to the page's rule both pass with no
  mismatch, every double-precision check passes, and all 99 four-layer sets with two identical
  antennas clamp.
- The model now designs the interpolator and noise rows for the three-exponential profile of
  the channel-estimation page. With it ``top_e2e_qpsk``, ``top_e2e_4l``,
  ``top_e2e_type2_double`` and ``top_e2e_interp_2occ`` match the model on every LLR, record,
  ``chest_mmse`` and ``wset`` line (testbench built at ``-O0``). The other end-to-end cases
  were not run again with the new model, so their entries below and in the failure list are
  from the earlier model and may be stale.
- ``top_regs`` expects the old ``CHEST`` register (reset 0, three bits) and does not know the
  ``WIN_CHEST`` registers.
- ``model_back_same_antennas`` fails because flagged sets overstate their SINR (see
  Weaknesses).
- With the earlier model, twelve more end-to-end cases differed from it, each at its first
  differing set, because the RTL did not yet follow the current channel-estimation and MMSE
  pages. Each difference was reproduced exactly by the model with the earlier rule:

  - INTERP: the RTL sends the HOLD channel set of an INTERP group (``top_e2e_interp_3occ``,
    ``_4occ``, ``_double``, ``_switch`` and the four ``top_e2e_auto_*`` cases, which use
    INTERP).
  - Automatic set choice: the RTL keeps set 0 in later slots when ``CHEST`` is not written
    (``top_e2e_bwp``, ``top_e2e_dispatch``).
  - Pivot floor: the RTL floors pivots at 256 rather than at 1/256 of their own diagonal
    element (``top_e2e_clamp``, ``top_e2e_same_antennas``). The unit tests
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
