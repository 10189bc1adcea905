// Sample accounting from the framer's stream to the resource-element buffer

module pxo_fft_reb_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    // Only the sizes of the carrier are needed here.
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

    input logic                           reb_wr_valid,
    input reb_pos_t                       reb_wr_pos,
    input logic     [ANT_W-1:0]           reb_wr_ant,
    input logic     [      1:0]           reb_wr_half_en,
    input logic     [      1:0][SC_W-1:0] reb_wr_addr,
    input logic                           reb_done_valid,
    input reb_pos_t                       reb_done_pos
);

  localparam int unsigned HALF_LOWER = 0;
  localparam int unsigned HALF_UPPER = 1;
  localparam int unsigned N_BIN = FFT_MAX / 2;
  localparam int unsigned BEATS_W = BIN_W + ANT_W + 1;
  localparam int unsigned RES_W = SC_W + ANT_W + 1;

  typedef struct packed {
    abs_slot_t        abs_slot;
    logic [SYM_W-1:0] sym;
  } sym_id_t;

  typedef struct packed {
    abs_slot_t        abs_slot;
    logic [SYM_W-1:0] sym;
    logic [ANT_W-1:0] ant;
    logic [BIN_W-1:0] bin;
  } beat_place_t;

  logic                                  out_of_reset_q;
  logic                                  checking;
  logic        [    SC_W-1:0]            n_sc;
  logic        [    SC_W-1:0]            half_band;
  logic        [     BIN_W:0]            half_fft;

  // Symbols between their first input beat and their done record, oldest first
  sym_id_t     [         1:0]            open_q;
  logic        [         1:0]            open_count_q;
  logic                                  in_start;
  sym_id_t                               in_id;
  sym_id_t                               beat_id;
  sym_id_t                               done_id;

  // Bins and resource elements of the oldest symbol seen so far
  logic        [   N_ANT-1:0][N_BIN-1:0] bin_seen_q;
  logic        [ BEATS_W-1:0]            beats_q;
  logic        [N_SC_MAX-1:0]            re_seen_q        [N_ANT];
  logic        [   RES_W-1:0]            res_q;

  // One watched bin and one watched resource element, free at the start
  logic        [   ANT_W-1:0]            watch_ant;
  logic        [   BIN_W-1:0]            watch_bin;
  logic        [    SC_W-1:0]            watch_sc;
  logic        [         1:0]            watch_bin_hits_q;
  logic        [         1:0]            watch_re_hits_q;
  logic                                  watch_bin_hit;
  logic        [         1:0]            watch_re_hit;

  // Beats and done records as the buffer registers them
  logic                                  beat_v_q;
  beat_place_t                           beat_q;
  logic                                  done_v_q;
  sym_id_t                               done_q;
  logic        [    SC_W-1:0]            upper_addr;
  logic        [    SC_W-1:0]            lower_addr;
  logic        [    SC_W-1:0]            upper_sc;
  logic        [    SC_W-1:0]            lower_sc;
  logic                                  upper_in;
  logic                                  lower_in;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign checking = out_of_reset_q && !ctl_dp_clear;

  // Size the carrier
  assign n_sc = SC_W'(ctl_carrier_cfg.n_rb) * SC_W'(SC_PER_RB);
  assign half_band = n_sc >> 1;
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

  // Mark the bins and the resource elements written for the oldest symbol
  assign watch_bin_hit = fft_reb_valid && (fft_reb_beat.ant == watch_ant) &&
      (fft_reb_beat.bin == watch_bin);
  assign upper_sc = half_band + reb_wr_addr[HALF_UPPER];
  assign lower_sc = reb_wr_addr[HALF_LOWER];
  assign watch_re_hit[HALF_UPPER] = reb_wr_valid && reb_wr_half_en[HALF_UPPER] &&
      (reb_wr_ant == watch_ant) && (upper_sc == watch_sc);
  assign watch_re_hit[HALF_LOWER] = reb_wr_valid && reb_wr_half_en[HALF_LOWER] &&
      (reb_wr_ant == watch_ant) && (lower_sc == watch_sc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_seen_q       <= '0;
      beats_q          <= '0;
      watch_bin_hits_q <= '0;
    end else if (ctl_dp_clear || fft_reb_done_valid) begin
      bin_seen_q       <= '0;
      beats_q          <= '0;
      watch_bin_hits_q <= '0;
    end else if (fft_reb_valid) begin
      bin_seen_q[fft_reb_beat.ant][fft_reb_beat.bin] <= 1'b1;
      beats_q <= beats_q + 1'b1;
      watch_bin_hits_q <= watch_bin_hits_q + 2'(watch_bin_hit && (watch_bin_hits_q != 2'd3));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_seen_q       <= '{default: '0};
      res_q           <= '0;
      watch_re_hits_q <= '0;
    end else if (ctl_dp_clear || reb_done_valid) begin
      re_seen_q       <= '{default: '0};
      res_q           <= '0;
      watch_re_hits_q <= '0;
    end else if (reb_wr_valid) begin
      if (reb_wr_half_en[HALF_UPPER]) begin
        re_seen_q[reb_wr_ant][upper_sc] <= 1'b1;
      end
      if (reb_wr_half_en[HALF_LOWER]) begin
        re_seen_q[reb_wr_ant][lower_sc] <= 1'b1;
      end
      res_q <= res_q + RES_W'(reb_wr_half_en[HALF_UPPER]) + RES_W'(reb_wr_half_en[HALF_LOWER]);
      if (watch_re_hits_q != 2'd3) begin
        watch_re_hits_q <= watch_re_hits_q + 2'(watch_re_hit[HALF_UPPER] || watch_re_hit[HALF_LOWER]);
      end
    end
  end

  // Choose the watched bin and element freely at the start and keep them
  always_ff @(posedge clk) begin
    watch_ant <= watch_ant;
    watch_bin <= watch_bin;
    watch_sc  <= watch_sc;
  end

  // Register beats and done records as the buffer does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_v_q <= 1'b0;
      done_v_q <= 1'b0;
    end else begin
      beat_v_q <= fft_reb_valid && !ctl_dp_clear;
      done_v_q <= fft_reb_done_valid && !ctl_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_reb_valid) begin
      beat_q <= '{
          abs_slot: fft_reb_beat.abs_slot,
          sym: fft_reb_beat.sym,
          ant: fft_reb_beat.ant,
          bin: fft_reb_beat.bin
      };
    end
    if (fft_reb_done_valid) begin
      done_q <= done_id;
    end
  end

  // Place both bins of the registered beat on the carrier
  assign upper_in   = SC_W'(beat_q.bin) < half_band;
  assign lower_in   = (BIN_W + 1)'(beat_q.bin) + half_band >= half_fft;
  assign upper_addr = SC_W'(beat_q.bin);
  assign lower_addr = SC_W'(beat_q.bin) + half_band - half_fft;

  // Every output beat and done record belongs to the oldest symbol that entered the FFT
  f_beat_symbol :
  assert property (@(posedge clk) !checking || !fft_reb_valid ||
      ((open_count_q != '0) && (beat_id == open_q[0])));
  f_done_symbol :
  assert property (@(posedge clk) !checking || !fft_reb_done_valid ||
      ((open_count_q != '0) && (done_id == open_q[0])));

  // Each bin of each antenna leaves the FFT exactly once per symbol
  f_bin_once :
  assert property (@(posedge clk) !checking || !watch_bin_hit || (watch_bin_hits_q == '0));
  f_bin_all :
  assert property (@(posedge clk) !checking || !fft_reb_done_valid ||
      ((BIN_W + 1)'(watch_bin) >= half_fft) ||
      (watch_bin_hits_q + 2'(watch_bin_hit) == 2'd1));

  // The buffer writes each beat one cycle later at its symbol's position and the bins' places
  f_reb_write :
  assert property (@(posedge clk) !checking || ((reb_wr_valid == beat_v_q) && (!reb_wr_valid ||
      ((reb_wr_pos == pxo_reb_pos(
      beat_q.abs_slot, beat_q.sym
  )) && (reb_wr_ant == beat_q.ant) && (reb_wr_half_en == {upper_in, lower_in}) &&
      (!upper_in || (reb_wr_addr[HALF_UPPER] == upper_addr)) &&
      (!lower_in || (reb_wr_addr[HALF_LOWER] == lower_addr))))));
  f_reb_done :
  assert property (@(posedge clk) !checking || ((reb_done_valid == done_v_q) &&
      (!reb_done_valid || (reb_done_pos == pxo_reb_pos(
      done_q.abs_slot, done_q.sym
  )))));

  // Each resource element of the carrier is written exactly once per symbol before its done
  f_re_once :
  assert property (@(posedge clk) !checking || !(|watch_re_hit) || ((watch_re_hits_q == '0) &&
      !(&watch_re_hit)));
  f_re_all :
  assert property (@(posedge clk) !checking || !reb_done_valid || (watch_sc >= n_sc) ||
      (watch_re_hits_q == 2'd1));

  // Concurrent forms over every bin and element
`ifndef FORMAL

  a_beat_symbol :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_valid |-> (open_count_q != '0) && (beat_id == open_q[0]));
  a_done_symbol :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_done_valid |-> (open_count_q != '0) && (done_id == open_q[0]));
  a_bin_once :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_valid |-> !bin_seen_q[fft_reb_beat.ant][fft_reb_beat.bin] &&
      ((BIN_W + 1)'(fft_reb_beat.bin) < half_fft));
  a_bin_all :
  assert property (@(posedge clk) disable iff (!checking)
      fft_reb_done_valid |-> (beats_q + BEATS_W'(fft_reb_valid)) ==
      BEATS_W'(N_ANT) * BEATS_W'(half_fft));
  a_reb_write :
  assert property (@(posedge clk) disable iff (!checking) reb_wr_valid == beat_v_q);
  a_reb_write_place :
  assert property (@(posedge clk) disable iff (!checking)
      reb_wr_valid |-> (reb_wr_pos == pxo_reb_pos(
      beat_q.abs_slot, beat_q.sym
  )) && (reb_wr_ant == beat_q.ant) && (reb_wr_half_en == {upper_in, lower_in}) &&
      (!upper_in || (reb_wr_addr[HALF_UPPER] == upper_addr)) &&
      (!lower_in || (reb_wr_addr[HALF_LOWER] == lower_addr)));
  a_reb_done :
  assert property (@(posedge clk) disable iff (!checking)
      reb_done_valid |-> done_v_q && (reb_done_pos == pxo_reb_pos(
      done_q.abs_slot, done_q.sym
  )));
  a_re_once_upper :
  assert property (@(posedge clk) disable iff (!checking)
      reb_wr_valid && reb_wr_half_en[HALF_UPPER] |-> !re_seen_q[reb_wr_ant][upper_sc] &&
      (upper_sc < n_sc));
  a_re_once_lower :
  assert property (@(posedge clk) disable iff (!checking)
      reb_wr_valid && reb_wr_half_en[HALF_LOWER] |-> !re_seen_q[reb_wr_ant][lower_sc] &&
      (lower_sc < half_band));
  a_re_all :
  assert property (@(posedge clk) disable iff (!checking)
      reb_done_valid |-> res_q == RES_W'(N_ANT) * RES_W'(n_sc));

`endif

endmodule
