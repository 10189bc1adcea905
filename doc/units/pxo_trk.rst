pxo_trk
=======

``pxo_trk`` owns the NCO word of ``pxo_ingress`` and the symbol grid of ``pxo_fram`` once a
search or tracking has run. Its acquisition loader turns the search's detections into NCO and
grid loads. Its loops track the carrier and the timing from then on:

- a CP correlation on every symbol gives the fractional frequency error, and a second-order
  frequency loop (FLL) turns it into NCO loads,
- the channel estimates of ``pxo_chest`` give, on every demodulated slot, the timing error from
  the DMRS phase slope across frequency and the frequency error from the phase change between
  DMRS occasions,
- a second-order delay loop (DLL) turns the timing error into one-sample window slips and a
  drift per symbol for ``pxo_eq``,
- the slot figures go into the completion record.

Every load names the vector from which it applies, and every decision is tied to a span report
of ``pxo_fram``, so a model reproduces the loops from the sample stream, the descriptors and the
register writes alone, whatever the processing latency.

N is the FFT size, n = log2 N, CP(l) is 11N/128 for symbol 0 and 9N/128 for the other
symbols, and the vector index is the one of the microarchitecture page. ``rnd`` and ``sat`` are
those of :doc:`../architecture`, ``floor`` rounds towards minus infinity, and ``bitlen(x)`` of
a non-negative integer is the number of bits needed to write it (bitlen(0) = 0).

Structure
---------

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``pxo_trk_cp``
     - CP correlation and energy of every span, tapping the vectors of ``pxo_ingress``
   * - ``pxo_trk_norm``
     - Normalization of a correlation and the threshold compare
   * - ``pxo_trk_angle``
     - Angle of a complex value (CORDIC), one instance for the CP path and one for the DMRS
       path
   * - ``pxo_trk_fll``
     - Frequency loop and its NCO loads
   * - ``pxo_trk_dmrs``
     - DMRS timing and frequency estimates, held per slot until they are due
   * - ``pxo_trk_dll``
     - Timing loop, slip requests and drift
   * - ``pxo_trk_regs``
     - The registers of ``WIN_TRK``
   * - ``pxo_trk_chk``
     - Bound checker

Ports
-----

.. list-table:: Ports of ``pxo_trk``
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
   * - ``ctl_carrier_cfg``, ``ctl_ingress_cfg``
     - in
     - ``carrier_cfg_t``, ``ingress_cfg_t``
     - FFT size, ``SSB_CENTER.HALF`` and ``NCO_FREQ``
   * - ``ctl_fram_cfg``
     - in
     - ``fram_cfg_t``
     - The effective back-off B, for the derotation of the DMRS lag phase
   * - ``ctl_be_table``
     - in
     - ``inflight_table_t``
     - Descriptors of the slots in flight, for the DMRS type and occasions of a measurement
   * - ``ctl_win_req``, ``win_ctl_rsp``
     - in, out
     - ``win_req_t``, ``win_rsp_t``
     - Register window ``WIN_TRK``
   * - ``ingress_fram_valid``, ``ingress_fram_vec``
     - in
     - 1, ``ant_vec_t``
     - The vectors of ``pxo_ingress``, as the framer receives them
   * - ``fram_trk_sym_valid``, ``fram_trk_sym``
     - in
     - 1, ``fram_sym_start_t``
     - Span reports of ``pxo_fram``
   * - ``fram_ctl_slip_done``
     - in
     - 1
     - The pending slip has been applied
   * - ``srch_pss_run``
     - in
     - 1
     - Run level of ``pxo_pss``, whose rise names the search-start load
   * - ``srch_trk_hold``
     - in
     - 1
     - High while a search runs, from the cycle after the ``START`` write to the end of the
       search (``srch_ctl_busy``). The loops hold
   * - ``trk_srch_load_open``
     - out
     - 1
     - A load of ``pxo_trk`` is being formed or has been issued, and its vector has not yet
       left ``pxo_ingress``
   * - ``srch_trk_acq_valid``, ``srch_trk_acq``
     - in
     - 1, ``srch_acq_t``
     - Acquisition: ``pss_at``, N_ID(2) and hypothesis h
   * - ``srch_trk_regrid_valid``, ``srch_trk_regrid``
     - in
     - 1, ``grid_load_t``
     - Grid restarts of the search sequencer
   * - ``chest_trk_meas_valid``, ``chest_trk_meas``
     - in
     - 1, ``chest_meas_t``
     - Measurements of each DMRS occasion
   * - ``srch_trk_align_valid``, ``srch_trk_align``
     - in
     - 1, ``srch_align_t``
     - Pulse, the slot alignment of a found cell: vector a_f of the final restart, h and f_frac
   * - ``srch_trk_unshift``
     - in
     - 1
     - Pulse, a search with ``SSB_CENTER.HALF`` ends without a cell
   * - ``trk_srch_unshift_valid``, ``trk_srch_unshift_at``
     - out
     - 1, ``vec_idx_t``
     - Pulse when the load that takes the shift out is issued, with its vector e
   * - ``trk_ingress_nco_valid``, ``trk_ingress_nco``
     - out
     - 1, ``nco_load_t``
     - NCO word from vector ``at`` on
   * - ``trk_ingress_nco_own``
     - out
     - 1
     - High while the word of ``pxo_trk`` replaces ``NCO_FREQ``
   * - ``trk_fram_grid_valid``, ``trk_fram_grid``
     - out
     - 1, ``grid_load_t``
     - Grid restart from vector ``at`` on
   * - ``trk_fram_slip_advance``, ``trk_fram_slip_retard``
     - out
     - 1 each
     - Slip request of the DLL, held until ``fram_ctl_slip_done``
   * - ``trk_ctl_stats``
     - out
     - ``trk_stats_t``
     - Residual CFO and timing error for the completion record
   * - ``trk_ctl_drift``
     - out
     - 16
     - Drift per symbol in 2^-16 samples, replaces ``DRIFT`` while the DLL is enabled
   * - ``trk_ctl_fll_on``, ``trk_ctl_dll_on``
     - out
     - 1 each
     - ``TRK_CTRL.FLL_EN`` and ``TRK_CTRL.DLL_EN``, for the register rules of ``pxo_ctl``

