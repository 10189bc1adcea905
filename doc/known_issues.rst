Known issues
============

This is the one list of failing tests, missed targets, features not yet built or not yet
covered, and known weaknesses. Each line gives the item and the reason. A test named under
failing tests still runs in ``make test`` and is reported as a known failure without failing
the run, and it is also listed in ``dv/tests/known_failures.list`` with the text of the
failure that it must stop at. A listed test that fails in any other way (a time-out, a crash,
a build error or another check) fails the run like any other test.

Features not built or not covered
---------------------------------

- ``top_load`` (40 full-load slots, about 18 minutes in the plain build) runs without coverage
  counters, because in a coverage build it was stopped unfinished after 32 minutes, so with
  counters the test alone would take longer than the time aim of CI. It never contributes to
  the coverage figures, and the report names it.
- ``top_search_return`` (1,082 s in the plain build) also runs without coverage counters and
  starts first in ``make test``, so it contributes nothing to the coverage figures either.
- Every cover point of the test plan is written (:doc:`verification`, Cover points), some
  looser than their events.
- The whole-search tests on ``pxo_top`` (``make top-search``, see :doc:`verification`) each
  simulate 17 to 55 ms at the real sample rate, about 2.6 ms of wall time a vector in the plain
  build (12 to 26 minutes for the five that ran), so they are outside ``make test``, and so is
  ``top_track_half`` (``make top-track``). ``top_search_return`` is in ``make test`` and takes
  about 18 minutes plain. The pages do not allow a shorter case with a failed and a found
  round: a found round takes about three SSB periods, and the shortest period is 76,800
  vectors at FFT 512. On the merge of the search branches (the sequencer of the rounds and the
  ``pxo_pss`` accept and exclusion inputs, with the cases of the current model)
  ``top_search_return``, ``top_search_empty_first``, ``top_search_false_first``,
  ``top_search_no_cell`` and ``top_search_fixed_minus35`` passed, and so did the search tests of ``make test``
  (``top_search_meet``, ``top_search_slip`` and the three ``top_search_end`` runs). The other
  whole-search tests, among them the two traffic cases, and ``top_track_half`` have not run
  against the search in rounds. Review finding S5 (the push at ``SEARCH_DONE``) is shown on
  the rounds by ``top_search_fixed_minus35``, and S4 (``top_search_half_plus12k``) and the push
  of ``top_search_half_plus12k`` only by runs on the search before the rounds.
- The flush relies on the framer sending no symbol 0 of the provisional numbering to the FFT
  after the alignment. The pages argue this from the grid (the restart cuts provisional symbol
  1 or 2 short), and ``pxo_reb_own_chk`` checks in simulation that the symbol 0 that ends the
  hold is followed by symbol 1 of its slot, but no proof covers it.
- The search model gives the timing of its events in vectors, not clocks: ``SEARCH_DONE`` and
  each ``SRCH_STATUS`` change within an allowance of 1,000 clocks after their vector, and a
  processed burst within one slot of its last SSB window. It takes the burst processor to be
  idle at every confirmation and the SSB symbols to be written before the processor's deadline,
  so it never drops a burst whose spans the framer has. It does not model the samples after an
  abort. A stop within 1,000 clocks of an event has no outcome in the model.
- The search sequence of ``pxo_sss`` (the one-period acquisition window, bursts 0 to B - 1,
  the empty-window return, the held grid restarts and the exclusion windows on
  ``srch_pss_excl``) is checked by ``sss_unit`` against the test's own reading of the pages,
  with the detections, ticks and framer reports driven by the testbench. The top-level search
  tests (``top_search_return`` in ``make test`` and ``make top-search``) have not been run on
  this RTL together with ``pxo_pss`` and the model, so that agreement is not shown.
- ``sss_unit`` checks the exclusion windows at the ``srch_pss_excl`` port only. The masking of
  candidates is done in ``pxo_pss`` and checked by ``pss_unit``, so a detection at an excluded
  timing is not part of ``sss_unit``.
- ``sss_unit`` drives ticks only where a case needs them and sends detections about 100 cycles
  apart, not one tick per 96 cycles, so the cycle spacing of a real detector is not exercised.
- The start vector of a round after a failed round depends on the cycle of the decision. After
  a missed or dropped last burst that cycle lies within 1,000 clocks of a known tick, but after
  a processed last burst it lies anywhere in the burst's budget of one slot, and with it the NCO
  phase from which the next round's metrics are computed bit for bit. The model therefore
  predicts the next round exactly only after a missed or dropped last burst, and no top-level
  case returns after a round whose end checks failed on its SSS or PBCH share. That return is
  checked in the model alone (``model_search``) and in the unit tests of ``pxo_sss``.
- The refusals of the firmware call ``pxo_carrier`` (a spacing other than 30 kHz, other than
  four antennas, an FFT size outside 512 to 4,096, more RBs than the FFT holds) stop the
  simulation with ``$fatal``, and no test makes such a call.
- A top-level search case reaches a return to acquisition only with a source that stops after
  one burst (``top_search_return``), a cell whose next two bursts are left out, so that the cell
  is excluded from round 1 and found in round 2 (``top_search_false_first``), a cell whose only
  burst in the first acquisition window is left out (``top_search_empty_first``), and noise
  alone through five empty windows (``top_search_no_cell``). No top-level case gives an
  exclusion entry its second strike or fills the four entries of the list. The write order of
  the list is checked in the model alone (``model_search``) and in the unit tests of
  ``pxo_sss``.
- The search model tests the exclusion windows modulo T on vector indices that do not wrap,
  which is the 32-bit rule of the ``pxo_sss`` page only for a search shorter than 2^32 vectors.
  No model test or top-level case reaches the wrap.
