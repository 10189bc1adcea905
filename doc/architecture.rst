Microarchitecture
=================

The block is a real-time front end followed by an elastic back end. The front end (ingress,
framer, FFT and resource-element buffer) runs at the sample rate and never stalls. The back end
(DMRS extraction, channel estimation, MMSE solve and equalization) works one slot at a time, in
dispatch order, and follows the front end by at most the two slots that the resource-element
buffer holds. ``pxo_ctl`` holds the registers, the descriptor queue and the in-flight table that every
back-end unit reads its slot configuration from.

.. code-block:: text

    4x AXIS in --> pxo_ingress --> pxo_fram --> pxo_fft --> pxo_reb
                    DC, gain, NCO   CP strip,    radix-2^2,   two slots,
                                    window,      512..4096,   4 antennas
                                    f0 phase     BFP             |
                                                                 +--> pxo_dmrs --> pxo_chest
                                                                 |                     |
                                                                 |                 pxo_mmse
                                                                 |                     |  weights
                                                                 +-------------------> pxo_eq --> LLR AXIS
    APB4 <--> pxo_ctl: registers, queue, in-flight table, completion records --> AXI4, irq

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Rate
   * - ``pxo_ingress``
     - Skew buffers, vector alignment, DC removal, gain, NCO derotation
     - One vector per 3 clocks
   * - ``pxo_fram``
     - Symbol grid, CP removal, window back-off and slips, f0 phase, symbol buffer, peak and
       energy
     - Writes at the sample rate, reads 2 samples per clock
   * - ``pxo_fft``
     - 2-parallel radix-2^2 FFT, 512 to 4,096, block floating point
     - 2 samples per clock, 8,192 clocks per 4,096-point symbol of 4 antennas
   * - ``pxo_reb``
     - Two slots of REs for 4 antennas in 224 one-port banks, per-position metadata, ownership
     - 2 writes and up to 2 reads of 4 antennas per clock
   * - ``pxo_dmrs``
     - Gold sequence, DMRS extraction, cover removal, TD-OCC despreading
     - One DMRS RE of 4 antennas per clock
   * - ``pxo_chest``
     - LS store, noise and delay-spread measurement, Wiener interpolation, symbol groups
     - One channel set per 6 clocks or faster
   * - ``pxo_mmse``
     - Gram matrix, noise load, LDL solve, weights, SINR, ping-pong weight buffer
     - Two lanes of one set per 12 clocks
   * - ``pxo_eq``
     - Drift phase ramp, W y, SINR sums, max-log demapping, RE map, LLR packing
     - One RE with all its layers per 2 clocks
   * - ``pxo_ctl``
     - APB4 registers, descriptor queue, dispatch, in-flight table, completion records, irq,
       soft reset
     - 
   * - ``pxo_pss``
     - SSB shift, decimation to 3.84 Msps, PSS correlation under five frequency hypotheses,
       power average, peak detector
     - 16 complex MACs per clock, one decimated sample per 96 clocks
   * - ``pxo_sss``
     - Search sequence and registers, SSS and PBCH DMRS detection, accumulation over bursts
     - One burst in about 50,900 clocks
   * - ``pxo_trk``
     - Acquisition loads of the NCO and the grid (the loops are not built)
     - 

Each unit has its own page with its internals and numerics:
:doc:`units/pxo_ingress`, :doc:`units/pxo_fram`, :doc:`units/pxo_fft`, :doc:`units/pxo_reb`,
:doc:`units/pxo_dmrs`, :doc:`units/pxo_chest`, :doc:`units/pxo_mmse`, :doc:`units/pxo_eq`,
:doc:`units/pxo_ctl`, :doc:`units/pxo_pss`, :doc:`units/pxo_sss` and :doc:`units/pxo_trk`.

Arithmetic conventions
----------------------

These rules hold in every unit unless its page says otherwise.

