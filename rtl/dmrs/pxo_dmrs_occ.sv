// DMRS occasion sequencing

module pxo_dmrs_occ
  import pxo_pkg::*;
  import pxo_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            clear,
    input inflight_table_t ctl_be_table,
    input reb_sym_table_t  reb_sym_table,

    input  logic          gold_jump_done,
    input  logic          walk_done,
    input  logic          pipe_idle,
    output logic          walk_start,
    output logic          walk_run,
    output dmrs_occ_cfg_t cfg,

    output logic        gold_jump_start,
    output logic [30:0] gold_cinit_a,
    output logic [30:0] gold_cinit_b,
    output logic [15:0] gold_jump_count,

    output logic          dmrs_reb_release,
    output reb_pos_t      dmrs_reb_release_pos,
    output inflight_idx_t dmrs_reb_release_idx
);

  localparam logic signed [EXP_W:0] MAX_SHIFT = 9'sd20;
  localparam logic [15:0] GOLD_OFFSET = 16'd1600;
  localparam logic [16:0] SLOT_RECIP = 17'd52429;
  localparam int unsigned SLOT_RECIP_SHIFT = 20;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_WAIT,
    ST_CINIT,
    ST_PROD,
    ST_START,
    ST_JUMP,
    ST_RUN,
    ST_DRAIN,
    ST_RELEASE
  } state_e;

  state_e                                  state_q;
  inflight_idx_t                           ring_ptr_q;
  logic          [INFLIGHT_DEPTH-1:0]      done_q;

  // Slot configuration latched at load
  dmrs_type_e                              type_q;
  logic                                    double_q;
  logic          [          RB_W-1:0]      rb_count_q;
  logic          [          RB_W-1:0]      rb_start_q;
  abs_slot_t                               abs_slot_q;
  logic          [              15:0]      n_id_q;
  logic                                    n_scid_q;
  logic          [               4:0]      slot_in_frame_q;
  logic          [               9:0]      slot_frames_q;
  logic          [               8:0]      sym_count_q;
  logic          [               8:0]      sym_count_b_q;
  logic          [              15:0]      gold_jump_q;
  logic          [               2:0][1:0] combo_used_q;
  logic          [     SC_PER_RB-1:0]      pos_mask_q;
  logic          [         N_SYM-1:0]      occ_left_q;
  logic          [         OCC_W-1:0]      occ_q;

  // Occasion in progress
  logic          [         SYM_W-1:0]      sym_a_q;
  logic          [         SYM_W-1:0]      sym_b_q;
  logic          [       SHIFT_W-1:0]      shift_a_q;
  logic          [       SHIFT_W-1:0]      shift_b_q;
  exp_t                                    exp_ls_q;
  logic          [              30:0]      cinit_a_q;
  logic          [              30:0]      cinit_b_q;
  logic                                    release_more_q;

  slot_desc_t                              desc_q;
  slot_desc_t                              desc;
  logic                                    desc_load;
  logic                                    entry_new;
  logic                                    sym_a_ready;
  logic                                    sym_b_ready;
  logic          [         SYM_W-1:0]      occ_sym;
  logic          [         SYM_W-1:0]      occ_sym_next;
  reb_pos_t                                occ_pos;
  reb_pos_t                                occ_pos_next;

  assign desc = ctl_be_table[ring_ptr_q].desc;
  assign entry_new = ctl_be_table[ring_ptr_q].valid && !done_q[ring_ptr_q];

  // Take the entry a cycle before the load
  // The load decodes the descriptor into the slot registers, and doing that straight from the
  // table's entry multiplexer does not fit in a cycle after the table port's budget. An entry
  // holds its descriptor while it is valid, so the copy equals the table at the load.
  assign desc_load = (state_q == ST_LOAD);

  always_ff @(posedge clk) begin
    if ((state_q == ST_IDLE) && entry_new) begin
      desc_q <= desc;
    end
  end

  // Find the first symbol of the next occasion
  always_comb begin
    logic found;
    occ_sym = '0;
    found   = 1'b0;
    for (int unsigned s = 0; s < N_SYM; s++) begin
      if (occ_left_q[s] && !found) begin
        occ_sym = SYM_W'(s);
        found   = 1'b1;
      end
    end
  end

  // Check that a symbol holds this slot, or was overwritten by a later one
  function automatic logic sym_ready(input logic written, input abs_slot_t held,
                                     input abs_slot_t slot);
    return written && ((held == slot) || pxo_slot_after(held, slot));
  endfunction

  assign occ_sym_next = (occ_sym == SYM_W'(N_SYM - 1)) ? occ_sym : occ_sym + 1'b1;
  assign occ_pos = pxo_reb_pos(abs_slot_q, occ_sym);
  assign occ_pos_next = pxo_reb_pos(abs_slot_q, occ_sym_next);
  assign sym_a_ready = sym_ready(
      reb_sym_table[occ_pos].written, reb_sym_table[occ_pos].abs_slot, abs_slot_q
  );
  assign sym_b_ready = !double_q || sym_ready(
      reb_sym_table[occ_pos_next].written, reb_sym_table[occ_pos_next].abs_slot, abs_slot_q
  );

  // Control state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ring_ptr_q <= '0;
      done_q <= '0;
      occ_left_q <= '0;
      occ_q <= '0;
      release_more_q <= 1'b0;
    end else if (clear) begin
      state_q <= ST_IDLE;
      ring_ptr_q <= '0;
      done_q <= '0;
      occ_left_q <= '0;
      occ_q <= '0;
      release_more_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < INFLIGHT_DEPTH; i++) begin
        if (!ctl_be_table[i].valid) begin
          done_q[i] <= 1'b0;
        end
      end
      case (state_q)
        ST_IDLE: begin
          if (entry_new) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          occ_left_q <= pxo_occ_starts(desc_q);
          occ_q <= '0;
          state_q <= ST_WAIT;
        end
        ST_WAIT: begin
          if (sym_a_ready && sym_b_ready) begin
            state_q <= ST_CINIT;
          end
        end
        ST_CINIT: begin
          state_q <= ST_PROD;
        end
        ST_PROD: begin
          state_q <= ST_START;
        end
        ST_START: begin
          state_q <= ST_JUMP;
        end
        ST_JUMP: begin
          if (gold_jump_done) begin
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (walk_done) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (pipe_idle) begin
            state_q <= ST_RELEASE;
            release_more_q <= double_q;
          end
        end
        ST_RELEASE: begin
          if (release_more_q) begin
            release_more_q <= 1'b0;
          end else begin
            occ_left_q[sym_a_q] <= 1'b0;
            occ_q <= occ_q + 1'b1;
            if ((occ_left_q & ~(N_SYM'(1'b1) << sym_a_q)) == '0) begin
              done_q[ring_ptr_q] <= 1'b1;
              ring_ptr_q <= ring_ptr_q + 1'b1;
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_WAIT;
            end
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Latch the slot configuration
  always_ff @(posedge clk) begin
    if (desc_load) begin
      logic [RB_W+13:0] ref_start;
      logic [ABS_SLOT_W+17:0] slot_quotient;
      logic [2:0] group_used;
      type_q <= desc_q.mode.dmrs_type;
      double_q <= desc_q.mode.dmrs_double;
      rb_count_q <= desc_q.alloc.rb_count;
      rb_start_q <= desc_q.alloc.rb_start;
      abs_slot_q <= desc_q.slot.abs_slot;
      n_id_q <= desc_q.dmrs.n_id;
      n_scid_q <= desc_q.mode.n_scid;
      slot_quotient = (ABS_SLOT_W + 18)'(desc_q.slot.abs_slot) * (ABS_SLOT_W + 18)'(SLOT_RECIP);
      slot_frames_q <= 10'(slot_quotient >> SLOT_RECIP_SHIFT);
      ref_start = (RB_W + 14)'(desc_q.alloc.rb_start) + unsigned'((RB_W + 14)'(desc_q.dmrs_ref.ref_rb));
      if (desc_q.mode.dmrs_type == DMRS_TYPE1) begin
        gold_jump_q <= GOLD_OFFSET + 16'(ref_start * (RB_W + 14)'(4'd12));
      end else begin
        gold_jump_q <= GOLD_OFFSET + 16'(ref_start * (RB_W + 14)'(4'd8));
      end
      combo_used_q <= '0;
      group_used = '0;
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        if (3'(v) < desc_q.mode.layers) begin
          logic [3:0] port;
          logic [1:0] group;
          logic td;
          port = desc_q.dmrs.port[v];
          if (desc_q.mode.dmrs_type == DMRS_TYPE1) begin
            group = {1'b0, port[1]};
            td = port[2];
          end else begin
            td = (port >= 4'd6);
            group = td ? 2'((port - 4'd6) >> 1) : 2'(port >> 1);
          end
          combo_used_q[group][td] <= 1'b1;
          group_used[group] = 1'b1;
        end
      end
      for (int unsigned p = 0; p < SC_PER_RB; p++) begin
        if (desc_q.mode.dmrs_type == DMRS_TYPE1) begin
          pos_mask_q[p] <= group_used[p%2];
        end else begin
          pos_mask_q[p] <= group_used[(p%6)/2];
        end
      end
    end
  end

  // Latch the occasion and its exponents
  always_ff @(posedge clk) begin
    if ((state_q == ST_WAIT) && sym_a_ready && sym_b_ready) begin
      exp_t exp_a;
      exp_t exp_b;
      exp_t exp_max;
      logic signed [EXP_W:0] diff_a;
      logic signed [EXP_W:0] diff_b;
      exp_a   = reb_sym_table[occ_pos].exponent;
      exp_b   = reb_sym_table[occ_pos_next].exponent;
      exp_max = (double_q && (exp_b > exp_a)) ? exp_b : exp_a;
      diff_a  = (EXP_W + 1)'(exp_max) - (EXP_W + 1)'(exp_a);
      diff_b  = (EXP_W + 1)'(exp_max) - (EXP_W + 1)'(exp_b);
      sym_a_q <= occ_sym;
      sym_b_q <= occ_sym + 1'b1;
      shift_a_q <= (diff_a > MAX_SHIFT) ? SHIFT_W'(unsigned'(MAX_SHIFT)) :
          SHIFT_W'(unsigned'(diff_a));
      shift_b_q <= (diff_b > MAX_SHIFT) ? SHIFT_W'(unsigned'(MAX_SHIFT)) :
          SHIFT_W'(unsigned'(diff_b));
      exp_ls_q <= double_q ? (exp_max + 8'sd1) : exp_a;
    end
  end

  // Slot in the frame, abs_slot mod 20
  always_ff @(posedge clk) begin
    if (state_q == ST_WAIT) begin
      slot_in_frame_q <= 5'(abs_slot_q - ABS_SLOT_W'(slot_frames_q * 10'd20));
    end
  end

  // Form c_init of TS 38.211 section 7.4.1.1.1 for both symbols
  always_ff @(posedge clk) begin
    if (state_q == ST_CINIT) begin
      sym_count_q   <= 9'(slot_in_frame_q) * 9'd14 + 9'(sym_a_q) + 9'd1;
      sym_count_b_q <= 9'(slot_in_frame_q) * 9'd14 + 9'(sym_a_q) + 9'd2;
    end
    if (state_q == ST_PROD) begin
      logic [13:0] id_odd;
      logic [13:0] product_a;
      logic [13:0] product_b;
      id_odd = {n_id_q[12:0], 1'b1};
      product_a = 14'(sym_count_q) * id_odd;
      product_b = 14'(sym_count_b_q) * id_odd;
      cinit_a_q <= {product_a, n_id_q, n_scid_q};
      cinit_b_q <= {product_b, n_id_q, n_scid_q};
    end
  end

  // Start the Gold jump and the read walk
  assign gold_jump_start = (state_q == ST_START);
  assign gold_cinit_a = cinit_a_q;
  assign gold_cinit_b = cinit_b_q;
  assign gold_jump_count = gold_jump_q;
  assign walk_start = (state_q == ST_JUMP);
  assign walk_run = (state_q == ST_RUN);

  // Hand the slot and the occasion to the walk and the pipe
  assign cfg.idx = ring_ptr_q;
  assign cfg.occ = occ_q;
  assign cfg.dmrs_type = type_q;
  assign cfg.dmrs_double = double_q;
  assign cfg.rb_count = rb_count_q;
  assign cfg.rb_start = rb_start_q;
  assign cfg.abs_slot = abs_slot_q;
  assign cfg.combo_used = combo_used_q;
  assign cfg.pos_mask = pos_mask_q;
  assign cfg.sym_a = sym_a_q;
  assign cfg.sym_b = sym_b_q;
  assign cfg.shift_a = shift_a_q;
  assign cfg.shift_b = shift_b_q;
  assign cfg.exponent = exp_ls_q;

  // Release each DMRS symbol of the occasion
  assign dmrs_reb_release = (state_q == ST_RELEASE);
  assign dmrs_reb_release_pos = pxo_reb_pos(
      abs_slot_q, (double_q && !release_more_q) ? sym_b_q : sym_a_q
  );
  assign dmrs_reb_release_idx = ring_ptr_q;

endmodule
