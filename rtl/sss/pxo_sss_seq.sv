// Search sequencer

module pxo_sss_seq
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      ctl_dp_enable,
    input logic      ctl_dp_clear,
    input fft_size_e ctl_fft_size,
    input logic      ctl_ssb_half,

    input logic            regs_seq_start,
    input srch_cfg_t       regs_seq_cfg,
    input logic            regs_seq_frame_write,
    input logic      [9:0] regs_seq_frame_sfn,
    input logic            regs_seq_frame_half,
    input logic      [9:0] regs_seq_sfn,
    input logic            regs_seq_half,

    output logic             srch_pss_run,
    output pss_cfg_t         srch_pss_cfg,
    output logic             srch_pss_accept,
    output logic       [1:0] srch_pss_accept_id,
    output srch_excl_t       srch_pss_excl,

    input logic      pss_srch_start_valid,
    input vec_idx_t  pss_srch_start,
    input logic      pss_srch_tick_valid,
    input pss_tick_t pss_srch_tick,
    input logic      pss_srch_det_valid,
    input pss_det_t  pss_srch_det,
    input logic      pss_srch_rate_error,

    output logic        srch_trk_acq_valid,
    output srch_acq_t   srch_trk_acq,
    output logic        srch_trk_regrid_valid,
    output grid_load_t  srch_trk_regrid,
    output logic        srch_trk_align_valid,
    output srch_align_t srch_trk_align,
    output logic        srch_trk_unshift,
    output logic        srch_trk_hold,
    input  logic        trk_srch_load_open,
    input  logic        trk_srch_unshift_valid,
    input  vec_idx_t    trk_srch_unshift_at,

    input logic            fram_trk_sym_valid,
    input fram_sym_start_t fram_trk_sym,
    input logic            fram_ctl_slot_start,

    output logic               seq_proc_clear,
    output logic               seq_proc_start,
    output logic               seq_proc_drop,
    output abs_slot_t          seq_proc_slot,
    output logic               seq_proc_first,
    output logic         [1:0] seq_proc_n_id2,
    input  logic               proc_seq_waiting,
    input  logic               proc_seq_done,
    input  srch_result_t       proc_seq_result,

    output logic      srch_ctl_busy,
    output logic      srch_ctl_done,
    output logic      srch_ctl_slot_valid,
    output abs_slot_t srch_ctl_slot,

    output logic               seq_regs_running,
    output srch_state_e        seq_regs_state,
    output logic        [ 3:0] seq_regs_bursts_seen,
    output logic               seq_regs_rate_error,
    output logic        [ 3:0] seq_regs_restarts,
    output vec_idx_t           seq_regs_start,
    output logic        [31:0] seq_regs_pci,
    output logic        [31:0] seq_regs_cfo,
    output logic        [31:0] seq_regs_cfo_parts,
    output logic        [31:0] seq_regs_t_off,
    output vec_idx_t           seq_regs_pss_at,
    output logic        [31:0] seq_regs_sss_metric,
    output logic        [31:0] seq_regs_pbch_metric,
    output vec_idx_t           seq_regs_acq_at,
    output logic        [31:0] seq_regs_acq_metric
);

  localparam int unsigned REDUCE_STEPS = 18;
  localparam int unsigned OFFSET_W = 40;
  localparam int unsigned CONFIRM_SPAN = 8;
  localparam int unsigned ACQ_AFTER = 383;
  localparam int unsigned CONFIRM_WAIT = 272;
  localparam int unsigned LOAD_AHEAD = 676;
  localparam int unsigned ACQ_LOAD_AHEAD = 539;
  localparam int unsigned PROC_WAIT = 2048;

  // Vector counts of the carrier: D, CP, T and the half-frame. They are registered, because
  // the carrier and the period are stable long before a search can start.
  logic [ 4:0] decim_log2;
  logic [12:0] period_units;
  vec_idx_t    period;
  vec_idx_t    period_less_cp;
  vec_idx_t    cp_length;
  vec_idx_t    acq_span;
  vec_idx_t    half_frame;
  vec_idx_t    confirm_wait;
  vec_idx_t    confirm_span;
  vec_idx_t    load_ahead;
  vec_idx_t    acq_load_ahead;
  vec_idx_t    proc_wait;
  vec_idx_t    excl_advance;

  always_comb begin
    case (regs_seq_cfg.period)
      3'd0: period_units = 13'd150;
      3'd1: period_units = 13'd300;
      3'd2: period_units = 13'd600;
      3'd3: period_units = 13'd1200;
      3'd4: period_units = 13'd2400;
      default: period_units = 13'd4800;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decim_log2     <= '0;
      period         <= '0;
      period_less_cp <= '0;
      cp_length      <= '0;
      acq_span       <= '0;
      half_frame     <= '0;
      confirm_wait   <= '0;
      confirm_span   <= '0;
      load_ahead     <= '0;
      acq_load_ahead <= '0;
      proc_wait      <= '0;
      excl_advance   <= '0;
    end else begin
      decim_log2 <= 5'd2 + 5'(ctl_fft_size);
      period <= vec_idx_t'(period_units) << (5'd9 + 5'(ctl_fft_size));
      period_less_cp <= (vec_idx_t'(period_units) << (5'd9 + 5'(ctl_fft_size)))
          - (vec_idx_t'(9) << (5'd2 + 5'(ctl_fft_size)));
      cp_length <= vec_idx_t'(9) << (5'd2 + 5'(ctl_fft_size));
      acq_span <= (vec_idx_t'(period_units) << (5'd9 + 5'(ctl_fft_size)))
          + (vec_idx_t'(ACQ_AFTER) << (5'd2 + 5'(ctl_fft_size)));
      half_frame <= vec_idx_t'(19200) << (5'd2 + 5'(ctl_fft_size));
      confirm_wait <= vec_idx_t'(CONFIRM_WAIT) << (5'd2 + 5'(ctl_fft_size));
      confirm_span <= vec_idx_t'(CONFIRM_SPAN) << (5'd2 + 5'(ctl_fft_size));
      load_ahead <= vec_idx_t'(LOAD_AHEAD) << (5'd2 + 5'(ctl_fft_size));
      acq_load_ahead <= vec_idx_t'(ACQ_LOAD_AHEAD) << (5'd2 + 5'(ctl_fft_size));
      proc_wait <= vec_idx_t'(PROC_WAIT) << (5'd2 + 5'(ctl_fft_size));
      excl_advance <= (vec_idx_t'(period_units) << (5'd8 + 5'(ctl_fft_size)))
          + (vec_idx_t'(CONFIRM_SPAN) << (5'd2 + 5'(ctl_fft_size)));
    end
  end

  // Register the detector's reports, so that no sequence step starts at a port
  logic      tick_valid_q;
  pss_tick_t tick_q;
  logic      det_valid_q;
  pss_det_t  det_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_valid_q <= 1'b0;
      tick_q       <= '0;
      det_valid_q  <= 1'b0;
      det_q        <= '0;
    end else begin
      tick_valid_q <= pss_srch_tick_valid;
      det_valid_q  <= pss_srch_det_valid;
      if (pss_srch_tick_valid) begin
        tick_q <= pss_srch_tick;
      end
      if (pss_srch_det_valid) begin
        det_q <= pss_srch_det;
      end
    end
  end

  // The metrics and slips are for the registers and tracking, not for the sequence
  logic unused_fields;

  assign unused_fields = ^{
    tick_q.metric,
    tick_q.n_id2,
    tick_q.cfo_hyp,
    fram_trk_sym.slip_advance,
    fram_trk_sym.slip_retard
  };

  // Sequence state
  srch_state_e       state_q;
  logic              running;
  logic              abort;
  logic              start_seen_q;
  vec_idx_t          n0_q;
  vec_idx_t          predicted_q;
  vec_idx_t          span_q;
  logic              slot_seen_q;
  abs_slot_t         slot_q;
  logic        [3:0] burst_q;
  logic        [3:0] processed_q;
  logic              confirm_open_q;
  logic              bursts_done_q;
  logic              proc_active_q;
  logic              proc_timed_q;
  vec_idx_t          proc_deadline_q;
  logic              align_wait_q;
  logic        [1:0] n_id2_q;
  logic signed [2:0] hyp_q;
  vec_idx_t          last_at_q;
  logic              run_wait_q;
  logic              end_wait_q;
  logic              unshift_seen_q;
  vec_idx_t          unshift_at_q;
  logic              end_report;
  vec_idx_t          end_distance;

  assign running = (state_q == SRCH_ACQUIRE) || (state_q == SRCH_CONFIRM);
  assign abort   = running && (!ctl_dp_enable || ctl_dp_clear);

  // Deadlines and matches, as signed vector differences
  logic     acq_late;
  logic     confirm_late;
  logic     proc_late;
  logic     det_match;
  logic     last_burst;
  vec_idx_t det_offset;
  vec_idx_t acq_deadline;
  vec_idx_t confirm_deadline;
  logic     acq_before;
  logic     confirm_before;
  logic     proc_before;

  assign confirm_deadline = predicted_q + confirm_wait;
  // A tick is before a deadline when their difference is negative as a 32-bit number
  assign acq_before = (tick_q.at - acq_deadline) >= 32'h8000_0000;
  assign confirm_before = (tick_q.at - confirm_deadline) >= 32'h8000_0000;
  assign proc_before = (tick_q.at - proc_deadline_q) >= 32'h8000_0000;
  assign acq_late = tick_valid_q && start_seen_q && (state_q == SRCH_ACQUIRE) && !acq_before;
  assign confirm_late = tick_valid_q && confirm_open_q && !confirm_before;
  assign proc_late = tick_valid_q && proc_timed_q && !proc_before;
  assign det_offset = det_q.pss_at - predicted_q + confirm_span;
  assign det_match = det_valid_q && confirm_open_q && (det_q.n_id2 == n_id2_q)
      && (det_offset <= (confirm_span << 1));
  assign last_burst = (burst_q == regs_seq_cfg.bursts - 1'b1);

  // Final steps after the last burst
  typedef enum logic [1:0] {
    FIN_IDLE,
    FIN_REDUCE,
    FIN_REPORT
  } fin_e;

  fin_e                       fin_q;
  logic        [         4:0] reduce_step_q;
  logic signed [OFFSET_W-1:0] offset_q;
  logic signed [OFFSET_W-1:0] reduce_unit;
  logic        [         2:0] ssb_q;
  logic        [   SYM_W-1:0] final_sym;
  vec_idx_t                   delta;
  logic        [ N_ID1_W-1:0] n_id1_q;

  assign final_sym   = ssb_q[0] ? 4'd8 : 4'd2;
  assign reduce_unit = $signed(OFFSET_W'(half_frame)) <<< (5'(REDUCE_STEPS - 1) - reduce_step_q);
  // With at most four SSBs, bit 2 of the DMRS hypothesis is the half-frame
  logic [2:0] ssb_index;
  logic       half_frame_bit;
  logic       hf_bit_q;

  assign ssb_index = regs_seq_cfg.lmax4 ? {1'b0, proc_seq_result.ssb_idx[1:0]}
      : proc_seq_result.ssb_idx;
  assign half_frame_bit = regs_seq_cfg.lmax4 && proc_seq_result.ssb_idx[2];
  assign delta = (vec_idx_t'(1920 * 32'(ssb_index[2:1]))
      + (ssb_index[0] ? vec_idx_t'(1107) : vec_idx_t'(285))) << decim_log2;

  // Slot alignment after the final restart
  vec_idx_t final_at_q;
  logic     final_event;
  logic     found_q;

  assign final_event = running && !abort && align_wait_q && fram_trk_sym_valid
      && (fram_trk_sym.start == final_at_q);

  // A search with a half-subcarrier shift ends at the first slot start from the unshift vector on
  assign end_distance = fram_trk_sym.start - unshift_at_q;
  assign end_report = running && !abort && end_wait_q && unshift_seen_q && fram_trk_sym_valid &&
      (fram_trk_sym.sym == '0) && !end_distance[VEC_IDX_W-1];

  // Acquisition window of the round
  logic     close_pending_q;
  vec_idx_t close_at_q;
  logic     close_seen;
  vec_idx_t close_at;
  logic     window_det;
  logic     acq_clear;
  logic     acq_busy;
  logic     best_valid;
  pss_det_t best;
  vec_idx_t best_next_at;
  vec_idx_t best_after_at;
  logic     next_late;
  vec_idx_t accept_at;
  vec_idx_t accept_span;

  // A closing tick that meets a running compare waits for it, and later detections are not
  // in the window
  assign close_seen = acq_late || close_pending_q;
  assign close_at = close_pending_q ? close_at_q : tick_q.at;
  assign window_det = (state_q == SRCH_ACQUIRE) && start_seen_q && det_valid_q && !close_seen;
  assign next_late = (best_next_at - close_at) >= 32'h8000_0000;
  assign accept_at = next_late ? best_after_at : best_next_at;
  assign accept_span = next_late ? (best_after_at - cp_length) : (best_next_at - cp_length);

  // The lower metric bits and the level serve only the compare
  logic unused_best;

  assign unused_best = ^{best.metric[PSS_METRIC_W-33:0], best.level};

  pxo_sss_acq u_acq (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_acq_clear     (acq_clear),
      .seq_acq_period    (period),
      .seq_acq_det_valid (window_det),
      .seq_acq_det       (det_q),
      .acq_seq_busy      (acq_busy),
      .acq_seq_best_valid(best_valid),
      .acq_seq_best      (best),
      .acq_seq_next_at   (best_next_at),
      .acq_seq_after_at  (best_after_at)
  );

  // Grid restart requests
  logic     final_issue;
  vec_idx_t accept_load_at;
  vec_idx_t confirm_at;
  vec_idx_t final_at;

  // Steps of the sequence, decided once for every block below
  logic     step_run;
  logic     acq_close;
  logic     acq_take;
  logic     acq_empty;
  logic     confirm_step;
  logic     confirm_take;
  logic     bursts_end;
  logic     bursts_fail;
  logic     bursts_pass;
  logic     round_fail;
  logic     round_return;
  logic     give_up;
  logic     fin_report;
  logic     reject;

  assign step_run = !regs_seq_start && !abort && running;
  assign acq_close = (state_q == SRCH_ACQUIRE) && close_seen && !acq_busy;
  assign acq_take = acq_close && best_valid && !pss_srch_rate_error;
  assign acq_empty = acq_close && !best_valid && !pss_srch_rate_error;
  assign confirm_step = (state_q == SRCH_CONFIRM) && (det_match || confirm_late);
  assign confirm_take = confirm_step && det_match;
  assign bursts_end = bursts_done_q && !proc_active_q && !pss_srch_rate_error;
  assign bursts_fail = bursts_end && ((processed_q == '0) || !proc_seq_result.sss_pass
      || !proc_seq_result.pbch_pass);
  assign bursts_pass = bursts_end && !bursts_fail;
  assign round_fail = acq_empty || bursts_fail;
  assign round_return = round_fail && (seq_regs_restarts < regs_seq_cfg.max_restarts);
  assign reject = bursts_fail && round_return;
  assign give_up = pss_srch_rate_error || (round_fail && !round_return);
  assign fin_report = (fin_q == FIN_REPORT);
  assign acq_clear = regs_seq_start || abort || !running || round_return || acq_take;

  // Sequence state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SRCH_IDLE;
    end else if (regs_seq_start) begin
      state_q <= SRCH_ACQUIRE;
    end else if (abort) begin
      state_q <= SRCH_ABORTED;
    end else if (running) begin
      if (acq_take) begin
        state_q <= SRCH_CONFIRM;
      end
      if (round_return) begin
        state_q <= SRCH_ACQUIRE;
      end
      if ((give_up && !ctl_ssb_half) || end_report) begin
        state_q <= SRCH_NOT_FOUND;
      end
      if (final_event) begin
        state_q <= SRCH_FOUND;
      end
    end
  end

  // Detector run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_pss_run <= 1'b0;
      run_wait_q   <= 1'b0;
    end else if (regs_seq_start) begin
      srch_pss_run <= !trk_srch_load_open;
      run_wait_q   <= trk_srch_load_open;
    end else if (abort) begin
      srch_pss_run <= 1'b0;
      run_wait_q   <= 1'b0;
    end else if (running) begin
      // Start the detector once no NCO load of the tracking unit is open
      if (run_wait_q && !trk_srch_load_open) begin
        srch_pss_run <= 1'b1;
        run_wait_q   <= 1'b0;
      end
      // Restart the detector for the next round
      if (round_return) begin
        srch_pss_run <= 1'b0;
        run_wait_q   <= 1'b1;
      end
      if (give_up || final_issue) begin
        srch_pss_run <= 1'b0;
      end
    end
  end

  // Close the acquisition window a cycle after the start vector is taken, so that the start
  // port feeds only flops. The first tick of a round comes tens of cycles after its start, long
  // after the deadline is set.
  logic start_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_taken_q <= 1'b0;
      acq_deadline  <= '0;
    end else begin
      start_taken_q <= running && !regs_seq_start && !abort && pss_srch_start_valid;
      if (start_taken_q) begin
        acq_deadline <= n0_q + acq_span;
      end
    end
  end

  // Acquisition and confirmation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q         <= 1'b0;
      n0_q                 <= '0;
      close_pending_q      <= 1'b0;
      close_at_q           <= '0;
      seq_regs_restarts    <= '0;
      predicted_q          <= '0;
      span_q               <= '0;
      slot_seen_q          <= 1'b0;
      slot_q               <= '0;
      burst_q              <= '0;
      confirm_open_q       <= 1'b0;
      bursts_done_q        <= 1'b0;
      n_id2_q              <= '0;
      hyp_q                <= '0;
      last_at_q            <= '0;
      srch_pss_accept      <= 1'b0;
      srch_trk_acq_valid   <= 1'b0;
      srch_trk_acq         <= '0;
      seq_regs_bursts_seen <= '0;
      seq_regs_rate_error  <= 1'b0;
      seq_regs_acq_at      <= '0;
      seq_regs_acq_metric  <= '0;
    end else begin
      srch_pss_accept    <= 1'b0;
      srch_trk_acq_valid <= 1'b0;

      if (regs_seq_start) begin
        start_seen_q         <= 1'b0;
        close_pending_q      <= 1'b0;
        seq_regs_restarts    <= '0;
        confirm_open_q       <= 1'b0;
        bursts_done_q        <= 1'b0;
        seq_regs_bursts_seen <= '0;
        seq_regs_rate_error  <= 1'b0;
        seq_regs_acq_at      <= '0;
        seq_regs_acq_metric  <= '0;
      end else if (abort) begin
        close_pending_q <= 1'b0;
        confirm_open_q  <= 1'b0;
        bursts_done_q   <= 1'b0;
      end else if (running) begin
        // Keep the start vector of the round and the close of its window
        if (pss_srch_start_valid) begin
          start_seen_q <= 1'b1;
          n0_q         <= pss_srch_start;
        end

        if (acq_late && acq_busy && !close_pending_q) begin
          close_pending_q <= 1'b1;
          close_at_q      <= tick_q.at;
        end
        if (acq_close) begin
          close_pending_q <= 1'b0;
        end

        // Accept the best detection of the window at its first image not yet received
        if (acq_take) begin
          n_id2_q <= best.n_id2;
          hyp_q <= best.cfo_hyp;
          predicted_q <= accept_at;
          span_q <= accept_span;
          slot_seen_q <= 1'b0;
          burst_q <= '0;
          confirm_open_q <= 1'b1;
          seq_regs_acq_at <= best.pss_at;
          seq_regs_acq_metric <= best.metric[PSS_METRIC_W-1:PSS_METRIC_W-32];
          srch_pss_accept <= 1'b1;
          srch_trk_acq_valid <= 1'b1;
          srch_trk_acq <= '{pss_at: accept_at, n_id2: best.n_id2, cfo_hyp: best.cfo_hyp};
        end

        // Find the slot of the predicted PSS symbol
        if (confirm_open_q && fram_trk_sym_valid && (fram_trk_sym.sym == SYM_W'(SSB_FIRST_SYM))
            && (fram_trk_sym.start == span_q)) begin
          slot_seen_q <= 1'b1;
          slot_q      <= fram_trk_sym.abs_slot;
        end

        // Confirm the predicted burst, or skip it when its window has passed
        if (confirm_step) begin
          slot_seen_q <= 1'b0;
          burst_q     <= burst_q + 1'b1;
          if (last_burst) begin
            confirm_open_q <= 1'b0;
            bursts_done_q  <= 1'b1;
          end
          if (det_match) begin
            seq_regs_bursts_seen <= seq_regs_bursts_seen + 1'b1;
            last_at_q <= det_q.pss_at;
            predicted_q <= det_q.pss_at + period;
            span_q <= det_q.pss_at + period_less_cp;
          end else begin
            last_at_q   <= predicted_q;
            predicted_q <= predicted_q + period;
            span_q      <= predicted_q + period_less_cp;
          end
        end

        if (pss_srch_rate_error) begin
          confirm_open_q      <= 1'b0;
          bursts_done_q       <= 1'b0;
          seq_regs_rate_error <= 1'b1;
        end

        if (bursts_end) begin
          bursts_done_q <= 1'b0;
        end

        // Wait for the start of the restarted detector
        if (round_return) begin
          start_seen_q         <= 1'b0;
          close_pending_q      <= 1'b0;
          seq_regs_bursts_seen <= '0;
          seq_regs_restarts    <= seq_regs_restarts + 1'b1;
        end
      end
    end
  end

  assign srch_pss_accept_id = n_id2_q;

  // Exclusion list
  pxo_sss_excl u_excl (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_excl_clear     (regs_seq_start),
      .seq_excl_running   (running),
      .seq_excl_round     (seq_regs_restarts),
      .seq_excl_period    (period),
      .seq_excl_span      (confirm_span),
      .seq_excl_advance   (excl_advance),
      .seq_excl_tick_valid(tick_valid_q),
      .seq_excl_tick_at   (tick_q.at),
      .seq_excl_write     (step_run && reject),
      .seq_excl_n_id2     (n_id2_q),
      .seq_excl_at        (last_at_q),
      .srch_pss_excl      (srch_pss_excl)
  );

  // Grid restarts at a confirmation and at the end, one open at a time
  assign accept_load_at = next_late ? (best_after_at + acq_load_ahead)
      : (best_next_at + acq_load_ahead);
  assign confirm_at = det_q.pss_at + load_ahead;
  assign final_at = last_at_q + period_less_cp;

  pxo_sss_regrid u_regrid (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_regrid_clear     (regs_seq_start || abort),
      .seq_regrid_running   (running),
      .seq_regrid_step      (step_run),
      .seq_regrid_drop      (round_return || give_up),
      .seq_regrid_tick_valid(tick_valid_q),
      .seq_regrid_tick_at   (tick_q.at),
      .seq_regrid_accept    (acq_take),
      .seq_regrid_accept_at (accept_load_at),
      .seq_regrid_confirm   (confirm_take),
      .seq_regrid_confirm_at(confirm_at),
      .seq_regrid_final     (fin_report),
      .seq_regrid_final_at  (final_at),
      .seq_regrid_final_sym (final_sym),
      .regrid_seq_final     (final_issue),
      .srch_trk_regrid_valid(srch_trk_regrid_valid),
      .srch_trk_regrid      (srch_trk_regrid)
  );

  // Burst processing hand-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_proc_start  <= 1'b0;
      seq_proc_slot   <= '0;
      seq_proc_first  <= 1'b0;
      processed_q     <= '0;
      proc_active_q   <= 1'b0;
      proc_timed_q    <= 1'b0;
      proc_deadline_q <= '0;
    end else begin
      seq_proc_start <= 1'b0;

      if (regs_seq_start) begin
        processed_q   <= '0;
        proc_active_q <= 1'b0;
        proc_timed_q  <= 1'b0;
      end else if (abort) begin
        proc_active_q <= 1'b0;
        proc_timed_q  <= 1'b0;
      end else if (running) begin
        // Burst 0 comes before the acquisition load and is never processed
        if (confirm_take && (burst_q != '0) && slot_seen_q && !proc_active_q) begin
          seq_proc_start  <= 1'b1;
          seq_proc_slot   <= slot_q;
          seq_proc_first  <= (processed_q == '0);
          proc_active_q   <= 1'b1;
          proc_timed_q    <= 1'b1;
          proc_deadline_q <= det_q.pss_at + proc_wait;
        end

        // Drop a burst whose symbols were not written in time
        if (proc_late) begin
          proc_timed_q <= 1'b0;
          if (proc_seq_waiting) begin
            proc_active_q <= 1'b0;
          end
        end

        if (proc_seq_done) begin
          processed_q   <= processed_q + 1'b1;
          proc_active_q <= 1'b0;
          proc_timed_q  <= 1'b0;
        end

        // Accumulate a new round from zero
        if (round_return) begin
          processed_q <= '0;
        end
      end
    end
  end

  // End of the search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_q                <= FIN_IDLE;
      reduce_step_q        <= '0;
      offset_q             <= '0;
      ssb_q                <= '0;
      hf_bit_q             <= 1'b0;
      n_id1_q              <= '0;
      align_wait_q         <= 1'b0;
      final_at_q           <= '0;
      srch_trk_align_valid <= 1'b0;
      srch_trk_align       <= '0;
      srch_trk_unshift     <= 1'b0;
      end_wait_q           <= 1'b0;
      unshift_seen_q       <= 1'b0;
      unshift_at_q         <= '0;
      srch_ctl_done        <= 1'b0;
      found_q              <= 1'b0;
    end else begin
      srch_trk_align_valid <= 1'b0;
      srch_trk_unshift     <= 1'b0;
      srch_ctl_done        <= 1'b0;

      if (regs_seq_start) begin
        fin_q          <= FIN_IDLE;
        align_wait_q   <= 1'b0;
        end_wait_q     <= 1'b0;
        unshift_seen_q <= 1'b0;
        found_q        <= 1'b0;
      end else if (abort) begin
        fin_q        <= FIN_IDLE;
        align_wait_q <= 1'b0;
        end_wait_q   <= 1'b0;
        found_q      <= 1'b0;
      end else if (running) begin
        // End without a cell, after taking a half-subcarrier shift out
        if (give_up) begin
          if (ctl_ssb_half) begin
            end_wait_q       <= 1'b1;
            srch_trk_unshift <= 1'b1;
          end else begin
            srch_ctl_done <= 1'b1;
          end
        end

        // Reduce the timing offset of a passing search
        if (bursts_pass) begin
          fin_q         <= FIN_REDUCE;
          reduce_step_q <= '0;
          ssb_q         <= ssb_index;
          hf_bit_q      <= half_frame_bit;
          n_id1_q       <= proc_seq_result.n_id1;
          offset_q      <= $signed(OFFSET_W'(last_at_q - n0_q)) - $signed(OFFSET_W'(delta));
        end
        if (fin_q == FIN_REDUCE) begin
          if (offset_q < 0) begin
            offset_q <= offset_q + ($signed(OFFSET_W'(half_frame)) <<< 10);
          end else begin
            reduce_step_q <= reduce_step_q + 1'b1;
            if (offset_q >= reduce_unit) begin
              offset_q <= offset_q - reduce_unit;
            end
            if (reduce_step_q == 5'(REDUCE_STEPS - 1)) begin
              fin_q <= FIN_REPORT;
            end
          end
        end

        // Ask for the final restart and run until the framer reaches it
        if (fin_report) begin
          fin_q <= FIN_IDLE;
        end
        if (final_issue) begin
          align_wait_q <= 1'b1;
          final_at_q <= final_at;
          srch_trk_align_valid <= 1'b1;
          srch_trk_align <= '{at: final_at, cfo_hyp: hyp_q, cfo_frac: proc_seq_result.cfo_frac};
        end

        // Wait for the vector of the unshift load, then for the next slot start
        if (end_wait_q && trk_srch_unshift_valid) begin
          unshift_seen_q <= 1'b1;
          unshift_at_q   <= trk_srch_unshift_at;
        end
        if (end_report) begin
          end_wait_q     <= 1'b0;
          unshift_seen_q <= 1'b0;
          srch_ctl_done  <= 1'b1;
        end

        if (final_event) begin
          align_wait_q  <= 1'b0;
          srch_ctl_done <= 1'b1;
          found_q       <= 1'b1;
        end
      end else if (!ctl_dp_enable || ctl_dp_clear) begin
        found_q <= 1'b0;
      end
    end
  end

  // Slot counter load
  pxo_sss_slot u_slot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_enable       (ctl_dp_enable),
      .ctl_dp_clear        (ctl_dp_clear),
      .regs_seq_start      (regs_seq_start),
      .regs_seq_frame_write(regs_seq_frame_write),
      .regs_seq_frame_sfn  (regs_seq_frame_sfn),
      .regs_seq_frame_half (regs_seq_frame_half),
      .regs_seq_sfn        (regs_seq_sfn),
      .regs_seq_half       (regs_seq_half),
      .fram_ctl_slot_start (fram_ctl_slot_start),
      .seq_slot_pair       (ssb_q[2:1]),
      .seq_slot_found      (found_q),
      .seq_slot_final      (final_event),
      .srch_ctl_slot_valid (srch_ctl_slot_valid),
      .srch_ctl_slot       (srch_ctl_slot)
  );

  // Results
  logic signed [31:0] cfo_hz;

  assign cfo_hz = 32'(hyp_q) * $signed(CFO_STEP_HZ) + 32'(proc_seq_result.cfo_frac);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_regs_start       <= '0;
      seq_regs_pci         <= '0;
      seq_regs_cfo         <= '0;
      seq_regs_cfo_parts   <= '0;
      seq_regs_t_off       <= '0;
      seq_regs_pss_at      <= '0;
      seq_regs_sss_metric  <= '0;
      seq_regs_pbch_metric <= '0;
    end else if (regs_seq_start || abort) begin
      seq_regs_pci         <= '0;
      seq_regs_cfo         <= '0;
      seq_regs_cfo_parts   <= '0;
      seq_regs_t_off       <= '0;
      seq_regs_pss_at      <= '0;
      seq_regs_sss_metric  <= '0;
      seq_regs_pbch_metric <= '0;
      if (regs_seq_start) begin
        seq_regs_start <= '0;
      end
    end else begin
      if (running && pss_srch_start_valid) begin
        seq_regs_start <= pss_srch_start;
      end
      if (final_event) begin
        seq_regs_pci <= {
          10'd0, n_id2_q, hf_bit_q, ssb_q, 6'd0, 10'(3 * 32'(n_id1_q) + 32'(n_id2_q))
        };
        seq_regs_cfo <= $unsigned(cfo_hz);
        seq_regs_cfo_parts <= {proc_seq_result.cfo_frac, 13'd0, hyp_q};
        seq_regs_t_off <= $unsigned(32'(offset_q));
        seq_regs_pss_at <= last_at_q;
        seq_regs_sss_metric <= proc_seq_result.sss_metric[S_W-1:8];
        seq_regs_pbch_metric <= proc_seq_result.pbch_metric;
      end
    end
  end

  // The configuration registers cannot change while the search runs
  assign srch_pss_cfg = '{n_id2_sel: regs_seq_cfg.n_id2_sel, thr: regs_seq_cfg.thr};
  assign seq_regs_running = running;
  assign seq_regs_state = state_q;
  assign srch_ctl_busy = running;
  assign srch_trk_hold = running;
  assign seq_proc_clear   = regs_seq_start || abort || ctl_dp_clear || !running || end_wait_q
      || round_return;
  assign seq_proc_n_id2 = n_id2_q;

  // Drop in the cycle of the deadline tick, so that a burst cannot start while it is dropped
  assign seq_proc_drop = running && !abort && !regs_seq_start && proc_late && proc_seq_waiting;

endmodule
