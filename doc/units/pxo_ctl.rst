pxo_ctl
=======

``pxo_ctl`` is the control unit. It serves the APB4 registers, checks and queues slot
descriptors, dispatches them into the in-flight table that the back end reads, keeps the
absolute slot counter, builds one completion record per descriptor in push order, writes the
records to memory over its AXI4 master, raises the interrupt and runs the soft reset. This page
adds to :doc:`../interface` every cycle and ordering rule that the interface leaves to the
design, so that you can predict each register value and each record from the port activity.

Cycle numbers below count rising edges. An event "in cycle n" is sampled at the edge that ends
cycle n, and a register it updates shows the new value from cycle n + 1.

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_ctl_regs``
     - APB4 decode, access rules, unit register windows, configuration registers, descriptor
       staging words, slip request, read multiplexer
   * - ``pxo_ctl_status``
     - Interrupt status and enable, slot counter and ring-half state, completion ring pointers,
       drop, error and retirement counters, latest channel measurements. It is placed inside
       ``pxo_ctl_regs``.
   * - ``pxo_ctl_desc_chk``
     - Registered checks of the staged descriptor and the symbol masks derived from it
   * - ``pxo_ctl_queue``
     - The 16-entry descriptor queue and the dispatch decision on its head
   * - ``pxo_ctl_inflight``
     - The eight-entry in-flight table, its error flags and clamp counters, the REB claim
   * - ``pxo_ctl_retire``
     - The retire-order FIFO, record assembly and the 16-entry completion FIFO
   * - ``pxo_ctl_axi``
     - The AXI4 write master for completion records
   * - ``pxo_ctl_sr``
     - The soft reset sequencer

The internal entry types are in ``pxo_ctl_pkg``. The descriptor queue and the completion FIFO
are common FIFOs (``pxo_fifo``) that keep their entries in register-file macros behind
``pxo_rf_1r1w``. The retire-order FIFO and the in-flight table are held in flops. The drop,
error and retirement counters and the clamp count of each in-flight entry are common saturating
counters (``pxo_sat_count``).

.. list-table:: FIFO storage
   :header-rows: 1

   * - FIFO
     - Entry
     - Storage
   * - Descriptor queue
     - 389 bits: the 345 defined bits of the descriptor, the sequence number and the two
       derived masks
     - Nine 32 x 46 register files, 16 words used
   * - Completion FIFO
     - 254 bits: the record fields that are not constant
     - Six 32 x 46 register files, 16 words used
   * - Retire-order FIFO
     - 43 bits
     - Flops

Each macro FIFO shows its oldest entries from a three-entry flop buffer, which fetches ahead
from the macros, and a push that finds nothing older in the macros is written straight into
that buffer. The macros therefore change no cycle of the unit: an entry is at the FIFO output
in the cycle after its push, and one entry can leave in every cycle, as with flops. The FIFO
checker asserts this in every simulation.

The queue and the in-flight table hold descriptors by value, and their reserved bits are zero.
The dispatch decision on the queue head is one stage. The head, read from the buffer, feeds
comparators against the slot in progress and the two half-range bounds (the slot in progress
plus 10,240, and minus 10,240 when that is not negative), and 14 slot comparisons against
``reb_sym_table`` run beside them. Their result drives the enables of the table, the retire
FIFO and the pointers. The
descriptor checks are registered in their own stage, and every AXI4 output comes from a flop.

Ports
-----

