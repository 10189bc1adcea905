pxo_dmrs
========

``pxo_dmrs`` turns the PDSCH DMRS resource elements of each occasion into least-squares (LS)
values for ``pxo_chest``. For every occasion of a slot it waits until the occasion's symbols are
in the resource-element buffer (REB), reads them in subcarrier order with four antennas per
clock, removes the Gold sequence of TS 38.211 section 7.4.1.1 and, for double-symbol DMRS,
despreads the time-domain cover by the sum and the difference of the two symbols. It never
averages adjacent REs. The frequency-domain cover of each port is left in the values and is
removed per port by the frequency interpolator of ``pxo_chest``.

This page is a draft. The numerics sections are completed with the RTL.

Ports
-----

.. list-table:: Ports of ``pxo_dmrs``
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
   * - ``ctl_be_table``
     - in
     - ``inflight_table_t``
     - In-flight table, walked in ring order from entry 0
   * - ``reb_sym_table``
     - in
     - ``reb_sym_table_t``
     - Per-symbol written flag, slot number and exponent of the REB
   * - ``dmrs_reb_rd_valid``, ``dmrs_reb_rd_sym``, ``dmrs_reb_rd_sc``
     - out
     - 1, 4, 12
     - Read request for one subcarrier of the carrier in one symbol, held until accepted
   * - ``reb_dmrs_rd_ready``
     - in
     - 1
     - Read accept
   * - ``reb_dmrs_rd_valid``, ``reb_dmrs_rd_data``
     - in
     - 1, ``ant_vec_t``
     - Read data of four antennas, ``REB_RD_LAT`` cycles after the accept
   * - ``dmrs_reb_release``, ``dmrs_reb_release_sym``
     - out
     - 1, 4
     - Pulse, the DMRS symbol is no longer needed
   * - ``dmrs_chest_valid``, ``dmrs_chest_ready``, ``dmrs_chest_beat``
     - out, in, out
     - valid/ready, ``dmrs_chest_beat_t``
     - One LS value of four antennas for one DMRS RE, CDM group and time-domain component
