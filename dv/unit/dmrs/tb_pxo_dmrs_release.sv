// DMRS symbol release order

module tb_pxo_dmrs_release;
  import pxo_pkg::*;

  localparam int unsigned SLOT = 101;
  localparam int unsigned N_RELEASE = 4;

  logic                              clk;
  logic                              rst_n;
  logic                              ctl_dp_clear;
  inflight_table_t                   table_q;
  reb_sym_table_t                    sym_table;
  logic                              rd_valid;
  reb_pos_t                          rd_pos;
  logic             [      SC_W-1:0] rd_sc;
  logic                              rd_ready;
  logic             [REB_RD_LAT-1:0] data_pipe;
  logic                              data_valid;
  re_vec_t                           data;
  logic                              release_valid;
  reb_pos_t                          release_pos;
  inflight_idx_t                     release_idx;
  logic                              beat_valid;
  dmrs_chest_beat_t                  beat;
  logic                              unused_outputs;

  longint                            cycle;
  longint                            release_cycle  [$];
  int unsigned                       release_at     [$];
  int unsigned                       beats;
  int unsigned                       errors;
  string                             test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pxo_dmrs u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_be_table        (table_q),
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
      .dmrs_chest_ready    (1'b1),
      .dmrs_chest_beat     (beat)
  );

  assign unused_outputs = ^{rd_pos, rd_sc, beat};

  // Answer every read two cycles after it is accepted, with a ready that drops now and then
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      data_pipe <= '0;
    end else begin
      data_pipe <= {data_pipe[REB_RD_LAT-2:0], rd_valid && rd_ready};
    end
    rd_ready <= ($urandom_range(0, 3) != 0);
    for (int ant = 0; ant < N_ANT; ant++) begin
      data[ant] <= '{re: 19'($urandom_range(0, 16000)), im: 19'($urandom_range(0, 16000))};
    end
    if (rst_n && beat_valid) begin
      beats++;
    end
    if (rst_n && release_valid) begin
      release_cycle.push_back(cycle);
      release_at.push_back(int'(release_pos));
      $display("dmrs_release: position %0d entry %0d in cycle %0d", release_pos, release_idx,
               cycle);
      if (release_idx != '0) begin
        $display("dmrs_release: FAIL release names entry %0d, expected 0", release_idx);
        errors++;
      end
    end
  end

  assign data_valid = data_pipe[REB_RD_LAT-1];

  initial begin
    slot_desc_t  desc;
    int unsigned expected[N_RELEASE];
    errors = 0;
    beats  = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "dmrs_release_unit";
    end

    // One layer on port 0, double-symbol occasions at symbols 2 and 3 and at 10 and 11
    desc = '0;
    desc.slot.abs_slot = abs_slot_t'(SLOT);
    desc.slot.tag = 8'h41;
    desc.alloc.rb_start = 9'd2;
    desc.alloc.rb_count = 9'd3;
    desc.mode.sym_start = 4'd2;
    desc.mode.sym_count = 4'd12;
    desc.mode.layers = 3'd1;
    desc.mode.dmrs_type = DMRS_TYPE1;
    desc.mode.dmrs_double = 1'b1;
    desc.mode.cdm_no_data = 2'd1;
    desc.masks.dmrs_sym_mask = 14'b00_1100_0000_1100;
    desc.dmrs.n_id = 16'd501;

    // The slot is odd, so symbol l lies at ring position 14 + l
    expected[0] = N_SYM + 2;
    expected[1] = N_SYM + 3;
    expected[2] = N_SYM + 10;
    expected[3] = N_SYM + 11;

    rst_n = 1'b1;
    #(1ps);
    rst_n = 1'b0;
    ctl_dp_clear = 1'b0;
    table_q = '0;
    sym_table = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    table_q[0].valid = 1'b1;
    table_q[0].desc  = desc;
    $display("dmrs_release: slot %0d with occasions at symbols 2 and 10, double", SLOT);

    // Write the symbols of the slot one after the other
    for (int sym = 0; sym < N_SYM; sym++) begin
      repeat (50) @(negedge clk);
      sym_table[N_SYM+sym].written  = 1'b1;
      sym_table[N_SYM+sym].abs_slot = abs_slot_t'(SLOT);
      sym_table[N_SYM+sym].exponent = exp_t'(sym % 3);
    end
    repeat (2000) @(negedge clk);

    // Expect symbol l and then symbol l + 1 in the next cycle, per occasion
    if (release_at.size() != N_RELEASE) begin
      $display("dmrs_release: FAIL %0d releases, expected %0d", release_at.size(), N_RELEASE);
      errors++;
    end else begin
      for (int i = 0; i < N_RELEASE; i++) begin
        if (release_at[i] != expected[i]) begin
          $display("dmrs_release: FAIL release %0d at position %0d, expected %0d", i,
                   release_at[i], expected[i]);
          errors++;
        end
      end
      for (int occ = 0; occ < 2; occ++) begin
        if (release_cycle[2*occ+1] != release_cycle[2*occ] + 1) begin
          $display("dmrs_release: FAIL releases of occasion %0d in cycles %0d and %0d", occ,
                   release_cycle[2*occ], release_cycle[2*occ+1]);
          errors++;
        end
      end
    end
    if (beats != 2 * 3 * 6 * 1) begin
      $display("dmrs_release: FAIL %0d LS beats, expected %0d", beats, 2 * 3 * 6);
      errors++;
    end
    $display("dmrs_release: %0d releases, %0d LS beats, %0d errors", release_at.size(), beats,
             errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
    end
    $finish;
  end

endmodule
