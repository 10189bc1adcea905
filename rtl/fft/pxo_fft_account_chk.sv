// FFT sample accounting

module pxo_fft_account_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    // Only the size of the carrier is needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta,

    input logic          fft_reb_valid,
    input fft_reb_beat_t fft_reb_beat,
    input logic          fft_reb_done_valid,
    input fft_reb_done_t fft_reb_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned N_BIN = FFT_MAX / 2;
  localparam int unsigned BEATS_W = BIN_W + ANT_W + 1;

  typedef struct packed {
    abs_slot_t        abs_slot;
    logic [SYM_W-1:0] sym;
  } sym_id_t;

  logic                             out_of_reset_q;
  logic    [        1:0]            since_reset_q;
  logic                             checking;
  logic    [    BIN_W:0]            half_fft;

  // Symbols between their first input beat and their done record, oldest first
  sym_id_t [        1:0]            open_q;
  logic    [        1:0]            open_count_q;
  logic                             in_start;
  sym_id_t                          in_id;
  sym_id_t                          beat_id;
  sym_id_t                          done_id;

  // Bins of the oldest symbol seen so far, and one watched bin, free at the start
  logic    [  N_ANT-1:0][N_BIN-1:0] bin_seen_q;
  logic    [BEATS_W-1:0]            beats_q;
  logic    [  ANT_W-1:0]            watch_ant;
  logic    [  BIN_W-1:0]            watch_bin;
  logic    [        1:0]            watch_bin_hits_q;
  logic                             watch_bin_hit;
  logic                             beat_open;

  // Exponent of the beats since the last done record
  exp_t                             exp_q;
  logic                             exp_open_q;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Count the cycles since reset up to three
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 2'd3) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  assign checking = out_of_reset_q && !ctl_dp_clear;
  assign half_fft = (BIN_W + 1)'(pxo_fft_len(ctl_carrier_cfg.fft_size) >> 1);

  // Follow the symbols into and out of the FFT
  assign in_start = fram_fft_valid && fram_fft_beat.first && (fram_fft_beat.ant == '0);
  assign in_id = '{abs_slot: fram_fft_meta.abs_slot, sym: fram_fft_meta.sym};
  assign beat_id = '{abs_slot: fft_reb_beat.abs_slot, sym: fft_reb_beat.sym};
  assign done_id = '{abs_slot: fft_reb_done.abs_slot, sym: fft_reb_done.sym};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      open_count_q <= '0;
    end else if (ctl_dp_clear) begin
      open_count_q <= '0;
    end else begin
      if (fft_reb_done_valid && !in_start) begin
        open_q[0]    <= open_q[1];
        open_count_q <= open_count_q - 1'b1;
      end else if (in_start && !fft_reb_done_valid) begin
        open_q[open_count_q[0]] <= in_id;
        open_count_q            <= open_count_q + 1'b1;
      end else if (in_start && fft_reb_done_valid) begin
        open_q[0] <= (open_count_q == 2'd1) ? in_id : open_q[1];
        open_q[1] <= in_id;
      end
    end
  end

  // Mark the bins of the oldest symbol
  assign watch_bin_hit = fft_reb_valid && (fft_reb_beat.ant == watch_ant) &&
      (fft_reb_beat.bin == watch_bin);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_seen_q       <= '0;
      beats_q          <= '0;
      watch_bin_hits_q <= '0;
    end else if (ctl_dp_clear) begin
      bin_seen_q       <= '0;
      beats_q          <= '0;
      watch_bin_hits_q <= '0;
    end else if (fft_reb_done_valid) begin
      bin_seen_q       <= '0;
      beats_q          <= BEATS_W'(fft_reb_valid);
      watch_bin_hits_q <= 2'(watch_bin_hit);
      if (fft_reb_valid) begin
        bin_seen_q[fft_reb_beat.ant][fft_reb_beat.bin] <= 1'b1;
      end
    end else if (fft_reb_valid) begin
      bin_seen_q[fft_reb_beat.ant][fft_reb_beat.bin] <= 1'b1;
      beats_q <= beats_q + 1'b1;
      watch_bin_hits_q <= watch_bin_hits_q + 2'(watch_bin_hit && (watch_bin_hits_q != 2'd3));
    end
  end

  // Keep the exponent of the oldest symbol's beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_q      <= '0;
      exp_open_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      exp_open_q <= 1'b0;
    end else if (fft_reb_valid) begin
      exp_q      <= fft_reb_beat.exponent;
      exp_open_q <= 1'b1;
    end else if (fft_reb_done_valid) begin
      exp_open_q <= 1'b0;
    end
  end

  // Choose the watched bin freely at the start and keep it
  always_ff @(posedge clk) begin
    watch_ant <= watch_ant;
    watch_bin <= watch_bin;
  end

  // Every output beat and done record belongs to the oldest symbol that entered the FFT and
  // has not left. The next symbol's first beat may come in the cycle of a done record.
  assign beat_open = fft_reb_done_valid ? (open_count_q == 2'd2) && (beat_id == open_q[1]) :
      (open_count_q != '0) && (beat_id == open_q[0]);

  f_beat_symbol :
  assert property (@(posedge clk) !checking || !fft_reb_valid || beat_open);
  f_done_symbol :
  assert property (@(posedge clk) !checking || !fft_reb_done_valid ||
      ((open_count_q != '0) && (done_id == open_q[0])));

  // Nothing leaves in the first three cycles after reset, and every bin is below N/2
  f_quiet :
  assert property (@(posedge clk) (since_reset_q == 2'd3) || !(fft_reb_valid || fft_reb_done_valid));
  f_bin_range :
  assert property (@(posedge clk)
      !checking || !fft_reb_valid || ((BIN_W + 1)'(fft_reb_beat.bin) < half_fft));

  // Each bin of each antenna leaves the FFT exactly once per symbol
  f_bin_once :
  assert property (@(posedge clk) !checking || !watch_bin_hit || fft_reb_done_valid ||
      (watch_bin_hits_q == '0));
  f_bin_all :
  assert property (@(posedge clk) !checking || !fft_reb_done_valid ||
      ((BIN_W + 1)'(watch_bin) >= half_fft) || (watch_bin_hits_q == 2'd1));

  // Every beat and the done record of a symbol carry one exponent
  f_beat_exponent :
  assert property (@(posedge clk) !checking || !fft_reb_valid || fft_reb_done_valid ||
      !exp_open_q || (fft_reb_beat.exponent == exp_q));
  f_done_exponent :
  assert property (@(posedge clk) !checking || !fft_reb_done_valid ||
      (exp_open_q && (fft_reb_done.exponent == exp_q)));

  // Concurrent forms over every bin
`ifndef FORMAL

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_reset_q != 2'd3) |-> !fft_reb_valid && !fft_reb_done_valid);
  a_beat_exponent :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_valid && !fft_reb_done_valid && exp_open_q |-> fft_reb_beat.exponent == exp_q);
  a_done_exponent :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_done_valid |-> exp_open_q && (fft_reb_done.exponent == exp_q));
  a_beat_symbol :
  assert property (@(posedge clk) disable iff (!checking) fft_reb_valid |-> beat_open);
  a_done_symbol :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_done_valid |-> (open_count_q != '0) && (done_id == open_q[0]));
  a_bin_once :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_valid |-> (fft_reb_done_valid || !bin_seen_q[fft_reb_beat.ant][fft_reb_beat.bin]) &&
      ((BIN_W + 1)'(fft_reb_beat.bin) < half_fft));
  a_bin_all :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_done_valid |-> beats_q == BEATS_W'(N_ANT) * BEATS_W'(half_fft));

`endif

endmodule
