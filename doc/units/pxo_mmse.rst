pxo_mmse
========

``pxo_mmse`` turns each channel set from ``pxo_chest`` into an unbiased MMSE weight set and a
post-equalization SINR per layer, and stores them in a ping-pong weight buffer that ``pxo_eq``
reads. For one subcarrier and symbol group it forms the Gram matrix G = H^H H of the active
layers, adds the noise load, factors the result as L D L^H in block-scaled fixed point, solves
for W = (G + s I)^-1 H^H and for the diagonal of (G + s I)^-1, removes the per-layer bias and
normalizes the weights to 16 bits with one exponent per set.

The arithmetic below is bit exact. The bit-true model reproduces it from this page alone.

Design
------

.. code-block:: text

   chest set --> accept --> Gram (4 antennas, 1 per clock) --> block scaling --> LDL^H, 4 column cells
                  |                                                                  |
                  |   (one set per 6 clocks, each lane one per 12)                   v
                  |                                           lane 0 (even offsets) / lane 1 (odd)
                  |                                           column solve, 8 columns per set
                  |                                                                  |
                  +-- claim, stamp                  bias removal, SINR, output scaling
                                                                                     |
   pxo_eq <-- read port <-- weight buffer: 2 halves x 2 lane banks of pxo_ram_sp <---+

The unit is one fixed-latency pipeline. A set is accepted, its Gram matrix is accumulated over
the four antennas, it is scaled and factored, and it is handed to the solve lane of its
subcarrier parity. Each lane streams eight right-hand columns through a forward substitution, a
diagonal scaling and a backward substitution. The post stage, shared by the lanes, removes the
bias, computes the SINR, normalizes the set and writes it into the bank of its lane. Every set
takes 113 cycles from its accept to its write (measured by ``make test-mmse_unit``), so sets are
written in the order they arrive.

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 22 18 60

   * - Section
     - Stages
     - Work
   * - Accept
     - 1
     - Layers at and above L zeroed, noise floor and layer count taken
   * - Gram
     - 4 + 1
     - One antenna per cycle, ten 16 x 16 complex products, exact accumulation
   * - Block scaling
     - 5
     - Largest diagonal, exponent, shifts, rounding, noise load
   * - LDL columns 0 to 2
     - 13 each
     - Pivot clamp, reciprocal (6 stages), multipliers (3), Schur update (3)
   * - LDL column 3
     - 7
     - Pivot clamp and reciprocal
   * - Rounding bound
     - 9
     - Beside column 3 and the dispatch, rows of L^-1, their norms and the pivot flags
   * - Solve lane
     - 1 + 8 + 23
     - Operands stored, then eight columns, one per cycle, each through 2 feed, 9 forward, 3
       diagonal and 9 backward stages
   * - Post
     - 4 + 14 + 6
     - One layer per cycle through the bias, SINR and unbiasing stages, then output scaling and
       the write

Every product is registered alone, and its sum or rounding follows in the next stage. The
products are 16 x 16 (Gram), 24 x 25 and 26 x 24 (factorization), 24 x 19 and 19 x 25
(reciprocal), 18 x 18, 18 x 20 and 20 x 20 (rounding bound), 26 x 32 and 32 x 25 (solve), and
18 x 32 and 32 x 25 (post). The 26 x 24 Schur products and every product with a 32-bit operand
except 18 x 32 are too slow in one stage, so each is formed as two registered partial products,
one per half of the wider operand with the low half taken as unsigned. The next stage adds the
halves ahead of its sum or shift, so the results are exact and no stage is added. The lanes read
their operand bank a cycle ahead of each multiplier, from the tag of the next item.

The factorization cells and the post stage take a set per cycle and so run at most one cycle in
six, and each lane is busy eight cycles in twelve.

Four kinds of flop store carry a set's data beside the narrow pipelines: a 3-entry FIFO in
each LDL column holds the matrix until its Schur update, a 9-entry FIFO holds the channel and
the scaling results across the factorization, each lane keeps the operands of its last three
sets in a 3-slot bank, and an 8-entry FIFO holds the flag and b of each set from the end of
the rounding bound, two cycles after the dispatch, until the post stage takes the set. The
FIFOs are the common ``pxo_fifo`` kept in flops. Their depths follow from the accept spacing,
which the bound checker asserts, together with the absence of overflow.

