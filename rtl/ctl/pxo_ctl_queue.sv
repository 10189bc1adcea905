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
    input abs_slot_t            regs_cur_slot,
    input logic                 regs_slot_valid,
    input logic           [1:0] regs_ring_clean,
    input logic                 sr_queue_busy,
    input logic                 retire_queue_full,
    input logic                 inflight_queue_full,
    input reb_sym_table_t       reb_sym_table,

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

  seq_t         next_seq_q;
  queue_entry_t head;
  logic         head_valid;
  logic         pop;
  logic         fifo_in_ready;
  logic         fifo_full;
  logic         fifo_empty;
  queue_store_t push_entry;
  queue_store_t head_stored;

  // Store the defined descriptor bits only, because the reserved ones are zero
  assign push_entry = '{
          desc: pxo_ctl_desc_pack(regs_staged_desc),
          seq: next_seq_q,
          eq_mask: chk_eq_mask,
          dmrs_first: chk_dmrs_first
      };

  assign head = '{
          desc: pxo_ctl_desc_unpack(head_stored.desc),
          seq: head_stored.seq,
          eq_mask: head_stored.eq_mask,
          dmrs_first: head_stored.dmrs_first
      };

  // Store pushed descriptors by value in register-file macros. Forwarding puts a push at the
  // head in the next cycle, and the head comes from flops. The register decode refuses a push
  // to a full queue, so only the checker reads ready and the flags.
  pxo_fifo #(
      .DEPTH  (QUEUE_DEPTH),
      .WIDTH  ($bits(queue_store_t)),
      .MACROS (1'b1),
      .FORWARD(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sr_queue_clear),
      .in_valid (regs_queue_push),
      .in_ready (fifo_in_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_stored),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (queue_count)
  );

  logic unused_fifo_flags;

  assign unused_fifo_flags = ^{fifo_in_ready, fifo_full, fifo_empty};

  // Number the pushes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else if (regs_queue_push) begin
      next_seq_q <= next_seq_q + 1'b1;
    end
  end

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

  assign examine = head_valid && regs_slot_valid && !sr_queue_busy && !retire_queue_full;
  assign queue_dispatch = examine && head_equal && regs_ring_clean[regs_cur_slot[0]] &&
      !cutoff_passed && !inflight_queue_full;
  assign queue_late = examine && !head_later && !queue_dispatch;

  assign pop = queue_dispatch || queue_late;

  assign queue_head_desc = head.desc;
  assign queue_head_seq = head.seq;
  assign queue_head_eq_mask = head.eq_mask;
  assign queue_next_seq = next_seq_q;

endmodule
