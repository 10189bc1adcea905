pxo_reb
=======

``pxo_reb`` is the resource-element buffer. It holds one slot of four antennas in 112 one-port
banks, written by ``pxo_fft`` two resource elements per clock and read by ``pxo_dmrs`` and
``pxo_eq`` four antennas per clock. A per-symbol table tells readers and ``pxo_ctl`` what each
symbol slot holds, and an ownership record per symbol slot detects when the FFT overwrites a
symbol that a reader of an older slot still needs.

Cycle numbers count rising edges. An event "in cycle n" is sampled at the edge that ends cycle
n, and a register it updates shows the new value from cycle n + 1.

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_reb_own``
     - Symbol table, pending claims, need counts, overrun detection
   * - ``pxo_reb``
     - Bin mapping, the 112 banks, bank arbitration and the two read ports

Ports
-----

.. list-table:: Ports of ``pxo_reb``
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
   * - ``ctl_dp_clear``
     - in
     - 1
     - Clears the table, the claims and the need counts
   * - ``ctl_carrier_cfg``
     - in
     - ``carrier_cfg_t``
     - FFT size and ``N_RB``, stable while FFT beats arrive
   * - ``fft_reb_valid``, ``fft_reb_beat``
     - in
     - 1, ``fft_reb_beat_t``
     - Bins k and k + N/2 of one antenna and symbol
   * - ``fft_reb_done_valid``, ``fft_reb_done``
     - in
     - 1, ``fft_reb_done_t``
     - End of a symbol, with its exponent and saturation count
   * - ``ctl_reb_claim_valid``, ``ctl_reb_claim``
     - in
     - 1, ``reb_claim_t``
     - Symbols of a dispatched slot that ``pxo_eq`` and ``pxo_dmrs`` will read
   * - ``dmrs_reb_rd_valid``, ``dmrs_reb_rd_sym``, ``dmrs_reb_rd_sc``
     - in
     - 1, 4, 12
     - Read request of ``pxo_dmrs``, held until accepted
   * - ``reb_dmrs_rd_ready``
     - out
     - 1
     - Accept
   * - ``reb_dmrs_rd_valid``, ``reb_dmrs_rd_data``
     - out
     - 1, ``ant_vec_t``
     - Four antennas of the RE, two cycles after the accept
   * - ``dmrs_reb_release``, ``dmrs_reb_release_sym``
     - in
     - 1, 4
     - ``pxo_dmrs`` has finished with a symbol
   * - ``eq_reb_rd_valid``, ``eq_reb_rd_sym``, ``eq_reb_rd_sc``
     - in
     - 1, 4, 12
     - Read request of ``pxo_eq``
   * - ``reb_eq_rd_ready``, ``reb_eq_rd_valid``, ``reb_eq_rd_data``
     - out
     - 1, 1, ``ant_vec_t``
     - As for ``pxo_dmrs``
   * - ``eq_reb_release``, ``eq_reb_release_sym``
     - in
     - 1, 4
     - ``pxo_eq`` has finished with a symbol
   * - ``reb_sym_table``
     - out
     - ``reb_sym_table_t``
     - Per symbol slot: written flag, slot number, exponent, saturation count
   * - ``reb_ctl_overrun``, ``reb_ctl_overrun_slot``
     - out
     - 1, ``abs_slot_t``
     - Pulse, a symbol of that slot was overwritten while still needed

Organization
------------

Symbol l of every slot goes to symbol slot l. Each symbol slot has eight banks, one per antenna
and half-band, each a ``pxo_ram_sp`` of 2,048 words of 32 bits (``cplx16_t``). With
N_sc = 12 ``N_RB``:

- subcarrier sc below N_sc/2 is in the lower half-band at address sc,
- subcarrier sc from N_sc/2 up is in the upper half-band at address sc - N_sc/2.

Writes
------

A beat carries bins k and k + N/2 of antenna ``ant`` of symbol ``sym``, for k from 0 to
N/2 - 1. Following the bin map of :doc:`../architecture`:

- ``re[0]``, bin k, is subcarrier N_sc/2 + k and is written to the upper half-band at address
  k when k < N_sc/2. Otherwise it is dropped.
- ``re[1]``, bin k + N/2, is subcarrier N_sc/2 - N/2 + k and is written to the lower half-band
  at address N_sc/2 - N/2 + k when k >= N/2 - N_sc/2. Otherwise it is dropped.

A beat is registered once and written to its bank one cycle after it arrives. ``fft_reb_done``
is registered the same way, so an entry reads written two cycles after the done pulse, one
cycle after the last RE is in its bank.

