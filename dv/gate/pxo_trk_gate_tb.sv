// Gate-level reset check of pxo_trk

`timescale 1ns / 1ps

module pxo_trk_gate_tb;

  parameter TEST = "gate_pxo_trk";

  `include "pxo_trk_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam TABLE_W = `PXO_W_ctl_be_table;
  localparam WIN_RSP_W = `PXO_W_win_ctl_rsp;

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

  // Run the netlist with idle handshakes and unknown data and configuration. The window
  // request is driven zero, because its response is decoded from it within the cycle and
  // pxo_ctl drives every bit of it from reset on.
  pxo_trk dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (1'b0),
      .ctl_dp_clear          (1'b0),
      .ctl_carrier_cfg       ('x),
      .ctl_ingress_cfg       ('x),
      .ctl_fram_cfg          ('x),
      .ctl_be_table          (ctl_be_table),
      .ctl_win_req           ('0),
      .ingress_fram_valid    (1'b0),
      .ingress_fram_vec      ('x),
      .fram_trk_sym_valid    (1'b0),
      .fram_trk_sym          ('x),
      .fram_ctl_slip_done    (1'b0),
      .srch_pss_run          (1'b0),
      .srch_trk_hold         (1'b0),
      .srch_trk_acq_valid    (1'b0),
      .srch_trk_acq          ('x),
      .srch_trk_regrid_valid (1'b0),
      .srch_trk_regrid       ('x),
      .srch_trk_align_valid  (1'b0),
      .srch_trk_align        ('x),
      .srch_trk_unshift      (1'b0),
      .chest_trk_meas_valid  (1'b0),
      .chest_trk_meas        ('x),
      .win_ctl_rsp           (),
      .trk_ingress_nco_valid (),
      .trk_ingress_nco       (),
      .trk_ingress_nco_own   (),
      .trk_fram_grid_valid   (),
      .trk_fram_grid         (),
      .trk_fram_slip_advance (),
      .trk_fram_slip_retard  (),
      .trk_ctl_stats         (),
      .trk_ctl_drift         (),
      .trk_ctl_fll_on        (),
      .trk_ctl_dll_on        (),
      .trk_srch_load_open    (),
      .trk_srch_unshift_valid(),
      .trk_srch_unshift_at   ()
  );

  // Check the handshakes, events and loop status
  task check_controls;
    begin
      `PXO_GATE_CHECK("win_ctl_rsp valid, refused", dut.win_ctl_rsp[WIN_RSP_W-1-:2])
      `PXO_GATE_CHECK("trk_ingress_nco_valid", dut.trk_ingress_nco_valid)
      `PXO_GATE_CHECK("trk_ingress_nco_own", dut.trk_ingress_nco_own)
      `PXO_GATE_CHECK("trk_fram_grid_valid", dut.trk_fram_grid_valid)
      `PXO_GATE_CHECK("trk_fram_slip_advance", dut.trk_fram_slip_advance)
      `PXO_GATE_CHECK("trk_fram_slip_retard", dut.trk_fram_slip_retard)
      `PXO_GATE_CHECK("trk_ctl_fll_on", dut.trk_ctl_fll_on)
      `PXO_GATE_CHECK("trk_ctl_dll_on", dut.trk_ctl_dll_on)
      `PXO_GATE_CHECK("trk_srch_load_open", dut.trk_srch_load_open)
      `PXO_GATE_CHECK("trk_srch_unshift_valid", dut.trk_srch_unshift_valid)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("win_ctl_rsp", dut.win_ctl_rsp)
      `PXO_GATE_NOTE("trk_ingress_nco", dut.trk_ingress_nco)
      `PXO_GATE_NOTE("trk_fram_grid", dut.trk_fram_grid)
      `PXO_GATE_NOTE("trk_ctl_stats", dut.trk_ctl_stats)
      `PXO_GATE_NOTE("trk_ctl_drift", dut.trk_ctl_drift)
      `PXO_GATE_NOTE("trk_srch_unshift_at", dut.trk_srch_unshift_at)
    end
  endtask

endmodule