Acquisition
-----------

Every round of a search starts with the word of ``NCO_FREQ``. At each rise of
``srch_pss_run`` (the ``START`` of a search and every return to acquisition), ``pxo_pss``
chooses the start vector n0 of the round as the smallest multiple of N at or after c + 32,
where c is the number of vectors that left ``pxo_ingress`` since enable before the cycle of
that rise.
``pxo_trk`` computes the same n0 and W_0 = (``NCO_FREQ`` + H 2^31 / N) mod 2^32 in that cycle,
and in the next cycle it issues the load of W_0 from vector n0 on and raises
``trk_ingress_nco_own``. H is ``SSB_CENTER.HALF`` (``ssb_half`` of ``carrier_cfg_t``), so with
H = 1 the word also removes 15 kHz and the SSB, which lies half a subcarrier above
``SSB_CENTER``, reaches ``pxo_pss`` and the framer on the carrier's subcarrier grid. At most one
vector leaves in the cycle between, so the load leads n0 by at least 31 vectors (93 cycles). So a
word held from an earlier search or from the acquisition of a rejected round is dropped at n0,
and every round measures the offset against ``NCO_FREQ``.

On the acquisition of a round, with p^ = ``pss_at`` (the image of the accepted detection that
``pxo_sss`` names, see the ``pxo_sss`` page) and h = ``cfo_hyp``, ``pxo_trk`` issues together,
in the cycle after ``srch_trk_acq_valid``:

- an NCO load with ``freq`` = (``NCO_FREQ`` + (h + H) 2^31 / N) mod 2^32, which removes 15h kHz
  exactly on top of the half-subcarrier shift, and ``at`` = p^ + 4N + 27N/128,
- a grid restart with the same ``at`` and ``sym`` = 6.

``at`` is the first vector of the cyclic prefix of the fourth symbol after the PSS, taking the
PSS as symbol 2. ``pxo_sss`` names p^ at or after the tick that closes its acquisition window,
so the loads lead their vector by at least 4N vectors. The NCO phase is continuous across every
load.

