pxo_fft
=======

``pxo_fft`` transforms every OFDM symbol of the four antennas with one streaming pipeline. It
is a 2-parallel radix-2^2 decimation-in-frequency FFT of the multi-path delay commutator type
(feedforward): two samples enter and two bins leave every clock, and no stage feeds data back.
The pipeline has twelve butterfly stages for 4,096 points. A smaller transform enters at a later
stage and uses the last log2(N) stages, so 512, 1,024, 2,048 and 4,096 points share the same
hardware. The pipeline is never stalled. It moves every clock whether or not new samples
arrive, so the last bins of a symbol leave without waiting for the next symbol.

The arithmetic is block floating point with one exponent per symbol, common to the four
antennas. The input is normalized from the symbol's measured peak, the internal stages carry
enough guard bits that nothing can overflow, and the output is rounded to a 19-bit resource
element (``cplx_re_t``) with a shift chosen from the symbol's measured energy. The exponent is
known before the first bin of the symbol leaves.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, already synchronized
   * - ``ctl_dp_clear``
     - in
     - 1
     - Synchronous clear of all control state. Symbols in flight are dropped
   * - ``ctl_carrier_cfg``
     - in
     - ``carrier_cfg_t``
     - Only ``fft_size`` is used. It must be stable while a symbol is in flight
   * - ``fram_fft_valid``, ``fram_fft_beat``
     - in
     - 1, ``fram_fft_beat_t``
     - Samples x[n] and x[n + N/2] of one antenna
   * - ``fram_fft_meta``
     - in
     - ``fram_sym_meta_t``
     - Slot, symbol, peak and energy of the symbol
   * - ``fft_reb_valid``, ``fft_reb_beat``
     - out
     - 1, ``fft_reb_beat_t``
     - Bins k and k + N/2 of one antenna with the symbol's exponent
   * - ``fft_reb_done_valid``, ``fft_reb_done``
     - out
     - 1, ``fft_reb_done_t``
     - Pulse after the last beat of antenna 3, with the saturation count
   * - ``fft_ctl_busy``
     - out
     - 1
     - High from the cycle after a symbol's first input beat until the cycle after its done
       record, so the control unit keeps ``CARRIER`` locked

Normal operation
----------------

A symbol arrives as four antennas in the order 0, 1, 2, 3. Each antenna is N/2 beats on
consecutive cycles, and beat n carries ``sample[0]`` = x[n] and ``sample[1]`` = x[n + N/2] for
n = 0 to N/2 - 1. ``first`` is high on beat 0 and ``last`` on beat N/2 - 1 of every antenna.
Gaps of any length may separate antennas and symbols, and the next antenna may also follow on
the next cycle. ``fram_fft_meta`` must be valid from the first beat of antenna 0 to the last beat
of antenna 3. The unit samples it on the first beat of antenna 0.

Every input beat produces exactly one output beat, a fixed number of cycles later (see
`Latency`_), so the output repeats the input's pattern of beats and gaps. Output beat t of an
antenna (t = 0 to N/2 - 1) carries two bins in bit-reversed order: ``bin`` = k = bitrev(t) over
log2(N) - 1 bits, ``re[0]`` is bin k and ``re[1]`` is bin k + N/2. ``abs_slot``, ``sym``, ``ant``
and ``exponent`` are those of the symbol and antenna. ``fft_reb_done_valid`` is high for one
cycle exactly one cycle after the last beat of antenna 3, with the symbol's slot, symbol number,
exponent and saturation count.

The exponent e of a symbol means that the true transform is the output value times
2^(e - 3), where the true transform is the unnormalized DFT of the framer's samples,
Y[k] = sum over n of x[n] exp(-j 2 pi k n / N). The output carries ``RE_FRAC_W`` = 3 fraction
bits below the scale of the exponent, so e has the value that a 16-bit output of the same
level would carry.

Block floating point
--------------------

Input normalization
~~~~~~~~~~~~~~~~~~~

