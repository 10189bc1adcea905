pxo_reb
=======

``pxo_reb`` is the resource-element buffer. It is a ring of 28 symbol slots, which holds the
last two slots of four antennas in 224 one-port banks. ``pxo_fft`` writes it two resource
elements per clock, and ``pxo_dmrs`` and ``pxo_eq`` read it four antennas per clock. A table
entry per ring position tells readers and ``pxo_ctl`` what the position holds, and need masks
per position, one bit per in-flight entry, detect when the FFT overwrites a symbol that a
descriptor of an older slot still needs and name that descriptor.

Cycle numbers count rising edges. An event "in cycle n" is sampled at the edge that ends cycle
n, and a register it updates shows the new value from cycle n + 1.

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_reb_own``
     - Symbol table, pending claims, need masks, overrun detection
   * - ``pxo_reb``
     - Bin mapping, the 224 banks, bank arbitration and the two read ports

Ports
-----

Symbols on the read and release ports are ring positions (``reb_pos_t``, see `Ring`_).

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
     - Clears the table, the claims and the need masks
   * - ``ctl_reb_flush``
     - in
     - 1
     - Pulse after the search's slot alignment, see `Flush at the slot alignment`_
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
     - Symbols of a dispatched descriptor that ``pxo_eq`` and ``pxo_dmrs`` will read
   * - ``dmrs_reb_rd_valid``, ``dmrs_reb_rd_pos``, ``dmrs_reb_rd_sc``
     - in
     - 1, ``reb_pos_t``, 12
     - Read request of ``pxo_dmrs``, held until accepted
   * - ``reb_dmrs_rd_ready``
     - out
     - 1
     - Accept
   * - ``reb_dmrs_rd_valid``, ``reb_dmrs_rd_data``
     - out
     - 1, ``re_vec_t``
     - Four antennas of the RE, two cycles after the accept
   * - ``dmrs_reb_release``, ``dmrs_reb_release_pos``, ``dmrs_reb_release_idx``
     - in
     - 1, ``reb_pos_t``, ``inflight_idx_t``
     - ``pxo_dmrs`` has finished with a symbol for the descriptor of that in-flight entry
   * - ``eq_reb_rd_valid``, ``eq_reb_rd_pos``, ``eq_reb_rd_sc``
     - in
     - 1, ``reb_pos_t``, 12
     - Read request of ``pxo_eq``
   * - ``reb_eq_rd_ready``, ``reb_eq_rd_valid``, ``reb_eq_rd_data``
     - out
     - 1, 1, ``re_vec_t``
     - As for ``pxo_dmrs``
   * - ``eq_reb_release``, ``eq_reb_release_pos``, ``eq_reb_release_idx``
     - in
     - 1, ``reb_pos_t``, ``inflight_idx_t``
     - ``pxo_eq`` has finished with a symbol for the descriptor of that in-flight entry
   * - ``reb_sym_table``
     - out
     - ``reb_sym_table_t``
     - Per ring position: written flag, slot number, exponent, saturation count
   * - ``reb_ctl_overrun``
     - out
     - ``reb_overrun_vec_t``
     - ``N_REB_OVERRUN`` (3) report lanes of a valid pulse, a slot and the in-flight entries
       that lost the symbol, see `Overrun`_

Ring
----

Symbol l of slot s is kept at ring position p = 14 (s mod 2) + l, which ``pxo_reb_pos`` in
``pxo_pkg`` computes. ``N_REB_POS`` is 28. Because 20,480 is even, the slot parity alternates
across the wrap of the slot number too, so consecutive slots always use opposite halves of the
ring. The FFT side and every reader derive the position from the slot number and the symbol,
so no reader searches the table and no base has to be handed over at dispatch. The slot number
of a descriptor is its ring base.

A symbol therefore stays in the buffer until the same symbol of the slot two later is written
over it, which is 28 symbols later.

Organization
------------

