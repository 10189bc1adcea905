// Stalling LLR sink

module pxo_tb_llr_sink
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tvalid,
    output logic                   tready,
    input  logic [LLR_DATA_W-1:0]  tdata,
    input  logic [LLR_PER_BEAT-1:0] tkeep,
    input  logic                   tlast,
    input  logic [LLR_TUSER_W-1:0] tuser
);

  // Settings written by the test
  sink_mode_e  mode;
  int unsigned stall_percent;
  int unsigned on_cycles;
  int unsigned off_cycles;
  int unsigned long_stall_percent_x100;
  int unsigned long_stall_cycles;
  int unsigned seed;
  int unsigned seed_requests;
  int          stall_after;
  int unsigned stall_requests;

  // Received slots and counters
  llr_slot_t   slots[$];
  longint      beats_total;
  longint      cycle;
  longint      ready_cycles;
  longint      valid_cycles;
  bit          slot_open;
  llr_slot_t   current;

  // State owned by the clocked block
  int unsigned rand_state;
  int unsigned seed_seen;
  int unsigned stall_seen;
  int          stall_left;
  int unsigned phase;
  int unsigned long_left;
  logic        tvalid_q;
  logic        tready_q;
  logic [LLR_DATA_W+LLR_PER_BEAT+LLR_TUSER_W:0] payload_q;

  initial begin
    mode = SINK_READY;
    stall_percent = 30;
    on_cycles = 7;
    off_cycles = 3;
    long_stall_percent_x100 = 0;
    long_stall_cycles = 0;
    seed = 1;
    seed_requests = 0;
    stall_after = -1;
    stall_requests = 0;
    beats_total = 0;
    cycle = 0;
    ready_cycles = 0;
    valid_cycles = 0;
    slot_open = 1'b0;
    current = '{default: 0};
    rand_state = 1;
    seed_seen = 0;
    stall_seen = 0;
    stall_left = -1;
    phase = 0;
    long_left = 0;
    tvalid_q = 1'b0;
    tready_q = 1'b0;
    payload_q = '0;
    tready = 1'b0;
  end

  function automatic logic [LLR_DATA_W+LLR_PER_BEAT+LLR_TUSER_W:0] payload();
    return {tlast, tuser, tkeep, tdata};
  endfunction

  function automatic bit keep_contiguous(input logic [LLR_PER_BEAT-1:0] keep);
    logic [LLR_PER_BEAT:0] plus;
    plus = {1'b0, keep} + 1'b1;
    return keep != '0 && (plus & {1'b0, keep}) == '0;
  endfunction

  // Check the rules of one accepted beat and close the slot on tlast
  function automatic void take_beat();
    llr_tuser_t user;
    int unsigned kept;
    user = llr_tuser_t'(tuser);
    if (user.rsvd != '0) begin
      $fatal(1, "FAIL llr: tuser %04h has reserved bits set", tuser);
    end
    if (!slot_open) begin
      if (!user.first) begin
        $fatal(1, "FAIL llr: first beat of a slot (tag 0x%02h) without the first flag",
               user.tag);
      end
      current = '{default: 0};
      current.tag = user.tag;
      slot_open = 1'b1;
    end else begin
      if (user.first) begin
        $fatal(1, "FAIL llr: first flag on beat %0d of slot tag 0x%02h", current.beats,
               current.tag);
      end
      if (user.tag != current.tag) begin
        $fatal(1, "FAIL llr: tag 0x%02h on beat %0d of slot tag 0x%02h", user.tag,
               current.beats, current.tag);
      end
    end

    if (!tlast) begin
      if (tkeep != '1 || user.aborted) begin
        $fatal(1, "FAIL llr: beat %0d of tag 0x%02h: tkeep %04h abort %0d without tlast",
               current.beats, current.tag, tkeep, user.aborted);
      end
    end else if (user.aborted) begin
      if (tkeep != '0) begin
        $fatal(1, "FAIL llr: abort beat of tag 0x%02h with tkeep %04h", current.tag, tkeep);
      end
    end else if (tkeep == '0 && current.beats == 0) begin
      $display("[%0d] llr: slot tag 0x%02h without data REs", cycle, current.tag);
    end else if (!keep_contiguous(tkeep)) begin
      $fatal(1, "FAIL llr: last beat of tag 0x%02h with tkeep %04h", current.tag, tkeep);
    end

    kept = 0;
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      if (tkeep[i]) begin
        kept++;
        if (tdata[8*i+:8] == 8'h80 || $isunknown(tdata[8*i+:8])) begin
          $fatal(1, "FAIL llr: LLR %0d of tag 0x%02h is %h, outside -127 to 127",
                 current.llr_count + i, current.tag, tdata[8*i+:8]);
        end
      end
    end
    current.llr_count += kept;
    current.beats++;
    beats_total++;

    if (tlast) begin
      current.aborted = user.aborted;
      slots.push_back(current);
      slot_open = 1'b0;
      $display("[%0d] llr: slot tag 0x%02h closed, %0d beats, %0d LLRs%s", cycle, current.tag,
               current.beats, current.llr_count, current.aborted ? ", aborted" : "");
    end
  endfunction

  // Decide tready for the next cycle
  function automatic logic next_ready();
    if (stall_left == 0) begin
      return 1'b0;
    end
    case (mode)
      SINK_READY: return 1'b1;
      SINK_HOLD: return 1'b0;
      SINK_PERIODIC: begin
        phase = (phase + 1) % (on_cycles + off_cycles);
        return phase < on_cycles;
      end
      default: begin
        if (long_left != 0) begin
          long_left--;
          return 1'b0;
        end
        if (long_stall_percent_x100 != 0 &&
            rand_below(rand_state, 10000) < long_stall_percent_x100) begin
          long_left = long_stall_cycles;
          return 1'b0;
        end
        return rand_below(rand_state, 100) >= stall_percent;
      end
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (slot_open) begin
        current.hard_cut = 1'b1;
        slots.push_back(current);
        slot_open = 1'b0;
        $display("[%0d] llr: slot tag 0x%02h cut by reset after %0d beats", cycle, current.tag,
                 current.beats);
      end
      tvalid_q = 1'b0;
      tready_q = 1'b0;
      tready <= 1'b0;
    end else begin
      cycle = cycle + 1;
      if (seed_seen != seed_requests) begin
        seed_seen = seed_requests;
        rand_state = seed;
      end
      if (stall_seen != stall_requests) begin
        stall_seen = stall_requests;
        stall_left = stall_after;
      end

      // Check that a waiting beat stays put
      if ($isunknown(tvalid)) begin
        $fatal(1, "FAIL llr: tvalid unknown out of reset");
      end
      if (tvalid_q && !tready_q && (!tvalid || payload() != payload_q)) begin
        $fatal(1, "FAIL llr: tvalid or beat changed before tready (tag 0x%02h beat %0d)",
               current.tag, current.beats);
      end
      if (tvalid && $isunknown({tlast, tuser, tkeep})) begin
        $fatal(1, "FAIL llr: unknown tlast, tuser or tkeep with tvalid");
      end

      if (tvalid) begin
        valid_cycles++;
      end
      if (tready) begin
        ready_cycles++;
      end
      if (tvalid && tready) begin
        take_beat();
        if (stall_left > 0) begin
          stall_left--;
        end
      end

      tvalid_q = tvalid;
      tready_q = tready;
      payload_q = payload();
      tready <= next_ready();
    end
  end

  // Ready pattern helpers
  task automatic set_random(input int unsigned percent, input int unsigned new_seed);
    mode = SINK_RANDOM;
    stall_percent = percent;
    seed = new_seed;
    seed_requests++;
  endtask

  task automatic set_long_stalls(input int unsigned percent_x100, input int unsigned cycles);
    long_stall_percent_x100 = percent_x100;
    long_stall_cycles = cycles;
  endtask

  task automatic set_periodic(input int unsigned on, input int unsigned off);
    mode = SINK_PERIODIC;
    on_cycles = on;
    off_cycles = off;
  endtask

  // Hold tready low after the given number of further beats, until released
  task automatic stall_after_beats(input int beats);
    stall_after = beats;
    stall_requests++;
  endtask

  task automatic release_stall();
    stall_after = -1;
    stall_requests++;
  endtask

  // A beat is offered and not taken
  function automatic bit beat_waiting();
    return tvalid === 1'b1 && tready === 1'b0;
  endfunction

endmodule
