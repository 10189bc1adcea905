// Firmware calls over APB4

module pxo_tb_fw
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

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
  end

  // Carrier: FFT size code 0 to 3 (512 to 4,096), RBs, f0 phase word, SSB centre
  task automatic pxo_carrier(input int unsigned fft, input int unsigned rbs,
                             input logic [31:0] f0_phase, input int unsigned ssb_center);
    apb.write(REG_CARRIER, (32'(rbs) << 16) | 32'(fft & 3));
    apb.write(REG_F0_PHASE, f0_phase);
    apb.write(REG_SSB_CENTER, 32'(ssb_center));
    fft_code = fft;
    n_rb = rbs;
    $display("fw: carrier fft %0d, %0d RB", fft_points(fft), rbs);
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

  // Write SRCH_CTRL with START, N_ID2 (3 for any), the SSB period in ms and the bursts
  task automatic pxo_search_start(input int unsigned n_id2, input int unsigned period_ms,
                                  input int unsigned bursts, input bit expect_err);
    logic [31:0] value;
    value = 32'h1 | (32'(n_id2 & 3) << 2) | (32'(bursts & 15) << 4) |
        (32'(srch_period_code(period_ms) & 7) << 8);
    apb.write_expect(REG_SRCH_CTRL, value, expect_err);
    $display("fw: search N_ID2 %s, %0d ms, %0d bursts %s",
             n_id2 == SRCH_N_ID2_ANY ? "any" : $sformatf("%0d", n_id2), period_ms, bursts,
             expect_err ? "refused as expected" : "started");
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
