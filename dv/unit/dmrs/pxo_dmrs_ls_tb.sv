// DMRS LS value testbench

module pxo_dmrs_ls_tb;
  import pxo_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned DRAIN_CYCLES = 200;

  logic                              clk;
  logic                              rst_n;
  logic                              ctl_dp_clear;
  inflight_table_t                   be_table;
  reb_sym_table_t                    sym_table;
  logic                              rd_valid;
  reb_pos_t                          rd_pos;
  logic             [      SC_W-1:0] rd_sc;
  logic                              rd_ready;
  logic             [REB_RD_LAT-1:0] data_pipe;
  reb_pos_t                          pos_pipe      [REB_RD_LAT];
  logic             [      SC_W-1:0] sc_pipe       [REB_RD_LAT];
  logic                              data_valid;
  re_vec_t                           data;
  logic                              release_valid;
  reb_pos_t                          release_pos;
  inflight_idx_t                     release_idx;
  logic                              beat_valid;
  logic                              beat_ready;
  dmrs_chest_beat_t                  beat;

  re_vec_t                           grid          [     N_SYM] [N_SC_MAX];
  int                                out_fd;
  int unsigned                       release_count;
  int unsigned                       quiet_cycles;
  longint                            cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pxo_dmrs u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_be_table        (be_table),
      .reb_sym_table       (sym_table),
      .dmrs_reb_rd_valid   (rd_valid),
      .dmrs_reb_rd_pos     (rd_pos),
      .dmrs_reb_rd_sc      (rd_sc),
      .reb_dmrs_rd_ready   (rd_ready),
      .reb_dmrs_rd_valid   (data_valid),
      .reb_dmrs_rd_data    (data),
      .dmrs_reb_release    (release_valid),
      .dmrs_reb_release_pos(release_pos),
      .dmrs_reb_release_idx(release_idx),
      .dmrs_chest_valid    (beat_valid),
      .dmrs_chest_ready    (beat_ready),
      .dmrs_chest_beat     (beat)
  );

  // Answer every accepted read two cycles later from the grid of the case
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      data_pipe <= '0;
    end else begin
      data_pipe <= {data_pipe[REB_RD_LAT-2:0], rd_valid && rd_ready};
    end
    pos_pipe[0] <= rd_pos;
    sc_pipe[0]  <= rd_sc;
    for (int stage = 1; stage < REB_RD_LAT; stage++) begin
      pos_pipe[stage] <= pos_pipe[stage-1];
      sc_pipe[stage]  <= sc_pipe[stage-1];
    end
    rd_ready   <= ($urandom_range(0, 4) != 0);
    beat_ready <= ($urandom_range(0, 5) != 0);
  end

  assign data_valid = data_pipe[REB_RD_LAT-1];
  assign data = data_valid ? grid[32'(pos_pipe[REB_RD_LAT-1])%N_SYM][sc_pipe[REB_RD_LAT-1]] : '0;

  // Dump every accepted beat, count the releases and the quiet cycles since the last event
  always @(posedge clk) begin
    if (!rst_n) begin
      release_count <= 0;
      quiet_cycles  <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
      if (beat_valid && beat_ready) begin
        $fdisplay(out_fd, "beat %0d %0d %0d %0d %0d %0d %0d %0d %010h %010h %010h %010h", beat.idx,
                  beat.occ, beat.first, beat.last, beat.group, beat.td, beat.re,
                  int'(beat.exponent), beat.ls[0], beat.ls[1], beat.ls[2], beat.ls[3]);
        quiet_cycles <= 0;
      end
      if (release_valid) begin
        $fdisplay(out_fd, "release %0d %0d", release_pos, release_idx);
        release_count <= release_count + 1;
        quiet_cycles  <= 0;
      end
    end
  end

  initial begin
    string                    stim_path;
    string                    out_path;
    string                    command;
    int                       stim_fd;
    int                       items;
    int unsigned              entry;
    int unsigned              expect_releases;
    int unsigned              release_base;
    int unsigned              n_sc;
    // The symbol number and exponent are read as integers and used in their low bits
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned              sym;
    int unsigned              cases;
    logic        [      31:0] words           [DESC_WORDS];
    logic        [2*RE_W-1:0] value           [     N_ANT];
    int                       exponent;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_desc_t               desc;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL usage: +stim=<file> +out=<file>");
      $finish;
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $display("FAIL cannot open %s or %s", stim_path, out_path);
      $finish;
    end

    // Reset with an empty table
    cycle = 0;
    entry = 0;
    cases = 0;
    rst_n = 1'b1;
    #(1ps);
    rst_n        = 1'b0;
    ctl_dp_clear = 1'b0;
    be_table     = '0;
    sym_table    = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    while ($fscanf(
        stim_fd, "%s", command
    ) == 1) begin
      if (command == "case") begin
        // Load a descriptor, its symbols and its expected release count
        items = $fscanf(stim_fd, "%d %d\n", expect_releases, n_sc);
        for (int w = 0; w < DESC_WORDS; w++) begin
          items += $fscanf(stim_fd, "%h", words[w]);
        end
        if (items != 2 + DESC_WORDS) begin
          $display("FAIL stimulus: short case line");
          $finish;
        end
        for (int w = 0; w < DESC_WORDS; w++) begin
          desc[32*w+:32] = words[w];
        end
        for (int l = 0; l < N_SYM; l++) begin
          for (int k = 0; k < N_SC_MAX; k++) begin
            grid[l][k] = '0;
          end
        end
      end else if (command == "sym") begin
        items = $fscanf(stim_fd, "%d %d\n", sym, exponent);
        for (int k = 0; k < int'(n_sc); k++) begin
          items += $fscanf(stim_fd, "%h %h %h %h\n", value[0], value[1], value[2], value[3]);
          for (int a = 0; a < N_ANT; a++) begin
            grid[sym][k][a] = value[a];
          end
        end
        if (items != 2 + 4 * int'(n_sc)) begin
          $display("FAIL stimulus: short symbol %0d", sym);
          $finish;
        end
        sym_table[pxo_reb_pos(desc.slot.abs_slot, SYM_W'(sym))].exponent = exp_t'(exponent);
      end else if (command == "run") begin
        // Post the symbols and the entry, then wait for the releases and the drain
        $display("cycle %0d: case %0d, slot %0d in entry %0d, %0d releases", cycle, cases,
                 desc.slot.abs_slot, entry, expect_releases);
        $fdisplay(out_fd, "case %0d %0d", cases, entry);
        release_base = release_count;
        for (int l = 0; l < N_SYM; l++) begin
          sym_table[pxo_reb_pos(desc.slot.abs_slot, SYM_W'(l))].written  = 1'b1;
          sym_table[pxo_reb_pos(desc.slot.abs_slot, SYM_W'(l))].abs_slot = desc.slot.abs_slot;
        end
        be_table[entry].valid = 1'b1;
        be_table[entry].desc  = desc;
        repeat (2) @(negedge clk);
        while (release_count - release_base < expect_releases || quiet_cycles < DRAIN_CYCLES) begin
          @(negedge clk);
          if (quiet_cycles > WATCHDOG_CYCLES) begin
            $display("FAIL watchdog: case %0d has %0d of %0d releases at cycle %0d", cases,
                     release_count - release_base, expect_releases, cycle);
            $fdisplay(out_fd, "watchdog");
            $fclose(out_fd);
            $finish;
          end
        end
        be_table[entry].valid = 1'b0;
        @(negedge clk);
        entry = (entry + 1) % INFLIGHT_DEPTH;
        cases++;
      end else if (command == "clear") begin
        ctl_dp_clear = 1'b1;
        repeat (2) @(negedge clk);
        ctl_dp_clear = 1'b0;
        entry = 0;
        $display("cycle %0d: datapath clear", cycle);
      end else begin
        $display("FAIL stimulus: unknown command '%s'", command);
        $finish;
      end
    end
    $fdisplay(out_fd, "end");
    $fclose(out_fd);
    $display("cycle %0d: %0d cases", cycle, cases);
    $finish;
  end

endmodule
