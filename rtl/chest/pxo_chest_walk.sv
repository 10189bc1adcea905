// Noise and interpolation walks over one occasion

module pxo_chest_walk
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            clear,
    input inflight_table_t ctl_be_table,

    // Occasions in the store
    input  logic     rec_valid,
    input  occ_rec_t rec,
    output logic     rec_pop,

    // Filter operations
    output logic    op_valid,
    output mac_op_t op,

    // Group configuration and noise walk handshake
    output group_cfg_t cfg,
    output occ_rec_t   cfg_rec,
    output logic       noise_start,
    output logic       noise_end,
    input  logic       noise_done,

    // Correlation walk handshake
    output logic corr_start,
    input  logic corr_done,

    // Output credit, one set per frame
    input  logic set_credit,
    output logic set_issue,

    output logic [N_PAGE-1:0] page_release
);

  localparam int unsigned DRAIN_CYCLES = 40;
  localparam int unsigned CORR_PERIOD = 10;

  typedef enum logic [3:0] {
    WK_IDLE,
    WK_NEXT,
    WK_SETUP,
    WK_NOISE,
    WK_NOISE_WAIT,
    WK_CORR,
    WK_CORR_WAIT,
    WK_STREAM,
    WK_DRAIN
  } walk_state_e;

  walk_state_e                                     state_q;
  occ_rec_t                                        rec_q;
  logic        [     PAGE_W-1:0]                   next_page_q;
  logic                                            next_double_q;
  logic        [     PAGE_W-1:0]                   prev_page_q;
  logic                                            prev_double_q;
  logic                                            interp;
  logic                                            interp_q;
  logic                                            last_occ_q;
  logic                                            serve_q;
  logic                                            c0_td_q;
  group_cfg_t                                      cfg_q;

  // Slot geometry
  logic                                            type2_q;
  logic        [       RB_W-1:0]                   rb_count_q;
  logic        [            1:0]                   prg_q;
  logic        [            1:0]                   prg_phase_q;
  logic        [            3:0]                   per_rb_q;
  logic        [            3:0]                   pair_span_q;
  logic        [            2:0]                   pairs_per_rb_q;
  logic        [            5:0]                   noise_len_q;
  logic        [     COMBOS-1:0]                   combo_valid_q;
  logic        [     COMBOS-1:0][             1:0] combo_offset_q;
  logic        [     COMBOS-1:0][STORE_ADDR_W-1:0] combo_region_q;
  logic        [     COMBOS-1:0]                   combo_td_q;
  logic        [            1:0]                   last_combo_q;
  logic        [  DMRS_RE_W-1:0]                   group_res_q;

  // Segment of PRG boundaries
  logic        [       RB_W-1:0]                   seg_start_q;
  logic        [       RB_W-1:0]                   seg_end_q;
  logic        [       RB_W-1:0]                   seg_next;

  // Noise walk
  logic        [  DMRS_RE_W-1:0]                   win_q;
  logic                                            self_q;
  logic                                            part_q;
  logic                                            noise_complex;
  logic        [            9:0]                   windows_q;
  logic                                            win_fits;

  // Stream walk
  logic        [       SC_W-1:0]                   sc_q;
  logic        [            3:0]                   sc_in_rb_q;
  logic        [       RB_W-1:0]                   rb_q;
  logic        [            2:0]                   in_block_q;
  logic        [           10:0]                   block_q;
  logic        [     SLOT_W-1:0]                   slot_q;
  logic        [     SLOT_W-1:0]                   frame_last;
  logic        [            5:0]                   drain_q;

  // Correlation walk
  logic        [  DMRS_RE_W-1:0]                   corr_re_q;
  logic        [            3:0]                   corr_step_q;
  logic                                            corr_last_row;

  // Window of the next frame
  logic                                            frame_go;
  logic signed [           12:0]                   p1_first_q;
  logic signed [           12:0]                   p1_last_q;
  logic signed [           12:0]                   p1_want_q;
  logic        [           10:0]                   p1_block_q;
  logic        [            2:0]                   p1_in_block_q;
  logic        [       SC_W-1:0]                   p1_sc_q;
  logic signed [           12:0]                   p2_pairs_q;
  logic signed [           12:0]                   p2_first_q;
  logic signed [           12:0]                   p2_last_q;
  logic signed [           12:0]                   p2_want_q;
  logic        [           10:0]                   p2_block_q;
  logic        [            2:0]                   p2_in_block_q;
  logic        [       SC_W-1:0]                   p2_sc_q;
  logic signed [           12:0]                   p3_start_q;
  logic signed [           12:0]                   p3_pairs_q;
  logic        [           10:0]                   p3_block_q;
  logic        [            2:0]                   p3_in_block_q;
  logic        [       SC_W-1:0]                   p3_sc_q;
  logic                                            frame_load;
  logic        [LOOK_STAGES-1:0]                   look_valid_q;
  logic                                            look_ready;
  logic                                            first_pending_q;
  logic                                            alpha_valid;
  logic                                            stream_open;
  logic        [       SC_W-1:0]                   out_sc_q;
  logic signed [           12:0]                   win_pairs;
  logic signed [           12:0]                   win_start;
  // The offset fits eight bits inside a window
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [           12:0]                   out_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  mac_op_t                                         op_d;
  logic                                            op_valid_d;
  logic                                            window_run;

  // Occasion, slot geometry and group configuration
  pxo_chest_setup u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .ctl_be_table  (ctl_be_table),
      .rec_pop       (rec_pop),
      .rec           (rec),
      .next_take     ((state_q == WK_NEXT) && interp && rec_valid),
      .slot_load     (state_q == WK_NEXT),
      .group_setup   (state_q == WK_SETUP),
      .alpha_run     ((state_q == WK_NOISE) || window_run),
      .alpha_load    (frame_load && first_pending_q),
      .alpha_valid   (alpha_valid),
      .rec_q         (rec_q),
      .interp        (interp),
      .last_occ_q    (last_occ_q),
      .serve_q       (serve_q),
      .interp_q      (interp_q),
      .next_page_q   (next_page_q),
      .next_double_q (next_double_q),
      .type2_q       (type2_q),
      .rb_count_q    (rb_count_q),
      .prg_q         (prg_q),
      .prg_phase_q   (prg_phase_q),
      .per_rb_q      (per_rb_q),
      .pair_span_q   (pair_span_q),
      .pairs_per_rb_q(pairs_per_rb_q),
      .noise_len_q   (noise_len_q),
      .group_res_q   (group_res_q),
      .combo_valid_q (combo_valid_q),
      .combo_offset_q(combo_offset_q),
      .combo_region_q(combo_region_q),
      .combo_td_q    (combo_td_q),
      .last_combo_q  (last_combo_q),
      .c0_td_q       (c0_td_q),
      .cfg_q         (cfg_q)
  );

  // Next PRG boundary after the segment end
  always_comb begin
    logic [RB_W-1:0] step;
    step = (prg_q == 2'd0) ? 9'd2 : 9'd4;
    if ((prg_q == 2'd2) || (seg_end_q + step >= rb_count_q)) begin
      seg_next = rb_count_q;
    end else begin
      seg_next = seg_end_q + step;
    end
  end

  // Window of the subcarrier one frame ahead, over three stages
  assign window_run = (state_q == WK_NOISE_WAIT) || (state_q == WK_CORR) ||
      (state_q == WK_CORR_WAIT) || (state_q == WK_STREAM);

  // Track the stages that hold the current position, emptied when the position moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= '0;
    end else if (clear || !window_run || frame_load) begin
      look_valid_q <= '0;
    end else begin
      look_valid_q <= {look_valid_q[LOOK_STAGES-2:0], 1'b1};
    end
  end

  assign look_ready = look_valid_q[LOOK_STAGES-1];

  // Hold the stream until the first window and the occasion weight are loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
    end else if (clear) begin
      first_pending_q <= 1'b0;
    end else if (state_q == WK_SETUP) begin
      first_pending_q <= 1'b1;
    end else if (frame_load) begin
      first_pending_q <= 1'b0;
    end
  end

  assign stream_open = !first_pending_q;

  always_ff @(posedge clk) begin
    if (window_run) begin
      p1_first_q <= signed'(13'(seg_start_q) * 13'(pairs_per_rb_q));
      p1_last_q <= signed'(13'(seg_end_q) * 13'(pairs_per_rb_q));
      p1_want_q <= signed'(13'(block_q)) - 13'sd4;
      p1_block_q <= block_q;
      p1_in_block_q <= in_block_q;
      p1_sc_q <= sc_q;

      p2_pairs_q <= ((p1_last_q - p1_first_q) > 13'sd8) ? 13'sd8 : (p1_last_q - p1_first_q);
      p2_first_q <= p1_first_q;
      p2_last_q <= p1_last_q;
      p2_want_q <= p1_want_q;
      p2_block_q <= p1_block_q;
      p2_in_block_q <= p1_in_block_q;
      p2_sc_q <= p1_sc_q;

      if (p2_want_q < p2_first_q) begin
        p3_start_q <= p2_first_q;
      end else if (p2_want_q > p2_last_q - p2_pairs_q) begin
        p3_start_q <= p2_last_q - p2_pairs_q;
      end else begin
        p3_start_q <= p2_want_q;
      end
      p3_pairs_q <= p2_pairs_q;
      p3_block_q <= p2_block_q;
      p3_in_block_q <= p2_in_block_q;
      p3_sc_q <= p2_sc_q;
    end
  end

  // Take the window of the next frame
  assign frame_last = interp_q ? SLOT_W'(FRAME_SLOTS - 1) : SLOT_W'(COMBOS - 1);
  assign frame_load = look_ready && (first_pending_q ? (window_run && alpha_valid) :
      ((state_q == WK_STREAM) && frame_go && (slot_q == frame_last)));

  always_ff @(posedge clk) begin
    if (frame_load) begin
      win_start <= p3_start_q;
      win_pairs <= p3_pairs_q;
      out_offset <= (signed'(13'(p3_block_q)) - p3_start_q) * signed'(13'(pair_span_q)) +
          signed'(13'(p3_in_block_q));
      out_sc_q <= p3_sc_q;
    end
  end

  assign win_fits = (32'(win_q) + 32'(noise_len_q) <= 32'(seg_end_q) * 32'(per_rb_q)) &&
      (windows_q < 10'(NOISE_WINDOWS_MAX));
  assign noise_complex = noise_row_complex(type2_q, noise_len_q);
  assign frame_go = stream_open && ((slot_q != '0) || set_credit) &&
      ((slot_q != frame_last) || look_ready);
  assign corr_last_row = (32'(corr_re_q) + N_BANK >= 32'(group_res_q));

  // Build the next operation
  always_comb begin
    logic [4:0] self_tap;
    logic signed [7:0] x;
    row_sel_t sel;
    logic [1:0] combo;
    logic second;
    logic [PAGE_W-1:0] source_page;
    logic source_double;
    op_d = '0;
    op_valid_d = 1'b0;
    self_tap = '0;
    x = '0;
    sel = '0;
    combo = slot_q[1:0];
    second = slot_q[2];
    source_page = second ? next_page_q : rec_q.page;
    source_double = second ? next_double_q : rec_q.double_symbol;
    if ((state_q == WK_NOISE) && win_fits) begin
      self_tap = 5'(noise_len_q >> 1) - 5'd1 + 5'(self_q);
      op_valid_d = 1'b1;
      op_d.noise = 1'b1;
      op_d.page = rec_q.page + PAGE_W'(rec_q.double_symbol && c0_td_q);

      // Complex rows read the same REs twice, real parts first, and keep a mirrored row
      op_d.base = combo_region_q[0] + STORE_ADDR_W'(win_q) +
          ((part_q && !noise_complex) ? STORE_ADDR_W'(16) : '0);
      if (noise_complex && self_q) begin
        op_d.row = ROM_ADDR_W'({rec_q.wiener_set[2], noise_mirror_index(type2_q, noise_len_q)});
      end else begin
        op_d.row = ROM_ADDR_W'({rec_q.wiener_set[2], noise_row_index(type2_q, noise_len_q)});
      end
      op_d.reverse = self_q && !noise_complex;
      op_d.length = noise_len_q;
      op_d.part = part_q;
      op_d.last_part = ((noise_len_q <= 6'd16) && !noise_complex) || part_q;
      op_d.complex_row = noise_complex;
      op_d.self_tap = self_tap;
      op_d.window_end = self_q && op_d.last_part;
    end else if ((state_q == WK_CORR) && (corr_step_q < 4'd2)) begin
      op_valid_d = 1'b1;
      op_d.corr = 1'b1;
      op_d.corr_prev = corr_step_q[0];
      op_d.corr_count = corr_last_row ? (BANK_W + 1)'(group_res_q - corr_re_q) :
          (BANK_W + 1)'(N_BANK);
      op_d.corr_end = corr_last_row && corr_step_q[0];
      op_d.page = corr_step_q[0] ?
          (prev_page_q + PAGE_W'(prev_double_q && c0_td_q)) :
          (rec_q.page + PAGE_W'(rec_q.double_symbol && c0_td_q));
      op_d.base = combo_region_q[0] + STORE_ADDR_W'(corr_re_q);
    end else if ((state_q == WK_STREAM) && frame_go && combo_valid_q[combo]) begin
      x = 8'(out_offset) - signed'({6'b0, combo_offset_q[combo]}) * (type2_q ? 8'sd2 : 8'sd1);
      sel = interp_row_sel(type2_q, 4'(unsigned'(win_pairs)), x);
      op_valid_d = 1'b1;
      op_d.page = source_page + PAGE_W'(source_double && combo_td_q[combo]);
      op_d.base = combo_region_q[combo] + STORE_ADDR_W'(unsigned'(win_start) << 1);
      op_d.row = {rec_q.wiener_set, sel.row[6:0]};
      op_d.reverse = sel.reverse;
      op_d.length = 6'(unsigned'(win_pairs) << 1);
      op_d.slot = slot_q;
      op_d.set_end = (combo == last_combo_q) && (second == interp_q);
      op_d.sc = out_sc_q;
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WK_IDLE;
      drain_q <= '0;
      slot_q  <= '0;
    end else if (clear) begin
      state_q <= WK_IDLE;
      drain_q <= '0;
      slot_q  <= '0;
    end else begin
      case (state_q)
        WK_IDLE: begin
          if (rec_valid) begin
            state_q <= WK_NEXT;
          end
        end
        WK_NEXT: begin
          if (!interp || rec_valid) begin
            state_q <= WK_SETUP;
          end
        end
        WK_SETUP: begin
          state_q <= WK_NOISE;
        end
        WK_NOISE: begin
          if (!win_fits && ((seg_end_q == rb_count_q) || (windows_q == 10'(NOISE_WINDOWS_MAX)))) begin
            state_q <= WK_NOISE_WAIT;
          end
        end
        WK_NOISE_WAIT: begin
          if (noise_done) begin
            if (rec_q.occ != '0) begin
              state_q <= WK_CORR;
            end else begin
              state_q <= serve_q ? WK_STREAM : WK_DRAIN;
            end
            slot_q  <= '0;
            drain_q <= '0;
          end
        end
        WK_CORR: begin
          if ((corr_step_q == 4'(CORR_PERIOD - 1)) && corr_last_row) begin
            state_q <= WK_CORR_WAIT;
          end
        end
        WK_CORR_WAIT: begin
          if (corr_done) begin
            state_q <= serve_q ? WK_STREAM : WK_DRAIN;
            drain_q <= '0;
          end
        end
        WK_STREAM: begin
          if (frame_go) begin
            slot_q <= (slot_q == frame_last) ? '0 : slot_q + 1'b1;
            if ((slot_q == frame_last) && (out_sc_q == cfg_q.last_sc)) begin
              state_q <= WK_DRAIN;
              drain_q <= '0;
            end
          end
        end
        WK_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 6'(DRAIN_CYCLES)) begin
            state_q <= WK_IDLE;
          end
        end
        default: state_q <= WK_IDLE;
      endcase
    end
  end

  assign rec_pop = (state_q == WK_IDLE) && rec_valid;
  assign noise_start = (state_q == WK_SETUP);
  assign noise_end = (state_q == WK_NOISE) &&
      !win_fits && ((seg_end_q == rb_count_q) || (windows_q == 10'(NOISE_WINDOWS_MAX)));
  assign corr_start = (state_q == WK_NOISE_WAIT) && noise_done && (rec_q.occ != '0);
  assign set_issue = (state_q == WK_STREAM) && (slot_q == '0) && set_credit && stream_open;

  // Pages of an occasion
  function automatic logic [N_PAGE-1:0] record_pages(input logic [PAGE_W-1:0] page,
                                                     input logic double_symbol);
    logic [N_PAGE-1:0] pages;
    pages = '0;
    pages[page] = 1'b1;
    if (double_symbol) begin
      pages[page+1'b1] = 1'b1;
    end
    return pages;
  endfunction

  // Free the previous occasion after its successor's stream, and the last one with its own
  always_comb begin
    page_release = '0;
    if ((state_q == WK_DRAIN) && (drain_q == 6'(DRAIN_CYCLES))) begin
      if (rec_q.occ != '0) begin
        page_release = page_release | record_pages(prev_page_q, prev_double_q);
      end
      if (last_occ_q) begin
        page_release = page_release | record_pages(rec_q.page, rec_q.double_symbol);
      end
    end
  end

  // Keep the finished group's occasion for the next group's correlation
  always_ff @(posedge clk) begin
    if ((state_q == WK_DRAIN) && (drain_q == 6'(DRAIN_CYCLES))) begin
      prev_page_q   <= rec_q.page;
      prev_double_q <= rec_q.double_symbol;
    end
  end

  // First segment end from the PRG grid
  function automatic logic [RB_W-1:0] first_end(input logic [1:0] prg, input logic [1:0] phase,
                                                input logic [RB_W-1:0] count);
    logic [RB_W-1:0] size;
    logic [RB_W-1:0] end_rb;
    size   = (prg == 2'd0) ? 9'd2 : 9'd4;
    end_rb = size - ((prg == 2'd0) ? RB_W'(phase[0]) : RB_W'(phase));
    if ((prg == 2'd2) || (end_rb >= count)) begin
      return count;
    end
    return end_rb;
  endfunction

  // Step the noise walk and the stream walk
  always_ff @(posedge clk) begin
    if (state_q == WK_SETUP) begin
      seg_start_q <= '0;
      seg_end_q <= first_end(prg_q, prg_phase_q, rb_count_q);
      win_q <= '0;
      self_q <= 1'b0;
      part_q <= 1'b0;
      windows_q <= '0;
    end else if (noise_end) begin
      seg_start_q <= '0;
      seg_end_q <= first_end(prg_q, prg_phase_q, rb_count_q);
      sc_q <= '0;
      sc_in_rb_q <= '0;
      rb_q <= '0;
      in_block_q <= '0;
      block_q <= '0;
    end else if (state_q == WK_NOISE) begin
      if (win_fits) begin
        if (!op_d.last_part) begin
          part_q <= 1'b1;
        end else if (!self_q) begin
          part_q <= 1'b0;
          self_q <= 1'b1;
        end else begin
          part_q <= 1'b0;
          self_q <= 1'b0;
          win_q <= win_q + DMRS_RE_W'(2'd2);
          windows_q <= windows_q + 1'b1;
        end
      end else if (seg_end_q != rb_count_q) begin
        seg_start_q <= seg_end_q;
        seg_end_q <= seg_next;
        win_q <= DMRS_RE_W'(seg_end_q) * DMRS_RE_W'(per_rb_q);
      end
    end else if (frame_load) begin
      sc_q <= sc_q + 1'b1;
      if (in_block_q == 3'(pair_span_q - 1'b1)) begin
        in_block_q <= '0;
        block_q <= block_q + 1'b1;
      end else begin
        in_block_q <= in_block_q + 1'b1;
      end
      if (sc_in_rb_q == 4'(SC_PER_RB - 1)) begin
        sc_in_rb_q <= '0;
        rb_q <= rb_q + 1'b1;
        if ((rb_q + 1'b1 == seg_end_q) && (seg_end_q != rb_count_q)) begin
          seg_start_q <= seg_end_q;
          seg_end_q   <= seg_next;
        end
      end else begin
        sc_in_rb_q <= sc_in_rb_q + 1'b1;
      end
    end
  end

  // Step the correlation walk, two reads every ten cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_step_q <= '0;
    end else if (clear || corr_start) begin
      corr_step_q <= '0;
    end else if (state_q == WK_CORR) begin
      corr_step_q <= (corr_step_q == 4'(CORR_PERIOD - 1)) ? '0 : corr_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (corr_start) begin
      corr_re_q <= '0;
    end else if ((state_q == WK_CORR) && (corr_step_q == 4'(CORR_PERIOD - 1))) begin
      corr_re_q <= corr_re_q + DMRS_RE_W'(N_BANK);
    end
  end

  // Register the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (clear) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= op_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_d) begin
      op <= op_d;
    end
  end

  assign cfg = cfg_q;
  assign cfg_rec = rec_q;

endmodule
