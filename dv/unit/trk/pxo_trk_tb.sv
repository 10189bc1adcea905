// Tracking unit testbench

module pxo_trk_tb;
  import pxo_pkg::*;

  localparam int unsigned VEC_GAP = 3;
  localparam int unsigned REPORT_DELAY = 3;
  localparam int unsigned WATCHDOG = 20_000_000;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = !clk;
  end

  // Unit ports, some outputs are not used by this test
  /* verilator lint_off UNUSEDSIGNAL */
  logic            ctl_dp_enable;
  logic            ctl_dp_clear;
  carrier_cfg_t    ctl_carrier_cfg;
  ingress_cfg_t    ctl_ingress_cfg;
  fram_cfg_t       ctl_fram_cfg;
  inflight_table_t ctl_be_table;
  win_req_t        ctl_win_req;
  logic            ingress_fram_valid;
  ant_vec_t        ingress_fram_vec;
  logic            fram_trk_sym_valid;
  fram_sym_start_t fram_trk_sym;
  logic            fram_ctl_slip_done;
  logic            chest_trk_meas_valid;
  chest_meas_t     chest_trk_meas;
  win_rsp_t        win_ctl_rsp;
  logic            trk_ingress_nco_valid;
  nco_load_t       trk_ingress_nco;
  logic            trk_ingress_nco_own;
  logic            trk_fram_grid_valid;
  grid_load_t      trk_fram_grid;
  logic            trk_fram_slip_advance;
  logic            trk_fram_slip_retard;
  trk_stats_t      trk_ctl_stats;
  logic     [15:0] trk_ctl_drift;
  logic            trk_ctl_fll_on;
  logic            trk_ctl_dll_on;
  logic            srch_pss_run;
  logic            srch_trk_hold;
  logic            srch_trk_acq_valid;
  srch_acq_t       srch_trk_acq;
  logic            srch_trk_align_valid;
  srch_align_t     srch_trk_align;
  logic            srch_trk_unshift;
  logic            trk_srch_load_open;
  logic            trk_srch_unshift_valid;
  vec_idx_t        trk_srch_unshift_at;
  /* verilator lint_on UNUSEDSIGNAL */

  pxo_trk u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_enable        (ctl_dp_enable),
      .ctl_dp_clear         (ctl_dp_clear),
      .ctl_carrier_cfg      (ctl_carrier_cfg),
      .ctl_ingress_cfg      (ctl_ingress_cfg),
      .ctl_fram_cfg         (ctl_fram_cfg),
      .ctl_be_table         (ctl_be_table),
      .ctl_win_req          (ctl_win_req),
      .ingress_fram_valid   (ingress_fram_valid),
      .ingress_fram_vec     (ingress_fram_vec),
      .fram_trk_sym_valid   (fram_trk_sym_valid),
      .fram_trk_sym         (fram_trk_sym),
      .fram_ctl_slip_done   (fram_ctl_slip_done),
      .srch_pss_run         (srch_pss_run),
      .srch_trk_hold        (srch_trk_hold),
      .srch_trk_acq_valid   (srch_trk_acq_valid),
      .srch_trk_acq         (srch_trk_acq),
      .srch_trk_regrid_valid(1'b0),
      .srch_trk_regrid      ('0),
      .srch_trk_align_valid (srch_trk_align_valid),
      .srch_trk_align       (srch_trk_align),
      .srch_trk_unshift     (srch_trk_unshift),
      .chest_trk_meas_valid (chest_trk_meas_valid),
      .chest_trk_meas       (chest_trk_meas),
      .win_ctl_rsp          (win_ctl_rsp),
      .trk_ingress_nco_valid(trk_ingress_nco_valid),
      .trk_ingress_nco      (trk_ingress_nco),
      .trk_ingress_nco_own  (trk_ingress_nco_own),
      .trk_fram_grid_valid  (trk_fram_grid_valid),
      .trk_fram_grid        (trk_fram_grid),
      .trk_fram_slip_advance(trk_fram_slip_advance),
      .trk_fram_slip_retard (trk_fram_slip_retard),
      .trk_ctl_stats        (trk_ctl_stats),
      .trk_ctl_drift        (trk_ctl_drift),
      .trk_ctl_fll_on       (trk_ctl_fll_on),
      .trk_ctl_dll_on       (trk_ctl_dll_on),
      .trk_srch_load_open   (trk_srch_load_open),
      .trk_srch_unshift_valid(trk_srch_unshift_valid),
      .trk_srch_unshift_at  (trk_srch_unshift_at)
  );

  integer out_fd;
  integer stim_fd;

  // Framer model: spans, slips and reports
  vec_idx_t         vec_count;
  vec_idx_t         next_start;
  logic [SYM_W-1:0] next_sym;
  abs_slot_t        next_slot;
  logic             slip_req_q;
  logic             slip_adv_q;
  fram_sym_start_t  report_pipe[REPORT_DELAY];
  logic             report_valid_pipe[REPORT_DELAY];
  logic             done_pending;
  int unsigned      fft_len;

  function automatic int unsigned cp_len(input logic [SYM_W-1:0] sym);
    return ((sym == '0) ? 11 : 9) * fft_len / 128;
  endfunction

  always_ff @(posedge clk) begin
    slip_req_q <= trk_fram_slip_advance || trk_fram_slip_retard;
    slip_adv_q <= trk_fram_slip_advance;
  end

  // Take a vector and start spans
  task automatic take_vector();
    fram_sym_start_t span;
    logic            new_span;
    new_span = ctl_dp_enable && (vec_count == next_start);
    span = '0;
    if (new_span) begin
      span.abs_slot = next_slot;
      span.sym = next_sym;
      span.start = vec_count;
      span.slip_advance = slip_req_q && slip_adv_q;
      span.slip_retard = slip_req_q && !slip_adv_q;
      next_start = vec_count + vec_idx_t'(cp_len(next_sym) + fft_len) +
          vec_idx_t'(span.slip_retard) - vec_idx_t'(span.slip_advance);
      if (next_sym == SYM_W'(N_SYM - 1)) begin
        next_sym  = '0;
        next_slot = pxo_slot_next(next_slot);
      end else begin
        next_sym = next_sym + 1'b1;
      end
      done_pending = slip_req_q;
    end
    report_valid_pipe[0] = new_span;
    report_pipe[0] = span;
    vec_count = vec_count + 1'b1;
  endtask

  // Search sequencer model: raise the run level in the cycle after the open load has gone
  logic run_wait;
  logic open_before;

  // Advance one clock, moving the report pipeline
  task automatic tick();
    open_before = trk_srch_load_open;
    @(posedge clk);
    #0.1;
    if (run_wait && !open_before) begin
      run_wait = 1'b0;
      srch_pss_run = 1'b1;
      $fdisplay(out_fd, "run %0d", vec_count);
    end
    if (open_before && !trk_srch_load_open) begin
      $fdisplay(out_fd, "closed %0d", vec_count);
    end
    srch_trk_acq_valid = 1'b0;
    srch_trk_align_valid = 1'b0;
    srch_trk_unshift = 1'b0;
    fram_ctl_slip_done = done_pending;
    done_pending = 1'b0;
    fram_trk_sym_valid = report_valid_pipe[REPORT_DELAY-1];
    fram_trk_sym = report_pipe[REPORT_DELAY-1];
    for (int i = REPORT_DELAY - 1; i > 0; i--) begin
      report_valid_pipe[i] = report_valid_pipe[i-1];
      report_pipe[i] = report_pipe[i-1];
    end
    report_valid_pipe[0] = 1'b0;
    ingress_fram_valid = 1'b0;
    chest_trk_meas_valid = 1'b0;
    ctl_win_req = '0;
  endtask

  // Log outputs every cycle
  logic signed [15:0] log_cfo;
  logic signed [15:0] log_timing;
  logic signed [15:0] log_drift;

  assign log_cfo    = trk_ctl_stats.residual_cfo;
  assign log_timing = trk_ctl_stats.timing_error;
  assign log_drift  = trk_ctl_drift;

  always @(posedge clk) begin
    if (rst_n && fram_trk_sym_valid) begin
      $fdisplay(out_fd, "span %0d %0d %0d %0d %0d %0d %0d %0d", fram_trk_sym.start,
                fram_trk_sym.sym, fram_trk_sym.abs_slot, fram_trk_sym.slip_advance,
                fram_trk_sym.slip_retard, int'(log_cfo), int'(log_timing), int'(log_drift));
    end
    if (rst_n && trk_ingress_nco_valid) begin
      $fdisplay(out_fd, "nco %0d %0d", trk_ingress_nco.at, trk_ingress_nco.freq);
    end
    if (rst_n && trk_fram_grid_valid) begin
      $fdisplay(out_fd, "grid %0d %0d", trk_fram_grid.at, trk_fram_grid.sym);
    end
    if (rst_n && trk_srch_unshift_valid) begin
      $fdisplay(out_fd, "unshifted %0d", trk_srch_unshift_at);
    end
  end

  // Window access in one cycle
  task automatic window(input logic write, input logic [WIN_ADDR_W-1:0] addr,
                        input logic [31:0] data, output logic [31:0] rdata, output logic error);
    ctl_win_req = '{sel: 1'b1, write: write, commit: 1'b0, locked: 1'b0, addr: addr, wdata: data};
    #0.1;
    error = !win_ctl_rsp.valid || (write && win_ctl_rsp.refused);
    rdata = win_ctl_rsp.rdata;
    ctl_win_req.commit = write && !error;
    tick();
  endtask

  initial begin
    // Fields are read as plain integers and cut to their widths
    /* verilator lint_off UNUSEDSIGNAL */
    string       stim_path;
    string       out_path;
    string       command;
    int          items;
    logic [31:0] words[8];
    logic [31:0] rdata;
    logic        error;
    int unsigned code;
    int unsigned nco;
    int unsigned slot0;
    int unsigned backoff;
    int unsigned idx;
    int unsigned occ;
    longint      corr_re;
    longint      corr_im;
    int unsigned occ_valid;
    longint      occ_re;
    longint      occ_im;
    int unsigned wset;
    int unsigned addr;
    int unsigned data;
    int unsigned slot;
    int unsigned type2;
    int unsigned mask;
    int unsigned double_sym;
    int unsigned at;
    int          hyp;
    int          frac;
    /* verilator lint_on UNUSEDSIGNAL */

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "trk_tb: +stim= and +out= are required");
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "trk_tb: cannot open the stimulus or output file");
    end

    ctl_dp_enable = 1'b0;
    ctl_dp_clear = 1'b0;
    ctl_carrier_cfg = '0;
    ctl_ingress_cfg = '0;
    ctl_fram_cfg = '0;
    ctl_be_table = '0;
    ctl_win_req = '0;
    ingress_fram_valid = 1'b0;
    ingress_fram_vec = '0;
    fram_trk_sym_valid = 1'b0;
    fram_trk_sym = '0;
    fram_ctl_slip_done = 1'b0;
    chest_trk_meas_valid = 1'b0;
    chest_trk_meas = '0;
    srch_pss_run = 1'b0;
    srch_trk_hold = 1'b0;
    srch_trk_acq_valid = 1'b0;
    srch_trk_acq = '0;
    srch_trk_align_valid = 1'b0;
    srch_trk_align = '0;
    srch_trk_unshift = 1'b0;
    run_wait = 1'b0;
    vec_count = '0;
    next_start = '0;
    next_sym = '0;
    next_slot = '0;
    done_pending = 1'b0;
    fft_len = 512;
    for (int i = 0; i < REPORT_DELAY; i++) begin
      report_valid_pipe[i] = 1'b0;
      report_pipe[i] = '0;
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) tick();

    forever begin
      items = $fscanf(stim_fd, "%s", command);
      if (items != 1) begin
        $fatal(1, "trk_tb: stimulus ends without 'end'");
      end
      case (command)
        "cfg": begin
          items = $fscanf(stim_fd, "%d %d %d %d\n", code, nco, slot0, backoff);
          ctl_carrier_cfg.fft_size = fft_size_e'(code);
          ctl_ingress_cfg.nco_freq = nco;
          ctl_fram_cfg.backoff = 9'(backoff);
          fft_len = 512 << code;
          next_slot = abs_slot_t'(slot0);
          $display("trk_tb: FFT %0d, slot %0d, back-off %0d", fft_len, slot0, backoff);
        end
        "wr": begin
          items = $fscanf(stim_fd, "%d %d\n", addr, data);
          window(1'b1, WIN_ADDR_W'(addr), data, rdata, error);
          if (error) begin
            $fdisplay(out_fd, "wrerr %0d", addr);
          end
        end
        "rd": begin
          items = $fscanf(stim_fd, "%d\n", addr);
          window(1'b0, WIN_ADDR_W'(addr), '0, rdata, error);
          $fdisplay(out_fd, "rd %0d %0d %0d", addr, rdata, error);
        end
        "half": begin
          items = $fscanf(stim_fd, "%d\n", data);
          ctl_carrier_cfg.ssb_half = data[0];
        end
        "hold": begin
          items = $fscanf(stim_fd, "%d\n", data);
          srch_trk_hold = data[0];
          if (!data[0]) begin
            srch_pss_run = 1'b0;
          end else begin
            run_wait = 1'b1;
          end
        end
        "stop": begin
          srch_pss_run = 1'b0;
        end
        "acq": begin
          items = $fscanf(stim_fd, "%d %d\n", at, hyp);
          srch_trk_acq = '{pss_at: at, n_id2: 2'd0, cfo_hyp: 3'(hyp)};
          srch_trk_acq_valid = 1'b1;
          tick();
        end
        "align": begin
          items = $fscanf(stim_fd, "%d %d %d\n", at, hyp, frac);
          srch_trk_align = '{at: at, cfo_hyp: 3'(hyp), cfo_frac: 16'(frac)};
          srch_trk_align_valid = 1'b1;
          tick();
        end
        "unshift": begin
          srch_trk_unshift = 1'b1;
          tick();
        end
        "en": begin
          ctl_dp_enable = 1'b1;
          tick();
        end
        "desc": begin
          items = $fscanf(stim_fd, "%d %d %d %d %d\n", idx, slot, type2, mask, double_sym);
          ctl_be_table[idx].valid = 1'b1;
          ctl_be_table[idx].desc.slot.abs_slot = abs_slot_t'(slot);
          ctl_be_table[idx].desc.mode.dmrs_type = (type2 != 0) ? DMRS_TYPE2 : DMRS_TYPE1;
          ctl_be_table[idx].desc.mode.dmrs_double = double_sym[0];
          ctl_be_table[idx].desc.masks.dmrs_sym_mask = N_SYM'(mask);
        end
        "meas": begin
          items = $fscanf(stim_fd, "%d %d %d %d %d %d %d %d\n", idx, occ, corr_re, corr_im,
                          occ_valid, occ_re, occ_im, wset);
          chest_trk_meas = '0;
          chest_trk_meas.idx = inflight_idx_t'(idx);
          chest_trk_meas.occ = OCC_W'(occ);
          chest_trk_meas.corr_re = 36'(corr_re);
          chest_trk_meas.corr_im = 36'(corr_im);
          chest_trk_meas.occ_corr_valid = occ_valid[0];
          chest_trk_meas.occ_corr_re = 36'(occ_re);
          chest_trk_meas.occ_corr_im = 36'(occ_im);
          chest_trk_meas.wiener_set = 3'(wset);
          chest_trk_meas_valid = 1'b1;
          tick();
        end
        "v": begin
          items = $fscanf(stim_fd, "%h %h %h %h\n", words[0], words[1], words[2], words[3]);
          for (int a = 0; a < N_ANT; a++) begin
            ingress_fram_vec[a] = cplx16_t'(words[a]);
          end
          ingress_fram_valid = 1'b1;
          take_vector();
          repeat (VEC_GAP) tick();
        end
        "end": begin
          repeat (64) tick();
          $fdisplay(out_fd, "end");
          $fclose(out_fd);
          $display("trk_tb: done after %0d vectors", vec_count);
          $finish;
        end
        default: $fatal(1, "trk_tb: unknown command %s", command);
      endcase
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "trk_tb: watchdog");
  end

endmodule
