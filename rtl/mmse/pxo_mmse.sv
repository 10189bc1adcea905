// MMSE weight solver

module pxo_mmse
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration, of which the unit reads the noise floor and the layer counts
    input logic            ctl_dp_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input be_cfg_t         ctl_be_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input inflight_table_t ctl_be_table,

    // Channel sets, whose last flag only the checker reads
    input  logic       chest_mmse_valid,
    output logic       chest_mmse_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  chest_set_t chest_mmse_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // Weight buffer stamps and release
    output wbuf_stamp_t [1:0] mmse_eq_stamp,
    input  logic              eq_mmse_release,
    input  logic              eq_mmse_release_half,

    // Weight buffer read port
    input  logic             eq_mmse_rd_valid,
    input  logic             eq_mmse_rd_half,
    input  logic  [SC_W-1:0] eq_mmse_rd_sc,
    output logic             mmse_eq_rd_ready,
    output logic             mmse_eq_rd_valid,
    output wset_t            mmse_eq_rd_wset,

    // Clamped pivots
    output logic          mmse_ctl_clamp,
    output inflight_idx_t mmse_ctl_clamp_idx
);

  localparam int unsigned N_HALF = 2;
  localparam int unsigned N_LANE = 2;
  localparam int unsigned GAP_W = 4;
  localparam int unsigned INFLIGHT_CNT_W = 6;
  localparam int unsigned SIDE_DEPTH = 9;
  localparam int unsigned FLAG_DEPTH = 8;

  logic live_q;
  logic [GAP_W-1:0] accept_gap_q;
  logic [N_LANE-1:0][GAP_W-1:0] lane_gap_q;
  logic next_half_q;
  logic group_half_q;
  logic [N_HALF-1:0] half_free_q;
  logic [N_HALF-1:0][INFLIGHT_CNT_W-1:0] inflight_q;
  wbuf_stamp_t [N_HALF-1:0] stamp_q;
  logic [15:0] floor_q;

  logic [2:0] layer_field;
  logic [2:0] layers;
  logic set_lane;
  logic claim_ok;
  logic accept;
  logic set_half;
  logic slot_start;
  logic [15:0] set_floor;
  cplx16_t [N_LAYER-1:0][N_ANT-1:0] set_h;
  set_meta_t set_meta;

  logic gram_valid;
  cplx_g_t [N_TRI-1:0] gram;
  cplx16_t [N_LAYER-1:0][N_ANT-1:0] gram_h;
  exp_t gram_h_exp;
  exp_t gram_nv_exp;
  logic [NM_W-1:0] gram_noise;
  set_meta_t gram_meta;

  logic norm_valid;
  ldl_state_t norm_state;
  side_t norm_side;

  logic [N_LAYER:0] ldl_valid;
  ldl_state_t ldl_state[N_LAYER+1];

  side_t side_head;
  logic side_in_ready;
  logic side_out_valid;
  logic side_full;
  logic side_empty;
  logic [$clog2(SIDE_DEPTH + 1)-1:0] side_count;
  logic unused_side_flags;
  lane_op_t lane_op;
  logic [N_LANE-1:0] lane_in_valid;
  logic [N_LANE-1:0] lane_out_valid;
  solved_t lane_out[N_LANE];

  logic post_in_valid;
  solved_t post_in;
  logic write_valid;
  wset_t write_wset;
  inflight_idx_t write_idx;
  logic [SC_W-1:0] write_sc;
  logic write_half;
  logic write_clamp;
  logic bound_valid;
  logic bound_flag;
  logic [K_W-1:0] bound_length;
  logic unused_clamp;
  logic flag_in_ready;
  logic flag_out_valid;
  logic flag_full;
  logic flag_empty;
  logic [$clog2(FLAG_DEPTH + 1)-1:0] flag_count;
  logic unused_flag_flags;
  logic post_flag;
  logic [K_W-1:0] post_flag_length;

  // Resolve the layer count of the set's slot
  assign layer_field = ctl_be_table[chest_mmse_set.idx].desc.mode.layers;
  assign layers = (layer_field == '0) ? 3'd1 : ((layer_field > 3'd4) ? 3'd4 : layer_field);

  // Accept a set when its lane, the pipeline and its half are ready
  assign set_lane = chest_mmse_set.sc[0];
  assign claim_ok = half_free_q[next_half_q] && (inflight_q[next_half_q] == '0);
  assign chest_mmse_ready = live_q && !ctl_dp_clear && (accept_gap_q >= GAP_W'(ACCEPT_GAP))
      && (lane_gap_q[set_lane] >= GAP_W'(LANE_GAP)) && (!chest_mmse_set.first || claim_ok);
  assign accept = chest_mmse_valid && chest_mmse_ready;
  assign set_half = chest_mmse_set.first ? next_half_q : group_half_q;
  assign slot_start = chest_mmse_set.first && (chest_mmse_set.group == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      accept_gap_q <= GAP_W'(ACCEPT_GAP);
      lane_gap_q <= '{default: GAP_W'(LANE_GAP)};
    end else begin
      live_q <= 1'b1;
      if (ctl_dp_clear) begin
        accept_gap_q <= GAP_W'(ACCEPT_GAP);
        lane_gap_q   <= '{default: GAP_W'(LANE_GAP)};
      end else begin
        if (accept) begin
          accept_gap_q <= GAP_W'(1);
        end else if (accept_gap_q < GAP_W'(ACCEPT_GAP)) begin
          accept_gap_q <= accept_gap_q + 1'b1;
        end
        for (int unsigned lane = 0; lane < N_LANE; lane++) begin
          if (accept && (32'(set_lane) == lane)) begin
            lane_gap_q[lane] <= GAP_W'(1);
          end else if (lane_gap_q[lane] < GAP_W'(LANE_GAP)) begin
            lane_gap_q[lane] <= lane_gap_q[lane] + 1'b1;
          end
        end
      end
    end
  end

  // Claim halves, count sets in flight and keep the stamps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_half_q <= 1'b0;
      group_half_q <= 1'b0;
      half_free_q <= '1;
      inflight_q <= '0;
      stamp_q <= '0;
    end else if (ctl_dp_clear) begin
      next_half_q <= 1'b0;
      group_half_q <= 1'b0;
      half_free_q <= '1;
      inflight_q <= '0;
      stamp_q <= '0;
    end else begin
      if (accept && chest_mmse_set.first) begin
        next_half_q  <= !next_half_q;
        group_half_q <= next_half_q;
      end
      for (int unsigned half = 0; half < N_HALF; half++) begin
        if (accept && chest_mmse_set.first && (32'(next_half_q) == half)) begin
          half_free_q[half]   <= 1'b0;
          stamp_q[half].valid <= 1'b1;
          stamp_q[half].idx   <= chest_mmse_set.idx;
          stamp_q[half].group <= chest_mmse_set.group;
          stamp_q[half].count <= '0;
        end else begin
          if (write_valid && (32'(write_half) == half)) begin
            stamp_q[half].count <= stamp_q[half].count + 1'b1;
          end
          if (eq_mmse_release && (32'(eq_mmse_release_half) == half)) begin
            half_free_q[half]   <= 1'b1;
            stamp_q[half].valid <= 1'b0;
          end
        end
        if ((accept && (32'(set_half) == half)) && !(write_valid && (32'(write_half) == half))) begin
          inflight_q[half] <= inflight_q[half] + 1'b1;
        end else if (!(accept && (32'(set_half) == half)) && (write_valid && (32'(write_half) == half))) begin
          inflight_q[half] <= inflight_q[half] - 1'b1;
        end
      end
    end
  end

  // Sample the noise floor at the start of each slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q <= '0;
    end else if (accept && slot_start) begin
      floor_q <= ctl_be_cfg.noise_floor;
    end
  end

  assign set_floor = slot_start ? ctl_be_cfg.noise_floor : floor_q;

  // Zero the layers beyond the count
  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      if (v < 32'(layers)) begin
        set_h[v] = chest_mmse_set.h[v];
      end else begin
        set_h[v] = '0;
      end
    end
    set_meta.idx = chest_mmse_set.idx;
    set_meta.sc = chest_mmse_set.sc;
    set_meta.half = set_half;
    set_meta.layers = layers;
  end

  // Gram matrix and block scaling
  pxo_mmse_gram u_gram (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_clear),
      .in_valid      (accept),
      .in_h          (set_h),
      .in_h_exp      (chest_mmse_set.h_exp),
      .in_nv_exp     (chest_mmse_set.nv_exp),
      .in_nv         (chest_mmse_set.nv),
      .in_noise_floor(set_floor),
      .in_meta       (set_meta),
      .out_valid     (gram_valid),
      .out_gram      (gram),
      .out_h         (gram_h),
      .out_h_exp     (gram_h_exp),
      .out_nv_exp    (gram_nv_exp),
      .out_noise     (gram_noise),
      .out_meta      (gram_meta)
  );

  pxo_mmse_norm u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (gram_valid),
      .in_gram  (gram),
      .in_h     (gram_h),
      .in_h_exp (gram_h_exp),
      .in_nv_exp(gram_nv_exp),
      .in_noise (gram_noise),
      .in_meta  (gram_meta),
      .out_valid(norm_valid),
      .out_state(norm_state),
      .out_side (norm_side)
  );

  // Factor column by column
  assign ldl_valid[0] = norm_valid;
  assign ldl_state[0] = norm_state;

  for (genvar col = 0; col < N_LAYER; col++) begin : g_ldl
    pxo_mmse_ldl_col #(
        .COL(col)
    ) u_col (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (ctl_dp_clear),
        .in_valid (ldl_valid[col]),
        .in_state (ldl_state[col]),
        .out_valid(ldl_valid[col+1]),
        .out_state(ldl_state[col+1])
    );
  end

  // Bound the pivots beside the last column, which the clamp alone does not flag
  pxo_mmse_bound u_bound (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_dp_clear),
      .in_valid  (ldl_valid[N_LAYER-1]),
      .in_state  (ldl_state[N_LAYER-1]),
      .out_valid (bound_valid),
      .out_flag  (bound_flag),
      .out_length(bound_length)
  );

  // The bound repeats the clamp test of every column
  assign unused_clamp = ldl_state[N_LAYER].clamp;

  // Queue the flags for the post stage. The bound ends after the dispatch,
  // and the sets reach the post stage in dispatch order.
  pxo_fifo #(
      .DEPTH(FLAG_DEPTH),
      .WIDTH(1 + K_W),
      .FLOPS(1'b1)
  ) u_flag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (bound_valid),
      .in_ready (flag_in_ready),
      .in_data  ({bound_flag, bound_length}),
      .out_valid(flag_out_valid),
      .out_ready(post_in_valid),
      .out_data ({post_flag, post_flag_length}),
      .full     (flag_full),
      .empty    (flag_empty),
      .count    (flag_count)
  );

  // The accept spacing keeps the FIFO below full, so only the checker reads
  // its flags
  assign unused_flag_flags = ^{flag_in_ready, flag_out_valid, flag_full, flag_empty, flag_count};

  // Hold the scaling results while the set is factored. The head must be
  // there when the factorization ends, so the entries stay in flops.
  pxo_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(side_t)),
      .FLOPS(1'b1)
  ) u_side_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (norm_valid),
      .in_ready (side_in_ready),
      .in_data  (norm_side),
      .out_valid(side_out_valid),
      .out_ready(ldl_valid[N_LAYER]),
      .out_data (side_head),
      .full     (side_full),
      .empty    (side_empty),
      .count    (side_count)
  );

  // The accept spacing keeps the FIFO below full, so only the checker reads
  // its flags
  assign unused_side_flags = ^{side_in_ready, side_out_valid, side_full, side_empty, side_count};

  // Dispatch the factored set to the lane of its subcarrier parity
  always_comb begin
    lane_op.side = side_head;
    lane_op.l = ldl_state[N_LAYER].l;
    lane_op.r = ldl_state[N_LAYER].r;
    lane_op.k = ldl_state[N_LAYER].k;
    lane_op.k_min = ldl_state[N_LAYER].k[0];
    for (int unsigned j = 1; j < N_LAYER; j++) begin
      if (ldl_state[N_LAYER].k[j] < lane_op.k_min) begin
        lane_op.k_min = ldl_state[N_LAYER].k[j];
      end
    end
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      lane_in_valid[lane] = ldl_valid[N_LAYER] && (32'(side_head.meta.sc[0]) == lane);
    end
  end

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_lane
    pxo_mmse_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (ctl_dp_clear),
        .in_valid  (lane_in_valid[lane]),
        .in_op     (lane_op),
        .out_valid (lane_out_valid[lane]),
        .out_solved(lane_out[lane])
    );
  end

  // Bias removal, SINR and output scaling, shared by the lanes
  assign post_in_valid = |lane_out_valid;
  assign post_in = lane_out_valid[1] ? lane_out[1] : lane_out[0];

  pxo_mmse_post u_post (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_clear),
      .in_valid      (post_in_valid),
      .in_solved     (post_in),
      .in_flag       (post_flag),
      .in_flag_length(post_flag_length),
      .out_valid     (write_valid),
      .out_wset      (write_wset),
      .out_idx       (write_idx),
      .out_sc        (write_sc),
      .out_half      (write_half),
      .out_clamp     (write_clamp)
  );

  // Weight buffer
  pxo_mmse_wbuf u_wbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear || !live_q),
      .wr_valid (write_valid),
      .wr_half  (write_half),
      .wr_sc    (write_sc),
      .wr_wset  (write_wset),
      .rd_valid (eq_mmse_rd_valid),
      .rd_half  (eq_mmse_rd_half),
      .rd_sc    (eq_mmse_rd_sc),
      .rd_ready (mmse_eq_rd_ready),
      .out_valid(mmse_eq_rd_valid),
      .out_wset (mmse_eq_rd_wset)
  );

  assign mmse_eq_stamp = stamp_q;
  assign mmse_ctl_clamp = write_valid && write_clamp;
  assign mmse_ctl_clamp_idx = write_idx;

endmodule