Each ring position has eight banks, one per antenna and half-band, each a ``pxo_ram_sp`` of
2,048 words of 38 bits, one resource element (``cplx_re_t``) per word. The bank word is the
FFT output RE exactly as it arrives, with no rounding, and a read returns it unchanged.

.. list-table:: Bank word
   :header-rows: 1

   * - Bits
     - Content
   * - 18:0
     - I (``re``), 19-bit two's complement
   * - 37:19
     - Q (``im``), 19-bit two's complement
   * - 38
     - Padding of the 39-bit macro, written 0 and dropped on read

With N_sc = 12 ``N_RB``:

- subcarrier sc below N_sc/2 is in the lower half-band at address sc,
- subcarrier sc from N_sc/2 up is in the upper half-band at address sc - N_sc/2.

.. list-table:: Memory
   :header-rows: 1

   * - Item
     - Value
   * - Banks
     - 28 positions x 4 antennas x 2 half-bands = 224
   * - Macro
     - 2,048 x 39 (``fakeram`` of the platform), 224 macros, 17.9 Mbit
   * - Data held at 273 RB
     - 28 x 3,276 x 4 x 38 bits = 13.9 Mbit

Lifetime budget
---------------

The ring size follows from how long after a symbol is written its last reader may still need
it. The figures below are for the 4,096-point carrier, where a symbol takes T = 13,152 clocks
(13,344 for symbol 0) and a slot 184,320 clocks. Smaller carriers scale every figure with N.

Let E_l be the clock at which the last sample of symbol l of slot s arrives. Then:

- The FFT writes the symbol's first beat about 2,100 clocks after E_l (the 2,095-cycle FFT
  latency) and its done record about 10,300 clocks after E_l (8,192 beats plus the latency).
- With R ring positions, the symbol's data are overwritten from about R T + 2,100 clocks after
  E_l, so a reader has R T - 8,200 clocks after the symbol is written.

``pxo_eq`` serves the descriptors of a slot one after the other in dispatch order, and
``pxo_dmrs`` reads every occasion long before ``pxo_eq`` needs it, so the last reader of a
symbol is ``pxo_eq``. The worst case is a slot with two or three PDSCHs at full combined load:
4 layers of 256QAM over all 273 RBs and all 14 symbols, with the sink ready 70% of cycles.

- The first descriptor A cannot finish before its last symbol is written, at E_13 + 10,300.
  A later descriptor B or C reads its first symbol only after everything before it in the slot
  has left. The later the first symbol is read, the longer it must stay.
- The slot carries at most 13 1/3 symbols of full-band data (one type 2 occasion with data in
  its third CDM group). A full-band symbol takes 9,360 clocks of a 70% sink, so all the slot's
  LLRs need at most S = 124,800 clocks of sink time.
- At a change of descriptor ``pxo_eq`` can wait for the first weight sets of the next
  descriptor's group. Two lanes make a set every 6 clocks, so a group of the whole band takes
  19,656 clocks. The waits of the later descriptors add up to at most M = 2 x 19,656 = 39,312
  clocks, because their bands add up to at most the carrier.

In HOLD mode the last read of the slot's symbol 0 therefore comes at most
(E_13 - E_0) + S + M = 170,976 + 124,800 + 39,312 = 335,088 clocks (25.5 T) after that symbol
was written. In INTERP mode every group of the first descriptor also waits for the weights of
its later occasion, and ``pxo_chest`` streams one set per 8 clocks instead of 4, so a group of
the whole band takes 26,208 clocks. With two occasions at symbols 2 and 11 that starts the
slot's output about 16,848 clocks after E_13 + 10,300 (26,208 clocks of sets against 9,360 of
sink time for the first symbol), and the waits of the later descriptors add up to at most
M = 2 x 26,208 = 52,416 clocks. Two occasions leave at most 12 2/3 symbols of data
(S = 118,560), so the worst INTERP figure is 170,976 + 16,848 + 118,560 + 52,416 = 358,800
clocks (27.3 T).

