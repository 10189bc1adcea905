// Framer symbol grid

module pxo_fram_grid
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             active,
    input logic             clear,
    input logic [POS_W-1:0] length,
    input logic [POS_W-1:0] cp_normal,
    input logic [POS_W-1:0] cp_long,
    input logic [POS_W-1:0] backoff,
    input logic [     15:0] grid_offset,

    // Decoded from the configuration ports, for the loads while inactive
    input logic [POS_W-1:0] cfg_length,
    input logic [POS_W-1:0] cfg_cp_long,
    input logic [POS_W-1:0] cfg_backoff,

    input logic ctl_fram_slip_advance,
    input logic ctl_fram_slip_retard,
    input abs_slot_t ctl_fram_abs_slot,

    input logic       trk_fram_grid_valid,
    input grid_load_t trk_fram_grid,
    input logic       trk_fram_slip_advance,
    input logic       trk_fram_slip_retard,

    input logic take,
    input logic take_due,

    output fram_tag_t      tag_q,
    output fram_sym_info_t info_q,

    output logic fram_ctl_slot_start,
    output logic fram_ctl_slip_done,

    output logic            fram_trk_sym_valid,
    output fram_sym_start_t fram_trk_sym
);

  localparam logic [SYM_W-1:0] LAST_SYM = SYM_W'(N_SYM - 1);

  logic                          run_q;
  logic            [       15:0] offset_count_q;
  logic            [  POS_W-1:0] pos_q;
  logic            [  SYM_W-1:0] sym_q;
  logic            [  POS_W-1:0] span_last_q;
  logic            [  POS_W-1:0] win_start_q;
  logic            [  POS_W-1:0] win_end_q;
  logic            [INDEX_W-1:0] win_index_q;
  logic signed     [  ROT_W-1:0] rotation_q;
  logic signed     [        1:0] adjust_q;
  logic                          parity_q;
  logic                          slip_seen_q;
  logic                          slip_done_q;
  logic                          slot_start_q;

  vec_idx_t                      vec_idx_q;
  vec_idx_t                      vec_idx_last_q;
  logic                          offer_valid_q;
  grid_load_t                    offer_q;
  logic                          offer_pending_q;
  vec_idx_t                      restart_ahead;
  logic                          restart_accept;
  logic                          restart_pending_q;
  grid_load_t                    restart_q;
  logic                          restart_pending_now;
  grid_load_t                    restart_now;
  logic                          restart_hit_q;
  logic                          restart_load;
  logic            [  POS_W-1:0] restart_cp;

  logic                          sym_start_q;
  logic                          sym_start_2_q;
  fram_sym_start_t               sym_start_info_q;
  fram_sym_start_t               sym_start_info_2_q;
  logic                          trk_sym_valid_q;
  fram_sym_start_t               trk_sym_q;

  logic                          run_now;
  logic                          grid_take;
  logic                          span_start;
  logic                          span_end;
  logic                          in_window;
  logic                          window_first;
  logic                          window_last;
  logic                          slip_request;
  logic                          slip_advance;
  logic                          slip_apply;
  logic signed     [        1:0] slip_step;
  logic            [  POS_W-1:0] span_last_slipped;
  logic            [  SYM_W-1:0] sym_next;
  logic            [  POS_W-1:0] cp_next;

  // Leave the grid offset after GRID_OFFSET vectors
  assign run_now   = run_q || (offset_count_q == grid_offset);

  // Steer the grid with take_due, which leaves out the enable and the clear. Every register it
  // steers is cleared or held first while inactive, so those ports reach the flops through the
  // last multiplexer only and not through the counters and their compares. A register without
  // that priority (info_q, sym_start_info_q) takes the enable back into its own condition.
  assign grid_take = take_due && run_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      offset_count_q <= '0;
    end else if (!active) begin
      run_q          <= 1'b0;
      offset_count_q <= '0;
    end else if (restart_load) begin
      run_q <= 1'b1;
    end else if (!run_q) begin
      if (run_now) begin
        run_q <= 1'b1;
      end else if (take_due) begin
        offset_count_q <= offset_count_q + 1'b1;
      end
    end
  end

  // Number the vectors taken since enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_idx_q <= '0;
    end else if (!active) begin
      vec_idx_q <= '0;
    end else if (take_due) begin
      vec_idx_q <= vec_idx_q + 1'b1;
    end
  end

  // Register a grid restart as offered, with the vector count and the pending flag of its cycle
  // The restart is accepted a cycle later by the rule of its offer cycle, so the distance
  // subtract starts from flops instead of the port. In the acceptance cycle the restart is
  // passed on directly (restart_now), so the pending flag and the restart are in that cycle
  // exactly what a decision in the offer cycle would have left in the flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q   <= 1'b0;
      offer_q         <= '0;
      offer_pending_q <= 1'b0;
      vec_idx_last_q  <= '0;
    end else begin
      offer_valid_q   <= active && trk_fram_grid_valid;
      offer_q         <= trk_fram_grid;
      offer_pending_q <= restart_pending_now;
      vec_idx_last_q  <= vec_idx_q;
    end
  end

  // Accept one grid restart at a time, for a vector beyond the next one
  assign restart_ahead = offer_q.at - vec_idx_last_q;
  assign restart_accept = offer_valid_q && !offer_pending_q && (restart_ahead != '0) &&
      !restart_ahead[VEC_IDX_W-1];
  assign restart_pending_now = restart_pending_q || restart_accept;
  assign restart_now = restart_accept ? offer_q : restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
      restart_q         <= '0;
    end else begin
      restart_q <= restart_now;
      if (!active) begin
        restart_pending_q <= 1'b0;
      end else if (take_due && restart_hit_q) begin
        restart_pending_q <= 1'b0;
      end else begin
        restart_pending_q <= restart_pending_now;
      end
    end
  end

  // Find the restart vector a cycle before its take. The index moves only on a take and takes
  // are three cycles apart, so the grid is loaded before the restart vector is classified.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_hit_q <= 1'b0;
    end else begin
      restart_hit_q <= active && restart_pending_now && (restart_now.at == vec_idx_q) && !take_due;
    end
  end

  assign restart_load = restart_hit_q && !take_due;
  assign restart_cp = (restart_q.sym == '0) ? cp_long : cp_normal;

  // Classify the vector against the span and the window
  assign span_start = (pos_q == '0);
  assign span_end = !span_start && (pos_q == span_last_q);
  assign in_window = (pos_q >= win_start_q) && (pos_q <= win_end_q);
  assign window_first = (pos_q == win_start_q);
  assign window_last = (pos_q == win_end_q);

  // Apply a slip of either requester seen before the first vector of a span
  assign slip_request = ctl_fram_slip_advance || ctl_fram_slip_retard || trk_fram_slip_advance ||
      trk_fram_slip_retard;
  assign slip_advance = ctl_fram_slip_advance || trk_fram_slip_advance;
  assign slip_apply = span_start && slip_seen_q;
  assign slip_step = !slip_apply ? 2'sd0 : (slip_advance ? -2'sd1 : 2'sd1);

  // Form both slipped span ends from the flops, so the slip requests only select one
  assign span_last_slipped = slip_advance ? span_last_q - 1'b1 : span_last_q + 1'b1;

  // Parameters of the next span
  assign sym_next = (sym_q == LAST_SYM) ? '0 : sym_q + 1'b1;
  assign cp_next = (sym_next == '0) ? cp_long : cp_normal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q       <= '0;
      sym_q       <= '0;
      span_last_q <= '0;
      win_start_q <= '0;
      win_end_q   <= '0;
      rotation_q  <= '0;
      adjust_q    <= '0;
    end else if (!active) begin
      // Load from the configuration ports, as the framer's hold registers do, not from those
      // registers. The ports have two cycles to settle before the enable edge, and a load from
      // a hold register would leave one.
      pos_q       <= '0;
      sym_q       <= '0;
      span_last_q <= cfg_cp_long + cfg_length - 1'b1;
      win_start_q <= cfg_cp_long - cfg_backoff;
      win_end_q   <= cfg_cp_long - cfg_backoff + cfg_length - 1'b1;
      rotation_q  <= '0;
      adjust_q    <= '0;
    end else if (restart_load) begin
      pos_q       <= '0;
      sym_q       <= restart_q.sym;
      span_last_q <= restart_cp + length - 1'b1;
      win_start_q <= restart_cp - backoff;
      win_end_q   <= restart_cp - backoff + length - 1'b1;
      rotation_q  <= '0;
      adjust_q    <= '0;
    end else if (grid_take) begin
      if (span_start) begin
        adjust_q <= slip_step;
        if (slip_apply) begin
          span_last_q <= span_last_slipped;
        end
      end
      if (span_end) begin
        pos_q       <= '0;
        sym_q       <= sym_next;
        span_last_q <= cp_next + length - 1'b1;
        win_start_q <= cp_next - backoff;
        win_end_q   <= cp_next - backoff + length - 1'b1;
        rotation_q  <= (sym_next == '0) ? ROT_W'(0) : rotation_q + ROT_W'(adjust_q);
      end else begin
        pos_q <= pos_q + 1'b1;
      end
    end
  end

  // Number the window samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_index_q <= '0;
      parity_q    <= 1'b0;
    end else if (!active) begin
      win_index_q <= '0;
      // Keep the parity over a disable, so the next window avoids the half still being read
      if (clear) begin
        parity_q <= 1'b0;
      end
    end else if (grid_take && in_window) begin
      win_index_q <= window_first ? INDEX_W'(1) : win_index_q + 1'b1;
      if (window_last) begin
        parity_q <= !parity_q;
      end
    end
  end

  // Tag the taken vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (take) begin
      tag_q.window <= grid_take && in_window;
      tag_q.first  <= grid_take && window_first;
      tag_q.last   <= grid_take && window_last;
      tag_q.index  <= window_first ? '0 : win_index_q;
    end
  end

  // Describe the symbol at its first window sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (active && grid_take && window_first) begin
      info_q.parity   <= parity_q;
      info_q.rotation <= rotation_q;
      info_q.abs_slot <= ctl_fram_abs_slot;
      info_q.sym      <= sym_q;
    end
  end

  // Watch for a slip request and report its use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_seen_q  <= 1'b0;
      slip_done_q  <= 1'b0;
      slot_start_q <= 1'b0;
    end else begin
      slip_seen_q  <= active && slip_request && !(grid_take && slip_apply) && !slip_done_q;
      slip_done_q  <= active && grid_take && slip_apply;
      slot_start_q <= active && grid_take && span_start && (sym_q == '0);
    end
  end

  assign fram_ctl_slot_start = slot_start_q;
  assign fram_ctl_slip_done  = slip_done_q;

  // Report each span start to tracking once the slot number of a new slot is in place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_start_q     <= 1'b0;
      sym_start_2_q   <= 1'b0;
      trk_sym_valid_q <= 1'b0;
    end else if (!active) begin
      sym_start_q     <= 1'b0;
      sym_start_2_q   <= 1'b0;
      trk_sym_valid_q <= 1'b0;
    end else begin
      sym_start_q     <= grid_take && span_start;
      sym_start_2_q   <= sym_start_q;
      trk_sym_valid_q <= sym_start_2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (active && grid_take && span_start) begin
      sym_start_info_q <= '{
          abs_slot: '0,
          sym: sym_q,
          start: vec_idx_q,
          slip_advance: (slip_step < 0),
          slip_retard: (slip_step > 0)
      };
    end
    if (sym_start_q) begin
      sym_start_info_2_q <= sym_start_info_q;
    end
    if (sym_start_2_q) begin
      trk_sym_q          <= sym_start_info_2_q;
      trk_sym_q.abs_slot <= ctl_fram_abs_slot;
    end
  end

  assign fram_trk_sym_valid = trk_sym_valid_q;
  assign fram_trk_sym       = trk_sym_q;

endmodule
