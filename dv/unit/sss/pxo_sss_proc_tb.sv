// SSB burst processor unit testbench

module pxo_sss_proc_tb;

  import pxo_pkg::*;
  import pxo_sss_pkg::*;

  localparam realtime CLK_PERIOD = 2.713ns;
  localparam int BURST_CYCLES = 200000;
  localparam int SC_SPAN = 4096;

  logic                       clk;
  logic                       rst_n;
  logic                       srch_clear;
  logic           [ SC_W-1:0] ctl_ssb_center;
  logic                       ctl_ssb_half;
  fft_size_e                  ctl_fft_size;
  logic           [      8:0] ctl_backoff;
  logic                       seq_proc_start;
  abs_slot_t                  seq_proc_slot;
  logic                       seq_proc_first;
  logic           [      1:0] seq_proc_n_id2;
  reb_sym_table_t             reb_sym_table;
  logic                       srch_dmrs_rd_valid;
  reb_pos_t                   srch_dmrs_rd_pos;
  logic           [ SC_W-1:0] srch_dmrs_rd_sc;
  logic                       dmrs_srch_rd_ready;
  logic                       dmrs_srch_rd_valid;
  ant_vec_t                   dmrs_srch_rd_data;
  logic                       proc_seq_busy;
  logic                       proc_seq_waiting;
  logic                       seq_proc_drop;
  logic                       proc_seq_done;
  srch_result_t               proc_seq_result;

  ant_vec_t                   grid               [         4] [SC_SPAN];
  logic                       pipe_valid         [REB_RD_LAT];
  ant_vec_t                   pipe_data          [REB_RD_LAT];
  int                         reads;
  logic                       serving;

  pxo_sss_proc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .srch_clear        (srch_clear),
      .ctl_ssb_center    (ctl_ssb_center),
      .ctl_ssb_half      (ctl_ssb_half),
      .ctl_fft_size      (ctl_fft_size),
      .ctl_backoff       (ctl_backoff),
      .seq_proc_start    (seq_proc_start),
      .seq_proc_drop     (seq_proc_drop),
      .seq_proc_slot     (seq_proc_slot),
      .seq_proc_first    (seq_proc_first),
      .seq_proc_n_id2    (seq_proc_n_id2),
      .reb_sym_table     (reb_sym_table),
      .srch_dmrs_rd_valid(srch_dmrs_rd_valid),
      .srch_dmrs_rd_pos  (srch_dmrs_rd_pos),
      .srch_dmrs_rd_sc   (srch_dmrs_rd_sc),
      .dmrs_srch_rd_ready(dmrs_srch_rd_ready),
      .dmrs_srch_rd_valid(dmrs_srch_rd_valid),
      .dmrs_srch_rd_data (dmrs_srch_rd_data),
      .proc_seq_busy     (proc_seq_busy),
      .proc_seq_waiting  (proc_seq_waiting),
      .proc_seq_done     (proc_seq_done),
      .proc_seq_result   (proc_seq_result)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Serve reads with the REB latency, holding ready low at random
  always @(posedge clk) begin
    int unsigned sym_offset;
    if (!serving) begin
      dmrs_srch_rd_ready <= 1'b0;
      for (int i = 0; i < REB_RD_LAT; i++) begin
        pipe_valid[i] <= 1'b0;
      end
    end else begin
      dmrs_srch_rd_ready <= ($urandom_range(0, 9) < 7);
      pipe_valid[0] <= srch_dmrs_rd_valid && dmrs_srch_rd_ready;
      if (srch_dmrs_rd_valid && dmrs_srch_rd_ready) begin
        sym_offset = 32'(srch_dmrs_rd_pos) % N_SYM - SSB_FIRST_SYM;
        if (sym_offset > 3) begin
          $display("FAIL read of ring position %0d outside the SSB", srch_dmrs_rd_pos);
          $fatal(1);
        end
        if (32'(srch_dmrs_rd_pos) / N_SYM != 32'(seq_proc_slot[0])) begin
          $display("FAIL read of ring position %0d outside the slot's half", srch_dmrs_rd_pos);
          $fatal(1);
        end
        pipe_data[0] <= grid[sym_offset][srch_dmrs_rd_sc];
        reads++;
      end
      for (int i = 1; i < REB_RD_LAT; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_data[i]  <= pipe_data[i-1];
      end
    end
  end

  assign dmrs_srch_rd_valid = pipe_valid[REB_RD_LAT-1];
  assign dmrs_srch_rd_data  = pipe_valid[REB_RD_LAT-1] ? pipe_data[REB_RD_LAT-1] : 'x;

  // Run the bursts of the stimulus file
  initial begin
    string        stim_path;
    string        out_path;
    string        command;
    int           stim_fd;
    int           out_fd;
    int           items;
    int           slot;
    logic         first;
    logic  [ 1:0] n_id2;
    int           center;
    int           delay;
    logic         half;
    logic  [ 1:0] fft_code;
    logic  [ 8:0] backoff;
    int           waited;
    logic  [31:0] word      [N_ANT];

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

    rst_n          = 1'b0;
    srch_clear     = 1'b0;
    ctl_ssb_center = '0;
    ctl_ssb_half   = 1'b0;
    ctl_fft_size   = fft_size_e'(2'd3);
    ctl_backoff    = 9'd1;
    seq_proc_start = 1'b0;
    seq_proc_drop  = 1'b0;
    seq_proc_slot  = '0;
    seq_proc_first = 1'b0;
    seq_proc_n_id2 = '0;
    reb_sym_table  = '0;
    reads          = 0;
    serving        = 1'b0;
    repeat (3) @(posedge clk);
    serving = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    srch_clear <= 1'b1;
    @(posedge clk);
    srch_clear <= 1'b0;

    while (!$feof(
        stim_fd
    )) begin
      items = $fscanf(stim_fd, "%s", command);
      if (items != 1) begin
        break;
      end
      // Start a burst whose symbols never come, and drop it while it waits
      if (command == "drop") begin
        items = $fscanf(stim_fd, "%d\n", slot);
        seq_proc_slot  <= abs_slot_t'(slot);
        seq_proc_first <= 1'b0;
        seq_proc_start <= 1'b1;
        for (int l = 0; l < N_REB_POS; l++) begin
          reb_sym_table[l].written <= 1'b0;
        end
        @(posedge clk);
        seq_proc_start <= 1'b0;
        repeat (200) @(posedge clk);
        if (!proc_seq_waiting || (reads != 0)) begin
          $display("FAIL burst of slot %0d: waiting %0d with %0d reads before the drop", slot,
                   proc_seq_waiting, reads);
          $fatal(1);
        end
        seq_proc_drop <= 1'b1;
        @(posedge clk);
        seq_proc_drop <= 1'b0;
        @(posedge clk);
        if (proc_seq_busy || proc_seq_done) begin
          $display("FAIL burst of slot %0d still busy after the drop", slot);
          $fatal(1);
        end
        $fdisplay(out_fd, "dropped %0d", slot);
        continue;
      end
      if (command != "burst") begin
        $display("FAIL stimulus: unknown command %s", command);
        $fatal(1);
      end
      items = $fscanf(stim_fd, "%d %d %d %d %d %d %d %d\n", slot, first, n_id2, center, delay, half,
                      fft_code, backoff);
      for (int l = 0; l < 4; l++) begin
        for (int k = 0; k < SC_SPAN; k++) begin
          grid[l][k] = '0;
        end
        for (int k = 0; k < 240; k++) begin
          items = $fscanf(stim_fd, "%h %h %h %h\n", word[0], word[1], word[2], word[3]);
          for (int a = 0; a < N_ANT; a++) begin
            grid[l][center-120+k][a] = word[a];
          end
        end
      end

      // Start the burst before its symbols are marked written
      ctl_ssb_center <= SC_W'(center);
      ctl_ssb_half   <= half;
      ctl_fft_size   <= fft_size_e'(fft_code);
      ctl_backoff    <= backoff;
      seq_proc_slot  <= abs_slot_t'(slot);
      seq_proc_first <= first;
      seq_proc_n_id2 <= n_id2;
      seq_proc_start <= 1'b1;
      for (int l = 0; l < N_REB_POS; l++) begin
        reb_sym_table[l].written  <= 1'b0;
        reb_sym_table[l].abs_slot <= abs_slot_t'(slot);
      end
      @(posedge clk);
      seq_proc_start <= 1'b0;
      ctl_backoff    <= '1;
      repeat (delay) @(posedge clk);
      if (reads != 0) begin
        $display("FAIL %0d reads before the symbols were written", reads);
        $fatal(1);
      end
      for (int l = 0; l < N_REB_POS; l++) begin
        reb_sym_table[l].written <= 1'b1;
      end
      waited = 0;
      while (!proc_seq_done) begin
        @(posedge clk);
        if (!proc_seq_busy && !proc_seq_done) begin
          $display("FAIL the processor went idle without finishing the burst of slot %0d", slot);
          $fatal(1);
        end
        waited++;
        if (waited > BURST_CYCLES) begin
          $display("FAIL watchdog: burst of slot %0d not done after %0d cycles", slot, waited);
          $fatal(1);
        end
      end
      @(posedge clk);
      $fdisplay(out_fd, "result %0d %0d %0d %0d %0d %0d %0d", proc_seq_result.n_id1,
                proc_seq_result.ssb_idx, proc_seq_result.sss_metric, proc_seq_result.pbch_metric,
                int'(proc_seq_result.cfo_frac), proc_seq_result.sss_pass,
                proc_seq_result.pbch_pass);
      $display("burst of slot %0d done in %0d cycles with %0d reads: N_ID(1) %0d, SSB %0d", slot,
               waited, reads, proc_seq_result.n_id1, proc_seq_result.ssb_idx);
      reads = 0;
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