.. list-table:: Ring size
   :header-rows: 1

   * - R
     - Time after the write (R T - 8,200)
     - Margin over HOLD
     - Margin over INTERP
   * - 14 (one slot)
     - 175,928
     - -159,160
     - -182,872
   * - 27
     - 346,904
     - 11,816
     - -11,896
   * - 28 (this design)
     - 360,056
     - 24,968
     - 1,256

R must be at least 27 for HOLD and 28 for INTERP. The ring uses 28, which also needs no
arithmetic for the position, and leaves about 1.9 symbols (68 us) over HOLD but only 0.1
symbol (3.4 us) over INTERP. In HOLD the slot's work ends within E_13 + 174,412, before the
next slot's last symbol is written (E_13 + 194,620), so the backlog never grows from slot to
slot. In INTERP the same sum gives E_13 + 198,124, past the next slot's last symbol, so this
estimate does not show that the backlog stays bounded over a run of such worst INTERP slots.
The figures are an analysis from the unit pages and have not been measured.

The same bound sets the in-flight table of ``pxo_ctl``. In HOLD the descriptors of slot s
stay in flight until E_13 + 174,412 at most, which is past the dispatch of slot s + 1 but
before that of slot s + 2 (E_13 + 184,320). With three descriptors per slot, six entries are in
use at once, so the table has eight. In the worst INTERP case they can stay until
E_13 + 198,124, past the dispatch of slot s + 2, and nine entries would then be needed, so the
third descriptor of slot s + 2 can be retired ``LATE``.

Writes
------

A beat carries bins k and k + N/2 of antenna ``ant`` of symbol ``sym`` of slot ``abs_slot``,
for k from 0 to N/2 - 1. It is written at position ``pxo_reb_pos(abs_slot, sym)``. Following the
bin map of :doc:`../architecture`:

- ``re[0]``, bin k, is subcarrier N_sc/2 + k and is written to the upper half-band at address
  k when k < N_sc/2. Otherwise it is dropped.
- ``re[1]``, bin k + N/2, is subcarrier N_sc/2 - N/2 + k and is written to the lower half-band
  at address N_sc/2 - N/2 + k when k >= N/2 - N_sc/2. Otherwise it is dropped.

A beat is registered once and written to its bank one cycle after it arrives. ``fft_reb_done``
is registered the same way, so an entry reads written two cycles after the done pulse, one
cycle after the last RE is in its bank.

Symbol table
------------

Entry p of ``reb_sym_table`` describes ring position p.

.. list-table:: Table updates
   :header-rows: 1

   * - Event
     - Update
   * - Any write beat for position p, one cycle after it arrives
     - ``written`` cleared, ``abs_slot`` set to the beat's slot
   * - ``fft_reb_done`` for position p, one cycle after it arrives
     - ``written`` set, ``abs_slot``, ``exponent`` and ``sat_count`` from the done record
   * - Reset or ``ctl_dp_clear``
     - Every field zero
   * - ``ctl_reb_flush``, in the cycle of the pulse
     - ``written`` cleared in every entry, before the beat and done record of that cycle

A reader may read symbol l of slot s only while entry ``pxo_reb_pos(s, l)`` is written and
carries slot s, or carries a later slot, in which case the symbol has been overwritten.

Ownership
---------

Each ring position has two need masks, one for ``pxo_dmrs`` and one for ``pxo_eq``, with one
bit per in-flight entry (``inflight_mask_t``). Several descriptors of one slot can claim the
same symbol, and each reader releases it once per descriptor, so a bit of a mask says that the
descriptor of that entry has claimed the symbol from that reader and not yet released it. A
need protects the data of the slot that the entry holds.

A claim names a slot, its in-flight entry (``idx``), the DMRS symbols (``dmrs_mask``) and the
PDSCH symbols (``eq_mask``). For each symbol l in a mask, with p = ``pxo_reb_pos(slot, l)``,
the claim is tested against the table as it will stand after the claim's cycle, that is after
the write beats and the done record applied in that cycle:

