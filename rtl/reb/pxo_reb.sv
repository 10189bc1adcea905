// Resource-element buffer

module pxo_reb
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,
    input logic ctl_reb_flush,
    // The carrier struct also serves the framer and the search, so its other fields stay unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic          fft_reb_valid,
    // The table takes the exponent from the done record, so the copy in each beat stays unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_reb_beat_t fft_reb_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          fft_reb_done_valid,
    input fft_reb_done_t fft_reb_done,

    input logic       ctl_reb_claim_valid,
    input reb_claim_t ctl_reb_claim,

    input  logic                     dmrs_reb_rd_valid,
    input  reb_pos_t                 dmrs_reb_rd_pos,
    input  logic          [SC_W-1:0] dmrs_reb_rd_sc,
    output logic                     reb_dmrs_rd_ready,
    output logic                     reb_dmrs_rd_valid,
    output re_vec_t                  reb_dmrs_rd_data,
    input  logic                     dmrs_reb_release,
    input  reb_pos_t                 dmrs_reb_release_pos,
    input  inflight_idx_t            dmrs_reb_release_idx,

    input  logic                     eq_reb_rd_valid,
    input  reb_pos_t                 eq_reb_rd_pos,
    input  logic          [SC_W-1:0] eq_reb_rd_sc,
    output logic                     reb_eq_rd_ready,
    output logic                     reb_eq_rd_valid,
    output re_vec_t                  reb_eq_rd_data,
    input  logic                     eq_reb_release,
    input  reb_pos_t                 eq_reb_release_pos,
    input  inflight_idx_t            eq_reb_release_idx,

    output reb_sym_table_t   reb_sym_table,
    output reb_overrun_vec_t reb_ctl_overrun
);

  localparam int unsigned N_HALF = 2;
  localparam int unsigned N_READER = 2;
  localparam int unsigned READER_DMRS = 0;
  localparam int unsigned READER_EQ = 1;
  localparam int unsigned BANK_DEPTH = FFT_MAX / 2;
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned HALF_LOWER = 0;
  localparam int unsigned HALF_UPPER = 1;

  logic          [    BIN_W-1:0]                                     cfg_half_fft;
  logic          [     SC_W-1:0]                                     cfg_half_band;
  logic          [     SC_W-1:0]                                     half_band;
  logic          [    BIN_W-1:0]                                     lower_first;

  logic                                                              wr_valid_q;
  abs_slot_t                                                         wr_slot_q;
  reb_pos_t                                                          wr_pos_q;
  logic          [    ANT_W-1:0]                                     wr_ant_q;
  logic          [   N_HALF-1:0]                                     wr_half_en_q;
  logic          [   N_HALF-1:0][ADDR_W-1:0]                         wr_addr_q;
  cplx_re_t      [   N_HALF-1:0]                                     wr_data_q;
  logic                                                              done_valid_q;
  fft_reb_done_t                                                     done_q;
  reb_pos_t                                                          done_pos_q;

  logic          [ N_READER-1:0]                                     rd_valid;
  reb_pos_t      [ N_READER-1:0]                                     rd_pos;
  logic          [ N_READER-1:0][  SC_W-1:0]                         rd_sc;
  logic          [ N_READER-1:0]                                     rd_half;
  logic          [ N_READER-1:0][N_HALF-1:0][ADDR_W-1:0]             rd_addr;
  logic          [ N_READER-1:0]                                     rd_write_block;
  logic          [ N_READER-1:0]                                     rd_ready;
  logic          [ N_READER-1:0]                                     rd_accept;

  logic          [ N_READER-1:0]                                     data_v_q;
  reb_pos_t      [ N_READER-1:0]                                     data_pos_q;
  logic          [ N_READER-1:0]                                     data_half_q;
  logic          [ N_READER-1:0]                                     out_v_q;
  re_vec_t       [ N_READER-1:0]                                     out_data_q;

  logic          [N_REB_POS-1:0]                                     pos_write;
  logic          [N_REB_POS-1:0]                                     pos_dmrs_read;
  logic          [N_REB_POS-1:0][ N_ANT-1:0][N_HALF-1:0]             bank_en;
  logic          [N_REB_POS-1:0][ N_ANT-1:0][N_HALF-1:0]             bank_we;
  logic          [N_REB_POS-1:0][ N_ANT-1:0][N_HALF-1:0][ADDR_W-1:0] bank_addr;
  cplx_re_t      [N_REB_POS-1:0][ N_ANT-1:0][N_HALF-1:0]             bank_rdata;

  // Size the half-bands from the carrier
  // Both registers load from the configuration ports, which have two cycles to settle, so
  // neither is computed from the other.
  assign cfg_half_fft  = BIN_W'(pxo_fft_len(ctl_carrier_cfg.fft_size) >> 1);
  assign cfg_half_band = SC_W'(ctl_carrier_cfg.n_rb) * SC_W'(SC_PER_RB / 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_band   <= '0;
      lower_first <= '0;
    end else begin
      half_band   <= cfg_half_band;
      lower_first <= cfg_half_fft - BIN_W'(cfg_half_band);
    end
  end

  // Register each write beat with its banks and addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      done_valid_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      wr_valid_q   <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      wr_valid_q   <= fft_reb_valid;
      done_valid_q <= fft_reb_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_reb_valid) begin
      wr_slot_q                <= fft_reb_beat.abs_slot;
      wr_pos_q                 <= pxo_reb_pos(fft_reb_beat.abs_slot, fft_reb_beat.sym);
      wr_ant_q                 <= fft_reb_beat.ant;
      wr_half_en_q[HALF_UPPER] <= (SC_W'(fft_reb_beat.bin) < half_band);
      wr_half_en_q[HALF_LOWER] <= (fft_reb_beat.bin >= lower_first);
      wr_addr_q[HALF_UPPER]    <= fft_reb_beat.bin;
      wr_addr_q[HALF_LOWER]    <= fft_reb_beat.bin - lower_first;
      wr_data_q[HALF_UPPER]    <= fft_reb_beat.re[0];
      wr_data_q[HALF_LOWER]    <= fft_reb_beat.re[1];
    end
    if (fft_reb_done_valid) begin
      done_q     <= fft_reb_done;
      done_pos_q <= pxo_reb_pos(fft_reb_done.abs_slot, fft_reb_done.sym);
    end
  end

  // Locate each read request
  assign rd_valid = {eq_reb_rd_valid, dmrs_reb_rd_valid};
  assign rd_pos   = {eq_reb_rd_pos, dmrs_reb_rd_pos};
  assign rd_sc    = {eq_reb_rd_sc, dmrs_reb_rd_sc};

  always_comb begin
    for (int unsigned reader = 0; reader < N_READER; reader++) begin
      rd_half[reader] = (rd_sc[reader] >= half_band);
      rd_addr[reader][HALF_LOWER] = ADDR_W'(rd_sc[reader]);
      rd_addr[reader][HALF_UPPER] = ADDR_W'(rd_sc[reader] - half_band);
      rd_write_block[reader] = wr_valid_q && (wr_pos_q == rd_pos[reader]);
    end
  end

  // Let the FFT write win, then pxo_dmrs over pxo_eq
  // Both refusals compare whole ring positions. The half-band compare of the subcarrier is
  // too slow for a ready that answers the request in the same cycle, so it only steers banks.
  assign rd_ready[READER_DMRS] = !rd_write_block[READER_DMRS];
  assign rd_ready[READER_EQ] = !rd_write_block[READER_EQ] &&
      !(rd_valid[READER_DMRS] && (rd_pos[READER_DMRS] == rd_pos[READER_EQ]));
  assign rd_accept = rd_valid & rd_ready;

  assign reb_dmrs_rd_ready = rd_ready[READER_DMRS];
  assign reb_eq_rd_ready = rd_ready[READER_EQ];

  // Find the owner of each position
  always_comb begin
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      pos_write[pos] = wr_valid_q && (wr_pos_q == REB_POS_W'(pos));
      pos_dmrs_read[pos] = rd_valid[READER_DMRS] && (rd_pos[READER_DMRS] == REB_POS_W'(pos));
    end
  end

  // Drive the banks, one owner each per cycle
  // An accepted read never meets the write or the other reader on its position, so the
  // address is chosen by position alone and keeps the accept and the half-band compare off
  // the address fan-out.
  always_comb begin
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        for (int unsigned half = 0; half < N_HALF; half++) begin
          bank_we[pos][ant][half] = pos_write[pos] && (wr_ant_q == ANT_W'(ant)) &&
              wr_half_en_q[half];
          bank_en[pos][ant][half] = bank_we[pos][ant][half];
          for (int unsigned reader = 0; reader < N_READER; reader++) begin
            if (rd_accept[reader] && (rd_pos[reader] == REB_POS_W'(pos)) &&
                (rd_half[reader] == half[0])) begin
              bank_en[pos][ant][half] = 1'b1;
            end
          end
          if (pos_write[pos]) begin
            bank_addr[pos][ant][half] = wr_addr_q[half];
          end else if (pos_dmrs_read[pos]) begin
            bank_addr[pos][ant][half] = rd_addr[READER_DMRS][half];
          end else begin
            bank_addr[pos][ant][half] = rd_addr[READER_EQ][half];
          end
        end
      end
    end
  end

  for (genvar pos = 0; pos < N_REB_POS; pos++) begin : g_pos
    for (genvar ant = 0; ant < N_ANT; ant++) begin : g_ant
      for (genvar half = 0; half < N_HALF; half++) begin : g_half
        pxo_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(2 * RE_W)
        ) u_bank (
            .clk  (clk),
            .en   (bank_en[pos][ant][half]),
            .we   (bank_we[pos][ant][half]),
            .addr (bank_addr[pos][ant][half]),
            .wdata(wr_data_q[half]),
            .rdata(bank_rdata[pos][ant][half])
        );
      end
    end
  end

  // Return the four antennas two cycles after the accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_v_q <= '0;
      out_v_q  <= '0;
    end else if (ctl_dp_clear) begin
      data_v_q <= '0;
      out_v_q  <= '0;
    end else begin
      data_v_q <= rd_accept;
      out_v_q  <= data_v_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned reader = 0; reader < N_READER; reader++) begin
      if (rd_accept[reader]) begin
        data_pos_q[reader]  <= rd_pos[reader];
        data_half_q[reader] <= rd_half[reader];
      end
      if (data_v_q[reader]) begin
        for (int unsigned ant = 0; ant < N_ANT; ant++) begin
          out_data_q[reader][ant] <= bank_rdata[data_pos_q[reader]][ant][data_half_q[reader]];
        end
      end
    end
  end

  assign reb_dmrs_rd_valid = out_v_q[READER_DMRS];
  assign reb_dmrs_rd_data  = out_data_q[READER_DMRS];
  assign reb_eq_rd_valid   = out_v_q[READER_EQ];
  assign reb_eq_rd_data    = out_data_q[READER_EQ];

  // Symbol table and ownership
  pxo_reb_own u_own (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_reb_flush       (ctl_reb_flush),
      .wr_valid            (wr_valid_q),
      .wr_pos              (wr_pos_q),
      .wr_slot             (wr_slot_q),
      .done_valid          (done_valid_q),
      .done                (done_q),
      .done_pos            (done_pos_q),
      .ctl_reb_claim_valid (ctl_reb_claim_valid),
      .ctl_reb_claim       (ctl_reb_claim),
      .dmrs_reb_release    (dmrs_reb_release),
      .dmrs_reb_release_pos(dmrs_reb_release_pos),
      .dmrs_reb_release_idx(dmrs_reb_release_idx),
      .eq_reb_release      (eq_reb_release),
      .eq_reb_release_pos  (eq_reb_release_pos),
      .eq_reb_release_idx  (eq_reb_release_idx),
      .reb_sym_table       (reb_sym_table),
      .reb_ctl_overrun     (reb_ctl_overrun)
  );

endmodule
