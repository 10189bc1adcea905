pxo_dmrs
========

``pxo_dmrs`` turns the PDSCH DMRS resource elements of each occasion into least-squares (LS)
values for ``pxo_chest``. For every occasion of a slot it waits until the occasion's symbols are
in the resource-element buffer (REB), reads them in subcarrier order with four antennas per
clock, removes the Gold sequence of TS 38.211 section 7.4.1.1 and, for double-symbol DMRS,
despreads the time-domain cover (TD-OCC) by the sum and the difference of the two symbols. It
never averages adjacent REs. The frequency-domain cover (FD-OCC) stays in the values, and
``pxo_chest`` separates the two ports of a CDM group with its per-port Wiener filter.

.. code-block:: text

    ctl_be_table --> slot walk --> occasion wait --> c_init --> Gold jump (32 cycles)
                                                                    |
    reb_sym_table ------------------------------------------+       v
                                                            |   read walk --> REB read port
                                                            v                     |
    REB data (2 cycles) --> align exponents --> remove Gold --> TD sum/diff --> FIFO (8)
                                                                                 |
                                                                        dmrs_chest beats

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_dmrs_occ``
     - Slot walk, occasion wait and exponents, port and CDM group decode, c_init, release
   * - ``pxo_dmrs_gold``
     - Gold sequence jump and steps for both symbols of an occasion
   * - ``pxo_dmrs_walk``
     - Read walk over the positions of each RB, read tags, FIFO credits
   * - ``pxo_dmrs_pipe``
     - Exponent alignment, Gold removal, TD sum and difference
   * - ``pxo_dmrs``
     - Wiring and the output FIFO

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
     - Per ring position written flag, slot number and exponent of the REB
   * - ``dmrs_reb_rd_valid``, ``dmrs_reb_rd_pos``, ``dmrs_reb_rd_sc``
     - out
     - 1, ``reb_pos_t``, 12
     - Read request for one subcarrier of the carrier in one symbol, given by its ring position,
       held until accepted
   * - ``reb_dmrs_rd_ready``
     - in
     - 1
     - Read accept
   * - ``reb_dmrs_rd_valid``, ``reb_dmrs_rd_data``
     - in
     - 1, ``re_vec_t``
     - Read data of four antennas, ``REB_RD_LAT`` (2) cycles after the accept
   * - ``dmrs_reb_release``, ``dmrs_reb_release_pos``, ``dmrs_reb_release_idx``
     - out
     - 1, ``reb_pos_t``, ``inflight_idx_t``
     - Pulse, the DMRS symbol at that ring position is no longer needed by the slot of that
       in-flight entry
   * - ``dmrs_chest_valid``, ``dmrs_chest_ready``, ``dmrs_chest_beat``
     - out, in, out
     - valid/ready, ``dmrs_chest_beat_t``
     - One LS value of four antennas for one DMRS RE, CDM group and TD component

Interface to pxo_chest
----------------------

A beat of ``dmrs_chest_beat_t`` carries one DMRS RE of one CDM group and one TD component for
the four antennas. The beats of an occasion are contiguous, in the order given under `Read
order`_, and ``dmrs_chest_valid`` stays high while a beat waits. The beat follows AXI4-Stream
rules: once valid, the beat is held until ``dmrs_chest_ready`` is high.

.. list-table:: Fields of ``dmrs_chest_beat_t``
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Width
     - Meaning
   * - ``idx``
     - 3
     - In-flight entry of the slot (``inflight_idx_t``)
   * - ``occ``
     - 2
     - Occasion number in the slot, 0 for the first
   * - ``first``, ``last``
     - 1 each
     - First and last beat of the occasion
   * - ``group``
     - 2
     - CDM group (lambda) of the RE, 0 to 2
   * - ``td``
     - 1
     - TD component, 0 for the sum (ports with w_t = (+1, +1)), 1 for the difference
   * - ``re``
     - 11
     - Index j of the RE among the group's DMRS REs in the allocation, from 0
   * - ``exponent``
     - 8
     - Exponent E of the LS values of the occasion, signed. An LS value v stands for
       v x 2^(E - 3)
   * - ``ls[a]``
     - 4 x 38
     - LS value of antenna a (``cplx_re_t``), 19-bit I in bits 18:0 and Q in bits 37:19

The beats of one occasion all carry the same ``idx``, ``occ`` and ``exponent``.

