// MMSE unit testbench

module pxo_mmse_tb;

  import pxo_pkg::*;

  localparam int unsigned MAX_SETS = 40000;
  localparam int unsigned MAX_GROUPS = 1024;
  localparam int unsigned TIMEOUT_CYCLES = 4000000;
  localparam int unsigned CUT_NONE = 0;
  localparam int unsigned CUT_CLEAR = 1;
  localparam int unsigned CUT_RESET = 2;

  logic                       clk;
  logic                       rst_n;
  logic                       ctl_dp_clear;
  be_cfg_t                    ctl_be_cfg;
  inflight_table_t            ctl_be_table;
  logic                       chest_mmse_valid;
  logic                       chest_mmse_ready;
  chest_set_t                 chest_mmse_set;
  wbuf_stamp_t     [     1:0] mmse_eq_stamp;
  logic                       eq_mmse_release;
  logic                       eq_mmse_release_half;
  logic                       eq_mmse_rd_valid;
  logic                       eq_mmse_rd_half;
  logic            [SC_W-1:0] eq_mmse_rd_sc;
  logic                       mmse_eq_rd_ready;
  logic                       mmse_eq_rd_valid;
  wset_t                      mmse_eq_rd_wset;
  logic                       mmse_ctl_clamp;
  inflight_idx_t              mmse_ctl_clamp_idx;

  // Stimulus read from the case file
  chest_set_t                 set_list             [  MAX_SETS];
  logic            [     2:0] set_layers           [  MAX_SETS];
  logic            [    15:0] set_floor            [  MAX_SETS];
  int unsigned                set_cut              [  MAX_SETS];
  int unsigned                set_group            [  MAX_SETS];
  int unsigned                set_count;
  int unsigned                group_start          [MAX_GROUPS];
  int unsigned                group_size           [MAX_GROUPS];
  bit                         group_cut            [MAX_GROUPS];
  int unsigned                group_count;

  // Run state
  int unsigned                stall_percent;
  int unsigned                release_delay_max;
  int                         out_fd;
  int unsigned                errors;
  int unsigned                cycle;
  int unsigned                reads_done;
  int unsigned                rereads_done;
  int unsigned                writes_seen;
  int unsigned                collisions;
  int unsigned                clamps_seen;
  int unsigned                cuts_done;
  int unsigned                reader_group;
  bit                         driver_done;
  bit                         reader_done;
  wset_t                      first_read           [int unsigned];

  pxo_mmse u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_be_cfg          (ctl_be_cfg),
      .ctl_be_table        (ctl_be_table),
      .chest_mmse_valid    (chest_mmse_valid),
      .chest_mmse_ready    (chest_mmse_ready),
      .chest_mmse_set      (chest_mmse_set),
      .mmse_eq_stamp       (mmse_eq_stamp),
      .eq_mmse_release     (eq_mmse_release),
      .eq_mmse_release_half(eq_mmse_release_half),
      .eq_mmse_rd_valid    (eq_mmse_rd_valid),
      .eq_mmse_rd_half     (eq_mmse_rd_half),
      .eq_mmse_rd_sc       (eq_mmse_rd_sc),
      .mmse_eq_rd_ready    (mmse_eq_rd_ready),
      .mmse_eq_rd_valid    (mmse_eq_rd_valid),
      .mmse_eq_rd_wset     (mmse_eq_rd_wset),
      .mmse_ctl_clamp      (mmse_ctl_clamp),
      .mmse_ctl_clamp_idx  (mmse_ctl_clamp_idx)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Report a failed check
  task automatic fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Read the case file
  task automatic load_cases(input string path);
    int fd;
    int code;
    string kind;
    int values[13];
    logic signed [SAMPLE_W-1:0] value_re;
    logic signed [SAMPLE_W-1:0] value_im;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open case file %s", path);
    end
    set_count   = 0;
    group_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "config") begin
        code = $fscanf(fd, "%d %d", stall_percent, release_delay_max);
        if (code != 2) $fatal(1, "bad config line");
      end else if (kind == "cut") begin
        code = $fscanf(fd, "%s", kind);
        if ((code != 1) || (set_count == 0)) $fatal(1, "bad cut line");
        set_cut[set_count-1] = (kind == "reset") ? CUT_RESET : CUT_CLEAR;
        group_cut[group_count-1] = 1'b1;
      end else if (kind == "set") begin
        for (int unsigned n = 0; n < 13; n++) begin
          code = $fscanf(fd, "%d", values[n]);
          if (code != 1) $fatal(1, "bad set line %0d", set_count);
        end
        set_list[set_count] = '0;
        set_list[set_count].idx = inflight_idx_t'(values[0]);
        set_list[set_count].group = OCC_W'(values[1]);
        set_list[set_count].sc = SC_W'(values[2]);
        set_list[set_count].first = values[3][0];
        set_list[set_count].last = values[4][0];
        set_layers[set_count] = 3'(values[5]);
        set_list[set_count].h_exp = exp_t'(values[6]);
        set_list[set_count].nv_exp = exp_t'(values[7]);
        for (int unsigned a = 0; a < N_ANT; a++) begin
          set_list[set_count].nv[a] = 16'(values[8+a]);
        end
        set_floor[set_count] = 16'(values[12]);
        for (int unsigned v = 0; v < N_LAYER; v++) begin
          for (int unsigned a = 0; a < N_ANT; a++) begin
            code = $fscanf(fd, "%d %d", value_re, value_im);
            if (code != 2) $fatal(1, "bad channel in set line %0d", set_count);
            set_list[set_count].h[v][a].re = value_re;
            set_list[set_count].h[v][a].im = value_im;
          end
        end
        if (set_list[set_count].first) begin
          group_start[group_count] = set_count;
          group_size[group_count]  = 0;
          group_cut[group_count]   = 1'b0;
          group_count++;
        end
        set_cut[set_count]   = CUT_NONE;
        set_group[set_count] = group_count - 1;
        group_size[group_count-1]++;
        set_count++;
      end else begin
        $fatal(1, "unknown case line kind %s", kind);
      end
    end
    $fclose(fd);
    $display("tb: loaded %0d sets in %0d groups, stall %0d%%", set_count, group_count,
             stall_percent);
  endtask

  // Clear or reset the unit while the cut group's sets are in flight
  task automatic cut(input int unsigned kind, input int unsigned g);
    repeat ($urandom_range(30, 0)) @(posedge clk);
    $display("tb: %s in mid-traffic at cycle %0d, group %0d dropped",
             (kind == CUT_RESET) ? "reset" : "clear", cycle, g);
    if (kind == CUT_RESET) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      ctl_dp_clear <= 1'b1;
      repeat (2) @(posedge clk);
      ctl_dp_clear <= 1'b0;
    end
    cuts_done++;
  endtask

  // Drive the sets in order with random idle cycles. Inputs change after a rising edge and
  // ready is sampled at the falling edge before the next one.
  task automatic drive_sets();
    int unsigned idle;
    for (int unsigned n = 0; n < set_count; n++) begin
      idle = 0;
      while (($urandom % 100) < stall_percent) begin
        idle++;
      end
      // Assign each input once per time step, so that idle values never race the next set
      if (idle > 0) begin
        chest_mmse_valid <= 1'b0;
        chest_mmse_set   <= chest_set_t'({$urandom, $urandom, $urandom, $urandom});
        repeat (idle) @(posedge clk);
      end
      // Start a group that will be cut only when the earlier groups are read and released
      if (set_list[n].first && group_cut[set_group[n]]) begin
        chest_mmse_valid <= 1'b0;
        while (reader_group < set_group[n]) begin
          @(posedge clk);
        end
      end
      ctl_be_table[set_list[n].idx].desc.mode.layers <= set_layers[n];
      ctl_be_cfg.noise_floor <= set_floor[n];
      chest_mmse_valid <= 1'b1;
      chest_mmse_set <= set_list[n];
      do begin
        @(negedge clk);
      end while (!chest_mmse_ready);
      $fdisplay(out_fd, "accept %0d %0d %0d", set_group[n], set_list[n].sc, cycle);
      @(posedge clk);
      if (set_cut[n] != CUT_NONE) begin
        chest_mmse_valid <= 1'b0;
        cut(set_cut[n], set_group[n]);
      end
      if ((n + 1) % 2000 == 0) begin
        $display("tb: %0d of %0d sets accepted at cycle %0d", n + 1, set_count, cycle);
      end
    end
    chest_mmse_valid <= 1'b0;
    driver_done = 1'b1;
  endtask

  // Issue one read and wait for its accept
  task automatic read_one(input int unsigned g, input bit half, input int unsigned sc,
                          input bit again);
    @(posedge clk);
    eq_mmse_rd_valid <= 1'b1;
    eq_mmse_rd_half <= half;
    eq_mmse_rd_sc <= SC_W'(sc);
    @(negedge clk);
    while (!mmse_eq_rd_ready) begin
      collisions++;
      @(negedge clk);
    end
    @(posedge clk);
    eq_mmse_rd_valid <= 1'b0;
    eq_mmse_rd_sc <= SC_W'($urandom);
    fork
      collect(g, sc, again);
    join_none
  endtask

  // Read each group in order as its stamp allows, reading earlier offsets again while the
  // writer works on the same half, then release the half
  task automatic read_groups();
    int unsigned half;
    int unsigned half_base;
    int unsigned sc;
    int unsigned delay;
    inflight_idx_t first_idx;
    logic [OCC_W-1:0] first_group;
    half_base = 0;
    for (int unsigned g = 0; g < group_count; g++) begin
      reader_group = g;
      if (group_cut[g]) begin
        while (cuts_done < reader_group_cuts(
            g
        )) begin
          @(posedge clk);
        end
        half_base = g + 1;
        continue;
      end
      half = (g - half_base) % 2;
      first_idx = set_list[group_start[g]].idx;
      first_group = set_list[group_start[g]].group;
      sc = 0;
      while (sc < group_size[g]) begin
        @(negedge clk);
        if (mmse_eq_stamp[half].valid && (mmse_eq_stamp[half].idx == first_idx)
            && (mmse_eq_stamp[half].group == first_group)
            && (32'(mmse_eq_stamp[half].count) > sc)) begin
          read_one(g, half[0], sc, 1'b0);
          sc++;
        end else if ((sc > 0) && ($urandom % 2 == 0)) begin
          read_one(g, half[0], $urandom_range(sc - 1, 0), 1'b1);
        end
      end
      // Wait for the last read data, then check the count
      repeat (WBUF_RD_LAT + 1) @(posedge clk);
      @(negedge clk);
      if (32'(mmse_eq_stamp[half].count) != group_size[g]) begin
        fail($sformatf(
             "group %0d count %0d, expected %0d", g, mmse_eq_stamp[half].count, group_size[g]));
      end
      delay = $urandom_range(release_delay_max, 0);
      repeat (delay) @(posedge clk);
      @(posedge clk);
      eq_mmse_release <= 1'b1;
      eq_mmse_release_half <= half[0];
      @(posedge clk);
      eq_mmse_release <= 1'b0;
      @(negedge clk);
      if (mmse_eq_stamp[half].valid) begin
        fail($sformatf("half %0d still stamped after the release of group %0d", half, g));
      end
      if ((g + 1) % 50 == 0) begin
        $display("tb: %0d of %0d groups read at cycle %0d, %0d reads held by writes", g + 1,
                 group_count, cycle, collisions);
      end
    end
    reader_group = group_count;
    reader_done  = 1'b1;
  endtask

  // Number of cut groups up to and including group g
  function automatic int unsigned reader_group_cuts(input int unsigned g);
    int unsigned total;
    total = 0;
    for (int unsigned n = 0; n <= g; n++) begin
      total += 32'(group_cut[n]);
    end
    return total;
  endfunction

  // Take the read data WBUF_RD_LAT cycles after the accept edge
  task automatic collect(input int unsigned g, input int unsigned sc, input bit again);
    string line;
    int w_exp_value;
    cplx16_t weight;
    int part_re;
    int part_im;
    repeat (WBUF_RD_LAT - 1) @(posedge clk);
    @(negedge clk);
    if (!mmse_eq_rd_valid) begin
      fail($sformatf(
           "no read data %0d cycles after the accept of group %0d offset %0d", WBUF_RD_LAT, g, sc));
      return;
    end
    if (again) begin
      if (!first_read.exists(g * 4096 + sc)) begin
        fail($sformatf("group %0d offset %0d read again before its first read", g, sc));
      end else if (first_read[g*4096+sc] != mmse_eq_rd_wset) begin
        fail($sformatf("group %0d offset %0d changed between reads", g, sc));
      end
      rereads_done++;
      return;
    end
    first_read[g*4096+sc] = mmse_eq_rd_wset;
    // Copy through typed variables, which keeps the sign when printing
    w_exp_value = 32'(mmse_eq_rd_wset.w_exp);
    line = $sformatf("wset %0d %0d %0d", g, sc, w_exp_value);
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        weight = mmse_eq_rd_wset.w[v][a];
        part_re = 32'(weight.re);
        part_im = 32'(weight.im);
        line = {line, $sformatf(" %0d %0d", part_re, part_im)};
      end
    end
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      line = {line, $sformatf(" %0d", mmse_eq_rd_wset.sinr[v])};
    end
    $fdisplay(out_fd, "%s", line);
    reads_done++;
  endtask

  // Number the groups as they claim their halves and check each claim's stamp
  int unsigned claims;
  int unsigned claim_base;
  bit          claim_pending;
  int unsigned claim_half;
  int unsigned claim_idx;
  int unsigned claim_group;
  int unsigned write_group   [2];

  always @(posedge clk) begin
    if (!rst_n || ctl_dp_clear) begin
      claim_base = claims;
      claim_pending = 1'b0;
    end else begin
      if (claim_pending) begin
        if (!mmse_eq_stamp[claim_half].valid || (32'(mmse_eq_stamp[claim_half].idx) != claim_idx)
            || (32'(mmse_eq_stamp[claim_half].group) != claim_group)
            || (mmse_eq_stamp[claim_half].count != '0)) begin
          fail($sformatf("claim of group %0d did not stamp half %0d", claims - 1, claim_half));
        end
      end
      claim_pending = 1'b0;
      if (chest_mmse_valid && chest_mmse_ready && chest_mmse_set.first) begin
        claim_half = (claims - claim_base) % 2;
        claim_idx = 32'(chest_mmse_set.idx);
        claim_group = 32'(chest_mmse_set.group);
        write_group[claim_half] = claims;
        claim_pending = 1'b1;
        claims++;
      end
    end
  end

  // Attribute each write, with its clamp flag, from the stamp counts
  logic          [1:0][SC_W:0] count_seen;
  logic                        clamp_seen;
  inflight_idx_t               clamp_idx_seen;

  always @(posedge clk) begin
    if (rst_n && !ctl_dp_clear) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (mmse_eq_stamp[half].count == count_seen[half] + 1'b1) begin
          $fdisplay(out_fd, "written %0d %0d %0d %0d %0d", write_group[half], count_seen[half],
                    clamp_seen, clamp_idx_seen, cycle - 1);
          writes_seen++;
          if (clamp_seen) begin
            clamps_seen++;
          end
        end else if ((mmse_eq_stamp[half].count != count_seen[half])
                     && (mmse_eq_stamp[half].count != '0)) begin
          fail($sformatf(
               "half %0d count jumped from %0d to %0d",
               half,
               count_seen[half],
               mmse_eq_stamp[half].count
               ));
        end
      end
    end
    count_seen[0] <= mmse_eq_stamp[0].count;
    count_seen[1] <= mmse_eq_stamp[1].count;
    clamp_seen <= mmse_ctl_clamp;
    clamp_idx_seen <= mmse_ctl_clamp_idx;
  end

  // Run
  initial begin
    string case_path;
    string out_path;
    int unsigned expected;
    // Drop the reset after time zero, so that its edge resets every flop before the first clock
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    ctl_dp_clear = 1'b0;
    ctl_be_cfg = '0;
    ctl_be_cfg.noise_floor = 16'h0010;
    ctl_be_table = '0;
    chest_mmse_valid = 1'b0;
    chest_mmse_set = '0;
    eq_mmse_release = 1'b0;
    eq_mmse_release_half = 1'b0;
    eq_mmse_rd_valid = 1'b0;
    eq_mmse_rd_half = 1'b0;
    eq_mmse_rd_sc = '0;
    count_seen = '0;
    clamp_seen = 1'b0;
    clamp_idx_seen = '0;
    errors = 0;
    cycle = 0;
    claims = 0;
    claim_base = 0;
    cuts_done = 0;
    reader_group = 0;
    if (!$value$plusargs("cases=%s", case_path)) begin
      $fatal(1, "no +cases file");
    end
    if (!$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "no +out file");
    end
    load_cases(case_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) begin
      $fatal(1, "cannot open output file %s", out_path);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      drive_sets();
      read_groups();
      begin
        while (!(driver_done && reader_done)) begin
          @(posedge clk);
          if (cycle > TIMEOUT_CYCLES) begin
            $fatal(1, "time-out after %0d cycles, %0d reads done", cycle, reads_done);
          end
        end
      end
    join
    repeat (10) @(posedge clk);
    $fclose(out_fd);
    expected = 0;
    for (int unsigned g = 0; g < group_count; g++) begin
      expected += group_cut[g] ? 0 : group_size[g];
    end
    if (reads_done != expected) begin
      fail($sformatf("%0d sets read back, expected %0d", reads_done, expected));
    end
    if (writes_seen < expected) begin
      fail($sformatf("%0d writes seen, expected at least %0d", writes_seen, expected));
    end
    if (rereads_done == 0 || collisions == 0) begin
      fail("no read met a write of its bank");
    end
    $display(
        "tb: %0d sets, %0d read again, %0d reads held by writes, %0d clamped, %0d cuts, %0d cycles",
        set_count, rereads_done, collisions, clamps_seen, cuts_done, cycle);
    $display("tb: simulation done");
    $finish;
  end

endmodule
