// Resource-element buffer ownership

module pxo_reb_own
  import pxo_pkg::*;
  import pxo_reb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,
    input logic ctl_reb_flush,

    input logic      wr_valid,
    input reb_pos_t  wr_pos,
    input abs_slot_t wr_slot,

    input logic          done_valid,
    input fft_reb_done_t done,
    input reb_pos_t      done_pos,

    input logic       ctl_reb_claim_valid,
    input reb_claim_t ctl_reb_claim,

    input logic          dmrs_reb_release,
    input reb_pos_t      dmrs_reb_release_pos,
    input inflight_idx_t dmrs_reb_release_idx,
    input logic          eq_reb_release,
    input reb_pos_t      eq_reb_release_pos,
    input inflight_idx_t eq_reb_release_idx,

    output reb_sym_table_t   reb_sym_table,
    output reb_overrun_vec_t reb_ctl_overrun
);

  reb_sym_table_t                              table_q;
  reb_sym_table_t                              table_next;
  reb_need_t                                   need_q;
  reb_need_t                                   need_next;
  reb_need_t                                   stale_q;
  reb_need_t                                   stale_next;
  reb_pending_t     [  N_CLAIM-1:0]            pending_q;
  reb_pending_t     [  N_CLAIM-1:0]            pending_next;

  logic             [ N_READER-1:0][N_SYM-1:0] claim_mask;
  inflight_mask_t                              claim_bit;
  logic             [ N_READER-1:0]            release_valid;
  reb_pos_t         [ N_READER-1:0]            release_pos;
  inflight_mask_t   [ N_READER-1:0]            release_bit;
  logic             [    N_SYM-1:0]            written_now;
  reb_pos_t         [    N_SYM-1:0]            claim_pos;
  logic             [  N_CLAIM-1:0]            claim_match;
  logic                                        claim_merge;
  logic                                        claim_index;
  logic             [N_REB_POS-1:0]            need_any;
  logic             [N_REB_POS-1:0]            claim_new;

  logic                                        beat_hold_q;
  logic                                        done_hold_q;
  logic                                        beat_first;
  logic                                        done_first;
  logic                                        wr_apply;
  logic                                        done_apply;
  logic                                        wr_take;
  logic                                        done_take;
  reb_sym_table_t                              table_claim;

  logic             [N_REB_POS-1:0]            beat_victim;
  logic             [  N_CLAIM-1:0]            pending_done;
  logic             [  N_CLAIM-1:0]            done_hit;
  logic             [  N_CLAIM-1:0]            done_drop;
  reb_pos_t         [  N_CLAIM-1:0]            drop_pos;

  logic                                        victim_beat;
  abs_slot_t                                   victim_beat_slot;
  inflight_mask_t                              victim_beat_entries;
  inflight_mask_t   [  N_CLAIM-1:0]            victim_drop_entries;
  reb_overrun_vec_t                            victim;
  reb_overrun_vec_t                            report_q;

  assign claim_mask[READER_DMRS] = ctl_reb_claim.dmrs_mask;
  assign claim_mask[READER_EQ] = ctl_reb_claim.eq_mask;
  assign claim_bit = INFLIGHT_DEPTH'(1'b1) << ctl_reb_claim.idx;
  assign release_valid = {eq_reb_release, dmrs_reb_release};
  assign release_pos = {eq_reb_release_pos, dmrs_reb_release_pos};
  assign release_bit = {
    INFLIGHT_DEPTH'(1'b1) << eq_reb_release_idx, INFLIGHT_DEPTH'(1'b1) << dmrs_reb_release_idx
  };

  // Ignore the old numbering after a flush: beats until the first beat of a symbol 0, done
  // records until the first done record of a symbol 0. The holds are separate because the done
  // record of the last old symbol can trail the first beats of the new symbol 0.
  assign beat_first = (wr_pos == '0) || (wr_pos == REB_POS_W'(N_SYM));
  assign done_first = (done.sym == '0);
  assign wr_apply = wr_valid && (!(ctl_reb_flush || beat_hold_q) || beat_first);
  assign done_apply = done_valid && (!(ctl_reb_flush || done_hold_q) || done_first);

  // Let claims, needs and pending claims see the holds of the previous cycle only, so that the
  // flush input reaches the table and the holds alone. A flush meets no claim, pending claim or
  // need (the checker asserts it), so the two views differ only where nothing depends on them.
  assign wr_take = wr_valid && (!beat_hold_q || beat_first);
  assign done_take = done_valid && (!done_hold_q || done_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_hold_q <= 1'b0;
      done_hold_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      beat_hold_q <= 1'b0;
      done_hold_q <= 1'b0;
    end else begin
      beat_hold_q <= (ctl_reb_flush || beat_hold_q) && !wr_apply;
      done_hold_q <= (ctl_reb_flush || done_hold_q) && !done_apply;
    end
  end

  // Update the table with this cycle's beat and done record, after a flush's clear
  always_comb begin
    table_next = table_q;
    if (ctl_reb_flush) begin
      for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
        table_next[pos].written = 1'b0;
      end
    end
    if (wr_apply) begin
      table_next[wr_pos].written  = 1'b0;
      table_next[wr_pos].abs_slot = wr_slot;
    end
    if (done_apply) begin
      table_next[done_pos].written   = 1'b1;
      table_next[done_pos].abs_slot  = done.abs_slot;
      table_next[done_pos].exponent  = done.exponent;
      table_next[done_pos].sat_count = done.sat_count;
    end
  end

  // Form the same table without the flush for the claim test
  always_comb begin
    table_claim = table_q;
    if (wr_take) begin
      table_claim[wr_pos].written  = 1'b0;
      table_claim[wr_pos].abs_slot = wr_slot;
    end
    if (done_take) begin
      table_claim[done_pos].written  = 1'b1;
      table_claim[done_pos].abs_slot = done.abs_slot;
    end
  end

  // Test a claim against the table as it stands after this cycle, so that no claim waits for a
  // done record already applied, and one that meets a beat of another slot waits and is dropped
  always_comb begin
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      claim_pos[sym] = pxo_reb_pos(ctl_reb_claim.abs_slot, SYM_W'(sym));
      written_now[sym] = table_claim[claim_pos[sym]].written &&
          (table_claim[claim_pos[sym]].abs_slot == ctl_reb_claim.abs_slot);
    end
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      need_any[pos] = (need_q[READER_DMRS][pos] != '0) || (need_q[READER_EQ][pos] != '0);
    end
  end

  // Merge a claim into its slot's entry, or take a free or the older entry
  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      claim_match[entry] = pending_q[entry].valid &&
          (pending_q[entry].abs_slot == ctl_reb_claim.abs_slot);
    end
    claim_merge = |claim_match;
    if (claim_merge) begin
      claim_index = claim_match[1];
    end else if (!pending_q[0].valid || !pending_q[1].valid) begin
      claim_index = pending_q[0].valid;
    end else begin
      claim_index = pxo_slot_after(pending_q[0].abs_slot, pending_q[1].abs_slot);
    end
  end

  // Find what a write beat of a new slot takes away
  always_comb begin
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      beat_victim[pos] = wr_take && (wr_pos == REB_POS_W'(pos)) &&
          (table_q[pos].abs_slot != wr_slot) && need_any[pos];
    end
    victim_beat = |beat_victim;
    victim_beat_slot = table_q[wr_pos].abs_slot;
    victim_beat_entries = need_q[READER_DMRS][wr_pos] | need_q[READER_EQ][wr_pos];
  end

  // Apply pending claims when their symbols finish, and drop those a later slot overtook
  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      victim_drop_entries[entry] = pending_q[entry].need[READER_DMRS][done.sym] |
          pending_q[entry].need[READER_EQ][done.sym];
      pending_done[entry] = done_take && pending_q[entry].valid &&
          (victim_drop_entries[entry] != '0);
      done_hit[entry] = pending_done[entry] && (pending_q[entry].abs_slot == done.abs_slot);
      done_drop[entry] = pending_done[entry] &&
          pxo_slot_after(done.abs_slot, pending_q[entry].abs_slot);
      drop_pos[entry] = pxo_reb_pos(pending_q[entry].abs_slot, done.sym);
    end
  end

  // Mark the positions of the claimed symbols already written
  always_comb begin
    claim_new = '0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      if (written_now[sym]) begin
        claim_new[claim_pos[sym]] = 1'b1;
      end
    end
  end

  // Update needs and stale needs: overrun first, then release, then new needs
  always_comb begin
    logic [SYM_W-1:0] pos_sym;
    for (int unsigned reader = 0; reader < N_READER; reader++) begin
      for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
        pos_sym = SYM_W'((pos >= N_SYM) ? pos - N_SYM : pos);
        need_next[reader][pos] = need_q[reader][pos];
        stale_next[reader][pos] = stale_q[reader][pos];

        // Take the needs of the victims away and expect their releases
        if (beat_victim[pos]) begin
          need_next[reader][pos]  = '0;
          stale_next[reader][pos] = stale_next[reader][pos] | need_q[reader][pos];
        end
        for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
          if (done_drop[entry] && (drop_pos[entry] == REB_POS_W'(pos))) begin
            stale_next[reader][pos] = stale_next[reader][pos] |
                pending_q[entry].need[reader][pos_sym];
          end
        end

        // Release, or take back a victim's stale need first. Only a victim whose entry retired
        // before its release and was dispatched again can hold both.
        if (release_valid[reader] && (release_pos[reader] == REB_POS_W'(pos))) begin
          if ((stale_next[reader][pos] & release_bit[reader]) != '0) begin
            stale_next[reader][pos] = stale_next[reader][pos] & ~release_bit[reader];
          end else begin
            need_next[reader][pos] = need_next[reader][pos] & ~release_bit[reader];
          end
        end

        // Add the needs of a claim on written data and of pending claims now written
        if (ctl_reb_claim_valid && claim_mask[reader][pos_sym] && claim_new[pos]) begin
          need_next[reader][pos] = need_next[reader][pos] | claim_bit;
        end
        for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
          if (done_hit[entry] && (done_pos == REB_POS_W'(pos))) begin
            need_next[reader][pos] = need_next[reader][pos] | pending_q[entry].need[reader][pos_sym];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q  <= '0;
      stale_q <= '0;
    end else if (ctl_dp_clear) begin
      need_q  <= '0;
      stale_q <= '0;
    end else begin
      need_q  <= need_next;
      stale_q <= stale_next;
    end
  end

  // Keep the pending claims
  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      pending_next[entry] = pending_q[entry];
      if (pending_done[entry] && (done_hit[entry] || done_drop[entry])) begin
        for (int unsigned reader = 0; reader < N_READER; reader++) begin
          pending_next[entry].need[reader][done.sym] = '0;
        end
      end
      if (ctl_reb_claim_valid && (claim_index == entry[0])) begin
        if (!claim_merge) begin
          pending_next[entry].need = '0;
        end
        pending_next[entry].abs_slot = ctl_reb_claim.abs_slot;
        for (int unsigned reader = 0; reader < N_READER; reader++) begin
          for (int unsigned sym = 0; sym < N_SYM; sym++) begin
            if (claim_mask[reader][sym] && !written_now[sym]) begin
              pending_next[entry].need[reader][sym] = pending_next[entry].need[reader][sym] |
                  claim_bit;
            end
          end
        end
      end
      pending_next[entry].valid = (pending_next[entry].need != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (ctl_dp_clear) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  // Record what each symbol slot holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (ctl_dp_clear) begin
      table_q <= '0;
    end else begin
      table_q <= table_next;
    end
  end

  assign reb_sym_table = table_q;

  // Give each victim source its own report lane
  always_comb begin
    victim[REB_OVERRUN_BEAT].valid = victim_beat;
    victim[REB_OVERRUN_BEAT].abs_slot = victim_beat_slot;
    victim[REB_OVERRUN_BEAT].victims = victim_beat_entries;
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      victim[REB_OVERRUN_BEAT+1+entry].valid = done_drop[entry];
      victim[REB_OVERRUN_BEAT+1+entry].abs_slot = pending_q[entry].abs_slot;
      victim[REB_OVERRUN_BEAT+1+entry].victims = victim_drop_entries[entry];
    end
  end

  // Report every victim of a cycle in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else if (ctl_dp_clear) begin
      report_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
        report_q[lane].valid <= victim[lane].valid;
        if (victim[lane].valid) begin
          report_q[lane].abs_slot <= victim[lane].abs_slot;
          report_q[lane].victims  <= victim[lane].victims;
        end
      end
    end
  end

  assign reb_ctl_overrun = report_q;

endmodule
