pxo_fram
========

``pxo_fram`` is the framer. It counts the vectors from ``pxo_ingress`` against the symbol grid,
cuts the FFT window out of every OFDM symbol, applies the per-symbol carrier phase of TS 38.211
section 5.4, stores the window in a two-symbol buffer and streams it to ``pxo_fft`` at two
samples per clock, antennas 0 to 3 in turn. It measures each symbol's peak and energy while it
writes, so the FFT can choose its block exponent before its first output. One-sample window
slips requested by firmware (later by ``pxo_trk``) are applied at symbol boundaries and
compensated inside the slot.

This page gives every rule that changes an output bit. Cycle numbers count rising edges. An
event "in cycle n" is sampled at the edge that ends cycle n. N is the FFT size from
``ctl_carrier_cfg`` (512, 1,024, 2,048 or 4,096).

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_fram_grid``
     - Grid offset, symbol spans, slips, window position and read rotation, slot start
   * - ``pxo_fram_phase``
     - The 28-entry table of per-symbol carrier phase factors, filled at enable
   * - ``pxo_fram_rot``
     - Phase rotation, peak and energy on two time-shared complex multipliers
   * - ``pxo_fram_buf``
     - The 16-bank symbol buffer and the read side towards the FFT
   * - ``pxo_sincos_rom``
     - Generated quarter-wave cosine and sine table of the common library, shared with the
       ingress
   * - ``pxo_fram_pkg``
     - Widths and the tag, flag, symbol and factor structs shared by the submodules

Ports
-----

.. list-table:: Ports of ``pxo_fram``
   :header-rows: 1
   :widths: 32 6 20 42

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
   * - ``ctl_carrier_cfg``
     - in
     - ``carrier_cfg_t``
     - FFT size and ``F0_PHASE``, stable while enabled
   * - ``ctl_fram_cfg``
     - in
     - ``fram_cfg_t``
     - ``GRID_OFFSET`` and the effective back-off B, stable while enabled
   * - ``ctl_fram_slip_advance``, ``ctl_fram_slip_retard``
     - in
     - 1 each
     - Pending slip, held until ``fram_ctl_slip_done``
   * - ``ctl_fram_abs_slot``
     - in
     - ``abs_slot_t``
     - Number of the slot in progress
   * - ``trk_fram_grid_valid``, ``trk_fram_grid``
     - in
     - 1, ``grid_load_t``
     - Grid restart of ``pxo_trk``: vector ``at`` starts the span of symbol ``sym``
   * - ``trk_fram_slip_advance``, ``trk_fram_slip_retard``
     - in
     - 1 each
     - Pending slip of ``pxo_trk``, held until ``fram_ctl_slip_done``
   * - ``ingress_fram_valid``, ``ingress_fram_vec``
     - in
     - 1, ``ant_vec_t``
     - Vectors, at most one every three clocks
   * - ``fram_ctl_slot_start``
     - out
     - 1
     - Pulse, the first vector of a slot has been taken
   * - ``fram_ctl_slip_done``
     - out
     - 1
     - Pulse, the pending slip has been applied to a symbol
   * - ``fram_trk_sym_valid``, ``fram_trk_sym``
     - out
     - 1, ``fram_sym_start_t``
     - Pulse per span: slot, symbol, vector index of its first vector and its slip
   * - ``fram_fft_valid``, ``fram_fft_beat``
     - out
     - 1, ``fram_fft_beat_t``
     - Two samples x[n] and x[n + N/2] of one antenna per clock
   * - ``fram_fft_meta``
     - out
     - ``fram_sym_meta_t``
     - Slot, symbol, peak and energy of the symbol being streamed
   * - ``fram_ctl_busy``
     - out
     - 1
     - High from the cycle after a stream is set up until the cycle after its last beat

Symbol grid
-----------

Vectors are numbered from 0 at enable in the order they arrive, in a ``vec_idx_t`` counter that
wraps at 2^32. This is the numbering of ``pxo_ingress``, because the framer takes every vector
that arrives. The first ``GRID_OFFSET``
vectors are discarded. The next vector is the first sample of symbol 0 of a slot, and the
symbols then follow each other without gaps, 14 to a slot. The span of symbol l is
CP(l) + N vectors, with

