// Gate-level reset check of pxo_sss

`timescale 1ns / 1ps

module pxo_sss_gate_tb;

  parameter TEST = "gate_pxo_sss";

  `include "pxo_sss_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam REB_TABLE_W = `PXO_W_reb_sym_table;
  localparam WIN_RSP_W = `PXO_W_win_ctl_rsp;

  // Entry widths
  localparam REB_INFO_W = REB_TABLE_W / N_REB_POS;

  reg [REB_TABLE_W-1:0] reb_sym_table;

  // Idle the buffer status, leaving its data unknown
  initial begin
    if (REB_INFO_W * N_REB_POS != REB_TABLE_W) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    `PXO_GATE_IDLE_ENTRIES(reb_sym_table, N_REB_POS, REB_INFO_W, 1)
  end

  // Run the netlist with idle handshakes and unknown data and configuration. The window
  // request is driven zero, because its response is decoded from it within the cycle and
  // pxo_ctl drives every bit of it from reset on.
  pxo_sss dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (1'b0),
      .ctl_dp_clear          (1'b0),
      .ctl_carrier_cfg       ('x),
      .ctl_win_req           ('0),
      .ctl_srch_idle         (1'b1),
      .win_ctl_rsp           (),
      .srch_ctl_busy         (),
      .srch_ctl_done         (),
      .srch_ctl_slot_valid   (),
      .srch_ctl_slot         (),
      .srch_pss_run          (),
      .srch_pss_cfg          (),
      .pss_srch_start_valid  (1'b0),
      .pss_srch_start        ('x),
      .pss_srch_tick_valid   (1'b0),
      .pss_srch_tick         ('x),
      .pss_srch_det_valid    (1'b0),
      .pss_srch_det          ('x),
      .pss_srch_rate_error   (1'b0),
      .srch_trk_acq_valid    (),
      .srch_trk_acq          (),
      .srch_trk_regrid_valid (),
      .srch_trk_regrid       (),
      .srch_trk_align_valid  (),
      .srch_trk_align        (),
      .srch_trk_unshift      (),
      .srch_trk_hold         (),
      .trk_srch_load_open    (1'b0),
      .trk_srch_unshift_valid(1'b0),
      .trk_srch_unshift_at   ('x),
      .fram_trk_sym_valid    (1'b0),
      .fram_trk_sym          ('x),
      .fram_ctl_slot_start   (1'b0),
      .reb_sym_table         (reb_sym_table),
      .srch_dmrs_rd_valid    (),
      .srch_dmrs_rd_pos      (),
      .srch_dmrs_rd_sc       (),
      .dmrs_srch_rd_ready    (1'b1),
      .dmrs_srch_rd_valid    (1'b0),
      .dmrs_srch_rd_data     ('x)
  );

  // Check the handshakes, events and status
  task check_controls;
    begin
      `PXO_GATE_CHECK("win_ctl_rsp valid, refused", dut.win_ctl_rsp[WIN_RSP_W-1-:2])
      `PXO_GATE_CHECK("srch_ctl_busy", dut.srch_ctl_busy)
      `PXO_GATE_CHECK("srch_ctl_done", dut.srch_ctl_done)
      `PXO_GATE_CHECK("srch_ctl_slot_valid", dut.srch_ctl_slot_valid)
      `PXO_GATE_CHECK("srch_pss_run", dut.srch_pss_run)
      `PXO_GATE_CHECK("srch_trk_acq_valid", dut.srch_trk_acq_valid)
      `PXO_GATE_CHECK("srch_trk_regrid_valid", dut.srch_trk_regrid_valid)
      `PXO_GATE_CHECK("srch_trk_align_valid", dut.srch_trk_align_valid)
      `PXO_GATE_CHECK("srch_trk_unshift", dut.srch_trk_unshift)
      `PXO_GATE_CHECK("srch_trk_hold", dut.srch_trk_hold)
      `PXO_GATE_CHECK("srch_dmrs_rd_valid", dut.srch_dmrs_rd_valid)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("win_ctl_rsp", dut.win_ctl_rsp)
      `PXO_GATE_NOTE("srch_ctl_slot", dut.srch_ctl_slot)
      `PXO_GATE_NOTE("srch_pss_cfg", dut.srch_pss_cfg)
      `PXO_GATE_NOTE("srch_trk_acq", dut.srch_trk_acq)
      `PXO_GATE_NOTE("srch_trk_regrid", dut.srch_trk_regrid)
      `PXO_GATE_NOTE("srch_trk_align", dut.srch_trk_align)
      `PXO_GATE_NOTE("srch_dmrs_rd_pos", dut.srch_dmrs_rd_pos)
      `PXO_GATE_NOTE("srch_dmrs_rd_sc", dut.srch_dmrs_rd_sc)
    end
  endtask

endmodule
