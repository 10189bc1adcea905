// Gate-level reset check of pxo_ingress

`timescale 1ns / 1ps

module pxo_ingress_gate_tb;

  parameter TEST = "gate_pxo_ingress";

  `include "pxo_ingress_ports.vh"
  `include "pxo_gate_tb.svh"

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_ingress dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (1'b0),
      .ctl_dp_clear          (1'b0),
      .ctl_ingress_cfg       ('x),
      .trk_ingress_nco_valid (1'b0),
      .trk_ingress_nco       ('x),
      .trk_ingress_nco_own   (1'b0),
      .s_axis_ant_tvalid     ('0),
      .s_axis_ant_tready     (),
      .s_axis_ant_tdata      ('x),
      .ingress_fram_valid    (),
      .ingress_fram_vec      (),
      .ingress_ctl_drop      (),
      .ingress_ctl_align_lost()
  );

  // Check the handshakes and error events
  task check_controls;
    begin
      `PXO_GATE_CHECK("s_axis_ant_tready", dut.s_axis_ant_tready)
      `PXO_GATE_CHECK("ingress_fram_valid", dut.ingress_fram_valid)
      `PXO_GATE_CHECK("ingress_ctl_drop", dut.ingress_ctl_drop)
      `PXO_GATE_CHECK("ingress_ctl_align_lost", dut.ingress_ctl_align_lost)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("ingress_fram_vec", dut.ingress_fram_vec)
    end
  endtask

endmodule
