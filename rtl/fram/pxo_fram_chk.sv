// Framer checker

module pxo_fram_chk
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic ctl_fram_slip_advance,
    input logic ctl_fram_slip_retard,

    input logic [POS_W-1:0] length_q,
    input logic [POS_W-1:0] cp_normal_q,
    input logic [POS_W-1:0] cp_long_q,
    input logic [POS_W-1:0] backoff_q,
    input logic [     15:0] grid_offset_q,

    input logic           ingress_fram_valid,
    input logic           take,
    input fram_tag_t      tag_q,
    input fram_sym_info_t info_q,

    input logic fram_ctl_slot_start,
    input logic fram_ctl_slip_done,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat
);

  localparam int unsigned COUNT_W = 32;
  localparam logic [SYM_W-1:0] LAST_SYM = SYM_W'(N_SYM - 1);

  logic                        out_of_reset_q;
  logic                        checking;

  logic        [  COUNT_W-1:0] arrivals_q;
  logic        [  COUNT_W-1:0] takes_q;
  logic                        tagged_q;
  logic                        offset_done_q;
  logic        [    POS_W-1:0] pos_q;
  logic        [    SYM_W-1:0] sym_q;
  logic        [    POS_W-1:0] span_q;
  logic signed [          1:0] adjust_q;
  logic signed [    ROT_W-1:0] rotation_q;
  logic signed [    ROT_W-1:0] last_rotation_q;
  logic                        last_rotation_valid_q;
  logic                        last_parity_q;

  logic        [    POS_W-1:0] cp;
  logic        [    POS_W-1:0] window_start;
  logic                        span_first;
  logic signed [          1:0] adjust_now;
  logic        [    POS_W-1:0] span_now;
  logic                        span_final;
  logic                        expect_window;
  logic        [  INDEX_W-1:0] expect_index;
  logic        [  COUNT_W-1:0] backlog;
  logic                        rotation_step_ok;

  logic        [BANK_ADDR_W:0] beat_count_q;
  logic        [    ANT_W-1:0] beat_ant_q;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign checking = out_of_reset_q && active;

  // Count vectors in and vectors taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals_q <= '0;
      takes_q    <= '0;
      tagged_q   <= 1'b0;
    end else if (!active) begin
      arrivals_q <= '0;
      takes_q    <= '0;
      tagged_q   <= 1'b0;
    end else begin
      arrivals_q <= arrivals_q + COUNT_W'(ingress_fram_valid);
      takes_q    <= takes_q + COUNT_W'(take);
      tagged_q   <= take;
    end
  end

  assign backlog = arrivals_q - takes_q;

  // Track the spans of the specification, one tagged vector at a time
  assign cp = (sym_q == '0) ? cp_long_q : cp_normal_q;
  assign window_start = cp - backoff_q;
  assign span_first = (pos_q == '0);
  assign adjust_now = !span_first ? adjust_q :
      (!fram_ctl_slip_done ? 2'sd0 : (ctl_fram_slip_advance ? -2'sd1 : 2'sd1));
  assign span_now = cp + length_q + $unsigned(POS_W'(adjust_now));
  assign span_final = (pos_q == span_now - 1'b1);
  assign expect_window = offset_done_q && (pos_q >= window_start) &&
      (pos_q < window_start + length_q);
  assign expect_index = INDEX_W'(pos_q - window_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_done_q <= 1'b0;
      pos_q         <= '0;
      sym_q         <= '0;
      span_q        <= '0;
      adjust_q      <= '0;
      rotation_q    <= '0;
    end else if (!active) begin
      offset_done_q <= (grid_offset_q == '0);
      pos_q         <= '0;
      sym_q         <= '0;
      span_q        <= '0;
      adjust_q      <= '0;
      rotation_q    <= '0;
    end else if (tagged_q) begin
      if (!offset_done_q) begin
        offset_done_q <= (takes_q == COUNT_W'(grid_offset_q));
      end else begin
        span_q   <= span_now;
        adjust_q <= adjust_now;
        if (span_final) begin
          pos_q      <= '0;
          sym_q      <= (sym_q == LAST_SYM) ? '0 : sym_q + 1'b1;
          rotation_q <= (sym_q == LAST_SYM) ? ROT_W'(0) : rotation_q + ROT_W'(adjust_now);
        end else begin
          pos_q <= pos_q + 1'b1;
        end
      end
    end
  end

  // Remember the rotation of the previous symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_rotation_q       <= '0;
      last_rotation_valid_q <= 1'b0;
      last_parity_q         <= 1'b1;
    end else if (!active) begin
      last_rotation_q       <= '0;
      last_rotation_valid_q <= 1'b0;
      last_parity_q         <= 1'b1;
    end else if (tagged_q && tag_q.first) begin
      last_rotation_q       <= info_q.rotation;
      last_rotation_valid_q <= 1'b1;
      last_parity_q         <= info_q.parity;
    end
  end

  assign rotation_step_ok = !last_rotation_valid_q || (info_q.sym == '0) ||
      ((info_q.rotation - last_rotation_q) <= ROT_W'(1) &&
       (info_q.rotation - last_rotation_q) >= -ROT_W'(1));

  // Count the beats of each antenna on the FFT stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      beat_ant_q   <= '0;
    end else if (!active) begin
      beat_count_q <= '0;
      beat_ant_q   <= '0;
    end else if (fram_fft_valid) begin
      beat_count_q <= fram_fft_beat.last ? '0 : beat_count_q + 1'b1;
      if (fram_fft_beat.last) begin
        beat_ant_q <= beat_ant_q + 1'b1;
      end
    end
  end

  // Single-expression forms of the sample accounting for the proof flow

  // Every arriving vector is taken once, and at most one waits
  f_take_once :
  assert property (@(posedge clk) !checking || (backlog <= 32'd1));

  // Every vector after the grid offset is in exactly one span
  f_span_member :
  assert property (@(posedge clk) !checking || !tagged_q || !offset_done_q || (pos_q < span_now));

  // The window of each span is where the specification puts it
  f_window_place :
  assert property (@(posedge clk) !checking || !tagged_q || (tag_q.window == expect_window));
  f_window_index :
  assert property (@(posedge clk)
      !checking || !tagged_q || !expect_window || (tag_q.index == expect_index));
  f_window_first :
  assert property (@(posedge clk)
      !checking || !tagged_q || (tag_q.first == (expect_window && (expect_index == '0))));
  f_window_last :
  assert property (@(posedge clk) !checking || !tagged_q ||
      (tag_q.last == (expect_window && (expect_index == INDEX_W'(length_q - 1'b1)))));

  // A span is CP + N, one more or one less only when a slip was applied to it
  f_span_length :
  assert property (@(posedge clk) !checking || !tagged_q || !offset_done_q || span_first ||
      (span_q == cp + length_q) || ((adjust_q != '0) && ((span_q == cp + length_q + 1'b1) ||
      (span_q == cp + length_q - 1'b1))));

  // Slips and slot starts happen at the first vector of a span
  f_slip_boundary :
  assert property (@(posedge clk)
      !checking || !fram_ctl_slip_done || (tagged_q && offset_done_q && span_first));
  f_slot_start :
  assert property (@(posedge clk) !checking ||
      (fram_ctl_slot_start == (tagged_q && offset_done_q && span_first && (sym_q == '0))));

  // The window moves by at most one sample per symbol and restarts with the slot
  f_window_step :
  assert property (@(posedge clk) !checking || !tagged_q || !tag_q.first || rotation_step_ok);
  f_window_rotation :
  assert property (@(posedge clk)
      !checking || !tagged_q || !tag_q.first || (info_q.rotation == rotation_q));
  f_window_symbol :
  assert property (@(posedge clk) !checking || !tagged_q || !tag_q.first || (info_q.sym == sym_q));

  // Each antenna's stream has N/2 beats, first and last at its ends
  f_stream_first :
  assert property (@(posedge clk)
      !checking || !fram_fft_valid || (fram_fft_beat.first == (beat_count_q == '0)));
  f_stream_antenna :
  assert property (@(posedge clk)
      !checking || !fram_fft_valid || (fram_fft_beat.ant == beat_ant_q));
  f_stream_last :
  assert property (@(posedge clk) !checking || !fram_fft_valid ||
      (fram_fft_beat.last == ((beat_count_q + 1'b1) ==
      (BANK_ADDR_W + 1)'(length_q >> 1))));

  // Concurrent forms of the same properties, which the proof flow does not read
`ifndef FORMAL

  a_take_once :
  assert property (@(posedge clk) disable iff (!checking) ingress_fram_valid |-> ##[1:3] take);
  a_take_cause :
  assert property (@(posedge clk) disable iff (!checking) take |-> (backlog != '0));
  a_span_member :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_q |-> (pos_q < span_now));
  a_window_place :
  assert property (@(posedge clk) disable iff (!checking) tagged_q |-> (tag_q.window == expect_window));
  a_window_index :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && expect_window |-> (tag_q.index == expect_index));
  a_window_first :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q |-> (tag_q.first == (expect_window && (expect_index == '0))));
  a_window_last :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q |-> (tag_q.last == (expect_window && (expect_index == INDEX_W'(length_q - 1'b1)))));
  a_span_length :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_q && !span_first && (adjust_q == '0) |-> (span_q == cp + length_q));
  a_span_slip :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_q && !span_first && (adjust_q != '0) |->
      (span_q == cp + length_q + 1'b1) || (span_q == cp + length_q - 1'b1));
  a_slip_boundary :
  assert property (@(posedge clk) disable iff (!checking)
      fram_ctl_slip_done |-> tagged_q && offset_done_q && span_first);
  a_slot_start :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_q && span_first && (sym_q == '0) |-> fram_ctl_slot_start);
  a_slot_start_only :
  assert property (@(posedge clk) disable iff (!checking)
      fram_ctl_slot_start |-> tagged_q && offset_done_q && span_first && (sym_q == '0));
  a_window_step :
  assert property (@(posedge clk) disable iff (!checking) tagged_q && tag_q.first |-> rotation_step_ok);
  a_window_rotation :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && tag_q.first |-> (info_q.rotation == rotation_q) && (info_q.sym == sym_q));
  a_stream_shape :
  assert property (@(posedge clk) disable iff (!checking)
      fram_fft_valid && fram_fft_beat.first |-> (fram_fft_beat.ant == beat_ant_q) &&
      (beat_count_q == '0));
  a_stream_gapless :
  assert property (@(posedge clk) disable iff (!checking)
      fram_fft_valid && !fram_fft_beat.last |=> fram_fft_valid);

  // Symbols alternate between the buffer halves
  a_window_parity :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && tag_q.first |-> (info_q.parity != last_parity_q));

  // Stream and symbol values are known
  a_stream_known :
  assert property (@(posedge clk) disable iff (!checking) fram_fft_valid |-> !$isunknown(
      fram_fft_beat
  ));
  a_slot_known :
  assert property (@(posedge clk) disable iff (!checking) tagged_q && tag_q.first |-> !$isunknown(
      info_q.abs_slot
  ));

  // Slip requests come one direction at a time
  a_slip_one :
  assert property (@(posedge clk) disable iff (!checking)
      !(ctl_fram_slip_advance && ctl_fram_slip_retard));

`endif

endmodule
