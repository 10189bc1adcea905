// Leading LLRs of an overrun slot that match the model

module pxo_test_lead
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  // One measured slot: its expected beats, the limits on the leading match, and progress
  typedef struct {
    int unsigned tag;
    int unsigned abs_slot;
    int unsigned llr_count;
    int unsigned low;
    int unsigned high;
    int unsigned first_beat;
    bit          open;
    bit          done;
    bit          mismatched;
    int unsigned received;
    int unsigned matched;
    int          expected_value;
    int          actual_value;
    longint      first_cycle;
  } lead_slot_t;

  lead_slot_t            slots[$];
  logic [LLR_DATA_W-1:0] beats[$];

  // Expect a slot whose leading LLRs are counted, beats appended with add_beat
  function automatic void add_slot(input int unsigned tag, input int unsigned abs_slot,
                                   input int unsigned llr_count, input int unsigned low,
                                   input int unsigned high);
    lead_slot_t slot;
    slot = '{default: 0};
    slot.tag = tag;
    slot.abs_slot = abs_slot;
    slot.llr_count = llr_count;
    slot.low = low;
    slot.high = high;
    slot.first_beat = beats.size();
    slots.push_back(slot);
  endfunction

  function automatic void add_beat(input logic [LLR_DATA_W-1:0] beat);
    beats.push_back(beat);
  endfunction

  // The first slot of that tag still being received, -1 when there is none
  function automatic int find_slot(input int unsigned tag);
    foreach (slots[i]) begin
      if (slots[i].tag == tag && !slots[i].done) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Compare every accepted beat of a measured slot up to its first mismatching LLR
  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.m_axis_llr_tvalid && tb.m_axis_llr_tready) begin
      llr_tuser_t user;
      int         k;
      user = llr_tuser_t'(tb.m_axis_llr_tuser);
      k = find_slot(user.tag);
      if (k >= 0 && (slots[k].open || user.first)) begin
        logic [LLR_DATA_W-1:0] expected;
        int unsigned beat_index;
        if (!slots[k].open) begin
          slots[k].open = 1'b1;
          slots[k].first_cycle = tb.sb.cycle;
        end
        beat_index = slots[k].received / LLR_PER_BEAT;
        expected = (beat_index < (slots[k].llr_count + LLR_PER_BEAT - 1) / LLR_PER_BEAT) ?
            beats[slots[k].first_beat+beat_index] : '0;
        for (int i = 0; i < LLR_PER_BEAT; i++) begin
          if (tb.m_axis_llr_tkeep[i] && !slots[k].mismatched) begin
            if (tb.m_axis_llr_tdata[8*i+:8] == expected[8*i+:8]) begin
              slots[k].matched++;
            end else begin
              slots[k].mismatched = 1'b1;
              slots[k].expected_value = int'($signed(expected[8*i+:8]));
              slots[k].actual_value = int'($signed(tb.m_axis_llr_tdata[8*i+:8]));
            end
          end
        end
        slots[k].received += $countones(tb.m_axis_llr_tkeep);
        if (tb.m_axis_llr_tlast) begin
          slots[k].done = 1'b1;
        end
      end
    end
  end

  // Report every measured slot and check its leading match against its limits
  task automatic report();
    foreach (slots[i]) begin
      lead_slot_t slot;
      slot = slots[i];
      tb.check(slot.done, $sformatf("measured slot tag 0x%02h did not end", slot.tag));
      if (slot.mismatched) begin
        $display("lead: tag 0x%02h slot %0d: the first %0d LLRs match the model (%0d whole beats and %0d LLRs)",
                 slot.tag, slot.abs_slot, slot.matched, slot.matched / LLR_PER_BEAT,
                 slot.matched % LLR_PER_BEAT);
        $display("lead: tag 0x%02h: LLR %0d is %0d, the model gives %0d", slot.tag, slot.matched,
                 slot.actual_value, slot.expected_value);
      end else begin
        $display("lead: tag 0x%02h slot %0d: all %0d LLRs match the model", slot.tag,
                 slot.abs_slot, slot.matched);
      end
      $display("lead: tag 0x%02h: limits %0d to %0d LLRs (%0d to %0d whole beats)", slot.tag,
               slot.low, slot.high, slot.low / LLR_PER_BEAT, slot.high / LLR_PER_BEAT);
      tb.check(slot.matched >= slot.low && slot.matched <= slot.high,
               $sformatf("tag 0x%02h: %0d leading LLRs match the model, limits %0d to %0d",
                         slot.tag, slot.matched, slot.low, slot.high));
    end
  endtask

endmodule
