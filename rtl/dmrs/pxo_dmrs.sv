// DMRS extraction

module pxo_dmrs
  import pxo_pkg::*;
  import pxo_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic            ctl_dp_clear,
    input inflight_table_t ctl_be_table,

    // REB symbol status
    input reb_sym_table_t reb_sym_table,

    // REB read port
    output logic                dmrs_reb_rd_valid,
    output reb_pos_t            dmrs_reb_rd_pos,
    output logic     [SC_W-1:0] dmrs_reb_rd_sc,
    input  logic                reb_dmrs_rd_ready,
    input  logic                reb_dmrs_rd_valid,
    input  re_vec_t             reb_dmrs_rd_data,

    // REB symbol release
    output logic          dmrs_reb_release,
    output reb_pos_t      dmrs_reb_release_pos,
    output inflight_idx_t dmrs_reb_release_idx,

    // LS values to channel estimation
    output logic             dmrs_chest_valid,
    input  logic             dmrs_chest_ready,
    output dmrs_chest_beat_t dmrs_chest_beat
);

  dmrs_occ_cfg_t                   cfg;
  logic                            walk_start;
  logic                            walk_run;
  logic                            walk_done;
  logic                            pipe_idle;

  // Gold generator
  logic                            gold_jump_start;
  logic             [        30:0] gold_cinit_a;
  logic             [        30:0] gold_cinit_b;
  logic             [        15:0] gold_jump_count;
  logic                            gold_jump_done;
  logic                            gold_step;
  logic             [        11:0] gold_bits_a;
  logic             [        11:0] gold_bits_b;

  // Read walk and data path
  logic                            rd_accept;
  dmrs_read_tag_t                  walk_tag;
  logic             [CREDIT_W-1:0] reads_open_q;
  logic                            first_pending_q;
  logic                            td1_pending_q;
  logic                            pipe_done;

  // Output FIFO
  logic                            fifo_push;
  dmrs_chest_beat_t                fifo_push_beat;
  logic                            fifo_in_ready;
  logic                            fifo_pop;
  logic             [CREDIT_W-1:0] fifo_count;
  logic                            fifo_full;
  logic                            fifo_empty;
  logic                            unused_fifo_flags;

  // Walk the slots and their occasions
  pxo_dmrs_occ u_occ (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (ctl_dp_clear),
      .ctl_be_table        (ctl_be_table),
      .reb_sym_table       (reb_sym_table),
      .gold_jump_done      (gold_jump_done),
      .walk_done           (walk_done),
      .pipe_idle           (pipe_idle),
      .walk_start          (walk_start),
      .walk_run            (walk_run),
      .cfg                 (cfg),
      .gold_jump_start     (gold_jump_start),
      .gold_cinit_a        (gold_cinit_a),
      .gold_cinit_b        (gold_cinit_b),
      .gold_jump_count     (gold_jump_count),
      .dmrs_reb_release    (dmrs_reb_release),
      .dmrs_reb_release_pos(dmrs_reb_release_pos),
      .dmrs_reb_release_idx(dmrs_reb_release_idx)
  );

  assign pipe_idle = (reads_open_q == '0) && !td1_pending_q && !pipe_done;

  // Generate the Gold bits of both symbols
  pxo_dmrs_gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_dp_clear),
      .jump_start  (gold_jump_start),
      .jump_cinit_a(gold_cinit_a),
      .jump_cinit_b(gold_cinit_b),
      .jump_count  (gold_jump_count),
      .jump_done   (gold_jump_done),
      .step        (gold_step),
      .step_wide   (cfg.dmrs_type == DMRS_TYPE1),
      .gold_bits_a (gold_bits_a),
      .gold_bits_b (gold_bits_b)
  );

  // Read the occasion in subcarrier order
  pxo_dmrs_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (ctl_dp_clear),
      .walk_start       (walk_start),
      .walk_run         (walk_run),
      .cfg              (cfg),
      .gold_step        (gold_step),
      .gold_bits_a      (gold_bits_a),
      .gold_bits_b      (gold_bits_b),
      .dmrs_reb_rd_valid(dmrs_reb_rd_valid),
      .dmrs_reb_rd_pos  (dmrs_reb_rd_pos),
      .dmrs_reb_rd_sc   (dmrs_reb_rd_sc),
      .reb_dmrs_rd_ready(reb_dmrs_rd_ready),
      .rd_accept        (rd_accept),
      .walk_tag         (walk_tag),
      .walk_done        (walk_done),
      .pipe_done        (pipe_done),
      .fifo_push        (fifo_push),
      .fifo_pop         (fifo_pop),
      .reads_open_q     (reads_open_q),
      .first_pending_q  (first_pending_q)
  );

  // Remove the Gold sequence and despread
  pxo_dmrs_pipe u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (ctl_dp_clear),
      .cfg              (cfg),
      .first_pending    (first_pending_q),
      .rd_accept        (rd_accept),
      .walk_tag         (walk_tag),
      .reb_dmrs_rd_valid(reb_dmrs_rd_valid),
      .reb_dmrs_rd_data (reb_dmrs_rd_data),
      .fifo_push        (fifo_push),
      .fifo_push_beat   (fifo_push_beat),
      .pipe_done        (pipe_done),
      .td1_pending_q    (td1_pending_q)
  );

  // Output FIFO, which a push never finds full because every read reserves its beats
  assign fifo_pop = dmrs_chest_valid && dmrs_chest_ready;

  pxo_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(dmrs_chest_beat_t)),
      .FLOPS(1'b1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_push_beat),
      .out_valid(dmrs_chest_valid),
      .out_ready(dmrs_chest_ready),
      .out_data (dmrs_chest_beat),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign unused_fifo_flags = ^{fifo_in_ready, fifo_full, fifo_empty, fifo_count};

endmodule
