// LLR counts and stream rules over a mix of allocations

module pxo_test_llr_count
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  slot_desc_t descs[$];
  string      labels[$];

  task automatic add(input slot_desc_t d, input string label);
    descs.push_back(d);
    labels.push_back(label);
  endtask

  // One descriptor per feature of the RE map
  task automatic build();
    slot_desc_t d;

    d = desc_default(100, 1);
    d.alloc.rb_count = 9'd24;
    d.mode.layers = 3'd4;
    d.mode.qam = QAM_256;
    d.mode.cdm_no_data = 2'd2;
    d.masks.dmrs_sym_mask = 14'b00_1000_0000_0100;
    d.dmrs.port = {4'd3, 4'd2, 4'd1, 4'd0};
    add(d, "full band, four layers of 256QAM, DMRS at 2 and 11");

    d = desc_default(101, 2);
    d.alloc.rb_start = 9'd3;
    d.alloc.rb_count = 9'd17;
    d.mode.layers = 3'd2;
    d.mode.qam = QAM_64;
    d.mode.dmrs_type = DMRS_TYPE2;
    d.mode.cdm_no_data = 2'd3;
    d.masks.dmrs_sym_mask = 14'b00_1000_1000_0100;
    d.dmrs.port = {4'd0, 4'd0, 4'd2, 4'd0};
    add(d, "type 2, three CDM groups without data, two layers of 64QAM");

    d = desc_default(102, 3);
    d.alloc.rb_count = 9'd12;
    d.mode.layers = 3'd4;
    d.mode.qam = QAM_16;
    d.mode.dmrs_double = 1'b1;
    d.mode.cdm_no_data = 2'd1;
    d.masks.dmrs_sym_mask = 14'b00_1100_0000_1100;
    d.dmrs.port = {4'd5, 4'd4, 4'd1, 4'd0};
    add(d, "double-symbol type 1 at 2-3 and 10-11, one CDM group without data");

    d = desc_default(103, 4);
    d.alloc.rb_count = 9'd24;
    d.ssb.rb_start = 9'd4;
    d.ssb.rb_count = 5'd20;
    d.masks.ssb_sym_mask = 14'b00_0000_1111_0000;
    add(d, "SSB RBs 4 to 23 in symbols 4 to 7");

    d = desc_default(104, 5);
    d.alloc.rb_count = 9'd24;
    d.mode.qam = QAM_16;
    d.rm[0].lo.enable = 1'b1;
    d.rm[0].lo.rb_start = 9'd0;
    d.rm[0].lo.rb_count = 9'd24;
    d.rm[0].lo.rb_period = 4'd1;
    d.rm[0].hi.sc_mask = 12'b0001_0001_0001;
    d.rm[0].hi.sym_mask = 14'b00_0010_0010_0000;
    d.rm[1].lo.enable = 1'b1;
    d.rm[1].lo.rb_start = 9'd3;
    d.rm[1].lo.rb_count = 9'd18;
    d.rm[1].lo.rb_period = 4'd4;
    d.rm[1].hi.sc_mask = 12'hFFF;
    d.rm[1].hi.sym_mask = 14'b10_0000_0000_0000;
    d.rm[2].lo.enable = 1'b0;
    d.rm[2].lo.rb_count = 9'd24;
    d.rm[2].lo.rb_period = 4'd1;
    d.rm[2].hi.sc_mask = 12'hFFF;
    d.rm[2].hi.sym_mask = 14'h3FFF;
    add(d, "TRS-like pattern, a pattern every fourth RB, a disabled pattern");

    d = desc_default(105, 6);
    d.mode.sym_start = 4'd0;
    d.mode.sym_count = 4'd14;
    d.alloc.rb_start = 9'd23;
    d.alloc.rb_count = 9'd1;
    d.dmrs_ref.ref_rb = -13'sd23;
    d.mode.qam = QAM_64;
    add(d, "symbols 0 to 13 on the top RB, reference point at the allocation");

    d = desc_default(105, 7);
    d.alloc.rb_start = 9'd5;
    d.alloc.rb_count = 9'd7;
    d.mode.sym_start = 4'd5;
    d.mode.sym_count = 4'd6;
    d.masks.dmrs_sym_mask = 14'b00_0000_0010_0000;
    d.mode.layers = 3'd3;
    d.mode.cdm_no_data = 2'd2;
    d.dmrs.port = {4'd0, 4'd2, 4'd1, 4'd0};
    add(d, "second PDSCH in the same slot, three layers, symbols 5 to 10");

    d = desc_default(106, 8);
    d.alloc.rb_count = 9'd1;
    d.mode.sym_count = 4'd1;
    d.mode.cdm_no_data = 2'd1;
    add(d, "one RB of one DMRS symbol");

    d = desc_default(106, 9);
    d.alloc.rb_count = 9'd2;
    d.mode.sym_count = 4'd1;
    d.mode.cdm_no_data = 2'd2;
    add(d, "one DMRS symbol with both CDM groups without data, no data RE");
  endtask

  initial begin
    if (tb.test_is("top_llr_count")) begin
      int unsigned seq;
      tb.dog.set_limit(64'd14 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.sink.set_random(30, tb.test_seed());
      tb.sink.set_long_stalls(5, 400);
      tb.mem.set_random(4, tb.test_seed() + 1);
      build();
      foreach (descs[i]) begin
        tb.fw.pxo_slot(descs[i], seq);
        tb.expect_ok(descs[i], seq, 1'b0);
        $display("llr_count: tag %0d expects %0d REs and %0d LLRs: %s", descs[i].slot.tag,
                 desc_re_count(descs[i]), desc_llr_count(descs[i]), labels[i]);
      end
      tb.fw.pxo_enable();
      tb.wait_all(64'd3 * 23040, "every slot and record");
      $display("llr_count: sink ready on %0d of %0d cycles", tb.sink.ready_cycles,
               tb.sink.cycle);
      tb.pass();
    end
  end

endmodule
