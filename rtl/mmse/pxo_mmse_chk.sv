// MMSE solver checker

module pxo_mmse_chk
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic       chest_mmse_valid,
    input logic       chest_mmse_ready,
    input chest_set_t chest_mmse_set,

    input wbuf_stamp_t [1:0] mmse_eq_stamp,
    input logic              eq_mmse_release,
    input logic              eq_mmse_release_half,

    input logic            eq_mmse_rd_valid,
    input logic            eq_mmse_rd_half,
    input logic [SC_W-1:0] eq_mmse_rd_sc,
    input logic            mmse_eq_rd_ready,
    input logic            mmse_eq_rd_valid,

    input logic          mmse_ctl_clamp,
    input inflight_idx_t mmse_ctl_clamp_idx,

    // Internal state
    input logic                           accept,
    input logic                           next_half_q,
    input logic          [      1:0]      half_free_q,
    input logic          [      1:0][5:0] inflight_q,
    input logic                           write_valid,
    input inflight_idx_t                  write_idx,
    input logic                           write_half,
    input logic          [      1:0]      lane_in_valid,
    input logic          [      1:0]      lane_out_valid,
    input logic          [N_LAYER:0]      ldl_valid,
    input logic                           bound_valid
);

  localparam int unsigned INFLIGHT_LIMIT = 31;

  logic [3:0] since_accept_q;
  logic [1:0][4:0] since_lane_q;
  logic [1:0][4:0] since_dispatch_q;
  logic open_q;
  inflight_idx_t last_idx_q;
  logic [OCC_W-1:0] last_group_q;
  logic [SC_W-1:0] last_sc_q;
  logic last_end_q;

  // Channel set handshake
  pxo_handshake_chk #(
      .WIDTH($bits(chest_set_t)),
      .READY_LOW_IN_RESET(1'b1)
  ) u_chest_handshake (
      .clk  (clk),
      .rst_n(rst_n && !ctl_dp_clear),
      .valid(chest_mmse_valid),
      .ready(chest_mmse_ready),
      .data (chest_mmse_set)
  );

  // Weight read request handshake
  pxo_handshake_chk #(
      .WIDTH(1 + SC_W),
      .READY_LOW_IN_RESET(1'b1)
  ) u_read_handshake (
      .clk  (clk),
      .rst_n(rst_n && !ctl_dp_clear),
      .valid(eq_mmse_rd_valid),
      .ready(mmse_eq_rd_ready),
      .data ({eq_mmse_rd_half, eq_mmse_rd_sc})
  );

  // Return read data exactly WBUF_RD_LAT cycles after each accept
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   eq_mmse_rd_valid && mmse_eq_rd_ready |-> ##2 mmse_eq_rd_valid)
  else $error("read data late");

  a_read_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) mmse_eq_rd_valid |-> $past(
      eq_mmse_rd_valid && mmse_eq_rd_ready, 2
  ))
  else $error("read data without a request");

  // Space the accepts 6 cycles apart and 12 per lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept_q <= '1;
      since_lane_q <= '1;
      since_dispatch_q <= '1;
    end else if (ctl_dp_clear) begin
      since_accept_q <= '1;
      since_lane_q <= '1;
      since_dispatch_q <= '1;
    end else begin
      since_accept_q <= accept ? 4'd1 : ((since_accept_q == '1) ? since_accept_q : since_accept_q + 1'b1);
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (accept && (32'(chest_mmse_set.sc[0]) == lane)) begin
          since_lane_q[lane] <= 5'd1;
        end else if (since_lane_q[lane] != '1) begin
          since_lane_q[lane] <= since_lane_q[lane] + 1'b1;
        end
        if (lane_in_valid[lane]) begin
          since_dispatch_q[lane] <= 5'd1;
        end else if (since_dispatch_q[lane] != '1) begin
          since_dispatch_q[lane] <= since_dispatch_q[lane] + 1'b1;
        end
      end
    end
  end

  a_accept_gap :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   accept |-> since_accept_q >= 4'(ACCEPT_GAP))
  else $error("sets accepted less than %0d cycles apart", ACCEPT_GAP);

  a_lane_gap :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   accept |-> since_lane_q[chest_mmse_set.sc[0]] >= 5'(LANE_GAP))
  else $error("lane accepted sets less than %0d cycles apart", LANE_GAP);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_dispatch_gap :
    assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                     lane_in_valid[lane] |-> since_dispatch_q[lane] >= 5'(LANE_GAP))
    else $error("lane %0d dispatched sets less than %0d cycles apart", lane, LANE_GAP);
  end

  // Hand the post stage one set at a time
  a_post_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_out_valid[0] && lane_out_valid[1]))
  else $error("both lanes finished in one cycle");

  // Claim a half only when it is free and drained
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   accept && chest_mmse_set.first |->
                   half_free_q[next_half_q] && (inflight_q[next_half_q] == '0))
  else $error("half %0d claimed while in use", next_half_q);

  // Release only a claimed half
  a_release_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   eq_mmse_release |-> !half_free_q[eq_mmse_release_half])
  else $error("release of half %0d, which is free", eq_mmse_release_half);

  // Write only sets that are counted in flight, and never overflow the count
  a_write_counted :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   write_valid |-> inflight_q[write_half] != '0)
  else $error("write to half %0d with no set in flight", write_half);

  for (genvar half = 0; half < 2; half++) begin : g_half
    a_inflight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) inflight_q[half] <= 6'(INFLIGHT_LIMIT))
    else $error("half %0d has %0d sets in flight", half, inflight_q[half]);

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mmse_eq_stamp[half].count <= (SC_W + 1)'(N_SC_MAX))
    else $error("half %0d count beyond the carrier", half);
  end

  // Pulse the clamp only with a write, carrying the written set's entry
  a_clamp_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) mmse_ctl_clamp |-> write_valid)
  else $error("clamp pulse without a write");

  a_clamp_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mmse_ctl_clamp |-> mmse_ctl_clamp_idx == write_idx)
  else $error("clamp pulse with the wrong entry");

  // Expect the pivot bound two cycles after the last column
  logic [1:0] factor_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_done_q <= '0;
    end else if (ctl_dp_clear) begin
      factor_done_q <= '0;
    end else begin
      factor_done_q <= {factor_done_q[0], ldl_valid[N_LAYER]};
    end
  end

  a_bound_after_factor :
  assert property (@(posedge clk) disable iff (!rst_n) bound_valid == factor_done_q[1])
  else $error("pivot bound out of step with the factorization");

  // Expect each group's offsets from 0 without gaps, the first set after clear opening a group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      last_idx_q <= '0;
      last_group_q <= '0;
      last_sc_q <= '0;
      last_end_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      open_q <= 1'b0;
    end else if (accept) begin
      open_q <= 1'b1;
      last_idx_q <= chest_mmse_set.idx;
      last_group_q <= chest_mmse_set.group;
      last_sc_q <= chest_mmse_set.sc;
      last_end_q <= chest_mmse_set.last;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   accept && !open_q |-> chest_mmse_set.first)
  else $error("first set after reset or clear does not open a group");

  a_first_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   accept && chest_mmse_set.first |-> chest_mmse_set.sc == '0)
  else $error("group opened at offset %0d", chest_mmse_set.sc);

  a_offsets_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
                   accept && open_q && !chest_mmse_set.first |->
                   (chest_mmse_set.sc == last_sc_q + 1'b1)
                   && (chest_mmse_set.idx == last_idx_q)
                   && (chest_mmse_set.group == last_group_q) && !last_end_q)
  else
    $error(
        "set at offset %0d does not follow offset %0d of its group", chest_mmse_set.sc, last_sc_q
    );

  // See the interesting cases
  c_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) mmse_ctl_clamp);

  c_read_held :
  cover property (@(posedge clk) disable iff (!rst_n) eq_mmse_rd_valid && !mmse_eq_rd_ready);

  c_claim_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  chest_mmse_valid && chest_mmse_set.first && !half_free_q[next_half_q]);

endmodule
