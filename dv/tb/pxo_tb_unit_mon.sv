// Internal interface monitors

module pxo_tb_unit_mon
  import pxo_pkg::*;
();

  localparam int unsigned N_DUMPS = 3;
  localparam int unsigned DUMP_FFT = 0;
  localparam int unsigned DUMP_CHEST = 1;
  localparam int unsigned DUMP_WSET = 2;

  string       names[N_DUMPS];
  int          fds[N_DUMPS];
  string       expected[N_DUMPS][$];
  bit          comparing[N_DUMPS];
  longint      lines[N_DUMPS];
  longint      matched[N_DUMPS];
  bit          active;

  // Weight reads in flight and the subcarriers already dumped per half
  logic        rd_half_pipe[WBUF_RD_LAT];
  logic [SC_W-1:0] rd_sc_pipe[WBUF_RD_LAT];
  logic        rd_valid_pipe[WBUF_RD_LAT];
  wbuf_stamp_t rd_stamp_pipe[WBUF_RD_LAT];
  wbuf_stamp_t last_stamp[2];
  bit          seen[2][int unsigned];

  initial begin
    names[DUMP_FFT] = "fft_reb";
    names[DUMP_CHEST] = "chest_mmse";
    names[DUMP_WSET] = "wset";
    active = 1'b0;
    for (int d = 0; d < N_DUMPS; d++) begin
      fds[d] = 0;
      comparing[d] = 1'b0;
      lines[d] = 0;
      matched[d] = 0;
    end
    for (int i = 0; i < WBUF_RD_LAT; i++) begin
      rd_valid_pipe[i] = 1'b0;
      rd_half_pipe[i] = 1'b0;
      rd_sc_pipe[i] = '0;
      rd_stamp_pipe[i] = '0;
    end
    last_stamp[0] = '0;
    last_stamp[1] = '0;
  end

  // Open the dumps in a directory and load the expected files that exist in a case
  task automatic start(input string dump_dir, input string case_dir);
    for (int d = 0; d < N_DUMPS; d++) begin
      int    fd;
      string line;
      fds[d] = $fopen({dump_dir, "/", names[d], ".txt"}, "w");
      if (fds[d] == 0) begin
        $fatal(1, "FAIL monitor: cannot write %s/%s.txt", dump_dir, names[d]);
      end
      if (case_dir == "") begin
        continue;
      end
      fd = $fopen({case_dir, "/expect_", names[d], ".txt"}, "r");
      if (fd == 0) begin
        continue;
      end
      while ($fgets(line, fd) != 0) begin
        line = trim(line);
        if (line.len() != 0 && line[0] != "#") begin
          expected[d].push_back(line);
        end
      end
      $fclose(fd);
      comparing[d] = 1'b1;
      $display("monitor: comparing %s with %0d expected lines", names[d], expected[d].size());
    end
    active = 1'b1;
  endtask

  function automatic string trim(input string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\r" || line[last] == " ")) begin
      last--;
    end
    return line.substr(0, last);
  endfunction

  // Write one line and compare it with the next expected one
  function automatic void emit(input int unsigned d, input string line);
    $fdisplay(fds[d], "%s", line);
    lines[d]++;
    if (!comparing[d] || expected[d].size() == 0) begin
      return;
    end
    if (expected[d][0] != line) begin
      $fatal(1, "FAIL monitor: %s line %0d differs\n  expected: %s\n  actual:   %s", names[d],
             lines[d], expected[d][0], line);
    end
    void'(expected[d].pop_front());
    matched[d]++;
  endfunction

  function automatic string cplx(input cplx16_t value);
    return $sformatf("%08h", value);
  endfunction

  function automatic string cplx_re(input cplx_re_t value);
    return $sformatf("%010h", value);
  endfunction

  function automatic void stop();
    for (int d = 0; d < N_DUMPS; d++) begin
      if (fds[d] != 0) begin
        $fclose(fds[d]);
        fds[d] = 0;
      end
      if (comparing[d] && expected[d].size() != 0) begin
        $fatal(1, "FAIL monitor: %s ended with %0d expected lines not seen", names[d],
               expected[d].size());
      end
      $display("monitor: %s wrote %0d lines, %0d compared", names[d], lines[d], matched[d]);
    end
    active = 1'b0;
  endfunction

  // FFT to REB beats
  always @(posedge pxo_tb_top.clk) begin
    if (active && pxo_tb_top.dut.fft_reb_valid) begin
      fft_reb_beat_t beat;
      beat = pxo_tb_top.dut.fft_reb_beat;
      emit(DUMP_FFT, $sformatf("%0d %0d %0d %0d %0d %s %s", int'(beat.abs_slot), int'(beat.sym),
                               int'(beat.ant), int'(beat.bin), int'(beat.exponent),
                               cplx_re(beat.re[0]), cplx_re(beat.re[1])));
    end
  end

  // Channel sets into the MMSE solver
  always @(posedge pxo_tb_top.clk) begin
    if (active && pxo_tb_top.dut.chest_mmse_valid &&
        pxo_tb_top.dut.chest_mmse_ready) begin
      chest_set_t set;
      string      line;
      set = pxo_tb_top.dut.chest_mmse_set;
      line = $sformatf("%0d %0d %0d %0d %0d %0d", int'(set.idx), int'(set.group), int'(set.sc),
                       int'(set.first), int'(set.last), int'(set.h_exp));
      for (int v = 0; v < N_LAYER; v++) begin
        for (int a = 0; a < N_ANT; a++) begin
          line = {line, " ", cplx(set.h[v][a])};
        end
      end
      line = {line, $sformatf(" %0d", int'(set.nv_exp))};
      for (int a = 0; a < N_ANT; a++) begin
        line = {line, $sformatf(" %04h", set.nv[a])};
      end
      emit(DUMP_CHEST, line);
    end
  end

  // Weight sets as the equalizer reads them, first read of each subcarrier per claim
  always @(posedge pxo_tb_top.clk) begin
    if (active) begin
      if (rd_valid_pipe[WBUF_RD_LAT-1] && pxo_tb_top.dut.mmse_eq_rd_valid) begin
        logic        half;
        wbuf_stamp_t stamp;
        wset_t       wset;
        half = rd_half_pipe[WBUF_RD_LAT-1];
        stamp = rd_stamp_pipe[WBUF_RD_LAT-1];
        wset = pxo_tb_top.dut.mmse_eq_rd_wset;
        if (stamp.idx != last_stamp[half].idx || stamp.group != last_stamp[half].group ||
            stamp.valid != last_stamp[half].valid) begin
          seen[half].delete();
          last_stamp[half] = stamp;
        end
        if (!seen[half].exists(int'(rd_sc_pipe[WBUF_RD_LAT-1]))) begin
          string line;
          seen[half][int'(rd_sc_pipe[WBUF_RD_LAT-1])] = 1'b1;
          line = $sformatf("%0d %0d %0d %0d", int'(stamp.idx), int'(stamp.group),
                           int'(rd_sc_pipe[WBUF_RD_LAT-1]), int'(wset.w_exp));
          for (int v = 0; v < N_LAYER; v++) begin
            for (int a = 0; a < N_ANT; a++) begin
              line = {line, " ", cplx(wset.w[v][a])};
            end
          end
          for (int v = 0; v < N_LAYER; v++) begin
            line = {line, $sformatf(" %04h", wset.sinr[v])};
          end
          emit(DUMP_WSET, line);
        end
      end

      // Shift the accepted requests by the read latency
      for (int i = WBUF_RD_LAT - 1; i > 0; i--) begin
        rd_valid_pipe[i] = rd_valid_pipe[i-1];
        rd_half_pipe[i] = rd_half_pipe[i-1];
        rd_sc_pipe[i] = rd_sc_pipe[i-1];
        rd_stamp_pipe[i] = rd_stamp_pipe[i-1];
      end
      rd_valid_pipe[0] = pxo_tb_top.dut.eq_mmse_rd_valid && pxo_tb_top.dut.mmse_eq_rd_ready;
      rd_half_pipe[0] = pxo_tb_top.dut.eq_mmse_rd_half;
      rd_sc_pipe[0] = pxo_tb_top.dut.eq_mmse_rd_sc;
      rd_stamp_pipe[0] = pxo_tb_top.dut.mmse_eq_stamp[pxo_tb_top.dut.eq_mmse_rd_half];
    end
  end

endmodule
