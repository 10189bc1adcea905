// Slot counter load of the search

module pxo_sss_slot
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       ctl_dp_enable,
    input logic       ctl_dp_clear,
    input logic       regs_seq_start,
    input logic       regs_seq_frame_write,
    input logic [9:0] regs_seq_frame_sfn,
    input logic       regs_seq_frame_half,
    input logic [9:0] regs_seq_sfn,
    input logic       regs_seq_half,
    input logic       fram_ctl_slot_start,

    input logic [1:0] seq_slot_pair,
    input logic       seq_slot_found,
    input logic       seq_slot_final,

    output logic      srch_ctl_slot_valid,
    output abs_slot_t srch_ctl_slot
);

  localparam int unsigned SUM_W = ABS_SLOT_W + 1;

  typedef logic [SUM_W-1:0] slot_sum_t;

  // Reduce a sum below twice the slot modulus
  function automatic abs_slot_t slot_wrap(input slot_sum_t sum);
    if (sum >= slot_sum_t'(ABS_SLOT_MOD)) begin
      return abs_slot_t'(sum - slot_sum_t'(ABS_SLOT_MOD));
    end
    return abs_slot_t'(sum);
  endfunction

  logic      final_seen_q;
  abs_slot_t k_count_q;

  // Count slot starts after the final restart and load the slot counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_seen_q <= 1'b0;
      k_count_q    <= '0;
    end else if (regs_seq_start || ctl_dp_clear || !ctl_dp_enable) begin
      final_seen_q <= 1'b0;
      k_count_q    <= '0;
    end else if (seq_slot_final) begin
      final_seen_q <= 1'b1;
      k_count_q    <= '0;
    end else if (final_seen_q && fram_ctl_slot_start) begin
      k_count_q <= (k_count_q == abs_slot_t'(ABS_SLOT_MOD - 1)) ? '0 : k_count_q + 1'b1;
    end
  end

  // Form the reference slot from the written and from the held frame number
  slot_sum_t written_reference;
  slot_sum_t held_reference;
  slot_sum_t count_term;

  assign written_reference = slot_sum_t'(20 * 32'(regs_seq_frame_sfn)
      + 10 * 32'(regs_seq_frame_half) + 32'(seq_slot_pair));
  assign held_reference = slot_sum_t'(20 * 32'(regs_seq_sfn) + 10 * 32'(regs_seq_half)
      + 32'(seq_slot_pair));
  assign count_term = slot_sum_t'(k_count_q) + slot_sum_t'(fram_ctl_slot_start);

  // Sum every load that can occur and pick one at the end. The write data arrive late in the
  // cycle, so the choice between written and held values comes after the sums. Every sum stays
  // below 2 x 20,480 - 1, so one conditional subtraction reduces it and its successor.
  slot_sum_t final_written_sum;
  slot_sum_t final_held_sum;
  slot_sum_t later_sum;
  abs_slot_t load_value;
  abs_slot_t load_value_next;

  assign final_written_sum = written_reference + slot_sum_t'(1);
  assign final_held_sum = held_reference + slot_sum_t'(1);
  assign later_sum = written_reference + count_term + slot_sum_t'(1);

  always_comb begin
    if (seq_slot_final && regs_seq_frame_write) begin
      load_value      = slot_wrap(final_written_sum);
      load_value_next = slot_wrap(final_written_sum + slot_sum_t'(1));
    end else if (seq_slot_final) begin
      load_value      = slot_wrap(final_held_sum);
      load_value_next = slot_wrap(final_held_sum + slot_sum_t'(1));
    end else begin
      load_value      = slot_wrap(later_sum);
      load_value_next = slot_wrap(later_sum + slot_sum_t'(1));
    end
  end

  // Register the slot load, so that a SRCH_FRAME write does not reach pxo_ctl in its own cycle.
  // A slot start in the cycle of the load adds one, as it would to an ABS_SLOT write.
  logic      slot_load_q;
  abs_slot_t slot_value_q;
  abs_slot_t slot_value_next_q;
  logic      slot_load;

  assign slot_load = seq_slot_final || (seq_slot_found && final_seen_q && regs_seq_frame_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_load_q       <= 1'b0;
      slot_value_q      <= '0;
      slot_value_next_q <= '0;
    end else begin
      slot_load_q <= slot_load && ctl_dp_enable && !ctl_dp_clear;
      if (slot_load) begin
        slot_value_q      <= load_value;
        slot_value_next_q <= load_value_next;
      end
    end
  end

  assign srch_ctl_slot_valid = slot_load_q;
  assign srch_ctl_slot       = fram_ctl_slot_start ? slot_value_next_q : slot_value_q;

endmodule