Grid restarts that ``pxo_sss`` requests are passed on to ``pxo_fram`` unchanged in the cycle
after the request. ``pxo_fram`` ignores a restart that arrives while another is pending, so
``pxo_sss`` holds a request until the restart before it, the acquisition restart above
included, has been taken (see the ``pxo_sss`` page). The sequencer names vectors about N
ahead at the least (a held confirmation restart leads its vector by N less the latency of the
detector's tick, about 60 vectors at N = 4,096), far more than the framer needs.

Alignment load
~~~~~~~~~~~~~~

The final grid restart of a found cell also loads the whole frequency estimate of the search.
``pxo_sss`` presents the alignment on ``srch_trk_align`` in the cycle it requests that restart,
with ``at`` = a_f (the restart's vector), h and f_frac (the fractional offset in Hz of the
``pxo_sss`` page). Within 4 cycles ``pxo_trk`` sets the FLL state to

.. code-block:: text

    F = ((NCO_FREQ + h x 2^(31 - n)) x 2^12 + rnd(f_frac x 586,406,201, n)) mod 2^44
    R = 0

and issues an NCO load with ``freq`` = floor(F / 2^12) and ``at`` = a_f. 586,406,201 is
round(2^44 / 30,000), so the last term is f_frac in NCO units with 12 fraction bits. The load
removes the CFO that ``SRCH_CFO`` reports and, with H = 1, the half-subcarrier shift with it,
because the shift is not part of the word. Every vector from the first vector of the cyclic
prefix of the reference PSS symbol on is corrected this way. No slot starts before a_f after
the search, and no descriptor can be pushed before the search ends (see :doc:`pxo_sss`), so
the shift never reaches slot processing. When ``FLL_EN`` is set after the search, the loop
starts from this F. The write that sets ``FLL_EN`` drops the 12 fraction bits, as always.

A search with H = 1 that ends ``NOT_FOUND`` takes the shift out as well. ``pxo_sss`` requests it
on ``srch_trk_unshift`` in the cycle it decides the end. Take the first cycle after the request
in which no earlier load of ``pxo_trk`` is open (its vector has not yet left ``pxo_ingress``) or
being formed. In the next cycle ``pxo_trk`` issues a load with ``freq`` = the word of its last
load minus 2^31 / N, modulo 2^32, and ``at`` = e, the smallest multiple of N at or after c + 32,
with c the number of vectors that left ``pxo_ingress`` before the first of these two cycles.
``trk_srch_unshift_valid`` pulses with the load. The search ends at the
first span report of symbol 0 that starts at or after e, so no slot that firmware can give a
descriptor holds a shifted vector. With H = 0 neither load is issued.

After the search
----------------

``pxo_trk`` keeps driving its word after the search ends, found or not, so the frequency
correction of a found cell stays in force. A write to ``NCO_FREQ`` is then taken by the
register but has no effect until the next search start, a disable or a soft reset. A disable
or a soft-reset clear drops ``trk_ingress_nco_own``, and the ingress returns to ``NCO_FREQ``
at its next block boundary.

After a search that ends ``NOT_FOUND`` the word is that of the last load of its last round.
After an acquisition window without a detection it is W_0 (with ``SSB_CENTER.HALF`` set, the
unshift load takes the 15 kHz shift out again, so it is ``NCO_FREQ``). After a last round that
failed its end checks it is the acquisition word of that round, up to 30 kHz off ``NCO_FREQ``
(with ``SSB_CENTER.HALF``, that word minus the shift). ``SRCH_CFO`` reads zero then, so
firmware that wants to process slots after a search without a cell disables the datapath or
issues a soft reset first, which returns the ingress to ``NCO_FREQ``.

A search that is aborted (see the interface specification) issues no further load. Loads
already issued stay in force, but the abort is a disable or a soft-reset clear, which drops
``trk_ingress_nco_own``, so a half-subcarrier shift ends with it.

Span reports
------------

The loops are driven by the span reports of ``pxo_fram``. Number the reported spans j = 0, 1,
2 and so on. Span j starts at vector S_j, holds symbol l_j of the slot with number k_j (the
``abs_slot`` of the report) and carries the slip a_j (+1 for a retard, -1 for an advance, 0
otherwise). Its length is L_j = CP(l_j) + N + a_j, so S_(j+1) = S_j + L_j unless a grid restart
cut span j short.

Every rule below happens "at the report of span j", that is in the order of the reports, and
every effect on the sample stream is named by a vector index. The loops make no update and no
decision at a report that comes while a search runs (``srch_trk_hold`` high), and the CP
measurement of such a span is dropped. Searches run with no slot in flight, so no DMRS
measurement meets them.

CP correlation
--------------

``pxo_trk_cp`` correlates M = N/16 samples at the end of each cyclic prefix with the samples N
vectors later, on the vectors that ``pxo_ingress`` emits (after DC removal, gain and NCO). For
span j with C = CP(l_j), pair i (i = 0 to M - 1) joins

- y, the vector S_j + C - M - 1 + i (in the cyclic prefix), and
- x, the vector S_j + C - M - 1 + i + N (at the end of the window).

The last cyclic-prefix sample is left out, so the pairs never reach the last vector of a span,
which an advance removes. With x_a and y_a the samples of antenna a, the sums over the four
antennas and the M pairs are

   P.re = sum of (x.re y.re + x.im y.im),   P.im = sum of (x.im y.re - x.re y.im),

   E = sum of (x.re^2 + x.im^2 + y.re^2 + y.im^2),

exact integers (abs(P.re), abs(P.im) < 2^41, E < 2^43). P is x conj(y), so a carrier that is
Delta f above the NCO turns P by 2 pi Delta f / 30 kHz. The measurement of span j is complete
when span j + 1 starts after its last pair, that is S_(j+1) - S_j >= C + N - 1. A span cut
short by a restart gives no measurement.

The y samples are held in a one-port RAM of 256 words of 128 bits until their partners
arrive. The y of span j + 1 are written only after the last x of span j has been read, because
S_(j+1) + CP - M - 1 > S_j + CP + N - 2 for every N.

Normalization and threshold
---------------------------

For a complex sum P with energy E (``pxo_trk_norm``):

- sh = max(0, bitlen(E) - 16), e = floor(E / 2^sh), c.re = floor(P.re / 2^sh) and
  c.im = floor(P.im / 2^sh). Then e < 2^16 and abs(c.re), abs(c.im) <= 2^15.
- The symbol passes when e > 0 and 2^18 (c.re^2 + c.im^2) >= (T e)^2, with T = ``TRK_CP_THR.THR``.

The test is 2 abs(P) / E >= T / 256, the CP correlation normalized by the energy of its
samples. It is about SNR / (1 + SNR) for a flat channel, drops with inter-symbol interference
and is about 1 / sqrt(N / 4) on noise alone, so the reset value T = 64 (0.25) rejects empty symbols.

Angle
-----

``pxo_trk_angle`` returns the angle of (c.re, c.im) in units of 2^-16 turn as a signed 16-bit
value theta, from -32,768 (half a turn) to 32,767. It is a CORDIC in vectoring mode on exact
integers:

.. code-block:: text

    x = 4 c.re,  y = 4 c.im,  z = 0
    if x < 0:  x = -x,  y = -y,  z = 32768
    for i = 0 to 13:
        if y >= 0:  (x, y, z) = (x + floor(y / 2^i), y - floor(x / 2^i), z + A[i])
        else:       (x, y, z) = (x - floor(y / 2^i), y + floor(x / 2^i), z - A[i])
    theta = z mod 2^16, taken as signed

The updates of one step use the x and y from before the step. A[i] = round(2^16 atan(2^-i) /
(2 pi)) = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. The error is below
5 units (0.03 degrees) for abs(c) >= 2^12 and below 0.03 turn for any nonzero input. A zero
input gives no measurement wherever this page uses an angle.

Frequency loop
--------------

The FLL updates at the report of span j + 1 with the measurement of span j when all of these
hold:

- ``TRK_CTRL.FLL_EN`` is set, and ``srch_trk_hold`` was low at the report of span j and is
  still low when the load is issued (see `Search start`_),
- the downlink mask allows symbol l_j of slot k_j (see `Downlink mask`_),
- the measurement of span j is complete and passes the threshold.

Otherwise it holds. The loop state is the word F (44 bits, the NCO word with 12 fraction bits,
modulo 2^44) and the rate R (signed, 40 bits, in 2^-12 NCO units). With theta the angle of c,

.. code-block:: text

    e_F = theta x 2^(16 - n)                               frequency error in NCO units
    R   = sat(R + rnd(KI_F x e_F, 16), 40)
    F   = (F + rnd(KP_F x e_F, 4) + R) mod 2^44            with the new R

KP_F and KI_F are the fields of ``TRK_FLL_GAIN``. The update issues an NCO load with ``freq`` =
floor(F / 2^12) and ``at`` = S_(j+2) = S_(j+1) + L_(j+1), the first vector of the span after the
next. So an error measured on symbol s takes effect at the first vector of symbol s + 2, and
the symbol in between is still measured with the old word.

The branch of the CP estimate is set by the hypothesis of the PSS. The acquisition load removes
15h kHz, so the residual that the FLL sees is within half a 15 kHz step of zero plus the
detector's error, and theta in (-1/2, 1/2) turn of a 30 kHz subcarrier is the right branch. A
carrier exactly half a subcarrier (15 kHz) from the NCO before the search is detected with
h = +1 or h = -1 at its true offset, so the FLL starts near theta = 0 rather than at the
ambiguous half turn.

The loader keeps F in step with its own loads: a search-start, acquisition or unshift load sets
F = ``freq`` x 2^12 and R = 0 in the cycle it is issued, and the alignment load sets F and R as
given above. While ``trk_ingress_nco_own`` is low,
F follows ``NCO_FREQ`` x 2^12 and R is zero, and the first FLL load raises
``trk_ingress_nco_own`` in its own cycle. A write that sets ``FLL_EN`` while it is clear zeroes
R and the 12 fraction bits of F, so the loop starts from the word in force. Write ``NCO_FREQ``
at least 1,024 vectors before you set ``FLL_EN``, because the ingress takes ``NCO_FREQ`` at its
block boundaries. Clearing ``FLL_EN`` stops the updates, keeps the word in force and leaves
``trk_ingress_nco_own`` high until the next search start, disable or soft reset, as after a
search.

The update counter ``TRK_STATUS.FLL_UPDATES`` counts the updates modulo 2^16.

Search start
~~~~~~~~~~~~

An FLL load names a vector up to two spans ahead, and ``pxo_ingress`` accepts one load at a
time, so a search start must not meet an FLL load that is still open. ``srch_trk_hold`` rises
in the cycle after the ``START`` write, and from then on the FLL issues no load. An update
whose load has not been issued by then is dropped, because the search-start load replaces F
anyway. The load of an update is issued at most about 40 cycles after the report of span j + 1
(see `Pipeline`_), so a ``START`` write 64 cycles or more after a span report meets no update in
progress.

``pxo_sss`` raises ``srch_pss_run`` in the cycle after the ``START`` write when
``trk_srch_load_open`` is low in the cycle of the write. Otherwise it waits, and raises it in
the cycle after the first cycle in which ``trk_srch_load_open`` is low. ``trk_srch_load_open``
falls in the cycle after the vector A of the open load leaves ``pxo_ingress``, and vectors
leave at least three cycles apart, so the search then starts with c = A + 1. Firmware need not
clear ``FLL_EN`` before a search.

DMRS measurements
-----------------

``pxo_trk_dmrs`` takes the measurement of each DMRS occasion from ``chest_trk_meas``. The slot
number m, the DMRS type and the occasion starts come from the descriptor of entry ``idx`` of
``ctl_be_table``. ``chest_meas_t`` carries ``wiener_set``, the Wiener set of the slot, which
fixes the centre of the derotation that ``pxo_chest`` applied.

Timing, from occasion 0. With Cc = (``corr_re``, ``corr_im``), the lag correlation of combo 0
across frequency, the estimate exists when Cc is nonzero. ``pxo_chest`` forms Cc from the beat
values before its derotation, so the phase of Cc still holds the back-off. The unit adds the
derotation's own phase over the lag back in, with b = B, the effective back-off of
``ctl_fram_cfg.backoff`` (see Symbol timing in :doc:`../interface`), Z the centre word of
the slot's set (42,467 for sets 0 to 3 and 15,729 for sets 4 to 7, as in :doc:`pxo_chest`) and
L the lag in subcarriers (4 for DMRS type 1, 6 for type 2):

- s = max(0, bitlen(max(abs(Cc.re), abs(Cc.im))) - 15), c = (floor(Cc.re / 2^s),
  floor(Cc.im / 2^s)), and theta_T = the angle of c,
- w = (b x 2^(20-n) + Z) mod 2^20, the derotation slope of ``pxo_chest`` in 2^-20 turn per
  subcarrier,
- u = (16 theta_T + L w) mod 2^20, taken as signed (-2^19 to 2^19 - 1), the lag phase of the
  derotated channel in 2^-20 turn,
- d = -u x 2^(n-6) for type 1, and d = -rnd(u x 21,845 x 2^(n-5), 16) for type 2,
- e_T = d + Z x 2^(n-4) - 256 ``TRK_DLL_TARGET``.

e_T is the delay of the channel's centre of gravity after the end of the cyclic prefix, minus
the target, in units of 2^-16 sample. d is that delay measured from the centre of the set's
delay window, Z N / 2^20 samples, and the second term adds the centre back. A positive e_T
means the signal arrives later than wanted. Because u wraps around the window centre, the
estimate is unambiguous for a delay within N / 8 (type 1) or N / 12 (type 2) samples of that
centre. B is stable while the datapath runs, so it is the value that ``pxo_chest`` used.

Frequency, from occasion 1. With X = (``occ_corr_re``, ``occ_corr_im``), the estimate exists
when ``occ_corr_valid`` is set and X is nonzero. With the same normalization, theta_F the angle
of X, and D the distance in symbols between the first symbols of occasions 0 and 1 (from
``pxo_occ_starts``),

   f = sat(rnd(theta_F x Q[D], 16), 16), Q[D] = round(28,029.197 / D),

which is the residual CFO in Hz (Q[1] to Q[13] = 28,029, 14,015, 9,343, 7,007, 5,606, 4,672,
4,004, 3,504, 3,114, 2,803, 2,548, 2,336, 2,156). The first useful samples of two symbols D
apart are 137 D N / 128 vectors apart, whatever the long cyclic prefix of symbol 0.

Occasions after occasion 1 are not used.

When estimates are due
~~~~~~~~~~~~~~~~~~~~~~

The back end runs up to two slots behind the front end, so a slot's estimates cannot take
effect two symbols after their DMRS. They take effect at a fixed point instead: the estimates of
slot m are applied at the report of the span of symbol 13 of slot m + 1 (mod 20,480), and act
from its first vector on.

The unit holds the estimates of two slots, one entry per slot parity. A measurement of slot m
goes into entry m mod 2 (replacing what it held for another slot), unless slot m is not later
than the last slot whose estimates were due; then it is late, dropped and counted in
``TRK_STATUS.LATE``. A later measurement of the same slot replaces the estimate it carries
(timing or frequency) and keeps the other. At the report of symbol 13 of slot k, the entry of
slot k - 1 is applied if it holds that slot and is then emptied. Applying the estimates sets the statistics (see
`Statistics`_) whatever the enables, and updates the DLL while ``DLL_EN`` is set. A measurement reported by ``pxo_chest`` at least 64
cycles before the first vector of that span is taken is always in time. In normal operation the
last LLR of a slot leaves within 60 us of its last sample, long before symbol 13 of the next
slot.

Timing loop
-----------

The DLL keeps the fractional timing tau (signed, 32 bits, in 2^-24 sample) and the rate R_T
(signed, 32 bits, in 2^-24 sample per symbol). At the report of each span j, while
``TRK_CTRL.DLL_EN`` is set and ``srch_trk_hold`` is low, the unit does in this order:

1. If a slip decision is waiting and no slip request is held, it raises the request (see
   `Slips`_).
2. If l_j = 13 and the estimates of slot k_j - 1 are applied with a timing estimate e_T:

   .. code-block:: text

       R_T = sat(R_T + rnd(KI_T x e_T, 20), 32)
       tau = sat(tau + rnd(KP_T x e_T, 8), 32)

3. tau = sat(tau + R_T, 32).
4. If no decision is waiting: when tau >= 2^23 a retard is decided and tau = tau - 2^24, when
   tau < -2^23 an advance is decided and tau = tau + 2^24.

KP_T and KI_T are the fields of ``TRK_DLL_GAIN``. Setting ``DLL_EN`` by a write that finds it
clear zeroes tau, R_T and the waiting decision. While ``DLL_EN`` is clear the DLL holds.

Slips
~~~~~

A decision made at the report of span j is raised at the report of span j + 1, in the cycle
after it, on ``trk_fram_slip_retard`` or ``trk_fram_slip_advance``, and held until
``fram_ctl_slip_done`` (also when ``DLL_EN`` is cleared meanwhile). By the rule of :doc:`pxo_fram` it applies to span j + 2, so a slip
decided on symbol s moves the window at the end of symbol s + 2. At most one decision is made
per span and at most one request is held, so the window never moves by more than one sample per
symbol. A decision waits while a request is still held, which happens only when a restart or a
disable delays the framer.

The framer compensates slips inside a slot, so the window keeps its position in the cyclic
prefix given by B and moves at the next slot start. The DLL steers the channel's centre of
gravity to ``TRK_DLL_TARGET`` samples after the end of the cyclic prefix, and the window stays B
samples ahead of that point.

Drift
~~~~~

``trk_ctl_drift`` is sat(rnd(-R_T, 8), 16) while ``DLL_EN`` is set and 0 otherwise. A positive
R_T means the signal drifts later every symbol, which is a window drifting earlier in the
signal, hence the sign. It changes within 8 cycles after a report of symbol 13 and holds
otherwise.

``pxo_ctl`` copies the drift into the in-flight entry when it dispatches a slot, one cycle
after the slot starts, and ``pxo_eq`` uses the entry's value. So slot k is rotated with the
drift set at symbol 13 of slot k - 1, from the estimates of slot k - 2.

Statistics
----------

``trk_ctl_stats`` holds the figures of the last slot whose estimates were applied:
``timing_error`` = sat(rnd(e_T, 8), 16) in 1/256 sample and ``residual_cfo`` = f in Hz. A field
keeps its value when the slot had no such estimate. Both read zero while ``FLL_EN`` and
``DLL_EN`` are clear, and they are zeroed by a disable or a soft-reset clear. They change only
within 8 cycles after a report of symbol 13, so the value that ``pxo_ctl`` samples when slot k
starts holds the estimates of slot k - 2.

Downlink mask
-------------

A symbol is downlink when, with j = k mod 20,

   ``TRK_DL_SLOTS`` bit j is set, or ``TRK_DL_SPECIAL`` bit j and ``TRK_DL_SYMS`` bit l are set.

The pattern repeats every frame, so every TDD period that divides 10 ms is written out over its
20 slots. The reset value marks every symbol as downlink.

Enable, disable and clear
-------------------------

``trk_ctl_fll_on`` is ``FLL_EN``. ``trk_ctl_dll_on`` is high while ``DLL_EN`` is set or a slip
request of the DLL is held, so a firmware slip can never meet one of the DLL. While it is high,
``pxo_ctl`` refuses a write to ``SLIP`` and replaces ``DRIFT`` by ``trk_ctl_drift``. A disable of the
datapath or a soft-reset clear zeroes F, R, tau, R_T, the waiting decision, the slip request,
both DMRS entries, the last due slot, the statistics and the read-only registers, and drops
``trk_ingress_nco_own``. The other registers of the window keep their values, so the loops
start again from ``NCO_FREQ`` and zero timing when the datapath is enabled with the enables
still set.

Writes, disables and resets while tracking
------------------------------------------

The loops read their registers at the span reports, so a write takes effect at a report, never
inside a span. Each update reads what it needs within 64 cycles of the report it belongs to:

- the downlink mask of span j at the report of span j,
- ``FLL_EN``, ``TRK_CP_THR`` and ``TRK_FLL_GAIN`` for the measurement of span j at the report
  of span j + 1,
- ``DLL_EN`` at every report, and ``TRK_DLL_GAIN`` at the report of symbol 13 that applies an
  estimate.

A write 64 cycles or more before such a report is used by that update, and one 64 cycles or
more after it is not. A write closer to a report than that is used by that update or by the
next one. A span lasts at least 548 vectors (1,644 cycles at the full rate of FFT size 512),
so a test that writes in the middle of a span gets a defined outcome. ``TRK_DLL_TARGET`` is
read when a DMRS measurement is taken in, up to two slots before its estimate is applied, so a
change applies to the measurements taken in after the write.

The outcome of each kind of write, in sample time:

.. list-table::
   :header-rows: 1

   * - Write or event
     - Outcome
   * - ``FLL_EN`` cleared
     - No update from the next report that reads it. A load already issued takes effect at its
       vector. F and R keep their values and the word in force stays, with
       ``trk_ingress_nco_own`` high, until the next search start, disable or soft reset
   * - ``FLL_EN`` set while clear
     - R and the 12 fraction bits of F are zeroed by the second cycle after the write. The first update
       is the one of the first report that reads the new value
   * - ``DLL_EN`` cleared
     - No ramp, no estimate and no slip decision from the next report on. tau, R_T and a waiting
       decision keep their values. A slip request already raised stays until
       ``fram_ctl_slip_done``. ``trk_ctl_drift`` reads 0 from the second cycle after the write,
       so a slot dispatched after that uses ``DRIFT``
   * - ``DLL_EN`` set while clear
     - tau, R_T and a waiting decision are zeroed by the second cycle after the write, and
       ``trk_ctl_drift`` follows R_T from the second cycle after it
   * - ``FLL_EN`` and ``DLL_EN`` both clear
     - ``trk_ctl_stats`` reads zero from the cycle after the write. The statistics keep their
       values inside and read again when an enable is set
   * - Gain or threshold write
     - Used from the first update that reads it, by the rule above. The loop state is not
       touched, so a change of loop bandwidth has no transient of its own
   * - Datapath disable or soft-reset clear
     - Everything listed under `Enable, disable and clear`_ is zeroed in that cycle, and
       ``trk_ingress_nco_own`` falls, so ``pxo_ingress`` returns to ``NCO_FREQ`` at its next
       block boundary. The window registers keep their values. An update in progress is dropped
   * - Hardware reset
     - Every register of the window returns to its reset value, both loops are off
   * - A slip decided on a DMRS symbol
     - Applied at the end of symbol s + 2 like any other. The framer compensates it within the
       slot, so the DMRS occasion and the data of that slot keep the window position of the
       slot start

A CFO of exactly half a subcarrier is acquired with h = +1 or -1 (see `Frequency loop`_), and
the alignment load puts the whole estimate in the word, so the FLL starts near theta = 0 when
``FLL_EN`` is set after the search.

Registers
---------

The registers of ``WIN_TRK`` are listed in :doc:`../interface`. The window ignores ``locked``,
so the gains and masks can be changed while the loops run. A gain takes effect at the next
update that reads it. The bandwidth-to-gain conversion is in ``include/pxo_regs.h``:

.. list-table:: Loop gains from the loop bandwidth B in Hz (zeta = 1/sqrt(2))
   :header-rows: 1

   * - Field
     - Value
   * - ``KP_F``
     - round(2 zeta w T_F 2^16) = round(6.23502 B)
   * - ``KI_F``
     - round((w T_F)^2 2^28) = round(1.21486 B^2)
   * - ``KP_T``
     - round(2 zeta w T_S 2^16) = round(87.3813 B)
   * - ``KI_T``
     - round((w T_S)^2 2^28 / 14) = round(17.0435 B^2)

w = 8 zeta B / (4 zeta^2 + 1) is the natural frequency of a second-order loop of noise
bandwidth B, T_F = 137 / (128 x 30 kHz) the symbol period and T_S = 0.5 ms the slot period.
Each field saturates at 65,535, so KI_F limits the FLL to about 230 Hz and KI_T the DLL to about
62 Hz. The bandwidth assumes an update on every symbol (FLL) or every slot (DLL). Fewer updates
(uplink symbols, slots without a descriptor) narrow it in proportion.

Pipeline
--------

The pair products take two stages after the partner's RAM read (operands, four products per
antenna for two antennas per cycle), and two adder stages and the accumulator follow, so the
sums of span j are complete about 10 cycles after its last pair arrives. The normalization takes
5 cycles (leading one, shift, squares, magnitude and squared threshold, compare), the angle 15
and the loop 5. The load of span j is issued when both the loop result and the report of span
j + 1 are there, at most about 40 cycles after that report, and it names a vector at least
CP + N - 14 vectors after the last one taken, so it is always early enough.

