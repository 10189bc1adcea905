// FFT checker

module pxo_fft_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta,

    input logic          fft_reb_valid,
    input fft_reb_beat_t fft_reb_beat,
    input logic          fft_reb_done_valid,
    input fft_reb_done_t fft_reb_done
);

  logic [BIN_W-1:0] half_last;
  logic [  BIN_W:0] in_count_q;
  logic             in_busy;
  logic             unused_fields;

  assign half_last = BIN_W'((pxo_fft_len(ctl_carrier_cfg.fft_size) >> 1) - 13'd1);
  assign in_busy = in_count_q != '0;

  // Fields with no rule here
  assign unused_fields = ^{ctl_carrier_cfg, fram_fft_beat.sample, fft_reb_beat, fft_reb_done};

  // Count input beats of the open antenna
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q <= '0;
    end else if (ctl_dp_clear) begin
      in_count_q <= '0;
    end else if (fram_fft_valid) begin
      in_count_q <= fram_fft_beat.last ? '0 : in_count_q + 1'b1;
    end
  end

  // Input beats of an antenna are consecutive
  property p_in_no_gap;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) in_busy |-> fram_fft_valid;
  endproperty
  a_in_no_gap :
  assume property (p_in_no_gap);

  // First and last mark the antenna boundaries
  property p_in_first;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fram_fft_valid |-> (fram_fft_beat.first == !in_busy)
                      && (fram_fft_beat.last == (in_count_q == {1'b0, half_last}));
  endproperty
  a_in_first :
  assume property (p_in_first);

  // Size and metadata hold while an antenna streams in
  property p_in_stable;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) in_busy |-> $stable(
        ctl_carrier_cfg.fft_size
    ) && $stable(
        fram_fft_meta
    ) && $stable(
        fram_fft_beat.ant
    );
  endproperty
  a_in_stable :
  assume property (p_in_stable);

  // Done is a single-cycle pulse after a beat
  property p_done_after_beat;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear) fft_reb_done_valid |-> $past(
        fft_reb_valid
    ) && !$past(
        fft_reb_done_valid
    ) && ($past(
        fft_reb_beat.ant
    ) == ANT_W'(N_ANT - 1)) && ($past(
        fft_reb_beat.exponent
    ) == fft_reb_done.exponent);
  endproperty
  a_done_after_beat :
  assert property (p_done_after_beat);

  // Output bins stay inside the transform
  property p_out_bin;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      fft_reb_valid |-> fft_reb_beat.bin <= half_last;
  endproperty
  a_out_bin :
  assert property (p_out_bin);

endmodule
