// Equalizer slot walk checker

module pxo_eq_walk_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            ctl_dp_clear,
    input logic            eq_abort,
    input inflight_table_t ctl_be_table,
    input logic            stats_walk_accept,

    input logic                         walk_idle,
    input inflight_idx_t                ptr_q,
    input logic          [INFLIGHT_W:0] open_q,
    input logic                         slot_start
);

  // Track the entries the walk has opened and whose statistics are not yet accepted. Statistics
  // are accepted in ring order, so the oldest opened entry closes first.
  logic          [INFLIGHT_DEPTH-1:0] opened_q;
  inflight_idx_t                      close_ptr_q;
  logic          [      INFLIGHT_W:0] opened_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q    <= '0;
      close_ptr_q <= '0;
    end else if (ctl_dp_clear) begin
      opened_q    <= '0;
      close_ptr_q <= '0;
    end else begin
      if (stats_walk_accept) begin
        opened_q[close_ptr_q] <= 1'b0;
        close_ptr_q <= close_ptr_q + 1'b1;
      end
      if (slot_start) begin
        opened_q[ptr_q] <= 1'b1;
      end
    end
  end

  always_comb begin
    opened_count = '0;
    for (int unsigned idx = 0; idx < INFLIGHT_DEPTH; idx++) begin
      opened_count = opened_count + (INFLIGHT_W + 1)'(opened_q[idx]);
    end
  end

  // Start every valid entry that is not open yet as soon as the walk is idle, however many
  // earlier slots wait for their statistics, and never open an entry twice
  a_walk_start :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    walk_idle && !eq_abort && ctl_be_table[ptr_q].valid && !opened_q[ptr_q] |->
      slot_start);
  a_walk_start_new :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    slot_start |-> !opened_q[ptr_q]);
  a_walk_open_count :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear) open_q == opened_count);
  a_walk_accept_open :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    stats_walk_accept |-> opened_q[close_ptr_q]);

  // Cover a start while two earlier slots wait for their statistics
  c_walk_third_open :
  cover property (@(posedge clk) slot_start && (open_q >= (INFLIGHT_W + 1)'(2'd2)));

endmodule
