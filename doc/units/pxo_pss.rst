pxo_pss
=======

``pxo_pss`` finds the primary synchronization signal (PSS) while a cell search runs. It shifts
the SSB to DC, low-pass filters and decimates the four antennas to 3.84 Msps (N/128 for FFT
size N), and correlates every decimated sample against the three PSS sequences on all four
antennas with 16 complex multiply-accumulates per clock. Each 128-tap correlation is formed as
four 32-tap partial sums, which are combined coherently under five frequency hypotheses and
then non-coherently over the antennas. A detector compares the 15 metrics of every sample with
a threshold scaled by the energy of the correlated samples and reports the peak of each detection with its vector
index, N_ID(2) and frequency hypothesis to the search sequencer in ``pxo_sss``.

This page gives every rule that changes an output bit, so that you can write a bit-true model
from the vectors of ``pxo_ingress`` and the register values alone. Cycle numbers count rising
edges. N is the FFT size from ``ctl_carrier_cfg``, S = 4,096 / N, D = N / 128 is the
decimation factor and ``N_RB`` is the carrier's RB count. ``rnd`` and ``sat`` are the rounding
and saturation of the microarchitecture page.

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_pss_mix``
     - Vector count from the start vector, SSB shift to DC on four complex multipliers
   * - ``pxo_pss_fir``
     - Polyphase decimating FIR, eight accumulators per antenna
   * - ``pxo_pss_fir_rom``
     - Generated coefficient table of the four FFT sizes
   * - ``pxo_pss_corr``
     - 128-sample delay line, 96-cycle correlation schedule, 16 complex MACs, partial sums
   * - ``pxo_pss_seq_rom``
     - Generated table of the three quantized PSS waveforms
   * - ``pxo_pss_comb``
     - Frequency hypotheses, squared magnitudes and the sum over antennas
   * - ``pxo_pss_mask``
     - Exclusion window test of the four entries for every decimated sample, one flag per
       N_ID(2)
   * - ``pxo_pss_det``
     - Window energy, threshold level and peak detector
   * - ``pxo_pss_pkg``
     - Widths, schedule constants and the structs between the submodules

The tables are written by ``rtl/pss/gen/gen_pss_tables.py``.

Ports
-----

.. list-table:: Ports of ``pxo_pss``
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
   * - ``ctl_dp_enable``, ``ctl_dp_clear``
     - in
     - 1 each
     - Datapath enable and the soft-reset clear
   * - ``ctl_carrier_cfg``
     - in
     - ``carrier_cfg_t``
     - FFT size, ``N_RB`` and ``SSB_CENTER``, stable while enabled
   * - ``ingress_fram_valid``, ``ingress_fram_vec``
     - in
     - 1, ``ant_vec_t``
     - The vectors of ``pxo_ingress``, the same ones the framer takes
   * - ``srch_pss_run``
     - in
     - 1
     - Level. A rising edge starts the unit, a low level stops it and drops its pipeline
   * - ``srch_pss_cfg``
     - in
     - ``pss_cfg_t``
     - N_ID(2) selection and threshold factor, sampled in the cycle ``srch_pss_run`` rises
   * - ``srch_pss_accept``, ``srch_pss_accept_id``
     - in
     - 1, 2
     - Pulse, the search has accepted a timing of this N_ID(2)
   * - ``srch_pss_excl``
     - in
     - ``srch_excl_t``
     - Exclusion windows of the search, each a valid bit, an N_ID(2) and a window start
   * - ``pss_srch_start_valid``, ``pss_srch_start``
     - out
     - 1, ``vec_idx_t``
     - Pulse when the start vector n0 is taken, with its index
   * - ``pss_srch_tick_valid``, ``pss_srch_tick``
     - out
     - 1, ``pss_tick_t``
     - Pulse when decimated sample j has been evaluated: n0 + jD and the best metric at j
   * - ``pss_srch_det_valid``, ``pss_srch_det``
     - out
     - 1, ``pss_det_t``
     - Pulse, a detection: PSS vector index, N_ID(2), hypothesis, peak metric and level
   * - ``pss_srch_rate_error``
     - out
     - 1
     - Pulse, a decimated sample arrived before the previous one's correlation could start

