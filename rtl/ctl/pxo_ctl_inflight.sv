// In-flight slot table

module pxo_ctl_inflight
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sr_inflight_clear,

    // Allocation at dispatch
    input logic                   queue_dispatch,
    input slot_desc_t             queue_head_desc,
    input logic       [N_SYM-1:0] queue_head_eq_mask,
    input trk_stats_t             trk_ctl_stats,
    input logic signed     [15:0] be_drift,

    // Release when the slot's statistics are accepted
    input logic          retire_inflight_free,
    input inflight_idx_t retire_inflight_idx,

    // Error and clamp events
    input logic             [N_ANT-1:0] ingress_ctl_drop,
    input reb_overrun_vec_t             reb_ctl_overrun,
    input logic                         mmse_ctl_clamp,
    input inflight_idx_t                mmse_ctl_clamp_idx,

    // Table and claim for the back end
    output inflight_table_t ctl_be_table,
    output logic            ctl_reb_claim_valid,
    output reb_claim_t      ctl_reb_claim,

    // Entry of the accepted statistics
    output logic                inflight_free_overrun,
    output logic                inflight_free_input_error,
    output logic [ CLAMP_W-1:0] inflight_free_clamp_count,
    output trk_stats_t          inflight_free_trk_stats,
    output logic [INFLIGHT_W:0] inflight_count,
    output logic                inflight_full
);

  localparam logic [CLAMP_W-1:0] CLAMP_MAX = '1;
  inflight_table_t                                   table_q;
  logic            [INFLIGHT_DEPTH-1:0][CLAMP_W-1:0] clamp_count_q;
  trk_stats_t      [INFLIGHT_DEPTH-1:0]              trk_stats_q;
  inflight_idx_t                                     alloc_q;
  logic            [      INFLIGHT_W:0]              count_q;

  // Events seen by every valid entry
  logic            [INFLIGHT_DEPTH-1:0]              overrun_hit;
  logic            [INFLIGHT_DEPTH-1:0]              clamp_hit;
  logic                                              drop_hit;

  assign drop_hit = |ingress_ctl_drop;

  // Mark only the entries that a report names as still needing the overwritten symbol. The slot
  // compare keeps a report from marking an entry that was freed and dispatched again.
  always_comb begin
    for (int unsigned idx = 0; idx < INFLIGHT_DEPTH; idx++) begin
      overrun_hit[idx] = 1'b0;
      for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
        if (reb_ctl_overrun[lane].valid && reb_ctl_overrun[lane].victims[idx] &&
            table_q[idx].valid &&
            (table_q[idx].desc.slot.abs_slot == reb_ctl_overrun[lane].abs_slot)) begin
          overrun_hit[idx] = 1'b1;
        end
      end
      clamp_hit[idx] = mmse_ctl_clamp && table_q[idx].valid &&
          (mmse_ctl_clamp_idx == INFLIGHT_W'(idx)) && (clamp_count_q[idx] != CLAMP_MAX);
    end
  end

  // Update the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (sr_inflight_clear) begin
      table_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < INFLIGHT_DEPTH; idx++) begin
        if (queue_dispatch && alloc_q == INFLIGHT_W'(idx)) begin
          table_q[idx] <= '{
              valid: 1'b1,
              overrun: 1'b0,
              input_error: 1'b0,
              drift: be_drift,
              desc: queue_head_desc
          };
        end else if (retire_inflight_free && retire_inflight_idx == INFLIGHT_W'(idx)) begin
          table_q[idx].valid <= 1'b0;
        end else if (table_q[idx].valid) begin
          if (overrun_hit[idx]) begin
            table_q[idx].overrun <= 1'b1;
          end
          if (drop_hit) begin
            table_q[idx].input_error <= 1'b1;
          end
        end
      end
    end
  end

  // Count clamped pivots per entry, restarting at dispatch. A clamp in the retire cycle is
  // passed on with the flags below and not counted in the entry.
  for (genvar idx = 0; idx < INFLIGHT_DEPTH; idx++) begin : g_clamp_count
    logic entry_alloc;
    logic entry_free;

    assign entry_alloc = queue_dispatch && alloc_q == inflight_idx_t'(idx);
    assign entry_free  = retire_inflight_free && retire_inflight_idx == inflight_idx_t'(idx);

    pxo_sat_count #(
        .WIDTH(CLAMP_W)
    ) u_clamp_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (sr_inflight_clear || entry_alloc),
        .increment(clamp_hit[idx] && !entry_free),
        .count    (clamp_count_q[idx])
    );
  end

  // Tracking figures in force when the slot is dispatched
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_stats_q <= '0;
    end else if (sr_inflight_clear) begin
      trk_stats_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < INFLIGHT_DEPTH; idx++) begin
        if (queue_dispatch && alloc_q == INFLIGHT_W'(idx)) begin
          trk_stats_q[idx] <= trk_ctl_stats;
        end
      end
    end
  end

  // Allocation pointer and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      count_q <= '0;
    end else if (sr_inflight_clear) begin
      alloc_q <= '0;
      count_q <= '0;
    end else begin
      if (queue_dispatch) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (queue_dispatch && !retire_inflight_free) begin
        count_q <= count_q + 1'b1;
      end else if (retire_inflight_free && !queue_dispatch) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Claim the symbols of the dispatched slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_reb_claim_valid <= 1'b0;
      ctl_reb_claim <= '0;
    end else if (sr_inflight_clear) begin
      ctl_reb_claim_valid <= 1'b0;
      ctl_reb_claim <= '0;
    end else begin
      ctl_reb_claim_valid <= queue_dispatch;
      if (queue_dispatch) begin
        ctl_reb_claim <= '{
            abs_slot: queue_head_desc.slot.abs_slot,
            idx: alloc_q,
            eq_mask: queue_head_eq_mask,
            dmrs_mask: queue_head_desc.masks.dmrs_sym_mask
        };
      end
    end
  end

  // Flags of the retiring entry including this cycle's events
  assign inflight_free_overrun = table_q[retire_inflight_idx].overrun ||
      overrun_hit[retire_inflight_idx];
  assign inflight_free_input_error = table_q[retire_inflight_idx].input_error || drop_hit;
  assign inflight_free_trk_stats = trk_stats_q[retire_inflight_idx];
  assign inflight_free_clamp_count = clamp_count_q[retire_inflight_idx] +
      CLAMP_W'(clamp_hit[retire_inflight_idx]);
  assign inflight_count = count_q;
  assign inflight_full = count_q == (INFLIGHT_W + 1)'(INFLIGHT_DEPTH);
  assign ctl_be_table = table_q;

endmodule
