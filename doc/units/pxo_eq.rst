pxo_eq
======

``pxo_eq`` turns the resource elements of each dispatched slot into LLRs. It walks the slot's
PDSCH resource elements in stream order, reads the four antennas of each one from the
resource-element buffer and the weight set of its subcarrier from the weight buffer, forms the
layer estimates z = W y, removes the phase ramp of the sampling drift, demaps every layer with a
max-log demapper and packs the LLRs onto the 128-bit AXI4-Stream. It also sums the statistics
that go into the completion record.

The arithmetic and the ordering rules below are bit exact, so you can build a bit-true model of
the unit from this page alone. The unit walks the REs of both time modes in the same way,
because the symbol groups are the same. In INTERP the weights of a group come from the
interpolated channel, and the drift rotation is still measured from the group's own occasion.

Design
------

.. code-block:: text

    ctl_be_table --> walk --> entry FIFO --> issue --+--> REB read port -----+
                   (slot,      (2)          (RE      +--> weight read port --+--> join
                    symbol,                  order,                            (token, y and W
                    RB mask)                 stamps,                            FIFOs of 4,
                                             credits,                           statistics)
                                             releases)                               |
                                                                             two items per RE
                                                                                     |
    m_axis_llr <-- out <-- pack <-- demap <-- rot <-- mac <--------------------------+
                  (FIFO   (gearbox, (u, D, G,  (drift   (W y,
                   of 32,  tlast)    LLR)       ramp)    exponent)
                   skid,
                   abort)

The walk takes one slot at a time from the in-flight ring, checks each PDSCH symbol in the
REB symbol table and turns every RB of the allocation into an entry with the mask of its data
subcarriers. RBs without data are dropped at one per cycle. The issue stage picks the data
subcarriers of each entry in ascending order, at most one every second cycle, and sends one
read to each buffer for every data RE. The join pairs the returned y and W in order and splits
each RE into two items, one with layers 0 and 1 and one with layers 2 and 3. From there on a
fixed-latency pipeline handles one item per cycle: eight complex multipliers form two layers
of W y, the exponent is applied, the drift rotation follows, and the demapper scales, demaps and
rounds the LLRs of two layers. The packer joins the LLRs into beats, and the output stage holds
them in a FIFO in front of the port.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_eq_walk``
     - Slot start, slot tables, symbol checks, RB masks
   * - ``pxo_eq_issue``
     - RE order, stamp checks, read requests, credits, symbol and group releases
   * - ``pxo_eq_join``
     - Read-data FIFOs, pairing of y and W, half-RE items
   * - ``pxo_eq_stats``
     - Slot statistics and their handshake
   * - ``pxo_eq_mac``
     - W y for two layers per cycle and the exponent
   * - ``pxo_eq_rot``
     - Drift phase and rotation
   * - ``pxo_eq_trig_rom``
     - Quarter-wave sine table, generated
   * - ``pxo_eq_demap``
     - Scaling to constellation units, distance terms, layer gains, LLRs
   * - ``pxo_eq_demap_rom``
     - Nearest-amplitude table of the demapper, generated
   * - ``pxo_eq_pack``
     - LLR gearbox, first and last beat
   * - ``pxo_eq_out``
     - Beat FIFO, skid register, port, abort beat

Both tables are written by ``rtl/eq/gen/gen_eq_roms.py``, which also checks the demapper
table against a brute-force max-log search. Run it again after any change of their formats.

Every FIFO of the unit is the common ``pxo_fifo``, cleared by ``ctl_dp_clear`` and kept in
flops, so an entry can leave in the cycle after its push.

Ports
-----

