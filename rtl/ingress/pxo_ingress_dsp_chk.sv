// Ingress NCO and DC checker

module pxo_ingress_dsp_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         active,
    input ingress_cfg_t ctl_ingress_cfg,
    input logic         trk_ingress_nco_own,
    input logic         take_valid,
    input logic         block_first,

    input vec_idx_t         vec_idx_q,
    input logic             load_pending_q,
    input nco_load_t        load_q,
    input logic             load_accept,
    input logic      [31:0] nco_freq_q,

    input cplx16_t [N_ANT-1:0] dc_removed_q
);

  logic     out_of_reset_q;
  logic     load_due;
  logic     block_word;
  vec_idx_t load_ahead;
  logic     unused_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign load_due   = load_pending_q && (load_q.at == vec_idx_q);
  assign block_word = block_first && !trk_ingress_nco_own;
  assign load_ahead = load_q.at - vec_idx_q;
  assign unused_cfg = ctl_ingress_cfg.dc_enable ^ (^ctl_ingress_cfg.gain);

  // Vectors are numbered one by one from enable
  a_vec_idx_step :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active)
      take_valid |=> !active || (vec_idx_q == $past(
      vec_idx_q
  ) + 1'b1));
  a_vec_idx_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active)
      !take_valid |=> !active || (vec_idx_q == $past(
      vec_idx_q
  )));

  // A pending load never names a vector already taken
  a_load_ahead :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active)
      load_accept |=> !active || !load_ahead[VEC_IDX_W-1]);

  // The word in effect follows the load at its vector, else NCO_FREQ at an unowned block start
  a_nco_load_applied :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active)
      take_valid && load_due |=> (nco_freq_q == $past(
      load_q.freq
  )) && !load_pending_q);
  a_nco_block_word :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active)
      take_valid && !load_due && block_word |=> (nco_freq_q == $past(
      ctl_ingress_cfg.nco_freq
  )));
  a_nco_word_held :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active)
      take_valid && !load_due && !block_word |=> (nco_freq_q == $past(
      nco_freq_q
  )));

  // The removed DC value moves by one LSB at most
  cplx16_t [N_ANT-1:0] removed_last_q;

  always_ff @(posedge clk) begin
    removed_last_q <= dc_removed_q;
  end

  for (genvar ant = 0; ant < N_ANT; ant++) begin : g_dc
    logic signed [SAMPLE_W:0] re_change;
    logic signed [SAMPLE_W:0] im_change;

    assign re_change = (SAMPLE_W + 1)'(dc_removed_q[ant].re) -
        (SAMPLE_W + 1)'(removed_last_q[ant].re);
    assign im_change = (SAMPLE_W + 1)'(dc_removed_q[ant].im) -
        (SAMPLE_W + 1)'(removed_last_q[ant].im);

    a_dc_step :
    assert property (@(posedge clk) disable iff (!out_of_reset_q || !active) $past(
        active
    ) |-> (re_change >= -1) && (re_change <= 1) && (im_change >= -1) && (im_change <= 1));
  end

endmodule
