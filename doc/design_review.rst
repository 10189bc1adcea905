Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only
the requirements and the plan. They worked concrete cases through it and reported the faults
they could show. A second reading of the plan and the requirements added the cases in the
second table. Every fix in the first two tables is in the specification. The last column names
the test or run that covers the case, or says that none exists yet.

Two later changes of the architecture were reviewed the same way, from the requirements, the
plan and the specification pages: the resource-element ring with the channel-estimation modes,
and the cell search. Their findings are in the next two tables. Most of them are open, and the
known-issues list carries each open one.

A reading of the RTL after the units were wired together found the faults of the last table.
Each was fixed at its cause with a test that fails on the code before the fix, except where the
table says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A PDSCH scheduled in the same slot fits neither "wait" nor "late", and slot numbers
       modulo 20 turn an 11-slot-late descriptor into next frame's slot
     - Serious
     - Absolute slot numbers modulo 20,480 with a half-range compare. A descriptor for the slot
       in progress is accepted until its first DMRS symbol is in the REB
     - ``top_dispatch``, ``top_e2e_dispatch``
   * - 2
     - ``pxo_eq`` chases ``pxo_mmse`` through the weight half being written, both on one
       one-port macro
     - Serious
     - Halves banked by subcarrier parity. The write wins and the reader holds a cycle
     - ``mmse_unit`` with the collision checker on every bank, and ``top_load`` at full load
   * - 3
     - Despreading FD-OCC over RE pairs leaks the partner port at about -25 dB against a -38 dB
       EVM target
     - Serious
     - ``pxo_dmrs`` removes the covers without averaging, and the per-port Wiener filter
       separates the CDM ports in delay
     - ``model_back_evm``, which meets the -38 dB target for both DMRS types
   * - 4
     - At 10 ppm the sampling clock drifts 0.044 samples per symbol, 0.88 rad at the band edge
       by symbol 10 in HOLD
     - Serious
     - ``pxo_eq`` applies a per-symbol linear phase from the drift, relative to the group's
       occasion
     - ``model_back_drift``, ``top_e2e_sco`` in ``make model-back-cases``, and
       ``top_e2e_interp_sco`` (INTERP with the drift)
   * - 5
     - The first burst's SSB cannot be transformed
     - Serious
     - Burst 1 acquires, later bursts are predicted and transformed
     - ``sss_unit``, ``test-model_search``. No top-level search test yet
   * - 6
     - A reset in mid-traffic leaves an AXI burst half sent, drops TVALID without a handshake
       and leaves a slot with no end marker. A level soft-reset bit with APB in reset could
       never clear
     - Serious
     - Soft reset drains then clears, closes the slot with an abort beat, finishes the burst.
       The bit clears itself and APB stays live. Hardware reset is asserted with the
       interconnect and sink
     - ``top_soft_reset``, ``top_hard_reset``
   * - 7
     - A weight half still shows 3,276 sets done from the previous slot, so symbols 0 and 1
       use stale weights
     - Serious
     - Halves are stamped with slot and group at claim, the count restarts, and the reader
       waits for its stamp
     - ``top_e2e_bwp``, ``top_e2e_first_slot_high``
   * - 8
     - A tag pool shared by the queue and the slots in flight reuses a draining slot's tag
     - Serious
     - Descriptors are held by value, and an in-flight entry is taken at slot start and freed
       with the record. LATE if none is free
     - ``top_inflight``, ``top_queue``, ``top_e2e_pdsch3``
   * - 9
     - HOLD misses 60 us when the last occasion's DMRS symbols carry data
     - Serious
     - In HOLD, data REs inside an occasion's DMRS symbols use the previous occasion
     - ``top_load`` runs the example slot and both worst HOLD maps at full load
   * - 10
     - INTERP with DMRS at 2 and 11 puts the last LLR at least 210 us after the slot
     - Serious
     - None possible with a 128-bit LLR port. 60 us is measured in HOLD and the INTERP figure
       is a known issue
     - ``top_e2e_interp_*`` check INTERP's LLRs. ``make load-interp`` measures the INTERP
       latency at full load (:doc:`interface`)
   * - 11
     - The PSS correlator has 16 MACs per clock, so small carriers fed at the full rate make
       search results depend on the feed rate
     - Serious
     - Searches need the real sample rate. Rate independence holds outside a search
     - ``top_fe_real_rate`` for the slot side, ``pss_unit`` at the real rate at every size
   * - 12
     - The REB needs 8.95 Mbit of macros for 5.87 Mbit of data
     - Minor
     - Table corrected
     - ``make synth-pxo_reb`` (the ring now takes 224 macros, see known issues)
   * - 13
     - 200 searches are too slow for a per-sample model loop, and a design that misses exactly
       1% fails a third of the time
     - Minor
     - Recursions update at block boundaries, statistics run as their own targets, and the
       design aims at 0.4% misses
     - ``make model-search`` (200 of 200 on each of its three inputs, about 2,550 s on three
       processes), ``make model-search-same`` (the sped-up model unchanged)
   * - 14
     - CSI-RS or TRS REs inside the allocation would be demapped as PDSCH
     - Minor
     - Up to four rate-matching patterns per descriptor
     - ``top_llr_count``, and ``top_e2e_ssb_rm`` in ``make model-back-cases``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The DMRS sequence of SIB1 counts from CORESET 0, not common RB 0, and the descriptor
       cannot say so, so every SIB1 estimate is noise
     - Serious
     - Descriptor field ``ref_rb`` gives the signed offset of carrier RB 0 from the reference
       point, and ``pxo_dmrs`` uses it
     - ``top_e2e_sib1`` in ``make model-back-cases``
   * - R2
     - The frequency loop updates on symbols with no downlink signal, which gives about 730 Hz
       rms of NCO error against a 150 Hz limit
     - Serious
     - The loop updates only on symbols allowed by a downlink mask whose normalized CP
       correlation passes a threshold
     - Not built (tracking)
   * - R3
     - A search that detects no PSS never finishes
     - Serious
     - A search stops after the requested bursts plus one SSB period with a not-found status
     - ``sss_unit``, ``test-model_search``
   * - R4
     - After a skew-buffer overflow the antennas stay misaligned by the discarded count, and a
       new search does not repair it
     - Serious
     - A full buffer still accepts and discards, and the same-numbered vector is discarded on
       all ports
     - ``top_fe_skew``, ``top_irq``
   * - R5
     - Output scaling from total energy clips symbols with a one-RB allocation by about 25 dB
     - Serious
     - The output level is set for the smallest allocation, -45.2 to -39.1 dBFS RMS over all
       bins, which leaves a one-RB 256QAM corner at -12.6 dBFS per component
     - ``top_fe_one_rb``, ``top_fe_one_rb_one_ant``, ``fft_unit``

