// Buffer write proof harness

module pxo_reb_fv
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    input logic         ctl_reb_flush,
    input carrier_cfg_t ctl_carrier_cfg,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta,

    input logic          fft_reb_valid,
    input fft_reb_beat_t fft_reb_beat,
    input logic          fft_reb_done_valid,
    input fft_reb_done_t fft_reb_done,

    input logic       ctl_reb_claim_valid,
    input reb_claim_t ctl_reb_claim,

    input logic                     dmrs_reb_rd_valid,
    input reb_pos_t                 dmrs_reb_rd_pos,
    input logic          [SC_W-1:0] dmrs_reb_rd_sc,
    input logic                     dmrs_reb_release,
    input reb_pos_t                 dmrs_reb_release_pos,
    input inflight_idx_t            dmrs_reb_release_idx,

    input logic                     eq_reb_rd_valid,
    input reb_pos_t                 eq_reb_rd_pos,
    input logic          [SC_W-1:0] eq_reb_rd_sc,
    input logic                     eq_reb_release,
    input reb_pos_t                 eq_reb_release_pos,
    input inflight_idx_t            eq_reb_release_idx
);

  localparam int unsigned HALF_FFT = 256;
  localparam int unsigned N_RB_FIT = 42;

  logic             reb_dmrs_rd_ready;
  logic             reb_dmrs_rd_valid;
  re_vec_t          reb_dmrs_rd_data;
  logic             reb_eq_rd_ready;
  logic             reb_eq_rd_valid;
  re_vec_t          reb_eq_rd_data;
  reb_sym_table_t   reb_sym_table;
  reb_overrun_vec_t reb_ctl_overrun;

  pxo_reb u_reb (.*);

  pxo_fft_account_chk u_fft_chk (.*);

  pxo_reb_account_chk u_reb_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_clear      (ctl_dp_clear),
      .ctl_carrier_cfg   (ctl_carrier_cfg),
      .fft_reb_valid     (fft_reb_valid),
      .fft_reb_beat      (fft_reb_beat),
      .fft_reb_done_valid(fft_reb_done_valid),
      .fft_reb_done      (fft_reb_done),
      .reb_wr_valid      (u_reb.wr_valid_q),
      .reb_wr_pos        (u_reb.wr_pos_q),
      .reb_wr_ant        (u_reb.wr_ant_q),
      .reb_wr_half_en    (u_reb.wr_half_en_q),
      .reb_wr_addr       ({SC_W'(u_reb.wr_addr_q[1]), SC_W'(u_reb.wr_addr_q[0])}),
      .reb_done_valid    (u_reb.done_valid_q),
      .reb_done_pos      (u_reb.done_pos_q)
  );

  // Start in reset, and count the cycles since reset up to three
  logic               init_q = 1'b1;
  logic         [1:0] since_reset_q;
  carrier_cfg_t       cfg_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    cfg_q  <= cfg_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 2'd3) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // Beat index k of the bin pair that holds the watched subcarrier
  logic [SC_W-1:0] half_band;
  logic [SC_W-1:0] watch_k;

  assign half_band = SC_W'(ctl_carrier_cfg.n_rb) * SC_W'(SC_PER_RB / 2);
  assign watch_k = (u_reb_chk.watch_sc >= half_band) ? u_reb_chk.watch_sc - half_band :
      u_reb_chk.watch_sc - half_band + SC_W'(HALF_FFT);

  // Environment: one carrier of N = 512. The FFT keeps its output rules, because the sby file
  // turns the assertions of pxo_fft_account_chk, which the FFT proof proves, into assumptions.
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (ctl_carrier_cfg == cfg_q);
    assume (ctl_carrier_cfg.fft_size == FFT_512);
    assume ((ctl_carrier_cfg.n_rb != '0) && (ctl_carrier_cfg.n_rb <= RB_W'(N_RB_FIT)));

    // A flush comes at the search's alignment, when no slot is in flight, so no claim waits,
    // no need is held and no release is owed
    assume (!ctl_reb_flush || (!ctl_reb_claim_valid && !u_reb.u_own.pending_q[0].valid &&
        !u_reb.u_own.pending_q[1].valid && (u_reb.u_own.need_q == '0) &&
        (u_reb.u_own.stale_q == '0)));

    // Watch the bin pair and the antenna of the watched subcarrier
    assume (u_reb_chk.watch_sc < (half_band << 1));
    assume (u_fft_chk.watch_bin == BIN_W'(watch_k));
    assume (u_fft_chk.watch_ant == u_reb_chk.watch_ant);
  end

  // The lemma_ assertions below are invariants that make the properties inductive. They are
  // proved like the properties.
  logic watched_pending;
  logic [1:0] hits_at_done_q;

  assign watched_pending = u_reb_chk.beat_v_q && (u_reb_chk.beat_q.ant == u_reb_chk.watch_ant) &&
      (u_reb_chk.beat_q.bin == u_fft_chk.watch_bin);

  always_ff @(posedge clk) begin
    if (fft_reb_done_valid) begin
      hits_at_done_q <= u_fft_chk.watch_bin_hits_q;
    end
  end

  always_comb begin
    lemma_carrier :
    assert (!rst_n || since_reset_q == '0 ||
        ((u_reb.half_band == half_band) &&
         (u_reb.lower_first == BIN_W'(HALF_FFT) - BIN_W'(half_band))));
    lemma_bin_hits : assert (!rst_n || (u_fft_chk.watch_bin_hits_q <= 2'd1));
    lemma_beat :
    assert (!rst_n || !u_reb_chk.beat_v_q || (u_reb_chk.beat_q.bin < BIN_W'(HALF_FFT)));
    lemma_quiet :
    assert (!rst_n || since_reset_q == 2'd3 || !(u_reb_chk.beat_v_q || u_reb_chk.done_v_q ||
        u_reb.wr_valid_q || u_reb.done_valid_q));
    lemma_hits :
    assert (!rst_n || u_reb_chk.done_v_q ||
        (2'(u_reb_chk.watch_re_hits_q) + 2'(watched_pending) == u_fft_chk.watch_bin_hits_q));
    lemma_hits_done :
    assert (!rst_n || !u_reb_chk.done_v_q ||
        ((u_reb_chk.watch_re_hits_q == hits_at_done_q) &&
         (u_fft_chk.watch_bin_hits_q == 2'(watched_pending))));
  end

  // After a flush no entry reads written and no need is held until the first done record of a
  // symbol 0, so no reader or claim can take a symbol of the old numbering
  logic table_written;

  always_comb begin
    table_written = 1'b0;
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      table_written = table_written || u_reb.u_own.table_q[pos].written;
    end
  end

  always_comb begin
    p_flush_hold :
    assert (!rst_n || !u_reb.u_own.done_hold_q || (!table_written && (u_reb.u_own.need_q == '0)));
  end

  // Reach a watched write, a written symbol and a written symbol after a clear
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      cleared_q <= 1'b1;
    end
  end

  always_comb begin
    c_watched_write : cover (rst_n && (|u_reb_chk.watch_re_hit));
    c_symbol_written : cover (rst_n && u_reb.done_valid_q && (u_reb_chk.watch_re_hits_q == 2'd1));
    c_written_after_clear :
    cover (rst_n && cleared_q && u_reb.done_valid_q && (u_reb_chk.watch_re_hits_q == 2'd1));
    c_flush_ends :
    cover (rst_n && u_reb.u_own.done_hold_q && !u_reb.u_own.beat_hold_q && u_reb.u_own.done_take);
  end

endmodule
