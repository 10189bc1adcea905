// Search of a cell half a subcarrier off, then tracked slots checked against the sent bits

module pxo_test_track_half
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam logic [APB_ADDR_W-1:0] RegTrkNco = REG_WIN_TRK + 12'h24;

  // Case settings
  int unsigned n_rb;
  int unsigned ssb_center;
  int unsigned backoff;
  int unsigned search_pace;
  int unsigned track_pace;
  longint      start_at;
  int unsigned sfn;
  int unsigned half;
  int unsigned n_id2;
  int unsigned period_code;
  int unsigned bursts;
  int unsigned pci;
  int unsigned ssb_index;
  int          cfo_hz;
  int          bound_hz;
  int unsigned trk_enable;
  int unsigned fll_bw_hz;
  int unsigned dll_bw_hz;
  longint      vectors;
  string       reg_names[$];
  logic [31:0] reg_values[$];
  slot_desc_t  descs[$];

  // Sent bits of every slot, 128 a line
  int unsigned           bit_tag[$];
  int unsigned           bit_count[$];
  int unsigned           bit_first[$];
  logic [127:0]          bit_lines[$];

  // Hard decisions of the LLR stream
  bit          watching;
  int unsigned slot_index;
  int unsigned llr_index;
  int unsigned slot_errors[$];
  int unsigned zero_llrs;

  initial begin
    watching = 1'b0;
    slot_index = 0;
    llr_index = 0;
    zero_llrs = 0;
  end

  function automatic string word_at(input string line, input int index);
    string word;
    int    count;
    int    i;
    count = 0;
    i = 0;
    while (i < line.len()) begin
      while (i < line.len() && line[i] == " ") i++;
      word = "";
      while (i < line.len() && line[i] != " " && line[i] != "\n") begin
        word = {word, line[i]};
        i++;
      end
      if (word != "") begin
        if (count == index) begin
          return word;
        end
        count++;
      end
    end
    return "";
  endfunction

  task automatic load_case(input string path);
    int          fd;
    string       line;
    string       word;
    string       name;
    logic [31:0] h;
    logic [31:0] w[DESC_WORDS];
    slot_desc_t  desc;
    longint      a;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb.fail({"cannot open ", path});
    end
    vectors = -1;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      word = word_at(line, 0);
      case (word)
        "carrier": void'($sscanf(line, "%s %d %d %d", word, a, n_rb, ssb_center));
        "timing": void'($sscanf(line, "%s %d %d", word, a, backoff));
        "pace": void'($sscanf(line, "%s %d %d", word, search_pace, track_pace));
        "start_at": void'($sscanf(line, "%s %d", word, start_at));
        "frame": void'($sscanf(line, "%s %d %d", word, sfn, half));
        "search": void'($sscanf(line, "%s %d %d %d", word, n_id2, period_code, bursts));
        "cell": void'($sscanf(line, "%s %d %d %d", word, pci, ssb_index, cfo_hz));
        "bound": void'($sscanf(line, "%s %d", word, bound_hz));
        "loops": void'($sscanf(line, "%s %d %d %d", word, trk_enable, fll_bw_hz, dll_bw_hz));
        "vectors": void'($sscanf(line, "%s %d", word, vectors));
        "reg": begin
          if ($sscanf(line, "%s %s %h", word, name, h) != 3) begin
            tb.fail({"bad line in ", path, ": ", line});
          end
          reg_names.push_back(name);
          reg_values.push_back(h);
        end
        "desc": begin
          if ($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", word, w[0],
                      w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9], w[10], w[11], w[12],
                      w[13], w[14], w[15]) != 17) begin
            tb.fail({"bad line in ", path, ": ", line});
          end
          for (int k = 0; k < DESC_WORDS; k++) begin
            desc[k*32+:32] = w[k];
          end
          descs.push_back(desc);
        end
        default: tb.fail({"bad line in ", path, ": ", line});
      endcase
    end
    $fclose(fd);
    if (vectors < 0 || descs.size() == 0 || reg_names.size() == 0) begin
      tb.fail({path, " misses its vectors, descriptors or registers"});
    end
    $display("half: %0d descriptors, %0d vectors, cell %0d SSB %0d at %0d Hz, bound %0d Hz",
             descs.size(), vectors, pci, ssb_index, cfo_hz, bound_hz);
  endtask

  task automatic load_bits(input string path);
    int           fd;
    string        line;
    string        word;
    int unsigned  tag;
    int unsigned  slot;
    int unsigned  count;
    int unsigned  left;
    logic [127:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb.fail({"cannot open ", path});
    end
    left = 0;
    while ($fgets(line, fd) != 0) begin
      if (left != 0) begin
        if ($sscanf(line, "%h", value) != 1) begin
          tb.fail({"bad line in ", path, ": ", line});
        end
        bit_lines.push_back(value);
        left--;
        continue;
      end
      if ($sscanf(line, "%s %h %d %d", word, tag, slot, count) != 4 || word != "slot") begin
        tb.fail({"bad line in ", path, ": ", line});
      end
      bit_tag.push_back(tag);
      bit_count.push_back(count);
      bit_first.push_back(bit_lines.size());
      slot_errors.push_back(0);
      left = (count + 127) / 128;
    end
    $fclose(fd);
    if (left != 0) begin
      tb.fail({path, " ends short"});
    end
  endtask

  // Compare the sign of every accepted LLR with the bit that was sent, positive meaning 0
  always @(posedge tb.clk) begin
    if (watching && tb.rst_n && tb.m_axis_llr_tvalid && tb.m_axis_llr_tready) begin
      llr_tuser_t user;
      user = llr_tuser_t'(tb.m_axis_llr_tuser);
      if (slot_index >= bit_tag.size()) begin
        tb.fail($sformatf("LLR beat of tag 0x%02h after the last expected slot", user.tag));
      end
      if (user.tag != bit_tag[slot_index]) begin
        tb.fail($sformatf("LLR beat of tag 0x%02h, expected tag 0x%02h", user.tag,
                          bit_tag[slot_index]));
      end
      for (int i = 0; i < LLR_PER_BEAT; i++) begin
        if (tb.m_axis_llr_tkeep[i]) begin
          logic signed [7:0] llr;
          logic              sent;
          logic [127:0]      row;
          llr = tb.m_axis_llr_tdata[8*i+:8];
          row = bit_lines[bit_first[slot_index] + llr_index / 128];
          sent = row[llr_index % 128];
          if (llr == 0) begin
            zero_llrs++;
            slot_errors[slot_index]++;
          end else if ((llr < 0) != sent) begin
            slot_errors[slot_index]++;
          end
          llr_index++;
        end
      end
      if (tb.m_axis_llr_tlast) begin
        tb.check_eq(llr_index, bit_count[slot_index],
                    $sformatf("LLRs of tag 0x%02h", bit_tag[slot_index]));
        $display("[%0d] half: slot tag 0x%02h, %0d LLRs, %0d hard decisions differ from the sent bits",
                 tb.clk_rst.cycle, bit_tag[slot_index], llr_index, slot_errors[slot_index]);
        slot_index++;
        llr_index = 0;
      end
    end
  end

  function automatic real word_hz(input logic [31:0] word);
    return real'($signed(word)) * real'(fft_points(0)) * 30.0e3 / 4294967296.0;
  endfunction

  // Search and the registers the bit-true search model gives
  task automatic run_search();
    search_result_t r;
    logic [31:0]    value;
    tb.fw.pxo_carrier(fft_points(0), 30, n_rb, 4, 0.0);
    tb.fw.pxo_ssb_center(ssb_center, 1'b0);
    // DC removal off, as the search model of the case has it
    tb.fw.pxo_ingress(1'b0, 16'h1000, 32'h0);
    tb.fw.pxo_timing(0, backoff);
    tb.fw.pxo_ring(32'h1000_0000, 64);
    tb.fw.irq_enable(8'(1 << IRQ_SEARCH_DONE));
    tb.apb.write(REG_SRCH_FRAME, (32'(half) << 16) | 32'(sfn));
    tb.ant.set_pace(search_pace);
    tb.fw.pxo_enable();
    tb.dog.arm(longint'((tb.fw.srch_restarts + 1) * (bursts + 3) + 1) * 30 * fft_points(0) *
               srch_period_ms(period_code) * search_pace, "the search to end");
    tb.ant.wait_vectors(start_at);
    tb.fw.pxo_search(n_id2, srch_period_ms(period_code), bursts, r);
    tb.dog.disarm();
    tb.check_eq(r.state, SRCH_FOUND, "search state");
    tb.check_eq(r.pci, pci, "PCI");
    tb.check_eq(r.ssb_index, ssb_index, "SSB index");
    tb.check(r.cfo_hz >= cfo_hz - bound_hz && r.cfo_hz <= cfo_hz + bound_hz,
             $sformatf("search CFO %0d Hz, true %0d Hz, bound %0d Hz", r.cfo_hz, cfo_hz,
                       bound_hz));
    foreach (reg_names[i]) begin
      int k;
      k = -1;
      case (reg_names[i])
        "SRCH_PCI": k = 4;
        "SRCH_CFO": k = 5;
        "SRCH_CFO_PARTS": k = 6;
        "SRCH_T_OFF": k = 7;
        "SRCH_PSS_AT": k = 8;
        default: tb.fail({"unknown register ", reg_names[i]});
      endcase
      tb.check_eq(r.window[k], reg_values[i], {reg_names[i], " against the search model"});
    end
    value = r.window[6];
    tb.check_eq($signed(value[2:0]), 1, "CFO hypothesis of a carrier 15 kHz above the NCO");
    $display("half: FOUND PCI %0d SSB %0d, CFO %0d Hz with hypothesis +1, registers as the model gives",
             r.pci, r.ssb_index, r.cfo_hz);
  endtask

  // Loops on, descriptors pushed, every slot expected by count and every record under a mask
  task automatic start_tracking();
    int unsigned seq;
    tb.fw.pxo_track(trk_enable != 0, real'(fll_bw_hz), real'(dll_bw_hz));
    tb.ant.set_pace(track_pace);
    foreach (descs[i]) begin
      tb.fw.pxo_slot(descs[i], seq);
      tb.expect_ok(descs[i], seq, 1'b0, 1'b1);
    end
    watching = 1'b1;
  endtask

  // Residual CFO of every record and the NCO word against the true offset
  task automatic check_frequency();
    logic [31:0] word;
    real         nco_hz;
    foreach (tb.mem.bursts[i]) begin
      comp_rec_t rec;
      rec = rec_from_words(tb.mem.bursts[i].words);
      tb.check(rec.residual_cfo >= -bound_hz && rec.residual_cfo <= bound_hz,
               $sformatf("record of slot %0d: residual CFO %0d Hz, bound %0d Hz", rec.abs_slot,
                         rec.residual_cfo, bound_hz));
      $display("half: record of slot %0d residual CFO %0d Hz, timing error %0d/256 sample",
               rec.abs_slot, int'(rec.residual_cfo), int'(rec.timing_error));
    end
    tb.apb.read(RegTrkNco, word);
    nco_hz = word_hz(word);
    tb.check(nco_hz >= real'(cfo_hz - bound_hz) && nco_hz <= real'(cfo_hz + bound_hz),
             $sformatf("TRK_NCO %08h is %0.1f Hz, true %0d Hz, bound %0d Hz", word, nco_hz,
                       cfo_hz, bound_hz));
    $display("half: TRK_NCO %08h, %0.1f Hz against %0d Hz", word, nco_hz, cfo_hz);
  endtask

  initial begin
    if (tb.test_is("top_track_half")) begin
      string case_dir;
      if (!$value$plusargs("case=%s", case_dir)) begin
        tb.fail("no +case= directory given");
      end
      tb.wait_reset_done();
      load_case({case_dir, "/half.txt"});
      load_bits({case_dir, "/expect_bits.txt"});
      tb.ant.load_file({case_dir, "/antenna.hex"});
      tb.check_eq(tb.ant.file_vectors, vectors, "waveform vectors");
      run_search();
      start_tracking();
      tb.dog.arm(64'd8 * 15 * fft_points(0) * track_pace, "the tracked slots");
      while (!tb.ant.finished()) begin
        @(posedge tb.clk);
      end
      tb.dog.disarm();
      tb.wait_all(64'd8 * 15 * fft_points(0) * track_pace, "every tracked slot and record");
      tb.check_eq(slot_index, bit_tag.size(), "slots whose hard decisions were compared");
      foreach (slot_errors[i]) begin
        tb.check_eq(slot_errors[i], 0, $sformatf("hard decisions of tag 0x%02h that differ from the sent bits",
                                                 bit_tag[i]));
      end
      check_frequency();
      tb.pass();
    end
  end

endmodule
