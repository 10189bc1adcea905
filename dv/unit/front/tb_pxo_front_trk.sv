// Front-end tracking port test

module tb_pxo_front_trk;
  import pxo_pkg::*;

  localparam int unsigned N = 512;
  localparam int unsigned CP_LONG = 11 * N / 128;
  localparam int unsigned CP_NORMAL = 9 * N / 128;
  localparam int unsigned GRID_OFFSET = 37;
  localparam int unsigned RESTART_AT = 9000;
  localparam int unsigned RESTART_SYM = 5;
  localparam int unsigned NCO_AT = 3000;
  localparam int unsigned SLIP_AFTER = 12000;
  localparam int unsigned LAST_VECTOR = 20000;

  logic                              clk;
  logic                              rst_n;

  logic                              ctl_dp_enable;
  logic                              ctl_dp_clear;
  ingress_cfg_t                      ingress_cfg;
  carrier_cfg_t                      carrier_cfg;
  fram_cfg_t                         fram_cfg;

  logic                              nco_valid;
  nco_load_t                         nco_load;
  logic                              nco_own;
  logic                              grid_valid;
  grid_load_t                        grid_load;
  logic                              trk_advance;
  logic                              trk_retard;

  logic            [N_ANT-1:0]       tvalid;
  logic            [N_ANT-1:0]       tready;
  logic            [N_ANT-1:0][31:0] tdata;

  logic                              ingress_fram_valid;
  ant_vec_t                          ingress_fram_vec;
  logic            [N_ANT-1:0]       ingress_ctl_drop;
  logic                              ingress_ctl_align_lost;

  logic                              slot_start;
  logic                              slip_done;
  logic                              sym_valid;
  fram_sym_start_t                   sym_start;
  logic                              fft_valid;
  fram_fft_beat_t                    fft_beat;
  fram_sym_meta_t                    fft_meta;
  logic                              fram_busy;

  logic                              unused_outputs;
  int unsigned                       errors;
  int unsigned                       span_errors;
  int unsigned                       discard_errors;
  int unsigned                       reports;
  int unsigned                       slips_seen;
  int unsigned                       restarts_seen;
  int unsigned                       sent;
  int unsigned                       vectors;
  longint                            cycle;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pxo_ingress u_ingress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_ingress_cfg       (ingress_cfg),
      .trk_ingress_nco_valid (nco_valid),
      .trk_ingress_nco       (nco_load),
      .trk_ingress_nco_own   (nco_own),
      .s_axis_ant_tvalid     (tvalid),
      .s_axis_ant_tready     (tready),
      .s_axis_ant_tdata      (tdata),
      .ingress_fram_valid    (ingress_fram_valid),
      .ingress_fram_vec      (ingress_fram_vec),
      .ingress_ctl_drop      (ingress_ctl_drop),
      .ingress_ctl_align_lost(ingress_ctl_align_lost)
  );

  pxo_fram u_fram (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_enable        (ctl_dp_enable),
      .ctl_dp_clear         (ctl_dp_clear),
      .ctl_carrier_cfg      (carrier_cfg),
      .ctl_fram_cfg         (fram_cfg),
      .ctl_fram_slip_advance(1'b0),
      .ctl_fram_slip_retard (1'b0),
      .ctl_fram_abs_slot    ('0),
      .trk_fram_grid_valid  (grid_valid),
      .trk_fram_grid        (grid_load),
      .trk_fram_slip_advance(trk_advance),
      .trk_fram_slip_retard (trk_retard),
      .ingress_fram_valid   (ingress_fram_valid),
      .ingress_fram_vec     (ingress_fram_vec),
      .fram_ctl_slot_start  (slot_start),
      .fram_ctl_slip_done   (slip_done),
      .fram_trk_sym_valid   (sym_valid),
      .fram_trk_sym         (sym_start),
      .fram_fft_valid       (fft_valid),
      .fram_fft_beat        (fft_beat),
      .fram_fft_meta        (fft_meta),
      .fram_ctl_busy        (fram_busy)
  );

  // The stream and slot outputs are checked by the bound checkers only
  assign unused_outputs = ^{tready[N_ANT-1:1], slot_start, sym_start.abs_slot, fft_valid,
                            fft_beat, fft_meta, fram_busy};

  // A paced stream of aligned ports must never discard
  always @(posedge clk) begin
    if (rst_n && (ingress_ctl_drop != '0 || ingress_ctl_align_lost)) begin
      $display("front_trk: FAIL discard on a paced aligned stream");
      discard_errors <= discard_errors + 1;
    end
  end

  // Count cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Feed one vector of four random samples every three clocks
  always @(posedge clk) begin
    if (!rst_n || !ctl_dp_enable) begin
      tvalid <= '0;
    end else begin
      if (tvalid[0] && tready[0]) begin
        sent <= sent + 1;
      end
      if ((cycle % 3) == 0 && sent < LAST_VECTOR) begin
        tvalid <= '1;
        for (int ant = 0; ant < N_ANT; ant++) begin
          tdata[ant] <= $urandom;
        end
      end else begin
        tvalid <= '0;
      end
    end
  end

  // Count the vectors the ingress emits
  always @(posedge clk) begin
    if (ingress_fram_valid) begin
      vectors <= vectors + 1;
    end
  end

  // Follow the spans independently and compare every report
  longint      expect_start;
  int unsigned expect_sym;
  bit          restart_done;

  function automatic int unsigned span_length(input int unsigned sym);
    return ((sym == 0) ? CP_LONG : CP_NORMAL) + N;
  endfunction

  always @(posedge clk) begin
    if (sym_valid) begin
      reports <= reports + 1;
      if (!restart_done && sym_start.start > RESTART_AT) begin
        $display("front_trk: FAIL no report at the restart vector %0d", RESTART_AT);
        span_errors <= span_errors + 1;
      end
      if (!restart_done && sym_start.start == RESTART_AT) begin
        expect_start = longint'(RESTART_AT);
        expect_sym   = RESTART_SYM;
        restart_done = 1'b1;
        restarts_seen <= restarts_seen + 1;
      end
      if (sym_start.start != 32'(expect_start) || sym_start.sym != SYM_W'(expect_sym)) begin
        $display(
            "front_trk: FAIL report %0d: vector %0d symbol %0d, expected vector %0d symbol %0d",
            reports, sym_start.start, sym_start.sym, expect_start, expect_sym);
        span_errors <= span_errors + 1;
      end
      if (sym_start.slip_advance) begin
        slips_seen <= slips_seen + 1;
      end
      if (sym_start.slip_retard) begin
        $display("front_trk: FAIL retard reported where an advance was asked");
        span_errors <= span_errors + 1;
      end
      expect_start = expect_start + longint'(span_length(expect_sym)) -
          (sym_start.slip_advance ? 1 : 0);
      expect_sym = (expect_sym == N_SYM - 1) ? 0 : expect_sym + 1;
    end
  end

  // Hold the tracking slip until it is done
  always @(posedge clk) begin
    if (slip_done) begin
      trk_advance <= 1'b0;
    end
  end

  initial begin
    errors = 0;
    span_errors = 0;
    discard_errors = 0;
    reports = 0;
    slips_seen = 0;
    restarts_seen = 0;
    sent = 0;
    vectors = 0;
    cycle = 0;
    expect_start = longint'(GRID_OFFSET);
    expect_sym = 0;
    restart_done = 1'b0;

    // Drop the reset just after time zero so that every flop sees its reset edge
    rst_n = 1'b1;
    #(1ps);
    rst_n = 1'b0;
    ctl_dp_enable = 1'b0;
    ctl_dp_clear = 1'b0;
    ingress_cfg = '{dc_enable: 1'b1, gain: 16'h1000, nco_freq: 32'h0123_4567};
    carrier_cfg = '0;
    carrier_cfg.fft_size = FFT_512;
    fram_cfg = '{grid_offset: 16'(GRID_OFFSET), backoff: 9'd4};
    nco_valid = 1'b0;
    nco_load = '0;
    nco_own = 1'b0;
    grid_valid = 1'b0;
    grid_load = '0;
    trk_advance = 1'b0;
    trk_retard = 1'b0;
    tvalid = '0;
    tdata = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    ctl_dp_enable = 1'b1;
    $display("front_trk: enabled, N = %0d, grid offset %0d", N, GRID_OFFSET);

    // Take the NCO word and load a new one well ahead of its vector
    nco_own = 1'b1;
    wait (vectors > NCO_AT - 200);
    @(negedge clk);
    nco_valid = 1'b1;
    nco_load  = '{at: 32'(NCO_AT), freq: 32'hFEDC_BA98};
    @(negedge clk);
    nco_valid = 1'b0;
    $display("front_trk: NCO load for vector %0d presented", NCO_AT);

    // Restart the grid at a named vector
    wait (vectors > RESTART_AT - 200);
    @(negedge clk);
    grid_valid = 1'b1;
    grid_load  = '{at: 32'(RESTART_AT), sym: SYM_W'(RESTART_SYM)};
    @(negedge clk);
    grid_valid = 1'b0;
    $display("front_trk: grid restart at vector %0d, symbol %0d presented", RESTART_AT,
             RESTART_SYM);

    // Ask for one advance from tracking
    wait (vectors > SLIP_AFTER);
    @(negedge clk);
    trk_advance = 1'b1;
    $display("front_trk: tracking advance requested");

    wait (sent == LAST_VECTOR);
    repeat (200) @(posedge clk);

    // Check the counts
    errors = span_errors + discard_errors;
    if (restarts_seen != 1) begin
      $display("front_trk: FAIL %0d reports at the restart vector", restarts_seen);
      errors++;
    end
    if (slips_seen != 1) begin
      $display("front_trk: FAIL %0d advances reported", slips_seen);
      errors++;
    end
    if (u_ingress.u_dsp.nco_freq_q != 32'hFEDC_BA98) begin
      $display("front_trk: FAIL NCO word %h after the load", u_ingress.u_dsp.nco_freq_q);
      errors++;
    end
    $display("front_trk: %0d span reports, %0d restart, %0d slip, %0d errors", reports,
             restarts_seen, slips_seen, errors);
    if (errors == 0) begin
      $display("PASS front_trk_unit");
    end else begin
      $display("FAIL front_trk_unit");
    end
    $finish;
  end

endmodule
