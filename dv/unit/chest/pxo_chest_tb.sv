// Channel estimation unit testbench

module pxo_chest_tb;

  import pxo_pkg::*;
  import pxo_chest_pkg::*;

  localparam int unsigned MAX_BEATS = 60000;
  localparam int unsigned TIMEOUT_CYCLES = 2000000;
  localparam int unsigned TAIL_CYCLES = 3000;

  logic             clk;
  logic             rst_n;
  logic             ctl_dp_clear;
  carrier_cfg_t     ctl_carrier_cfg;
  fram_cfg_t        ctl_fram_cfg;
  be_cfg_t          ctl_be_cfg;
  inflight_table_t  ctl_be_table;
  logic             dmrs_chest_valid;
  logic             dmrs_chest_ready;
  dmrs_chest_beat_t dmrs_chest_beat;
  logic             chest_mmse_valid;
  logic             chest_mmse_ready;
  chest_set_t       chest_mmse_set;
  sel_cfg_t         regs_chest_sel;
  // The runs use fixed sets, so the figures of the automatic choice are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic             chest_regs_sel_valid;
  sel_status_t      chest_regs_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             chest_ctl_meas_valid;
  chest_meas_t      chest_ctl_meas;
  logic             chest_trk_meas_valid;
  chest_meas_t      chest_trk_meas;

  // Stimulus read from the case file
  dmrs_chest_beat_t beat_list            [MAX_BEATS];
  int unsigned      beat_count;
  int unsigned      sets_expected;
  int unsigned      gap_percent;
  int unsigned      stall_percent;

  // Run state
  int               out_fd;
  int unsigned      cycle;
  int unsigned      sets_seen;
  int unsigned      meas_seen;
  bit               running;

  pxo_chest u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_carrier_cfg     (ctl_carrier_cfg),
      .ctl_fram_cfg        (ctl_fram_cfg),
      .ctl_be_cfg          (ctl_be_cfg),
      .ctl_be_table        (ctl_be_table),
      .dmrs_chest_valid    (dmrs_chest_valid),
      .dmrs_chest_ready    (dmrs_chest_ready),
      .dmrs_chest_beat     (dmrs_chest_beat),
      .chest_mmse_valid    (chest_mmse_valid),
      .chest_mmse_ready    (chest_mmse_ready),
      .chest_mmse_set      (chest_mmse_set),
      .regs_chest_sel      (regs_chest_sel),
      .chest_regs_sel_valid(chest_regs_sel_valid),
      .chest_regs_sel      (chest_regs_sel),
      .chest_ctl_meas_valid(chest_ctl_meas_valid),
      .chest_ctl_meas      (chest_ctl_meas),
      .chest_trk_meas_valid(chest_trk_meas_valid),
      .chest_trk_meas      (chest_trk_meas)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Read the case file
  task automatic load_case(input string path);
    int fd;
    int code;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL chest_tb: cannot open case file %s", path);
    end
    beat_count = 0;
    sets_expected = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "C") begin
        logic [1:0] fft_code;
        logic [8:0] backoff;
        logic [2:0] wiener_set;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d",
            fft_code,
            backoff,
            wiener_set,
            sets_expected,
            gap_percent,
            stall_percent
        );
        ctl_carrier_cfg.fft_size = fft_size_e'(fft_code);
        ctl_fram_cfg.backoff = backoff;
        ctl_be_cfg.wiener_auto = 1'b0;
        ctl_be_cfg.wiener_set = wiener_set;
      end else if (kind == "D") begin
        int idx;
        logic [15:0][31:0] words;
        code = $fscanf(fd, "%d", idx);
        for (int w = 0; w < 16; w++) begin
          code = $fscanf(fd, "%h", words[w]);
        end
        ctl_be_table[idx].valid = 1'b1;
        ctl_be_table[idx].desc  = slot_desc_t'(words);
      end else if (kind == "B") begin
        int values[8];
        logic [2*RE_W-1:0] ls;
        for (int n = 0; n < 8; n++) begin
          code = $fscanf(fd, "%d", values[n]);
        end
        if (beat_count >= MAX_BEATS) begin
          $fatal(1, "FAIL chest_tb: more than %0d beats", MAX_BEATS);
        end
        beat_list[beat_count].idx = inflight_idx_t'(values[0]);
        beat_list[beat_count].occ = OCC_W'(values[1]);
        beat_list[beat_count].first = values[2][0];
        beat_list[beat_count].last = values[3][0];
        beat_list[beat_count].group = 2'(values[4]);
        beat_list[beat_count].td = values[5][0];
        beat_list[beat_count].re = DMRS_RE_W'(values[6]);
        beat_list[beat_count].exponent = exp_t'(values[7]);
        for (int a = 0; a < N_ANT; a++) begin
          code = $fscanf(fd, "%h", ls);
          beat_list[beat_count].ls[a] = cplx_re_t'(ls);
        end
        beat_count++;
      end else begin
        $fatal(1, "FAIL chest_tb: unknown line kind %s", kind);
      end
    end
    $fclose(fd);
    $display("chest_tb: %0d beats, %0d sets expected, gaps %0d%%, stalls %0d%%", beat_count,
             sets_expected, gap_percent, stall_percent);
  endtask

  // Write one channel set as the interface monitor does
  function automatic string set_line(input chest_set_t set);
    string line;
    line = $sformatf(
        "%0d %0d %0d %0d %0d %0d",
        int'(set.idx),
        int'(set.group),
        int'(set.sc),
        int'(set.first),
        int'(set.last),
        int'(set.h_exp)
    );
    for (int v = 0; v < N_LAYER; v++) begin
      for (int a = 0; a < N_ANT; a++) begin
        line = {line, $sformatf(" %08h", set.h[v][a])};
      end
    end
    line = {line, $sformatf(" %0d", int'(set.nv_exp))};
    for (int a = 0; a < N_ANT; a++) begin
      line = {line, $sformatf(" %04h", set.nv[a])};
    end
    return line;
  endfunction

  // Write one measurement report
  function automatic string meas_line(input string kind, input chest_meas_t meas);
    string  line;
    longint corr_re;
    longint corr_im;
    longint occ_corr_re;
    longint occ_corr_im;
    corr_re = longint'(meas.corr_re);
    corr_im = longint'(meas.corr_im);
    occ_corr_re = longint'(meas.occ_corr_re);
    occ_corr_im = longint'(meas.occ_corr_im);
    line = $sformatf(
        "%s %0d %0d %0d %0d",
        kind,
        int'(meas.idx),
        int'(meas.occ),
        int'(meas.count),
        int'(meas.exponent)
    );
    for (int a = 0; a < N_ANT; a++) begin
      line = {line, $sformatf(" %0d", longint'(meas.power[a]))};
    end
    line = {line, $sformatf(" %0d", corr_re)};
    line = {line, $sformatf(" %0d", corr_im)};
    line = {line, $sformatf(" %0d", int'(meas.nv_exp))};
    for (int a = 0; a < N_ANT; a++) begin
      line = {line, $sformatf(" %0d", int'(meas.nv[a]))};
    end
    line = {line, $sformatf(" %0d", int'(meas.occ_corr_valid))};
    line = {line, $sformatf(" %0d", occ_corr_re)};
    line = {line, $sformatf(" %0d", occ_corr_im)};
    line = {line, $sformatf(" %0d", int'(meas.wiener_set))};
    return line;
  endfunction

  // Drive the beats with random gaps
  task automatic drive_beats();
    int unsigned n;
    n = 0;
    while (n < beat_count) begin
      if ($urandom_range(99) < gap_percent) begin
        dmrs_chest_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      dmrs_chest_valid <= 1'b1;
      dmrs_chest_beat  <= beat_list[n];
      @(posedge clk);
      while (!dmrs_chest_ready) begin
        @(posedge clk);
      end
      n++;
      if (n % 2000 == 0) begin
        $display("chest_tb: cycle %0d, %0d of %0d beats sent", cycle, n, beat_count);
      end
    end
    dmrs_chest_valid <= 1'b0;
  endtask

  // Stall the set port at random
  always @(posedge clk) begin
    chest_mmse_ready <= running && ($urandom_range(99) >= stall_percent);
  end

  // Record every accepted set and every report
  always @(posedge clk) begin
    if (running && chest_mmse_valid && chest_mmse_ready) begin
      $fdisplay(out_fd, "S %s", set_line(chest_mmse_set));
      sets_seen <= sets_seen + 1;
    end
    if (running && chest_ctl_meas_valid) begin
      $fdisplay(out_fd, "%s", meas_line("M", chest_ctl_meas));
      meas_seen <= meas_seen + 1;
    end
    if (running && chest_trk_meas_valid) begin
      $fdisplay(out_fd, "%s", meas_line("T", chest_trk_meas));
    end
  end

  initial begin
    string case_path;
    string out_path;
    int unsigned waited;
    if (!$value$plusargs("case=%s", case_path)) begin
      $fatal(1, "FAIL chest_tb: no +case");
    end
    if (!$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "FAIL chest_tb: no +out");
    end

    // Reset with every input at rest
    cycle = 0;
    sets_seen = 0;
    meas_seen = 0;
    running = 1'b0;
    rst_n = 1'b0;
    ctl_dp_clear = 1'b0;
    ctl_carrier_cfg = '0;
    ctl_fram_cfg = '0;
    ctl_be_cfg = '0;
    ctl_be_table = '0;
    dmrs_chest_valid = 1'b0;
    dmrs_chest_beat = '0;
    chest_mmse_ready = 1'b0;
    regs_chest_sel.ds_thr[0] = 16'hFCC5;
    regs_chest_sel.ds_thr[1] = 16'hF8D6;
    regs_chest_sel.snr_thr[0] = 8'd29;
    regs_chest_sel.snr_thr[1] = 8'd20;
    regs_chest_sel.snr_thr[2] = 8'd14;
    load_case(case_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) begin
      $fatal(1, "FAIL chest_tb: cannot write %s", out_path);
    end
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    running = 1'b1;

    // Send the beats, then wait for every set and a quiet tail
    fork
      drive_beats();
      begin
        waited = 0;
        while ((sets_seen < sets_expected) && (waited < TIMEOUT_CYCLES)) begin
          @(posedge clk);
          waited++;
        end
      end
    join
    if (sets_seen < sets_expected) begin
      $fclose(out_fd);
      $fatal(1, "FAIL chest_tb: %0d of %0d sets after %0d cycles", sets_seen, sets_expected, cycle);
    end
    repeat (TAIL_CYCLES) @(posedge clk);
    $fclose(out_fd);
    $display("chest_tb: %0d sets and %0d noise reports in %0d cycles", sets_seen, meas_seen, cycle);
    $finish;
  end

endmodule