Start and vector count
----------------------

The unit counts the vectors of ``pxo_ingress`` from 0 at enable, as the framer does. The start
vector n0 is the smallest multiple of N at or after c + 32, where c is the number of vectors
that left ``pxo_ingress`` since enable before the first cycle in which ``srch_pss_run`` is
high. ``pxo_trk`` reloads
``NCO_FREQ`` from the same vector on. The index n0 is reported on ``pss_srch_start``, and the
search sequencer shows it in ``SRCH_START``. Vectors before n0 are ignored. Below, t = n - n0 (modulo 2^32) is the vector
count of vector n from the start, and x_a[t] is its sample on antenna a. Every accumulator,
delay line, average and detector state is cleared at the start.

Samples must arrive at the carrier's real rate, one vector per 3S clocks on average. The
correlator needs exactly 96 clocks per decimated sample, which is D vectors at that rate.

SSB shift
---------

The PSS occupies subcarriers 56 to 182 of the SSB. ``SSB_CENTER`` names the carrier subcarrier
of SSB subcarrier 120, the reference point of the SSB, so PSS element m (0 to 126) lies on
carrier subcarrier ``SSB_CENTER`` - 64 + m. The shift brings the PSS's middle element (m = 63,
carrier subcarrier ``SSB_CENTER`` - 1) to DC, so PSS element m lands on baseband subcarrier
m - 63 and the PSS spans -63 to +63 around DC.

- d = ``SSB_CENTER`` - 1 - 6 ``N_RB``, the distance in subcarriers from the carrier centre,
  as a signed integer.
- The phase step is u = (d S) mod 4,096 in units of 2^-12 turn, and the phase of vector t is
  k(t) = (t u) mod 4,096. Because n0 is a multiple of N, k is also (n u) mod 4,096 for the
  absolute index n.
- The quadrant is k >> 10, the table address k mod 1,024, and (C, S) comes from the shared
  cosine and sine table with the quadrant map of the ingress page.
- v_a[t] is x_a[t] times exp(-j 2 pi k / 4,096):

  - re = sat(rnd(x.re C + x.im S, 15), 16)
  - im = sat(rnd(x.im C - x.re S, 15), 16)

With ``SSB_CENTER.HALF`` set, ``pxo_trk`` shifts the NCO by 15 kHz from n0 on (see the
``pxo_trk`` page), so the vectors that reach the unit carry the SSB on the carrier grid at
``SSB_CENTER`` and the shift above is unchanged. The frequency hypotheses cover the carrier
offset only.

Decimation filter
-----------------

The filter is a real, symmetric FIR of L = 8D taps (32, 64, 128 and 256 for N = 512 to
4,096), with one coefficient set per FFT size. For i = 0 to L - 1, in double precision:

- w[i] = 0.54 - 0.46 cos(2 pi i / (L - 1)), a Hamming window,
- g[i] = w[i] sinc(2 f_c (i - (L - 1) / 2)) with sinc(x) = sin(pi x) / (pi x), sinc(0) = 1 and
  f_c = 2.76 MHz / (N x 30 kHz) = 23 S / 1,024,
- h[i] = floor(2^G g[i] / (sum of g) + 0.5) with G = 19 - log2(S), which is 16, 17, 18 and 19
  for N = 512 to 4,096.

The largest coefficient is below 2^15 for every size, and h[i] = h[L - 1 - i]. Decimated
sample j (j = 0, 1, 2, ...) is

  y_a[j] = sat(rnd(sum over i = 0 to L - 1 of h[i] v_a[jD - i], G - 1), 16)

