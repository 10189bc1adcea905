Verification
============

The block is verified at the top level by a module-based SystemVerilog testbench that drives
``pxo_top`` through its ports only, and by a bit-true NumPy model of the whole receiver that
produces the expected LLRs and completion records. Both are written from :doc:`interface` and
:doc:`architecture` without reading the RTL. Where the two disagree, the specification decides
which side is fixed.

Testbench
---------

The harness ``pxo_tb_top`` instantiates ``pxo_top`` with a 368.64 MHz clock (2,713 ps period,
1 ps resolution) and these models around it.

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - ``pxo_tb_clk_rst``
     - Clock, and ``rst_n`` asserted asynchronously at any point of a cycle and released
       synchronously, with the cycle count since the release
   * - ``pxo_tb_ant_bfm``
     - Replays a waveform file, or seeded noise, on the four sample ports at one vector per K
       clocks (K of 3 or more), with a fixed lag or a temporary hold per port, and counts the
       accepted transfers of each port
   * - ``pxo_tb_apb_bfm``
     - APB4 reads and writes with a ``pslverr`` expectation, and a check that every access
       phase completes in its first cycle once out of reset. Accesses run back to back, with
       ``psel`` held high into the next setup phase, unless ``+apb_gap=N`` asks for N idle
       cycles between them
   * - ``pxo_tb_fw``
     - The firmware calls built on the APB4 tasks: carrier, timing, ingress, ring, slot
       descriptor staging and push, enable, soft reset, interrupt helpers
   * - ``pxo_tb_axi_mem``
     - AXI4 write slave holding the completion ring, with programmable ready and response
       delays, held channels, error responses on chosen bursts and protocol assertions
   * - ``pxo_tb_llr_sink``
     - LLR sink whose ``tready`` is always high, random with a stall percentage on a seed,
       periodic, or held low, with AXI4-Stream protocol assertions and per-slot beat collection
   * - ``pxo_tb_scoreboard``
     - Compares every LLR slot and completion record in order with the expected ones, either
       exactly or, before the model provides contents, by count
   * - ``pxo_tb_watchdog``
     - Fails a test when a bound of cycles passes without progress
   * - ``pxo_tb_unit_mon``
     - Dumps the specified internal interfaces (``fft_reb``, ``chest_mmse`` and the weight
       reads of ``pxo_eq``) for comparison with the model, unit by unit

Every test prints its progress, stops at the first failed check with a line that starts with
``FAIL`` and gives the slot tag, beat and LLR index, expected and actual value, and prints
``PASS <test>`` only after all its checks ran and passed. A test that ran no check, or whose
scoreboard still expects a slot or a record, fails at that point instead.

Case files
----------

A case is a directory that the model writes and the case test replays. Every file is plain
text, one item per line, with fields separated by spaces. A ``#`` starts a comment that runs to
the end of the line, and blank lines are ignored. Hexadecimal fields have no ``0x`` prefix.

.. list-table:: Files of a case
   :header-rows: 1
   :widths: 26 12 62

   * - File
     - Needed
     - Contents
   * - ``scenario.txt``
     - yes
     - Firmware calls and stimulus events, run in file order
   * - ``antenna.hex``
     - yes
     - One four-antenna vector per line
   * - ``expect_llr.txt``
     - yes
     - The LLR stream of every dispatched descriptor, in dispatch order
   * - ``expect_records.txt``
     - yes
     - Every completion record, in push order
   * - ``expect_fft_reb.txt``
     - no
     - Beats of the ``fft_reb`` interface
   * - ``expect_chest_mmse.txt``
     - no
     - Channel sets of the ``chest_mmse`` interface
   * - ``expect_wset.txt``
     - no
     - Weight sets as ``pxo_eq`` reads them
   * - ``expect_llr_classes.txt``
     - no
     - Magnitude classes of LLR ranges and the limits on each class

Waveform
~~~~~~~~

Each line of ``antenna.hex`` holds four 8-digit words, antenna 0 first. A word is the
``s_axis_ant_tdata`` word of its port, Q in bits 31:16 and I in bits 15:0. Line n (from 0)
is sample n of every antenna after the first ``enable``. After a later ``enable`` the stream
goes on with the next line that has not been sent, or with the line that the command names.
Because the number of lines sent before a soft reset depends on the cycle timing, a case
names the line in every ``enable`` that follows a ``soft_reset``.

Scenario
~~~~~~~~

Commands run one after the other. Decimal fields are written as ``d`` and hexadecimal fields as
``h`` below. A command without a vector index runs as soon as the previous one has finished.

.. list-table:: Scenario commands
   :header-rows: 1
   :widths: 36 64

   * - Command
     - Action
   * - ``carrier d:fft_points d:scs_khz d:n_rb d:n_rx f:f0_hz d:ssb_center``
     - The firmware call ``pxo_carrier``, which writes ``CARRIER`` and ``F0_PHASE``
       (round(2^32 frac(f0 / (N x 30 kHz)))) and stops the test on a spacing other than
       30 kHz, other than four antennas, an FFT size outside 512 to 4,096 or more RBs than the
       FFT holds, then ``pxo_ssb_center``. A case made from a phase word names the lowest f0
       that gives it, because the block sees f0 only through that word
   * - ``ingress d:dc_enable h:gain h:nco_freq``
     - Write ``INGRESS`` and ``NCO_FREQ``
   * - ``timing d:grid_offset d:backoff``
     - Write ``TIMING``
   * - ``abs_slot d:slot``
     - Write ``ABS_SLOT``
   * - ``drift h:drift``, ``chest d:set``, ``noise_floor h:value``, ``llr_scale h:value``
     - Write the register of that name
   * - ``ring h:base d:size``
     - Write ``RING_BASE`` and ``RING_SIZE``
   * - ``pace d:clocks``
     - Offer one vector every ``clocks`` clocks (3 or more)
   * - ``hold d:port d:vectors``
     - Stop one port for that many vector periods while the others go on. Then every port
       waits until the held port has caught up at the pace. When the other ports run more
       than 16 samples ahead, the samples beyond 16 are discarded and counted on each of them
   * - ``sink random d:percent d:seed``, ``sink periodic d:on d:off``, ``sink ready``,
       ``sink hold``
     - LLR sink ready pattern. ``random`` holds ``tready`` low on ``percent`` of the cycles,
       and ``hold`` keeps it low until the next ``sink`` command
   * - ``axi d:aw_delay d:w_delay d:b_delay``
     - Cycles the AXI slave waits before each ready and before each response
   * - ``desc h:w0 ... h:w15``
     - Stage the sixteen descriptor words and push, and expect the push to be accepted
   * - ``enable``, ``enable d:line``
     - Set ``CTRL.ENABLE`` and start the waveform, from ``line`` when it is given
   * - ``wait d:vector``
     - Wait until ``vector`` vectors have been accepted on every port since the last
       ``enable``
   * - ``slip advance``, ``slip retard``
     - Request a window slip
   * - ``soft_reset``
     - Start a soft reset, wait until it is done, and stop the waveform
   * - ``hard_reset``
     - Compare the records written so far, stop the waveform, pulse ``rst_n`` for six cycles
       and wait until the logic has left reset. The ring index of the records starts again
       from zero, and every register must be written again
   * - ``write h:addr h:data``
     - Write a register and expect the write to be accepted
   * - ``read h:addr h:data h:mask``
     - Read a register and compare it with ``data`` where ``mask`` has ones
   * - ``replay d:vectors``
     - Send ``antenna.hex`` cyclically, line 0 again after its last line, until ``vectors``
       vectors have been sent since the enable
   * - ``track h:ctrl h:fll_gain h:dll_gain h:cp_thr h:dl_slots h:dl_special h:dl_syms h:dll_target``
     - Write ``TRK_FLL_GAIN``, ``TRK_DLL_GAIN``, ``TRK_CP_THR``, ``TRK_DL_SLOTS``,
       ``TRK_DL_SPECIAL``, ``TRK_DL_SYMS`` and ``TRK_DLL_TARGET``, then ``TRK_CTRL``. Cases
       write this line only for gains that no whole-Hz bandwidth gives (a raised ``KP``)
   * - ``loops d:enable d:fll_bw_hz d:dll_bw_hz``
     - The firmware call ``pxo_track``, which turns the loop bandwidths into ``TRK_FLL_GAIN``
       and ``TRK_DLL_GAIN`` by the rule of the ``pxo_trk`` page and the register header,
       writes them and then ``TRK_CTRL`` (each loop enabled when ``enable`` is set and its
       bandwidth is above 0). A case writes ``TRK_CP_THR``, the masks and ``TRK_DLL_TARGET``
       with ``write`` lines before it
   * - ``latency d:clocks``
     - Time every LLR slot from the cycle in which the last vector of its slot (by
       ``ABS_SLOT`` and the grid of ``TIMING``) is taken on every port to the cycle in which its
       last beat is accepted, print each figure and the worst, and at ``end`` fail when the
       worst exceeds ``clocks`` (0 reports only)
   * - ``end``
     - Send the rest of the waveform, wait for every expected slot and record, and compare

The model needs no cycle timing except through ``wait``. A case that pushes a descriptor for
the slot in progress places the push at least one symbol before the first DMRS symbol of that
slot begins, or at least three symbols after it ends, so the outcome does not depend on
latency. A slip request is placed at least 64 vectors away from a symbol boundary. A hold
discards vectors only when it is longer than 16 vectors, and then exactly the vectors that
the other ports sent beyond their 16 buffered ones. A write or read of the tracking window is
placed at least 64 vectors from every symbol boundary, so that it falls between two span
reports and the loop updates that follow them. A hardware reset is placed where no slot is in
flight, because the slots it cuts have no defined outcome.

Expected LLRs
~~~~~~~~~~~~~

``expect_llr.txt`` holds one block per dispatched descriptor, in dispatch order. The block
starts with a header line ``slot h:tag d:abs_slot d:llr_count flag``, where ``flag`` is
``req``, or ``opt`` for a slot that a reset in the scenario may cut. The header is followed by
ceil(``llr_count`` / 16) lines of 32 hexadecimal digits (none for a slot without data REs,
which sends one empty beat), one per beat, with LLR 16b + i in
bits 8i+7:8i, so the last two digits of a line are the first LLR of the beat. Bytes of the last
beat beyond ``llr_count`` are written as zero and are not compared. An ``opt`` slot may be
missing, or it may end early with the abort beat, and the beats that did arrive must match.

A slot can instead be given by one line ``sum h:tag d:abs_slot d:llr_count flag h:checksum``
without beat lines, which the full-load cases use to keep their expected files small. The
checksum runs over the slot's LLRs in stream order from h = 0 as h = h x 0x100000001B3 +
(b + 1) modulo 2^64, where b is the LLR's byte from 0 to 255. The LLR count and every stream
rule are checked as for a slot with beats, and a wrong checksum is reported at the slot's last
beat.

A slot whose LLR values are not defined, such as one that completes ``OVERRUN``, is given by
one line ``count h:tag d:abs_slot d:llr_count flag`` and is checked on its count and the stream
rules only. A line ``lead h:tag d:abs_slot d:llr_count flag d:low d:high`` followed by the
slot's beats does the same and also counts the leading LLRs that match the beats, up to the
first that differs. At ``end`` the testbench prints that count and fails unless it lies from
``low`` to ``high``.

Expected records
~~~~~~~~~~~~~~~~

``expect_records.txt`` holds one line per pushed descriptor, in push order: a flag (``req``, or
``opt`` for a record that a reset may discard) followed by the sixteen 8-digit record words,
word 0 first. The testbench takes the record at ``RING_BASE + 64 x index`` after each write
response and compares all sixteen words. A line ``mask`` with sixteen words before a record
limits the compare of that record to the bits set in the mask.

LLR magnitude classes
~~~~~~~~~~~~~~~~~~~~~