.. list-table:: Ports of ``pxo_ctl``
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
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 request (``pprot`` is ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write master, with the widths and fixed values of :doc:`../interface`
   * - ``irq``
     - out
     - 1
     - Level interrupt
   * - ``ctl_dp_enable`` to ``ctl_eq_stats_ready``
     - out
     - 
     - The signals from ``pxo_ctl`` in :doc:`../architecture`
   * - ``fram_ctl_slot_start`` to ``eq_ctl_abort_done``
     - in
     - 
     - The signals to ``pxo_ctl`` in :doc:`../architecture`
   * - ``chest_ctl_meas_valid``, ``chest_ctl_meas``
     - in
     - 1, ``chest_meas_t``
     - Channel measurements of one occasion, from :doc:`pxo_chest`
   * - ``trk_ctl_stats``, ``trk_ctl_drift``
     - in
     - ``trk_stats_t``, 16
     - Tracking figures, copied into an in-flight entry at its dispatch, and the loop's drift,
       which replaces ``DRIFT`` in ``ctl_be_cfg`` while ``trk_ctl_dll_on`` is high
   * - ``trk_ctl_fll_on``, ``trk_ctl_dll_on``
     - in
     - 1 each
     - A write to ``NCO_FREQ`` gets ``pslverr`` while ``trk_ctl_fll_on`` is high, and a write to
       ``SLIP`` while ``trk_ctl_dll_on`` is high (see :doc:`pxo_trk`)
   * - ``ctl_win_req``, ``win_ctl_rsp``
     - out, in
     - ``win_req_t``, ``win_rsp_t`` per window
     - Unit register windows (see :doc:`../architecture`)
   * - ``ctl_srch_idle``
     - out
     - 1
     - No descriptor queued or in flight and no soft reset running, to :doc:`pxo_sss`
   * - ``srch_ctl_busy``, ``srch_ctl_done``, ``srch_ctl_slot_valid``, ``srch_ctl_slot``
     - in
     - 1, 1, 1, ``abs_slot_t``
     - Search running, end of a search and slot counter load, from :doc:`pxo_sss`

There are no other ports.

Registers
---------

APB4 access
~~~~~~~~~~~

``pready`` follows the synchronized ``rst_n``. It is low in reset and high from the first cycle
out of reset, so every access phase completes in one cycle. The request to a unit register
window is registered in the setup phase, so the window block answers from flops. An access
phase to a window that began in reset had no setup cycle out of reset, so ``pready`` stays low
for one more cycle while the request is captured. ``prdata`` and ``pslverr`` are
combinational in the access cycle, from the register values of that cycle and from copies of
``paddr``, ``pwdata`` and ``pstrb`` taken in the cycle before, which APB4 holds unchanged from
the setup phase. A read therefore returns the register values of the access cycle, and a write
takes effect from the next cycle. ``prdata`` is zero outside an access phase and for
writes. A read of ``DESC_PUSH`` returns zero without an error.

The staging words ``DESC_DATA0`` to ``15`` hold only the defined fields of ``slot_desc_t``. The
reserved bits read as zero, and ``DESC_DATA15`` reads as zero.

Control and status
~~~~~~~~~~~~~~~~~~

A ``CTRL`` write with ``SOFT_RESET`` set starts a soft reset and leaves ``ENABLE`` unchanged. A
write with ``SOFT_RESET`` clear sets ``ENABLE`` to bit 0. While a soft reset runs, ``CTRL``
writes are ignored (they are still accepted without ``pslverr``). A write that raises
``ENABLE`` from 0 to 1 clears ``DROP_COUNT0`` to ``3``. A drop pulse in the cycle of that write
is not counted.

Outside a soft reset, a ``CTRL`` write with ``ENABLE`` set and ``SOFT_RESET`` clear is refused
with ``pslverr`` unless ``CARRIER.N_RB`` is 1 to 273 and 12 ``N_RB`` is at most the FFT size,
because the buffer's bin mapping holds no wider carrier. A ``SRCH_CTRL`` write (window address
0x180) with ``START`` set is refused by this unit with ``pslverr``, and never reaches the
search, unless ``SSB_CENTER.SC`` is at least 120 and ``SC`` + 120 + ``HALF`` is at most
12 ``N_RB``, so that every SSB subcarrier lies inside the carrier.

``STATUS.SLOT_VALID`` is set in the cycle after ``fram_ctl_slot_start`` while ``ENABLE`` is
high, and it is clear while ``ENABLE`` is low, after a soft reset and from the cycle after the
search's slot alignment until the next slot start. The queue head is examined only while it
is set.

The locked registers (``CARRIER``, ``F0_PHASE``, ``SSB_CENTER``, ``TIMING``, ``RING_BASE``,
``RING_SIZE`` and the window registers marked locked) are locked in a cycle in which
``ENABLE`` is set, a soft reset runs, the queue count is not zero, the in-flight count is not
zero, or ``fram_ctl_busy`` or ``fft_ctl_busy`` is high, which ``STATUS.FE_BUSY`` shows. The
window units receive the same lock as ``locked`` in their request. Clearing ``ENABLE`` does
nothing to the queue, the in-flight table, the retire FIFO, the completion FIFO
or the AXI4 master, so slots in flight complete and their records are written as the
interface page describes under disabling the datapath.

