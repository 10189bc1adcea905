// Gate-level reset check of pxo_dmrs

`timescale 1ns / 1ps

module pxo_dmrs_gate_tb;

  parameter TEST = "gate_pxo_dmrs";

  `include "pxo_dmrs_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam TABLE_W = `PXO_W_ctl_be_table;
  localparam REB_TABLE_W = `PXO_W_reb_sym_table;

  // Entry widths
  localparam TABLE_ENTRY_W = TABLE_W / INFLIGHT_DEPTH;
  localparam REB_INFO_W = REB_TABLE_W / N_REB_POS;

  reg [    TABLE_W-1:0] ctl_be_table;
  reg [REB_TABLE_W-1:0] reb_sym_table;

  // Idle the in-flight table and the buffer status, leaving their data unknown
  initial begin
    if (TABLE_ENTRY_W * INFLIGHT_DEPTH != TABLE_W || REB_INFO_W * N_REB_POS != REB_TABLE_W) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    `PXO_GATE_IDLE_ENTRIES(ctl_be_table, INFLIGHT_DEPTH, TABLE_ENTRY_W, 1)
    `PXO_GATE_IDLE_ENTRIES(reb_sym_table, N_REB_POS, REB_INFO_W, 1)
  end

  // Run the netlist with idle handshakes and unknown data
  pxo_dmrs dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .ctl_be_table        (ctl_be_table),
      .reb_sym_table       (reb_sym_table),
      .dmrs_reb_rd_valid   (),
      .dmrs_reb_rd_pos     (),
      .dmrs_reb_rd_sc      (),
      .reb_dmrs_rd_ready   (1'b1),
      .reb_dmrs_rd_valid   (1'b0),
      .reb_dmrs_rd_data    ('x),
      .dmrs_reb_release    (),
      .dmrs_reb_release_pos(),
      .dmrs_reb_release_idx(),
      .dmrs_chest_valid    (),
      .dmrs_chest_ready    (1'b1),
      .dmrs_chest_beat     ()
  );

  // Check the handshakes and the release event
  task check_controls;
    begin
      `PXO_GATE_CHECK("dmrs_reb_rd_valid", dut.dmrs_reb_rd_valid)
      `PXO_GATE_CHECK("dmrs_reb_release", dut.dmrs_reb_release)
      `PXO_GATE_CHECK("dmrs_chest_valid", dut.dmrs_chest_valid)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("dmrs_reb_rd_pos", dut.dmrs_reb_rd_pos)
      `PXO_GATE_NOTE("dmrs_reb_rd_sc", dut.dmrs_reb_rd_sc)
      `PXO_GATE_NOTE("dmrs_reb_release_pos", dut.dmrs_reb_release_pos)
      `PXO_GATE_NOTE("dmrs_reb_release_idx", dut.dmrs_reb_release_idx)
      `PXO_GATE_NOTE("dmrs_chest_beat", dut.dmrs_chest_beat)
    end
  endtask

endmodule
