// Descriptor queue and dispatch

module pxo_ctl_queue
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sr_queue_clear,

    // Push from the staging words
    input logic                   regs_queue_push,
    input slot_desc_t             regs_staged_desc,
    input logic       [N_SYM-1:0] chk_eq_mask,
    input logic       [N_SYM-1:0] chk_dmrs_first,

    // Dispatch conditions
    input abs_slot_t      regs_cur_slot,
    input logic           regs_slot_valid,
    input logic           sr_queue_busy,
    input logic           retire_queue_full,
    input logic           inflight_queue_full,
    input reb_sym_table_t reb_sym_table,

    // Head leaving the queue
    output logic                   queue_dispatch,
    output logic                   queue_late,
    output slot_desc_t             queue_head_desc,
    output seq_t                   queue_head_seq,
    output logic       [N_SYM-1:0] queue_head_eq_mask,

    output logic [QUEUE_CNT_W-1:0] queue_count,
    output seq_t                   queue_next_seq
);

  localparam int unsigned DIFF_W = ABS_SLOT_W + 1;

  queue_entry_t [QUEUE_DEPTH-1:0] entry_q;
  logic         [QUEUE_PTR_W-1:0] wr_ptr_q;
  logic         [QUEUE_PTR_W-1:0] rd_ptr_q;
  logic         [QUEUE_CNT_W-1:0] count_q;
  seq_t                           next_seq_q;

  // Store pushed descriptors by value
  always_ff @(posedge clk) begin
    if (regs_queue_push) begin
      entry_q[wr_ptr_q] <= '{
          desc: regs_staged_desc,
          seq: next_seq_q,
          eq_mask: chk_eq_mask,
          dmrs_first: chk_dmrs_first
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else if (regs_queue_push) begin
      next_seq_q <= next_seq_q + 1'b1;
    end
  end

  queue_entry_t head;

  assign head = entry_q[rd_ptr_q];

  // Compare the head slot with the slot in progress by the half-range rule. The bounds depend on
  // the slot in progress only, so the head meets comparators rather than a subtraction.
  logic [DIFF_W-1:0] cur_far;
  logic [DIFF_W-1:0] cur_near;
  logic              cur_near_valid;
  logic              head_above;
  logic              head_later;
  logic              head_equal;

  assign cur_far = DIFF_W'(regs_cur_slot) + DIFF_W'(ABS_SLOT_HALF);
  assign cur_near = DIFF_W'(regs_cur_slot) - DIFF_W'(ABS_SLOT_HALF);
  assign cur_near_valid = DIFF_W'(regs_cur_slot) >= DIFF_W'(ABS_SLOT_HALF);
  assign head_equal = head.desc.slot.abs_slot == regs_cur_slot;
  assign head_above = head.desc.slot.abs_slot > regs_cur_slot;
  assign head_later = (head_above && (DIFF_W'(head.desc.slot.abs_slot) < cur_far)) ||
      (cur_near_valid && (DIFF_W'(head.desc.slot.abs_slot) < cur_near));

  // Find whether the first DMRS symbol of this slot is in the REB
  logic [N_SYM-1:0] sym_written;
  logic             cutoff_passed;

  always_comb begin
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      sym_written[sym] = reb_sym_table[pxo_reb_pos(regs_cur_slot, SYM_W'(sym))].written &&
          (reb_sym_table[pxo_reb_pos(regs_cur_slot, SYM_W'(sym))].abs_slot == regs_cur_slot);
    end
  end

  assign cutoff_passed = |(sym_written & head.dmrs_first);

  // Decide on the head, one descriptor per cycle
  logic examine;

  assign examine = (count_q != '0) && regs_slot_valid && !sr_queue_busy && !retire_queue_full;
  assign queue_dispatch = examine && head_equal && !cutoff_passed && !inflight_queue_full;
  assign queue_late = examine && !head_later && !queue_dispatch;

  // Advance the pointers
  logic pop;

  assign pop = queue_dispatch || queue_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (sr_queue_clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (regs_queue_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (regs_queue_push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !regs_queue_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign queue_head_desc = head.desc;
  assign queue_head_seq = head.seq;
  assign queue_head_eq_mask = head.eq_mask;
  assign queue_count = count_q;
  assign queue_next_seq = next_seq_q;

endmodule
