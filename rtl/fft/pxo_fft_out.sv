// FFT output scaling and saturation count

module pxo_fft_out
  import pxo_pkg::*;
  import pxo_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  clear,
    input logic      [BIN_W-1:0] half_last,
    input fft_size_e             fft_size,

    input fft_ctl_t                        last_ctl,
    input logic           [1:0][MAX_W-1:0] last_re,
    input logic           [1:0][MAX_W-1:0] last_im,
    input fft_rec_table_t                  rec_table,

    output logic          fft_reb_valid,
    output fft_reb_beat_t fft_reb_beat,
    output logic          fft_reb_done_valid,
    output fft_reb_done_t fft_reb_done
);

  localparam int unsigned HALF_W = MAX_W + 1;
  localparam logic signed [RE_W-1:0] SAT_LIMIT = $signed(RE_W'((1 << (RE_W - 1)) - 1));

  typedef logic signed [HALF_W-1:0] half_t;

  fft_sym_rec_t             rec;
  half_t        [      1:0] half_re;
  half_t        [      1:0] half_im;
  half_t        [      1:0] half_re_q;
  half_t        [      1:0] half_im_q;
  logic                     half_valid_q;
  logic         [BIN_W-1:0] half_idx_q;
  logic         [ANT_W-1:0] half_ant_q;
  abs_slot_t                half_slot_q;
  logic         [SYM_W-1:0] half_sym_q;
  exp_t                     half_exp_q;
  logic         [BIN_W-1:0] bin;
  cplx_re_t     [      1:0] re_sat;
  logic         [      1:0] re_clipped;
  logic                     beat_last;
  logic                     beat_last_q;
  logic         [SAT_W-1:0] count_base;
  logic         [SAT_W-1:0] count_q;

  // Round half up and saturate one component
  function automatic logic signed [RE_W-1:0] round_sat(input half_t value, output logic clipped);
    half_t rounded;
    rounded = (value + half_t'(1)) >>> 1;
    clipped = 1'b1;
    if (rounded > half_t'(SAT_LIMIT)) begin
      return SAT_LIMIT;
    end
    if (rounded < -half_t'(SAT_LIMIT)) begin
      return -SAT_LIMIT;
    end
    clipped = 1'b0;
    return RE_W'(rounded);
  endfunction

  // Select the record of the beat's symbol
  assign rec = rec_table[last_ctl.tag];

  // Shift right by one bit less than the symbol's shift. The bias is added after the register,
  // and the extra low bit makes the same two steps exact for a shift of zero.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      half_re[lane] = $signed({last_re[lane], 1'b0}) >>> rec.shift;
      half_im[lane] = $signed({last_im[lane], 1'b0}) >>> rec.shift;
    end
  end

  // Register the pair with its labels
  always_ff @(posedge clk) begin
    if (last_ctl.valid) begin
      half_re_q   <= half_re;
      half_im_q   <= half_im;
      half_idx_q  <= last_ctl.idx;
      half_ant_q  <= last_ctl.ant;
      half_slot_q <= rec.abs_slot;
      half_sym_q  <= rec.sym;
      half_exp_q  <= rec.exponent;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
    end else if (clear) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= last_ctl.valid;
    end
  end

  // Finish the rounding and saturate
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic clipped_re;
      logic clipped_im;
      re_sat[lane].re  = round_sat(half_re_q[lane], clipped_re);
      re_sat[lane].im  = round_sat(half_im_q[lane], clipped_im);
      re_clipped[lane] = clipped_re || clipped_im;
    end
  end

  // Reverse the beat index into the bin number
  always_comb begin
    logic [BIN_W-1:0] reversed;
    for (int unsigned bit_index = 0; bit_index < BIN_W; bit_index++) begin
      reversed[bit_index] = half_idx_q[BIN_W-1-bit_index];
    end
    bin = reversed >> (2'(FFT_4096) - 2'(fft_size));
  end

  // Flag the last beat of antenna 3
  assign beat_last = half_valid_q && (half_ant_q == ANT_W'(N_ANT - 1)) && (half_idx_q == half_last);
  assign count_base = (fft_reb_valid && beat_last_q) ? '0 : count_q;

  // Register the output beat
  always_ff @(posedge clk) begin
    if (half_valid_q) begin
      fft_reb_beat.abs_slot <= half_slot_q;
      fft_reb_beat.sym      <= half_sym_q;
      fft_reb_beat.ant      <= half_ant_q;
      fft_reb_beat.bin      <= bin;
      fft_reb_beat.exponent <= half_exp_q;
      fft_reb_beat.re       <= re_sat;
    end
  end

  // Count saturated REs of the symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_reb_valid <= 1'b0;
      beat_last_q   <= 1'b0;
      count_q       <= '0;
    end else if (clear) begin
      fft_reb_valid <= 1'b0;
      beat_last_q   <= 1'b0;
      count_q       <= '0;
    end else begin
      fft_reb_valid <= half_valid_q;
      beat_last_q   <= beat_last;
      if (half_valid_q) begin
        count_q <= count_base + SAT_W'(re_clipped[0]) + SAT_W'(re_clipped[1]);
      end else begin
        count_q <= count_base;
      end
    end
  end

  // Close the symbol one cycle after its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_reb_done_valid <= 1'b0;
      fft_reb_done       <= '0;
    end else if (clear) begin
      fft_reb_done_valid <= 1'b0;
      fft_reb_done       <= '0;
    end else begin
      fft_reb_done_valid <= fft_reb_valid && beat_last_q;
      if (fft_reb_valid && beat_last_q) begin
        fft_reb_done.abs_slot  <= fft_reb_beat.abs_slot;
        fft_reb_done.sym       <= fft_reb_beat.sym;
        fft_reb_done.exponent  <= fft_reb_beat.exponent;
        fft_reb_done.sat_count <= count_q;
      end
    end
  end

endmodule
