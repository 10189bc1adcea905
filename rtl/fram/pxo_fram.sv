// Framer

module pxo_fram
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    // The carrier struct also serves the search and the buffer, so its other fields stay unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input fram_cfg_t    ctl_fram_cfg,
    input logic         ctl_fram_slip_advance,
    input logic         ctl_fram_slip_retard,
    input abs_slot_t    ctl_fram_abs_slot,

    input logic       trk_fram_grid_valid,
    input grid_load_t trk_fram_grid,
    input logic       trk_fram_slip_advance,
    input logic       trk_fram_slip_retard,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    output logic fram_ctl_slot_start,
    output logic fram_ctl_slip_done,

    output logic            fram_trk_sym_valid,
    output fram_sym_start_t fram_trk_sym,

    output logic           fram_fft_valid,
    output fram_fft_beat_t fram_fft_beat,
    output fram_sym_meta_t fram_fft_meta,

    output logic fram_ctl_busy
);

  logic                         active;
  logic           [  POS_W-1:0] unit;
  logic           [  POS_W-1:0] cfg_length;
  logic           [  POS_W-1:0] cfg_cp_normal;
  logic           [  POS_W-1:0] cfg_cp_long;
  logic           [  POS_W-1:0] cfg_backoff;

  logic           [        1:0] size_q;
  logic           [  POS_W-1:0] length_q;
  logic           [  POS_W-1:0] cp_normal_q;
  logic           [  POS_W-1:0] cp_long_q;
  logic           [  POS_W-1:0] backoff_q;
  logic           [       15:0] grid_offset_q;
  logic           [       31:0] f0_phase_q;

  logic                         take;
  logic                         take_due;
  fram_tag_t                    tag_q;
  fram_sym_info_t               info_q;
  fram_rot_t                    factor;

  logic                         wr_en;
  logic                         wr_parity;
  logic           [INDEX_W-1:0] wr_index;
  ant_vec_t                     wr_vec;

  logic                         done_valid;
  logic                         done_parity;
  logic signed    [  ROT_W-1:0] done_rotation;
  fram_sym_meta_t               done_meta;

  assign active = ctl_dp_enable && !ctl_dp_clear;

  // Derive the symbol length and cyclic prefixes
  assign unit = POS_W'(4'd4) << ctl_carrier_cfg.fft_size;
  assign cfg_length = POS_W'(10'd512) << ctl_carrier_cfg.fft_size;
  assign cfg_cp_normal = unit * POS_W'(4'd9);
  assign cfg_cp_long = unit * POS_W'(4'd11);
  assign cfg_backoff = POS_W'(ctl_fram_cfg.backoff);

  // Hold the carrier constants while enabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q        <= '0;
      length_q      <= '0;
      cp_normal_q   <= '0;
      cp_long_q     <= '0;
      backoff_q     <= '0;
      grid_offset_q <= '0;
      f0_phase_q    <= '0;
    end else if (!active) begin
      size_q        <= ctl_carrier_cfg.fft_size;
      length_q      <= cfg_length;
      cp_normal_q   <= cfg_cp_normal;
      cp_long_q     <= cfg_cp_long;
      backoff_q     <= cfg_backoff;
      grid_offset_q <= ctl_fram_cfg.grid_offset;
      f0_phase_q    <= ctl_carrier_cfg.f0_phase;
    end
  end

  // Symbol grid
  pxo_fram_grid u_grid (
      .clk                  (clk),
      .rst_n                (rst_n),
      .active               (active),
      .clear                (ctl_dp_clear),
      .length               (length_q),
      .cp_normal            (cp_normal_q),
      .cp_long              (cp_long_q),
      .backoff              (backoff_q),
      .grid_offset          (grid_offset_q),
      .cfg_length           (cfg_length),
      .cfg_cp_long          (cfg_cp_long),
      .cfg_backoff          (cfg_backoff),
      .ctl_fram_slip_advance(ctl_fram_slip_advance),
      .ctl_fram_slip_retard (ctl_fram_slip_retard),
      .ctl_fram_abs_slot    (ctl_fram_abs_slot),
      .trk_fram_grid_valid  (trk_fram_grid_valid),
      .trk_fram_grid        (trk_fram_grid),
      .trk_fram_slip_advance(trk_fram_slip_advance),
      .trk_fram_slip_retard (trk_fram_slip_retard),
      .take                 (take),
      .take_due             (take_due),
      .tag_q                (tag_q),
      .info_q               (info_q),
      .fram_ctl_slot_start  (fram_ctl_slot_start),
      .fram_ctl_slip_done   (fram_ctl_slip_done),
      .fram_trk_sym_valid   (fram_trk_sym_valid),
      .fram_trk_sym         (fram_trk_sym)
  );

  // Carrier phase table
  pxo_fram_phase u_phase (
      .clk      (clk),
      .rst_n    (rst_n),
      .active   (active),
      .size     (size_q),
      .f0_phase (f0_phase_q),
      .rd_parity(info_q.abs_slot[0]),
      .rd_sym   (info_q.sym),
      .rd_factor(factor)
  );

  // Rotation, peak and energy
  pxo_fram_rot u_rot (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .ingress_fram_valid(ingress_fram_valid),
      .ingress_fram_vec  (ingress_fram_vec),
      .take              (take),
      .take_due          (take_due),
      .tag_q             (tag_q),
      .info_q            (info_q),
      .factor            (factor),
      .wr_en             (wr_en),
      .wr_parity         (wr_parity),
      .wr_index          (wr_index),
      .wr_vec            (wr_vec),
      .done_valid        (done_valid),
      .done_parity       (done_parity),
      .done_rotation     (done_rotation),
      .done_meta         (done_meta)
  );

  // Symbol buffer and FFT stream
  pxo_fram_buf u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .clear         (ctl_dp_clear),
      .length        (length_q),
      .wr_en         (wr_en),
      .wr_parity     (wr_parity),
      .wr_index      (wr_index),
      .wr_vec        (wr_vec),
      .done_valid    (done_valid),
      .done_parity   (done_parity),
      .done_rotation (done_rotation),
      .done_meta     (done_meta),
      .fram_fft_valid(fram_fft_valid),
      .fram_fft_beat (fram_fft_beat),
      .fram_fft_meta (fram_fft_meta),
      .stream_busy   (fram_ctl_busy)
  );

endmodule
