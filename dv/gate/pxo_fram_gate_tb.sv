// Gate-level reset check of pxo_fram

`timescale 1ns / 1ps

module pxo_fram_gate_tb;

  parameter TEST = "gate_pxo_fram";

  `include "pxo_fram_ports.vh"
  `include "pxo_gate_tb.svh"

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_fram dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_enable        (1'b0),
      .ctl_dp_clear         (1'b0),
      .ctl_carrier_cfg      ('x),
      .ctl_fram_cfg         ('x),
      .ctl_fram_slip_advance(1'b0),
      .ctl_fram_slip_retard (1'b0),
      .ctl_fram_abs_slot    ('x),
      .trk_fram_grid_valid  (1'b0),
      .trk_fram_grid        ('x),
      .trk_fram_slip_advance(1'b0),
      .trk_fram_slip_retard (1'b0),
      .ingress_fram_valid   (1'b0),
      .ingress_fram_vec     ('x),
      .fram_ctl_slot_start  (),
      .fram_ctl_slip_done   (),
      .fram_trk_sym_valid   (),
      .fram_trk_sym         (),
      .fram_fft_valid       (),
      .fram_fft_beat        (),
      .fram_fft_meta        (),
      .fram_ctl_busy        ()
  );

  // Check the handshakes, events and status
  task check_controls;
    begin
      `PXO_GATE_CHECK("fram_ctl_slot_start", dut.fram_ctl_slot_start)
      `PXO_GATE_CHECK("fram_ctl_slip_done", dut.fram_ctl_slip_done)
      `PXO_GATE_CHECK("fram_trk_sym_valid", dut.fram_trk_sym_valid)
      `PXO_GATE_CHECK("fram_fft_valid", dut.fram_fft_valid)
      `PXO_GATE_CHECK("fram_ctl_busy", dut.fram_ctl_busy)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("fram_trk_sym", dut.fram_trk_sym)
      `PXO_GATE_NOTE("fram_fft_beat", dut.fram_fft_beat)
      `PXO_GATE_NOTE("fram_fft_meta", dut.fram_fft_meta)
    end
  endtask

endmodule