Symbol table
------------

Entry l of ``reb_sym_table`` describes symbol slot l.

.. list-table:: Table updates
   :header-rows: 1

   * - Event
     - Update
   * - Any write beat for symbol l, one cycle after it arrives
     - ``written`` cleared, ``abs_slot`` set to the beat's slot
   * - ``fft_reb_done`` for symbol l, one cycle after it arrives
     - ``written`` set, ``abs_slot``, ``exponent`` and ``sat_count`` from the done record
   * - Reset or ``ctl_dp_clear``
     - Every field zero

A reader may read symbol l only while its entry is written and carries the reader's slot.

Ownership
---------

Each symbol slot has two need counts, one for ``pxo_dmrs`` and one for ``pxo_eq``, because
several descriptors of one slot can claim the same symbol and each reader releases it once per
descriptor. A need count protects the data of the slot that the entry holds. Counts have three
bits and saturate at 7.

A claim names a slot, the DMRS symbols (``dmrs_mask``) and the PDSCH symbols (``eq_mask``).
For each symbol in a mask, the reader's need count goes up by one in the cycle after the claim
when the entry is written with that slot number (or its done record for that slot arrives in
the claim's cycle), and otherwise in the cycle after the symbol's done record with that slot
number arrives. The unit keeps two pending claims, each with a count per reader and symbol,
because the claim of slot n + 1 arrives while the last symbols of slot n are still in the FFT.
A claim for a slot that already has a pending claim is added into it. A claim for a new slot
takes a free place, or else replaces the pending claim of the older slot. A pending claim ends
when all its counts have moved to the need counts or been dropped.

A release pulse lowers the reader's need count of that symbol by one in the next cycle. It
carries no slot number, so the unit pairs releases by order. Every need that an overrun took
away, and every pending claim that was dropped, adds to a count of stale releases for that
reader and symbol (three bits, saturating). A release that finds this count above zero lowers
it and leaves the need count alone, because it is the victim's release.

When an overrun, a release and a new need meet on one symbol in one cycle, the overrun is
applied first, then the release, then the new need.

Overrun
-------

There are two kinds of victim, and each gives one ``reb_ctl_overrun`` pulse with its slot on
``reb_ctl_overrun_slot``:

- A write beat for symbol l whose slot differs from the entry's slot, while either need count
  of the entry is above zero. The write goes ahead. The victim is the entry's old slot,
  reported in the cycle after the beat, and its need counts are cleared. Because the entry then carries the
  new slot, this happens once per victim symbol, at the first beat of the new slot.
- A done record of a slot later than a pending claim that still waits for that symbol. The
  claimed symbol was never written, and the claim's symbol is dropped. The victim is the
  claim's slot, reported in the cycle after the done record.

When both kinds meet in one cycle, the first kind is reported first and the second in the
next cycle. A long back-end stall therefore gives one pulse for every symbol that the stalled
slot still needs when the next slot overwrites it, and ``pxo_ctl`` marks every in-flight entry
of that slot ``OVERRUN``. The readers of the victim slot go on reading, and see in
``reb_sym_table`` that the entry now carries a later slot.

Reads
-----

A read request names a symbol slot and a subcarrier of the carrier. It needs the four antenna
banks of that symbol and half-band. The request is accepted (ready high) in a cycle in which

- no FFT write goes to one of those banks, and
- for ``pxo_eq``, ``pxo_dmrs`` does not request the same symbol and half-band.

The four REs appear on ``reb_<r>_rd_data`` with ``reb_<r>_rd_valid`` exactly two cycles after
the accept (``REB_RD_LAT``): the banks are read at the end of the accept cycle, and their
outputs are selected and registered in the next cycle. Ready may depend on the request in the
same cycle, so a reader must not make its valid depend on ready. A read of a subcarrier at or
above N_sc returns whatever the bank holds there.

A reader that reads the symbol being written sees the FFT win every cycle in which a beat of
that symbol has a bin in its half-band, so it waits until the symbol is written. Readers never
need to do that, because they check ``reb_sym_table`` first.

Checks
------

``pxo_reb_chk`` holds a collision check for each of the 112 banks (accepted reads against the
write), the read handshakes, the two-cycle latency, the arbitration order and the rule that a
beat writes the banks of one antenna. ``pxo_reb_own_chk`` checks that every write of a new slot
over a needed symbol is reported, that every report has a victim, and that the report queue
never overflows.

