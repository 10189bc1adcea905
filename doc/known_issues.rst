Known issues
============

This is the one list of failing tests, missed targets and features not yet built. Each line
gives the item and the reason. A test named here still runs in ``make test`` and is reported as
a known failure, without failing the run.

Features not built
------------------

- ``pxo_pss``, ``pxo_sss`` and ``pxo_trk`` (cell search and tracking) are not built. The grid
  comes from the known-timing registers, the NCO word from ``NCO_FREQ``, and the completion
  record reports zero residual CFO and timing error.
- INTERP time mode is not built. A descriptor that asks for it is processed in HOLD mode.
- The delay-spread and SNR based choice of the Wiener coefficient set is not built. The set
  comes from ``CHEST.WIENER_SET``.

Missed targets
--------------

- INTERP cannot meet the 60 us latency target at full load when occasions are far apart. With
  DMRS at symbols 2 and 11 the ten data symbols wait for occasion 11, and their sink time alone
  puts the last LLR at least 210 us after the slot's last sample. This follows from the 128-bit
  LLR port. The 60 us target applies to HOLD.
- The noiseless 4 x 4 EVM target of -38 dB is missed by the bit-true model: -31.4 dB with DMRS
  type 1 and -33.8 dB with type 2 (FFT 4,096, 273 RB, four layers of 256QAM, 300 ns rms, Wiener
  set 0, wideband PRG, ``make test-model_back_evm``). The double-precision twin reaches
  -50.0 dB and -41.7 dB on the same samples. The median RE lies at -43 dB, and the worst 1% of
  the REs carry 79% (type 1) and 58% (type 2) of the error. They sit on subcarriers whose 4 x 4
  channel is badly conditioned (condition numbers of H^H H up to about 3 x 10^5), which
  amplify the error of the channel estimate. That error is about -52 dB against the twin's
  estimate and comes from the REB's resolution, because the FFT output at -45 to -39 dBFS
  leaves the REB values of a full carrier about -54 dB from the exact DFT. The weight sets of
  the badly conditioned subcarriers add about 3 dB.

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
  overwritten by the next slot before it was read. Two full-band PDSCHs in one slot of a
  4,096-point carrier have little margin as well. The end-to-end cases keep the first PDSCH of
  such a slot small.

- With DC removal enabled, data on the carrier's DC subcarrier enter the block DC estimate of
  ``pxo_ingress``, and the step of the estimate at every block boundary spreads over all
  bins. On a noiseless full 1,024-point carrier of four layers of 256QAM the worst symbol's
  REB error rises from -55 dB to -40 dB below the signal, against the -38 dB EVM target.
  ``make test-model_front`` prints both figures.

Failing tests
-------------

None listed.
- ``top_regs`` fails because a read of the unmapped address 0x100 completes without
  ``pslverr``. The register map leaves every address that it does not list to ``pslverr``.
- ``top_irq`` fails because the skew buffers discard one vector more than the skew allowance
  of the interface leaves. With the other ports 40 samples ahead of a held port, 25 vectors are
  discarded on each of them where 24 are expected (40 less the 16 samples of skew that the
  ports may have without loss). The held port counts none, as expected.
- ``top_desc_checks``, ``top_dispatch``, ``top_inflight``, ``top_axi_err``, ``top_soft_reset``
  and ``top_hard_reset`` fail with their seeds because bound checkers fail at 1 ns from random
  initial state (``+verilator+rand+reset+2``), among them the REB ownership checker
  (``f_report_room``) and the range checker of a weight-buffer RAM (address 1,920 beyond depth
  1,638). Started from zero, all six pass.
- Eleven of the fourteen front-end case tests (``top_fe_1024``, ``top_fe_2048``,
  ``top_fe_backoff_min``, ``top_fe_backoff_max``, ``top_fe_slips``, ``top_fe_f0``,
  ``top_fe_ingress``, ``top_fe_one_rb``, ``top_fe_one_rb_one_ant``, ``top_fe_real_rate`` and
  ``top_fe_skew``) fail at 1 ns with their seeds, in the checkers of the framer buffer
  (``f_bank_apart``, ``f_stream_apart``), the framer (``f_take_once``), the ingress skew
  buffers (``a_count_range``) or the reset synchronizer (``a_assert_follows``). With
  simulator seed 301 all fourteen cases match the model on every ``fft_reb`` beat.
- ``model_back_evm`` fails on the missed EVM target above.
- ``top_e2e_qpsk``, ``top_e2e_16qam``, ``top_e2e_4l``, ``top_e2e_type2_double``,
  ``top_e2e_bwp`` and ``top_e2e_dispatch``, and the twelve cases of ``make model-back-cases``,
  fail like the control tests: their descriptor pushes follow other APB4 accesses without an
  idle cycle and are refused, and from random initial state checkers fail at 1 ns. With
  ``+apb_gap=1`` and without random initial state all eighteen match the model on every LLR,
  every record and every ``fft_reb``, ``chest_mmse`` and ``wset`` line.
- ``top_e2e_first_slot_high`` fails because its first slot after reset is 20,479, which the
  reset value of the REB symbol table (slot 0, not written) counts as overwritten by a later
  slot. The DMRS unit reads the slot's symbols before the FFT writes them, and the first
  channel set is all zero where the model expects the slot's channel (see the open questions
  of :doc:`verification`).
- ``top_e2e_clamp`` fails for the same reason as the other end-to-end cases. With
  ``+apb_gap=1`` and without random initial state it matches the model, including the clamp
  counts of 4, 1 and 3 in its three records.