.. list-table:: Ports of ``pxo_eq``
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
     - FFT size and ``N_RB`` are used, and must not change while the datapath is enabled
   * - ``ctl_be_cfg``
     - in
     - ``be_cfg_t``
     - ``llr_scale`` is used, sampled when a slot starts
   * - ``ctl_be_table``
     - in
     - ``inflight_table_t``
     - The in-flight table
   * - ``ctl_eq_abort``, ``eq_ctl_abort_done``
     - in, out
     - 1, 1
     - Soft reset request and its acknowledge pulse
   * - ``eq_ctl_stats_valid``, ``ctl_eq_stats_ready``, ``eq_ctl_stats``
     - out, in, out
     - 1, 1, ``eq_slot_stats_t``
     - Slot statistics, valid/ready
   * - ``reb_sym_table``
     - in
     - ``reb_sym_table_t``
     - Per ring position state of the resource-element buffer
   * - ``eq_reb_rd_valid``, ``eq_reb_rd_pos``, ``eq_reb_rd_sc``, ``reb_eq_rd_ready``
     - out, out, out, in
     - 1, ``reb_pos_t``, 12, 1
     - REB read request, ring position of the symbol and carrier subcarrier
   * - ``reb_eq_rd_valid``, ``reb_eq_rd_data``
     - in
     - 1, ``re_vec_t``
     - REB read data, ``REB_RD_LAT`` (2) cycles after the accept
   * - ``eq_reb_release``, ``eq_reb_release_pos``, ``eq_reb_release_idx``
     - out
     - 1, ``reb_pos_t``, ``inflight_idx_t``
     - Pulse, the unit has finished with the symbol at that ring position for the slot of that
       in-flight entry
   * - ``mmse_eq_stamp``
     - in
     - ``wbuf_stamp_t [1:0]``
     - Stamps of the two weight-buffer halves
   * - ``eq_mmse_rd_valid``, ``eq_mmse_rd_half``, ``eq_mmse_rd_sc``, ``mmse_eq_rd_ready``
     - out, out, out, in
     - 1, 1, 12, 1
     - Weight read request, half and subcarrier offset in the allocation
   * - ``mmse_eq_rd_valid``, ``mmse_eq_rd_wset``
     - in
     - 1, ``wset_t``
     - Weight set, ``WBUF_RD_LAT`` (2) cycles after the accept
   * - ``eq_mmse_release``, ``eq_mmse_release_half``
     - out
     - 1, 1
     - Pulse, the unit has finished with that half
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready``
     - out, in
     - 1, 1
     - LLR stream handshake
   * - ``m_axis_llr_tdata``, ``m_axis_llr_tkeep``, ``m_axis_llr_tlast``, ``m_axis_llr_tuser``
     - out
     - 128, 16, 1, 16
     - LLR beat, see :doc:`../interface`

Both read requests follow valid/ready. A request stays on the port, unchanged, until it is
accepted, and the data are expected exactly at the stated latency.

Slot walk
---------

The unit keeps its own pointer into the in-flight ring. The pointer is 0 after reset and after
a clear, and steps by one, modulo 8, when a slot is done. A slot starts when the entry at the
pointer is valid, no soft reset runs, the previous slot has been walked to its end, and the
unit has not already started that entry, which is the case only while all eight entries wait
for their statistics to be accepted. A slot therefore never waits for the LLR beats or the
statistics of the slots before it. When the slot starts, the unit copies the entry's descriptor and ``drift`` (the drift in force when
``pxo_ctl`` dispatched the slot) and samples ``ctl_be_cfg.llr_scale``, which hold for the whole
slot. The descriptor fields ``time_mode``,
``port``, ``n_id``, ``n_scid``, ``prg_size`` and ``ref_rb`` are not used.

The PDSCH symbols l = ``sym_start`` to ``sym_start + sym_count - 1`` are visited in order.
Symbol l is used once ``reb_sym_table[pxo_reb_pos(abs_slot, l)]`` is written and carries the slot's ``abs_slot``. If
the written entry instead carries a later slot under the half-range rule, the symbol has been
overwritten by the front end. An entry that is not written is never used, so the zero slot
number of an entry after reset cannot pass for a later slot. The unit then reads it anyway, so the slot keeps
its LLR count and its stream, and ``pxo_ctl`` reports OVERRUN. When the symbol is accepted,
its ``exponent`` (e_y below) and its ``sat_count`` are sampled.

Within a symbol the allocated RBs r = ``rb_start`` to ``rb_start + rb_count - 1`` are visited
in ascending order, and within an RB its subcarriers i = 0 to 11. The resource element at
carrier subcarrier sc = 12 r + i is skipped when any of these holds:

