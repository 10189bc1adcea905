// Gate-level reset check of pxo_chest

`timescale 1ns / 1ps

module pxo_chest_gate_tb;

  parameter TEST = "gate_pxo_chest";

  `include "pxo_chest_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam TABLE_W = `PXO_W_ctl_be_table;

  // Entry widths
  localparam TABLE_ENTRY_W = TABLE_W / INFLIGHT_DEPTH;

  reg [TABLE_W-1:0] ctl_be_table;

  // Idle the in-flight table, leaving its data unknown
  initial begin
    if (TABLE_ENTRY_W * INFLIGHT_DEPTH != TABLE_W) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    `PXO_GATE_IDLE_ENTRIES(ctl_be_table, INFLIGHT_DEPTH, TABLE_ENTRY_W, 1)
  end

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_chest dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .ctl_carrier_cfg     ('x),
      .ctl_fram_cfg        ('x),
      .ctl_be_cfg          ('x),
      .ctl_be_table        (ctl_be_table),
      .dmrs_chest_valid    (1'b0),
      .dmrs_chest_ready    (),
      .dmrs_chest_beat     ('x),
      .chest_mmse_valid    (),
      .chest_mmse_ready    (1'b1),
      .chest_mmse_set      (),
      .regs_chest_sel      ('x),
      .chest_regs_sel_valid(),
      .chest_regs_sel      (),
      .chest_ctl_meas_valid(),
      .chest_ctl_meas      (),
      .chest_trk_meas_valid(),
      .chest_trk_meas      ()
  );

  // Check the handshakes and the measurement events
  task check_controls;
    begin
      `PXO_GATE_CHECK("dmrs_chest_ready", dut.dmrs_chest_ready)
      `PXO_GATE_CHECK("chest_mmse_valid", dut.chest_mmse_valid)
      `PXO_GATE_CHECK("chest_regs_sel_valid", dut.chest_regs_sel_valid)
      `PXO_GATE_CHECK("chest_ctl_meas_valid", dut.chest_ctl_meas_valid)
      `PXO_GATE_CHECK("chest_trk_meas_valid", dut.chest_trk_meas_valid)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("chest_mmse_set", dut.chest_mmse_set)
      `PXO_GATE_NOTE("chest_regs_sel", dut.chest_regs_sel)
      `PXO_GATE_NOTE("chest_ctl_meas", dut.chest_ctl_meas)
      `PXO_GATE_NOTE("chest_trk_meas", dut.chest_trk_meas)
    end
  endtask

endmodule
