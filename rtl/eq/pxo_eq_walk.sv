// Equalizer slot and resource-block walk

module pxo_eq_walk
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input logic                   ctl_dp_clear,
    input logic                   eq_abort,
    input fft_size_e              ctl_fft_size,
    input logic            [15:0] ctl_llr_scale,
    input inflight_table_t        ctl_be_table,
    input reb_sym_table_t         reb_sym_table,

    // Statistics accepted by the control unit
    input logic stats_walk_accept,

    // Entries to the issue stage
    output logic    walk_issue_ent_valid,
    input  logic    walk_issue_ent_ready,
    output eq_ent_t walk_issue_ent,

    // Slot values held from setup until the slot is done
    output eq_ctx_t            walk_issue_ctx,
    output logic    [RB_W-1:0] walk_issue_rb_start,
    output logic    [  SC_W:0] walk_issue_n_sc,
    output logic    [ OCC_W:0] walk_issue_n_groups,
    input  logic               issue_walk_slot_done
);

  typedef enum logic [3:0] {
    W_IDLE  = 4'd0,
    W_SETUP = 4'd1,
    W_SYM   = 4'd2,
    W_PREP  = 4'd3,
    W_RB    = 4'd4,
    W_EOS   = 4'd5,
    W_END   = 4'd6,
    W_WAIT  = 4'd7,
    W_HALT  = 4'd8
  } walk_state_e;

  localparam int unsigned SETUP_STEPS = RB_W + 2;
  localparam int unsigned SETUP_CNT_W = 4;
  localparam int unsigned PERIOD_W = 4;
  localparam int unsigned DH_W = 6;
  localparam logic [SC_PER_RB-1:0] DMRS_T1_G0 = 12'h555;
  localparam logic [SC_PER_RB-1:0] DMRS_T1_G1 = 12'hAAA;
  localparam logic [SC_PER_RB-1:0] DMRS_T2_G0 = 12'h0C3;
  localparam logic [SC_PER_RB-1:0] DMRS_T2_G1 = 12'h30C;
  localparam logic [SC_PER_RB-1:0] DMRS_T2_G2 = 12'hC30;

  walk_state_e state_q;
  inflight_idx_t ptr_q;
  logic [INFLIGHT_W:0] open_q;
  logic [SETUP_CNT_W-1:0] setup_cnt_q;

  // Slot registers
  slot_desc_t desc_q;
  logic signed [15:0] drift_q;
  logic [15:0] llr_scale_q;
  logic [39:0] scale_prod_q;
  logic [SCALE_W-1:0] llr_mult_q;
  logic [SC_PER_RB-1:0] dmrs_mask_q;
  logic [N_SYM-1:0][OCC_W-1:0] sym_group_q;
  logic [N_OCC_MAX-1:0][SYM_W-1:0] occ_first_q;
  logic [N_OCC_MAX-1:0][SYM_W-1:0] occ_last_q;
  logic [OCC_W:0] n_groups_q;
  logic [SYM_W-1:0] sym_last_q;
  logic [RB_W:0] alloc_end_q;
  logic [RB_W:0] ssb_end_q;
  logic [N_RM_PATTERN-1:0][RB_W:0] rm_end_q;
  logic [N_RM_PATTERN-1:0][PERIOD_W-1:0] rm_period_q;
  logic [N_RM_PATTERN-1:0][RB_W-1:0] rm_div_q;
  logic [N_RM_PATTERN-1:0][PERIOD_W:0] rm_rem_q;
  logic [N_RM_PATTERN-1:0][RB_W-1:0] rm_cnt_init_q;

  // Symbol registers
  logic [SYM_W-1:0] sym_q;
  exp_t sym_exp_q;
  logic [SAT_W-1:0] fft_sat_q;
  logic sym_group_last_q;
  logic [PHASE_W-1:0] step_q;
  logic sym_dmrs_q;
  logic sym_ssb_q;
  logic [N_RM_PATTERN-1:0] sym_rm_q;
  logic [RB_W-1:0] rb_q;
  logic [N_RM_PATTERN-1:0][RB_W-1:0] rm_cnt_q;

  slot_desc_t table_desc;
  reb_pos_t sym_pos;
  reb_sym_info_t sym_info;
  logic sym_ready;
  logic slot_start;
  logic [SC_PER_RB-1:0] rb_excl;
  logic [SC_PER_RB-1:0] rb_mask;
  logic rb_last;
  logic rb_advance;
  logic ent_push;
  logic [N_SYM-1:0] occ_starts;
  logic [N_SYM-1:0][OCC_W-1:0] sym_group_d;
  logic [N_OCC_MAX-1:0][SYM_W-1:0] occ_first_d;
  logic [OCC_W:0] occ_seen;
  logic signed [DH_W-1:0] dist_half_neg;
  logic signed [DH_W-1:0] dist_half_neg_q;
  logic signed [DH_W+15:0] drift_prod;
  logic [PHASE_W-1:0] step_wide;
  logic group_last_d;
  logic [OCC_W-1:0] next_group;
  logic [SAT_W:0] fft_sat_sum;
  logic [SC_PER_RB-1:0] dmrs_mask_d;

  assign table_desc = ctl_be_table[ptr_q].desc;
  assign sym_pos = pxo_reb_pos(desc_q.slot.abs_slot, sym_q);
  assign sym_info = reb_sym_table[sym_pos];
  // Start a slot while the walk has not opened every entry of the table. The statistics of
  // each opened slot wait in the statistics FIFO, so a held sink keeps no later slot of the table
  // from reading.
  assign slot_start = (state_q == W_IDLE) && !eq_abort && ctl_be_table[ptr_q].valid &&
      (open_q < (INFLIGHT_W + 1)'(INFLIGHT_DEPTH));

  // Accept a symbol of this slot, or one already overwritten by a later slot
  // An entry that was never written carries slot 0 after reset, which counts as later than
  // slots 10,241 to 20,479, so a symbol is accepted only once written.
  assign sym_ready = sym_info.written &&
                     ((sym_info.abs_slot == desc_q.slot.abs_slot) ||
                      pxo_slot_after(
      sym_info.abs_slot, desc_q.slot.abs_slot
  ));

  // Occasion tables of the slot
  always_comb begin
    occ_starts = pxo_occ_starts(desc_q);
    occ_first_d = '0;
    occ_seen = '0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      if (occ_starts[sym] && (occ_seen < (OCC_W + 1)'(N_OCC_MAX))) begin
        occ_first_d[occ_seen[OCC_W-1:0]] = SYM_W'(sym);
        occ_seen = occ_seen + 1'b1;
      end
    end
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      sym_group_d[sym] = pxo_hold_group(desc_q, SYM_W'(sym));
    end
  end

  // DMRS subcarriers of the CDM groups without data
  always_comb begin
    dmrs_mask_d = '0;
    if (desc_q.mode.dmrs_type == DMRS_TYPE1) begin
      if (desc_q.mode.cdm_no_data >= 2'd1) dmrs_mask_d = dmrs_mask_d | DMRS_T1_G0;
      if (desc_q.mode.cdm_no_data >= 2'd2) dmrs_mask_d = dmrs_mask_d | DMRS_T1_G1;
    end else begin
      if (desc_q.mode.cdm_no_data >= 2'd1) dmrs_mask_d = dmrs_mask_d | DMRS_T2_G0;
      if (desc_q.mode.cdm_no_data >= 2'd2) dmrs_mask_d = dmrs_mask_d | DMRS_T2_G1;
      if (desc_q.mode.cdm_no_data >= 2'd3) dmrs_mask_d = dmrs_mask_d | DMRS_T2_G2;
    end
  end

  // Drift step of the symbol
  // The distance is negated before it is registered, so the multiply of the next stage needs
  // no negate after it. Both are exact modulo the phase width.
  always_comb begin
    dist_half_neg = $signed({2'b00, occ_first_q[sym_group_q[sym_q]]}) +
        $signed({2'b00, occ_last_q[sym_group_q[sym_q]]}) - $signed({1'b0, sym_q, 1'b0});
    drift_prod = (DH_W + 16)'(dist_half_neg_q) * (DH_W + 16)'(drift_q);
    step_wide = $unsigned(PHASE_W'(drift_prod)) << (3'd6 - 3'(ctl_fft_size));
    next_group = (sym_q == SYM_W'(N_SYM - 1)) ? sym_group_q[sym_q] : sym_group_q[sym_q+1'b1];
    group_last_d = (sym_q == sym_last_q) || (next_group != sym_group_q[sym_q]);
  end

  // Excluded subcarriers of the current RB
  always_comb begin
    rb_excl = '0;
    if (sym_dmrs_q) begin
      rb_excl = dmrs_mask_q;
    end
    if (sym_ssb_q && ({1'b0, rb_q} >= {1'b0, desc_q.ssb.rb_start}) && ({1'b0, rb_q} < ssb_end_q)) begin
      rb_excl = '1;
    end
    for (int unsigned p = 0; p < N_RM_PATTERN; p++) begin
      if (sym_rm_q[p] && (rb_q >= desc_q.rm[p].lo.rb_start) && ({1'b0, rb_q} < rm_end_q[p]) &&
          (rm_cnt_q[p] == '0)) begin
        rb_excl = rb_excl | desc_q.rm[p].hi.sc_mask;
      end
    end
    rb_mask = ~rb_excl;
    rb_last = ({1'b0, rb_q} + 1'b1) == alloc_end_q;
  end

  // Push entries that carry data, and every marker
  always_comb begin
    rb_advance = 1'b0;
    ent_push = 1'b0;
    walk_issue_ent = '0;
    walk_issue_ent.pos = sym_pos;
    walk_issue_ent.group_last = sym_group_last_q;
    walk_issue_ent.rb = rb_q;
    walk_issue_ent.mask = rb_mask;
    walk_issue_ent.sym_exp = sym_exp_q;
    walk_issue_ent.step = step_q;
    walk_issue_ent.fft_sat = fft_sat_q;
    walk_issue_ent.kind = ENT_RB;
    if (state_q == W_RB) begin
      if (rb_mask == '0) begin
        rb_advance = 1'b1;
      end else begin
        ent_push   = 1'b1;
        rb_advance = walk_issue_ent_ready;
      end
    end else if (state_q == W_EOS) begin
      walk_issue_ent.kind = ENT_EOS;
      ent_push = 1'b1;
    end else if (state_q == W_END) begin
      walk_issue_ent.kind = ENT_END;
      ent_push = 1'b1;
    end
  end

  assign walk_issue_ent_valid = ent_push && !eq_abort;
  assign fft_sat_sum = {1'b0, fft_sat_q} + {1'b0, sym_info.sat_count};

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      ptr_q <= '0;
      setup_cnt_q <= '0;
      sym_q <= '0;
      rb_q <= '0;
    end else if (ctl_dp_clear) begin
      state_q <= W_IDLE;
      ptr_q <= '0;
      setup_cnt_q <= '0;
      sym_q <= '0;
      rb_q <= '0;
    end else if (eq_abort) begin
      state_q <= W_HALT;
    end else begin
      case (state_q)
        W_IDLE: begin
          if (slot_start) begin
            state_q <= W_SETUP;
            setup_cnt_q <= '0;
          end
        end
        W_SETUP: begin
          setup_cnt_q <= setup_cnt_q + 1'b1;
          if (setup_cnt_q == SETUP_CNT_W'(SETUP_STEPS)) begin
            state_q <= W_SYM;
            sym_q   <= desc_q.mode.sym_start;
          end
        end
        W_SYM: begin
          if (sym_ready) begin
            state_q <= W_PREP;
          end
        end
        W_PREP: begin
          state_q <= W_RB;
          rb_q <= desc_q.alloc.rb_start;
        end
        W_RB: begin
          if (rb_advance) begin
            rb_q <= rb_q + 1'b1;
            if (rb_last) begin
              state_q <= W_EOS;
            end
          end
        end
        W_EOS: begin
          if (walk_issue_ent_ready) begin
            if (sym_q == sym_last_q) begin
              state_q <= W_END;
            end else begin
              state_q <= W_SYM;
              sym_q   <= sym_q + 1'b1;
            end
          end
        end
        W_END: begin
          if (walk_issue_ent_ready) begin
            state_q <= W_WAIT;
          end
        end
        W_WAIT: begin
          if (issue_walk_slot_done) begin
            state_q <= W_IDLE;
            ptr_q   <= ptr_q + 1'b1;
          end
        end
        W_HALT: begin
          state_q <= W_HALT;
        end
        default: begin
          state_q <= W_HALT;
        end
      endcase
    end
  end

  // Slots waiting for their statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (ctl_dp_clear) begin
      open_q <= '0;
    end else if (slot_start != stats_walk_accept) begin
      open_q <= slot_start ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  // Sample the descriptor and the back-end configuration
  always_ff @(posedge clk) begin
    if (slot_start) begin
      desc_q <= table_desc;
      drift_q <= ctl_be_table[ptr_q].drift;
      llr_scale_q <= ctl_llr_scale;
    end
  end

  // Derive the slot tables
  always_ff @(posedge clk) begin
    if ((state_q == W_SETUP) && (setup_cnt_q == '0)) begin
      scale_prod_q <= 40'(llr_scale_q) * 40'(eq_c2(desc_q.mode.qam));
      dmrs_mask_q  <= dmrs_mask_d;
      sym_group_q  <= sym_group_d;
      occ_first_q  <= occ_first_d;
      for (int unsigned g = 0; g < N_OCC_MAX; g++) begin
        occ_last_q[g] <= occ_first_d[g] + SYM_W'(desc_q.mode.dmrs_double);
      end
      n_groups_q  <= pxo_used_groups(desc_q);
      sym_last_q  <= desc_q.mode.sym_start + desc_q.mode.sym_count - 1'b1;
      alloc_end_q <= {1'b0, desc_q.alloc.rb_start} + {1'b0, desc_q.alloc.rb_count};
      ssb_end_q   <= {1'b0, desc_q.ssb.rb_start} + (RB_W + 1)'(desc_q.ssb.rb_count);
      for (int unsigned p = 0; p < N_RM_PATTERN; p++) begin
        rm_end_q[p] <= {1'b0, desc_q.rm[p].lo.rb_start} + {1'b0, desc_q.rm[p].lo.rb_count};
        rm_period_q[p] <= (desc_q.rm[p].lo.rb_period == '0) ? PERIOD_W'(1) : desc_q.rm[p].lo.rb_period;
        rm_div_q[p] <= desc_q.alloc.rb_start - desc_q.rm[p].lo.rb_start;
        rm_rem_q[p] <= '0;
      end
    end
    if (state_q == W_SETUP) begin
      llr_mult_q <= SCALE_W'((scale_prod_q + 40'd2048) >> 12);
    end

    // Reduce the pattern offsets modulo their periods, one bit per cycle
    if ((state_q == W_SETUP) && (setup_cnt_q != '0) && (setup_cnt_q <= SETUP_CNT_W'(RB_W))) begin
      for (int unsigned p = 0; p < N_RM_PATTERN; p++) begin
        logic [PERIOD_W+1:0] trial;
        trial = {rm_rem_q[p], rm_div_q[p][RB_W-1]};
        rm_div_q[p] <= {rm_div_q[p][RB_W-2:0], 1'b0};
        if (trial >= {2'b00, rm_period_q[p]}) begin
          rm_rem_q[p] <= (PERIOD_W + 1)'(trial - {2'b00, rm_period_q[p]});
        end else begin
          rm_rem_q[p] <= trial[PERIOD_W:0];
        end
      end
    end
    if ((state_q == W_SETUP) && (setup_cnt_q == SETUP_CNT_W'(RB_W + 1))) begin
      for (int unsigned p = 0; p < N_RM_PATTERN; p++) begin
        if (desc_q.alloc.rb_start <= desc_q.rm[p].lo.rb_start) begin
          rm_cnt_init_q[p] <= desc_q.rm[p].lo.rb_start - desc_q.alloc.rb_start;
        end else if (rm_rem_q[p] == '0) begin
          rm_cnt_init_q[p] <= '0;
        end else begin
          rm_cnt_init_q[p] <= RB_W'(rm_period_q[p]) - RB_W'(rm_rem_q[p]);
        end
      end
    end
  end


  // Sample the symbol state at its check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_sat_q <= '0;
    end else if (ctl_dp_clear || slot_start) begin
      fft_sat_q <= '0;
    end else if ((state_q == W_SYM) && sym_ready) begin
      fft_sat_q <= fft_sat_sum[SAT_W] ? '1 : fft_sat_sum[SAT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == W_SYM) && sym_ready) begin
      sym_exp_q <= sym_info.exponent;
      dist_half_neg_q <= dist_half_neg;
    end
    if (state_q == W_PREP) begin
      sym_group_last_q <= group_last_d;
      step_q <= step_wide;
      sym_dmrs_q <= desc_q.masks.dmrs_sym_mask[sym_q];
      sym_ssb_q <= desc_q.masks.ssb_sym_mask[sym_q];
      for (int unsigned p = 0; p < N_RM_PATTERN; p++) begin
        sym_rm_q[p] <= desc_q.rm[p].lo.enable && desc_q.rm[p].hi.sym_mask[sym_q];
      end
    end
  end

  // Count RBs to the next RB of each pattern
  always_ff @(posedge clk) begin
    if (state_q == W_PREP) begin
      rm_cnt_q <= rm_cnt_init_q;
    end else if ((state_q == W_RB) && rb_advance) begin
      for (int unsigned p = 0; p < N_RM_PATTERN; p++) begin
        if (rm_cnt_q[p] == '0) begin
          rm_cnt_q[p] <= RB_W'(rm_period_q[p]) - 1'b1;
        end else begin
          rm_cnt_q[p] <= rm_cnt_q[p] - 1'b1;
        end
      end
    end
  end

  // Slot values for the issue stage
  always_comb begin
    walk_issue_ctx.idx = ptr_q;
    walk_issue_ctx.tag = desc_q.slot.tag;
    walk_issue_ctx.qam = desc_q.mode.qam;
    walk_issue_ctx.layers = desc_q.mode.layers;
    walk_issue_ctx.llr_mult = llr_mult_q;
    walk_issue_rb_start = desc_q.alloc.rb_start;
    walk_issue_n_sc = (SC_W + 1)'(desc_q.alloc.rb_count) * (SC_W + 1)'(SC_PER_RB);
    walk_issue_n_groups = n_groups_q;
  end

endmodule
