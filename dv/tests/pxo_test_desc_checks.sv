// Descriptor checks on push

module pxo_test_desc_checks
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  int unsigned queued;
  int unsigned accepted;
  int unsigned refused;

  // Push a variant and check the outcome and the queue count
  task automatic try_push(input slot_desc_t desc, input bit expect_ok, input string label);
    int unsigned count_before;
    int unsigned count_after;
    int unsigned seq;
    if (expect_ok && queued == QUEUE_DEPTH) begin
      tb.fw.pxo_soft_reset();
      tb.fw.queue_count(count_after);
      tb.check_eq(count_after, 0, "queue count after a soft reset");
      queued = 0;
    end
    tb.fw.queue_count(count_before);
    tb.fw.pxo_stage(desc);
    tb.fw.pxo_push(!expect_ok, seq);
    tb.fw.queue_count(count_after);
    tb.check_eq(count_after, count_before + (expect_ok ? 1 : 0),
                {"queue count after push of ", label});
    if (expect_ok) begin
      queued++;
      accepted++;
    end else begin
      refused++;
    end
    $display("desc_checks: %s %s", expect_ok ? "accepted" : "refused ", label);
  endtask

  function automatic slot_desc_t base();
    return desc_default(100, 1);
  endfunction

  // Write CARRIER while disabled, then try to enable
  task automatic enable_case(input int unsigned fft_code, input int unsigned n_rb,
                             input bit expect_ok);
    logic  [31:0] status;
    string        label;
    label = $sformatf("enable with N_RB %0d at FFT %0d", n_rb, fft_points(fft_code));
    tb.apb.write(REG_CARRIER, (32'(n_rb) << 16) | 32'(fft_code));
    if (expect_ok) begin
      tb.apb.write(REG_CTRL, 32'h1);
    end else begin
      tb.apb.write_err(REG_CTRL, 32'h1);
    end
    tb.apb.read(REG_STATUS, status);
    tb.check(status[1] == expect_ok, {"STATUS.ENABLED after ", label});
    tb.apb.write(REG_CTRL, 32'h0);
    if (expect_ok) begin
      accepted++;
    end else begin
      refused++;
    end
    $display("desc_checks: %s %s", expect_ok ? "accepted" : "refused ", label);
  endtask

  // Write SSB_CENTER while disabled, enable, then try to start a search
  task automatic search_case(input int unsigned center, input bit half, input bit expect_ok);
    logic  [31:0] value;
    string        label;
    string        half_text;

    // Pick the suffix in a string, because a choice between two literals is a packed value
    // that %s prints with the empty one padded by spaces
    half_text = "";
    if (half) begin
      half_text = " and HALF";
    end
    label = $sformatf("search start with SSB_CENTER %0d%s at N_RB 24", center, half_text);
    tb.apb.write(REG_SSB_CENTER, 32'(center) | (32'(half) << 16));
    tb.apb.write(REG_CTRL, 32'h1);
    if (expect_ok) begin
      tb.apb.write(REG_SRCH_CTRL, SRCH_CTRL_RESET | 32'h1);
    end else begin
      tb.apb.write_err(REG_SRCH_CTRL, SRCH_CTRL_RESET | 32'h1);
    end
    tb.apb.read(REG_SRCH_CTRL, value);
    tb.check(value[0] == expect_ok, {"SRCH_CTRL.START after ", label});
    tb.apb.write(REG_CTRL, 32'h0);
    if (expect_ok) begin
      accepted++;
    end else begin
      refused++;
    end
    $display("desc_checks: %s %s", expect_ok ? "accepted" : "refused ", label);
  endtask

  // Carriers that the FFT size cannot hold, and SSB positions outside the carrier
  task automatic register_cases();
    enable_case(0, 0, 1'b0);
    enable_case(0, 43, 1'b0);
    enable_case(0, 42, 1'b1);
    enable_case(1, 86, 1'b0);
    enable_case(1, 85, 1'b1);
    enable_case(2, 171, 1'b0);
    enable_case(2, 170, 1'b1);
    enable_case(3, 274, 1'b0);
    enable_case(3, 511, 1'b0);
    enable_case(3, 273, 1'b1);
    tb.apb.write(REG_CARRIER, (32'd24 << 16) | 32'd0);
    search_case(119, 1'b0, 1'b0);
    search_case(169, 1'b0, 1'b0);
    search_case(168, 1'b1, 1'b0);
    search_case(4095, 1'b0, 1'b0);
  endtask

  task automatic refused_cases();
    slot_desc_t d;
    int         bad_layers[4];
    bad_layers = '{0, 5, 6, 7};

    // Layers
    foreach (bad_layers[i]) begin
      d = base();
      d.mode.layers = 3'(bad_layers[i]);
      try_push(d, 1'b0, $sformatf("layers %0d", d.mode.layers));
    end

    // RB range against N_RB 24
    d = base();
    d.alloc.rb_count = '0;
    try_push(d, 1'b0, "rb_count 0");
    d = base();
    d.alloc.rb_start = 9'd21;
    d.alloc.rb_count = 9'd4;
    try_push(d, 1'b0, "rb 21+4 past N_RB");
    d = base();
    d.alloc.rb_start = 9'd24;
    d.alloc.rb_count = 9'd1;
    try_push(d, 1'b0, "rb 24+1 past N_RB");
    d = base();
    d.alloc.rb_count = 9'd511;
    try_push(d, 1'b0, "rb_count 511");

    // Symbol range
    d = base();
    d.mode.sym_count = '0;
    try_push(d, 1'b0, "sym_count 0");
    d = base();
    d.mode.sym_count = 4'd13;
    try_push(d, 1'b0, "sym 2+13 past 14");
    d = base();
    d.mode.sym_start = 4'd14;
    d.mode.sym_count = 4'd1;
    d.masks.dmrs_sym_mask = '0;
    try_push(d, 1'b0, "sym_start 14");
    d = base();
    d.mode.sym_start = 4'd15;
    d.mode.sym_count = 4'd1;
    try_push(d, 1'b0, "sym_start 15");

    // DMRS symbols
    d = base();
    d.masks.dmrs_sym_mask = '0;
    try_push(d, 1'b0, "empty DMRS mask");
    d = base();
    d.masks.dmrs_sym_mask = 14'b00_0000_0000_0110;
    try_push(d, 1'b0, "DMRS symbol 1 before the PDSCH");
    d = base();
    d.mode.sym_count = 4'd8;
    d.masks.dmrs_sym_mask = 14'b00_0100_0000_0100;
    try_push(d, 1'b0, "DMRS symbol 10 after the PDSCH");
    d = base();
    d.masks.dmrs_sym_mask = 14'b00_0101_0101_0100;
    try_push(d, 1'b0, "five single-symbol occasions");
    d = base();
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b00_0000_0010_1100;
    try_push(d, 1'b0, "double-symbol DMRS with a lone symbol");
    d = base();
    d.mode.sym_start = 4'd0;
    d.mode.sym_count = 4'd14;
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b10_0000_0000_0000;
    try_push(d, 1'b0, "double-symbol occasion starting at symbol 13");
    d = base();
    d.mode.sym_start = 4'd0;
    d.mode.sym_count = 4'd14;
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b00_0011_1111_1111;
    try_push(d, 1'b0, "five double-symbol occasions");

    // CDM groups without data
    d = base();
    d.mode.cdm_no_data = 2'd0;
    try_push(d, 1'b0, "type 1 cdm_no_data 0");
    d = base();
    d.mode.cdm_no_data = 2'd3;
    try_push(d, 1'b0, "type 1 cdm_no_data 3");
    d = base();
    d.mode.dmrs_type = DMRS_TYPE2;
    d.mode.cdm_no_data = 2'd0;
    try_push(d, 1'b0, "type 2 cdm_no_data 0");

    // Ports
    d = base();
    d.dmrs.port[0] = 4'd8;
    try_push(d, 1'b0, "type 1 port 8");
    d = base();
    d.mode.dmrs_type = DMRS_TYPE2;
    d.mode.cdm_no_data = 2'd3;
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b00_0000_0000_1100;
    d.dmrs.port[0] = 4'd12;
    try_push(d, 1'b0, "type 2 port 12");
    d.dmrs.port[0] = 4'd15;
    try_push(d, 1'b0, "type 2 port 15");
    d = base();
    d.dmrs.port[0] = 4'd2;
    try_push(d, 1'b0, "type 1 port 2 in CDM group 1 with cdm_no_data 1");
    d = base();
    d.mode.dmrs_type = DMRS_TYPE2;
    d.mode.cdm_no_data = 2'd2;
    d.dmrs.port[0] = 4'd4;
    try_push(d, 1'b0, "type 2 port 4 in CDM group 2 with cdm_no_data 2");
    d = base();
    d.dmrs.port[0] = 4'd4;
    try_push(d, 1'b0, "type 1 port 4 without double-symbol DMRS");
    d = base();
    d.mode.dmrs_type = DMRS_TYPE2;
    d.dmrs.port[0] = 4'd6;
    try_push(d, 1'b0, "type 2 port 6 without double-symbol DMRS");
    d = base();
    d.mode.layers = 3'd2;
    d.dmrs.port = {4'd3, 4'd2, 4'd0, 4'd0};
    try_push(d, 1'b0, "two layers on one port");
    d = base();
    d.mode.layers = 3'd4;
    d.mode.cdm_no_data = 2'd2;
    d.dmrs.port = {4'd0, 4'd2, 4'd1, 4'd0};
    try_push(d, 1'b0, "layers 0 and 3 on one port");
    d = base();
    d.mode.layers = 3'd3;
    d.mode.cdm_no_data = 2'd2;
    d.dmrs.port = {4'd0, 4'd8, 4'd1, 4'd0};
    try_push(d, 1'b0, "port 8 on layer 2 of three");

    // Slot number past the frame counter range
    d = base();
    d.slot.abs_slot = abs_slot_t'(ABS_SLOT_MOD);
    try_push(d, 1'b0, "slot 20,480");
    d = base();
    d.slot.abs_slot = '1;
    try_push(d, 1'b0, "slot 32,767");

    // DMRS reference point
    d = base();
    d.dmrs_ref.ref_rb = -13'sd1;
    try_push(d, 1'b0, "ref_rb -1 at rb_start 0");

    // Reserved PRG size
    d = base();
    d.mode.prg_size = prg_size_e'(2'd3);
    try_push(d, 1'b0, "prg_size 3");
    d = base();
    d.alloc.rb_start = 9'd4;
    d.dmrs_ref.ref_rb = -13'sd5;
    try_push(d, 1'b0, "ref_rb -5 at rb_start 4");
  endtask

  task automatic accepted_cases();
    slot_desc_t d;
    try_push(base(), 1'b1, "base descriptor");

    d = base();
    d.mode.layers = 3'd4;
    d.mode.cdm_no_data = 2'd2;
    d.dmrs.port = {4'd3, 4'd2, 4'd1, 4'd0};
    try_push(d, 1'b1, "four layers on ports 0 to 3");
    d = base();
    d.alloc.rb_start = 9'd20;
    d.alloc.rb_count = 9'd4;
    try_push(d, 1'b1, "rb 20+4 up to N_RB");
    d = base();
    d.alloc.rb_count = 9'd24;
    try_push(d, 1'b1, "all 24 RBs");
    d = base();
    d.mode.sym_start = 4'd0;
    d.mode.sym_count = 4'd14;
    try_push(d, 1'b1, "symbols 0 to 13");
    d = base();
    d.masks.dmrs_sym_mask = 14'b00_1001_0010_0100;
    try_push(d, 1'b1, "four single-symbol occasions");
    d = base();
    d.masks.dmrs_sym_mask = 14'b10_0000_0000_0100;
    try_push(d, 1'b1, "DMRS on the first and last PDSCH symbols");
    d = base();
    d.mode.layers = 3'd2;
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b01_1011_0110_1100;
    d.dmrs.port = {4'd0, 4'd0, 4'd5, 4'd4};
    try_push(d, 1'b0, "four double-symbol occasions, more than the two allowed");
    d.masks.dmrs_sym_mask = 14'b00_0011_0110_1100;
    try_push(d, 1'b0, "three double-symbol occasions, more than the two allowed");
    d.masks.dmrs_sym_mask = 14'b00_0110_0000_1100;
    try_push(d, 1'b1, "two double-symbol occasions, ports 4 and 5");
    d = base();
    d.mode.sym_start = 4'd0;
    d.mode.sym_count = 4'd14;
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b11_0000_0000_0000;
    try_push(d, 1'b1, "double-symbol occasion at symbols 12 and 13");
    d = base();
    d.mode.dmrs_type = DMRS_TYPE2;
    d.mode.cdm_no_data = 2'd3;
    d.mode.layers = 3'd4;
    d.dmrs.port = {4'd1, 4'd4, 4'd2, 4'd0};
    try_push(d, 1'b1, "type 2, four layers in three CDM groups");
    d = base();
    d.mode.dmrs_type = DMRS_TYPE2;
    d.mode.cdm_no_data = 2'd3;
    d.mode.dmrs_double = 1'b1;
    d.masks.dmrs_sym_mask = 14'b00_0000_0000_1100;
    d.dmrs.port[0] = 4'd11;
    try_push(d, 1'b1, "type 2 port 11 with double-symbol DMRS");
    d = base();
    d.dmrs.port = {4'd0, 4'd0, 4'd0, 4'd0};
    try_push(d, 1'b1, "one layer, unused ports equal");
    d = base();
    d.alloc.rb_start = 9'd4;
    d.dmrs_ref.ref_rb = -13'sd4;
    try_push(d, 1'b1, "ref_rb -4 at rb_start 4");
    d = base();
    d.slot.rsvd0 = 1'b1;
    d.mode.rsvd1 = 1'b1;
    d.mode.rsvd6 = 3'b101;
    d.rsvd15 = 32'hDEAD_BEEF;
    try_push(d, 1'b1, "reserved bits set");
    d = base();
    d.slot.time_mode = TIME_INTERP;
    d.mode.qam = QAM_256;
    d.mode.prg_size = PRG_WB;
    try_push(d, 1'b1, "INTERP, 256QAM, wideband PRG");
    d = base();
    d.mode.prg_size = PRG_4;
    try_push(d, 1'b1, "PRG size 4 RBs");
    d = base();
    d.slot.abs_slot = abs_slot_t'(ABS_SLOT_MOD - 1);
    try_push(d, 1'b1, "slot 20,479");
    d = base();
    d.mode.cdm_no_data = 2'd2;
    d.dmrs.port[0] = 4'd3;
    try_push(d, 1'b1, "type 1 port 3 with cdm_no_data 2");
  endtask

  initial begin
    if (tb.test_is("top_desc_checks")) begin
      queued = 0;
      accepted = 0;
      refused = 0;
      tb.setup_basic(0, 24, 100);
      register_cases();
      refused_cases();
      accepted_cases();

      // Start a search with the SSB at the carrier's upper edge, from an empty queue
      tb.fw.pxo_soft_reset();
      search_case(168, 1'b0, 1'b1);
      $display("desc_checks: %0d refused and %0d accepted as specified", refused, accepted);
      tb.pass();
    end
  end

endmodule