``ctl_fram_cfg.backoff`` is the effective back-off B (see Symbol timing in :doc:`../interface`),
decoded from ``TIMING.BACKOFF`` and ``CARRIER.FFT_SIZE`` without a register of its own, so it
changes at the edge that writes either register, like every other field of ``ctl_carrier_cfg``
and ``ctl_fram_cfg``. ``pxo_fram``, ``pxo_sss``, ``pxo_chest`` and
``pxo_trk`` all take B from it, and none of them clamps the value again. A read of ``TIMING``
returns ``BACKOFF`` as it was written.

``DROP_COUNTn``, ``LATE_CNT``, ``OVERRUN_CNT`` and ``AXI_ERR_CNT`` are 32-bit counters that
stop at 2^32 - 1. A hardware reset clears them. A soft reset does not.

Slot counter
~~~~~~~~~~~~

Two 15-bit registers hold the slot numbers. ``next_slot`` is the number the next slot will
take, and ``ctl_fram_abs_slot`` is the slot in progress, which ``ABS_SLOT`` reads.

- A write to ``ABS_SLOT`` sets ``next_slot``. It is refused with ``pslverr`` while the
  in-flight count of the access cycle is not zero.
- The search loads ``next_slot`` through ``srch_ctl_slot_valid`` and ``srch_ctl_slot``. A
  ``SRCH_FRAME`` write (window address 0x1A4) is refused by this unit with ``pslverr`` under
  the same condition, so the search never sees it.
- When ``fram_ctl_slot_start`` is high in cycle n, ``ctl_fram_abs_slot`` takes ``next_slot``
  and ``next_slot`` takes its successor modulo 20,480, both from cycle n + 1. If ``ABS_SLOT``
  is written in cycle n, the slot still takes the old ``next_slot`` and ``next_slot`` takes the
  written value.
- Neither register is changed by a soft reset or by ``ENABLE``. After a soft reset, write
  ``ABS_SLOT`` before you enable the datapath again.

A write of a value above 20,479 is refused with ``pslverr`` and changes neither register, so
both always hold a slot number from 0 to 20,479.

Ring halves
~~~~~~~~~~~

Four flags implement the renumbering rule of the interface: ``ring_used``, ``renumber`` and a
clean flag per slot parity, ``clean[0]`` and ``clean[1]``. Hardware reset, the clear cycles of
a soft reset and the search's slot alignment (``srch_ctl_slot_valid`` together with
``srch_ctl_done``) set both clean flags and clear ``ring_used`` and ``renumber``. The alignment
takes precedence over the rules below in its cycle, and no slot starts in that cycle.

- ``ring_used`` is set by every ``fram_ctl_slot_start``.
- Any other load of ``next_slot`` (an accepted ``ABS_SLOT`` write or a ``SRCH_FRAME`` load on
  ``srch_ctl_slot_valid``) in cycle n sets ``renumber`` from cycle n + 1 when ``ring_used`` is
  set in cycle n or a slot starts in cycle n.
- A slot start in cycle n with ``renumber`` set clears ``renumber`` from cycle n + 1. It also
  clears both clean flags, unless both are set and (``next_slot`` - c) mod 20,480 is 1 to
  8,191 in cycle n, with c the slot in progress in cycle n. A load in the same cycle as the start sets ``renumber`` again, because the
  written value is for the slot after.
- A slot start in cycle n with ``renumber`` clear and ``STATUS.SLOT_VALID`` set in cycle n sets
  ``clean[c mod 2]`` from cycle n + 1, with c the slot in progress in cycle n.

The dispatch decision reads ``clean[h mod 2]`` for the head's slot h in its cycle.

When the search's slot alignment loads ``next_slot`` in cycle n, ``ctl_reb_flush`` is high in
cycle n + 1, and ``pxo_reb`` empties its bookkeeping (see :doc:`pxo_reb`). The search runs up
to that cycle, so no descriptor is queued or in flight and the buffer holds no claim.
``STATUS.SLOT_VALID`` is clear from cycle n + 1, so a descriptor pushed from then on is not
compared with the provisional number of the slot in progress. It is examined when the first
aligned slot starts and, if it is for that slot, dispatched.