``pxo_mmse_recip`` carries a side band of ``SIDE_W`` bits through its own valid chain, so a
flag that belongs to the operand leaves with the result. The LDL columns pass the clamp flag
of the pivot this way, and the post stage the flag of a zero error.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``ctl_dp_clear``
     - in
     - 1
     - Synchronous clear of every set in flight, the stamps and the claim state
   * - ``ctl_be_cfg``
     - in
     - ``be_cfg_t``
     - ``noise_floor`` is sampled when the first set of group 0 of a slot is accepted
   * - ``ctl_be_table``
     - in
     - ``inflight_table_t``
     - ``desc.mode.layers`` of entry ``idx`` is read when a set is accepted
   * - ``chest_mmse_valid``, ``chest_mmse_ready``, ``chest_mmse_set``
     - in, out, in
     - 1, 1, ``chest_set_t``
     - Channel sets, valid/ready
   * - ``mmse_eq_stamp``
     - out
     - ``wbuf_stamp_t [1:0]``
     - Stamp of each weight-buffer half
   * - ``eq_mmse_release``, ``eq_mmse_release_half``
     - in
     - 1, 1
     - Pulse, ``pxo_eq`` has finished with a half
   * - ``eq_mmse_rd_valid``, ``eq_mmse_rd_half``, ``eq_mmse_rd_sc``
     - in
     - 1, 1, ``SC_W``
     - Weight read request, held until accepted
   * - ``mmse_eq_rd_ready``
     - out
     - 1
     - Read accept
   * - ``mmse_eq_rd_valid``, ``mmse_eq_rd_wset``
     - out
     - 1, ``wset_t``
     - Weight set, ``WBUF_RD_LAT`` (2) cycles after the accept
   * - ``mmse_ctl_clamp``, ``mmse_ctl_clamp_idx``
     - out
     - 1, ``inflight_idx_t``
     - Pulse when a flagged weight set (see `Flag`_) is written

Input sets and rate
-------------------

``chest_mmse_set.sc`` is the subcarrier offset inside the allocation. The sets of a group arrive
with offsets 0, 1, 2 and so on, the first with ``first`` set and the last with ``last`` set, and
groups arrive in order. The layer count L is ``ctl_be_table[idx].desc.mode.layers``, read at the
accept, with 0 taken as 1 and values above 4 taken as 4. Layers v of L and above are treated as
zero whatever ``h[v]`` holds.

A set is accepted when all of these hold:

- at least 6 cycles have passed since the previous accept,
- at least 12 cycles have passed since the previous accept with the same parity of ``sc`` (the
  same lane),
- for a set with ``first`` set, the half it claims is free (see `Weight buffer`_), and
- the unit is out of reset for at least one cycle and ``ctl_dp_clear`` is low.

So each lane takes one set per 12 cycles and the unit one set per 6 cycles.

Arithmetic
----------

All quantities are integers. ``rnd(x, s)`` and ``sat(x, w)`` are those of the
microarchitecture page. ``sh(x, t)`` is ``rnd(x, t)`` for t > 0 and x x 2^-t (a left shift) for
t <= 0. ``bitlen(x)`` of a non-negative integer is the number of bits needed to write it, so
bitlen(0) = 0 and bitlen(1) = 1. ``floor`` and ``ceil`` act on integers divided by two. A complex
product is formed at full precision, and its real and imaginary parts are rounded separately
with the same shift. Complex values below are pairs (re, im).

Gram matrix
~~~~~~~~~~~

With h[v][a] the input values (16-bit, ``-32768`` allowed) and h[v][a] = 0 for v >= L, the Gram
matrix is exact:

   G[i][j] = sum over a of conj(h[i][a]) x h[j][a], for 0 <= j <= i <= 3.

Only the lower triangle is formed. G[i][i] is real and below 2^34.

Noise load and floor
~~~~~~~~~~~~~~~~~~~~

