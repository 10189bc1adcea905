pxo_chest
=========

``pxo_chest`` estimates the channel of every layer from the LS values that ``pxo_dmrs``
delivers. It stores one value per DMRS RE, CDM group, TD component and antenna, measures signal
power and delay spread while the values arrive, measures the noise variance per antenna with a
leave-one-out predictor, and interpolates in frequency with one Wiener filter per port. The
filter's delay window passes the port's own channel and rejects the other port of its CDM group
(8.3 us away for type 1), so the FD-OCC ports are separated without averaging REs. DMRS power
boosting is removed, and the window back-off of the FFT is taken out before filtering and put
back after it.

In time the unit follows the descriptor's ``time_mode``. In HOLD mode group g uses occasion g,
and in INTERP mode group g interpolates linearly between occasions g and g + 1, with the last
group holding the last occasion (see Symbol groups in :doc:`../architecture` and `Time
modes`_ below). For each group the unit streams one ``chest_set_t`` per allocated subcarrier,
in allocation order, to ``pxo_mmse``, at one set per four cycles in HOLD mode and one set per
eight cycles in INTERP mode.

.. code-block:: text

    beats --> intake: derotate, round --> LS store (2 halves x 16 banks) --> occasion record
              power, lag correlation, peak                 |
                                                           v
    walk: noise windows, then one frame per subcarrier --> 16-tap read (one cycle)
                                                           |
    Wiener ROM / noise ROM --> coefficients --> 128 products --> even and odd tap sums
                                                           |
                         noise: residual, weight, sum --> nv, nv_exp
                         sets: A +/- B per layer, rotate back with the DMRS scale --> FIFO (8)

Ports
-----

.. list-table:: Ports of ``pxo_chest``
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
     - ``fft_size``, used to turn the window back-off into a phase slope
   * - ``ctl_fram_cfg``
     - in
     - ``fram_cfg_t``
     - ``backoff``, the effective window back-off B in samples (see Symbol timing in
       :doc:`../interface`)
   * - ``ctl_be_cfg``
     - in
     - ``be_cfg_t``
     - ``wiener_auto`` and ``wiener_set`` (``CHEST.AUTO`` and ``CHEST.WIENER_SET``)
   * - ``regs_chest_sel``
     - in
     - ``sel_cfg_t``
     - Thresholds of the automatic set choice, from ``pxo_chest_regs``
   * - ``chest_regs_sel_valid``, ``chest_regs_sel``
     - out
     - 1, ``sel_status_t``
     - Pulse with each automatic choice and its figures, to ``pxo_chest_regs``
   * - ``ctl_be_table``
     - in
     - ``inflight_table_t``
     - In-flight table, read at the entry that each beat and set names
   * - ``dmrs_chest_valid``, ``dmrs_chest_ready``, ``dmrs_chest_beat``
     - in, out, in
     - valid/ready, ``dmrs_chest_beat_t``
     - LS values from ``pxo_dmrs`` (see :doc:`pxo_dmrs`)
   * - ``chest_mmse_valid``, ``chest_mmse_ready``, ``chest_mmse_set``
     - out, in, out
     - valid/ready, ``chest_set_t``
     - One channel set per allocated subcarrier and group
   * - ``chest_ctl_meas_valid``, ``chest_ctl_meas``
     - out
     - 1, ``chest_meas_t``
     - Pulse with the measurements of one occasion and the noise of its group
   * - ``chest_trk_meas_valid``, ``chest_trk_meas``
     - out
     - 1, ``chest_meas_t``
     - Pulse with the same and the correlation with the previous occasion, for ``pxo_trk``

``ctl_carrier_cfg`` and ``ctl_fram_cfg`` must be stable while the datapath is enabled. The
unit takes ``wiener_auto`` and ``wiener_set`` from ``ctl_be_cfg`` with the first beat of
occasion 0 of each slot and uses the slot's set for all its groups. To be sure which slot a new
value reaches, write ``CHEST`` while no slot is in flight.

Notation
--------

``rnd`` and ``sat`` are those of :doc:`../architecture`. ``bitlen(x)`` of a non-negative integer
is the number of bits needed to write it (bitlen(0) = 0). Complex products are formed at full
precision and their I and Q parts are rounded separately with the same shift. Every formula
acts on each antenna a separately.

.. list-table:: Constants by DMRS type
   :header-rows: 1

   * - Quantity
     - Type 1
     - Type 2
   * - DMRS REs per RB and CDM group, R
     - 6
     - 4
   * - Pairs of REs per RB, Q_RB
     - 3
     - 2
   * - Subcarriers per pair, S
     - 4
     - 6
   * - Offset of CDM group g, D_g
     - g
     - 2 g
   * - Subcarrier of RE j of group g in the allocation, pos(j)
     - 4 floor(j/2) + 2 (j mod 2) + g
     - 6 floor(j/2) + (j mod 2) + 2 g
   * - Store region size, J_MAX
     - 1,638
     - 1,092