- If entry p will be written with the claimed slot, bit ``idx`` of the reader's need mask of p
  is set in the cycle after the claim.
- Otherwise the symbol waits in a pending claim, and the bit is set in the cycle after the
  done record of symbol l of that slot is applied to the table.

A done record on ``fft_reb_done`` in cycle n is applied in cycle n + 1 and shows in
``reb_sym_table`` from cycle n + 2. A claim in cycle n or earlier waits for it, and a claim in
cycle n + 1 or later takes its need at once, so no claim can wait for a done record that has
already been applied. A claim in the cycle of a write beat of another slot at p waits, because
the beat clears the entry. Its symbol is then lost and reported as described under
`Overrun`_.

The unit keeps two pending claims, each with a mask per reader and symbol, because the claims
of slot n + 1 arrive while the last symbols of slot n are still in the FFT. A claim for a slot
that already has a pending claim is added into it. A claim for a new slot takes a free place,
or else replaces the pending claim of the older slot. A pending claim ends when all its bits
have moved to the need masks or been dropped.

A release pulse names a ring position and an in-flight entry, and clears that entry's bit in
the reader's need mask of the position in the next cycle. Every need that an overrun took away,
and every pending bit that was dropped, sets the same bit in a stale mask for that reader and
position. A release whose bit is set in the stale mask clears it there and leaves the need mask
alone, because it is the victim's release. An entry can hold both bits only if it was freed
before its victim's release and dispatched again, and the stale bit is then the older one, as
each reader serves its descriptors in ring order.

When an overrun, a release and a new need meet on one position in one cycle, the overrun is
applied first, then the release, then the new need.

Overrun
-------

There are two kinds of victim, and each is reported once, in the cycle after it is found, on
a lane of ``reb_ctl_overrun`` with its slot in ``abs_slot`` and the in-flight entries that
still needed the symbol, of either reader, in ``victims``:

- A write beat for position p whose slot differs from the entry's slot, while either need
  mask of the entry is not zero. The write goes ahead. The victims are the entries of the two
  need masks of the entry's old slot, reported in the cycle after the beat, and the masks are
  cleared. Because the entry then carries the new slot, this happens once per victim symbol,
  at the first beat of the new slot.
- A done record of symbol l of a slot later than a pending claim that still waits for symbol
  l. The claimed symbol was never written, and the claim's symbol is dropped. The victims are
  the entries of the claim's two masks of symbol l, reported in the cycle after the done record
  with the claim's slot.

A descriptor that had released the symbol before it was overwritten is not a victim, even when
other descriptors of its slot are. Each source of victims has its own lane, so every victim of
a cycle is reported in the next cycle and nothing has to wait. One write beat arrives per
cycle, so it finds at most one victim position, and one done record arrives per cycle, which
can drop each of the ``N_CLAIM`` (2) pending claims once. The worst cycle therefore has three
reports:

.. list-table:: Overrun report lanes
   :header-rows: 1

   * - Lane
     - Victims
   * - 0 (``REB_OVERRUN_BEAT``)
     - The entries that needed a position that a write beat of another slot takes
   * - 1 + e
     - The entries of pending claim e, dropped by the done record of a later slot

Two lanes of one cycle can name the same entry, for example a written-over symbol and a
dropped claim of one descriptor. ``pxo_ctl`` marks every in-flight entry that a valid lane
names, and that carries the lane's slot, ``OVERRUN``, so a repeated entry has no further
effect. The checker of ``pxo_reb_own`` derives the victims of each cycle from the table, the
need masks and the pending claims, and asserts that every lane of the next cycle is valid
exactly when its victims were found, with their slot and entries. It finds the dropped claims
from the rules above and not from the unit's own terms: a done record is applied unless the
flush hold ignores it, a claim waits for symbol l while one of its reader masks for l is not
zero, and the done record's slot is later when its distance ahead of the claim's slot, modulo
20,480, is from 1 to 10,239. It also asserts that every release names an entry whose bit is set
in the need or the stale mask of its reader and position.