Review of the buffer ring and the channel-estimation modes
----------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - An ``ABS_SLOT`` write or a search realignment while slots run moves the slot numbers, so
       a descriptor reads another slot's REs with status OK and need counts go stale
     - Serious
     - ``ABS_SLOT`` and ``SRCH_FRAME`` writes are refused while slots are in flight. After a
       renumbering other than a short step forward, each ring half is stale until a whole slot
       of the new numbering has run in it, and descriptors for a stale half are retired LATE
     - ``top_slot_renumber``, ``top_lock_meet``, ``top_dispatch``, ``top_search_frame_found``
       (``SRCH_FRAME`` writes after a found cell, a long and a short step and a refused write)
   * - B2
     - A claim made in the cycle after a symbol's done record waits for a done that has passed,
       so a need is never counted and overruns repeat every two slots
     - Serious
     - The claim is tested against the table's next state, and the page gives the timing from
       the port. The checker asserts that no pending claim waits for a symbol already written
     - ``top_claim_after_done``
   * - B3
     - INTERP with three or four double-symbol occasions deadlocks the channel estimator's
       store
     - Serious
     - Fixed. Descriptors with more than two double-symbol occasions are refused, as NR allows
     - ``top_desc_checks``
   * - B4
     - A disable with slots in flight unlocks ``CARRIER`` and ``TIMING``, and the draining slots
       are read with the new values
     - Serious
     - Locked registers stay locked while descriptors are queued or in flight. A disable
       leaves slots in flight running, and one that waits for a symbol that never came
       completes OVERRUN after a new enable or is discarded by a soft reset
     - ``top_disable_inflight``, ``top_lock_meet``
   * - B5
     - With two or three PDSCHs per slot the later ones end about 168 us and 206 us after the
       slot, because the LLR port serves descriptors one after the other
     - Serious
     - No fix with a 128-bit port that serves slots in order. Listed as a missed target
     - Analysis only, not measured
   * - B6
     - The INTERP row of the ring budget uses the HOLD set rate, which leaves 1,256 clocks of
       margin, not 14,908
     - Minor
     - Fixed in the page. With one set per 8 clocks INTERP needs 28 positions and leaves 1,256
       clocks, and in the worst INTERP case a third descriptor two slots later can be LATE
     - Analysis only, not measured
   * - B7
     - A slot small enough for the equalizer's output FIFO completes OK under a held sink, where
       the page says it overruns
     - Minor
     - Fixed in the pages. Descriptors whose beats fit in the 34 that the equalizer holds
       under a stalled sink complete OK
     - None yet
   * - B8
     - The automatic set choice does not say whose DMRS type sets the threshold
     - Minor
     - The measured descriptor's type sets it, and a later descriptor of a slot takes its set
       from the descriptor before it. The unit now keeps only occasion 0's figures for the
       choice
     - The order by ``top_e2e_bwp``, ``top_e2e_interp_switch`` and ``top_e2e_pdsch3``. The
       type by ``top_e2e_auto_narrow_later``, where a type 1 descriptor uses the narrow window
       chosen on type 2 and chooses the wide one by its own threshold
   * - B9
     - The pivot-floor pages disagreed about the missed-flag rate and the unit test's rule
     - Minor
     - Fixed. The floor of 2^-12 of the diagonal missed 9 of 3,000 singular four-layer sets, so
       every pivot is also compared with its rounding bound, eight times the squared row norm
       of L^-1, and a flagged set reports the SINR of a lost rank
     - ``mmse_unit``, ``mmse_unit_full``, ``model_back_mmse``, ``model_back_same_antennas``,
       ``top_e2e_same_antennas``
   * - B10
     - Stale pages: a 2-bit in-flight index, INTERP called unbuilt, one slot of buffer
     - Minor
     - Fixed in the pages
     - Reading