J = R ``rb_count`` is the number of REs of a CDM group in the allocation. The allocation
subcarrier k runs from 0 to 12 ``rb_count`` - 1, and k = 0 is carrier subcarrier
12 ``rb_start``.

A layer v uses the combo (g, t) and the FD cover bit f of its port (see :doc:`pxo_dmrs`). The
combos are numbered in the order in which the layers first use them, so layer 0 always uses
combo 0 (at most four combos).

Occasion intake
---------------

The LS store has four pages of 3,276 REs of four antennas, each page in 16 banks of 205 words
of 152 bits (four antennas of 19-bit I and Q). RE j of group g goes to address g J_MAX + j of its page, bank (address mod 16),
word floor(address / 16). Pages are taken in ring order from page 0 after a reset or clear. A
single-symbol occasion takes the next page. A double-symbol occasion takes the next two pages,
the sum beats in the first and the difference beats in the second (modulo 4). Four pages hold
the two occasions that INTERP needs at once, also for double-symbol DMRS.

A read returns the sixteen REs that start at a base address, RE i of them from bank
(base + i) mod 16. The regions of groups 1 and 2 do not start on a multiple of 16, so every
reader (the filter taps, the noise walk and the correlation walk) takes RE i from that bank and
not from bank i.

Between occasions ``dmrs_chest_ready`` is low while ``dmrs_chest_valid`` is low, so it never
depends on the beat's fields, which are unknown after a reset until the first beat. It is high
for the first beat of an occasion once all of these hold, and it then stays high until the last
beat:

- the occasion's pages are free,
- the previous occasion's record is written (ten cycles after its last beat) and the record
  FIFO of four entries has room,
- for occasion 0, the set choice of every earlier slot is done (see `Set selection`_).

An occasion's pages are freed 24 cycles after the last filter operation of the last group that
needs them (see `Group order`_).

Every stored value is derotated by the phase ramp of the window back-off and of the centre of
the set's delay window. With b = B, the effective back-off of ``ctl_fram_cfg.backoff``, n = 9 +
``fft_size`` (log2 of the FFT size) and
C the set's centre word (42,467 for sets 0 to 3, 15,729 for sets 4 to 7), the phase slope in
units of 2^-20 turn per subcarrier is

   theta = (b x 2^(20 - n) + C) mod 2^20,

