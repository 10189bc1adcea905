pxo_ingress
===========

``pxo_ingress`` takes the four antenna sample streams, lines them up into four-antenna vectors,
removes the DC offset, applies the digital gain and derotates every vector with one shared
numerically controlled oscillator (NCO). It hands one vector at a time to ``pxo_fram`` and, in a
later release, to ``pxo_pss``. It has no backpressure towards the framer and emits at most one
vector every three clocks.

This page gives every rule that changes an output bit, so that you can write a bit-true model
of the unit from the sample streams and the register values alone. Cycle numbers count rising
edges. An event "in cycle n" is sampled at the edge that ends cycle n.

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_ingress_skew``
     - One port's skew buffer of 20 samples with a hole count per entry
   * - ``pxo_ingress_align``
     - Four skew buffers, vector alignment and discard, numbering since enable
   * - ``pxo_ingress_dsp``
     - Block statistics, DC removal, gain and NCO derotation on two time-shared complex
       multipliers
   * - ``pxo_sincos_rom``
     - Generated quarter-wave cosine and sine table of the common library

Ports
-----

.. list-table:: Ports of ``pxo_ingress``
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
   * - ``ctl_dp_enable``
     - in
     - 1
     - Datapath enable (``CTRL.ENABLE``)
   * - ``ctl_dp_clear``
     - in
     - 1
     - Two-cycle clear at the end of a soft reset
   * - ``ctl_ingress_cfg``
     - in
     - ``ingress_cfg_t``
     - DC enable, gain and NCO word, sampled at block boundaries
   * - ``trk_ingress_nco_valid``, ``trk_ingress_nco``
     - in
     - 1, ``nco_load_t``
     - NCO word of ``pxo_trk`` from vector ``at`` on
   * - ``trk_ingress_nco_own``
     - in
     - 1
     - High while ``pxo_trk`` owns the NCO word
   * - ``s_axis_ant_tvalid``, ``s_axis_ant_tready``
     - in, out
     - 4, 4
     - AXI4-Stream handshake of the four sample ports
   * - ``s_axis_ant_tdata``
     - in
     - 4 x 32
     - Sample of port n in bits 32n+31 to 32n, I low and Q high
   * - ``ingress_fram_valid``, ``ingress_fram_vec``
     - out
     - 1, ``ant_vec_t``
     - One derotated four-antenna vector, at most one every three clocks
   * - ``ingress_ctl_drop``
     - out
     - 4
     - Pulse on bit n when port n discards a sample because its skew buffer is full
   * - ``ingress_ctl_align_lost``
     - out
     - 1
     - Pulse when a port would have more than 65,535 discards pending

Sample ports
------------

``s_axis_ant_tready`` is high on all four ports whenever the unit is out of reset and
``ctl_dp_clear`` is low. The unit never holds a port back for any other reason.

While ``ctl_dp_enable`` is low every transfer is accepted and dropped. From the cycle after a
disabled cycle, the skew buffers are empty and every counter and estimate described below is at
its start value. Sample 0 of a port is the first transfer accepted in a cycle in which
``ctl_dp_enable`` is high and ``ctl_dp_clear`` is low.

Vector alignment
----------------

The four ports may be skewed against each other by up to ``SKEW_DEPTH`` = 16 samples. Vector v
is formed from sample v of all four ports. A sample accepted in cycle t is in its port's buffer
from cycle t + 2. The unit takes one vector from the heads of the four buffers in a cycle in
which every buffer holds sample v and the output pipeline has a free slot. Output slots come
once every three clocks from a phase counter that runs freely from reset.

Let A_q(t) be the number of samples accepted on port q since enable, up to and including cycle
t, discarded ones included. Sample n of port p, accepted in cycle t, is discarded when

- n >= min over q of A_q(t) + 16, so the port would be 17 or more samples ahead of the slowest
  port, or
- the port's buffer holds ``BUFFER_DEPTH`` = 20 samples at the start of the cycle.

The second case needs complete vectors to wait for output slots, which happens only when
samples arrive faster than one vector every three clocks for a while. Samples of the slowest
port that arrive in the same cycle count, so a constant skew of 16 samples between ports that
send at the same pace loses nothing.

A discarded sample's number is kept as a hole, and ``ingress_ctl_drop`` pulses for that port in
cycle t + 2. When the vector with that number reaches the heads, it is discarded on all four
ports. Discarding a vector does not use an output slot, so holes are consumed at up to one per
clock.

Holes are counted in the entry that follows them (the number of discarded samples just before
this sample on this port) and, while no later sample has arrived, in a tail counter. The total
of holes pending on a port is at most 65,535. A discard that would make it 65,536 is not
recorded. Instead ``ingress_ctl_align_lost`` pulses once, the four buffers are emptied and the
unit drops every sample and emits no vector until ``ctl_dp_enable`` goes low.

Which samples are discarded depends only on the cycles in which the ports' samples arrive,
not on the output slots, as long as the second case above does not occur. For example, if port
0 sends samples up to s - 1 and stops, and the other ports send up to s + 16 + K - 1, then
vectors s + 16 to s + 16 + K - 1 are discarded (K drops on each of ports 1 to 3), and every later
vector is aligned. A skew that stays above 16 samples discards every vector.

