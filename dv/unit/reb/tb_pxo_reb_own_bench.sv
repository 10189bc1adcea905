// Buffer ownership bench

module tb_pxo_reb_own_bench;
  import pxo_pkg::*;

  localparam int unsigned CLOCK_HALF_NS = 5;

  logic             clk;
  logic             rst_n;
  logic             clear;
  logic             flush;
  logic             wr_valid;
  reb_pos_t         wr_pos;
  abs_slot_t        wr_slot;
  logic             done_valid;
  fft_reb_done_t    done;
  reb_pos_t         done_pos;
  logic             claim_valid;
  reb_claim_t       claim;
  logic             dmrs_release;
  reb_pos_t         dmrs_release_pos;
  inflight_idx_t    dmrs_release_idx;
  logic             eq_release;
  reb_pos_t         eq_release_pos;
  inflight_idx_t    eq_release_idx;
  reb_sym_table_t   sym_table;
  reb_overrun_vec_t overrun;

  int unsigned      checks;
  int unsigned      errors;

  pxo_reb_own u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (clear),
      .ctl_reb_flush       (flush),
      .wr_valid            (wr_valid),
      .wr_pos              (wr_pos),
      .wr_slot             (wr_slot),
      .done_valid          (done_valid),
      .done                (done),
      .done_pos            (done_pos),
      .ctl_reb_claim_valid (claim_valid),
      .ctl_reb_claim       (claim),
      .dmrs_reb_release    (dmrs_release),
      .dmrs_reb_release_pos(dmrs_release_pos),
      .dmrs_reb_release_idx(dmrs_release_idx),
      .eq_reb_release      (eq_release),
      .eq_reb_release_pos  (eq_release_pos),
      .eq_reb_release_idx  (eq_release_idx),
      .reb_sym_table       (sym_table),
      .reb_ctl_overrun     (overrun)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  // Compare one value
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL: %s at %0t", what, $time);
    end
  endtask

  // Clear every input for the next cycle
  task automatic idle();
    clear        = 1'b0;
    flush        = 1'b0;
    wr_valid     = 1'b0;
    done_valid   = 1'b0;
    claim_valid  = 1'b0;
    dmrs_release = 1'b0;
    eq_release   = 1'b0;
  endtask

  // Set the inputs of one cycle: a beat, a done record and an equalizer claim of one symbol by
  // an in-flight entry, each optional, at the positions the testbench gives
  task automatic drive(input bit beat, input abs_slot_t beat_slot, input reb_pos_t beat_pos,
                       input bit fin, input abs_slot_t fin_slot, input logic [SYM_W-1:0] fin_sym,
                       input reb_pos_t fin_pos, input bit take, input abs_slot_t take_slot,
                       input logic [SYM_W-1:0] take_sym, input inflight_idx_t take_idx = '0);
    wr_valid = beat;
    wr_slot = beat_slot;
    wr_pos = beat_pos;
    done_valid = fin;
    done = '0;
    done.abs_slot = fin_slot;
    done.sym = fin_sym;
    done_pos = fin_pos;
    claim_valid = take;
    claim = '0;
    claim.abs_slot = take_slot;
    claim.idx = take_idx;
    claim.eq_mask = N_SYM'(1) << take_sym;
  endtask

  // Hold the datapath clear for two cycles, as pxo_ctl does
  task automatic pulse_clear();
    clear = 1'b1;
    repeat (2) @(negedge clk);
    idle();
  endtask

  // Pulse one input for a cycle
  task automatic pulse_flush();
    flush = 1'b1;
    @(negedge clk);
    idle();
  endtask

  task automatic pulse_eq_release(input reb_pos_t pos, input inflight_idx_t idx = '0);
    eq_release = 1'b1;
    eq_release_pos = pos;
    eq_release_idx = idx;
    @(negedge clk);
    idle();
  endtask

  // Reset with every input idle
  task automatic start();
    checks = 0;
    errors = 0;
    idle();
    wr_pos = '0;
    wr_slot = '0;
    done = '0;
    done_pos = '0;
    claim = '0;
    dmrs_release_pos = '0;
    dmrs_release_idx = '0;
    eq_release_pos = '0;
    eq_release_idx = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Print the result and end the run
  task automatic finish(input string test_name);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  endtask

endmodule
