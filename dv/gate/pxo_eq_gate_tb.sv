// Gate-level reset check of pxo_eq

`timescale 1ns / 1ps

module pxo_eq_gate_tb;

  parameter TEST = "gate_pxo_eq";

  `include "pxo_eq_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam TABLE_W = `PXO_W_ctl_be_table;
  localparam REB_TABLE_W = `PXO_W_reb_sym_table;
  localparam STAMPS_W = `PXO_W_mmse_eq_stamp;

  // Entry widths
  localparam N_WEIGHT_HALVES = 2;
  localparam TABLE_ENTRY_W = TABLE_W / INFLIGHT_DEPTH;
  localparam REB_INFO_W = REB_TABLE_W / N_REB_POS;
  localparam STAMP_W = STAMPS_W / N_WEIGHT_HALVES;

  reg [    TABLE_W-1:0] ctl_be_table;
  reg [REB_TABLE_W-1:0] reb_sym_table;
  reg [   STAMPS_W-1:0] mmse_eq_stamp;

  // Idle the table, the buffer status and the weight stamps, leaving their data unknown
  initial begin
    if (TABLE_ENTRY_W * INFLIGHT_DEPTH != TABLE_W
        || REB_INFO_W * N_REB_POS != REB_TABLE_W
        || STAMP_W * N_WEIGHT_HALVES != STAMPS_W) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    `PXO_GATE_IDLE_ENTRIES(ctl_be_table, INFLIGHT_DEPTH, TABLE_ENTRY_W, 1)
    `PXO_GATE_IDLE_ENTRIES(reb_sym_table, N_REB_POS, REB_INFO_W, 1)
    `PXO_GATE_IDLE_ENTRIES(mmse_eq_stamp, N_WEIGHT_HALVES, STAMP_W, 1)
  end

  // Run the netlist with idle handshakes and unknown data and configuration
  pxo_eq dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .ctl_carrier_cfg     ('x),
      .ctl_be_cfg          ('x),
      .ctl_be_table        (ctl_be_table),
      .ctl_eq_abort        (1'b0),
      .eq_ctl_abort_done   (),
      .eq_ctl_stats_valid  (),
      .ctl_eq_stats_ready  (1'b1),
      .eq_ctl_stats        (),
      .reb_sym_table       (reb_sym_table),
      .eq_reb_rd_valid     (),
      .eq_reb_rd_pos       (),
      .eq_reb_rd_sc        (),
      .reb_eq_rd_ready     (1'b1),
      .reb_eq_rd_valid     (1'b0),
      .reb_eq_rd_data      ('x),
      .eq_reb_release      (),
      .eq_reb_release_pos  (),
      .eq_reb_release_idx  (),
      .mmse_eq_stamp       (mmse_eq_stamp),
      .eq_mmse_release     (),
      .eq_mmse_release_half(),
      .eq_mmse_rd_valid    (),
      .eq_mmse_rd_half     (),
      .eq_mmse_rd_sc       (),
      .mmse_eq_rd_ready    (1'b1),
      .mmse_eq_rd_valid    (1'b0),
      .mmse_eq_rd_wset     ('x),
      .m_axis_llr_tvalid   (),
      .m_axis_llr_tready   (1'b1),
      .m_axis_llr_tdata    (),
      .m_axis_llr_tkeep    (),
      .m_axis_llr_tlast    (),
      .m_axis_llr_tuser    ()
  );

  // Check the handshakes, events and status
  task check_controls;
    begin
      `PXO_GATE_CHECK("eq_ctl_abort_done", dut.eq_ctl_abort_done)
      `PXO_GATE_CHECK("eq_ctl_stats_valid", dut.eq_ctl_stats_valid)
      `PXO_GATE_CHECK("eq_reb_rd_valid", dut.eq_reb_rd_valid)
      `PXO_GATE_CHECK("eq_reb_release", dut.eq_reb_release)
      `PXO_GATE_CHECK("eq_mmse_release", dut.eq_mmse_release)
      `PXO_GATE_CHECK("eq_mmse_rd_valid", dut.eq_mmse_rd_valid)
      `PXO_GATE_CHECK("m_axis_llr_tvalid", dut.m_axis_llr_tvalid)
      `PXO_GATE_CHECK_WITH("m_axis_llr_tlast", dut.m_axis_llr_tvalid, dut.m_axis_llr_tlast)
      `PXO_GATE_CHECK_WITH("m_axis_llr_tkeep", dut.m_axis_llr_tvalid, dut.m_axis_llr_tkeep)
      `PXO_GATE_CHECK_WITH("m_axis_llr_tuser", dut.m_axis_llr_tvalid, dut.m_axis_llr_tuser)
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("eq_ctl_stats", dut.eq_ctl_stats)
      `PXO_GATE_NOTE("eq_reb_rd_pos", dut.eq_reb_rd_pos)
      `PXO_GATE_NOTE("eq_reb_rd_sc", dut.eq_reb_rd_sc)
      `PXO_GATE_NOTE("eq_reb_release_pos", dut.eq_reb_release_pos)
      `PXO_GATE_NOTE("eq_reb_release_idx", dut.eq_reb_release_idx)
      `PXO_GATE_NOTE("eq_mmse_release_half", dut.eq_mmse_release_half)
      `PXO_GATE_NOTE("eq_mmse_rd_half", dut.eq_mmse_rd_half)
      `PXO_GATE_NOTE("eq_mmse_rd_sc", dut.eq_mmse_rd_sc)
      `PXO_GATE_NOTE("m_axis_llr_tdata", dut.m_axis_llr_tdata)
      `PXO_GATE_NOTE("m_axis_llr_tlast", dut.m_axis_llr_tlast)
      `PXO_GATE_NOTE("m_axis_llr_tkeep", dut.m_axis_llr_tkeep)
      `PXO_GATE_NOTE("m_axis_llr_tuser", dut.m_axis_llr_tuser)
    end
  endtask

endmodule