- CP(0) = 11N/128 (352 at N = 4,096), the long cyclic prefix of symbol 0 of every slot,
- CP(l) = 9N/128 (288 at N = 4,096) for l = 1 to 13,

except that a slip symbol spans one vector less (advance) or one more (retard). A slot is
therefore 15N vectors long without slips.

``fram_ctl_slot_start`` pulses in the cycle after the first vector of symbol 0 is taken.
``pxo_ctl`` updates ``ctl_fram_abs_slot`` one cycle later, and the framer uses that value for
every symbol of the slot.

Grid restart
------------

``pxo_trk`` restarts the grid with a load on ``trk_fram_grid_valid`` and ``trk_fram_grid``. Let
V be the number of vectors taken before the cycle of the load. The load is accepted when no
other restart is pending and (at - V) mod 2^32 is between 1 and 2^31 - 1, so that vector
``at`` is neither taken nor the next to be taken. Any other load is ignored. An accepted load
is pending until vector ``at`` is taken. Under the rule of the architecture (a load is
presented at least 64 cycles before vector ``at`` leaves ``pxo_ingress``, and one at a time)
every load is accepted.

Vector ``at`` is the first vector of the span of symbol s = ``sym``, and the grid goes on from
there as in `Symbol grid`_:

- The span and window of symbol s are those of any symbol s. A pending slip applies to it as
  to any span.
- The rotation restarts, d(s) = 0, and the slips of symbols s to 13 add up from there until
  the next symbol 0 restarts it again.
- If the grid offset has not yet run out, it ends at vector ``at``.
- If s = 0, the restart is a slot start and ``fram_ctl_slot_start`` pulses as for any symbol 0.
  If s > 0, no slot start is reported, so ``pxo_ctl`` keeps the slot number it has. Symbols s
  to 13 carry that number in ``fram_fft_meta`` and use its parity for the carrier phase, and
  the next symbol 0 starts a slot.

The symbol in progress at vector ``at`` is cut short. If the last vector of its window was
taken before vector ``at``, its stream is sent as usual. Otherwise its window is dropped: it is
never streamed and has no metadata, and the window of symbol s is written to the same half of
the buffer. Symbols whose streams were sent before the restart are not affected.

Window
------

B is the effective back-off (see Symbol timing in :doc:`../interface`), which ``pxo_ctl``
forms and the framer takes from ``ctl_fram_cfg.backoff``. The window of symbol l is the
N vectors at positions CP(l) - B to CP(l) - B + N - 1 of its span (position 0 is the first
vector of the span). In a slip symbol the added or missing vector is at the end of the span,
after the window, so the slip moves the spans of the symbols that follow.

Slips
-----

``pxo_ctl`` and ``pxo_trk`` each have a pair of slip requests, and the framer serves them as
one: a request is pending while any of the four inputs is high, and it is an advance when
``ctl_fram_slip_advance`` or ``trk_fram_slip_advance`` is high in the cycle the slip is
applied, otherwise a retard. One slip and one ``fram_ctl_slip_done`` pulse serve both pairs, and
every requester drops its request after that pulse. The two pairs must never ask for opposite
directions at once.

A slip request is applied to the first symbol whose first vector is taken in a cycle after one
in which the request was high. ``fram_ctl_slip_done`` pulses in the cycle after that vector
is taken. At most one slip is applied per symbol. A request that arrives well inside a symbol
therefore applies to the next symbol, and a request in the cycle a symbol starts applies to
the symbol after it.

Within a slot the framer keeps the rotation d(l), the number of retards minus the number of
advances applied to symbols 0 to l - 1 of the slot. d(0) = 0. The window of symbol l is written
as taken, and read back rotated by d(l) (see `FFT stream`_), so every symbol of the slot is
transformed against the window position that the slot started with. Because d restarts at 0
in the next slot, the new position takes effect from its symbol 0.