with v_a[t] = 0 for t < 0, so the filter has a gain of two. The sum is exact (40 bits are
enough). y_a[j] represents time t = jD - (L - 1)/2, a delay of 4D - 1/2 vectors.

.. list-table:: Response of the filter (computed from the quantized coefficients)
   :header-rows: 1

   * - FFT size
     - Taps
     - Passband 0 to 1.925 MHz
     - Worst stopband from 3.57 MHz
   * - 512
     - 32
     - within 0.04 dB
     - -47.2 dB
   * - 1,024
     - 64
     - within 0.04 dB
     - -50.7 dB
   * - 2,048
     - 128
     - within 0.03 dB
     - -52.8 dB
   * - 4,096
     - 256
     - within 0.03 dB
     - -53.9 dB

The passband holds the 127 PSS subcarriers (up to 1.89 MHz) with a frequency offset of up to
35 kHz. The stopband starts where the carrier's own signal outside the SSB begins (120
subcarriers, 3.6 MHz, from the SSB centre), less the offset. The SSB subcarriers between the
PSS and 3.6 MHz are empty in the PSS symbol, so what the transition band folds onto the
PSS band is zero there.

The filter is polyphase. Each input vector t feeds the eight outputs j with jD - L < t <= jD,
and output j is complete at t = jD, so every vector costs 8 complex-by-real products per
antenna.

Correlation
-----------

The reference of N_ID(2) = u (0, 1 or 2) is the PSS of TS 38.211 section 7.4.2.2.1, d_u(m) for
m = 0 to 126, placed on baseband subcarriers m - 63 and sampled at 3.84 Msps from the first
sample of the useful part:

  c_u[n] = sum over m of d_u(m) exp(j 2 pi (m - 63) n / 128), n = 0 to 127

and quantized to 8 bits, q_u[n] = floor(6 c_u[n] + 0.5) for the real and the imaginary part
separately. The largest component is 111, and the mean of |q_u[n]|^2 over n and u is 4,569.

For each decimated sample j, antenna a, sequence u and part p = 0 to 3, the partial sum is

  P[a][u][p] = sum over i = 0 to 31 of y_a[j - 127 + 32p + i] conj(q_u[32p + i])

with y_a[j] = 0 for j < 0. It is exact (30 bits).

Frequency hypotheses
~~~~~~~~~~~~~~~~~~~~

Hypothesis h = -2 to 2 stands for a frequency offset of 15h kHz, which turns the phase by h/8 of
a turn per 32 decimated samples. The parts are turned back and added:

  C[a][u][h] = sum over p of R(P[a][u][p], (-h p) mod 8)

R(z, r) turns z by r eighths of a turn, exp(j pi r / 4), in two steps:

- When r is odd, z first becomes (rnd((re - im) 23,170, 15), rnd((re + im) 23,170, 15)), and r
  becomes r - 1.
- Then z is multiplied by j^(r/2): j (re + j im) = -im + j re, applied r/2 times.

The metric is

- Z[a][u][h] = sat(rnd(C[a][u][h], 8), 20) for the real and imaginary parts,
- M[u][h] = sum over a of (Z.re^2 + Z.im^2), unsigned, 43 bits.

Detector
--------

Window energy
~~~~~~~~~~~~~

E[j] = sum over a of (y_a[j].re^2 + y_a[j].im^2) is the energy of decimated sample j. The
threshold of sample j scales with the energy of the 128 samples that its correlation uses:

  W[j] = sum over i = 0 to 127 of E[j - i], with E[j] = 0 for j < 0.

W is exact (41 bits). Because the metric and its threshold see the same samples, a step of the
input power (a TDD switch, traffic in the SSB band) scales both alike and does not raise the
ratio between them.

Candidate and peak
~~~~~~~~~~~~~~~~~~

For each decimated sample j, the candidate is the largest M[u][h] over the allowed sequences
and h = -2 to 2. The metrics are visited with u ascending and h ascending from -2, and a later
one replaces the candidate only when it is strictly larger, so the earliest wins a tie.