Let q be the position of the leading one of the 15-bit ``peak`` (2^q <= peak < 2^(q+1)), and q = 0
when the peak is zero. The input shift is s_in = 14 - q (0 to 14). Every input component is
shifted left and saturated: x'[n] = sat(x[n] x 2^s_in, 16). With a peak that is consistent with
the samples the saturation never acts, and the largest component of the symbol lies in
2^14 to 2^15 - 1.

Output shift and exponent
~~~~~~~~~~~~~~~~~~~~~~~~~

Let p be the position of the leading one of the 48-bit ``energy`` (2^p <= energy < 2^(p+1)), and
p = 0 when the energy is zero. Then

- e0 = floor((p - 17) / 2), an arithmetic shift right by one of p - 17,
- shift = min(max(e0 + s_in, 0), 15),
- e = shift - s_in, the exponent of the symbol.

Every output component is out = sat(rnd(v, shift), 19), where v is the component after the last
butterfly stage (see `Arithmetic`_). Because the stages work on 8 x', this equals the rounding
of a 16-bit output, sat(rnd(v / 8, shift), 16), carried three bits further.

Output level
~~~~~~~~~~~~

By Parseval the mean of abs(Y[k])^2 over all N bins of the four antennas is energy / 4 for every
FFT size, and the mean of abs(out)^2 before rounding is 64 energy / 4^(e + 1). With e = e0 this
lies in 2^21 to 2^23 (including 2^21, excluding 2^23) whatever the energy, so the output RMS over
all bins of the four antennas lies between -45.15 dBFS (included) and -39.13 dBFS (excluded).
Full scale here is a complex value of magnitude 2^18, so
dBFS = 10 log10(mean of abs(out)^2 / 2^36). The window is
6.02 dB wide because the exponent moves in steps of one bit, and its edges are multiples of
3.01 dB because only the leading-one position of the energy is used. No rule that scales by
powers of two can hold the level in a narrower window.

The level is fixed for the smallest allocation rather than for a full carrier. One RB of 256QAM
on an otherwise empty 4,096-point carrier puts all the energy into 12 bins, 25.3 dB above the
all-bin RMS, and the 256QAM corner point is 4.2 dB above the constellation's mean. At the top of
the window that corner lies at -9.6 dBFS in magnitude and -12.6 dBFS per component, so one RB
does not clip even when it reaches only one of the four antennas (6 dB more). At full load
(3,276 of 4,096 bins occupied) the output rounding noise (1/6 LSB^2 per RE) leaves a
quantization SNR of 72.0 to 78.0 dB on the occupied bins. The twiddle error of the five
twiddle stages of 4,096 points is at most 5 x 2^-29 of the signal power (-80.3 dB), so the
FFT keeps at least 71 dB of SNR on a full-band symbol (see `Accuracy against the exact DFT`_).

With consistent metadata the energy lies between peak^2 and 8 N peak^2, so shift is 5 to 13 and
the clamp never acts. A zero symbol (peak and energy zero) gets s_in = 14, shift = 5 and e = -9,
and all its outputs are zero.

Saturation count
~~~~~~~~~~~~~~~~

An output RE is saturated when sat() changes its real or imaginary part (or both). The count of
saturated REs over all N bins of the four antennas (at most 16,384) is reported in
``fft_reb_done.sat_count``. Bins outside the carrier's subcarriers are counted too.

Because the mean output power is below 2^23, a component reaches 262,143.5 only when its RE
carries more than half of the symbol's energy over all four antennas at 4,096 points, and almost
all of it at 2,048 points. It never does at 512 or 1,024 points. With metadata that matches the
samples, at most one RE per symbol saturates. A larger count means that the energy in
``fram_fft_meta`` is below the true energy of the samples.

Arithmetic
----------

The rules below define every output bit. Values are integers, rnd() and sat() are those of the
microarchitecture page, and no intermediate value can overflow its width (see `Widths`_), so a
model may use 64-bit integers throughout.

Stage numbering
~~~~~~~~~~~~~~~

Stages are numbered s = 1 to 12 as in the 4,096-point pipeline. An N-point transform with
L = log2(N) uses stages s0 = 13 - L to 12 (1 for 4,096, 2 for 2,048, 3 for 1,024 and 4 for 512).
Stage s combines samples at distance h = 2^(12 - s). Odd stages are the first half of a radix-2^2
pair and rotate by -j only. Even stages are the second half and multiply by twiddles. For an odd
L the first stage is even, and it then acts as a plain radix-2 stage.

