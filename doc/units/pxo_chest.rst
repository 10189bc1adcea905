pxo_chest
=========

``pxo_chest`` estimates the channel of every layer from the LS values that ``pxo_dmrs``
delivers. It stores one value per DMRS RE, CDM group, time-domain component and antenna,
measures signal power and delay spread while the values arrive, measures the noise variance
per antenna, and interpolates in frequency with one Wiener filter per port. The filter's delay
window passes the port's own channel and rejects the other port of its CDM group, so the
frequency-domain cover is separated without averaging REs. In time the unit works in HOLD mode
(INTERP is not built and is treated as HOLD): group g uses occasion g. For each group it streams
one ``chest_set_t`` per allocated subcarrier, in allocation order, to ``pxo_mmse``.

This page is a draft. The numerics sections are completed with the RTL.

Ports
-----

.. list-table:: Ports of ``pxo_chest``
   :header-rows: 1
   :widths: 30 6 22 42

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and the synchronized reset, active low
   * - ``ctl_dp_clear``
     - in
     - 1
     - Synchronous clear of all control state
   * - ``ctl_carrier_cfg``
     - in
     - ``carrier_cfg_t``
     - FFT size, used to turn the window back-off into a phase slope
   * - ``ctl_fram_cfg``
     - in
     - ``fram_cfg_t``
     - Window back-off ``TIMING.BACKOFF`` in samples
   * - ``ctl_be_cfg``
     - in
     - ``be_cfg_t``
     - ``wiener_set`` selects the coefficient set, sampled when a slot starts in this unit
   * - ``ctl_be_table``
     - in
     - ``inflight_table_t``
     - In-flight table, walked in ring order from entry 0
   * - ``dmrs_chest_valid``, ``dmrs_chest_ready``, ``dmrs_chest_beat``
     - in, out, in
     - valid/ready, ``dmrs_chest_beat_t``
     - LS values from ``pxo_dmrs``
   * - ``chest_mmse_valid``, ``chest_mmse_ready``, ``chest_mmse_set``
     - out, in, out
     - valid/ready, ``chest_set_t``
     - One channel set per allocated subcarrier and group
   * - ``chest_meas_valid``, ``chest_meas``
     - out
     - 1, ``chest_meas_t``
     - Pulse with the power, delay-spread and noise measurements of one occasion