fixed at the first beat of occasion 0 of the slot. The set is the slot's set of `Set
selection`_. For allocation subcarrier k,

   phi(k) = (k theta) mod 2^20, i = floor((phi(k) + 128) / 256) mod 4096,

and the rotation factor (CS, SN) = (cos, sin)(2 pi i / 4096) x 32767 comes from the quarter-wave
table Q[r] = round(32767 sin(2 pi r / 4096)), r = 0 to 1024, folded by the quadrant q = i / 1024
and r = i mod 1024:

.. list-table:: Quadrant folding
   :header-rows: 1

   * - q
     - CS
     - SN
   * - 0
     - Q[1024 - r]
     - Q[r]
   * - 1
     - -Q[r]
     - Q[1024 - r]
   * - 2
     - -Q[1024 - r]
     - -Q[r]
   * - 3
     - Q[r]
     - -Q[1024 - r]

The LS values z arrive with 19-bit I and Q, the three fraction bits of the REB word included,
so z x 2^(E - 3) is the LS value on the 16-bit scale of the exponent E (see :doc:`pxo_dmrs`).
The stored value of a beat with LS value z at k = pos(j) is

   s.re = sat(rnd(z.re CS - z.im SN, 15), 19), s.im = sat(rnd(z.re SN + z.im CS, 15), 19),

which is z exp(j 2 pi phi / 2^20). sat acts only when abs(z) exceeds 262,143, which needs REB
values above half of full scale. The store exponent is E_s = E - 3, so s x 2^E_s is the stored
value in REB units of the 16-bit scale.

While the beats arrive the unit also records, for the occasion:

- the peak P = bitlen of the OR over all stored I and Q magnitudes of all combos and antennas,
- for the beats of combo 0, in arrival order, the count N0, the power
  power[a] = sum of rnd(z.re^2 + z.im^2, 16) and the lag correlation
  corr = sum over antennas and over beats n >= 2 of (rnd(re(z_n conj(z_n-2)), 16),
  rnd(im(z_n conj(z_n-2)), 16)), with z the 19-bit beat values.

The shift of 16 gives power and corr the scale that 16-bit LS values with a shift of 10 had, so
``chest_meas_t`` and the figures of `Set selection`_ keep their meaning.

The lag of two REs joins REs with the same FD cover, 120 kHz apart for type 1 and 180 kHz apart
for type 2, so corr / power falls with the delay spread. `Set selection`_ uses the values of
occasion 0.

Set selection
-------------

Every descriptor uses one coefficient set, fixed at the first beat of its occasion 0. In this
section a slot means one descriptor, that is one in-flight entry. With ``CHEST.AUTO`` set (the
reset value) it is the automatic choice, and with ``CHEST.AUTO`` clear it is
``CHEST.WIENER_SET``.

The automatic choice is made from the measurements of occasion 0 of the previous descriptor
that the unit processed, in dispatch order, once that descriptor's group 0 has finished its
noise walk. The previous descriptor can belong to the same slot or to an earlier one, so the
second descriptor of a slot takes its set from the first. The first descriptor after a reset or
clear uses set 0. The current occasion cannot be used, because the set's window
centre sets the derotation of every stored value, which is applied while the occasion
arrives. So the choice follows the channel one processed slot late. It adds no latency in
normal operation, because the previous slot's group 0 ends long before the next slot's first
DMRS symbol. Only when the unit falls that far behind does the first beat of occasion 0 wait for
it.

With P the sum of ``power[a]`` over the four antennas, (C.re, C.im) = (``corr_re``,
``corr_im``), N0 the count, E the exponent, and NV the sum of ``nv[a]`` with ``nv_exp`` of
that occasion:

- sh = max(0, bitlen(P) - 15), p = floor(P / 2^sh), c.re = sat(floor(C.re / 2^sh), 16) and
  the same for c.im.
- The window is narrow when p > 0 and (c.re^2 + c.im^2) x 2^16 >= T_DS x p^2, with T_DS the
  threshold (``SEL_DS_THR``) of the DMRS type of the measured descriptor, whose lag the
  correlation has. The type of the descriptor that will use the set does not matter. Then the
  set is 4 + i, otherwise i.
- L(x) = 2 (bitlen(x) - 1) + b, with b the bit below the leading one of x (0 when x = 1), is
  twice log2(x), rounded down to a half.
- The SNR figure m is -128 if P = 0 or N0 = 0, 127 if NV = 0, and otherwise
  min(max(L(P) - L(N0) + 20 + 4 E - L(NV) - 2 ``nv_exp``, -128), 127).
- i = 0 if m >= T0, else 1 if m >= T1, else 2 if m >= T2, else 3, with T0, T1 and T2 the signed
  thresholds of ``SEL_SNR_THR``.

m is twice log2 of the LS power per RE over the noise variance per RE. The reset thresholds
(29, 20 and 14) come from the bit-true model's figures for DMRS type 1 with a 300 ns channel,
where m was 11 at 10 dB, 17 to 18 at 20 dB and 24 to 25 at 35 dB per-antenna SNR, so the set
changes near 40, 25 and 15 dB. Type 2 with PRG size 2 gave lower figures while its windows of
8 REs used real rows (14 at 35 dB with double-symbol DMRS at 100 ns in the case of
``test-top_e2e_type2_double``), and gives 29 in that case with the complex rows. Where the
noise estimate stays high, as for allocations of 1 RB, the choice tends to a set of lower
design SNR.
c^2 / p^2 is the squared lag correlation, which for an exponential delay profile of rms spread
tau is 1 / (1 + (2 pi f_lag tau)^2) with f_lag = 120 kHz (type 1) or 180 kHz (type 2). The
reset thresholds are that value at 150 ns. The bit-true model gave lower figures than this
formula (0.91 for type 2 at 100 ns and 35 dB), so with the reset thresholds the narrow window is
chosen only for much shorter delay spreads. Noise lowers c^2 / p^2 too, so at low SNR the wide
window is kept.

Groups
------

A slot has n = ``pxo_occ_count(desc)`` occasions and as many groups. The groups are processed
in the order their occasions arrive, one at a time, and the PRG segments below bound every
walk over a group.

Groups 0 to u - 1, with u = ``pxo_used_groups(desc)``, serve REs. u is one more than
``pxo_hold_group`` of the last PDSCH symbol, so a group from u on holds no PDSCH symbol (for
example the group of a last occasion at symbol 13). Such a group runs its noise and
correlation walks and sends its reports, but it streams no sets, so ``pxo_mmse`` and
``pxo_eq`` never see it and every set of a slot reaches ``pxo_mmse`` before the slot's
completion record.

Time modes
~~~~~~~~~~

Group g uses occasion g alone (it holds) when ``time_mode`` is HOLD or when g = n - 1. Otherwise
(INTERP and g < n - 1) it uses occasions g and g + 1 with the weight alpha of occasion g + 1,
an integer from 0 to 256 (256 is 1):

- start(o) is the first symbol of occasion o, end(o) its last symbol, and d = 1 for
  double-symbol DMRS, else 0. The time of occasion o in half symbols is T(o) = 2 start(o) + d.
- The group's symbols run from g_lo = 0 (g = 0) or end(g) + 1 (g > 0) to g_hi = end(g + 1).
  Only PDSCH symbols count: first = max(g_lo, ``sym_start``) and
  last = min(g_hi, ``sym_start`` + ``sym_count`` - 1).
- D = T(g + 1) - T(g), and N = first + last - T(g) if first <= last, else N = 0.
- alpha = min(max(rnd(N x RECIP[D], 8), 0), 256) with RECIP[D] = floor(65536 / D + 1/2).

So alpha / 256 is the position of the group's centre (first + last) / 2 between the two
occasions. For DMRS at symbols 2 and 11 and PDSCH symbols 2 to 13, group 0 runs from symbol 2
to 11, N = 9, D = 18, RECIP[18] = 3641 and alpha = 128.

Group order
~~~~~~~~~~~

Group g runs these steps in this order:

1. It takes occasion g's record. In INTERP with g < n - 1 it also waits for occasion g + 1's
   record, so no set of the group leaves before occasion g + 1 has been taken in.
2. The noise walk over occasion g's combo 0. ``chest_ctl_meas`` pulses at its end.
3. For g > 0, the correlation walk over combo 0 of occasions g and g - 1 (see `Occasion
   correlation`_). ``chest_trk_meas`` pulses at its end, or at the end of step 2 for g = 0.
4. The stream of its sets, for a group below u.

Occasion g - 1's pages are freed after group g's stream, and the last occasion's pages after
the last group's stream. So every occasion stays in the store until the next occasion of its
slot has been correlated with it.

Segments
~~~~~~~~

With ``prg_size`` 2 or 4 RBs, a segment boundary lies before every allocation RB r for which
(``rb_start`` + r + ``ref_rb``) mod P_RB = 0, with P_RB the PRG size. With ``prg_size`` wideband
the allocation is one segment. A segment from RB r0 to r1 (exclusive) holds the pairs
Q_RB r0 to Q_RB r1 of every group.

Noise walk
~~~~~~~~~~

The noise window length L_n, in REs, is the smallest of 16 (type 1) or 32 (type 2), J, and
12 or 8 (type 1 or 2) for PRG size 2, 24 or 16 for PRG size 4. Windows start at the first RE
of each segment and step by two REs while the whole window lies in the segment. At most 512
windows are used. For each window starting at RE w, two REs are predicted: j = w + L_n/2 - 1
with the noise row of L_n as stored, and j = w + L_n/2 with that row reversed (tap i uses
coefficient L_n - 1 - i). The row's coefficients c (Q3.13, with c = 0 at the predicted RE) and
its weight W come from the noise ROM.

The rows of windows with at most four REs of each FD cover (L_n = 6 for type 1, L_n = 4 or 8
for type 2) are complex, c_i = a_i + j b_i (see `Coefficient sets`_). For these windows the
second prediction, j = w + L_n/2, uses the reversed and conjugated row, so tap i uses
a_(L_n-1-i) - j b_(L_n-1-i). Every other row is real (b_i = 0) and is used as above.

For each predicted RE, with s the stored values of combo 0 and the sums over i < L_n,

   P.re = sum of (a_i s_(w+i).re - b_i s_(w+i).im), P.im = sum of (a_i s_(w+i).im + b_i s_(w+i).re)

   r = rnd(s_j x 2^13 - P, 12)   (per I and Q, one fraction bit)

   q = rnd((r.re^2 + r.im^2) W, 12)

and q is added to the antenna's sum S[a]. After each window the window count is incremented,
and whenever it is a power of two the sums are latched. The walk ends at the last window.
With K the latched window count and 2K residuals:

- if K = 0, nv[a] = 0 and nv_exp = 0,
- otherwise sh = max(0, bitlen(max of S[a] over a) - 16), nv[a] = min(rnd(S[a], sh), 65535)
  and nv_exp = sh - 2 - log2(2K) + 2 E_s - 1 - d, with d = 1 for double-symbol DMRS and 0
  otherwise.

nv[a] x 2^nv_exp is then the noise variance per RE of antenna a in absolute REB units: the
weight W = round(2^12 / (1 + sum of c_i^2)) makes q an unbiased estimate of the stored value's
noise variance, 2^-2 undoes the fraction bit of r, and the last terms convert the stored
units to REB units.

Frames
~~~~~~

Each allocation subcarrier k is one frame of four cycles, cycle c handling combo c of the
group's occasion when it exists. A group that interpolates has frames of eight cycles, and
cycle 4 + c handles combo c of occasion g + 1 with the same window and row. For subcarrier k in
segment [r0, r1):

- q0 = Q_RB r0, q1 = Q_RB r1, the window length in pairs Qw = min(8, q1 - q0),
- the window's first pair w = min(max(floor(k / S) - 4, q0), q1 - Qw), so the window holds the
  REs 2w to 2w + 2Qw - 1 of each group,
- the output offset of combo c of group g is x = k - S w - D_g, measured from the window's
  first RE.

Qw is one of 3, 6 or 8 for type 1 and 2, 4, 6 or 8 for type 2. The row of (type, Qw, x) in the
set's interpolator ROM is stored for x_min <= x <= x_half. Larger x use the mirrored row
x' = X - x with its first 2Qw coefficients reversed.

.. list-table:: Interpolator rows
   :header-rows: 1

   * - Type
     - x_min
     - x_half
     - X
     - Row base for Qw
   * - 1
     - -1
     - 2 Qw - 1
     - 4 Qw - 2
     - Qw 3: 0, Qw 6: 7, Qw 8: 20
   * - 2
     - -4
     - 3 Qw - 3
     - 6 Qw - 5
     - Qw 2: 37, Qw 4: 45, Qw 6: 59, Qw 8: 79

The row is at ROM address 128 x ``wiener_set`` + base + (x - x_min). Coefficient i of the row
multiplies RE 2w + i of the combo. Coefficients from 2Qw on are zero.

Filter arithmetic
~~~~~~~~~~~~~~~~~

For a combo with coefficients c (Q3.13) and stored values s of its group and TD component, the
sums over the even and the odd taps are exact:

   A = sum over even i of c_i s_(2w+i), B = sum over odd i of c_i s_(2w+i).

The even taps are the REs with k' = 0. The port with FD cover bit f = 0 takes P = A + B and the
port with f = 1 takes P = A - B, which applies the port's FD-OCC sign (+1, -1) to the LS
values. Then, per layer v with combo and f of its port,

   Pr = rnd(P, 12)   (one fraction bit in stored units)

   u = (rnd(K CS, 15), rnd(K SN, 15)) with (CS, SN) for phi(k) and K from the table below

   h[v][a].re = sat(rnd(Pr.re u.re + Pr.im u.im, Sh), 16)

   h[v][a].im = sat(rnd(Pr.im u.re - Pr.re u.im, Sh), 16)

with Sh = P + 2 (P the occasion's peak bits), which multiplies by exp(-j 2 pi phi(k) / 2^20)
and by K / 2^15. Layers v >= ``layers`` are zero.

K removes the DMRS boosting of TS 38.214 Table 4.1-1 together with the factor sqrt(2) of the
Gold removal:

.. list-table:: DMRS scale K = round(2^15 / (sqrt(2) beta))
   :header-rows: 1

   * - ``cdm_no_data``
     - beta
     - K
   * - 1
     - 1 (0 dB)
     - 23,170
   * - 2
     - sqrt(2) (3 dB)
     - 16,384
   * - 3
     - sqrt(3) (4.77 dB)
     - 13,378

The set's exponent is h_exp = E_s + P - 14 - d, so that h x 2^h_exp is the channel H[a][v] of
:doc:`../architecture` (Channel and weight semantics) in absolute REB units, for the REB values
of the occasion's symbols.

The set keeps the 16-bit h of ``chest_set_t``. Sh follows the peak of the stored values, so the
largest h stays near 2^13.5 whatever the width of the stored values, and its rounding is half an
LSB at that scale. The three fraction bits of the LS values reach h through the stored values,
the exact filter sums and Pr, which keeps one fraction bit of the 19-bit stored unit.

A group that holds sends h and h_exp of its occasion. A group that interpolates computes h_A,
h_exp_A for occasion g and h_B, h_exp_B for occasion g + 1 with the rules above (each with its
own E, P and peak shift, and the same phi(k), K and noise) and sends, per layer and antenna,

   h_exp = max(h_exp_A, h_exp_B), s_A = min(h_exp - h_exp_A, 17), s_B = min(h_exp - h_exp_B, 17)

   h.re = rnd((256 - alpha) rnd(h_A.re, s_A) + alpha rnd(h_B.re, s_B), 8)

and the same for the imaginary part. rnd with a shift of 17 or more turns every 16-bit value
into 0, so the limit of 17 changes nothing. The result never exceeds 32,767 in magnitude.

Channel set
~~~~~~~~~~~

.. list-table:: Fields of each ``chest_set_t``
   :header-rows: 1

   * - Field
     - Value
   * - ``idx``
     - In-flight entry of the slot
   * - ``group``
     - g, the occasion number
   * - ``sc``
     - k, the subcarrier offset inside the allocation
   * - ``first``, ``last``
     - k = 0, and k = 12 ``rb_count`` - 1
   * - ``h_exp``, ``h[v][a]``
     - As above, zero for v >= ``layers``
   * - ``nv_exp``, ``nv[a]``
     - The group's noise, the same in every set of the group

Every set of a group carries the noise of its own noise walk, also when the group
interpolates.

Measurement reports
~~~~~~~~~~~~~~~~~~~

``chest_ctl_meas`` pulses when the noise walk of group g ends, and ``chest_trk_meas`` when its
correlation walk ends (g > 0) or with ``chest_ctl_meas`` (g = 0). Both carry the occasion's
``idx``, ``occ``, ``count`` (N0), ``exponent`` (E), ``power``, ``corr_re`` and ``corr_im``, and
the group's ``nv`` and ``nv_exp``. ``chest_trk_meas`` also carries ``occ_corr_valid`` (g > 0),
``occ_corr_re`` and ``occ_corr_im`` (X below, zero for g = 0), and ``wiener_set``, the set of
the slot (see `Set selection`_), from which ``pxo_trk`` knows the centre word C of the
derotation. In ``chest_ctl_meas`` these four fields are zero.

Occasion correlation
~~~~~~~~~~~~~~~~~~~~

For g > 0 the correlation walk reads the stored values of combo 0 of occasion g (s) and of
occasion g - 1 (s'), at the same store addresses, and sums over the J REs j of the group and the
four antennas

   X.re = sum of rnd(s_j.re s'_j.re + s_j.im s'_j.im, 16)

   X.im = sum of rnd(s_j.im s'_j.re - s_j.re s'_j.im, 16)

which is s conj(s'). Both occasions are derotated with the slot's single theta, so the phase of
X is the phase that the channel turned between the two occasions, with the exponents E of the
two occasions as scale (the shift of 16 keeps the scale of 16-bit stored values). ``pxo_trk`` takes the DMRS frequency error from this phase and the time
between the occasions' first symbols, which it finds from the descriptor of ``idx``. The walk
reads 16 REs of each occasion per 10 cycles, so it takes 10 ceil(J / 16) cycles plus about 20.

Coefficient sets
----------------

The ROMs are generated by ``rtl/chest/gen/gen_wiener.py``, which writes
``pxo_chest_wiener_rom.sv``, ``pxo_chest_noise_rom.sv`` and ``pxo_chest_sin_rom.sv`` and says so
in their title comment. The committed files are the reference. ``gen_wiener.py --report``
prints the expected errors below, and the script's ``tables()`` returns every table as integers
for a model.

.. list-table:: Sets
   :header-rows: 1

   * - ``wiener_set``
     - Assumed delay window (us)
     - Design SNR (dB)
   * - 0, 1, 2, 3
     - -0.3 to 3.0
     - 50, 30, 20, 10
   * - 4, 5, 6, 7
     - -0.2 to 1.2
     - 50, 30, 20, 10

The window is given after the back-off is removed, relative to the FFT window timing.

Each interpolator row solves the Wiener equation for the first port of a CDM group with both
ports present. The design delay profile of a window [t_lo, t_hi] has taps at
tau_m = t_lo + 2 ns (m + 1/2) for m = 0 to M - 1, M = round((t_hi - t_lo) / 2 ns), and the power

   q_m = sum over rho of e_rho(tau_m) / (sum over m' of e_rho(tau_m')) for rho = 100, 300 and
   1,000 ns, with e_rho(tau) = exp(-tau / rho) for tau >= 0 and 0 before,

   w_m = q_m / (sum of q) + 10^(-20/10) / M, then normalized to a sum of 1.

So the profile is the mean of three exponential profiles that start at the FFT window timing,
plus a floor 20 dB down over the whole window. With C = (t_lo + t_hi) / 2 the centre of the
derotation,

   R(d) = sum over m of w_m cos(2 pi x 30 kHz x d x (tau_m - C)) for d subcarriers,

   R_zz[i][l] = R(p_i - p_l)(1 + s_i s_l) + 10^(-SNR/10) delta_il, r_i = R(x - p_i),

   c = R_zz^-1 r,

with p_i the RE offsets of the window (as in the position table) and s_i = (-1)^i the second
port's cover. R is the real part of the profile's correlation, because real coefficients see
only that part. The coefficients are rounded to Q3.13 (16 bits). The largest is 28,819.

The noise rows (one per DMRS type and noise window length, for each of the two windows) are the
same equation for predicting RE L_n/2 - 1 of the combined value z = H1 + s H2 from the other REs,
at 60 dB design SNR. W = round(2^12 / (1 + sum of c_i^2)) uses the rounded coefficients.

The complex rows (L_n = 6 for type 1, 4 and 8 for type 2) are designed with the full complex
correlation instead of its real part, and always from the design profile (tau_m, w_m) of the
window of sets 4 to 7, -0.2 to 1.2 us, while C stays the centre of the row's own window (1.35 us
for sets 0 to 3, 0.5 us for sets 4 to 7):

   Rc(d) = sum over m of w_m exp(-j 2 pi x 30 kHz x d x (tau_m - C)).

With t = L_n/2 - 1, the indices i and l running over the REs of the window other than t,

   R_il = Rc(p_i - p_l)(1 + s_i s_l) + 10^-6 delta_il, r_i = Rc(p_i - p_t)(1 + s_i s_t),

   c = conj(R^-1 r), c_t = 0.

The real parts a and the imaginary parts b are rounded to Q3.13 separately, and
W = round(2^12 / (1 + sum of (a_i^2 + b_i^2))) uses the rounded parts. A real row cannot follow
the phase that the derotation leaves on a channel whose delays lie far from C (a 300 ns channel
sits about 1 us before the centre of sets 0 to 3), and with four or fewer REs of a cover that
phase, not the noise, dominates the residual at high SNR. The narrow profile matches the delays
of channels inside the cyclic prefix better than the wide one, which a predictor from so few REs
cannot average over.

Expected interpolation error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the noiseless mean square error of the rounded coefficients of a window of 8
pairs, relative to the port's power, for both ports of the group present with the same
exponential delay profile of 300 ns rms. The profile has taps at delays from 0 to 3 us in steps
of 6 ns, power proportional to exp(-delay / 300 ns), and the first tap at the FFT window timing
(the back-off removed). "Centre" is the mean over the outputs x = 4S - 4 to 5S - 1 (the
interior outputs of a group offset of 0), and "worst" is the largest error over every output x
of the window. ``gen_wiener.py --report`` prints the table.

.. list-table:: Expected error at 300 ns rms (dB)
   :header-rows: 1

   * - Set
     - Type 1 centre
     - Type 1 worst
     - Type 2 centre
     - Type 2 worst
   * - 0
     - -71.3
     - -41.6
     - -67.6
     - -25.4
   * - 1
     - -50.9
     - -30.2
     - -52.1
     - -20.3
   * - 2
     - -40.8
     - -23.4
     - -40.0
     - -15.9
   * - 3
     - -29.9
     - -15.9
     - -28.2
     - -11.1

Sets 4 to 7 assume a window of 1.4 us and are meant for delay spreads well below 300 ns. The
worst outputs are the last subcarriers beyond the outermost DMRS RE of a group at an allocation
edge (up to four subcarriers for type 2), where the filter extrapolates. The noiseless 4 x 4
target at 300 ns relies on set 0 with a wideband PRG, where edges are two of 3,276 subcarriers.
With PRG sizes 2 and 4 every segment has such edges and the error is set by them.

The design profile favours early paths. A channel whose paths stay within the cyclic prefix
(0 to 2.3 us) is interpolated as well as or better than with a uniform profile, but a channel
spread evenly over the whole window from -0.3 to 3.0 us gets about 10 dB more interior error
(-56.9 dB for set 0, type 1) and a worst type 2 output of -12.4 dB. Paths beyond the cyclic
prefix cause intersymbol interference anyway.

Expected noise estimate
~~~~~~~~~~~~~~~~~~~~~~~

With both ports of a CDM group present, the two FD covers make the REs of the other cover carry
no information about an RE, so a window predicts from its same-cover REs alone, which lie 120
kHz (type 1) or 180 kHz (type 2) apart. What the predictor leaves of the channel in its residual
raises the estimate above the noise, most at high SNR. ``gen_wiener.py --report`` prints the
expected estimate over the true noise of every row for a 300 ns exponential channel (the same
profile as above) with the noise 30 dB below the power of z, together with the figures of a
real row and of a complex row designed for that channel and SNR:

.. list-table:: Expected noise estimate at 300 ns rms and 30 dB SNR, sets 0 to 3 (dB)
   :header-rows: 1

   * - L_n
     - Type 1
     - Type 2
   * - 4
     -
     - 17.4
   * - 6
     - 4.2
     -
   * - 8
     -
     - 5.3
   * - 12
     - 0.0
     - 2.7
   * - 16
     - 0.0
     - 0.1
   * - 20 to 32
     -
     - 0.0

Windows with at most four REs of a cover (allocations of 1 RB, type 2 allocations of 2 RBs and
type 2 with PRG size 2) stay high at 30 dB SNR. A complex row designed for the true 300 ns
profile and SNR still gives 3.9 dB (type 1, 6 REs), 3.9 dB (type 2, 8 REs) and 17.4 dB (type 2,
4 REs), because two or three REs of a cover 120 or 180 kHz apart cannot separate that
channel's curvature from noise. Real rows gave 12.5, 14.3 and 28.9 dB for sets 0 to 3. For sets
4 to 7, whose centre lies near such a channel, real rows gave 4.1, 5.6 and 19.3 dB, so the
complex row of type 1 is 0.1 dB higher there. Closer figures need REs from another occasion or
a rotation measured on the occasion itself.

Register window
---------------

``pxo_chest_regs`` holds the registers of the window ``WIN_CHEST`` (see :doc:`../interface`).
It passes the thresholds to the unit as ``sel_cfg_t`` and keeps the figures of each automatic
choice that the unit reports as ``sel_status_t``. It answers in the access cycle from the
request alone, as the window protocol of :doc:`../architecture` requires.

Throughput and latency
----------------------

The intake accepts one beat per cycle. A group's noise walk issues one filter operation per
predicted RE (two for type 2 windows of more than 16 REs and for complex rows), at most 1,024
predictions, and its result is ready about 20 cycles after the last operation. The
correlation walk follows for g > 0. The stream then issues one set per four cycles whatever
the number of combos (eight cycles when the group interpolates), and a set enters the FIFO
about 25 cycles after its frame started. The output FIFO holds eight sets and frames wait for room, so ``chest_mmse_ready``
may stall for any time. An occasion's pages are reused only after the next group's stream ends,
so an occasion's intake may wait for the stream of an earlier group.

INTERP latency
~~~~~~~~~~~~~~

In INTERP mode no LLR of group g < n - 1 can leave before occasion g + 1 has been taken in, and
the LLRs of the last group follow in the stream. The 128-bit LLR port then sets the latency,
which the interface page gives under INTERP latency. The 60 us target applies to HOLD mode,
where sets of a group never wait for a later occasion.

Memories and arithmetic units
-----------------------------

.. list-table:: Resources
   :header-rows: 1

   * - Item
     - Size
   * - LS store
     - 64 banks (4 pages) of 205 x 152 bits, each as two ``pxo_ram_sp`` of 128 and 24 bits
       (macros of 256 x 128 and 256 x 32)
   * - Interpolator ROM
     - 8 sets x 105 rows x 16 coefficients of 16 bits
   * - Noise ROM
     - 2 windows x 14 rows x (32 coefficients + weight)
   * - Sine table
     - 1,025 x 15 bits, four copies
   * - Filter
     - 128 multipliers of 16 x 19 bits, adder trees of three levels
   * - Occasion correlation
     - 8 complex multipliers of 19 x 19 bits

Reset and clear
---------------

``rst_n`` and ``ctl_dp_clear`` empty the intake, the record FIFO, the walk, the noise
accumulator control, the output FIFO and the set counter, free all four store pages, restart
the page ring at page 0 and drop the automatic set choice (the next slot uses set 0). The
store contents, the ROM outputs and the data path registers are not reset and are written
before use. ``rst_n`` also resets the thresholds of ``pxo_chest_regs``.

Checks
------

The bound checker ``pxo_chest_chk`` asserts that a set is held until accepted, that a set names
a slot in flight and a group below u, that a store page is never written and read in the same
cycle, that the sets in flight never exceed the output FIFO, that the sets of a group run from
subcarrier 0 without gaps with ``first`` and ``last`` in place, and that layer 3 is zero when
the slot has fewer than four layers. It also asserts that every row of the correlation walk
lies inside the region of the CDM group of combo 0, from g J_MAX to g J_MAX + J, and
``pxo_chest_xcorr_chk`` asserts that the correlation keeps exactly the row's REs, in the banks
from the base's bank on. It assumes that ``pxo_dmrs`` holds a beat until accepted.

The walk computes the window of the next frame in three look-ahead stages and the weight alpha
of the group in five stages. Each stage has a valid bit, which is cleared when the stage's
source moves (a frame is loaded or the group ends), and the first frame of a group is loaded
only when the last look-ahead stage and the last weight stage are valid. ``pxo_chest_walk_chk``
and ``pxo_chest_setup_chk`` assert that the valid bits fill in order, that a valid last
look-ahead stage holds the walk's current position, that the first weight stage holds the
current descriptor's occasions, and that a frame or a weight is loaded only from a valid stage.

The walk registers the in-flight entry of an occasion when it takes the record and decodes the
slot configuration from that register in the following cycle. ``pxo_chest_setup_chk`` asserts
that the register equals the table entry while the walk decodes it and computes the weight.
