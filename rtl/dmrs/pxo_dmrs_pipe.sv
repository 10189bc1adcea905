// DMRS extraction and despreading pipe

module pxo_dmrs_pipe
  import pxo_pkg::*;
  import pxo_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          clear,
    input dmrs_occ_cfg_t cfg,
    input logic          first_pending,

    input logic           rd_accept,
    input dmrs_read_tag_t walk_tag,
    input logic           reb_dmrs_rd_valid,
    input re_vec_t        reb_dmrs_rd_data,

    output logic             fifo_push,
    output dmrs_chest_beat_t fifo_push_beat,
    output logic             pipe_done,
    output logic             td1_pending_q
);

  localparam int unsigned Z_W = RE_W + 1;
  localparam logic signed [Z_W+1:0] SAT_LIMIT = (Z_W + 2)'((1 << (RE_W - 1)) - 1);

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

  // Saturate to a resource element component
  function automatic logic signed [RE_W-1:0] sat_re(input logic signed [Z_W+1:0] value);
    if (value > SAT_LIMIT) begin
      return RE_W'(SAT_LIMIT);
    end
    if (value < -SAT_LIMIT) begin
      return RE_W'(-SAT_LIMIT);
    end
    return signed'(value[RE_W-1:0]);
  endfunction

  dmrs_read_tag_t   [REB_RD_LAT-1:0] tag_pipe_q;
  logic             [REB_RD_LAT-1:0] tag_valid_q;
  logic                              s3_emit;
  logic                              s1_valid_q;
  dmrs_read_tag_t                    s1_tag_q;
  re_vec_t                           s1_y_q;
  logic                              s2_valid_q;
  dmrs_read_tag_t                    s2_tag_q;
  re_vec_t                           s2_y_q;
  logic                              s3_valid_q;
  emit_tag_t                         s3_tag_q;
  cplx_z_t          [     N_ANT-1:0] s3_z_q;
  cplx_z_t          [     N_ANT-1:0] z_first_q;
  dmrs_chest_beat_t                  td1_beat_q;
  dmrs_chest_beat_t                  sum_beat;
  dmrs_chest_beat_t                  diff_beat;

  // Carry each read's tag to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
    end else if (clear) begin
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
      shift = (cfg.dmrs_double && s1_tag_q.second) ? cfg.shift_b : (cfg.dmrs_double ? cfg.shift_a : '0);
      s2_tag_q <= s1_tag_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        s2_y_q[a].re <= RE_W'(rnd_shift((Z_W + 2)'(s1_y_q[a].re), shift));
        s2_y_q[a].im <= RE_W'(rnd_shift((Z_W + 2)'(s1_y_q[a].im), shift));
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
  assign pipe_done = s3_valid_q;
  assign s3_emit   = s3_valid_q && (s3_tag_q.emit_td0 || s3_tag_q.emit_td1);

  always_comb begin
    sum_beat.idx = cfg.idx;
    sum_beat.occ = cfg.occ;
    sum_beat.first = first_pending;
    sum_beat.group = s3_tag_q.group;
    sum_beat.re = s3_tag_q.re;
    sum_beat.exponent = cfg.exponent;
    sum_beat.td = 1'b0;
    sum_beat.last = s3_tag_q.last && !s3_tag_q.emit_td1;
    diff_beat.idx = cfg.idx;
    diff_beat.occ = cfg.occ;
    diff_beat.first = first_pending;
    diff_beat.group = s3_tag_q.group;
    diff_beat.re = s3_tag_q.re;
    diff_beat.exponent = cfg.exponent;
    diff_beat.td = 1'b1;
    diff_beat.last = s3_tag_q.last;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (cfg.dmrs_double) begin
        sum_beat.ls[a].re = sat_re(
            rnd_shift((Z_W + 2)'(z_first_q[a].re) + (Z_W + 2)'(s3_z_q[a].re), SHIFT_W'(1'b1)));
        sum_beat.ls[a].im = sat_re(
            rnd_shift((Z_W + 2)'(z_first_q[a].im) + (Z_W + 2)'(s3_z_q[a].im), SHIFT_W'(1'b1)));
      end else begin
        sum_beat.ls[a].re = sat_re((Z_W + 2)'(s3_z_q[a].re));
        sum_beat.ls[a].im = sat_re((Z_W + 2)'(s3_z_q[a].im));
      end
      diff_beat.ls[a].re =
          sat_re(rnd_shift((Z_W + 2)'(z_first_q[a].re) - (Z_W + 2)'(s3_z_q[a].re), SHIFT_W'(1'b1)));
      diff_beat.ls[a].im =
          sat_re(rnd_shift((Z_W + 2)'(z_first_q[a].im) - (Z_W + 2)'(s3_z_q[a].im), SHIFT_W'(1'b1)));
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
    end else if (clear) begin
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

  // The walk uses the rest of the slot configuration
  logic unused_cfg;
  assign unused_cfg = ^{cfg.dmrs_type, cfg.rb_count, cfg.rb_start, cfg.abs_slot, cfg.combo_used,
                        cfg.pos_mask, cfg.sym_a, cfg.sym_b};

endmodule
