// Framer checker

module pxo_fram_chk
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic ctl_dp_clear,
    input logic ctl_fram_slip_advance,
    input logic ctl_fram_slip_retard,
    input abs_slot_t ctl_fram_abs_slot,

    input logic       trk_fram_grid_valid,
    input grid_load_t trk_fram_grid,
    input logic       trk_fram_slip_advance,
    input logic       trk_fram_slip_retard,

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

    input logic            fram_trk_sym_valid,
    input fram_sym_start_t fram_trk_sym,

    input logic               wr_en,
    input logic               wr_parity,
    input logic [INDEX_W-1:0] wr_index,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat
);

  localparam int unsigned COUNT_W = VEC_IDX_W;
  localparam logic [SYM_W-1:0] LAST_SYM = SYM_W'(N_SYM - 1);
  localparam int unsigned LOAD_LEAD = 64;
  localparam int unsigned LEAD_W = $clog2(LOAD_LEAD) + 1;
  localparam int unsigned REPORT_DELAY = 1;

  logic                             out_of_reset_q;
  logic                             checking;
  logic                             streaming;
  logic                             window_open_q;

  logic            [   COUNT_W-1:0] arrivals_q;
  logic            [   COUNT_W-1:0] takes_q;
  logic                             tagged_q;
  logic                             offset_done_q;
  logic            [     POS_W-1:0] pos_q;
  logic            [     SYM_W-1:0] sym_q;
  logic            [     POS_W-1:0] span_q;
  logic signed     [           1:0] adjust_q;
  logic signed     [     ROT_W-1:0] rotation_q;
  logic signed     [     ROT_W-1:0] last_rotation_q;
  logic                             last_rotation_valid_q;
  logic                             last_parity_q;

  logic            [     POS_W-1:0] cp;
  logic            [     POS_W-1:0] window_start;
  logic                             span_first;
  logic signed     [           1:0] adjust_now;
  logic            [     POS_W-1:0] span_now;
  logic                             span_final;
  logic                             expect_window;
  logic            [   INDEX_W-1:0] expect_index;
  logic            [   COUNT_W-1:0] backlog;
  logic                             rotation_step_ok;

  logic            [ BANK_ADDR_W:0] beat_count_q;
  logic            [     ANT_W-1:0] beat_ant_q;

  logic                             slip_advance;
  logic                             slip_retard;
  vec_idx_t                         restart_ahead;
  logic                             restart_open_q;
  grid_load_t                       restart_q;
  logic            [    LEAD_W-1:0] restart_age_q;
  logic                             restart_take;
  logic                             restart_tagged_q;
  logic                             restart_seen_q;
  logic                             offset_done_now;
  logic            [     POS_W-1:0] pos_now;
  logic            [     SYM_W-1:0] sym_now;
  logic signed     [     ROT_W-1:0] rotation_now;
  logic                             span_report;
  logic            [REPORT_DELAY:0] report_q;
  fram_sym_start_t [REPORT_DELAY:0] report_info_q;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign checking  = out_of_reset_q && active;
  assign streaming = out_of_reset_q && !ctl_dp_clear;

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

  // Combine the two slip requesters
  assign slip_advance = ctl_fram_slip_advance || trk_fram_slip_advance;
  assign slip_retard = ctl_fram_slip_retard || trk_fram_slip_retard;

  // Follow a grid restart from its load to its vector, one at a time
  assign restart_ahead = trk_fram_grid.at - takes_q;
  assign restart_take = restart_open_q && take && (takes_q == restart_q.at);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_open_q   <= 1'b0;
      restart_q        <= '0;
      restart_age_q    <= '0;
      restart_tagged_q <= 1'b0;
    end else if (!active) begin
      restart_open_q   <= 1'b0;
      restart_tagged_q <= 1'b0;
    end else begin
      restart_tagged_q <= restart_take;
      if (trk_fram_grid_valid && !restart_open_q && (restart_ahead != '0) &&
          !restart_ahead[VEC_IDX_W-1]) begin
        restart_open_q <= 1'b1;
        restart_q      <= trk_fram_grid;
        restart_age_q  <= LEAD_W'(1);
      end else begin
        if (restart_take) begin
          restart_open_q <= 1'b0;
        end
        if (restart_age_q != LEAD_W'(LOAD_LEAD)) begin
          restart_age_q <= restart_age_q + 1'b1;
        end
      end
    end
  end

  // Place the tagged vector, at the start of the restart symbol when it is the restart vector
  assign offset_done_now = offset_done_q || restart_tagged_q;
  assign pos_now = restart_tagged_q ? '0 : pos_q;
  assign sym_now = restart_tagged_q ? restart_q.sym : sym_q;
  assign rotation_now = restart_tagged_q ? ROT_W'(0) : rotation_q;

  // Track the spans of the specification, one tagged vector at a time
  assign cp = (sym_now == '0) ? cp_long_q : cp_normal_q;
  assign window_start = cp - backoff_q;
  assign span_first = (pos_now == '0);
  assign adjust_now = !span_first ? adjust_q :
      (!fram_ctl_slip_done ? 2'sd0 : (slip_advance ? -2'sd1 : 2'sd1));
  assign span_now = cp + length_q + $unsigned(POS_W'(adjust_now));
  assign span_final = (pos_now == span_now - 1'b1);
  assign expect_window = offset_done_now && (pos_now >= window_start) &&
      (pos_now < window_start + length_q);
  assign expect_index = INDEX_W'(pos_now - window_start);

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
      if (!offset_done_now) begin
        offset_done_q <= (takes_q == COUNT_W'(grid_offset_q));
      end else begin
        offset_done_q <= 1'b1;
        span_q        <= span_now;
        adjust_q      <= adjust_now;
        if (span_final) begin
          pos_q      <= '0;
          sym_q      <= (sym_now == LAST_SYM) ? '0 : sym_now + 1'b1;
          rotation_q <= (sym_now == LAST_SYM) ? ROT_W'(0) : rotation_now + ROT_W'(adjust_now);
        end else begin
          pos_q      <= pos_now + 1'b1;
          sym_q      <= sym_now;
          rotation_q <= rotation_now;
        end
      end
    end
  end

  // Delay each span start to its report
  assign span_report = tagged_q && offset_done_now && span_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q      <= '0;
      report_info_q <= '0;
    end else if (!active) begin
      report_q <= '0;
    end else begin
      report_q <= {report_q[REPORT_DELAY-1:0], span_report};
      report_info_q[0] <= '{
          abs_slot: '0,
          sym: sym_now,
          start: takes_q - 1'b1,
          slip_advance: fram_ctl_slip_done && slip_advance,
          slip_retard: fram_ctl_slip_done && !slip_advance
      };
      for (int unsigned stage = 1; stage <= REPORT_DELAY; stage++) begin
        report_info_q[stage] <= report_info_q[stage-1];
      end
    end
  end

  // Remember the rotation of the previous symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_rotation_q       <= '0;
      last_rotation_valid_q <= 1'b0;
      last_parity_q         <= 1'b1;
    end else if (ctl_dp_clear) begin
      last_rotation_q       <= '0;
      last_rotation_valid_q <= 1'b0;
      last_parity_q         <= 1'b1;
    end else if (!active) begin
      // A window dropped before its last vector leaves the parity to the next one
      last_rotation_q       <= '0;
      last_rotation_valid_q <= 1'b0;
      if (window_open_q && !(tagged_q && tag_q.last)) begin
        last_parity_q <= !last_parity_q;
      end
    end else if (tagged_q && tag_q.first) begin
      last_rotation_q       <= info_q.rotation;
      last_rotation_valid_q <= 1'b1;
      last_parity_q         <= info_q.parity;
    end else if (restart_tagged_q) begin
      last_rotation_valid_q <= 1'b0;
    end
  end

  // Note a window begun and not yet ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b0;
    end else if (!active) begin
      window_open_q <= 1'b0;
    end else if (tagged_q && tag_q.window) begin
      window_open_q <= !tag_q.last;
    end
  end

  // Note whether a restart came since the last window began, which may drop a window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_seen_q <= 1'b0;
    end else if (!active || (tagged_q && tag_q.first)) begin
      restart_seen_q <= 1'b0;
    end else if (restart_tagged_q) begin
      restart_seen_q <= 1'b1;
    end
  end

  // A restart vector that starts a window begins the rotation again
  assign rotation_step_ok = !last_rotation_valid_q || restart_tagged_q || (info_q.sym == '0) ||
      ((info_q.rotation - last_rotation_q) <= ROT_W'(1) &&
       (info_q.rotation - last_rotation_q) >= -ROT_W'(1));

  // Count the beats of each antenna on the FFT stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      beat_ant_q   <= '0;
    end else if (ctl_dp_clear) begin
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
  assert property (@(posedge clk) !checking || !tagged_q || !offset_done_now || (pos_now < span_now));

  // The back-off from pxo_ctl is an effective one, 1 to 9N/128
  f_backoff_range :
  assert property (@(posedge clk) !checking || ((backoff_q != '0) && (backoff_q <= cp_normal_q)));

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
  assert property (@(posedge clk) !checking || !tagged_q || !offset_done_now || span_first ||
      (span_q == cp + length_q) || ((adjust_q != '0) && ((span_q == cp + length_q + 1'b1) ||
      (span_q == cp + length_q - 1'b1))));

  // Slips and slot starts happen at the first vector of a span
  f_slip_boundary :
  assert property (@(posedge clk)
      !checking || !fram_ctl_slip_done || (tagged_q && offset_done_now && span_first));
  f_slot_start :
  assert property (@(posedge clk) !checking ||
      (fram_ctl_slot_start == (tagged_q && offset_done_now && span_first && (sym_now == '0))));

  // The window moves by at most one sample per symbol and restarts with the slot
  f_window_step :
  assert property (@(posedge clk) !checking || !tagged_q || !tag_q.first || rotation_step_ok);
  f_window_rotation :
  assert property (@(posedge clk)
      !checking || !tagged_q || !tag_q.first || (info_q.rotation == rotation_now));
  f_window_symbol :
  assert property (@(posedge clk) !checking || !tagged_q || !tag_q.first || (info_q.sym == sym_now));

  // Each antenna's stream has N/2 beats, first and last at its ends
  f_stream_first :
  assert property (@(posedge clk)
      !streaming || !fram_fft_valid || (fram_fft_beat.first == (beat_count_q == '0)));
  f_stream_antenna :
  assert property (@(posedge clk)
      !streaming || !fram_fft_valid || (fram_fft_beat.ant == beat_ant_q));
  f_stream_last :
  assert property (@(posedge clk) !streaming || !fram_fft_valid ||
      (fram_fft_beat.last == ((beat_count_q + 1'b1) ==
      (BANK_ADDR_W + 1)'(length_q >> 1))));

  // Nothing is streamed in the first cycle after reset
  f_stream_reset :
  assert property (@(posedge clk) out_of_reset_q || !fram_fft_valid);

  // Each span start is reported to tracking two cycles after it is tagged
  f_span_report :
  assert property (@(posedge clk) !checking || (fram_trk_sym_valid == report_q[REPORT_DELAY]));
  f_span_report_start :
  assert property (@(posedge clk) !checking || !fram_trk_sym_valid ||
      ((fram_trk_sym.start == report_info_q[REPORT_DELAY].start) &&
      (fram_trk_sym.sym == report_info_q[REPORT_DELAY].sym) &&
      (fram_trk_sym.slip_advance == report_info_q[REPORT_DELAY].slip_advance) &&
      (fram_trk_sym.slip_retard == report_info_q[REPORT_DELAY].slip_retard)));

  // Concurrent forms of the same properties, which the proof flow does not read
`ifndef FORMAL

  a_take_once :
  assert property (@(posedge clk) disable iff (!checking) ingress_fram_valid |-> ##[1:3] take);
  a_take_cause :
  assert property (@(posedge clk) disable iff (!checking) take |-> (backlog != '0));
  a_span_member :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_now |-> (pos_now < span_now));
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
      tagged_q && offset_done_now && !span_first && (adjust_q == '0) |-> (span_q == cp + length_q));
  a_span_slip :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_now && !span_first && (adjust_q != '0) |->
      (span_q == cp + length_q + 1'b1) || (span_q == cp + length_q - 1'b1));
  a_slip_boundary :
  assert property (@(posedge clk) disable iff (!checking)
      fram_ctl_slip_done |-> tagged_q && offset_done_now && span_first);
  a_slot_start :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && offset_done_now && span_first && (sym_now == '0) |-> fram_ctl_slot_start);
  a_slot_start_only :
  assert property (@(posedge clk) disable iff (!checking)
      fram_ctl_slot_start |-> tagged_q && offset_done_now && span_first && (sym_now == '0));
  a_window_step :
  assert property (@(posedge clk) disable iff (!checking) tagged_q && tag_q.first |-> rotation_step_ok);
  a_window_rotation :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && tag_q.first |-> (info_q.rotation == rotation_now) && (info_q.sym == sym_now));
  a_stream_shape :
  assert property (@(posedge clk) disable iff (!streaming)
      fram_fft_valid && fram_fft_beat.first |-> (fram_fft_beat.ant == beat_ant_q) &&
      (beat_count_q == '0));
  a_stream_gapless :
  assert property (@(posedge clk) disable iff (!streaming)
      fram_fft_valid && !fram_fft_beat.last |=> fram_fft_valid);
  a_stream_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset_q |-> !fram_fft_valid);
  a_stream_last :
  assert property (@(posedge clk) disable iff (!streaming)
      fram_fft_valid |-> fram_fft_beat.last == ((beat_count_q + 1'b1) ==
      (BANK_ADDR_W + 1)'(length_q >> 1)));

  // Each window vector is written once, four cycles after its tag, at its index and half
  a_write_tag :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && tag_q.window |-> ##4 wr_en && (wr_index == $past(
      tag_q.index, 4
  )) && (wr_parity == $past(
      info_q.parity, 4
  )));
  a_write_only :
  assert property (@(posedge clk) disable iff (!checking) wr_en |-> $past(
      tagged_q && tag_q.window, 4
  ) && $past(
      checking, 1
  ) && $past(
      checking, 2
  ) && $past(
      checking, 3
  ) && $past(
      checking, 4
  ));

  // Symbols alternate between the buffer halves, except after a dropped window, whose restart
  // vector can itself start the next window
  a_window_parity :
  assert property (@(posedge clk) disable iff (!checking)
      tagged_q && tag_q.first && !restart_seen_q && !restart_tagged_q |->
      (info_q.parity != last_parity_q));

  // Each span start is reported with its vector, symbol and slip
  a_span_report :
  assert property (@(posedge clk) disable iff (!checking) span_report |-> ##2 fram_trk_sym_valid);
  a_span_report_only :
  assert property (@(posedge clk) disable iff (!checking)
      fram_trk_sym_valid |-> report_q[REPORT_DELAY]);
  a_span_report_fields :
  assert property (@(posedge clk) disable iff (!checking)
      fram_trk_sym_valid |-> (fram_trk_sym.start == report_info_q[REPORT_DELAY].start) &&
      (fram_trk_sym.sym == report_info_q[REPORT_DELAY].sym) &&
      (fram_trk_sym.slip_advance == report_info_q[REPORT_DELAY].slip_advance) &&
      (fram_trk_sym.slip_retard == report_info_q[REPORT_DELAY].slip_retard));
  a_span_report_slot :
  assert property (@(posedge clk) disable iff (!checking)
      fram_trk_sym_valid |-> (fram_trk_sym.abs_slot == $past(
      ctl_fram_abs_slot
  )));

  // Grid restarts come one at a time and 64 cycles before their vector arrives
  a_grid_load_single :
  assert property (@(posedge clk) disable iff (!checking) trk_fram_grid_valid |-> !restart_open_q);
  a_grid_load_ahead :
  assert property (@(posedge clk) disable iff (!checking)
      trk_fram_grid_valid |-> (restart_ahead != '0) && !restart_ahead[VEC_IDX_W-1]);
  a_grid_load_sym :
  assert property (@(posedge clk) disable iff (!checking)
      trk_fram_grid_valid |-> (trk_fram_grid.sym <= LAST_SYM));
  a_grid_load_early :
  assert property (@(posedge clk) disable iff (!checking)
      restart_open_q && ingress_fram_valid && (arrivals_q == restart_q.at) |->
      (restart_age_q == LEAD_W'(LOAD_LEAD)));

  // The restart vector starts the span of the restart symbol
  a_grid_restart :
  assert property (@(posedge clk) disable iff (!checking)
      restart_tagged_q |-> (pos_now == '0) && (sym_now == restart_q.sym));

  // Stream and symbol values are known
  a_stream_known :
  assert property (@(posedge clk) disable iff (!streaming) fram_fft_valid |-> !$isunknown(
      fram_fft_beat
  ));
  a_slot_known :
  assert property (@(posedge clk) disable iff (!checking) tagged_q && tag_q.first |-> !$isunknown(
      info_q.abs_slot
  ));

  // Slip requests of both requesters come one direction at a time
  a_slip_one :
  assert property (@(posedge clk) disable iff (!checking) !(slip_advance && slip_retard));

`endif

endmodule
