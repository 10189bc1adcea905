// Carrier and timing writes right before an enable

module pxo_test_config_settle
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned N_RB = 42;
  localparam int unsigned ENABLED_CYCLES = 40;
  localparam int unsigned STATUS_ENABLED_BIT = 1;
  localparam int unsigned FE_BUSY_BIT = 3;
  localparam longint BACK_TO_BACK = 2;

  function automatic logic [31:0] carrier_word(input fft_size_e fft_size);
    return 32'(N_RB) << 16 | 32'(fft_size);
  endfunction

  function automatic logic [31:0] timing_word(input int unsigned backoff,
                                              input int unsigned grid_offset);
    return 32'(backoff) << 16 | 32'(grid_offset);
  endfunction

  // Write a register and set CTRL.ENABLE in the next access, then disable again
  // The first write is queued from a child thread before the enable, so the requester serves
  // the two with no idle cycle between them, and the test checks that it did.
  task automatic write_then_enable(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                   input string what);
    longint queued;
    longint first_done;
    logic   [31:0] status;

    queued = tb.apb.requested;
    fork
      begin
        tb.apb.write(addr, data);
        first_done = tb.apb.done_cycle;
      end
    join_none
    wait (tb.apb.requested == queued + 1);
    tb.apb.write(REG_CTRL, 32'h1);
    tb.check_eq(tb.apb.done_cycle - first_done, BACK_TO_BACK,
                $sformatf("cycles from the %s write to the enable", what));
    tb.apb.read_check(addr, data, '1, $sformatf("%s while enabled", what));
    tb.apb.read(REG_STATUS, status);
    tb.check(status[STATUS_ENABLED_BIT], $sformatf("STATUS.ENABLED after the %s write", what));

    // Disable before the framer starts a symbol, so the registers unlock at once
    repeat (ENABLED_CYCLES) @(posedge tb.clk);
    tb.apb.write(REG_CTRL, 32'h0);
    tb.apb.read_check(REG_STATUS, 32'h0, 32'(1) << STATUS_ENABLED_BIT | 32'(1) << FE_BUSY_BIT,
                      $sformatf("STATUS after the %s case", what));
    $display("config_settle: %s write, then the enable in the next access", what);
  endtask

  initial begin
    if (tb.test_is("top_config_settle")) begin
      tb.wait_reset_done();
      tb.dog.set_limit(64'd200_000);
      tb.apb.write(REG_CARRIER, carrier_word(FFT_512));
      tb.apb.write(REG_SSB_CENTER, 32'd252);
      repeat (4) @(posedge tb.clk);

      // Back-off inside the cyclic prefix, and one clamped to it
      write_then_enable(REG_TIMING, timing_word(20, 0), "TIMING with BACKOFF 20");
      write_then_enable(REG_TIMING, timing_word(100, 7), "TIMING with BACKOFF 100");
      write_then_enable(REG_TIMING, timing_word(0, 7), "TIMING with BACKOFF 0");

      // FFT size that moves the clamp of the effective back-off
      tb.apb.write(REG_TIMING, timing_word(60, 0));
      write_then_enable(REG_CARRIER, carrier_word(FFT_1024), "CARRIER to 1,024 points");
      write_then_enable(REG_CARRIER, carrier_word(FFT_512), "CARRIER to 512 points");

      // The other fields of the two configuration ports
      write_then_enable(REG_F0_PHASE, 32'h1234_5678, "F0_PHASE");
      write_then_enable(REG_SSB_CENTER, 32'd300 | 32'(1) << SSB_HALF_BIT, "SSB_CENTER");
      write_then_enable(REG_TIMING, timing_word(60, 1234), "TIMING with a grid offset");
      tb.pass();
    end
  end

endmodule
