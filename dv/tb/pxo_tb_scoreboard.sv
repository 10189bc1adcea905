// LLR and completion record scoreboard

module pxo_tb_scoreboard
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tvalid,
    input logic                    tready,
    input logic [LLR_DATA_W-1:0]   tdata,
    input logic [LLR_PER_BEAT-1:0] tkeep,
    input logic                    tlast,
    input logic [LLR_TUSER_W-1:0]  tuser
);

  // One expected LLR slot, its beats in exp_beats from first_beat on when has_data
  typedef struct {
    int unsigned tag;
    int unsigned abs_slot;
    int unsigned llr_count;
    bit          optional;
    bit          has_data;
    int unsigned first_beat;
    bit          has_sum;
    longint unsigned sum;
  } exp_slot_t;

  // One slot whose last beat was accepted, with the cycle of that beat
  typedef struct {
    int unsigned tag;
    int unsigned abs_slot;
    longint      cycle;
  } closed_slot_t;

  localparam longint unsigned LlrSumFactor = 64'h0000_0100_0000_01B3;

  // One expected record, compared where mask bits are set
  typedef struct {
    logic [31:0] words[REC_WORDS];
    logic [31:0] mask[REC_WORDS];
    bit          optional;
  } exp_rec_t;

  // LLR index range of one slot that belongs to a magnitude class
  typedef struct {
    int unsigned tag;
    int unsigned cls;
    int unsigned first;
    int unsigned count;
  } llr_range_t;

  localparam int unsigned LlrClasses = 8;

  exp_slot_t             exp_slots[$];
  logic [LLR_DATA_W-1:0] exp_beats[$];
  exp_rec_t              exp_recs[$];
  closed_slot_t          closed[$];

  // Progress
  int unsigned slots_done;
  int unsigned slots_skipped;
  int unsigned records_done;
  int unsigned records_skipped;
  int unsigned bursts_seen;
  int unsigned wptr;
  longint      checks;
  longint      cycle;

  // Magnitude classes of the received LLRs: ranges, the current slot's class per LLR, and
  // the count, sum and largest magnitude of each class
  llr_range_t  llr_ranges[$];
  int          cur_class[];
  longint      class_count[LlrClasses];
  longint      class_sum[LlrClasses];
  int          class_max[LlrClasses];

  // Slot being received
  bit          in_slot;
  exp_slot_t   cur;
  int unsigned cur_beat;
  int unsigned cur_llrs;
  longint unsigned cur_sum;

  initial begin
    slots_done = 0;
    slots_skipped = 0;
    records_done = 0;
    records_skipped = 0;
    bursts_seen = 0;
    wptr = 0;
    checks = 0;
    cycle = 0;
    in_slot = 1'b0;
    cur = '{default: 0};
    cur_beat = 0;
    cur_llrs = 0;
    cur_sum = 0;
    for (int c = 0; c < LlrClasses; c++) begin
      class_count[c] = 0;
      class_sum[c] = 0;
      class_max[c] = 0;
    end
  end

  function automatic void fail_llr(input string what, input longint expected,
                                   input longint actual, input int llr_index);
    $fatal(1, "FAIL scoreboard: tag 0x%02h slot %0d beat %0d LLR %0d: %s, expected %0d, got %0d",
           cur.tag, cur.abs_slot, cur_beat, llr_index, what, expected, actual);
  endfunction

  // Slot expected by its LLR count alone
  function automatic exp_slot_t count_slot(input int unsigned tag, input int unsigned abs_slot,
                                           input int unsigned llr_count, input bit optional);
    return '{tag: tag, abs_slot: abs_slot, llr_count: llr_count, optional: optional,
             has_data: 1'b0, first_beat: 0, has_sum: 1'b0, sum: 0};
  endfunction

  // Expect a slot by its LLR count only
  function automatic void expect_slot(input int unsigned tag, input int unsigned abs_slot,
                                      input int unsigned llr_count, input bit optional);
    exp_slots.push_back(count_slot(tag, abs_slot, llr_count, optional));
  endfunction

  // Expect a slot by its LLR count and the checksum of its LLRs
  function automatic void expect_slot_sum(input int unsigned tag, input int unsigned abs_slot,
                                          input int unsigned llr_count, input bit optional,
                                          input longint unsigned sum);
    exp_slot_t slot;
    slot.tag = tag;
    slot.abs_slot = abs_slot;
    slot.llr_count = llr_count;
    slot.optional = optional;
    slot.has_data = 1'b0;
    slot.first_beat = 0;
    slot.has_sum = 1'b1;
    slot.sum = sum;
    exp_slots.push_back(slot);
  endfunction

  // Expect a slot with exact contents, beats appended with add_beat
  function automatic void expect_slot_data(input int unsigned tag, input int unsigned abs_slot,
                                           input int unsigned llr_count, input bit optional);
    exp_slot_t slot;
    slot = count_slot(tag, abs_slot, llr_count, optional);
    slot.has_data = 1'b1;
    slot.first_beat = exp_beats.size();
    exp_slots.push_back(slot);
  endfunction

  function automatic void add_beat(input logic [LLR_DATA_W-1:0] beat);
    exp_beats.push_back(beat);
  endfunction

  // Count the received LLRs first to first + count - 1 of slot tag in a magnitude class
  function automatic void add_llr_range(input int unsigned tag, input int unsigned cls,
                                        input int unsigned first, input int unsigned count);
    if (cls >= LlrClasses) begin
      $fatal(1, "FAIL scoreboard: LLR class %0d, at most %0d classes", cls, LlrClasses);
    end
    llr_ranges.push_back('{tag: tag, cls: cls, first: first, count: count});
  endfunction

  // Class of every LLR of the slot being opened, -1 where no range names it
  function automatic void open_classes(input int unsigned tag, input int unsigned llr_count);
    cur_class = new[llr_count];
    foreach (cur_class[i]) begin
      cur_class[i] = -1;
    end
    foreach (llr_ranges[r]) begin
      if (llr_ranges[r].tag == tag) begin
        for (int unsigned i = llr_ranges[r].first;
             i < llr_ranges[r].first + llr_ranges[r].count && i < llr_count; i++) begin
          cur_class[i] = int'(llr_ranges[r].cls);
        end
      end
    end
  endfunction

  function automatic int unsigned slot_beats(input int unsigned llr_count);
    return (llr_count + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
  endfunction

  // Match the next expected slot, skipping optional ones whose tag differs
  function automatic void open_slot(input int unsigned tag);
    while (exp_slots.size() != 0 && exp_slots[0].optional && exp_slots[0].tag != tag) begin
      $display("scoreboard: optional slot tag 0x%02h did not arrive", exp_slots[0].tag);
      void'(exp_slots.pop_front());
      slots_skipped++;
    end
    if (exp_slots.size() == 0) begin
      $fatal(1, "FAIL scoreboard: LLR slot tag 0x%02h arrived, none expected", tag);
    end
    cur = exp_slots.pop_front();
    if (cur.tag != tag) begin
      $fatal(1, "FAIL scoreboard: LLR slot tag 0x%02h arrived, expected tag 0x%02h slot %0d",
             tag, cur.tag, cur.abs_slot);
    end
    in_slot = 1'b1;
    cur_beat = 0;
    cur_llrs = 0;
    cur_sum = 0;
    open_classes(tag, cur.llr_count);
  endfunction

  function automatic void close_slot();
    closed_slot_t entry;
    entry.tag = cur.tag;
    entry.abs_slot = cur.abs_slot;
    entry.cycle = cycle;
    closed.push_back(entry);
  endfunction

  // Compare one accepted beat
  function automatic void beat(input logic [LLR_DATA_W-1:0] data,
                               input logic [LLR_PER_BEAT-1:0] keep, input logic last,
                               input llr_tuser_t user);
    int unsigned total_beats;
    int unsigned want;
    if (!in_slot) begin
      open_slot(user.tag);
    end
    total_beats = slot_beats(cur.llr_count);
    checks++;

    // Close an aborted slot
    if (user.aborted) begin
      if (!cur.optional) begin
        fail_llr("abort beat in a slot that must complete", total_beats, cur_beat,
                 int'(cur_llrs));
      end
      $display("scoreboard: optional slot tag 0x%02h aborted after %0d beats", cur.tag,
               cur_beat);
      in_slot = 1'b0;
      slots_skipped++;
      return;
    end

    // A slot without data REs sends one empty last beat
    if (cur.llr_count == 0) begin
      if (keep != '0 || !last) begin
        fail_llr("empty slot beat with kept bytes or without tlast", 0, $countones(keep), 0);
      end
      in_slot = 1'b0;
      slots_done++;
      close_slot();
      $display("scoreboard: slot tag 0x%02h slot %0d matched, no LLRs", cur.tag, cur.abs_slot);
      return;
    end

    if (cur_beat >= total_beats) begin
      fail_llr("beat past the slot's LLR count", total_beats, cur_beat + 1, int'(cur_llrs));
    end
    want = (cur.llr_count - cur_llrs >= LLR_PER_BEAT) ? LLR_PER_BEAT : cur.llr_count - cur_llrs;
    if (keep != LLR_PER_BEAT'((17'd1 << want) - 1)) begin
      fail_llr("kept bytes", want, $countones(keep), int'(cur_llrs));
    end
    if (last != (cur_beat == total_beats - 1)) begin
      fail_llr("tlast", cur_beat == total_beats - 1, last, int'(cur_llrs));
    end

    // Compare contents where the model gave them
    if (cur.has_data) begin
      logic [LLR_DATA_W-1:0] expected;
      expected = exp_beats[cur.first_beat+cur_beat];
      for (int i = 0; i < LLR_PER_BEAT; i++) begin
        if (keep[i] && data[8*i+:8] != expected[8*i+:8]) begin
          fail_llr("LLR value", $signed(expected[8*i+:8]), $signed(data[8*i+:8]),
                   int'(cur_llrs) + i);
        end
      end
    end

    // Add the kept LLRs to their magnitude classes
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      if (keep[i] && cur_llrs + i < cur_class.size() && cur_class[cur_llrs+i] >= 0) begin
        int cls;
        int value;
        int size;
        cls = cur_class[cur_llrs+i];
        value = int'($signed(data[8*i+:8]));
        size = (value < 0) ? -value : value;
        class_count[cls]++;
        class_sum[cls] += longint'(size);
        if (size > class_max[cls]) begin
          class_max[cls] = size;
        end
      end
    end

    // Fold the kept LLRs into the checksum
    if (cur.has_sum) begin
      for (int i = 0; i < LLR_PER_BEAT; i++) begin
        if (keep[i]) begin
          cur_sum = cur_sum * LlrSumFactor + 64'(data[8*i+:8]) + 64'd1;
        end
      end
    end

    cur_llrs += want;
    cur_beat++;
    if (last) begin
      if (cur.has_sum && cur_sum != cur.sum) begin
        $fatal(1, "FAIL scoreboard: tag 0x%02h slot %0d: LLR checksum %016h, expected %016h",
               cur.tag, cur.abs_slot, cur_sum, cur.sum);
      end
      in_slot = 1'b0;
      slots_done++;
      close_slot();
      $display("scoreboard: slot tag 0x%02h slot %0d matched, %0d LLRs%s", cur.tag, cur.abs_slot,
               cur.llr_count, cur.has_sum ? " and their checksum" : "");
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (in_slot) begin
        if (!cur.optional) begin
          $fatal(1, "FAIL scoreboard: slot tag 0x%02h cut by a hardware reset", cur.tag);
        end
        in_slot = 1'b0;
        slots_skipped++;
      end
    end else begin
      cycle = cycle + 1;
      if (tvalid && tready) begin
        beat(tdata, tkeep, tlast, llr_tuser_t'(tuser));
      end
    end
  end

  // Expect a record, compared under a mask, word by word
  function automatic void expect_record(input comp_rec_t rec, input comp_rec_t mask,
                                        input bit optional);
    exp_rec_t entry;
    logic [REC_WORDS*32-1:0] rec_bits;
    logic [REC_WORDS*32-1:0] mask_bits;
    rec_bits = rec;
    mask_bits = mask;
    for (int k = 0; k < REC_WORDS; k++) begin
      entry.words[k] = rec_bits[k*32+:32];
      entry.mask[k] = mask_bits[k*32+:32];
    end
    entry.optional = optional;
    exp_recs.push_back(entry);
  endfunction

  function automatic void expect_record_words(input logic [31:0] words[REC_WORDS],
                                              input bit optional);
    exp_rec_t entry;
    for (int k = 0; k < REC_WORDS; k++) begin
      entry.words[k] = words[k];
      entry.mask[k] = '1;
    end
    entry.optional = optional;
    exp_recs.push_back(entry);
  endfunction

  function automatic bit record_matches(input rec_burst_t burst, input exp_rec_t entry);
    for (int k = 0; k < REC_WORDS; k++) begin
      if ((burst.words[k] & entry.mask[k]) != (entry.words[k] & entry.mask[k])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Restart the ring index, as a write of RING_BASE or RING_SIZE does
  function automatic void ring_restart();
    wptr = 0;
  endfunction

  // Compare the record bursts that arrived since the last call
  function automatic void check_records(input logic [31:0] ring_base,
                                        input int unsigned ring_size);
    while (bursts_seen < mem.bursts.size()) begin
      rec_burst_t burst;
      exp_rec_t   entry;
      comp_rec_t  got;
      burst = mem.bursts[bursts_seen];
      bursts_seen++;
      got = rec_from_words(burst.words);
      checks++;
      if (burst.addr != ring_base + 32'(REC_BYTES * wptr)) begin
        $fatal(1, "FAIL scoreboard: record %0d written at %08h, expected ring index %0d at %08h",
               records_done, burst.addr, wptr, ring_base + 32'(REC_BYTES * wptr));
      end
      wptr = (ring_size == 0) ? 0 : (wptr + 1) % ring_size;

      // Skip optional records that do not match
      while (exp_recs.size() != 0 && exp_recs[0].optional && !record_matches(burst, exp_recs[0]))
      begin
        void'(exp_recs.pop_front());
        records_skipped++;
      end
      if (exp_recs.size() == 0) begin
        $fatal(1, "FAIL scoreboard: record %s arrived, none expected", rec_string(got));
      end
      entry = exp_recs.pop_front();
      for (int k = 0; k < REC_WORDS; k++) begin
        if ((burst.words[k] & entry.mask[k]) != (entry.words[k] & entry.mask[k])) begin
          // Print through one literal format, which Verilator needs to read the arguments
          $fatal(1, "FAIL scoreboard: record %0d word %0d is %08h, %s", records_done, k,
                 burst.words[k], $sformatf("expected %08h under mask %08h (%s)", entry.words[k],
                                           entry.mask[k], rec_string(got)));
        end
      end
      records_done++;
      $display("scoreboard: record %0d matched: %s", records_done - 1, rec_string(got));
    end
  endfunction

  // Everything required has arrived
  function automatic bit all_done();
    int unsigned required_slots;
    int unsigned required_recs;
    required_slots = 0;
    required_recs = 0;
    foreach (exp_slots[i]) begin
      if (!exp_slots[i].optional) begin
        required_slots++;
      end
    end
    foreach (exp_recs[i]) begin
      if (!exp_recs[i].optional) begin
        required_recs++;
      end
    end
    return !in_slot && required_slots == 0 && required_recs == 0;
  endfunction

  function automatic void final_check();
    if (!all_done()) begin
      $fatal(1, "FAIL scoreboard: %0d slots and %0d records still expected (next slot tag 0x%02h)",
             exp_slots.size(), exp_recs.size(), exp_slots.size() != 0 ? exp_slots[0].tag : 0);
    end
    checks++;
    $display("scoreboard: %0d slots and %0d records matched, %0d optional ones skipped",
             slots_done, records_done, slots_skipped + records_skipped);
  endfunction

endmodule