``expect_llr_classes.txt`` sorts LLRs into up to eight classes and limits the magnitudes that
the testbench receives in each class, independently of the exact comparison. A line
``range h:tag d:class d:first d:count`` puts LLRs ``first`` to ``first + count - 1`` of the
slot with that tag into the class. At the ``end`` command the testbench checks every limit
line: ``count d:class d:llrs`` (the exact number of LLRs received in the class),
``mean_max d:class d:milli`` and ``mean_min d:class d:milli`` (the mean magnitude at most or
at least milli / 1,000), ``abs_max d:class d:value`` (no larger magnitude), and
``ratio_max d:class d:other d:milli`` (the class's mean magnitude at most milli / 1,000 of
the other class's). Every class that a limit names must have received LLRs.

Interface dumps
~~~~~~~~~~~~~~~

The monitors write the same formats to the run directory, and the case test compares a dump
with its expected file line by line when the expected file exists. Signed fields are decimal
with a sign, complex values are 8-digit words with the imaginary part in the upper half. The
resource elements of ``fft_reb`` are 10-digit words of the 38-bit ``cplx_re_t``, with the
19-bit real part in bits 18:0 and the imaginary part in bits 37:19.

.. list-table:: Interface dump lines
   :header-rows: 1
   :widths: 22 78

   * - File
     - Line
   * - ``fft_reb``
     - ``d:abs_slot d:sym d:ant d:bin d:exponent h:re0 h:re1`` for bins ``bin`` and
       ``bin`` + N/2, in the order the FFT sends them
   * - ``chest_mmse``
     - ``d:idx d:group d:sc d:first d:last d:h_exp h:h[0][0] ... h:h[3][3] d:nv_exp
       h:nv[0] ... h:nv[3]``, layer-major (``h[v][a]``), one line per accepted set
   * - ``wset``
     - ``d:idx d:group d:sc d:w_exp h:w[0][0] ... h:w[3][3] h:sinr[0] ... h:sinr[3]``, the
       first read of each subcarrier of each group, in the order of first reads

Building and running
--------------------

Every top-level test runs in one Verilator build of ``pxo_top``, its bound checkers and the
testbench, so a test is a plusarg of that build rather than a build of its own. You run one
test with ``make test-<name>`` and all of them with ``make test``. Each test has a fixed seed,
given to the simulator as ``+verilator+seed`` and to the bus models as ``+seed``, and the
design starts from random register contents (``+verilator+rand+reset+2``). A case directory
is registered as its own test with the ``pxo_top_case`` function of ``dv/mk/top.mk``, which
also writes the interface dumps to the test's build folder.

Control tests
-------------

These tests need no model numerics. Where a slot has to complete, the testbench counts its REs
from the descriptor by the rules of the LLR stream (its own count, written from the
specification) and checks the LLR count of the stream and of the record, the beat count,
``tkeep``, ``tlast``, the first flag and the tag. LLR values are checked only for the range
-127 to 127 until the model provides them. All of them run on a 512-point carrier of 24 RBs
with noise on the antennas, one vector per three clocks, so one slot takes 23,040 clocks.

.. list-table:: Control tests
   :header-rows: 1
   :widths: 18 8 74

   * - Test
     - Seed
     - What it checks
   * - ``top_regs``
     - 201
     - Reset value of every register. Read and write of every field with reserved bits reading
       zero. ``pslverr`` and no side effect for 40 unmapped addresses, every unaligned address,
       writes to read-only registers and partial strobes on every register. Locked registers
       refused while enabled and writable again after. ``ABS_SLOT`` writes above 20,479
       refused. ``RING_SIZE`` below 2 refused, ring
       writes clearing both pointers. Slip requests with both bits or while pending refused. A
       read of ``DESC_PUSH``. A soft reset while idle keeping the configuration, and W1C and
       ``irq`` for ``SOFT_RESET_DONE``. The ``WIN_CHEST`` and search window registers, with
       the unnamed addresses of all three windows refused, the thresholds locked while enabled,
       and ``SRCH_CTRL`` refusing ``BURSTS`` below 2, ``PERIOD`` above 5 and ``START`` while
       disabled
   * - ``top_desc_checks``
     - 202
     - Every rule of the descriptor checks refused on its own (39 cases, slots 20,480 and
       32,767 and ``prg_size`` 3 among them) with no change to
       the queue or the sequence number, and 18 boundary cases accepted, among them unused
       ports that repeat, reserved bits set, INTERP and slot 20,479. An enable refused for
       ``N_RB`` 0, 43 at FFT 512, 86 at 1,024, 171 at 2,048, and 274 and 511 at 4,096, and
       accepted at 42, 85, 170 and 273. A search start refused for ``SSB_CENTER`` 119, 169,
       168 with ``HALF`` and 4,095 at 24 RBs, and accepted at 168
   * - ``top_queue``
     - 203
     - Queue count, full flag and sequence numbers while filling 16 descriptors, a push to the
       full queue refused, back-to-back pushes around two slot starts with a full queue (one
       at each phase of the two-cycle access), two PDSCHs in one slot, LATE descriptors
       between dispatched ones, and every record in push order
   * - ``top_dispatch``
     - 204
     - An early descriptor waits, a descriptor for the slot in progress is dispatched before
       its first DMRS symbol and retired LATE five symbols after it, late by 1 and by 11
       slots, early by 12 slots, 10,239 slots later waits while 10,240 counts as earlier, and
       the wrap from 20,479 to 0 both ways. An ``ABS_SLOT`` write accepted with nothing in
       flight while a descriptor 12 slots early waits, so that it is processed in the next
       slot under the new number, a descriptor discarded by a soft reset without a record, and
       the slot number written after the soft reset taken by the first slot. ``ABS_SLOT``
       reads, ``LATE_CNT`` and the interrupt
   * - ``top_inflight``
     - 205
     - With the sink held, eight slots take the eight in-flight entries and two more
       descriptors for the ninth slot are retired LATE. No record leaves before the first slot
       finishes, then the held slots finish with their exact LLR counts (OK or OVERRUN), and
       ``OVERRUN_CNT`` and ``REB_OVERRUN`` agree with the records
   * - ``top_axi_err``
     - 206
     - SLVERR and DECERR on three of seven records with random channel delays: no retry, the
       ring index advancing, ``AXI_ERR_CNT``, ``AXI_ERR_ADDR`` of the last failed record,
       ``AXI_ERROR`` and the ``irq`` pin
   * - ``top_ring_full``
     - 207
     - A ring of four records holds three. Records wait in the completion FIFO with
       ``COMP_FIFO_COUNT`` and ``RING_WPTR`` as the ring test predicts, move when
       ``RING_RPTR`` moves, wrap the ring, and a slot record waits like a LATE one
   * - ``top_irq``
     - 208
     - ``irq`` low while every enable is clear, then each set bit of ``IRQ_STATUS`` drives
       ``irq`` alone, survives the W1C of other bits and clears with its own. A port held for
       40 vectors overflows the other ports' skew buffers: ``DROP_COUNTn`` of every port
       equal to the samples that the skew rule of the ingress page discards, counted by the
       antenna model from the handshakes of every cycle (25 on each other port, none on the
       held one),
       ``INPUT_OVERFLOW``, the slot's INPUT_ERROR status and the exact LLR count, and the
       counters cleared by the next enable
   * - ``top_soft_reset``
     - 209
     - Soft reset with an LLR beat held by the sink and a record burst stopped after two data
       beats: pushes and locked writes refused, other registers served, the held beat kept
       stable until taken, then exactly one abort beat, the burst finished and its response
       collected, no record for the cut slot, two cycles of sample ``tready`` low, a push
       accepted in the first cycle after the clear, the kept registers, an ``ABS_SLOT`` write
       accepted with that descriptor queued and taken by the first slot, with the descriptor
       waiting one slot, and a clean slot
       afterwards
   * - ``top_hard_reset``
     - 210
     - ``rst_n`` asserted at a seeded point of a cycle in the same scene: every port idle at
       every falling edge of the reset and of the two synchronizing edges, an ID read waiting
       through the reset that completes on the third edge after the release, a push in the
       next access refused because the staging words are cleared, all registers at their
       reset values, a second reset with a register write waiting through it, a third with a
       push waiting through it (refused, because the staging words are cleared), and a slot
       with sequence number 0 afterwards
   * - ``top_llr_count``
     - 211
     - Nine allocations with a sink stalling 30% of cycles plus long stalls and random AXI
       delays: four layers of 256QAM at full band, type 2 with three CDM groups without data,
       double-symbol DMRS with time-domain covers, SSB RBs, rate-matching patterns, symbols 0
       to 13 on the top RB, two PDSCHs in one slot, a one-beat slot with a partial ``tkeep``
       and a slot without data REs (one empty beat, LLR count 0)
   * - ``top_meet``
     - 212
     - Requests that meet in one cycle, placed from the slot start pulse of the framer
       (``fram_ctl_slot_start``, 23,040 clocks apart): an ``ABS_SLOT`` write in the cycle a
       slot starts leaves that slot its old number and numbers the next one, and a write one
       cycle earlier numbers the starting slot. A W1C of ``COMPLETION`` in the cycle its
       write response is accepted leaves the bit set, and one cycle later clears it
   * - ``top_overrun``
     - 213
     - The sink held low from before slot 100's first LLR until symbol 2 of slot 103, so that
       the front end overwrites every symbol of slot 100 whether the REB keeps one slot or two.
       ``REB_OVERRUN`` set while the sink is held, no beat taken and no record written. After
       the release, slot 100's stream with its full LLR count and its record with status
       OVERRUN, its full LLR and RE counts and its sequence number, then a later slot with
       status OK, and ``OVERRUN_CNT`` of 1
   * - ``top_hold_beats``
     - 223
     - The sink held low from the enable until symbol 2 of slot 103 over three descriptors of
       slot 100 of one layer of QPSK: 72, 72 and 552 REs (9, 9 and 69 beats). The equalizer's
       buffer reads are counted from the enable, must not change between symbols 4 and 12 of
       slot 101, and must fill the 34 beats of the interface rule (two whole descriptors and
       the whole beats of the third). After the release the first two complete OK and the
       third OVERRUN with its full counts, and ``OVERRUN_CNT`` reads 1
   * - ``top_slot_renumber``
     - 214
     - ``ABS_SLOT`` and ``SRCH_FRAME`` writes refused with a slot in flight, with and without a
       descriptor queued, the numbering going on. Writes accepted with only descriptors
       queued: before the first slot start, where the last one numbers the first slot, and
       as a step forward by one, which costs no slot. A write of X, 10,000 slots ahead, with
       the descriptors of X to X + 3 queued: X and X + 1 retired LATE, X + 2 and X + 3
       processed, checked by ``LATE_CNT`` and the in-flight count at each slot. A write while
       disabled onto a number the buffer holds, with the same outcome. A write after a soft
       reset costs no slot
   * - ``top_claim_after_done``
     - 215
     - The cut-off of a descriptor whose first DMRS symbol is 2, found by halving the push
       time over one slot per probe, then pushes one to four cycles before it, so that the
       buffer claim lands in each cycle around symbol 2's done record, once with symbol 2 as
       the DMRS symbol and once as a data symbol. Every descriptor completes OK with its LLR
       count, and no overrun follows in the two slots after
   * - ``top_disable_inflight``
     - 216
     - A disable with a whole slot in flight under a held sink: every locked register,
       ``ABS_SLOT`` and ``SRCH_FRAME`` refused, the slot completing OK and its record written
       while disabled, the lock ending with it. The lock kept by queued descriptors, while
       ``ABS_SLOT`` and ``SRCH_FRAME`` take writes. A
       disable inside a slot: its two descriptors wait with no record, the queue kept, then
       after a new enable the first completes OVERRUN with its full count and the others OK
       or OVERRUN, with ``OVERRUN_CNT`` and ``REB_OVERRUN``. A waiting slot discarded by a
       soft reset without a record
   * - ``top_lock_meet``
     - 217
     - Placed from the statistics handshake of ``pxo_eq`` (``eq_ctl_stats_valid`` with
       ``ctl_eq_stats_ready``), whose delay from the release of a held last beat is measured
       first: ``ABS_SLOT`` and ``CARRIER`` writes in the cycle the last slot in flight
       completes refused, and in the cycle after accepted. Before a ``CARRIER`` case the
       test waits after its disable until ``STATUS.FE_BUSY`` is low
   * - ``top_carrier_lock``
     - 218
     - A disable while the first symbol streams to the FFT at N = 512, with nothing queued:
       ``STATUS.FE_BUSY`` high, ``CARRIER`` and ``F0_PHASE`` writes refused and unchanged,
       then accepted once ``FE_BUSY`` falls, and a second enable and disable the same way
   * - ``top_config_settle``
     - 224
     - A write of ``TIMING``, ``CARRIER``, ``F0_PHASE`` or ``SSB_CENTER`` and the write that
       sets ``CTRL.ENABLE`` in the next access, with no idle cycle between them (FFT 512 and
       1,024, 42 RBs, ``BACKOFF`` 0, 20, 60 and 100). The checker assertions
       ``a_config_change_cause`` and ``a_config_settled_at_enable`` of ``pxo_ctl_chk`` hold
       the premise of the two-cycle timing exception on ``ctl_carrier_cfg`` and
       ``ctl_fram_cfg``: the ports change only at the edge that ends a write to those
       registers, and not in the two cycles before the enable
   * - ``top_abort_first_beat``
     - 219
     - A soft reset while the first LLR beat of a slot waits on a held sink: the beat kept
       until taken, then exactly one abort beat that carries the slot's tag
   * - ``top_abort_stalling``, ``top_abort_stalling_odd``
     - 220, 221
     - A soft reset in mid-slot with four layers of 256QAM and a sink ready every second cycle,
       the write placed one cycle apart in the two tests, so that ``ctl_eq_abort`` rises once
       in a ready cycle. The beats of the cut slot are the beats taken up to the cycle in
       which ``ctl_eq_abort`` rises, the beat then waiting on the port if any, and the abort
       beat
   * - ``top_dmrs_release_order``
     - 222
     - A slot with two double-symbol DMRS occasions (symbols 2 and 3, 10 and 11): ``pxo_dmrs``
       releases symbol l and then symbol l + 1 in the next cycle, four releases in all, and
       the slot completes OK

The bus models check protocol in every test. The AXI4 slave checks the fixed address
attributes, 64-byte alignment, four beats with ``wlast`` on the fourth, all-ones strobes,
stability of a waiting address or data beat, and that no second burst starts before the first
response. The LLR sink checks stability of a waiting beat, ``tkeep`` all ones except on the
last beat, a contiguous ``tkeep`` on the last beat, the abort beat's zero ``tkeep``, the first
flag on exactly the first beat of a slot, a constant tag, zero reserved ``tuser`` bits and no
LLR of -128. The APB4 model checks that every access phase completes in its first cycle once
out of reset.

Cover points
~~~~~~~~~~~~

Each cover point below is a named ``cover property`` in the testbench monitor
``pxo_tb_cover``, which reads the control unit's internal signals by hierarchical names.
The top-level testbench of ``make test`` contains the monitor whenever it carries coverage
counters, and ``make coverage`` lists every point with its count and fails on a zero. The plain
build (``COVERAGE=0``, and the build that serves ``top_load``) does not contain it.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 36 24

   * - Event
     - Cover properties
     - Test
   * - Push refused in the cycle a full queue dispatches (also printed as a cover line)
     - ``cp_push_refused_full_dispatch``
     - ``top_queue``
   * - Two descriptors dispatched for one slot
     - ``cp_two_dispatch_one_slot``
     - ``top_queue``, ``top_llr_count``
   * - LATE record behind a dispatched slot
     - ``cp_late_behind_dispatched``
     - ``top_queue``, ``top_inflight``
   * - Descriptor for the slot in progress, before and after its cut-off
     - ``cp_same_slot_before_cutoff``, ``cp_same_slot_after_cutoff``
     - ``top_dispatch``
   * - Half-range edges 10,239 and 10,240, wrap of 20,480
     - ``cp_half_range_later``, ``cp_half_range_late``, ``cp_slot_wrap``
     - ``top_dispatch``
   * - Four in-flight entries busy at a slot start
     - ``cp_four_in_flight_at_start``
     - ``top_inflight``
   * - SLVERR and DECERR responses, ring wrap, ring full with records waiting
     - ``cp_axi_slverr``, ``cp_axi_decerr``, ``cp_ring_wrap``, ``cp_ring_full_waiting``
     - ``top_axi_err``, ``top_ring_full``
   * - Abort beat after a held beat, soft reset with a burst open
     - ``cp_abort_after_held``, ``cp_soft_reset_burst_open``
     - ``top_soft_reset``
   * - Abort beat after a held first beat, soft reset in a ready cycle of a stalling sink
     - none
     - ``top_abort_first_beat``, ``top_abort_stalling``, ``top_abort_stalling_odd``
   * - Hardware reset with a burst open and a beat held, access waiting through reset
     - ``cp_hard_reset_burst_open``, ``cp_hard_reset_beat_held``, ``cp_access_through_reset``
     - ``top_hard_reset``
   * - Last beat with a partial ``tkeep``
     - ``cp_last_partial_keep``
     - ``top_llr_count``
   * - Skew-buffer overflow with a slot in flight
     - ``cp_skew_overflow_in_flight``
     - ``top_irq``
   * - ``ABS_SLOT`` write in and before the cycle of a slot start, W1C in the cycle of its
       event
     - ``cp_abs_slot_at_slot_start``, ``cp_abs_slot_before_slot_start``, ``cp_w1c_at_event``
     - ``top_meet``
   * - Renumbering with only descriptors queued, onto later and equal numbers, with and
       without a disable between
     - ``cp_renumber_queued_equal``, ``cp_renumber_queued_later``,
       ``cp_renumber_queued_enabled``, ``cp_renumber_queued_disabled``
     - ``top_slot_renumber``
   * - Buffer claim in each cycle from two before to two after a done record
     - ``cp_claim_two_before_done``, ``cp_claim_one_before_done``, ``cp_claim_with_done``,
       ``cp_claim_one_after_done``, ``cp_claim_two_after_done``
     - ``top_claim_after_done``
   * - Disable with a whole slot in flight, inside a slot, and then a soft reset
     - ``cp_disable_in_flight``, ``cp_disable_inside_slot``, ``cp_soft_reset_after_disable``
     - ``top_disable_inflight``
   * - ``ABS_SLOT`` and locked write in and after the cycle the last slot completes
     - ``cp_abs_slot_at_last_done``, ``cp_abs_slot_after_last_done``,
       ``cp_locked_at_last_done``, ``cp_locked_after_last_done``
     - ``top_lock_meet``
   * - Locked write while a symbol finishes in the framer and the FFT after a disable
     - ``cp_locked_front_end_busy``
     - ``top_carrier_lock``

Some properties are looser than the event they stand for. A renumbering "with a disable
between" is counted as a write while the datapath is disabled. A claim is counted against any
done record, not only one of the claimed slot. A descriptor for the slot in progress before
its cut-off is counted as a dispatch after at least one symbol of that slot is in the REB, and
a disable "inside a slot" as one while the framer or the FFT is busy.

Not covered yet
~~~~~~~~~~~~~~~

- A ``RING_RPTR`` write in the cycle of a response, a ring write while a record is in
  flight, an enable in the cycle a vector is discarded, and a slip request in the cycle a
  symbol starts need cycle-exact timing that the tests do not force.
- No test keeps the reset ring size of 0 and checks that no record is written.
- ``ALIGN_LOST`` needs more than 65,535 pending discards, about ten slots of a held port, and
  has no test.
- A full completion FIFO, which stops the back end once every in-flight entry has been walked,
  has no test.
- Slips, tracking and the LLR values need the model's cases. The search has its own tests,
  see `Top-level search tests`_.
- A mismatch report names the slot tag, the beat and the LLR index but not the RE index,
  because a case file does not carry the layer count and modulation of its slots.

Front-end unit test
-------------------

``make test-front_trk_unit`` (seed 505) drives the tracking and search inputs of
``pxo_ingress`` and ``pxo_fram``, which ``pxo_top`` ties idle until ``pxo_trk`` exists. It feeds a
paced four-port stream on a 512-point carrier with the bound checkers of both units, takes the
NCO word and loads a new one 200 vectors ahead, restarts the grid at vector 9,000 as symbol 5
and requests one advance from the tracking pair. The testbench follows the spans itself from
the grid offset, the restart and the reported slip, and it checks every span report's vector
index and symbol, exactly one restart and one advance, the NCO word after the load and that no
vector is discarded. Values of the derotated samples are left to the model, which does not
follow tracking loads yet.

Framer restart unit test
------------------------

``make test-fram_restart_unit`` (seed 506) and ``make test-fram_restart_gap_unit`` (seed 507)
drive ``pxo_fram`` alone with its bound checkers on a 512-point carrier, one random vector
every three clocks, and restart the grid as symbol 5 at the vector after the last window
vector of symbol 0. ``BACKOFF`` is 36, the whole normal cyclic prefix, so that the restart
symbol's window starts at the restart vector, and 34 in the second test, so that it starts two
vectors later. The testbench checks the first three streams (symbol 0, the restart symbol and
the one after it) beat by beat against the rotated window vectors at ``F0_PHASE`` 0, with
their slot, symbol, peak and energy, all computed from the framer page.
``make test-fram_restart_late_unit`` (seed 508) repeats the first test with the back-off
changed from 31 to 36 only at the last edge before the enable, the latest that the two-cycle
timing exception on ``ctl_fram_cfg`` allows, so the first window must come from the port and
not from a copy of it.

Equalizer output unit test
--------------------------

``make test-eq_out_unit`` (seed 601) drives ``pxo_eq_out`` alone with its FIFO checkers. It
pushes beats as the issue stage's credits allow and raises the abort twice. In the first case
one slot has completed and the first beat of the next slot waits on a held sink, and the
testbench expects that beat and then one abort beat with the new slot's tag. In the second
case the sink is ready every second cycle, so the skid register is full whenever the sink is
ready, and the abort rises in such a cycle. The testbench expects the beats taken up to that
cycle, no other data beat and then the abort beat, from the soft-reset rules of the
:doc:`units/pxo_eq` page.

Equalizer W y unit test
-----------------------

``make test-eq_mac_unit`` (seed 41) drives ``pxo_eq_join`` and ``pxo_eq_mac`` together with the
FIFO checkers. It pushes 4,000 tokens within the join's four-token credit, each with its
19-bit y vector and weight set in the same cycle, and leaves 30% of the driver cycles idle.
About 3% are slot-end tokens without data. The resource elements are uniform over the full
word, Gaussian at levels that give z near the constellation, at the extremes that make the
sums reach 2^36, small values with E of 0 to 16 for the left shift and its saturation, products
on a rounding tie, and values in the three new fraction bits alone. The script compares every
z of the four layers with ``layer_estimates`` of the bit-true model, the item order and tags,
and the latency of 8 cycles from the token pop to the item of layers 0 and 1 (9 for layers 2
and 3), from the pipeline table of :doc:`units/pxo_eq`. It also counts, as a diagnostic that
does not decide the test, the values that differ from the page formula in exact integers.
``make test-eq_mac_unit_wide`` (seed 42) runs 3,000 tokens without gaps and with both
exponents over their whole 8-bit range.

DMRS release unit test
----------------------

``make test-dmrs_release_unit`` (seed 701) drives ``pxo_dmrs`` alone with its checker. One
in-flight entry of an odd slot holds one layer with double-symbol DMRS at symbols 2 and 3 and
at 10 and 11 on three RBs. The symbols are marked written one after the other, and the REB
read port answers two cycles after each accept with a ready that drops at random. The testbench
expects the releases of ring positions 16, 17, 24 and 25 in that order, each second release in
the cycle after the first and each naming entry 0, as the :doc:`units/pxo_dmrs` page gives
them, and 36 LS beats.

DMRS LS unit test
-----------------

``make test-dmrs_ls_unit`` (seed 37) drives ``pxo_dmrs`` alone with its checker through 40
random descriptors that the descriptor checks of :doc:`interface` accept: both DMRS types,
single and double symbol, one to four layers, up to 24 RBs, random slot, scrambling identity,
n_SCID and DMRS reference point. Their 19-bit REB contents are typical, full-range, small or
next to full scale, and the symbol exponents include steps beyond the alignment limit of 20.
The REB read port and ``dmrs_chest_ready`` drop at random, and a ``ctl_dp_clear`` falls
between some descriptors. The script compares every LS beat (entry, occasion, first, last,
group, TD component, RE index, exponent and the four LS values) and every release, with the
entry it names, with the bit-true model (``occasions`` in ``dv/model/pxo_model/dmrs.py``), 10,560 beats, with
saturated LS values in 18 of the 40 descriptors.

Channel estimation unit test
----------------------------

``make test-chest_unit`` (seed 41) drives ``pxo_chest`` alone with its checkers in four runs
(FFT sizes 512 to 4,096, back-offs, fixed sets 0, 2, 5 and 7, LS amplitudes from 2^8 to near
full scale of the 19-bit word, and SNRs from 10 dB to noiseless). Each run holds eight
descriptors in the in-flight table: DMRS types 1 and 2, single and double symbols, PRG sizes 2,
4 and wideband, HOLD and INTERP, one to four layers, an allocation of 1 RB, a last occasion at
symbol 13 whose group streams no sets, and two descriptors whose combo 0 lies in CDM group 1
(15 RBs of type 1 and 7 RBs of type 2), so that the correlation walk ends in a partial row of a
store region that does not start on a multiple of 16. The LS values are two ports of a
multipath channel per CDM group with noise, in the beat order of the model's DMRS read walk.
Beats arrive with random gaps and the set port stalls at random. Every channel set and both
report streams are compared line by line with the bit-true model of the :doc:`units/pxo_chest`
page, and the occasion correlation X of the tracking reports with the page's sum computed in
the script from the model's stored values.

Table ROM unit tests
--------------------

Every generated table has a unit test that reads each address of its module in a small
testbench and compares every word in Python with values computed from the formulas of the
bit-true model. Neither the generator script nor the committed table is read for the expected
values, and one wrong word fails the test. Each test runs in a few seconds.

.. list-table:: Table ROM unit tests
   :header-rows: 1
   :widths: 20 30 50

   * - Test
     - Tables
     - Expected values
   * - ``chest_rom_unit``
     - ``pxo_chest_wiener_rom``, ``pxo_chest_noise_rom``, ``pxo_chest_sin_rom``
     - The model's interpolator rows of the eight sets at address 128 ``wiener_set`` + base +
       (x - x_min), zero from 2Qw on, its noise rows and weights of both windows with the
       reversed and conjugated complex rows, and its quarter-wave sine of 1,025 entries
   * - ``eq_rom_unit``
     - ``pxo_eq_trig_rom``, ``pxo_eq_demap_rom``
     - SIN[i] of the drift rotation for i = 0 to 256, and the slope a and centre c of every
       bit and region, taken from the model's exact max-log distance terms at two points
       inside the region (Dq = 4 a (u_q - 256 c))
   * - ``common_sincos_rom``
     - ``pxo_sincos_rom``
     - The model's cosine and sine table of the ingress NCO and the framer phase
   * - ``fft_rom_unit``
     - ``pxo_fft_twiddle_rom``
     - C[i] and S[i] for i = 0 to 512, read from octants 0 and 1 of the model's twiddles W(e),
       which must agree
   * - ``mmse_rom_unit``
     - ``pxo_mmse_recip_table``
     - The model's reciprocal seed table
   * - ``pss_rom_unit``
     - ``pxo_pss_fir_rom``, ``pxo_pss_seq_rom``
     - The search model's filter taps h[r D + phase] of the four FFT sizes and its quantized
       PSS waveforms q_u[n] of the three N_ID(2)

The unit pages give the values, and for the interpolator ROM also the address, but not the
order of the noise ROM's rows or the packing of the noise and PSS words. The tests follow the
layout that the generator scripts write, so that layout is not checked against a page, and a
layout change would need the test changed with it.

Buffer ownership unit test
--------------------------

``make test-reb_own_unit`` (seed 301) drives ``pxo_reb_own`` alone with its checker. It makes a
claim at each offset from -4 to 4 cycles from a symbol's done record, as the unit sees the
record, and checks that each claim sets the need of its entry, that nothing stays pending
and that one release clears the need. It then makes a claim in the cycle of the first beat of
the slot two later over the claimed symbol and checks that no need is taken, that the later
slot's done record reports the claimed slot once as an overrun, and that the claim's later
release clears its stale need.

A last case flushes the unit as the search's slot alignment does, over a written symbol that
carries the number of the first aligned slot X and one that carries X + 3, later than X + 1,
with a symbol of X still being written. It checks that every entry reads not written after the
flush while the slot numbers stay, that claims of X and X + 1 then wait, that old beats and
done records after the flush change no entry, drop no claim and report no overrun (among them
a done record of X + 2 after the first beat of the new symbol 0), that the claims complete as
the symbols of X and X + 1 are written in order, and that after the new symbol 0 a done record of X + 3 again drops
a waiting claim of X + 1. The expected values come from the ownership rules of
:doc:`units/pxo_reb`.

``make test-reb_own_victims_unit`` (seed 302) drives ``pxo_reb_own`` with its checker into the
worst cycle of the overrun report. Slot s has symbols 5 and 6 written and claimed by two
in-flight entries, of which the first has released symbol 5, and slots s + 1 and s + 2 (one
entry each) wait for symbols 8 and 9 in the two pending claims. In one cycle a beat of s + 2
writes over symbol 5 while the done record of symbol 8 of s + 3 drops both claims, and in the
next cycle the same happens to symbol 6 and symbol 9. The testbench keeps its own record of the
table, the needing entries and the pending claims by the rules of :doc:`units/pxo_reb`, predicts
the victims of every cycle with their entries from it, and checks that each is reported
exactly once, in the cycle after it was found, with exactly those entries (symbol 5 names only
the second entry of s), and that no other report appears. The case runs at s = 100, 205 and
20,478, on both ring halves and across the wrap of the slot number. A second case lets a claim
of slot s + 1 wait for symbol 9 while slot s + 3 writes symbol 8 and then symbol 9, and checks
that only the done record of symbol 9 drops it, at s = 300 and 20,479. A drop rule that
ignored which symbols a claim waits for fails this case in the testbench's comparison and in
``f_report_exact`` of the checker.

Buffer data unit test
---------------------

``make test-reb_data_unit`` (seed 303) drives ``pxo_reb`` alone with its checkers. For carriers
of 24 RBs at 512 points, 273 RBs at 4,096 points and 51 RBs at 1,024 points it writes three
symbols of four antennas as the FFT sends them (bit-reversed beats, random 19-bit values with
many at full scale) and reads every subcarrier of the three symbols back on the ``pxo_dmrs``
and ``pxo_eq`` ports at once, with random request gaps. The expected word of each subcarrier
comes from the bin mapping of :doc:`architecture`, and the testbench also checks each symbol's
table entry and that no overrun is reported. About 100,000 REs are compared.

Front-end model self-test
-------------------------

``make test-model_front`` checks the front-end model against its unit pages without the RTL.

.. list-table:: Checks of ``model_front``
   :header-rows: 1
   :widths: 26 74

   * - Check
     - What it shows
   * - Accounting
     - Spans, windows, slips and slot numbers of the grid at four FFT sizes, offsets and slip
       patterns
   * - Grid restart
     - A restart into symbol 6 in the middle of a slot keeps the slot number, a restart into
       symbol 0 starts the next slot, and a restart inside the grid offset ends the offset and
       leaves the written number to the next symbol 0. Windows that end after the restart vector
       are dropped, and the grid goes on from the restart with the rotation at zero
   * - Slip compensation
     - Six slips in one slot leave every FFT input equal to the unslipped one
   * - Ingress
     - For 2,100 blocks of a constant offset on every antenna and part, the target and the
       removed DC value of every block equal those of the page's recursion (16 fraction bits,
       time constant 8,192 blocks), the removed value steps one LSB per block and every block
       loses exactly its removed value. The NCO derotates a tone, tracking loads change the NCO
       word exactly from their vector with a continuous phase, and the bit-true ingress agrees
       with its twin
   * - DC removal floor
     - On a noiseless full 1,024-point carrier of four layers of 256QAM, the worst symbol's REB
       error with DC removal must stay within 0.5 dB of the no-DC figure plus one LSB step at
       20 log10(r) dB below a signal of r LSB rms per part, the floor of the ingress page. The
       test prints the figure with and without the DC subcarrier and runs last. With the
       8,192-block average the worst symbol is at -55.1 dB with and without DC removal against a
       floor of -55.0 dB, and the DC subcarrier's own error is -53.4 dB in both. The waveform
       is three slots long and has no DC offset, so the removed value hardly moves from zero
       and the check shows that the data no longer pull it, not that an offset is removed
   * - Case files
     - Descriptor words, scenario text, ``antenna.hex`` and ``fft_reb`` lines read back as
       written

Back-end model and end-to-end cases
-----------------------------------

The bit-true model of the back end has one module per unit (``dmrs``, ``chest``, ``mmse`` and
``eq`` in ``dv/model/pxo_model``), each written from its unit page with the unit's interface
values as inputs and outputs. ``top`` runs them over a whole slot: from the REB contents of the
front-end model, the pushed descriptors and the back-end registers it forms the channel sets of
every group, the weight sets and the LLRs of every dispatched descriptor, and ``records`` decides
dispatch and builds the completion records and the LLR stream. The model refuses a scenario
whose outcome would depend on cycle timing (a push near a slot start or near the cut-off, more
descriptors in flight than the table holds, a back-end register written after enable, a soft
reset), so its cases need no cycle timing. It does not predict an overrun, so a case keeps the
back end within the slot that the REB holds. ``mmse_weight_set`` is the one-set form that
``make test-mmse_unit`` compares bit for bit with every weight set of the unit testbench.

The double-precision twin (``twin`` and ``chest.channel_twin``) runs the same algorithms on the
same antenna samples: the ingress, framer and DFT without rounding, DMRS removal and TD-OCC
despreading, the derotation with the exact window centre, the Wiener and noise filters with
their coefficients before rounding to Q3.13, the MMSE solve and bias removal in floating point
with the same noise floor rule, and the exact drift rotation.

.. list-table:: Model self-tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``model_back_mmse``
     - ``bitlen`` and ``sh`` against their definitions, the reciprocal table and its error
       below 2^-19 over 205,000 operands, the residual bound and the SINR tolerance of the MMSE
       page on 6,000 random and correlated sets, the flag of every set with two identical
       layers (500) and of every one of 3,000 four-layer sets with two identical antennas and no
       noise, for every layer of those flagged sets a reported SINR of at most twice the SINR
       of the written weights in double precision plus 1/8, no flag on any set with kappa below
       256, zero sets, and the one-set form against the batch form
   * - ``model_back_eq``
     - The RE map against the waveform generator's on 300 random descriptors, the HOLD groups
       and the groups that serve REs, layer estimates of 19-bit REs against Python integers
       (and 0 for E of -63 and below), the drift phase against its exact angle, exact
       and piecewise linear distance terms, hard decisions and layer gains for QPSK to 256QAM,
       and the LLR beat layout
   * - ``model_back_chest``
     - The Gold sequence against py3gpp, port fields and combo order, the sixteen expected
       interpolation errors of the channel-estimation page to 0.1 dB (which ties the
       generated coefficient rows to the page), the noise rows and weights, the expected noise
       estimate of every noise row at 300 ns and 30 dB to 0.1 dB of the page (complex rows for
       windows with at most four REs of a cover), the estimates
       of noiseless flat channels for three DMRS configurations, the INTERP weight alpha of the
       page's example and of seven other groups against the exact centre position, the blend at
       alpha 0 and 256, an INTERP estimate of a channel that changes between two occasions, and
       the automatic set choice (L(x), the SNR thresholds, the empty cases and the narrow-window
       threshold of each DMRS type)
   * - ``model_back_records``
     - The half-range slot rule, dispatch at a slot start, waiting, LATE before and after the
       cut-off, head-of-line blocking, the refused timing-dependent pushes, and the record
       words
   * - ``model_back_same_antennas``
     - The case ``e2e_same_antennas`` on the model: two slots of four layers without noise and
       ``NOISE_FLOOR`` 0, antenna 1 a copy of antenna 0 in the second. The record must count
       every flagged set, the flagged REs' mean LLR magnitude must be at most a quarter of the
       four-antenna slot's, and the SINR that flagged sets report must exceed the SINR measured
       from their errors against the transmitted symbols by at most 3 dB, over all flagged REs
       and over the REs whose set reports the layer above 0. Both SINRs are formed from the
       mean error power over the REs (16 / ``sinr`` for the reported one)
   * - ``model_back_drift``
     - Two slots with a 40 ppm sampling offset: ``DRIFT`` of the offset's size must improve the
       EVM by more than 10 dB over ``DRIFT`` 0 (-42.0 against -20.6 dB), and the opposite sign
       must make it worse, which ties the sign of the drift rotation to the waveform generator

