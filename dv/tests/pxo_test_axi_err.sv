// Error responses on record writes

module pxo_test_axi_err
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  initial begin
    if (tb.test_is("top_axi_err")) begin
      slot_desc_t  d;
      int unsigned seq;
      logic [IRQ_W-1:0] irq_status;

      tb.dog.set_limit(64'd10 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.mem.set_random(6, tb.test_seed());
      tb.mem.resp_map[1] = RESP_SLVERR;
      tb.mem.resp_map[2] = RESP_DECERR;
      tb.mem.resp_map[4] = RESP_SLVERR;
      tb.fw.irq_enable(8'h08);

      // Six LATE records and one slot, the second, third and fifth records get errors
      for (int i = 0; i < 6; i++) begin
        d = desc_default(90 + i, i + 1);
        tb.fw.pxo_slot(d, seq);
        tb.expect_late(d, seq);
      end
      d = desc_default(100, 7);
      tb.fw.pxo_slot(d, seq);
      tb.expect_ok(d, seq, 1'b0);
      tb.fw.pxo_enable();

      tb.wait_all(64'd3 * 23040, "seven records");
      tb.run_cycles(200);
      tb.check_eq(tb.mem.aw_count, 7, "record bursts issued, errors are not retried");
      tb.apb.read_check(REG_RING_WPTR, 32'd7, '1, "RING_WPTR after seven responses");
      tb.apb.read_check(REG_AXI_ERR_CNT, 32'd3, '1, "AXI_ERR_CNT");
      tb.apb.read_check(REG_AXI_ERR_ADDR, 32'h1000_0000 + 4 * REC_BYTES, '1,
                        "AXI_ERR_ADDR of the last failed record");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_AXI_ERROR] && irq_status[IRQ_COMPLETION],
               $sformatf("IRQ_STATUS %02h lacks AXI_ERROR or COMPLETION", irq_status));
      @(negedge tb.clk);
      tb.check(tb.irq == 1'b1, "irq low with AXI_ERROR enabled and set");
      tb.fw.irq_clear(8'h08);
      @(negedge tb.clk);
      tb.check(tb.irq == 1'b0, "irq high after AXI_ERROR was cleared");
      tb.pass();
    end
  end

endmodule