- ``rnd(x, s)`` adds 2^(s-1) and shifts right arithmetically by s (round half up). For s = 0 it
  returns x.
- ``sat(x, w)`` clamps x to the symmetric range -(2^(w-1) - 1) to 2^(w-1) - 1. The value
  -2^(w-1) never leaves a saturating stage, so negation and conjugation never overflow.
- A complex product is formed as four real products and two sums at full precision before any
  rounding.
- An exponent e attached to a block of values v means the true value is v x 2^e. Exponents are
  absolute. The FFT exponent refers to the unnormalized DFT of the framer's 16-bit samples,
  Y[k] = sum over n of x[n] exp(-j 2 pi k n / N).
- A resource element (``cplx_re_t``, 19-bit I and Q) carries ``RE_FRAC_W`` = 3 fraction bits
  below the scale of its exponent, so an RE value y with exponent e stands for y x 2^(e - 3).
  This holds from the FFT output through the REB and for the LS values of ``pxo_dmrs``. The
  exponent keeps the value that a 16-bit word of the same level would carry.

The package ``pxo_pkg`` has ``pxo_rnd_shift`` and ``pxo_sat`` for constants and checkers.

Interfaces between units
------------------------

Signals are named source_destination_meaning. Payload types are in ``pxo_pkg``.

Control and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: From ``pxo_ctl``
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``ctl_dp_enable``
     - 1
     - Datapath enabled (``CTRL.ENABLE``)
   * - ``ctl_dp_clear``
     - 1
     - Synchronous clear of all datapath control state, two cycles at the end of a soft reset
   * - ``ctl_carrier_cfg``
     - ``carrier_cfg_t``
     - FFT size, carrier RBs, f0 phase word, SSB centre. Stable while enabled
   * - ``ctl_ingress_cfg``
     - ``ingress_cfg_t``
     - DC enable, gain, NCO word. Sampled by ``pxo_ingress`` at its block boundaries
   * - ``ctl_fram_cfg``
     - ``fram_cfg_t``
     - Grid offset and the effective back-off B of the interface page. Stable while enabled
   * - ``ctl_be_cfg``
     - ``be_cfg_t``
     - Wiener set, noise floor, drift, LLR scale. Sampled by each back-end unit at the start of
       a slot, except the drift, which ``pxo_ctl`` copies into the in-flight entry (``drift``)
       when it dispatches the slot
   * - ``ctl_fram_slip_advance``, ``ctl_fram_slip_retard``
     - 1 each
     - A pending slip, held until ``fram_ctl_slip_done``
   * - ``ctl_fram_abs_slot``
     - ``abs_slot_t``
     - Number of the slot in progress, updated the cycle after ``fram_ctl_slot_start``
   * - ``ctl_reb_claim_valid``, ``ctl_reb_claim``
     - 1, ``reb_claim_t``
     - One-cycle claim of the symbols of a dispatched slot by its in-flight entry (``idx``):
       ``eq_mask`` for the PDSCH symbols, ``dmrs_mask`` for the DMRS symbols
   * - ``ctl_reb_flush``
     - 1
     - Pulse in the cycle after the search's slot alignment loads the slot counter. The REB
       clears its written flags and ignores the writes of the old numbering up to the next
       symbol 0. No claim is in flight then
   * - ``ctl_be_table``
     - ``inflight_table_t``
     - The in-flight table. Entries are allocated in ring order from index 0 and freed in the
       same order, so every back-end unit walks the ring with its own pointer
   * - ``ctl_eq_abort``
     - 1
     - Level, close the open LLR stream for a soft reset
   * - ``ctl_eq_stats_ready``
     - 1
     - The completion FIFO can take a slot's statistics

