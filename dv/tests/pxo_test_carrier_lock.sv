// Locked registers while a symbol finishes after a disable

module pxo_test_carrier_lock
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned FFT = 0;
  localparam int unsigned N_RB = 24;
  localparam int unsigned FIRST_SLOT = 300;
  localparam longint SLOT_CLOCKS = 23040;
  localparam int unsigned FE_BUSY_BIT = 3;
  localparam logic [31:0] CARRIER_VALUE = 32'(N_RB) << 16 | 32'(FFT);
  localparam logic [31:0] CARRIER_OTHER = 32'd20 << 16 | 32'd1;

  // Poll STATUS.FE_BUSY until it reads the wanted value, within a bound of cycles
  task automatic wait_fe_busy(input bit busy, input longint bound, input string what,
                              output longint cycles);
    logic   [31:0] status;
    longint        start;
    start = tb.apb.cycle;
    forever begin
      tb.apb.read(REG_STATUS, status);
      if (status[FE_BUSY_BIT] == busy) begin
        break;
      end
      if (tb.apb.cycle - start > bound) begin
        tb.fail($sformatf("STATUS.FE_BUSY not %0d after %0d cycles (%s)", busy, bound, what));
      end
    end
    cycles = tb.apb.cycle - start;
  endtask

  initial begin
    if (tb.test_is("top_carrier_lock")) begin
      logic   [31:0] status;
      longint        cycles;

      tb.dog.set_limit(64'd4 * SLOT_CLOCKS);
      tb.setup_basic(FFT, N_RB, FIRST_SLOT);
      tb.apb.read_check(REG_STATUS, 32'h0, 32'(1) << FE_BUSY_BIT, "STATUS.FE_BUSY before enable");
      tb.apb.write(REG_CARRIER, CARRIER_VALUE);

      // Catch the first symbol's stream to the FFT and disable inside it
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 0, 0);
      wait_fe_busy(1'b1, 64'd3 * SLOT_CLOCKS / 14, "first symbol", cycles);
      tb.fw.pxo_disable();
      tb.apb.read(REG_STATUS, status);
      tb.check(!status[1], "STATUS.ENABLED after the disable");
      tb.check(status[FE_BUSY_BIT], "STATUS.FE_BUSY right after the disable");
      tb.check_eq(status[8:4], 0, "STATUS.QUEUE_COUNT with no descriptor");
      tb.check_eq(status[19:16], 0, "STATUS.INFLIGHT_COUNT with no descriptor");

      // Locked while the stream and the FFT finish, with nothing queued or in flight
      tb.apb.write_err(REG_CARRIER, CARRIER_OTHER);
      tb.apb.read_check(REG_CARRIER, CARRIER_VALUE, '1, "CARRIER after a write refused as busy");
      tb.apb.write_err(REG_F0_PHASE, 32'h1234_5678);
      tb.apb.read_check(REG_F0_PHASE, 32'h0, '1, "F0_PHASE after a write refused as busy");
      $display("carrier_lock: CARRIER and F0_PHASE refused while the front end finishes a symbol");

      // Writable once the symbol has reached the resource-element buffer
      wait_fe_busy(1'b0, 64'd4096, "after the disable", cycles);
      $display("carrier_lock: front end idle %0d cycles after the refused writes", cycles);
      tb.apb.write(REG_CARRIER, CARRIER_OTHER);
      tb.apb.read_check(REG_CARRIER, CARRIER_OTHER, '1, "CARRIER after the front end went idle");
      tb.apb.write(REG_CARRIER, CARRIER_VALUE);
      tb.apb.read_check(REG_STATUS, 32'h0, 32'h000F_01FB, "STATUS after the front end went idle");

      // The next enable runs as usual
      tb.fw.pxo_enable();
      wait_fe_busy(1'b1, 64'd3 * SLOT_CLOCKS / 14, "after the new enable", cycles);
      tb.fw.pxo_disable();
      wait_fe_busy(1'b0, 64'd4096, "after the second disable", cycles);
      tb.apb.write(REG_CARRIER, CARRIER_VALUE);
      $display("carrier_lock: second enable and disable, CARRIER writable afterwards");
      tb.pass();
    end
  end

endmodule