The readers of a victim go on reading, and see in ``reb_sym_table`` that the entry now carries
a later slot, so every such descriptor still produces its full LLR count. Its LLR values are
not defined.

No overwrite of a claimed symbol can pass unreported:

- A reader takes its need before it reads, because ``pxo_ctl`` claims at dispatch, and gives
  it back only after the last read of the symbol has returned its data.
- While any need of a position is held, the first beat of any other slot at that position
  reports the holders. A need that is still pending when a later slot's symbol l is done
  reports the claimants.
- A release clears only the bit of its own entry, and a victim's late release is absorbed by
  the stale mask, so no release lowers the need of the slot that took the position over.

Forcing an overrun
~~~~~~~~~~~~~~~~~~

Hold ``m_axis_llr_tready`` low from before the first LLR of slot s. When the LLRs of slot s do
not all fit in the 34 beats described below, ``pxo_eq`` stops in the symbol l that holds the
first RE beyond them and keeps the need of that symbol. Keep the sink low until slot s + 2 has
started to write symbol l. The first beat of slot s + 2 at that position reports the descriptor
that ``pxo_eq`` is reading and every later descriptor of slot s that claimed the symbol. Each
descriptor of slot s that still had an RE to read in symbol l or an earlier symbol then
completes with status ``OVERRUN`` and its full LLR count, and ``IRQ_STATUS.REB_OVERRUN`` is
set. The descriptors of slot s that were read to their end complete ``OK``.

While samples arrive no faster than one vector per three clocks, the first beat of a symbol is
written at most L + 30 clocks after the last sample of the symbol's window is accepted. L is
the FFT latency (293, 551, 1,069 and 2,095 clocks at FFT 512, 1,024, 2,048 and 4,096, see
:doc:`pxo_fft`), and the 30 clocks are the delays of the ingress, the framer and the input
register of this unit. That is less than a fifth of the shortest symbol, 3(N + 9N/128) clocks
(1,644 at FFT 512), so the write has begun once the symbol after l (symbol 0 of slot s + 3 when
l is 13) has arrived. A sink that resumes earlier can leave slot s ``OK`` or ``OVERRUN``,
because the outcome then depends on whether ``pxo_eq`` reads the rest of symbol l, and of each
later symbol, before slot s + 2 writes it. Whether a later descriptor of slot s whose REs all
lie after symbol l overruns, and whether the descriptors of slot s + 1 and later do, also
depends on when the sink resumes.

The output of ``pxo_eq`` holds 34 beats while the sink is stalled: one in the port register,
one in the skid register and the 32 that the issue stage reserves in the beat FIFO, of which the
packer can keep the last complete beat of a descriptor until it knows whether that beat ends
the descriptor. ``pxo_eq`` starts every descriptor of the in-flight table while earlier ones
wait for their last beat, so the count is shared by all descriptors of the hold. A descriptor
reads all its REs, and completes ``OK``, when the beats of the hold up to its last RE fit in
these 34. Counting from the start of the hold, with L_i the LLR count of each earlier
descriptor and L its own, that is when the sum of max(1, ceil(L_i / 16)) plus floor(L / 16) is
at most 34. A slot of a single descriptor with fewer than 560 LLRs therefore completes ``OK``
under any hold.

Two top-level tests measure the count. ``top_hold_beats`` counts the buffer reads of
``pxo_eq`` under a held sink over descriptors of 9, 9 and 69 beats of QPSK: 279 REs, which
are the two first descriptors and 16 whole beats of the third, 34 in all. ``top_hold_measure``
counts the leading LLRs of one descriptor of 69 beats that match the model after the sink
resumes: 558, which are 34 whole beats and 14 LLRs of the next.

Flush at the slot alignment
---------------------------

