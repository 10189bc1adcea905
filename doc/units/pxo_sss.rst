pxo_sss
=======

``pxo_sss`` runs the cell search. It starts ``pxo_pss``, hands the strongest PSS detection of
each round to ``pxo_trk`` for the acquisition loads, predicts each later burst one SSB period
ahead and
confirms it by its PSS, and reads the four SSB symbols of every confirmed burst from the
resource-element buffer. It detects the SSS over the 336 N_ID(1) hypotheses coherently against
the channel of the PSS symbol, correlates the PBCH DMRS over the 8 SSB-index hypotheses, and
accumulates both metrics over the bursts. A search ends ``FOUND`` only on a cell whose SSS and
PBCH DMRS metrics both pass their checks, and an acquisition that fails them is excluded while
the search goes back to acquisition. The results (PCI, SSB index, CFO and timing offset)
are in the search registers, and ``IRQ_STATUS.SEARCH_DONE`` is raised at the end. It also holds
the register block of the search window and aligns the absolute slot counter of ``pxo_ctl``.

This page gives every rule that changes a result, so that you can write a bit-true model from
the REB contents, the detections of ``pxo_pss`` and the register values. The symbols N, S, D
and ``rnd`` are those of the ``pxo_pss`` page. T = 30 N P is the SSB period in vectors, with P
the period in ms, and CP = 9N/128 is the normal cyclic prefix.

Ports
-----

.. list-table:: Ports of ``pxo_sss``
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
     - Datapath enable and the soft-reset clear. A clear or a disable aborts a search
   * - ``ctl_carrier_cfg``
     - in
     - ``carrier_cfg_t``
     - FFT size, ``N_RB``, ``SSB_CENTER`` and its ``HALF`` bit
   * - ``ctl_fram_cfg``
     - in
     - ``fram_cfg_t``
     - The effective back-off B, for the rotation of the PBCH DMRS
   * - ``ctl_ingress_cfg``
     - in
     - ``ingress_cfg_t``
     - ``NCO_FREQ``, the base of the NCO load
   * - ``ctl_win_req[WIN_SRCH]``, ``win_ctl_rsp[WIN_SRCH]``
     - in, out
     - ``win_req_t``, ``win_rsp_t``
     - The search register window
   * - ``ctl_srch_idle``
     - in
     - 1
     - The descriptor queue and the in-flight table are empty and no soft reset runs
   * - ``srch_ctl_busy``
     - out
     - 1
     - A search runs. ``pxo_ctl`` refuses descriptor pushes while it is high
   * - ``srch_ctl_done``
     - out
     - 1
     - Pulse, sets ``IRQ_STATUS.SEARCH_DONE``
   * - ``srch_ctl_slot_valid``, ``srch_ctl_slot``
     - out
     - 1, ``abs_slot_t``
     - Pulse, load the number of the next slot to start. With ``srch_ctl_done`` it is the
       slot alignment, otherwise it acts as a write of ``ABS_SLOT`` would
   * - ``srch_pss_run``, ``srch_pss_cfg``
     - out
     - 1, ``pss_cfg_t``
     - Run level and configuration of ``pxo_pss``
   * - ``srch_pss_accept``, ``srch_pss_accept_id``
     - out
     - 1, 2
     - Pulse, the round has accepted a timing of this N_ID(2), so ``pxo_pss`` narrows to it
   * - ``srch_pss_excl``
     - out
     - ``srch_excl_t``
     - The exclusion entries that apply in the current round, index 0 to 3 as in the list:
       ``valid``, ``n_id2`` and ``start``, the window start w of the entry (see `Exclusion`_).
       Registered, and no entry is valid while the search does not run
   * - ``srch_trk_hold``
     - out
     - 1
     - Equal to ``srch_ctl_busy``, holds the tracking loops
   * - ``trk_srch_load_open``
     - in
     - 1
     - An NCO load of ``pxo_trk`` is still open, the search start waits
   * - ``pss_srch_*``
     - in
     - 
     - Start, tick, detection and rate error of ``pxo_pss``
   * - ``srch_trk_acq_valid``, ``srch_trk_acq``
     - out
     - 1, ``srch_acq_t``
     - The accepted detection of the round at its image p^, for the acquisition loads of
       ``pxo_trk``
   * - ``srch_trk_regrid_valid``, ``srch_trk_regrid``
     - out
     - 1, ``grid_load_t``
     - Grid restart requested after a confirmation or at the end of the search
   * - ``srch_trk_align_valid``, ``srch_trk_align``
     - out
     - 1, ``srch_align_t``
     - Pulse with the final grid restart of a found cell: its vector a_f, h and f_frac
   * - ``srch_trk_unshift``
     - out
     - 1
     - Pulse, a search with ``SSB_CENTER.HALF`` set has decided to end ``NOT_FOUND``
   * - ``trk_srch_unshift_valid``, ``trk_srch_unshift_at``
     - in
     - 1, ``vec_idx_t``
     - The load of ``pxo_trk`` that takes the shift out has been issued, with its vector e
   * - ``fram_trk_sym_valid``, ``fram_trk_sym``
     - in
     - 1, ``fram_sym_start_t``
     - Symbol starts of the framer, to find the slot number of a burst
   * - ``reb_sym_table``
     - in
     - ``reb_sym_table_t``
     - Written flags and slot numbers of the REB symbols
   * - ``srch_dmrs_rd_valid``, ``srch_dmrs_rd_sym``, ``srch_dmrs_rd_sc``
     - out
     - 1, ``SYM_W``, ``SC_W``
     - Read request on the REB read port of ``pxo_dmrs``, which ``pxo_top`` hands to the search
       while ``srch_ctl_busy`` is high, and its responses for ``REB_RD_LAT`` cycles after
   * - ``dmrs_srch_rd_ready``, ``dmrs_srch_rd_valid``, ``dmrs_srch_rd_data``
     - in
     - 1, 1, ``re_vec_t``
     - Accept and data of that port, with the REB read latency

