// FFT checker

module pxo_fft_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    // Rules here cover the size, the order and the counts, not every field.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta,

    input logic          fft_reb_valid,
    input fft_reb_beat_t fft_reb_beat,
    input logic          fft_reb_done_valid,
    input fft_reb_done_t fft_reb_done,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic fft_ctl_busy
);

  localparam int unsigned HISTORY = 4096;
  localparam int unsigned HIST_W = $clog2(HISTORY);

  // Cycles from an input beat to its output beat, per FFT size
  localparam int unsigned LATENCY[4] = '{293, 551, 1069, 2095};

  typedef struct packed {
    logic             valid;
    logic [ANT_W-1:0] ant;
    logic [BIN_W-1:0] idx;
  } history_t;

  logic      [   BIN_W-1:0] half_last;
  logic      [   BIN_W-1:0] in_count_q;
  logic                     in_busy_q;
  logic      [   BIN_W-1:0] out_count_q;
  logic                     out_busy_q;
  logic      [        15:0] in_flight_q;
  logic      [         1:0] symbols_q;
  logic                     in_sym_start;
  logic                     in_sym_end;
  logic      [  HIST_W-1:0] hist_ptr_q;
  logic      [    HIST_W:0] settle_q;
  history_t                 history_q      [HISTORY];
  history_t                 expected;
  logic      [   BIN_W-1:0] expected_bin;
  logic      [  HIST_W-1:0] latency;
  logic      [SAMPLE_W-2:0] peak_q;
  logic      [ENERGY_W-1:0] energy_q;
  logic      [SAMPLE_W-2:0] peak_total;
  logic      [ENERGY_W-1:0] energy_total;
  logic      [SAMPLE_W-1:0] beat_peak;
  logic      [ENERGY_W-1:0] beat_energy;
  exp_t                     out_exponent_q;
  fft_size_e                size_q;
  logic                     settled;

  assign half_last = BIN_W'((pxo_fft_len(ctl_carrier_cfg.fft_size) >> 1) - 13'd1);
  assign latency = HIST_W'(LATENCY[ctl_carrier_cfg.fft_size]);
  assign in_sym_start = fram_fft_valid && !in_busy_q && (fram_fft_beat.ant == '0);
  assign in_sym_end = fram_fft_valid && fram_fft_beat.last
      && (fram_fft_beat.ant == ANT_W'(N_ANT - 1));

  // Count the beats of the open input and output antennas
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q  <= '0;
      in_busy_q   <= 1'b0;
      out_count_q <= '0;
      out_busy_q  <= 1'b0;
    end else if (ctl_dp_clear) begin
      in_count_q  <= '0;
      in_busy_q   <= 1'b0;
      out_count_q <= '0;
      out_busy_q  <= 1'b0;
    end else begin
      if (fram_fft_valid) begin
        in_count_q <= (in_count_q == half_last) ? '0 : in_count_q + 1'b1;
        in_busy_q  <= in_count_q != half_last;
      end
      if (fft_reb_valid) begin
        out_count_q <= (out_count_q == half_last) ? '0 : out_count_q + 1'b1;
        out_busy_q  <= out_count_q != half_last;
      end
    end
  end

  // Track beats and symbols in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      symbols_q   <= '0;
    end else if (ctl_dp_clear) begin
      in_flight_q <= '0;
      symbols_q   <= '0;
    end else begin
      in_flight_q <= in_flight_q + 16'(fram_fft_valid) - 16'(fft_reb_valid);
      symbols_q   <= symbols_q + 2'(in_sym_start) - 2'(fft_reb_done_valid);
    end
  end

  // Keep the input history for the latency check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_ptr_q <= '0;
      settle_q   <= '0;
    end else begin
      hist_ptr_q <= hist_ptr_q + 1'b1;
      size_q     <= ctl_carrier_cfg.fft_size;
      if (ctl_dp_clear || (size_q != ctl_carrier_cfg.fft_size)) begin
        settle_q <= '0;
      end else if (settle_q != (HIST_W + 1)'(HISTORY)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    history_q[hist_ptr_q] <= '{valid: fram_fft_valid, ant: fram_fft_beat.ant, idx: in_count_q};
  end

  assign expected = history_q[hist_ptr_q-latency];
  assign settled  = (settle_q > (HIST_W + 1)'(latency)) && (size_q == ctl_carrier_cfg.fft_size);
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < BIN_W; bit_index++) begin
      expected_bin[bit_index] = expected.idx[BIN_W-1-bit_index];
    end
    expected_bin = expected_bin >> (2'(FFT_4096) - 2'(ctl_carrier_cfg.fft_size));
  end

  // Measure the peak and energy of the symbol streaming in
  always_comb begin
    beat_peak   = '0;
    beat_energy = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic [SAMPLE_W-1:0] mag_re;
      logic [SAMPLE_W-1:0] mag_im;
      mag_re = $unsigned(fram_fft_beat.sample[lane].re < 0 ? -fram_fft_beat.sample[lane].re
                                                            : fram_fft_beat.sample[lane].re);
      mag_im = $unsigned(fram_fft_beat.sample[lane].im < 0 ? -fram_fft_beat.sample[lane].im
                                                            : fram_fft_beat.sample[lane].im);
      beat_peak = (mag_re > beat_peak) ? mag_re : beat_peak;
      beat_peak = (mag_im > beat_peak) ? mag_im : beat_peak;
      beat_energy = beat_energy + ENERGY_W'(mag_re) * ENERGY_W'(mag_re)
          + ENERGY_W'(mag_im) * ENERGY_W'(mag_im);
    end
  end

  assign peak_total = (in_sym_start || (beat_peak[SAMPLE_W-2:0] > peak_q))
      ? beat_peak[SAMPLE_W-2:0] : peak_q;
  assign energy_total = (in_sym_start ? '0 : energy_q) + beat_energy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q   <= '0;
      energy_q <= '0;
    end else if (fram_fft_valid) begin
      peak_q   <= peak_total;
      energy_q <= energy_total;
    end
  end

  // Hold the exponent of the symbol streaming out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_exponent_q <= '0;
    end else if (fft_reb_valid) begin
      out_exponent_q <= fft_reb_beat.exponent;
    end
  end

  // Input beats of an antenna are consecutive
  property p_in_no_gap;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) in_busy_q |-> fram_fft_valid;
  endproperty
  a_in_no_gap :
  assume property (p_in_no_gap);

  // First and last mark the antenna boundaries
  property p_in_marks;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fram_fft_valid |-> (fram_fft_beat.first == !in_busy_q)
                      && (fram_fft_beat.last == (in_count_q == half_last));
  endproperty
  a_in_marks :
  assume property (p_in_marks);

  // Antennas arrive in the order 0 to 3
  property p_in_ant_order;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) fram_fft_valid && in_busy_q |-> $stable(
        fram_fft_beat.ant
    );
  endproperty
  a_in_ant_order :
  assume property (p_in_ant_order);

  // Size holds while beats are in flight
  property p_size_stable;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      (in_flight_q != '0) || fram_fft_valid |-> $stable(
        ctl_carrier_cfg.fft_size
    );
  endproperty
  a_size_stable :
  assume property (p_size_stable);

  // Metadata holds for the symbol and matches its samples
  property p_meta_stable;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) fram_fft_valid && !in_sym_start |-> $stable(
        fram_fft_meta
    );
  endproperty
  a_meta_stable :
  assume property (p_meta_stable);

  property p_meta_match;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      in_sym_end |-> (fram_fft_meta.peak == peak_total) && (fram_fft_meta.energy == energy_total);
  endproperty
  a_meta_match :
  assume property (p_meta_match);

  // Every beat leaves after the fixed latency, in bit-reversed order
  property p_latency;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      settled |-> (fft_reb_valid == expected.valid);
  endproperty
  a_latency :
  assert property (p_latency);

  property p_out_order;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fft_reb_valid && settled
      |-> (fft_reb_beat.ant == expected.ant) && (fft_reb_beat.bin == expected_bin);
  endproperty
  a_out_order :
  assert property (p_out_order);

  // Output beats of an antenna are consecutive
  property p_out_no_gap;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) out_busy_q |-> fft_reb_valid;
  endproperty
  a_out_no_gap :
  assert property (p_out_no_gap);

  // One exponent for the whole symbol
  property p_out_exponent;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fft_reb_valid && (out_busy_q || (fft_reb_beat.ant != '0))
      |-> fft_reb_beat.exponent == out_exponent_q;
  endproperty
  a_out_exponent :
  assert property (p_out_exponent);

  // At most two symbols in flight, so the two records suffice
  property p_symbols;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) symbols_q <= 2'd2;
  endproperty
  a_symbols :
  assert property (p_symbols);

  // Busy while a symbol is in flight, and whenever a beat is
  property p_busy;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) fft_ctl_busy == (symbols_q != '0);
  endproperty
  a_busy :
  assert property (p_busy);

  property p_busy_beats;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) (in_flight_q != '0) |-> fft_ctl_busy;
  endproperty
  a_busy_beats :
  assert property (p_busy_beats);

  // Done follows the last beat of antenna 3
  property p_done_after_beat;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) fft_reb_done_valid |-> $past(
        fft_reb_valid
    ) && ($past(
        fft_reb_beat.ant
    ) == ANT_W'(N_ANT - 1)) && !out_busy_q && ($past(
        fft_reb_beat.exponent
    ) == fft_reb_done.exponent);
  endproperty
  a_done_after_beat :
  assert property (p_done_after_beat);

  property p_done_present;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fft_reb_valid && (fft_reb_beat.ant == ANT_W'(N_ANT - 1)) && (out_count_q == half_last)
      |=> fft_reb_done_valid;
  endproperty
  a_done_present :
  assert property (p_done_present);

  // The count cannot exceed the REs of a symbol
  property p_done_count;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fft_reb_done_valid |-> 32'(fft_reb_done.sat_count) <= 4 * 32'(pxo_fft_len(
        ctl_carrier_cfg.fft_size
    ));
  endproperty
  a_done_count :
  assert property (p_done_count);

endmodule