Algorithm
~~~~~~~~~

Start from the array a[i] = 8 x'[i], i = 0 to N - 1, so every stage carries three fraction
bits below the input's LSB. For each stage s = s0 to 12, with
h = 2^(12 - s), split a into blocks of 2h elements. In block b (elements 2hb to 2hb + 2h - 1) and
for m = 0 to h - 1, with f = a[2hb + m] and g = a[2hb + m + h]:

1. u = f + g and v = f - g, exactly.
2. If s is odd and m >= h/2, v is replaced by -j v, that is (v_re, v_im) becomes (v_im, -v_re).
3. If s is even, let k1 = b mod 2. Then u = R(u, W(m k1 2^(s-2))) and
   v = R(v, W(m (k1 + 2) 2^(s-2))).
4. a[2hb + m] = u and a[2hb + m + h] = v.

For s = s0 there is only one block, so an even first stage has k1 = 0 and multiplies v by
W(m 2^(s-1)), which approximates 2^14 exp(-j 2 pi m / N). At s = 12 every twiddle index is zero
and W(0) is exactly 2^14, so the last stage has no multiplier.

After stage 12, a[i] holds bin bitrev_L(i) of the DFT of x'. The output beat t holds a[2t] as
``re[0]`` and a[2t + 1] as ``re[1]``, each after the output shift, and its ``bin`` field is
bitrev over L - 1 bits of t.

Twiddle multiply
~~~~~~~~~~~~~~~~

R(z, w) multiplies z by the twiddle w = (w_re, w_im) and rounds back to integers:

- R_re = rnd(z_re w_re - z_im w_im, 14)
- R_im = rnd(z_re w_im + z_im w_re, 14)

The two products of each part are summed at full precision before the single rounding.

Twiddle table
~~~~~~~~~~~~~

W(e) for e = 0 to 3,071 approximates 2^14 exp(-j 2 pi e / 4,096). It is built from one octant.
The table holds, for i = 0 to 512,

- C[i] = floor(2^14 cos(2 pi i / 4,096) + 1/2),
- S[i] = floor(2^14 sin(2 pi i / 4,096) + 1/2).

With o = floor(e / 512) and r = e mod 512:

.. list-table::
   :header-rows: 1

   * - o
     - w_re
     - w_im
   * - 0
     - C[r]
     - -S[r]
   * - 1
     - S[512 - r]
     - -C[512 - r]
   * - 2
     - -S[r]
     - -C[r]
   * - 3
     - -C[512 - r]
     - -S[512 - r]
   * - 4
     - -C[r]
     - S[r]
   * - 5
     - -S[512 - r]
     - C[512 - r]

The result equals floor(2^14 cos(2 pi e / 4,096) + 1/2) and -floor(2^14 sin(2 pi e / 4,096) + 1/2)
for every e. No scaled value lies closer than 2.3 x 10^-4 to a rounding tie, so any
double-precision evaluation gives the same table. ``rtl/fft/gen/gen_twiddle.py`` generates the
table as ``rtl/fft/pxo_fft_twiddle_rom.sv`` and checks the identity for all 4,096 indices.

Widths
~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - Bits per component
   * - Input x'
     - 16
   * - First stage input a = 8 x'
     - 19
   * - After stage s (butterfly and rotation)
     - 20 + s (21 to 32)
   * - Twiddle
     - 16 (C and S are 0 to 16,384)
   * - Product before rounding
     - 20 + s + 16
   * - Output
     - 19

After stage s every component is at most 2^(s + 18.5) in magnitude, because a value is a sum of
2^(s - s0 + 1) inputs of magnitude at most sqrt(2) 8 (2^15 - 1) times twiddles of magnitude at
most 1 + 2^-14.5, plus rounding errors below 2^12. That is below 2^(19 + s) with a margin of
29%.

Accuracy against the exact DFT
------------------------------