Search sequence
---------------

A search is started by a write of ``SRCH_CTRL`` with ``START`` set, with the number of bursts B
(2 to 15), the period P, the N_ID(2) selection and the number of restarts R
(``MAX_RESTARTS``, 0 to 15). It runs in rounds k = 0 to at most R. Each round watches one full
SSB period and accepts its strongest detection, confirms that timing over the following
bursts and applies the end checks. A round whose window holds no detection fails without an
exclusion. A round that fails its end checks is rejected: its timing
and N_ID(2) are excluded from the next round, and from every later round once they have been
rejected twice, and the search goes back to acquisition. A false acquisition therefore costs
time and never gives a wrong cell. The search runs, and ``srch_ctl_busy`` is high, from the
start until the slot alignment of a found cell or until the search ends without one.

Acquisition
~~~~~~~~~~~

``pxo_pss`` is started and reports the start vector n_k of the round. ``srch_pss_run`` rises
in the cycle after the ``START`` write, or later while an NCO load of ``pxo_trk`` is still open
(see the search start of the ``pxo_trk`` page). ``srch_ctl_busy`` and ``srch_trk_hold`` rise in
the cycle after the write. Until the round accepts a timing, ``pxo_pss`` reports the detections
of every allowed sequence at the full threshold factor, and it drops every candidate that the
exclusion list covers (see `Exclusion`_), so an excluded candidate neither opens nor extends
a peak window.

The acquisition window of round k closes with the first tick whose ``at`` is at or after
n_k + T + 383D. Its detections are those that come with a tick before the closing tick. Each
detection comes with the tick 258D after its ``pss_at``, and the detector is armed from
decimated sample 256, so the window covers every ``pss_at`` from n_k + 125D to
n_k + 124D + T, one full period. A detection that comes with the closing tick is not in it. The best detection of the window is
the one with the largest M / W (``metric`` / ``level`` of ``pss_det_t``), compared exactly as
M_a W_b > M_b W_a, the earlier one winning a tie. A window that closes without a detection
fails round k with nothing to exclude. When k < R the search returns to acquisition as after a
rejected round (see `Return to acquisition`_) without a change of the exclusion list, and when
k = R it ends ``NOT_FOUND``. A cell whose every burst of one period has faded below the factor
is therefore looked for again in the next round.

In the cycle of the closing tick, with a = its ``at`` and p_0, u and h the ``pss_at``, ``n_id2``
and ``cfo_hyp`` of the best detection, the round accepts the timing:

- p^ = p_0 + T when p_0 + T >= a (as a signed 32-bit difference), otherwise p^ = p_0 + 2T,
  the first image of the detection that has not yet been received,
- ``srch_pss_accept`` pulses with u, and from then on ``pxo_pss`` allows only u and uses half
  the factor (see the ``pxo_pss`` page),
- ``srch_trk_acq`` carries ``pss_at`` = p^, u and h to ``pxo_trk``, which loads the NCO and the
  grid from p^ + 4N + 27N/128 on (see the acquisition section of the ``pxo_trk`` page). That
  vector is at least 4N after a, so the load is always early enough.

``SRCH_ACQ_AT`` and ``SRCH_ACQ_METRIC`` take p_0 and bits 42:11 of its M in the next cycle.

Confirmation
~~~~~~~~~~~~

Bursts b = 0 to B - 1 follow. Each burst has a reference r_b, the vector of its PSS. Burst 0
is predicted at p^ and burst b >= 1 at p_b = r_(b-1) + T. A detection confirms a burst
when its ``n_id2`` is u and the signed 32-bit difference ``pss_at`` - p_b lies in -8D to 8D.
The first such detection gives p'_b, and every other detection is ignored. After the
acceptance, ``pxo_pss`` detects only u and with half the threshold factor, so a faded burst is
still confirmed inside this narrow window.

