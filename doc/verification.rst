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
       phase completes in its first cycle once out of reset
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
``PASS <test>`` only after all its checks ran and passed.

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

Waveform
~~~~~~~~

Each line of ``antenna.hex`` holds four 8-digit words, antenna 0 first. A word is the
``s_axis_ant_tdata`` word of its port, Q in bits 31:16 and I in bits 15:0. Line n (from 0)
is sample n of every antenna after the first ``enable``. After a later ``enable`` the stream
goes on with the next line that has not been sent.

Scenario
~~~~~~~~

Commands run one after the other. Decimal fields are written as ``d`` and hexadecimal fields as
``h`` below. A command without a vector index runs as soon as the previous one has finished.

.. list-table:: Scenario commands
   :header-rows: 1
   :widths: 36 64

   * - Command
     - Action
   * - ``carrier d:fft_size d:n_rb h:f0_phase d:ssb_center``
     - Write ``CARRIER`` (``fft_size`` 0 to 3), ``F0_PHASE`` and ``SSB_CENTER``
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
     - Stop one port for that many vector periods. It then catches up at one transfer per
       clock, so a hold of more than 16 vectors overflows the skew buffers
   * - ``sink random d:percent d:seed``, ``sink periodic d:on d:off``, ``sink ready``
     - LLR sink ready pattern. ``random`` holds ``tready`` low on ``percent`` of the cycles
   * - ``axi d:aw_delay d:w_delay d:b_delay``
     - Cycles the AXI slave waits before each ready and before each response
   * - ``desc h:w0 ... h:w15``
     - Stage the sixteen descriptor words and push, and expect the push to be accepted
   * - ``enable``
     - Set ``CTRL.ENABLE`` and start the waveform
   * - ``wait d:vector``
     - Wait until ``vector`` vectors have been accepted on every port since the last
       ``enable``
   * - ``slip advance``, ``slip retard``
     - Request a window slip
   * - ``soft_reset``
     - Start a soft reset, wait until it is done, and stop the waveform
   * - ``end``
     - Send the rest of the waveform, wait for every expected slot and record, and compare

The model needs no cycle timing except through ``wait``. A case that pushes a descriptor for
the slot in progress places the push at least one symbol before the first DMRS symbol of that
slot begins, or at least three symbols after it ends, so the outcome does not depend on
latency. A slip request is placed at least 64 vectors away from a symbol boundary. A hold of
more than 16 vectors discards vectors at instants that depend on the cycle timing, so cases
for the model use only holds of 16 vectors or fewer.

Expected LLRs
~~~~~~~~~~~~~

``expect_llr.txt`` holds one block per dispatched descriptor, in dispatch order. The block
starts with a header line ``slot h:tag d:abs_slot d:llr_count flag``, where ``flag`` is
``req``, or ``opt`` for a slot that a reset in the scenario may cut. The header is followed by
ceil(``llr_count`` / 16) lines of 32 hexadecimal digits, one per beat, with LLR 16b + i in
bits 8i+7:8i, so the last two digits of a line are the first LLR of the beat. Bytes of the last
beat beyond ``llr_count`` are written as zero and are not compared. An ``opt`` slot may be
missing, or it may end early with the abort beat, and the beats that did arrive must match.

Expected records
~~~~~~~~~~~~~~~~

``expect_records.txt`` holds one line per pushed descriptor, in push order: a flag (``req``, or
``opt`` for a record that a reset may discard) followed by the sixteen 8-digit record words,
word 0 first. The testbench takes the record at ``RING_BASE + 64 x index`` after each write
response and compares all sixteen words.

Interface dumps
~~~~~~~~~~~~~~~

The monitors write the same formats to the run directory, and the case test compares a dump
with its expected file line by line when the expected file exists. Signed fields are decimal
with a sign, complex values are 8-digit words with the imaginary part in the upper half.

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
