// Equalizer resource-element issue

module pxo_eq_issue
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input logic            ctl_dp_clear,
    input logic            eq_abort,
    input logic [RB_W-1:0] ctl_n_rb,

    // Entries and slot values from the walk
    input  logic               walk_issue_ent_valid,
    output logic               walk_issue_ent_pop,
    input  eq_ent_t            walk_issue_ent,
    input  eq_ctx_t            walk_issue_ctx,
    input  logic    [RB_W-1:0] walk_issue_rb_start,
    input  logic    [  SC_W:0] walk_issue_n_sc,
    input  logic    [ OCC_W:0] walk_issue_n_groups,
    output logic               issue_walk_slot_done,

    // Resource-element buffer reads and releases
    output logic                     eq_reb_rd_valid,
    output reb_pos_t                 eq_reb_rd_pos,
    output logic          [SC_W-1:0] eq_reb_rd_sc,
    input  logic                     reb_eq_rd_ready,
    output logic                     eq_reb_release,
    output reb_pos_t                 eq_reb_release_pos,
    output inflight_idx_t            eq_reb_release_idx,

    // Weight buffer reads and releases
    input  wbuf_stamp_t [     1:0] mmse_eq_stamp,
    output logic                   eq_mmse_rd_valid,
    output logic                   eq_mmse_rd_half,
    output logic        [SC_W-1:0] eq_mmse_rd_sc,
    input  logic                   mmse_eq_rd_ready,
    output logic                   eq_mmse_release,
    output logic                   eq_mmse_release_half,

    // Tokens to the join stage
    output logic    issue_join_tok_valid,
    output eq_tok_t issue_join_tok,
    input  logic    join_issue_tok_pop,

    // Output FIFO credits
    input logic out_issue_beat_pop
);

  localparam int unsigned IDX_W = $clog2(SC_PER_RB);
  localparam int unsigned REL_DEPTH = 4;
  localparam int unsigned REL_CNT_W = 3;

  // Group whose half waits for its full count before the release
  typedef struct packed {
    logic             half;
    inflight_idx_t    idx;
    logic [OCC_W-1:0] group;
    logic [SC_W:0]    n_sc;
  } rel_t;

  // RB being issued
  logic rb_valid_q;
  logic [SC_PER_RB-1:0] rb_mask_q;
  reb_pos_t rb_pos_q;
  logic [SC_W-1:0] rb_sc_base_q;
  logic [SC_W-1:0] rb_k_base_q;
  kc_t rb_kc_base_q;
  exp_t rb_exp_q;
  logic [PHASE_W-1:0] rb_step_q;

  // Group, pacing and credits
  logic [OCC_W:0] group_q;
  logic half_q;
  logic pace_q;
  logic eos_reb_done_q;
  logic [DATA_CNT_W-1:0] tok_out_q;
  logic [OUT_CNT_W-1:0] beats_q;
  logic [3:0] llr_res_q;
  logic slot_llr_q;

  // Read requests
  logic reb_req_valid_q;
  reb_pos_t reb_req_pos_q;
  logic [SC_W-1:0] reb_req_sc_q;
  logic w_req_valid_q;
  logic w_req_half_q;
  logic [SC_W-1:0] w_req_sc_q;

  // Release delay lines
  logic [REB_RD_LAT-1:0] reb_rel_valid_q;
  reb_pos_t [REB_RD_LAT-1:0] reb_rel_pos_q;
  inflight_idx_t [REB_RD_LAT-1:0] reb_rel_idx_q;
  logic [WBUF_RD_LAT-1:0] w_rel_valid_q;
  logic [WBUF_RD_LAT-1:0] w_rel_half_q;

  logic [IDX_W-1:0] sc_index;
  logic sc_found;
  logic [SC_PER_RB-1:0] mask_rest;
  logic [SC_W-1:0] re_sc;
  logic [SC_W-1:0] re_k;
  kc_t re_kc;
  logic [5:0] llr_per_re;
  logic [5:0] llr_total;
  logic [1:0] re_beats;
  logic end_beat;
  logic stamp_ok;
  logic rel_in_ready;
  logic rel_valid;
  logic rel_full;
  logic rel_empty;
  logic rel_ready;
  logic [REL_CNT_W-1:0] rel_count;
  logic unused_rel_flags;
  logic [$bits(rel_t)-1:0] rel_head_bits;
  rel_t rel_head;
  rel_t rel_entry;
  wbuf_stamp_t rel_stamp;
  logic reb_free;
  logic w_free;
  logic credit_ok;
  logic re_issue;
  logic rb_load;
  logic ent_is_marker;
  logic reb_idle;
  logic w_idle;
  logic eos_reb_fire;
  logic group_queue;
  logic end_fire;
  logic ent_pop;
  logic [1:0] beats_add;
  wbuf_stamp_t stamp;

  // Lowest data subcarrier of the RB
  always_comb begin
    sc_index = '0;
    sc_found = 1'b0;
    for (int unsigned i = 0; i < SC_PER_RB; i++) begin
      if (rb_mask_q[i] && !sc_found) begin
        sc_index = IDX_W'(i);
        sc_found = 1'b1;
      end
    end
    mask_rest = rb_mask_q & (rb_mask_q - 1'b1);
    re_sc = rb_sc_base_q + SC_W'(sc_index);
    re_k = rb_k_base_q + SC_W'(sc_index);
    re_kc = rb_kc_base_q + $signed(KC_W'(sc_index));
  end

  // Beats that each RE and each slot end complete
  always_comb begin
    llr_per_re = 6'(eq_qm(walk_issue_ctx.qam)) * 6'(walk_issue_ctx.layers);
    llr_total  = 6'(llr_res_q) + llr_per_re;
    re_beats   = llr_total[5:4];
    end_beat   = (llr_res_q != '0) || !slot_llr_q;
  end

  // Check the stamps of the current group and of the oldest queued release
  always_comb begin
    stamp = mmse_eq_stamp[half_q];
    stamp_ok = stamp.valid && (stamp.idx == walk_issue_ctx.idx) && (stamp.group == group_q[OCC_W-1:0]) &&
        (stamp.count > {1'b0, re_k});
    rel_stamp = mmse_eq_stamp[rel_head.half];
    rel_ready = rel_valid && rel_stamp.valid && (rel_stamp.idx == rel_head.idx) &&
        (rel_stamp.group == rel_head.group) && (rel_stamp.count == rel_head.n_sc) && !eq_abort;
  end

  // Issue one data RE every second cycle at most
  assign reb_free = !reb_req_valid_q || reb_eq_rd_ready;
  assign w_free = !w_req_valid_q || mmse_eq_rd_ready;
  assign credit_ok = (tok_out_q < DATA_CNT_W'(DATA_DEPTH)) &&
      ({1'b0, beats_q} + (OUT_CNT_W + 1)'(re_beats) <= (OUT_CNT_W + 1)'(OUT_DEPTH));
  assign re_issue = rb_valid_q && !pace_q && reb_free && w_free && credit_ok && stamp_ok && !eq_abort;

  // Markers wait for the reads before them
  assign reb_idle = !reb_req_valid_q;
  assign w_idle = !w_req_valid_q;
  assign ent_is_marker = (walk_issue_ent.kind != ENT_RB);
  assign rb_load = walk_issue_ent_valid && !ent_is_marker && !eq_abort &&
      (!rb_valid_q || (re_issue && (mask_rest == '0)));
  assign eos_reb_fire = walk_issue_ent_valid && (walk_issue_ent.kind == ENT_EOS) && !rb_valid_q &&
      !eos_reb_done_q && reb_idle && !eq_abort;
  assign group_queue = walk_issue_ent_valid && !rb_valid_q && !eq_abort && w_idle && rel_in_ready &&
      (((walk_issue_ent.kind == ENT_EOS) && walk_issue_ent.group_last && eos_reb_done_q) ||
       ((walk_issue_ent.kind == ENT_END) && (group_q < walk_issue_n_groups)));

  // End a slot only after every group release of it is taken, so that its record follows
  // every channel set of the slot, also when a group serves no RE
  assign end_fire = walk_issue_ent_valid && (walk_issue_ent.kind == ENT_END) && !rb_valid_q &&
      !eq_abort && (group_q >= walk_issue_n_groups) && rel_empty &&
      (tok_out_q < DATA_CNT_W'(DATA_DEPTH)) &&
      ({1'b0, beats_q} + (OUT_CNT_W + 1)'(end_beat) <= (OUT_CNT_W + 1)'(OUT_DEPTH));

  always_comb begin
    ent_pop = rb_load || end_fire;
    if ((walk_issue_ent.kind == ENT_EOS) && walk_issue_ent_valid && !rb_valid_q && !eq_abort) begin
      ent_pop = walk_issue_ent.group_last ? group_queue : eos_reb_done_q;
    end
  end

  assign walk_issue_ent_pop   = ent_pop;
  assign issue_walk_slot_done = end_fire;

  // Current RB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_valid_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      rb_valid_q <= 1'b0;
    end else if (rb_load) begin
      rb_valid_q <= 1'b1;
    end else if (re_issue && (mask_rest == '0)) begin
      rb_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rb_load) begin
      rb_mask_q <= walk_issue_ent.mask;
      rb_pos_q <= walk_issue_ent.pos;
      rb_sc_base_q <= SC_W'(walk_issue_ent.rb) * SC_W'(SC_PER_RB);
      rb_k_base_q <= SC_W'(walk_issue_ent.rb - walk_issue_rb_start) * SC_W'(SC_PER_RB);
      rb_kc_base_q <= $signed(
          KC_W'(SC_W'(walk_issue_ent.rb) * SC_W'(SC_PER_RB)) -
                              KC_W'(SC_W'(ctl_n_rb) * SC_W'(SC_PER_RB / 2))
      );
      rb_exp_q <= walk_issue_ent.sym_exp;
      rb_step_q <= walk_issue_ent.step;
    end else if (re_issue) begin
      rb_mask_q <= mask_rest;
    end
  end

  // Group, half and symbol progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      half_q <= 1'b0;
      eos_reb_done_q <= 1'b0;
      pace_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      group_q <= '0;
      half_q <= 1'b0;
      eos_reb_done_q <= 1'b0;
      pace_q <= 1'b0;
    end else begin
      pace_q <= re_issue;
      if (group_queue) begin
        group_q <= group_q + 1'b1;
        half_q  <= !half_q;
      end else if (end_fire) begin
        group_q <= '0;
      end
      if (ent_pop) begin
        eos_reb_done_q <= 1'b0;
      end else if (eos_reb_fire) begin
        eos_reb_done_q <= 1'b1;
      end
    end
  end

  // Read requests, held until accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reb_req_valid_q <= 1'b0;
      w_req_valid_q   <= 1'b0;
    end else if (ctl_dp_clear) begin
      reb_req_valid_q <= 1'b0;
      w_req_valid_q   <= 1'b0;
    end else begin
      if (re_issue) begin
        reb_req_valid_q <= 1'b1;
      end else if (reb_eq_rd_ready) begin
        reb_req_valid_q <= 1'b0;
      end
      if (re_issue) begin
        w_req_valid_q <= 1'b1;
      end else if (mmse_eq_rd_ready) begin
        w_req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (re_issue) begin
      reb_req_pos_q <= rb_pos_q;
      reb_req_sc_q <= re_sc;
      w_req_half_q <= half_q;
      w_req_sc_q <= re_k;
    end
  end

  assign eq_reb_rd_valid = reb_req_valid_q;
  assign eq_reb_rd_pos = reb_req_pos_q;
  assign eq_reb_rd_sc = reb_req_sc_q;
  assign eq_mmse_rd_valid = w_req_valid_q;
  assign eq_mmse_rd_half = w_req_half_q;
  assign eq_mmse_rd_sc = w_req_sc_q;

  // Tokens in flight to the join
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_out_q <= '0;
    end else if (ctl_dp_clear) begin
      tok_out_q <= '0;
    end else if ((re_issue || end_fire) != join_issue_tok_pop) begin
      tok_out_q <= join_issue_tok_pop ? tok_out_q - 1'b1 : tok_out_q + 1'b1;
    end
  end

  always_comb begin
    issue_join_tok_valid = re_issue || end_fire;
    issue_join_tok.slot_end = end_fire;
    issue_join_tok.ctx = walk_issue_ctx;
    issue_join_tok.sym_exp = rb_exp_q;
    issue_join_tok.kc = re_kc;
    issue_join_tok.step = rb_step_q;
    issue_join_tok.fft_sat = walk_issue_ent.fft_sat;
  end

  // Reserve output beats
  always_comb begin
    beats_add = '0;
    if (re_issue) begin
      beats_add = re_beats;
    end else if (end_fire) begin
      beats_add = 2'(end_beat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      llr_res_q <= '0;
      slot_llr_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      beats_q <= '0;
      llr_res_q <= '0;
      slot_llr_q <= 1'b0;
    end else begin
      beats_q <= beats_q + OUT_CNT_W'(beats_add) - OUT_CNT_W'(out_issue_beat_pop);
      if (re_issue) begin
        llr_res_q  <= llr_total[3:0];
        slot_llr_q <= 1'b1;
      end else if (end_fire) begin
        llr_res_q  <= '0;
        slot_llr_q <= 1'b0;
      end
    end
  end

  // Queue group releases, so the issue never waits for a full count
  always_comb begin
    rel_entry.half  = half_q;
    rel_entry.idx   = walk_issue_ctx.idx;
    rel_entry.group = group_q[OCC_W-1:0];
    rel_entry.n_sc  = walk_issue_n_sc;
  end

  pxo_fifo #(
      .DEPTH(REL_DEPTH),
      .WIDTH($bits(rel_t))
  ) u_rel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (group_queue),
      .in_ready (rel_in_ready),
      .in_data  (rel_entry),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel_head_bits),
      .full     (rel_full),
      .empty    (rel_empty),
      .count    (rel_count)
  );

  assign rel_head = rel_t'(rel_head_bits);
  assign unused_rel_flags = ^{rel_full, rel_count};

  // Release after the last read data has returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reb_rel_valid_q <= '0;
      w_rel_valid_q   <= '0;
    end else if (ctl_dp_clear) begin
      reb_rel_valid_q <= '0;
      w_rel_valid_q   <= '0;
    end else begin
      reb_rel_valid_q <= {reb_rel_valid_q[REB_RD_LAT-2:0], eos_reb_fire};
      w_rel_valid_q   <= {w_rel_valid_q[WBUF_RD_LAT-2:0], rel_ready};
    end
  end

  always_ff @(posedge clk) begin
    if (eos_reb_fire) begin
      reb_rel_pos_q[0] <= walk_issue_ent.pos;
      reb_rel_idx_q[0] <= walk_issue_ctx.idx;
    end
    for (int unsigned s = 1; s < REB_RD_LAT; s++) begin
      if (reb_rel_valid_q[s-1]) begin
        reb_rel_pos_q[s] <= reb_rel_pos_q[s-1];
        reb_rel_idx_q[s] <= reb_rel_idx_q[s-1];
      end
    end
    if (rel_ready) begin
      w_rel_half_q[0] <= rel_head.half;
    end
    for (int unsigned s = 1; s < WBUF_RD_LAT; s++) begin
      if (w_rel_valid_q[s-1]) begin
        w_rel_half_q[s] <= w_rel_half_q[s-1];
      end
    end
  end

  assign eq_reb_release = reb_rel_valid_q[REB_RD_LAT-1];
  assign eq_reb_release_pos = reb_rel_pos_q[REB_RD_LAT-1];
  assign eq_reb_release_idx = reb_rel_idx_q[REB_RD_LAT-1];
  assign eq_mmse_release = w_rel_valid_q[WBUF_RD_LAT-1];
  assign eq_mmse_release_half = w_rel_half_q[WBUF_RD_LAT-1];

endmodule