If the tick with ``at`` at or after p_b + 272D arrives before a confirmation, burst b is
missed, and r_b = p_b. A missed burst is skipped: the grid is not restarted, nothing is
processed, and the search goes on with burst b + 1. A confirmed burst has r_b = p'_b.

On each confirmation, ``pxo_sss`` asks ``pxo_trk`` for a grid restart at vector
p'_b + 5N + 36N/128 as symbol 7, which is the cyclic prefix of the symbol five after the PSS.
The NCO is not changed. The SSB of burst b itself was transformed on the grid of the previous
load, and the restart lies one symbol +/- 8D after the end of its last symbol (symbol 5), so
an early confirmation cuts symbol 6 and a late one the cyclic prefix of symbol 7, neither of
which the search uses.

The framer takes one grid restart at a time, so ``pxo_sss`` keeps the vector v of the last
grid restart of the search: its own requests and the acquisition restart p^ + 4N + 27N/128
that ``pxo_trk`` issues for it. A restart is open until the first tick with at - v > 0 (as a
signed 32-bit difference). A confirmation restart or the final restart (with its
``srch_trk_align``) that falls while a restart is open is held, and it is requested, unchanged,
in the cycle of that tick. Every burst 0 is held in this way, because its confirmation comes
before the acquisition restart, and so is the final restart of a round that passes before a
tick has passed the restart of its burst B - 1. A return to acquisition or
the end of the search drops a held request.

Burst 0 lies before the acquisition load takes effect, so it is confirmed but never
processed. A confirmed burst b >= 1 is handed to the burst processor when the framer has
reported the span of its predicted PSS symbol (see below) by the cycle of the confirmation and
the processor is idle in that cycle. Otherwise the burst is dropped. A dropped burst keeps its
grid restart and its reference but is not processed.

Burst processing
~~~~~~~~~~~~~~~~

The grid places the PSS of every burst on symbol 2 of a slot. The PSS symbol of burst b is the
framer's symbol 2 whose span starts at vector p_b - CP, and ``pxo_sss`` takes its slot number
from ``fram_trk_sym``. After the confirmation, the processor waits until the symbol table shows
symbols 2 to 5 of that slot written with that slot number. If it still waits in the cycle of
the tick with ``at`` at or after p'_b + 2,048D (16N vectors, about a slot after the PSS), the
burst is dropped. Otherwise the processor reads them from the REB, runs the SSS and PBCH DMRS
passes below, and then updates the accumulated metrics. A dropped burst leaves the accumulated
metrics unchanged, because nothing is accumulated before all four symbols are there.

Bursts are processed in order, so a round of B bursts accumulates at most B - 1 SSBs. A
processed burst is the first processed burst of its round when no earlier burst of the round
has been processed, so every round accumulates from zero.

End checks
~~~~~~~~~~

The bursts of a round end when burst B - 1 has been missed, dropped or processed and no earlier
burst is still being processed. The round passes when all three checks hold for the results of
its last processed burst, and fails otherwise:

- at least one burst of the round has been processed,
- the SSS share, 21 S(n) > sum over n' = 0 to 335 of S(n'),
- the PBCH share, 16 T(ī) > 3 x (sum over i = 0 to 7 of T(i)),

with n the final N_ID(1), ī the final DMRS hypothesis, and S and T the accumulated metrics of
the round, all compared exactly (T(i) saturated as accumulated, their sum exact). The winner of
the SSS must hold more than 1/21 of the total SSS metric, and the winning DMRS hypothesis more
than 3/16 of the total PBCH metric, which is 1.5 times the mean over the hypotheses. A round
that passes goes on to the results and the slot alignment below. A round that fails is
rejected (see `Return to acquisition`_) when k < R, and the search ends ``NOT_FOUND`` when
k = R.

False pass under noise
~~~~~~~~~~~~~~~~~~~~~~

With noise alone, each X_b(n) is close to a circular Gaussian of one variance for every n,
because the 336 SSS sequences are nearly orthogonal and the 127-term sum is long. After K
processed bursts each S(n) then follows a Gamma law of shape K and one scale, so the share of
one hypothesis, S(n) / sum S, follows a Beta law of parameters K and 335K. In the same way each
W is a circular Gaussian, and T(i) is a sum of 96K exponentials (24 blocks and four antennas a
burst), so T(i) / sum T follows a Beta law of parameters 96K and 672K. T restarts when n_b
changes, which under noise it often does, so the K of the PBCH figure is the number of trailing
bursts with the same n_b, and mostly 1. With I_x the upper tail of the Beta law, the
probability that some hypothesis passes is at most

  P_SSS(K) = 336 x I(1/21; K, 335K),  P_PBCH(K) = 8 x I(3/16; 96K, 672K).

.. list-table:: False pass of the end checks under noise (union bound, exact Beta tails)
   :header-rows: 1

   * - K
     - P_SSS
     - P_PBCH, independent antennas
     - P_PBCH, one waveform on four antennas
   * - 1
     - 2.7 x 10^-5
     - 1.1 x 10^-5
     - 6.9 x 10^-2
   * - 2
     - 7.0 x 10^-11
     - 1.5 x 10^-10
     - 3.4 x 10^-3
   * - 3
     - 2.0 x 10^-16
     - below 10^-15
     - 1.9 x 10^-4

