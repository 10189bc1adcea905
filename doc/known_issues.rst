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
  REB error rises from -55 dB to -40 dB below the signal, against the -38 dB EVM target.
  ``make test-model_front`` prints both figures.

Failing tests
-------------

None listed.
- ``top_regs``, ``top_desc_checks``, ``top_queue``, ``top_dispatch``, ``top_inflight``,
  ``top_axi_err``, ``top_ring_full``, ``top_irq``, ``top_soft_reset``, ``top_hard_reset`` and
  ``top_llr_count`` fail because ``pxo_top`` does not decode an APB4 access that follows
  another one without an idle cycle (``psel`` held high into the next setup phase). The
  second access of such a pair reads zero and a write is lost, so staged descriptors are
  refused. With ``+apb_gap=1`` and without random initial state, all but ``top_regs``,
  ``top_queue`` and ``top_irq`` pass.
- With random initial state (``+verilator+rand+reset+2``) the bound checkers of
  ``pxo_mmse`` (ready high in reset) and of the ingress skew buffers (count range) fail at
  1 ns, before the first clock edge of the reset.
- Eleven of the fourteen front-end case tests (``top_fe_1024``, ``top_fe_2048``,
  ``top_fe_backoff_min``, ``top_fe_backoff_max``, ``top_fe_slips``, ``top_fe_f0``,
  ``top_fe_ingress``, ``top_fe_one_rb``, ``top_fe_one_rb_one_ant``, ``top_fe_real_rate`` and
  ``top_fe_skew``) fail at 1 ns with their seeds, in the checkers of the framer buffer
  (``f_bank_apart``, ``f_stream_apart``), the framer (``f_take_once``), the ingress skew
  buffers (``a_count_range``) or the reset synchronizer (``a_assert_follows``). With
  simulator seed 301 all fourteen cases match the model on every ``fft_reb`` beat.