Until the search accepts a timing, the allowed sequences are all three, or only the one that
``SRCH_CTRL.N_ID2`` fixes, and the factor is F = ``THR``, the 16-bit factor of ``SRCH_THR``.
The unit reports every detection in that time and does not narrow on its own. From the first
sample whose tick leaves after the cycle of ``srch_pss_accept`` on, the only allowed sequence
is ``srch_pss_accept_id`` and F = floor(``THR`` / 2). A peak window that is open at the accept
keeps its best. The search confirms later bursts with these detections inside a narrow
prediction window (see the ``pxo_sss`` page), where the lower factor keeps a faded burst and
still gives few false confirmations.

A metric of sequence u at sample j is also not allowed when ``srch_pss_excl`` holds a valid
entry of N_ID(2) u whose window contains v = n0 + (j - 131) D, the ``pss_at`` that a detection
with its best at j would report. With w the window start of the entry, the window contains v
when the 32-bit difference v - w, taken as unsigned, is at most 16D. The search moves w on by
one SSB period at a time, so that it names the image of the rejected burst whose window the
next candidates fall in (see the ``pxo_sss`` page). An excluded metric neither opens nor
extends a peak window, so an excluded candidate cannot hide a cell that follows it within 127
samples. A sample whose every allowed metric is excluded has no candidate, and its tick
carries ``metric`` 0, ``n_id2`` 0 and ``cfo_hyp`` 0.

The detector is armed from j = 256 on. While it is idle, a candidate at j opens a peak window
when 2^12 M > F W[j] and becomes the window's best. In the window, a candidate that is strictly
larger than the best replaces it, whatever its level. When 127 samples have followed the best
without a larger one, that is after sample j_pk + 127, the detection of the best is reported in
the cycle of the tick of j_pk + 127, and the detector is idle again, so a new window can open at
the next sample.

The window follows the best rather than the opening sample, because a strong PSS crosses the
threshold some samples before its correlation window holds it, when only its cyclic prefix and
the filter's tail have entered. A window of fixed length from the crossing would then close
before the true peak.

With noise alone, the mean of 2^12 M / W is close to 4,569 / 16 = 286, and M over four
antennas follows a chi-square law of eight degrees of freedom. The reset value of ``THR``,
0x0900 (2,304), is 8.06 times that mean, which keeps the false-alarm probability of one metric
near 6 x 10^-11. Half of it gives about 8 x 10^-5 per metric, or about 7 x 10^-3 over the 85
metrics of a prediction window. A PSS alone reaches 2^12 M / W = 36,552 at most, and a PSS at
an SNR of -3 dB in its band about a third of that.

The reset value of ``THR`` must meet the search target of the requirements (the design aims
at 0.4% misses). The false-alarm figure is set for the whole search, not for the detector: at
most one search in 1,000 ends ``FOUND`` on inputs without a cell, for each of noise alone, one
layer of downlink on a flat channel and on the 300 ns channel, and a terminal's own uplink in
the uplink symbols of a TDD pattern. A figure for the first detection alone cannot be met by
a detector that combines the antennas non-coherently, because one layer of traffic or the
terminal's own uplink puts one waveform on all four antennas, and the combined metric then
has the tail of two degrees of freedom rather than eight. Such an input gives a first
detection within two periods at every factor that meets the search target. The search
therefore accepts the strongest detection of a full SSB period rather than the first one,
confirms it over the later bursts, checks its SSS and PBCH DMRS metrics, and goes back to
acquisition with that timing excluded when the checks fail (see the ``pxo_sss`` page).

The reset value was chosen from ``make model-search-threshold``, which repeats the 200 searches
of the target at four factors. On the fading channel 0x0900 found 200 of 200, 0x0A00 199,
0x0B00 191 and 0x0C00 176. On noise alone and on four-layer traffic the first detection is
rare at every factor. On one layer of traffic or on a terminal's own uplink it is not, and
the search-level figure depends on the end checks of ``pxo_sss``.

