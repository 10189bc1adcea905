// Grid restart requests of the search

module pxo_sss_regrid
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic seq_regrid_clear,
    input logic seq_regrid_running,
    input logic seq_regrid_step,
    input logic seq_regrid_drop,

    input logic     seq_regrid_tick_valid,
    input vec_idx_t seq_regrid_tick_at,

    input logic                 seq_regrid_accept,
    input vec_idx_t             seq_regrid_accept_at,
    input logic                 seq_regrid_confirm,
    input vec_idx_t             seq_regrid_confirm_at,
    input logic                 seq_regrid_final,
    input vec_idx_t             seq_regrid_final_at,
    input logic     [SYM_W-1:0] seq_regrid_final_sym,

    output logic       regrid_seq_final,
    output logic       srch_trk_regrid_valid,
    output grid_load_t srch_trk_regrid
);

  localparam int unsigned LOAD_SYM = 7;

  vec_idx_t restart_at_q;
  logic     restart_pending_q;
  vec_idx_t restart_distance;
  logic     restart_passed;
  logic     restart_open;
  logic     held_q;
  vec_idx_t held_at_q;
  logic     final_wait_q;
  logic     confirm_issue;
  logic     confirm_hold;
  logic     held_issue;

  // The framer takes one grid restart at a time. A new request waits for the first tick past
  // the last restart of the search, which includes the acquisition restart of pxo_trk.
  assign restart_distance = seq_regrid_tick_at - restart_at_q;
  assign restart_passed = seq_regrid_tick_valid && !restart_distance[VEC_IDX_W-1] && (restart_distance != '0);
  assign restart_open = restart_pending_q && !restart_passed;
  assign confirm_issue = seq_regrid_step && seq_regrid_confirm && !restart_open && !held_q;
  assign confirm_hold = seq_regrid_step && seq_regrid_confirm && !confirm_issue;
  assign held_issue = seq_regrid_step && held_q && !restart_open;
  assign regrid_seq_final = seq_regrid_step && (seq_regrid_final || final_wait_q) && !restart_open && !held_q
      && !seq_regrid_confirm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_at_q      <= '0;
      restart_pending_q <= 1'b0;
      held_q            <= 1'b0;
      held_at_q         <= '0;
      final_wait_q      <= 1'b0;
    end else if (seq_regrid_clear) begin
      restart_pending_q <= 1'b0;
      held_q            <= 1'b0;
      final_wait_q      <= 1'b0;
    end else if (seq_regrid_running) begin
      if (restart_passed) begin
        restart_pending_q <= 1'b0;
      end

      // Note the restarts of the search
      if (seq_regrid_step && seq_regrid_accept) begin
        restart_at_q      <= seq_regrid_accept_at;
        restart_pending_q <= 1'b1;
      end
      if (confirm_issue) begin
        restart_at_q      <= seq_regrid_confirm_at;
        restart_pending_q <= 1'b1;
      end
      if (held_issue) begin
        restart_at_q      <= held_at_q;
        restart_pending_q <= 1'b1;
        held_q            <= 1'b0;
      end
      if (regrid_seq_final) begin
        restart_at_q      <= seq_regrid_final_at;
        restart_pending_q <= 1'b1;
        final_wait_q      <= 1'b0;
      end

      // Hold a request while a restart is open
      if (confirm_hold) begin
        held_q    <= 1'b1;
        held_at_q <= seq_regrid_confirm_at;
      end
      if (seq_regrid_step && seq_regrid_final && !regrid_seq_final) begin
        final_wait_q <= 1'b1;
      end

      // Drop a held request at a return or at the end
      if (seq_regrid_drop) begin
        held_q       <= 1'b0;
        final_wait_q <= 1'b0;
      end
    end
  end

  // Grid restarts at a confirmation and at the end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_trk_regrid_valid <= 1'b0;
      srch_trk_regrid       <= '0;
    end else begin
      srch_trk_regrid_valid <= 1'b0;
      if (confirm_issue) begin
        srch_trk_regrid_valid <= 1'b1;
        srch_trk_regrid <= '{at: seq_regrid_confirm_at, sym: SYM_W'(LOAD_SYM)};
      end
      if (held_issue) begin
        srch_trk_regrid_valid <= 1'b1;
        srch_trk_regrid <= '{at: held_at_q, sym: SYM_W'(LOAD_SYM)};
      end
      if (regrid_seq_final) begin
        srch_trk_regrid_valid <= 1'b1;
        srch_trk_regrid <= '{at: seq_regrid_final_at, sym: seq_regrid_final_sym};
      end
    end
  end

endmodule