The rotation is exact when the samples it wraps lie in the cyclic prefix, that is when
B is at least the largest abs(d) of the slot.

Span reports
------------

For every span the framer reports its start to ``pxo_trk``. If the first vector of the span is
taken in cycle t, ``fram_trk_sym_valid`` pulses in cycle t + 3 with ``fram_trk_sym``:

.. list-table:: Fields of ``fram_trk_sym``
   :header-rows: 1

   * - Field
     - Value
   * - ``abs_slot``
     - ``ctl_fram_abs_slot`` in cycle t + 2, which is the number of the new slot for symbol 0
   * - ``sym``
     - Symbol l of the span
   * - ``start``
     - Vector index of the first vector of the span
   * - ``slip_advance``, ``slip_retard``
     - The slip applied to this span, at most one of them high

Vectors of the grid offset belong to no span and are not reported. A restart span is reported
like any other.

Carrier phase
-------------

The framer multiplies every window sample of symbol l by exp(+j phi(l)), which undoes the
phase that the upconversion of TS 38.211 section 5.4 gives the symbol at f0.

- p is the slot number ``ctl_fram_abs_slot`` mod 2, the position of the slot in its subframe.
- n(l) = p x 15N + l x N + (11 + 9l) N/128 is the number of samples from the start of the
  subframe to the first useful sample of symbol l, after its full cyclic prefix. So
  n(l) = m(l) x N/128 with m(l) = 1,920p + 137l + 11.
- The phase word is P(l) = (W x m(l) x N/128) mod 2^32, with W the unsigned 32-bit
  ``F0_PHASE``.
- The table index is k = ((P(l) + 2^19) mod 2^32) >> 20, with quadrant q = k >> 10 and
  address i = k mod 1,024. TABLE and the quadrant map (C, S) are those of
  :doc:`pxo_ingress`.
- For a window sample v, the stored sample is

  - re = sat(rnd(v.re C - v.im S, 15), 16)
  - im = sat(rnd(v.re S + v.im C, 15), 16)

The 28 factors (C, S) for p = 0, 1 and l = 0 to 13 are computed into a table after enable,
symbol 0 first. The phase uses the nominal grid, so slips do not change it.

Peak and energy
---------------

For each symbol the framer measures, over the 4N stored samples of its four antennas,

- peak = the largest max(abs(re), abs(im)), 15 bits,
- energy = the sum of re^2 + im^2, at most 46 bits, carried in 48.

FFT stream
----------

Let buf_a[i], i = 0 to N - 1, be the stored samples of antenna a in window order, and
x_a[n] = buf_a[(n - d(l)) mod N]. The framer sends antennas 0 to 3 back to back, N/2 beats
each, with no gaps. Beat n of antenna a carries ``sample[0]`` = x_a[n] and ``sample[1]`` =
x_a[n + N/2], ``ant`` = a, ``first`` high for n = 0 and ``last`` high for n = N/2 - 1.

If the last vector of a window is taken in cycle 0, the first beat of the symbol is on
``fram_fft_valid`` in cycle 14. ``fram_fft_meta`` carries ``abs_slot`` (the slot number of the
symbol), ``sym`` = l, ``peak`` and ``energy``. It changes in cycle 12 and holds until the next
symbol's stream is about to start.

A symbol's stream takes 2N cycles. The next window completes at least 3(N + 9N/128 - 1)
cycles later, so streams never overlap and the FFT sees at least N cycles between symbols.

Symbol buffer
-------------

The buffer has 16 banks of ``pxo_ram_sp`` with 2,048 words of 32 bits (bank = symbol parity,
antenna, half). The symbol parity toggles after the last vector of every window and restarts
at 0 with ``ctl_dp_clear``. A disable keeps it, so the first window after a new enable goes to
the half that a stream still running from before the disable does not read. Window
sample i of antenna a is written to half i >> (log2 N - 1) at address i mod N/2. The read of
beat n uses address (n - d(l)) mod N/2 in both halves of the antenna, and takes x[n] from
the half that holds (n - d(l)) mod N. Writes go to one parity and reads to the other, so a
bank never sees a read and a write in one cycle.

