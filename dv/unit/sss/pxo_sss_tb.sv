// Search sequencer unit testbench

module pxo_sss_tb;

  import pxo_pkg::*;
  import pxo_sss_pkg::*;

  localparam realtime CLK_PERIOD = 2.713ns;
  localparam int SC_SPAN = 4096;
  localparam int WAIT_LIMIT = 400000;

  logic                        clk;
  logic                        rst_n;
  logic                        ctl_dp_enable;
  logic                        ctl_dp_clear;
  carrier_cfg_t                ctl_carrier_cfg;
  fram_cfg_t                   ctl_fram_cfg;
  win_req_t                    ctl_win_req;
  logic                        ctl_srch_idle;
  win_rsp_t                    win_ctl_rsp;
  logic                        srch_ctl_busy;
  logic                        srch_ctl_done;
  logic                        srch_ctl_slot_valid;
  abs_slot_t                   srch_ctl_slot;
  logic                        srch_pss_run;
  pss_cfg_t                    srch_pss_cfg;
  logic                        srch_pss_accept;
  logic            [      1:0] srch_pss_accept_id;
  srch_excl_t                  srch_pss_excl;
  logic                        pss_srch_start_valid;
  vec_idx_t                    pss_srch_start;
  logic                        pss_srch_tick_valid;
  pss_tick_t                   pss_srch_tick;
  logic                        pss_srch_det_valid;
  pss_det_t                    pss_srch_det;
  logic                        pss_srch_rate_error;
  logic                        srch_trk_acq_valid;
  srch_acq_t                   srch_trk_acq;
  logic                        srch_trk_regrid_valid;
  grid_load_t                  srch_trk_regrid;
  logic                        srch_trk_align_valid;
  srch_align_t                 srch_trk_align;
  logic                        srch_trk_unshift;
  logic                        srch_trk_hold;
  logic                        trk_srch_load_open;
  logic                        trk_srch_unshift_valid;
  vec_idx_t                    trk_srch_unshift_at;
  logic                        fram_trk_sym_valid;
  fram_sym_start_t             fram_trk_sym;
  logic                        fram_ctl_slot_start;
  reb_sym_table_t              reb_sym_table;
  logic                        srch_dmrs_rd_valid;
  reb_pos_t                    srch_dmrs_rd_pos;
  logic            [ SC_W-1:0] srch_dmrs_rd_sc;
  logic                        dmrs_srch_rd_ready;
  logic                        dmrs_srch_rd_valid;
  re_vec_t                     dmrs_srch_rd_data;

  re_vec_t                     grid                  [         4] [SC_SPAN];
  logic                        pipe_valid            [REB_RD_LAT];
  re_vec_t                     pipe_data             [REB_RD_LAT];
  logic                        serving;
  int                          out_fd;
  longint                      cycle;

  pxo_sss u_dut (.*);

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Serve the REB reads with its latency, ready 70% of cycles
  always @(posedge clk) begin
    if (!serving) begin
      dmrs_srch_rd_ready <= 1'b0;
      for (int i = 0; i < REB_RD_LAT; i++) begin
        pipe_valid[i] <= 1'b0;
      end
    end else begin
      dmrs_srch_rd_ready <= ($urandom_range(0, 9) < 7);
      pipe_valid[0] <= srch_dmrs_rd_valid && dmrs_srch_rd_ready;
      if (srch_dmrs_rd_valid && dmrs_srch_rd_ready) begin
        pipe_data[0] <= grid[32'(srch_dmrs_rd_pos)%N_SYM-SSB_FIRST_SYM][srch_dmrs_rd_sc];
      end
      for (int i = 1; i < REB_RD_LAT; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_data[i]  <= pipe_data[i-1];
      end
    end
  end

  assign dmrs_srch_rd_valid = pipe_valid[REB_RD_LAT-1];
  assign dmrs_srch_rd_data  = pipe_data[REB_RD_LAT-1];

  // Log every output event, and check that the PSS detector runs exactly while the search does
  always @(posedge clk) begin
    cycle++;
    if (serving && srch_pss_run && !srch_ctl_busy) begin
      $display("FAIL cycle %0d: PSS runs but the search is not busy", cycle);
      $fatal(1);
    end
    if (srch_pss_run && ((srch_pss_cfg.n_id2_sel != u_dut.regs_seq_cfg.n_id2_sel)
        || (srch_pss_cfg.thr != u_dut.regs_seq_cfg.thr))) begin
      $display("FAIL cycle %0d: PSS configuration %0d %0h differs from the registers %0d %0h",
               cycle, srch_pss_cfg.n_id2_sel, srch_pss_cfg.thr, u_dut.regs_seq_cfg.n_id2_sel,
               u_dut.regs_seq_cfg.thr);
      $fatal(1);
    end
    if (srch_trk_acq_valid) begin
      $fdisplay(out_fd, "acq %0d %0d %0d", srch_trk_acq.pss_at, srch_trk_acq.n_id2,
                int'(srch_trk_acq.cfo_hyp));
    end
    if (srch_pss_accept) begin
      $fdisplay(out_fd, "accept %0d", srch_pss_accept_id);
    end
    if (srch_trk_regrid_valid) begin
      $fdisplay(out_fd, "regrid %0d %0d", srch_trk_regrid.at, srch_trk_regrid.sym);
    end
    if (srch_trk_align_valid) begin
      $fdisplay(out_fd, "align %0d %0d %0d", srch_trk_align.at, int'(srch_trk_align.cfo_hyp),
                int'(srch_trk_align.cfo_frac));
    end
    if (srch_trk_unshift) begin
      $fdisplay(out_fd, "unshift");
    end
    if (srch_trk_hold != srch_ctl_busy) begin
      $display("FAIL cycle %0d: the hold of the loops differs from the busy flag", cycle);
      $fatal(1);
    end
    if (srch_ctl_done) begin
      $fdisplay(out_fd, "done");
    end
    if (u_dut.seq_proc_start) begin
      $fdisplay(out_fd, "proc %0d %0d", u_dut.seq_proc_slot, u_dut.seq_proc_first);
    end
    if (srch_ctl_slot_valid) begin
      $fdisplay(out_fd, "slot %0d", srch_ctl_slot);
    end
  end

  // Access the window in one cycle, driven from the falling edge
  task automatic access (input logic write, input logic [WIN_ADDR_W-1:0] addr,
                         input logic [31:0] data, output logic refused, output logic [31:0] rdata);
    @(negedge clk);
    ctl_win_req.sel    = 1'b1;
    ctl_win_req.write  = write;
    ctl_win_req.commit = write;
    ctl_win_req.addr   = addr;
    ctl_win_req.wdata  = data;
    #(CLK_PERIOD / 8);
    refused = win_ctl_rsp.refused || !win_ctl_rsp.valid;
    rdata   = win_ctl_rsp.rdata;
    @(negedge clk);
    ctl_win_req.sel    = 1'b0;
    ctl_win_req.write  = 1'b0;
    ctl_win_req.commit = 1'b0;
  endtask

  // Run the commands
  initial begin
    string        stim_path;
    string        out_path;
    string        command;
    int           stim_fd;
    int           items;
    int           value;
    int           waited;
    logic  [31:0] address;
    logic  [31:0] data;
    logic  [2*RE_W-1:0] word      [N_ANT];
    // Command arguments, each command uses the bits it needs
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [31:0] a0;
    logic  [31:0] a1;
    logic  [31:0] a2;
    logic  [63:0] a3;
    logic  [63:0] a4;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         refused;
    logic  [31:0] rdata;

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

    cycle                = 0;
    serving              = 1'b0;
    rst_n                = 1'b0;
    ctl_dp_enable        = 1'b0;
    ctl_dp_clear         = 1'b0;
    ctl_carrier_cfg      = '0;
    ctl_fram_cfg         = '0;
    ctl_win_req          = '0;
    ctl_srch_idle        = 1'b1;
    pss_srch_start_valid = 1'b0;
    pss_srch_start       = '0;
    pss_srch_tick_valid  = 1'b0;
    pss_srch_tick        = '0;
    pss_srch_det_valid   = 1'b0;
    pss_srch_det         = '0;
    pss_srch_rate_error  = 1'b0;
    fram_trk_sym_valid   = 1'b0;
    fram_trk_sym         = '0;
    fram_ctl_slot_start  = 1'b0;
    reb_sym_table        = '0;
    trk_srch_load_open   = 1'b0;
    trk_srch_unshift_valid = 1'b0;
    trk_srch_unshift_at  = '0;
    repeat (3) @(posedge clk);
    rst_n   <= 1'b1;
    serving <= 1'b1;
    @(posedge clk);

    while (!$feof(
        stim_fd
    )) begin
      items = $fscanf(stim_fd, "%s", command);
      if (items != 1) begin
        break;
      end
      case (command)
        "carrier": begin
          items                      = $fscanf(stim_fd, "%d %d %d\n", a0, a1, a2);
          ctl_carrier_cfg.fft_size   = fft_size_e'(a0[1:0]);
          ctl_carrier_cfg.n_rb       = a1[RB_W-1:0];
          ctl_carrier_cfg.ssb_center = a2[SC_W-1:0];
          ctl_dp_enable              = 1'b1;
          @(negedge clk);
        end
        "write": begin
          items = $fscanf(stim_fd, "%h %h\n", address, data);
          access (1'b1, address[WIN_ADDR_W-1:0], data, refused, rdata);
          $fdisplay(out_fd, "write %0h %0d", address, refused);
        end
        "read": begin
          items = $fscanf(stim_fd, "%h\n", address);
          access (1'b0, address[WIN_ADDR_W-1:0], '0, refused, rdata);
          $fdisplay(out_fd, "read %0h %0d", address, rdata);
        end
        "idle": begin
          items = $fscanf(stim_fd, "%d\n", value);
          ctl_srch_idle = value[0];
          @(negedge clk);
        end
        "start": begin
          items                = $fscanf(stim_fd, "%d\n", a0);
          pss_srch_start_valid = 1'b1;
          pss_srch_start       = a0;
          @(negedge clk);
          pss_srch_start_valid = 1'b0;
        end
        "tick": begin
          items = $fscanf(stim_fd, "%d\n", a0);
          pss_srch_tick_valid = 1'b1;
          pss_srch_tick.at    = a0;
          @(negedge clk);
          pss_srch_tick_valid = 1'b0;
          repeat (2) @(negedge clk);
        end
        "det": begin
          items                = $fscanf(stim_fd, "%d %d %d %h %h\n", a0, a1, a2, a3, a4);
          pss_srch_det_valid   = 1'b1;
          pss_srch_det.pss_at  = a0;
          pss_srch_det.n_id2   = a1[1:0];
          pss_srch_det.cfo_hyp = a2[2:0];
          pss_srch_det.metric  = a3[PSS_METRIC_W-1:0];
          pss_srch_det.level   = a4[PSS_LEVEL_W-1:0];
          pss_srch_tick_valid  = 1'b1;
          pss_srch_tick.at     = a0 + 32'(258 << (2 + 32'(ctl_carrier_cfg.fft_size)));
          @(negedge clk);
          pss_srch_det_valid  = 1'b0;
          pss_srch_tick_valid = 1'b0;
          // Let the unit take the registered detection before the next command
          repeat (2) @(negedge clk);
        end
        "span": begin
          items                 = $fscanf(stim_fd, "%d %d %d\n", a0, a1, a2);
          fram_trk_sym_valid    = 1'b1;
          fram_trk_sym.sym      = a0[SYM_W-1:0];
          fram_trk_sym.start    = a1;
          fram_trk_sym.abs_slot = a2[ABS_SLOT_W-1:0];
          @(negedge clk);
          fram_trk_sym_valid = 1'b0;
        end
        "backoff": begin
          items = $fscanf(stim_fd, "%d\n", a0);
          ctl_fram_cfg.backoff = a0[8:0];
          @(negedge clk);
        end
        "half": begin
          items = $fscanf(stim_fd, "%d\n", a0);
          ctl_carrier_cfg.ssb_half = a0[0];
          @(negedge clk);
        end
        "open": begin
          items = $fscanf(stim_fd, "%d\n", a0);
          trk_srch_load_open = a0[0];
          @(negedge clk);
        end
        "checkrun": begin
          $fdisplay(out_fd, "run %0d", srch_pss_run);
        end
        "checkexcl": begin
          repeat (2) @(negedge clk);
          for (int e = 0; e < SRCH_EXCL_N; e++) begin
            if (srch_pss_excl[e].valid) begin
              $fdisplay(out_fd, "excl %0d %0d %0d", e, srch_pss_excl[e].n_id2,
                        srch_pss_excl[e].start);
            end
          end
          $fdisplay(out_fd, "excl end");
        end
        "unshifted": begin
          items = $fscanf(stim_fd, "%d\n", a0);
          trk_srch_unshift_valid = 1'b1;
          trk_srch_unshift_at    = a0;
          @(negedge clk);
          trk_srch_unshift_valid = 1'b0;
        end
        "slotstart": begin
          fram_ctl_slot_start = 1'b1;
          @(negedge clk);
          fram_ctl_slot_start = 1'b0;
        end
        "rate": begin
          pss_srch_rate_error = 1'b1;
          @(negedge clk);
          pss_srch_rate_error = 1'b0;
        end
        "clear": begin
          ctl_dp_clear = 1'b1;
          repeat (2) @(negedge clk);
          ctl_dp_clear = 1'b0;
          @(negedge clk);
        end
        "burst": begin
          items = $fscanf(stim_fd, "%d\n", a0);
          for (int l = 0; l < 4; l++) begin
            for (int k = 0; k < SC_SPAN; k++) begin
              grid[l][k] = '0;
            end
            for (int k = 0; k < 240; k++) begin
              items = $fscanf(stim_fd, "%h %h %h %h\n", word[0], word[1], word[2], word[3]);
              for (int a = 0; a < N_ANT; a++) begin
                grid[l][32'(ctl_carrier_cfg.ssb_center)-120+k][a] = word[a];
              end
            end
          end
          for (int l = 0; l < N_REB_POS; l++) begin
            reb_sym_table[l].written  = 1'b1;
            reb_sym_table[l].abs_slot = a0[ABS_SLOT_W-1:0];
          end
          @(negedge clk);
        end
        "waitproc": begin
          waited = 0;
          repeat (3) @(negedge clk);
          while (u_dut.proc_seq_busy) begin
            @(negedge clk);
            waited++;
            if (waited > WAIT_LIMIT) begin
              $display("FAIL watchdog: burst processing not done after %0d cycles", waited);
              $fatal(1);
            end
          end
          repeat (40) @(negedge clk);
        end
        "wait": begin
          items = $fscanf(stim_fd, "%d\n", value);
          repeat (value) @(negedge clk);
        end
        "note": begin
          items = $fscanf(stim_fd, "%s\n", command);
          $fdisplay(out_fd, "note %s", command);
          $display("cycle %0d: %s", cycle, command);
        end
        default: begin
          $display("FAIL stimulus: unknown command %s", command);
          $fatal(1);
        end
      endcase
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