The noise load is the mean of the four antennas' noise variances, floored by the register
``NOISE_FLOOR``, which is in the format of ``nv`` (a 16-bit mantissa with the set's ``nv_exp``):

   n_m = max(nv[0] + nv[1] + nv[2] + nv[3], 4 x noise_floor)

so sigma^2 = n_m x 2^(nv_exp - 2) in absolute units. Expressed in the units of G (which are
2^(2 h_exp)) the load is n_m x 2^e_s with e_s = nv_exp - 2 - 2 h_exp.

Block scaling
~~~~~~~~~~~~~

One exponent is chosen per set so that the largest diagonal element of A = G + s I lies between
2^20 and 2^22:

- m_g = the largest G[v][v] over v < L, b_g = bitlen(m_g).
- b_s = bitlen(n_m) + e_s, or minus infinity when n_m = 0.
- P = max(b_g, b_s), E = P - 21, E_b = ceil(P / 2) - 21.

The scaled matrix and right-hand sides are:

- A[i][j] = (sh(Re G[i][j], min(E, 40)), sh(Im G[i][j], min(E, 40))) for j < i.
- s_n = sh(n_m, min(E - e_s, 24)).
- A[v][v] = sh(G[v][v], min(E, 40)) + s_n for v < L, and A[v][v] = 2^21 for v >= L.
- B[v][a] = (sh(Re h[v][a], min(E_b, 24)), sh(-Im h[v][a], min(E_b, 24))), the conjugate of the
  channel, so B = H^H.

A[i][j] fits 24 bits and B[v][a] 23 bits. The true matrices are A x 2^(E + 2 h_exp) and
B x 2^(E_b + h_exp).

Reciprocal
~~~~~~~~~~

``recip(d)`` takes an integer 1 <= d < 2^24 and returns (r, k) with 1/d close to
r x 2^-(23 + k):

1. k = bitlen(d) - 1 and m = d x 2^(23 - k), so 2^23 <= m < 2^24.
2. i = bits 22 to 14 of m (9 bits) and y0 = RECIP_TABLE[i].
3. t = m x y0, u = rnd(2^43 - t, 19).
4. r = rnd(y0 x u, 19).

RECIP_TABLE[i] = floor(2^19 x 1024 / (1024 + 2 i + 1) + 1/2) for i = 0 to 511, which is the
reciprocal of the centre of the table interval, unsigned 19 bits. Step 3 and 4 are one Newton
step y1 = y0 (2 - m y0). The result r lies in (2^22, 2^23] and is accurate to about 2^-20. The
table is generated by ``rtl/mmse/gen_recip_table.py`` into ``rtl/mmse/pxo_mmse_recip_table.sv``.

LDL factorization
~~~~~~~~~~~~~~~~~

S starts as the lower triangle of A. The columns j = 0, 1, 2, 3 are processed in this order, and
within a column the steps run in this order:

1. Pivot. d_j = Re S[j][j]. The floor of the column is F_j = max(256, floor(A[j][j] / 4,096)),
   with A[j][j] the scaled diagonal element before the factorization (noise load included). If
   j < L and d_j < F_j, the pivot is clamped and d_j = F_j. From here on d_j is the pivot as
   used.
2. (r_j, k_j) = recip(d_j).
3. Multipliers. For i > j, l[i][j] = (sat(rnd(Re S[i][j] x r_j, 5 + k_j), 26),
   sat(rnd(Im S[i][j] x r_j, 5 + k_j), 26)). The format is signed with 18 fraction bits.
4. Schur update. For every k and i with j < k <= i, using the values of S from before this
   step, p = l[i][j] x conj(S[k][j]) and
   S[i][k] = (sat(Re S[i][k] - rnd(Re p, 18), 24), sat(Im S[i][k] - rnd(Im p, 18), 24)). On
   the diagonal (i = k) only the real part is updated and the imaginary part is zero.

Inactive layers keep d_v = 2^21 and l[i][v] = 0, and are never clamped.

Rounding bound
~~~~~~~~~~~~~~

A pivot of a rank-deficient matrix keeps only the rounding error of the earlier columns, and
that error grows with the squared norm of row j of L^-1. Each pivot is therefore compared with
this norm, formed from the multipliers at 9 fraction bits:

1. t[i][k] = (rnd(Re l[i][k], 9), rnd(Im l[i][k], 9)) for i > k.
2. Row j of L^-1, with m[j][j] = 2^9 and, for c < j,
   m[j][c] = (sat(-(sum over k = c to j - 1 of rnd(Re p_k, 9)), 20),
   sat(-(sum over k = c to j - 1 of rnd(Im p_k, 9)), 20)) with p_k = t[j][k] x m[k][c].
   Every m[k][c] on the right has k < j, so the rows are formed in the order j = 1, 2, 3.
3. N_j = sum over c <= j of (Re m[j][c])^2 + (Im m[j][c])^2, which includes 2^18 for c = j.
4. Pivot j is flagged when j < L and either it was clamped or 2^15 x d_j < N_j, that is when
   d_j is below 8 times the squared row norm in units of one LSB of A.

The set is flagged when at least one pivot is flagged. b = max(bitlen(d_j)) over the flagged
pivots, or 0 when none is flagged, so 2^b is the smallest power of two above every flagged
pivot. Flagging changes no weight. It sets ``mmse_ctl_clamp`` and lowers the SINR (see `Bias
and SINR`_).

Solve
~~~~~

F = min(k_0, k_1, k_2, k_3) sets the fixed-point scale of the solution. Eight columns x are
solved with the factors. Column c < 4 is x[v] = B[v][c] (antenna c). Column 4 + v is the unit
vector 2^21 at row v. Every x[v] is a 32-bit complex value, which leaves 10 bits above the scale
of B and of the unit vector.

1. Forward. For j = 0, 1, 2 in this order and each i > j:
   p = l[i][j] x x[j], x[i] = (sat(Re x[i] - rnd(Re p, 18), 32), sat(Im x[i] - rnd(Im p, 18), 32)).
2. Diagonal. For each j: y[j] = (sat(rnd(Re x[j] x r_j, 23 + k_j - F), 32),
   sat(rnd(Im x[j] x r_j, 23 + k_j - F), 32)).
3. Backward. For j = 3, 2, 1 in this order and each i < j:
   p = conj(l[j][i]) x y[j], y[i] = (sat(Re y[i] - rnd(Re p, 18), 32), sat(Im y[i] - rnd(Im p, 18), 32)).

The result of column c < 4 is w[v][c] = y[v]. The result of column 4 + v gives
q_v = max(Re y[v], 0), the v-th diagonal element of A^-1 times 2^(21 + F).

Bias and SINR
~~~~~~~~~~~~~

For each active layer v:

1. The mean-square error, unsigned with 23 fraction bits:
   e_v = min(sh(n_m x q_v, F + E - 2 - e_s), 2^23). The shift is never below -14 when n_m is not
   zero, and the product is below 2^49.
2. The bias beta_v = max(2^23 - e_v, 2^11).
3. The error of a flagged set. c_v = 0 when b = 0, otherwise c_v = min(sh(q_v, F - 2 - b),
   2^23), which is 2^b x [A^-1]_vv with 23 fraction bits. The reported error is
   e'_v = min(e_v + c_v, 2^23).
4. The SINR in u12.4. If e'_v = 0, ``sinr[v]`` = 65535. Otherwise (r_e, k_e) = recip(e'_v), and
   ``sinr[v]`` is 65535 if k_e < 4, else min(max(rnd(r_e, k_e - 4) - 16, 0), 65535). This is
   16 x (1 / e' - 1).
5. The unbiased weights. (r_b, k_b) = recip(beta_v), and
   u[v][a] = (rnd(Re w[v][a] x r_b, k_b), rnd(Im w[v][a] x r_b, k_b)), which divides the row by
   beta_v / 2^23. Each part of u is below 2^45.

For inactive layers ``sinr[v]`` = 0 and u[v][a] = 0.

Output scaling
~~~~~~~~~~~~~~

Let M be the largest of the 32 values abs(Re u[v][a]) and abs(Im u[v][a]). If M = 0 the set is
written with ``w_exp`` = 0 and all weights zero. Otherwise:

- t = bitlen(M) - 15,
- raw = t - floor(P / 2) - h_exp - F,
- ``w_exp`` = min(max(raw, -128), 127),
- n = min(max(t + w_exp - raw, -16), 48),
- ``w[v][a]`` = (sat(sh(Re u[v][a], n), 16), sat(sh(Im u[v][a], n), 16)).

The weight applied to antenna a for layer v is then ``w[v][a]`` x 2^``w_exp`` in the absolute
units of the channel set.

Flag
~~~~

A flagged set is written like any other, and ``mmse_ctl_clamp`` pulses with
``mmse_ctl_clamp_idx`` = ``idx`` in the cycle the set is written. The record counts these
sets. No value in the pipeline overflows, because every stage saturates.

The flag marks a set whose channel has lost rank within the arithmetic. Let H_L be the channel
of the active layers, 4 antennas by L layers. Every set with rank(H_L) < L and a scaled noise
load s_n of 0 is flagged. Two identical layers make H_L rank-deficient at every L of 2 and
above. Two identical antennas do so only at four layers, because at one to three layers the
layers' columns over the remaining three distinct antennas stay independent, and such a set is
flagged only when it is badly conditioned. With s_n of a few LSB or more the noise load keeps
the null direction's pivot above the bound, and the set is solved as the regular MMSE problem
that it then is.

The clamp floor alone misses such sets. The null direction's pivot of a singular matrix holds
the rounding error of the earlier columns, which is up to several times the squared row norm
of L^-1 and so grows without limit as the leading layers get worse conditioned. With the floor
at 2^-12 of the diagonal, 9 of 3,000 random four-layer sets with two identical antennas kept
such a pivot above the floor. The rounding bound follows that error. Computed with this
arithmetic, every one of 30,000 random four-layer sets with two identical antennas and no noise
has a clamped pivot or a pivot below 2.7 times its squared row norm, while none of the 13,104
channel sets of the two HOLD slots of ``make test-model_back_evm`` (two groups each) has an
unclamped pivot below 10.7 times it, so the factor of 8 lies between the two. Only two of
those sets, both of DMRS type 1, lie below 16 times. The floor itself is unchanged, because a floor of 2^-8 of the diagonal clamps the badly
conditioned subcarriers of ordinary 4 x 4 channels and costs about 12 dB of EVM on the 300 ns
noiseless slot (``make model-evm-budget``).

The SINR of a flagged set treats every flagged pivot as noise. Let z be row j of L^-1 for a
flagged pivot j, so z_j = 1. The solve cannot tell the symbol of layer j from the direction z,
so layer j itself is lost and the estimate of every other layer v carries about z_v times the
symbol of layer j, an error of abs(z_v)^2. The term d_j [A^-1]_vv is at least abs(z_v)^2, because
abs(z_v)^2 / d_j is one of the terms of [A^-1]_vv, and 2^b is above d_j. So c_v raises the
error of layer j to 1, which reports an SINR of 0 and gives LLRs of 0, and raises the error of
every layer tied to the lost direction by at least abs(z_v)^2. Layers with z_v = 0, which
includes every layer after the last flagged pivot, keep nearly their own SINR. The bias
beta_v, and therefore every weight, stays that of the noise load alone.

Accuracy
--------

Let A_t = H^H H + sigma^2 I with the exact channel and sigma^2 of `Noise load and floor`_, and
W_u the weights as written (times 2^``w_exp``). Let beta be the exact bias of layer v,
beta_v = 1 - sigma^2 [A_t^-1]_vv, and kappa the 2-norm condition number of A_t (active layers
only). For every set that is not flagged, kappa <= 1,024 and ``w_exp`` inside -128 to 127:

   ||A_t diag(beta) W_u - H^H||_F <= 2^-12 x kappa / min_v(beta_v) x ||H^H||_F

Here diag(beta) W_u is the biased MMSE weight matrix, so the bound is the residual of
(H^H H + sigma^2 I) W - H^H. It is dominated by the 16-bit output rounding, which the common
exponent applies to every layer. The condition on kappa keeps every solve value inside its 32
bits, because the largest of them is about 2^21 times the ratio of the smallest pivot to the
smallest eigenvalue. ``make test-mmse_unit`` checks the bound on every set that is not flagged, whatever its
condition number.

When in addition kappa <= 1,024 and the set is not flagged, the reported SINR meets, for every
active layer,

   abs(``sinr[v]`` / 16 - min(SINR_v, 4095.9375)) <= 1/32 + 2^-9 x SINR_v + 2^-18 x kappa x (1 + SINR_v)^2

where SINR_v = beta_v / (1 - beta_v) in double precision. Above that condition number the noise
load, which is rounded to the scale of the largest diagonal element, has too few bits for the
weakest direction, and only the residual bound holds.

Weight buffer
-------------

The buffer has two halves. Each half holds up to 3,276 weight sets in two banks, bank b holding
the offsets of parity b at address offset / 2. Each bank is one ``pxo_ram_sp`` of 1,638 words of
the 584 bits of ``wset_t``, which the wrapper places on 15 macros of 2,048 x 39 bits side by
side. The bank's checker fails on a read and a write in one cycle.

The n-th group since reset or clear uses half n mod 2. A set with ``first`` set claims that
half. It can be accepted only when the half is free and no set of the half's previous group is
still in flight. A half is free after reset, after ``ctl_dp_clear`` and after
``eq_mmse_release`` for it, and it stops being free at the claim. The claim writes the stamp of
the half: ``valid`` 1, ``idx`` and ``group`` from the set, ``count`` 0. Each set written to the
half increments ``count`` in the cycle after its write, so ``count`` is the number of sets
written from offset 0 on without a gap. A release clears ``valid``.

The read port serves ``pxo_eq``. A request for (half, offset) is accepted when
``eq_mmse_rd_valid`` is high and the pipeline does not write the same bank of the same half in
that cycle. A write always wins, and the reader waits a cycle. The set arrives on
``mmse_eq_rd_wset`` with ``mmse_eq_rd_valid`` two cycles after the accept. Reading an offset
that has not been written returns whatever the bank holds.

Clear and reset
---------------

``rst_n`` and ``ctl_dp_clear`` drop every set and every read in flight, free both halves, clear
both stamps and restart the group count at half 0. While either is active ``chest_mmse_ready`` and
``mmse_eq_rd_ready`` are low. The weight buffer contents are not cleared.

Checks
------

The bound checker ``pxo_mmse_chk`` asserts the valid/ready rules of the channel-set and read
ports, the read latency, the accept spacing of the unit and of each lane, the dispatch spacing
of each lane, that the two lanes never finish in one cycle, that a claim finds its half free and
drained, that only a claimed half is released, that every write belongs to a set in flight, that
the clamp pulse comes with its write and entry, that the rounding bound finishes two cycles
after the last LDL column, and that each group's offsets arrive from 0
without gaps. Every internal FIFO carries the common FIFO checker, and ``pxo_fifo_flow_chk``
asserts that it never refuses a push and is never popped while empty. Every bank of the weight
buffer carries the common RAM collision checker.

``make test-mmse_unit`` and ``make test-mmse_unit_full`` run the unit testbench in
``dv/unit/mmse``. Its script draws slots of random, correlated, identical-layer,
identical-antenna (also with a third layer close to the sum of the first two), diagonal,
orthogonal, zero, full-scale, small, low-SNR, high-SNR and wide-exponent channels for 1 to 4
layers, feeds them with random gaps (none in the second test), and reads every set back
through the read port as soon as the stamp allows. While the writer works on the same half it
reads earlier offsets again, so that reads meet writes of their bank. Some groups are cut by
``ctl_dp_clear`` or ``rst_n`` while their sets are in flight. The script then checks in double
precision the residual bound and the SINR tolerance of `Accuracy`_. It fails on a missed flag
of any set whose H_L has lower rank than L and whose noise load is at most 2^-22 of the largest
Gram diagonal, so that s_n = 0 (identical layers at two to four layers, identical antennas at
four layers). For every layer of a flagged set it measures the SINR of the written weights in
double precision, the power of the layer's own symbol over the power of the other layers'
symbols and of the noise in its estimate, and fails when ``sinr[v]`` / 16 exceeds twice that
SINR plus 1/8. It also checks zero weights and SINR for inactive layers, the normalization of
the largest weight, a constant accept-to-write latency and, in the second test, an accept every
6 cycles inside a group. It compares every weight set bit for bit with the bit-true model
when ``dv/model`` provides it.