Detection report
~~~~~~~~~~~~~~~~

A detection of best sample j_pk, sequence u and hypothesis h reports:

.. list-table:: ``pss_det_t``
   :header-rows: 1

   * - Field
     - Value
   * - ``pss_at``
     - n0 + (j_pk - 131) D modulo 2^32, the vector index of the first useful sample of the PSS
       symbol. The correlation starts at y[j_pk - 127], and the filter delays by 4D - 1/2
       vectors, rounded down to 4D
   * - ``n_id2``
     - u
   * - ``cfo_hyp``
     - h, signed, -2 to 2
   * - ``metric``
     - M[u][h] at j_pk, 43 bits
   * - ``level``
     - W[j_pk], 42 bits

``pss_tick_t`` carries ``at`` = n0 + jD modulo 2^32, the candidate's metric and its u and h.
The sequencer uses ``at`` as the progress of the unit: a detection always comes with the tick
that is 258D vectors after its ``pss_at``.

Pipeline
--------

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Work
   * - Mix
     - Phase and table read, quadrant map, four complex products, rounding (four cycles)
   * - Filter
     - Coefficient read of the eight phases, 64 products, eight accumulators per antenna, output
       rounding (four cycles)
   * - Correlate
     - Delay-line shift, then 96 issue cycles of 16 complex products each, adder tree and part
       accumulation (five cycles)
   * - Combine
     - Five cycles per antenna and sequence, one hypothesis each: odd-turn products, rounding,
       quarter turns, sum, squares and the sum over antennas
   * - Detect
     - Sample energy, window energy, exclusion windows, candidate, threshold compare, peak
       window, report

The correlator issues cycle s = 0 to 95 of a decimated sample as group g = s / 8 (u = g / 4,
a = g mod 4) and chunk c = s mod 8: taps 16c to 16c + 15 of antenna a against q_u, so part
p = c / 2 ends on the odd chunks. A decimated sample that arrives while the previous one is
still being issued waits in a one-entry buffer. One that finds the buffer full is dropped and
pulses ``pss_srch_rate_error``, and the sequencer ends the search. The delay line shifts only
when a pass starts, so the pass always sees samples j - 127 to j.

The filter takes one vector in one cycle and needs at least three cycles between vectors, which
the sample rate of any FFT size gives.

The feed may come in bursts as long as the correlator keeps up. For every k >= 1, any k + 1
consecutive decimated samples must leave the filter at least 96 (k - 1) + 8 cycles apart, first
to last. Then each sample finds the buffer free. The real rate on average is not enough: a feed
that holds back vectors and then sends them three cycles apart fills the buffer within three
decimated samples.

Checks
------

``pxo_pss_chk`` checks that the start vector index is a multiple of N, that ticks come in order
and one per decimated sample, that no tick or detection leaves while ``srch_pss_run`` is low,
that a detection's ``pss_at`` follows from its tick, that ``srch_pss_accept`` pulses only while
the unit runs, that a detection has a sequence that ``SRCH_CTRL.N_ID2`` allows, and
``srch_pss_accept_id`` when the tick of its best sample (``pss_at`` + 131D) is at or after the
first tick that left after the accept, that no detection's ``pss_at`` lies in a valid window
of ``srch_pss_excl`` of its N_ID(2) (checked against the entries held in the cycle of the
report), that the last metric of a decimated sample comes at least five cycles after its
first, when the exclusion flags of that sample are ready, that the vectors come at least three
cycles apart while the unit runs, and that the hypothesis is -2 to 2.

Special cases
-------------

- ``srch_pss_run`` low, a disable or the soft-reset clear drop every sample in the pipeline
  and every open window. No detection is reported for them.
- A PSS that falls in the first 256 decimated samples after the start is not detected, because
  the detector is not armed. The search waits for the next burst.
- A window still open when the unit is stopped is lost.
