// Gate-level reset check of the glue of pxo_top

`timescale 1ns / 1ps

module pxo_top_gate_tb;

  parameter TEST = "gate_pxo_top";

  `include "pxo_top_ports.vh"
  `include "pxo_gate_tb.svh"

  // Record one input bit group of a unit stub
  task check_stub_input;
    input [8*48-1:0] name;
    input unknown_seen;
    begin
      checks = checks + 1;
      if (unknown_seen) begin
        errors = errors + 1;
        if (errors <= MAX_REPORTS) begin
          $display("FAIL %0s: unit input %0s is unknown in cycle %0d", TEST, name, cycle);
        end
      end
    end
  endtask

  // Run the glue with the units replaced by stubs that drive every output low. The glue
  // passes the data inputs straight to the units, so they are driven low as well, and any
  // unknown bit that reaches a unit then comes from the glue itself.
  pxo_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_ant_tvalid('0),
      .s_axis_ant_tready(),
      .s_axis_ant_tdata ('0),
      .paddr            ('0),
      .psel             (1'b0),
      .penable          (1'b0),
      .pwrite           (1'b0),
      .pwdata           ('0),
      .pstrb            ('0),
      .pprot            ('0),
      .prdata           (),
      .pready           (),
      .pslverr          (),
      .m_axi_awvalid    (),
      .m_axi_awready    (1'b1),
      .m_axi_awaddr     (),
      .m_axi_awid       (),
      .m_axi_awlen      (),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awlock     (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awqos      (),
      .m_axi_wvalid     (),
      .m_axi_wready     (1'b1),
      .m_axi_wdata      (),
      .m_axi_wstrb      (),
      .m_axi_wlast      (),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (),
      .m_axi_bid        ('0),
      .m_axi_bresp      ('0),
      .m_axis_llr_tvalid(),
      .m_axis_llr_tready(1'b1),
      .m_axis_llr_tdata (),
      .m_axis_llr_tkeep (),
      .m_axis_llr_tlast (),
      .m_axis_llr_tuser (),
      .irq              ()
  );

  // Check the block's outputs, then every input of every unit
  task check_controls;
    begin
      `PXO_GATE_CHECK("s_axis_ant_tready", dut.s_axis_ant_tready)
      `PXO_GATE_CHECK("pready", dut.pready)
      `PXO_GATE_CHECK("pslverr", dut.pslverr)
      `PXO_GATE_CHECK("m_axi_awvalid", dut.m_axi_awvalid)
      `PXO_GATE_CHECK("m_axi_wvalid", dut.m_axi_wvalid)
      `PXO_GATE_CHECK_WITH("m_axi_wlast", dut.m_axi_wvalid, dut.m_axi_wlast)
      `PXO_GATE_CHECK("m_axi_bready", dut.m_axi_bready)
      `PXO_GATE_CHECK("m_axis_llr_tvalid", dut.m_axis_llr_tvalid)
      `PXO_GATE_CHECK_WITH("m_axis_llr_tlast", dut.m_axis_llr_tvalid, dut.m_axis_llr_tlast)
      `PXO_GATE_CHECK_WITH("m_axis_llr_tkeep", dut.m_axis_llr_tvalid, dut.m_axis_llr_tkeep)
      `PXO_GATE_CHECK_WITH("m_axis_llr_tuser", dut.m_axis_llr_tvalid, dut.m_axis_llr_tuser)
      `PXO_GATE_CHECK("irq", dut.irq)
      dut.u_ctl.check_inputs;
      dut.u_ingress.check_inputs;
      dut.u_fram.check_inputs;
      dut.u_fft.check_inputs;
      dut.u_reb.check_inputs;
      dut.u_dmrs.check_inputs;
      dut.u_chest.check_inputs;
      dut.u_mmse.check_inputs;
      dut.u_eq.check_inputs;
      dut.u_pss.check_inputs;
      dut.u_sss.check_inputs;
      dut.u_trk.check_inputs;
    end
  endtask

  // Report the outputs that carry data
  task note_data;
    begin
      `PXO_GATE_NOTE("prdata", dut.prdata)
      `PXO_GATE_NOTE("m_axi_awaddr", dut.m_axi_awaddr)
      `PXO_GATE_NOTE("m_axi_wdata", dut.m_axi_wdata)
      `PXO_GATE_NOTE("m_axis_llr_tdata", dut.m_axis_llr_tdata)
    end
  endtask

endmodule