For an RE that is not saturated, the error err = out - Y[k] 2^-(e - 3) has three sources, all
expressed in output LSBs. Let R be the set of even stages s0 <= s <= 10 (the stages with
twiddles), n_R the number of stages in R, and S the sum of abs(a[n]) = 8 abs(x'[n]) over the
antenna's N samples.

- The output rounding adds at most 1/2 per component, with variance 1/12 per component.
- The rounding after the twiddle multiply of stage s adds at most 1/2 per component in units of
  a. It passes through 12 - s further butterfly stages, each of which sums two errors, so it
  reaches a bin as a sum of 2^(12 - s) errors. In output units that is at most
  2^(12 - s) sqrt(2)/2 2^-shift in magnitude and 2^(12 - s) / 6 4^-shift in variance.
- Each twiddle deviates from the exact value by at most 2^-14.5 in magnitude. The error it causes
  in one bin is at most 2^-14.5 S 2^-shift, and the error energy over all bins is at most 2^-29
  times the energy of the output.

The hard bound holds for every input and every component:

  abs(err) <= 1/2 + 1.001 x 2^-shift x (sum over s in R of 2^(12 - s) sqrt(2)/2 + n_R 2^-14.5 S)

The factor 1.001 covers twiddle magnitudes slightly above one. The RMS bound holds for
noise-like inputs, whose rounding errors are uniform and uncorrelated. The mean of abs(err)^2 over
the non-saturated REs of one antenna is at most

  1.25 x (1/6 + sum over s in R of 2^(12 - s) / 6 x 4^-shift + n_R 2^-29 P)

where P is the mean of abs(Y[k] 2^-(e - 3))^2 over the antenna. The factor 1.25 covers the statistical
spread of a mean over at least 256 REs, which is below 3% for uniform rounding errors. Tones,
impulses and other structured inputs have correlated rounding errors and are held to the hard
bound only. With a shift of 8 or more the internal rounding adds less than 3% to the 1/6 of
the output rounding. The twiddle term n_R 2^-29 P is a worst case. On a full-band symbol at the
top of the level window (P near 2^23 at 4,096 points) it is at most 0.08 LSB^2.

A component must saturate when its magnitude in Y[k] 2^-(e - 3) exceeds 262,143.5 by more than
the internal part of the hard bound, and must not when both components are below 262,143.5 by
more than that. In between, either result is correct.

Latency
-------

An output beat leaves a fixed number of cycles after its input beat. If input beat n of an
antenna is presented in cycle c, output beat n of that antenna is presented in cycle c + L.

.. list-table::
   :header-rows: 1

   * - N
     - L (cycles)
   * - 512
     - 293
   * - 1,024
     - 551
   * - 2,048
     - 1,069
   * - 4,096
     - 2,095

L is N/2 - 1 for the commutators, plus 3 for the input normalization, 2 for each odd stage,
6 for each even stage up to 10, 1 for stage 12 and 2 for the output rounding.

Pipeline
--------

The input stage counts the beats of each antenna, captures the metadata on the first beat of
antenna 0, finds the two leading-one positions in the next cycle and shifts the samples in the
cycle after, so the exponent is fixed three cycles after the symbol's first beat.

Each butterfly stage adds and subtracts its lane pair, rotates, and then passes the pair through
a commutator that pairs samples at distance h/2 for the next stage. Odd stages fold the -j into
the subtraction by swapping its operands, so they take one cycle. Even stages up to 10 have two
twiddle rotators, one per lane: lane 0 rotates the sum u and lane 1 the difference v. A rotator
registers the four products in one cycle and adds and rounds in the next, so no multiplier and
adder share a cycle. The twiddle index comes from the beat index, and the twiddle lookup takes
three cycles (octant fold, table read, unfold) while the butterfly result waits in two
registers.

The commutator after stage s has two delay lines of D = 2^(11 - s) words. The lower lane is
delayed by D before a switch, and the upper lane by D after it. The switch crosses the lanes in
the second half of every block of 2D beats, and a register follows it. Both lines have the same
delay, so they are built as one line whose word holds both lanes. Lines of 64 words and more
(stages 1 to 5) are two one-port ``pxo_ram_sp`` banks of D/2 words that alternate. Each cycle
one bank is written and the other is read, so a bank never sees a read and a write in the same
cycle. A word written in one cycle is read D - 1 cycles later and appears with the RAM's
one-cycle read latency. Shorter lines are flop shift registers.

.. list-table:: Delay-line memories
   :header-rows: 1

   * - Stage
     - D
     - Banks
     - Build
   * - 1
     - 1,024
     - 2 of 512 x 84
     - ``pxo_ram_sp`` on macros
   * - 2
     - 512
     - 2 of 256 x 88
     - ``pxo_ram_sp`` on macros
   * - 3
     - 256
     - 2 of 128 x 92
     - ``pxo_ram_sp`` on macros
   * - 4
     - 128
     - 2 of 64 x 96
     - ``pxo_ram_sp`` on macros
   * - 5
     - 64
     - 2 of 32 x 100
     - ``pxo_ram_sp`` in flops (below 4,096 bits)
   * - 6 to 11
     - 32 to 1
     - 
     - Flop shift registers, 104 to 124 bits wide

The delay lines hold data only. The control that travels with the data (valid, beat index,
antenna and a one-bit symbol tag) is not stored in them, because RAM contents are not reset.
Each commutator regenerates it with a timer that starts D cycles after the first beat of an
antenna reaches the switch, and a counter that replays the antenna's N/2 beats. Two symbol
records (slot, symbol, exponent, shift) are held in flops and selected by the tag, because at
most two symbols are in flight at once.

Reset and clear
---------------

``rst_n`` and ``ctl_dp_clear`` reset the beat counters, the symbol tag and records, the
commutator timers and pointers, the control pipeline and the saturation count. Symbols in flight
are dropped, and no beat or done of theirs leaves afterwards. The first beat may be presented in
the first cycle after either ends. Delay lines and data registers are not reset, and no output
depends on their contents before valid data has reached them.

``ctl_carrier_cfg.fft_size`` may change only while no beat is in flight, that is before the
first input beat or at least L cycles after the last one.

Checker
-------

``pxo_fft_chk`` is bound to the unit. It assumes the input rules of `Normal operation`_
(consecutive beats, ``first`` and ``last`` on the antenna boundaries, stable antenna, size and
metadata, and a peak and energy that match the samples) and asserts the following.

- Every output beat leaves exactly L cycles after its input beat, with the same antenna and the
  bit-reversed beat index as ``bin``, and no other output beat appears.
- The beats of an output antenna are consecutive and carry one exponent per symbol.
- ``fft_reb_done_valid`` pulses exactly in the cycle after the last beat of antenna 3, and never
  at another time, with a count of at most 4N.
- At most two symbols are in flight, and ``fft_ctl_busy`` is high exactly while one is and
  whenever a beat is in flight.

``pxo_fft_run_delay_chk`` asserts that a commutator timer never sees a second antenna start
while one is pending, and ``pxo_fft_rotate_chk`` that every rotator sum fits its stage width
after rounding, which is the no-overflow claim of `Widths`_.

Verification
------------

The unit test ``make test-fft_unit`` runs ``dv/unit/fft/fft_test.py``. It writes a stimulus of 72
symbols at all four sizes (noise at several levels, full-band and single-RB 256QAM through a
three-tap channel, single-RB and tone signals on one antenna only, tones on and between bins,
full-scale impulse, DC, alternation and random signs, and an all-zero symbol), sent back to back
or with random gaps between antennas and symbols. It also cuts a symbol with ``ctl_dp_clear``
and one with ``rst_n`` after two antennas, and sends the next symbol in the first cycle after
each. ``pxo_fft_tb`` replays the stimulus from random initial state with the checkers bound and
dumps every output beat and done. The script then checks each symbol: beat order and bins, the
exponent against the rule above, the output level window, the saturation count and saturated
values, the hard bound for every RE and the RMS bound for noise-like symbols. It also compares
every beat, the exponent and the saturation count bit for bit with the FFT of the bit-true model
(``fft_symbol`` in ``dv/model/pxo_model/fft.py``). It fails on any mismatch, a missing beat or
done, a beat of an unknown symbol, or a simulator error.
