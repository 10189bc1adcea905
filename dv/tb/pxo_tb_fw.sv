// Firmware calls over APB4

module pxo_tb_fw
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam logic [APB_ADDR_W-1:0] RegTrkFllGain = REG_WIN_TRK + 12'h4;
  localparam logic [APB_ADDR_W-1:0] RegTrkDllGain = REG_WIN_TRK + 12'h8;

  // Loop gain per Hz and per Hz squared of the register header
  localparam real TrkFllKpPerHz = 6.2350222;
  localparam real TrkFllKiPerHz2 = 1.2148594;
  localparam real TrkDllKpPerHz = 87.381333;
  localparam real TrkDllKiPerHz2 = 17.043521;
  localparam int unsigned SrchRestartsReset = 4;

  // Shadow of what firmware has written
  slot_desc_t  staged;
  bit          staged_valid;
  int unsigned fft_code;
  int unsigned n_rb;
  int unsigned grid_offset;
  int unsigned next_slot;
  logic [31:0] ring_base;
  int unsigned ring_size;
  int unsigned pushes;
  int unsigned refused;
  int unsigned srch_restarts;

  initial begin
    staged = '0;
    staged_valid = 1'b0;
    fft_code = 3;
    n_rb = 273;
    grid_offset = 0;
    next_slot = 0;
    ring_base = '0;
    ring_size = 0;
    pushes = 0;
    refused = 0;
    srch_restarts = SrchRestartsReset;
  end

  // Carrier: FFT points, subcarrier spacing, RBs, receive antennas and f0 in Hz
  task automatic pxo_carrier(input int unsigned fft, input int unsigned scs_khz,
                             input int unsigned rbs, input int unsigned n_rx, input real f0_hz);
    int unsigned code;
    real         ratio;
    real         word;
    logic [31:0] f0_phase;

    // Refuse what the block does not support
    if (scs_khz != 30) begin
      $fatal(1, "FAIL fw: pxo_carrier with %0d kHz subcarrier spacing, the block supports 30 kHz only",
             scs_khz);
    end
    if (n_rx != 4) begin
      $fatal(1, "FAIL fw: pxo_carrier with %0d receive antennas, the block has four", n_rx);
    end
    code = 4;
    for (int k = 0; k < 4; k++) begin
      if (fft_points(k) == fft) begin
        code = k;
      end
    end
    if (code == 4) begin
      $fatal(1, "FAIL fw: pxo_carrier with a %0d-point FFT, the block supports 512 to 4,096", fft);
    end
    if (rbs < 1 || 12 * rbs > fft) begin
      $fatal(1, "FAIL fw: pxo_carrier with %0d RB, which a %0d-point FFT cannot hold", rbs, fft);
    end
    if (f0_hz < 0.0) begin
      $fatal(1, "FAIL fw: pxo_carrier with a negative carrier frequency");
    end

    // Phase word round(2^32 frac(f0 / (N x 30 kHz)))
    ratio = f0_hz / (real'(fft) * 30.0e3);
    ratio = ratio - $floor(ratio);
    word = $floor(ratio * 4294967296.0 + 0.5);
    f0_phase = word >= 4294967296.0 ? 32'h0 : 32'(longint'(word));
    apb.write(REG_CARRIER, (32'(rbs) << 16) | 32'(code));
    apb.write(REG_F0_PHASE, f0_phase);
    fft_code = code;
    n_rb = rbs;
    $display("fw: carrier fft %0d, %0d kHz, %0d RB, %0d antennas, f0 %0.0f Hz (F0_PHASE %08h)",
             fft, scs_khz, rbs, n_rx, f0_hz, f0_phase);
  endtask

  // SSB centre subcarrier of the carrier grid, HALF for an SSB half a subcarrier above it
  task automatic pxo_ssb_center(input int unsigned subcarrier, input bit half);
    apb.write(REG_SSB_CENTER, 32'(subcarrier & 12'hFFF) | (32'(half) << 16));
  endtask

  // Loops: gains from the loop bandwidths by the rule of the register header, then TRK_CTRL
  function automatic logic [15:0] trk_gain(input real value);
    if (value <= 0.0) begin
      return 16'd0;
    end
    if (value >= 65535.0) begin
      return 16'hFFFF;
    end
    return 16'(int'($floor(value + 0.5)));
  endfunction

  task automatic pxo_track(input bit enable, input real fll_bw_hz, input real dll_bw_hz);
    logic [15:0] kp_f;
    logic [15:0] ki_f;
    logic [15:0] kp_t;
    logic [15:0] ki_t;
    logic [31:0] ctrl;
    if (fll_bw_hz < 0.0 || dll_bw_hz < 0.0) begin
      $fatal(1, "FAIL fw: pxo_track with a negative loop bandwidth");
    end
    kp_f = trk_gain(TrkFllKpPerHz * fll_bw_hz);
    ki_f = trk_gain(TrkFllKiPerHz2 * fll_bw_hz * fll_bw_hz);
    kp_t = trk_gain(TrkDllKpPerHz * dll_bw_hz);
    ki_t = trk_gain(TrkDllKiPerHz2 * dll_bw_hz * dll_bw_hz);
    ctrl = enable ? {30'd0, dll_bw_hz > 0.0, fll_bw_hz > 0.0} : 32'd0;
    apb.write(RegTrkFllGain, {ki_f, kp_f});
    apb.write(RegTrkDllGain, {ki_t, kp_t});
    apb.write(REG_WIN_TRK, ctrl);
    $display("fw: track %s, FLL %0.1f Hz (KP %0d KI %0d), DLL %0.1f Hz (KP %0d KI %0d)",
             enable ? "on" : "off", fll_bw_hz, kp_f, ki_f, dll_bw_hz, kp_t, ki_t);
  endtask

  task automatic pxo_ingress(input bit dc_enable, input logic [15:0] gain,
                             input logic [31:0] nco_freq);
    apb.write(REG_INGRESS, {gain, 15'd0, dc_enable});
    apb.write(REG_NCO_FREQ, nco_freq);
  endtask

  task automatic pxo_timing(input int unsigned offset, input int unsigned backoff);
    apb.write(REG_TIMING, (32'(backoff & 9'h1FF) << 16) | 32'(offset & 16'hFFFF));
    grid_offset = offset;
  endtask

  task automatic pxo_abs_slot(input int unsigned slot);
    apb.write(REG_ABS_SLOT, 32'(slot));
    next_slot = slot;
  endtask

  task automatic pxo_ring(input logic [31:0] base, input int unsigned size);
    apb.write(REG_RING_BASE, base);
    apb.write(REG_RING_SIZE, 32'(size));
    ring_base = base & 32'hFFFF_FFC0;
    ring_size = size;
    sb.ring_restart();
  endtask

  // Write the staging words that differ from what is staged
  task automatic pxo_stage(input slot_desc_t desc);
    for (int k = 0; k < DESC_WORDS; k++) begin
      if (!staged_valid || desc_word(desc, k) != desc_word(staged, k)) begin
        apb.write(REG_DESC_DATA0 + 12'(4 * k), desc_word(desc, k));
      end
    end
    staged = desc;
    staged_valid = 1'b1;
  endtask

  // Push the staged descriptor and return its sequence number
  task automatic pxo_push(input bit expect_err, output int unsigned seq);
    logic [31:0] prior;
    logic [31:0] later;
    apb.read(REG_QUEUE_STATUS, prior);
    apb.write_expect(REG_DESC_PUSH, 32'h1, expect_err);
    apb.read(REG_QUEUE_STATUS, later);
    seq = prior[31:16];
    if (later[31:16] != (expect_err ? prior[31:16] : 16'(prior[31:16] + 1))) begin
      $fatal(1, "FAIL fw: push sequence %0d after %s push, was %0d", later[31:16],
             expect_err ? "a refused" : "an accepted", prior[31:16]);
    end
    if (expect_err) begin
      refused++;
    end else begin
      pushes++;
    end
  endtask

  // One slot descriptor: stage, push, expect it accepted
  task automatic pxo_slot(input slot_desc_t desc, output int unsigned seq);
    pxo_stage(desc);
    pxo_push(1'b0, seq);
    $display("fw: pushed seq %0d %s", seq, desc_string(desc));
  endtask

  task automatic pxo_slot_refused(input slot_desc_t desc, input string why);
    int unsigned seq;
    pxo_stage(desc);
    pxo_push(1'b1, seq);
    $display("fw: push refused as expected (%s)", why);
  endtask

  // Enable the datapath and start the samples
  task automatic pxo_enable();
    apb.write(REG_CTRL, 32'h1);
    ant.start();
    $display("fw: datapath enabled");
  endtask

  task automatic pxo_disable();
    apb.write(REG_CTRL, 32'h0);
    ant.stop();
  endtask

  // Start a soft reset without waiting for it
  task automatic pxo_soft_reset_start();
    apb.write(REG_CTRL, 32'h2);
    $display("fw: soft reset started");
  endtask

  // Poll until the soft reset is done, within a bound of polls
  task automatic pxo_soft_reset_wait(input int unsigned max_polls);
    logic [31:0] ctrl;
    for (int unsigned poll = 0; poll <= max_polls; poll++) begin
      apb.read(REG_CTRL, ctrl);
      if (ctrl[1] == 1'b0) begin
        ant.stop();
        $display("fw: soft reset done after %0d polls", poll);
        return;
      end
    end
    $fatal(1, "FAIL fw: soft reset still running after %0d polls", max_polls);
  endtask

  task automatic pxo_soft_reset();
    pxo_soft_reset_start();
    pxo_soft_reset_wait(10000);
  endtask

  task automatic pxo_slip(input bit retard);
    apb.write(REG_SLIP, retard ? 32'h2 : 32'h1);
  endtask

  // Read the search window into a result
  task automatic pxo_search_read(output search_result_t result);
    for (int k = 0; k < SRCH_WORDS; k++) begin
      apb.read(REG_SRCH_CTRL + 12'(4 * k), result.window[k]);
    end
    result.state = result.window[2][2:0];
    result.bursts_seen = result.window[2][7:4];
    result.rate_error = result.window[2][8];
    result.pci = result.window[4][9:0];
    result.ssb_index = result.window[4][18:16];
    result.n_id2 = result.window[4][21:20];
    result.cfo_hz = int'(result.window[5]);
    result.t_off = result.window[7][19:0];
    result.done_vector = ant.accepted_min();
  endtask

  // Returns to acquisition that later searches may make, SRCH_CTRL.MAX_RESTARTS
  task automatic pxo_search_restarts(input int unsigned restarts);
    if (restarts > 15) begin
      $fatal(1, "FAIL fw: %0d restarts, SRCH_CTRL.MAX_RESTARTS holds 0 to 15", restarts);
    end
    srch_restarts = restarts;
  endtask

  // Write SRCH_CTRL with START, N_ID2 (3 for any), the SSB period in ms, the bursts and the
  // restarts
  task automatic pxo_search_start(input int unsigned n_id2, input int unsigned period_ms,
                                  input int unsigned bursts, input bit expect_err);
    logic [31:0] value;
    value = 32'h1 | (32'(n_id2 & 3) << 2) | (32'(bursts & 15) << 4) |
        (32'(srch_period_code(period_ms) & 7) << 8) | (32'(srch_restarts & 15) << 12);
    apb.write_expect(REG_SRCH_CTRL, value, expect_err);
    $display("fw: search N_ID2 %s, %0d ms, %0d bursts, %0d restarts %s",
             n_id2 == SRCH_N_ID2_ANY ? "any" : $sformatf("%0d", n_id2), period_ms, bursts,
             srch_restarts, expect_err ? "refused as expected" : "started");
  endtask

  // Poll SRCH_STATUS until the search has ended, then read the window
  task automatic pxo_search_wait(input int unsigned poll_cycles, output search_result_t result);
    logic [31:0] status;
    logic [31:0] ctrl;
    bit          start_seen;
    start_seen = 1'b0;
    forever begin
      apb.read(REG_SRCH_CTRL, ctrl);
      apb.read(REG_SRCH_STATUS, status);
      if (status[2:0] != 3'(SRCH_ACQUIRE) && status[2:0] != 3'(SRCH_CONFIRM)) begin
        break;
      end

      // The search ran before and after the SRCH_CTRL read, so START must read 1
      if (ctrl[0] != 1'b1) begin
        $fatal(1, "FAIL fw: SRCH_CTRL.START reads 0 in state %s",
               srch_state_name(int'(status[2:0])));
      end
      if (!start_seen) begin
        start_seen = 1'b1;
        $display("fw: search running, SRCH_CTRL %08h SRCH_STATUS %08h", ctrl, status);
      end
      repeat (poll_cycles) @(posedge apb.clk);
    end
    pxo_search_read(result);
    ctrl = result.window[0];
    if (ctrl[0] != 1'b0) begin
      $fatal(1, "FAIL fw: SRCH_CTRL.START reads 1 with the search in state %s",
             srch_state_name(result.state));
    end
    $display("fw: search %s after vector %0d: PCI %0d SSB %0d N_ID2 %0d CFO %0d Hz T_OFF %0d, %0d bursts seen%s",
             srch_state_name(result.state), result.done_vector, result.pci, result.ssb_index,
             result.n_id2, result.cfo_hz, result.t_off, result.bursts_seen,
             result.rate_error ? ", rate error" : "");
  endtask

  // The firmware call: search and return {pci, ssb_idx, cfo_hz, t_off} with the status
  task automatic pxo_search(input int unsigned n_id2, input int unsigned period_ms,
                            input int unsigned bursts, output search_result_t result);
    pxo_search_start(n_id2, period_ms, bursts, 1'b0);
    pxo_search_wait(256, result);
  endtask

  // Interrupt helpers
  task automatic irq_enable(input logic [IRQ_W-1:0] mask);
    apb.write(REG_IRQ_ENABLE, 32'(mask));
  endtask

  task automatic irq_clear(input logic [IRQ_W-1:0] mask);
    apb.write(REG_IRQ_STATUS, 32'(mask));
  endtask

  task automatic irq_status(output logic [IRQ_W-1:0] status);
    logic [31:0] value;
    apb.read(REG_IRQ_STATUS, value);
    status = value[IRQ_W-1:0];
  endtask

  // Field readers
  task automatic queue_count(output int unsigned count);
    logic [31:0] value;
    apb.read(REG_QUEUE_STATUS, value);
    count = value[4:0];
  endtask

  task automatic read_status(output int unsigned queue, output int unsigned inflight,
                             output int unsigned comp_fifo);
    logic [31:0] value;
    apb.read(REG_STATUS, value);
    queue = value[8:4];
    inflight = value[19:16];
    comp_fifo = value[28:24];
  endtask

  task automatic current_slot(output int unsigned slot);
    logic [31:0] value;
    apb.read(REG_ABS_SLOT, value);
    slot = value[14:0];
  endtask

endmodule