Pipeline
--------

A vector that arrives in cycle t waits in a holding register and is taken at the end of the
first phase-0 cycle of the framer's own three-phase counter from cycle t + 1 on, so at most
three cycles later. The grid classifies it as it is taken. The eight multipliers rotate
antennas 0 and 1 in phase 2, antennas 2 and 3 in phase 0 and form the eight squares of the
energy in phase 1. With the take in cycle 0, the phase factor is registered in cycle 1, the
rotated vector is complete in cycle 4 and written to the buffer in cycle 5, the peak is
updated in cycle 7 and the energy in cycle 10. The symbol is then closed, and its stream is
set up in cycle 12.

The grid forms the next value of each register from its own state and the holding register
alone. ``ctl_dp_enable`` and ``ctl_dp_clear`` enter only as the clear or hold in front of each
grid register, and a slip request only chooses between the span end one vector shorter and one
vector longer, both formed from flops. This keeps those ports, which arrive half a period late
under the port budget of the synthesis constraints, out of the grid's counters and compares.

The phase table is a register file of 28 entries of 32 bits. It is filled by one pipeline
(count, two 32 x 6 partial products, index rounding, table read, quadrant map) that issues one
entry per cycle, so entries for symbol 0 are ready four cycles after enable and all 28 within
32 cycles.

Disabling the datapath clears the grid, the vector count and any pending restart, and drops
the symbol being written, which includes a symbol whose stream is not yet set up in cycle 12
after its last vector. That symbol is never streamed, so it has no resource-element buffer
write and no done record. A stream that has started is sent to
its last beat whatever ``ctl_dp_enable`` does, because ``pxo_fft`` takes each antenna's N/2
beats on consecutive cycles and has no enable, and that symbol is transformed and written to the
resource-element buffer with its done record like any other. Only ``ctl_dp_clear`` cuts a
stream. A new enable restarts from ``GRID_OFFSET``.

Sample accounting
-----------------

``pxo_fram_chk`` follows the spans of this page independently of the grid logic, from the
taken vectors, the grid offset and the slip pulses, and checks the framer against them:

- every arriving vector is taken once, and at most one waits,
- every vector after the grid offset is in exactly one span,
- a span is CP(l) + N vectors, or one more or one less when a slip was applied to it, and
  slips and slot starts happen only at the first vector of a span,
- the window lies where this page puts it, with indices 0 to N - 1 in order, so no sample is
  skipped or repeated,
- the window moves by at most one sample per symbol (d changes by at most one and restarts at
  0 in symbol 0 and at a grid restart),
- each antenna's stream has N/2 beats without gaps, ``first`` and ``last`` at its ends, also
  across a disable,
- every window vector is written to the buffer once, four cycles after it is tagged, at its
  index and in its symbol's half, and nothing else is written,
- every span start is reported on ``fram_trk_sym`` three cycles after its take, with its
  vector index, symbol, slip and the slot number.

The checker follows a grid restart with its own copy of the acceptance rule, and it flags a
restart load that breaks the rule of the architecture (presented while another is pending, for
a vector already taken or next in line, or fewer than 64 cycles before its vector arrives, or
for a symbol above 13) and slip requests of opposite directions at once. A window that a
restart drops leaves the next window in the same half, and that window's rotation starts again,
also when the restart vector is itself the first vector of the window.

Each property is written twice: once as a single-expression ``assert property`` (labels
``f_*``) that the SymbiYosys flow can read, and once as a concurrent assertion (labels
``a_*``) for Verilator. ``pxo_fram_buf_chk`` checks that a bank never sees a read and a write
in one cycle, that streams do not overlap, and that each antenna's pass of a stream reads every
address of its banks exactly once.

Special cases
-------------

- A slip in a DMRS symbol changes only the span of that symbol. The DMRS symbol itself is
  transformed against the slot's window, so the channel estimate and the data symbols after it
  stay consistent.
- Small carriers fed at the full rate (one vector every three clocks at N = 512) give spans of
  548 vectors, 1,644 cycles, against 1,024 cycles of stream.