Vector numbering and blocks
---------------------------

Vector n is the n-th vector emitted on ``ingress_fram_vec`` since enable. Discarded vectors do
not count. Vectors are grouped into blocks of ``BLOCK`` = 1,024 vectors, block b holding
vectors 1,024b to 1,024b + 1,023. The configuration and the DC estimate change only at block
boundaries, and the NCO word also at tracking loads:

- ``ctl_ingress_cfg`` is sampled in the cycle in which vector 1,024b is taken from the skew
  buffers. Its DC enable and gain (written E_b and G_b below) hold for the whole of block b,
  and its NCO word F_b is used as `NCO`_ describes.
- The DC value removed in block b + 1 is computed from the samples of block b and earlier.

The unit keeps n as a ``vec_idx_t`` counter, which wraps at 2^32 and counts the vectors taken
from the skew buffers. Every vector taken is emitted unless the datapath is disabled first, so
the two numberings agree.

Tracking loads
--------------

While ``trk_ingress_nco_own`` is high, ``pxo_trk`` owns the NCO word and ``NCO_FREQ`` is not
used. A load is presented for one cycle on ``trk_ingress_nco_valid`` with ``trk_ingress_nco``.
Let V be the number of vectors taken before the cycle of the load. The load is accepted when,
in that cycle, all of the following hold:

- ``trk_ingress_nco_own`` is high,
- no other load is pending,
- (at - V) mod 2^32 is between 1 and 2^31 - 1, so vector ``at`` is neither taken nor the next
  to be taken.

Any other load is ignored. An accepted load is pending until vector ``at`` is taken, and its
word takes effect exactly from vector ``at`` (see `NCO`_). Under the rule of the architecture
(a load is presented at least 64 cycles before vector ``at`` leaves the unit, and one at a
time) every load is accepted, so a model needs only the loads and their ``at``.

``trk_ingress_nco_own`` is sampled in the cycle in which vector 1,024b is taken, together with
``ctl_ingress_cfg``, and written O_b below. A model takes it per block like the configuration.
It must stay high while a load is pending.

Numerics
--------

Let x_a[n] be the sample of antenna a in vector n, with real and imaginary parts treated
separately where a formula uses a real operation. ``rnd`` and ``sat`` are those of
:doc:`../architecture`.

DC estimate
~~~~~~~~~~~

The estimate D_a has 16 fraction bits and starts at D = 0 at enable. With S_b the integer sum
of x_a[n] over the 1,024 vectors of block b:

- D(b+1) = D(b) + rnd(64 S_b - D(b), 13), a first-order average with a time constant of 8,192
  blocks.
- The target of block b is T_a(b) = sat(rnd(D_a(b), 16), 16).
- The removed value starts at R_a(0) = 0 and moves one step per block towards the target of
  the block before: R(b+1) = R(b) + 1 if T(b) > R(b), R(b) - 1 if T(b) < R(b), and R(b)
  otherwise.

D fits in 33 signed bits, because 64 S_b does and D is an average of such values. Real and
imaginary parts are estimated separately with the same rules. The estimate and the removed
value run whether or not DC removal is enabled.

The removed value changes by one LSB at most, and only at block boundaries, because a change
inside an FFT window is a step that spreads over every subcarrier. A step of one LSB in both
parts adds at most 2N LSB^2 to a window of N samples of one antenna. For a signal of r LSB rms
in each part that is 20 log10(r) dB below the signal, 70 dB at r = 3,200 (20 dB below full
scale), so it sits under the quantization of the FFT.
Updating at symbol boundaries instead would let the value jump, but the ingress does not know
the symbol grid, and the framer knows it only after the vectors have passed the ingress.

The removed value itself is subtracted from every sample, so any error in it lands in full on
the carrier's DC subcarrier. The block sums carry the data as well as the offset: data on the
DC subcarrier, and the incomplete periods of the low subcarriers in a block that is not
aligned to the symbols, move a block's mean by about the time-domain amplitude a of one
subcarrier, which is r sqrt(2/K) for K active subcarriers (235 LSB for 612 subcarriers at
r = 4,120). The long time constant averages that down by about sqrt(2 x 8,192) = 128, to
about 1 LSB rms, which is about 1/a of the DC subcarrier's own amplitude, and a symbol's error
stays at the floor above. A time constant of 16 blocks follows the data, and on the noiseless
full carrier of ``make test-model_front`` it put the DC subcarrier 19.1 dB from its value.

The price is the settling time. The estimate follows a change of the offset with the time
constant of 8,192 blocks (68 ms at 122.88 Msps, 0.55 s at 15.36 Msps), and the removed value
follows the estimate by one LSB per block at most. Until then the rest of the offset stays on
the DC subcarrier, as it would with DC removal disabled.

DC removal and gain
~~~~~~~~~~~~~~~~~~~

- y = sat(x - R(b), 16) when E_b is set, and y = sat(x, 16) otherwise. So the input value
  -32,768 becomes -32,767.
