// PSS detector unit testbench

module pxo_pss_tb;

  import pxo_pkg::*;

  localparam realtime CLK_PERIOD = 2.713ns;
  localparam int DRAIN_CYCLES = 600;

  logic               clk;
  logic               rst_n;
  logic               ctl_dp_enable;
  logic               ctl_dp_clear;
  carrier_cfg_t       ctl_carrier_cfg;
  logic               ingress_fram_valid;
  ant_vec_t           ingress_fram_vec;
  logic               srch_pss_run;
  pss_cfg_t           srch_pss_cfg;
  logic               srch_pss_accept;
  logic         [1:0] srch_pss_accept_id;
  srch_excl_t         srch_pss_excl;
  logic               pss_srch_start_valid;
  vec_idx_t           pss_srch_start;
  logic               pss_srch_tick_valid;
  pss_tick_t          pss_srch_tick;
  logic               pss_srch_det_valid;
  pss_det_t           pss_srch_det;
  logic               pss_srch_rate_error;

  int                 stim_fd;
  int                 out_fd;
  longint             cycle;
  int                 ticks;
  int                 dets;
  logic               accept_armed;
  int                 case_index;
  int                 accept_case;
  vec_idx_t           accept_tick;
  int                 accept_delay;
  int                 accept_wait;
  logic         [1:0] accept_id;

  pxo_pss u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_enable       (ctl_dp_enable),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_carrier_cfg     (ctl_carrier_cfg),
      .ingress_fram_valid  (ingress_fram_valid),
      .ingress_fram_vec    (ingress_fram_vec),
      .srch_pss_run        (srch_pss_run),
      .srch_pss_cfg        (srch_pss_cfg),
      .srch_pss_accept     (srch_pss_accept),
      .srch_pss_accept_id  (srch_pss_accept_id),
      .srch_pss_excl       (srch_pss_excl),
      .pss_srch_start_valid(pss_srch_start_valid),
      .pss_srch_start      (pss_srch_start),
      .pss_srch_tick_valid (pss_srch_tick_valid),
      .pss_srch_tick       (pss_srch_tick),
      .pss_srch_det_valid  (pss_srch_det_valid),
      .pss_srch_det        (pss_srch_det),
      .pss_srch_rate_error (pss_srch_rate_error)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Accept a timing a set number of cycles after a chosen tick, once per case
  always @(posedge clk) begin
    if (!rst_n) begin
      srch_pss_accept    <= 1'b0;
      srch_pss_accept_id <= '0;
      accept_wait        <= 0;
      accept_case        <= 0;
    end else begin
      srch_pss_accept <= 1'b0;
      if (accept_wait > 0) begin
        accept_wait <= accept_wait - 1;
        if (accept_wait == 1) begin
          srch_pss_accept    <= 1'b1;
          srch_pss_accept_id <= accept_id;
        end
      end else if (accept_armed && (accept_case != case_index) && pss_srch_tick_valid
          && (pss_srch_tick.at == accept_tick)) begin
        accept_case <= case_index;
        accept_wait <= accept_delay;
      end
    end
  end

  // Record the outputs
  always @(posedge clk) begin
    int tick_hyp;
    int det_hyp;
    tick_hyp = int'(pss_srch_tick.cfo_hyp);
    det_hyp  = int'(pss_srch_det.cfo_hyp);
    cycle++;
    if (rst_n && pss_srch_start_valid) begin
      $fdisplay(out_fd, "start %0d", pss_srch_start);
    end
    if (rst_n && pss_srch_tick_valid) begin
      $fdisplay(out_fd, "tick %0d %0d %0d %0d %0d", pss_srch_tick.at, pss_srch_tick.metric,
                pss_srch_tick.n_id2, tick_hyp, cycle);
      ticks++;
    end
    if (rst_n && pss_srch_det_valid) begin
      $fdisplay(out_fd, "det %0d %0d %0d %0d %0d", pss_srch_det.pss_at, pss_srch_det.n_id2,
                det_hyp, pss_srch_det.metric, pss_srch_det.level);
      dets++;
    end
    if (rst_n && srch_pss_accept) begin
      $fdisplay(out_fd, "accept %0d %0d", srch_pss_accept_id, cycle);
    end
    if (rst_n && pss_srch_rate_error) begin
      $fdisplay(out_fd, "rate");
    end
  end

  // Run the stimulus commands
  initial begin
    string                    stim_path;
    string                    out_path;
    string                    command;
    int                       items;
    int                       fft;
    logic     [     RB_W-1:0] n_rb;
    logic     [     SC_W-1:0] ssb_center;
    logic     [          1:0] sel;
    logic     [PSS_THR_W-1:0] thr;
    int                       pace;
    int                       run_at;
    int                       rerun_at;
    vec_idx_t                 preload;
    logic                     excl_valid;
    logic     [          1:0] excl_id;
    vec_idx_t                 excl_start;
    logic                     acc_enable;
    int                       sent;
    logic     [         31:0] word       [N_ANT];

    cycle = 0;
    ticks = 0;
    dets  = 0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL usage: +stim=<file> +out=<file>");
      $fatal(1);
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $display("FAIL cannot open %s or %s", stim_path, out_path);
      $fatal(1);
    end

    rst_n              = 1'b0;
    ctl_dp_enable      = 1'b0;
    ctl_dp_clear       = 1'b0;
    ctl_carrier_cfg    = '0;
    ingress_fram_valid = 1'b0;
    ingress_fram_vec   = '0;
    srch_pss_run       = 1'b0;
    srch_pss_cfg       = '0;
    srch_pss_excl      = '0;
    pace               = 3;
    run_at             = 0;
    rerun_at           = -1;
    sent               = 0;
    accept_armed       = 1'b0;
    accept_tick        = '0;
    accept_delay       = 0;
    accept_id          = '0;
    case_index         = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (!$feof(
        stim_fd
    )) begin
      items = $fscanf(stim_fd, "%s", command);
      if (items != 1) begin
        break;
      end
      case (command)
        "case": begin
          items = $fscanf(stim_fd, "%d %d %d %d %d %d %d\n", fft, n_rb, ssb_center, sel, thr, pace,
                          run_at);
          items = $fscanf(
              stim_fd,
              "preload %h rerun %d accept %d %h %d %d\n",
              preload,
              rerun_at,
              acc_enable,
              accept_tick,
              accept_delay,
              accept_id
          );
          for (int e = 0; e < SRCH_EXCL_N; e++) begin
            items = $fscanf(stim_fd, "excl %d %d %h\n", excl_valid, excl_id, excl_start);
            srch_pss_excl[e].valid <= excl_valid;
            srch_pss_excl[e].n_id2 <= excl_id;
            srch_pss_excl[e].start <= excl_start;
          end
          accept_armed <= acc_enable;
          case_index++;
          ctl_carrier_cfg.fft_size   <= fft_size_e'(fft);
          ctl_carrier_cfg.n_rb       <= n_rb;
          ctl_carrier_cfg.ssb_center <= ssb_center;
          srch_pss_cfg.n_id2_sel     <= sel;
          srch_pss_cfg.thr           <= thr;
          @(posedge clk);
          ctl_dp_enable <= 1'b1;
          sent = 0;
          @(posedge clk);
          // Preload the vector count of the unit, which stands for a run started long after
          // the enable, because sending that many vectors would take hours
          if (preload != '0) begin
            /* verilator lint_off MULTIDRIVEN */
            force u_dut.vec_count_q = preload;
            @(posedge clk);
            release u_dut.vec_count_q;
            /* verilator lint_on MULTIDRIVEN */
          end
          repeat (4) @(posedge clk);
          $fdisplay(out_fd, "case");
          $display("cycle %0d: case FFT code %0d, pace %0d, run after %0d vectors", cycle, fft,
                   pace, run_at);
        end
        "vec": begin
          items = $fscanf(stim_fd, "%h %h %h %h\n", word[0], word[1], word[2], word[3]);
          if (sent == run_at) begin
            srch_pss_run <= 1'b1;
          end
          if (sent == rerun_at) begin
            srch_pss_run <= 1'b0;
            @(posedge clk);
            srch_pss_run <= 1'b1;
          end
          for (int unsigned a = 0; a < N_ANT; a++) begin
            ingress_fram_vec[a] <= word[a];
          end
          ingress_fram_valid <= 1'b1;
          @(posedge clk);
          ingress_fram_valid <= 1'b0;
          sent++;
          repeat (pace - 1) @(posedge clk);
        end
        "end": begin
          repeat (DRAIN_CYCLES) @(posedge clk);
          $display("cycle %0d: case done, %0d vectors, %0d ticks, %0d detections so far", cycle,
                   sent, ticks, dets);
          srch_pss_run  <= 1'b0;
          ctl_dp_enable <= 1'b0;
          accept_armed  <= 1'b0;
          srch_pss_excl <= '0;
          repeat (5) @(posedge clk);
        end
        default: begin
          $display("FAIL stimulus: unknown command %s", command);
          $fatal(1);
        end
      endcase
    end
    $fclose(out_fd);
    $display("stimulus done at cycle %0d", cycle);
    $finish;
  end

endmodule