Channel measurements
~~~~~~~~~~~~~~~~~~~~

When ``chest_ctl_meas_valid`` is high in cycle n, the ``MEAS_*`` registers take the fields of
``chest_ctl_meas`` from cycle n + 1. ``MEAS_INFO`` holds the slot number of in-flight entry
``chest_ctl_meas.idx`` as it stands in cycle n, and ``MEAS_CORR_RE`` and ``MEAS_CORR_IM``
hold bits 35:4 of the correlations. A hardware reset clears them, and a soft reset keeps them.

Slip
~~~~

A ``SLIP`` write of one bit sets that pending bit, which drives ``ctl_fram_slip_advance`` or
``ctl_fram_slip_retard`` from the next cycle. ``fram_ctl_slip_done`` in cycle n clears it from
cycle n + 1. A write of zero has no effect. A soft reset clears a pending slip in its clear
cycles.

A ``SLIP`` write while a search runs (``srch_ctl_busy`` of ``pxo_sss`` high) gets ``pslverr`` and
sets nothing, because the search owns the grid. A slip pending from before the search is
applied as usual.

Interrupts
~~~~~~~~~~

Each ``IRQ_STATUS`` bit is set in the cycle after its event and cleared by writing 1 to it. An
event in the cycle of the clearing write keeps the bit set. ``irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE`` taken from the registers, so it rises one cycle after the event.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Event
   * - ``COMPLETION``
     - AXI write response accepted (the cycle ``RING_WPTR`` advances)
   * - ``INPUT_OVERFLOW``
     - Any bit of ``ingress_ctl_drop``
   * - ``REB_OVERRUN``
     - Any valid lane of ``reb_ctl_overrun``
   * - ``AXI_ERROR``
     - Write response other than OKAY
   * - ``LATE``
     - A descriptor retired LATE by the dispatch decision
   * - ``SEARCH_DONE``
     - ``srch_ctl_done``, the end of a search as ``FOUND`` or ``NOT_FOUND``
   * - ``SOFT_RESET_DONE``
     - End of a soft reset
   * - ``ALIGN_LOST``
     - ``ingress_ctl_align_lost``

Descriptor checks
-----------------

``pxo_ctl_desc_chk`` evaluates every rule of the interface's descriptor checks on the staging
words and ``CARRIER.N_RB``, and registers the result together with two derived masks, the PDSCH
symbol mask (bits ``sym_start`` to ``sym_start + sym_count - 1``) and the lowest set bit of
``dmrs_sym_mask``. The registered result is one cycle behind the staging words. Because an APB
write takes effect at the end of its access cycle and the next access phase is at least two
cycles later, a push always sees the checks of the words as written.

The rules are evaluated as follows, with v below ``layers`` for the port rules.

.. list-table:: Check details
   :header-rows: 1

   * - Rule
     - Evaluation
   * - Occasions
     - ``pxo_occ_starts`` gives the occasion starts. Without ``dmrs_double`` at most four bits
       of ``dmrs_sym_mask`` may be set. With it, each start s needs bit s + 1 set and s below
       13, and at most two starts may exist
   * - CDM group of a port
     - Type 1: (p mod 4) / 2. Type 2: (p mod 6) / 2
   * - Time-domain cover
     - Type 1: p of 4 and up. Type 2: p of 6 and up
   * - Inside the PDSCH symbols
     - ``dmrs_sym_mask`` has no bit outside the PDSCH symbol mask
   * - ``ref_rb + rb_start``
     - 13-bit signed plus 9-bit unsigned, must not be negative
   * - ``abs_slot``
     - 15-bit unsigned, at most 20,479
   * - ``prg_size``
     - 0, 1 or 2, so the reserved encoding 3 is refused

Fields outside these rules, such as ``qam``, the SSB fields and the rate-matching patterns, are
not checked, because every encoding of them has a meaning on the interface page.

Queue and dispatch
------------------

