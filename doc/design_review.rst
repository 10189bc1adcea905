Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only
the requirements and the plan. They worked concrete cases through it and reported the faults
they could show. A second reading of the plan and the requirements added the cases in the
second table. Every fix below is in the specification. The last column names the test or run
that covers the case, or says that none exists yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A PDSCH scheduled in the same slot fits neither "wait" nor "late", and slot numbers
       modulo 20 turn an 11-slot-late descriptor into next frame's slot
     - Serious
     - Absolute slot numbers modulo 20,480 with a half-range compare. A descriptor for the slot
       in progress is accepted until its first DMRS symbol is in the REB
     - ``top_dispatch``, ``top_e2e_dispatch``
   * - 2
     - ``pxo_eq`` chases ``pxo_mmse`` through the weight half being written, both on one
       one-port macro
     - Serious
     - Halves banked by subcarrier parity. The write wins and the reader holds a cycle
     - ``mmse_unit`` with the collision checker on every bank. The full-load latency test is
       not written
   * - 3
     - Despreading FD-OCC over RE pairs leaks the partner port at about -25 dB against a -38 dB
       EVM target
     - Serious
     - ``pxo_dmrs`` removes the covers without averaging, and the per-port Wiener filter
       separates the CDM ports in delay
     - ``model_back_evm``, which fails the -38 dB target (see known issues)
   * - 4
     - At 10 ppm the sampling clock drifts 0.044 samples per symbol, 0.88 rad at the band edge
       by symbol 10 in HOLD
     - Serious
     - ``pxo_eq`` applies a per-symbol linear phase from the drift, relative to the group's
       occasion
     - ``model_back_drift``, and ``top_e2e_sco`` in ``make model-back-cases``
   * - 5
     - The first burst's SSB cannot be transformed
     - Serious
     - Burst 1 acquires, later bursts are predicted and transformed
     - Not built (search)
   * - 6
     - A reset in mid-traffic leaves an AXI burst half sent, drops TVALID without a handshake
       and leaves a slot with no end marker. A level soft-reset bit with APB in reset could
       never clear
     - Serious
     - Soft reset drains then clears, closes the slot with an abort beat, finishes the burst.
       The bit clears itself and APB stays live. Hardware reset is asserted with the
       interconnect and sink
     - ``top_soft_reset``, ``top_hard_reset``
   * - 7
     - A weight half still shows 3,276 sets done from the previous slot, so symbols 0 and 1
       use stale weights
     - Serious
     - Halves are stamped with slot and group at claim, the count restarts, and the reader
       waits for its stamp
     - ``top_e2e_bwp``, ``top_e2e_first_slot_high``
   * - 8
     - A tag pool shared by the queue and the slots in flight reuses a draining slot's tag
     - Serious
     - Descriptors are held by value, and an in-flight entry is taken at slot start and freed
       with the record. LATE if none is free
     - ``top_inflight``, ``top_queue``
   * - 9
     - HOLD misses 60 us when the last occasion's DMRS symbols carry data
     - Serious
     - In HOLD, data REs inside an occasion's DMRS symbols use the previous occasion
     - ``top_e2e_type2_double`` checks the LLRs of such maps. The latency test is not written
   * - 10
     - INTERP with DMRS at 2 and 11 puts the last LLR at least 210 us after the slot
     - Serious
     - None possible with a 128-bit LLR port. 60 us is measured in HOLD and the INTERP figure
       is a known issue
     - Not built (INTERP)
   * - 11
     - The PSS correlator has 16 MACs per clock, so small carriers fed at the full rate make
       search results depend on the feed rate
     - Serious
     - Searches need the real sample rate. Rate independence holds outside a search
     - ``top_fe_real_rate`` for the slot side. The search side is not built
   * - 12
     - The REB needs 8.95 Mbit of macros for 5.87 Mbit of data
     - Minor
     - Table corrected
     - Not yet run (synthesis)
   * - 13
     - 200 searches are too slow for a per-sample model loop, and a design that misses exactly
       1% fails a third of the time
     - Minor
     - Recursions update at block boundaries, statistics run as their own targets, and the
       design aims at 0.4% misses
     - Not built (search)
   * - 14
     - CSI-RS or TRS REs inside the allocation would be demapped as PDSCH
     - Minor
     - Up to four rate-matching patterns per descriptor
     - ``top_llr_count``, and ``top_e2e_ssb_rm`` in ``make model-back-cases``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The DMRS sequence of SIB1 counts from CORESET 0, not common RB 0, and the descriptor
       cannot say so, so every SIB1 estimate is noise
     - Serious
     - Descriptor field ``ref_rb`` gives the signed offset of carrier RB 0 from the reference
       point, and ``pxo_dmrs`` uses it
     - ``top_e2e_sib1`` in ``make model-back-cases``
   * - R2
     - The frequency loop updates on symbols with no downlink signal, which gives about 730 Hz
       rms of NCO error against a 150 Hz limit
     - Serious
     - The loop updates only on symbols allowed by a downlink mask whose normalized CP
       correlation passes a threshold
     - Not built (tracking)
   * - R3
     - A search that detects no PSS never finishes
     - Serious
     - A search stops after the requested bursts plus one SSB period with a not-found status
     - Not built (search)
   * - R4
     - After a skew-buffer overflow the antennas stay misaligned by the discarded count, and a
       new search does not repair it
     - Serious
     - A full buffer still accepts and discards, and the same-numbered vector is discarded on
       all ports
     - ``top_fe_skew``, ``top_irq``
   * - R5
     - Output scaling from total energy clips symbols with a one-RB allocation by about 25 dB
     - Serious
     - The output level is set for the smallest allocation, -45.2 to -39.1 dBFS RMS over all
       bins, which leaves a one-RB 256QAM corner at -12.6 dBFS per component
     - ``top_fe_one_rb``, ``top_fe_one_rb_one_ant``, ``fft_unit``
