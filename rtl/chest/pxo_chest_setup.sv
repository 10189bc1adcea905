// Occasion setup of the walk

module pxo_chest_setup
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            clear,
    input inflight_table_t ctl_be_table,

    // Occasion taken from the store
    input logic     rec_pop,
    input occ_rec_t rec,

    // Walk steps
    input  logic next_take,
    input  logic slot_load,
    input  logic group_setup,
    input  logic alpha_run,
    input  logic alpha_load,
    output logic alpha_valid,

    // Occasion and the later one of an interpolating group
    output occ_rec_t              rec_q,
    output logic                  interp,
    output logic                  last_occ_q,
    output logic                  serve_q,
    output logic                  interp_q,
    output logic     [PAGE_W-1:0] next_page_q,
    output logic                  next_double_q,

    // Slot geometry
    output logic                                   type2_q,
    output logic [     RB_W-1:0]                   rb_count_q,
    output logic [          1:0]                   prg_q,
    output logic [          1:0]                   prg_phase_q,
    output logic [          3:0]                   per_rb_q,
    output logic [          3:0]                   pair_span_q,
    output logic [          2:0]                   pairs_per_rb_q,
    output logic [          5:0]                   noise_len_q,
    output logic [DMRS_RE_W-1:0]                   group_res_q,
    output logic [   COMBOS-1:0]                   combo_valid_q,
    output logic [   COMBOS-1:0][             1:0] combo_offset_q,
    output logic [   COMBOS-1:0][STORE_ADDR_W-1:0] combo_region_q,
    output logic [   COMBOS-1:0]                   combo_td_q,
    output logic [          1:0]                   last_combo_q,
    output logic                                   c0_td_q,

    // Group configuration
    output group_cfg_t cfg_q
);

  exp_t                           next_exp_q;
  logic        [             4:0] next_peak_q;
  // Only the allocation, DMRS and PRG fields of the descriptor are read
  /* verilator lint_off UNUSEDSIGNAL */
  slot_desc_t                     desc_q;
  slot_desc_t                     group_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Interpolation weight
  logic        [       N_SYM-1:0] w_starts_q;
  logic        [       SYM_W-1:0] w_start_q;
  logic        [       SYM_W-1:0] w_next_q;
  logic signed [             6:0] w_num_q;
  logic        [             4:0] w_dist_q;
  logic signed [            23:0] w_prod_q;
  logic        [     ALPHA_W-1:0] alpha_q;
  logic        [ALPHA_STAGES-1:0] alpha_valid_q;

  // Take the table entry at the pop and decode it a cycle later, in WK_NEXT, so that the
  // table input reaches only this register within the pop cycle
  always_ff @(posedge clk) begin
    if (rec_pop) begin
      desc_q <= ctl_be_table[rec.idx].desc;
    end
  end

  // Interpolate unless the mode holds or this is the slot's last occasion
  assign interp = (desc_q.slot.time_mode == TIME_INTERP) &&
      ((OCC_W + 1)'(rec_q.occ) + 1'b1 < pxo_occ_count(
      desc_q
  ));

  // Take the later occasion of an interpolating group without removing it
  always_ff @(posedge clk) begin
    if (next_take) begin
      next_page_q   <= rec.page;
      next_double_q <= rec.double_symbol;
      next_exp_q    <= rec.exponent;
      next_peak_q   <= rec.peak_bits;
    end
  end

  // Latch the occasion and decode its slot configuration
  always_ff @(posedge clk) begin
    if (rec_pop) begin
      rec_q <= rec;
      cfg_q.idx <= rec.idx;
      cfg_q.group <= rec.occ;
      cfg_q.double_symbol <= rec.double_symbol;
      cfg_q.theta <= rec.theta;
      cfg_q.h_shift <= rec.peak_bits + 5'd2;
      cfg_q.h_exp <= store_exp(
          rec.exponent
      ) + exp_t'(rec.peak_bits) - 8'sd14 - (rec.double_symbol ? 8'sd1 : 8'sd0);
      cfg_q.store_exp <= store_exp(rec.exponent);
    end

    // Decode the slot configuration of the occasion
    if (slot_load) begin
      logic type2;
      logic [2:0] layers;
      logic [1:0] count;
      logic [COMBOS-1:0][1:0] groups;
      logic [COMBOS-1:0] tds;
      logic [1:0] start_phase;
      logic [DMRS_RE_W-1:0] res;
      logic [5:0] full;
      logic [5:0] prg_res;
      type2 = (desc_q.mode.dmrs_type == DMRS_TYPE2);
      layers = (desc_q.mode.layers == '0) ? 3'd1 :
          ((desc_q.mode.layers > 3'd4) ? 3'd4 : desc_q.mode.layers);
      type2_q <= type2;
      rb_count_q <= desc_q.alloc.rb_count;
      prg_q <= (desc_q.mode.prg_size == PRG_WB) ? 2'd2 : ((desc_q.mode.prg_size == PRG_4) ? 2'd1 :
          2'd0);
      per_rb_q <= type2 ? 4'd4 : 4'd6;
      pair_span_q <= type2 ? 4'd6 : 4'd4;
      pairs_per_rb_q <= type2 ? 3'd2 : 3'd3;
      start_phase = desc_q.alloc.rb_start[1:0] + 2'(unsigned'(desc_q.dmrs_ref.ref_rb));
      prg_phase_q <= start_phase;

      // Assign combo slots in order of first use by the layers
      count = '0;
      groups = '0;
      tds = '0;
      combo_valid_q <= '0;
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        logic [3:0] port;
        logic [1:0] group;
        logic td;
        logic found;
        logic [1:0] slot;
        port = desc_q.dmrs.port[v];
        if (!type2) begin
          group = {1'b0, port[1]};
          td = port[2];
        end else begin
          td = (port >= 4'd6);
          group = td ? 2'((port - 4'd6) >> 1) : 2'(port >> 1);
        end
        found = 1'b0;
        slot  = count;
        for (int unsigned c = 0; c < COMBOS; c++) begin
          if ((2'(c) < count) && (groups[c] == group) && (tds[c] == td) && !found) begin
            found = 1'b1;
            slot  = 2'(c);
          end
        end
        if (3'(v) < layers) begin
          cfg_q.layer_slot[v] <= slot;
          cfg_q.layer_fd[v]   <= port[0];
          if (!found) begin
            groups[count] = group;
            tds[count] = td;
            combo_valid_q[count] <= 1'b1;
            combo_offset_q[count] <= group;
            combo_region_q[count] <= (type2 ? REGION_TYPE2 : REGION_TYPE1) * STORE_ADDR_W'(group);
            combo_td_q[count] <= td;
            if (v == 0) begin
              c0_td_q <= td;
            end
            last_combo_q <= count;
            count = count + 1'b1;
          end
        end else begin
          cfg_q.layer_slot[v] <= '0;
          cfg_q.layer_fd[v]   <= 1'b0;
        end
      end

      // Noise window length
      res  = DMRS_RE_W'(desc_q.alloc.rb_count) * (type2 ? DMRS_RE_W'(3'd4) : DMRS_RE_W'(3'd6));
      full = type2 ? 6'd32 : 6'd16;
      case (desc_q.mode.prg_size)
        PRG_2:   prg_res = type2 ? 6'd8 : 6'd12;
        PRG_4:   prg_res = type2 ? 6'd16 : 6'd24;
        PRG_WB:  prg_res = 6'd32;
        default: prg_res = 6'd32;
      endcase
      if (prg_res < full) begin
        full = prg_res;
      end
      noise_len_q <= (res < DMRS_RE_W'(full)) ? 6'(res) : full;
      group_res_q <= res;

      last_occ_q <= ((OCC_W + 1)'(rec_q.occ) + 1'b1 >= pxo_occ_count(desc_q));
      serve_q <= ((OCC_W + 1)'(rec_q.occ) < pxo_used_groups(desc_q));
      interp_q <= interp;

      cfg_q.layers <= layers;
      cfg_q.last_sc <= SC_W'(desc_q.alloc.rb_count * SC_PER_RB) - 1'b1;
      case (desc_q.mode.cdm_no_data)
        2'd1: cfg_q.kappa <= KAPPA_1;
        2'd3: cfg_q.kappa <= KAPPA_3;
        default: cfg_q.kappa <= KAPPA_2;
      endcase
    end

    // Set the exponents of the group
    if (group_setup) begin
      exp_t exp_next;
      exp_t exp_out;
      exp_next = store_exp(next_exp_q) + exp_t'(next_peak_q) - 8'sd14 -
          (next_double_q ? 8'sd1 : 8'sd0);
      exp_out = (interp_q && (exp_next > cfg_q.h_exp)) ? exp_next : cfg_q.h_exp;
      cfg_q.interp <= interp_q;
      cfg_q.h_shift_next <= next_peak_q + 5'd2;
      cfg_q.h_exp_out <= exp_out;
      cfg_q.align <= align_shift(exp_out - cfg_q.h_exp);
      cfg_q.align_next <= align_shift(exp_out - exp_next);
    end
    if (alpha_load) begin
      cfg_q.alpha <= interp_q ? alpha_q : '0;
    end
  end

  // Exponent of the stored values, which keep the fraction bits of the LS values
  function automatic exp_t store_exp(input exp_t exponent);
    return exponent - exp_t'(RE_FRAC_W);
  endfunction

  // Alignment shift of an occasion's exponent to the set's, limited where all values vanish
  function automatic logic [4:0] align_shift(input exp_t difference);
    if (difference > exp_t'(ALIGN_MAX)) begin
      return 5'(ALIGN_MAX);
    end
    return 5'(unsigned'(difference));
  endfunction

  // Symbol of the n-th occasion start
  function automatic logic [SYM_W-1:0] nth_start(input logic [N_SYM-1:0] starts,
                                                 input logic [OCC_W:0] n);
    logic [  OCC_W:0] seen;
    logic [SYM_W-1:0] symbol;
    seen   = '0;
    symbol = '0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      if (starts[sym]) begin
        if (seen == n) begin
          symbol = SYM_W'(sym);
        end
        seen = seen + 1'b1;
      end
    end
    return symbol;
  endfunction

  // Weight of the later occasion, over five stages while the group runs
  assign group_desc = desc_q;

  // Track the weight stages that hold the current occasion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_valid_q <= '0;
    end else if (clear || !alpha_run) begin
      alpha_valid_q <= '0;
    end else begin
      alpha_valid_q <= {alpha_valid_q[ALPHA_STAGES-2:0], 1'b1};
    end
  end

  assign alpha_valid = alpha_valid_q[ALPHA_STAGES-1];

  always_ff @(posedge clk) begin
    if (alpha_run) begin
      logic [SYM_W-1:0] double_step;
      logic [SYM_W:0] first;
      logic [SYM_W:0] last;
      logic [SYM_W:0] pdsch_end;
      logic [5:0] t_start;
      logic [5:0] t_next;
      logic signed [23:0] rounded;
      double_step = SYM_W'(group_desc.mode.dmrs_double);

      w_starts_q <= pxo_occ_starts(group_desc);

      w_start_q  <= nth_start(w_starts_q, (OCC_W + 1)'(rec_q.occ));
      w_next_q   <= nth_start(w_starts_q, (OCC_W + 1)'(rec_q.occ) + 1'b1);

      pdsch_end = (SYM_W + 1)'(group_desc.mode.sym_start) +
          (SYM_W + 1)'(group_desc.mode.sym_count) - 1'b1;
      first = (rec_q.occ == '0) ? '0 : ((SYM_W + 1)'(w_start_q) + (SYM_W + 1)'(double_step) + 1'b1);
      last = (SYM_W + 1)'(w_next_q) + (SYM_W + 1)'(double_step);
      if (first < (SYM_W + 1)'(group_desc.mode.sym_start)) begin
        first = (SYM_W + 1)'(group_desc.mode.sym_start);
      end
      if (last > pdsch_end) begin
        last = pdsch_end;
      end
      t_start = 6'({w_start_q, 1'b0}) + 6'(double_step);
      t_next  = 6'({w_next_q, 1'b0}) + 6'(double_step);
      w_num_q <= (first <= last) ? (signed'(7'(first) + 7'(last)) - signed'({1'b0, t_start})) :
          7'sd0;
      w_dist_q <= 5'(t_next - t_start);

      w_prod_q <= 24'(w_num_q) * signed'({8'b0, HALF_SYMBOL_RECIP[w_dist_q]});

      rounded = (w_prod_q + 24'sd128) >>> 8;
      if (rounded < 0) begin
        alpha_q <= '0;
      end else if (rounded > 24'sd256) begin
        alpha_q <= ALPHA_W'(ALPHA_ONE);
      end else begin
        alpha_q <= ALPHA_W'(unsigned'(rounded));
      end
    end
  end

endmodule
