// Resource-element buffer ownership

module pxo_reb_own
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic                  wr_valid,
    input logic      [SYM_W-1:0] wr_sym,
    input abs_slot_t             wr_slot,

    input logic          done_valid,
    input fft_reb_done_t done,

    input logic       ctl_reb_claim_valid,
    input reb_claim_t ctl_reb_claim,

    input logic             dmrs_reb_release,
    input logic [SYM_W-1:0] dmrs_reb_release_sym,
    input logic             eq_reb_release,
    input logic [SYM_W-1:0] eq_reb_release_sym,

    output reb_sym_table_t reb_sym_table,
    output logic           reb_ctl_overrun,
    output abs_slot_t      reb_ctl_overrun_slot
);

  localparam int unsigned N_CLAIM = 2;
  localparam int unsigned SKIP_W = 3;
  localparam logic [SKIP_W-1:0] SKIP_MAX = '1;

  typedef struct packed {
    logic             valid;
    abs_slot_t        abs_slot;
    logic [N_SYM-1:0] eq_mask;
    logic [N_SYM-1:0] dmrs_mask;
  } reb_pending_t;

  reb_sym_table_t                                   table_q;
  logic           [          N_SYM-1:0]             need_eq_q;
  logic           [          N_SYM-1:0]             need_dmrs_q;
  logic           [          N_SYM-1:0][SKIP_W-1:0] skip_eq_q;
  logic           [          N_SYM-1:0][SKIP_W-1:0] skip_dmrs_q;
  reb_pending_t   [        N_CLAIM-1:0]             pending_q;
  reb_pending_t   [        N_CLAIM-1:0]             pending_next;

  logic           [          N_SYM-1:0]             written_now;
  logic           [          N_SYM-1:0]             claim_now_eq;
  logic           [          N_SYM-1:0]             claim_now_dmrs;
  logic           [        N_CLAIM-1:0]             claim_match;
  logic                                             claim_merge;
  logic           [$clog2(N_CLAIM)-1:0]             claim_slot_index;
  logic           [$clog2(N_CLAIM)-1:0]             claim_free_index;
  logic                                             claim_free;

  logic           [          N_SYM-1:0]             beat_victim;
  logic           [        N_CLAIM-1:0]             done_hit;
  logic           [        N_CLAIM-1:0]             done_drop;
  logic           [          N_SYM-1:0]             set_eq;
  logic           [          N_SYM-1:0]             set_dmrs;
  logic           [          N_SYM-1:0]             clear_eq;
  logic           [          N_SYM-1:0]             clear_dmrs;
  logic           [          N_SYM-1:0][SKIP_W-1:0] skip_eq_next;
  logic           [          N_SYM-1:0][SKIP_W-1:0] skip_dmrs_next;
  logic           [          N_SYM-1:0]             stale_eq;
  logic           [          N_SYM-1:0]             stale_dmrs;

  logic                                             victim_beat;
  abs_slot_t                                        victim_beat_slot;
  logic                                             victim_drop;
  abs_slot_t                                        victim_drop_slot;
  logic                                             report_q;
  abs_slot_t                                        report_slot_q;
  logic                                             report_next_q;
  abs_slot_t                                        report_next_slot_q;

  // Symbols that hold, or finish with, the claimed slot in this cycle
  always_comb begin
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      written_now[sym] = (table_q[sym].written && (table_q[sym].abs_slot == ctl_reb_claim.abs_slot)) ||
          (done_valid && (done.sym == SYM_W'(sym)) && (done.abs_slot == ctl_reb_claim.abs_slot));
    end
  end

  assign claim_now_eq   = ctl_reb_claim.eq_mask & written_now;
  assign claim_now_dmrs = ctl_reb_claim.dmrs_mask & written_now;

  // Merge a claim into its slot's entry, or take a free or the older entry
  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      claim_match[entry] = pending_q[entry].valid &&
          (pending_q[entry].abs_slot == ctl_reb_claim.abs_slot);
    end
    claim_merge = |claim_match;
    claim_free = !pending_q[0].valid || !pending_q[1].valid;
    claim_free_index = claim_free ? (pending_q[0].valid ? 1'b1 : 1'b0) :
        (pxo_slot_after(pending_q[0].abs_slot, pending_q[1].abs_slot) ? 1'b1 : 1'b0);
    claim_slot_index = claim_merge ? (claim_match[1] ? 1'b1 : 1'b0) : claim_free_index;
  end

  // Find what a write beat of a new slot takes away
  always_comb begin
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      beat_victim[sym] = wr_valid && (wr_sym == SYM_W'(sym)) && (table_q[sym].abs_slot != wr_slot) &&
          (need_eq_q[sym] || need_dmrs_q[sym]);
    end
    victim_beat = |beat_victim;
    victim_beat_slot = table_q[wr_sym].abs_slot;
  end

  // Apply pending claims when their symbols finish, and drop those a later slot overtook
  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      logic claimed;
      claimed = pending_q[entry].eq_mask[done.sym] || pending_q[entry].dmrs_mask[done.sym];
      done_hit[entry] = done_valid && pending_q[entry].valid && claimed &&
          (pending_q[entry].abs_slot == done.abs_slot);
      done_drop[entry] = done_valid && pending_q[entry].valid && claimed &&
          pxo_slot_after(done.abs_slot, pending_q[entry].abs_slot);
    end
    victim_drop = |done_drop;
    victim_drop_slot = done_drop[0] ? pending_q[0].abs_slot : pending_q[1].abs_slot;
  end

  // Update the need flags: overrun, then release, then new needs
  always_comb begin
    set_eq = ctl_reb_claim_valid ? claim_now_eq : '0;
    set_dmrs = ctl_reb_claim_valid ? claim_now_dmrs : '0;
    stale_eq = '0;
    stale_dmrs = '0;
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      if (done_hit[entry]) begin
        set_eq[done.sym]   = set_eq[done.sym] || pending_q[entry].eq_mask[done.sym];
        set_dmrs[done.sym] = set_dmrs[done.sym] || pending_q[entry].dmrs_mask[done.sym];
      end
      if (done_drop[entry]) begin
        stale_eq[done.sym]   = stale_eq[done.sym] || pending_q[entry].eq_mask[done.sym];
        stale_dmrs[done.sym] = stale_dmrs[done.sym] || pending_q[entry].dmrs_mask[done.sym];
      end
    end
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      logic eq_more;
      logic dmrs_more;
      logic eq_release;
      logic dmrs_release;
      eq_more = (beat_victim[sym] && need_eq_q[sym]) || stale_eq[sym];
      dmrs_more = (beat_victim[sym] && need_dmrs_q[sym]) || stale_dmrs[sym];
      eq_release = eq_reb_release && (eq_reb_release_sym == SYM_W'(sym));
      dmrs_release = dmrs_reb_release && (dmrs_reb_release_sym == SYM_W'(sym));
      skip_eq_next[sym] = skip_eq_q[sym];
      skip_dmrs_next[sym] = skip_dmrs_q[sym];
      clear_eq[sym] = beat_victim[sym];
      clear_dmrs[sym] = beat_victim[sym];
      if (eq_more && (skip_eq_q[sym] != SKIP_MAX)) begin
        skip_eq_next[sym] = skip_eq_q[sym] + 1'b1;
      end
      if (dmrs_more && (skip_dmrs_q[sym] != SKIP_MAX)) begin
        skip_dmrs_next[sym] = skip_dmrs_q[sym] + 1'b1;
      end
      if (eq_release) begin
        if (skip_eq_next[sym] != '0) begin
          skip_eq_next[sym] = skip_eq_next[sym] - 1'b1;
        end else begin
          clear_eq[sym] = 1'b1;
        end
      end
      if (dmrs_release) begin
        if (skip_dmrs_next[sym] != '0) begin
          skip_dmrs_next[sym] = skip_dmrs_next[sym] - 1'b1;
        end else begin
          clear_dmrs[sym] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_eq_q   <= '0;
      need_dmrs_q <= '0;
      skip_eq_q   <= '0;
      skip_dmrs_q <= '0;
    end else if (ctl_dp_clear) begin
      need_eq_q   <= '0;
      need_dmrs_q <= '0;
      skip_eq_q   <= '0;
      skip_dmrs_q <= '0;
    end else begin
      need_eq_q   <= (need_eq_q & ~clear_eq) | set_eq;
      need_dmrs_q <= (need_dmrs_q & ~clear_dmrs) | set_dmrs;
      skip_eq_q   <= skip_eq_next;
      skip_dmrs_q <= skip_dmrs_next;
    end
  end

  // Keep the pending claims
  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      pending_next[entry] = pending_q[entry];
      if (done_hit[entry] || done_drop[entry]) begin
        pending_next[entry].eq_mask[done.sym]   = 1'b0;
        pending_next[entry].dmrs_mask[done.sym] = 1'b0;
      end
      if (ctl_reb_claim_valid && (claim_slot_index == entry[0])) begin
        if (!claim_merge) begin
          pending_next[entry].eq_mask   = '0;
          pending_next[entry].dmrs_mask = '0;
        end
        pending_next[entry].abs_slot = ctl_reb_claim.abs_slot;
        pending_next[entry].eq_mask = pending_next[entry].eq_mask |
            (ctl_reb_claim.eq_mask & ~written_now);
        pending_next[entry].dmrs_mask = pending_next[entry].dmrs_mask |
            (ctl_reb_claim.dmrs_mask & ~written_now);
      end
      pending_next[entry].valid = (pending_next[entry].eq_mask != '0) ||
          (pending_next[entry].dmrs_mask != '0);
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
      if (wr_valid) begin
        table_q[wr_sym].written  <= 1'b0;
        table_q[wr_sym].abs_slot <= wr_slot;
      end
      if (done_valid) begin
        table_q[done.sym].written   <= 1'b1;
        table_q[done.sym].abs_slot  <= done.abs_slot;
        table_q[done.sym].exponent  <= done.exponent;
        table_q[done.sym].sat_count <= done.sat_count;
      end
    end
  end

  assign reb_sym_table = table_q;

  // Report victims one per cycle, a beat victim first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q           <= 1'b0;
      report_slot_q      <= '0;
      report_next_q      <= 1'b0;
      report_next_slot_q <= '0;
    end else if (ctl_dp_clear) begin
      report_q           <= 1'b0;
      report_slot_q      <= '0;
      report_next_q      <= 1'b0;
      report_next_slot_q <= '0;
    end else begin
      report_q <= victim_beat || victim_drop || report_next_q;
      report_slot_q      <= report_next_q ? report_next_slot_q :
          (victim_beat ? victim_beat_slot : victim_drop_slot);
      report_next_q <= victim_beat && victim_drop;
      report_next_slot_q <= victim_drop_slot;
    end
  end

  assign reb_ctl_overrun      = report_q;
  assign reb_ctl_overrun_slot = report_slot_q;

endmodule