The two metrics come from different resource elements, so a round on noise passes both with
at most about 3 x 10^-10 at K = 1, and a search of R + 1 rounds at most R + 1 times that. When
one waveform reaches all four antennas (one layer of downlink on a flat channel, or the
terminal's own uplink), the antennas add no degrees of freedom, and T(i) / sum T follows a Beta
law of parameters 24K and 168K (last column). The SSS is combined coherently over the antennas
with the channel of the PSS symbol, and its figure stays close to the one above, so such an
input passes a round with about 2.7 x 10^-5 x 6.9 x 10^-2 = 1.9 x 10^-6 at K = 1. The
search-level figure (at most one search in 1,000 ends ``FOUND`` on inputs without a cell) is
set on the ``pxo_pss`` page and is measured on the search model, not taken from this bound.

A cell at an SNR of -3 dB gives about 2.2 times the mean over the hypotheses on its DMRS
hypothesis without fading (an estimate from the six-RE coherent sum of a block), against the
1.5 of the check, and its SSS stands about 5 dB above the SSS share on one burst. On a fading
channel a true cell can still fail a round (the SSS share fails more often than its N_ID(1)
decision is wrong), which is why a first rejection excludes its timing from the next round
only. The miss of the end checks on the fading channel of the search target is measured on the
search model.

Return to acquisition
~~~~~~~~~~~~~~~~~~~~~

In the cycle in which round k with k < R fails its end checks, or closes its acquisition window
without a detection, the search goes back to acquisition:

- after failed end checks, the rejection (x, u), with x = r_(B-1) the reference of the last
  burst of the round and u the accepted N_ID(2), updates the exclusion list (see
  `Exclusion`_). An empty acquisition window leaves the list as it is,
- ``SRCH_STATUS.STATE`` reads ``ACQUIRE`` and ``SRCH_STATUS.BURSTS_SEEN`` reads 0 from the
  next cycle (it counts the confirmed bursts 0 to B - 1 of the round, not the acceptance), and ``SRCH_STATUS.RESTARTS`` reads k + 1,
- the burst processor is cleared, so round k + 1 accumulates its metrics from zero,
- ``srch_pss_run`` falls in the next cycle and rises again in the cycle after the first cycle
  in which ``trk_srch_load_open`` is low, so it is low for at least one cycle.

The rise of ``srch_pss_run`` restarts ``pxo_pss``, which reports the start vector n_(k+1) of
the new round and again detects all allowed sequences at the full factor until the round
accepts a timing. The same rise makes ``pxo_trk`` issue its search-start load, so the NCO
returns to W_0 (``NCO_FREQ`` and, with ``SSB_CENTER.HALF``, the half-subcarrier shift) from
n_(k+1) on, and the detector's five hypotheses are centred on the carrier again rather than on
the rejected offset. ``pxo_sss`` requests no grid restart at the return. The grid keeps the last
restart of the rejected round until the acquisition load of the next round, which restarts it.
The slots that start in between carry provisional numbers, and no descriptor can be pushed
while the search runs. ``srch_trk_hold`` stays high through the return, so the FLL and the DLL
stay held for the whole search. The return is the only restart of ``pxo_pss`` within a search.

Exclusion
~~~~~~~~~

The exclusion list holds four entries, index 0 to 3, each with a N_ID(2) u, a window start w
and a strike count s of 1 or 2. It is emptied at ``START``. A rejection (x, u) of round k is
written as follows:

- When entries of the same u hold x in their window, that is (x - w) mod 2^32 <= 16D, the
  lowest-index one takes the strike: its s becomes 2 and its w becomes x - 8D. Other matching
  entries are left as they are.
- Otherwise (x - 8D, u, 1) is written into the lowest-index free entry. When none is free it
  is written over the entry with s = 1 whose last write is the oldest, and only when all four
  have s = 2 over the entry whose last write is the oldest. A second strike is a write, so it
  makes its entry the newest.

An entry with s = 2 excludes in every later round. An entry with s = 1 excludes only in round
k + 1, the round right after its rejection.

Each entry's w is moved on one image at a time: at every tick whose ``at`` lies T/2 + 8D or
more after w (as a signed 32-bit difference), w becomes w + T modulo 2^32. A candidate of
``pxo_pss`` for sequence u' whose ``pss_at`` would be v is excluded in round k when an entry
that excludes in round k has u = u' and (v - w) mod 2^32 <= 16D. ``pxo_pss`` applies this to
every metric before its peak detector, for v = n_k + (j - 131)D at decimated sample j (see the
``pxo_pss`` page), so an excluded candidate is never a detection. On indices that do not wrap,
this is the confirmation window around every image of the rejected burst one period apart,
((v - x) mod T) <= 8D or >= T - 8D. The 32-bit form is the rule, because 2^32 is not a
multiple of T and a search may last more than 2^32 vectors. The move happens about 131D before
the candidates pass the midpoint between two images, which changes no exclusion because every
excluded candidate lies within 8D of an image.

The exclusion suppresses a source whose peak recurs at the same vector (within 8D) from period
to period, and a true cell that fails one round through fading is tried again one round
later. A data-like source (one layer of traffic, or the terminal's own uplink) peaks at a new
vector in every period, so it is rarely struck twice and can be acquired again in a later
round, and outside the 17 excluded samples it can still hide a cell that follows it. The end
checks still keep it from giving a wrong cell, so it costs rounds, not a wrong result.
Rejected entries are the ``srch_pss_excl`` port of ``pxo_pss``.

Deadline
~~~~~~~~

A round ends at most about B + 2 periods after its start vector: the acquisition window of one
period and 383D, up to two periods to p^, the B - 1 later bursts, and the drop deadline of the
last burst. A search therefore ends within (R + 1)(B + 3) + 1 periods of the start vector of its
first round, the last period being the wait for the slot alignment of a found cell.

Results and end
~~~~~~~~~~~~~~~

When a round passes its end checks, the results are computed and ``pxo_sss`` asks for the
final grid restart (see `Slot alignment`_), held while a restart is open (see `Confirmation`_).
``pxo_pss`` is stopped in the cycle of that request. The search keeps running
until the framer reports the span of that restart. In the cycle after that report the slot
counter is loaded, ``srch_ctl_done`` pulses, and the status reads ``FOUND`` with the result
registers written. Slots that start during the wait carry provisional numbers, but no
descriptor can be pushed while the search runs, so the first descriptor that firmware pushes
after ``SEARCH_DONE`` meets the aligned slot numbers, and it can be for the first aligned slot.

A search that ends ``NOT_FOUND`` pulses ``srch_ctl_done`` in the cycle the status changes. The
burst processor stops whenever the search does not run, so such a search leaves no read
behind.

With ``SSB_CENTER.HALF`` set, the NCO still carries the 15 kHz shift of the search when the
search decides to end ``NOT_FOUND`` (when the last round closes its acquisition window without
a detection or fails its end checks, or on a rate error). ``pxo_pss`` is
stopped in that cycle, and ``srch_trk_unshift`` asks ``pxo_trk`` to take the shift out from a
vector e that it names (see the ``pxo_trk`` page). The search keeps running until the framer
reports a span of symbol 0 that starts at or after e, and the status changes to ``NOT_FOUND``
with ``srch_ctl_done`` in the cycle after that report. Pushes stay refused until then, so no
slot with a shifted vector can be given a descriptor. A return to acquisition keeps the shift.

Register values
~~~~~~~~~~~~~~~

A ``START`` that is taken sets every field of ``SRCH_STATUS`` except ``STATE`` (which reads
``ACQUIRE``) to zero, and zeroes ``SRCH_START``, ``SRCH_ACQ_AT``, ``SRCH_ACQ_METRIC`` and the
result registers. The result registers are ``SRCH_PCI``, ``SRCH_CFO``, ``SRCH_CFO_PARTS``,
``SRCH_T_OFF``, ``SRCH_PSS_AT``, ``SRCH_SSS_METRIC`` and ``SRCH_PBCH_METRIC``. They are written
only at ``FOUND`` and read zero at ``NOT_FOUND`` and after an abort. ``SRCH_START`` takes n_k
at the start of every round, so it names the start vector of the current round, and at
``FOUND`` that of the round that passed. ``SRCH_ACQ_AT`` and ``SRCH_ACQ_METRIC`` keep the last
accepted detection, also of a rejected round, at ``NOT_FOUND`` and after an abort.

``STATE`` reads ``CONFIRM`` from the cycle of ``srch_pss_accept`` on. ``SRCH_START`` changes
in the cycle after ``pxo_pss`` reports the start vector, so after a return it names the
previous round until then. While a search with ``SSB_CENTER.HALF`` waits for the unshift before
it ends ``NOT_FOUND``, ``STATE`` keeps the value it had when the search decided to end. An abort
keeps every field of ``SRCH_STATUS`` but ``STATE`` and keeps ``SRCH_START``, and an abort in the
cycle of a return takes precedence over the return, so ``RESTARTS`` keeps k.

SSB resource elements
---------------------

The search works on 16-bit values. At its input the unit shifts each component of a 19-bit REB
value right arithmetically by ``RE_FRAC_W`` (3), which rounds towards minus infinity, and
uses only the result. The result lies in -32,768 to 32,767, so -32,768 can reach the search
for an RE next to negative full scale.

Y_a[l][k] is that 16-bit value (exponents ignored) of antenna a in SSB symbol
l (framer symbol 2 + l) and SSB subcarrier k (0 to 239), which is carrier subcarrier
``SSB_CENTER`` - 120 + k. The FFT normalizes every symbol to the same output level, so the
mantissas of different symbols and bursts carry comparable weight. The reads of one burst are
the 127 PSS and 127 SSS REs (k = 56 to 182 in symbols 0 and 2), the 144 PBCH DMRS REs, and the
PSS and DMRS REs of the about 32 subcarriers of the coarse phase.

SSS detection
-------------

With u the acquired N_ID(2) and d_u(m) the PSS of TS 38.211 section 7.4.2.2.1, for m = 0 to 126:

- H_a[m] = Y_a[0][56 + m] d_u(m), the channel seen by the PSS,
- G[m] = sat(rnd(sum over a of Y_a[2][56 + m] conj(H_a[m]), 15), 20) for the real and the
  imaginary part, the product taken at full precision.

For each N_ID(1) = n from 0 to 335, with s_n(m) the SSS of TS 38.211 section 7.4.2.3.1 for
N_ID = 3n + u:

- X_b(n) = sum over m of s_n(m) G[m], exact,
- S_b(n) = min(X.re^2 + X.im^2, 2^40 - 1), exact and not rounded,
- S(n) = sum over the processed bursts of S_b(n), saturating at 2^40 - 1.

S_b keeps every bit because the REB holds the SSB near the all-bin RMS of the ``pxo_fft`` page
(2^7.5 to 2^8.5). A cell at an SNR of -3 dB then gives G of about 8 and X of about 1,000 on its
N_ID(1), so S_b is about 2^20, and the noise of the other hypotheses gives S_b of about 10^3.
A rounding by 2^16 would leave the noise hypotheses at 0 or 1, and a share check on such
values passes a burst without any SSS.

After burst b, n_b is the n with the largest S(n), the lowest n winning a tie. The combination
is coherent over the antennas, because each antenna's term is turned by the same common phase,
and non-coherent over the bursts. A residual frequency offset turns X but does not reduce it.

PBCH DMRS
---------

With N_ID = 3 n_b + u and v = N_ID mod 4, the 144 DMRS REs of TS 38.211 section 7.4.3.1 are
taken in this order, index m = 0 to 143:

- symbol 1, k = v + 4i for i = 0 to 59,
- symbol 2, k = v + 4i for i = 0 to 11, then k = 192 + v + 4i for i = 0 to 11,
- symbol 3, k = v + 4i for i = 0 to 59.

For each SSB-index hypothesis i from 0 to 7, c is the Gold sequence of TS 38.211 section 5.2.1
with c_init = 2^11 (i + 1)(floor(N_ID / 4) + 1) + 2^6 (i + 1) + (N_ID mod 4), and
rho_i(m) = (1 - 2c(2m)) + j (1 - 2c(2m + 1)). The 144 REs form 24 blocks of six
consecutive m (two RBs of one symbol each). RE m is RE j = m mod 6 of its block and lies 4j
subcarriers above the first RE of the block.

The FFT window starts B samples before the end of the cyclic prefix, which turns subcarrier k
by -2 pi k B / N. Across a block that is a slope of 4B/N turn per DMRS RE, 0.7 turn over the
block at half the cyclic prefix of FFT size 512, so every RE is first turned back by
4jB/N turn, relative to the first RE of its block:

- B is the effective back-off (see Symbol timing in :doc:`../interface`), which the unit takes
  from ``ctl_fram_cfg.backoff``.
- d = (B x 2^(5 - f)) mod 4,096, with f the ``FFT_SIZE`` field of ``CARRIER`` (N = 512 x 2^f).
  This is the step of 4B/N turn in units of 2^-12 turn, exact for every N.
- p_j = (j d) mod 4,096, the phase index of RE j of a block. The quadrant is q = p_j >> 10 and
  the table address is t = p_j mod 1,024.
- (c, s) = TABLE[t], the cosine and sine table of the ``pxo_ingress`` page, and by quadrant
  (C, S) = (c, s), (-s, c), (-c, -s) or (s, -c) for q = 0, 1, 2 or 3.
- R_a[m] = Y_a[l_m][k_m] (C + jS), with
  re = rnd(Y.re C - Y.im S, 15) and im = rnd(Y.im C + Y.re S, 15). Each part lies within
  +/-65,534, so nothing saturates.

Note that the first RE of a block (p_0 = 0, (C, S) = (32,767, 0)) goes through the same
product and rounding as the others. For block beta and antenna a:

- W = sum over the six m of R_a[m] conj(rho_i(m)), exact,
- T_b(i) = sum over a and beta of rnd(W.re^2 + W.im^2, 16), exact. W fits in 21 bits and
  T_b(i) stays below 2^31.

The rotation removes the known slope, and what is left of the channel is nearly flat across a
block, so the metric needs no channel estimate. The common phase of each block is not used, so
the metric stays blind to the residual frequency offset. The timing error of the search itself
(up to 2D samples from the decimated correlator) is not known and is not turned back.

The burst processor takes B and f when it takes a burst from the sequencer. ``TIMING`` and
``CARRIER`` are locked while ``CTRL.ENABLE`` is high, and clearing ``ENABLE`` aborts the
search, so every burst of a search uses the same B as the framer. A write of ``TIMING`` while
a search runs gets ``pslverr`` and changes nothing (see the interface specification).

Accumulation over bursts
~~~~~~~~~~~~~~~~~~~~~~~~

The PBCH metric and the frequency estimate depend on the N_ID(1) decision, so they restart when
it changes:

- For the first processed burst, and whenever n_b differs from n_(b-1), T(i) = T_b(i) and
  Z = X_b(n_b).
- Otherwise T(i) = T(i) + T_b(i), saturating at 2^32 - 1, and Z = Z + X_b(n_b), saturating to
  32 bits per part.

The hypothesis ī is the i with the largest T(i), the lowest winning a tie. It is the SSB index,
except with ``SRCH_CTRL.LMAX4`` set: in a band with at most four SSBs the DMRS hypothesis is
ī = i_SSB + 4 n_hf (TS 38.211 section 7.4.1.4.1), so the SSB index is i = ī mod 4 and the
half-frame bit is n_hf = floor(ī / 4). Without ``LMAX4``, i = ī and n_hf is reported as 0.
With ``LMAX4`` and a period of 5 ms the bursts alternate between the half-frames, so their
metrics fall on ī and ī + 4 and the reported n_hf is the one of the larger sum. Below, the SSB
index is i, while the coarse phase uses ī.

Fractional frequency offset
---------------------------

The SSS lies two symbols after the PSS, so the angle of Z is 2 pi f t_2, where f is the
frequency offset left after the NCO load and t_2 = 2 (N + CP) / (30 N kHz) = 71.35 us. That
angle alone is unambiguous only for |f| below 7,007 Hz, less than the 7.5 kHz that the 15 kHz
hypotheses leave. A coarse phase over one symbol, between the PSS and the PBCH DMRS of symbol 1,
picks the branch. It is unambiguous up to 14,015 Hz. CP correlation in ``pxo_trk`` is not used
during the search, because the tracking loops are not built.

Coarse phase
~~~~~~~~~~~~

After the PBCH DMRS hypotheses, the processor walks the DMRS REs of symbol 1 once more with the
chosen hypothesis ī. For every m from 0 to 59 whose subcarrier k_m lies in 56 to 182, with H_a
of the SSS detection:

- P = sat(rnd(sum over a of Y_a[1][k_m] conj(H_a[k_m - 56]), 15), 20) for the real and the
  imaginary part, formed exactly as G,
- V_b = sum over these m of P conj(rho_ī(m)), exact.

V accumulates like Z, and it also restarts when the hypothesis changes:

- For the first processed burst, and whenever n_b differs from n_(b-1) or ī_b from ī_(b-1),
  V = V_b.
- Otherwise V = V + V_b, saturating to 32 bits per part.

Angles
~~~~~~

Both angles are found by a vectoring CORDIC in units of 2^-16 turn, phi from Z and psi from V:

- (x, y) = (re, im) as 34-bit signed values. If x < 0, (x, y) = (-x, -y) and theta = 32,768,
  otherwise theta = 0.
- For i = 0 to 13: if y >= 0, (x, y) = (x + (y >>> i), y - (x >>> i)) and theta = theta +
  A[i], otherwise (x, y) = (x - (y >>> i), y + (x >>> i)) and theta = theta - A[i]. Both new
  values are computed from the old ones.
- A[i] = floor(65,536 atan(2^-i) / (2 pi) + 0.5), so A[0] = 8,192.
- The angle is theta mod 2^16, taken as a signed 16-bit value.

psi estimates 2 pi f over one symbol, and phi twice that, modulo a turn. The difference
e = (psi - (phi >>> 1)) mod 2^16, taken as a signed 16-bit value, is near 0 on the right branch
and near half a turn on the other. The branch offset is q = 0 when |e| < 16,384, otherwise
q = +1 when phi < 0 and q = -1 when phi >= 0.

With ``SSB_CENTER.HALF`` set, the 15 kHz shift of the NCO adds a known phase to every SSB
symbol. The transmitter references the phase of each symbol to the start of its useful part
(TS 38.211 section 5.3.1), so after the shift, which is continuous in phase, SSB symbol l + 1
is turned by -137/256 of a turn against symbol l. Both angles are corrected before the
branch is chosen: phi = (phi + 4,608) mod 2^16 and psi = (psi + 35,072) mod 2^16, each taken as
a signed 16-bit value again. The SSS and PBCH metrics do not depend on this phase.

The fractional offset is f_frac = rnd(phi x 14,015, 16) + 14,015 q Hz, within about
+/-21 kHz, and the reported offset is ``CFO_HZ`` = 15,000 h + f_frac, relative to the frequency
that ``NCO_FREQ`` already removes. The half-subcarrier shift is not part of it.

Results
-------

The results are those of the last processed burst of the round k that passed, with
r = r_(B-1), the reference of its last burst, confirmed or not. r - n_k is below (B + 3)T, far
below 2^32, so the 32-bit difference is exact.

.. list-table:: Result registers at ``FOUND``
   :header-rows: 1

   * - Register
     - Value
   * - ``SRCH_PCI``
     - PCI = 3 n + u with n the final N_ID(1), the SSB index i, n_hf, u
   * - ``SRCH_CFO``
     - ``CFO_HZ``
   * - ``SRCH_CFO_PARTS``
     - h and f_frac
   * - ``SRCH_PSS_AT``
     - r
   * - ``SRCH_T_OFF``
     - (r - n_k - Delta) mod 150N, the vector offset of the half-frame starts from the start
       vector n_k of the round that passed
   * - ``SRCH_SSS_METRIC``
     - Bits 39:8 of S(n) of the winner, about 2^12 a processed burst at -3 dB
   * - ``SRCH_PBCH_METRIC``
     - T(ī) of the winner

Delta is the distance from a half-frame start to the first useful sample of the PSS of SSB
index i, in case C: the PSS is symbol l_p = 2 + 6 (i mod 2) of slot floor(i / 2), so
Delta = 15N floor(i / 2) + (N + 11N/128) + (l_p - 1)(N + CP) + CP.

Slot alignment
--------------

The final grid restart is at vector a_f = r + T - CP as symbol l_p, the cyclic prefix of the
PSS of the next burst after the search, now with its true symbol number. The reference slot is
the slot of that burst, slot floor(i / 2) of its half-frame. ``SRCH_FRAME`` names the SFN and
half-frame of the reference slot, so its number is R = 20 SFN + 10 HALF + floor(i / 2).

In the cycle it requests that restart, ``pxo_sss`` also presents a_f, h and f_frac on
``srch_trk_align``, and ``pxo_trk`` loads the NCO word of the cell, integer and fractional
offset together, from a_f on (see the ``pxo_trk`` page).

When the framer reports the span that starts at a_f, the search ends ``FOUND``, and in the next
cycle ``pxo_sss`` loads R + 1 into ``pxo_ctl`` as the number of the next slot to start, because
the restart closes the slot in progress without a start and the next slot start is the slot
after the reference slot. A ``SRCH_FRAME`` write in the cycle of the report is used for R.
This load comes with ``srch_ctl_done``, which tells it from the later ones. ``pxo_ctl`` then
flushes the bookkeeping of the REB and treats the load as one before the first slot after a
reset, so the first aligned slot costs nothing (see the ``pxo_reb`` page).

At every later write of ``SRCH_FRAME`` while the status is ``FOUND``, it loads
(R + 1 + K) mod 20,480 in the cycle after the write, where K is the number of slot starts since
a_f up to and including the cycle of the load. These later loads have the rules of an
``ABS_SLOT`` write, so a slot that starts in the cycle of the load takes the old number. Every
load is registered so that the write data do not reach ``pxo_ctl`` in the cycle of the access.
Firmware that learns the SFN from the PBCH later writes ``SRCH_FRAME`` then.

The flush relies on the grid around a_f. The provisional grid puts the PSS on symbol 2, within
the confirmation window and the drift of one burst period, so the symbol that the restart
cuts short is provisional symbol 1 or 2, and the restart is to symbol 2 or 8 without a slot
start. The REB therefore receives no symbol 0 between the alignment and symbol 0 of the first
aligned slot.

Schedule
--------

The compare of two detections of an acquisition window takes one bit of the levels a cycle,
45 cycles in all, because detections come at least 127 decimated samples apart. A closing tick
that meets a running compare closes the window when the compare ends, which cannot happen at
the real sample rate.

The burst processor reads one RE at a time and waits for its data, because its budget is the
life of the SSB symbols in the REB (one slot, 184,320 cycles at FFT size 4,096) rather than a
rate. Each SSS pass of 16 hypotheses reads the 127 PSS and SSS RE pairs again instead of
storing the channel, and the accumulated SSS metrics sit in a 336-word register file. A burst
takes about 53,200 cycles with the REB ready 70% of the time (``make test-sss_proc_unit``). The
PBCH DMRS Gold sequence is advanced two bits per cycle, 800 cycles per hypothesis for the first
1,600 bits. The timing offset is reduced modulo 150N by conditional subtraction of 150N 2^k for
k = 17 down to 0.

Only the valid of a read request (``srch_dmrs_rd_valid``) is reset. Its position and subcarrier
are loaded with each request and are unknown before the first one, and the reset does not reach
their load logic.

Special cases
-------------

The outcomes of a start while slots are in flight, a push during a search and the resets are
given in the interface specification. They apply until the slot alignment, because the search
runs until then. Grid restarts already requested stay in force after an abort. A rate error from ``pxo_pss`` ends the search with status
``NOT_FOUND`` and ``SRCH_STATUS.RATE_ERROR``.
