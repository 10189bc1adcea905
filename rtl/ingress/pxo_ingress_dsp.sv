// Ingress DC removal, gain and derotation

module pxo_ingress_dsp
  import pxo_pkg::*;
#(
    parameter int unsigned BLOCK_LOG2 = 10
) (
    input logic clk,
    input logic rst_n,

    input logic         active,
    input logic         dp_active,
    input ingress_cfg_t ctl_ingress_cfg,

    input logic      trk_ingress_nco_valid,
    input nco_load_t trk_ingress_nco,
    input logic      trk_ingress_nco_own,

    output logic     take_slot,
    input  logic     take_valid,
    input  ant_vec_t take_vec,

    output logic     ingress_fram_valid,
    output ant_vec_t ingress_fram_vec
);

  localparam int unsigned PHASE_W = 32;
  localparam int unsigned TABLE_ADDR_W = 10;
  localparam int unsigned TABLE_INDEX_W = TABLE_ADDR_W + 2;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 12;
  localparam int unsigned ROT_FRAC = 15;
  localparam int unsigned OPERAND_W = 17;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned N_MUL = 8;
  localparam int unsigned SUM_W = SAMPLE_W + BLOCK_LOG2;
  localparam int unsigned DC_FRAC = 16;
  localparam int unsigned DC_SCALE = DC_FRAC - BLOCK_LOG2;
  localparam int unsigned DC_W = SUM_W + DC_SCALE + 1;
  localparam int unsigned DC_SHIFT = 13;
  localparam int unsigned DIFF_W = DC_W + 1;
  localparam int unsigned STEP_W = DIFF_W - DC_SHIFT;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = 16'sd32767;

  typedef enum logic [1:0] {
    PH_GAIN_ROUND = 2'd0,
    PH_ROT_LOW    = 2'd1,
    PH_GAIN       = 2'd2
  } dsp_phase_e;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] cos_value;
    logic signed [SAMPLE_W-1:0] sin_value;
  } rot_t;

  typedef logic signed [SUM_W-1:0] dc_sum_t;
  typedef logic signed [DC_W-1:0] dc_state_t;
  typedef logic signed [DIFF_W-1:0] dc_diff_t;
  typedef logic signed [STEP_W-1:0] dc_step_t;

  // Saturate to a 16-bit sample
  function automatic logic signed [SAMPLE_W-1:0] sat_sample(input logic signed [PRODUCT_W:0] value);
    if (value > (PRODUCT_W + 1)'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end
    if (value < -(PRODUCT_W + 1)'(SAMPLE_MAX)) begin
      return -SAMPLE_MAX;
    end
    return $signed(value[SAMPLE_W-1:0]);
  endfunction

  // Round half up by a shift, then saturate
  function automatic logic signed [SAMPLE_W-1:0] rnd_sat(input logic signed [PRODUCT_W:0] value,
                                                         input int unsigned shift);
    logic signed [PRODUCT_W:0] bias;
    bias = (PRODUCT_W + 1)'(1) <<< (shift - 1);
    return sat_sample((value + bias) >>> shift);
  endfunction

  // Move a removed DC value one LSB towards its target
  function automatic logic signed [SAMPLE_W-1:0] dc_step_toward(
      input logic signed [SAMPLE_W-1:0] removed, input logic signed [SAMPLE_W-1:0] target);
    if (target > removed) begin
      return removed + 16'sd1;
    end
    if (target < removed) begin
      return removed - 16'sd1;
    end
    return removed;
  endfunction

  dsp_phase_e                           phase_q;
  logic        [   BLOCK_LOG2-1:0]      vec_count_q;
  logic                                 block_first;
  logic                                 block_last;

  logic        [       GAIN_W-1:0]      gain_q;
  logic                                 dc_enable_q;
  logic        [      PHASE_W-1:0]      nco_freq_q;
  logic        [      PHASE_W-1:0]      nco_phase_q;
  logic        [TABLE_INDEX_W-1:0]      nco_index;
  logic        [      PHASE_W-1:0]      nco_step;
  logic                                 nco_step_load;
  logic        [      PHASE_W-1:0]      nco_step_q;
  logic                                 nco_add_q;

  vec_idx_t                             vec_idx_q;
  vec_idx_t                             vec_idx_last_q;
  logic                                 offer_valid_q;
  nco_load_t                            offer_q;
  logic                                 offer_pending_q;
  vec_idx_t                             load_ahead;
  logic                                 load_accept;
  logic                                 load_pending_q;
  nco_load_t                            load_q;
  logic                                 load_pending_now;
  nco_load_t                            load_now;
  logic                                 load_hit_q;

  logic                                 take_v_q;
  ant_vec_t                             take_vec_q;
  logic                                 take_first_q;
  logic                                 take_last_q;
  logic        [TABLE_INDEX_W-1:0]      take_index_q;

  dc_sum_t     [        N_ANT-1:0][1:0] dc_sum_q;
  dc_state_t   [        N_ANT-1:0][1:0] dc_state_q;
  dc_diff_t    [        N_ANT-1:0][1:0] dc_diff_q;
  dc_step_t    [        N_ANT-1:0][1:0] dc_step_q;
  logic                                 dc_state_load_q;
  logic                                 dc_value_load_q;
  cplx16_t     [        N_ANT-1:0]      dc_value_q;
  cplx16_t     [        N_ANT-1:0]      dc_removed_q;

  logic                                 dc_v_q;
  ant_vec_t                             dc_vec_q;
  logic        [              1:0]      quadrant_q;
  logic signed [     SAMPLE_W-1:0]      table_cos;
  logic signed [     SAMPLE_W-1:0]      table_sin;
  rot_t                                 rot_first_q;
  rot_t                                 rot_second_q;

  logic                                 gain_v_q;
  logic                                 round_v_q;
  ant_vec_t                             gained_q;
  logic                                 low_v_q;
  cplx16_t     [              1:0]      low_q;

  cplx16_t     [              1:0]      rot_value;
  rot_t                                 rot_factor;
  logic signed [    OPERAND_W-1:0]      mul_a           [N_MUL];
  logic signed [    OPERAND_W-1:0]      mul_b           [N_MUL];
  logic                                 mul_enable;
  logic signed [    PRODUCT_W-1:0]      product_q       [N_MUL];

  logic                                 out_valid_q;
  ant_vec_t                             out_vec_q;

  // Run the three-phase schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_GAIN_ROUND;
    end else begin
      case (phase_q)
        PH_GAIN_ROUND: phase_q <= PH_ROT_LOW;
        PH_ROT_LOW:    phase_q <= PH_GAIN;
        PH_GAIN:       phase_q <= PH_GAIN_ROUND;
        default:       phase_q <= PH_GAIN_ROUND;
      endcase
    end
  end

  assign take_slot   = (phase_q == PH_GAIN_ROUND);

  // Count vectors within the block
  assign block_first = (vec_count_q == '0);
  assign block_last  = (vec_count_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_count_q <= '0;
    end else if (!active) begin
      vec_count_q <= '0;
    end else if (take_valid) begin
      vec_count_q <= vec_count_q + 1'b1;
    end
  end

  // Number the vectors taken since enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_idx_q <= '0;
    end else if (!active) begin
      vec_idx_q <= '0;
    end else if (take_valid) begin
      vec_idx_q <= vec_idx_q + 1'b1;
    end
  end

  // Register a tracking load as offered, with the vector count and the pending flag of its cycle
  // The load is accepted a cycle later by the rule of its offer cycle, so the distance subtract
  // starts from flops instead of the port. In the acceptance cycle the load is passed on
  // directly (load_now), so the pending flag and the load are in that cycle exactly what a
  // decision in the offer cycle would have left in the flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q   <= 1'b0;
      offer_q         <= '0;
      offer_pending_q <= 1'b0;
      vec_idx_last_q  <= '0;
    end else begin
      offer_valid_q   <= active && trk_ingress_nco_valid && trk_ingress_nco_own;
      offer_q         <= trk_ingress_nco;
      offer_pending_q <= load_pending_now;
      vec_idx_last_q  <= vec_idx_q;
    end
  end

  // Accept one tracking load at a time, for a vector beyond the next one
  assign load_ahead = offer_q.at - vec_idx_last_q;
  assign load_accept = offer_valid_q && !offer_pending_q && (load_ahead != '0) &&
      !load_ahead[VEC_IDX_W-1];
  assign load_pending_now = load_pending_q || load_accept;
  assign load_now = load_accept ? offer_q : load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      load_q         <= '0;
    end else begin
      load_q         <= load_now;
      if (!active) begin
        load_pending_q <= 1'b0;
      end else if (take_valid && load_hit_q) begin
        load_pending_q <= 1'b0;
      end else begin
        load_pending_q <= load_pending_now;
      end
    end
  end

  // Compare the pending load with the next vector one cycle ahead of its take. The index moves
  // only on a take and takes are three cycles apart, so the flag is current at every take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_hit_q <= 1'b0;
    end else begin
      load_hit_q <= active && load_pending_now && (load_now.at == vec_idx_q) && !take_valid;
    end
  end

  // Sample the configuration at the first vector of a block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q      <= '0;
      dc_enable_q <= 1'b0;
    end else if (take_valid && block_first) begin
      gain_q      <= ctl_ingress_cfg.gain;
      dc_enable_q <= ctl_ingress_cfg.dc_enable;
    end
  end

  // Choose the NCO word of the vector taken
  always_comb begin
    nco_step_load = 1'b1;
    if (load_hit_q) begin
      nco_step = load_q.freq;
    end else if (block_first && !trk_ingress_nco_own) begin
      nco_step = ctl_ingress_cfg.nco_freq;
    end else begin
      nco_step      = nco_freq_q;
      nco_step_load = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_freq_q <= '0;
    end else if (!active) begin
      nco_freq_q <= '0;
    end else if (take_valid && nco_step_load) begin
      nco_freq_q <= nco_step;
    end
  end

  // Advance the NCO by one vector
  assign nco_index = nco_phase_q[PHASE_W-1:PHASE_W-TABLE_INDEX_W] +
      TABLE_INDEX_W'(nco_phase_q[PHASE_W-TABLE_INDEX_W-1]);

  // Add the word in the cycle after the take, so that the port paths of the word choice end at
  // a flop. The phase is next read at the following take, three cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_step_q <= '0;
      nco_add_q  <= 1'b0;
    end else begin
      nco_step_q <= nco_step;
      nco_add_q  <= active && take_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase_q <= '0;
    end else if (!active) begin
      nco_phase_q <= '0;
    end else if (nco_add_q) begin
      nco_phase_q <= nco_phase_q + nco_step_q;
    end
  end

  // Take a vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_v_q <= 1'b0;
    end else if (!active) begin
      take_v_q <= 1'b0;
    end else if (phase_q == PH_GAIN_ROUND) begin
      take_v_q <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      take_vec_q   <= take_vec;
      take_first_q <= block_first;
      take_last_q  <= block_last;
      take_index_q <= nco_index;
    end
  end

  // Update the estimate in the two cycles after a block's last step, one add per cycle. The
  // target is next used at the end of the following block, so the delay changes nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_state_load_q <= 1'b0;
      dc_value_load_q <= 1'b0;
    end else if (!active) begin
      dc_state_load_q <= 1'b0;
      dc_value_load_q <= 1'b0;
    end else begin
      dc_state_load_q <= take_v_q && take_last_q && (phase_q == PH_GAIN_ROUND);
      dc_value_load_q <= dc_state_load_q;
    end
  end

  // Accumulate the block sums
  for (genvar ant = 0; ant < N_ANT; ant++) begin : g_dc
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [SAMPLE_W-1:0] sample;
      logic signed [    DC_W-1:0] sum_scaled;
      logic signed [    DC_W-1:0] state_next;
      logic signed [      DC_W:0] value_wide;

      assign sample = (part == 0) ? take_vec_q[ant].re : take_vec_q[ant].im;
      assign sum_scaled = DC_W'(dc_sum_q[ant][part]) <<< DC_SCALE;
      assign state_next = dc_state_q[ant][part] + DC_W'(dc_step_q[ant][part]);
      assign value_wide = ((DC_W + 1)'(dc_state_q[ant][part]) + (DC_W + 1)'(1 << (DC_FRAC - 1))) >>>
          DC_FRAC;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_sum_q[ant][part] <= '0;
        end else if (!active) begin
          dc_sum_q[ant][part] <= '0;
        end else if (take_v_q && (phase_q == PH_ROT_LOW)) begin
          dc_sum_q[ant][part] <= (take_first_q ? dc_sum_t'(0) : dc_sum_q[ant][part]) + dc_sum_t'(sample);
        end
      end

      // Form the update step from the block sum, the difference and its rounding a cycle apart
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_diff_q[ant][part] <= '0;
          dc_step_q[ant][part] <= '0;
        end else if (!active) begin
          dc_diff_q[ant][part] <= '0;
          dc_step_q[ant][part] <= '0;
        end else begin
          if (take_v_q && (phase_q == PH_GAIN)) begin
            dc_diff_q[ant][part] <= DIFF_W'(sum_scaled) - DIFF_W'(dc_state_q[ant][part]);
          end
          if (take_v_q && (phase_q == PH_GAIN_ROUND)) begin
            dc_step_q[ant][part] <= STEP_W'((dc_diff_q[ant][part] + DIFF_W'(1 << (DC_SHIFT - 1))) >>>
                                            DC_SHIFT);
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_state_q[ant][part] <= '0;
        end else if (!active) begin
          dc_state_q[ant][part] <= '0;
        end else if (dc_state_load_q) begin
          dc_state_q[ant][part] <= state_next;
        end
      end

      // Move the removed value one step towards the previous target at the end of the block, so
      // that it never jumps inside an FFT window, and form the new target two cycles later
      logic signed [SAMPLE_W-1:0] target;
      logic signed [SAMPLE_W-1:0] removed;

      assign target  = (part == 0) ? dc_value_q[ant].re : dc_value_q[ant].im;
      assign removed = (part == 0) ? dc_removed_q[ant].re : dc_removed_q[ant].im;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          if (part == 0) begin
            dc_value_q[ant].re   <= '0;
            dc_removed_q[ant].re <= '0;
          end else begin
            dc_value_q[ant].im   <= '0;
            dc_removed_q[ant].im <= '0;
          end
        end else if (!active) begin
          if (part == 0) begin
            dc_value_q[ant].re   <= '0;
            dc_removed_q[ant].re <= '0;
          end else begin
            dc_value_q[ant].im   <= '0;
            dc_removed_q[ant].im <= '0;
          end
        end else begin
          if (take_v_q && take_last_q && (phase_q == PH_GAIN_ROUND)) begin
            if (part == 0) begin
              dc_removed_q[ant].re <= dc_step_toward(removed, target);
            end else begin
              dc_removed_q[ant].im <= dc_step_toward(removed, target);
            end
          end
          if (dc_value_load_q) begin
            if (part == 0) begin
              dc_value_q[ant].re <= sat_sample((PRODUCT_W + 1)'(value_wide));
            end else begin
              dc_value_q[ant].im <= sat_sample((PRODUCT_W + 1)'(value_wide));
            end
          end
        end
      end
    end
  end

  // Remove the DC offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_q <= 1'b0;
    end else if (!active) begin
      dc_v_q <= 1'b0;
    end else if (phase_q == PH_ROT_LOW) begin
      dc_v_q <= take_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_ROT_LOW) && take_v_q) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        dc_vec_q[ant].re <= sat_sample(
            (PRODUCT_W + 1)'(take_vec_q[ant].re) -
                                       (dc_enable_q ? (PRODUCT_W + 1)'(dc_removed_q[ant].re) : (PRODUCT_W + 1)'(0))
        );
        dc_vec_q[ant].im <= sat_sample(
            (PRODUCT_W + 1)'(take_vec_q[ant].im) -
                                       (dc_enable_q ? (PRODUCT_W + 1)'(dc_removed_q[ant].im) : (PRODUCT_W + 1)'(0))
        );
      end
      quadrant_q <= take_index_q[TABLE_INDEX_W-1:TABLE_ADDR_W];
    end
  end

  // Read the rotation table
  pxo_sincos_rom u_sincos (
      .clk    (clk),
      .rd_en  (phase_q == PH_ROT_LOW),
      .rd_addr(take_index_q[TABLE_ADDR_W-1:0]),
      .rd_cos (table_cos),
      .rd_sin (table_sin)
  );

  // Map the quadrant and keep the factor for the second antenna pair
  always_ff @(posedge clk) begin
    if ((phase_q == PH_GAIN) && dc_v_q) begin
      case (quadrant_q)
        2'd0: rot_first_q <= '{cos_value: table_cos, sin_value: table_sin};
        2'd1: rot_first_q <= '{cos_value: -table_sin, sin_value: table_cos};
        2'd2: rot_first_q <= '{cos_value: -table_cos, sin_value: -table_sin};
        default: rot_first_q <= '{cos_value: table_sin, sin_value: -table_cos};
      endcase
    end
    if ((phase_q == PH_GAIN) && round_v_q) begin
      rot_second_q <= rot_first_q;
    end
  end

  // Pick the antenna pair and factor of the rotation phases
  assign rot_value[0] = (phase_q == PH_ROT_LOW) ? gained_q[0] : gained_q[2];
  assign rot_value[1] = (phase_q == PH_ROT_LOW) ? gained_q[1] : gained_q[3];
  assign rot_factor   = (phase_q == PH_ROT_LOW) ? rot_first_q : rot_second_q;

  // Select multiplier operands by phase
  always_comb begin
    for (int unsigned mul = 0; mul < N_MUL; mul++) begin
      mul_a[mul] = '0;
      mul_b[mul] = '0;
    end
    if (phase_q == PH_GAIN) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        mul_a[2*ant]   = OPERAND_W'(dc_vec_q[ant].re);
        mul_a[2*ant+1] = OPERAND_W'(dc_vec_q[ant].im);
        mul_b[2*ant]   = $signed({1'b0, gain_q});
        mul_b[2*ant+1] = $signed({1'b0, gain_q});
      end
    end else begin
      for (int unsigned pair = 0; pair < 2; pair++) begin
        mul_a[4*pair]   = OPERAND_W'(rot_value[pair].re);
        mul_b[4*pair]   = OPERAND_W'(rot_factor.cos_value);
        mul_a[4*pair+1] = OPERAND_W'(rot_value[pair].im);
        mul_b[4*pair+1] = OPERAND_W'(rot_factor.sin_value);
        mul_a[4*pair+2] = OPERAND_W'(rot_value[pair].im);
        mul_b[4*pair+2] = OPERAND_W'(rot_factor.cos_value);
        mul_a[4*pair+3] = OPERAND_W'(rot_value[pair].re);
        mul_b[4*pair+3] = OPERAND_W'(rot_factor.sin_value);
      end
    end
  end

  // Take the vector of each phase into the multipliers
  assign mul_enable = ((phase_q == PH_GAIN) && dc_v_q) || ((phase_q == PH_GAIN_ROUND) && low_v_q) ||
      ((phase_q == PH_ROT_LOW) && round_v_q);

  // Multiply
  always_ff @(posedge clk) begin
    if (mul_enable) begin
      for (int unsigned mul = 0; mul < N_MUL; mul++) begin
        product_q[mul] <= mul_a[mul] * mul_b[mul];
      end
    end
  end

  // Track the vector through gain and rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_v_q  <= 1'b0;
      round_v_q <= 1'b0;
      low_v_q   <= 1'b0;
    end else if (!active) begin
      gain_v_q  <= 1'b0;
      round_v_q <= 1'b0;
      low_v_q   <= 1'b0;
    end else begin
      if (phase_q == PH_GAIN) begin
        gain_v_q <= dc_v_q;
        low_v_q  <= round_v_q;
      end
      if (phase_q == PH_GAIN_ROUND) begin
        round_v_q <= gain_v_q;
      end
    end
  end

  // Round the gain products
  always_ff @(posedge clk) begin
    if ((phase_q == PH_GAIN_ROUND) && gain_v_q) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        gained_q[ant].re <= rnd_sat((PRODUCT_W + 1)'(product_q[2*ant]), GAIN_FRAC);
        gained_q[ant].im <= rnd_sat((PRODUCT_W + 1)'(product_q[2*ant+1]), GAIN_FRAC);
      end
    end
  end

  // Sum the rotation products of antennas 0 and 1
  always_ff @(posedge clk) begin
    if ((phase_q == PH_GAIN) && round_v_q) begin
      for (int unsigned pair = 0; pair < 2; pair++) begin
        low_q[pair].re <= rnd_sat(
            (PRODUCT_W + 1)'(product_q[4*pair]) + (PRODUCT_W + 1)'(product_q[4*pair+1]), ROT_FRAC
        );
        low_q[pair].im <= rnd_sat(
            (PRODUCT_W + 1)'(product_q[4*pair+2]) - (PRODUCT_W + 1)'(product_q[4*pair+3]), ROT_FRAC
        );
      end
    end
  end

  // Sum antennas 2 and 3 and emit the vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= active && dp_active && low_v_q && (phase_q == PH_ROT_LOW);
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_ROT_LOW) && low_v_q) begin
      out_vec_q[0] <= low_q[0];
      out_vec_q[1] <= low_q[1];
      for (int unsigned pair = 0; pair < 2; pair++) begin
        out_vec_q[pair+2].re <= rnd_sat(
            (PRODUCT_W + 1)'(product_q[4*pair]) + (PRODUCT_W + 1)'(product_q[4*pair+1]), ROT_FRAC
        );
        out_vec_q[pair+2].im <= rnd_sat(
            (PRODUCT_W + 1)'(product_q[4*pair+2]) - (PRODUCT_W + 1)'(product_q[4*pair+3]), ROT_FRAC
        );
      end
    end
  end

  assign ingress_fram_valid = out_valid_q;
  assign ingress_fram_vec   = out_vec_q;

endmodule