- z = sat(rnd(y G_b, 12), 16), with G_b the unsigned gain with 12 fraction bits (0x1000 is
  unity).

NCO
~~~

The phase accumulator has 32 bits and starts at 0 at enable. The word W(n) of vector n is
kept from vector to vector:

- W(n) is the word of a pending load whose ``at`` is n,
- else F_b when n = 1,024b is the first vector of block b and O_b is low,
- else W(n - 1), with W(-1) = 0.

Then phase(0) = 0 and phase(n + 1) = (phase(n) + W(n)) mod 2^32, with W taken as a 32-bit two's
complement number. So the phase is continuous across a load, and only the increment after
vector ``at`` changes. Without tracking W(n) is F_b for every vector of block b. While O_b is
high, the word stays as it was until a load changes it, and when O_b falls the next block
start takes ``NCO_FREQ`` again.
- The table index is k = ((phase(n) + 2^19) mod 2^32) >> 20, which is 0 to 4,095, the phase
  rounded to 4,096 steps per turn. The quadrant is q = k >> 10 and the table address is
  i = k mod 1,024.
- (c, s) = TABLE[i] and then, by quadrant, (C, S) = (c, s), (-s, c), (-c, -s) or (s, -c) for
  q = 0, 1, 2 or 3.
- The output is z times exp(-j 2 pi k / 4,096):

  - re = sat(rnd(z.re C + z.im S, 15), 16)
  - im = sat(rnd(z.im C - z.re S, 15), 16)

TABLE[i] = (floor(32,767 cos(2 pi i / 4,096) + 0.5), floor(32,767 sin(2 pi i / 4,096) + 0.5))
for i = 0 to 1,023, computed in double precision. The table is generated by
``rtl/common/gen/gen_sincos.py``, which writes ``pxo_sincos_rom.sv``. The framer uses the same
table.

Pipeline
--------

The output pipeline runs on a three-phase counter, and each vector uses the multiplier bank in
exactly one cycle of each phase, so two complex multipliers (eight 17 x 17 real multipliers)
serve one vector every three clocks. A vector is taken from the skew buffers at the end of a
phase-0 cycle, called cycle 0 below.

.. list-table:: Schedule of one vector
   :header-rows: 1

   * - Cycle
     - Phase
     - Work
   * - 1
     - 1
     - DC subtraction, table read, block sum
   * - 2
     - 2
     - Gain products of the four antennas, quadrant map, difference of the scaled block sum
       and the DC estimate
   * - 3
     - 0
     - Gain rounding and saturation, rounded DC step, removed value update at a block end
   * - 4
     - 1
     - Derotation products of antennas 0 and 1, DC estimate update at a block end
   * - 5
     - 2
     - Sums of antennas 0 and 1, DC target at a block end
   * - 6
     - 0
     - Derotation products of antennas 2 and 3
   * - 7
     - 1
     - Sums of antennas 2 and 3

The vector appears on ``ingress_fram_vec`` with ``ingress_fram_valid`` in cycle 8. A sample
accepted in cycle t can be taken from its buffer from cycle t + 2. The latency changes no output
value. The samples and the enable are registered once before they reach the skew buffers,
because ``ctl_dp_enable`` and ``ctl_dp_clear`` come from the control unit late in the cycle and
would otherwise drive every buffer and pipeline flop. ``ingress_fram_valid``,
``ingress_ctl_drop`` and ``ingress_ctl_align_lost`` are gated so that none of them is raised in
the cycle after a disabled cycle.

The skew buffers are flops (20 entries of 32-bit sample and 16-bit hole count per port). The
table is a 1,024 x 32-bit constant read once per vector.

Checks
------

``pxo_ingress_chk`` checks the ready rule, the spacing of output vectors, that nothing leaves
and no error is reported while the datapath is disabled, and that no output component is
-32,768. It also flags a tracking load that breaks the rule of the architecture: a load
presented while ``trk_ingress_nco_own`` is low, while an earlier load's vector has not yet
left, or fewer than 64 cycles before its vector leaves, and ``trk_ingress_nco_own`` falling
while a load is open. ``pxo_ingress_dsp_chk`` checks that vectors are numbered one by one, that a
pending load never names a vector already taken, that the word changes exactly at a
load's vector or at an unowned block start and holds otherwise, and that the removed DC value
moves by one LSB at most. ``pxo_ingress_skew_chk`` checks each skew buffer: occupancy against its pointers, the
pending hole count against the holes held in its entries and tail, and a drop pulse for every
recorded discard.

Special cases
-------------

- A skew-buffer overflow on one port while the others continue discards the same-numbered
  vectors on all ports, and the vectors after them stay aligned. The framer then sees a stream
  that is shorter by the discarded vectors, so its grid no longer matches the air. Firmware
  must search again, and ``pxo_ctl`` marks the slots in flight ``INPUT_ERROR``.
- Small carriers may be fed at one vector every three clocks. Nothing here depends on the
  carrier size.
- Disabling the datapath drops every vector in the pipeline.
