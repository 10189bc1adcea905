// Channel estimation

module pxo_chest
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic            ctl_dp_clear,
    // The unit reads the FFT size, the back-off and the Wiener set of these three
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t    ctl_carrier_cfg,
    input fram_cfg_t       ctl_fram_cfg,
    input be_cfg_t         ctl_be_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input inflight_table_t ctl_be_table,

    // LS values from DMRS extraction
    input  logic             dmrs_chest_valid,
    output logic             dmrs_chest_ready,
    input  dmrs_chest_beat_t dmrs_chest_beat,

    // Channel sets
    output logic       chest_mmse_valid,
    input  logic       chest_mmse_ready,
    output chest_set_t chest_mmse_set,

    // Set choice thresholds and figures
    input  sel_cfg_t    regs_chest_sel,
    output logic        chest_regs_sel_valid,
    output sel_status_t chest_regs_sel,

    // Measurements
    output logic        chest_ctl_meas_valid,
    output chest_meas_t chest_ctl_meas,
    output logic        chest_trk_meas_valid,
    output chest_meas_t chest_trk_meas
);

  // Store write and read
  logic                                 wr_valid;
  logic        [      PAGE_W-1:0]       wr_page;
  logic        [STORE_ADDR_W-1:0]       wr_addr;
  ls_vec_t                              wr_data;
  ls_vec_t     [      N_BANK-1:0]       rd_data;
  logic        [      N_PAGE-1:0]       page_release;

  // Set choice
  logic        [             2:0]       auto_set;
  logic                                 auto_pending;
  logic                                 occ0_open;

  // Occasion correlation
  logic                                 corr_start;
  logic                                 corr_done;
  logic                                 row_valid_q;
  logic                                 row_prev_q;
  logic        [        BANK_W:0]       row_count_q;
  logic        [      BANK_W-1:0]       row_low_q;
  logic                                 row_end_q;
  logic signed [      CORR_W-1:0]       occ_corr_re;
  logic signed [      CORR_W-1:0]       occ_corr_im;

  // Occasion records
  logic                                 rec_valid;
  logic                                 rec_pop;
  occ_rec_t                             rec;

  // Walk
  logic                                 op_valid;
  mac_op_t                              op;
  group_cfg_t                           cfg;
  // The measurement report takes the record's measured fields only
  /* verilator lint_off UNUSEDSIGNAL */
  occ_rec_t                             cfg_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 noise_start;
  logic                                 noise_end;
  logic                                 noise_done;
  logic                                 set_credit;
  logic                                 set_issue;
  logic        [   OUT_CNT_W-1:0]       sets_open_q;

  // ROMs
  logic        [       ROW_W-1:0]       interp_row;
  logic        [ NOISE_ROW_W-1:0]       noise_row;

  // Filter results
  logic                                 res_valid;
  mac_op_t                              res_op;
  acc_vec_t                             res_even;
  acc_vec_t                             res_odd;
  ls_vec_t                              res_self;
  logic                                 res_has_self;
  logic        [       N_ANT-1:0][15:0] nv;
  exp_t                                 nv_exp;
  logic                                 set_pop;

  pxo_chest_ingest u_ingest (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_clear),
      .ctl_be_table(ctl_be_table),
      .wiener_auto (ctl_be_cfg.wiener_auto),
      .wiener_set  (ctl_be_cfg.wiener_set),
      .backoff     (ctl_fram_cfg.backoff),
      .fft_size    (ctl_carrier_cfg.fft_size),
      .auto_set    (auto_set),
      .auto_pending(auto_pending),
      .occ0_open   (occ0_open),
      .beat_valid  (dmrs_chest_valid),
      .beat_ready  (dmrs_chest_ready),
      .beat        (dmrs_chest_beat),
      .wr_valid    (wr_valid),
      .wr_page     (wr_page),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .page_release(page_release),
      .rec_valid   (rec_valid),
      .rec_pop     (rec_pop),
      .rec         (rec)
  );

  pxo_chest_store u_store (
      .clk     (clk),
      .wr_valid(wr_valid),
      .wr_page (wr_page),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_valid(op_valid),
      .rd_page (op.page),
      .rd_base (op.base),
      .rd_data (rd_data)
  );

  pxo_chest_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_clear),
      .ctl_be_table(ctl_be_table),
      .rec_valid   (rec_valid),
      .rec         (rec),
      .rec_pop     (rec_pop),
      .op_valid    (op_valid),
      .op          (op),
      .cfg         (cfg),
      .cfg_rec     (cfg_rec),
      .noise_start (noise_start),
      .noise_end   (noise_end),
      .noise_done  (noise_done),
      .corr_start  (corr_start),
      .corr_done   (corr_done),
      .set_credit  (set_credit),
      .set_issue   (set_issue),
      .page_release(page_release)
  );

  pxo_chest_wiener_rom u_wiener_rom (
      .clk     (clk),
      .rom_en  (op_valid && !op.noise),
      .rom_addr(op.row),
      .rom_row (interp_row)
  );

  pxo_chest_noise_rom u_noise_rom (
      .clk     (clk),
      .rom_en  (op_valid && op.noise),
      .rom_addr(op.row[NOISE_ADDR_W-1:0]),
      .rom_row (noise_row)
  );

  pxo_chest_mac u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_clear),
      .op_valid    (op_valid),
      .op          (op),
      .rd_data     (rd_data),
      .interp_row  (interp_row),
      .noise_row   (noise_row),
      .res_valid   (res_valid),
      .res_op      (res_op),
      .res_even    (res_even),
      .res_odd     (res_odd),
      .res_self    (res_self),
      .res_has_self(res_has_self)
  );

  pxo_chest_noise u_noise (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_clear),
      .store_exp     (cfg.store_exp),
      .double_symbol (cfg.double_symbol),
      .noise_start   (noise_start),
      .noise_end     (noise_end),
      .noise_done    (noise_done),
      .noise_weight  (noise_row[NOISE_ROW_W-1-:NW_W]),
      .res_valid     (res_valid),
      .res_noise     (res_op.noise),
      .res_part      (res_op.part),
      .res_last_part (res_op.last_part),
      .res_complex   (res_op.complex_row),
      .res_window_end(res_op.window_end),
      .res_even      (res_even),
      .res_odd       (res_odd),
      .res_self      (res_self),
      .res_has_self  (res_has_self),
      .nv            (nv),
      .nv_exp        (nv_exp)
  );

  pxo_chest_out u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .cfg      (cfg),
      .nv       (nv),
      .nv_exp   (nv_exp),
      .res_valid(res_valid),
      .res_op   (res_op),
      .res_even (res_even),
      .res_odd  (res_odd),
      .set_valid(chest_mmse_valid),
      .set_ready(chest_mmse_ready),
      .set      (chest_mmse_set),
      .set_pop  (set_pop)
  );

  // Correlate combo 0 with the previous occasion, rows arriving a cycle after their read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= op_valid && op.corr;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid && op.corr) begin
      row_prev_q  <= op.corr_prev;
      row_count_q <= op.corr_count;
      row_low_q   <= op.base[BANK_W-1:0];
      row_end_q   <= op.corr_end;
    end
  end

  pxo_chest_xcorr u_xcorr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_dp_clear),
      .corr_start(corr_start),
      .row_valid (row_valid_q),
      .row_prev  (row_prev_q),
      .row_count (row_count_q),
      .row_low   (row_low_q),
      .row_end   (row_end_q),
      .rd_data   (rd_data),
      .corr_done (corr_done),
      .corr_re   (occ_corr_re),
      .corr_im   (occ_corr_im)
  );

  // Choose the set of the next slot from each slot's first occasion
  pxo_chest_select u_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_clear),
      .sel_cfg     (regs_chest_sel),
      .occ0_open   (occ0_open),
      .meas_valid  (noise_done),
      .meas_occ    (cfg_rec.occ),
      .meas_power  (cfg_rec.power),
      .meas_corr_re(cfg_rec.corr_re),
      .meas_corr_im(cfg_rec.corr_im),
      .meas_count  (cfg_rec.count),
      .meas_exp    (cfg_rec.exponent),
      .meas_type2  (ctl_be_table[cfg_rec.idx].desc.mode.dmrs_type == DMRS_TYPE2),
      .meas_slot   (ctl_be_table[cfg_rec.idx].desc.slot.abs_slot),
      .meas_nv     (nv),
      .meas_nv_exp (nv_exp),
      .auto_set    (auto_set),
      .auto_pending(auto_pending),
      .status_valid(chest_regs_sel_valid),
      .status      (chest_regs_sel)
  );

  // Count sets between issue and output so the FIFO never overflows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_open_q <= '0;
    end else if (ctl_dp_clear) begin
      sets_open_q <= '0;
    end else begin
      sets_open_q <= sets_open_q + OUT_CNT_W'(set_issue) - OUT_CNT_W'(set_pop);
    end
  end

  assign set_credit = (sets_open_q < OUT_CNT_W'(OUT_DEPTH));

  // Report the measurements of an occasion with the noise of its group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_ctl_meas_valid <= 1'b0;
    end else if (ctl_dp_clear) begin
      chest_ctl_meas_valid <= 1'b0;
    end else begin
      chest_ctl_meas_valid <= noise_done;
    end
  end

  always_ff @(posedge clk) begin
    if (noise_done) begin
      chest_ctl_meas.idx <= cfg_rec.idx;
      chest_ctl_meas.occ <= cfg_rec.occ;
      chest_ctl_meas.count <= cfg_rec.count;
      chest_ctl_meas.exponent <= cfg_rec.exponent;
      chest_ctl_meas.power <= cfg_rec.power;
      chest_ctl_meas.corr_re <= cfg_rec.corr_re;
      chest_ctl_meas.corr_im <= cfg_rec.corr_im;
      chest_ctl_meas.nv_exp <= nv_exp;
      chest_ctl_meas.nv <= nv;
      chest_ctl_meas.occ_corr_valid <= 1'b0;
      chest_ctl_meas.occ_corr_re <= '0;
      chest_ctl_meas.occ_corr_im <= '0;
      chest_ctl_meas.wiener_set <= '0;
    end
  end

  // Report to tracking after the correlation walk, or with the noise for occasion 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_trk_meas_valid <= 1'b0;
    end else if (ctl_dp_clear) begin
      chest_trk_meas_valid <= 1'b0;
    end else begin
      chest_trk_meas_valid <= (noise_done && (cfg_rec.occ == '0)) || corr_done;
    end
  end

  always_ff @(posedge clk) begin
    if (noise_done) begin
      chest_trk_meas.idx <= cfg_rec.idx;
      chest_trk_meas.occ <= cfg_rec.occ;
      chest_trk_meas.count <= cfg_rec.count;
      chest_trk_meas.exponent <= cfg_rec.exponent;
      chest_trk_meas.power <= cfg_rec.power;
      chest_trk_meas.corr_re <= cfg_rec.corr_re;
      chest_trk_meas.corr_im <= cfg_rec.corr_im;
      chest_trk_meas.nv_exp <= nv_exp;
      chest_trk_meas.nv <= nv;
      chest_trk_meas.occ_corr_valid <= 1'b0;
      chest_trk_meas.occ_corr_re <= '0;
      chest_trk_meas.occ_corr_im <= '0;
      chest_trk_meas.wiener_set <= cfg_rec.wiener_set;
    end else if (corr_done) begin
      chest_trk_meas.occ_corr_valid <= 1'b1;
      chest_trk_meas.occ_corr_re <= occ_corr_re;
      chest_trk_meas.occ_corr_im <= occ_corr_im;
    end
  end

endmodule
