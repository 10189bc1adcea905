// Equalizer and LLR demapper

module pxo_eq
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and control
    input  logic            ctl_dp_clear,
    // The unit reads only the FFT size, N_RB and LLR scale of these two
    /* verilator lint_off UNUSEDSIGNAL */
    input  carrier_cfg_t    ctl_carrier_cfg,
    input  be_cfg_t         ctl_be_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  inflight_table_t ctl_be_table,
    input  logic            ctl_eq_abort,
    output logic            eq_ctl_abort_done,

    // Slot statistics
    output logic           eq_ctl_stats_valid,
    input  logic           ctl_eq_stats_ready,
    output eq_slot_stats_t eq_ctl_stats,

    // Resource-element buffer read port
    input  reb_sym_table_t            reb_sym_table,
    output logic                      eq_reb_rd_valid,
    output reb_pos_t                  eq_reb_rd_pos,
    output logic           [SC_W-1:0] eq_reb_rd_sc,
    input  logic                      reb_eq_rd_ready,
    input  logic                      reb_eq_rd_valid,
    input  re_vec_t                   reb_eq_rd_data,
    output logic                      eq_reb_release,
    output reb_pos_t                  eq_reb_release_pos,
    output inflight_idx_t             eq_reb_release_idx,

    // Weight buffer read port
    input  wbuf_stamp_t [     1:0] mmse_eq_stamp,
    output logic                   eq_mmse_release,
    output logic                   eq_mmse_release_half,
    output logic                   eq_mmse_rd_valid,
    output logic                   eq_mmse_rd_half,
    output logic        [SC_W-1:0] eq_mmse_rd_sc,
    input  logic                   mmse_eq_rd_ready,
    input  logic                   mmse_eq_rd_valid,
    input  wset_t                  mmse_eq_rd_wset,

    // LLR stream
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic [  LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep,
    output logic                    m_axis_llr_tlast,
    output logic [ LLR_TUSER_W-1:0] m_axis_llr_tuser
);

  // Abort, held until the clear
  logic abort_q;
  logic eq_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      abort_q <= 1'b0;
    end else if (ctl_eq_abort) begin
      abort_q <= 1'b1;
    end
  end

  assign eq_abort = ctl_eq_abort || abort_q;

  // Walk to issue
  logic walk_fifo_push;
  logic walk_fifo_ready;
  eq_ent_t walk_fifo_ent;
  logic [$bits(eq_ent_t)-1:0] ent_head_bits;
  logic ent_valid;
  logic ent_full;
  logic ent_empty;
  logic [$clog2(ENT_DEPTH + 1)-1:0] ent_count;
  logic unused_ent_flags;
  logic walk_issue_ent_pop;
  eq_ctx_t walk_issue_ctx;
  logic [RB_W-1:0] walk_issue_rb_start;
  logic [SC_W:0] walk_issue_n_sc;
  logic [OCC_W:0] walk_issue_n_groups;
  logic issue_walk_slot_done;
  logic stats_walk_accept;

  // Issue to join and output credits
  logic issue_join_tok_valid;
  eq_tok_t issue_join_tok;
  logic join_issue_tok_pop;
  logic out_issue_beat_pop;

  // Join to statistics and datapath
  logic join_stats_re;
  logic join_stats_end;
  inflight_idx_t join_stats_idx;
  qam_e join_stats_qam;
  logic [2:0] join_stats_layers;
  logic [SAT_W-1:0] join_stats_fft_sat;
  logic [N_LAYER-1:0][SINR_W-1:0] join_stats_sinr;
  logic join_mac_valid_s1;
  eq_item_t join_mac_item_s1;
  logic mac_rot_valid_s7;
  eq_zside_t mac_rot_side_s7;
  zcplx_t [ITEM_LAYERS-1:0] mac_rot_z_s7;
  logic rot_demap_valid_s10;
  eq_zside_t rot_demap_side_s10;
  zcplx_t [ITEM_LAYERS-1:0] rot_demap_z_s10;
  logic demap_pack_valid_s16;
  eq_lside_t demap_pack_side_s16;
  logic [ITEM_LAYERS-1:0][QM_MAX-1:0][LLR_W-1:0] demap_pack_llr_s16;
  logic pack_out_push;
  eq_beat_t pack_out_beat;
  logic out_stats_closed;

  pxo_eq_walk u_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .eq_abort            (eq_abort),
      .ctl_fft_size        (ctl_carrier_cfg.fft_size),
      .ctl_llr_scale       (ctl_be_cfg.llr_scale),
      .ctl_be_table        (ctl_be_table),
      .reb_sym_table       (reb_sym_table),
      .stats_walk_accept   (stats_walk_accept),
      .walk_issue_ent_valid(walk_fifo_push),
      .walk_issue_ent_ready(walk_fifo_ready),
      .walk_issue_ent      (walk_fifo_ent),
      .walk_issue_ctx      (walk_issue_ctx),
      .walk_issue_rb_start (walk_issue_rb_start),
      .walk_issue_n_sc     (walk_issue_n_sc),
      .walk_issue_n_groups (walk_issue_n_groups),
      .issue_walk_slot_done(issue_walk_slot_done)
  );

  // Entry FIFO between the walk and the issue stage
  pxo_fifo #(
      .DEPTH(ENT_DEPTH),
      .WIDTH($bits(eq_ent_t))
  ) u_ent_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (walk_fifo_push),
      .in_ready (walk_fifo_ready),
      .in_data  (walk_fifo_ent),
      .out_valid(ent_valid),
      .out_ready(walk_issue_ent_pop),
      .out_data (ent_head_bits),
      .full     (ent_full),
      .empty    (ent_empty),
      .count    (ent_count)
  );

  assign unused_ent_flags = ^{ent_full, ent_empty, ent_count};

  pxo_eq_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .eq_abort            (eq_abort),
      .ctl_n_rb            (ctl_carrier_cfg.n_rb),
      .walk_issue_ent_valid(ent_valid),
      .walk_issue_ent_pop  (walk_issue_ent_pop),
      .walk_issue_ent      (eq_ent_t'(ent_head_bits)),
      .walk_issue_ctx      (walk_issue_ctx),
      .walk_issue_rb_start (walk_issue_rb_start),
      .walk_issue_n_sc     (walk_issue_n_sc),
      .walk_issue_n_groups (walk_issue_n_groups),
      .issue_walk_slot_done(issue_walk_slot_done),
      .eq_reb_rd_valid     (eq_reb_rd_valid),
      .eq_reb_rd_pos       (eq_reb_rd_pos),
      .eq_reb_rd_sc        (eq_reb_rd_sc),
      .reb_eq_rd_ready     (reb_eq_rd_ready),
      .eq_reb_release      (eq_reb_release),
      .eq_reb_release_pos  (eq_reb_release_pos),
      .eq_reb_release_idx  (eq_reb_release_idx),
      .mmse_eq_stamp       (mmse_eq_stamp),
      .eq_mmse_rd_valid    (eq_mmse_rd_valid),
      .eq_mmse_rd_half     (eq_mmse_rd_half),
      .eq_mmse_rd_sc       (eq_mmse_rd_sc),
      .mmse_eq_rd_ready    (mmse_eq_rd_ready),
      .eq_mmse_release     (eq_mmse_release),
      .eq_mmse_release_half(eq_mmse_release_half),
      .issue_join_tok_valid(issue_join_tok_valid),
      .issue_join_tok      (issue_join_tok),
      .join_issue_tok_pop  (join_issue_tok_pop),
      .out_issue_beat_pop  (out_issue_beat_pop)
  );

  pxo_eq_join u_join (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .issue_join_tok_valid(issue_join_tok_valid),
      .issue_join_tok      (issue_join_tok),
      .join_issue_tok_pop  (join_issue_tok_pop),
      .reb_eq_rd_valid     (reb_eq_rd_valid),
      .reb_eq_rd_data      (reb_eq_rd_data),
      .mmse_eq_rd_valid    (mmse_eq_rd_valid),
      .mmse_eq_rd_wset     (mmse_eq_rd_wset),
      .join_stats_re       (join_stats_re),
      .join_stats_end      (join_stats_end),
      .join_stats_idx      (join_stats_idx),
      .join_stats_qam      (join_stats_qam),
      .join_stats_layers   (join_stats_layers),
      .join_stats_fft_sat  (join_stats_fft_sat),
      .join_stats_sinr     (join_stats_sinr),
      .join_mac_valid_s1   (join_mac_valid_s1),
      .join_mac_item_s1    (join_mac_item_s1)
  );

  pxo_eq_stats u_stats (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_clear      (ctl_dp_clear),
      .join_stats_re     (join_stats_re),
      .join_stats_end    (join_stats_end),
      .join_stats_idx    (join_stats_idx),
      .join_stats_qam    (join_stats_qam),
      .join_stats_layers (join_stats_layers),
      .join_stats_fft_sat(join_stats_fft_sat),
      .join_stats_sinr   (join_stats_sinr),
      .out_stats_closed  (out_stats_closed),
      .eq_ctl_stats_valid(eq_ctl_stats_valid),
      .ctl_eq_stats_ready(ctl_eq_stats_ready),
      .eq_ctl_stats      (eq_ctl_stats),
      .stats_walk_accept (stats_walk_accept)
  );

  pxo_eq_mac u_mac (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_clear     (ctl_dp_clear),
      .join_mac_valid_s1(join_mac_valid_s1),
      .join_mac_item_s1 (join_mac_item_s1),
      .mac_rot_valid_s7 (mac_rot_valid_s7),
      .mac_rot_side_s7  (mac_rot_side_s7),
      .mac_rot_z_s7     (mac_rot_z_s7)
  );

  pxo_eq_rot u_rot (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_dp_clear       (ctl_dp_clear),
      .join_rot_valid_s1  (join_mac_valid_s1),
      .join_rot_kc_s1     (join_mac_item_s1.side.kc),
      .join_rot_step_s1   (join_mac_item_s1.side.step),
      .mac_rot_valid_s7   (mac_rot_valid_s7),
      .mac_rot_side_s7    (mac_rot_side_s7),
      .mac_rot_z_s7       (mac_rot_z_s7),
      .rot_demap_valid_s10(rot_demap_valid_s10),
      .rot_demap_side_s10 (rot_demap_side_s10),
      .rot_demap_z_s10    (rot_demap_z_s10)
  );

  pxo_eq_demap u_demap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .rot_demap_valid_s10 (rot_demap_valid_s10),
      .rot_demap_side_s10  (rot_demap_side_s10),
      .rot_demap_z_s10     (rot_demap_z_s10),
      .demap_pack_valid_s16(demap_pack_valid_s16),
      .demap_pack_side_s16 (demap_pack_side_s16),
      .demap_pack_llr_s16  (demap_pack_llr_s16)
  );

  pxo_eq_pack u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .demap_pack_valid_s16(demap_pack_valid_s16),
      .demap_pack_side_s16 (demap_pack_side_s16),
      .demap_pack_llr_s16  (demap_pack_llr_s16),
      .pack_out_push       (pack_out_push),
      .pack_out_beat       (pack_out_beat)
  );

  pxo_eq_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_clear      (ctl_dp_clear),
      .eq_abort          (eq_abort),
      .pack_out_push     (pack_out_push),
      .pack_out_beat     (pack_out_beat),
      .out_issue_beat_pop(out_issue_beat_pop),
      .out_stats_closed  (out_stats_closed),
      .eq_ctl_abort_done (eq_ctl_abort_done),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tuser  (m_axis_llr_tuser)
  );

endmodule