A push in cycle n writes the staged descriptor, its push sequence number and the two derived
masks into the queue tail, and the queue count and ``QUEUE_STATUS`` show it from cycle n + 1.
The sequence number starts at 0 after a hardware reset, increments by one on every accepted
push and wraps at 2^16. A soft reset does not change it.

Dispatch examines the queue head in every cycle in which the queue is not empty,
``STATUS.SLOT_VALID`` is set, no soft reset runs and the retire FIFO (below) is not full. With
the head's slot h and the slot in progress c, the decision in cycle n is:

.. list-table:: Dispatch decision
   :header-rows: 1

   * - Head
     - Outcome in cycle n
   * - h later than c
     - Waits. Nothing changes
   * - h earlier than c
     - Retired LATE
   * - h equal to c, and ``clean[c mod 2]`` clear
     - Retired LATE (stale ring half)
   * - h equal to c, and entry ``pxo_reb_pos(c, f)`` of ``reb_sym_table`` is written with slot
       c, where f is the head's first DMRS symbol
     - Retired LATE (past the cut-off)
   * - h equal to c, before the cut-off, eight entries valid in cycle n
     - Retired LATE (no free entry)
   * - h equal to c, before the cut-off, an entry free in cycle n
     - Dispatched

The table occupancy is taken in cycle n. An entry freed in cycle n does not count as free,
just as a push to a full queue is refused in the cycle an entry leaves. A dispatched or retired
head leaves the queue in cycle n, so the next descriptor is examined in cycle n + 1. When a
slot starts with ``fram_ctl_slot_start`` in cycle t, its first descriptor is examined in cycle
t + 1, and if it is dispatched its in-flight entry and its REB claim appear in cycle t + 2.

A dispatch in cycle n writes the head into entry ``alloc`` of the in-flight table, with
``overrun`` and ``input_error`` clear, ``drift`` = ``ctl_be_cfg.drift`` of cycle n and its clamp
count zero. The tracking figures ``trk_ctl_stats`` of cycle n are kept with the entry for its
record. The entry is valid from cycle
n + 1, and ``ctl_reb_claim_valid`` is high for exactly cycle n + 1 with the slot number, the
entry ``alloc`` as ``idx``, the PDSCH symbol mask as ``eq_mask`` and ``dmrs_sym_mask`` as
``dmrs_mask``. ``alloc`` starts at 0
after a reset or a soft reset and steps by one modulo 8 on every dispatch. A LATE retirement in
cycle n raises ``IRQ_STATUS.LATE`` and increments ``LATE_CNT`` in cycle n + 1.

In-flight table
---------------

The entry named by ``eq_ctl_stats.idx`` is freed when its statistics are accepted. Because
entries are allocated in ring order and the back end finishes slots in dispatch order, that is
always the oldest valid entry, and the checker asserts it. The table is ``ctl_be_table``, the
registers themselves.

While an entry is valid, its flags and its clamp count are updated as follows.

- ``overrun`` is set when any valid lane of ``reb_ctl_overrun`` names the entry in its
  ``victims`` mask and carries the entry's slot in its ``abs_slot``. The slot compare keeps a
  report from marking an entry that was freed and dispatched again. Other entries of the same
  slot keep their flag.
- ``input_error`` is set when any bit of ``ingress_ctl_drop`` is high, for every valid entry.
- The clamp count of entry ``mmse_ctl_clamp_idx`` increments on ``mmse_ctl_clamp`` and stops at
  65,535.

An event in cycle n affects the entries that are valid in cycle n. An entry dispatched in
cycle n is valid from cycle n + 1 and so does not see it. An event in the cycle the entry's
statistics are accepted is included in its record.

Completion records
------------------

Retire order
~~~~~~~~~~~~

The queue is left in push order, one descriptor per cycle, whether it is dispatched or retired
LATE. Every descriptor that leaves the queue writes one entry into the retire-order FIFO, which
has 16 entries. An entry holds the LATE flag, the sequence number, and the tag,
slot and layer count of the descriptor. The FIFO head decides the next record.

- If the head is LATE, its record is written into the completion FIFO in the first cycle in
  which that FIFO is not full. The record has status LATE and zero counts.
- If the head is a dispatched slot, the record waits for that slot's statistics.