.. list-table:: To ``pxo_ctl``
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``fram_ctl_slot_start``
     - 1
     - Pulse when the first sample of symbol 0 of a slot reaches the framer
   * - ``fram_ctl_slip_done``
     - 1
     - Pulse when the pending slip has been applied
   * - ``fram_ctl_busy``
     - 1
     - High from the set-up of a symbol's stream to the FFT until its last beat has left
   * - ``fft_ctl_busy``
     - 1
     - High from a symbol's first input beat until its done record
   * - ``ingress_ctl_drop``
     - 4
     - Pulse, one vector discarded because of a full skew buffer on port n
   * - ``ingress_ctl_align_lost``
     - 1
     - Pulse, discard count overflow
   * - ``reb_sym_table``
     - ``reb_sym_table_t``
     - Per ring position: written flag, slot number, exponent, saturation count
   * - ``reb_ctl_overrun``
     - ``reb_overrun_vec_t``
     - Three report lanes, each a valid pulse, a slot and a mask of in-flight entries. Every
       valid lane names the entries that still needed a symbol of that slot when it was
       overwritten (see :doc:`units/pxo_reb`)
   * - ``mmse_ctl_clamp``, ``mmse_ctl_clamp_idx``
     - 1, ``inflight_idx_t``
     - Pulse, one weight set of that in-flight entry was flagged for a lost rank
   * - ``eq_ctl_stats_valid``, ``eq_ctl_stats``
     - 1, ``eq_slot_stats_t``
     - Valid/ready with ``ctl_eq_stats_ready``, the slot's last LLR has been accepted
   * - ``eq_ctl_abort_done``
     - 1
     - Pulse, the stream is closed (or was not open) after ``ctl_eq_abort``

A slot's entry is freed when ``pxo_ctl`` accepts its statistics. The record status is built from
the entry's ``overrun`` and ``input_error`` flags, which ``pxo_ctl`` sets from the overrun and
drop pulses while the entry is valid.

Front end
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``ingress_fram_valid``, ``ingress_fram_vec``
     - 1, ``ant_vec_t``
     - One four-antenna vector, at most one every 3 clocks. No backpressure
   * - ``fram_fft_valid``, ``fram_fft_beat``
     - 1, ``fram_fft_beat_t``
     - Samples x[n] and x[n + N/2] of one antenna, n from 0 to N/2 - 1 on N/2 consecutive
       cycles, antennas 0 to 3 in turn. Gaps only between antennas
   * - ``fram_fft_meta``
     - ``fram_sym_meta_t``
     - Slot, symbol, peak of max(abs(I), abs(Q)) and energy sum of I^2 + Q^2 over the four
       antennas' windows. Stable from the first beat of antenna 0 to the last of antenna 3
   * - ``fft_reb_valid``, ``fft_reb_beat``
     - 1, ``fft_reb_beat_t``
     - Bins k and k + N/2 of one antenna, k from 0 to N/2 - 1 in the FFT's output order
   * - ``fft_reb_done_valid``, ``fft_reb_done``
     - 1, ``fft_reb_done_t``
     - Pulse after the last beat of antenna 3, with the saturation count of the symbol

Bin k of an N-point FFT holds subcarrier N_sc/2 + k for k below N_sc/2, and bin N - j holds
subcarrier N_sc/2 - j for j from 1 to N_sc/2, where N_sc = 12 ``N_RB``. Other bins are dropped.
Subcarriers below N_sc/2 form the lower half-band of the REB, the others the upper half-band.

Resource-element buffer readers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer is a ring of 28 positions. Symbol l of slot s is at position
``pxo_reb_pos(s, l)`` = 14 (s mod 2) + l, so the last two slots are held.

``pxo_dmrs`` and ``pxo_eq`` each have a read port. A reader holds ``<r>_reb_rd_valid`` with
``<r>_reb_rd_pos`` and ``<r>_reb_rd_sc`` (subcarrier in the carrier) until
``reb_<r>_rd_ready`` is high. The four antennas' REs arrive on ``reb_<r>_rd_data``
(``re_vec_t``) with ``reb_<r>_rd_valid`` exactly ``REB_RD_LAT`` cycles after the accept. When
both readers want the same ring position in one cycle, ``pxo_dmrs`` is served and ``pxo_eq``
waits, whatever their half-bands. An FFT write beat to a position wins over both reads of that
position. Ready never depends on the subcarrier.

