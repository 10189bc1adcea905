// Gate-level reset check of pxo_reb

`timescale 1ns / 1ps

module pxo_reb_gate_tb;

  parameter TEST = "gate_pxo_reb";

  `include "pxo_reb_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam REB_TABLE_W = `PXO_W_reb_sym_table;
  localparam REB_OVERRUN_W = `PXO_W_reb_ctl_overrun;

  // Entry widths
  localparam REB_INFO_W = REB_TABLE_W / N_REB_POS;
  localparam REB_REPORT_W = REB_OVERRUN_W / N_REB_OVERRUN;

  integer entry;

  // Check the split of the buffer status
  initial begin
    if ((REB_INFO_W * N_REB_POS != REB_TABLE_W) ||
        (REB_REPORT_W * N_REB_OVERRUN != REB_OVERRUN_W)) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
  end

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_reb dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .ctl_reb_flush       (1'b0),
      .ctl_carrier_cfg     ('x),
      .fft_reb_valid       (1'b0),
      .fft_reb_beat        ('x),
      .fft_reb_done_valid  (1'b0),
      .fft_reb_done        ('x),
      .ctl_reb_claim_valid (1'b0),
      .ctl_reb_claim       ('x),
      .dmrs_reb_rd_valid   (1'b0),
      .dmrs_reb_rd_pos     ('x),
      .dmrs_reb_rd_sc      ('x),
      .reb_dmrs_rd_ready   (),
      .reb_dmrs_rd_valid   (),
      .reb_dmrs_rd_data    (),
      .dmrs_reb_release    (1'b0),
      .dmrs_reb_release_pos('x),
      .dmrs_reb_release_idx('x),
      .eq_reb_rd_valid     (1'b0),
      .eq_reb_rd_pos       ('x),
      .eq_reb_rd_sc        ('x),
      .reb_eq_rd_ready     (),
      .reb_eq_rd_valid     (),
      .reb_eq_rd_data      (),
      .eq_reb_release      (1'b0),
      .eq_reb_release_pos  ('x),
      .eq_reb_release_idx  ('x),
      .reb_sym_table       (),
      .reb_ctl_overrun     ()
  );

  // Check the handshakes, the overrun event and the written flags
  task check_controls;
    begin
      `PXO_GATE_CHECK("reb_dmrs_rd_ready", dut.reb_dmrs_rd_ready)
      `PXO_GATE_CHECK("reb_dmrs_rd_valid", dut.reb_dmrs_rd_valid)
      `PXO_GATE_CHECK("reb_eq_rd_ready", dut.reb_eq_rd_ready)
      `PXO_GATE_CHECK("reb_eq_rd_valid", dut.reb_eq_rd_valid)
      for (entry = 0; entry < N_REB_OVERRUN; entry = entry + 1) begin
        `PXO_GATE_CHECK("reb_ctl_overrun valid",
                        dut.reb_ctl_overrun[entry*REB_REPORT_W+REB_REPORT_W-1])
      end
      for (entry = 0; entry < N_REB_POS; entry = entry + 1) begin
        `PXO_GATE_CHECK("reb_sym_table written", dut.reb_sym_table[entry*REB_INFO_W+REB_INFO_W-1])
      end
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("reb_dmrs_rd_data", dut.reb_dmrs_rd_data)
      `PXO_GATE_NOTE("reb_eq_rd_data", dut.reb_eq_rd_data)
      `PXO_GATE_NOTE("reb_sym_table", dut.reb_sym_table)
      `PXO_GATE_NOTE("reb_ctl_overrun", dut.reb_ctl_overrun)
    end
  endtask

endmodule
