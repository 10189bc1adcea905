Interface specification
=======================

Proximate-OFDM is the inner receiver of a 5G NR downlink modem for one 30 kHz carrier of up to
273 resource blocks. It takes four antennas of complex baseband samples, transforms every OFDM
symbol, estimates the channel from the PDSCH DMRS, computes MMSE weights and streams 8-bit
log-likelihood ratios (LLRs) for the LDPC decoder. Firmware configures it over APB4, pushes one
slot descriptor per scheduled PDSCH, and receives one completion record per descriptor in a
memory ring written over AXI4.

This page specifies everything seen at the ports and in the registers. The numerics that make
the LLRs bit exact are in the microarchitecture page (:doc:`architecture`). Shared types and
register addresses are in ``rtl/common/pxo_pkg.sv`` and, for software, in
``include/pxo_regs.h``.

Clock and reset
---------------

There is one clock, ``clk``, at 368.64 MHz, which is three times the 122.88 Msps sample rate of
a 4,096-point carrier. Every port is synchronous to it.

``rst_n`` is asynchronous and active low. It must be asserted together with the reset of the
interconnect and of the LLR sink, because the block drops every handshake at once. Inside, the
deassertion is synchronized, so the logic leaves reset ``RST_SYNC_STAGES`` (2) rising edges
after ``rst_n`` rises. Until then every port is held idle as the table below shows, and no port
accepts a transfer.