The loads of the search never go from a port to the NCO word in one cycle. The search-start,
acquisition and unshift loads are formed in the cycle of their request and issued in the next.
The alignment load takes its inputs in the first cycle, forms the product and the integer word
in the second and is issued in the third, the rounding of f_frac riding on the last add as
the carry (rnd(x, n) = floor(x / 2^n) + bit n - 1 of x). The carrier figures (n and the
half-subcarrier step) are taken from registered copies of ``CARRIER`` and ``SSB_CENTER``,
which are locked while the datapath is enabled.

The DMRS path takes about 27 cycles from ``chest_trk_meas_valid`` to its entry. The DLL takes 4
cycles after a report (products, estimate, ramp, decision).

Checks
------

``pxo_trk_chk`` asserts that:

- a slip request is never raised in both directions, rises only in the cycle after a span
  report, at most once between two span reports, and is held until ``fram_ctl_slip_done``,
- a slip request is high only while ``trk_ctl_dll_on`` is high,
- every NCO load is issued while ``trk_ingress_nco_own`` is high, names a vector between 22 and
  2^31 - 1 vectors after the vectors emitted so far, and is issued only after the previous
  load's vector has been emitted,
- ``trk_ingress_nco_own`` falls only in a disable or a soft-reset clear,
- a load issued outside a search names the first vector of the span after the last reported
  one,
- every grid load, the one that ``pxo_sss`` sends (``srch_trk_regrid``) and the one that the
  unit sends to the framer (``trk_fram_grid``), names a symbol from 0 to 13.

The properties are concurrent assertions for Verilator. The grid load rule is also written in
single-expression form (``f_regrid_sym`` and ``f_grid_sym``), and ``make formal-grid-prove``
proves it on the unit joined to ``pxo_sss_seq`` (:doc:`../verification`, Grid load symbol).
No other SymbiYosys proof covers the unit.

