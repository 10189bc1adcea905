// Tracking: acquisition loads, frequency and timing loops

module pxo_trk
  import pxo_pkg::*;
  import pxo_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            ctl_dp_enable,
    input logic            ctl_dp_clear,
    input carrier_cfg_t    ctl_carrier_cfg,
    input ingress_cfg_t    ctl_ingress_cfg,
    input fram_cfg_t       ctl_fram_cfg,
    input inflight_table_t ctl_be_table,
    input win_req_t        ctl_win_req,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic            fram_trk_sym_valid,
    input fram_sym_start_t fram_trk_sym,
    input logic            fram_ctl_slip_done,

    input logic srch_pss_run,
    input logic srch_trk_hold,

    input logic        srch_trk_acq_valid,
    input srch_acq_t   srch_trk_acq,
    input logic        srch_trk_regrid_valid,
    input grid_load_t  srch_trk_regrid,
    input logic        srch_trk_align_valid,
    input srch_align_t srch_trk_align,
    input logic        srch_trk_unshift,

    input logic        chest_trk_meas_valid,
    input chest_meas_t chest_trk_meas,

    output win_rsp_t          win_ctl_rsp,
    output logic              trk_ingress_nco_valid,
    output nco_load_t         trk_ingress_nco,
    output logic              trk_ingress_nco_own,
    output logic              trk_fram_grid_valid,
    output grid_load_t        trk_fram_grid,
    output logic              trk_fram_slip_advance,
    output logic              trk_fram_slip_retard,
    output trk_stats_t        trk_ctl_stats,
    output logic       [15:0] trk_ctl_drift,
    output logic              trk_ctl_fll_on,
    output logic              trk_ctl_dll_on,
    output logic              trk_srch_load_open,
    output logic              trk_srch_unshift_valid,
    output vec_idx_t          trk_srch_unshift_at
);

  localparam vec_idx_t START_LEAD = 32;
  localparam int unsigned LOAD_AHEAD = 539;
  localparam logic [15:0] DIV20 = 16'd52429;
  localparam logic [29:0] HZ_TO_NCO = 30'd586406201;

  logic clear;

  assign clear = !ctl_dp_enable || ctl_dp_clear;

  // Count the vectors since enable, as pxo_pss does
  vec_idx_t vec_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_count_q <= '0;
    end else if (clear) begin
      vec_count_q <= '0;
    end else if (ingress_fram_valid) begin
      vec_count_q <= vec_count_q + 1'b1;
    end
  end

  // Registers
  trk_cfg_t   cfg;
  trk_state_t state;
  logic       fll_restart;
  logic       dll_restart;

  pxo_trk_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_win_req     (ctl_win_req),
      .win_ctl_rsp     (win_ctl_rsp),
      .regs_state      (state),
      .regs_cfg        (cfg),
      .regs_fll_restart(fll_restart),
      .regs_dll_restart(dll_restart)
  );

  // Carrier figures, taken a cycle late because the carrier registers are locked while enabled
  logic [ 3:0] fft_log2_q;
  logic [31:0] half_step_q;
  logic [ 3:0] cfg_fft_log2;

  assign cfg_fft_log2 = 4'd9 + 4'(ctl_carrier_cfg.fft_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_log2_q  <= 4'd9;
      half_step_q <= '0;
    end else begin
      fft_log2_q  <= cfg_fft_log2;
      half_step_q <= ctl_carrier_cfg.ssb_half ? trk_hyp_step(3'sd1, cfg_fft_log2) : '0;
    end
  end

  // Vector counts of the carrier
  logic     [3:0] fft_log2;
  logic     [4:0] decim_log2;
  vec_idx_t       fft_len;
  vec_idx_t       start_vec;
  vec_idx_t       acq_at;
  logic           run_q;
  logic           run_rise;

  assign fft_log2 = fft_log2_q;
  assign fft_len = vec_idx_t'(1) << fft_log2;
  assign decim_log2 = 5'(fft_log2) - 5'd7;
  assign start_vec = ((vec_count_q + START_LEAD + fft_len - 1'b1) >> fft_log2) << fft_log2;
  assign acq_at = srch_trk_acq.pss_at + (vec_idx_t'(LOAD_AHEAD) << decim_log2);
  assign run_rise = srch_pss_run && !run_q;

  // Span reports: the last two, with the downlink mask of each
  typedef struct packed {
    logic             valid;
    vec_idx_t         start;
    logic [SYM_W-1:0] sym;
    logic             advance;
    logic             retard;
    logic             search;
    logic             downlink;
  } span_info_t;

  span_info_t span_cur_q;
  span_info_t span_prev_q;
  logic [ABS_SLOT_W-5:0] slot_div_q;
  logic [ABS_SLOT_W-1:0] slot_num_q;
  logic [4:0] slot_mod20;
  logic mask_stage_q;
  logic mask_done_q;
  logic downlink;

  logic [ABS_SLOT_W+15:0] slot_div;

  // Slot number mod 20, with floor(k / 20) = floor(k x 52,429 / 2^20) for every slot number
  assign slot_div = (ABS_SLOT_W + 16)'(slot_num_q) * (ABS_SLOT_W + 16)'(DIV20);
  assign slot_mod20 = 5'(slot_num_q - ABS_SLOT_W'(slot_div_q * 5'd20));
  assign downlink = cfg.dl_slots[slot_mod20] ||
      (cfg.dl_special[slot_mod20] && cfg.dl_syms[span_cur_q.sym]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_cur_q   <= '0;
      span_prev_q  <= '0;
      slot_div_q   <= '0;
      slot_num_q   <= '0;
      mask_stage_q <= 1'b0;
      mask_done_q  <= 1'b0;
    end else if (clear) begin
      span_cur_q   <= '0;
      span_prev_q  <= '0;
      mask_stage_q <= 1'b0;
      mask_done_q  <= 1'b0;
    end else begin
      mask_stage_q <= fram_trk_sym_valid;
      mask_done_q  <= mask_stage_q;
      if (fram_trk_sym_valid) begin
        span_prev_q <= span_cur_q;
        span_cur_q <= '{
            valid: 1'b1,
            start: fram_trk_sym.start,
            sym: fram_trk_sym.sym,
            advance: fram_trk_sym.slip_advance,
            retard: fram_trk_sym.slip_retard,
            search: srch_trk_hold,
            downlink: 1'b0
        };
        slot_num_q <= fram_trk_sym.abs_slot;
      end
      if (mask_stage_q) begin
        slot_div_q <= slot_div[ABS_SLOT_W+15:20];
      end
      if (mask_done_q) begin
        span_cur_q.downlink <= downlink;
      end
    end
  end

  // CP correlation
  logic                          cp_valid;
  vec_idx_t                      cp_start;
  logic signed [   CP_SUM_W-1:0] cp_re;
  logic signed [   CP_SUM_W-1:0] cp_im;
  logic        [CP_ENERGY_W-1:0] cp_energy;

  pxo_trk_cp u_cp (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .fft_size      (ctl_carrier_cfg.fft_size),
      .vec_valid     (ingress_fram_valid),
      .vec           (ingress_fram_vec),
      .vec_idx       (vec_count_q),
      .span_valid    (fram_trk_sym_valid),
      .span          (fram_trk_sym),
      .cp_meas_valid (cp_valid),
      .cp_meas_start (cp_start),
      .cp_meas_re    (cp_re),
      .cp_meas_im    (cp_im),
      .cp_meas_energy(cp_energy)
  );

  // The measured span and whether its successor has been reported
  logic meas_cur;
  logic meas_use;
  logic meas_use_q;
  logic meas_next_q;

  assign meas_cur = (span_cur_q.start == cp_start);
  assign meas_use = meas_cur ? (span_cur_q.valid && !span_cur_q.search && span_cur_q.downlink) :
      (span_prev_q.valid && !span_prev_q.search && span_prev_q.downlink);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_use_q  <= 1'b0;
      meas_next_q <= 1'b0;
    end else if (clear) begin
      meas_use_q  <= 1'b0;
      meas_next_q <= 1'b0;
    end else if (cp_valid) begin
      meas_use_q  <= meas_use;
      meas_next_q <= !meas_cur;
    end else if (fram_trk_sym_valid) begin
      meas_next_q <= 1'b1;
    end
  end

  // Normalize, compare and take the angle
  logic                      norm_valid;
  logic signed [ NORM_W-1:0] norm_re;
  logic signed [ NORM_W-1:0] norm_im;
  logic                      norm_pass;
  logic                      cp_use;
  logic                      cp_angle_busy;
  logic                      cp_angle_done;
  logic signed [ANGLE_W-1:0] cp_angle;

  pxo_trk_norm u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (cp_valid),
      .in_re    (cp_re),
      .in_im    (cp_im),
      .in_energy(cp_energy),
      .thr      (cfg.cp_thr),
      .out_valid(norm_valid),
      .out_re   (norm_re),
      .out_im   (norm_im),
      .out_pass (norm_pass)
  );

  assign cp_use = norm_valid && norm_pass && ((norm_re != '0) || (norm_im != '0)) && cfg.fll_en &&
      !srch_trk_hold && meas_use_q;

  pxo_trk_angle u_cp_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(cp_use),
      .in_re(norm_re),
      .in_im(norm_im),
      .busy (cp_angle_busy),
      .done (cp_angle_done),
      .angle(cp_angle)
  );

  // Frequency loop, which starts from NCO_FREQ while the word is not owned
  logic fll_valid;
  logic fll_busy;
  logic load_wait_q;
  logic fll_follow;

  assign fll_follow = !trk_ingress_nco_own && !cp_use && !cp_angle_busy && !cp_angle_done &&
      !fll_busy && !fll_valid && !load_wait_q;

  logic [          31:0] fll_word;
  logic                  loader_load;
  logic [FLL_WORD_W-1:0] loader_word;
  logic                  pend_q;
  logic                  align_load_q;

  pxo_trk_fll u_fll (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .fft_size   (ctl_carrier_cfg.fft_size),
      .kp         (cfg.fll_kp),
      .ki         (cfg.fll_ki),
      .follow     (fll_follow),
      .follow_word(ctl_ingress_cfg.nco_freq),
      .load_valid (loader_load),
      .load_word  (loader_word),
      .restart    (fll_restart),
      .upd_valid  (cp_angle_done),
      .upd_angle  (cp_angle),
      .busy       (fll_busy),
      .out_valid  (fll_valid),
      .out_word   (fll_word)
  );

  // Name the first vector of the span after the next, one cycle after its report
  logic     fll_issue;
  vec_idx_t next_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_at_q <= '0;
    end else if (mask_stage_q) begin
      next_at_q <= span_cur_q.start + fft_len + (((span_cur_q.sym == '0) ? vec_idx_t'(11) :
          vec_idx_t'(9)) << (fft_log2 - 4'd7)) + vec_idx_t'(span_cur_q.retard) -
          vec_idx_t'(span_cur_q.advance);
    end
  end

  assign fll_issue = (fll_valid || load_wait_q) && meas_next_q && !mask_stage_q && !srch_trk_hold &&
      !srch_pss_run && !run_rise && !srch_trk_acq_valid && !pend_q && !align_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_wait_q <= 1'b0;
    end else if (clear || srch_trk_hold) begin
      load_wait_q <= 1'b0;
    end else if (fll_issue) begin
      load_wait_q <= 1'b0;
    end else if (fll_valid) begin
      load_wait_q <= 1'b1;
    end
  end

  // Follow the last load until its vector has left the ingress
  logic     load_open_q;
  vec_idx_t load_open_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q    <= 1'b0;
      load_open_at_q <= '0;
    end else if (clear) begin
      load_open_q <= 1'b0;
    end else if (trk_ingress_nco_valid) begin
      load_open_q    <= 1'b1;
      load_open_at_q <= trk_ingress_nco.at;
    end else if (ingress_fram_valid && (vec_count_q == load_open_at_q)) begin
      load_open_q <= 1'b0;
    end
  end

  // Whole CFO estimate at the slot alignment: inputs, then product and base, then the word
  logic                         align_in_valid_q;
  logic        [          31:0] align_nco_q;
  logic signed [           2:0] align_hyp_q;
  logic signed [          15:0] align_frac_in_q;
  vec_idx_t                     align_at_q;
  logic signed [          45:0] align_prod_q;
  logic        [          31:0] align_base_q;
  logic signed [          45:0] align_frac;
  logic                         align_round;
  logic        [FLL_WORD_W-1:0] align_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_in_valid_q <= 1'b0;
      align_nco_q      <= '0;
      align_hyp_q      <= '0;
      align_frac_in_q  <= '0;
      align_at_q       <= '0;
      align_load_q     <= 1'b0;
      align_prod_q     <= '0;
      align_base_q     <= '0;
    end else if (clear) begin
      align_in_valid_q <= 1'b0;
      align_load_q     <= 1'b0;
    end else begin
      align_in_valid_q <= srch_trk_align_valid;
      align_load_q     <= align_in_valid_q;
      if (srch_trk_align_valid) begin
        align_nco_q     <= ctl_ingress_cfg.nco_freq;
        align_hyp_q     <= srch_trk_align.cfo_hyp;
        align_frac_in_q <= srch_trk_align.cfo_frac;
        align_at_q      <= srch_trk_align.at;
      end
      if (align_in_valid_q) begin
        align_prod_q <= 46'(align_frac_in_q) * $signed({16'd0, HZ_TO_NCO});
        align_base_q <= align_nco_q + trk_hyp_step(align_hyp_q, fft_log2);
      end
    end
  end

  // rnd(x, n) is floor(x / 2^n) plus bit n - 1 of x, so the rounding rides on the word's add
  assign align_frac = align_prod_q >>> fft_log2;
  assign align_round = align_prod_q[6'(fft_log2)-6'd1];
  assign align_word = {align_base_q, FLL_FRAC_W'(0)} + $unsigned(
      FLL_WORD_W'(align_frac)
  ) + FLL_WORD_W'(align_round);

  // Take the half-subcarrier shift out once no load is open or on its way
  logic unshift_wait_q;
  logic unshift_issue;

  assign unshift_issue = unshift_wait_q && !load_open_q && !trk_ingress_nco_valid && !pend_q &&
      !align_load_q && !align_in_valid_q && !run_rise && !srch_trk_acq_valid &&
      !srch_trk_align_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unshift_wait_q <= 1'b0;
    end else if (clear) begin
      unshift_wait_q <= 1'b0;
    end else if (srch_trk_unshift) begin
      unshift_wait_q <= 1'b1;
    end else if (unshift_issue) begin
      unshift_wait_q <= 1'b0;
    end
  end

  // Stage the search-start, acquisition and unshift loads a cycle ahead of their issue
  logic            pend_own_q;
  logic            pend_unshift_q;
  vec_idx_t        pend_at_q;
  logic     [31:0] pend_base_q;
  logic     [31:0] pend_step_q;
  logic            acq_q;
  vec_idx_t        acq_at_q;
  logic     [31:0] search_base;

  assign search_base = ctl_ingress_cfg.nco_freq + half_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q         <= 1'b0;
      pend_own_q     <= 1'b0;
      pend_unshift_q <= 1'b0;
      pend_at_q      <= '0;
      pend_base_q    <= '0;
      pend_step_q    <= '0;
      acq_q          <= 1'b0;
      acq_at_q       <= '0;
    end else if (clear) begin
      pend_q         <= 1'b0;
      pend_own_q     <= 1'b0;
      pend_unshift_q <= 1'b0;
      acq_q          <= 1'b0;
    end else begin
      pend_q         <= run_rise || srch_trk_acq_valid || unshift_issue;
      pend_own_q     <= run_rise;
      pend_unshift_q <= unshift_issue;
      acq_q          <= srch_trk_acq_valid;
      if (run_rise) begin
        pend_at_q   <= start_vec;
        pend_base_q <= search_base;
        pend_step_q <= '0;
      end else if (srch_trk_acq_valid) begin
        pend_at_q   <= acq_at;
        pend_base_q <= search_base;
        pend_step_q <= trk_hyp_step(srch_trk_acq.cfo_hyp, fft_log2);
      end else if (unshift_issue) begin
        pend_at_q   <= start_vec;
        pend_base_q <= state.nco;
        pend_step_q <= trk_hyp_step(-3'sd1, fft_log2);
      end
      if (srch_trk_acq_valid) begin
        acq_at_q <= acq_at;
      end
    end
  end

  // Issue the loads
  vec_idx_t loader_at;

  assign loader_load = pend_q || align_load_q;
  assign loader_at   = pend_q ? pend_at_q : align_at_q;
  assign loader_word = pend_q ? {pend_base_q + pend_step_q, FLL_FRAC_W'(0)} : align_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q                 <= 1'b0;
      trk_ingress_nco_valid <= 1'b0;
      trk_ingress_nco       <= '0;
      trk_ingress_nco_own   <= 1'b0;
      trk_fram_grid_valid   <= 1'b0;
      trk_fram_grid         <= '0;
    end else if (clear) begin
      run_q                 <= 1'b0;
      trk_ingress_nco_valid <= 1'b0;
      trk_ingress_nco       <= '0;
      trk_ingress_nco_own   <= 1'b0;
      trk_fram_grid_valid   <= 1'b0;
    end else begin
      run_q                 <= srch_pss_run;
      trk_ingress_nco_valid <= 1'b0;
      trk_fram_grid_valid   <= 1'b0;
      if (loader_load) begin
        trk_ingress_nco_valid <= 1'b1;
        trk_ingress_nco       <= '{at: loader_at, freq: loader_word[FLL_WORD_W-1:FLL_FRAC_W]};
        if (pend_own_q) begin
          trk_ingress_nco_own <= 1'b1;
        end
      end else if (fll_issue) begin
        trk_ingress_nco_valid <= 1'b1;
        trk_ingress_nco       <= '{at: next_at_q, freq: fll_word};
        trk_ingress_nco_own   <= 1'b1;
      end

      if (acq_q) begin
        trk_fram_grid_valid <= 1'b1;
        trk_fram_grid       <= '{at: acq_at_q, sym: SYM_W'(6)};
      end else if (srch_trk_regrid_valid) begin
        trk_fram_grid_valid <= 1'b1;
        trk_fram_grid       <= srch_trk_regrid;
      end
    end
  end

  // DMRS estimates
  logic                        apply_valid;
  logic                        apply_timing_valid;
  logic signed [DLL_ERR_W-1:0] apply_timing;
  logic                        apply_cfo_valid;
  logic signed [         15:0] apply_cfo;
  logic                        dmrs_late;

  pxo_trk_dmrs u_dmrs (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .fft_size          (ctl_carrier_cfg.fft_size),
      .backoff           (ctl_fram_cfg.backoff),
      .ctl_be_table      (ctl_be_table),
      .dll_target        (cfg.dll_target),
      .meas_valid        (chest_trk_meas_valid),
      .meas              (chest_trk_meas),
      .span_valid        (fram_trk_sym_valid),
      .span              (fram_trk_sym),
      .apply_valid       (apply_valid),
      .apply_timing_valid(apply_timing_valid),
      .apply_timing      (apply_timing),
      .apply_cfo_valid   (apply_cfo_valid),
      .apply_cfo         (apply_cfo),
      .late              (dmrs_late)
  );

  // Timing loop
  logic signed [DLL_W-1:0] dll_tau;
  logic signed [DLL_W-1:0] dll_rate;
  logic signed [     15:0] dll_drift;

  pxo_trk_dll u_dll (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .enable            (cfg.dll_en),
      .restart           (dll_restart),
      .kp                (cfg.dll_kp),
      .ki                (cfg.dll_ki),
      .span_valid        (fram_trk_sym_valid && !srch_trk_hold),
      .apply_valid       (apply_valid),
      .apply_timing_valid(apply_timing_valid),
      .apply_timing      (apply_timing),
      .fram_ctl_slip_done(fram_ctl_slip_done),
      .slip_advance      (trk_fram_slip_advance),
      .slip_retard       (trk_fram_slip_retard),
      .tau               (dll_tau),
      .rate              (dll_rate),
      .drift             (dll_drift)
  );

  // Slot figures
  trk_stats_t stats_q;
  logic signed [DLL_ERR_W-8:0] timing_round;

  assign timing_round = (DLL_ERR_W - 7)'((apply_timing + DLL_ERR_W'(128)) >>> 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_q <= '0;
    end else if (clear) begin
      stats_q <= '0;
    end else if (apply_valid) begin
      if (apply_timing_valid) begin
        stats_q.timing_error <= trk_sat16(48'(timing_round));
      end
      if (apply_cfo_valid) begin
        stats_q.residual_cfo <= apply_cfo;
      end
    end
  end

  // Count late DMRS estimates
  pxo_sat_count #(
      .WIDTH($bits(state.late))
  ) u_late_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(dmrs_late),
      .count    (state.late)
  );

  // Updates and the word in force
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state.fll_updates <= '0;
      state.nco         <= '0;
    end else if (clear) begin
      state.fll_updates <= '0;
      state.nco         <= '0;
    end else begin
      if (cp_angle_done) begin
        state.fll_updates <= state.fll_updates + 1'b1;
      end
      if (trk_ingress_nco_valid) begin
        state.nco <= trk_ingress_nco.freq;
      end
    end
  end

  assign state.tau = dll_tau;
  assign state.rate = dll_rate;

  assign trk_ctl_stats = (cfg.fll_en || cfg.dll_en) ? stats_q : '0;
  assign trk_ctl_drift = $unsigned(dll_drift);
  assign trk_ctl_fll_on = cfg.fll_en;
  assign trk_ctl_dll_on = cfg.dll_en || trk_fram_slip_advance || trk_fram_slip_retard;

  // Open loads and the unshift report for the search sequencer
  assign trk_srch_load_open = load_open_q || trk_ingress_nco_valid || fll_issue || unshift_wait_q ||
      pend_q || align_in_valid_q || align_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_srch_unshift_valid <= 1'b0;
      trk_srch_unshift_at    <= '0;
    end else if (clear) begin
      trk_srch_unshift_valid <= 1'b0;
    end else begin
      trk_srch_unshift_valid <= pend_unshift_q;
      if (pend_unshift_q) begin
        trk_srch_unshift_at <= pend_at_q;
      end
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{
    ctl_carrier_cfg.n_rb,
    ctl_carrier_cfg.f0_phase,
    ctl_carrier_cfg.ssb_center,
    ctl_ingress_cfg.dc_enable,
    ctl_ingress_cfg.gain,
    ctl_fram_cfg.grid_offset,
    srch_trk_acq.n_id2,
    span_prev_q.sym,
    span_prev_q.start,
    slot_div[19:0],
    span_prev_q.advance,
    span_prev_q.retard,
    align_frac[45:44]
  };

endmodule