.. list-table:: Port state while the logic is in reset
   :header-rows: 1

   * - Port
     - State in reset
   * - Sample ports
     - ``s_axis_ant_tready`` low
   * - APB4
     - ``pready`` low, so an access started in reset waits and completes after reset ends
       (in the first cycle out of reset, or in the second for an address in a unit register
       window)
   * - AXI4 write master
     - ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` low
   * - LLR stream
     - ``m_axis_llr_tvalid`` low
   * - ``irq``
     - low

A hardware reset returns every register to its reset value and empties every queue. The soft
reset, which clears only the datapath, is described under `Soft reset`_.

Ports
-----

.. list-table:: Top-level ports of ``pxo_top``
   :header-rows: 1
   :widths: 28 6 10 56

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 368.64 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_axis_ant_tvalid``
     - in
     - 4
     - Sample valid, one bit per antenna port
   * - ``s_axis_ant_tready``
     - out
     - 4
     - Sample ready, one bit per antenna port
   * - ``s_axis_ant_tdata``
     - in
     - 4 x 32
     - Sample, I in bits 15:0 and Q in bits 31:16, two's complement
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, must be all ones (partial writes get ``pslverr``)
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - High in the access phase once out of reset (no wait states). The only exception is an
       access to a unit register window (0x140 to 0x1FC) whose access phase began in reset,
       which completes in the second cycle out of reset
   * - ``pslverr``
     - out
     - 1
     - Error, see `Register access rules`_
   * - ``m_axi_aw*``
     - out/in
     - 
     - AXI4 write address: ``awvalid``, ``awready``, ``awaddr`` (32), ``awid`` (4, always 0),
       ``awlen`` (8, always 3), ``awsize`` (3, always 4), ``awburst`` (2, always INCR),
       ``awlock`` (0), ``awcache`` (4, always 0010), ``awprot`` (3, always 000), ``awqos`` (0)
   * - ``m_axi_w*``
     - out/in
     - 
     - AXI4 write data: ``wvalid``, ``wready``, ``wdata`` (128), ``wstrb`` (16, all ones),
       ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - AXI4 write response: ``bvalid``, ``bready``, ``bid`` (4), ``bresp`` (2)
   * - ``m_axis_llr_tvalid``
     - out
     - 1
     - LLR beat valid
   * - ``m_axis_llr_tready``
     - in
     - 1
     - LLR sink ready
   * - ``m_axis_llr_tdata``
     - out
     - 128
     - Sixteen LLRs, LLR i in bits 8i+7:8i
   * - ``m_axis_llr_tkeep``
     - out
     - 16
     - Byte i holds an LLR
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - Last beat of a slot
   * - ``m_axis_llr_tuser``
     - out
     - 16
     - Tag in bits 7:0, abort flag in bit 8, first beat of a slot in bit 9, zero above
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

Sample input
------------

Each antenna port is an AXI4-Stream slave of one 16-bit I and Q sample per transfer. Sample n of
an antenna is the n-th transfer accepted on its port since the datapath was enabled. The block
forms one four-antenna vector from sample n of every port, so the four ports may be skewed
against each other by up to ``SKEW_DEPTH`` (16) samples without loss.

``s_axis_ant_tready`` is high whenever the logic is out of reset and not in the two clear cycles
of a soft reset. While the datapath is disabled (``CTRL.ENABLE`` low) samples are accepted and
discarded. While enabled, samples must arrive at no more than one vector per three clocks on
average, which is the rate of a 4,096-point carrier. Smaller carriers can be fed at that rate
too, because outside a search the outputs depend only on the sample sequence.

When a port's skew buffer is full, its port still accepts the sample and discards it. The vector
with that sample number is then discarded on all four ports, so the antennas stay aligned. The
count of discarded vectors is kept per port in ``DROP_COUNTn`` and ``IRQ_STATUS.INPUT_OVERFLOW``
is set. A slot in flight while a vector is discarded completes with status ``INPUT_ERROR``. If
more than 65,535 samples are pending discard on one port, alignment is lost,
``IRQ_STATUS.ALIGN_LOST`` is set and firmware must disable and re-enable the datapath.
``DROP_COUNTn`` counts neither the discard that loses alignment nor any later one until the
datapath is enabled again. A port that stays more than 16 samples ahead of the slowest port
has every new sample discarded, and with it every vector, because each of its samples is again
too far ahead. The holes are consumed as the other ports catch up, so alignment is not lost,
and no vector reaches the framer until the lead falls to 16 again. Firmware sees
``INPUT_OVERFLOW`` at the first discard and ``DROP_COUNTn`` counting every sample of that port.

Symbol timing
-------------

Before a search has run, the symbol grid comes from ``TIMING.GRID_OFFSET``. The first
``GRID_OFFSET`` vectors after enable are discarded, and the next vector is the first sample of
the cyclic prefix of symbol 0 of a slot. That slot takes the number last written to
``ABS_SLOT``, and each following slot increments it modulo 20,480. The grid then advances by
the NR symbol lengths for the configured FFT size N. The cyclic prefix is 9N/128 samples, and
N/64 samples longer (11N/128, 352 at N = 4,096) for symbol 0 of every slot.

The FFT window of every symbol starts B samples before the end of the cyclic prefix, with
B = min(max(``TIMING.BACKOFF``, 1), 9N/128). So a ``BACKOFF`` of 0 acts as 1, and one above
the normal cyclic prefix acts as 9N/128. A window slip, requested through ``SLIP``, lengthens (retard) or shortens (advance) the
span of the next symbol that starts after the request is seen by the framer by one sample. The
slip is applied at that symbol boundary, never inside a symbol. Within a slot the framer
compensates every slip exactly, so all symbols of a slot are transformed against the window
position the slot started with, and the new position takes effect from symbol 0 of the next
slot. No sample is skipped or repeated by a slip.

Register map
------------

All registers are 32 bits wide at word-aligned byte addresses. Reserved bits read as zero and
ignore writes. Addresses not listed return ``pslverr``.

.. list-table:: Registers
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50584F31
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major in 31:16, minor in 15:0
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE`` datapath enable. 1 ``SOFT_RESET``, write 1 to start, reads 1 until done
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 ``SR_BUSY``. 1 ``ENABLED``. 2 ``SLOT_VALID``, a slot has started since enable
       and since the search's slot alignment.
       3 ``FE_BUSY``, a symbol is on its way from the framer through the FFT.
       8:4 ``QUEUE_COUNT``. 19:16 ``INFLIGHT_COUNT``. 28:24 ``COMP_FIFO_COUNT``
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``COMPLETION``. 1 ``INPUT_OVERFLOW``. 2 ``REB_OVERRUN``. 3 ``AXI_ERROR``. 4 ``LATE``.
       5 ``SEARCH_DONE``. 6 ``SOFT_RESET_DONE``. 7 ``ALIGN_LOST``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit
   * - 0x020
     - ``CARRIER``
     - RW, locked
     - 0x01110003
     - 1:0 ``FFT_SIZE`` (0: 512, 1: 1,024, 2: 2,048, 3: 4,096). 24:16 ``N_RB``, 1 to 273
       with 12 ``N_RB`` at most the FFT size (42, 85, 170 and 273 RBs at most), checked when
       ``CTRL.ENABLE`` is set
   * - 0x024
     - ``F0_PHASE``
     - RW, locked
     - 0
     - Phase word of the carrier frequency, round(2^32 frac(f0 / (N x 30 kHz)))
   * - 0x028
     - ``SSB_CENTER``
     - RW, locked
     - 0
     - 11:0 ``SC``, subcarrier of the SSB centre in the carrier grid, used by the search. 16
       ``HALF``, the SSB lies half a subcarrier (15 kHz) above that subcarrier, for an odd
       k_SSB. The SSB must lie inside the carrier when a search starts
   * - 0x02C
     - ``INGRESS``
     - RW
     - 0x10000001
     - 0 ``DC_ENABLE``. 31:16 ``GAIN``, unsigned with 12 fraction bits
   * - 0x030
     - ``NCO_FREQ``
     - RW
     - 0
     - Signed phase increment per sample of the derotator, 2^32 per turn
   * - 0x034
     - ``TIMING``
     - RW, locked
     - 0
     - 15:0 ``GRID_OFFSET`` in vectors. 24:16 ``BACKOFF`` in samples, see `Symbol timing`_
   * - 0x038
     - ``SLIP``
     - RW
     - 0
     - 0 ``ADVANCE``, 1 ``RETARD``. Write one bit to request, reads 1 while pending
   * - 0x03C
     - ``ABS_SLOT``
     - RW
     - 0
     - Write 14:0, the number of the next slot to start, 0 to 20,479, refused while slots
       are in flight (see `Slot numbering`_). Read 14:0, the slot in
       progress, or 0 before the first slot since reset
   * - 0x040
     - ``DRIFT``
     - RW
     - 0
     - 15:0 signed sampling drift per symbol of normal cyclic prefix (137N/128 samples), in units
       of 2^-16 sample. A slot uses the value in force when its descriptor is dispatched
   * - 0x044
     - ``CHEST``
     - RW
     - 0x8
     - 2:0 ``WIENER_SET``, coefficient set of the frequency interpolator when ``AUTO`` is
       clear. 3 ``AUTO`` (reset 1), the unit chooses the set (see `Unit register windows`_)
   * - 0x048
     - ``NOISE_FLOOR``
     - RW
     - 0x0010
     - 15:0 floor of the noise load, in the format of the noise variance
   * - 0x04C
     - ``LLR_SCALE``
     - RW
     - 0x0100
     - 15:0 unsigned LLR scale with 8 fraction bits
   * - 0x050 to 0x05C
     - ``DROP_COUNT0`` to ``3``
     - RO
     - 0
     - Vectors discarded for a full skew buffer of port n, saturating, cleared at enable
   * - 0x080 to 0x0BC
     - ``DESC_DATA0`` to ``15``
     - RW
     - 0
     - Descriptor staging words, see `Slot descriptor`_
   * - 0x0C0
     - ``DESC_PUSH``
     - WO
     - 
     - Any write pushes the staged descriptor
   * - 0x0C4
     - ``QUEUE_STATUS``
     - RO
     - 0
     - 4:0 entries in the queue. 8 full. 31:16 sequence number of the next push
   * - 0x0D0
     - ``RING_BASE``
     - RW, locked
     - 0
     - 31:6 byte address of the completion ring, whose bits 5:0 read as zero
   * - 0x0D4
     - ``RING_SIZE``
     - RW, locked
     - 0
     - 15:0 number of 64-byte records in the ring, 2 or more
   * - 0x0D8
     - ``RING_WPTR``
     - RO
     - 0
     - 15:0 index of the next record the block writes
   * - 0x0DC
     - ``RING_RPTR``
     - RW
     - 0
     - 15:0 index of the next record firmware reads, below ``RING_SIZE``. A larger value
       never equals the next write index, so the ring never counts as full and records are
       written over unread ones
   * - 0x0E0
     - ``AXI_ERR_ADDR``
     - RO
     - 0
     - Address of the last record whose write response was not OKAY
   * - 0x0E4
     - ``AXI_ERR_CNT``
     - RO
     - 0
     - Records whose write response was not OKAY, saturating
   * - 0x0E8
     - ``LATE_CNT``
     - RO
     - 0
     - Descriptors retired LATE, saturating
   * - 0x0EC
     - ``OVERRUN_CNT``
     - RO
     - 0
     - Descriptors completed with status OVERRUN, saturating
   * - 0x100
     - ``MEAS_INFO``
     - RO
     - 0
     - Latest channel measurement: 14:0 slot, 17:16 occasion, 31:24 signed exponent E
   * - 0x104
     - ``MEAS_COUNT``
     - RO
     - 0
     - 10:0 DMRS REs measured
   * - 0x108 to 0x114
     - ``MEAS_POWER0`` to ``3``
     - RO
     - 0
     - Power sum of antenna n
   * - 0x118, 0x11C
     - ``MEAS_CORR_RE``, ``MEAS_CORR_IM``
     - RO
     - 0
     - Bits 35:4 of the lag correlation, real and imaginary
   * - 0x120, 0x124
     - ``MEAS_NV01``, ``MEAS_NV23``
     - RO
     - 0
     - Noise variance of antennas 0 and 1 (2 and 3), the lower antenna in 15:0
   * - 0x128
     - ``MEAS_NV_EXP``
     - RO
     - 0
     - 7:0 signed exponent of the noise variances
   * - 0x140 to 0x17C
     - Channel estimation window
     - 
     - 
     - Registers of the Wiener set selection, see `Unit register windows`_
   * - 0x180 to 0x1BC
     - Search window
     - 
     - 
     - Registers of the cell search, see `Unit register windows`_
   * - 0x1C0 to 0x1FC
     - Tracking window
     - 
     - 
     - Registers of the frequency and timing loops, see `Unit register windows`_

"Locked" registers can be written only while ``CTRL.ENABLE`` is low, no soft reset is running,
no descriptor is queued or in flight (``STATUS.QUEUE_COUNT`` and ``STATUS.INFLIGHT_COUNT``
both zero) and ``STATUS.FE_BUSY`` is low. A write to a locked register at another time gets
``pslverr`` and changes nothing. The queue and the slots in flight keep the lock because their
descriptors were checked against ``CARRIER`` and their slots are read with the configuration
they started with (see `Disabling the datapath`_). ``FE_BUSY`` keeps it because a symbol whose
transfer to the FFT has begun is finished after a disable with the FFT size it started with.
``FE_BUSY`` is high from the cycle after the framer sets up a symbol's transfer until the
cycle after the FFT's done record of that symbol, so it falls at most 2N plus the FFT latency
plus a few cycles after ``CTRL.ENABLE`` is cleared (about 1,330 cycles at N = 512 and 10,300
at N = 4,096). Firmware that reconfigures the carrier after a disable polls it.

The ``MEAS_*`` registers hold the measurements of the last DMRS occasion that ``pxo_chest``
finished, as its page defines them. The measurements of an occasion whose group holds no PDSCH
symbol can reach them after the descriptor's completion record.

After reset ``pxo_chest`` chooses the coefficient set of each slot itself. Firmware written
for the earlier register map keeps working, because it writes ``CHEST`` with bit 3 clear, which
forces the written set as before. Firmware that never writes ``CHEST`` gets the automatic
choice instead of set 0.
Writing ``RING_BASE`` or ``RING_SIZE`` also sets ``RING_WPTR`` and ``RING_RPTR`` to zero.

Unit register windows
~~~~~~~~~~~~~~~~~~~~~

Three 64-byte windows hold the registers of the Wiener set selection, the cell search and the
tracking loops. An address inside a window that names none of its registers gets ``pslverr``,
like any unmapped address. The registers of each window are listed below as their units are
built.

The channel-estimation window (0x140 to 0x17C) holds the thresholds of the automatic set
choice and the figures of the last choice, which the set selection of the ``pxo_chest`` page
defines. A write to ``SEL_DS_THR`` or ``SEL_SNR_THR`` while it is locked gets ``pslverr``, and
so does a write to a read-only register.

.. list-table:: ``WIN_CHEST`` registers
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x140
     - ``SEL_DS_THR``
     - RW, locked
     - 0xF8D6FCC5
     - 15:0 T_DS for type 1, 31:16 T_DS for type 2, unsigned fractions of 2^16
   * - 0x144
     - ``SEL_SNR_THR``
     - RW, locked
     - 0x000E141D
     - 7:0 T0, 15:8 T1, 23:16 T2, each signed
   * - 0x148
     - ``SEL_STATUS``
     - RO
     - 0
     - 2:0 the last automatic choice, 3 set once a choice has been made since reset or clear,
       4 narrow window, 15:8 m (signed), 30:16 absolute slot of the measured occasion
   * - 0x14C
     - ``SEL_DS_MEAS``
     - RO
     - 0
     - 15:0 p, 31:16 sh
   * - 0x150
     - ``SEL_DS_CORR``
     - RO
     - 0
     - 15:0 c.re, 31:16 c.im, both signed

The status registers change together, one cycle after each automatic choice, which is made
once per processed slot, also while ``CHEST.AUTO`` is clear. The clear at the end of a soft
reset sets them to zero and drops the choice, so the next slot uses set 0, but it keeps the
thresholds.

.. list-table:: Search window
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x180
     - ``SRCH_CTRL``
     - RW
     - 0x0000424C
     - 0 ``START``, write 1 to start a search, reads 1 while it runs. 3:2 ``N_ID2``, 0 to 2
       fixes N_ID(2), 3 allows any. 7:4 ``BURSTS``, 2 to 15. 10:8 ``PERIOD``, SSB period of 5,
       10, 20, 40, 80 or 160 ms for 0 to 5. 11 ``LMAX4``, the band has at most four SSBs.
       15:12 ``MAX_RESTARTS``, the number of returns to acquisition that a search may make
   * - 0x184
     - ``SRCH_THR``
     - RW
     - 0x00000900
     - 15:0 threshold factor of the PSS detector
   * - 0x188
     - ``SRCH_STATUS``
     - RO
     - 0
     - 2:0 ``STATE``: 0 IDLE, 1 ACQUIRE, 2 CONFIRM (bursts and the wait for the slot
       alignment), 3 FOUND, 4 NOT_FOUND, 5 ABORTED. 7:4 ``BURSTS_SEEN``, bursts confirmed so
       far in the current round. 8 ``RATE_ERROR``. 15:12 ``RESTARTS``, returns to acquisition
       so far. A taken ``START`` zeroes every field but ``STATE``
   * - 0x18C
     - ``SRCH_START``
     - RO
     - 0
     - Vector index of the start vector of the current round, at FOUND of the round that
       passed
   * - 0x190
     - ``SRCH_PCI``
     - RO
     - 0
     - 9:0 ``PCI``. 18:16 ``SSB_INDEX``. 19 ``HALF_FRAME``, with ``LMAX4`` the half-frame
       that the PBCH DMRS names. 21:20 ``N_ID2``
   * - 0x194
     - ``SRCH_CFO``
     - RO
     - 0
     - Signed frequency offset in Hz, integer plus fractional part
   * - 0x198
     - ``SRCH_CFO_PARTS``
     - RO
     - 0
     - 2:0 signed hypothesis h (15 kHz steps). 31:16 signed fractional offset in Hz
   * - 0x19C
     - ``SRCH_T_OFF``
     - RO
     - 0
     - 19:0 offset in vectors from ``SRCH_START`` to the next half-frame start
   * - 0x1A0
     - ``SRCH_PSS_AT``
     - RO
     - 0
     - Vector index of the first useful sample of the PSS of the last burst, confirmed or
       predicted
   * - 0x1A4
     - ``SRCH_FRAME``
     - RW
     - 0
     - 9:0 ``SFN``. 16 ``HALF``. Frame and half-frame of the first burst after the search
   * - 0x1A8
     - ``SRCH_SSS_METRIC``
     - RO
     - 0
     - Bits 39:8 of the winning accumulated SSS metric
   * - 0x1AC
     - ``SRCH_PBCH_METRIC``
     - RO
     - 0
     - Bits 31:0 of the winning accumulated PBCH DMRS metric
   * - 0x1B0
     - ``SRCH_ACQ_AT``
     - RO
     - 0
     - Vector index of the first useful sample of the acquired PSS
   * - 0x1B4
     - ``SRCH_ACQ_METRIC``
     - RO
     - 0
     - Bits 42:11 of the acquired PSS metric

The tracking window (0x1C0 to 0x1FC) holds the switches, gains and masks of the frequency
and timing loops and their state. ``pxo_track(enable, fll_bw_hz, dll_bw_hz)`` writes the gains
from ``PXO_TRK_FLL_KP`` and the other conversions of ``include/pxo_regs.h`` and then
``TRK_CTRL``. The loop rules and numerics are those of :doc:`units/pxo_trk`. The window is not
locked while ``CTRL.ENABLE`` is high, so tracking can be switched on and retuned while slots
run. While ``FLL_EN`` is set a write to ``NCO_FREQ`` gets ``pslverr``. While ``DLL_EN`` is set,
or a slip that the loop requested is still pending, a write to ``SLIP`` gets ``pslverr`` and
``DRIFT`` is replaced by the drift of the loop, which is zero once ``DLL_EN`` is clear.
Reserved bits read zero and are ignored on write.

.. list-table:: Tracking window
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x1C0
     - ``TRK_CTRL``
     - RW
     - 0
     - 0 ``FLL_EN``, the CP-correlation FLL steers the NCO. 1 ``DLL_EN``, the DMRS DLL
       requests the window slips and supplies the drift
   * - 0x1C4
     - ``TRK_FLL_GAIN``
     - RW
     - 0
     - 15:0 ``KP`` in 2^-16, 31:16 ``KI`` in 2^-28
   * - 0x1C8
     - ``TRK_DLL_GAIN``
     - RW
     - 0
     - 15:0 ``KP`` in 2^-16, 31:16 ``KI`` in 2^-28 per symbol
   * - 0x1CC
     - ``TRK_CP_THR``
     - RW
     - 0x00000040
     - 7:0 ``THR``, threshold of the normalized CP correlation in 2^-8
   * - 0x1D0
     - ``TRK_DL_SLOTS``
     - RW
     - 0x000FFFFF
     - 19:0, bit j set marks every symbol of the slots with number mod 20 = j as downlink
   * - 0x1D4
     - ``TRK_DL_SPECIAL``
     - RW
     - 0
     - 19:0, bit j set marks the slots with number mod 20 = j as special slots
   * - 0x1D8
     - ``TRK_DL_SYMS``
     - RW
     - 0
     - 13:0, bit l set marks symbol l of a special slot as downlink
   * - 0x1DC
     - ``TRK_DLL_TARGET``
     - RW
     - 0
     - 15:0 signed delay of the channel's centre of gravity after the end of the cyclic prefix
       that the DLL aims at, in 1/256 sample
   * - 0x1E0
     - ``TRK_STATUS``
     - RO
     - 0
     - 15:0 ``LATE``, DMRS measurements that came too late, saturating. 31:16
       ``FLL_UPDATES``, FLL updates modulo 2^16
   * - 0x1E4
     - ``TRK_NCO``
     - RO
     - 0
     - The NCO word of the last load of ``pxo_trk``
   * - 0x1E8
     - ``TRK_TAU``
     - RO
     - 0
     - Signed fractional timing tau of the DLL, in 2^-24 sample
   * - 0x1EC
     - ``TRK_RATE``
     - RO
     - 0
     - Signed rate R_T of the DLL, in 2^-24 sample per symbol

``TRK_STATUS``, ``TRK_NCO``, ``TRK_TAU`` and ``TRK_RATE`` are zeroed by a disable or a
soft-reset clear, together with the loop state. The other registers keep their values.

Register access rules
---------------------

An APB4 access completes in its first access cycle. ``pslverr`` is returned, and the access has
no side effect, in exactly these cases:

- an address that is not in the register map, or not word aligned,
- a write with ``pstrb`` not all ones, or a write to a read-only register,
- a write to a locked register while it is locked,
- a write to ``DESC_PUSH`` while the queue holds 16 descriptors, while a soft reset runs, or
  when the staged descriptor breaks a rule of `Descriptor checks`_,
- a write to ``SLIP`` with both bits set, or while a slip is pending,
- a write to ``NCO_FREQ`` while ``TRK_CTRL.FLL_EN`` is set, and a write to ``SLIP`` while
  ``TRK_CTRL.DLL_EN`` is set or a slip of the timing loop is pending,
- a write to ``RING_SIZE`` of less than 2,
- a write to ``CTRL`` with ``ENABLE`` set and ``SOFT_RESET`` clear, outside a soft reset,
  while ``CARRIER.N_RB`` is 0, above 273 or above N/12 for the FFT size N in ``CARRIER``,
- a write to ``SRCH_CTRL`` that sets ``START`` while the SSB does not lie inside the carrier,
  that is while ``SSB_CENTER.SC`` is below 120 or ``SC`` + 120 + ``HALF`` exceeds
  12 ``CARRIER.N_RB``,
- a write to ``DESC_PUSH`` or ``SLIP`` while a search runs (``SRCH_CTRL.START`` reads 1),
- a write to ``ABS_SLOT`` whose bits 14:0 exceed 20,479, or while a slot is in flight
  (``STATUS.INFLIGHT_COUNT`` not zero),
- a write to ``SRCH_FRAME`` while a slot is in flight,
- a write to ``SRCH_CTRL`` or ``SRCH_THR`` while a search runs, a write to ``SRCH_CTRL`` with
  ``BURSTS`` below 2 or ``PERIOD`` above 5, and a write that sets ``START`` while
  ``CTRL.ENABLE`` is low, a soft reset runs, or the descriptor queue or the in-flight table is
  not empty.

Where a register write and a hardware event meet in one cycle, the outcome is as follows.

.. list-table:: Requests that meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Push and dispatch in the same cycle
     - Both happen. Fullness is judged before the dispatch, so a push to a full queue is refused
       even when an entry leaves in the same cycle
   * - W1C of an ``IRQ_STATUS`` bit in the cycle its event fires
     - The bit stays set
   * - ``RING_RPTR`` write while a record is in flight
     - Allowed. The record in flight keeps its slot, and the ring-full test uses the new value
       from the next cycle on
   * - ``ABS_SLOT`` write in the cycle a slot starts
     - The starting slot takes the old next number, and the written value is used for the slot
       after it
   * - ``ABS_SLOT``, ``SRCH_FRAME`` or locked-register write in the cycle the last slot in
       flight completes
     - Refused. The in-flight count (and for a locked register the queue count) of the access
       cycle decides, as ``STATUS`` shows it in that cycle
   * - Locked-register write in the cycle ``STATUS.FE_BUSY`` falls
     - Refused, because ``FE_BUSY`` of the access cycle decides
   * - ``CTRL`` write that clears ``ENABLE`` while slots are in flight
     - See `Disabling the datapath`_
   * - ``CTRL`` write while a soft reset runs
     - ``ENABLE`` keeps its value until the end of the soft reset clears it, and a second
       ``SOFT_RESET`` is ignored
   * - ``RING_BASE`` or ``RING_SIZE`` write while a record is in flight (possible while the
       datapath is disabled)
     - The record is written to its old address. Its response advances ``RING_WPTR`` from the
       new value zero, unless it arrives in the cycle of the write, when both pointers stay zero
   * - ``CTRL`` write that sets ``ENABLE`` in the cycle a vector is discarded
     - ``DROP_COUNTn`` is cleared and the discarded vector is not counted
   * - Any register access while a soft reset runs
     - Served normally, except pushes and search starts, which are refused
   * - ``SLIP`` request in the cycle a symbol starts
     - Applied at the following symbol boundary

Cell search
-----------

A search finds the cell, its timing and its frequency offset while slot processing is stopped.
Firmware sets ``CARRIER`` and ``SSB_CENTER`` (the carrier subcarrier of subcarrier 120 of the
SSB), enables the datapath, and writes ``SRCH_CTRL`` with ``START``, the number of bursts, the
SSB period, the N_ID(2) selection and the number of restarts. The samples must then arrive at the carrier's real rate,
one vector per 3 x 4,096/N clocks, because the PSS correlator works on a fixed number of clocks
per sample. Bursts in the feed are allowed only within the bound of the ``pxo_pss`` page. The
search runs in rounds. A round accepts the strongest PSS detection of one full period, which
sets timing and frequency, and each later burst is predicted one period ahead, confirmed by
its PSS and transformed on the corrected grid. A burst that is not confirmed is skipped, so a
round of B bursts accumulates up to B - 1 SSBs. A round ends ``FOUND`` only when its SSS and
PBCH DMRS metrics both pass their checks. A round that fails them is
rejected, and while fewer than ``MAX_RESTARTS`` returns have been made the search goes back to
acquisition with that timing and N_ID(2) excluded from the next round (and from every later
round after a second rejection), so a false acquisition costs time rather than giving a wrong
cell. A round whose acquisition window holds no detection also returns to acquisition while
fewer than ``MAX_RESTARTS`` returns have been made, with the exclusion list unchanged. A search lasts at most (R + 1)(B + 3) + 1 periods from the start vector of its first
round, with R = ``MAX_RESTARTS``, the last one being the wait for the slot alignment of a
found cell.

At the end ``SRCH_STATUS.STATE`` is FOUND or NOT_FOUND and ``IRQ_STATUS.SEARCH_DONE`` is set.
FOUND gives the PCI, the SSB index, the frequency offset and the timing in the search window,
and leaves the symbol grid on the cell's true symbol numbers and the NCO corrected by the whole
offset of ``SRCH_CFO`` (15 kHz steps and fractional part) from the final grid restart on. The result
values are defined in :doc:`units/pxo_sss`. The grid restarts and NCO loads of the search are
defined in :doc:`units/pxo_sss` and :doc:`units/pxo_trk`. The search ends NOT_FOUND when its last allowed round
holds no detection in its acquisition window (one period) or fails its end checks (no burst confirmed and processed, or an SSS or PBCH DMRS metric that does not stand
out from the other hypotheses), and its result registers read zero. A found cell ends the
search only at the slot alignment, so ``SEARCH_DONE`` comes with the slot counter aligned.
Slots that start during the search carry provisional numbers, but no descriptor can be pushed
before the counter is aligned, so the first slot that firmware can describe carries an aligned
number.

An SSB whose subcarriers lie half a subcarrier off the carrier grid (an odd k_SSB, which
counts 15 kHz subcarriers in FR1) is described by ``SSB_CENTER`` set to the carrier subcarrier
15 kHz below SSB subcarrier 120 and ``SSB_CENTER.HALF`` set. The search then shifts the NCO by
15 kHz from ``SRCH_START`` on, so the SSB is searched and transformed on the carrier grid, and
takes the shift out again at the slot alignment of a found cell, or before a search without a
cell ends. The shift is not part of ``SRCH_CFO``, and no slot that firmware can give a
descriptor is processed with it.

The absolute slot counter is aligned from the SSB index and ``SRCH_FRAME``. The first slot that
starts after the search is the slot after the one holding the first SSB after the search, and
it takes number (20 ``SFN`` + 10 ``HALF`` + floor(``SSB_INDEX`` / 2) + 1) mod 20,480. A write of
``SRCH_FRAME`` while the status is FOUND realigns the counter in the next cycle, counting the
slots that have started since. The first load costs no slot, and a ``SRCH_FRAME`` write
renumbers the slots with the consequences given in `Slot numbering`_ and is refused while a
slot is in flight.

.. list-table:: Search requests that meet other events
   :header-rows: 1

   * - Case
     - Outcome
   * - ``START`` while descriptors are queued or slots are in flight
     - ``pslverr``, no search. Firmware must let the slots complete or soft-reset first
   * - ``DESC_PUSH`` while a search runs
     - ``pslverr``, nothing queued
   * - ``START`` while ``TRK_CTRL.FLL_EN`` is set and an FLL load is still open
     - The search is running from the write on (``SRCH_CTRL.START`` reads 1, the loops hold),
       but ``pxo_pss`` starts only in the cycle after the load's vector has left the ingress,
       so ``SRCH_START`` is the first multiple of N at or after that vector plus 33. Firmware
       need not clear ``FLL_EN`` first
   * - ``SLIP`` write while a search runs
     - ``pslverr``, no slip. A slip requested before the search started is still applied at
       the next symbol boundary
   * - ``CTRL.ENABLE`` cleared while a search runs
     - The search stops at once with STATE ABORTED, no ``SEARCH_DONE``, result registers zero
   * - Soft reset while a search runs
     - The search stops in the first clear cycle of the soft reset with STATE ABORTED, no
       ``SEARCH_DONE``, result registers zero. The search configuration registers keep their
       values, and the NCO returns to ``NCO_FREQ``. A search that ends during the drain keeps
       its outcome
   * - Hardware reset while a search runs
     - Every search register returns to its reset value, STATE IDLE
   * - Samples faster than the real rate, or bunched beyond the bound of :doc:`units/pxo_pss`
     - ``SRCH_STATUS.RATE_ERROR``, the search ends NOT_FOUND with ``SEARCH_DONE``
   * - ``SRCH_FRAME`` write while slots are in flight
     - ``pslverr``, the counter and ``SRCH_FRAME`` keep their values
   * - ``SRCH_FRAME`` write in the cycle a slot starts, or in the cycle before
     - The starting slot takes the old number, and the slot after it follows the new value
   * - ``SRCH_FRAME`` write in the cycle of the slot alignment
     - The alignment uses the written value
   * - ``SRCH_CTRL`` write with ``START`` in the last cycle of a search
     - ``pslverr``, because the search still runs in that cycle. ``SRCH_STATUS`` shows the end
       from the next cycle, one cycle before ``IRQ_STATUS.SEARCH_DONE`` is set, and a ``START``
       in that cycle or later is taken
   * - ``NCO_FREQ`` write after a search
     - Taken by the register, but the search's NCO word stays in force until the next search,
       a disable or a soft reset

Slot descriptor
---------------

A descriptor describes one PDSCH reception in one slot. Firmware writes the sixteen staging
words and then writes ``DESC_PUSH``. The staging words keep their values, so consecutive
descriptors need only the words that change. Word k holds bits 32k+31 to 32k of
``slot_desc_t``. Reserved bits must be written as zero and are ignored.

.. list-table:: Descriptor fields
   :header-rows: 1
   :widths: 8 10 22 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 14:0
     - ``abs_slot``
     - Absolute slot number, SFN x 20 + slot, 0 to 20,479
   * - 0
     - 23:16
     - ``tag``
     - Returned in the LLR stream and the completion record
   * - 0
     - 24
     - ``time_mode``
     - 0 HOLD, 1 INTERP. INTERP interpolates the channel between the occasions on either side
       of each symbol group, see `INTERP latency`_
   * - 1
     - 8:0
     - ``rb_start``
     - First RB of the allocation in the carrier
   * - 1
     - 24:16
     - ``rb_count``
     - Number of RBs, 1 to 273
   * - 2
     - 3:0
     - ``sym_start``
     - First PDSCH symbol, 0 to 13
   * - 2
     - 7:4
     - ``sym_count``
     - Number of PDSCH symbols, 1 to 14
   * - 2
     - 10:8
     - ``layers``
     - Number of layers, 1 to 4
   * - 2
     - 13:12
     - ``qam``
     - 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM
   * - 2
     - 16
     - ``dmrs_type``
     - DMRS configuration type, 0 type 1, 1 type 2
   * - 2
     - 17
     - ``dmrs_double``
     - Double-symbol DMRS
   * - 2
     - 21:20
     - ``cdm_no_data``
     - Number of CDM groups without data, 1 to 3
   * - 2
     - 25:24
     - ``prg_size``
     - 0 two RBs, 1 four RBs, 2 wideband. 3 is reserved and refused
   * - 2
     - 28
     - ``n_scid``
     - DMRS scrambling identity selector
   * - 3
     - 13:0
     - ``dmrs_sym_mask``
     - Bit l set for every DMRS symbol l, both symbols of a double-symbol occasion
   * - 3
     - 29:16
     - ``ssb_sym_mask``
     - Bit l set for every symbol that carries the SSB
   * - 4
     - 15:0
     - ``port[3:0]``
     - Four 4-bit DMRS ports, layer v uses antenna port 1000 + ``port[v]``. The ports of
       layers from ``layers`` up are ignored
   * - 4
     - 31:16
     - ``n_id``
     - DMRS scrambling identity N_ID for the selected ``n_scid``
   * - 5
     - 8:0
     - ``ssb_rb_start``
     - First RB overlapping the SSB
   * - 5
     - 20:16
     - ``ssb_rb_count``
     - RBs overlapping the SSB, 0 for none
   * - 6
     - 12:0
     - ``ref_rb``
     - Signed offset of carrier RB 0 from the DMRS reference point (see below)
   * - 7 + 2p
     - 8:0
     - ``rm[p].rb_start``
     - First RB of rate-matching pattern p
   * - 7 + 2p
     - 24:16
     - ``rm[p].rb_count``
     - Number of RBs the pattern spans
   * - 7 + 2p
     - 28:25
     - ``rm[p].rb_period``
     - The pattern applies to every ``rb_period``-th RB from ``rb_start``, 1 to 15. A period
       of 0 is treated as 1
   * - 7 + 2p
     - 31
     - ``rm[p].enable``
     - Pattern enable
   * - 8 + 2p
     - 11:0
     - ``rm[p].sc_mask``
     - Bit i set for subcarrier i of every RB the pattern applies to
   * - 8 + 2p
     - 29:16
     - ``rm[p].sym_mask``
     - Bit l set for every symbol the pattern applies to

The DMRS sequence of TS 38.211 section 7.4.1.1.2 is indexed from a reference RB. For a PDSCH
scheduled with a common search space it is common RB 0, so ``ref_rb`` is the common RB index of
carrier RB 0. For a PDSCH of SIB1 scheduled in CORESET 0 it is the lowest RB of CORESET 0, so
``ref_rb`` is minus the carrier RB index of that RB. The sequence element used on carrier RB r
is then counted from RB r + ``ref_rb``, which must not be negative for an allocated RB.

The SSB and rate-matching fields only remove REs of the allocation. Their RB ranges may
extend past the allocation or the carrier, an ``rb_count`` of 0 marks no RB, and bits of
``ssb_sym_mask`` and ``rm[p].sym_mask`` for symbols outside the PDSCH symbols have no effect.

Descriptor checks
~~~~~~~~~~~~~~~~~

A push is refused with ``pslverr`` unless the staged descriptor meets every rule below, with
``N_RB`` from ``CARRIER``.

- ``abs_slot`` is at most 20,479.
- ``layers`` is 1 to 4, ``rb_count`` is at least 1 and ``rb_start + rb_count`` is at most
  ``N_RB``.
- ``sym_count`` is at least 1 and ``sym_start + sym_count`` is at most 14.
- ``dmrs_sym_mask`` is not zero, lies inside the PDSCH symbols and forms at most four
  occasions. With ``dmrs_double`` every occasion holds two adjacent symbols, and there are at
  most two occasions, as TS 38.211 section 7.4.1.1.2 allows.
- ``cdm_no_data`` is 1 or 2 for type 1 and 1 to 3 for type 2.
- Each used ``port[v]`` (v below ``layers``) is below 8 for type 1 and below 12 for type 2,
  its CDM group is below ``cdm_no_data``, ports with a time-domain cover (4 and up for type
  1, 6 and up for type 2) need ``dmrs_double``, and the used ports are all different.
- ``ref_rb + rb_start`` is not negative.
- ``prg_size`` is 0, 1 or 2.

Descriptor ordering and dispatch
--------------------------------

The queue holds 16 descriptors by value. Slots are compared modulo 20,480 with a half-range
rule: slot a is later than slot b when (a - b) mod 20,480 lies in 1 to 10,239.

When a slot starts, the head of the queue is examined, one descriptor per cycle.

- A descriptor for that slot is dispatched. It takes a free entry of the eight-entry
  in-flight table, and its slot is processed.
- A descriptor for a later slot waits at the head.
- A descriptor for an earlier slot, one for this slot that finds no free in-flight entry, or
  one for a slot in a stale ring half after a renumbering (see `Slot numbering`_), is retired
  with status ``LATE``. The next descriptor is then examined.

A descriptor that reaches the head while its slot is in progress is dispatched if the first
DMRS symbol of that slot, by its own ``dmrs_sym_mask``, has not yet been written to the
resource-element buffer. Otherwise it is retired ``LATE``. A descriptor retired ``LATE``
produces no LLRs.

Every pushed descriptor produces exactly one completion record, in push order, unless a soft
reset discards it. Every descriptor that is not ``LATE`` produces exactly its LLR count, even
when its data is marked bad.

Slot numbering
~~~~~~~~~~~~~~

The slot counter is renumbered when ``ABS_SLOT`` is written, or when a ``SRCH_FRAME`` write
after a found cell loads it, once a slot has started since the last hardware reset, soft reset
or search alignment. Both writes are refused with ``pslverr`` while a slot is in flight, so a
renumbering never meets a slot that is being read. Queued descriptors stay queued and are
compared with the new numbers.

The search's own load at its slot alignment is not a renumbering. No slot is in flight during
a search, and the load empties the bookkeeping of the resource-element buffer, so the buffer
counts as empty, as after a reset. ``STATUS.SLOT_VALID`` reads 0 from the alignment until the
first aligned slot starts, because the slot in progress then has no number of the new
numbering. Descriptors pushed at ``SEARCH_DONE`` wait in the queue until then. The first
aligned slot and the one after it are processed as usual, so a descriptor for the first
aligned slot is dispatched when that slot starts.

The resource-element buffer still holds the last slots numbered the old way, and one of their
numbers can equal, or count as later than, a new slot's number. A reader would then take those
symbols for the new slot's. To avoid this, the two ring halves (even and odd slot numbers) are
tracked separately:

- The slot start that takes the renumbered value X marks both halves stale, unless both
  halves are clean and X is later than the slot in progress c by 1 to 8,191 slots
  ((X - c) mod 20,480 from 1 to 8,191). Every symbol the buffer can then hold is earlier than
  X and X + 1, so the halves stay clean.
- Any other slot start marks the half of the slot that just ended clean again when that slot
  ran whole. It did when ``STATUS.SLOT_VALID`` reads 1 in the cycle of this start, because the
  ended slot then started while the datapath was enabled and it stayed enabled.
- A hardware reset, a soft reset or the search's slot alignment marks both halves clean,
  because the buffer is then empty.

A descriptor whose slot number falls in a stale half is retired ``LATE`` when it reaches the
head in its slot. After a renumbering that marks the halves stale, with the datapath enabled
throughout, the descriptors of slots X and X + 1 are therefore retired ``LATE`` and slot X + 2
is the first that is processed. A renumbering forward by less than 8,192 slots while both
halves are clean costs no slot. A write accepted before the cycle of the first slot start after
a reset, a soft reset or the search's slot alignment renumbers nothing and costs no slot
either.

Buffer lifetime and overruns
----------------------------

The resource-element buffer keeps the symbols of the last two slots. Symbol l of a slot is
overwritten when the slot two later writes its own symbol l, so a descriptor's data stay
readable for 28 symbols after they are written. The back end serves the descriptors of a slot
one after the other. At full load, with two or three PDSCHs sharing the carrier and the LLR
sink ready 70% of cycles, the last descriptor of a slot reads its first symbol at most 25.5
symbols (HOLD) or 27.3 symbols (INTERP) after that symbol was written, so every descriptor
completes ``OK``.

When the sink holds ``tready`` low long enough, the front end goes on and overwrites symbols
that a descriptor has not finished reading. The block never stalls the front end and never
drops the descriptor. It completes with status ``OVERRUN``, streams its full LLR count, whose
values are then not defined, and ``IRQ_STATUS.REB_OVERRUN`` is set. While the sink is stalled
the block holds 34 beats, and a descriptor whose LLRs fit in them, with those streamed before
it since the hold began, completes ``OK`` under any hold (see the forcing of an overrun in
:doc:`units/pxo_reb`). A slot of a single descriptor with fewer than 560 LLRs therefore always
completes ``OK``. For the others, the block stops reading in the symbol l that holds the first
resource element beyond the 34 beats. A sink held low from before a slot's first LLR until the
slot two later has started to write symbol l, which it has once the symbol after l has arrived,
gives ``OVERRUN`` to every descriptor of the slot that still had a resource element to read in
symbol l or an earlier symbol. A sink that resumes earlier can leave these descriptors ``OK``
or ``OVERRUN``. A later descriptor whose resource elements all lie after symbol l, and every
later slot, completes ``OK`` or ``OVERRUN`` depending on when the sink resumes.

The in-flight table has eight entries. Because a slot's descriptors stay in flight into the
next slot, up to three descriptors per slot find a free entry at full load in HOLD. In the
worst INTERP case a slot's descriptors can stay in flight into the slot two later, and the third
descriptor of that slot can then be retired ``LATE``.

LLR stream
----------

Each dispatched descriptor produces one stream of LLRs, the slots in dispatch order. Resource
elements are visited symbol by symbol from ``sym_start``, and in each symbol by ascending
subcarrier over the allocated RBs. An RE is skipped when it is a DMRS RE of a CDM group without
data, lies in the SSB RBs of an SSB symbol, or is marked by an enabled rate-matching pattern.
For every remaining RE, the LLRs of layer 0 come first, then those of layer 1 and so on, and
within a layer the Qm LLRs in the bit order of TS 38.211 section 5.1 (b(0) first). LLRs are
packed into beats without gaps, LLR j of the slot in byte j mod 16 of beat floor(j / 16).

An LLR is a signed 8-bit value from -127 to 127. A positive value means bit 0 is more likely.

``tuser`` carries the descriptor tag in every beat, and bit 9 marks the first beat of a slot.
The last beat of a slot has ``tlast`` high, and its ``tkeep`` has ones in the low bytes that
carry LLRs. Every other beat has ``tkeep`` all ones. A slot without a single data RE sends one
beat with ``tkeep`` zero, ``tlast`` high and bit 9 set, and its record has an LLR count of 0. A
slot whose stream is cut by a soft reset ends with one extra beat that has ``tkeep`` zero,
``tlast`` high and the abort bit 8 set.

The stream follows AXI4-Stream rules. Once ``tvalid`` is high, it and every other signal stay
constant until ``tready`` is sampled high. The sink may hold ``tready`` low for any time, and the
block then stops the back end but never the front end, so a long stall leads to an overrun.

INTERP latency
~~~~~~~~~~~~~~

In INTERP mode no LLR of a symbol group leaves before the group's later occasion has been
estimated. The 60 us latency target applies to HOLD mode only. With DMRS at symbols 2 and 11
and PDSCH symbols 2 to 13, group 0 (symbols 2 to 11) waits for occasion 11, and symbols 12 and
13 follow it in the stream, so every LLR of the slot leaves after occasion 11 and the LLR port
sets the latency. At 273 RBs of four layers of 256QAM with a sink ready 70% of cycles,
``make load-interp`` measured the slot's last LLR 267 to 302.76 us (at most 111,596 clocks)
after the slot's last sample, over 40 slots with DMRS at 2 and 11 or at 2-3 and 10-11.

Completion record
-----------------

Each record is 64 bytes, written as one burst of four 128-bit beats to
``RING_BASE + 64 x RING_WPTR``. Word k of the record is bits 32k+31 to 32k of ``comp_rec_t``
and is stored little-endian at byte offset 4k. Records are written in push order.

.. list-table:: Completion record fields
   :header-rows: 1
   :widths: 8 10 22 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``tag``
     - Descriptor tag
   * - 0
     - 11:8
     - ``status``
     - 0 OK, 1 LATE, 2 OVERRUN, 3 INPUT_ERROR
   * - 0
     - 14:12
     - ``layers``
     - Layer count of the descriptor
   * - 0
     - 30:16
     - ``abs_slot``
     - Slot number of the descriptor
   * - 1
     - 31:0
     - ``llr_count``
     - LLRs streamed for the slot
   * - 2
     - 15:0
     - ``re_count``
     - Resource elements demapped
   * - 2
     - 31:16
     - ``fft_sat_count``
     - Saturated FFT outputs in the PDSCH symbols of the slot, saturating
   * - 3
     - 15:0
     - ``clamp_count``
     - Weight sets flagged for a lost rank (a pivot clamped or within its rounding bound,
       see :doc:`units/pxo_mmse`), saturating
   * - 4
     - 15:0
     - ``residual_cfo``
     - Signed residual CFO in Hz from the DMRS of slot ``abs_slot`` - 2 (see
       :doc:`units/pxo_trk`), zero while tracking is disabled
   * - 4
     - 31:16
     - ``timing_error``
     - Signed timing error in 1/256 sample from the DMRS of slot ``abs_slot`` - 2, zero while
       tracking is disabled
   * - 5 to 8
     - 31:0
     - ``sinr_sum[v]``
     - Sum over the demapped REs of the post-equalization SINR of layer v, unsigned with 4
       fraction bits. Divide by ``re_count`` for the mean
   * - 9
     - 15:0
     - ``seq``
     - Push sequence number of the descriptor
   * - 10 to 15
     - 
     - reserved
     - Zero

Status priority is LATE, then OVERRUN, then INPUT_ERROR. A LATE record has zero counts.

The block writes a record only when ``RING_SIZE`` is at least 2 and the ring is not full, that
is when (``RING_WPTR`` + 1) mod ``RING_SIZE`` differs from ``RING_RPTR``. At most one burst is
outstanding. ``RING_WPTR`` advances when the write response arrives, whatever its value, and
``IRQ_STATUS.COMPLETION`` is set at the same time. A response other than OKAY is not retried,
its address goes to ``AXI_ERR_ADDR``, ``AXI_ERR_CNT`` counts it and ``IRQ_STATUS.AXI_ERROR`` is
set. While the ring is full, records wait in a 16-entry FIFO. When that FIFO is full, no
in-flight entry is freed, so the back end stops once it has finished the descriptors in the
in-flight table, and descriptors of later slots find no free entry and are retired ``LATE``.

Errors
------

.. list-table:: Error outcomes
   :header-rows: 1

   * - Condition
     - Outcome
   * - Skew buffer full on a sample port
     - Vector discarded on all ports, ``DROP_COUNTn``, ``INPUT_OVERFLOW`` interrupt, slot status
       ``INPUT_ERROR``
   * - FFT writes a symbol that a descriptor has not finished reading (a slot two later
       arrives at its place)
     - The write goes ahead. Every descriptor that still needed the symbol keeps its LLR count
       and completes with status ``OVERRUN``, and ``REB_OVERRUN`` is raised. Descriptors of the
       same slot that had finished reading the symbol are not affected
   * - Descriptor for a past slot, past its cut-off, or without a free in-flight entry
     - Status ``LATE``, no LLRs, ``LATE`` interrupt
   * - Bad register access, locked register, push to a full queue
     - ``pslverr``, no side effect
   * - Write response not OKAY
     - Record not retried, ring pointer advances, ``AXI_ERR_ADDR``, ``AXI_ERROR`` interrupt
   * - Completion ring full
     - Records wait in a 16-entry FIFO, then the back end stalls
   * - FFT output saturation, flagged MMSE weight set
     - Counted in the completion record

Disabling the datapath
----------------------

Clearing ``CTRL.ENABLE`` stops the sample intake at once. No slot starts, no descriptor is
dispatched, and queued descriptors stay in the queue. The framer drops the symbol it is writing,
which is then never written to the resource-element buffer and has no done record. A symbol
whose transfer to the FFT has begun is sent in full, transformed and written to the buffer with
its done record, exactly as if ``ENABLE`` had stayed high. Only a soft reset cuts that transfer.
``STATUS.FE_BUSY`` stays high, and the locked registers stay locked, until that symbol's done
record.

Slots in flight are not aborted. The back end goes on with them, and they keep the values of
the locked registers they started with, because every locked register stays locked until the
queue and the in-flight table are empty, whatever ``ENABLE`` reads. The registers that are not
locked (``CHEST``, ``NOISE_FLOOR``, ``LLR_SCALE``, ``DRIFT`` and the front-end settings) can
change under them as at any other time.

- A slot whose symbols had all reached the buffer completes as usual, with its LLRs and its
  record.
- A slot that still needs a symbol that never arrived stays in flight, and so does every slot
  dispatched after it. If the datapath is enabled again, the symbol's ring position is later
  written by the slot two later, the slot is reported as overrun and it completes with status
  ``OVERRUN`` and its full LLR count. Slots behind it can overrun as well. A soft reset
  discards it instead, and that is the only way to empty the table without enabling again.

The completion records of the slots that complete are written while the datapath is disabled.
To stop cleanly, stop pushing, wait until ``STATUS.QUEUE_COUNT`` and ``STATUS.INFLIGHT_COUNT``
read zero, and then clear ``ENABLE``. Otherwise soft-reset.

Soft reset
----------

Writing 1 to ``CTRL.SOFT_RESET`` drains the datapath and then clears it. The bit reads 1, and
``STATUS.SR_BUSY`` is high, until the clear is done. APB stays live throughout. The steps are:

1. Pushes are refused from the cycle after the write.
2. If an LLR beat is waiting, it is held until the sink takes it. If a slot's stream is open,
   it is closed by one beat with ``tkeep`` zero, ``tlast`` high and the abort flag.
3. The AXI4 master completes the burst it has issued, if any, and collects its response.
   Records not yet issued are discarded.
4. For two cycles the datapath, the descriptor queue, the in-flight table and the completion
   FIFO are cleared. The sample ports hold ``tready`` low during these two cycles.
5. ``CTRL.ENABLE`` and ``CTRL.SOFT_RESET`` read 0, and ``IRQ_STATUS.SOFT_RESET_DONE`` is set.

Configuration registers, counters, the ring registers and ``IRQ_ENABLE`` keep their values.
Slots that had not completed produce no record. After a soft reset firmware enables the
datapath again, and the grid restarts from ``GRID_OFFSET`` as after a hardware reset.
