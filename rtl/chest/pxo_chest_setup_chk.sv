// Occasion setup checker

module pxo_chest_setup_chk
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input inflight_table_t ctl_be_table,
    input logic            slot_load,
    // Only the entry index of the occasion is read
    /* verilator lint_off UNUSEDSIGNAL */
    input occ_rec_t        rec_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_desc_t      desc_q,

    input logic                          alpha_run,
    input logic                          alpha_load,
    input logic       [ALPHA_STAGES-1:0] alpha_valid_q,
    input logic       [       N_SYM-1:0] w_starts_q,
    // Only the DMRS fields of the descriptor are read
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_desc_t                    group_desc
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [ALPHA_STAGES-2:0] alpha_prev_q;
  logic [N_SYM-1:0] starts_now;

  assign starts_now = pxo_occ_starts(group_desc);

  // Keep the stages that were valid while the run lasted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_prev_q <= '0;
    end else begin
      alpha_prev_q <= alpha_valid_q[ALPHA_STAGES-2:0] & {(ALPHA_STAGES - 1) {alpha_run}};
    end
  end

  // Fill the stages in order
  for (genvar stage = 1; stage < ALPHA_STAGES; stage++) begin : g_alpha_chain
    a_alpha_chain :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      alpha_valid_q[stage] |-> alpha_prev_q[stage-1]);
  end

  // Hold the current occasion's symbols in the first valid stage
  a_alpha_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    alpha_valid_q[0] |-> (w_starts_q == starts_now));

  // Keep the registered entry equal to the table while the walk decodes it and weighs the group
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    (slot_load || alpha_run) |-> (desc_q == ctl_be_table[rec_q.idx].desc));

  // Load the weight only from a valid last stage
  a_alpha_load :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    alpha_load |-> alpha_valid_q[ALPHA_STAGES-1]);

endmodule