Accuracy targets
~~~~~~~~~~~~~~~~

Both measurements run the bit-true model and the twin on the same waveform and print every
figure before they check it. ``make test`` runs the reduced SINR sweep. The full sweep,
``make model-sinr``, runs outside ``make test``.

.. list-table:: Accuracy measurements
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Configuration
     - Target
   * - ``model_back_evm``
     - FFT 4,096, 273 RB, four layers of 256QAM, DMRS type 1 and type 2 at symbols 2 and 11,
       two CDM groups without data, wideband PRG, HOLD and INTERP, the automatic set, 300 ns
       rms exponential delay profile, no Doppler, no noise. A first slot makes the set choice
       and the second is measured
     - Post-equalization EVM of the bit-true model -38 dB or better for each DMRS type and
       time mode, on one draw of the channel each (seeds 61 and 62)
   * - ``model_back_evm_draws`` (``make model-evm-draws``)
     - The ``model_back_evm`` slot in HOLD, DMRS type 1 and type 2, over 64 independent draws
       of the 300 ns rms channel per type. Draw i uses seed 5000 + i for both types.
       ``--draws``, ``--types`` and ``--base`` change the count, the types and the first seed.
       The run takes about nine minutes on one process and is not part of ``make test``
     - Ensemble EVM of the bit-true model, the mean error power over every RE and layer of
       every draw, -38 dB or better for each DMRS type. The number of draws that meet -38 dB
       alone is reported, not checked
   * - ``model_back_sinr``
     - FFT 1,024, 51 RB, four layers of 16QAM, SNR 0, 10, 20 and 30 dB, rms delay 30, 100 and
       300 ns, 100 Hz Doppler, HOLD and INTERP, the automatic set, one measured slot per
       point after the slot that makes the choice
     - Mean SINR of the bit-true model within 0.2 dB of the twin at every point, both measured
       from the error of the layer estimates and as reported in the weight sets
   * - ``model_back_sinr_full`` (``make model-sinr``)
     - FFT 4,096, 273 RB, SNR 0 to 30 dB in steps of 3 dB, the same delays and modes, one
       measured slot per point. ``--delays`` runs part of the delays, so you can spread the
       sweep over several processes, and a run of the whole sweep needs ``TEST_TIMEOUT`` of
       about 5,400 s
     - The same

The measurements were run on the model with the 19-bit resource element, the automatic set
choice, the INTERP mode and the relative pivot floor, with these results. In the reduced sweep
the measured SINRs of the two models agree within 0.004 dB and the reported ones within
0.006 dB.

.. list-table:: Accuracy results
   :header-rows: 1
   :widths: 30 24 46

   * - Measurement
     - Make target
     - Result
   * - EVM over 64 channel draws, DMRS type 1, HOLD
     - ``model-evm-draws``
     - Bit-true ensemble -34.7 dB, mean of the draws -37.5 dB, draws from -25.4 to -50.7 dB,
       25 of 64 meet -38 dB. Twin ensemble -53.9 dB, 64 of 64 meet. Target missed (see
       :doc:`known_issues`)
   * - EVM over 64 channel draws, DMRS type 2, HOLD
     - ``model-evm-draws``
     - Bit-true ensemble -35.1 dB, mean of the draws -37.0 dB, draws from -27.0 to -48.6 dB,
       23 of 64 meet -38 dB. Twin ensemble -45.4 dB, 62 of 64 meet. Target missed (see
       :doc:`known_issues`)
   * - EVM on one draw, DMRS type 1, HOLD and INTERP
     - ``test-model_back_evm``
     - Bit-true -48.0 dB in both modes, twin -53.6 dB
   * - EVM on one draw, DMRS type 2, HOLD and INTERP
     - ``test-model_back_evm``
     - Bit-true -39.0 dB in both modes, twin -47.6 dB
   * - SINR, reduced sweep, HOLD and INTERP
     - ``test-model_back_sinr``
     - Largest difference 0.006 dB over 24 points (INTERP, 30 ns, 30 dB, reported SINR),
       0.004 dB for the measured SINR. Target met
   * - SINR, full sweep
     - ``model-sinr``
     - Largest difference 0.008 dB over 66 points (HOLD, 30 ns, 3 dB, measured SINR), 0.006 dB
       for the reported SINR (HOLD, 300 ns, 30 dB). Target met. The last run took 924 s, with
       two other model runs on the machine

The EVM slot has no Doppler, so its two occasions carry the same channel and INTERP gives the
HOLD figure. The target is a property of the channel, so ``model-evm-draws`` measures it over
draws of the channel, and the two draws of ``model_back_evm`` are among the better ones of their
types. The draws give 0 to 24 flagged weight sets per slot. Without the REs and layers that
report SINR 0, the bit-true ensemble is -44.2 dB for type 1 and -42.4 dB for type 2, and every
draw without a flagged set met -38 dB (3 draws of type 1, 4 of type 2). Every draw whose
largest condition number of the 4x4 channel over the allocation lies below 238 (type 1, 10
draws) or 227 (type 2, 8 draws) met -38 dB. The script prints this condition number of the
generator's channel and of the channel sets that ``pxo_mmse`` solved for every draw.

EVM budget
~~~~~~~~~~

``make model-evm-budget`` splits the EVM of the ``model_back_evm`` slots (HOLD) by fixed-point
stage. It runs the twin on the same samples with the rounding of exactly one stage of the
bit-true model applied and every other stage in double precision, and it prints each stage's
EVM and the error power that the stage adds to the twin's. The stage rows follow the unit
pages: the REB word is the exact DFT rounded to the 19-bit resource element at the symbol's FFT
exponent, the derotation uses the sine table and phase word of ``pxo_chest`` together with its
DMRS scale, the LS store and the Wiener output are the 19-bit stored values and the 16-bit
channel sets of ``pxo_chest`` at its store and channel exponents, and the Gram, floor, LDL,
solve and weight stages are the roundings and the pivot floor of the ``pxo_mmse`` page,
emulated in floating point. With every MMSE stage applied, the emulation reproduces the
bit-true weights of the slot exactly, and the target checks this and that all stages together
come within 1 dB of the bit-true model. The target is not part of ``make test``, and it takes
about two minutes.

The table below is the output of ``make model-evm-budget`` on the current model, with the
coefficient sets of the three-exponential design profile of the ``pxo_chest`` page. Both
slots used set 0.

.. list-table:: Error added by each stage, in dB below the signal (``make model-evm-budget``)
   :header-rows: 1
   :widths: 52 24 24

   * - Stage
     - Type 1
     - Type 2
   * - REB word, both uses
     - -54.8
     - -54.9
   * - REB word at the estimator input only
     - -57.8
     - -57.7
   * - REB word at the equalizer input only
     - -57.8
     - -58.1
   * - REB as built, with the FFT's internal rounding
     - -54.3
     - -54.4
   * - Derotation of the LS values and the channel (sine table)
     - -64.4
     - -60.3
   * - LS store (19 bits)
     - -61.8
     - -60.0
   * - Wiener coefficients (Q3.13)
     - -64.2
     - -63.4
   * - Wiener output (16-bit channel sets)
     - -57.6
     - -57.8
   * - Gram matrix and block scaling
     - -63.6
     - -66.8
   * - Pivot floor
     - none
     - -40.1
   * - LDL rounding
     - -57.9
     - -63.3
   * - Solve
     - -67.7
     - -66.1
   * - Weights (bias, unbiasing, 16-bit output)
     - -74.0
     - -68.2
   * - Equalizer output
     - -79.8
     - -79.8
   * - Twin alone (EVM)
     - -53.6
     - -47.6
   * - Every stage together (EVM)
     - -48.8
     - -39.3
   * - Bit-true model (EVM)
     - -48.0
     - -39.0