A reader must check ``reb_sym_table`` before it reads a symbol: the entry at the symbol's
position must be written and carry the reader's slot number. When it has finished with a
symbol it pulses ``<r>_reb_release`` with ``<r>_reb_release_pos`` and ``<r>_reb_release_idx``,
the in-flight entry of the slot it read for. ``pxo_dmrs`` releases each DMRS symbol of the slot
and ``pxo_eq`` each PDSCH symbol, including the ones with no data REs.

Back end
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``chest_mmse_valid``, ``chest_mmse_ready``, ``chest_mmse_set``
     - valid/ready, ``chest_set_t``
     - One channel set per subcarrier and group, in allocation order, groups in order
   * - ``mmse_eq_stamp``
     - ``wbuf_stamp_t [1:0]``
     - Stamp of each weight-buffer half: claiming slot and group, and the count of sets
       written from the first allocated subcarrier on
   * - ``eq_mmse_release``, ``eq_mmse_release_half``
     - 1, 1
     - Pulse, ``pxo_eq`` has finished with a half
   * - ``eq_mmse_rd_valid``, ``eq_mmse_rd_half``, ``eq_mmse_rd_sc``
     - 1, 1, ``SC_W``
     - Weight read request, subcarrier offset inside the allocation
   * - ``mmse_eq_rd_ready``
     - 1
     - Accept. Low while ``pxo_mmse`` writes the bank the request needs
   * - ``mmse_eq_rd_valid``, ``mmse_eq_rd_wset``
     - 1, ``wset_t``
     - Weight set, ``WBUF_RD_LAT`` cycles after the accept

Groups are used in order, and the half of group g of the n-th group since clear is n mod 2, in
both ``pxo_mmse`` and ``pxo_eq``. ``pxo_mmse`` claims a half only after ``pxo_eq`` has released
it, and ``pxo_eq`` reads a half only while its stamp carries the slot and group it wants and
its count is past the subcarrier. The groups that serve REs are groups 0 to
``pxo_used_groups(desc)`` - 1, up to the group of the last PDSCH symbol. ``pxo_chest`` streams
sets for these groups only, and ``pxo_eq`` releases each of them, even a group with no data REs.
So a slot's last set reaches ``pxo_mmse`` before its completion record.

Symbol groups
-------------

An occasion is a DMRS symbol, or a pair of adjacent DMRS symbols when ``dmrs_double`` is set.
The occasions of a slot are numbered 0 to at most 3 in time order. In HOLD mode, group i uses
occasion i and holds the data symbols after occasion i up to and including the DMRS symbols of
occasion i + 1. Group 0 also holds every symbol before occasion 0 and the symbols of occasion
0. The last group holds every symbol after the last occasion. So the number of groups equals
the number of occasions, and data REs inside a later occasion's DMRS symbols use the previous
occasion. ``pxo_pkg`` has ``pxo_occ_starts``, ``pxo_occ_ends``, ``pxo_occ_count``,
``pxo_hold_group`` and ``pxo_used_groups`` for these rules, and every unit uses them.

Channel and weight semantics
----------------------------

A channel set carries, for one subcarrier and group, ``h[v][a]`` with exponent ``h_exp`` such
that the REB value of antenna a, taken to absolute units with its symbol exponent, is the sum
over layers v of H[a][v] x_v plus noise, where x_v is the unit-energy PDSCH symbol of layer v.
DMRS power boosting is already removed. ``nv[a]`` with ``nv_exp`` is the noise variance per RE
of antenna a in the same absolute units. Layers at and above ``layers`` are zero.

