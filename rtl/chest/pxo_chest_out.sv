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
  localparam int unsigned START_DELAY = 4;
  localparam int unsigned PROD_W = P_W + ROT_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  typedef logic signed [ACC_W:0] p_full_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  typedef struct packed {
    acc_vec_t even;
    acc_vec_t odd;
  } ab_t;

  ab_t        [      FRAME_SLOTS-1:0]            set_ab_q;
  ab_t        [      FRAME_SLOTS-1:0]            lay_ab_q;
  logic       [             SC_W-1:0]            lay_sc_q;
  logic       [      START_DELAY-1:0]            start_q;
  logic       [             SC_W-1:0]            start_sc_q;
  rot_t                                          rot_cos;
  rot_t                                          rot_sin;
  rot_t                                          u_cos_q;
  rot_t                                          u_sin_q;
  logic       [      FRAME_SLOTS-1:0]            layer_run_q;

  // Layer pipeline
  logic                                          l0_valid_q;
  logic       [                  1:0]            l0_layer_q;
  logic                                          l0_used_q;
  p_t         [            N_ANT-1:0][      1:0] l0_p_q;
  rot_t                                          l0_cos_q;
  rot_t                                          l0_sin_q;
  logic       [             SC_W-1:0]            l0_sc_q;
  logic                                          l1_valid_q;
  logic       [                  1:0]            l1_layer_q;
  logic                                          l1_used_q;
  prod_t      [            N_ANT-1:0][      3:0] l1_prod_q;
  logic       [             SC_W-1:0]            l1_sc_q;
  cplx16_t    [          N_LAYER-1:0][N_ANT-1:0] h_q;

  // Output FIFO
  chest_set_t [        OUT_DEPTH-1:0]            fifo_q;
  logic       [$clog2(OUT_DEPTH)-1:0]            wr_q;
  logic       [$clog2(OUT_DEPTH)-1:0]            rd_q;
  logic       [        OUT_CNT_W-1:0]            count_q;
  logic                                          push;
  chest_set_t                                    push_set;

  // Round and saturate a sum to 16 bits by a variable shift
  function automatic logic signed [15:0] round_h(input sum_t value, input logic [4:0] shift);
    sum_t bias;
    sum_t shifted;
    bias = sum_t'(1) <<< (shift - 5'd1);
    shifted = (value + bias) >>> shift;
    if (shifted > sum_t'(32767)) begin
      return 16'sd32767;
    end
    if (shifted < -sum_t'(32767)) begin
      return -16'sd32767;
    end
    return 16'(shifted);
  endfunction

  // Collect the sums of each combo of the set
  always_ff @(posedge clk) begin
    if (res_valid && !res_op.noise) begin
      set_ab_q[res_op.slot].even <= res_even;
      set_ab_q[res_op.slot].odd  <= res_odd;
    end
  end

  // Start the rotation at the set's first sum and the layers four cycles later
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
      if (res_valid && !res_op.noise) begin
        lay_ab_q[res_op.slot].even <= res_even;
        lay_ab_q[res_op.slot].odd  <= res_odd;
      end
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_valid_q <= 1'b0;
      l1_valid_q <= 1'b0;
    end else if (clear) begin
      l0_valid_q <= 1'b0;
      l1_valid_q <= 1'b0;
    end else begin
      l0_valid_q <= |layer_run_q;
      l1_valid_q <= l0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    logic [1:0] layer;
    logic [1:0] slot;
    layer = '0;
    for (int unsigned v = 0; v < FRAME_SLOTS; v++) begin
      if (layer_run_q[v]) begin
        layer = 2'(v);
      end
    end
    slot = cfg.layer_slot[layer];
    l0_layer_q <= layer;
    l0_used_q <= (3'(layer) < cfg.layers);
    l0_cos_q <= u_cos_q;
    l0_sin_q <= u_sin_q;
    l0_sc_q <= lay_sc_q;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      p_full_t p_re;
      p_full_t p_im;
      if (cfg.layer_fd[layer]) begin
        p_re = p_full_t'(lay_ab_q[slot].even[a].re) - p_full_t'(lay_ab_q[slot].odd[a].re);
        p_im = p_full_t'(lay_ab_q[slot].even[a].im) - p_full_t'(lay_ab_q[slot].odd[a].im);
      end else begin
        p_re = p_full_t'(lay_ab_q[slot].even[a].re) + p_full_t'(lay_ab_q[slot].odd[a].re);
        p_im = p_full_t'(lay_ab_q[slot].even[a].im) + p_full_t'(lay_ab_q[slot].odd[a].im);
      end
      l0_p_q[a][0] <= P_W'((p_re + p_full_t'(1 << 11)) >>> 12);
      l0_p_q[a][1] <= P_W'((p_im + p_full_t'(1 << 11)) >>> 12);
    end
  end

  // Rotate back by the conjugate factor
  always_ff @(posedge clk) begin
    l1_layer_q <= l0_layer_q;
    l1_used_q <= l0_used_q;
    l1_sc_q <= l0_sc_q;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      l1_prod_q[a][0] <= prod_t'(l0_p_q[a][0]) * prod_t'(l0_cos_q);
      l1_prod_q[a][1] <= prod_t'(l0_p_q[a][1]) * prod_t'(l0_sin_q);
      l1_prod_q[a][2] <= prod_t'(l0_p_q[a][1]) * prod_t'(l0_cos_q);
      l1_prod_q[a][3] <= prod_t'(l0_p_q[a][0]) * prod_t'(l0_sin_q);
    end
  end

  // Round each layer to 16 bits and send the set after layer 3
  always_comb begin
    cplx16_t [N_ANT-1:0] h_layer;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (l1_used_q) begin
        h_layer[a].re = round_h(sum_t'(l1_prod_q[a][0]) + sum_t'(l1_prod_q[a][1]), cfg.h_shift);
        h_layer[a].im = round_h(sum_t'(l1_prod_q[a][2]) - sum_t'(l1_prod_q[a][3]), cfg.h_shift);
      end else begin
        h_layer[a] = '0;
      end
    end
    push = l1_valid_q && (l1_layer_q == 2'(N_LAYER - 1));
    push_set.idx = cfg.idx;
    push_set.group = cfg.group;
    push_set.sc = l1_sc_q;
    push_set.first = (l1_sc_q == '0);
    push_set.last = (l1_sc_q == cfg.last_sc);
    push_set.h_exp = cfg.h_exp;
    push_set.h = h_q;
    push_set.h[N_LAYER-1] = h_layer;
    push_set.nv_exp = nv_exp;
    push_set.nv = nv;
  end

  always_ff @(posedge clk) begin
    if (l1_valid_q) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (l1_used_q) begin
          h_q[l1_layer_q][a].re <= round_h(
              sum_t'(l1_prod_q[a][0]) + sum_t'(l1_prod_q[a][1]), cfg.h_shift
          );
          h_q[l1_layer_q][a].im <= round_h(
              sum_t'(l1_prod_q[a][2]) - sum_t'(l1_prod_q[a][3]), cfg.h_shift
          );
        end else begin
          h_q[l1_layer_q][a] <= '0;
        end
      end
    end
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
