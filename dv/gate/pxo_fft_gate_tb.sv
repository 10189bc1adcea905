// Gate-level reset check of pxo_fft

`timescale 1ns / 1ps

module pxo_fft_gate_tb;

  parameter TEST = "gate_pxo_fft";

  `include "pxo_fft_ports.vh"
  `include "pxo_gate_tb.svh"

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_fft dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_clear      (1'b0),
      .ctl_carrier_cfg   ('x),
      .fram_fft_valid    (1'b0),
      .fram_fft_beat     ('x),
      .fram_fft_meta     ('x),
      .fft_reb_valid     (),
      .fft_reb_beat      (),
      .fft_reb_done_valid(),
      .fft_reb_done      (),
      .fft_ctl_busy      ()
  );

  // Check the handshakes and the busy flag
  task check_controls;
    begin
      `PXO_GATE_CHECK("fft_reb_valid", dut.fft_reb_valid)
      `PXO_GATE_CHECK("fft_reb_done_valid", dut.fft_reb_done_valid)
      `PXO_GATE_CHECK("fft_ctl_busy", dut.fft_ctl_busy)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("fft_reb_beat", dut.fft_reb_beat)
      `PXO_GATE_NOTE("fft_reb_done", dut.fft_reb_done)
    end
  endtask

endmodule