A weight set carries ``w[v][a]`` with exponent ``w_exp`` such that z_v, the sum over antennas of
W[v][a] y_a with y in absolute units, is the unbiased estimate of x_v. ``sinr[v]`` is the
post-equalization SINR of layer v, unsigned with 4 fraction bits. ``pxo_eq`` forms z_v from the
REB values by adding the data symbol's exponent to ``w_exp``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Organization
   * - Symbol buffer
     - ``pxo_fram``
     - 16 banks (symbol parity, antenna, half) of 2,048 x 32 bits on one-port macros
   * - FFT delay lines
     - ``pxo_fft``
     - About 4,096 complex words, the largest stages on macros
   * - Resource-element buffer
     - ``pxo_reb``
     - 224 banks (ring position, antenna, half-band) of 1,638 used of 2,048 x 38 bits
   * - LS store
     - ``pxo_chest``
     - One value per DMRS RE, CDM group and antenna for the occasions of a slot
   * - Weight buffer
     - ``pxo_mmse``
     - Two halves of 3,276 weight sets, each half banked by subcarrier parity

Every RAM sits behind ``pxo_ram_sp`` or ``pxo_rf_1r1w``. The one-port wrapper's checker fails on
a read and a write in one cycle, so every bank has one owner per cycle.

Unit register windows
---------------------

Registers that belong to one unit's function are kept in a register block next to that unit
and reached through a window of ``pxo_ctl``. Each window is 64 bytes (16 registers).

.. list-table:: Windows
   :header-rows: 1

   * - Window
     - Addresses
     - Register block
   * - ``WIN_CHEST``
     - 0x140 to 0x17C
     - Wiener set selection of ``pxo_chest``
   * - ``WIN_SRCH``
     - 0x180 to 0x1BC
     - Cell search of ``pxo_sss``
   * - ``WIN_TRK``
     - 0x1C0 to 0x1FC
     - Frequency and timing loops of ``pxo_trk``

``pxo_ctl`` drives ``ctl_win_req[w]`` (``win_req_t``) and reads ``win_ctl_rsp[w]``
(``win_rsp_t``). In the access cycle of an APB4 access inside window w, ``sel`` is high and
``addr`` holds the byte offset inside the window. The block answers in the same cycle, from
``addr``, ``wdata``, ``locked`` and its own unit's state: ``valid`` when the offset is one of
its registers, ``refused`` when a write to it must get ``pslverr`` (read-only, locked, a value
out of range, a request its unit cannot take now), and ``rdata``. The search block also uses
the datapath enable and ``ctl_srch_idle`` (no descriptor queued or in flight, no soft reset)
to refuse a start. ``commit`` is high in the cycle a write is taken, and the block updates its
register at that edge. ``locked`` is high while ``CTRL.ENABLE`` is high or a soft reset runs.
A window with no block answers ``valid`` low, so every access to it gets ``pslverr``.
``pxo_ctl`` drives ``sel``, ``write``, ``addr`` and ``wdata`` from flops that it loads in the
APB4 setup phase, so the answer and the commit cross the two units only once per cycle.

Search and tracking
-------------------

Cell search is ``pxo_pss`` (decimation, PSS correlation and peak detection) and ``pxo_sss``
(the search sequencer, SSS and PBCH DMRS detection). Tracking is ``pxo_trk``. Once a search or
tracking has run, ``pxo_trk`` is the only unit that changes the NCO word, the symbol grid and
the window slips.

A vector index names a sample time everywhere. Vector n is the n-th vector that
``pxo_ingress`` emits since enable (``vec_idx_t``, 32 bits, wrapping), and ``pxo_fram`` counts
the same vectors. Every load into ``pxo_ingress`` or ``pxo_fram`` names the vector from which it
applies, so the model reproduces it whatever the processing latency. A load must be presented
at least 64 cycles before the named vector leaves ``pxo_ingress``. A load that comes later is
ignored and counted as a fault by the bound checker of the receiving unit.

