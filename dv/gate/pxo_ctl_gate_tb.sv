// Gate-level reset check of pxo_ctl

`timescale 1ns / 1ps

module pxo_ctl_gate_tb;

  parameter TEST = "gate_pxo_ctl";

  `include "pxo_ctl_ports.vh"
  `include "pxo_gate_tb.svh"

  // Widths of the flattened struct ports
  localparam TABLE_W = `PXO_W_ctl_be_table;
  localparam WIN_REQS_W = `PXO_W_ctl_win_req;
  localparam WIN_RSPS_W = `PXO_W_win_ctl_rsp;
  localparam REB_TABLE_W = `PXO_W_reb_sym_table;

  // Entry widths
  localparam TABLE_ENTRY_W = TABLE_W / INFLIGHT_DEPTH;
  localparam WIN_REQ_W = WIN_REQS_W / N_WIN;
  localparam WIN_RSP_W = WIN_RSPS_W / N_WIN;
  localparam REB_INFO_W = REB_TABLE_W / N_REB_POS;

  reg     [ WIN_RSPS_W-1:0] win_ctl_rsp;
  reg     [REB_TABLE_W-1:0] reb_sym_table;
  integer                   entry;

  // Idle the window responses and the buffer status, leaving their data unknown
  initial begin
    if (TABLE_ENTRY_W * INFLIGHT_DEPTH != TABLE_W
        || WIN_REQ_W * N_WIN != WIN_REQS_W
        || WIN_RSP_W * N_WIN != WIN_RSPS_W
        || REB_INFO_W * N_REB_POS != REB_TABLE_W) begin
      $display("FAIL %0s: a struct port does not split into its entries", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    `PXO_GATE_IDLE_ENTRIES(win_ctl_rsp, N_WIN, WIN_RSP_W, 2)
    `PXO_GATE_IDLE_ENTRIES(reb_sym_table, N_REB_POS, REB_INFO_W, 1)
  end

  // Run the netlist with idle handshakes and unknown data
  pxo_ctl dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .paddr                 ('x),
      .psel                  (1'b0),
      .penable               (1'b0),
      .pwrite                (1'bx),
      .pwdata                ('x),
      .pstrb                 ('x),
      .pprot                 ('x),
      .prdata                (),
      .pready                (),
      .pslverr               (),
      .m_axi_awvalid         (),
      .m_axi_awready         (1'b1),
      .m_axi_awaddr          (),
      .m_axi_awid            (),
      .m_axi_awlen           (),
      .m_axi_awsize          (),
      .m_axi_awburst         (),
      .m_axi_awlock          (),
      .m_axi_awcache         (),
      .m_axi_awprot          (),
      .m_axi_awqos           (),
      .m_axi_wvalid          (),
      .m_axi_wready          (1'b1),
      .m_axi_wdata           (),
      .m_axi_wstrb           (),
      .m_axi_wlast           (),
      .m_axi_bvalid          (1'b0),
      .m_axi_bready          (),
      .m_axi_bid             ('x),
      .m_axi_bresp           ('x),
      .irq                   (),
      .ctl_dp_enable         (),
      .ctl_dp_clear          (),
      .ctl_carrier_cfg       (),
      .ctl_ingress_cfg       (),
      .ctl_fram_cfg          (),
      .ctl_be_cfg            (),
      .ctl_fram_slip_advance (),
      .ctl_fram_slip_retard  (),
      .ctl_fram_abs_slot     (),
      .ctl_reb_claim_valid   (),
      .ctl_reb_claim         (),
      .ctl_reb_flush         (),
      .ctl_be_table          (),
      .ctl_eq_abort          (),
      .ctl_eq_stats_ready    (),
      .fram_ctl_slot_start   (1'b0),
      .fram_ctl_slip_done    (1'b0),
      .fram_ctl_busy         (1'b0),
      .fft_ctl_busy          (1'b0),
      .ingress_ctl_drop      ('0),
      .ingress_ctl_align_lost(1'b0),
      .reb_sym_table         (reb_sym_table),
      .reb_ctl_overrun       ('0),
      .mmse_ctl_clamp        (1'b0),
      .mmse_ctl_clamp_idx    ('x),
      .eq_ctl_stats_valid    (1'b0),
      .eq_ctl_stats          ('x),
      .eq_ctl_abort_done     (1'b0),
      .chest_ctl_meas_valid  (1'b0),
      .chest_ctl_meas        ('x),
      .trk_ctl_stats         ('x),
      .trk_ctl_drift         ('x),
      .trk_ctl_fll_on        (1'b0),
      .trk_ctl_dll_on        (1'b0),
      .ctl_win_req           (),
      .win_ctl_rsp           (win_ctl_rsp),
      .ctl_srch_idle         (),
      .srch_ctl_busy         (1'b0),
      .srch_ctl_done         (1'b0),
      .srch_ctl_slot_valid   (1'b0),
      .srch_ctl_slot         ('x)
  );

  // Check the handshakes, events, status and configuration registers
  task check_controls;
    begin
      `PXO_GATE_CHECK("pready", dut.pready)
      `PXO_GATE_CHECK("pslverr", dut.pslverr)
      `PXO_GATE_CHECK("m_axi_awvalid", dut.m_axi_awvalid)
      `PXO_GATE_CHECK("m_axi_wvalid", dut.m_axi_wvalid)
      `PXO_GATE_CHECK_WITH("m_axi_wlast", dut.m_axi_wvalid, dut.m_axi_wlast)
      `PXO_GATE_CHECK("m_axi_bready", dut.m_axi_bready)
      `PXO_GATE_CHECK("irq", dut.irq)
      `PXO_GATE_CHECK("ctl_dp_enable", dut.ctl_dp_enable)
      `PXO_GATE_CHECK("ctl_dp_clear", dut.ctl_dp_clear)
      `PXO_GATE_CHECK("ctl_fram_slip_advance", dut.ctl_fram_slip_advance)
      `PXO_GATE_CHECK("ctl_fram_slip_retard", dut.ctl_fram_slip_retard)
      `PXO_GATE_CHECK("ctl_reb_claim_valid", dut.ctl_reb_claim_valid)
      `PXO_GATE_CHECK("ctl_reb_flush", dut.ctl_reb_flush)
      `PXO_GATE_CHECK("ctl_eq_abort", dut.ctl_eq_abort)
      `PXO_GATE_CHECK("ctl_eq_stats_ready", dut.ctl_eq_stats_ready)
      `PXO_GATE_CHECK("ctl_srch_idle", dut.ctl_srch_idle)
      `PXO_GATE_CHECK("ctl_carrier_cfg", dut.ctl_carrier_cfg)
      `PXO_GATE_CHECK("ctl_ingress_cfg", dut.ctl_ingress_cfg)
      `PXO_GATE_CHECK("ctl_fram_cfg", dut.ctl_fram_cfg)
      `PXO_GATE_CHECK("ctl_be_cfg", dut.ctl_be_cfg)
      `PXO_GATE_CHECK("ctl_fram_abs_slot", dut.ctl_fram_abs_slot)
      for (entry = 0; entry < INFLIGHT_DEPTH; entry = entry + 1) begin
        `PXO_GATE_CHECK("ctl_be_table valid", dut.ctl_be_table[entry*TABLE_ENTRY_W+TABLE_ENTRY_W-1])
      end
      for (entry = 0; entry < N_WIN; entry = entry + 1) begin
        `PXO_GATE_CHECK("ctl_win_req sel, write, commit",
                        dut.ctl_win_req[entry*WIN_REQ_W+WIN_REQ_W-1-:3])
      end
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("prdata", dut.prdata)
      `PXO_GATE_NOTE("m_axi_awaddr", dut.m_axi_awaddr)
      `PXO_GATE_NOTE("m_axi_wdata", dut.m_axi_wdata)
      `PXO_GATE_NOTE("m_axi_wlast", dut.m_axi_wlast)
      `PXO_GATE_NOTE("ctl_reb_claim", dut.ctl_reb_claim)
      `PXO_GATE_NOTE("ctl_be_table", dut.ctl_be_table)
      `PXO_GATE_NOTE("ctl_win_req", dut.ctl_win_req)
    end
  endtask

endmodule
