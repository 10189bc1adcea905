// Replay of a model case directory

module pxo_test_case
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  string case_dir;
  string dump_dir;
  logic  overrun_expected;
  int    line_number;
  string file_name;

  // Latency from each slot's last sample to its last LLR
  bit          latency_on;
  longint      latency_limit;
  int unsigned latency_first_slot;
  longint      slot_end_cycle[$];
  longint      latency_worst;
  int unsigned latency_worst_slot;
  int unsigned latency_slots;

  initial begin
    latency_on = 1'b0;
    latency_limit = 0;
    latency_first_slot = 0;
    latency_worst = -1;
    latency_worst_slot = 0;
    latency_slots = 0;
  end

  function automatic real clocks_us(input longint clocks);
    return real'(clocks) * CLK_PERIOD_PS / 1.0e6;
  endfunction

  // Note each slot end when its last vector is taken on every port, and time each closed slot
  always @(posedge tb.clk) begin
    if (latency_on) begin
      while (tb.ant.accepted_min() >= longint'(tb.fw.grid_offset) +
             longint'(slot_end_cycle.size() + 1) * longint'(slot_samples(tb.fw.fft_code))) begin
        slot_end_cycle.push_back(tb.sb.cycle);
      end
      while (tb.sb.closed.size() != 0) begin
        int unsigned k;
        longint      clocks;
        k = (tb.sb.closed[0].abs_slot + 20480 - latency_first_slot) % 20480;
        if (k >= slot_end_cycle.size()) begin
          tb.fail($sformatf("slot %0d closed before its last sample was taken",
                            tb.sb.closed[0].abs_slot));
        end
        clocks = tb.sb.closed[0].cycle - slot_end_cycle[k];
        $display("[%0d] latency: slot %0d tag 0x%02h last LLR %0d clocks (%0.2f us) after its last sample",
                 tb.clk_rst.cycle, tb.sb.closed[0].abs_slot, tb.sb.closed[0].tag, clocks,
                 clocks_us(clocks));
        if (clocks > latency_worst) begin
          latency_worst = clocks;
          latency_worst_slot = tb.sb.closed[0].abs_slot;
        end
        latency_slots++;
        void'(tb.sb.closed.pop_front());
      end
    end
  end

  task automatic latency_report();
    if (!latency_on) begin
      return;
    end
    tb.check(latency_slots != 0, "no slot was timed");
    tb.check_eq(latency_slots, tb.sb.slots_done, "slots timed against slots matched");
    $display("latency: worst %0d clocks (%0.2f us) at slot %0d over %0d slots, limit %0d clocks",
             latency_worst, clocks_us(latency_worst), latency_worst_slot, latency_slots,
             latency_limit);
    if (latency_limit > 0) begin
      tb.check(latency_worst <= latency_limit,
               $sformatf("slot %0d last LLR %0d clocks after its last sample, limit %0d",
                         latency_worst_slot, latency_worst, latency_limit));
    end
  endtask

  function automatic string strip(input string line);
    int last;
    int hash;
    hash = -1;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        hash = i;
        break;
      end
    end
    last = (hash >= 0) ? hash - 1 : line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\r" || line[last] == " " ||
                         line[last] == "\t")) begin
      last--;
    end
    return (last < 0) ? "" : line.substr(0, last);
  endfunction

  task automatic bad_line(input string line);
    tb.fail($sformatf("%s line %0d cannot be parsed: %s", file_name, line_number, line));
  endtask

  // Expected LLR slots with their beats
  task automatic load_llr(input string path);
    int          fd;
    string       line;
    string       word;
    string       flag;
    int unsigned tag;
    int unsigned slot;
    int unsigned count;
    int unsigned beats_left;
    logic [127:0] beat;
    int unsigned slots;
    longint unsigned sum;
    int unsigned lead_low;
    int unsigned lead_high;
    int unsigned lead_beats_left;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb.fail({"cannot open ", path});
    end
    file_name = path;
    line_number = 0;
    beats_left = 0;
    lead_beats_left = 0;
    slots = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) begin
        continue;
      end
      if (beats_left != 0) begin
        if ($sscanf(line, "%h", beat) != 1) begin
          bad_line(line);
        end
        tb.sb.add_beat(beat);
        beats_left--;
        continue;
      end
      if (lead_beats_left != 0) begin
        if ($sscanf(line, "%h", beat) != 1) begin
          bad_line(line);
        end
        test_lead.add_beat(beat);
        lead_beats_left--;
        continue;
      end
      // A checksum line stands for the whole slot
      if ($sscanf(line, "%s %h %d %d %s %h", word, tag, slot, count, flag, sum) == 6 &&
          word == "sum") begin
        if (flag != "req" && flag != "opt") begin
          bad_line(line);
        end
        tb.sb.expect_slot_sum(tag, slot, count, flag == "opt", sum);
        slots++;
        continue;
      end
      // A slot of an overrun is compared by its count, or has its leading LLRs measured
      if ($sscanf(line, "%s %h %d %d %s", word, tag, slot, count, flag) == 5 &&
          word == "count") begin
        if (flag != "req" && flag != "opt") begin
          bad_line(line);
        end
        tb.sb.expect_slot(tag, slot, count, flag == "opt");
        slots++;
        continue;
      end
      if ($sscanf(line, "%s %h %d %d %s %d %d", word, tag, slot, count, flag, lead_low,
                  lead_high) == 7 && word == "lead") begin
        if (flag != "req" && flag != "opt") begin
          bad_line(line);
        end
        tb.sb.expect_slot(tag, slot, count, flag == "opt");
        test_lead.add_slot(tag, slot, count, lead_low, lead_high);
        lead_beats_left = (count + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
        slots++;
        continue;
      end
      if ($sscanf(line, "%s %h %d %d %s", word, tag, slot, count, flag) != 5 || word != "slot" ||
          (flag != "req" && flag != "opt")) begin
        bad_line(line);
      end
      tb.sb.expect_slot_data(tag, slot, count, flag == "opt");
      beats_left = (count + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
      slots++;
    end
    $fclose(fd);
    if (beats_left != 0 || lead_beats_left != 0) begin
      tb.fail($sformatf("%s ends %0d beats short", path, beats_left + lead_beats_left));
    end
    $display("case: %0d expected LLR slots", slots);
  endtask

  task automatic load_records(input string path);
    int          fd;
    string       line;
    string       flag;
    logic [31:0] w[REC_WORDS];
    logic [31:0] m[REC_WORDS];
    bit          masked;
    int unsigned records;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb.fail({"cannot open ", path});
    end
    file_name = path;
    line_number = 0;
    records = 0;
    masked = 1'b0;
    overrun_expected = 1'b0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) begin
        continue;
      end
      if ($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", flag, w[0], w[1],
                  w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9], w[10], w[11], w[12], w[13],
                  w[14], w[15]) != 17 || (flag != "req" && flag != "opt" && flag != "mask") ||
          (flag == "mask" && masked)) begin
        bad_line(line);
      end

      // A mask line gives the compared bits of the record on the next line
      if (flag == "mask") begin
        m = w;
        masked = 1'b1;
        continue;
      end
      if (masked) begin
        tb.sb.expect_record(rec_from_words(w), rec_from_words(m), flag == "opt");
        masked = 1'b0;
      end else begin
        tb.sb.expect_record_words(w, flag == "opt");
      end
      if (w[0][11:8] == ST_OVERRUN) begin
        overrun_expected = 1'b1;
      end
      records++;
    end
    $fclose(fd);
    if (masked) begin
      tb.fail({path, " ends with a mask line"});
    end
    $display("case: %0d expected records", records);
  endtask

  // Limits on the magnitude classes of the received LLRs
  typedef struct {
    string       kind;
    int unsigned cls;
    int unsigned other;
    longint      value;
  } llr_limit_t;

  llr_limit_t llr_limits[$];

  // Magnitude classes and their limits, when the case has them
  task automatic load_llr_classes(input string path);
    int          fd;
    string       line;
    string       word;
    int unsigned tag;
    int unsigned cls;
    int unsigned a;
    int unsigned b;
    int unsigned ranges;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return;
    end
    file_name = path;
    line_number = 0;
    ranges = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) begin
        continue;
      end
      void'($sscanf(line, "%s", word));
      if (word == "range") begin
        if ($sscanf(line, "%s %h %d %d %d", word, tag, cls, a, b) != 5) bad_line(line);
        tb.sb.add_llr_range(tag, cls, a, b);
        ranges++;
      end else if (word == "count" || word == "mean_max" || word == "mean_min" ||
                   word == "abs_max") begin
        if ($sscanf(line, "%s %d %d", word, cls, a) != 3) bad_line(line);
        llr_limits.push_back('{kind: word, cls: cls, other: 0, value: longint'(a)});
      end else if (word == "ratio_max") begin
        if ($sscanf(line, "%s %d %d %d", word, cls, a, b) != 4) bad_line(line);
        llr_limits.push_back('{kind: word, cls: cls, other: a, value: longint'(b)});
      end else begin
        bad_line(line);
      end
    end
    $fclose(fd);
    $display("case: %0d LLR class ranges, %0d limits", ranges, llr_limits.size());
  endtask

  // Check every class limit on the LLRs as received
  task automatic check_llr_classes();
    foreach (llr_limits[i]) begin
      llr_limit_t limit;
      longint     count;
      longint     sum;
      limit = llr_limits[i];
      count = tb.sb.class_count[limit.cls];
      sum = tb.sb.class_sum[limit.cls];
      $display("case: LLR class %0d: %0d LLRs, mean |LLR| %0.3f, largest %0d", limit.cls, count,
               (count == 0) ? 0.0 : real'(sum) / real'(count), tb.sb.class_max[limit.cls]);
      if (limit.kind != "count") begin
        tb.check(count != 0, $sformatf("LLR class %0d received no LLR", limit.cls));
      end
      case (limit.kind)
        "count": tb.check_eq(count, limit.value, $sformatf("LLRs of class %0d", limit.cls));
        "abs_max":
        tb.check(longint'(tb.sb.class_max[limit.cls]) <= limit.value,
                 $sformatf("LLR class %0d has |LLR| %0d, limit %0d", limit.cls,
                           tb.sb.class_max[limit.cls], limit.value));
        "mean_max":
        tb.check(sum * 1000 <= limit.value * count,
                 $sformatf("LLR class %0d mean |LLR| %0.3f above %0.3f", limit.cls,
                           real'(sum) / real'(count), real'(limit.value) / 1000.0));
        "mean_min":
        tb.check(sum * 1000 >= limit.value * count,
                 $sformatf("LLR class %0d mean |LLR| %0.3f below %0.3f", limit.cls,
                           real'(sum) / real'(count), real'(limit.value) / 1000.0));
        "ratio_max": begin
          longint other_count;
          longint other_sum;
          other_count = tb.sb.class_count[limit.other];
          other_sum = tb.sb.class_sum[limit.other];
          tb.check(other_count != 0, $sformatf("LLR class %0d received no LLR", limit.other));
          $display("case: LLR class %0d mean is %0.3f of class %0d, limit %0.3f", limit.cls,
                   (real'(sum) / real'(count)) / (real'(other_sum) / real'(other_count)),
                   limit.other, real'(limit.value) / 1000.0);
          tb.check(sum * other_count * 1000 <= limit.value * other_sum * count,
                   $sformatf("LLR class %0d mean above %0.3f of class %0d", limit.cls,
                             real'(limit.value) / 1000.0, limit.other));
        end
        default: tb.fail({"unknown LLR class limit ", limit.kind});
      endcase
    end
  endtask

  // Run the scenario commands in order
  task automatic run_scenario(input string path);
    int          fd;
    string       line;
    string       cmd;
    string       word;
    int          fields;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    logic [31:0] h;
    logic [31:0] w[DESC_WORDS];
    slot_desc_t  desc;
    int unsigned seq;
    int          scenario_line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb.fail({"cannot open ", path});
    end
    scenario_line = 0;
    while ($fgets(line, fd) != 0) begin
      scenario_line++;
      file_name = path;
      line_number = scenario_line;
      line = strip(line);
      if (line.len() == 0) begin
        continue;
      end
      void'($sscanf(line, "%s", cmd));
      $display("[%0d] case: %s", tb.clk_rst.cycle, line);
      case (cmd)
        "carrier": begin
          int unsigned scs_khz;
          int unsigned n_rx;
          real         f0_hz;
          if ($sscanf(line, "%s %d %d %d %d %f %d", word, a, scs_khz, b, n_rx, f0_hz, c) != 7) begin
            bad_line(line);
          end
          tb.fw.pxo_carrier(a, scs_khz, b, n_rx, f0_hz);
          tb.fw.pxo_ssb_center(c, 1'b0);
        end
        "loops": begin
          if ($sscanf(line, "%s %d %d %d", word, a, b, c) != 4) bad_line(line);
          tb.fw.pxo_track(a != 0, real'(b), real'(c));
        end
        "ingress": begin
          logic [31:0] gain;
          if ($sscanf(line, "%s %d %h %h", word, a, gain, h) != 4) bad_line(line);
          tb.fw.pxo_ingress(a[0], gain[15:0], h);
        end
        "timing": begin
          if ($sscanf(line, "%s %d %d", word, a, b) != 3) bad_line(line);
          tb.fw.pxo_timing(a, b);
        end
        "abs_slot": begin
          if ($sscanf(line, "%s %d", word, a) != 2) bad_line(line);
          tb.fw.pxo_abs_slot(a);
        end
        "drift", "noise_floor", "llr_scale": begin
          if ($sscanf(line, "%s %h", word, h) != 2) bad_line(line);
          tb.apb.write(cmd == "drift" ? REG_DRIFT : cmd == "noise_floor" ? REG_NOISE_FLOOR :
                       REG_LLR_SCALE, h);
        end
        "chest": begin
          if ($sscanf(line, "%s %d", word, a) != 2) bad_line(line);
          tb.apb.write(REG_CHEST, 32'(a));
        end
        "track": begin
          logic [31:0] trk[8];
          if ($sscanf(line, "%s %h %h %h %h %h %h %h %h", word, trk[0], trk[1], trk[2], trk[3],
                      trk[4], trk[5], trk[6], trk[7]) != 9) begin
            bad_line(line);
          end
          // Write gains, threshold, masks and target, then TRK_CTRL
          for (int i = 1; i < 8; i++) begin
            tb.apb.write(REG_WIN_TRK + APB_ADDR_W'(4 * i), trk[i]);
          end
          tb.apb.write(REG_WIN_TRK, trk[0]);
        end
        "ring": begin
          if ($sscanf(line, "%s %h %d", word, h, a) != 3) bad_line(line);
          tb.fw.pxo_ring(h, a);
        end
        "pace": begin
          if ($sscanf(line, "%s %d", word, a) != 2) bad_line(line);
          tb.ant.set_pace(a);
        end
        "replay": begin
          if ($sscanf(line, "%s %d", word, a) != 2) bad_line(line);
          tb.ant.replay(longint'(a));
        end
        "latency": begin
          if ($sscanf(line, "%s %d", word, a) != 2) bad_line(line);
          latency_limit = longint'(a);
          latency_first_slot = tb.fw.next_slot;
          latency_on = 1'b1;
        end
        "hold": begin
          if ($sscanf(line, "%s %d %d", word, a, b) != 3) bad_line(line);
          tb.ant.hold(a, b);
        end
        "sink": begin
          string mode;
          fields = $sscanf(line, "%s %s %d %d", word, mode, a, b);
          if (mode == "ready" && line == "sink ready") begin
            tb.sink.mode = SINK_READY;
          end else if (mode == "hold" && line == "sink hold") begin
            tb.sink.mode = SINK_HOLD;
          end else if (mode == "random" && fields == 4) begin
            tb.sink.set_random(a, b);
          end else if (mode == "periodic" && fields == 4) begin
            tb.sink.set_periodic(a, b);
          end else begin
            bad_line(line);
          end
        end
        "axi": begin
          if ($sscanf(line, "%s %d %d %d", word, a, b, c) != 4) bad_line(line);
          tb.mem.aw_delay = a;
          tb.mem.w_delay = b;
          tb.mem.b_delay = c;
        end
        "desc": begin
          if ($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", word, w[0],
                      w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9], w[10], w[11], w[12],
                      w[13], w[14], w[15]) != 17) begin
            bad_line(line);
          end
          for (int k = 0; k < DESC_WORDS; k++) begin
            desc[k*32+:32] = w[k];
          end
          tb.fw.pxo_slot(desc, seq);
        end
        "enable": begin
          fields = $sscanf(line, "%s %d", word, a);
          tb.apb.write(REG_CTRL, 32'h1);
          if (fields == 2) begin
            tb.ant.start_at(a);
          end else begin
            tb.ant.start();
          end
        end
        "wait": begin
          if ($sscanf(line, "%s %d", word, a) != 2) bad_line(line);
          tb.dog.arm(64'd4 * slot_samples(tb.fw.fft_code) * tb.ant.pace, {"vector ", line});
          tb.ant.wait_vectors(a);
          tb.dog.disarm();
        end
        "slip": begin
          if ($sscanf(line, "%s %s", word, cmd) != 2 || (cmd != "advance" && cmd != "retard"))
          begin
            bad_line(line);
          end
          tb.fw.pxo_slip(cmd == "retard");
        end
        "soft_reset": begin
          tb.fw.pxo_soft_reset();
        end
        "write": begin
          logic [31:0] addr;
          if ($sscanf(line, "%s %h %h", word, addr, h) != 3) bad_line(line);
          tb.apb.write(APB_ADDR_W'(addr), h);
        end
        "read": begin
          logic [31:0] addr;
          logic [31:0] mask;
          if ($sscanf(line, "%s %h %h %h", word, addr, h, mask) != 4) bad_line(line);
          tb.apb.read_check(APB_ADDR_W'(addr), h, mask, {"register read of ", line});
        end
        "hard_reset": begin
          // Take the records written so far against the old ring index, then reset
          tb.sb.check_records(tb.fw.ring_base, tb.fw.ring_size);
          tb.ant.stop();
          tb.clk_rst.pulse(CLK_PERIOD_PS / 3, 6);
          tb.wait_reset_done();
          tb.sb.ring_restart();
          tb.fw.staged_valid = 1'b0;
        end
        "end": begin
          tb.dog.arm(64'd4 * slot_samples(tb.fw.fft_code) * tb.ant.pace, "the waveform to end");
          while (!tb.ant.finished()) begin
            @(posedge tb.clk);
          end
          tb.dog.disarm();
          tb.wait_all(64'd4 * slot_samples(tb.fw.fft_code) * tb.ant.pace,
                      "every expected slot and record");
          @(posedge tb.clk);
          #1ps;
          latency_report();
          check_llr_classes();
          test_lead.report();
          break;
        end
        default: bad_line(line);
      endcase
    end
    $fclose(fd);
    if (cmd != "end") begin
      tb.fail({path, " has no end command"});
    end
  endtask

  initial begin
    if (tb.test_is("top_case")) begin
      if (!$value$plusargs("case=%s", case_dir)) begin
        tb.fail("no +case= directory given");
      end
      if (!$value$plusargs("dump=%s", dump_dir)) begin
        dump_dir = "";
      end
      tb.wait_reset_done();
      $display("case: %s", case_dir);
      tb.ant.load_file({case_dir, "/antenna.hex"});
      load_llr({case_dir, "/expect_llr.txt"});
      load_records({case_dir, "/expect_records.txt"});
      load_llr_classes({case_dir, "/expect_llr_classes.txt"});
`ifdef PXO_TB_UNIT_MON
      if (dump_dir != "") begin
        tb.mon.start(dump_dir, case_dir);
      end
`endif
      run_scenario({case_dir, "/scenario.txt"});
`ifdef PXO_TB_UNIT_MON
      if (dump_dir != "") begin
        tb.mon.stop();
      end
`endif

      // An overrun is raised only for a slot that completes OVERRUN
      if (!overrun_expected) begin
        logic [IRQ_W-1:0] irq_status;
        tb.fw.irq_status(irq_status);
        tb.check(!irq_status[IRQ_REB_OVERRUN], "IRQ_STATUS.REB_OVERRUN set with no OVERRUN record");
      end
      tb.pass();
    end
  end

endmodule