Review of the cell search
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A confirmation one decimated sample early with ``BACKOFF`` 0 cuts SSB symbol 5 at the
       grid restart, so the search fails, or never ends on its last burst
     - Serious
     - Fixed. The restart after a confirmation is at p' + 5N + 36N/128 as symbol 7, so an early
       confirmation cuts only symbol 6. A burst whose four SSB symbols are not written by the
       tick at p' + 16N is dropped, so the last burst always ends
     - ``sss_unit`` (restart vector and symbol, case ``symbols_late``), ``sss_proc_unit`` (drop
       while waiting). The cut itself is not reproduced at the top level
   * - S2
     - Steps of the input power (TDD, traffic in the SSB band) pass the block-average threshold
       and give false acquisitions
     - Serious
     - Fixed. The threshold scales with W, the energy of the 128 correlated samples, and
       ``FOUND`` needs the winning SSS metric to hold more than 1/21 of the sum over all 336
     - ``pss_unit`` case 5 (noise, then traffic 20 dB stronger: only the PSS is detected),
       ``sss_unit`` case ``sss_check``, ``sss_proc_unit`` (check bit against the reference),
       ``make model-search-threshold`` (first detections on noise, traffic and TDD inputs
       without an SSB, see :doc:`known_issues` for the inputs that still give them)
   * - S3
     - The SSS-to-PSS phase is unambiguous only to 7,007 Hz, so offsets from 7.0 to 7.5 kHz
       around every hypothesis are reported 14 kHz off
     - Serious
     - Fixed. A one-symbol phase between the PSS and the PBCH DMRS of symbol 1, unambiguous to
       14,015 Hz, picks the branch
     - ``sss_proc_unit`` bursts at +7.3 kHz and -7.4 kHz (7,228 Hz and -7,401 Hz)
   * - S4
     - An SSB half a subcarrier off the carrier grid (odd k_SSB) cannot be described
     - Serious
     - Fixed. ``SSB_CENTER.HALF`` (``ssb_half`` of ``carrier_cfg_t``) adds 15 kHz to the NCO
       loads of the search start and the acquisition, and the final grid restart takes it out at
       its own vector. A search without a cell takes it out before it ends. The SSS phases are
       corrected for the known phase step of the shift. The PSS mixer cannot take a half step at
       FFT size 4,096 (its phase has 4,096 steps per turn), and the FFT cannot transform off the
       grid, so the shift is made in the NCO, where the framer sees it too
     - ``trk_unit`` (loads with ``HALF``), ``sss_unit`` (alignment and unshift requests),
       ``sss_proc_unit`` (phase correction), ``model_search_half`` (cells half a subcarrier up
       against a waveform referenced per symbol, the end on noise), ``top_search_half_plus12k``
       (whole search on ``pxo_top`` against the model)
   * - S5
     - Slots started between FOUND and the final realignment carry provisional numbers, so a
       descriptor pushed at SEARCH_DONE is retired LATE
     - Serious
     - Fixed. The search runs until the framer reaches the final restart, and the slot counter
       is loaded with ``FOUND`` and ``SEARCH_DONE``. That load is no renumbering: ``pxo_ctl``
       pulses ``ctl_reb_flush``, ``pxo_reb`` clears its written flags and ignores the writes of
       the provisional numbering up to the next symbol 0, both ring halves start clean, and
       ``STATUS.SLOT_VALID`` stays clear until the first aligned slot starts, so a descriptor
       pushed at ``SEARCH_DONE`` is compared with that slot. Later ``SRCH_FRAME`` loads keep
       the ring-half rule of an ``ABS_SLOT`` write
     - ``sss_unit`` case ``found`` (status and ``START`` while waiting, slot load before the
       done), ``reb_own_unit`` (flush over old numbers equal to and later than the aligned
       slots, trailing old beats and done records, claims that then complete), ``reb-prove``
       (``p_flush_hold``), ``top_search_fixed_minus35`` and ``top_search_half_plus12k`` (a
       descriptor pushed at ``SEARCH_DONE`` for the first aligned slot completes OK with its
       LLR count)
   * - S6
     - Under fading one missed confirmation ends the search, 5% to 16% of 4-burst searches
     - Serious
     - Fixed in the design. After the search accepts a timing the PSS detector allows only its
       N_ID(2) at half the threshold factor, and a burst that is not confirmed is skipped.
       The 200-search statistic has not been measured again
     - ``pss_unit`` cases 7 and 10 (after an accept only its N_ID(2), a weak PSS between the
       two factors detected), ``sss_unit`` case ``found`` (a missed burst between two confirmed
       ones)
   * - S7
     - A second search between FOUND and the final realignment loses its grid restart
     - Minor
     - Fixed by S5. A start before the alignment gets ``pslverr``
     - ``sss_unit`` case ``found``
   * - S8
     - A bursty feed at the average real rate overflows the correlator's one-entry buffer
     - Minor
     - Fixed in the pages. The ``pxo_pss`` page states the burst bound of the feed
     - None yet
   * - S9
     - ``SLIP`` is not refused during a search
     - Minor
     - Fixed. ``pxo_ctl`` refuses a ``SLIP`` write with ``pslverr`` while ``srch_ctl_busy`` is high
     - ``top_search_meet`` (``SLIP`` write during a search), ``top_search_slip`` (both
       directions refused with nothing pending, taken before and after the search)
   * - S10
     - The stated search duration bound can be exceeded by about 0.35 ms
     - Minor
     - Fixed in the pages. The bound is B + 2 periods from ``SRCH_START``, including the wait
       for the slot alignment
     - None yet
   * - S11
     - The window rule names only ``locked``, but the search block also uses the enable and
       the search-idle state, and the control page is stale about the search ports
     - Minor
     - Window rule fixed in the architecture page. The ``pxo_ctl`` page is not changed
     - None yet
   * - S12
     - A ``START`` write in the cycle a search ends and a ``SRCH_FRAME`` write in the cycle of
       the realignment are not in the table of requests that meet
     - Minor
     - Fixed in the pages. Both are in the interface table, which names the last cycle of a
       search, refused, and the first cycle after it, taken
     - ``top_search_end_start`` and ``top_search_end_start_after`` (``START`` in the last cycle
       of a search that ends ``NOT_FOUND`` and in the first after it). The ``SRCH_FRAME`` write
       has no test
   * - S13
     - With L_max = 4 the SSB index of the second half-frame reads 4 too high
     - Minor
     - Fixed. ``SRCH_CTRL.LMAX4`` folds the DMRS hypothesis into the SSB index and the
       half-frame bit (``SRCH_PCI.HALF_FRAME``), and the timing and slot alignment use the
       folded index
     - ``sss_unit`` case ``found_lmax4`` (hypothesis 6 read as index 2 of the second half-frame)
   * - S14
     - Only the 15 kHz part of the frequency offset stays in the NCO after a search
     - Minor
     - Fixed. The final grid restart carries the load of the whole estimate, 15 kHz steps plus
       f_frac, which also becomes the FLL's word with 12 fraction bits
     - ``trk_unit`` (alignment load word and vector), ``model_search_half`` (alignment word
       within one LSB of ``NCO_FREQ`` plus the reported CFO), ``top_search_frame_found``
       (``TRK_NCO`` reads the model's alignment word after the search and after an
       ``NCO_FREQ`` write)

