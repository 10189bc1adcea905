// FFT input normalization and block exponent

module pxo_fft_norm
  import pxo_pkg::*;
  import pxo_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             clear,
    input logic [BIN_W-1:0] half_last,

    input logic           fram_fft_valid,
    // Beats are counted, and the checker ties first and last to the count.
    /* verilator lint_off UNUSEDSIGNAL */
    input fram_fft_beat_t fram_fft_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input fram_sym_meta_t fram_fft_meta,

    output fft_ctl_t                 norm_ctl,
    output logic     [1:0][IN_W-1:0] norm_re,
    output logic     [1:0][IN_W-1:0] norm_im,

    output fft_rec_table_t rec_table
);

  localparam int unsigned WIDE_W = IN_W + PEAK_W;
  localparam logic signed [WIDE_W-1:0] WIDE_LIMIT = $signed(WIDE_W'((1 << (IN_W - 1)) - 1));
  localparam logic signed [POS_W:0] LEVEL_POS_S = $signed((POS_W + 1)'(LEVEL_POS));
  localparam logic signed [POS_W:0] SHIFT_MAX_S = $signed((POS_W + 1)'(SHIFT_MAX));

  logic           [  BIN_W-1:0] count_q;
  logic                         tag_q;
  logic                         sym_start;
  logic                         beat_tag;
  fft_ctl_t                     in_ctl;
  fft_ctl_t       [        1:0] ctl_q;
  cplx16_t        [        1:0] raw_q1;
  cplx16_t        [        1:0] raw_q2;
  fram_sym_meta_t               meta_q;
  logic                         meta_tag_q;
  logic           [        1:0] rec_pending_q;
  logic           [  POS_W-1:0] energy_pos_q;
  logic           [SHIFT_W-1:0] shift_in_q;
  logic signed    [    POS_W:0] level_shift;
  logic signed    [    POS_W:0] out_shift;
  logic           [SHIFT_W-1:0] out_shift_sat;
  exp_t                         sym_exponent;

  // Leading-one position, zero for a zero value
  function automatic logic [POS_W-1:0] lead_one(input logic [ENERGY_W-1:0] value);
    logic [POS_W-1:0] pos;
    pos = '0;
    for (int unsigned bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (value[bit_index]) begin
        pos = POS_W'(bit_index);
      end
    end
    return pos;
  endfunction

  // Shift a component left and saturate it
  function automatic logic signed [IN_W-1:0] normalize(input logic signed [IN_W-1:0] value,
                                                       input logic [SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'(value) <<< shift;
    if (wide > WIDE_LIMIT) begin
      return IN_W'(WIDE_LIMIT);
    end
    if (wide < -WIDE_LIMIT) begin
      return IN_W'(-WIDE_LIMIT);
    end
    return IN_W'(wide);
  endfunction

  // Count the beats of each antenna
  assign sym_start = fram_fft_valid && (count_q == '0) && (fram_fft_beat.ant == '0);
  assign beat_tag  = sym_start ? !tag_q : tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      tag_q   <= 1'b0;
    end else if (clear) begin
      count_q <= '0;
      tag_q   <= 1'b0;
    end else if (fram_fft_valid) begin
      count_q <= (count_q == half_last) ? '0 : count_q + 1'b1;
      tag_q   <= beat_tag;
    end
  end

  assign in_ctl = '{valid: fram_fft_valid, idx: count_q, ant: fram_fft_beat.ant, tag: beat_tag};

  // Carry the control for three cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q    <= '0;
      norm_ctl <= '0;
    end else if (clear) begin
      ctl_q    <= '0;
      norm_ctl <= '0;
    end else begin
      if (in_ctl.valid) begin
        ctl_q[0] <= in_ctl;
      end else begin
        ctl_q[0].valid <= 1'b0;
      end
      if (ctl_q[0].valid) begin
        ctl_q[1] <= ctl_q[0];
      end else begin
        ctl_q[1].valid <= 1'b0;
      end
      if (ctl_q[1].valid) begin
        norm_ctl <= ctl_q[1];
      end else begin
        norm_ctl.valid <= 1'b0;
      end
    end
  end

  // Delay the samples until their shift is known
  always_ff @(posedge clk) begin
    if (fram_fft_valid) begin
      raw_q1 <= fram_fft_beat.sample;
    end
    if (ctl_q[0].valid) begin
      raw_q2 <= raw_q1;
    end
  end

  // Capture the metadata on the first beat of a symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q        <= '0;
      meta_tag_q    <= 1'b0;
      rec_pending_q <= '0;
    end else if (clear) begin
      meta_q        <= '0;
      meta_tag_q    <= 1'b0;
      rec_pending_q <= '0;
    end else begin
      rec_pending_q <= {rec_pending_q[0], sym_start};
      if (sym_start) begin
        meta_q     <= fram_fft_meta;
        meta_tag_q <= beat_tag;
      end
    end
  end

  // Find the leading ones of peak and energy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_pos_q <= '0;
      shift_in_q   <= '0;
    end else if (clear) begin
      energy_pos_q <= '0;
      shift_in_q   <= '0;
    end else if (rec_pending_q[0]) begin
      energy_pos_q <= lead_one(meta_q.energy);
      shift_in_q   <= SHIFT_W'(PEAK_W - 1) - SHIFT_W'(lead_one(ENERGY_W'(meta_q.peak)));
    end
  end

  // Normalize the samples
  always_ff @(posedge clk) begin
    if (ctl_q[1].valid) begin
      for (int lane = 0; lane < 2; lane++) begin
        norm_re[lane] <= $unsigned(normalize(raw_q2[lane].re, shift_in_q));
        norm_im[lane] <= $unsigned(normalize(raw_q2[lane].im, shift_in_q));
      end
    end
  end

  // Choose the output shift from the energy, then the exponent
  assign level_shift = ($signed({1'b0, energy_pos_q}) - LEVEL_POS_S) >>> 1;
  assign out_shift   = level_shift + $signed((POS_W + 1)'(shift_in_q));

  always_comb begin
    if (out_shift < 0) begin
      out_shift_sat = '0;
    end else if (out_shift > SHIFT_MAX_S) begin
      out_shift_sat = SHIFT_W'(SHIFT_MAX);
    end else begin
      out_shift_sat = SHIFT_W'($unsigned(out_shift));
    end
  end

  assign sym_exponent = $signed(EXP_W'(out_shift_sat) - EXP_W'(shift_in_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_table <= '0;
    end else if (clear) begin
      rec_table <= '0;
    end else if (rec_pending_q[1]) begin
      rec_table[meta_tag_q].abs_slot <= meta_q.abs_slot;
      rec_table[meta_tag_q].sym      <= meta_q.sym;
      rec_table[meta_tag_q].exponent <= sym_exponent;
      rec_table[meta_tag_q].shift    <= out_shift_sat;
    end
  end

endmodule
