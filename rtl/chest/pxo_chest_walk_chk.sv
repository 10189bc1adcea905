// Window walk checker

module pxo_chest_walk_chk
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [LOOK_STAGES-1:0] look_valid_q,
    input logic                   window_run,
    input logic                   frame_load,
    input logic                   first_pending_q,
    input logic                   alpha_valid,

    input logic [SC_W-1:0] sc_q,
    input logic [    10:0] block_q,
    input logic [     2:0] in_block_q,
    input logic [SC_W-1:0] p3_sc_q,
    input logic [    10:0] p3_block_q,
    input logic [     2:0] p3_in_block_q
);

  logic [LOOK_STAGES-2:0] look_prev_q;

  // Keep the stages that were valid while the run lasted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_prev_q <= '0;
    end else begin
      look_prev_q <= look_valid_q[LOOK_STAGES-2:0] & {(LOOK_STAGES - 1) {window_run}};
    end
  end

  // Fill the stages in order
  for (genvar stage = 1; stage < LOOK_STAGES; stage++) begin : g_look_chain
    a_look_chain :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      look_valid_q[stage] |-> look_prev_q[stage-1]);
  end

  // Empty the stages when the position moves
  a_look_flush :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    frame_load |=> (look_valid_q == '0));

  // Hold the current position in a valid last stage
  a_look_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    look_valid_q[LOOK_STAGES-1] |->
      (p3_sc_q == sc_q) && (p3_block_q == block_q) && (p3_in_block_q == in_block_q));

  // Load a window only from a valid last stage, and the first with a settled weight
  a_look_load :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    frame_load |-> look_valid_q[LOOK_STAGES-1] && (!first_pending_q || alpha_valid));

endmodule