- l is a DMRS symbol (bit l of ``dmrs_sym_mask``) and bit i of the DMRS mask is set. The mask is
  the OR of the CDM groups lambda below ``cdm_no_data``. For type 1, group 0 uses the even and
  group 1 the odd subcarriers of the RB (masks 0x555 and 0xAAA). For type 2, group lambda uses
  subcarriers 2 lambda, 2 lambda + 1, 2 lambda + 6 and 2 lambda + 7 (masks 0x0C3, 0x30C and
  0xC30). These follow TS 38.211 Tables 7.4.1.1.2-1 and 7.4.1.1.2-2. Every offset between the
  carrier, the common RBs and CORESET 0 is a whole number of RBs, so the pattern depends on i
  alone.
- Bit l of ``ssb_sym_mask`` is set and ``ssb_rb_start`` <= r < ``ssb_rb_start +
  ssb_rb_count``.
- Some rate-matching pattern p has ``enable`` set, bit l of its ``sym_mask`` set,
  ``rm[p].rb_start`` <= r < ``rm[p].rb_start + rm[p].rb_count``, r - ``rm[p].rb_start`` a
  multiple of ``rm[p].rb_period`` (a period of 0 counts as 1), and bit i of its ``sc_mask``
  set.

Every other resource element of the symbol is a data RE. Data REs are equalized in this order,
which is the order of the LLR stream.

Groups and weights
~~~~~~~~~~~~~~~~~~

Symbol l belongs to group g = ``pxo_hold_group(desc, l)``, and the slot has
G = ``pxo_used_groups(desc)`` groups, up to the group of its last PDSCH symbol. Groups from G
on get no channel sets from ``pxo_chest`` and are not counted. The unit counts groups from the
last reset or clear. The n-th group (n from 0) uses weight-buffer half n mod 2, so every group
below G of every slot flips the half.

For a data RE at allocation offset k = sc - 12 ``rb_start`` the unit reads the weight set at
offset k of its group's half, and only while that half's stamp has ``valid`` set, ``idx`` equal
to the slot's in-flight index, ``group`` equal to g and ``count`` greater than k. A half that
still shows a complete count from an older slot or group is never read, so stale weights are
never used.

Releases
~~~~~~~~

``eq_reb_release`` is pulsed once for every PDSCH symbol, in symbol order, with the symbol's
ring position and the slot's in-flight index. The pulse comes
after the symbol has passed its check and ``REB_RD_LAT`` cycles after the last REB read of the
symbol was accepted, so the read data have returned. A symbol without data REs is released
soon after its check.

``eq_mmse_release`` is pulsed once for every group of the slot, in group order, with the half of
the group. When the issue stage has passed the last PDSCH symbol of group g, or reaches the slot
end for a last group without PDSCH symbols, and every weight read of g has been accepted, it
queues the release and goes on. The head of the queue (four groups deep) is released once its
half's stamp shows the slot, group g and a count of 12 ``rb_count``, and the pulse follows
``WBUF_RD_LAT`` cycles later. So the unit waits for ``pxo_mmse`` to finish every group before
it frees the half. The slot end, with its last beat and its statistics, also waits until the
queue is empty, so the record of a slot follows every channel set and weight set of the slot,
even when a group holds no data RE (a slot of DMRS symbols only, for example).

Equalization
------------

All quantities are integers. ``rnd()`` and ``sat()`` are those of :doc:`../architecture`, and
every product and sum is exact until the step that rounds it. The steps below run for every
layer v below ``layers``.

Layer estimates
~~~~~~~~~~~~~~~

For a data RE with REB values y_a (a = 0 to 3, ``cplx_re_t``, 19 bits per part), symbol
exponent e_y and weight set ``w[v][a]`` (16 bits per part) with exponent ``w_exp``:

.. code-block:: text

    acc_v = sum over a of w[v][a] * y_a                 (complex, |Re|, |Im| < 2^36)
    E     = w_exp + e_y + 9
    z_v   = sat(floor(acc_v * 2^E + 1/2), 16)           (real and imaginary part each)

z_v is the layer estimate with 12 fraction bits, in units of the unit-energy constellation.
The exponent e_y keeps its meaning on the 16-bit scale, and y_a has ``RE_FRAC_W`` (3) more
fraction bits, so the offset is 12 - 3 = 9. For E below 0 this is ``rnd(acc_v, -E)``, and it
is 0 for E of -37 and below. For E of 0 and above it is the exact left shift, which saturates
whenever acc_v is not zero and E is 15 or more.