.. list-table:: Search and tracking interfaces
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``fram_trk_sym_valid``, ``fram_trk_sym``
     - 1, ``fram_sym_start_t``
     - Pulse when the first vector of a symbol span is taken: slot, symbol, vector index of
       that vector, and the slip applied to the span
   * - ``trk_ingress_nco_valid``, ``trk_ingress_nco``
     - 1, ``nco_load_t``
     - NCO word from vector ``at`` on. The phase accumulator continues, only its increment
       changes. While a search or tracking runs, this word replaces ``NCO_FREQ``
   * - ``trk_fram_grid_valid``, ``trk_fram_grid``
     - 1, ``grid_load_t``
     - Grid restart. Vector ``at`` is the first vector of the cyclic prefix of symbol ``sym``.
       The slot in progress is closed without a slot start, and the next symbol 0 starts a slot
   * - ``trk_fram_slip_advance``, ``trk_fram_slip_retard``
     - 1 each
     - Pending slip of the DLL, with the rules of the ``SLIP`` register, held until
       ``fram_ctl_slip_done``. While tracking is enabled a write to ``SLIP`` gets ``pslverr``
   * - ``srch_trk_acq_valid``, ``srch_trk_acq``
     - 1, ``srch_acq_t``
     - First PSS detection of a search: vector index of the first useful sample of the PSS
       symbol, N_ID(2) and the frequency hypothesis in 15 kHz steps (-2 to 2)
   * - ``chest_trk_meas_valid``, ``chest_trk_meas``
     - 1, ``chest_meas_t``
     - The measurements of each finished DMRS occasion, for the DMRS timing and frequency
       estimates
   * - ``trk_ctl_stats``
     - ``trk_stats_t``
     - Residual CFO and timing error for the completion record, sampled by ``pxo_ctl`` at a
       slot's start
   * - ``trk_ctl_drift``
     - 16 bits
     - Drift per symbol in 2^-16 samples. Replaces ``DRIFT`` in ``ctl_be_cfg`` while the timing
       loop is enabled

The rules below hold for both units.

- A search runs only while slot processing is stopped, and samples must arrive at the
  carrier's real rate during it.
- The first burst of a search acquires. On its PSS detection ``pxo_trk`` loads the NCO and the
  grid at vectors it names, and later bursts are predicted one SSB period ahead, confirmed by
  their PSS and transformed on the corrected grid. A search of N bursts accumulates up to N - 1
  SSBs. A burst that is not confirmed is skipped.
- A search ends with the slot alignment one SSB period after its last burst. The final grid
  restart also loads the NCO with the whole frequency estimate of the search, integer and
  fractional, and sets the FLL's word to it with its 12 fraction bits. If no PSS was
  detected within two periods, no burst could be processed, or the SSS check fails, the search
  stops with a not-found status and ``IRQ_STATUS.SEARCH_DONE`` after its last burst, or with
  ``SSB_CENTER.HALF`` set at the first slot start after the shift has been taken out.
- ``pxo_sss`` reads SSB REs through the read port of ``pxo_dmrs``, which it owns while a
  search runs.
- An SSB half a subcarrier off the carrier grid (``SSB_CENTER.HALF``) is brought onto the grid
  by the NCO. ``pxo_trk`` adds 15 kHz to the search-start load and the acquisition load, and
  takes it out by a load at the vector of the final grid restart, or before a search without
  a cell ends. The PSS mixer and the framer work on the grid as for an SSB on it.
- The frequency loop updates only on symbols that a firmware downlink mask allows and whose CP
  correlation, normalized by the symbol energy, exceeds a threshold register. On all other
  symbols it holds. The same applies between bursts of a search.
- While tracking is enabled the loop owns the NCO word, and a firmware write to ``NCO_FREQ``
  gets ``pslverr``.
- An estimate measured on symbol s takes effect at the first vector of symbol s + 2.
- The loops hold while a search runs, from the ``START`` write to its end. A search start
  waits until the last NCO load of ``pxo_trk`` has reached its vector, so it never meets a
  pending FLL load.