So a LATE record always waits behind every slot dispatched before it. While the retire FIFO
holds 16 entries the queue head is not examined. This happens only when at least 12 LATE
descriptors wait behind slots in flight, and a head for the slot in progress can then reach
its cut-off and be retired LATE as well.

Statistics handshake
~~~~~~~~~~~~~~~~~~~~

``ctl_eq_stats_ready`` is high when the retire head is a dispatched slot and the completion
FIFO is not full, and always while a soft reset runs. It depends only on registers. When
``eq_ctl_stats_valid`` and ``ctl_eq_stats_ready`` are both high in cycle n, and no soft reset
runs, the record is written into the completion FIFO, the entry named by ``idx`` is freed and the
retire head is removed, all visible from cycle n + 1. ``OVERRUN_CNT`` counts the record in
cycle n + 1 if its status is OVERRUN, and shows the new count from cycle n + 2.

Statistics that arrive while a soft reset runs are accepted and discarded, and the table is
left to the clear. Statistics with ``aborted`` set are expected only during a soft reset (the
checker asserts it). If they arrive at another time they free their entry and remove the
retire head without writing a record.

Record fields
~~~~~~~~~~~~~

.. list-table:: Record assembly
   :header-rows: 1

   * - Field
     - Dispatched slot
     - LATE
   * - ``tag``, ``layers``, ``abs_slot``
     - From the descriptor
     - From the descriptor
   * - ``status``
     - OVERRUN if ``overrun``, else INPUT_ERROR if ``input_error``, else OK
     - LATE
   * - ``llr_count``, ``re_count``, ``fft_sat_count``, ``sinr_sum``
     - From ``eq_ctl_stats``
     - 0
   * - ``clamp_count``
     - The entry's clamp count
     - 0
   * - ``residual_cfo``, ``timing_error``
     - ``trk_ctl_stats`` in the cycle of the dispatch
     - 0
   * - ``seq``
     - Push sequence number
     - Push sequence number

Reserved words and bits are zero.

AXI4 write master
-----------------

The completion FIFO holds 16 records, and ``STATUS.COMP_FIFO_COUNT`` counts every record in
it, including the one being written. The master is idle, issuing or waiting for the response.

1. In an idle cycle n, if the FIFO is not empty, the ring is not full ((``RING_WPTR`` + 1) mod
   ``RING_SIZE`` differs from ``RING_RPTR``), ``RING_SIZE`` is at least 2 and no soft reset
   runs, the master issues the head record. From cycle n + 1 ``m_axi_awvalid`` and ``m_axi_wvalid`` are high together,
   with ``m_axi_awaddr`` equal to ``RING_BASE + 64 x RING_WPTR`` as it was in cycle n.
2. The address and the four data beats are sent independently. Beat b carries record words 4b
   to 4b + 3, ``m_axi_wlast`` is high on beat 3, and ``m_axi_wstrb`` is all ones.
3. ``m_axi_bready`` is high from the cycle after both the address and the last beat have been
   accepted until the response is accepted.
4. When the response is accepted in cycle m, from cycle m + 1 ``RING_WPTR`` holds
   (``RING_WPTR`` + 1) mod ``RING_SIZE``, ``IRQ_STATUS.COMPLETION`` is set, the record leaves
   the FIFO and the master is idle. A response other than OKAY (``bresp`` not 0) also sets
   ``AXI_ERR_ADDR`` to the burst address, increments ``AXI_ERR_CNT`` and sets
   ``IRQ_STATUS.AXI_ERROR``.

So a new burst can start its address in cycle m + 2 at the earliest. ``m_axi_bid`` is not
checked.

A write to ``RING_BASE`` or ``RING_SIZE`` sets both pointers to zero. These registers are
locked while the datapath is enabled or slots are queued or in flight, but a record can still
be in flight once all of them are gone.
The response of such a burst then advances ``RING_WPTR`` from zero, and a write in the same
cycle as the response wins, leaving both pointers at zero.

Soft reset
----------

A ``CTRL`` write with ``SOFT_RESET`` set in cycle w, while no soft reset runs, starts the
sequence.

1. From cycle w + 1 ``STATUS.SR_BUSY`` and ``CTRL.SOFT_RESET`` read 1, pushes are refused,
   dispatch and the retire FIFO stop, no new burst is issued, and ``ctl_eq_abort`` is high.
