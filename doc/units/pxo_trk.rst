pxo_trk
=======

``pxo_trk`` owns the NCO word of ``pxo_ingress`` and the symbol grid of ``pxo_fram`` once a
search has run. Its acquisition loader turns the search's detections into NCO and grid loads,
each naming the vector from which it applies. The frequency and timing loops (CP correlation,
DMRS phase slope, second-order FLL and DLL, drift) are not built yet. Until they are, the
completion record reports zero residual CFO and timing error, ``trk_ctl_drift`` is zero and no
slip is requested.

N is the FFT size, CP = 9N/128 and the vector index is the one of the microarchitecture page.

Ports of the acquisition loader
-------------------------------

.. list-table:: Ports used by the acquisition loader
   :header-rows: 1
   :widths: 30 6 20 44

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and the synchronized reset, active low
   * - ``ctl_dp_enable``, ``ctl_dp_clear``
     - in
     - 1 each
     - Datapath enable and the soft-reset clear
   * - ``ctl_carrier_cfg``, ``ctl_ingress_cfg``
     - in
     - ``carrier_cfg_t``, ``ingress_cfg_t``
     - FFT size and ``NCO_FREQ``
   * - ``srch_pss_run``
     - in
     - 1
     - Search run level, for the reload of ``NCO_FREQ`` at the start vector
   * - ``pss_srch_start_valid``, ``pss_srch_start``
     - in
     - 1, ``vec_idx_t``
     - Start vector n0
   * - ``srch_trk_acq_valid``, ``srch_trk_acq``
     - in
     - 1, ``srch_acq_t``
     - Acquisition: ``pss_at``, N_ID(2) and hypothesis h
   * - ``srch_trk_regrid_valid``, ``srch_trk_regrid``
     - in
     - 1, ``grid_load_t``
     - Grid restarts of the search sequencer
   * - ``trk_ingress_nco_valid``, ``trk_ingress_nco``
     - out
     - 1, ``nco_load_t``
     - NCO word from vector ``at`` on
   * - ``trk_ingress_nco_own``
     - out
     - 1
     - High while the word of ``pxo_trk`` replaces ``NCO_FREQ``
   * - ``trk_fram_grid_valid``, ``trk_fram_grid``
     - out
     - 1, ``grid_load_t``
     - Grid restart from vector ``at`` on

Acquisition
-----------

A search starts with the word of ``NCO_FREQ``. ``pxo_pss`` chooses the start vector n0 as the
smallest multiple of N at or after c + 32, where c is the number of vectors that left
``pxo_ingress`` since enable before the first cycle in which ``srch_pss_run`` is high. ``pxo_trk`` computes the same n0 and, in
that cycle, loads ``NCO_FREQ`` from vector n0 on and raises ``trk_ingress_nco_own``. 32
vectors take at least 96 cycles, so the load is early enough. So a word held from an earlier
search is dropped at n0, and every search measures the offset against ``NCO_FREQ``.

On the acquisition, with p_0 = ``pss_at`` and h = ``cfo_hyp``, ``pxo_trk`` issues in the same
cycle:

- an NCO load with ``freq`` = (``NCO_FREQ`` + h 2^31 / N) mod 2^32, which removes 15h kHz
  exactly, and ``at`` = p_0 + 4N + 27N/128,
- a grid restart with the same ``at`` and ``sym`` = 6.

``at`` is the first vector of the cyclic prefix of the fourth symbol after the PSS, taking the
PSS as symbol 2. The detection comes at most 258D vectors plus the pipeline after p_0, so the
loads lead their vector by more than 2N vectors. The NCO phase is continuous across the load.

Grid restarts that ``pxo_sss`` requests are passed on to ``pxo_fram`` unchanged in the cycle
after the request. The sequencer names vectors at least 2N ahead, so they are early enough.

After the search
----------------

``pxo_trk`` keeps driving its word after the search ends, found or not, so the frequency
correction of a found cell stays in force. A write to ``NCO_FREQ`` is then taken by the
register but has no effect until the next search start, a disable or a soft reset. A disable
or a soft-reset clear drops ``trk_ingress_nco_own``, and the ingress returns to ``NCO_FREQ``
at its next block boundary.

A search that is aborted (see the interface specification) issues no further load. Loads
already issued stay in force.
