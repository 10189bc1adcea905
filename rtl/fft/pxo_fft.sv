// Block floating-point FFT

module pxo_fft
  import pxo_pkg::*;
  import pxo_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    // Only the FFT size of the carrier is needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta,

    output logic          fft_reb_valid,
    output fft_reb_beat_t fft_reb_beat,
    output logic          fft_reb_done_valid,
    output fft_reb_done_t fft_reb_done,

    output logic fft_ctl_busy
);

  localparam int unsigned SYMBOLS_W = 2;

  logic           [    BIN_W-1:0]                      half_last;
  logic           [          1:0]                      first_stage;
  fft_ctl_t                                            norm_ctl;
  logic           [          1:0][IN_W-1:0]            norm_re;
  logic           [          1:0][IN_W-1:0]            norm_im;
  fft_rec_table_t                                      rec_table;
  fft_ctl_t       [     STAGES:0]                      chain_ctl;
  logic           [     STAGES:0][     1:0][MAX_W-1:0] chain_re;
  logic           [     STAGES:0][     1:0][MAX_W-1:0] chain_im;
  logic           [SYMBOLS_W-1:0]                      symbols_q;
  logic                                                symbol_start;

  // Decode the transform size
  assign half_last   = BIN_W'((pxo_fft_len(ctl_carrier_cfg.fft_size) >> 1) - 13'd1);
  assign first_stage = 2'(FFT_4096) - 2'(ctl_carrier_cfg.fft_size);

  // Normalize the input and fix the exponent
  pxo_fft_norm u_norm (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_clear),
      .half_last     (half_last),
      .fram_fft_valid(fram_fft_valid),
      .fram_fft_beat (fram_fft_beat),
      .fram_fft_meta (fram_fft_meta),
      .norm_ctl      (norm_ctl),
      .norm_re       (norm_re),
      .norm_im       (norm_im),
      .rec_table     (rec_table)
  );

  // Append the fraction bits of the resource element
  assign chain_ctl[0] = norm_ctl;
  for (genvar lane = 0; lane < 2; lane++) begin : g_chain_in
    assign chain_re[0][lane] = $unsigned(MAX_W'($signed({norm_re[lane], RE_FRAC_W'(0)})));
    assign chain_im[0][lane] = $unsigned(MAX_W'($signed({norm_im[lane], RE_FRAC_W'(0)})));
  end

  // Chain the butterfly stages, entering at the stage of the transform size
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    localparam int unsigned IN_STAGE_W = stage_width(stage) - 1;
    localparam int unsigned OUT_STAGE_W = stage_width(stage);

    fft_ctl_t                        in_ctl;
    logic     [1:0][ IN_STAGE_W-1:0] in_re;
    logic     [1:0][ IN_STAGE_W-1:0] in_im;
    logic     [1:0][OUT_STAGE_W-1:0] out_re;
    logic     [1:0][OUT_STAGE_W-1:0] out_im;
    logic                            entry;

    if (stage <= ENTRY_STAGES) begin : g_entry
      assign entry = first_stage == 2'($unsigned(stage - 1));
    end else begin : g_inner
      assign entry = 1'b0;
    end

    always_comb begin
      if (entry) begin
        in_ctl = chain_ctl[0];
        for (int lane = 0; lane < 2; lane++) begin
          in_re[lane] = chain_re[0][lane][IN_STAGE_W-1:0];
          in_im[lane] = chain_im[0][lane][IN_STAGE_W-1:0];
        end
      end else if (stage == 1) begin
        in_ctl = '0;
        in_re  = '0;
        in_im  = '0;
      end else begin
        in_ctl = chain_ctl[stage-1];
        for (int lane = 0; lane < 2; lane++) begin
          in_re[lane] = chain_re[stage-1][lane][IN_STAGE_W-1:0];
          in_im[lane] = chain_im[stage-1][lane][IN_STAGE_W-1:0];
        end
      end
    end

    pxo_fft_stage #(
        .STAGE(stage)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (ctl_dp_clear),
        .half_last(half_last),
        .in_ctl   (in_ctl),
        .in_re    (in_re),
        .in_im    (in_im),
        .out_ctl  (chain_ctl[stage]),
        .out_re   (out_re),
        .out_im   (out_im)
    );

    if (OUT_STAGE_W < MAX_W) begin : g_widen
      for (genvar lane = 0; lane < 2; lane++) begin : g_lane
        assign chain_re[stage][lane] = $unsigned(MAX_W'($signed(out_re[lane])));
        assign chain_im[stage][lane] = $unsigned(MAX_W'($signed(out_im[lane])));
      end
    end else begin : g_full
      assign chain_re[stage] = out_re;
      assign chain_im[stage] = out_im;
    end
  end

  // Scale, saturate and count
  pxo_fft_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (ctl_dp_clear),
      .half_last         (half_last),
      .fft_size          (ctl_carrier_cfg.fft_size),
      .last_ctl          (chain_ctl[STAGES]),
      .last_re           (chain_re[STAGES]),
      .last_im           (chain_im[STAGES]),
      .rec_table         (rec_table),
      .fft_reb_valid     (fft_reb_valid),
      .fft_reb_beat      (fft_reb_beat),
      .fft_reb_done_valid(fft_reb_done_valid),
      .fft_reb_done      (fft_reb_done)
  );

  // Count the symbols between their first input beat and their done record. The checker
  // allows two at most.
  assign symbol_start = fram_fft_valid && fram_fft_beat.first && (fram_fft_beat.ant == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_q <= '0;
    end else if (ctl_dp_clear) begin
      symbols_q <= '0;
    end else if (symbol_start != fft_reb_done_valid) begin
      symbols_q <= symbol_start ? symbols_q + 1'b1 : symbols_q - 1'b1;
    end
  end

  assign fft_ctl_busy = symbols_q != '0;

endmodule