"none" means that the stage alone leaves the error at or below the twin's. The stages add
nearly as powers, so their sum gives the row of every stage together. Type 1 is limited by the
REB word, then by the Wiener output and the LDL rounding, and no stage alone adds more than
-54.8 dB. Type 2 is limited by the pivot floor. It acts only on a few badly conditioned
subcarriers (the slot's record counts 8 flagged sets), and the worst 1% of REs carry 98% of the
error it adds. Its twin leaves 9.6 dB to the target, and the bit-true model meets the target by
1.0 dB. The next stage to improve for type 2 is therefore the pivot floor of ``pxo_mmse``, not a
word width.

End-to-end cases
~~~~~~~~~~~~~~~~

``dv/model/back_cases.py`` writes a case directory of a named type from a seed, with all five
expected files, so every LLR and record is compared exactly and a mismatch in ``fft_reb``,
``chest_mmse`` or ``wset`` names the unit before it. ``dv/mk/model_back.mk`` defines
``pxo_back_case``, and ``dv/mk/top_back.mk`` registers the cases. Every case runs at one vector
per three clocks on a 512- or 1,024-point carrier, except ``top_e2e_full``. Every case below
runs in ``make test``, and ``make model-back-cases`` runs the longer ones from ``top_e2e_64qam``
on by themselves. Cases that
do not write ``CHEST`` use the automatic set choice, so their first slot uses set 0, and the
case generator prints the set each slot used and chose.

.. list-table:: End-to-end cases
   :header-rows: 1
   :widths: 26 8 66

   * - Test
     - Seed
     - Case
   * - ``top_e2e_qpsk``
     - 401
     - One layer of QPSK at 10 dB, 24 RB, two slots, Wiener set 3
   * - ``top_e2e_16qam``
     - 402
     - One layer of 16QAM at 20 dB, Wiener set 2, ``LLR_SCALE`` 0x180, ``NOISE_FLOOR`` 0x40
   * - ``top_e2e_4l``
     - 407
     - Four layers of 256QAM at 35 dB on ports 1000 to 1003
   * - ``top_e2e_type2_double``
     - 408
     - DMRS type 2, double symbol at 2-3 and 10-11, ports 1000, 1001, 1006 and 1007, three CDM
       groups without data, PDSCH from symbol 2, n_SCID 1
   * - ``top_e2e_bwp``
     - 412
     - Four back-to-back slots changing layer count, RB range, DMRS type and modulation, two
       PDSCHs in one slot, PDSCH from symbol 0, INTERP requested
   * - ``top_e2e_rm_offset``
     - 437
     - Two layers of 16QAM on RBs 5 to 23 with four rate-matching patterns that start before
       the allocation (RBs 0, 2, 1 and 4 with periods 3, 4, 0 and 15), so each one's first RB
       in the allocation depends on its period, and the period 0 counts as 1
   * - ``top_e2e_far_groups``
     - 438
     - No layer in CDM group 0: DMRS type 1 on ports 1002 and 1003, type 2 on ports 1004 and
       1005 with three CDM groups without data, and type 2 on port 1003 alone
   * - ``top_e2e_drift_max``
     - 439
     - ``DRIFT`` 32,767 (half a sample per normal symbol) on 24 RB without a matching sampling
       offset, so that the drift rotation reaches all four quadrants, compared with the model
       only
   * - ``top_e2e_chest_edges``
     - 440
     - DMRS type 2 with PRG size 4, two RBs split by a PRG boundary so that no noise window fits
       and the noise variance is 0, INTERP on PDSCH symbols 1 to 10 with DMRS at 2 and 7, and
       DMRS at symbols 2 and 13 in the last slot. The group of the occasion at symbol 13
       serves no RE and streams no channel sets, which the interface dump of
       ``chest_mmse`` and the assertion ``a_set_group`` check
   * - ``top_e2e_dispatch``
     - 417
     - Slots 20,479, 0 and 1: a descriptor for a past slot retired LATE, a push for the next
       slot that waits, pushes for the slot in progress before its cut-off and past it
   * - ``top_e2e_first_slot_high``
     - 418
     - The first slot after reset is 20,479 (see `Open questions`_)
   * - ``top_e2e_clamp``
     - 420
     - Four layers without noise and ``NOISE_FLOOR`` 0 over three slots, with weight sets that
       clamp a pivot
   * - ``top_e2e_same_antennas``
     - 421
     - Four layers of 256QAM without noise and ``NOISE_FLOOR`` 0, antenna 1 a copy of antenna 0
       in the second slot, so that most sets of that slot are flagged (485 of 576 on seed 421)
       and the record counts them (exact against the model, and the generator checks that the
       model's count equals its flagged sets). The testbench also sorts the received LLRs into
       classes: the layers of flagged pivots in flagged sets, which the MMSE page gives an
       SINR of 0 and so LLRs of 0 (every received magnitude must be 0), the other layers of
       flagged sets (mean magnitude at most a quarter of the first slot's), the unflagged REs
       of the second slot and the REs of the four-antenna first slot, and it checks the LLR
       count of each class
   * - ``top_e2e_interp_2occ``
     - 422
     - INTERP, two layers of 64QAM, DMRS type 1 at 2 and 11, 300 Hz Doppler
   * - ``top_e2e_interp_3occ``
     - 423
     - INTERP, three layers of 64QAM, DMRS type 2 at 2, 7 and 11
   * - ``top_e2e_interp_4occ``
     - 424
     - INTERP, four layers of 16QAM, DMRS type 1 at 2, 5, 8 and 11
   * - ``top_e2e_interp_double``
     - 425
     - INTERP with double-symbol DMRS at 2-3 and 10-11, type 1 with time-domain covers, then
       type 2 with three CDM groups without data
   * - ``top_e2e_interp_switch``
     - 426
     - Four slots: HOLD with one layer, INTERP with four layers and three occasions, HOLD with
       four layers of type 2, INTERP with one layer
   * - ``top_e2e_auto_30ns``
     - 427
     - Automatic set at 30 ns rms and 35 dB, 1,024-point carrier of 51 RB, one layer, DMRS
       type 2: the first slot chooses set 7 and the second set 5 (narrow window)
   * - ``top_e2e_auto_100ns``
     - 428
     - Automatic set at 100 ns rms and 20 dB, two layers, INTERP: set 2 (wide window)
   * - ``top_e2e_auto_300ns``
     - 429
     - Automatic set at 300 ns rms and 5 dB, two layers of QPSK, INTERP: set 3
   * - ``top_e2e_auto_300ns_high``
     - 430
     - Automatic set at 300 ns rms and 35 dB, four layers of 256QAM, INTERP: set 1
   * - ``top_e2e_auto_30ns_low``
     - 435
     - Automatic set at 30 ns rms and 5 dB, otherwise as ``top_e2e_auto_30ns``: the noise keeps
       the wide window, and both slots choose set 3
   * - ``top_e2e_auto_narrow_later``
     - 436
     - Automatic set at 30 ns rms and 35 dB on 51 RB of a 1,024-point carrier, one layer, DMRS
       type 2, type 1, type 2. The type 2 slot chooses the narrow window (set 7), the type 1
       slot after it uses that set and chooses the wide window by the type 1 threshold, where
       the type 2 threshold would have kept the narrow one. The generator fails unless a later
       descriptor of the other type uses a narrow window
   * - ``top_e2e_short_noise``
     - 433
     - Short noise windows at 30 dB and 300 ns rms: 1 RB of DMRS type 1, then 2 RB of type 2,
       two layers of 64QAM, wideband PRG. After each slot, before the next slot's DMRS, the
       testbench reads ``MEAS_INFO`` to ``MEAS_NV_EXP`` (the last occasion) and ``SEL_STATUS``,
       ``SEL_DS_MEAS`` and ``SEL_DS_CORR`` (the choice made on the slot) and compares them with
       the model. The generator fails when the model's noise estimate of an occasion, averaged
       over the antennas, exceeds the true noise of the waveform by more than the bound of the
       channel-estimation page
   * - ``top_e2e_interp_sco``
     - 434
     - INTERP with DMRS type 1 at 2, 7 and 11, two layers of 64QAM at 35 dB, 100 ns rms, and a
       10 ppm sampling offset with ``DRIFT`` set to match, over two slots
   * - ``top_e2e_64qam``
     - 403
     - One layer of 64QAM at 28 dB, 51 RB, PRG of 4 RBs, Wiener set 5
   * - ``top_e2e_256qam``
     - 404
     - One layer of 256QAM at 35 dB, 51 RB, wideband PRG
   * - ``top_e2e_2l``, ``top_e2e_3l``
     - 405, 406
     - Two layers of 16QAM and three layers of 64QAM
   * - ``top_e2e_type1_double``
     - 409
     - DMRS type 1, double symbol at 3-4 and 9-10, ports with time-domain covers, data in the
       DMRS symbols
   * - ``top_e2e_positions``
     - 410
     - Four occasions at 2, 5, 8 and 11, two layers in two CDM groups, 51 RB
   * - ``top_e2e_ssb_rm``
     - 411
     - SSB RBs inside the allocation, a TRS-like rate-matching pattern on every fourth
       subcarrier of two symbols and a second pattern on every third RB
   * - ``top_e2e_sink_random``
     - 413
     - Four layers of 256QAM over three slots, the sink ready on 70% of cycles, AXI delays
   * - ``top_e2e_sink_long``
     - 414
     - The same with the sink held for 4,000 cycles after every 3,000
   * - ``top_e2e_sco``
     - 415
     - 10 ppm sampling offset over three slots with ``DRIFT`` set to match
   * - ``top_e2e_sib1``
     - 416
     - SIB1-like QPSK at 5 dB from carrier RB 4 with ``ref_rb`` -4 and three DMRS symbols
   * - ``top_e2e_full``
     - 419
     - A full 4,096-point carrier of 273 RB with four layers of 256QAM
   * - ``top_e2e_pdsch2``
     - 423
     - Two PDSCHs in every one of four slots that together fill a 1,024-point carrier with four
       layers of 256QAM (RBs 0 to 24 type 1, RBs 25 to 50 type 2 with data on the third CDM
       group), the sink ready on 70% of cycles
   * - ``top_e2e_pdsch3``
     - 424
     - The same with three PDSCHs in every slot (17 RBs each: type 1, type 2 with data on the
       third CDM group, double-symbol type 1 at 2-3 and 10-11)

The MMSE flag by the rounding bound and the complex noise rows of short windows changed the
expected values of the flagged sets and of every type 2 descriptor with a PRG of 2 RBs. With
both in the model and the design, every case of the table passed on the unoptimized
testbench build, ``top_e2e_full`` on the design before the rounding bound was pipelined and
the others also after it, where ``mmse_unit`` matched the model bit for bit as well.
``top_load`` was not run again. The limits of ``top_e2e_same_antennas`` and the register reads of
``top_e2e_short_noise`` were shown to fail on copies of their cases with a limit tightened to
0.001 and with one expected noise register one LSB off.

The held-sink cases (``make top-hold``, and in ``make test``) hold the sink low from before
enable until 1,000 vectors after the last sample of symbol 13 of slot s + 2, which is more than
twice the 1,330 clocks in which a symbol is written at FFT 512. Slot s carries descriptors of
one layer of QPSK on 1 to 4 RBs, and slots s + 1 to s + 3 carry no PDSCH. At the end of slot
s + 3 the case reads ``IRQ_STATUS.REB_OVERRUN`` and ``OVERRUN_CNT``. Whether a descriptor fits
in the 34 held beats follows the rule of the interface page, and the cases use only LLR counts
for which the whole-beat count of the interface page and the full-beat count of the
``pxo_reb`` page agree.

.. list-table:: Held-sink cases
   :header-rows: 1
   :widths: 28 8 64

   * - Test
     - Seed
     - Case
   * - ``top_hold_three``
     - 461
     - Three descriptors of 144, 144 and 60 LLRs (9, 9 and 4 beats). All complete ``OK`` with
       every LLR, record and interface dump exact, ``REB_OVERRUN`` clear and ``OVERRUN_CNT`` 0
   * - ``top_hold_boundary``
     - 462
     - Five descriptors of 9, 9, 4, 12 and 3 beats. The first four fill the 34 beats and
       complete ``OK`` with exact LLRs and records. The fifth completes ``OVERRUN`` with its
       full LLR and RE counts (the FFT saturations, clamped sets and SINR sums of its record
       are not compared), ``REB_OVERRUN`` is set and ``OVERRUN_CNT`` reads 1
   * - ``top_hold_measure``
     - 463
     - One descriptor of 1,104 LLRs (69 beats) completes ``OVERRUN`` with its full counts.
       Its leading LLRs that match the model count what the block held during the stall:
       at least the 544 of 34 whole beats, and at most 558, short of the RE that would end a
       descriptor of 35 full beats

Full-load latency
~~~~~~~~~~~~~~~~~

``top_load`` runs the target's load: 40 slots of four layers of 256QAM over the full 273 RB of
a 4,096-point carrier at the real sample rate, PDSCH symbols 2 to 13, the sink stalling 30% of
cycles on seed 61, and the queue kept full (16 descriptors pushed before enable, one more early
in every slot). Slot k uses RE map (k mod 20) mod 3 of these three:

- DMRS type 1 at symbols 2 and 11, two CDM groups without data (the example slot)
- DMRS type 2 at symbols 2 and 11 with data on the third CDM group
- double-symbol DMRS type 1 at 2-3 and 10-11 with data on the second CDM group

The last two are the worst legal HOLD maps of the design review, because data REs of the last
occasion's DMRS symbols wait for the previous occasion's weights. The waveform is one frame of
20 slots, and the case replays it twice (``replay``). The DMRS sequence depends only on the slot
number inside the frame, so every slot of the second frame is still right. Each slot is compared
by its exact LLR count and the checksum of its LLRs, and every record word for word. The model
computes every slot, and takes the results of an earlier slot only where the descriptor and
the whole REB contents of the two slots are equal (17 of the 20 slots of the second frame). The
interface dumps are not written, because the ``fft_reb`` dump alone would be 4.6 million lines.

The ``latency`` command times every slot from the cycle its last vector is taken on every port
to the cycle its last LLR is accepted, with a resolution of one clock, and fails when one slot
takes more than 22,118 clocks (60 us). ``make load-interp`` runs the same load with every
descriptor in INTERP mode and reports the figure without a limit.

.. list-table:: Full-load latency results
   :header-rows: 1
   :widths: 40 20 20 20

   * - RE map
     - Best
     - Worst
     - Limit
   * - Type 1 at 2 and 11 (example slot)
     - 19,308 clocks
     - 19,541 clocks
     - 22,118 clocks
   * - Type 2, data on the third CDM group
     - 19,301 clocks
     - 19,551 clocks (53.04 us)
     - 22,118 clocks
   * - Double symbol at 2-3 and 10-11
     - 19,264 clocks
     - 19,482 clocks
     - 22,118 clocks

These figures come from ``make test-top_load``, before and after the ingress's one-LSB DC rule
was merged, with the same result. On a shared machine with a load of about 30 on 8 cores, the case took 5 to 8
minutes to generate (1.5 minutes of processor time, 1.4 GB), and the simulation of its
7.4 million clocks took 15 minutes. The build of the testbench took 60 minutes there (30
minutes of processor time). The test adds about 20 minutes of one core to ``make test``.

Cell-search model
-----------------

The bit-true model of the cell search is ``search`` in ``dv/model/pxo_model``, written from the
``pxo_pss`` and ``pxo_sss`` pages, the acquisition section of the ``pxo_trk`` page and the
search section of the interface specification. From the antenna samples since enable and the
carrier, ingress, timing and search registers, ``search`` computes the start vector n0, runs the
ingress with the NCO load of the acquisition, the SSB shift, the decimating filter, the
correlator, the five frequency hypotheses and the peak detector with its window-energy
threshold and its half factor after the first detection, and then follows the search sequence:
acquisition, prediction and confirmation of every later burst, skipped bursts and the
``NOT_FOUND`` deadlines. It walks the framer's grid from ``GRID_OFFSET`` with every grid restart
of the search and the slot numbers that ``pxo_ctl`` gives from ``ABS_SLOT``, so each confirmed
burst's four SSB symbols are windowed, turned by the carrier phase of their own slot parity and
transformed as the framer and the FFT do. It then runs the SSS pass, the PBCH DMRS pass, the
coarse phase, the accumulation, the end checks and the two CORDIC angles, and places the final
restart and the slot alignment.

The search runs in rounds. Each round runs the detector from its start vector n_k over an
acquisition window of one period, accepts the detection with the largest M / W at the tick of
n_k + T + 383D, and predicts burst 0 at the first image of that detection not yet received.
After the accept the detector allows only the accepted N_ID(2) at half the factor. Bursts 0 to
B - 1 are confirmed or missed, and bursts 1 to B - 1 are processed. A round that fails its end
checks (no burst processed, the SSS share, or the PBCH share) enters the reference of its last
burst and its N_ID(2) into the exclusion list with one strike, or gives the lowest-index
matching entry its second strike, and the next round starts while fewer than
``MAX_RESTARTS`` returns have been made. A new entry takes the lowest free entry, else the
oldest-written entry of one strike, else the oldest-written entry. A round whose acquisition
window closes without a detection starts the next round in the same way with the list
unchanged, and the last allowed round ends the search ``NOT_FOUND`` on either failure. The detector drops every metric that an entry in force covers, an entry of one strike
in the round after its rejection and an entry of two strikes in every later round. The next
round's start vector follows from the decision vector as the first start vector does from the
``START`` write, and the NCO returns to the search-start word from that vector on. The decision
after a processed last burst can fall anywhere in the burst's budget of one slot, and the start
vector of the next round, with the NCO phase that the bit-true metrics depend on, then depends
on that cycle. The model marks such a restart as ambiguous (``SearchResult.ambiguous``), and
the case generator refuses a case with one, so the top-level cases return only after a missed
or dropped last burst.

``SearchResult.registers`` gives every register of the search window once the search has ended,
``status_history`` the values of ``SRCH_STATUS`` as the search runs, ``irq_window`` the vectors
between which ``SEARCH_DONE`` must be set, ``nco_loads`` and ``grid_loads`` the loads of
``pxo_trk``, and ``slots`` every slot start with its number, provisional before the alignment
and aligned after it. A disable or soft reset (``abort_at``) and a rate error
(``rate_error_at``) are given as the vector at which they reach the search. The module's
docstring is the interface for top-level tests and lists the choices made where the pages are
silent. A search that runs out of samples ends ``INCOMPLETE``, which the tests count as a
failure.

The double-precision twin is the same function with ``exact=False``: the exact SSB shift and
NCO phase, the unquantized filter and PSS waveforms, exact eighth turns, no rounding or
saturation, the DFT by ``numpy.fft`` and the angles of Z and V by ``numpy.angle``.

For the statistics runs the model avoids repeated work without changing a result. Without DC
removal each ingress output depends only on its input and its NCO phase, so the model keeps
the ingress output of the previous run on the same samples and recomputes it only from the
block in which the NCO words first differ. The run after the accept takes the metrics of the
acquisition run unchanged and correlates the later samples for the accepted sequence alone,
because the detector can use no other. The peak detector jumps from one crossing of the
threshold to the next. ``make model-search-same`` shows that the input samples and every
output field are the same as before on 70 searches of the statistics inputs.

The test waveforms come from ``dv/model/tests/search_wave.py``. It places the SSB of
TS 38.211 section 7.4.3.1 (PSS, SSS and PBCH DMRS from py3gpp, random QPSK for the PBCH) in its
case C slot and symbol, modulates the slot with ``wavegen.ofdm_modulate``, applies the fading
gains of ``wavegen.fading_gains`` (held over each burst slot) or unit gains on every antenna for
AWGN, the carrier offset and the noise at the per-antenna SNR per RE, and quantizes at 15 dB
back-off. Only the SSB is transmitted.

.. list-table:: Search model tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``model_search``
     - PSS of the three N_ID(2), SSS of all 1,008 PCIs, and PBCH DMRS values and positions of
       seven PCIs over the eight SSB indices against py3gpp. Filter symmetry, gain and range,
       the largest PSS component (111) and mean power (close to 4,572) of the page, and the
       CORDIC within 8 x 2^-16 turn of the exact angle. The back-off rotation of the PBCH
       DMRS must equal floor(32,767 cos + 0.5) and floor(32,767 sin + 0.5) of 4jB/N turn for
       every FFT size and every ``BACKOFF`` from 0 to three past the cyclic prefix, and the
       twin's must equal exp(j 2 pi 4jB/N). Three searches of a known cell
       (FFT 512, 40 RBs, ``SSB_CENTER`` 200, 5 ms, four bursts, flat Rayleigh channel, SNR
       10, 0 and -3 dB, CFO +23.4, -34 and +4 kHz) in which model and twin must report
       ``FOUND``, the right PCI and SSB index, the CFO within 300 Hz and the PSS position and
       ``SRCH_T_OFF`` within 2D vectors, with a nonzero ``SRCH_SSS_METRIC`` in the model. Noise alone must close five empty acquisition windows,
       each round starting at the first multiple of N after the closing tick of the one
       before with the list empty, and end ``NOT_FOUND`` at n_4 + T + 383D with ``RESTARTS``
       4, ``SRCH_START`` n_4 and ``SRCH_ACQ_AT`` 0, and with ``MAX_RESTARTS`` 0 at
       n0 + T + 383D.
       Residuals of 7.3 and 7.2 kHz after the hypothesis must give the CFO within 300 Hz, and
       ``LMAX4`` must report the SSB index and half-frame of a DMRS hypothesis i + 4. A search
       with ``GRID_OFFSET``, ``ABS_SLOT`` near the wrap, ``SRCH_FRAME``, ``F0_PHASE`` and
       ``BACKOFF`` set must place the first aligned slot within 2D of the waveform's own slot
       boundary with number R + 1, count on from ``ABS_SLOT`` before it, and give
       ``SRCH_STATUS``, its history and the ``SEARCH_DONE`` window. Aborts before the
       acquisition, between the acquisition and the first confirmation and during the wait for
       the alignment, a rate error, a missing burst that must be skipped and bursts without an
       SSS that must fail the SSS check each give their state, status, loads and result
       registers, and an abort next to an event must be refused as undecided. With
       ``MAX_RESTARTS`` 1, bursts without an SSS must fail the end checks of round 0, enter one
       exclusion entry of one strike, start round 1 at a multiple of N with the search-start
       NCO word and ``SRCH_START`` on it, drop every metric of the cell in round 1 and end
       ``NOT_FOUND`` at the close of round 1's acquisition window with ``RESTARTS`` 1 and the
       rejected acceptance in ``SRCH_ACQ_AT``. A lone SSB of one cell, 6 dB stronger than a
       second cell 4,500 vectors later in every period, must be accepted, its bursts missed,
       and the second cell found in round 1 with ``RESTARTS`` 1 and ``SRCH_SSS_METRIC`` equal to
       bits 39:8 of S(n). A cell whose only burst in the first acquisition window is left out
       must be found in round 1 with the list empty, ``RESTARTS`` 1, ``SRCH_START`` n_1 and a
       nonzero ``SRCH_SSS_METRIC``. Eleven rejections written directly must strike and
       replace the entries of the list in the order of the ``pxo_sss`` page
   * - ``model_search_half``
     - Two cells half a subcarrier above the grid (``SSB_CENTER.HALF``, +11.2 and -29.9 kHz)
       and one on it, each with ``NCO_FREQ`` at 2 kHz, 6 dB AWGN and three bursts: model and
       twin must find the PCI and SSB index with the CFO within 300 Hz of the true offset
       less ``NCO_FREQ``, issue the search-start, acquisition and alignment loads of the
       ``pxo_trk`` page, and end with an alignment word within one LSB of ``NCO_FREQ`` plus
       the reported CFO. The waveform puts the SSB half a subcarrier up with the phase of each
       symbol referenced to the start of its useful part, as TS 38.211 section 5.3.1 gives, so
       the angle corrections of the ``pxo_sss`` page are checked against it. Noise with
       ``HALF`` must end ``NOT_FOUND`` with the load that takes the shift out at the first
       multiple of N after the deadline and ``SEARCH_DONE`` at the next symbol 0, and a
       ``START`` that meets an open NCO load at vector 1,500 must start with n0 1,536 and
       still find its cell
   * - ``model_search_backoff``
     - Eight searches on AWGN at -3 dB (FFT 512, 40 RBs, four bursts of 5 ms, random PCI, SSB
       index and CFO) with ``BACKOFF`` at half the cyclic prefix (18). Model and twin must find
       the PCI and SSB index, and the PBCH metric of the winning hypothesis must lie within
       0.5 dB of the model's on the same waveform with ``BACKOFF`` 1
   * - ``model_search_rate``
     - Random searches on AWGN, on the 300 ns rms, 100 Hz Doppler channel, and on a cell that
       also carries one layer of PDSCH and TDD uplink (see below). Run by ``make model-search``,
       outside ``make test``
   * - ``model_search_false``
     - Searches on inputs without a cell, 1,000 of each kind (see below). Run by
       ``make model-search-false``, outside ``make test``
   * - ``model_search_same``
     - The first ten searches of each input of ``model_search_rate`` and ``model_search_false``
       (70 searches, model and twin on the first three): the input samples and every field of
       each ``SearchResult`` and its registers must have the digests recorded on the model
       before its speed-up (``dv/model/tests/search_same.json``). Run by
       ``make model-search-same``, outside ``make test``

Search target
~~~~~~~~~~~~~

The requirement is the correct PCI and SSB index in at least 99% of 200 searches per channel,
with an initial CFO up to +/-35 kHz, random timing, PCI and SSB index, four bursts per search
and -3 dB per-antenna SNR. Every search of ``make model-search`` draws the PCI, the SSB index,
the CFO, the half-frame timing and the start count from its seed, at FFT 512 with a 5 ms SSB
period. A search counts as correct when it ends ``FOUND`` with the right PCI and SSB index.

.. list-table:: Search target, ``make model-search``, 200 searches per input
   :header-rows: 1
   :widths: 34 22 22 22

   * - Input
     - Bit-true model
     - Twin
     - Target
   * - AWGN
     - 200 of 200 (100.0%)
     - 200 of 200 (100.0%)
     - 99%
   * - 300 ns rms, 100 Hz Doppler
     - 200 of 200 (100.0%)
     - 200 of 200 (100.0%)
     - 99%
   * - Cell with one layer of traffic and TDD uplink
     - 200 of 200 (100.0%)
     - 200 of 200 (100.0%)
     - 99%

The third input of ``make model-search`` is a cell that also carries one layer of 64QAM PDSCH
on every other RE of the carrier at the SSB's power per RE and, in the uplink symbols of DDDSU
(special slot of 10 downlink, 2 guard and 2 uplink symbols), a terminal's own uplink 20 dB
above the mean downlink power, the same on all four antennas (``search_wave.add_traffic`` with
the ``Tdd`` of ``wavegen``). Its SSB index is drawn from 0 to 6, because index 7 would reach
the guard symbols of the special slot. Every search has samples for all
(R + 1)(B + 3) + 2 periods that its rounds can take.

The table was measured by ``make model-search`` on the search in rounds of the ``pxo_sss``
page (the strongest detection of one period, a return after an empty acquisition window or
failed end checks, the exclusion list), with ``SRCH_THR`` at its reset value of 0x0900 and
``MAX_RESTARTS`` at 4, in 2,549 s on three processes at the lowest priority. Its searches run
with ``BACKOFF`` 0, which acts as B = 1, so the PBCH DMRS rotation is 1/128 turn per RE.
On the fading channel 23 searches closed the acquisition window of round 0 without a
detection, because every burst of that period had faded below the factor, and found the cell
in a later round (19 in round 1, 3 in round 2 and 1 in round 3). On the cell with traffic one
search accepted a timing whose bursts were missed in two rounds and found the cell in round 2.
Every other search was found in round 0. No search ended with a wrong PCI or SSB index, and
model and twin gave the same outcome in every search. Before the search ran in rounds, when an
empty acquisition window of two periods ended the search, the same seeds gave 200 of 200 on
AWGN and on the fading channel at 0x0900, and 191 of 200 on the fading channel at the former
reset value of 0x0B00.

``model_search_rate`` also prints the CFO error of the correct searches, for which the
requirements give no search target: 113 Hz rms and 379 Hz at most on AWGN, 122 Hz rms and
361 Hz at most on the fading channel and 127 Hz rms and 384 Hz at most on the cell with
traffic, with the twin within 3 Hz rms of these.

False alarms of the search
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``pxo_pss`` page sets the false-alarm figure for the whole search: at most one search in
1,000 ends ``FOUND`` on inputs without a cell, for each of four inputs. ``make
model-search-false`` (``dv/model/tests/search_false.py``) runs 1,000 bit-true searches of each
at the reset ``SRCH_THR`` and ``MAX_RESTARTS`` (FFT 512, 40 RBs, four bursts of 5 ms), with
the inputs of ``search_threshold.py``: noise alone, one layer of 64QAM downlink at 10 dB on a
flat channel with 100 Hz Doppler and on the 300 ns channel, and four-layer downlink at 10 dB in
DDDSU with a terminal's own uplink 20 dB above it. The kinds are interleaved, so a run stopped
early has covered each. The target fails when more than one search of a kind ends ``FOUND``,
when a search runs out of samples, or when fewer than 1,000 searches of each kind have run. It
prints each search's rounds (a letter per burst: first, processed, missed or dropped), its
restarts and its exclusion entries. The run takes many hours, and :doc:`known_issues` gives how
far it got.

Threshold factor
~~~~~~~~~~~~~~~~

``make model-search-threshold`` (``dv/model/tests/search_threshold.py``, outside ``make
test``) measures the two figures that the reset value of ``SRCH_THR`` must meet, on the
bit-true model at the factors 0x0900, 0x0A00, 0x0B00 (the former reset value) and 0x0C00. The first
part repeats the 200 searches per channel of ``make model-search`` (same seeds, same draws) at
each factor.

.. list-table:: Search target by factor, ``make model-search-threshold``, 200 searches per
   channel, bit-true model
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Channel
     - 0x0900
     - 0x0A00
     - 0x0B00
     - 0x0C00
   * - AWGN
     - 200 (100.0%)
     - 200 (100.0%)
     - 200 (100.0%)
     - 200 (100.0%)
   * - 300 ns rms, 100 Hz Doppler
     - 200 (100.0%)
     - 199 (99.5%)
     - 191 (95.5%)
     - 176 (88.0%)

No search at any factor acquired on anything but its cell's PSS, and none ended ``FOUND`` with
a wrong PCI or SSB index. Every miss ended ``NOT_FOUND`` without an acquisition inside the two
periods. At 0x0900 a few searches acquired on the second burst instead of the first. These
waveforms carry the SSB alone, so they show no false acquisition from other downlink signals.

The second part feeds inputs without an SSB, each as long as a four-burst search (387,584
vectors at FFT 512, 40 RBs, ``SSB_CENTER`` 200), 24 of each kind:

.. list-table:: Inputs without an SSB
   :header-rows: 1
   :widths: 22 78

   * - Input
     - Content
   * - ``noise``
     - White Gaussian noise on four antennas
   * - ``traffic``
     - Four layers of 64QAM on every RE of the carrier, 300 ns rms, 100 Hz Doppler, 10 dB SNR
   * - ``traffic_low``
     - The same at -3 dB SNR
   * - ``one_layer``
     - One layer of 64QAM on every RE, 300 ns rms, 100 Hz Doppler, 10 dB SNR
   * - ``one_layer_flat``
     - One layer on a flat Rayleigh channel, 100 Hz Doppler, 10 dB SNR
   * - ``tdd_gaps``
     - ``traffic`` at 20 dB SNR with a DDDSU pattern (special slot 10 downlink, 2 guard,
       2 uplink symbols), noise alone in the guard and uplink symbols
   * - ``tdd_uplink_noise``
     - ``traffic`` with the DDDSU pattern and white noise 20 dB above the downlink in the
       uplink symbols
   * - ``tdd_uplink``
     - ``traffic`` with the DDDSU pattern and the terminal's own uplink (QPSK on the whole
       carrier, one random phase per antenna and slot) 20 dB above the downlink

For every input the bit-true detector is run with the rule of the first detection (all three
sequences, factor F) held for the whole input, from the arming at decimated sample 256 on.
The table gives the rate of detections per second of input (0.603 s of each kind), how many of
the 24 inputs had a detection within the two periods (10 ms) in which a search waits for its
acquisition, and how many whole searches (four bursts, 5 ms) ended ``FOUND``, which is always a
wrong cell here. A search with a false acquisition also ends later than one without, after its
bursts instead of at n0 + 2T. The mean of 2^12 M / W was 284.2 to 285.1 for every kind, as the
``pxo_pss`` page expects. A zero count bounds the rate below 4.97 per second (95%).

.. list-table:: First detections without an SSB, ``make model-search-threshold``, bit-true
   model: rate per second, inputs with a detection within 2T of 24, searches ending FOUND
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Input
     - 0x0900
     - 0x0A00
     - 0x0B00
     - 0x0C00
   * - ``noise``
     - 0, 0 of 24, 0
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - ``traffic``
     - 1.66 (one), 0, 0
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - ``traffic_low``
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - ``one_layer``
     - 48.1, 9, 0
     - 4.97, 2, 0
     - 0, 0, 0
     - 0, 0, 0
   * - ``one_layer_flat``
     - 5,630, 24, 1
     - 2,400, 24, 1
     - 867, 24, 1
     - 288, 22, 1
   * - ``tdd_gaps``
     - 1.66 (one), 0, 0
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - ``tdd_uplink_noise``
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - ``tdd_uplink``
     - 2,030, 24, 3
     - 971, 24, 2
     - 408, 24, 8
     - 148, 18, 3

On noise the rates at the lower factors follow the chi-square law of eight degrees of freedom
at the measured mean (at 0x0600, 49.7 per second measured against 46.1 by the law, at 0x0700
one detection against 1.96), which puts 0x0900 at about 3 x 10^-3 per second and the reset
value at about 4 x 10^-6. Traffic has a heavier tail than the law: four layers give 48 per
second at 0x0700 against 2 by the law, and one layer on the 300 ns channel 1,380. A flat
channel or the terminal's own uplink puts the same waveform on all four antennas up to one
gain each, so the sum over the antennas adds no diversity, the metric follows a law of two
degrees of freedom, and no factor from 0x0900 to 0x0C00 stops the detections or the wrong
cells. The whole-search runs count in the make target's verdict, which fails because searches
on ``one_layer_flat`` and ``tdd_uplink`` ended ``FOUND``.

The ``pxo_pss`` page asks of the reset value both the search target (aiming at 0.4% misses)
and at most one false first detection in 1,000 searches on noise and on traffic without an SSB.
Only 0x0900 meets the first (200 of 200 on the fading channel, against 199 at 0x0A00 and 191
at the old reset value 0x0B00). No candidate meets the second on one-layer traffic on a flat
channel or with the uplink of the terminal, and 0x0900 and 0x0A00 miss it on one layer at
300 ns as well (9 and 2 of 24 acquisition windows). With 24 inputs of each kind, a count of
zero shows a rate below about 1 in 8 windows, not 1 in 1,000, so the second figure is not shown
for any input at any factor. 0x0900 is recommended as the reset value, because it is the only
candidate that meets the requirement, and a higher factor would not remove the false
detections of one-layer and uplink inputs (see :doc:`known_issues`).

The figures of this section were measured on the search that acquired on its first detection.
The ``pxo_pss`` page now sets the false-alarm figure on the whole search, and
``make model-search-false`` measures it. ``make model-search-threshold`` has not been run on the
search in rounds. Its inputs are now long enough for every round, and its whole searches
count only ``FOUND`` against it.

Tracking model
--------------

The bit-true model of the tracking loops is ``trk`` in ``dv/model/pxo_model``, written from
:doc:`units/pxo_trk` without the RTL. ``TrkModel`` follows the span reports: it measures the CP
correlation of every span on the ingress vectors, normalizes it, compares it with
``TRK_CP_THR``, takes its angle with the CORDIC of the page and updates the FLL at the next
report, with an NCO load for the first vector of the span after that. It takes the DMRS
measurements of each demodulated slot from the channel-estimation model (the lag correlation
and the noise of occasion 0, the occasion correlation of occasion 1 with occasion 0, and the
slot's Wiener set from the automatic choice), forms e_T and f, holds them per slot parity and
applies them at the report of symbol 13 of the next slot. The DLL, its slip decisions, the
drift and the statistics follow the page step by step. ``TrkTwin`` keeps the update points,
gains, masks and slip rules and replaces the fixed-point state, the CORDIC, the normalization
and the shifts by double precision, with the NCO frequency in turns per vector.

``track`` closes the loop. ``IngressRun`` of the ingress model runs the numerics of
``ingress`` over consecutive vector ranges and applies each NCO load exactly from its vector,
``FramRun`` walks the grid one span at a time with the slip that the loop requests for it,
and a ``Lane`` transforms each window with the FFT model (or ``numpy.fft`` in the twin),
keeps the REB contents of the slot and hands spans and finished slots to its loop model.
``run_lanes`` feeds the bit-true lane and the twin lane from the same antenna samples, so each
follows its own slips. With no loads and no slips a lane gives the REB of ``run_front`` bit
for bit, which ``model_track`` checks. The estimates of a slot are assumed to reach ``pxo_trk``
in time, which the page guarantees when the last LLR of a slot leaves within 60 us.

Writes of the tracking window while the loops run are given to ``TrkModel`` as (vector,
offset, value) triples and take effect at the first span report after their vector. Setting
``FLL_EN`` zeroes R and the fraction bits of F, setting ``DLL_EN`` zeroes tau, R_T and the
waiting decision, clearing either enable holds its loop and leaves a held slip request and the
loads already issued in force, and a gain or mask applies from the next update that reads it.
The model refuses a write closer than 64 vectors to a span start, because the page ties every
decision to a span report and the write's position against the report then depends on
latency. What ``pxo_ctl`` samples at a slot start (the statistics, zero while both enables are
clear, and the drift, zero while ``DLL_EN`` is clear) is taken at the report of symbol 0 with
the writes made before it. ``TRK_STATUS``, ``TRK_NCO``, ``TRK_TAU`` and ``TRK_RATE`` are read
from the state after the report of the span that holds the read. A soft or hard reset ends an
enable segment, and the next enable starts a fresh lane and loop model from the line that the
case names, with the tracking window kept (soft reset) or written again (hard reset). The
ingress phase and DC estimate, the loop state, the DMRS entries and the automatic set choice
all start from zero there. Searches and the grid restarts of a search are still not modelled
in the loop.

Long runs take their samples from ``wavegen.WaveStream``, which makes the waveform of
``generate`` slot by slot: per-symbol fading, the walking carrier (an offset with a linear
rate and a sinusoidal wander, whose phase is integrated exactly), the sampling offset by the
same windowed-sinc resampler, noise at the per-antenna SNR, and the TDD pattern of
``wavegen.Tdd``. A TDD pattern clears the guard and uplink symbols of the downlink grid and
adds, in the uplink symbols, either white noise or the terminal's own OFDM transmission at a
given power over the downlink, a given delay after the receive grid and its own frequency
offset. The noise power and the scale are fixed from the first slots. ``model_wavegen`` checks
the walking offset against the CP phase of every symbol, that the stream does not depend on
how it is cut, the uplink and guard power, the downlink SNR and the 10 ppm sampling offset.

.. list-table:: Tracking model tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``model_track``
     - The CORDIC against the exact angle within the bounds of the page and the Q[D] table. A
       lane without loads or slips against ``run_front`` and ``run_front_double`` over three
       slots. A closed FLL at FFT 512 (flat channel, 20 dB, 1.5 kHz start error) that must end
       within 60 Hz with bit-true and twin within 20 Hz, every load naming the first vector of
       the span after the next report and taking effect exactly there. A DLL fed with a fixed
       late timing estimate, whose decisions must become retards exactly two spans later, whose
       estimates act at symbol 13 of the next slot, and whose statistics, rate and drift follow
       the formulas of the page. The enables, gains and loop-state registers of the tracking
       window, and the refusal of a write within 64 vectors of a span start
   * - ``model_track_dmrs``
     - The DMRS estimates of both DMRS types on a noiseless one-tap channel 5 samples after the
       cyclic prefix with the NCO 200 Hz below the carrier, once with ``BACKOFF`` 16 and the
       automatic set and once with ``BACKOFF`` 30 and set 4 held by ``CHEST``: f within 10 Hz,
       bit-true and twin within 5 Hz and 0.1 sample, and e_T within 0.25 sample of the delay.
       e_T came out between 4.999 and 5.005 samples
   * - ``model_track_cfo``
     - The tracking target below. Run by ``make model-track``, outside ``make test``

Tracking target
~~~~~~~~~~~~~~~

The requirement is a tracked residual CFO of 150 Hz rms or less at 10 dB SNR.
``make model-track`` runs the bit-true lane and the twin lane side by side on the same stream
and fails when the bit-true figure exceeds 150 Hz. The residual of a span is the carrier offset
of the channel at the centre of its window minus the frequency of the NCO word in force for
the span. The figure is the rms over every downlink span (by the downlink mask) after the first
60 slots, which leaves the pull-in out.

.. list-table:: Conditions of ``make model-track``
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Carrier
     - FFT 4,096, 273 RB, one descriptor per downlink slot with four layers of 16QAM, DMRS
       type 1 at symbols 2 and 11, automatic Wiener set
   * - Channel
     - 300 ns rms exponential profile, 100 Hz Doppler, 10 dB per-antenna SNR, 10 ppm sampling
       offset
   * - Carrier offset
     - 2.5 kHz at the start, rising 1 kHz/s, plus a wander of 200 Hz amplitude and 0.5 s period
   * - TDD
     - DDDSU, special slot with 10 downlink, 2 guard and 2 uplink symbols. The uplink symbols
       carry the terminal's own transmission 20 dB above the downlink, 64 vectors late and
       1.2 kHz off, and the downlink mask registers mark the downlink symbols
   * - Firmware
     - ``NCO_FREQ`` 1 kHz above the starting offset, ``TIMING.BACKOFF`` 16,
       ``pxo_track(enable=1, fll_bw_hz=100, dll_bw_hz=20)`` by the conversions of
       ``include/pxo_regs.h`` (KP_F 624, KI_F 12,149, KP_T 1,748, KI_T 6,817),
       ``TRK_CP_THR`` and ``TRK_DLL_TARGET`` at their reset values
   * - Length
     - 260 slots (130 ms), the first 60 left out

.. list-table:: Tracked residual CFO, 200 slots after the pull-in
   :header-rows: 1
   :widths: 34 22 22 22

   * - Loops
     - Bit-true model
     - Twin
     - Target
   * - FLL 100 Hz and DLL 20 Hz, ``make model-track``
     - 11.7 Hz rms
     - 11.7 Hz rms
     - 150 Hz rms
   * - FLL 100 Hz, DLL off, ``make model-track-fll``
     - 14.9 Hz rms
     - 14.9 Hz rms
     - 150 Hz rms

With both loops the residual stays within 11.7 Hz rms and 53.6 Hz at worst over 2,080
downlink spans (the twin gives 11.7 Hz and 53.8 Hz). The DLL made 27 retards and 137
advances in 260 slots, against the 10 ppm offset that moves the symbols by about 160 samples.
The DLL had not settled by the end of the run. Its DMRS timing error, printed with the
progress, fell from +37.8 samples at slot 10 through zero near slot 40, overshot to -31.8
samples at slot 130 and was back at -7.2 samples at slot 260. It averaged -12.7 samples with
21.8 samples rms over all 156 applied slots, in the bit-true model and the twin alike. The
loop updates on the three downlink slots of five only, which narrows it in proportion. The
``residual_cfo`` of the records scattered by 147.4 Hz rms. With the DLL off the FLL alone holds
the walking carrier within 14.9 Hz rms and 56.7 Hz at worst (measured before the timing error
changed, which that run does not use). That run lets the 10 ppm offset move the symbols by
about 160 samples in 130 ms, which the CP correlation tolerates but the back end does not, so
it is no measure of the data path. The DMRS frequency estimate of the records (residual_cfo)
scattered by 147.6 Hz rms around a residual of 14.9 Hz rms in that run, mostly from the
Doppler between the two occasions.

The bit-true model and the twin gave the same figures to 0.3 Hz, so the fixed-point arithmetic
of the loops costs nothing measurable here.

Tracked case
~~~~~~~~~~~~

``dv/model/track_cases.py`` makes case directories in the format above from a closed loop:
the waveform of ``generate``, the ``track`` command before the pushes, the bit-true lane with
every slot kept, the back-end model on its REB contents and slip grid, and for every slot the
drift and the record figures (``residual_cfo``, ``timing_error``) in force at its dispatch, that
is those set at the report of symbol 13 of the slot before. ``e2e_track`` has six slots of two
layers of 64QAM at FFT 512 with 300 ns, 100 Hz Doppler, 25 dB, 10 ppm and a carrier of 1.5 kHz
walking at 2 kHz/s, ``NCO_FREQ`` 400 Hz off, the FLL at 200 Hz and the DLL at 20 Hz. On seed 431
the timing error of the records is 4.8 to 5.4 samples and the loop retards the window once, at
symbol 1 of slot 43.
``e2e_track_tdd`` has eight slots of the pattern DDSU from slot 40 (special slot with 10
downlink and 2 uplink symbols), one layer of 16QAM in the downlink slots only, the terminal's
own uplink 15 dB above the downlink, 8 vectors late and 900 Hz off, the downlink mask written
to match, 20 dB, 10 ppm and a carrier of -2.5 kHz walking at -3 kHz/s, so the FLL holds on
the guard and uplink symbols and the estimates skip the slots without a descriptor. On seed 432
the loop retards the window once, at symbol 1 of slot 47.

``make case-track`` writes both cases and ``make top-track`` replays them on ``pxo_top``,
comparing every LLR, record and interface dump. The timing error that adds back the
derotation's lag phase moved the DLL's slips, drift and ``timing_error`` figures, so every
expected LLR, record and interface dump of both cases changed with it. On the RTL of the
tracking loops that follows the same rule both passed (unoptimized testbench build): every
slot and record and every ``fft_reb``, ``chest_mmse`` and ``wset`` line matched, so the RTL
follows the model's NCO loads, slips, holds, drift and record figures. Both cases are in
``make test``.

Tracking corner cases
~~~~~~~~~~~~~~~~~~~~~

Six more cases of ``dv/model/track_cases.py`` run the loops through register writes, a slip
in a DMRS symbol and resets. Each has 24 RB at FFT 512, two layers of 64QAM in every pushed
slot, the walking carrier and 10 ppm of ``e2e_track`` at 25 dB, ``NCO_FREQ`` 400 Hz off, and
the FLL at 200 Hz and the DLL at 20 Hz. Every write and read of the tracking window sits in
the middle of a span, so it takes effect at the next span report, and the reads of
``TRK_STATUS``, ``TRK_NCO``, ``TRK_TAU`` and ``TRK_RATE`` are compared with the model's loop
state. Every LLR and record is compared exactly.

.. list-table:: Tracking corner cases, in ``make test``
   :header-rows: 1
   :widths: 26 74

   * - Test (seed)
     - Scenario and what it shows
   * - ``top_e2e_track_enable`` (441)
     - Gains written with both loops off, both switched on at symbol 6 of slot 39. The records
       of slots 38 and 39 carry zero figures, and slot 40 carries the estimates of slot 38,
       which were applied at symbol 13 of slot 39 although the DLL was then only just on.
       Reads before and after the enable
   * - ``top_e2e_track_disable`` (442)
     - Both loops on, the FLL switched off at symbol 4 of slot 40 and the DLL at symbol 9 of
       slot 41. The NCO word, tau and R_T hold from then on, the drift and the record figures
       read zero. Reads after each write and at the end
   * - ``top_e2e_track_bw`` (443)
     - The FLL narrowed to 50 Hz at symbol 5 of slot 40 and the DLL widened to 60 Hz at symbol
       3 of slot 41. The DLL slips at symbol 1 of slot 42
   * - ``top_e2e_track_dmrs_slip`` (444)
     - ``TRK_DLL_GAIN.KP`` raised to 28,000 at symbol 7 of slot 40 and set back at symbol 7 of
       slot 41. The estimate applied at symbol 13 of slot 40 moves tau by about two samples,
       so the DLL decides at symbols 13 and 0 and slips symbols 1 and 2 of slot 41, the second
       being its first DMRS symbol. The case generator fails unless a slip falls in a DMRS
       symbol of a pushed slot
   * - ``top_e2e_track_soft_reset`` (445)
     - Descriptors for slots 38 to 40, a PDSCH on the air in every slot, a soft reset at
       symbol 6 of slot 43 with no slot in flight, then ``ABS_SLOT`` 45, descriptors for slots
       45 to 48 and an enable from the first vector of slot 45 with the tracking window kept.
       The loops start again from ``NCO_FREQ`` and zero timing, and the loop registers read
       zero before the first update
   * - ``top_e2e_track_hard_reset`` (446)
     - The same with a hardware reset, after which the firmware writes the carrier, timing,
       ring and tracking window again. The sequence numbers and the ring index start again
       from zero

The soft-reset and hard-reset cases carry no interface dumps, because the symbols that reach
the FFT before the reset depend on cycle timing.

All six passed on the unoptimized testbench build, every LLR, record, register read and
interface dump matching the model. They took 125 to 218 s each (six slots) and 423 to 428 s
(eleven slots) on the loaded machine, and 71 to 93 s each on the optimized build with all six
running at once, which is what they add to ``make test``. A copy of ``top_e2e_track_disable`` with one expected
``TRK_NCO`` value changed by one failed at that read, so the register reads can fail.

Effective back-off and occasion correlation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases hold the derotation of ``pxo_chest`` and the lag phase of ``pxo_trk`` to the
effective back-off B of the interface page, and the occasion correlation X to the J REs of the
group of combo 0. All run at FFT 512 in ``make test`` and compare every LLR, record and
interface dump with the model.

.. list-table:: Back-off and occasion correlation cases, in ``make test``
   :header-rows: 1
   :widths: 30 70

   * - Test (seed)
     - Scenario and what it shows
   * - ``top_e2e_backoff_36``, ``top_e2e_backoff_80`` (461)
     - One waveform, replayed from a hardware reset with ``TIMING.BACKOFF`` 36 (9N/128) and
       80. ``CARRIER.N_RB`` 42, two layers of 16QAM on RBs 0 to 41, symbols 2 to 13, DMRS type
       1 at symbols 2 and 11, a flat noiseless channel and ``LLR_SCALE`` 0x0030. B is 36 in
       both, so the expected files of the two cases are the same (40,320 LLRs, 36.1 dB per
       layer)
   * - ``top_e2e_track_backoff_min`` (462)
     - ``BACKOFF`` 0, so B is 1. One layer of QPSK on 24 RB, DMRS type 1 at symbols 2 and 11,
       100 ns rms at 30 dB, both loops on with zero gains and Wiener set 1 forced. The record
       of slot 40 carries the timing error of slot 38 (319, in 2^-8 sample)
   * - ``top_e2e_track_xcorr_type1`` (463)
     - One layer of QPSK on port 1002 (CDM group 1, two groups without data) on a carrier of 42
       RB, 18 RBs from RB 3 and 27 RBs from RB 10 in turn, so that J is no multiple of 16 and
       the group's region of the LS store does not start on one. A carrier offset of -146 Hz
       that the NCO leaves in, 100 ns rms at 30 dB, both loops on with zero gains. The records
       of slots 40 and 41 carry the residual CFO of slots 38 and 39 (-146 Hz)
   * - ``top_e2e_track_xcorr_type2`` (464)
     - The same with DMRS type 2: port 1002 over 18 RBs from RB 3, then four layers on ports
       1002 to 1005 over 22 RBs from RB 7 with three CDM groups without data

Half a subcarrier
~~~~~~~~~~~~~~~~~

``top_track_half`` (seed 451, ``make top-track`` only) searches a cell exactly 15 kHz above
``NCO_FREQ`` and then tracks it. ``dv/model/track_half.py`` builds the waveform: SSB bursts of
PCI 503, SSB index 0, every 5 ms, and one layer of QPSK on 24 RB in eight slots after the
search's slot alignment (the SSB slot among them has no PDSCH), all 15 kHz off, on a flat
channel at 30 dB. DC removal is off, as in the search cases. The search runs at the real
rate (one vector per 24 clocks), and its
registers are compared with the bit-true search model, which takes hypothesis h = +1 and ends
``FOUND`` at vector 157,088. ``SRCH_FRAME`` is chosen so that the aligned slots carry the
waveform's numbers. After ``SEARCH_DONE`` the test sets both loops (100 Hz and 20 Hz), pushes
the eight descriptors and sends the rest at one vector per three clocks. The tracked slots
are not compared with the model, which cannot chain a search into its loop. The test checks
instead:

- the state, PCI and SSB index, ``SRCH_CFO``, ``SRCH_CFO_PARTS`` (h = +1), ``SRCH_T_OFF`` and
  ``SRCH_PSS_AT`` against the search model, and ``SRCH_CFO`` within 150 Hz of 15 kHz,
- every LLR's hard decision (positive for bit 0, zero counted as wrong) against the bit the
  waveform generator sent, with no difference allowed at 30 dB,
- the LLR count, status, tag, slot and sequence number of every record, and its residual CFO
  within 150 Hz,
- ``TRK_NCO`` at the end within 150 Hz of 15 kHz.

The specification gives no accuracy for the search's CFO or for a single NCO word, so the
150 Hz rms of the requirement's tracked residual CFO is used as the bound of each.

The test passed on the current sources on an optimized testbench build in 536 s (11 ms
simulated, four tests at a time). The search ended ``FOUND`` with hypothesis +1, its registers
as the model gives, none of the 55,296 hard decisions of the eight slots differed from the sent
bits, the records' residual CFO was -6 to 0 Hz and ``TRK_NCO`` read 15,005.7 Hz at the end.

Open questions
--------------

These points of the specification are not settled, and the tests avoid depending on them.

- ``pxo_chest`` turns ``backoff`` into a phase slope, and its port table names the register
  field ``TIMING.BACKOFF``, while the framer clamps the register to 1 to 9N/128 before it uses
  it. The page does not say which of the two values the slope uses. The model takes the
  register value, and the cases keep ``BACKOFF`` inside the clamp range.
- After a reset or a clear every ``reb_sym_table`` entry holds slot 0 and is not written. The
  readers treat an entry that carries a later slot as overwritten and read it at once, and slot
  0 is later than every slot from 10,241 to 20,479. So when the first slot after a reset or a
  clear lies in that range, ``pxo_dmrs`` and ``pxo_eq`` read its symbols before the FFT has
  written them. ``top_e2e_first_slot_high`` shows it and fails until this is settled.
- ``prg_size`` 3 is not refused by the descriptor checks, and the channel-estimation page does
  not say how it segments the allocation. The model refuses it.
- The automatic set choice is made "once per processed slot" from "the previous slot that the
  unit processed". When two descriptors share a slot, the page does not say whether the second
  one is a slot of its own. The model treats every dispatched descriptor as a processed slot,
  so the second descriptor uses the choice of the first. ``top_e2e_bwp`` has two descriptors in
  one slot and depends on this. It matches the RTL since the model takes the reset value of
  ``SEL_SNR_THR`` (0x000E141D) from the interface page.
- The ``SEL_*`` status registers are not modelled, because no case reads them. Of
  ``chest_trk_meas`` the tracking model forms only the fields that ``pxo_trk`` uses.
- The tracking page does not say what a second measurement of the same slot does to its
  entry (two descriptors in one slot). The tracking model measures one descriptor per slot,
  and no tracked case has two.

Search unit testbenches
-----------------------

The search units have unit testbenches of their own, because a search at the top level costs
millions of cycles. Each script computes its expected values from the unit page with its own
NumPy code, which follows the page's formulas and not the RTL's schedule.

.. list-table:: Search unit tests
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``pss_unit``
     - ``pxo_pss`` at all four FFT sizes, fed at the real rate: OFDM symbols with PSS symbols,
       data outside the SSB, noise from 20 to -3 dB and offsets of -31 to +34 kHz. The start
       vector, every tick (best metric, N_ID(2) and hypothesis of every decimated sample) and
       every detection must match. One case runs at full scale, one with N_ID(2) fixed. Five more
       cases follow the search: two sequences detected while no timing is accepted (case 6),
       an accept of N_ID(2) 0 one cycle before a tick while the window of a sequence-1 PSS is
       open, after which that window reports its own best, a strong sequence-1 PSS is not
       detected and a weak sequence-0 PSS between THR / 2 and THR is (case 7), a source
       excluded at two images and followed 50 samples later by a weaker cell of the same
       N_ID(2), with a valid entry of another N_ID(2) and an invalid one over the cells (case
       8), the same at FFT 512 with the vector count forced so that the window crosses the
       32-bit wrap (case 9), and an accept in the cycle of a tick followed by a new run, which
       detects two sequences and not a weak PSS scaled to just below an odd THR, which a factor
       of 2 floor(THR / 2) would pass (case 10). The test derives the first
       narrowed sample from the cycles of the accept and the ticks and checks that each case
       exercises its rule (the weak PSS lies between the two factors, the source hides the cell
       without its entries). The bound checker runs with its accept and exclusion assertions
   * - ``sss_proc_unit``
     - The burst processor of ``pxo_sss`` on five SSB grids made with py3gpp (two cells, a
       timing slope, a frequency offset, -6 to 25 dB), served by a REB model with its read
       latency and a ready low 30% of cycles. N_ID(1), SSB index, both accumulated metrics and
       the fractional CFO and both end checks (the SSS share and the PBCH share) must match
       after each burst, including a change of the N_ID(1) decision, and the last burst must
       find the cell. Three more grids carry an SSB half a
       subcarrier off the grid after the 15 kHz shift of the NCO, each symbol turned by the
       shift's phase at its useful start, and their fractional CFO must land within 300 Hz of
       the applied offset. Seven more grids carry the slope of a window back-off: half the
       cyclic prefix at FFT sizes 512 and 4,096 (two bursts each, -3 and 0 dB), smaller
       back-offs at 1,024 and 2,048, and the whole prefix at 512. Each must find its cell, and
       the test also evaluates the sums without the rotation and fails unless they choose the
       wrong SSB index in every burst at half the prefix
   * - ``sss_unit``
     - ``pxo_sss`` with a scripted PSS detector and framer, checked case by case against the
       test's own reading of the ``pxo_sss`` page and the NumPy evaluation of the burst
       processor. Register window: the access rules, the refusals of ``SRCH_CTRL``, the
       clears of a ``START`` and the values after an abort. Acquisition windows: a weaker first
       detection and a stronger later one, a tie that keeps the earlier, cross products one
       apart at the full metric and level widths, six windows of random wide values, the image
       p^ on both sides of the closing tick, the last detection before the closing tick and
       one that comes with it, and a closing tick, followed by a second one, that meets a running
       compare. An empty
       window returns with the list unchanged and the last one ends ``NOT_FOUND``, also with
       ``HALF`` set through the unshift. Bursts 0 to B - 1 from p^: the round ends only when
       burst B - 1 is missed, burst 0 is confirmed and never processed, and its grid restart
       is held until the first tick past the acquisition restart. A found search of three
       bursts with every result register and the slot counter loads, one with ``LMAX4``, one
       after a first round whose bursts are all missed, and one whose last burst is dropped at
       its confirmation, so its final restart is held. The confirmation, missing-span,
       late-symbol and rate-error ends, and the start that waits for an open NCO load. A
       rejection writes the list, and ``srch_pss_excl`` shows the window start moved on by T
       at the tick half a period past it and the entries that apply in each round. Strikes
       over up to ten rounds: a first strike applies in the next round only, a second for
       good, a rejection in two windows strikes the lower entry, five timings after a second
       strike replace the oldest first strikes, and with four second strikes a new timing
       replaces the oldest. The testbench gives the unit the B that ``pxo_ctl`` forms from
       ``BACKOFF`` values at half the cyclic prefix and above it

Top-level search tests
----------------------

The search tests run a whole cell search on ``pxo_top`` and compare the search window with the
bit-true search model. ``dv/model/search_case.py`` builds each case: it places SSBs of case C
(normal cyclic prefix, PSS, SSS and PBCH DMRS from py3gpp, QPSK on the other PBCH REs) with
``search_wave.py`` on a 512-point carrier of 24 RBs with ``SSB_CENTER`` 150, applies the
frequency offset and AWGN on four antennas, runs ``search`` of the model on the same vectors
and writes ``antenna.hex`` and ``search.txt``. The generator stops when the model does not
reach the outcome that the case is made for, or when the ``SRCH_SSS_METRIC`` of a found cell
reads zero, so a case never expects a wrong cell. The SSB
period is 5 ms to keep the runs short, and the first PSS lies 2,500 vectors after the start
vector.

The testbench feeds the waveform at the real rate (24 clocks per vector), enables the datapath
with ``DC_ENABLE`` clear and unit gain, and writes ``SRCH_CTRL`` once 800 vectors have been
accepted. The start vector is then 1,024 whatever the latency from the ports to the ingress
output, because it is rounded up to a multiple of N. The firmware call ``pxo_search`` of
``pxo_tb_fw`` writes ``START``, polls ``SRCH_CTRL`` and ``SRCH_STATUS`` every 256 clocks,
checks that ``START`` reads 1 while the state is ACQUIRE or CONFIRM, and reads the whole window
when the search has ended. It returns the PCI, the SSB index, the CFO in Hz and ``T_OFF`` with
the state, ``BURSTS_SEEN``, ``RATE_ERROR`` and every window word.

``search.txt`` holds one item per line.

.. list-table:: Lines of ``search.txt``
   :header-rows: 1
   :widths: 34 66

   * - Line
     - Meaning
   * - ``carrier d:fft_code d:n_rb d:ssb_center``
     - ``pxo_carrier`` with the FFT points of the code, 30 kHz, four antennas and f0 0, then
       ``pxo_ssb_center``
   * - ``ssb_half d:half``
     - ``SSB_CENTER.HALF``, written with ``SSB_CENTER``
   * - ``timing d:grid_offset d:backoff``
     - ``TIMING``
   * - ``pace d:clocks``
     - Clocks per vector of the antenna model
   * - ``start_at d:vectors``
     - Vectors accepted before ``START`` is written
   * - ``frame d:sfn d:half``
     - ``SRCH_FRAME``, written before the search
   * - ``search d:n_id2 d:period d:bursts``
     - The ``SRCH_CTRL`` fields
   * - ``restarts d:count``
     - ``SRCH_CTRL.MAX_RESTARTS``, set by ``pxo_search_restarts`` before the search
   * - ``reg NAME h:value``
     - Every window register once the search has ended, from ``SearchResult.registers``
   * - ``done_window d:first d:last``
     - ``SEARCH_DONE`` is set after vector ``first`` and before vector ``last`` leaves
       ``pxo_ingress``, from ``SearchResult.irq_window``
   * - ``slot_at d:vector d:slot``
     - ``ABS_SLOT`` read once the vector has been accepted, 256 vectors after each of the first
       two slot starts after the final grid restart (the first only in a case with steps after
       the search), from ``SearchResult.slots``
   * - ``nco_write d:vector h:value``
     - A step after the search: ``TRK_NCO`` read, ``NCO_FREQ`` written and read back, then
       ``TRK_NCO`` read again
   * - ``frame_write d:vector h:value d:inflight h:readback``
     - A step after the search: ``STATUS.INFLIGHT_COUNT`` must read ``inflight``, the
       ``SRCH_FRAME`` write must get ``pslverr`` exactly when it is not zero, and
       ``SRCH_FRAME`` must then read ``readback``
   * - ``push d:vector d:slot s:status``
     - A step after the search: the descriptor of ``desc_default`` (one layer of QPSK on 4 RBs,
       symbols 2 to 13) for that slot, expected ``OK`` or ``LATE`` by ``pxo_model.slots``
   * - ``slot_read d:vector d:slot d:late``
     - A step after the search: ``ABS_SLOT`` and ``LATE_CNT`` must read these values
   * - ``trk_nco h:word``
     - The word of the search's alignment load, the last of ``SearchResult.nco_loads``
   * - ``abort_at d:vector``
     - The vector at which the soft reset of ``top_search_soft_reset`` is written, 1,000
       vectors after the acquisition tick
   * - ``abort_reg NAME h:value``
     - Every window register after that soft reset, from the model run with ``abort_at``
   * - ``vectors d``
     - Lines of ``antenna.hex``

At the end of every search the fourteen window registers are compared exactly with the model,
which includes ``STATE``, ``BURSTS_SEEN`` and ``RATE_ERROR`` of ``SRCH_STATUS``. The end must be
seen by the poll inside the model's ``SEARCH_DONE`` window, with the poll's own delay of 256
clocks and two reads added. ``SEARCH_DONE`` must be set in ``IRQ_STATUS`` and on ``irq``, and
its W1C must clear it.

.. list-table:: Top-level search tests
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - Case and checks
   * - ``top_search_meet``
     - 620
     - No waveform, noise on the antennas. ``START`` refused while disabled, with two
       descriptors queued and with a slot in flight and the queue empty, and ``SRCH_CTRL``
       writes with ``BURSTS`` 1 or ``PERIOD`` 6 refused, each leaving the window idle. Samples
       at three clocks a vector end a search ``NOT_FOUND`` with ``RATE_ERROR``, zero results
       and ``SEARCH_DONE``. During a search at the real rate a push is refused with the queue
       and sequence number unchanged, and writes of ``SRCH_CTRL``, ``SRCH_THR`` and ``SLIP``
       are refused, ``SLIP`` reading 0 after. A clear of ``CTRL.ENABLE`` gives ABORTED in the next access, zero results and
       no ``SEARCH_DONE``
   * - ``top_search_slip``
     - 621
     - Noise on the antennas at the real rate. A ``SLIP`` write before the search is taken and
       its pending bit clears. While the search runs, ``ADVANCE`` and ``RETARD`` writes get
       ``pslverr``, ``SLIP`` reads 0 after each and the search stays in ACQUIRE. After a
       disable has aborted the search, a ``SLIP`` write is taken again
   * - ``top_search_end_measure``, ``top_search_end_start``, ``top_search_end_start_after``
     - 622
     - Noise at three clocks a vector, so a search ends ``NOT_FOUND`` with ``RATE_ERROR`` soon
       after its start, with only ``SEARCH_DONE`` enabled in ``IRQ_ENABLE``. The first run
       waits for ``irq`` and writes down the falling edge at which it is first high.
       ``SRCH_STATUS`` shows the end one cycle before ``SEARCH_DONE`` is set and ``irq``
       follows the register, so the last cycle of the search is two cycles before that edge.
       The second run, identical up to the end, writes ``START`` (with three bursts) in the
       last cycle of the search, which must get ``pslverr`` and leave ``SRCH_STATUS`` at ``NOT_FOUND`` with ``RATE_ERROR`` and ``SRCH_CTRL``
       unchanged, and the next ``START``, a few cycles after the end, must be taken. The third
       run writes ``START`` in the first cycle after the end, which must be taken, with the
       new search in ACQUIRE and ``SEARCH_DONE`` of the first one set. ``irq`` must rise at
       the same edge in every run
   * - ``top_search_any_plus35``
     - 601
     - PCI 501, SSB index 0, +34.8 kHz, 6 dB, ``N_ID2`` any, two bursts, ``BACKOFF`` 4
   * - ``top_search_fixed_minus35``
     - 602
     - PCI 17, SSB index 5, -34.6 kHz, 6 dB, ``N_ID2`` fixed to 2, two bursts. With
       ``+push=done``, firmware pushes a two-RB descriptor for the first aligned slot as soon
       as its poll sees the search ended, and the slot must complete with status OK and its
       LLR count, not LATE
   * - ``top_search_cfo_15k``
     - 603
     - PCI 1,007, SSB index 2, exactly +15 kHz, 3 dB, ``N_ID2`` any, three bursts
   * - ``top_search_false_first``
     - 604
     - PCI 333, SSB index 1, -9 kHz, two bursts, with the second and third burst of the
       waveform left out. The first burst is accepted, both predicted bursts are missing, and
       the round fails. The search returns to acquisition with that timing excluded, the
       detector drops the cell's burst in round 1, whose acquisition window closes empty, and
       round 2, in which the entry of one strike no longer applies, finds the cell with
       ``RESTARTS`` 2. About 32 ms at the real rate
   * - ``top_search_return``
     - 609
     - In ``make test``. A lone SSB of PCI 100 (N_ID(2) 1) 2,500 vectors after n0, 6 dB above
       PCI 203 (N_ID(2) 2), SSB index 3, which lies 4,500 vectors later in every period, +8 kHz,
       6 dB, two bursts. The lone SSB is accepted and both predicted bursts are missed, so the
       search returns to acquisition at the tick of the second missed burst, accepts PCI 203 in
       round 1 and ends ``FOUND`` with ``RESTARTS`` 1, ``SRCH_START`` of round 1 and
       ``SRCH_SSS_METRIC`` of the found cell. About 27 ms at the real rate
   * - ``top_search_traffic_cell``
     - 610
     - PCI 390, SSB index 4, -21 kHz, 6 dB, two bursts, ``MAX_RESTARTS`` 1, with one layer of
       64QAM PDSCH on every other RE and a terminal's own uplink 20 dB above the downlink in the
       uplink symbols of DDDSU, the same on all four antennas. Outcome, rounds and registers
       from the model
   * - ``top_search_traffic_no_cell``
     - 611
     - The traffic and uplink of ``top_search_traffic_cell`` without a cell, ``MAX_RESTARTS``
       1, which must end ``NOT_FOUND`` as the model gives
   * - ``top_search_skip_middle``
     - 606
     - PCI 250, SSB index 7, +21.3 kHz, 6 dB, three bursts with the third burst of the
       waveform (burst 1 of the round) left out. It is skipped, and burst 2, predicted from
       burst 1's prediction, is confirmed and processed
   * - ``top_search_no_cell``
     - 605
     - Noise alone. Five empty acquisition windows, the first four each followed by a return
       with the list empty, and ``NOT_FOUND`` with no burst seen at the tick of n_4 + T + 383D,
       ``RESTARTS`` 4 and ``SRCH_START`` n_4
   * - ``top_search_empty_first``
     - 612
     - PCI 812, SSB index 2, -27.5 kHz, 6 dB, two bursts, with the only burst of the first
       acquisition window left out. Round 0 closes its window empty and returns with the list
       unchanged, and round 1 finds the cell with ``RESTARTS`` 1, ``SRCH_START`` n_1 and a
       nonzero ``SRCH_SSS_METRIC``. About 24 ms at the real rate
   * - ``top_search_soft_reset``
     - 601
     - The case of ``top_search_any_plus35``. A soft reset at ``abort_at`` with the state
       reading CONFIRM: the window as the model gives it after the abort (ABORTED, zero
       results, the configuration kept) and no ``SEARCH_DONE``. Then the datapath is enabled
       again from line 0 and the search must end as the model gives
   * - ``top_search_hard_reset``
     - 601
     - The same case with ``rst_n`` pulsed at ``abort_at`` with the state reading CONFIRM:
       every window register at its reset value (``SRCH_CTRL`` 0x424C, ``SRCH_THR`` 0x900, the
       others zero) and ``IRQ_STATUS`` zero. Then the whole configuration is written again and the search must
       find the model's result
   * - ``top_search_half_plus12k``
     - 607
     - PCI 733, SSB index 6, half a subcarrier above ``SSB_CENTER`` 150 (odd k_SSB,
       ``SSB_CENTER.HALF`` set), +12.7 kHz, 6 dB, two bursts, ``BACKOFF`` 4, and the push at
       ``SEARCH_DONE`` of ``top_search_fixed_minus35``
   * - ``top_search_backoff_half``
     - 608
     - PCI 614, SSB index 3, -18.4 kHz, 6 dB, ``N_ID2`` any, two bursts, ``BACKOFF`` 18 (half
       the cyclic prefix). Without the back-off rotation of the PBCH DMRS the model reports SSB
       index 2 on this waveform
   * - ``top_search_frame_found``
     - 601
     - The cell of ``top_search_any_plus35`` (reference slot R = 4,110) with nine slots after
       the search in the waveform, then ``NCO_FREQ`` and three ``SRCH_FRAME`` writes while the
       status is ``FOUND``, with descriptors under the new numbers (see below)

Every case that finds the cell also reads ``ABS_SLOT`` in the first two slots after the slot
alignment. The watchdog of a whole search allows (R + 1)(B + 3) + 1 periods, the longest search
of the interface specification. The cases run with ``MAX_RESTARTS`` at its reset value of 4
unless the table says otherwise, and ``RESTARTS`` is compared in every case. ``top_search_meet`` simulates 0.42 ms and runs in ``make test`` (135 s of processor
time in the unoptimized build), and so does ``top_search_slip``, which simulates 0.14 ms (37 s).
Both pass in ``make test``. ``top_search_return`` simulates about 27 ms and is the only whole
search in ``make test``. The thirteen whole searches of ``make top-search`` now each simulate
about one period more than before the rounds (the acquisition window and the wait for the first
unreceived image), and the run times below were measured before that change. The eleven older
ones each simulated 5 to 14 ms, about 25 to 65 minutes of processor time each in the unoptimized build
(``top_search_false_first`` took 1,457 s for 5 ms), so they run with ``make top-search`` and not
in ``make test``. In the default build, three at a time on a loaded machine, they took 412 s
(``top_search_half_plus12k``) to 783 s (``top_search_fixed_minus35``) each, and all eleven
passed on the RTL before the rounds, together with ``top_track_half`` (357 s). The cases have
been made again from the search model in rounds, and :doc:`known_issues` says which of them
have run against the RTL in rounds.

``top_search_frame_found`` runs what firmware does once it has decoded the PBCH. The case file
lists the steps with their vectors, each at least 256 vectors after a slot start and 3,000
before the next, and the slot numbers come from ``SearchResult.slot_number``, which counts K
from the final restart. With the slot starts after the restart numbered from 0, the steps are:

- In slot 0 (4,111), ``TRK_NCO`` must read the model's word of the alignment load. An
  ``NCO_FREQ`` write must be taken and read back, and ``TRK_NCO`` must keep the search's word.
- In slot 0, ``SRCH_FRAME`` is written with SFN 700 and nothing in flight, and must be taken.
  Slots 1 to 4 are then 14,002 to 14,005, a step of 9,891 that marks both ring halves stale
  whatever the alignment left in them. Descriptors are pushed for 14,002, 14,003 and 14,004.
  The first two must be retired ``LATE`` at their own slot starts, so ``LATE_CNT`` must read
  1 and then 2 when ``ABS_SLOT`` is read in those slots, and the third must complete ``OK``.
- In slot 3, with that descriptor in flight (``INFLIGHT_COUNT`` 1), a write of SFN 701 must get
  ``pslverr``, ``SRCH_FRAME`` must still read 700 and slot 4 must still be 14,005.
- Half-way through slot 4, with nothing in flight, the same write must be taken. ``ABS_SLOT``
  must still read 14,005 until the next start, and slots 5 and 6 are 14,026 and 14,027, a step
  of 21 over clean halves. Both descriptors pushed for them must complete ``OK``.
- ``TRK_NCO`` must read the search's word at the end.

The LATE and OK outcomes come from the ring-half rule of the interface page, written in
``pxo_model.slots`` and checked by ``model_search`` on the sequences of ``top_slot_renumber``.
Nothing is pushed for the first two aligned slots, so the expected outcomes do not depend on
what the search's own alignment load does to the ring halves. A read that differs is reported
with ``MISMATCH`` and the test goes on to the records, then fails at the end.

The test passed twice on the default testbench build (seed 601, 14 ms simulated, 745 s and
668 s beside another whole search), every step as listed. A copy of its case file with four expected
values changed (``TRK_NCO`` by one, the ``SRCH_FRAME`` value after the refused write, the
status of the descriptor for 14,003 and a later slot number) reported the three register
mismatches and failed at the scoreboard, when the LLRs of 14,004 came where those of 14,003
were expected.

``top_search_end_measure``, ``top_search_end_start`` and ``top_search_end_start_after``
each simulate about 9 us and take a second or two. With ``+probe=`` (``start``, ``ctrl``,
``status`` or ``irq``) and ``+offset=`` the ``+meet=start`` run makes one access at the
falling edge before the ``irq`` rise plus the offset instead, and prints what it gets.

These outcomes of the interface page are not checked, or only in part:

- The model decides the values that the pages leave open: ``BURSTS_SEEN`` counts the
  acquisition and every confirmation, and ``SRCH_START``, ``SRCH_ACQ_AT`` and
  ``SRCH_ACQ_METRIC`` keep their values after ``NOT_FOUND`` and ``ABORTED``.
- After a soft reset the NCO returns to ``NCO_FREQ``. Only the second search shows this, and
  it reloads ``NCO_FREQ`` at its start vector anyway.
- A search that ends during the drain of a soft reset, a ``SRCH_FRAME`` write in the cycle of
  the alignment, and a write of ``SRCH_FRAME`` in the cycle a slot starts or the cycle before
  have no test. A ``START`` in the last cycle of a search and in the first after it is tested
  only for a search that ends ``NOT_FOUND`` on a rate error, in two runs, because the next
  access of the one APB master can come two cycles later at the earliest.
- ``top_search_frame_found`` shows that the search's NCO word stays in ``TRK_NCO`` after an
  ``NCO_FREQ`` write, not that the ingress keeps using it, because the slots after the search
  carry noise only and their LLRs are not compared. It writes ``SRCH_FRAME`` only after the
  first aligned slot has started (K of 1 and 5), never in the slot of the alignment (K = 0).
- Every case uses ``F0_PHASE`` 0, a 512-point carrier and an SSB period of 5 ms, and only one
  has a burst left out in the middle of a search.

Tracking unit test
------------------

``make test-trk_unit`` (seed 23) runs ``pxo_trk`` with its bound checker on two 512-point cases
of nine slots and one 2,048-point case of six slots. The testbench plays the ingress (one vector every three cycles) and the
framer (spans, slips applied by the rule of the ``pxo_fram`` page, reports three cycles after a
span's first vector), writes the tracking window and injects DMRS occasion measurements of
synthetic descriptors, one slot's measurements after they were due. The stream is an OFDM
signal with a constant CFO, one empty slot and one special slot, so updates and holds both
occur. ``dv/unit/trk/trk_test.py`` evaluates the loop rules of the unit page on the same
stream and compares every span report (start, symbol, slot, slip, residual CFO, timing error
and drift), every NCO load, the read-only registers, a refused write and an unmapped offset.
Each case takes a random effective back-off B from 1 to 9N/128, as ``pxo_ctl`` gives it.
The test fails if a case has no slip, no FLL update, no hold or no late measurement. Every NCO
load must close (``trk_srch_load_open`` fall) exactly when its vector has left.

A search case of nine 512-point slots with ``SSB_CENTER.HALF`` set and the FLL running
starts a search 30 vectors after a span report, while that report's FLL load is open, with the
testbench playing the sequencer's start rule. It checks the run rise at c = A + 1, the search
start, acquisition and alignment loads (the whole CFO with its 12 fraction bits, which the FLL
then continues from), the hold of the FLL during the search, and a second search whose unshift
load removes the shift at the vector the page names. The acquisition's grid load (symbol 6) is
the one grid load of the test, so ``a_grid_sym`` of the checker sees one load and
``a_regrid_sym`` none, because the testbench holds the sequencer's grid load input idle.

Mutants
-------

A mutant is a one-line fault planted on purpose in a copy of the RTL, to show that the test
named for it notices the fault. Every mutant is a deliberate test bug. It is applied only to a
copy of the repository under ``build/mutants/``, and the design never carries a mutant or a
switch that selects one. ``make mutants`` runs them all.

The table
~~~~~~~~~

``dv/mutants/mutants.tsv`` holds one row per mutant, with tab-separated columns. Its comment
lines record every draw that added rows, with its unit, count, seed, test and kind.

.. list-table:: Columns of the mutant table
   :header-rows: 1
   :widths: 12 88

   * - Column
     - Contents
   * - ``id``
     - ``m`` and a three-digit number, in the order of drawing
   * - ``unit``
     - The unit whose file list holds the line
   * - ``file``, ``line``
     - The source file and the line number when it was drawn
   * - ``old``, ``new``
     - The whole line before and after the fault
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``test``
     - The test that should catch the fault
   * - ``note``
     - ``waived:`` and a reason, or ``equivalent:`` and the proof, for a mutant that
       survives. Empty otherwise

The table is committed before any of its rows is run. Later draws only add rows. A row leaves
the table only when its mutant does not build or its line is gone from the source, and the
commit that removes it says which. The test of a row changes only to a test that existed
before the row was drawn, and the commit says so.

Drawing
~~~~~~~

``dv/scripts/mutants draw TABLE UNIT COUNT SEED TEST --kind KIND`` draws ``COUNT`` lines of one
unit with ``shuf``, whose random source is a byte stream derived from ``SEED``, so a draw is
repeated exactly from its seed. The candidates are the lines of the files in the unit's file
list (``rtl/<unit>/<unit>.f``), read as committed. These lines are never candidates:

- packages, the shared library in ``rtl/common`` and the generated constant tables, which
  their generators check
- comments, declarations, parameters, enumeration encodings, ``begin`` and ``end`` lines,
  ``case`` headers, and lines inside preprocessor conditions or with strings
- the condition of an asynchronous reset branch
- lines that no fault operator changes, and lines already in the table

A line is ``control`` when it belongs to ``pxo_ctl`` or mentions a handshake, state, counter,
pointer, enable, start, end, stall, select, mode or reset signal, or is an ``if``. Every other
line is ``datapath``. The fault of a drawn line is chosen from the operators that change it,
by a hash of the seed, the file and the line number.

.. list-table:: Fault operators
   :header-rows: 1
   :widths: 34 66

   * - Operator
     - Change
   * - Relational swap
     - ``==`` and ``!=`` exchanged, ``<`` and ``<=``, ``>`` and ``>=``
   * - Arithmetic swap
     - ``+`` and ``-`` exchanged
   * - Logical swap
     - ``&&`` and ``||`` exchanged, and the bitwise ``&`` and ``|``
   * - Negation dropped
     - The first ``!`` removed
   * - Condition inverted or forced
     - The condition of an ``if`` negated, or replaced by ``1'b1``
   * - Constant plus one
     - The first constant of the right-hand side increased by one, within its width
   * - Slice narrowed
     - The upper index of the first part-select lowered by one

Each operator is applied to the right-hand side of an assignment, never to its target.

Share of each unit
~~~~~~~~~~~~~~~~~~

The 30 mutants are shared among the twelve units, three for the larger units and two for the
others, with 15 in control lines and 15 in datapath lines. A unit's share is drawn when its own
tests first pass, and from then on ``make mutants`` runs it. The seeds of every draw are fixed
here in advance: a unit's control lines use the seed in the table and its datapath lines the
seed plus one.

.. list-table:: Mutant share of each unit
   :header-rows: 1
   :widths: 14 8 10 10 10 24 24

   * - Unit
     - Share
     - Control
     - Datapath
     - Seed
     - Test
     - State
   * - ``pxo_ingress``
     - 2
     - 1
     - 1
     - 3001
     - ``top_fe_ingress``
     - Drawn, m011 and m012
   * - ``pxo_pss``
     - 2
     - 1
     - 1
     - 10001
     - ``pss_unit``
     - Drawn, m007 and m008; m008's line is gone, replaced by m031
   * - ``pxo_sss``
     - 2
     - 1
     - 1
     - 11001
     - ``sss_unit``
     - Drawn, m009 and m010
   * - ``pxo_trk``
     - 2
     - 1
     - 1
     - 12001
     - ``trk_unit``, ``top_regs``
     - Drawn, m029 and m030
   * - ``pxo_fram``
     - 2
     - 1
     - 1
     - 4001
     - Front-end cases
     - Drawn, m013 and m014
   * - ``pxo_fft``
     - 3
     - 1
     - 2
     - 1001
     - ``fft_unit``
     - Drawn, m001 to m003
   * - ``pxo_reb``
     - 2
     - 1
     - 1
     - 5001, 5003
     - End-to-end cases
     - Drawn, m018 and m032 (m019 left the table when its line was removed)
   * - ``pxo_dmrs``
     - 3
     - 1
     - 2
     - 6001
     - End-to-end cases
     - Drawn, m020 to m022
   * - ``pxo_chest``
     - 3
     - 1
     - 2
     - 7001
     - End-to-end cases
     - Drawn, m023 to m025
   * - ``pxo_mmse``
     - 3
     - 1
     - 2
     - 2001
     - ``mmse_unit``
     - Drawn, m004 to m006
   * - ``pxo_eq``
     - 3
     - 2
     - 1
     - 8001
     - End-to-end cases, ``top_llr_count``
     - Drawn, m026 to m028
   * - ``pxo_ctl``
     - 3
     - 3
     - 0
     - 9001
     - Control tests
     - Drawn, m015 to m017

The FFT, MMSE and search shares are checked by their unit testbenches, the others by top-level
tests. Each share was drawn with its seeds in one commit that adds the rows and names each
row's test, before ``make mutants`` ran it. All 30 rows are drawn, m031 in place of m008,
whose line a later change of the detector removed (seed 10003, drawn on the current sources),
and m032 in place of m019, whose need count became a mask of in-flight entries (seed 5003). The share of ``pxo_trk``
was drawn once its loops passed ``trk_unit``. m029 is killed by ``trk_unit``. m030 changes
the upper half of the ``TRK_DLL_TARGET`` read data, which ``trk_unit`` does not read back, and
survived it, so its row names ``top_regs``, which checks the reset value of every register of
the window.

Running
~~~~~~~

``make mutants`` first runs every test that the table names once without a fault, in one copy
of the repository. A mutant counts only against a test that passes there. It then copies the
repository once per mutant, replaces the drawn line, which it finds by its old text nearest
the recorded line number, and runs ``make test-<test>`` in the copy. Up to half of the cores
(``nproc``/2) run mutants at once, each build with one job, because each builds the top-level
testbench and CI runs the tests beside them. A build that runs out of memory is a build
error, which fails the run. The environment variables
``MUTANT_WORKERS``, ``MUTANT_JOBS`` and ``MUTANT_TIMEOUT`` change these.

Baseline and mutant builds are the same. They turn Verilator warnings into messages, because a
fault often causes a width or unused-signal warning, and compile the C++ without optimization,
which builds the top several times faster. A mutant's test may run four times as long as the
unmutated run plus two minutes, and never more than ``MUTANT_TIMEOUT`` (900 s).

.. list-table:: Outcome of a mutant
   :header-rows: 1
   :widths: 16 84

   * - Outcome
     - Meaning
   * - ``killed``
     - The test failed a check, an assertion of a bound checker, or its cycle watchdog
   * - ``survived``
     - The test passed with the fault in place
   * - ``waived``
     - Survived, with a ``waived:`` or ``equivalent:`` note
   * - ``build-error``
     - The copy did not build. This is no kill, and the row leaves the table
   * - ``line-gone``
     - The old text is no longer in the file. The row leaves the table
   * - ``timeout``
     - The test or its build passed its wall-clock limit. This is no kill
   * - ``no-baseline``
     - The test fails without the fault, so the mutant cannot be judged
   * - ``error``
     - The copy or the case could not be made

``make mutants`` prints one line per mutant and a summary line with the count of each outcome
and the wall time, and writes ``build/mutants/results.tsv``. The copy of a killed mutant keeps
its source, log and results, and its build is deleted. The run exits non-zero when any
mutant has an outcome other than ``killed`` or ``waived``, or when more than two survivors are
waived. An equivalence claim needs an ``eqy`` or ``mcy`` proof that the note names.

Results
~~~~~~~

The table gives the outcome of each row. Rows m001 to m017, m020, m021, m023 and m026 come from
one ``make mutants`` run of the whole table on 8 cores (23.3 minutes, shared with the tests and a
synthesis run). The other rows come from runs of ``dv/scripts/mutants run`` on copies of the
table, because in that run m024 and m025 lost their builds to a lack of memory (no kill, no
result), m019's first test failed without the fault, and m018, m022, m027 and m028 survived
their first tests. For m018, m025 and m027 bound checks were added, each an invariant of its
unit's page: every done record of the buffer follows the beats of its own symbol from the
first edge after reset, the occasion correlation clears at its start and adds each step's
sum, and the equalizer starts no buffer read, weight read or beat pop after an abort until
the clear. Every case also checks at its end that
``REB_OVERRUN`` is raised only where a record completes OVERRUN, because m019 raises it for
slots that have already retired. m022, m027 and m028 moved to tests that existed when they
were drawn and reach their lines. m019 survived ``top_e2e_pdsch2`` even with that check,
because no claim of that case meets a symbol already written, which is the only place where
its fault acts. ``top_dispatch`` now pushes one descriptor after its first two symbols are
written and checks ``IRQ_STATUS`` at its end, and it kills m019 (run of
``dv/scripts/mutants run`` on that row alone). m029 and m030 were run the same way. Two
survivors are waived with the reasons in the table: m007 and m015. Since these runs the
interface of several units changed (the ring halves, the framer's disable rule, the search
fixes and the tracking loops), and rows whose line moved are found again by their text;
``make mutants`` in CI runs the whole table on the current sources. The equalizer's abort check
first stated that its internal abort stays high, which its own latch guarantees, and was
replaced by the check on reads and beat pops above. m027 survived the CI run between the
two and is killed by the new check (run of ``dv/scripts/mutants run`` on that row alone).

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 8 12 11 40 14 15

   * - Id
     - Unit
     - Kind
     - Fault
     - Test
     - Result
   * - m001
     - ``pxo_fft``
     - control
     - Reset value of ``fft_reb_valid`` set to 1 (``pxo_fft_out``)
     - ``fft_unit``
     - killed
   * - m002
     - ``pxo_fft``
     - datapath
     - Twiddle octant fold from the wrong exponent bit (``pxo_fft_twiddle``)
     - ``fft_unit``
     - killed
   * - m003
     - ``pxo_fft``
     - datapath
     - Rounding constant of the imaginary rotation sum doubled (``pxo_fft_rotate``)
     - ``fft_unit``
     - killed
   * - m004
     - ``pxo_mmse``
     - control
     - Update condition of the per-layer error inverted (``pxo_mmse_post``)
     - ``mmse_unit``
     - killed
   * - m005
     - ``pxo_mmse``
     - datapath
     - Sign of a weight mantissa shift flipped (``pxo_mmse_post``)
     - ``mmse_unit``
     - killed
   * - m006
     - ``pxo_mmse``
     - datapath
     - Sign of the Gram normalization shift flipped (``pxo_mmse_norm``)
     - ``mmse_unit``
     - killed
   * - m007
     - ``pxo_pss``
     - control
     - Reset value of a combiner valid set to 1 (``pxo_pss_comb``)
     - ``pss_unit``
     - waived
   * - m008
     - ``pxo_pss``
     - datapath
     - Fixed N_ID(2) compare inverted (``pxo_pss_det``)
     - ``pss_unit``
     - killed before the detector's N_ID(2) rule was rewritten, which removed its line; the row
       was removed and m031 drawn in its place
   * - m009
     - ``pxo_sss``
     - control
     - SSB read enable inverted (``pxo_sss_proc``)
     - ``sss_unit``
     - killed
   * - m010
     - ``pxo_sss``
     - datapath
     - Acquisition deadline added instead of subtracted (``pxo_sss_seq``)
     - ``sss_unit``
     - killed
   * - m011
     - ``pxo_ingress``
     - control
     - Gain rounding phase forced (``pxo_ingress_dsp``)
     - ``top_fe_ingress``
     - killed
   * - m012
     - ``pxo_ingress``
     - datapath
     - Multiplier operand index moved (``pxo_ingress_dsp``)
     - ``top_fe_ingress``
     - killed
   * - m013
     - ``pxo_fram``
     - control
     - Reset value of the stream valid set to 1 (``pxo_fram_buf``)
     - ``top_fe_slips``
     - killed
   * - m014
     - ``pxo_fram``
     - datapath
     - Half-buffer mask from a quarter of the length (``pxo_fram_buf``)
     - ``top_fe_slips``
     - killed
   * - m015
     - ``pxo_ctl``
     - control
     - Clamp pulse of the retire cycle subtracted (``pxo_ctl_inflight``)
     - ``top_e2e_clamp``
     - waived
   * - m016
     - ``pxo_ctl``
     - control
     - ``AXI_ERR_CNT`` no longer counts (``pxo_ctl_status``)
     - ``top_axi_err``
     - killed
   * - m017
     - ``pxo_ctl``
     - control
     - ``DC_ENABLE`` taken from the wrong write bit (``pxo_ctl_regs``)
     - ``top_regs``
     - killed
   * - m018
     - ``pxo_reb``
     - control
     - Reset value of the done valid set to 1 (``pxo_reb``)
     - ``top_e2e_qpsk``
     - killed
   * - m019
     - ``pxo_reb``
     - datapath
     - A claim adds two to a need count (``pxo_reb_own``)
     - ``top_dispatch``
     - killed before the need counts became masks of in-flight entries, which removed its
       line; the row was removed and m032 drawn in its place
   * - m020
     - ``pxo_dmrs``
     - control
     - Reset value of a pending TD-OCC flag set to 1 (``pxo_dmrs``)
     - ``top_e2e_type1_double``
     - killed
   * - m021
     - ``pxo_dmrs``
     - datapath
     - Tag taken one stage early (``pxo_dmrs``)
     - ``top_e2e_4l``
     - killed
   * - m022
     - ``pxo_dmrs``
     - datapath
     - Type 1 RE mask from the wrong CDM group (``pxo_dmrs``)
     - ``top_e2e_4l``
     - killed
   * - m023
     - ``pxo_chest``
     - control
     - Set issue condition inverted (``pxo_chest_walk``)
     - ``top_e2e_4l``
     - killed
   * - m024
     - ``pxo_chest``
     - datapath
     - Wrong product in an output sum (``pxo_chest_out``)
     - ``top_e2e_4l``
     - killed
   * - m025
     - ``pxo_chest``
     - datapath
     - Imaginary occasion correlation subtracted (``pxo_chest_xcorr``)
     - ``top_e2e_4l``
     - killed
   * - m026
     - ``pxo_eq``
     - control
     - Clear of the rotation state inverted (``pxo_eq_rot``)
     - ``top_e2e_4l``
     - killed
   * - m027
     - ``pxo_eq``
     - control
     - Clear of the held abort inverted (``pxo_eq``)
     - ``top_soft_reset``
     - killed
   * - m028
     - ``pxo_eq``
     - datapath
     - Reset value of the open-stream flag set to 1 (``pxo_eq_out``)
     - ``top_regs``
     - killed
   * - m029
     - ``pxo_trk``
     - control
     - The CORDIC steps run while idle and stop while running (``pxo_trk_angle``)
     - ``trk_unit``
     - killed
   * - m030
     - ``pxo_trk``
     - datapath
     - Bit 16 of the ``TRK_DLL_TARGET`` read data set (``pxo_trk_regs``)
     - ``top_regs``
     - killed (survived ``trk_unit``)
   * - m031
     - ``pxo_pss``
     - datapath
     - Rounding bias of the mixer subtracted instead of added (``pxo_pss_mix``)
     - ``pss_unit``
     - killed
   * - m032
     - ``pxo_reb``
     - datapath
     - A clear starts the beat hold of a flush instead of ending it (``pxo_reb_own``)
     - ``reb_own_unit``
     - survived ``top_e2e_4l``, in which the first beat after a clear is a symbol 0, as in
       every top-level case; killed by ``reb_own_unit`` once it took a beat of symbol 5 after a
       flush and a clear (run of ``dv/scripts/mutants run`` on that row alone)

Formal
------

SymbiYosys proves two things about the block at the smallest size the RTL offers. The first is
the sample accounting from the framer to the resource-element buffer: the window moves by at
most one sample per symbol, and no sample is skipped or repeated on its way through the framer,
the FFT and the buffer's writes. The second is the control unit's retirement order. The
accounting is proved in three parts, one per unit, which form a chain: every assumption that one
part makes about its input is an assertion that the part before it proves about its output. One
more proof, of the grid loads that the search sequencer and the tracking unit send to the
framer, gives the framer proof its assumption about the restart symbol.
``make formal`` runs a proof and a reachability check for each of the five harnesses, and it
fails if any run ends in anything but a pass, including a failed assertion, an error, a time-out
or an undecided proof. A proof whose design holds no assertion, or a reachability check whose
design holds no cover, stops with an error before the solver runs, so that it cannot pass
empty. Each run has a time-out of 900 s inside SymbiYosys and 1,200 s around it.

Each unit is wrapped in a harness in ``dv/formal`` that drives every input of the unit under
the assumptions listed below and reads its internal state by hierarchical names. Yosys reads
the RTL with ``read_slang -DFORMAL``, so the bound checkers contribute their single-expression
``f_*`` assertions and leave out their concurrent ones. The harness adds properties of its own
(``f_*``) and invariants (``lemma_*``) that make the properties inductive. The invariants are
proved like the properties. They describe the harness's own records of the unit and are proof
aids, not requirements, so they have no concurrent form.

.. list-table:: Formal runs (``make formal``)
   :header-rows: 1
   :widths: 14 14 22 22 14 14

   * - Run
     - Harness
     - Engine
     - Method and depth
     - Result
     - Time
   * - ``fram-prove``
     - ``pxo_fram_fv``
     - smtbmc with Bitwuzla
     - k-induction over 14 cycles
     - proved
     - 56 s
   * - ``fram-cover``
     - ``pxo_fram_fv``
     - smtbmc with Yices
     - bounded, 40 cycles
     - 8 of 8 reached
     - 6 s
   * - ``fft-prove``
     - ``pxo_fft_fv``
     - smtbmc with Bitwuzla
     - k-induction over 2 cycles
     - proved
     - 24 s
   * - ``fft-cover``
     - ``pxo_fft_fv``
     - smtbmc with Yices
     - bounded, 298 cycles, covers checked in the last two
     - 2 of 2 reached
     - 103 s
   * - ``reb-prove``
     - ``pxo_reb_fv``
     - smtbmc with Bitwuzla
     - k-induction over 6 cycles
     - proved
     - 44 s
   * - ``reb-cover``
     - ``pxo_reb_fv``
     - smtbmc with Yices
     - bounded, 24 cycles
     - 4 of 4 reached
     - 26 s
   * - ``ctl-prove``
     - ``pxo_ctl_fv``
     - smtbmc with Bitwuzla
     - k-induction over 3 cycles
     - proved
     - 151 s
   * - ``ctl-cover``
     - ``pxo_ctl_fv``
     - smtbmc with Yices
     - bounded, 24 cycles
     - 3 of 3 reached
     - 102 s
   * - ``grid-prove``
     - ``pxo_grid_fv``
     - smtbmc with Bitwuzla
     - k-induction over 4 cycles
     - proved
     - 7 s
   * - ``grid-cover``
     - ``pxo_grid_fv``
     - smtbmc with Yices
     - bounded, 40 cycles
     - 3 of 3 reached
     - 177 s

The five proofs hold for every reachable state, not only up to a depth. The times of the first
eight runs are wall clock times of one ``make formal`` on a shared machine with 8 cores and a
load of about 15, 513 s in all, and they vary with the load. The two grid runs were timed alone
(``make formal-grid-prove`` and ``make formal-grid-cover``) at a load of about 7. An earlier run of ``make formal-ctl-prove`` with a
load of about 30 took 586 s (150 s of process time). The cover runs show that the assumptions leave the harnesses room to act:
they reach window starts, slot starts, slips of both directions, a slip requested by tracking,
a span report of a slip, a grid restart and a restart that cuts a window in the framer, the
first output beats of the FFT after a clear, a LATE record, a dispatched slot's record and
a record after a soft reset in the control unit, and a grid load of each kind (acquisition,
confirmation and the search's final restart).

Proof chain
~~~~~~~~~~~

.. list-table:: Proofs of the sample accounting, the retirement order and the grid load symbol
   :header-rows: 1
   :widths: 10 26 16 28 10 10

   * - Proof
     - Assumes
     - From
     - Asserts
     - Method
     - Time
   * - ``fram-prove``
     - The framer environment below, with grid restarts free in time
     - Environment. The restart symbol range is ``f_grid_sym``, proved by ``grid-prove``
     - The framer properties below, among them ``f_stream_reset``, ``f_stream_first``,
       ``f_stream_antenna`` and ``f_stream_last`` on the FFT stream
     - k-induction, 14
     - 56 s
   * - ``fft-prove``
     - ``f_stream_reset``, ``f_stream_first``, ``f_stream_antenna`` and ``f_stream_last`` on
       its input, and N = 512
     - ``fram-prove``
     - ``f_quiet``, ``f_bin_range``, ``f_beat_symbol``, ``f_done_symbol``, ``f_bin_once``,
       ``f_bin_all``, ``f_beat_exponent`` and ``f_done_exponent`` of ``pxo_fft_account_chk``
     - k-induction, 2
     - 24 s
   * - ``reb-prove``
     - Every ``f_*`` assertion of ``pxo_fft_account_chk``, a flush with no slot in flight, and
       1 to 42 RBs at N = 512
     - ``fft-prove``. The flush rule is ``f_flush_idle`` of ``pxo_reb_own_chk``, checked in
       simulation
     - ``f_reb_write``, ``f_reb_done``, ``f_re_once`` and ``f_re_all`` of
       ``pxo_reb_account_chk``, and ``p_flush_hold``
     - k-induction, 6
     - 44 s
   * - ``ctl-prove``
     - The control unit environment below
     - Environment. The aborted statistics rule is ``a_stats_abort_only_in_reset``, checked in
       simulation
     - ``f_record_order``, ``f_held_count``, ``f_record_late`` and ``f_record_tag``
     - k-induction, 3
     - 151 s
   * - ``grid-prove``
     - Nothing but a reset in the first cycle
     - Environment
     - ``f_regrid_sym`` and ``f_grid_sym`` of ``pxo_trk_chk``
     - k-induction, 4
     - 7 s

The links of the chain are exact rather than copied. The FFT harness counts the input beats
with the same counter as ``pxo_fram_chk`` (cleared by reset and ``ctl_dp_clear``, advanced by
each beat and restarted after ``last``) and assumes the four stream properties with the same
guard, one cycle out of reset and no clear. ``reb.sby`` instantiates ``pxo_fft_account_chk``
and turns every one of its ``f_*`` assertions into an assumption with ``chformal
-assert2assume``, so the buffer proof assumes exactly what the FFT proof asserts. Every proof
takes the carrier configuration as constant with N = 512, which the register lock gives while
the datapath is enabled.

Framer sample accounting
~~~~~~~~~~~~~~~~~~~~~~~~

``pxo_fram_fv`` holds ``pxo_fram`` with its checkers ``pxo_fram_chk`` and
``pxo_fram_buf_chk``, on a carrier of N = 512. The 16 banks of the symbol buffer are cut
points: ``pxo_ram_sp`` is read as a black box and its read data are free in every cycle, so
the proof covers the buffer's addressing, banking and stream control and says nothing about
the stored values.

.. list-table:: Framer properties
   :header-rows: 1
   :widths: 26 48 26

   * - Property
     - Meaning
     - Concurrent form
   * - ``f_take_once``
     - Every arriving vector is taken, and at most one waits
     - ``a_take_once``, ``a_take_cause``
   * - ``f_span_member``, ``f_span_length``
     - After the grid offset every vector is in one span of CP(l) + N vectors, one more or one
       less in a slip symbol
     - ``a_span_member``, ``a_span_length``, ``a_span_slip``
   * - ``f_window_place``, ``f_window_index``, ``f_window_first``, ``f_window_last``
     - The window is where the framer page puts it, with indices 0 to N - 1 in order
     - ``a_window_place``, ``a_window_index``, ``a_window_first``, ``a_window_last``
   * - ``f_slip_boundary``, ``f_slot_start``
     - Slips and slot starts happen at the first vector of a span
     - ``a_slip_boundary``, ``a_slot_start``, ``a_slot_start_only``
   * - ``f_window_step``, ``f_window_rotation``, ``f_window_symbol``
     - The read rotation changes by at most one sample per symbol and restarts at symbol 0 and
       at a grid restart
     - ``a_window_step``, ``a_window_rotation``
   * - ``f_window_parity``
     - Consecutive windows go to opposite halves of the buffer, except after a window that a
       restart dropped
     - ``a_window_parity``
   * - ``f_write_tag``, ``f_write_index``
     - Every window vector is written to the buffer exactly once, four cycles after its tag,
       at its index and in its symbol's half
     - ``a_write_tag``, ``a_write_only``
   * - ``f_read_once``
     - Each stream reads every address of an antenna's banks exactly once
     - ``a_read_once``, ``a_read_all`` (every address, not one chosen address)
   * - ``f_stream_first``, ``f_stream_antenna``, ``f_stream_last``
     - Each antenna's stream has N/2 beats with ``first`` and ``last`` at its ends
     - ``a_stream_shape``, ``a_stream_gapless``, ``a_stream_last``
   * - ``f_stream_reset``
     - No beat is streamed in the first cycle after reset
     - ``a_stream_reset``
   * - ``f_bank_apart``, ``f_stream_apart``
     - A bank never sees a read and a write in one cycle, and streams do not overlap
     - ``a_bank_apart``, ``a_stream_apart``
   * - ``f_span_report``, ``f_span_report_start``
     - Every span start is reported on ``fram_trk_sym`` three cycles after its take, with its
       vector index, symbol and slip
     - ``a_span_report``, ``a_span_report_only``, ``a_span_report_fields``

.. list-table:: Framer environment
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - ``rst_n``
     - Low in the first cycle, free afterwards, so a reset can come at any point
   * - ``ctl_carrier_cfg``
     - ``fft_size`` is N = 512. The other fields are free
   * - ``ctl_dp_enable``, ``ctl_dp_clear``
     - The datapath is disabled for the first two cycles after reset. Later disables may last
       a single cycle
   * - ``ctl_fram_cfg``
     - Stable while enabled and in the two cycles before, as the register lock gives
   * - ``ingress_fram_valid``, ``ingress_fram_vec``
     - At most one vector every three cycles, any data
   * - ``ctl_fram_slip_advance``, ``ctl_fram_slip_retard``, ``trk_fram_slip_advance``,
       ``trk_fram_slip_retard``
     - The two pairs are free, and their combined requests (advance of either, retard of
       either) obey the rules of one pair: never both directions, a request held until
       ``fram_ctl_slip_done`` and low in the cycle after it. A request may drop while the
       datapath is disabled
   * - ``trk_fram_grid_valid``, ``trk_fram_grid``
     - Free in every cycle, with ``sym`` from 0 to 13. The framer's own rule decides which
       loads it accepts
   * - ``ctl_fram_abs_slot``
     - Free

A disable of a single cycle is allowed. ``lemma_timing`` then ties the held back-off and grid
offset to the registers, which are stable around the enable, so the one disabled cycle reloads
the same values.

A restart can come at any point of a span, also in the window or right after it, so the proof
covers windows that a restart cuts and restart windows that start in the vector after the
window before. The symbol range is what ``pxo_trk`` gives (symbol 6 at acquisition, otherwise
the symbol of the search's alignment). ``grid-prove`` proves it at the output of ``pxo_trk``
(`Grid load symbol`_), and ``a_grid_load_sym`` of the framer checker and ``a_grid_sym`` of the
tracking checker check it in simulation. The architecture's rule for the load time (at least 64
cycles ahead, one at a time) is not assumed.

The framer has no size parameter, because the buffer and the grid are sized by the package's
``FFT_MAX``, so N = 512 is the carrier configuration, not a smaller build. Larger carriers use
the same logic with wider counts and are left to simulation.

FFT accounting
~~~~~~~~~~~~~~

``pxo_fft_fv`` holds ``pxo_fft`` with ``pxo_fft_account_chk`` on a carrier of N = 512. The
twiddle lookups (``pxo_fft_twiddle``), the rotators (``pxo_fft_rotate``) and the commutator
delay lines (``pxo_fft_delay`` with its RAM banks) are black boxes whose outputs are free. The
butterflies, the input normalization and the output rounding stay in, but nothing that the
properties read depends on them, so Yosys removes them before the solver runs. The proof
therefore covers the control word that travels with the data (valid, beat index, antenna and
record tag), the two symbol records, the labels and exponent of every output beat and the done
records. It shows that a symbol's beats and done record carry one exponent, the one its record
holds, but it says nothing about values, the exponent's value or saturation counts. The harness reads no data width,
so a change of the stage or output widths does not change it. A change of the pipeline's
latency does: its offsets follow the stage structure of ``pxo_fft`` (three cycles of input
normalization, four more in each twiddle stage, the commutator delays of ``pxo_fft_pkg`` and
two output registers), which gives the 293 cycles of ``pxo_fft_chk``.

The harness keeps a record of the last three antenna runs that entered the FFT: age in cycles,
antenna, record tag and symbol. Each antenna brings N/2 = 256 beats, so runs start at least
256 cycles apart, and a run older than the last three has left the FFT (its last beat leaves
548 cycles after its first beat entered). The invariants place every control register of the
pipeline at its fixed offset from the run it carries. Ahead of the first commutator only the
first beat of a run is placed, because the input may have gaps, and from the first commutator
on, whose timer replays the run without gaps, every register carries whole runs. The stages
that N = 512 does not use stay idle. From these records the invariants also give the checker's
open symbols, the symbol records of the norm stage, the hits of the watched bin and the
exponent of the oldest symbol's beats. The harness takes each symbol's exponent from the norm
stage when the record is written.

.. list-table:: FFT environment
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - ``rst_n``
     - Low in the first cycle, free afterwards
   * - ``ctl_carrier_cfg``
     - ``fft_size`` is N = 512. The other fields are free
   * - ``ctl_dp_clear``
     - Free
   * - ``fram_fft_valid``, ``fram_fft_beat``, ``fram_fft_meta``
     - No beat in the first cycle after reset. Outside clear cycles ``first``, ``last`` and
       ``ant`` follow the beat count of ``pxo_fram_chk``. Gaps between beats, samples and
       metadata are free

The reachability checks drive a gapless stream from the fourth cycle after reset, with a clear
in the second, and reach the first output beat after the clear and a beat of the watched bin in
cycle 297. Their solver checks only the last two cycles, because every earlier one costs about
as much and cannot reach an output. A done record leaves about 1,320 cycles after reset, which
no check within the run time reaches, so done records are shown by ``fft_unit`` and the
top-level simulations.

FFT and buffer accounting
~~~~~~~~~~~~~~~~~~~~~~~~~

``pxo_fft_account_chk`` (bound to ``pxo_fft``) and ``pxo_reb_account_chk`` (bound to
``pxo_reb``) carry the accounting from the framer's stream through the FFT into the writes of
the buffer. Together with the framer properties above it
states, for the whole path, that every sample of a window reaches the buffer once, at the place
of its slot and symbol. Each property is written as a single-expression assertion on one
watched bin and one watched resource element, which hold their random initial values (free in
a proof), and as a concurrent assertion over every bin and element.

.. list-table:: FFT and buffer properties
   :header-rows: 1
   :widths: 26 48 26

   * - Property
     - Meaning
     - Concurrent form
   * - ``f_quiet``, ``f_bin_range``
     - Nothing leaves the FFT in the first three cycles after reset, and every bin is below N/2
     - ``a_quiet``, ``a_bin_once``
   * - ``f_beat_symbol``, ``f_done_symbol``
     - Every output beat and done record of the FFT carries the slot and symbol of the oldest
       symbol that entered it and has not yet left (the next one for a beat in the cycle of a
       done record), so symbols leave in order, none lost or repeated
     - ``a_beat_symbol``, ``a_done_symbol``
   * - ``f_bin_once``, ``f_bin_all``
     - Each bin below N/2 of each antenna leaves exactly once per symbol, before its done record
     - ``a_bin_once``, ``a_bin_all``
   * - ``f_beat_exponent``, ``f_done_exponent``
     - Every beat and the done record of a symbol carry one exponent
     - ``a_beat_exponent``, ``a_done_exponent``
   * - ``f_reb_write``, ``f_reb_done``
     - The buffer writes every beat and done record one cycle later, at the ring position of
       its slot and symbol, its antenna and the half-band addresses of the bin map, and nothing
       else
     - ``a_reb_write``, ``a_reb_write_place``, ``a_reb_done``
   * - ``f_re_once``, ``f_re_all``
     - Each subcarrier of the carrier is written exactly once per antenna and symbol before the
       symbol is marked written
     - ``a_re_once_upper``, ``a_re_once_lower``, ``a_re_all``

These properties run in every top-level simulation, and the FFT's also in ``fft_unit`` (72
symbols at the four sizes, back to back and with gaps, cut by a clear and by a reset).
``fft-prove`` proves the FFT's properties (`FFT accounting`_). ``reb-prove`` proves the
buffer's properties (``f_reb_write``, ``f_reb_done``, ``f_re_once`` and ``f_re_all``) on
``pxo_reb`` at N = 512 with any carrier of 1 to 42 RBs, held constant, taking the FFT's
properties as assumptions. It also proves ``p_flush_hold`` (concurrent form
``a_hold_unwritten`` of ``pxo_reb_own_chk``): after a flush, until the first done record of a
symbol 0, no entry reads written and no need is held. It takes as an assumption that a flush
meets no claim, pending claim, need or stale need, which holds because the search's
alignment leaves no slot in flight. The watched subcarrier and its bin are tied together, and
the buffer's 224 banks are cut points.

Control unit retirement order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pxo_ctl_fv`` holds the whole of ``pxo_ctl`` and observes it at its ports: a push is an
accepted APB write to ``DESC_PUSH``, and a record is written when its AXI4 write response is
accepted. The proof reads a flop reference FIFO (``dv/formal/pxo_fifo_ref.sv``) in place of
``pxo_fifo``. The queue and the completion FIFO use the register-file form with forwarding,
which keeps the reference's port timing. That is asserted by the FIFO checker in every
simulation and run by ``common_fifo`` at 16 x 40 and 200 x 48, but it is not proved. The harness counts pushes and keeps the sequence number of the oldest descriptor
that has been neither written nor discarded. A soft reset discards every descriptor not yet
written when its clear cycles come.

.. list-table:: Control unit properties
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Meaning
     - Concurrent form
   * - ``f_record_order``
     - The sequence number in beat 2 of every record is the next one in push order, so records
       leave in push order, LATE ones included, with none skipped or repeated
     - ``a_record_seq``, and ``a_record_order`` for consecutive numbers at the completion
       FIFO
   * - ``f_held_count``
     - Every descriptor pushed and not yet written or discarded is held exactly once in the
       queue, the retire-order FIFO or the completion FIFO
     - ``a_held_count``
   * - ``f_record_late``, ``f_record_tag``
     - The record of any one descriptor, picked freely at its push, carries its tag and has
       status LATE exactly when the dispatch decision retired it LATE
     - ``a_record_late``, ``a_record_tag``, which follow every descriptor

.. list-table:: Control unit environment
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - ``rst_n``
     - Low in the first cycle, free afterwards
   * - APB4
     - Idle in reset. Every access phase follows a setup phase with the same address, data,
       direction and strobes. Addresses and data are free, so every register, including
       ``CTRL.SOFT_RESET``, can be written
   * - ``eq_ctl_stats``
     - Statistics with ``aborted`` set come only while a soft reset runs (``STATUS.SR_BUSY``),
       which is what ``a_stats_abort_only_in_reset`` checks in simulation. Everything else,
       including the in-flight index and the timing, is free
   * - AXI4 write channels
     - Free: any ready and response timing, and any response code
   * - Slot starts, slips, REB table, drops, overruns, clamps, channel measurements, unit
       register window responses
     - Free

The assumption on aborted statistics is needed, because statistics with ``aborted`` set
outside a soft reset remove the retire head without writing a record, as the control unit
page says.

Grid load symbol
~~~~~~~~~~~~~~~~

The framer restarts its grid on a load from ``pxo_trk`` and does not check the load's symbol,
so a load for symbol 14 or 15 would run the grid on a symbol that does not exist. Every load
has one of three sources: the acquisition load of ``pxo_trk`` (symbol 6), and the confirmation
and final restarts of ``pxo_sss_seq`` (symbol 7, and 2 or 8 by the SSB index), which
``pxo_sss`` and ``pxo_top`` pass to ``pxo_trk`` by port connection. ``pxo_grid_fv`` connects
``pxo_sss_seq`` to ``pxo_trk`` and its checker as ``pxo_top`` does and leaves every other input
free, with the tracking RAM as a cut point. The proof therefore needs no assumption but the
first reset.

.. list-table:: Grid load properties
   :header-rows: 1
   :widths: 26 48 26

   * - Property
     - Meaning
     - Concurrent form
   * - ``f_regrid_sym``
     - Every grid load of the search sequencer names a symbol from 0 to 13
     - ``a_regrid_sym``
   * - ``f_grid_sym``
     - Every grid load of ``pxo_trk`` to the framer names a symbol from 0 to 13
     - ``a_grid_sym``

Both properties hold out of reset. In reset the two load valids are low, because they are
reset flops, so ``f_grid_sym`` gives the framer proof's assumption in every cycle. The
reachability checks reach an acquisition load in cycle 6, a confirmation load at the framer in
cycle 7 and a final restart of the search in cycle 25.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Progress is not proved. The proofs show that no sample and no descriptor is lost,
  duplicated or reordered, but not that a record is eventually written, because that depends
  on the statistics, the ring space and the AXI4 responses.
- Every proof but the grid proof, whose carrier is free, runs at N = 512 only. The symbol
  buffer's contents, the phase rotation, the peak and the energy are not in the framer proof,
  and the FFT proof covers labels, counts, order and the sharing of one exponent but no values,
  exponent values or saturation counts.
- The FFT proof reaches no done record in its reachability checks, which stop at the first
  output beats.
- The buffer proof takes a flush to meet no slot in flight, which is checked in simulation
  only. The framer proof's restart symbol range is proved by ``grid-prove``, and the port
  connections between ``pxo_sss_seq``, ``pxo_sss``, ``pxo_top`` and ``pxo_trk`` that it copies
  are checked only by the concurrent form in the top-level simulations.
- Record fields other than the sequence number, the tag and the LATE status are not
  checked by the proof.
- The register-file form of ``pxo_fifo`` is not in the control unit proof, which uses the
  flop reference FIFO in its place.

Every property in the tables above also runs as a concurrent assertion of a bound checker in
the top-level simulations, and in the unit tests of its unit where it has them.

Gate-level checks
-----------------

The synthesized netlists are simulated in two ways, which ``syn/README.md`` describes in full.
Both are outside ``make test``, because each needs the netlist of ``make synth-<unit>``.

The reset check (``make gate`` or ``make gate-<unit>``) runs a unit netlist in Icarus Verilog
with the ASAP7 cell models and models of the memory macros, from unknown state everywhere.
``rst_n`` is unknown for 3 cycles and low for 16 with the clock running, and is then
released. Handshake inputs are idle and every data and configuration input is unknown,
except the unit register window requests, which ``pxo_ctl`` drives known from reset on. The
test fails if any control output of the unit is unknown in any cycle from two cycles after
``rst_n`` falls to 256 cycles after the release, and otherwise prints ``PASS gate_<unit>``.

The netlist of ``pxo_mmse`` is simulated together with the netlists of its lane and
post-processing parts. The glue of ``pxo_top`` is simulated with every unit replaced by a stub
that drives its outputs low, and with the block's data inputs low, and the test fails if a
control output of the block or any input bit of any unit is unknown in that window.

The top-level runs build the top-level testbench with one unit replaced by its netlist,
flattened by Yosys into generic gates and flops, and without that unit's checkers.
``make gate-top`` runs ``top_regs``, ``top_queue``, ``top_dispatch``, ``top_inflight``,
``top_axi_err``, ``top_irq``, ``top_soft_reset`` and ``top_hard_reset`` with the netlist of
``pxo_ctl``. ``make gate-e2e-<unit>`` runs ``top_e2e_4l`` (two slots of four layers of 256QAM,
compared with the bit-true model on every LLR, record and interface dump) with the netlist of
that unit, for each of the twelve units, and ``make gate-e2e`` runs them one after the other,
smallest netlist first. The tests keep their seeds and expectations. Verilator has two states,
so these runs check the netlist's function, not its unknowns. :doc:`known_issues` lists the
units whose runs were not made.

The table gives the runs on the RTL of commit ``9f693f5``, except the three rows named below it, each with ``make gate-<unit>`` and
``make gate-e2e-<unit>`` on a machine that a layout and other jobs kept loaded. A netlist
synthesized from an earlier commit was used where ``git diff <commit> 9f693f5`` over every file
of the unit's file lists, ``rtl/common`` included, changes nothing that the unit reads. The
column "Netlist from" names that commit. Between those commits and ``9f693f5`` the package
gained the REB overrun report types and ``pxo_used_groups`` and widened the resource element of
``fft_reb_beat_t`` and ``dmrs_chest_beat_t`` to 19 bits, and the units of those rows read none of
them. The other netlists were synthesized from ``9f693f5``. Reset-check times are those of the
Icarus run, with the build of the simulation and the count of control checks in parentheses.
Build times include the generic netlist. Every end-to-end run that was made matched both slots
and records (221,184 LLRs, 13,827 scoreboard checks) and every interface dump of the model.

.. list-table:: Gate-level runs
   :header-rows: 1
   :widths: 13 11 11 11 20 17 17

   * - Unit
     - Netlist from
     - Netlist cells
     - Generic cells (Verilator)
     - Reset check
     - ``top_e2e_4l`` build
     - ``top_e2e_4l`` run
   * - ``pxo_ctl``
     - ``9f693f5``
     - 40,500
     - 122,344
     - PASS, 24 s (build 11 s, 8,401 checks)
     - 320 s
     - PASS, 48 s (44 s processor)
   * - ``pxo_dmrs``
     - ``87645eb``
     - 25,962
     - 66,487
     - PASS, 4 s (build 7 s, 813 checks)
     - 190 s
     - PASS, 46 s (42 s processor)
   * - ``pxo_fram``
     - ``6634b80``
     - 32,539
     - 92,866
     - PASS, 7 s (build 6 s, 1,355 checks)
     - 206 s
     - PASS, 42 s (41 s processor)
   * - ``pxo_reb``
     - ``9f693f5``
     - 53,230
     - 138,820
     - PASS, 13 s (build 15 s, 9,485 checks)
     - 271 s
     - PASS, 34 s (33 s processor)
   * - ``pxo_ingress``
     - ``6634b80``
     - 52,156
     - 138,197
     - PASS, 15 s (build 11 s, 1,084 checks)
     - 241 s
     - PASS, 53 s (53 s processor)
   * - ``pxo_trk``
     - ``9f693f5``
     - 65,058
     - 217,190
     - PASS, 13 s (build 21 s, 2,710 checks)
     - 332 s
     - PASS, 67 s (66 s processor)
   * - ``pxo_fft``
     - ``5af5bb8``
     - 169,585
     - 494,934
     - PASS, 36 s (build 37 s, 813 checks)
     - 619 s
     - PASS, 124 s (123 s processor)
   * - ``pxo_eq``
     - ``9f693f5``
     - 216,965
     - 658,131
     - PASS, 77 s (build 81 s, 1,897 checks)
     - 599 s
     - PASS, 180 s (179 s processor)
   * - ``pxo_sss``
     - search rounds (see below)
     - 111,786
     - 372,443
     - PASS, 27 s (2,981 checks)
     - about 620 s
     - PASS, 62 s
   * - ``pxo_pss``
     - search rounds (see below)
     - 330,257
     - 1,164,571
     - PASS, 125 s (1,084 checks)
     - about 1,500 s
     - PASS, 291 s
   * - ``pxo_chest``
     - intake ready fix (see below)
     - 761,362
     - not made
     - PASS, 168 s (1,355 checks)
     - not made (known issues)
     - none
   * - ``pxo_mmse``
     - ``4057fcb``, lane ``dac9f11``
     - 1,238,391 (unit, two lanes and post-processing)
     - not made
     - PASS, 223 s (build 265 s, 1,626 checks)
     - not made (known issues)
     - none
   * - Glue of ``pxo_top``
     - ``9f693f5``
     - 685
     - none
     - PASS, 1 s (build 21 s, 52,845 checks)
     - none
     - none

The rows of ``pxo_sss``, ``pxo_pss`` and ``pxo_chest`` are of the current RTL, which changed
after ``9f693f5``: the search in rounds (``pxo_sss`` and ``pxo_pss``, netlists of their last
RTL changes) and the intake ready of ``pxo_chest``, which no longer decodes the unknown beat
while ``dmrs_chest_valid`` is low. On ``9f693f5`` the reset check of ``pxo_chest`` had failed
with ``dmrs_chest_ready`` unknown in every checked cycle (271 of 1,355 checks). The glue
netlist is of ``9f693f5``. The later change of ``pxo_top`` adds three port connections
between ``pxo_sss`` and ``pxo_pss`` and no logic.

``make gate-top`` passed its eight tests with the netlist of ``pxo_ctl`` of ``9f693f5`` (416
test, 3,032 APB and 2,816 scoreboard checks), in 512 s with two tests at a time.

The table predates the RTL of commit ``4e89aa9`` (the held-sink mends, the effective
back-off, the occasion correlation and the port paths of the timing closure). On the netlists
of that commit the reset checks of ``pxo_ctl`` (16 s), ``pxo_dmrs`` (2 s), ``pxo_reb`` (7 s),
``pxo_ingress`` (12 s), ``pxo_sss`` (19 s), ``pxo_fram`` (5 s), ``pxo_eq`` (30 s) and
``pxo_pss`` (102 s) passed again. The reset checks of ``pxo_chest``, ``pxo_mmse``, ``pxo_fft``,
``pxo_trk`` and the glue, ``make gate-top`` and every end-to-end run were not made on it.

On the netlists of commit ``599afe3`` (the configuration ports without a register of B, and the
grid and half-band loads from the ports) the reset checks of ``pxo_ctl`` (18 s), ``pxo_fram``
(5 s) and ``pxo_reb`` (7 s) passed, and so did ``make gate-e2e-pxo_ctl``, ``make gate-e2e-pxo_fram`` and ``make gate-e2e-pxo_reb`` (every LLR and record exact, about 27 s each), and
``make gate-top`` with its eight tests (416 test, 3,032 APB and 2,816 scoreboard checks). The
other units' RTL has not changed since ``4e89aa9``.

On the netlist of ``pxo_reb`` of commit ``91a7bd9`` (the read ready by ring position) the reset
check (13 s) and ``make gate-e2e-pxo_reb`` (every LLR and record exact, 31 s) passed.

On the netlist of ``pxo_fram`` of commit ``d096a15`` (the grid's enable and clear in front of
its registers) the reset check (7 s, 1,355 control checks) and ``make gate-e2e-pxo_fram`` (both
slots of 110,592 LLRs and both records exact, 43 s) passed.

Icarus peaked at 8.6 GB on ``pxo_chest`` and at 13.3 GB on ``pxo_mmse``. The end-to-end runs of ``pxo_chest`` and
``pxo_mmse`` were not built, because the generic netlist step alone did not fit in 10 GB
(:doc:`known_issues`).

Coverage
--------

The simulations of ``make test`` (the unit testbenches and the top-level testbench) are built
with Verilator's line and user coverage (``--coverage-line --coverage-user``) and with
assertions on, so the pass or fail of each test and its coverage come from the same run.
``make coverage`` then merges the data files of the tests that contribute with
``verilator_coverage --write`` and reports the RTL with ``dv/scripts/coverage_report``. It
runs no simulation itself, and named in one command with ``test`` it waits for the tests. The
model self-tests (``model_*``) simulate no RTL and are left out. A counting build places its
binary behind the wrapper ``dv/scripts/cov_sim``, so that every run, including each run of a
script-driven unit test, writes its own data file in ``build/coverage``. ``dv/scripts/run_test``
removes a test's earlier data files before it runs the test. The top-level testbench with
counters also contains the cover-point monitor ``pxo_tb_cover`` (`Cover points`_).

A test named on a ``test`` line of ``dv/tests/coverage_exclusions.list`` runs in a plain build
without counters and does not contribute. Today that is ``top_load``, whose 40 full-load slots
run about 18 minutes in the plain build and did not finish in 32 minutes with counters, so
that with counters the test alone would take longer than the time aim of CI. It runs in the
plain top-level build ``top_tb_plain``, still with assertions on. ``COVERAGE=0`` builds every
simulation without counters, which ``make mutants`` uses in its copies and ``make coverage``
refuses. A marker file in each build folder records the kind of build, so that a change of
``COVERAGE`` rebuilds it.

.. list-table:: Coverage figures
   :header-rows: 1
   :widths: 18 82

   * - Figure
     - Counted from
   * - Lines
     - The source lines of ``rtl/`` that Verilator's line points list. A line counts as covered
       when every block that lists it has run. Continuous assignments carry no line point, so
       the figure covers procedural code
   * - Branches
     - Both arms of every ``if`` and of every conditional operator (Verilator's branch points)
       and every item of every ``case`` (Verilator's line points of kind ``case``). A
       generated table written as a ``case`` therefore counts one branch per entry
   * - Blocks
     - Verilator's line points themselves, printed for reference

A point is identified by its file, line and column. Its count is summed over every instance
and parameter set of its module and over every test, so a point counts as reached when any
instance reached it in any test. The report gives lines, branches and blocks per unit (the
folder under ``rtl/``) and in total, lists the files under the limit, the generated tables
with the share of the uncovered lines that are their entries, the files of ``rtl/pxo_top.f``
that have no line point (packages and files of instances only), the excluded points, every
cover point of the test plan with its count, and the checker cover points that were never
reached. It writes the same text to ``build/coverage_report.txt``.

The report first lists the tests that contribute and every test that does not, with the
reason. ``make coverage`` fails when a test has no result, when a test failed (a test of
``dv/tests/known_failures.list`` is named and not counted instead), when a passed test left no
data file, when ``verilator_coverage`` fails or the merged file is missing or has a line that
the report cannot parse, when an exclusion has no reason, when a unit of ``rtl/pxo_top.f`` has
no line point, when the line or the branch figure of ``rtl/`` as a whole or of any unit is
under 90%, or when a cover point of the test plan has a count of zero. Expression and toggle
coverage are not collected.

The README gives the figures of the last run under Measured results, and :doc:`known_issues`
lists what they miss.

The counters slow the top-level tests by a factor of about 4 and the unit tests hardly at all.
The table gives the processor time of the simulation of ``make test-<test>`` in the build with
counters and in the plain build (``top_tb_plain`` for the top-level tests, ``COVERAGE=0`` for
the unit tests), on the current RTL, with the two runs of each test at the same time on a
machine that other jobs kept loaded at about twice its 8 cores.

.. list-table:: Cost of the coverage counters (processor seconds)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - With counters
     - Plain
     - Ratio
   * - ``top_regs``
     - 3.10
     - 0.43
     - 7.2
   * - ``top_e2e_4l``
     - 28.84
     - 7.68
     - 3.8
   * - ``top_queue``
     - 147.61
     - 36.28
     - 4.1
   * - ``top_e2e_256qam``
     - 53.49
     - 15.51
     - 3.4
   * - ``top_fe_4096``
     - 107.20
     - 24.13
     - 4.4
   * - ``fft_unit``
     - 8.44
     - 7.84
     - 1.08
   * - ``trk_unit``
     - 11.55
     - 10.96
     - 1.05
   * - ``pss_unit``
     - 6.83
     - 6.49
     - 1.05

The unit tests spend most of their time in the Python model, and ``mmse_unit`` took 44.5 s
with counters and 56.9 s without, which shows the noise of the loaded machine. The top-level
testbench took 18 minutes 19 s to build with counters and 19 minutes 31 s without, with
``JOBS=2`` on the same machine (20.3 and 14.6 minutes of processor time). The counters keep
Verilator from splitting the window request and response structs, so it reports a
combinational loop through ``pxo_ctl_regs`` (UNOPTFLAT, waived in the counting builds). Most
of the factor comes from the cover properties: a build with ``--coverage-user`` alone ran
``top_e2e_4l`` in 23.2 processor seconds against 8.0 for the plain build at the same time, and
the line counters add the rest.

Every test has a wall-clock limit of ``TEST_TIMEOUT`` (1,800 s) unless it has a longer limit
of its own, because a build with counters runs slower than a plain one.

``make test TEST_SET="..."`` runs the named tests only, and ``make coverage TEST_SET="..."``
reads the same subset. The report then names the tests left out, and the limits still apply,
so a subset normally fails them.

.. list-table:: Exclusions (``dv/tests/coverage_exclusions.list``)
   :header-rows: 1
   :widths: 36 64

   * - Files or test
     - Reason
   * - Outside ``rtl/``
     - Testbench, unit testbenches and test programs
   * - ``rtl/*_chk.sv``
     - Bound checkers, which hold assertions and cover points rather than design logic
   * - ``rtl/*_bind.sv``
     - Bind statements of the checkers
   * - ``rtl/common/pxo_ram_macro.sv``, ``rtl/common/pxo_rf_macro.sv``
     - Only the simulation model of the PDK macro runs in simulation, and synthesis
       instantiates the macro in its place
   * - ``step_matrix``, ``mat_mul`` and ``mat_pow`` of ``rtl/dmrs/pxo_dmrs_gold.sv``
     - Constant functions of the jump matrices, which run only during elaboration. An
       exclusion of a function fails the report when the file no longer has that function
   * - ``test top_load``
     - Runs without counters (see above)