The products and sums of acc_v are exact, so every bit of y reaches the rounding of z_v, and
that rounding is the only place where fraction bits of y are dropped. One step of z_v is 2^-12
of the unit-energy amplitude, so the rounding of z_v and that of the drift rotation below each
add an error 80 dB below the symbol energy (77 dB together), far under the EVM target. z_v,
the rotation and the demapper therefore keep the formats they had with the 16-bit word.

Drift rotation
~~~~~~~~~~~~~~

A positive ``DRIFT`` d means that the FFT window drifts d x 2^-16 samples later in the signal,
relative to the nominal grid, over every 137N/128 samples, the length of a symbol with the
normal cyclic prefix. A symbol whose window lies tau samples later carries an extra phase of
2 pi k tau / N on subcarrier k relative to DC, and the unit removes the part that has built up
since the occasion that the symbol's weights come from.

The distance is taken between window starts in samples. Window l of a slot starts
(137 l + 11) N/128 - B samples after the slot's first sample (see :doc:`pxo_fram`), because the
long cyclic prefix belongs to symbol 0 and lies before its window. Every cyclic prefix between
two windows of one slot is therefore a normal one, and the windows are exactly 137N/128
samples apart. A group and its occasions always lie in the same slot, so the distance in
samples between symbol l and occasion symbol s is (l - s) x 137N/128, and counting half
symbols as below gives the sample distance exactly. Only the step from symbol 13 to symbol 0
of the next slot is longer (139N/128), and no rotation spans it.

For symbol l in group g, let s_g and e_g be the first and last symbol of occasion g (equal for
single-symbol DMRS). With the FFT size code f (``ctl_carrier_cfg.fft_size``, N = 512 x 2^f) and
the carrier's ``N_RB``:

.. code-block:: text

    dh    = 2 l - s_g - e_g                             (distance in half symbols)
    step  = (-dh * d * 2^(6 - f)) mod 2^32
    kc    = sc - 6 N_RB                                 (subcarrier relative to DC)
    phi   = (kc * step) mod 2^32
    index = ((phi + 2^21) mod 2^32) >> 22               (0 to 1023)
    C     = COS[index],  S = SIN[index]
    z'.re = sat(rnd(z.re * C - z.im * S, 14), 16)
    z'.im = sat(rnd(z.re * S + z.im * C, 14), 16)

phi / 2^32 is the angle in turns, -kc (dh / 2) (d / 2^16) / N, rounded to 1,024 steps per turn.
For double-symbol DMRS the reference is the midpoint of the two windows of the occasion.
The tables are SIN[i] = round(16384 sin(2 pi i / 1024)) and COS[i] = round(16384 cos(2 pi i /
1024)), which have no ties. With d = 0 the rotation leaves z unchanged. The hardware holds the
257 values of one quarter wave and derives the four quadrants by symmetry, which gives exactly
these tables.

Demapping
~~~~~~~~~

Each dimension of z' is scaled to constellation units, in which the amplitudes of TS 38.211
section 5.1 are the odd integers m = -(P - 1) to P - 1:

