// Cell search on pxo_top

module pxo_test_search
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam logic [APB_ADDR_W-1:0] RegTrkNco = REG_WIN_TRK + 12'h24;

  // Case settings
  int unsigned fft_code;
  int unsigned n_rb;
  int unsigned ssb_center;
  int unsigned ssb_half;
  int unsigned grid_offset;
  int unsigned backoff;
  int unsigned pace;
  longint      start_at;
  int unsigned sfn;
  int unsigned half;
  int unsigned n_id2;
  int unsigned period_code;
  int unsigned bursts;
  int unsigned restarts;
  longint      vectors;

  // Expected outcome from the model
  logic [31:0] exp_reg[SRCH_WORDS];
  bit          exp_reg_valid[SRCH_WORDS];
  logic [31:0] abort_reg[SRCH_WORDS];
  bit          abort_reg_valid[SRCH_WORDS];
  longint      done_first;
  longint      done_last;
  longint      abort_at;
  longint      slot_vector[$];
  int unsigned slot_number[$];

  // Writes, pushes and reads after the search, in vector order
  typedef struct {
    string       kind;
    longint      vector;
    logic [31:0] value;
    int unsigned count;
    logic [31:0] readback;
    string       status;
  } step_t;

  step_t       steps[$];
  logic [31:0] exp_trk_nco;
  bit          exp_trk_nco_valid;
  int unsigned step_tag;
  int unsigned step_late;
  int unsigned mismatches;
  string       first_mismatch;

  function automatic string word_name(input int unsigned k);
    case (k)
      0: return "SRCH_CTRL";
      1: return "SRCH_THR";
      2: return "SRCH_STATUS";
      3: return "SRCH_START";
      4: return "SRCH_PCI";
      5: return "SRCH_CFO";
      6: return "SRCH_CFO_PARTS";
      7: return "SRCH_T_OFF";
      8: return "SRCH_PSS_AT";
      9: return "SRCH_FRAME";
      10: return "SRCH_SSS_METRIC";
      11: return "SRCH_PBCH_METRIC";
      12: return "SRCH_ACQ_AT";
      13: return "SRCH_ACQ_METRIC";
      default: return "?";
    endcase
  endfunction

  function automatic int word_index(input string name);
    for (int k = 0; k < SRCH_WORDS; k++) begin
      if (word_name(k) == name) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Read search.txt of a case directory
  task automatic load_case(input string path);
    int    fd;
    string line;
    string word;
    string name;
    int    fields;
    int    line_number;
    longint a;
    longint b;
    logic [31:0] h;
    logic [31:0] h2;
    string       text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb.fail({"cannot open ", path});
    end
    done_first = -1;
    done_last = -1;
    restarts = 16;
    abort_at = -1;
    ssb_half = 0;
    exp_trk_nco_valid = 1'b0;
    for (int k = 0; k < SRCH_WORDS; k++) begin
      exp_reg_valid[k] = 1'b0;
      abort_reg_valid[k] = 1'b0;
    end
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      void'($sscanf(line, "%s", word));
      case (word)
        "carrier": fields = $sscanf(line, "%s %d %d %d", word, fft_code, n_rb, ssb_center) - 3;
        "ssb_half": fields = $sscanf(line, "%s %d", word, ssb_half) - 1;
        "timing": fields = $sscanf(line, "%s %d %d", word, grid_offset, backoff) - 2;
        "pace": fields = $sscanf(line, "%s %d", word, pace) - 1;
        "start_at": fields = $sscanf(line, "%s %d", word, start_at) - 1;
        "frame": fields = $sscanf(line, "%s %d %d", word, sfn, half) - 2;
        "search": fields = $sscanf(line, "%s %d %d %d", word, n_id2, period_code, bursts) - 3;
        "restarts": fields = $sscanf(line, "%s %d", word, restarts) - 1;
        "done_window": fields = $sscanf(line, "%s %d %d", word, done_first, done_last) - 2;
        "abort_at": fields = $sscanf(line, "%s %d", word, abort_at) - 1;
        "vectors": fields = $sscanf(line, "%s %d", word, vectors) - 1;
        "slot_at": begin
          fields = $sscanf(line, "%s %d %d", word, a, b) - 2;
          slot_vector.push_back(a);
          slot_number.push_back(int'(b));
        end
        "nco_write": begin
          fields = $sscanf(line, "%s %d %h", word, a, h) - 2;
          steps.push_back('{kind: word, vector: a, value: h, count: 0, readback: '0, status: ""});
        end
        "frame_write": begin
          fields = $sscanf(line, "%s %d %h %d %h", word, a, h, b, h2) - 4;
          steps.push_back('{kind: word, vector: a, value: h, count: int'(b), readback: h2,
                            status: ""});
        end
        "push": begin
          fields = $sscanf(line, "%s %d %d %s", word, a, b, text) - 3;
          if (text != "OK" && text != "LATE") begin
            fields = 0;
          end
          steps.push_back('{kind: word, vector: a, value: 32'(b), count: 0, readback: '0,
                            status: text});
        end
        "slot_read": begin
          fields = $sscanf(line, "%s %d %d %d", word, a, b, h) - 3;
          steps.push_back('{kind: word, vector: a, value: 32'(b), count: int'(h), readback: '0,
                            status: ""});
        end
        "trk_nco": begin
          fields = $sscanf(line, "%s %h", word, exp_trk_nco) - 1;
          exp_trk_nco_valid = 1'b1;
        end
        "reg", "abort_reg": begin
          fields = $sscanf(line, "%s %s %h", word, name, h) - 2;
          if (word_index(name) < 0) begin
            fields = 0;
          end else if (word == "reg") begin
            exp_reg[word_index(name)] = h;
            exp_reg_valid[word_index(name)] = 1'b1;
          end else begin
            abort_reg[word_index(name)] = h;
            abort_reg_valid[word_index(name)] = 1'b1;
          end
        end
        default: fields = 0;
      endcase
      if (fields != 1) begin
        tb.fail($sformatf("%s line %0d cannot be parsed: %s", path, line_number, line));
      end
    end
    $fclose(fd);
    for (int k = 0; k < SRCH_WORDS; k++) begin
      if (!exp_reg_valid[k]) begin
        tb.fail({path, " gives no value for ", word_name(k)});
      end
    end
    if (done_first < 0) begin
      tb.fail({path, " has no done_window line"});
    end
    if (restarts > 15) begin
      tb.fail({path, " has no restarts line"});
    end
    $display("search: case expects %s with %0d bursts seen, SEARCH_DONE from vector %0d to %0d",
             srch_state_name(int'(exp_reg[2][2:0])), exp_reg[2][7:4], done_first, done_last);
  endtask

  // Carrier, ingress without DC removal or gain, timing, frame, ring, then enable from line 0
  task automatic configure_and_enable();
    tb.fw.pxo_carrier(fft_points(fft_code), 30, n_rb, 4, 0.0);
    tb.fw.pxo_ssb_center(ssb_center, ssb_half != 0);
    tb.fw.pxo_search_restarts(restarts);
    tb.fw.pxo_ingress(1'b0, 16'h1000, 32'h0);
    tb.fw.pxo_timing(grid_offset, backoff);
    tb.apb.write(REG_SRCH_FRAME, 32'(sfn & 10'h3FF) | (32'(half & 1) << 16));
    tb.fw.irq_enable(8'(1 << IRQ_SEARCH_DONE));
    tb.fw.pxo_ring(32'h1000_0000, 64);
    tb.ant.set_pace(pace);
    tb.apb.write(REG_CTRL, 32'h1);
    tb.ant.start_at(0);
    $display("search: datapath enabled, samples from line 0 at one vector per %0d clocks", pace);
  endtask

  // The longest search, (R + 1)(B + 3) + 1 periods
  function automatic longint search_periods();
    return longint'(restarts + 1) * longint'(bursts + 3) + 1;
  endfunction

  function automatic longint period_vectors();
    return longint'(30) * fft_points(fft_code) * srch_period_ms(period_code);
  endfunction

  task automatic check_done_irq(input bit expected, input string when);
    logic [IRQ_W-1:0] status;
    tb.fw.irq_status(status);
    tb.check_eq(status[IRQ_SEARCH_DONE], expected, {"IRQ_STATUS.SEARCH_DONE ", when});
    if (expected) begin
      tb.check(tb.irq === 1'b1, {"irq low with SEARCH_DONE enabled and set ", when});
      tb.fw.irq_clear(8'(1 << IRQ_SEARCH_DONE));
      tb.fw.irq_status(status);
      tb.check_eq(status[IRQ_SEARCH_DONE], 0, "IRQ_STATUS.SEARCH_DONE after its W1C");
    end
  endtask

  // Compare the window with the model, register by register
  task automatic compare_window(input search_result_t r, input logic [31:0] expected[SRCH_WORDS],
                                input string when);
    for (int k = 0; k < SRCH_WORDS; k++) begin
      if (r.window[k] !== expected[k]) begin
        tb.fail($sformatf("%s reads %08h %s, the model gives %08h", word_name(k), r.window[k],
                          when, expected[k]));
      end
      tb.checks++;
      $display("search: %-16s %08h %s as the model gives", word_name(k), r.window[k], when);
    end
  endtask

  // The poll sees the end up to 256 clocks and two reads late
  task automatic check_outcome(input search_result_t r);
    longint slack;
    slack = (256 + 64 + pace - 1) / pace;
    compare_window(r, exp_reg, "at the end");
    tb.check(r.done_vector > done_first && r.done_vector <= done_last + slack,
             $sformatf("search seen ended at vector %0d, the model ends it from %0d to %0d",
                       r.done_vector, done_first, done_last));
    check_done_irq(1'b1, $sformatf("after %s", srch_state_name(r.state)));
  endtask

  // The slot counter after the final grid restart
  task automatic check_alignment();
    logic [31:0] value;
    foreach (slot_vector[i]) begin
      tb.dog.arm(64'd2 * period_vectors() * pace, "the aligned slot");
      tb.ant.wait_vectors(slot_vector[i]);
      tb.dog.disarm();
      tb.apb.read(REG_ABS_SLOT, value);
      tb.check_eq(value[14:0], slot_number[i],
                  $sformatf("ABS_SLOT at vector %0d after the search", slot_vector[i]));
      $display("search: ABS_SLOT %0d at vector %0d as aligned", value[14:0], slot_vector[i]);
    end
  endtask

  // Start and wait for the state that ends a confirmation-free run to CONFIRM
  task automatic wait_state(input int unsigned state, input longint bound);
    logic [31:0] status;
    longint      polls;
    polls = 0;
    forever begin
      tb.apb.read(REG_SRCH_STATUS, status);
      if (status[2:0] == 3'(state)) begin
        break;
      end
      if (status[2:0] != 3'(SRCH_ACQUIRE) && status[2:0] != 3'(SRCH_CONFIRM)) begin
        tb.fail($sformatf("search left for %s while waiting for %s",
                          srch_state_name(int'(status[2:0])), srch_state_name(state)));
      end
      polls++;
      if (polls * 256 > bound) begin
        tb.fail($sformatf("search not in %s after %0d cycles", srch_state_name(state), bound));
      end
      repeat (256) @(posedge tb.clk);
    end
    $display("search: state %s at vector %0d", srch_state_name(state), tb.ant.accepted_min());
  endtask

  task automatic run_search(output search_result_t r);
    tb.dog.arm(search_periods() * period_vectors() * pace, "the search to end");
    tb.ant.wait_vectors(start_at);
    tb.fw.pxo_search(n_id2, srch_period_ms(period_code), bursts, r);
    tb.dog.disarm();
  endtask

  // Push at SEARCH_DONE for the first aligned slot: dispatched at its start, not LATE
  task automatic push_at_done(input search_result_t r);
    slot_desc_t  d;
    int unsigned seq;
    if (r.state != SRCH_FOUND || slot_number.size() == 0) begin
      tb.fail("+push=done needs a case that ends FOUND with slot_at lines");
    end
    d = desc_default(slot_number[0], 8'h5D);
    d.alloc.rb_count = 9'd2;
    tb.fw.pxo_slot(d, seq);
    tb.expect_ok(d, seq, 1'b0, 1'b1);
    $display("search: slot %0d pushed at vector %0d, after SEARCH_DONE at %0d",
             slot_number[0], tb.ant.accepted_min(), r.done_vector);
  endtask

  // A mismatch of a read after the search is reported at once and fails the test at its end,
  // so one run shows every outcome of the writes
  task automatic note(input bit ok, input string message);
    tb.checks++;
    if (!ok) begin
      $display("search: MISMATCH %s", message);
      if (mismatches == 0) begin
        first_mismatch = message;
      end
      mismatches++;
    end
  endtask

  task automatic check_trk_nco(input string when);
    logic [31:0] value;
    tb.apb.read(RegTrkNco, value);
    note(value === exp_trk_nco, $sformatf("TRK_NCO reads %08h %s, the search's load gives %08h",
                                          value, when, exp_trk_nco));
    $display("search: TRK_NCO %08h %s", value, when);
  endtask

  // NCO_FREQ is taken by the register while the search's word stays in force
  task automatic step_nco(input step_t step);
    logic [31:0] value;
    bit          err;
    check_trk_nco("before the NCO_FREQ write");
    tb.apb.access(1'b1, REG_NCO_FREQ, step.value, 4'hF, value, err);
    note(!err, "NCO_FREQ write after the search got pslverr with FLL_EN clear");
    tb.apb.read(REG_NCO_FREQ, value);
    note(value === step.value, $sformatf("NCO_FREQ reads %08h after writing %08h", value,
                                         step.value));
    check_trk_nco("after the NCO_FREQ write");
    $display("search: NCO_FREQ %08h written at vector %0d", step.value, tb.ant.accepted_min());
  endtask

  // SRCH_FRAME is refused exactly while a slot is in flight
  task automatic step_frame(input step_t step);
    int unsigned queue;
    int unsigned inflight;
    int unsigned comp;
    logic [31:0] value;
    bit          err;
    tb.fw.read_status(queue, inflight, comp);
    note(inflight == step.count,
         $sformatf("INFLIGHT_COUNT %0d before the SRCH_FRAME write at vector %0d, planned %0d",
                   inflight, step.vector, step.count));
    tb.apb.access(1'b1, REG_SRCH_FRAME, step.value, 4'hF, value, err);
    note(err == (inflight != 0), $sformatf("SRCH_FRAME write with %0d in flight: pslverr %0d",
                                           inflight, err));
    tb.apb.read(REG_SRCH_FRAME, value);
    note(value === step.readback,
         $sformatf("SRCH_FRAME reads %08h after the write, expected %08h", value, step.readback));
    $display("search: SRCH_FRAME %08h written with %0d in flight, pslverr %0d, reads %08h",
             step.value, inflight, err, value);
  endtask

  task automatic step_push(input step_t step);
    slot_desc_t  d;
    int unsigned seq;
    step_tag++;
    d = desc_default(int'(step.value), 8'h60 + 8'(step_tag));
    tb.fw.pxo_slot(d, seq);
    if (step.status == "LATE") begin
      tb.expect_late(d, seq);
      step_late++;
    end else begin
      tb.expect_ok(d, seq, 1'b0, 1'b1);
    end
    $display("search: slot %0d pushed, expected %s by the ring halves", step.value, step.status);
  endtask

  task automatic step_slot(input step_t step);
    logic [31:0] slot;
    logic [31:0] late;
    tb.apb.read(REG_ABS_SLOT, slot);
    note(slot[14:0] == step.value[14:0],
         $sformatf("ABS_SLOT reads %0d at vector %0d, the model gives %0d", slot[14:0],
                   step.vector, step.value));
    tb.apb.read(REG_LATE_CNT, late);
    note(late == step.count, $sformatf("LATE_CNT reads %0d at vector %0d, expected %0d", late,
                                       step.vector, step.count));
    $display("search: ABS_SLOT %0d, LATE_CNT %0d at vector %0d", slot[14:0], late, step.vector);
  endtask

  // Run the steps at their vectors, each far from any slot start
  task automatic run_steps();
    longint slack;
    slack = 256;
    if (!exp_trk_nco_valid) begin
      tb.fail("the case has steps after the search but no trk_nco line");
    end
    mismatches = 0;
    step_tag = 0;
    step_late = 0;
    foreach (steps[i]) begin
      tb.dog.arm(64'd2 * slot_samples(fft_code) * pace, {"the vector of ", steps[i].kind});
      tb.ant.wait_vectors(steps[i].vector);
      tb.dog.disarm();
      tb.check(tb.ant.accepted_min() <= steps[i].vector + slack,
               $sformatf("%s for vector %0d started at vector %0d", steps[i].kind,
                         steps[i].vector, tb.ant.accepted_min()));
      case (steps[i].kind)
        "nco_write": step_nco(steps[i]);
        "frame_write": step_frame(steps[i]);
        "push": step_push(steps[i]);
        "slot_read": step_slot(steps[i]);
        default: tb.fail({"unknown step ", steps[i].kind});
      endcase
    end
    tb.wait_all(64'd2 * slot_samples(fft_code) * pace, "the records of the slots after the search");
    check_trk_nco("at the end");
    if (mismatches != 0) begin
      tb.fail($sformatf("%0d reads after the search differ, the first: %s", mismatches,
                        first_mismatch));
    end
    $display("search: SRCH_FRAME writes and NCO_FREQ after the search as the pages give, %0d LATE",
             step_late);
  endtask

  // Soft reset once the search has acquired: the window the model gives, no SEARCH_DONE
  task automatic abort_soft();
    search_result_t r;
    logic [31:0]    status;
    if (abort_at < 0) begin
      tb.fail("the case has no abort_at line for the soft reset");
    end
    tb.ant.wait_vectors(start_at);
    tb.fw.pxo_search_start(n_id2, srch_period_ms(period_code), bursts, 1'b0);
    tb.dog.arm(longint'(abort_at) * pace + 4096, "the vector of the soft reset");
    tb.ant.wait_vectors(abort_at);
    tb.dog.disarm();
    tb.apb.read(REG_SRCH_STATUS, status);
    tb.check_eq(status[2:0], SRCH_CONFIRM, "SRCH_STATUS.STATE before the soft reset");
    tb.fw.pxo_soft_reset();
    tb.fw.pxo_search_read(r);
    compare_window(r, abort_reg, "after the soft reset");
    check_done_irq(1'b0, "after a soft reset in mid-search");
    tb.fw.irq_clear(8'(1 << IRQ_SOFT_RESET_DONE));
    $display("search: aborted by the soft reset, search window as the model gives");
  endtask

  // Hardware reset with the search in CONFIRM: every search register at its reset value
  task automatic abort_hard();
    search_result_t r;
    tb.ant.wait_vectors(start_at);
    tb.fw.pxo_search_start(n_id2, srch_period_ms(period_code), bursts, 1'b0);
    wait_state(SRCH_CONFIRM, 2 * period_vectors() * pace);
    tb.ant.wait_vectors(abort_at);
    tb.clk_rst.pulse(CLK_PERIOD_PS / 3, 6);
    tb.ant.stop();
    tb.wait_reset_done();
    tb.fw.pxo_search_read(r);
    for (int k = 0; k < SRCH_WORDS; k++) begin
      tb.check_eq(r.window[k], k == 0 ? SRCH_CTRL_RESET : k == 1 ? SRCH_THR_RESET : 32'h0,
                  {word_name(k), " after a hardware reset in mid-search"});
    end
    tb.apb.read_check(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after the hardware reset");
    $display("search: hardware reset in mid-search, every search register at its reset value");
  endtask

  initial begin
    if (tb.test_is("top_search")) begin
      string          case_dir;
      string          abort;
      string          push;
      search_result_t r;
      if (!$value$plusargs("case=%s", case_dir)) begin
        tb.fail("no +case= directory given");
      end
      if (!$value$plusargs("abort=%s", abort)) begin
        abort = "";
      end
      if (!$value$plusargs("push=%s", push)) begin
        push = "";
      end
      tb.wait_reset_done();
      load_case({case_dir, "/search.txt"});
      tb.ant.load_file({case_dir, "/antenna.hex"});
      tb.check_eq(tb.ant.file_vectors, vectors, "waveform vectors");
      tb.dog.set_limit(64'd2 * vectors * pace + 64'd3 * period_vectors() * pace);
      configure_and_enable();

      // Abort a first search, then run the one that is compared
      if (abort == "soft") begin
        abort_soft();
        tb.apb.write(REG_CTRL, 32'h1);
        tb.ant.start_at(0);
      end else if (abort == "hard") begin
        abort_hard();
        configure_and_enable();
      end else if (abort != "") begin
        tb.fail({"unknown +abort=", abort});
      end

      run_search(r);
      if (push == "done") begin
        push_at_done(r);
      end else if (push != "") begin
        tb.fail({"unknown +push=", push});
      end
      check_outcome(r);
      check_alignment();
      if (push == "done") begin
        tb.wait_all(64'd2 * slot_samples(fft_code) * pace, "the record of the pushed slot");
        $display("search: the slot pushed at SEARCH_DONE completed OK with its LLR count");
      end
      if (steps.size() != 0) begin
        if (r.state != SRCH_FOUND || push != "") begin
          tb.fail("steps after the search need a FOUND case without +push");
        end
        run_steps();
      end
      tb.pass();
    end
  end

endmodule
