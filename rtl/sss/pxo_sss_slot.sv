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
    input logic [9:0] regs_seq_sfn,
    input logic       regs_seq_half,
    input logic       fram_ctl_slot_start,

    input logic [1:0] seq_slot_pair,
    input logic       seq_slot_found,
    input logic       seq_slot_final,

    output logic      srch_ctl_slot_valid,
    output abs_slot_t srch_ctl_slot
);

  logic                     final_seen_q;
  abs_slot_t                k_count_q;
  abs_slot_t                reference;
  logic      [ABS_SLOT_W:0] next_sum;

  assign reference = abs_slot_t'(20 * 32'(regs_seq_sfn) + 10 * 32'(regs_seq_half)
      + 32'(seq_slot_pair));
  assign next_sum = (ABS_SLOT_W + 1)'(reference) + (ABS_SLOT_W + 1)'(k_count_q)
      + (ABS_SLOT_W + 1)'(fram_ctl_slot_start) + 16'd1;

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

  // Register the slot load, so that a SRCH_FRAME write does not reach pxo_ctl in its own cycle.
  // A slot start in the cycle of the load adds one, as it would to an ABS_SLOT write.
  logic                     slot_load_q;
  abs_slot_t                slot_value_q;
  abs_slot_t                slot_value_next_q;
  logic                     slot_load;
  logic      [ABS_SLOT_W:0] load_sum;
  abs_slot_t                load_value;

  assign slot_load = seq_slot_final || (seq_slot_found && final_seen_q && regs_seq_frame_write);
  assign load_sum = seq_slot_final ? (ABS_SLOT_W + 1)'(reference) + 16'd1 : next_sum;
  assign load_value = (load_sum >= (ABS_SLOT_W + 1)'(ABS_SLOT_MOD))
      ? abs_slot_t'(load_sum - (ABS_SLOT_W + 1)'(ABS_SLOT_MOD)) : abs_slot_t'(load_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_load_q       <= 1'b0;
      slot_value_q      <= '0;
      slot_value_next_q <= '0;
    end else begin
      slot_load_q <= slot_load && ctl_dp_enable && !ctl_dp_clear;
      if (slot_load) begin
        slot_value_q <= load_value;
        slot_value_next_q <= (load_value == abs_slot_t'(ABS_SLOT_MOD - 1)) ? '0 : load_value + 1'b1;
      end
    end
  end

  assign srch_ctl_slot_valid = slot_load_q;
  assign srch_ctl_slot       = fram_ctl_slot_start ? slot_value_next_q : slot_value_q;

endmodule