2. ``ctl_eq_abort`` stays high up to and including the cycle of ``eq_ctl_abort_done``.
3. A burst issued in cycle w or earlier finishes, including its response, which advances
   ``RING_WPTR`` as usual.
4. Let x be the first cycle, from the cycle of ``eq_ctl_abort_done`` on, in which the master
   is idle. ``ctl_dp_clear`` is high in cycles x + 1 and x + 2. These two cycles empty the queue, the
   in-flight table with its flags and clamp counts, the retire FIFO and the completion FIFO,
   and clear the pending slip, ``STATUS.SLOT_VALID``, the REB claim and the allocation index.
   They also mark both ring halves clean (see `Ring halves`_).
5. From cycle x + 3 ``CTRL.ENABLE``, ``CTRL.SOFT_RESET`` and ``STATUS.SR_BUSY`` read 0, and
   ``IRQ_STATUS.SOFT_RESET_DONE`` is set.

Every other register keeps its value, including the staging words, the push sequence number,
the slot counter, the ring registers and the counters.

Synthesis
---------

``make synth-pxo_ctl`` synthesizes the unit alone at the slow corner and times its data pins
at 368.64 MHz with the port budgets of ``syn/constraint.sdc``. The figures are estimates
before placement.

.. list-table:: Synthesis of ``pxo_ctl`` (``make synth-pxo_ctl``)
   :header-rows: 1

   * - Cells
     - Flops
     - Macros
     - Area
     - Worst setup slack
   * - 40,873
     - 9,168
     - 16 register files of 32 x 46
     - 7,758 um2
     - 94.0 ps

The worst paths run from a window answer (``win_ctl_rsp``) through the read multiplexer to
``prdata``, within the 20% of the period that a path from an input to an output has. Every path
between flops has more slack.

Checker
-------

``pxo_ctl_chk`` is bound to ``pxo_ctl`` and asserts the following.

- An APB4 access phase completes at once out of reset (a window access whose access phase
  began in reset completes one cycle later), ``pslverr`` appears only in an access phase, and
  ``prdata`` is zero outside a read.
- A window request is selected only in the cycle in which its access completes, and in at most
  one window.
- ``m_axi_awvalid`` and ``m_axi_wvalid`` hold their payload until accepted, ``m_axi_wlast``
  marks the fourth beat, the address is 64-byte aligned, a new burst starts only after the
  previous response, ``m_axi_bready`` is high only after the address and every beat, and
  ``m_axi_bid`` is zero.
- ``irq`` equals the OR of ``IRQ_STATUS & IRQ_ENABLE``.
- The queue never holds more than 16 descriptors, a push is accepted only below 16, a dispatch
  takes only the slot in progress outside a soft reset, and at most one descriptor leaves per
  cycle.
- The in-flight count equals the number of valid entries, a dispatch writes a free entry, and
  a claim names the entry just written and its slot, with ``dmrs_mask`` inside ``eq_mask``.
- Every entry that a valid lane of ``reb_ctl_overrun`` names is valid and carries the lane's
  slot, and from one cycle to the next an entry's ``overrun`` flag is set exactly when a lane
  named it or it was already set.
- No dispatch takes a slot of a stale ring half, an accepted ``ABS_SLOT`` write finds the
  table empty, ``ctl_reb_flush`` follows exactly the search's slot alignment, which meets no
  slot start, no queued descriptor and an empty table and clears ``STATUS.SLOT_VALID``, and a locked register changes only while the queue and the table are empty,
  ``ENABLE`` is low and the framer and the FFT are not busy.
- Statistics arrive for the oldest valid entry in ring order, are held until accepted, and
  carry ``aborted`` only during a soft reset.
- Records enter the completion FIFO with consecutive sequence numbers, and neither FIFO
  overflows.
- Every record written carries the sequence number, the tag and the LATE decision of the next
  descriptor in push order, and the queue and the two FIFOs together hold exactly the
  descriptors pushed and not yet written.
- ``ctl_dp_clear`` lasts exactly two cycles and starts only with the master idle and the
  abort acknowledged, ``ctl_eq_abort`` holds until acknowledged, and no burst starts during a
  soft reset.