.. code-block:: text

    u = sat(rnd(z' * K, 16), 16)                        (real and imaginary part each)

.. list-table:: Per-modulation constants
   :header-rows: 1

   * - ``qam``
     - Qm
     - P
     - K = round(4096 / c)
     - C2 = round(2^24 c^2)
   * - 0 QPSK
     - 2
     - 2
     - 5,793
     - 8,388,608
   * - 1 16QAM
     - 4
     - 4
     - 12,953
     - 1,677,722
   * - 2 64QAM
     - 6
     - 8
     - 26,545
     - 399,458
   * - 3 256QAM
     - 8
     - 16
     - 53,405
     - 98,690

c is the normalization of section 5.1 (1/sqrt(2), 1/sqrt(10), 1/sqrt(42), 1/sqrt(170)), so u
has 8 fraction bits. The real part of u carries the even bits b(0), b(2), b(4), b(6) and the
imaginary part the odd bits b(1), b(3), b(5), b(7), and the amplitude of a dimension follows
from its bits as in section 5.1. For 256QAM, for example, the real part is m = (1 - 2 b(0)) (8 -
(1 - 2 b(2)) (4 - (1 - 2 b(4)) (2 - (1 - 2 b(6))))).

For each bit, with u_q the integer value of u, the distance term is the exact max-log
difference in units of 1/256:

.. code-block:: text

    Dq = (min over m with the bit at 1 of (u_q - 256 m)^2
          - min over m with the bit at 0 of (u_q - 256 m)^2) / 256

The division is exact, and Dq is a multiple of 4. Between consecutive even values of u, Dq is
linear in u, so the hardware takes the region floor(u / 2) + P / 2 (limited to 0 to P - 1)
and reads the two nearest amplitudes m0 (bit at 0) and m1 (bit at 1) of every bit from the
generated table, which gives Dq = 2 (m0 - m1) (u_q - 128 (m0 + m1)). For QPSK Dq = 4 u_q, and for
the bit b(2) of 16QAM Dq = 4 (512 - abs(u_q)).

The LLR scale combines the layer's SINR from the weight set, the register ``LLR_SCALE`` and c^2:

.. code-block:: text

    T   = rnd(llr_scale * C2, 12)                       (once per slot, below 2^27)
    G_v = min(rnd(sinr[v] * T, 12), 2^25 - 1)           (per RE and layer, 12 fraction bits)
    LLR = sat(rnd(Dq * G_v, 20), 8)

The natural-log LLR of the max-log demapper for a unit-energy constellation with
post-equalization SINR rho is rho c^2 D, so the output is that value times ``LLR_SCALE``,
rounded and limited to -127 to 127. A positive LLR means that bit 0 is more likely. The cap on
G_v changes no output, because every non-zero Dq has a magnitude of at least 4 and saturates
at the cap.

LLR order and packing
~~~~~~~~~~~~~~~~~~~~~

For each data RE the unit emits Qm LLRs for every layer v below ``layers``, layer 0 first, and
within a layer b(0) to b(Qm - 1). LLR j of the slot goes into byte j mod 16 of beat floor(j /
16). Beats carry the slot's ``tag`` in ``tuser`` bits 7:0. The first beat of the slot has
``tuser`` bit 9 set, and the last has ``tlast`` set with ``tkeep`` ones in the bytes that hold
LLRs. Bytes without an LLR are zero. A slot without a single data RE produces one beat with
``tkeep`` zero and both ``tlast`` and bit 9 set.

Slot statistics
~~~~~~~~~~~~~~~

.. list-table:: ``eq_slot_stats_t``
   :header-rows: 1

   * - Field
     - Value
   * - ``idx``
     - The slot's in-flight index
   * - ``aborted``
     - 0, because statistics are presented only for slots whose stream completed
   * - ``llr_count``
     - Qm x ``layers`` x ``re_count``
   * - ``re_count``
     - Number of data REs of the slot
   * - ``fft_sat_count``
     - Sum of ``sat_count`` over the PDSCH symbols, each sampled at its check, saturating at
       65,535
   * - ``sinr_sum[v]``
     - Sum of ``sinr[v]`` of the weight sets over the data REs for v below ``layers``, and 0
       for the other layers. A slot has at most 45,864 data REs, so the sum cannot overflow

``eq_ctl_stats_valid`` rises in the cycle after the slot's last beat (the beat with ``tlast``)
has been accepted by the sink, and ``eq_ctl_stats`` holds until ``ctl_eq_stats_ready`` is high.
The unit goes on with the next slots meanwhile. The statistics wait in a FIFO of eight, one
place per in-flight entry, so the statistics of every started slot fit. While the statistics
are not accepted, for example because the completion FIFO is full, no in-flight entry is freed,
and the unit stops once it has walked every entry of the table.

Soft reset
----------

When ``ctl_eq_abort`` rises, the unit issues no new read, takes no new slot and schedules no
new release. A read request already on a port stays there until accepted. A beat that
is on the LLR port stays there until the sink takes it, and nothing behind it is sent. If the
stream of a slot is then open, that is, at least one beat of the slot has been accepted and its
``tlast`` beat has not, the unit presents one beat with ``tkeep`` zero, ``tlast`` high, the
slot's tag, bit 9 low and ``tuser`` bit 8 (abort) set. After that beat is accepted, or at once
when no stream is open, it pulses ``eq_ctl_abort_done`` for one cycle. Statistics that are
already offered stay offered. All other data in the unit are dropped, and the unit stays idle,
with ``m_axis_llr_tvalid`` low, until ``ctl_dp_clear``. The clear returns the ring pointer,
the group count, every FIFO, credit and counter to their reset values.

A hardware reset does the same at once, without the closing beat, and ``m_axis_llr_tvalid`` is
low while ``rst_n`` is low.

Pipeline and throughput
-----------------------

The issue stage sends at most one data RE every two cycles, and with the sink always ready the
unit keeps that rate, one RE with all its layers every two cycles, across RB boundaries. A
symbol boundary adds two to three cycles, an RB without data REs costs one cycle in the walk,
and about 20 cycles pass between the last RE of a slot and the first RE of the next, for the
slot setup.

.. list-table:: Pipeline after the join
   :header-rows: 1
   :widths: 20 10 70

   * - Section
     - Stages
     - Work
   * - Join
     - 2
     - Pop of token, y and W, then one item per cycle with its weights and SINRs
   * - mac
     - 6
     - 32 products, complex sums, two antenna pairs, four antennas, exponent shift with
       saturation to 18 bits, rounding and saturation to 16 bits
   * - rot
     - 3
     - 8 products, sums with the rounding bias, shift and saturation. The phase, its table
       look-up and the quadrant run in parallel with mac
   * - demap
     - 6
     - Products with K and with T, rounding of u and G, region and table, distance terms, 16
       products with G, rounding and saturation of the LLRs
   * - pack
     - 2
     - Placement of the two layers without gaps, then the gearbox

Every multiplier is registered alone, and its sum, shift or rounding follows in the next stage.
The widest products are 21 x 26 bits (LLR), 16 x 27 bits (G) and 13 x 32 bits (phase, of which
only the top 11 bits are kept). The 32 products of W y are 16 x 19 bits, and their sums take 35,
36 and 37 bits.

Flow control
~~~~~~~~~~~~

Nothing after the issue stage ever stalls. The issue stage sends an RE only when the join has
room for it (at most 4 tokens in flight, which sizes the y and W FIFOs) and when the output has
room for the beats it completes. It counts the running LLR total of the slot modulo 16, so it
knows that an RE of n LLRs completes floor((residue + n) / 16) beats and that the slot end
completes one more beat when the residue is not 0 or the slot has no LLRs. These beats are
reserved against the 32 entries of the beat FIFO and returned when a beat leaves the FIFO.

The packer keeps its last complete beat until the next beat or the slot end arrives, so it can
set ``tlast`` on it. From the FIFO a beat moves into the port register, or into the skid
register while the port is stalled. ``m_axis_llr_tready`` drives only those two registers, and
the FIFO pop depends on the skid register alone.

The walk waits at the end of each slot until the issue stage has taken it, so the two share the
slot tables. The token of every RE carries the slot values that later stages need (tag,
modulation, layers, LLR scale and drift step), so a slot with another bandwidth part, layer
count or modulation follows the previous slot without a gap while that slot drains.

Checks
------

The bound checker ``pxo_eq_chk`` asserts the AXI4-Stream rules of the LLR port (data stable
while stalled, ``tkeep`` filled from byte 0 and full except on the last beat, zero bytes outside
``tkeep``, no value -128, first-beat and tag rules, the abort beat format), the valid/ready
rules of both read ports and of the statistics, that the statistics follow the ring order, the
token credit, a single abort acknowledge inside the abort, silence of the port after it, and no
new read once the abort is seen. It also counts the ``eq_mmse_release`` pulses against the
walk's group count (``walk_issue_n_groups``) of every slot that has ended, and asserts that
``WBUF_RD_LAT`` cycles after every slot end (the issue stage's ``issue_walk_slot_done``) the two
are equal, so a slot ends only after every group release of it is taken and no group is released
twice. It assumes the read data arrive exactly at the stated latencies. Each FIFO carries the
common FIFO checker. The walk checker ``pxo_eq_walk_chk`` keeps its own set of started entries
whose statistics are not yet accepted, and asserts that the walk, when idle, starts every valid
entry outside that set at once, never starts an entry of the set, and counts the set as the walk
does. The token, y, W, statistics and beat FIFOs are filled without a look at
their ready, so ``pxo_fifo_flow_chk`` also asserts that none of them refuses a push or is popped
while empty.
