// DMRS extraction

module pxo_dmrs
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic            ctl_dp_clear,
    input inflight_table_t ctl_be_table,

    // REB symbol status
    input reb_sym_table_t reb_sym_table,

    // REB read port
    output logic                dmrs_reb_rd_valid,
    output reb_pos_t            dmrs_reb_rd_pos,
    output logic     [SC_W-1:0] dmrs_reb_rd_sc,
    input  logic                reb_dmrs_rd_ready,
    input  logic                reb_dmrs_rd_valid,
    input  ant_vec_t            reb_dmrs_rd_data,

    // REB symbol release
    output logic     dmrs_reb_release,
    output reb_pos_t dmrs_reb_release_pos,

    // LS values to channel estimation
    output logic             dmrs_chest_valid,
    input  logic             dmrs_chest_ready,
    output dmrs_chest_beat_t dmrs_chest_beat
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned CREDIT_W = 4;
  localparam int unsigned Z_W = SAMPLE_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam logic signed [EXP_W:0] MAX_SHIFT = 9'sd17;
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

  typedef struct packed {
    logic                 second;
    logic [1:0]           group;
    logic [DMRS_RE_W-1:0] re;
    logic [1:0]           gold;
    logic                 emit_td0;
    logic                 emit_td1;
    logic                 last;
  } read_tag_t;

  typedef struct packed {
    logic                 second;
    logic [1:0]           group;
    logic [DMRS_RE_W-1:0] re;
    logic                 emit_td0;
    logic                 emit_td1;
    logic                 last;
  } emit_tag_t;

  typedef struct packed {
    logic signed [Z_W-1:0] im;
    logic signed [Z_W-1:0] re;
  } cplx_z_t;

  // Round half up and shift right
  function automatic logic signed [Z_W+1:0] rnd_shift(input logic signed [Z_W+1:0] value,
                                                      input logic [SHIFT_W-1:0] shift);
    logic signed [Z_W+1:0] bias;
    bias = '0;
    if (shift != '0) begin
      bias[shift-1'b1] = 1'b1;
    end
    return (value + bias) >>> shift;
  endfunction

  // Saturate to a 16-bit sample
  function automatic logic signed [SAMPLE_W-1:0] sat16(input logic signed [Z_W+1:0] value);
    if (value > (Z_W + 2)'(32767)) begin
      return 16'sd32767;
    end
    if (value < -(Z_W + 2)'(32767)) begin
      return -16'sd32767;
    end
    return signed'(value[SAMPLE_W-1:0]);
  endfunction

  state_e                                     state_q;
  inflight_idx_t                              ring_ptr_q;
  logic             [INFLIGHT_DEPTH-1:0]      done_q;

  // Slot configuration latched at load
  dmrs_type_e                                 type_q;
  logic                                       double_q;
  logic             [          RB_W-1:0]      rb_count_q;
  logic             [          RB_W-1:0]      rb_start_q;
  abs_slot_t                                  abs_slot_q;
  logic             [              15:0]      n_id_q;
  logic                                       n_scid_q;
  logic             [               4:0]      slot_in_frame_q;
  logic             [               9:0]      slot_frames_q;
  logic             [               8:0]      sym_count_q;
  logic             [               8:0]      sym_count_b_q;
  logic             [              15:0]      gold_jump_q;
  logic             [               2:0][1:0] combo_used_q;
  logic             [     SC_PER_RB-1:0]      pos_mask_q;
  logic             [         N_SYM-1:0]      occ_left_q;
  logic             [         OCC_W-1:0]      occ_q;

  // Occasion in progress
  logic             [         SYM_W-1:0]      sym_a_q;
  logic             [         SYM_W-1:0]      sym_b_q;
  logic             [       SHIFT_W-1:0]      shift_a_q;
  logic             [       SHIFT_W-1:0]      shift_b_q;
  exp_t                                       exp_ls_q;
  logic             [              30:0]      cinit_a_q;
  logic             [              30:0]      cinit_b_q;
  logic                                       release_more_q;

  // Read walk
  logic             [          RB_W-1:0]      walk_rb_q;
  logic             [               3:0]      walk_pos_q;
  logic                                       walk_second_q;
  logic             [     DMRS_RE_W-1:0]      walk_re_base_q;
  logic             [      CREDIT_W-1:0]      credit_used_q;
  logic             [      CREDIT_W-1:0]      reads_open_q;
  logic                                       first_pending_q;

  // Gold generator
  logic                                       gold_jump_start;
  logic                                       gold_jump_done;
  logic                                       gold_step;
  logic             [              11:0]      gold_bits_a;
  logic             [              11:0]      gold_bits_b;

  // Data path
  read_tag_t        [    REB_RD_LAT-1:0]      tag_pipe_q;
  logic             [    REB_RD_LAT-1:0]      tag_valid_q;
  logic                                       s1_valid_q;
  read_tag_t                                  s1_tag_q;
  ant_vec_t                                   s1_y_q;
  logic                                       s2_valid_q;
  read_tag_t                                  s2_tag_q;
  ant_vec_t                                   s2_y_q;
  logic                                       s3_valid_q;
  emit_tag_t                                  s3_tag_q;
  cplx_z_t          [         N_ANT-1:0]      s3_z_q;
  cplx_z_t          [         N_ANT-1:0]      z_first_q;
  logic                                       td1_pending_q;
  dmrs_chest_beat_t                           td1_beat_q;
  dmrs_chest_beat_t                           sum_beat;
  dmrs_chest_beat_t                           diff_beat;

  // Output FIFO
  logic                                       fifo_push;
  dmrs_chest_beat_t                           fifo_push_beat;
  logic                                       fifo_in_ready;
  logic                                       fifo_pop;
  logic             [      CREDIT_W-1:0]      fifo_count;
  logic                                       fifo_full;
  logic                                       fifo_empty;
  logic                                       unused_fifo_flags;

  slot_desc_t                                 desc;
  logic                                       entry_new;
  logic                                       sym_a_ready;
  logic                                       sym_b_ready;
  logic             [         SYM_W-1:0]      occ_sym;
  logic             [         SYM_W-1:0]      occ_sym_next;
  reb_pos_t                                   occ_pos;
  reb_pos_t                                   occ_pos_next;
  logic                                       rd_accept;
  logic             [               1:0]      read_beats;
  logic                                       credit_ok;
  logic             [               3:0]      next_pos;
  logic                                       next_pos_found;
  logic                                       walk_last;
  read_tag_t                                  walk_tag;
  logic                                       s3_done;
  logic                                       s3_emit;

  assign desc = ctl_be_table[ring_ptr_q].desc;
  assign entry_new = ctl_be_table[ring_ptr_q].valid && !done_q[ring_ptr_q];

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
    end else if (ctl_dp_clear) begin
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
          occ_left_q <= pxo_occ_starts(desc);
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
          if (rd_accept && walk_last) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if ((reads_open_q == '0) && !td1_pending_q && !s3_valid_q) begin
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
    if (state_q == ST_LOAD) begin
      logic [RB_W+13:0] ref_start;
      logic [ABS_SLOT_W+17:0] slot_quotient;
      logic [2:0] group_used;
      type_q <= desc.mode.dmrs_type;
      double_q <= desc.mode.dmrs_double;
      rb_count_q <= desc.alloc.rb_count;
      rb_start_q <= desc.alloc.rb_start;
      abs_slot_q <= desc.slot.abs_slot;
      n_id_q <= desc.dmrs.n_id;
      n_scid_q <= desc.mode.n_scid;
      slot_quotient = (ABS_SLOT_W + 18)'(desc.slot.abs_slot) * (ABS_SLOT_W + 18)'(SLOT_RECIP);
      slot_frames_q <= 10'(slot_quotient >> SLOT_RECIP_SHIFT);
      ref_start = (RB_W + 14)'(desc.alloc.rb_start) + unsigned'((RB_W + 14)'(desc.dmrs_ref.ref_rb));
      if (desc.mode.dmrs_type == DMRS_TYPE1) begin
        gold_jump_q <= GOLD_OFFSET + 16'(ref_start * (RB_W + 14)'(4'd12));
      end else begin
        gold_jump_q <= GOLD_OFFSET + 16'(ref_start * (RB_W + 14)'(4'd8));
      end
      combo_used_q <= '0;
      group_used = '0;
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        if (3'(v) < desc.mode.layers) begin
          logic [3:0] port;
          logic [1:0] group;
          logic td;
          port = desc.dmrs.port[v];
          if (desc.mode.dmrs_type == DMRS_TYPE1) begin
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
        if (desc.mode.dmrs_type == DMRS_TYPE1) begin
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

  assign gold_jump_start = (state_q == ST_START);

  pxo_dmrs_gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_clear),
      .jump_start  (gold_jump_start),
      .jump_cinit_a(cinit_a_q),
      .jump_cinit_b(cinit_b_q),
      .jump_count  (gold_jump_q),
      .jump_done   (gold_jump_done),
      .step        (gold_step),
      .step_wide   (type_q == DMRS_TYPE1),
      .gold_bits_a (gold_bits_a),
      .gold_bits_b (gold_bits_b)
  );

  // Find the next used position of the RB
  always_comb begin
    next_pos = '0;
    next_pos_found = 1'b0;
    for (int unsigned p = 0; p < SC_PER_RB; p++) begin
      if (pos_mask_q[p] && (4'(p) > walk_pos_q) && !next_pos_found) begin
        next_pos = 4'(p);
        next_pos_found = 1'b1;
      end
    end
  end

  // Build the tag of the read in front of the walk
  always_comb begin
    logic [ 1:0] group;
    logic [ 2:0] re_in_rb;
    logic [ 3:0] bit_index;
    logic [11:0] bits;
    if (type_q == DMRS_TYPE1) begin
      group = {1'b0, walk_pos_q[0]};
      re_in_rb = {walk_pos_q[3:2], walk_pos_q[1]};
    end else begin
      group = (walk_pos_q >= 4'd6) ? 2'((walk_pos_q - 4'd6) >> 1) : 2'(walk_pos_q >> 1);
      re_in_rb = {1'b0, (walk_pos_q >= 4'd6), walk_pos_q[0]};
    end
    bit_index = {re_in_rb, 1'b0};
    bits = walk_second_q ? gold_bits_b : gold_bits_a;
    walk_tag.second = walk_second_q;
    walk_tag.group = group;
    walk_tag.re = walk_re_base_q + DMRS_RE_W'(re_in_rb);
    walk_tag.gold = {bits[bit_index+1'b1], bits[bit_index]};
    walk_tag.emit_td0 = combo_used_q[group][0] && (walk_second_q || !double_q);
    walk_tag.emit_td1 = combo_used_q[group][1] && walk_second_q;
    walk_tag.last = walk_last;
  end

  assign walk_last = (walk_rb_q == rb_count_q - 1'b1) && !next_pos_found &&
      (walk_second_q || !double_q);
  assign read_beats = 2'(walk_tag.emit_td0) + 2'(walk_tag.emit_td1);
  assign credit_ok = (credit_used_q + CREDIT_W'(read_beats)) <= CREDIT_W'(FIFO_DEPTH);

  // Issue reads, never depending on ready
  assign dmrs_reb_rd_valid = (state_q == ST_RUN) && credit_ok;
  assign dmrs_reb_rd_pos = pxo_reb_pos(abs_slot_q, walk_second_q ? sym_b_q : sym_a_q);
  assign dmrs_reb_rd_sc = (SC_W'(rb_start_q) + SC_W'(walk_rb_q)) * SC_W'(SC_PER_RB) +
      SC_W'(walk_pos_q);
  assign rd_accept = dmrs_reb_rd_valid && reb_dmrs_rd_ready;
  assign gold_step = rd_accept && !next_pos_found && (walk_second_q || !double_q) && !walk_last;

  // Step the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_rb_q <= '0;
      walk_pos_q <= '0;
      walk_second_q <= 1'b0;
      walk_re_base_q <= '0;
    end else if (ctl_dp_clear || (state_q == ST_JUMP)) begin
      walk_rb_q <= '0;
      walk_second_q <= 1'b0;
      walk_re_base_q <= '0;
      walk_pos_q <= (type_q == DMRS_TYPE1) ? (pos_mask_q[0] ? 4'd0 : 4'd1) :
          (pos_mask_q[0] ? 4'd0 : (pos_mask_q[2] ? 4'd2 : 4'd4));
    end else if (rd_accept) begin
      if (double_q && !walk_second_q) begin
        walk_second_q <= 1'b1;
      end else begin
        walk_second_q <= 1'b0;
        if (next_pos_found) begin
          walk_pos_q <= next_pos;
        end else begin
          walk_rb_q <= walk_rb_q + 1'b1;
          walk_re_base_q <= walk_re_base_q + ((type_q == DMRS_TYPE1) ? DMRS_RE_W'(3'd6) :
              DMRS_RE_W'(3'd4));
          walk_pos_q <= (type_q == DMRS_TYPE1) ? (pos_mask_q[0] ? 4'd0 : 4'd1) :
              (pos_mask_q[0] ? 4'd0 : (pos_mask_q[2] ? 4'd2 : 4'd4));
        end
      end
    end
  end

  // Track reserved beats and open reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= '0;
      reads_open_q <= '0;
      first_pending_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      credit_used_q <= '0;
      reads_open_q <= '0;
      first_pending_q <= 1'b0;
    end else begin
      credit_used_q <= credit_used_q + (rd_accept ? CREDIT_W'(read_beats) : '0) -
          CREDIT_W'(fifo_pop);
      reads_open_q <= reads_open_q + CREDIT_W'(rd_accept) - CREDIT_W'(s3_done);
      if (state_q == ST_JUMP) begin
        first_pending_q <= 1'b1;
      end else if (fifo_push) begin
        first_pending_q <= 1'b0;
      end
    end
  end

  // Carry each read's tag to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
    end else if (ctl_dp_clear) begin
      tag_valid_q <= '0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
    end else begin
      tag_valid_q <= {tag_valid_q[REB_RD_LAT-2:0], rd_accept};
      s1_valid_q  <= reb_dmrs_rd_valid && tag_valid_q[REB_RD_LAT-1];
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_accept) begin
      tag_pipe_q[0] <= walk_tag;
    end
    for (int unsigned stage = 1; stage < REB_RD_LAT; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_pipe_q[stage] <= tag_pipe_q[stage-1];
      end
    end
  end

  // Register the returned REs
  always_ff @(posedge clk) begin
    if (reb_dmrs_rd_valid) begin
      s1_tag_q <= tag_pipe_q[REB_RD_LAT-1];
      s1_y_q   <= reb_dmrs_rd_data;
    end
  end

  // Align the exponent of the pair's symbols
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      logic [SHIFT_W-1:0] shift;
      shift = (double_q && s1_tag_q.second) ? shift_b_q : (double_q ? shift_a_q : '0);
      s2_tag_q <= s1_tag_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        s2_y_q[a].re <= SAMPLE_W'(rnd_shift((Z_W + 2)'(s1_y_q[a].re), shift));
        s2_y_q[a].im <= SAMPLE_W'(rnd_shift((Z_W + 2)'(s1_y_q[a].im), shift));
      end
    end
  end

  // Remove the Gold sequence, z = y conj(rho)
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_tag_q.second <= s2_tag_q.second;
      s3_tag_q.group <= s2_tag_q.group;
      s3_tag_q.re <= s2_tag_q.re;
      s3_tag_q.emit_td0 <= s2_tag_q.emit_td0;
      s3_tag_q.emit_td1 <= s2_tag_q.emit_td1;
      s3_tag_q.last <= s2_tag_q.last;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        logic signed [Z_W-1:0] yr;
        logic signed [Z_W-1:0] yi;
        yr = Z_W'(s2_y_q[a].re);
        yi = Z_W'(s2_y_q[a].im);
        s3_z_q[a].re <= (s2_tag_q.gold[0] ? -yr : yr) + (s2_tag_q.gold[1] ? -yi : yi);
        s3_z_q[a].im <= (s2_tag_q.gold[0] ? -yi : yi) - (s2_tag_q.gold[1] ? -yr : yr);
      end
    end
  end

  // Despread and emit the beats of each RE
  assign s3_done = s3_valid_q;
  assign s3_emit = s3_valid_q && (s3_tag_q.emit_td0 || s3_tag_q.emit_td1);

  always_comb begin
    sum_beat.idx = ring_ptr_q;
    sum_beat.occ = occ_q;
    sum_beat.first = first_pending_q;
    sum_beat.group = s3_tag_q.group;
    sum_beat.re = s3_tag_q.re;
    sum_beat.exponent = exp_ls_q;
    sum_beat.td = 1'b0;
    sum_beat.last = s3_tag_q.last && !s3_tag_q.emit_td1;
    diff_beat.idx = ring_ptr_q;
    diff_beat.occ = occ_q;
    diff_beat.first = first_pending_q;
    diff_beat.group = s3_tag_q.group;
    diff_beat.re = s3_tag_q.re;
    diff_beat.exponent = exp_ls_q;
    diff_beat.td = 1'b1;
    diff_beat.last = s3_tag_q.last;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (double_q) begin
        sum_beat.ls[a].re = sat16(
            rnd_shift((Z_W + 2)'(z_first_q[a].re) + (Z_W + 2)'(s3_z_q[a].re), SHIFT_W'(1'b1)));
        sum_beat.ls[a].im = sat16(
            rnd_shift((Z_W + 2)'(z_first_q[a].im) + (Z_W + 2)'(s3_z_q[a].im), SHIFT_W'(1'b1)));
      end else begin
        sum_beat.ls[a].re = sat16((Z_W + 2)'(s3_z_q[a].re));
        sum_beat.ls[a].im = sat16((Z_W + 2)'(s3_z_q[a].im));
      end
      diff_beat.ls[a].re =
          sat16(rnd_shift((Z_W + 2)'(z_first_q[a].re) - (Z_W + 2)'(s3_z_q[a].re), SHIFT_W'(1'b1)));
      diff_beat.ls[a].im =
          sat16(rnd_shift((Z_W + 2)'(z_first_q[a].im) - (Z_W + 2)'(s3_z_q[a].im), SHIFT_W'(1'b1)));
    end
  end

  // Push the sum beat at once and a following difference beat one cycle later
  always_comb begin
    fifo_push = 1'b0;
    fifo_push_beat = sum_beat;
    if (td1_pending_q) begin
      fifo_push = 1'b1;
      fifo_push_beat = td1_beat_q;
    end else if (s3_emit && s3_tag_q.emit_td0) begin
      fifo_push = 1'b1;
    end else if (s3_emit) begin
      fifo_push = 1'b1;
      fifo_push_beat = diff_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td1_pending_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      td1_pending_q <= 1'b0;
    end else begin
      td1_pending_q <= s3_valid_q && s3_tag_q.emit_td1 && s3_tag_q.emit_td0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && !s3_tag_q.second) begin
      z_first_q <= s3_z_q;
    end
    if (s3_valid_q && s3_tag_q.emit_td1) begin
      td1_beat_q <= diff_beat;
      td1_beat_q.first <= 1'b0;
    end
  end

  // Output FIFO, which a push never finds full because every read reserves its beats
  assign fifo_pop = dmrs_chest_valid && dmrs_chest_ready;

  pxo_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(dmrs_chest_beat_t)),
      .FLOPS(1'b1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_push_beat),
      .out_valid(dmrs_chest_valid),
      .out_ready(dmrs_chest_ready),
      .out_data (dmrs_chest_beat),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign unused_fifo_flags = ^{fifo_in_ready, fifo_full, fifo_empty, fifo_count};

  // Release each DMRS symbol of the occasion
  assign dmrs_reb_release = (state_q == ST_RELEASE);
  assign dmrs_reb_release_pos = pxo_reb_pos(
      abs_slot_q, (double_q && !release_more_q) ? sym_b_q : sym_a_q
  );

endmodule
