// Gate-level reset check of pxo_mmse and its lane and post-processing parts

`timescale 1ns / 1ps

module pxo_mmse_gate_tb;

  parameter TEST = "gate_pxo_mmse";

  `include "pxo_mmse_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam TABLE_W = `PXO_W_ctl_be_table;
  localparam STAMPS_W = `PXO_W_mmse_eq_stamp;

  // Entry widths
  localparam N_WEIGHT_HALVES = 2;
  localparam TABLE_ENTRY_W = TABLE_W / INFLIGHT_DEPTH;
  localparam STAMP_W = STAMPS_W / N_WEIGHT_HALVES;

  reg     [TABLE_W-1:0] ctl_be_table;
  integer               half;

  // Idle the in-flight table, leaving its data unknown
  initial begin
    if (TABLE_ENTRY_W * INFLIGHT_DEPTH != TABLE_W || STAMP_W * N_WEIGHT_HALVES != STAMPS_W) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    `PXO_GATE_IDLE_ENTRIES(ctl_be_table, INFLIGHT_DEPTH, TABLE_ENTRY_W, 1)
  end

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_mmse dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .ctl_be_cfg          ('x),
      .ctl_be_table        (ctl_be_table),
      .chest_mmse_valid    (1'b0),
      .chest_mmse_ready    (),
      .chest_mmse_set      ('x),
      .mmse_eq_stamp       (),
      .eq_mmse_release     (1'b0),
      .eq_mmse_release_half(1'bx),
      .eq_mmse_rd_valid    (1'b0),
      .eq_mmse_rd_half     (1'bx),
      .eq_mmse_rd_sc       ('x),
      .mmse_eq_rd_ready    (),
      .mmse_eq_rd_valid    (),
      .mmse_eq_rd_wset     (),
      .mmse_ctl_clamp      (),
      .mmse_ctl_clamp_idx  ()
  );

  // Check the handshakes, the clamp event and the valid bit of each weight-half stamp
  task check_controls;
    begin
      `PXO_GATE_CHECK("chest_mmse_ready", dut.chest_mmse_ready)
      `PXO_GATE_CHECK("mmse_eq_rd_ready", dut.mmse_eq_rd_ready)
      `PXO_GATE_CHECK("mmse_eq_rd_valid", dut.mmse_eq_rd_valid)
      `PXO_GATE_CHECK("mmse_ctl_clamp", dut.mmse_ctl_clamp)
      `PXO_GATE_CHECK_WITH("mmse_ctl_clamp_idx", dut.mmse_ctl_clamp, dut.mmse_ctl_clamp_idx)
      for (half = 0; half < N_WEIGHT_HALVES; half = half + 1) begin
        `PXO_GATE_CHECK("mmse_eq_stamp valid", dut.mmse_eq_stamp[half*STAMP_W+STAMP_W-1])
      end
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("mmse_eq_stamp", dut.mmse_eq_stamp)
      `PXO_GATE_NOTE("mmse_eq_rd_wset", dut.mmse_eq_rd_wset)
      `PXO_GATE_NOTE("mmse_ctl_clamp_idx", dut.mmse_ctl_clamp_idx)
    end
  endtask

endmodule
