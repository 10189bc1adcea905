// Release order of double-symbol DMRS occasions

module pxo_test_dmrs_release
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned TAG = 8'h31;
  localparam int unsigned SLOT = 100;

  // Every DMRS release with its cycle
  bit          watching;
  longint      release_cycle[$];
  int unsigned release_pos  [$];
  longint      cycle;

  always @(posedge tb.clk) begin
    cycle++;
    if (watching && tb.dut.dmrs_reb_release) begin
      release_cycle.push_back(cycle);
      release_pos.push_back(int'(tb.dut.dmrs_reb_release_pos));
      $display("dmrs release: position %0d in cycle %0d", tb.dut.dmrs_reb_release_pos, cycle);
    end
  end

  initial begin
    if (tb.test_is("top_dmrs_release_order")) begin
      slot_desc_t  desc;
      int unsigned seq;
      int unsigned first_sym[2];
      tb.dog.set_limit(64'd12 * 23040);
      tb.setup_basic(0, 24, SLOT);

      // Two double-symbol occasions, at symbols 2 and 3 and at 10 and 11
      desc = desc_default(SLOT, TAG);
      desc.alloc.rb_count = 9'd8;
      desc.mode.dmrs_double = 1'b1;
      desc.masks.dmrs_sym_mask = 14'b00_1100_0000_1100;
      first_sym[0] = 2;
      first_sym[1] = 10;
      tb.fw.pxo_slot(desc, seq);
      tb.expect_ok(desc, seq, 1'b0);

      cycle = 0;
      watching = 1'b1;
      tb.fw.pxo_enable();
      tb.wait_all(64'd3 * 23040, "the double-symbol slot");

      // Symbol l first, then symbol l + 1 in the next cycle, at ring positions of an even slot
      tb.check_eq(release_pos.size(), 4, "DMRS releases of the slot");
      for (int occ = 0; occ < 2; occ++) begin
        tb.check_eq(release_pos[2*occ], first_sym[occ], $sformatf(
                    "position of the first release of occasion %0d", occ));
        tb.check_eq(release_pos[2*occ+1], first_sym[occ] + 1, $sformatf(
                    "position of the second release of occasion %0d", occ));
        tb.check_eq(release_cycle[2*occ+1] - release_cycle[2*occ], 1, $sformatf(
                    "cycles between the releases of occasion %0d", occ));
      end
      tb.pass();
    end
  end

endmodule
