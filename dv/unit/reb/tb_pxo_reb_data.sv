// Buffer data path testbench

module tb_pxo_reb_data;
  import pxo_pkg::*;

  localparam int unsigned N_CARRIER = 3;
  localparam int unsigned N_SYMBOL = 3;
  localparam int unsigned N_READER = 2;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam logic signed [RE_W-1:0] RE_MAX = RE_W'((1 << (RE_W - 1)) - 1);

  logic                                    clk;
  logic                                    rst_n;
  carrier_cfg_t                            carrier;
  logic                                    fft_valid;
  fft_reb_beat_t                           fft_beat;
  logic                                    done_valid;
  fft_reb_done_t                           done;
  logic           [N_READER-1:0]           rd_valid;
  reb_pos_t       [N_READER-1:0]           rd_pos;
  logic           [N_READER-1:0][SC_W-1:0] rd_sc;
  logic           [N_READER-1:0]           rd_ready;
  logic           [N_READER-1:0]           out_valid;
  re_vec_t        [N_READER-1:0]           out_data;
  reb_sym_table_t                          sym_table;
  reb_overrun_vec_t                        overrun;

  // Expected contents from the bin mapping of the microarchitecture page
  cplx_re_t                                expect_re    [N_REB_POS][   N_ANT] [N_SC_MAX];
  logic                                    expect_set   [N_REB_POS][N_SC_MAX];
  reb_pos_t                                pending_pos  [ N_READER][       $];
  int unsigned                             pending_sc   [ N_READER][       $];
  int unsigned                             checks;
  int unsigned                             errors;
  string                                   test_name;

  pxo_reb u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .ctl_reb_flush       (1'b0),
      .ctl_carrier_cfg     (carrier),
      .fft_reb_valid       (fft_valid),
      .fft_reb_beat        (fft_beat),
      .fft_reb_done_valid  (done_valid),
      .fft_reb_done        (done),
      .ctl_reb_claim_valid (1'b0),
      .ctl_reb_claim       ('0),
      .dmrs_reb_rd_valid   (rd_valid[0]),
      .dmrs_reb_rd_pos     (rd_pos[0]),
      .dmrs_reb_rd_sc      (rd_sc[0]),
      .reb_dmrs_rd_ready   (rd_ready[0]),
      .reb_dmrs_rd_valid   (out_valid[0]),
      .reb_dmrs_rd_data    (out_data[0]),
      .dmrs_reb_release    (1'b0),
      .dmrs_reb_release_pos('0),
      .dmrs_reb_release_idx('0),
      .eq_reb_rd_valid     (rd_valid[1]),
      .eq_reb_rd_pos       (rd_pos[1]),
      .eq_reb_rd_sc        (rd_sc[1]),
      .reb_eq_rd_ready     (rd_ready[1]),
      .reb_eq_rd_valid     (out_valid[1]),
      .reb_eq_rd_data      (out_data[1]),
      .eq_reb_release      (1'b0),
      .eq_reb_release_pos  ('0),
      .eq_reb_release_idx  ('0),
      .reb_sym_table       (sym_table),
      .reb_ctl_overrun(overrun)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic cplx_re_t random_re();
    cplx_re_t value;
    case ($urandom_range(
        0, 3
    ))
      0: begin
        value.re = ($urandom_range(0, 1) != 0) ? RE_MAX : -RE_MAX;
        value.im = ($urandom_range(0, 1) != 0) ? RE_MAX : -RE_MAX;
      end
      1: begin
        value.re = RE_W'(signed'($urandom_range(0, 64)) - 32);
        value.im = RE_W'(signed'($urandom_range(0, 64)) - 32);
      end
      default: begin
        value.re = RE_W'(signed'($urandom_range(0, 2 * RE_MAX)) - RE_MAX);
        value.im = RE_W'(signed'($urandom_range(0, 2 * RE_MAX)) - RE_MAX);
      end
    endcase
    return value;
  endfunction

  function automatic int unsigned bit_reverse(int unsigned value, int unsigned bits);
    int unsigned result;
    result = 0;
    for (int unsigned i = 0; i < bits; i++) begin
      result = (result << 1) | ((value >> i) & 1);
    end
    return result;
  endfunction

  // Record where a bin lands, or nowhere when it is outside the carrier
  function automatic void expect_bin(reb_pos_t pos, logic [ANT_W-1:0] ant, int unsigned bin,
                                     int unsigned size, int unsigned n_sc, cplx_re_t value);
    int sc;
    sc = -1;
    if (bin < n_sc / 2) begin
      sc = int'(n_sc / 2 + bin);
    end else if (bin >= size - n_sc / 2) begin
      sc = int'(n_sc / 2) - int'(size - bin);
    end
    if (sc >= 0) begin
      expect_re[pos][ant][sc] = value;
      expect_set[pos][sc] = 1'b1;
    end
  endfunction

  // Write one symbol of four antennas as the FFT does, then its done record
  task automatic write_symbol(abs_slot_t slot, logic [SYM_W-1:0] sym, int unsigned size,
                              int unsigned n_sc);
    int unsigned half;
    int unsigned bits;
    reb_pos_t    pos;
    half = size / 2;
    bits = $clog2(half);
    pos  = pxo_reb_pos(slot, sym);
    for (int unsigned ant = 0; ant < N_ANT; ant++) begin
      for (int unsigned beat = 0; beat < half; beat++) begin
        cplx_re_t    low;
        cplx_re_t    high;
        int unsigned bin;
        bin  = bit_reverse(beat, bits);
        low  = random_re();
        high = random_re();
        expect_bin(pos, ANT_W'(ant), bin, size, n_sc, low);
        expect_bin(pos, ANT_W'(ant), bin + half, size, n_sc, high);
        fft_valid         = 1'b1;
        fft_beat          = '0;
        fft_beat.abs_slot = slot;
        fft_beat.sym      = SYM_W'(sym);
        fft_beat.ant      = ANT_W'(ant);
        fft_beat.bin      = BIN_W'(bin);
        fft_beat.exponent = exp_t'(3);
        fft_beat.re[0]    = low;
        fft_beat.re[1]    = high;
        @(negedge clk);
      end
      fft_valid = 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    done_valid    = 1'b1;
    done          = '0;
    done.abs_slot = slot;
    done.sym      = SYM_W'(sym);
    done.exponent = exp_t'(3);
    @(negedge clk);
    done_valid = 1'b0;
  endtask

  // Compare each read two cycles after its accept, and expect no overrun without claims
  always @(posedge clk) begin
    for (int lane = 0; lane < N_REB_OVERRUN; lane++) begin
      if (rst_n && overrun[lane].valid) begin
        $display("FAIL: overrun of slot %0d on lane %0d without a claim", overrun[lane].abs_slot,
                 lane);
        errors++;
      end
    end
    for (int reader = 0; reader < N_READER; reader++) begin
      if (rst_n && out_valid[reader]) begin
        reb_pos_t    pos;
        int unsigned sc;
        if (pending_pos[reader].size() == 0) begin
          $display("FAIL: reader %0d returned data without a read", reader);
          errors++;
        end else begin
          pos = pending_pos[reader].pop_front();
          sc  = pending_sc[reader].pop_front();
          for (int ant = 0; ant < N_ANT; ant++) begin
            checks++;
            if (out_data[reader][ant] != expect_re[pos][ant][sc]) begin
              if (errors < 10) begin
                $display(
                    "FAIL: reader %0d position %0d antenna %0d subcarrier %0d: %010h, expected %010h",
                    reader, pos, ant, sc, out_data[reader][ant], expect_re[pos][ant][sc]);
              end
              errors++;
            end
          end
        end
      end
    end
  end

  // Read every written subcarrier of the symbols on both ports at random times
  // A refused request stays on the port until it is accepted.
  task automatic read_all(abs_slot_t slot, int unsigned n_sc);
    int unsigned next   [N_READER];
    int unsigned sym    [N_READER];
    logic        held   [N_READER];
    int unsigned waited;
    for (int reader = 0; reader < N_READER; reader++) begin
      next[reader] = 0;
      sym[reader]  = (reader == 0) ? 0 : N_SYMBOL - 1;
      held[reader] = 1'b0;
    end
    waited = 0;
    while ((next[0] < N_SYMBOL * n_sc) || (next[1] < N_SYMBOL * n_sc)) begin
      for (int reader = 0; reader < N_READER; reader++) begin
        rd_valid[reader] = held[reader] ||
            ((next[reader] < N_SYMBOL * n_sc) && ($urandom_range(0, 3) != 0));
        rd_pos[reader] = pxo_reb_pos(slot, SYM_W'((sym[reader] + next[reader] / n_sc) % N_SYMBOL));
        rd_sc[reader] = SC_W'(next[reader] % n_sc);
      end
      #(0.5);
      for (int reader = 0; reader < N_READER; reader++) begin
        held[reader] = rd_valid[reader] && !rd_ready[reader];
        if (rd_valid[reader] && rd_ready[reader]) begin
          pending_pos[reader].push_back(rd_pos[reader]);
          pending_sc[reader].push_back(int'(rd_sc[reader]));
          next[reader]++;
        end
      end
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $display("FAIL watchdog: reads stalled");
        errors++;
        break;
      end
    end
    rd_valid = '0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    fft_size_e   sizes[N_CARRIER];
    int unsigned n_rbs[N_CARRIER];
    abs_slot_t   slot;
    checks = 0;
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "reb_data_unit";
    end
    sizes[0] = FFT_512;
    n_rbs[0] = 24;
    sizes[1] = FFT_4096;
    n_rbs[1] = 273;
    sizes[2] = FFT_1024;
    n_rbs[2] = 51;

    rst_n = 1'b1;
    #(1ps);
    rst_n      = 1'b0;
    carrier    = '0;
    fft_valid  = 1'b0;
    fft_beat   = '0;
    done_valid = 1'b0;
    done       = '0;
    rd_valid   = '0;
    rd_pos     = '0;
    rd_sc      = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    slot  = abs_slot_t'(40);
    for (int c = 0; c < N_CARRIER; c++) begin
      int unsigned size;
      int unsigned n_sc;
      size = 512 << int'(sizes[c]);
      n_sc = 12 * n_rbs[c];
      carrier.fft_size = sizes[c];
      carrier.n_rb = RB_W'(n_rbs[c]);
      repeat (8) @(negedge clk);
      for (int l = 0; l < N_REB_POS; l++) begin
        for (int k = 0; k < N_SC_MAX; k++) begin
          expect_set[l][k] = 1'b0;
        end
      end
      $display("reb_data: FFT %0d, %0d RB, slot %0d", size, n_rbs[c], slot);
      for (int unsigned s = 0; s < N_SYMBOL; s++) begin
        write_symbol(slot, SYM_W'(s), size, n_sc);
      end
      repeat (4) @(negedge clk);
      for (int unsigned s = 0; s < N_SYMBOL; s++) begin
        reb_sym_info_t info;
        info = sym_table[pxo_reb_pos(slot, SYM_W'(s))];
        checks++;
        if (!info.written || info.abs_slot != slot || info.exponent != exp_t'(3) ||
            info.sat_count != '0) begin
          $display("FAIL: table entry of symbol %0d: written %0d slot %0d exponent %0d", s,
                   info.written, info.abs_slot, info.exponent);
          errors++;
        end
        for (int k = 0; k < int'(n_sc); k++) begin
          if (!expect_set[pxo_reb_pos(slot, SYM_W'(s))][k]) begin
            $display("FAIL: subcarrier %0d of symbol %0d has no bin", k, s);
            errors++;
          end
        end
      end
      read_all(slot, n_sc);
      slot = slot + 1'b1;
    end

    if (pending_pos[0].size() != 0 || pending_pos[1].size() != 0) begin
      $display("FAIL: %0d and %0d reads without data", pending_pos[0].size(),
               pending_pos[1].size());
      errors++;
    end
    if (checks == 0) begin
      $display("FAIL: no read was compared");
      errors++;
    end
    $display("reb_data: %0d REs compared, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
