// Search exclusion list checker

module pxo_sss_excl_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             seq_excl_clear,
    input logic             seq_excl_running,
    input logic             seq_excl_write,
    input logic       [3:0] seq_excl_round,
    input logic       [3:0] excl_valid_q,
    input logic       [3:0] excl_second_q,
    input logic       [3:0] excl_round_q    [SRCH_EXCL_N],
    input logic       [3:0] excl_same_entry,
    input logic       [1:0] excl_write,
    input srch_excl_t       srch_pss_excl
);

  // A rejection that matches strikes the lowest matching entry
  strike_lowest_a :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_excl_write && (excl_same_entry != '0))
      |-> excl_same_entry[excl_write] && ((excl_same_entry & ((4'd1 << excl_write) - 4'd1)) == '0));

  // A second strike is replaced only when every entry holds one
  second_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_excl_write && (excl_same_entry == '0)
      && excl_valid_q[excl_write] && excl_second_q[excl_write]) |-> (excl_second_q == 4'hF));

  // A written entry is valid from the next cycle until the next start
  written_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_excl_write && seq_excl_running && !seq_excl_clear) |=> excl_valid_q[$past(
      excl_write
  )]);

  // Entries fill from the lowest free one
  fill_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(excl_valid_q + 4'd1));

  // The list changes only at a rejection or a start
  list_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) (!seq_excl_write && !seq_excl_clear)
      |=> $stable(
      excl_valid_q
  ) && $stable(
      excl_second_q
  ));

  // The detector sees only valid entries of the current round, and none after a start
  logic [SRCH_EXCL_N-1:0] entry_applies;

  always_comb begin
    for (int unsigned e = 0; e < SRCH_EXCL_N; e++) begin
      entry_applies[e] = excl_valid_q[e] && seq_excl_running
          && (excl_second_q[e] || (excl_round_q[e] == seq_excl_round));
    end
  end

  generate
    for (genvar e = 0; e < SRCH_EXCL_N; e++) begin : g_entry
      excl_out_valid_a :
      assert property (@(posedge clk) disable iff (!rst_n) srch_pss_excl[e].valid |-> $past(
          entry_applies[e]
      ));

      excl_out_cleared_a :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          seq_excl_clear
      ) |-> !srch_pss_excl[e].valid);
    end
  endgenerate

endmodule