Slot walk
---------

The unit walks the in-flight ring with its own pointer, which starts at entry 0 and is cleared
by ``ctl_dp_clear``. It takes up the entry under the pointer when that entry is valid and not
marked done. It then processes the slot's occasions in time order, marks the entry done and
steps the pointer. An entry's done mark is cleared in every cycle in which the entry is not
valid, so a re-allocated entry is seen as new.

The occasions are the symbols of ``pxo_occ_starts`` of the descriptor. For occasion number o
starting at symbol l, the unit waits until symbol l (and l + 1 for double-symbol DMRS) is
ready. A symbol s is ready when its ``reb_sym_table`` entry ``pxo_reb_pos(abs_slot, s)`` is written and carries either the
slot's ``abs_slot`` or a later slot under the half-range rule (the symbol was overwritten and
the slot will complete with status OVERRUN). An entry that is not written is never ready, so
the zero slot number of an entry after reset cannot pass for a later slot. An overwritten symbol is read like
any other, so the slot still produces all its beats. The exponent e_s of each symbol is taken
from the table when the wait ends.

After the last read of an occasion has returned its data, the unit pulses ``dmrs_reb_release``
for the position of symbol l, and for double-symbol DMRS for symbol l + 1 in the next cycle,
with the slot's in-flight index on ``dmrs_reb_release_idx``. It then moves to the next
occasion.

Ports and CDM groups
--------------------

Layer v (v below ``layers``) uses antenna port 1000 + ``port[v]``. The tables of TS 38.211
section 7.4.1.1.2 give its CDM group, FD cover and TD cover as follows.

.. list-table:: Port fields from p = ``port[v]``
   :header-rows: 1

   * - DMRS type
     - CDM group g
     - FD cover bit f (w_f(1) = -1)
     - TD cover bit t (w_t(1) = -1)
   * - 1 (p from 0 to 7)
     - bit 1 of p
     - bit 0 of p
     - bit 2 of p
   * - 2 (p from 0 to 11)
     - (p mod 6) / 2, rounded down
     - bit 0 of p
     - 1 when p >= 6

The used pairs (g, t) of the layers are the unit's combos. Only REs of CDM groups that a layer
uses are read, and for each RE only the TD components that a layer uses are sent.

Read order
----------

The allocation's RBs are walked from r = 0 to ``rb_count`` - 1. In RB r the positions p = 0 to
11 are visited in ascending order, and a position is read when its CDM group is used. The
position's group is p mod 2 for type 1 and (p mod 6) / 2 for type 2. The carrier subcarrier is
12 (``rb_start`` + r) + p. For double-symbol DMRS each position is read in symbol l and then in
symbol l + 1.

The RE index within its group is

- type 1: j = 6 r + 2 floor(p / 4) + floor(p / 2) mod 2,
- type 2: j = 4 r + 2 [p >= 6] + (p mod 2),

and the RE's offset k' (its position in its FD-OCC pair) is j mod 2.

A position yields one beat for single-symbol DMRS. For double-symbol DMRS it yields the sum beat
when (g, 0) is used and then the difference beat when (g, 1) is used.

Gold sequence
-------------

The pseudo-random sequence is c(n) of TS 38.211 section 5.2.1 with N_C = 1600, and

   c_init = (2^17 (14 n_s + l + 1)(2 N_ID + 1) + 2 N_ID + n_SCID) mod 2^31

where l is the symbol, n_s = ``abs_slot`` mod 20, N_ID = ``n_id`` and n_SCID = ``n_scid``
of the descriptor. The same sequence serves every CDM group (no CDM-group term in c_init). The
first term is formed as ((14 n_s + l + 1)(2 N_ID + 1) mod 2^14) x 2^17.

The RE with index j uses the QPSK symbol of index m = j + M0 of TS 38.211 section 7.4.1.1.1,
with M0 = 6 (``rb_start`` + ``ref_rb``) for type 1 and 4 (``rb_start`` + ``ref_rb``) for
type 2. So the element used on carrier RB r is counted from RB r + ``ref_rb`` of the reference
point (see the slot descriptor in :doc:`../interface`). The RE's bits are c0 = c(2m) and
c1 = c(2m + 1), and the unit works with

   rho = (1 - 2 c0) + j (1 - 2 c1),

which is sqrt(2) times the DMRS symbol r(m).

