// Gate-level reset check of pxo_pss

`timescale 1ns / 1ps

module pxo_pss_gate_tb;

  parameter TEST = "gate_pxo_pss";

  `include "pxo_pss_ports.vh"
  `include "pxo_gate_tb.svh"

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_pss dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_enable       (1'b0),
      .ctl_dp_clear        (1'b0),
      .ctl_carrier_cfg     ('x),
      .ingress_fram_valid  (1'b0),
      .ingress_fram_vec    ('x),
      .srch_pss_run        (1'b0),
      .srch_pss_cfg        ('x),
      .pss_srch_start_valid(),
      .pss_srch_start      (),
      .pss_srch_tick_valid (),
      .pss_srch_tick       (),
      .pss_srch_det_valid  (),
      .pss_srch_det        (),
      .pss_srch_rate_error ()
  );

  // Check the handshakes and the rate error
  task check_controls;
    begin
      `PXO_GATE_CHECK("pss_srch_start_valid", dut.pss_srch_start_valid)
      `PXO_GATE_CHECK("pss_srch_tick_valid", dut.pss_srch_tick_valid)
      `PXO_GATE_CHECK("pss_srch_det_valid", dut.pss_srch_det_valid)
      `PXO_GATE_CHECK("pss_srch_rate_error", dut.pss_srch_rate_error)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("pss_srch_start", dut.pss_srch_start)
      `PXO_GATE_NOTE("pss_srch_tick", dut.pss_srch_tick)
      `PXO_GATE_NOTE("pss_srch_det", dut.pss_srch_det)
    end
  endtask

endmodule
