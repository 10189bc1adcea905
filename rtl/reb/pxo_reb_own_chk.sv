// Resource-element buffer ownership checker

module pxo_reb_own_chk
  import pxo_pkg::*;
  import pxo_reb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,
    input logic ctl_reb_flush,

    input logic          wr_valid,
    input reb_pos_t      wr_pos,
    input abs_slot_t     wr_slot,
    input logic          done_valid,
    input fft_reb_done_t done,
    input reb_pos_t      done_pos,
    input logic          ctl_reb_claim_valid,

    input logic          dmrs_reb_release,
    input reb_pos_t      dmrs_reb_release_pos,
    input inflight_idx_t dmrs_reb_release_idx,
    input logic          eq_reb_release,
    input reb_pos_t      eq_reb_release_pos,
    input inflight_idx_t eq_reb_release_idx,

    input logic wr_take,
    input logic done_take,
    input logic beat_hold_q,
    input logic done_hold_q,

    input reb_sym_table_t               table_q,
    input reb_need_t                    need_q,
    input reb_need_t                    stale_q,
    input reb_pending_t   [N_CLAIM-1:0] pending_q,

    input logic             victim_beat,
    input reb_overrun_vec_t reb_ctl_overrun
);

  logic out_of_reset_q;
  logic checking;
  logic new_slot_write;
  logic needed;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign checking = rst_n && out_of_reset_q && !ctl_dp_clear;
  assign new_slot_write = wr_take && (table_q[wr_pos].abs_slot != wr_slot);
  assign needed = (need_q[0][wr_pos] != '0) || (need_q[1][wr_pos] != '0);

  // A write of a new slot over a needed symbol is an overrun, reported the next cycle
  f_overrun_seen :
  assert property (@(posedge clk) !checking || !new_slot_write || !needed || victim_beat);
  a_overrun_seen :
  assert property (@(posedge clk) disable iff (!checking)
      new_slot_write && needed |=> reb_ctl_overrun[REB_OVERRUN_BEAT].valid);

  // Size the report for a beat victim and a drop of every pending claim
  if (N_REB_OVERRUN != 1 + N_CLAIM) begin : g_report_size
    $error("N_REB_OVERRUN must be 1 + N_CLAIM");
  end

  // Apply a done record unless the flush hold ignores it, as the page's flush rules give
  logic done_applied;

  assign done_applied = done_valid && (done.sym == '0 || !(ctl_reb_flush || done_hold_q));

  a_done_applied :
  assert property (@(posedge clk) disable iff (!checking) done_take == done_applied);

  // Measure how far the done record's slot is ahead of each pending claim's slot, modulo the
  // slot count, and find the claims that still wait for the done record's symbol
  logic [N_CLAIM-1:0][ABS_SLOT_W:0] claim_lead;
  logic [N_CLAIM-1:0]               claim_behind;
  logic [N_CLAIM-1:0]               claim_waits;

  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      claim_lead[entry] = {1'b0, done.abs_slot} + (ABS_SLOT_W + 1)'(ABS_SLOT_MOD) -
          {1'b0, pending_q[entry].abs_slot};
      if (claim_lead[entry] >= (ABS_SLOT_W + 1)'(ABS_SLOT_MOD)) begin
        claim_lead[entry] = claim_lead[entry] - (ABS_SLOT_W + 1)'(ABS_SLOT_MOD);
      end
      claim_behind[entry] = (claim_lead[entry] != '0) &&
          (claim_lead[entry] < (ABS_SLOT_W + 1)'(ABS_SLOT_HALF));
      claim_waits[entry] = 1'b0;
      for (int unsigned reader = 0; reader < N_READER; reader++) begin
        claim_waits[entry] = claim_waits[entry] || (pending_q[entry].need[reader][done.sym] != '0);
      end
    end
  end

  // A pending claim is held exactly while one of its entries waits, and two pending claims never
  // name one slot
  logic [N_CLAIM-1:0] pending_counted;

  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      pending_counted[entry] = (pending_q[entry].need != '0);
    end
  end

  a_pending_valid :
  assert property (@(posedge clk) disable iff (!checking)
      pending_q[0].valid == pending_counted[0] && pending_q[1].valid == pending_counted[1]);
  a_pending_apart :
  assert property (@(posedge clk) disable iff (!checking)
      pending_q[0].valid && pending_q[1].valid |->
      pending_q[0].abs_slot != pending_q[1].abs_slot);

  // Find this cycle's victims from the rules of the overrun lanes: the holders of a needed
  // position that a write beat of another slot takes, and the entries of every pending claim
  // that still waits for symbol l when an applied done record of a later slot finishes symbol l.
  // Each lane names exactly the in-flight entries that still needed the symbol, of either reader.
  reb_overrun_vec_t expected;
  reb_overrun_vec_t expected_q;

  always_comb begin
    expected = '0;
    expected[REB_OVERRUN_BEAT].valid = new_slot_write && needed;
    expected[REB_OVERRUN_BEAT].abs_slot = table_q[wr_pos].abs_slot;
    expected[REB_OVERRUN_BEAT].victims = need_q[READER_DMRS][wr_pos] | need_q[READER_EQ][wr_pos];
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      expected[REB_OVERRUN_BEAT+1+entry].valid =
          done_applied && claim_waits[entry] && claim_behind[entry];
      expected[REB_OVERRUN_BEAT+1+entry].abs_slot = pending_q[entry].abs_slot;
      expected[REB_OVERRUN_BEAT+1+entry].victims =
          pending_q[entry].need[READER_DMRS][done.sym] | pending_q[entry].need[READER_EQ][done.sym];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
        expected_q[lane].valid <= checking && expected[lane].valid;
        expected_q[lane].abs_slot <= expected[lane].valid ? expected[lane].abs_slot : '0;
        expected_q[lane].victims <= expected[lane].valid ? expected[lane].victims : '0;
      end
    end
  end

  // Every victim is reported exactly once, in its own lane in the next cycle, and no lane
  // reports without a victim
  logic [N_REB_OVERRUN-1:0] report_exact;

  always_comb begin
    for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
      report_exact[lane] = (reb_ctl_overrun[lane].valid == expected_q[lane].valid) &&
          (!expected_q[lane].valid ||
           ((reb_ctl_overrun[lane].abs_slot == expected_q[lane].abs_slot) &&
            (reb_ctl_overrun[lane].victims == expected_q[lane].victims) &&
            (reb_ctl_overrun[lane].victims != '0)));
    end
  end

  f_report_exact :
  assert property (@(posedge clk) !checking || (&report_exact));

  for (genvar lane = 0; lane < N_REB_OVERRUN; lane++) begin : g_report
    a_victim_reported :
    assert property (@(posedge clk) disable iff (!checking)
        expected[lane].valid |=> reb_ctl_overrun[lane].valid &&
        (reb_ctl_overrun[lane].abs_slot == $past(
        expected[lane].abs_slot
    )) && (reb_ctl_overrun[lane].victims == $past(
        expected[lane].victims
    )));
    a_report_has_victim :
    assert property (@(posedge clk) disable iff (!checking) reb_ctl_overrun[lane].valid |-> $past(
        expected[lane].valid
    ));
  end

  // No pending claim waits for a symbol that the table holds written with the claim's slot
  logic [N_CLAIM-1:0][N_SYM-1:0] pending_stale;

  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      for (int unsigned sym = 0; sym < N_SYM; sym++) begin
        reb_pos_t pos;
        pos = pxo_reb_pos(pending_q[entry].abs_slot, SYM_W'(sym));
        pending_stale[entry][sym] = pending_q[entry].valid &&
            ((pending_q[entry].need[READER_DMRS][sym] != '0) ||
             (pending_q[entry].need[READER_EQ][sym] != '0)) &&
            table_q[pos].written && (table_q[pos].abs_slot == pending_q[entry].abs_slot);
      end
    end
  end

  f_pending_not_written :
  assert property (@(posedge clk) !checking || (pending_stale == '0));
  a_pending_not_written :
  assert property (@(posedge clk) disable iff (!checking) pending_stale == '0);

  // Every symbol of a slot has its own ring position
  a_pos_of_symbol :
  assert property (@(posedge clk) disable iff (!checking) done_valid |-> done_pos == pxo_reb_pos(
      done.abs_slot, done.sym
  ));

  // A done record closes a symbol that the FFT has just written for that slot
  a_done_after_write :
  assert property (@(posedge clk) disable iff (!checking)
      done_take |-> (table_q[done_pos].abs_slot == done.abs_slot) && !table_q[done_pos].written);

  // The table takes the exponent and saturation count of the done record
  a_done_recorded :
  assert property (@(posedge clk) disable iff (!checking) done_take |=> table_q[$past(
      done_pos
  )].written && (table_q[$past(
      done_pos
  )].exponent == $past(
      done.exponent
  )) && (table_q[$past(
      done_pos
  )].sat_count == $past(
      done.sat_count
  )));

  // Every release names an entry that needs the position or whose need an overrun took, so
  // no release can free the need of another entry
  logic [N_READER-1:0] release_valid;
  logic [N_READER-1:0] release_owned;

  assign release_valid = {eq_reb_release, dmrs_reb_release};

  always_comb begin
    release_owned[READER_DMRS] = need_q[READER_DMRS][dmrs_reb_release_pos][dmrs_reb_release_idx] ||
        stale_q[READER_DMRS][dmrs_reb_release_pos][dmrs_reb_release_idx];
    release_owned[READER_EQ] = need_q[READER_EQ][eq_reb_release_pos][eq_reb_release_idx] ||
        stale_q[READER_EQ][eq_reb_release_pos][eq_reb_release_idx];
  end

  for (genvar reader = 0; reader < N_READER; reader++) begin : g_release
    a_release_owned :
    assert property (@(posedge clk) disable iff (!checking)
        release_valid[reader] |-> release_owned[reader]);
  end

  // A flush comes with no claim in flight, no need held and no release owed
  logic flush_idle;

  assign flush_idle = !ctl_reb_claim_valid && !pending_q[0].valid && !pending_q[1].valid &&
      (need_q == '0) && (stale_q == '0);

  f_flush_idle :
  assert property (@(posedge clk) !checking || !ctl_reb_flush || flush_idle);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!checking) ctl_reb_flush |-> flush_idle);

  // Until the first done record of a symbol 0 after a flush, no entry reads written and no
  // need is held
  logic table_written;

  always_comb begin
    table_written = 1'b0;
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      table_written = table_written || table_q[pos].written;
    end
  end

  f_hold_unwritten :
  assert property (@(posedge clk) !checking || !done_hold_q || (!table_written && (need_q == '0)));
  a_hold_unwritten :
  assert property (@(posedge clk) disable iff (!checking)
      done_hold_q |-> !table_written && (need_q == '0));

  // The hold ends at symbol 0 of the first aligned slot only if symbol 1 of that slot comes next.
  // An old symbol 0 still in the FFT at the flush would be followed by the restart symbol.
  logic                  hold_end;
  logic                  follow_q;
  abs_slot_t             follow_slot_q;
  logic      [SYM_W-1:0] wr_sym;

  assign wr_sym   = SYM_W'((wr_pos >= REB_POS_W'(N_SYM)) ? wr_pos - REB_POS_W'(N_SYM) : wr_pos);
  assign hold_end = beat_hold_q && wr_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q      <= 1'b0;
      follow_slot_q <= '0;
    end else if (ctl_dp_clear) begin
      follow_q <= 1'b0;
    end else if (hold_end) begin
      follow_q      <= 1'b1;
      follow_slot_q <= wr_slot;
    end else if (wr_valid && (wr_sym != '0)) begin
      follow_q <= 1'b0;
    end
  end

  a_hold_ends_new_slot :
  assert property (@(posedge clk) disable iff (!checking)
      follow_q && !hold_end && wr_valid && (wr_sym != '0) |->
      (wr_slot == follow_slot_q) && (wr_sym == SYM_W'(1'b1)));

  // An ignored beat leaves the slot number of its position
  abs_slot_t wr_pos_slot;
  reb_pos_t  wr_pos_q;
  abs_slot_t wr_pos_slot_q;

  assign wr_pos_slot = table_q[wr_pos].abs_slot;

  always_ff @(posedge clk) begin
    wr_pos_q      <= wr_pos;
    wr_pos_slot_q <= wr_pos_slot;
  end

  a_ignored_beat :
  assert property (@(posedge clk) disable iff (!checking)
      wr_valid && !wr_take && !(done_take && (done_pos == wr_pos)) |=>
      table_q[wr_pos_q].abs_slot == wr_pos_slot_q);

endmodule
