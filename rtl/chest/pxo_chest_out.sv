// Port separation, rotation back and channel sets

module pxo_chest_out
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       clear,
    // The set stage reads every field but the noise walk's
    /* verilator lint_off UNUSEDSIGNAL */
    input group_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Noise of the group
    input logic [N_ANT-1:0][15:0] nv,
    input exp_t                   nv_exp,

    // Filter sums of interpolation operations
    input logic     res_valid,
    // The set stage reads the kind, slot and subcarrier of each operation
    /* verilator lint_off UNUSEDSIGNAL */
    input mac_op_t  res_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input acc_vec_t res_even,
    input acc_vec_t res_odd,

    // Channel sets
    output logic       set_valid,
    input  logic       set_ready,
    output chest_set_t set,
    output logic       set_pop
);

  localparam int unsigned FRAME_SLOTS = 4;
  localparam int unsigned START_DELAY = ROT_LAT + 1;
  localparam int unsigned PROD_W = P_W + ROT_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned LAYER_STAGES = 5;

  typedef logic signed [ACC_W:0] p_full_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  localparam p_full_t P_HALF = p_full_t'(2048);

  typedef struct packed {
    acc_vec_t even;
    acc_vec_t odd;
  } ab_t;

  ab_t  [FRAME_SLOTS-1:0] set_ab_q;
  ab_t  [FRAME_SLOTS-1:0] lay_ab_q;
  logic [       SC_W-1:0] lay_sc_q;
  logic [START_DELAY-1:0] start_q;
  logic [       SC_W-1:0] start_sc_q;
  rot_t                   rot_cos;
  rot_t                   rot_sin;
  rot_t                   u_cos_q;
  rot_t                   u_sin_q;
  logic [FRAME_SLOTS-1:0] layer_run_q;

  // Layer pipeline
  typedef struct packed {
    logic            valid;
    logic [1:0]      layer;
    logic            used;
    logic [SC_W-1:0] sc;
  } layer_meta_t;

  logic        [                  1:0]            run_layer;
  layer_meta_t                                    run_meta;
  logic        [     LAYER_STAGES-1:0]            meta_valid_q;
  layer_meta_t [     LAYER_STAGES-1:0]            meta_q;
  p_full_t     [            N_ANT-1:0][      1:0] s0_p_q;
  rot_t                                           s0_cos_q;
  rot_t                                           s0_sin_q;
  p_t          [            N_ANT-1:0][      1:0] s1_p_q;
  rot_t                                           s1_cos_q;
  rot_t                                           s1_sin_q;
  prod_t       [            N_ANT-1:0][      3:0] s2_prod_q;
  sum_t        [            N_ANT-1:0][      1:0] s3_sum_q;
  cplx16_t     [          N_LAYER-1:0][N_ANT-1:0] h_q;

  // Output FIFO
  chest_set_t  [        OUT_DEPTH-1:0]            fifo_q;
  logic        [$clog2(OUT_DEPTH)-1:0]            wr_q;
  logic        [$clog2(OUT_DEPTH)-1:0]            rd_q;
  logic        [        OUT_CNT_W-1:0]            count_q;
  logic                                           push;
  chest_set_t                                     push_set;

  // Saturate a shifted sum to 16 bits
  function automatic logic signed [15:0] sat_h(input sum_t value);
    if (value > sum_t'(32767)) begin
      return 16'sd32767;
    end
    if (value < -sum_t'(32767)) begin
      return -16'sd32767;
    end
    return 16'(value);
  endfunction

  // Collect the sums of each combo of the set
  always_ff @(posedge clk) begin
    if (res_valid && !res_op.noise) begin
      set_ab_q[res_op.slot].even <= res_even;
      set_ab_q[res_op.slot].odd  <= res_odd;
    end
  end

  // Start the rotation at the set's first sum and the layers once its factor is ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      layer_run_q <= '0;
    end else if (clear) begin
      start_q <= '0;
      layer_run_q <= '0;
    end else begin
      start_q <= {start_q[START_DELAY-2:0], res_valid && !res_op.noise && (res_op.slot == '0)};
      layer_run_q <= {layer_run_q[FRAME_SLOTS-2:0], start_q[START_DELAY-2]};
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid && !res_op.noise && (res_op.slot == '0)) begin
      start_sc_q <= res_op.sc;
    end
    if (start_q[START_DELAY-2]) begin
      lay_ab_q <= set_ab_q;
      lay_sc_q <= start_sc_q;
    end
  end

  pxo_chest_rot u_rot (
      .clk      (clk),
      .rot_en   (res_valid && !res_op.noise && (res_op.slot == '0)),
      .rot_sc   (res_op.sc),
      .rot_theta(cfg.theta),
      .rot_cos  (rot_cos),
      .rot_sin  (rot_sin)
  );

  // Fold the DMRS scaling into the rotation factor
  always_ff @(posedge clk) begin
    logic signed [32:0] scaled_cos;
    logic signed [32:0] scaled_sin;
    scaled_cos = 33'(rot_cos) * 33'(signed'({1'b0, cfg.kappa}));
    scaled_sin = 33'(rot_sin) * 33'(signed'({1'b0, cfg.kappa}));
    u_cos_q <= ROT_W'((scaled_cos + 33'sd16384) >>> 15);
    u_sin_q <= ROT_W'((scaled_sin + 33'sd16384) >>> 15);
  end

  // Separate the two ports of a combo, A + B or A - B, one layer per cycle
  always_comb begin
    run_layer = '0;
    for (int unsigned v = 0; v < FRAME_SLOTS; v++) begin
      if (layer_run_q[v]) begin
        run_layer = 2'(v);
      end
    end
    run_meta.valid = |layer_run_q;
    run_meta.layer = run_layer;
    run_meta.used = (3'(run_layer) < cfg.layers);
    run_meta.sc = lay_sc_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else if (clear) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[LAYER_STAGES-2:0], run_meta.valid};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[0] <= run_meta;
    for (int unsigned stage = 1; stage < LAYER_STAGES; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    logic [1:0] slot;
    slot = cfg.layer_slot[run_layer];
    s0_cos_q <= u_cos_q;
    s0_sin_q <= u_sin_q;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (cfg.layer_fd[run_layer]) begin
        s0_p_q[a][0] <= p_full_t'(lay_ab_q[slot].even[a].re) - p_full_t'(lay_ab_q[slot].odd[a].re);
        s0_p_q[a][1] <= p_full_t'(lay_ab_q[slot].even[a].im) - p_full_t'(lay_ab_q[slot].odd[a].im);
      end else begin
        s0_p_q[a][0] <= p_full_t'(lay_ab_q[slot].even[a].re) + p_full_t'(lay_ab_q[slot].odd[a].re);
        s0_p_q[a][1] <= p_full_t'(lay_ab_q[slot].even[a].im) + p_full_t'(lay_ab_q[slot].odd[a].im);
      end
    end
  end

  // Round to one fraction bit
  always_ff @(posedge clk) begin
    s1_cos_q <= s0_cos_q;
    s1_sin_q <= s0_sin_q;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        s1_p_q[a][c] <= P_W'((s0_p_q[a][c] + P_HALF) >>> 12);
      end
    end
  end

  // Rotate back by the conjugate factor
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      s2_prod_q[a][0] <= prod_t'(s1_p_q[a][0]) * prod_t'(s1_cos_q);
      s2_prod_q[a][1] <= prod_t'(s1_p_q[a][1]) * prod_t'(s1_sin_q);
      s2_prod_q[a][2] <= prod_t'(s1_p_q[a][1]) * prod_t'(s1_cos_q);
      s2_prod_q[a][3] <= prod_t'(s1_p_q[a][0]) * prod_t'(s1_sin_q);
    end
  end

  // Add the products with the rounding bias of the set's shift
  always_ff @(posedge clk) begin
    sum_t bias;
    bias = sum_t'(1) <<< (cfg.h_shift - 5'd1);
    for (int unsigned a = 0; a < N_ANT; a++) begin
      s3_sum_q[a][0] <= sum_t'(s2_prod_q[a][0]) + sum_t'(s2_prod_q[a][1]) + bias;
      s3_sum_q[a][1] <= sum_t'(s2_prod_q[a][2]) - sum_t'(s2_prod_q[a][3]) + bias;
    end
  end

  // Shift, saturate and keep each layer
  always_ff @(posedge clk) begin
    if (meta_valid_q[3]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (meta_q[3].used) begin
          h_q[meta_q[3].layer][a].re <= sat_h(s3_sum_q[a][0] >>> cfg.h_shift);
          h_q[meta_q[3].layer][a].im <= sat_h(s3_sum_q[a][1] >>> cfg.h_shift);
        end else begin
          h_q[meta_q[3].layer][a] <= '0;
        end
      end
    end
  end

  // Send the set after layer 3
  always_comb begin
    push = meta_valid_q[4] && (meta_q[4].layer == 2'(N_LAYER - 1));
    push_set.idx = cfg.idx;
    push_set.group = cfg.group;
    push_set.sc = meta_q[4].sc;
    push_set.first = (meta_q[4].sc == '0);
    push_set.last = (meta_q[4].sc == cfg.last_sc);
    push_set.h_exp = cfg.h_exp;
    push_set.h = h_q;
    push_set.nv_exp = nv_exp;
    push_set.nv = nv;
  end

  // Output FIFO
  assign set_pop = set_valid && set_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else if (clear) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (set_pop) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + OUT_CNT_W'(push) - OUT_CNT_W'(set_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[wr_q] <= push_set;
    end
  end

  assign set_valid = (count_q != '0);
  assign set = fifo_q[rd_q];

endmodule
