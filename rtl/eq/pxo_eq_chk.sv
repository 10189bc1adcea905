// Equalizer checker

module pxo_eq_chk
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,
    input logic eq_ctl_abort_done,
    input logic eq_abort,

    input logic           eq_ctl_stats_valid,
    input logic           ctl_eq_stats_ready,
    input eq_slot_stats_t eq_ctl_stats,

    input logic                eq_reb_rd_valid,
    input reb_pos_t            eq_reb_rd_pos,
    input logic     [SC_W-1:0] eq_reb_rd_sc,
    input logic                reb_eq_rd_ready,
    input logic                reb_eq_rd_valid,

    input logic            eq_mmse_rd_valid,
    input logic            eq_mmse_rd_half,
    input logic [SC_W-1:0] eq_mmse_rd_sc,
    input logic            mmse_eq_rd_ready,
    input logic            mmse_eq_rd_valid,

    input logic           issue_walk_slot_done,
    input logic [OCC_W:0] walk_issue_n_groups,
    input logic           eq_mmse_release,

    input logic issue_join_tok_valid,
    input logic join_issue_tok_pop,
    input logic out_issue_beat_pop,
    input logic out_stats_closed,

    input logic                    m_axis_llr_tvalid,
    input logic                    m_axis_llr_tready,
    input logic [  LLR_DATA_W-1:0] m_axis_llr_tdata,
    input logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep,
    input logic                    m_axis_llr_tlast,
    input logic [ LLR_TUSER_W-1:0] m_axis_llr_tuser
);

  llr_tuser_t tuser;
  logic [LLR_DATA_W-1:0] keep_bits;
  logic [DATA_CNT_W:0] data_out_q;
  logic [INFLIGHT_W-1:0] stats_idx_q;
  logic done_seen_q;
  logic abort_seen_q;
  logic abort_seen;
  logic open_q;
  logic [7:0] open_tag_q;
  logic reb_accept;
  logic w_accept;
  logic [REB_RD_LAT-1:0] reb_lat_q;
  logic [WBUF_RD_LAT-1:0] w_lat_q;

  assign tuser = llr_tuser_t'(m_axis_llr_tuser);
  assign reb_accept = eq_reb_rd_valid && reb_eq_rd_ready;
  assign w_accept = eq_mmse_rd_valid && mmse_eq_rd_ready;

  always_comb begin
    for (int unsigned i = 0; i < LLR_PER_BEAT; i++) begin
      keep_bits[LLR_W*i+:LLR_W] = {LLR_W{m_axis_llr_tkeep[i]}};
    end
  end

  // Hold the LLR beat until accepted
  property p_llr_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(
        {m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser}
    );
  endproperty
  a_llr_hold :
  assert property (p_llr_hold);

  // Fill only the low bytes, and only the last beat partly
  a_llr_keep_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> ((m_axis_llr_tkeep & (m_axis_llr_tkeep + 1'b1)) == '0));
  a_llr_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && !m_axis_llr_tlast |-> (m_axis_llr_tkeep == '1));
  a_llr_zero_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> ((m_axis_llr_tdata & ~keep_bits) == '0));

  // Keep LLRs inside -127 to 127
  for (genvar i = 0; i < LLR_PER_BEAT; i++) begin : g_llr_range
    a_llr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid |-> (m_axis_llr_tdata[LLR_W*i+:LLR_W] != 8'h80));
  end

  // Mark the abort beat and keep reserved sideband bits at zero
  a_llr_abort_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && tuser.aborted |-> m_axis_llr_tlast && (m_axis_llr_tkeep == '0) && !tuser.first &&
      open_q);
  a_llr_rsvd :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> (tuser.rsvd == '0));

  // Keep one tag from the first beat of a slot to its last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
    end else if (ctl_dp_clear) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
    end else if (m_axis_llr_tvalid && m_axis_llr_tready) begin
      open_q <= !m_axis_llr_tlast;
      open_tag_q <= tuser.tag;
    end
  end

  a_llr_first :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    m_axis_llr_tvalid |-> (tuser.first == (!open_q && !tuser.aborted)));
  a_llr_tag :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    m_axis_llr_tvalid && open_q |-> (tuser.tag == open_tag_q));

  // Hold read requests until accepted
  a_reb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    eq_reb_rd_valid && !reb_eq_rd_ready |=> eq_reb_rd_valid && $stable(
      {eq_reb_rd_pos, eq_reb_rd_sc}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    eq_mmse_rd_valid && !mmse_eq_rd_ready |=> eq_mmse_rd_valid && $stable(
      {eq_mmse_rd_half, eq_mmse_rd_sc}
  ));

  // Read inside the carrier and the symbol range
  a_reb_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_reb_rd_valid |-> (eq_reb_rd_pos < REB_POS_W'(N_REB_POS)) && (eq_reb_rd_sc < SC_W'(N_SC_MAX)));
  a_w_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_mmse_rd_valid |-> (eq_mmse_rd_sc < SC_W'(N_SC_MAX)));

  // Expect read data exactly at the stated latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reb_lat_q <= '0;
      w_lat_q   <= '0;
    end else begin
      reb_lat_q <= {reb_lat_q[REB_RD_LAT-2:0], reb_accept};
      w_lat_q   <= {w_lat_q[WBUF_RD_LAT-2:0], w_accept};
    end
  end

  a_reb_latency :
  assume property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    reb_eq_rd_valid == reb_lat_q[REB_RD_LAT-1]);
  a_w_latency :
  assume property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    mmse_eq_rd_valid == w_lat_q[WBUF_RD_LAT-1]);

  // Keep issued REs within the join buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_out_q <= '0;
    end else if (ctl_dp_clear) begin
      data_out_q <= '0;
    end else if (issue_join_tok_valid != join_issue_tok_pop) begin
      data_out_q <= issue_join_tok_valid ? data_out_q + 1'b1 : data_out_q - 1'b1;
    end
  end

  a_tok_credit :
  assert property (@(posedge clk) disable iff (!rst_n) data_out_q <= (DATA_CNT_W + 1)'(DATA_DEPTH));

  // Hold statistics until accepted, in ring order
  a_stats_hold :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    eq_ctl_stats_valid && !ctl_eq_stats_ready |=> eq_ctl_stats_valid && $stable(
      eq_ctl_stats
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_idx_q <= '0;
    end else if (ctl_dp_clear) begin
      stats_idx_q <= '0;
    end else if (eq_ctl_stats_valid && ctl_eq_stats_ready) begin
      stats_idx_q <= stats_idx_q + 1'b1;
    end
  end

  a_stats_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    eq_ctl_stats_valid |-> (eq_ctl_stats.idx == stats_idx_q) && !eq_ctl_stats.aborted);
  a_stats_count :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    eq_ctl_stats_valid |-> (eq_ctl_stats.llr_count <= 32'(eq_ctl_stats.re_count) * 32));

  // Acknowledge an abort once, and go quiet until the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      done_seen_q <= 1'b0;
    end else if (eq_ctl_abort_done) begin
      done_seen_q <= 1'b1;
    end
  end

  a_done_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_ctl_abort_done |-> eq_abort && !done_seen_q);
  a_quiet_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    done_seen_q |-> !m_axis_llr_tvalid);
  // Remember an abort until the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      abort_seen_q <= 1'b0;
    end else if (eq_abort) begin
      abort_seen_q <= 1'b1;
    end
  end

  assign abort_seen = eq_abort || abort_seen_q;

  a_no_new_reads :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    abort_seen && !eq_reb_rd_valid |=> !eq_reb_rd_valid);
  a_no_new_weight_reads :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    abort_seen && !eq_mmse_rd_valid |=> !eq_mmse_rd_valid);

  // Close a slot only on an accepted last beat
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_stats_closed |-> m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast);
  a_beat_pop :
  assert property (@(posedge clk) disable iff (!rst_n) out_issue_beat_pop |-> !abort_seen);

  // Count the group releases and the groups of the ended slots. A release is taken
  // WBUF_RD_LAT cycles before its pulse, so a slot end is checked that many cycles later.
  logic [31:0] released_q;
  logic [31:0] owed_q;
  logic [31:0] owed_now;
  logic [WBUF_RD_LAT-1:0] end_q;
  logic [WBUF_RD_LAT-1:0][31:0] end_owed_q;

  assign owed_now = owed_q + 32'(walk_issue_n_groups);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
      owed_q     <= '0;
      end_q      <= '0;
      end_owed_q <= '0;
    end else if (ctl_dp_clear) begin
      released_q <= '0;
      owed_q     <= '0;
      end_q      <= '0;
      end_owed_q <= '0;
    end else begin
      released_q <= released_q + 32'(eq_mmse_release);
      if (issue_walk_slot_done) begin
        owed_q <= owed_now;
      end
      end_q         <= {end_q[WBUF_RD_LAT-2:0], issue_walk_slot_done};
      end_owed_q[0] <= owed_now;
      for (int unsigned stage = 1; stage < WBUF_RD_LAT; stage++) begin
        end_owed_q[stage] <= end_owed_q[stage-1];
      end
    end
  end

  // End a slot only after every group release of it is taken, and release no group twice
  a_end_after_releases :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    end_q[WBUF_RD_LAT-1] |-> (released_q + 32'(eq_mmse_release) == end_owed_q[WBUF_RD_LAT-1]));

  // Cover the interesting stream events
  c_abort_beat :
  cover property (@(posedge clk) m_axis_llr_tvalid && m_axis_llr_tready && tuser.aborted);
  c_partial_last :
  cover property (@(posedge clk) m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast &&
    (m_axis_llr_tkeep != '1) && (m_axis_llr_tkeep != '0));
  c_empty_slot :
  cover property (@(posedge clk) m_axis_llr_tvalid && m_axis_llr_tready && tuser.first &&
    m_axis_llr_tlast && (m_axis_llr_tkeep == '0));
  c_stats_stall :
  cover property (@(posedge clk) eq_ctl_stats_valid && !ctl_eq_stats_ready);

endmodule
