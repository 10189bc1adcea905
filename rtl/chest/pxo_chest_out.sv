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

  localparam int unsigned START_DELAY = ROT_LAT + 1;
  localparam int unsigned START_W = START_DELAY + N_LAYER - 1;
  localparam int unsigned PROD_W = P_W + ROT_W;
  localparam int unsigned PART_W = P_W + 8;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned LAYER_STAGES = 8;
  localparam int unsigned MIX_W = 16 + ALPHA_W + 1;

  typedef logic signed [ACC_W:0] p_full_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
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
  logic                   set_start;
  logic                   copy_go;
  logic                   rot_go;
  logic [       SC_W-1:0] rot_sc;
  logic [            4:0] meta_shift;
  logic [            4:0] sum_shift;
  logic [    START_W-1:0] start_q;
  logic [    ROT_LAT-1:0] rot_valid_q;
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
    logic            second;
    logic            used;
    logic [SC_W-1:0] sc;
  } layer_meta_t;

  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [15:0] h16_t;

  logic        [      SLOT_W-1:0]            run_index;
  logic        [             1:0]            run_layer;
  layer_meta_t                               run_meta;
  logic        [LAYER_STAGES-1:0]            meta_valid_q;
  layer_meta_t [LAYER_STAGES-1:0]            meta_q;
  p_full_t     [       N_ANT-1:0][      1:0] s0_p_q;
  rot_t                                      s0_cos_q;
  rot_t                                      s0_sin_q;
  part_t       [       N_ANT-1:0][      3:0] s1_low_q;
  part_t       [       N_ANT-1:0][      3:0] s1_high_q;
  prod_t       [       N_ANT-1:0][      3:0] s2_prod_q;
  sum_t        [       N_ANT-1:0][      1:0] s3_sum_q;
  cplx16_t     [     N_LAYER-1:0][N_ANT-1:0] h_q;
  cplx16_t     [     N_LAYER-1:0][N_ANT-1:0] h_first_q;
  cplx16_t     [       N_ANT-1:0]            h_second_q;
  h16_t        [       N_ANT-1:0][      1:0] align_first_q;
  h16_t        [       N_ANT-1:0][      1:0] align_second_q;
  mix_t        [       N_ANT-1:0][      1:0] mix_first_q;
  mix_t        [       N_ANT-1:0][      1:0] mix_second_q;

  // Output FIFO
  logic                                      push;
  logic                                      fifo_in_ready;
  logic                                      fifo_full;
  logic                                      fifo_empty;
  logic        [   OUT_CNT_W-1:0]            fifo_count;
  logic                                      unused_fifo_flags;
  chest_set_t                                push_set;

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

  // Round a value to an exponent larger by shift, rnd(x, shift)
  function automatic logic signed [15:0] align(input logic signed [15:0] value,
                                               input logic [4:0] shift);
    if (shift == '0) begin
      return value;
    end
    return 16'(((ALIGN_MAX + 17)'(value) + ((ALIGN_MAX + 17)'(1) <<< (shift - 5'd1))) >>> shift);
  endfunction

  // Collect the sums of each combo of the set
  // A frame's sums are complete four cycles after its first (eight when interpolating)
  assign set_start = res_valid && !res_op.noise && !res_op.corr && (res_op.slot == '0);
  assign copy_go = cfg.interp ? start_q[START_W-1] : start_q[START_DELAY-2];
  assign rot_go = cfg.interp ? start_q[N_LAYER-1] : set_start;
  assign rot_sc = cfg.interp ? start_sc_q : res_op.sc;

  always_ff @(posedge clk) begin
    if (res_valid && !res_op.noise && !res_op.corr) begin
      set_ab_q[res_op.slot].even <= res_even;
      set_ab_q[res_op.slot].odd  <= res_odd;
    end
  end

  // Start the rotation at the set's first sum and the layers once its factor is ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      rot_valid_q <= '0;
      layer_run_q <= '0;
    end else if (clear) begin
      start_q <= '0;
      rot_valid_q <= '0;
      layer_run_q <= '0;
    end else begin
      start_q <= {start_q[START_W-2:0], set_start};
      rot_valid_q <= {rot_valid_q[ROT_LAT-2:0], rot_go};
      layer_run_q <= {layer_run_q[FRAME_SLOTS-2:0], copy_go};
    end
  end

  always_ff @(posedge clk) begin
    if (set_start) begin
      start_sc_q <= res_op.sc;
    end
    if (copy_go) begin
      lay_ab_q <= set_ab_q;
      lay_sc_q <= start_sc_q;
    end
  end

  pxo_chest_rot u_rot (
      .clk      (clk),
      .rot_en   ({rot_valid_q[ROT_LAT-2:0], rot_go}),
      .rot_sc   (rot_sc),
      .rot_theta(cfg.theta),
      .rot_cos  (rot_cos),
      .rot_sin  (rot_sin)
  );

  // Fold the DMRS scaling into the rotation factor
  always_ff @(posedge clk) begin
    if (rot_valid_q[ROT_LAT-1]) begin
      logic signed [32:0] scaled_cos;
      logic signed [32:0] scaled_sin;
      scaled_cos = 33'(rot_cos) * 33'(signed'({1'b0, cfg.kappa}));
      scaled_sin = 33'(rot_sin) * 33'(signed'({1'b0, cfg.kappa}));
      u_cos_q <= ROT_W'((scaled_cos + 33'sd16384) >>> 15);
      u_sin_q <= ROT_W'((scaled_sin + 33'sd16384) >>> 15);
    end
  end

  // Separate the two ports of a combo, A + B or A - B, one layer per cycle
  always_comb begin
    run_index = '0;
    for (int unsigned v = 0; v < FRAME_SLOTS; v++) begin
      if (layer_run_q[v] && ((v < N_LAYER) || cfg.interp)) begin
        run_index = SLOT_W'(v);
      end
    end
    run_layer = run_index[1:0];
    run_meta.valid = |layer_run_q[N_LAYER-1:0] || (cfg.interp && |layer_run_q[FRAME_SLOTS-1:N_LAYER]);
    run_meta.layer = run_layer;
    run_meta.second = run_index[2];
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
    if (run_meta.valid) begin
      meta_q[0] <= run_meta;
    end
    for (int unsigned stage = 1; stage < LAYER_STAGES; stage++) begin
      if (meta_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_meta.valid) begin
      logic [SLOT_W-1:0] slot;
      slot = {run_index[2], cfg.layer_slot[run_layer]};
      s0_cos_q <= u_cos_q;
      s0_sin_q <= u_sin_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (cfg.layer_fd[run_layer]) begin
          s0_p_q[a][0] <= p_full_t'(lay_ab_q[slot].even[a].re) -
              p_full_t'(lay_ab_q[slot].odd[a].re);
          s0_p_q[a][1] <= p_full_t'(lay_ab_q[slot].even[a].im) -
              p_full_t'(lay_ab_q[slot].odd[a].im);
        end else begin
          s0_p_q[a][0] <= p_full_t'(lay_ab_q[slot].even[a].re) +
              p_full_t'(lay_ab_q[slot].odd[a].re);
          s0_p_q[a][1] <= p_full_t'(lay_ab_q[slot].even[a].im) +
              p_full_t'(lay_ab_q[slot].odd[a].im);
        end
      end
    end
  end

  // Round to one fraction bit and rotate back by the conjugate factor, in two stages
  // The 28 x 16 product does not fit one stage, so the factor is split into its signed high byte
  // and its unsigned low byte, and the two partial products are added in the next stage.
  always_ff @(posedge clk) begin
    if (meta_valid_q[0]) begin
      part_t cos_low;
      part_t cos_high;
      part_t sin_low;
      part_t sin_high;
      cos_low  = part_t'(signed'({1'b0, s0_cos_q[7:0]}));
      cos_high = part_t'(signed'(s0_cos_q[ROT_W-1:8]));
      sin_low  = part_t'(signed'({1'b0, s0_sin_q[7:0]}));
      sin_high = part_t'(signed'(s0_sin_q[ROT_W-1:8]));
      for (int unsigned a = 0; a < N_ANT; a++) begin
        p_t p_re;
        p_t p_im;
        p_re = P_W'((s0_p_q[a][0] + P_HALF) >>> 12);
        p_im = P_W'((s0_p_q[a][1] + P_HALF) >>> 12);
        s1_low_q[a][0]  <= part_t'(p_re) * cos_low;
        s1_high_q[a][0] <= part_t'(p_re) * cos_high;
        s1_low_q[a][1]  <= part_t'(p_im) * sin_low;
        s1_high_q[a][1] <= part_t'(p_im) * sin_high;
        s1_low_q[a][2]  <= part_t'(p_im) * cos_low;
        s1_high_q[a][2] <= part_t'(p_im) * cos_high;
        s1_low_q[a][3]  <= part_t'(p_re) * sin_low;
        s1_high_q[a][3] <= part_t'(p_re) * sin_high;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_q[1]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          s2_prod_q[a][k] <= (prod_t'(s1_high_q[a][k]) <<< 8) + prod_t'(s1_low_q[a][k]);
        end
      end
    end
  end

  // Add the products with the rounding bias of the occasion's shift
  assign meta_shift = meta_q[2].second ? cfg.h_shift_next : cfg.h_shift;
  assign sum_shift  = meta_q[3].second ? cfg.h_shift_next : cfg.h_shift;

  always_ff @(posedge clk) begin
    if (meta_valid_q[2]) begin
      sum_t bias;
      bias = sum_t'(1) <<< (meta_shift - 5'd1);
      for (int unsigned a = 0; a < N_ANT; a++) begin
        s3_sum_q[a][0] <= sum_t'(s2_prod_q[a][0]) + sum_t'(s2_prod_q[a][1]) + bias;
        s3_sum_q[a][1] <= sum_t'(s2_prod_q[a][2]) - sum_t'(s2_prod_q[a][3]) + bias;
      end
    end
  end

  // Shift, saturate and keep each layer, the first occasion's apart when interpolating
  always_ff @(posedge clk) begin
    if (meta_valid_q[3]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        cplx16_t value;
        value.re = meta_q[3].used ? sat_h(s3_sum_q[a][0] >>> sum_shift) : 16'sd0;
        value.im = meta_q[3].used ? sat_h(s3_sum_q[a][1] >>> sum_shift) : 16'sd0;
        if (!cfg.interp) begin
          h_q[meta_q[3].layer][a] <= value;
        end else if (!meta_q[3].second) begin
          h_first_q[meta_q[3].layer][a] <= value;
        end else begin
          h_second_q[a] <= value;
        end
      end
    end
    if (meta_valid_q[6] && cfg.interp && meta_q[6].second) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        mix_t sum_re;
        mix_t sum_im;
        sum_re = (mix_first_q[a][0] + mix_second_q[a][0] + mix_t'(128)) >>> 8;
        sum_im = (mix_first_q[a][1] + mix_second_q[a][1] + mix_t'(128)) >>> 8;
        h_q[meta_q[6].layer][a].re <= 16'(pxo_sat(64'(sum_re), 16));
        h_q[meta_q[6].layer][a].im <= 16'(pxo_sat(64'(sum_im), 16));
      end
    end
  end

  // Align both occasions to the set's exponent, then weight them and sum in the stage above
  always_ff @(posedge clk) begin
    if (meta_valid_q[4]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        align_first_q[a][0]  <= align(h_first_q[meta_q[4].layer][a].re, cfg.align);
        align_first_q[a][1]  <= align(h_first_q[meta_q[4].layer][a].im, cfg.align);
        align_second_q[a][0] <= align(h_second_q[a].re, cfg.align_next);
        align_second_q[a][1] <= align(h_second_q[a].im, cfg.align_next);
      end
    end
  end

  // Weight the two occasions
  always_ff @(posedge clk) begin
    if (meta_valid_q[5]) begin
      mix_t weight_first;
      mix_t weight_second;
      weight_second = mix_t'(signed'({1'b0, cfg.alpha}));
      weight_first  = mix_t'(ALPHA_ONE) - weight_second;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          mix_first_q[a][c]  <= mix_t'(align_first_q[a][c]) * weight_first;
          mix_second_q[a][c] <= mix_t'(align_second_q[a][c]) * weight_second;
        end
      end
    end
  end

  // Send the set after its last layer
  always_comb begin
    if (cfg.interp) begin
      push = meta_valid_q[7] && meta_q[7].second && (meta_q[7].layer == 2'(N_LAYER - 1));
    end else begin
      push = meta_valid_q[4] && (meta_q[4].layer == 2'(N_LAYER - 1));
    end
    push_set.idx = cfg.idx;
    push_set.group = cfg.group;
    push_set.sc = cfg.interp ? meta_q[7].sc : meta_q[4].sc;
    push_set.first = (push_set.sc == '0);
    push_set.last = (push_set.sc == cfg.last_sc);
    push_set.h_exp = cfg.h_exp_out;
    push_set.h = h_q;
    push_set.nv_exp = nv_exp;
    push_set.nv = nv;
  end

  // Output FIFO
  assign set_pop = set_valid && set_ready;

  // The walker issues a frame only with room for its set, so a push is never refused
  pxo_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(chest_set_t)),
      .FLOPS(1'b1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_set),
      .out_valid(set_valid),
      .out_ready(set_ready),
      .out_data (set),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign unused_fifo_flags = ^{fifo_in_ready, fifo_full, fifo_empty, fifo_count};

endmodule
