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

    // Output credit, one set per frame
    input  logic set_credit,
    output logic set_issue,

    output logic [N_HALF-1:0] half_release
);

  localparam int unsigned FRAME_SLOTS = 4;
  localparam int unsigned DRAIN_CYCLES = 24;

  typedef enum logic [2:0] {
    WK_IDLE,
    WK_SETUP,
    WK_NOISE,
    WK_NOISE_WAIT,
    WK_STREAM,
    WK_DRAIN
  } walk_state_e;

  walk_state_e                                     state_q;
  occ_rec_t                                        rec_q;
  group_cfg_t                                      cfg_q;
  // Only the allocation, DMRS and PRG fields of the descriptor are read
  /* verilator lint_off UNUSEDSIGNAL */
  slot_desc_t                                      desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot geometry
  logic                                            type2_q;
  logic        [       RB_W-1:0]                   rb_count_q;
  logic        [            1:0]                   prg_q;
  logic        [            1:0]                   prg_phase_q;
  logic        [            3:0]                   per_rb_q;
  logic        [            3:0]                   pair_span_q;
  logic        [            2:0]                   pairs_per_rb_q;
  logic        [            5:0]                   noise_len_q;
  logic        [FRAME_SLOTS-1:0]                   combo_valid_q;
  logic        [FRAME_SLOTS-1:0][             1:0] combo_offset_q;
  logic        [FRAME_SLOTS-1:0][STORE_ADDR_W-1:0] combo_region_q;
  logic        [FRAME_SLOTS-1:0]                   combo_half_q;
  logic        [            1:0]                   last_slot_q;

  // Segment of PRG boundaries
  logic        [       RB_W-1:0]                   seg_start_q;
  logic        [       RB_W-1:0]                   seg_end_q;
  logic        [       RB_W-1:0]                   seg_next;

  // Noise walk
  logic        [  DMRS_RE_W-1:0]                   win_q;
  logic                                            self_q;
  logic                                            part_q;
  logic        [            9:0]                   windows_q;
  logic                                            win_fits;

  // Stream walk
  logic        [       SC_W-1:0]                   sc_q;
  logic        [            3:0]                   sc_in_rb_q;
  logic        [       RB_W-1:0]                   rb_q;
  logic        [            2:0]                   in_block_q;
  logic        [           10:0]                   block_q;
  logic        [            1:0]                   slot_q;
  logic        [            4:0]                   drain_q;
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
  logic        [       SC_W-1:0]                   out_sc_q;
  logic signed [           12:0]                   win_pairs;
  logic signed [           12:0]                   win_start;
  // The offset fits eight bits inside a window
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [           12:0]                   out_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  mac_op_t                                         op_d;
  logic                                            op_valid_d;

  assign desc = ctl_be_table[rec.idx].desc;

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
  always_ff @(posedge clk) begin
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

  // Take the window of the next frame
  assign frame_load = ((state_q == WK_NOISE_WAIT) && noise_done) ||
      ((state_q == WK_STREAM) && frame_go && (slot_q == 2'(FRAME_SLOTS - 1)));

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
  assign frame_go = (slot_q != 2'd0) || set_credit;

  // Build the next operation
  always_comb begin
    logic [4:0] self_tap;
    logic signed [7:0] x;
    row_sel_t sel;
    op_d = '0;
    op_valid_d = 1'b0;
    self_tap = '0;
    x = '0;
    sel = '0;
    if ((state_q == WK_NOISE) && win_fits) begin
      self_tap = 5'(noise_len_q >> 1) - 5'd1 + 5'(self_q);
      op_valid_d = 1'b1;
      op_d.noise = 1'b1;
      op_d.half = combo_half_q[0];
      op_d.base = combo_region_q[0] + STORE_ADDR_W'(win_q) + (part_q ? STORE_ADDR_W'(16) : '0);
      op_d.row = ROM_ADDR_W'({rec_q.wiener_set[2], noise_row_index(type2_q, noise_len_q)});
      op_d.reverse = self_q;
      op_d.length = noise_len_q;
      op_d.part = part_q;
      op_d.last_part = (noise_len_q <= 6'd16) || part_q;
      op_d.self_tap = self_tap;
      op_d.window_end = self_q && op_d.last_part;
    end else if ((state_q == WK_STREAM) && frame_go && combo_valid_q[slot_q]) begin
      x = 8'(out_offset) - signed'({6'b0, combo_offset_q[slot_q]}) * (type2_q ? 8'sd2 : 8'sd1);
      sel = interp_row_sel(type2_q, 4'(unsigned'(win_pairs)), x);
      op_valid_d = 1'b1;
      op_d.half = combo_half_q[slot_q];
      op_d.base = combo_region_q[slot_q] + STORE_ADDR_W'(unsigned'(win_start) << 1);
      op_d.row = {rec_q.wiener_set, sel.row[6:0]};
      op_d.reverse = sel.reverse;
      op_d.length = 6'(unsigned'(win_pairs) << 1);
      op_d.slot = slot_q;
      op_d.set_end = (slot_q == last_slot_q);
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
            state_q <= WK_STREAM;
            slot_q  <= '0;
          end
        end
        WK_STREAM: begin
          if (frame_go) begin
            slot_q <= slot_q + 1'b1;
            if ((slot_q == 2'(FRAME_SLOTS - 1)) && (out_sc_q == cfg_q.last_sc)) begin
              state_q <= WK_DRAIN;
              drain_q <= '0;
            end
          end
        end
        WK_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 5'(DRAIN_CYCLES)) begin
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
  assign set_issue = (state_q == WK_STREAM) && (slot_q == 2'd0) && set_credit;

  always_comb begin
    half_release = '0;
    if ((state_q == WK_DRAIN) && (drain_q == 5'(DRAIN_CYCLES))) begin
      if (rec_q.double_symbol) begin
        half_release = '1;
      end else begin
        half_release[rec_q.half] = 1'b1;
      end
    end
  end

  // Latch the occasion and its slot configuration
  always_ff @(posedge clk) begin
    if (rec_pop) begin
      logic type2;
      logic [2:0] layers;
      logic [1:0] count;
      logic [FRAME_SLOTS-1:0][1:0] groups;
      logic [FRAME_SLOTS-1:0] tds;
      logic [1:0] start_phase;
      logic [DMRS_RE_W-1:0] res;
      logic [5:0] full;
      logic [5:0] prg_res;
      type2 = (desc.mode.dmrs_type == DMRS_TYPE2);
      layers = (desc.mode.layers == '0) ? 3'd1 :
          ((desc.mode.layers > 3'd4) ? 3'd4 : desc.mode.layers);
      rec_q <= rec;
      type2_q <= type2;
      rb_count_q <= desc.alloc.rb_count;
      prg_q <= (desc.mode.prg_size == PRG_WB) ? 2'd2 : ((desc.mode.prg_size == PRG_4) ? 2'd1 :
          2'd0);
      per_rb_q <= type2 ? 4'd4 : 4'd6;
      pair_span_q <= type2 ? 4'd6 : 4'd4;
      pairs_per_rb_q <= type2 ? 3'd2 : 3'd3;
      start_phase = desc.alloc.rb_start[1:0] + 2'(unsigned'(desc.dmrs_ref.ref_rb));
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
        port = desc.dmrs.port[v];
        if (!type2) begin
          group = {1'b0, port[1]};
          td = port[2];
        end else begin
          td = (port >= 4'd6);
          group = td ? 2'((port - 4'd6) >> 1) : 2'(port >> 1);
        end
        found = 1'b0;
        slot  = count;
        for (int unsigned c = 0; c < FRAME_SLOTS; c++) begin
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
            combo_half_q[count] <= rec.double_symbol ? td : rec.half;
            last_slot_q <= count;
            count = count + 1'b1;
          end
        end else begin
          cfg_q.layer_slot[v] <= '0;
          cfg_q.layer_fd[v]   <= 1'b0;
        end
      end

      // Noise window length
      res  = DMRS_RE_W'(desc.alloc.rb_count) * (type2 ? DMRS_RE_W'(3'd4) : DMRS_RE_W'(3'd6));
      full = type2 ? 6'd32 : 6'd16;
      case (desc.mode.prg_size)
        PRG_2:   prg_res = type2 ? 6'd8 : 6'd12;
        PRG_4:   prg_res = type2 ? 6'd16 : 6'd24;
        PRG_WB:  prg_res = 6'd32;
        default: prg_res = 6'd32;
      endcase
      if (prg_res < full) begin
        full = prg_res;
      end
      noise_len_q <= (res < DMRS_RE_W'(full)) ? 6'(res) : full;

      cfg_q.idx <= rec.idx;
      cfg_q.group <= rec.occ;
      cfg_q.double_symbol <= rec.double_symbol;
      cfg_q.layers <= layers;
      cfg_q.last_sc <= SC_W'(desc.alloc.rb_count * SC_PER_RB) - 1'b1;
      case (desc.mode.cdm_no_data)
        2'd1: cfg_q.kappa <= KAPPA_1;
        2'd3: cfg_q.kappa <= KAPPA_3;
        default: cfg_q.kappa <= KAPPA_2;
      endcase
      cfg_q.theta <= rec.theta;
      cfg_q.h_shift <= rec.peak_bits + 5'd2;
      cfg_q.h_exp <= rec.exponent + exp_t'(rec.peak_bits) - 8'sd14 -
          (rec.double_symbol ? 8'sd1 : 8'sd0);
      cfg_q.store_exp <= rec.exponent;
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
    end else if ((state_q == WK_NOISE_WAIT) && !noise_done) begin
      seg_start_q <= '0;
      seg_end_q <= first_end(prg_q, prg_phase_q, rb_count_q);
      sc_q <= '0;
      sc_in_rb_q <= '0;
      rb_q <= '0;
      in_block_q <= '0;
      block_q <= '0;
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
    op <= op_d;
  end

  assign cfg = cfg_q;
  assign cfg_rec = rec_q;

endmodule