During a search the FFT writes every symbol with the provisional slot numbers. When the search
aligns the slot counter, those numbers carry no meaning for the new ones. An old number can
equal a new slot's number, and an old done record can count as later than a new claim, so a
claim could take old data as written or be dropped by an old done record. ``pxo_ctl`` pulses
``ctl_reb_flush`` one cycle after the alignment. No slot is in flight then, so there is no
pending claim, need or stale need.

In the cycle of the pulse the unit clears ``written`` in every entry and keeps the other
fields. It then ignores the writes of the old numbering with two holds, which start in that
cycle:

- Write beats are ignored up to, but not including, the first beat at a symbol-0 position
  (position 0 or 14).
- Done records are ignored up to, but not including, the first done record of symbol 0.

An ignored beat or done record changes no table entry, takes no need away, applies no pending
claim and drops none. Its data are still written to the banks, which no reader uses until the
new slot writes that position. The holds are separate because the done record of the last old
symbol can arrive after the first beats of the new symbol 0. The search's restart carries no
slot start and lies on symbol 2 or 8 (see the ``pxo_sss`` page), so the first symbol 0 after
the pulse is symbol 0 of the first aligned slot. Until its done record, no entry reads written
and no need is held, so the claims of the first two aligned slots wait and complete as their
symbols are written. Reset and ``ctl_dp_clear`` end both holds.

Reads
-----

A read request names a ring position and a subcarrier of the carrier. It needs the four
antenna banks of that position and half-band. The request is accepted (ready high) in a cycle
in which

- no FFT write beat goes to that position, and
- for ``pxo_eq``, ``pxo_dmrs`` does not request the same position.

Ready depends on the valid and position of the requests and on the registered write beat, never
on the subcarrier. The half-band compare of the 12-bit subcarrier is too slow for a ready that
answers its request in the same cycle, so it only selects the banks that an accepted read
enables. A refusal therefore covers both half-bands of the position, even when the write or the
other read uses only one of them.

The four REs appear on ``reb_<r>_rd_data`` with ``reb_<r>_rd_valid`` exactly two cycles after
the accept (``REB_RD_LAT``): the banks are read at the end of the accept cycle, and their
outputs are selected and registered in the next cycle. Ready may depend on the request in the
same cycle, so a reader must not make its valid depend on ready. A read of a subcarrier at or
above N_sc returns whatever the bank holds there.

A reader that reads the position being written is refused in every cycle with a beat of that
position, whichever bins the beat carries, so it waits until the symbol is written (8,192 beats
at FFT size 4,096, with gaps only between antennas). Readers never need to do that, because they
check ``reb_sym_table`` first. Only the readers of an overrun victim, which go on reading, meet
it.

When ``pxo_dmrs`` and ``pxo_eq`` work on the same symbol of a slot at once, ``pxo_eq`` waits
for the rest of the pass of ``pxo_dmrs`` over that symbol, up to about 3,300 cycles at 273 RBs
(see :doc:`pxo_dmrs`).

Checks
------

``pxo_reb_chk`` holds a collision check for each of the 224 banks (accepted reads against the
write), the read handshakes, the two-cycle latency, the ready rule of both ports and the rule
that a beat writes the banks of one antenna. ``pxo_reb_own_chk`` checks that every write of a
new slot over a needed symbol is reported, that every report names exactly the entries that
needed the symbol, that the report queue never overflows, that every release names an entry that
needs the position or whose need an overrun took, and that no pending claim waits for a symbol
that the table already holds written with the claim's slot. It also checks that a pending claim
is held exactly while one of its masks is not zero, that the two pending claims never name one
slot, and that a done record is applied exactly when the flush rules apply it. For the flush it
checks that the pulse meets no claim, pending claim, need or stale need, that no entry reads
written and no need is held while done records are ignored, that an ignored beat leaves the slot
number of its entry, and that the symbol 0 that ends the beat hold is followed by symbol 1 of
the same slot, which an old symbol 0 followed by the restart symbol would not be. The REB proof
(``make formal``, runs ``reb-prove`` and ``reb-cover``) proves the second of these from the
first, which it takes as an assumption.