- No top-level search test covers a search that ends during the soft-reset drain, or a
  ``SRCH_FRAME`` write in the cycle of the alignment, in the slot of the alignment or in the
  cycle a slot starts. ``top_search_frame_found`` (``make top-search``) covers ``SRCH_FRAME``
  writes while ``FOUND`` from the first aligned slot on and an ``NCO_FREQ`` write after a
  search, but it shows that the search's NCO word stays in force only through ``TRK_NCO``,
  because its slots carry noise and no LLR is compared. ``top_search_end_start`` and
  ``top_search_end_start_after`` write ``START`` in the last cycle of a search and in the first
  after it only for a search that ends ``NOT_FOUND`` on a rate error, not for a found cell, and
  they find those cycles from a first run, so they rely on the ``pxo_ctl`` page's rule that
  ``irq`` rises one cycle after the event.
- The tracking model does not chain a search into its loops, and it models no grid restart.
  The half-subcarrier case ``top_track_half`` therefore compares its search registers with the
  search model but checks the tracked slots only independently (hard decisions against the
  sent bits, ``TRK_NCO`` and each record's residual CFO within 150 Hz of the truth), and it
  runs only in ``make top-track`` because it simulates about 11 ms, most of it at the real
  sample rate. The specification gives no accuracy for the search's CFO or for one NCO word,
  so the bound of 150 Hz is borrowed from the requirement's tracked residual CFO. Its search
  registers are compared with the search model, so a change of the search pages needs the
  case made again before it can pass.
- The tracking corner cases in ``make test`` place every write and read of the tracking window
  at least 64 vectors from a span start, where the page defines the outcome. A write next to a
  span report, which the page lets take effect at that report or the next one, is not
  covered. The soft and hard resets of ``top_e2e_track_soft_reset`` and
  ``top_e2e_track_hard_reset`` come with no slot in flight (the drain of a slot in flight is
  covered by ``top_soft_reset`` and ``top_hard_reset`` only, without the loops running). The
  slip in a DMRS symbol of ``top_e2e_track_dmrs_slip`` is produced by a raised
  ``TRK_DLL_GAIN.KP``, not by a drift alone, and no case slips a DMRS symbol by a write to
  ``SLIP`` while only the FLL runs. No case writes ``TRK_DLL_TARGET``, ``TRK_CP_THR`` or the
  downlink masks while the loops run.
- The FLL holds while a search runs, so the SSBs of the later bursts of a search are
  transformed with the integer correction of the PSS hypothesis only. The plan has the
  CP-correlation FLL refine the frequency between bursts.
- The DMRS estimates of slot m take effect at symbol 13 of slot m + 1, not two symbols after
  their DMRS, because the back end runs up to two slots behind the front end. A completion
  record therefore carries the residual CFO and timing error of slot ``abs_slot`` - 2, the
  value in force when its descriptor is dispatched.
- The DMRS frequency estimate uses occasions 0 and 1 only and is reported in the record. It
  does not steer the NCO, which only the CP-correlation FLL does.
- ``make formal`` proves the sample accounting from ``pxo_fram`` through ``pxo_fft`` into the
  writes of ``pxo_reb`` as a chain of three proofs, the in-order retirement of ``pxo_ctl`` and
  the symbol of every grid load, by k-induction at N = 512 (the grid proof at any FFT size), but not progress, not the stored buffer contents and not the FFT's
  values, exponent values or saturation counts. The control proof uses a flop reference FIFO in place
  of the register-file FIFO with forwarding, whose equal timing is shown in simulation only.
  The stream that the framer finishes after a disable is allowed by the proof, but no cover
  reaches it, because the first stream starts far beyond the cover depth. The FFT's
  reachability checks stop at its first output beats and reach no done record.
- The framer itself accepts a grid load for symbol 14 or 15 and then runs its grid on a symbol
  that does not exist. Its proof takes every load to name a symbol from 0 to 13, which
  ``grid-prove`` proves at the sources (``pxo_sss_seq`` and ``pxo_trk`` joined as in
  ``pxo_top``) and ``a_grid_sym`` and ``a_regrid_sym`` of ``pxo_trk_chk`` check in simulation.
  The joining ports of ``pxo_sss`` and ``pxo_top`` are copied into the proof harness, not
  proved, and a new source of grid loads would need the proof extended. In ``make test``
  ``trk_unit`` issues one acquisition load, and the search tests on ``pxo_top`` run on noise or
  on samples too fast for a search and are not built to reach an acquisition, so the search
  sequencer's loads reach ``a_regrid_sym`` in the whole searches of ``make top-search`` only.
- The FFT proof places every control register at a fixed offset from the run it carries, so a
  change of the FFT's pipeline latency (now 293 cycles at N = 512) needs the offsets of
  ``pxo_fft_fv`` changed with it. A change of the data widths does not.
- The gate-level reset check (``make gate``) covers the twelve units and the glue of
  ``pxo_top``, and every unit passes it: ``pxo_ctl``, ``pxo_dmrs``, ``pxo_ingress``,
  ``pxo_trk``, ``pxo_fft``, ``pxo_eq``, ``pxo_mmse`` with its parts and the glue on the RTL
  of ``9f693f5``, which those units still have, and ``pxo_sss``, ``pxo_pss``, ``pxo_chest``,
  ``pxo_reb`` and ``pxo_fram`` on the current RTL (:doc:`verification`). On ``9f693f5`` the check of
  ``pxo_chest`` failed with ``dmrs_chest_ready`` unknown in every checked cycle, because the
  intake decoded the fields of the unknown beat while ``dmrs_chest_valid`` was low. That ready
  is now low while valid is low.

  The whole design (2.9 million cells) is not simulated at gate level, because Icarus cannot
  run it in useful time. Each unit is checked alone, idle, with its inputs idle or unknown
  rather than driven by its neighbours, and only through one reset from power-up, not a reset
  in mid-traffic, with no access after the release. The glue is checked with its units as
  stubs whose outputs are low and with the block's data inputs low, so it shows only that the
  glue itself leaves reset known. On a Yosys elaboration of the glue RTL with the reset of one
  register of ``pxo_chest_regs`` removed, the check failed, but with the reset of the REB read
  owner pipeline removed it passed, because that pipeline shifts in a known value in reset.
- The top-level gate runs replace one unit at a time. ``make gate-top`` runs eight of the
  control tests with ``pxo_ctl`` only (listed in :doc:`verification`), and
  ``make gate-e2e-<unit>`` runs the end-to-end case ``top_e2e_4l`` only. The table lists the
  units whose end-to-end run was not made. The bound checkers of the
  replaced unit are left out of its build, because their signals are gone from the netlist.
  Verilator has two states, so the runs check the netlist's function and not its unknowns.
  Yosys takes the cell behaviour from the Liberty functions, not from the cell Verilog models
  that the Icarus check uses, and the simulation has no delays.

  .. list-table:: Units without an end-to-end run with their netlist
     :header-rows: 1
     :widths: 16 22 62

     * - Unit
       - Netlist (cells)
       - Reason
     * - ``pxo_chest``
       - 761,580
       - Not built. The generic netlist step (``dv/gate/pxo_gate_generic.tcl``), limited to
         10 GB of address space so that it could not take the memory of the other jobs on
         the machine, stopped in ``flatten`` after 220 s at 9.7 GB. Verilator would then have
         to build 2.0 to 2.5 million generic cells (the other units have 2.6 to 3.3 per cell),
         against 494,934 for ``pxo_fft``, whose build took 3.6 GB
     * - ``pxo_mmse``
       - 1,238,391 (unit, two lanes and post-processing)
       - Not built. The generic netlist step, limited the same way, stopped in ``flatten``
         after 280 s at 9.8 GB

  The runs of ``pxo_ctl``, ``pxo_dmrs``, ``pxo_ingress``, ``pxo_trk``, ``pxo_fft`` and
  ``pxo_eq`` passed on that RTL, and those of ``pxo_sss``, ``pxo_pss``, ``pxo_reb`` and
  ``pxo_fram`` on the current RTL (:doc:`verification`).
- The layout sign-off of ``make pnr`` covers ``pxo_dmrs`` only, which passes it on the current
  RTL and constraints (README, Layout). The whole design (about 2.9 million cells) is not laid
  out, and ``make pnr`` without ``PNR_UNIT`` stops with a message. The six largest units are
  synthesized and timed with ``make synth`` only, because each is far past the 60,000 cells that
  already need about 18 GB in the flow on a machine of 24 GB: ``pxo_sss`` (111,967 cells),
  ``pxo_fft`` (169,585), ``pxo_eq`` (222,152), ``pxo_pss`` (330,914), ``pxo_chest`` (762,106)
  and ``pxo_mmse`` (1,238,391). No reduced copy of a unit is laid out in their place.
  ``pxo_ctl``, ``pxo_reb`` (224 macros), ``pxo_trk`` and ``pxo_ingress`` have not been laid out,
  and ``pxo_fram`` misses setup in its layout (next item). The paths between units are timed
  only before placement (``make synth-pxo_top``).
- ``make pnr PNR_UNIT=pxo_fram`` has not passed in two attempts on the RTL of commit
  ``599afe3`` and the current constraints. Both routed every net with no DRC violation. The
  first used the latency pair of an earlier layout and failed on it. The second, with the
  measured pair, met hold, recovery and removal at both corners and missed setup at WC by
  31.8 ps on the path from the input ``ctl_dp_clear`` into the vector index register of the
  grid (README, Layout). That path needs a register between the clear and the index, which
  was not made. After two attempts ``pxo_fram`` is a listed miss with setup -31.8 ps (WC) as its
  best figure. Its detailed router peaked at 20.6 GB, so it runs only with nothing else on a
  24 GB machine. No unit with macros has passed ``make pnr``.
- In the earlier layouts of ``pxo_fram`` (RTL of commit ``e3af300``), its clock tree reached the
  clock pins of its macros about 620 ps later than
  the earliest flops (1,052 ps against 434 ps at BC in both attempts). Paths from the macros
  to flops lose that much setup margin, and paths from flops into the macros needed hundreds
  of hold buffers. The macros sit along two edges of a die that the 25% utilization of all
  units makes 487 um square, far larger than 16 macros and 38,000 cells need, and neither the
  die nor the tree was tuned for the macros.
- In those layouts the flow's own synthesis mapped ``pxo_fram`` to 37,790 cells against 32,539 in
  ``make synth``, because it maps with its own abc script, so the layout figures and the
  synthesis table count different netlists of the same RTL.

Missed targets and unmeasured figures
-------------------------------------

- The EVM target of the noiseless 300 ns channel (-38 dB or better) is missed. Over 64 draws of
  the channel per DMRS type (``make model-evm-draws``, HOLD) the ensemble EVM of the bit-true
  model is -34.7 dB for type 1 and -35.1 dB for type 2, and 25 and 23 of the draws meet -38 dB
  alone, while the twin reaches -53.9 and -45.4 dB. The target is met on every draw without a
  flagged ``pxo_mmse`` set and on every draw whose largest condition number of the 4x4 channel
  over the allocation lies below 238 (type 1) or 227 (type 2). A few subcarriers of most draws
  have a condition number of several hundred, so their Gram matrix has one of 10^4 to 10^6,
  and the 24-bit factorization of ``pxo_mmse`` with its pivot floor at 2^-12 of the diagonal
  loses them. Without the REs and layers that report SINR 0 the ensemble is -44.2 and
  -42.4 dB. A factorization and solve six bits wider was designed and simulated in the unit
  testbench, but with it the rounding bound no longer flags every rank-deficient set with two
  identical antennas, and flagged sets report more SINR on their other layers than their
  weights give, so it was not adopted. The twin itself misses on 2 of the 64 type 2 draws
  (seeds 5020 and 5039), so a receiver of these algorithms cannot meet the target on every
  draw.

- The search-level false-alarm figure of the ``pxo_pss`` page (at most one search in 1,000 ends
  ``FOUND`` on inputs without a cell, for each of noise alone, one layer of downlink on a flat
  channel and on the 300 ns channel, and TDD uplink) is not measured to its 1,000 searches per
  input. ``make model-search-false`` on the current model (three processes at the lowest
  priority, beside other work) had run 252 searches on noise, 250 on each of the one-layer
  inputs and 248 on TDD uplink (1,000 of the 4,000) when the release was made, and none of
  them ended ``FOUND``. The run was stopped once and resumed from search index 181, so
  indices 179 and 180 of TDD uplink and 180 of the one-layer inputs were not run. Zero in
  about 250 bounds the rate only to about 1.2% per input (95% confidence), far above the
  target of 0.1%.
- With two or three PDSCHs per slot the later ones miss the 60 us latency target (about
  168 us and 206 us after the slot's last sample by analysis, review finding B5), because the
  LLR port serves descriptors one after the other. ``top_load`` measures one PDSCH per slot.
- INTERP cannot meet the 60 us latency target at full load when occasions are far apart. With
  DMRS at symbols 2 and 11 every LLR of the slot leaves after occasion 11, and the 128-bit LLR
  port then sets the latency. ``make load-interp`` (40 slots of the full HOLD load of
  ``top_load`` with every descriptor in INTERP, sink stalling 30%) lost no RE and matched every
  LLR checksum and record of the model, and its latency figure is on the interface page (INTERP
  latency).
- Timing at 368.64 MHz is signed off before placement for every unit but ``pxo_dmrs``.
  ``make synth`` on the current RTL and constraints (README, Synthesis) met setup on every unit
  alone except ``pxo_reb``, whose RTL has changed since, and the least positive margin is
  +16.4 ps on ``pxo_trk``. ``make synth-pxo_reb`` on the buffer's current RTL, whose read ready
  no longer depends on the subcarrier, meets setup with +233.8 ps on the path from a read
  request's position to its ready, which passes through the unit with 20% of the period, and
  with +492.9 ps from a read subcarrier into the bank addresses. Hold is reported but not signed
  off before placement; ``pxo_trk`` (-34.0 ps into its RAM macro), ``pxo_ingress`` (-14.7 ps),
  ``pxo_fram`` (-14.7 ps), ``pxo_sss`` (-13.1 ps), ``pxo_ctl`` (-12.1 ps) and ``pxo_reb``
  (-2.2 ps) have negative pre-placement hold slack on paths from an input port with its 20 ps
  minimum delay, or into a macro, which a layout repairs after the clock tree.
- The whole design (``make synth-pxo_top`` with the constraints of commit ``ac8495d``) fails
  setup by 299.8 ps on 12 endpoints, all in ``pxo_sss``: from the exclusion list of the
  sequencer to the read subcarrier register of the burst processor. On the path a gate takes
  1,303 ps, and in an earlier run of the same path an ``AND3x1`` gate with a load of 2.6 fF
  had an output transition of 7,176 ps, which its own drive cannot produce, so it inherits a
  transition of microseconds from one of its inputs. The same netlist timed alone (``make
  synth-pxo_sss``) meets with +145.5 ps. The source is not settled. A report to the same
  register without the false path on the synchronized reset shows that the reset net, with
  36,768 loads and no buffer tree before placement (a 365 ns transition), reaches the logic in
  front of that register, which makes it the likely source. Giving the reset nets an ideal
  transition (``set_ideal_network``) and disabling the timing of the reset synchronizer's
  output left the figure unchanged in an earlier attempt. Every other path of the whole design
  meets.
- The register window of ``pxo_ctl`` passes through two units within one cycle (the request
  decoded by ``pxo_sss``, ``pxo_trk`` or the chest registers, the answer decoded again by
  ``pxo_ctl``), and so does the search multiplexer of the buffer's DMRS read port in the glue.
  No unit budget covers these paths, and only ``make synth-pxo_top`` times them.
- The timing of ``make synth`` leaves every reset untimed (the reset port of each unit and the
  synchronized reset of the whole-design run are false paths, and recovery and removal checks
  are off), because no reset net is buffered before placement. ``make pnr`` times the reset
  port of a unit.

Weaknesses
----------

- The two-cycle timing exception on ``ctl_carrier_cfg`` and ``ctl_fram_cfg`` (syn/README.md)
  also needs every unit that takes these ports to use no value that it took from them before
  the enable edge. The checker assertions check the side of ``pxo_ctl`` only. The side of the
  units was established by reading each of them, and ``fram_restart_late_unit`` checks it for
  the framer alone. Three places hold only because a stable signal masks the port, which no
  timing check covers: ``pxo_sss_seq`` takes ``ssb_half`` into its state register and its
  end-of-search outputs only while a search runs, the entry multiplexer of ``pxo_fft`` selects
  by the FFT size between stages that carry no valid beat, and the CP RAM of ``pxo_trk`` is
  addressed from the ports while it is disarmed.
- After a search that ends ``NOT_FOUND`` because its last round failed its end checks, the NCO
  keeps that round's acquisition word, up to 30 kHz off ``NCO_FREQ``, and no register shows it
  (``SRCH_CFO`` reads zero). An ``NCO_FREQ`` write has no effect until the next search, a
  disable or a soft reset, so firmware must disable or soft-reset before it processes slots
  after such a search (``pxo_trk`` page, After the search). A load back to ``NCO_FREQ`` at
  ``NOT_FOUND`` would remove the need and is not built.
- A datapath disable in the last cycle of a search that ends ``FOUND`` (the cycle of the
  framer report of the final restart) has no stated outcome on the pages, and no test makes
  one.
- On the ``pxo_sss`` page R names both ``MAX_RESTARTS`` and the reference slot number, and T
  both the SSB period and the PBCH metric. Each is defined where it is used.

- ``make synth-pxo_chest`` meets setup by only +72.9 ps before placement in its latest run
  (762,106 cells, 128 macros). The worst path is the multiply stage of the occasion
  correlation in ``pxo_chest_xcorr``, whose operands pass the row select of the step before the
  19 x 19 products, so a layout of the unit may need that stage split.
- ``chest_unit`` runs ``pxo_chest`` with fixed coefficient sets, so the automatic set choice
  on 19-bit LS values is checked only by the top-level ``top_e2e_auto_*`` tests.
- The bit-true model computes the occasion correlation X only inside its tracking model and
  writes no ``chest_trk_meas`` lines. ``chest_unit`` checks X against the sum of the
  :doc:`units/pxo_chest` page, computed in its script from the model's stored values, and the
  top-level tests compare X only through the records' ``residual_cfo`` (the tracked cases,
  among them ``top_e2e_track_xcorr_type1`` and ``top_e2e_track_xcorr_type2``).
- CI meets its aim of thirty minutes by little. A clean-clone run of ``.ci/run`` (empty
  ``HOME``, ``CI=true``) on commit ``d3556b0`` passed in 1,796 s (29.9 minutes) on 8 cores,
  beside the final report of a layout: test 148 passed and 0 failed, lint 30 builds and elab 20
  builds clean, formal 10 runs passed, mutants 28 killed, 0 survived and 2 waived (15.9
  minutes), coverage 99.5% of lines and 98.8% of branches from 130 of 132 simulation tests.
  ``make test`` carries coverage counters, which slow the top-level tests by a factor of about 4
  in processor time (:doc:`verification`, Coverage), and ``top_load`` and
  ``top_search_return`` run without them and set the length of the test stream. On a machine
  with 2 cores the same run would take several times longer.
- The checker cover point ``c_stats_stall`` of ``pxo_eq_chk`` (a slot's statistics offered
  while ``pxo_ctl`` does not take them) was reached by no test in the CI run on commit
  ``d3556b0``, the only checker cover point of 21 left unreached. Since the statistics FIFO of
  ``pxo_eq`` holds eight slots, no test of ``make test`` fills the completion path far enough.
- The specification does not say whether the SINR sums, clamp count and saturation count of an
  ``OVERRUN`` record are defined. The held-sink tests (``top_hold_*``) do not check them.
- The coverage figures count a point as reached when any instance or parameter set of its
  module reached it in any test. Continuous assignments and the functions of packages
  (``pxo_pkg`` among them) carry no Verilator line point, so their logic is not measured, and
  expression and toggle coverage are not collected.
- The layout times the ports of a unit against virtual clocks whose source latency stands for
  the clock insertion delay of the flops in the neighbouring units (syn/README.md,
  Constraints). One SDC serves both corners, so each check uses the delay of its critical
  corner (WC for setup, BC for hold). Input hold at WC is then pessimistic and output setup at
  BC and output hold at WC are optimistic, each by the difference of the two corners' delays.
  The model also takes the neighbour's insertion delay to equal the unit's own, which the
  layout of the whole design would have to confirm. Each unit's pair is the median over the
  flops that its inputs reach, so a flop whose clock comes earlier sees a pessimistic input
  hold check (up to about 40 ps on ``pxo_fram``, where 1,106 hold buffers still went behind the
  inputs). A unit gets its pair only from a layout of its own, and until then it takes the pair
  of ``pxo_dmrs``.
- Recovery and removal of the synchronized reset are checked only in the layout of a unit.
  The top-level tree that distributes it from the synchronizer to the units is not built or
  timed anywhere, and each unit assumes that tree within the budget of its reset input.
- The fast-corner library set of the platform gives some cells timing arcs that the slow
  corner lacks (warning STA-1111 on ``HAxp5``, ``XOR2`` and ``XNOR2`` cells), so the two
  corners are not timed on identical arcs.
- The commutator delay lines of ``pxo_fft`` (flop and RAM forms) shift every cycle, with or
  without a beat, because the second half of each block drains out of them after the input run
  of an antenna has ended. They therefore have no flop enable and also switch between symbols.
  An enable from the beats in flight was not built.
- The synthesis flow inserts no clock gates, so every flop enable is built as a multiplexer in
  front of the flop. The enables added to ``pxo_chest`` cost 7.4% of its cells and 2.0% of its
  area in a run of ``make synth-pxo_chest``.
- The search fixes S1 to S3, S5 to S7 and S13 of :doc:`design_review` are shown by the unit
  tests and by the whole-search tests that ran, and S8, S10 and S12 are page changes that no
  test checks. S4 (``SSB_CENTER.HALF``) and S14 (the whole CFO at the alignment) are shown by
  ``trk_unit``, ``sss_unit``, ``sss_proc_unit`` and the search model's ``model_search_half``.
  ``top_search_half_plus12k`` runs an SSB half a subcarrier off the grid on ``pxo_top`` with
  ``make top-search``. The alignment load is compared with the model only as a word:
  ``top_search_frame_found`` reads it in ``TRK_NCO``. ``top_track_half`` demodulates tracked
  slots after a search 15 kHz off, but checks them against the sent bits, not the model.
- With ``SSB_CENTER.HALF`` set, a search without a cell ends only at the first slot start from
  the vector of its unshift load on, up to one slot plus N vectors after the status would
  otherwise change, so ``SEARCH_DONE`` comes that much later.
- The per-symbol phase correction of ``HALF`` assumes that the transmitter references each
  symbol's phase to the start of its useful part, as TS 38.211 section 5.3.1 does. A
  transmitter that shifts a whole on-grid waveform by 15 kHz instead gives a fractional CFO off
  by about 985 Hz and can take the wrong branch.
- After an accept ``pxo_pss`` reports the accepted N_ID(2) at half the threshold factor, so a
  sidelobe of a strong PSS of that N_ID(2) can be reported too. No ``pss_unit`` case shows one,
  so this follows from the factor alone. The sequencer takes only detections within 8D of a
  prediction, so such a detection confirms a burst only when it lands there and is larger than
  the burst's own PSS.
- ``pss_unit`` reaches the wrap of the 32-bit vector index (case 9, an exclusion window across
  it) only by forcing the vector count of ``pxo_pss`` before the run, because the 2^32 vectors
  after an enable would take hours to send. No test sends them.
- The exclusion assertion of ``pxo_pss_chk`` compares a detection with the entries of
  ``srch_pss_excl`` in the cycle of its report, 127 samples after its best, not with those in
  force at the best. The two agree while entries only move by T as the ``pxo_sss`` page
  moves them. An entry that becomes valid or changes its N_ID(2) within a run can make the
  assertion fail on a correct design.
- A search runs for up to one more SSB period, until the slot alignment, and the REB read port
  stays with the search for that time.
- The search's slot-counter load at its final grid restart cannot be refused, and pushes are
  accepted between ``FOUND`` and that restart (review finding S5). A descriptor pushed then for
  a provisional slot number can be dispatched and still be in flight at the restart. Its ring
  half is then written by a slot of the new numbering, which is reported as an overrun only
  when the two slot numbers differ.
- The PBCH DMRS metric of ``pxo_sss`` turns every DMRS RE back by the known window back-off
  before the blocks of six are summed, so ``BACKOFF`` no longer spreads the REs of a block
  (``sss_proc_unit`` has bursts at half the cyclic prefix at FFT sizes 512 and 4,096, where
  the unrotated sums choose the wrong SSB index in every burst, and ``model_search_backoff``
  loses at most 0.14 dB of the metric at half the cyclic prefix against ``BACKOFF`` 1). The
  search's own timing error of up to 2D samples is not known and still turns the REs apart by
  up to 1/16 turn from one DMRS to the next, which costs up to about 2 dB of the metric.
  Correlating neighbouring DMRS differentially would remove that too.
- Search weaknesses of the unit pages: with ``N_ID2`` fixed a strong PSS of another N_ID(2) can
  pass the threshold through cross-correlation; a metric that keeps growing keeps the peak
  window open; the fractional CFO has no target at -3 dB (``model_search_rate`` prints its
  error, 132 Hz rms on the fading channel); the timing carries the 4D-sample quantization of
  the decimated correlator.
- The exclusion list suppresses only a source whose peak recurs within 8D from period to period.
  A data-like source (one layer of traffic or the terminal's own uplink) peaks at a new vector in
  each period, is rarely struck twice, can be accepted again in later rounds and can still hide
  a cell outside its 17 excluded samples, so it can cost up to R + 1 rounds. The end checks keep
  it from giving a wrong cell. No figure of that cost has been measured.
- A search started while an FLL load is open starts ``pxo_pss`` only once that load's vector
  has left the ingress, up to about one symbol after the ``START`` write, which
  ``SRCH_START`` shows. No top-level test starts a search while ``FLL_EN`` is set.
- The DLL at 20 Hz pulls in slowly and overshoots. In ``make model-track`` (DDDSU, so the loop
  updates on three slots of five) its DMRS timing error went from +37.8 samples to zero in
  about 40 slots, overshot to -31.8 samples at slot 130 and was still -7.2 samples at slot
  260. The residual CFO met its target all the same, but no figure of the data path (EVM,
  SINR) has been measured while the window moves this way.
- The DMRS timing error is unambiguous only for a channel's centre of gravity within N / 8
  samples (type 1) or N / 12 samples (type 2) of the centre of the slot's Wiener window,
  because the lag phase wraps at half a turn. At FFT 512 with sets 0 to 3 and type 2 that is
  -22 to 63 samples after the end of the cyclic prefix. A later delay is read as an early one
  and the DLL moves the window the wrong way.
- The ``residual_cfo`` of the records comes from the phase between two DMRS occasions of one
  slot. At 10 dB with 100 Hz Doppler it scattered by 147.6 Hz rms around a true residual of
  14.9 Hz rms in the bit-true model, mostly from the fading between the occasions.
- The CP-correlation threshold compares the correlation with the energy of the correlated
  samples (the last N/16 samples of the cyclic prefix and their partners), not with the energy
  of the whole symbol.
- A renumbering by ``ABS_SLOT`` or by a ``SRCH_FRAME`` write after the search, other than a
  step forward by less than 8,192 slots over clean ring halves, costs the two slots after it,
  whose descriptors are retired ``LATE``. The search's own slot alignment costs none.
- The ring budget for the worst INTERP load (three PDSCHs, full band, four layers of 256QAM,
  sink ready 70% of cycles) leaves 1,256 clocks at 28 positions, and by the same estimate a
  slot's descriptors stay in flight past the dispatch of the slot two later, so the third
  descriptor of that slot can be retired ``LATE`` and the backlog is not shown to stay bounded.
  This is analysis from the unit pages, not measured.
- The rounding bound that flags a lost rank in ``pxo_mmse`` separates by a small factor. The
  four-layer sets with two identical antennas and no noise that the floor does not clamp reach
  a pivot below 2.7 times its squared row norm, and the unclamped channel sets of the noiseless
  300 ns HOLD slots stay above 16 times it, against a bound of 8 times. Both figures are the
  extremes of the sets computed (30,000 and 6,552), not proven limits. A rank-deficient set is certain to be flagged only when its
  scaled noise load s_n is 0, and one whose noise load rounds to a few LSB is solved unflagged
  as a regular MMSE problem.
- The SINR of a flagged set is a lower bound, not an estimate. The layer of a flagged pivot
  reports 0 and gets LLRs of 0. The other layers tied to the lost direction report well below
  their SINR, because 2^b multiplies every term of the inverse's diagonal, not only the flagged
  pivot's. In ``make test-model_back_same_antennas`` the flagged REs whose layer reports above
  0 report 10.6 to 11.4 dB less than their errors show, and the flagged LLRs average 0.2 of
  magnitude against 106.4 in the four-antenna slot, so a decoder gets little from those REs.
- A set whose channel keeps its rank but is badly conditioned is flagged only when a pivot
  falls within its rounding bound, so two identical antennas at one to three layers are
  flagged in a few sets only (3 of 3,000 random three-layer sets in
  ``test-model_back_mmse``).
- The SINR that ``model_back_same_antennas`` compares is formed from the mean error power over
  the REs, reported as 16 / ``sinr`` and measured against the transmitted symbols, because a
  mean of the reported SINR itself is dominated by the best REs. Over the unflagged REs of
  ``e2e_same_antennas`` the two agree within 0.2 dB. Over the flagged REs the reported figure
  is minus infinity, because lost layers report 0, so the test also compares the REs whose
  sets report the layer above 0.
- The noise estimate of ``pxo_chest`` is still overstated at high SNR for noise windows with
  at most four REs of each FD cover (allocations of 1 RB, type 2 allocations of 2 RBs, type 2
  with PRG size 2). With the complex rows of these windows the expected excess at 30 dB SNR on
  a 300 ns channel is 4.2 dB (type 1, 6 REs), 5.3 dB (type 2, 8 REs) and 17.4 dB (type 2,
  4 REs), down from 12.5, 14.3 and 28.9 dB with real rows (``gen_wiener.py --report``, and
  ``model_back_chest`` checks these figures of the page). A predictor designed for the true
  channel gets only to 3.9, 3.9 and 17.4 dB from one occasion, so the 3 dB aim is not met.
  Type 2 allocations of 1 RB (windows of 4 REs) keep most of the excess, and no end-to-end case
  measures them. A closer estimate needs REs from another occasion or a phase measured on the
  occasion, neither of which is built. The excess grows with the SNR, because the channel's
  share of the residual stays while the noise falls. ``top_e2e_short_noise`` bounds one 1 RB
  type 1 and one 2 RB type 2 slot by the page's figure plus 2.7 dB for the scatter of 16
  residuals.
- The DC estimate of ``pxo_ingress`` now averages over 8,192 blocks, so that the data in the
  block sums stay off the DC subcarrier, and it settles slowly: a change of the offset is
  followed with a time constant of 68 ms at 122.88 Msps (0.55 s at 15.36 Msps), and until then
  the rest of the offset stays on the DC subcarrier. The full-carrier check of ``model_front``
  covers 45 blocks after enable, so it shows the start, not the steady state. The steady-state
  error of about 1 LSB rms on the DC subcarrier is derived on the ingress page and was checked
  with a simulation of the estimate alone on random 256QAM symbols that is not part of the
  repository. No test runs DC removal through a change of the offset.
- A skew between ports that stays above 16 samples discards every vector, because each new
  sample of the leading port is again 17 or more samples ahead. This is the specified outcome
  (the interface page's sample input), since a vector is formed from samples of equal number
  and the buffers hold a lead of 16. The pending holes stay near the lead, so ``ALIGN_LOST`` is
  never raised and the framer receives nothing for as long as the lead lasts. Only
  ``INPUT_OVERFLOW`` at the first discard and the growing ``DROP_COUNTn`` tell firmware, which
  must then search again. No test holds a skew above 16 for long.
- Type 2 extrapolation at the allocation edges is the weakest output: -25.4 dB from the channel
  for set 0 at 300 ns rms. A channel spread evenly over the whole window, beyond the cyclic
  prefix, is interpolated about 10 dB worse than with the earlier uniform design profile.
- The automatic coefficient set of a descriptor comes from the previous processed descriptor,
  so the first descriptor after a reset or clear uses set 0, a change of channel is followed
  one descriptor late, and the second descriptor of a slot takes the set measured on the first.
  Small allocations rarely get the narrow window: type 1 needs about 53 RB and type 2 about
  36 RB before the lag correlation can pass its threshold. The reset thresholds were fitted to
  four model cases. Only ``top_e2e_auto_30ns`` and ``top_e2e_auto_narrow_later`` (type 2 on
  51 RB at 30 ns and 35 dB) choose the narrow window.
- In INTERP the drift rotation of ``pxo_eq`` is taken relative to occasion g of each group,
  while the channel is interpolated towards occasion g + 1. ``top_e2e_interp_sco`` (INTERP,
  three occasions, 10 ppm, two slots of FFT 512) matches the model bit for bit, which shows
  that the design follows the page's rule. What the rule costs in EVM against a rotation
  relative to the interpolated channel's time has not been measured.
- The measured post-equalization SINR falls well below the reported one at high SNR, in the
  twin as in the bit-true model (``make test-model_back_sinr``).
- The resource-element buffer holds two slots (224 macros of 2,048 x 39, 17.9 Mbit), twice the
  one slot that the requirements' size and the plan give, because the lifetime budget of two or
  three PDSCHs per slot needs 27 symbol positions.
- PRG boundaries are aligned to ``ref_rb``, which is only approximate for a SIB1 allocation.
- ``make formal-ctl-prove`` needed up to 586 s on a loaded machine, close to the 900 s
  time-out of its run.
- ``top_claim_after_done`` places its claims around a done record by a sweep of the push time,
  and it was not run against the design before the claim rule changed, so it is not shown to
  catch the original fault. ``reb_own_unit`` fails on the old claim rule.
- A grid restart whose window starts within three vectors of the end of the window before it
  is covered by ``fram_restart_unit``, ``fram_restart_gap_unit`` and the framer proof, whose
  restarts are free in time, on ``pxo_fram`` alone. No top-level test reaches that case,
  because a search places its restart from the PSS timing.
- The gate-level reset check proves that the control outputs are known, not that every control
  flop has a reset. A flop without a reset whose next value does not depend on its own value
  becomes known in the first clock of reset, so the check does not find it.
- The gate testbenches find the valid bit of each entry of a struct port as the top bit of the
  entry, and the entry widths from the netlist's port widths and the counts of ``pxo_pkg``. A
  change of field order in ``inflight_t``, ``reb_sym_info_t``, ``win_req_t``, ``win_rsp_t`` or
  ``wbuf_stamp_t`` would move those bits without failing the check, and the two weight halves
  of ``pxo_eq`` are a count of the testbench.
- Sideband outputs (``tlast``, ``tkeep``, ``tuser`` and ``wlast``) are checked only while their
  valid is high, as the bus rules allow, so the idle reset check never checks them.
  ``m_axis_llr_tlast`` of ``pxo_eq`` is unknown while ``m_axis_llr_tvalid`` is low after reset.
- The reset checks of ``pxo_sss`` and ``pxo_trk`` drive the unit register window request zero,
  not unknown, so they do not show how the window response behaves on an unknown request.
- The unit pages give no row order for the noise ROM of ``pxo_chest`` and no packing for the
  words of the noise and PSS tables. ``chest_rom_unit`` and ``pss_rom_unit`` follow the layout
  that the generator scripts write, so that layout is checked against nothing but the design
  that reads it.
- Verilator 5.052 does not count the taken arm of an ``if`` whose body returns early from a
  function. Every such arm in ``rtl/`` (46 branch points, mostly saturations such as
  ``round_llr`` of ``pxo_eq_demap``) reads 0 in the coverage data, and so does the ``return``
  line below it, although the tests reach many of them: in a coverage run of 48 tests,
  ``round_llr`` was called 12,903,200 times and its first ``else`` arm counted 11,594,626, so
  the saturation at +127 ran 1,308,574 times uncounted. The branch and line figures are
  therefore lower than the tests' reach, and no exclusion corrects this.
- The constant functions of ``pxo_dmrs_gold`` (the jump matrices) run only during
  elaboration, so their lines count as uncovered in every simulation.
- The saturation of u in ``pxo_eq_demap`` cannot act, because K is below 2^16 for every
  modulation and z' is a 16-bit value, so rnd(z' K, 16) never leaves 16 bits.
- The memory macro models of the gate runs are the project's own. The platform's Verilog view
  of the register files has a different port list from its Liberty view, so it cannot be used.
- The mutant runner finds a row's line by its old text, nearest the recorded number. The old
  text of m001, m018, m020, m026 and m028 occurs twice in its file. Traced through the history,
  those five rows land on the line that was drawn, and the recorded numbers now match, but an
  edit that moves a line without updating its row could plant the fault on the other copy.
- A mutant whose test crashes (an exit by a signal other than the time-out's) counts as killed.
- The first delay line of ``pxo_fft`` (stage 1, 4,096 points only) stores the three fraction
  bits of every component, 12 of its 84 bits, although they are always 0 there, because no
  rounding comes before it. Trimming them would save 12 bits of each of its 1,024 words.
- The floor shift at the input of ``pxo_sss`` can give -32,768, one below the symmetric range
  of the former 16-bit REB word, for an RE within 7 LSB of negative full scale. The products
  and sums of the search were read to be wide enough for it, but no test drives such an RE.
- ``pxo_reb_own_chk`` restates the dropped-claim lanes from the rules of the ``pxo_reb`` page,
  but it reads the unit's own pending claims and need masks to do so. A fault in how a claim
  enters or leaves the pending claims is therefore caught by the testbenches' own records
  (``reb_own_unit`` and ``reb_own_victims_unit``), not by the checker in the top-level tests.
- The checker of ``pxo_dmrs`` reaches three signals inside ``pxo_dmrs_walk`` and
  ``pxo_dmrs_pipe`` by hierarchical names in its bind, so a rename there breaks the checker
  build rather than the unit.
- A formal run fails when its design holds no assertion (proof) or no cover (reachability
  check), but not when only some of its properties are missing.
- The undriven-net search of ``make elab`` reads the first 2,000 characters of each connection
  and allows unknown values on multiplexer data inputs, so an undriven net that reaches logic
  only through such an input, or late in a long concatenation, is not reported.
- ``model_search_threshold`` fails only on false alarms. The detection figures that it prints
  for the candidate ``SRCH_THR`` factors are not checked against a target.
- The interface page's meanings for SSB and rate-matching ranges that reach past the allocation
  or the carrier, for an ``rb_count`` of 0, for mask bits of symbols outside the PDSCH and for
  a ``RING_RPTR`` of ``RING_SIZE`` or more come from reading ``pxo_eq_walk`` and
  ``pxo_ctl_axi``. No test drives these values. With ``HALF`` set, the SSB limit of a search
  start (``SC`` + 120 + ``HALF`` at most 12 ``N_RB``) refuses one centre more than the reads of
  ``pxo_sss`` need, because they stay within subcarriers ``SC`` - 120 to ``SC`` + 119.

Failing tests
-------------

- ``model_search_threshold`` (``make model-search-threshold``, outside ``make test``) fails on
  the false first detections of the single-round detector figure.
- ``model_back_evm_draws`` (``make model-evm-draws``, outside ``make test``) fails on the
  ensemble EVM of the noiseless 300 ns channel (see Missed targets).
