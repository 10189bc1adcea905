// Buffer write accounting

module pxo_reb_account_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    // Only the sizes of the carrier are needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,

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

  logic                       out_of_reset_q;
  logic                       checking;
  logic        [    SC_W-1:0] n_sc;
  logic        [    SC_W-1:0] half_band;
  logic        [     BIN_W:0] half_fft;

  // Resource elements written for the symbol in progress, and one watched element, free at
  // the start
  logic        [N_SC_MAX-1:0] re_seen_q       [N_ANT];
  logic        [   RES_W-1:0] res_q;
  logic        [   ANT_W-1:0] watch_ant;
  logic        [    SC_W-1:0] watch_sc;
  logic        [         1:0] watch_re_hits_q;
  logic        [         1:0] watch_re_hit;

  // Beats and done records as the buffer registers them
  logic                       beat_v_q;
  beat_place_t                beat_q;
  logic                       done_v_q;
  sym_id_t                    done_q;
  logic        [    SC_W-1:0] upper_addr;
  logic        [    SC_W-1:0] lower_addr;
  logic        [    SC_W-1:0] upper_sc;
  logic        [    SC_W-1:0] lower_sc;
  logic                       upper_in;
  logic                       lower_in;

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

  // Mark the resource elements written
  assign upper_sc = half_band + reb_wr_addr[HALF_UPPER];
  assign lower_sc = reb_wr_addr[HALF_LOWER];
  assign watch_re_hit[HALF_UPPER] = reb_wr_valid && reb_wr_half_en[HALF_UPPER] &&
      (reb_wr_ant == watch_ant) && (upper_sc == watch_sc);
  assign watch_re_hit[HALF_LOWER] = reb_wr_valid && reb_wr_half_en[HALF_LOWER] &&
      (reb_wr_ant == watch_ant) && (lower_sc == watch_sc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_seen_q       <= '{default: '0};
      res_q           <= '0;
      watch_re_hits_q <= '0;
    end else if (ctl_dp_clear) begin
      re_seen_q       <= '{default: '0};
      res_q           <= '0;
      watch_re_hits_q <= '0;
    end else if (reb_done_valid) begin
      // A write in the cycle of a done record belongs to the next symbol
      re_seen_q       <= '{default: '0};
      res_q           <= '0;
      watch_re_hits_q <= 2'(|watch_re_hit);
      if (reb_wr_valid && reb_wr_half_en[HALF_UPPER]) begin
        re_seen_q[reb_wr_ant][upper_sc] <= 1'b1;
      end
      if (reb_wr_valid && reb_wr_half_en[HALF_LOWER]) begin
        re_seen_q[reb_wr_ant][lower_sc] <= 1'b1;
      end
      if (reb_wr_valid) begin
        res_q <= RES_W'(reb_wr_half_en[HALF_UPPER]) + RES_W'(reb_wr_half_en[HALF_LOWER]);
      end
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

  // Choose the watched element freely at the start and keep it
  always_ff @(posedge clk) begin
    watch_ant <= watch_ant;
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
      done_q <= '{abs_slot: fft_reb_done.abs_slot, sym: fft_reb_done.sym};
    end
  end

  // Place both bins of the registered beat on the carrier
  assign upper_in   = SC_W'(beat_q.bin) < half_band;
  assign lower_in   = (BIN_W + 1)'(beat_q.bin) + half_band >= half_fft;
  assign upper_addr = SC_W'(beat_q.bin);
  assign lower_addr = SC_W'(beat_q.bin) + half_band - half_fft;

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
  assert property (@(posedge clk) !checking || !(|watch_re_hit) || (!(&watch_re_hit) &&
      (reb_done_valid || (watch_re_hits_q == '0))));
  f_re_all :
  assert property (@(posedge clk) !checking || !reb_done_valid || (watch_sc >= n_sc) ||
      (watch_re_hits_q == 2'd1));

  // Concurrent forms over every element
`ifndef FORMAL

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
      reb_wr_valid && reb_wr_half_en[HALF_UPPER] |-> (reb_done_valid ||
      !re_seen_q[reb_wr_ant][upper_sc]) && (upper_sc < n_sc));
  a_re_once_lower :
  assert property (@(posedge clk) disable iff (!checking)
      reb_wr_valid && reb_wr_half_en[HALF_LOWER] |-> (reb_done_valid ||
      !re_seen_q[reb_wr_ant][lower_sc]) && (lower_sc < half_band));
  a_re_all :
  assert property (@(posedge clk) disable iff (!checking)
      reb_done_valid |-> res_q == RES_W'(N_ANT) * RES_W'(n_sc));

`endif

endmodule
