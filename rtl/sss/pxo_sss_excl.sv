// Search exclusion list

module pxo_sss_excl
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           seq_excl_clear,
    input logic           seq_excl_running,
    input logic     [3:0] seq_excl_round,
    input vec_idx_t       seq_excl_period,
    input vec_idx_t       seq_excl_span,
    input vec_idx_t       seq_excl_advance,

    input logic     seq_excl_tick_valid,
    input vec_idx_t seq_excl_tick_at,

    input logic           seq_excl_write,
    input logic     [1:0] seq_excl_n_id2,
    input vec_idx_t       seq_excl_at,

    output srch_excl_t srch_pss_excl
);

  localparam int unsigned EXCL_ENTRIES = SRCH_EXCL_N;

  // Entries, each held as its window start x - 8D
  logic     [EXCL_ENTRIES-1:0] excl_valid_q;
  vec_idx_t                    excl_low_q      [EXCL_ENTRIES];
  vec_idx_t                    excl_move_q     [EXCL_ENTRIES];
  vec_idx_t                    excl_move_diff  [EXCL_ENTRIES];
  logic     [             1:0] excl_n_id2_q    [EXCL_ENTRIES];
  logic     [EXCL_ENTRIES-1:0] excl_second_q;
  logic     [             3:0] excl_round_q    [EXCL_ENTRIES];
  logic     [             1:0] excl_age_q      [EXCL_ENTRIES];
  logic     [             1:0] excl_write;
  logic     [             2:0] excl_write_age;
  logic     [EXCL_ENTRIES-1:0] excl_active;
  logic     [EXCL_ENTRIES-1:0] excl_same_entry;
  logic     [EXCL_ENTRIES-1:0] excl_move_entry;

  // A first strike excludes in the next round only, a second one for the rest of the search
  always_comb begin
    for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
      excl_active[e] = excl_valid_q[e] && (excl_second_q[e] || (excl_round_q[e] == seq_excl_round));
      excl_same_entry[e] = excl_valid_q[e] && (seq_excl_n_id2 == excl_n_id2_q[e])
          && ((seq_excl_at - excl_low_q[e]) <= (seq_excl_span << 1));
      excl_move_diff[e] = seq_excl_tick_at - excl_move_q[e];
      excl_move_entry[e] = seq_excl_tick_valid && !excl_move_diff[e][VEC_IDX_W-1];
    end
  end

  // Present the entries of the current round to the detector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_pss_excl <= '0;
    end else begin
      for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
        srch_pss_excl[e].valid <= excl_active[e] && seq_excl_running && !seq_excl_clear;
        srch_pss_excl[e].n_id2 <= excl_n_id2_q[e];
        srch_pss_excl[e].start <= excl_low_q[e];
      end
    end
  end

  // Entry of a rejection: the lowest matching one, else the lowest free one, else the oldest
  // by its last write among the first strikes, and the oldest of all only when every entry
  // holds a second strike
  logic [2:0] first_age;

  always_comb begin
    excl_write = '0;
    first_age  = '0;
    for (int e = EXCL_ENTRIES - 1; e >= 0; e--) begin
      if (excl_valid_q[e] && (excl_age_q[e] == 2'(EXCL_ENTRIES - 1))) begin
        excl_write = 2'($unsigned(e));
      end
    end
    for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
      if (excl_valid_q[e] && !excl_second_q[e] && ({1'b0, excl_age_q[e]} >= first_age)) begin
        excl_write = 2'($unsigned(e));
        first_age  = {1'b0, excl_age_q[e]} + 3'd1;
      end
    end
    for (int e = EXCL_ENTRIES - 1; e >= 0; e--) begin
      if (!excl_valid_q[e]) begin
        excl_write = 2'($unsigned(e));
      end
    end
    for (int e = EXCL_ENTRIES - 1; e >= 0; e--) begin
      if (excl_same_entry[e]) begin
        excl_write = 2'($unsigned(e));
      end
    end
    excl_write_age = excl_valid_q[excl_write] ? {1'b0, excl_age_q[excl_write]} : 3'(EXCL_ENTRIES);
  end

  // Move, write and age the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_valid_q  <= '0;
      excl_second_q <= '0;
      for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
        excl_age_q[e]   <= '0;
        excl_low_q[e]   <= '0;
        excl_move_q[e]  <= '0;
        excl_n_id2_q[e] <= '0;
        excl_round_q[e] <= '0;
      end
    end else if (seq_excl_clear) begin
      excl_valid_q  <= '0;
      excl_second_q <= '0;
    end else if (seq_excl_running) begin
      // Move every entry one period on once the detector is half a period past it
      for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
        if (excl_move_entry[e]) begin
          excl_low_q[e]  <= excl_low_q[e] + seq_excl_period;
          excl_move_q[e] <= excl_move_q[e] + seq_excl_period;
        end
      end

      // Give a matching entry its second strike, or write the rejection over the oldest
      if (seq_excl_write) begin
        excl_valid_q[excl_write]  <= 1'b1;
        excl_second_q[excl_write] <= (excl_same_entry != '0);
        excl_low_q[excl_write]    <= seq_excl_at - seq_excl_span;
        excl_move_q[excl_write]   <= seq_excl_at - seq_excl_span + seq_excl_advance;
        excl_n_id2_q[excl_write]  <= seq_excl_n_id2;
        if (excl_same_entry == '0) begin
          excl_round_q[excl_write] <= seq_excl_round + 1'b1;
        end

        // Make the written entry the newest
        for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
          if (2'(e) == excl_write) begin
            excl_age_q[e] <= '0;
          end else if (excl_valid_q[e] && ({1'b0, excl_age_q[e]} < excl_write_age)) begin
            excl_age_q[e] <= excl_age_q[e] + 1'b1;
          end
        end
      end
    end
  end

endmodule