The generator jumps to bit n0 = 1600 + 2 M0 (below 2^16 for every valid descriptor) and then
steps 12 bits per RB for type 1 and 8 for type 2. The jump applies A^(2^i) for every set bit i
of n0, one bit per cycle, where A is the one-step matrix over GF(2) of each 31-bit shift
register (x1 with taps 0 and 3, x2 with taps 0 to 3). The matrices are computed when the design
is elaborated. x1 starts from 1 and x2 from c_init. For double-symbol DMRS the second symbol's
x2 is jumped after the first, so the jump takes 32 cycles.

Arithmetic
----------

``rnd`` and ``sat`` are those of :doc:`../architecture`. Complex values are (re, im) pairs of
integers, and every operation below acts on the I and Q parts of each antenna separately. With
a = 1 - 2 c0 and b = 1 - 2 c1 the Gold removal of an REB value y is exact:

   z = y conj(rho), so z.re = a y.re + b y.im and z.im = a y.im - b y.re (20 bits).

Here y is the 19-bit REB value with its three fraction bits (see :doc:`pxo_reb`), and every
value below keeps them.

Single-symbol DMRS
   ``ls`` = sat(z, 19) and E = e_l.

Double-symbol DMRS
   With e_max = max(e_l, e_l+1), each symbol's values are first aligned,
   y' = rnd(y, min(e_max - e_s, 20)) (unchanged for the symbol with e_max), and z1 and z2 are
   formed from y' of symbols l and l + 1 with their own Gold bits. Then the sum beat has
   ``ls`` = sat(rnd(z1 + z2, 1), 19) and the difference beat sat(rnd(z1 - z2, 1), 19), both
   with E = e_max + 1.

The values keep the REB's resolution, because the FFT holds the REB's RMS near -42 dBFS (see
:doc:`pxo_fft`). sat acts only when an REB value's I and Q magnitudes add up to more than
262,143 (single symbol) or the two symbols' sum does (double symbol), which needs REB values
above half of full scale. rnd with a shift of 20 or more turns every 19-bit value into 0, so the
limit of 20 changes nothing. Exponents are 8-bit two's complement, which the REB exponents leave
far from the limits.

For a single port of CDM group g with channel H, DMRS amplitude beta (TS 38.214 Table 4.1-1)
and FD cover w_f, the value ``ls`` x 2^(E - 3) is sqrt(2) beta w_f(k') H for single-symbol DMRS. For
double-symbol DMRS it is 2 sqrt(2) beta w_f(k') H in the sum beat for a port with w_t = (+1, +1)
and in the difference beat for a port with w_t = (+1, -1). The other port of the group adds its
own term with its own cover, and noise adds to both. ``pxo_chest`` removes the factors.

Flow control and timing
-----------------------

A read request is raised only when the output FIFO has room for every beat that the request and
the requests before it will produce, so the REB data, which arrives exactly two cycles after the
accept, never waits. ``dmrs_reb_rd_valid`` never depends on ``reb_dmrs_rd_ready``. The FIFO
holds eight beats. With the REB and ``pxo_chest`` ready, a single-symbol occasion is read at one
position per cycle (about 3,300 cycles at 273 RBs with both type 1 groups used), and a
double-symbol occasion at one position per two cycles.

.. list-table:: Pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Issue
     - Read request, tag with j, group, Gold bits and the beats to send
   * - REB (2 cycles)
     - Read in the REB
   * - S1
     - Register the data
   * - S2
     - Exponent alignment (double-symbol DMRS)
   * - S3
     - Gold removal
   * - Emit
     - Rounding, TD sum and difference, push into the FIFO (the difference beat one cycle
       after the sum beat)

Per occasion the setup takes about 40 cycles: the c_init product, the 32-cycle jump and the
first reads. The symbols are released about 6 cycles after the last read is accepted.

Reset and clear
---------------

``rst_n`` and ``ctl_dp_clear`` return the walk pointer, the done marks, the state machine, the
read counters and the FIFO to empty. The Gold state and the data path registers are not reset
and are loaded before use.

Checks
------

The bound checker ``pxo_dmrs_chk`` asserts that a read request and a beat are held until
accepted, that reads stay inside the carrier, that every returned RE belongs to an accepted
read, that the FIFO never overflows and its contents never exceed the reserved beats, that the
held difference beat never meets a new beat, and that a symbol is released only after its
reads are complete.