Review of the search rounds
---------------------------

The rounds of the cell search (return to acquisition, exclusion of rejected timings and the
PBCH DMRS end check) were reviewed the same way, from their first version of the ``pxo_sss``
and ``pxo_pss`` pages. The pages carry every fix below, and so does the RTL, with the masking
of R1 inside ``pxo_pss``. The covering tests named below are unit tests, and the top-level
search tests have not run on this RTL (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A source that recurs at the SSB period and was excluded restarts the detector at every
       period, and the unarmed samples after the restart hide a cell about 383D to 513D later,
       so the cell is never acquired
     - Serious
     - ``pxo_pss`` narrows only on an accept from ``pxo_sss`` and drops excluded candidates
       before its peak detector, so no restart follows an excluded detection
     - ``sss_unit`` cases ``reject_list``, ``exclusion_strikes``, ``exclusion_oldest`` and
       ``exclusion_full`` for ``pxo_sss`` (the windows on ``srch_pss_excl``, and the only
       restart of ``pxo_pss`` is a return). ``pss_unit`` cases 8 and 9 for ``pxo_pss`` (an
       excluded recurring source followed by a cell within 127 samples: the cell is detected,
       the source is not). None yet for the whole search
   * - R2
     - One layer of traffic in the SSB band crosses the threshold about 73 times a period, so
       acquiring on the first detection finds a real cell at -3 dB in about 1.5% of rounds
     - Serious
     - A round accepts the detection with the largest M/W over one full SSB period
     - ``sss_unit`` cases ``window_strongest``, ``window_wide_greater``, ``window_wide_less``,
       ``window_random_*``, ``window_image_*``, ``window_last_in`` and ``window_closing_out``.
       The traffic input of the search model is not run on this RTL
   * - R3
     - On a fading channel a true cell fails the SSS share in about 0.7% of rounds at K = 3,
       and its exclusion for the rest of the search loses it
     - Serious
     - A first rejection excludes its timing from the next round only, a second one for the
       rest of the search. The miss of the end checks on the fading channel is to be measured
       on the search model
     - ``sss_unit`` cases ``exclusion_strikes``, ``exclusion_oldest`` and ``exclusion_full``.
       The fading miss has no run yet
   * - R4
     - The stated false-pass figures take the other hypotheses at their mean and are 1.5 to
       100 times too low
     - Minor
     - Exact Beta-tail union bounds in the page
     - Reading
   * - R5
     - ``START`` clears no status field but the exclusion list, and the result registers and
       ``SRCH_ACQ_*`` have no defined value at ``NOT_FOUND``
     - Minor
     - One rule for the clears and the values, the ``EXCLUDED`` count dropped
     - ``sss_unit`` (status reads after each ``START``)
   * - R6
     - A search with many rounds can end more than 2^32 vectors after its first start, and
       ``SRCH_T_OFF`` then wraps
     - Minor
     - ``SRCH_START`` and ``SRCH_T_OFF`` use the start vector of the round
     - ``sss_unit`` case ``found_after_restart``
   * - R7
     - At the REB level of a real SSB the rounding of S_b(n) by 2^16 leaves the noise
       hypotheses at 0 or 1, so a burst without an SSS passes the SSS share (found while the
       search model was written, not by the review)
     - Serious
     - S_b(n) is kept unrounded and saturated to 40 bits
     - ``sss_proc_unit`` checks the new rule, but at the levels of its grids, not at the REB
       level of a real SSB. No test at that level yet

Second review of the search rounds
----------------------------------

The pages of the search rounds were reviewed again after the fixes above, by a reviewer who read
only the requirements and the search sections of the ``pxo_sss``, ``pxo_pss`` and ``pxo_trk``
pages and of the interface, and worked concrete cases through them (a false acquisition next
to a real cell, a failed confirmation at the deadline, a reset, an abort and a ``SLIP`` during a
return, an NCO load open at a restart, empty windows with and without ``SSB_CENTER.HALF``, a
faded cell rejected once, the 32-bit wrap of the exclusion windows, and the register values).
No case gave a wrong cell.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - The exclusion removes only a source whose peak repeats at the same vector each period. A
       data-like source (one layer of traffic, the terminal's uplink) peaks somewhere new every
       period, seldom gets a second strike and can still hide a cell outside the 17 masked
       samples, so the pages' claims about it were false
     - Minor
     - The claims restated on the ``pxo_sss`` page. Such sources cost time, up to R + 1 rounds,
       and never a wrong cell (listed in the known issues)
     - ``make model-search`` (the cell with one-layer traffic and TDD uplink, 200 of 200)
   * - Q2
     - Replacing the oldest entry of a full list can evict an entry with two strikes
     - Minor
     - A new entry goes to the lowest free index, else over the oldest entry with one strike,
       and over an entry with two strikes only when all four have two
     - ``sss_unit`` strike cases, ``pxo_sss_excl_chk``, ``model_search`` (write order)
   * - Q3
     - A rejection that matches two entries, and the choice of a free entry, have no stated
       outcome, so ``srch_pss_excl`` cannot be predicted
     - Minor
     - The lowest-index matching entry takes the strike, and the lowest free index is written
       first
     - ``sss_unit`` strike cases, ``pxo_sss_excl_chk``
   * - Q4
     - ``pxo_fram`` ignores a grid restart that arrives while another is pending, and burst 0 is
       confirmed while the acquisition restart of ``pxo_trk`` is still pending, so burst 1 could
       be dropped in every round. The restart of burst B - 1 can likewise be pending when a
       passing round asks for the final restart
     - Serious
     - ``pxo_sss`` holds a confirmation or final restart request until the first tick past the
       last restart of the search that it knows of, the acquisition restart included, and
       drops a held request at a return or at the end
     - ``sss_unit`` cases of held restarts, ``pxo_sss_seq_chk`` (no request while a restart is
       open), the framer checker's rule on every whole search (``top_search_return``,
       ``top_search_empty_first``, ``top_search_false_first``)
   * - Q5
     - The rise of ``trk_srch_load_open`` is not stated, so an FLL load issued in the cycle of
       the ``START`` write might meet the search-start load
     - Minor
     - None needed: the flag is high from the cycle a load is formed (the port row), so the
       search waits for that load
     - ``top_search_meet``
   * - Q6
     - The ``pxo_trk`` page still described a search of one round and took the acquisition
       vector from the detection, and the interface named the wrong pages for the loads
     - Minor
     - The search-start load of every round, the acquisition load from the accepted image and
       the cross-references stated
     - Reading
   * - Q7
     - Several register values of a search were not given at the cycle level (the change to
       ``CONFIRM``, ``SRCH_START`` during a return, the fields after an abort)
     - Minor
     - Stated in the register values of the ``pxo_sss`` page, an abort in the cycle of a return
       included. A disable in the last cycle of a found search has no stated outcome (known
       issues)
     - ``sss_unit`` (status reads after each step)
   * - Q8
     - A search that ends ``NOT_FOUND`` after failed end checks leaves the NCO at the rejected
       round's offset, which no register shows
     - Minor
     - The word after such a search stated on the ``pxo_trk`` page, with the disable or soft
       reset that returns it to ``NCO_FREQ`` (listed in the known issues)
     - Reading
   * - Q9
     - The exclusion rule in its mod-T form is wrong for 32-bit indices once a search lasts
       past 2^32 vectors
     - Minor
     - The rule stated in the 32-bit form that ``pxo_pss`` uses
     - ``pss_unit`` case 9 (window across the wrap)
   * - Q10
     - "More than one symbol after symbol 5" is false for an on-time or early confirmation
     - Minor
     - The distance stated as one symbol plus or minus 8D
     - Reading
   * - Q11
     - The interface said no slot starts on provisional numbers, against the ``pxo_sss`` page
     - Minor
     - Restated: slots start on provisional numbers, but no descriptor can be pushed before the
       counter is aligned
     - Reading
   * - Q12
     - Symbols reused with other meanings (R, T, p'_0)
     - Minor
     - The prediction of burst 0 renamed. R and T keep both meanings, each defined where used
       (listed)
     - Reading
   * - Q13
     - "w is always the nearest image" is false for 262 ticks a period, with no effect on a
       mask
     - Minor
     - The sentence corrected
     - Reading

Review of the landed RTL
------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - ``pxo_reb_own`` reports one overrun victim per cycle and defers a second by a register.
       A written-over beat and two dropped claims in one cycle, repeated in the next, lose
       reports, so a slot whose data was overwritten retires ``OK``
     - Serious
     - Every victim source has its own report lane (one beat, one per pending claim), and
       ``pxo_ctl`` compares every lane with every in-flight entry
     - ``reb_own_victims_unit`` (fails on the old code with 3 of 6 victims reported), the
       exactly-once properties of ``pxo_reb_own_chk``, ``top_overrun``
   * - L2
     - The look-ahead stages of the window walk and the occasion-weight stages of
       ``pxo_chest`` load in a state window and are correct only because the noise wait lasts
       at least 20 cycles
     - Minor
     - Valid chains on both, with bound checkers of their fill order and their loads
     - ``pxo_chest_walk_chk``, ``pxo_chest_setup_chk``, ``chest_unit`` and every end-to-end
       test
   * - L3
     - ``prg_size`` 3, an enable with a carrier wider than the FFT or 273 RBs and a search
       start with the SSB outside the carrier have no stated outcome
     - Minor
     - Refused at the push or the write, and the meaning of every other field stated on the
       interface page
     - ``top_desc_checks`` (fails on the old code at the enable with ``N_RB`` 0)
   * - L4
     - The channel sets of a group that serves no RE reach ``pxo_mmse`` after the slot's
       record, read the in-flight entry after it is freed and can add their clamps to the
       slot that takes the entry next
     - Serious
     - No channel sets for the groups after the group of the last PDSCH symbol, with the
       weight-buffer group count of ``pxo_eq`` following the same rule. A slot without a data
       RE still streams its used groups, so ``pxo_eq`` also ends a slot only after every group
       release of it is taken
     - ``top_e2e_chest_edges`` without its trailing slot, ``a_set_group`` of
       ``pxo_chest_chk`` (which stopped ``top_llr_count`` at its slot of one DMRS symbol
       without data before the second part of the fix), ``chest_unit``, and
       ``a_end_after_releases`` of ``pxo_eq_chk`` for the slot end in every top-level test
   * - L5
     - ``pxo_mmse_ldl_col`` and ``pxo_mmse_post`` copy the valid chain of ``pxo_mmse_recip``
       to carry their flags, and repeat the first stages of the clamp pipe
     - Minor
     - A side band carried on the reciprocal's own valid chain
     - ``mmse_unit`` and ``mmse_unit_full`` (bit-exact with the model), ``make synth-pxo_mmse``
   * - L6
     - ``pxo_dmrs`` holds about 616 lines of logic, and ``pxo_sss_seq`` runs the search
       sequence in one block of about 250 lines
     - Minor
     - ``pxo_dmrs`` split into its occasion, walk and pipe modules, and the sequencer into one
       block per step, with no change of behaviour
     - ``dmrs_ls_unit``, ``dmrs_release_unit``, ``sss_unit``, ``sss_proc_unit`` and the
       end-to-end tests
   * - L7
     - The 16-bit buffer word keeps 54 to 60 dB of quantization SNR on a full-band symbol,
       which the near-ZF solve of a noiseless 4x4 channel amplifies, so the EVM target is
       missed (-35.5 dB)
     - Serious
     - A 19-bit resource element from the last FFT stage through the buffer, the DMRS LS values,
       the LS store and W y
     - ``model_back_evm`` (-48.0 dB type 1, -39.0 dB type 2), ``fft_unit``, ``reb_data_unit``,
       ``dmrs_ls_unit``, ``chest_unit``, ``eq_mac_unit`` and the end-to-end tests
   * - L8
     - A grid restart load for symbol 14 or 15 is accepted by the framer, which then runs its
       grid on a symbol that does not exist
     - Minor
     - Closed at the sources. The framer still accepts any symbol, but its loads come only from
       ``pxo_trk`` (symbol 6 at acquisition) and, through it, from ``pxo_sss_seq`` (7, 2 or 8),
       and both are proved to name symbols 0 to 13, which is the framer proof's assumption
     - ``grid-prove`` (``f_regrid_sym`` and ``f_grid_sym`` on ``pxo_sss_seq`` joined to
       ``pxo_trk``, every input free), ``a_regrid_sym`` and ``a_grid_sym`` of ``pxo_trk_chk``
       in ``trk_unit`` and the top-level simulations, ``a_grid_load_sym`` of the framer checker
   * - L9
     - ``pxo_chest`` (derotation slope) and ``pxo_trk`` (lag-phase correction) use the written
       ``TIMING.BACKOFF`` instead of the effective back-off B. At FFT 512 a ``BACKOFF`` of 80
       derotates 44 samples away from the framer's window, and a ``BACKOFF`` of 0 puts the
       record's ``timing_error`` one sample late
     - Serious
     - ``pxo_ctl`` forms B once and every unit takes it from ``ctl_fram_cfg``
     - ``top_e2e_backoff_36`` and ``top_e2e_backoff_80`` (identical expected files),
       ``top_e2e_track_backoff_min``, ``a_backoff_effective`` of ``pxo_ctl_chk``
   * - L10
     - The occasion correlation of ``pxo_chest`` keeps the LS store's banks below the row's
       count, while a CDM group's region after group 0 starts off a multiple of 16, so the last
       row adds REs outside the group and ``residual_cfo`` is wrong for ports of those groups
     - Serious
     - The correlation keeps the banks from the base's bank on, as the filter taps do
     - ``top_e2e_track_xcorr_type1``, ``top_e2e_track_xcorr_type2``, ``chest_unit`` (combo 0
       in group 1), ``a_corr_region`` and ``a_keep_lanes``
   * - L11
     - With the sink held, ``pxo_eq`` starts no third descriptor while two wait for their
       statistics, so a third descriptor that fits in the 34 held beats loses its symbols, and
       ``pxo_ctl`` then marks every descriptor of the slot ``OVERRUN``
     - Serious
     - ``pxo_eq`` starts every valid in-flight entry and keeps eight statistics in order, and
       the buffer's ownership names the in-flight entries, so an overrun marks only those that
       still needed the symbol
     - ``top_hold_three``, ``top_hold_boundary``, ``top_hold_measure``, ``top_hold_beats``,
       ``reb_own_victims_unit``, ``pxo_eq_walk_chk``, ``formal-reb-prove``
   * - L12
     - Every port had 30% of the period outside its unit, so a path between two units could
       take 1.4 periods and pass both unit runs, and the paths through a unit within the cycle
       had no budget of their own. The whole design had not been timed on the current RTL
     - Serious
     - Port budgets that add up to one period, 20% for a path through a unit with its end ports
       at 60%, neighbour driving cell and load, and the whole design timed again (see the
       synthesis page)
     - ``make synth`` and ``make synth-pxo_top`` on the release RTL; the window chain through
       two units is timed by the whole-design run only (known issues)
   * - L13
     - The clock period was 2,713 ps instead of 2,712.67 ps and no check allowed for jitter,
       and hold was repaired to +0.0 ps
     - Minor
     - Period 2,712 ps, clock uncertainty of 50 ps (setup) and 20 ps (hold), hold repaired 20
       ps past it
     - ``make synth``, ``make pnr PNR_UNIT=pxo_dmrs``
   * - L14
     - The two-cycle exception on ``ctl_carrier_cfg`` and ``ctl_fram_cfg`` assumed that they
       change only with an APB write, but B was a register a cycle behind ``TIMING`` and
       ``CARRIER``, and the framer loaded its first window from its own copies of the ports.
       A write followed at once by the enable left one cycle on both paths. Each unit run also
       gave these ports half of the period outside the unit, so the two runs allowed three
       periods on a path of two
     - Serious
     - B is decoded without a register, the framer's grid loads from the ports while disabled,
       and the ports get one period outside the unit. The buffer's lower half-band start, read
       a symbol after the enable at the earliest, also loads from the ports now instead of
       from two copies of them
     - ``top_config_settle``, ``fram_restart_late_unit``, ``a_config_change_cause`` and
       ``a_config_settled_at_enable`` of ``pxo_ctl_chk``, ``make synth`` and ``make
       synth-pxo_top``
   * - L15
     - The noiseless 300 ns EVM target was shown on one draw of the channel per DMRS type. Most
       other draws of the same channel have a few subcarriers with a 4x4 condition number of
       several hundred, whose sets ``pxo_mmse`` flags or loses, and miss -38 dB by up to 13 dB
     - Serious
     - None yet. The target is measured over 64 draws per type and listed as missed, with the
       condition under which it is met
     - ``make model-evm-draws``
