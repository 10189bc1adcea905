// FFT accounting proof harness

module pxo_fft_fv
  import pxo_pkg::*;
  import pxo_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta
);

  localparam int unsigned HALF_FFT = 256;
  localparam int unsigned FIRST_STAGE = ENTRY_STAGES;
  localparam int unsigned RUNS = 3;
  localparam int unsigned AGE_W = 10;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Pipeline offsets in cycles after an antenna's first beat enters, at N = 512
  localparam int unsigned NORM_DELAY = 3;
  localparam int unsigned TWIDDLE_DELAY = 4;
  localparam int unsigned OUT_DELAY = 2;

  function automatic int unsigned stage_in(input int unsigned stage);
    int unsigned offset;
    offset = NORM_DELAY;
    for (int unsigned s = FIRST_STAGE; s < stage; s++) begin
      offset += 1 + ((((s % 2) == 0) && (s < STAGES)) ? TWIDDLE_DELAY : 0) + stage_delay(s) + 1;
    end
    return offset;
  endfunction

  localparam int unsigned LAST_CTL = stage_in(STAGES) + 1;
  localparam int unsigned BEAT_AGE = LAST_CTL + OUT_DELAY;
  localparam int unsigned LAST_BEAT_AGE = BEAT_AGE + HALF_FFT - 1;
  localparam int unsigned DONE_AGE = LAST_BEAT_AGE + 1;

  logic          fft_reb_valid;
  fft_reb_beat_t fft_reb_beat;
  logic          fft_reb_done_valid;
  fft_reb_done_t fft_reb_done;
  logic          fft_ctl_busy;

  // Design under proof, and its accounting checker, whose assertions the buffer proof assumes
  pxo_fft u_fft (.*);

  pxo_fft_account_chk u_fft_chk (.*);

  // Start in reset
  logic       init_q = 1'b1;
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign since_reset_q = u_fft_chk.since_reset_q;

  // Count the input beats as the framer checker does
  logic [  BIN_W:0] beat_count_q;
  logic [ANT_W-1:0] beat_ant_q;
  logic             streaming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      beat_ant_q   <= '0;
    end else if (ctl_dp_clear) begin
      beat_count_q <= '0;
      beat_ant_q   <= '0;
    end else if (fram_fft_valid) begin
      beat_count_q <= fram_fft_beat.last ? '0 : beat_count_q + 1'b1;
      if (fram_fft_beat.last) begin
        beat_ant_q <= beat_ant_q + 1'b1;
      end
    end
  end

  assign streaming = (since_reset_q != '0) && !ctl_dp_clear;

  // Environment: one carrier of N = 512, and the stream that the framer proof asserts
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (ctl_carrier_cfg.fft_size == FFT_512);

    // f_stream_reset, f_stream_first, f_stream_antenna and f_stream_last of the framer
    assume ((since_reset_q != '0) || !fram_fft_valid);
    assume (!streaming || !fram_fft_valid || (fram_fft_beat.first == (beat_count_q == '0)));
    assume (!streaming || !fram_fft_valid || (fram_fft_beat.ant == beat_ant_q));
    assume (!streaming || !fram_fft_valid ||
        (fram_fft_beat.last == ((beat_count_q + 1'b1) == (BIN_W + 1)'(HALF_FFT))));
  end

  // Follow the last three antenna runs that entered, newest first. Runs start at least
  // N/2 cycles apart, so an older run has left the FFT.
  typedef struct packed {
    logic             valid;
    logic [AGE_W-1:0] age;
    logic [ANT_W-1:0] ant;
    logic             tag;
    abs_slot_t        abs_slot;
    logic [SYM_W-1:0] sym;
    exp_t             exponent;
  } run_t;

  run_t      [ RUNS-1:0] runs_q;
  run_t      [ RUNS-1:0] runs_aged;
  logic                  tag_q;
  abs_slot_t             slot_q;
  logic      [SYM_W-1:0] sym_q;
  exp_t                  exponent_q;
  logic                  run_start;
  logic                  run_tag;

  assign run_start = fram_fft_valid && !ctl_dp_clear && (beat_count_q == '0);
  assign run_tag   = (fram_fft_beat.ant == '0) ? !tag_q : tag_q;

  always_comb begin
    runs_aged = runs_q;
    for (int unsigned i = 0; i < RUNS; i++) begin
      if (runs_q[i].valid && (runs_q[i].age != AGE_MAX)) begin
        runs_aged[i].age = runs_q[i].age + 1'b1;
      end
    end
  end

  // Take the exponent that the FFT chose for the newest symbol when its record is written. The
  // property is that every beat and done record of the symbol carry that one value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_q     <= '0;
      tag_q      <= 1'b0;
      slot_q     <= '0;
      sym_q      <= '0;
      exponent_q <= '0;
    end else if (ctl_dp_clear) begin
      runs_q <= '0;
      tag_q  <= 1'b0;
    end else if (run_start) begin
      runs_q[RUNS-1:1] <= runs_aged[RUNS-2:0];
      runs_q[0] <= '{
          valid: 1'b1,
          age: AGE_W'(1),
          ant: fram_fft_beat.ant,
          tag: run_tag,
          abs_slot: (fram_fft_beat.ant == '0) ? fram_fft_meta.abs_slot : slot_q,
          sym: (fram_fft_beat.ant == '0) ? fram_fft_meta.sym : sym_q,
          exponent: exponent_q
      };
      tag_q <= run_tag;
      if (fram_fft_beat.ant == '0) begin
        slot_q <= fram_fft_meta.abs_slot;
        sym_q  <= fram_fft_meta.sym;
      end
    end else begin
      runs_q <= runs_aged;
      if (u_fft.u_norm.rec_pending_q[1]) begin
        runs_q[0].exponent <= u_fft.u_norm.sym_exponent;
        exponent_q         <= u_fft.u_norm.sym_exponent;
      end
    end
  end

  // Find the run whose age lies in a window of N/2 cycles, or at one age
  typedef struct packed {
    logic             hit;
    logic [AGE_W-1:0] age;
    logic [ANT_W-1:0] ant;
    logic             tag;
    abs_slot_t        abs_slot;
    logic [SYM_W-1:0] sym;
    exp_t             exponent;
  } match_t;

  function automatic match_t run_in(input run_t [RUNS-1:0] runs, input int unsigned first,
                                    input int unsigned last);
    match_t found;
    found = '0;
    for (int unsigned i = 0; i < RUNS; i++) begin
      if (runs[i].valid && (runs[i].age >= AGE_W'(first)) && (runs[i].age <= AGE_W'(last))) begin
        found = '{
            hit: 1'b1,
            age: runs[i].age - AGE_W'(first),
            ant: runs[i].ant,
            tag: runs[i].tag,
            abs_slot: runs[i].abs_slot,
            sym: runs[i].sym,
            exponent: runs[i].exponent
        };
      end
    end
    return found;
  endfunction

  // Check a control word against the run expected at its offset
  function automatic logic ctl_run(input fft_ctl_t ctl, input match_t want);
    return (ctl.valid == want.hit) && (!want.hit ||
        ((ctl.idx == BIN_W'(want.age)) && (ctl.ant == want.ant) && (ctl.tag == want.tag)));
  endfunction

  // Check a control word of the input side, where only the first beat of a run is known
  function automatic logic ctl_start(input fft_ctl_t ctl, input match_t want);
    return ((ctl.valid && (ctl.idx == '0)) == want.hit) &&
        (!want.hit || ((ctl.ant == want.ant) && (ctl.tag == want.tag)));
  endfunction

  // The lemma_ assertions below are invariants that make the properties inductive. They are
  // proved like the properties.

  // Runs are N/2 apart, in antenna order, and share tag and symbol within a symbol
  for (genvar i = 0; i + 1 < RUNS; i++) begin : g_runs_order
    always_comb begin
      lemma_runs_order :
      assert (!rst_n || !runs_q[i+1].valid || (runs_q[i].valid &&
          ((runs_q[i+1].age == AGE_MAX) ||
           ((AGE_W + 1)'(runs_q[i+1].age) >= (AGE_W + 1)'(runs_q[i].age) + (AGE_W + 1)'(HALF_FFT))) &&
          (runs_q[i].ant == runs_q[i+1].ant + 1'b1) &&
          (runs_q[i].tag == (runs_q[i+1].tag ^ (runs_q[i].ant == '0))) &&
          ((runs_q[i].ant == '0) ||
           ((runs_q[i].abs_slot == runs_q[i+1].abs_slot) && (runs_q[i].sym == runs_q[i+1].sym)))));
    end
  end

  for (genvar i = 0; i < RUNS; i++) begin : g_runs_age
    always_comb begin
      lemma_runs_age :
      assert (!rst_n || !runs_q[i].valid || ((runs_q[i].age != '0) &&
          ((since_reset_q == 2'd3) || (runs_q[i].age < AGE_W'(since_reset_q)))));
    end
  end

  // The newest run is the one being counted in
  always_comb begin
    lemma_count :
    assert (!rst_n || ((u_fft.u_norm.count_q == BIN_W'(beat_count_q)) &&
        (beat_count_q < (BIN_W + 1)'(HALF_FFT)) && (u_fft.u_norm.tag_q == tag_q)));
    lemma_newest :
    assert (!rst_n || (runs_q[0].valid ?
        ((runs_q[0].age >= ((beat_count_q == '0) ? AGE_W'(HALF_FFT) : AGE_W'(beat_count_q))) &&
         (beat_ant_q == runs_q[0].ant + ANT_W'(beat_count_q == '0)) &&
         (tag_q == runs_q[0].tag) && (slot_q == runs_q[0].abs_slot) && (sym_q == runs_q[0].sym)) :
        ((beat_count_q == '0) && (beat_ant_q == '0) && !tag_q)));
  end

  // The stages ahead of the transform size stay idle
  for (genvar stage = 1; stage < FIRST_STAGE; stage++) begin : g_idle
    always_comb begin
      lemma_idle :
      assert (!rst_n || (!u_fft.g_stage[stage].u_stage.bf_ctl_q.valid &&
          !u_fft.g_stage[stage].u_stage.out_ctl.valid &&
          !u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.pend_q &&
          !u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.out_ctl.valid));
    end
    if (((stage % 2) == 0) && (stage < STAGES)) begin : g_twiddle
      always_comb begin
        lemma_idle_twiddle :
        assert (!rst_n || (!u_fft.g_stage[stage].u_stage.g_twiddle.wait_ctl_q[0].valid &&
            !u_fft.g_stage[stage].u_stage.g_twiddle.wait_ctl_q[1].valid &&
            !u_fft.g_stage[stage].u_stage.g_twiddle.mul_ctl_q.valid &&
            !u_fft.g_stage[stage].u_stage.g_twiddle.add_ctl_q.valid));
      end
    end
  end

  // Input registers hold the first beat of each run at its offset
  always_comb begin
    lemma_norm :
    assert (!rst_n || (ctl_start(
        u_fft.u_norm.ctl_q[0], run_in(runs_q, 1, 1)
    ) && ctl_start(
        u_fft.u_norm.ctl_q[1], run_in(runs_q, 2, 2)
    ) && ctl_start(
        u_fft.u_norm.norm_ctl, run_in(runs_q, NORM_DELAY, NORM_DELAY)
    )));
  end

  // Every stage from the first delay line on carries whole runs at fixed offsets
  for (genvar stage = FIRST_STAGE; stage <= STAGES; stage++) begin : g_stage
    localparam int unsigned IN = stage_in(stage);
    localparam bit TWIDDLE = ((stage % 2) == 0) && (stage < STAGES);
    localparam int unsigned ROT = IN + 1 + (TWIDDLE ? TWIDDLE_DELAY : 0);

    if (stage == FIRST_STAGE) begin : g_front
      always_comb begin
        lemma_front :
        assert (!rst_n || ctl_start(
            u_fft.g_stage[stage].u_stage.bf_ctl_q, run_in(runs_q, IN + 1, IN + 1)
        ));
      end
    end else begin : g_runs
      always_comb begin
        lemma_butterfly :
        assert (!rst_n || ctl_run(
            u_fft.g_stage[stage].u_stage.bf_ctl_q, run_in(runs_q, IN + 1, IN + HALF_FFT)
        ));
      end
    end

    if (TWIDDLE) begin : g_twiddle
      for (genvar step = 0; step < TWIDDLE_DELAY; step++) begin : g_step
        fft_ctl_t ctl;
        if (step < 2) begin : g_wait
          assign ctl = u_fft.g_stage[stage].u_stage.g_twiddle.wait_ctl_q[step];
        end else if (step == 2) begin : g_mul
          assign ctl = u_fft.g_stage[stage].u_stage.g_twiddle.mul_ctl_q;
        end else begin : g_add
          assign ctl = u_fft.g_stage[stage].u_stage.g_twiddle.add_ctl_q;
        end
        always_comb begin
          lemma_twiddle :
          assert (!rst_n || ((stage == FIRST_STAGE) ? ctl_start(
              ctl, run_in(runs_q, IN + 2 + step, IN + 2 + step)
          ) : ctl_run(
              ctl, run_in(runs_q, IN + 2 + step, IN + 1 + step + HALF_FFT)
          )));
        end
      end
    end

    if (stage < STAGES) begin : g_commute
      localparam int unsigned DELAY = stage_delay(stage);

      if (DELAY > 1) begin : g_timer
        match_t pending;

        assign pending = run_in(runs_q, ROT + 1, ROT + DELAY - 1);

        always_comb begin
          lemma_pending :
          assert (!rst_n || ((u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.pend_q ==
              pending.hit) && (!pending.hit ||
              ((32'(u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.g_timer.pend_count_q) ==
                32'(DELAY - 2) - 32'(pending.age)) &&
               (u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.g_timer.pend_ant_q ==
                pending.ant) &&
               (u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.g_timer.pend_tag_q ==
                pending.tag)))));
        end
      end

      always_comb begin
        lemma_replay :
        assert (!rst_n || ctl_run(
            u_fft.g_stage[stage].u_stage.g_commute.u_run_delay.out_ctl,
            run_in(
                runs_q, ROT + DELAY, ROT + DELAY + HALF_FFT - 1)
        ));
        lemma_commute :
        assert (!rst_n || ctl_run(
            u_fft.g_stage[stage].u_stage.out_ctl,
            run_in(
                runs_q, ROT + DELAY + 1, ROT + DELAY + HALF_FFT)
        ));
      end
    end
  end

  // The symbol record is written two cycles after the symbol starts and kept while its runs
  // are in the FFT
  match_t record_1;
  match_t record_2;

  assign record_1 = run_in(runs_q, 1, 1);
  assign record_2 = run_in(runs_q, 2, 2);

  always_comb begin
    lemma_record_pending :
    assert (!rst_n || ((u_fft.u_norm.rec_pending_q[0] == (record_1.hit && (record_1.ant == '0))) &&
        (u_fft.u_norm.rec_pending_q[1] == (record_2.hit && (record_2.ant == '0)))));
    lemma_record_meta :
    assert (!rst_n || !(u_fft.u_norm.rec_pending_q[0] || u_fft.u_norm.rec_pending_q[1]) ||
        ((u_fft.u_norm.meta_tag_q == runs_q[0].tag) &&
         (u_fft.u_norm.meta_q.abs_slot == runs_q[0].abs_slot) &&
         (u_fft.u_norm.meta_q.sym == runs_q[0].sym)));
  end

  always_comb begin
    lemma_record_newest :
    assert (!rst_n || !runs_q[0].valid || ((runs_q[0].ant == '0) && (runs_q[0].age < AGE_W'(3))) ||
        ((u_fft.rec_table[tag_q].abs_slot == slot_q) && (u_fft.rec_table[tag_q].sym == sym_q)));
  end

  for (genvar i = 0; i < RUNS; i++) begin : g_record
    always_comb begin
      lemma_record :
      assert (!rst_n || !runs_q[i].valid ||
          ((runs_q[i].ant == '0) && (runs_q[i].age < AGE_W'(3))) ||
          (runs_q[i].age > AGE_W'(LAST_BEAT_AGE)) ||
          ((u_fft.rec_table[runs_q[i].tag].abs_slot == runs_q[i].abs_slot) &&
           (u_fft.rec_table[runs_q[i].tag].sym == runs_q[i].sym)));
    end
  end

  // Output registers
  function automatic logic [BIN_W-1:0] bin_of(input logic [AGE_W-1:0] idx);
    logic [BIN_W-1:0] bin;
    bin = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      bin[b] = idx[7-b];
    end
    return bin;
  endfunction

  match_t half_run;
  match_t beat_run;
  match_t last_run;
  match_t done_run;

  assign half_run = run_in(runs_q, LAST_CTL + 1, LAST_CTL + HALF_FFT);
  assign beat_run = run_in(runs_q, BEAT_AGE, LAST_BEAT_AGE);
  assign last_run = run_in(runs_q, LAST_BEAT_AGE, LAST_BEAT_AGE);
  assign done_run = run_in(runs_q, DONE_AGE, DONE_AGE);

  always_comb begin
    lemma_half :
    assert (!rst_n || ((u_fft.u_out.half_valid_q == half_run.hit) && (!half_run.hit ||
        ((u_fft.u_out.half_idx_q == BIN_W'(half_run.age)) &&
         (u_fft.u_out.half_ant_q == half_run.ant) &&
         (u_fft.u_out.half_slot_q == half_run.abs_slot) &&
         (u_fft.u_out.half_sym_q == half_run.sym)))));
    lemma_beat :
    assert (!rst_n || ((fft_reb_valid == beat_run.hit) && (!beat_run.hit ||
        ((fft_reb_beat.bin == bin_of(
        beat_run.age
    )) && (fft_reb_beat.ant == beat_run.ant) && (fft_reb_beat.abs_slot == beat_run.abs_slot) &&
        (fft_reb_beat.sym == beat_run.sym)))));
    lemma_beat_last :
    assert (!rst_n || (u_fft.u_out.beat_last_q ==
        (last_run.hit && (last_run.ant == ANT_W'(N_ANT - 1)))));
    lemma_done :
    assert (!rst_n || ((fft_reb_done_valid == (done_run.hit && (done_run.ant == ANT_W'(N_ANT - 1))))
        && (!fft_reb_done_valid || ((fft_reb_done.abs_slot == done_run.abs_slot) &&
        (fft_reb_done.sym == done_run.sym)))));
  end

  // Open symbols of the checker: the one whose antenna 3 run has not closed, and the newest
  // while its antenna 3 run has not started
  match_t closing;
  logic   newest_open;

  always_comb begin
    closing = '0;
    for (int unsigned i = 0; i < RUNS; i++) begin
      if (runs_q[i].valid && (runs_q[i].ant == ANT_W'(N_ANT - 1)) &&
          (runs_q[i].age <= AGE_W'(DONE_AGE))) begin
        closing = '{
            hit: 1'b1,
            age: runs_q[i].age,
            ant: runs_q[i].ant,
            tag: runs_q[i].tag,
            abs_slot: runs_q[i].abs_slot,
            sym: runs_q[i].sym,
            exponent: runs_q[i].exponent
        };
      end
    end
  end

  assign newest_open = runs_q[0].valid && (runs_q[0].ant != ANT_W'(N_ANT - 1));

  always_comb begin
    lemma_open :
    assert (!rst_n || ((u_fft_chk.open_count_q == 2'(closing.hit) + 2'(newest_open)) &&
        (!closing.hit || ((u_fft_chk.open_q[0].abs_slot == closing.abs_slot) &&
         (u_fft_chk.open_q[0].sym == closing.sym))) &&
        (!newest_open || ((u_fft_chk.open_q[closing.hit].abs_slot == runs_q[0].abs_slot) &&
         (u_fft_chk.open_q[closing.hit].sym == runs_q[0].sym)))));
  end

  // Hits of the watched bin: the followed runs of the oldest open symbol that have passed it,
  // and its older runs, which have all passed it
  logic [BIN_W-1:0] watch_idx;
  logic             oldest_tag;
  logic [ANT_W-1:0] oldest_first_ant;
  logic [      1:0] hits_expected;
  logic             oldest_emitted;

  assign watch_idx  = bin_of(AGE_W'(u_fft_chk.watch_bin));
  assign oldest_tag = closing.hit ? closing.tag : runs_q[0].tag;

  always_comb begin
    hits_expected = '0;
    oldest_first_ant = '0;
    oldest_emitted = 1'b0;
    for (int unsigned i = 0; i < RUNS; i++) begin
      if (runs_q[i].valid && (runs_q[i].tag == oldest_tag)) begin
        oldest_first_ant = runs_q[i].ant;
        if (runs_q[i].age > AGE_W'(BEAT_AGE)) begin
          oldest_emitted = 1'b1;
        end
        if ((runs_q[i].ant == u_fft_chk.watch_ant) &&
            (runs_q[i].age > AGE_W'(BEAT_AGE) + AGE_W'(watch_idx))) begin
          hits_expected = hits_expected + 1'b1;
        end
      end
    end
    if (u_fft_chk.watch_ant < oldest_first_ant) begin
      hits_expected = hits_expected + 1'b1;
    end
    if (oldest_first_ant != '0) begin
      oldest_emitted = 1'b1;
    end
    if (!(closing.hit || newest_open)) begin
      oldest_emitted = 1'b0;
    end
    if (!(closing.hit || newest_open) || (u_fft_chk.watch_bin >= BIN_W'(HALF_FFT))) begin
      hits_expected = '0;
    end
  end

  always_comb begin
    lemma_hits : assert (!rst_n || (u_fft_chk.watch_bin_hits_q == hits_expected));
  end

  // One exponent per symbol, from its record to its beats, its done record and the checker
  for (genvar i = 0; i + 1 < RUNS; i++) begin : g_exponent_runs
    always_comb begin
      lemma_exponent_runs :
      assert (!rst_n || !runs_q[i+1].valid || (runs_q[i].ant == '0) ||
          (runs_q[i].exponent == runs_q[i+1].exponent));
    end
  end

  for (genvar i = 0; i < RUNS; i++) begin : g_exponent_record
    always_comb begin
      lemma_exponent_record :
      assert (!rst_n || !runs_q[i].valid ||
          ((runs_q[i].ant == '0) && (runs_q[i].age < AGE_W'(3))) ||
          ((runs_q[i].age <= AGE_W'(LAST_BEAT_AGE)) ?
           (u_fft.rec_table[runs_q[i].tag].exponent == runs_q[i].exponent) :
           (i != 0) || (exponent_q == runs_q[i].exponent)));
    end
  end

  always_comb begin
    lemma_exponent_newest :
    assert (!rst_n || !runs_q[0].valid || ((runs_q[0].ant == '0) && (runs_q[0].age < AGE_W'(3))) ||
        ((exponent_q == runs_q[0].exponent) && (u_fft.rec_table[tag_q].exponent == exponent_q)));
    lemma_exponent_out :
    assert (!rst_n || ((!half_run.hit || (u_fft.u_out.half_exp_q == half_run.exponent)) &&
        (!beat_run.hit || (fft_reb_beat.exponent == beat_run.exponent)) &&
        (!fft_reb_done_valid || (fft_reb_done.exponent == done_run.exponent))));
    lemma_exponent_open :
    assert (!rst_n || ((u_fft_chk.exp_open_q == oldest_emitted) && (!oldest_emitted ||
        (u_fft_chk.exp_q == (closing.hit ? closing.exponent : runs_q[0].exponent)))));
  end

  // Drive a gapless stream with one clear for the reachability checks, so that their depth
  // stays cheap
`ifdef FFT_COVER
  always_comb begin
    if (!init_q) begin
      assume (rst_n);
    end
    assume (ctl_dp_clear == (since_reset_q == 2'd1));
    assume (fram_fft_valid == (since_reset_q == 2'd3));
  end
`endif

  // Reach the first output beat after a clear, and a watched bin
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      cleared_q <= 1'b1;
    end
  end

  always_comb begin
    c_watched_beat : cover (rst_n && u_fft_chk.watch_bin_hit && (u_fft_chk.watch_ant == '0));
    c_beat_after_clear : cover (rst_n && cleared_q && fft_reb_valid);
  end

endmodule
