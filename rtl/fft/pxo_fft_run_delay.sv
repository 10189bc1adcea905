// FFT control delay

module pxo_fft_run_delay
  import pxo_pkg::*;
  import pxo_fft_pkg::*;
#(
    parameter int unsigned DELAY = 2
) (
    input logic clk,
    input logic rst_n,

    input logic             clear,
    // A one-cycle delay copies the control, so it leaves the size unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BIN_W-1:0] half_last,
    /* verilator lint_on UNUSEDSIGNAL */

    input  fft_ctl_t in_ctl,
    output fft_ctl_t out_ctl
);

  // The one-cycle form uses these only for its checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic start;
  logic pend_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mark the first beat of each antenna
  assign start = in_ctl.valid && (in_ctl.idx == '0);

  if (DELAY == 1) begin : g_reg
    assign pend_q = 1'b0;

    // Delay by one register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_ctl <= '0;
      end else if (clear) begin
        out_ctl <= '0;
      end else if (in_ctl.valid) begin
        out_ctl <= in_ctl;
      end else begin
        out_ctl.valid <= 1'b0;
      end
    end
  end else begin : g_timer
    localparam int unsigned COUNT_W = (DELAY > 2) ? $clog2(DELAY - 1) : 1;

    logic               fire;
    logic [COUNT_W-1:0] pend_count_q;
    logic [  ANT_W-1:0] pend_ant_q;
    logic               pend_tag_q;

    // Time the start of the next antenna
    assign fire = pend_q && (pend_count_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_q       <= 1'b0;
        pend_count_q <= '0;
        pend_ant_q   <= '0;
        pend_tag_q   <= 1'b0;
      end else if (clear) begin
        pend_q       <= 1'b0;
        pend_count_q <= '0;
        pend_ant_q   <= '0;
        pend_tag_q   <= 1'b0;
      end else if (start) begin
        pend_q       <= 1'b1;
        pend_count_q <= COUNT_W'(DELAY - 2);
        pend_ant_q   <= in_ctl.ant;
        pend_tag_q   <= in_ctl.tag;
      end else if (fire) begin
        pend_q <= 1'b0;
      end else if (pend_q) begin
        pend_count_q <= pend_count_q - 1'b1;
      end
    end

    // Replay the antenna's run of beats
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_ctl <= '0;
      end else if (clear) begin
        out_ctl <= '0;
      end else if (fire) begin
        out_ctl.valid <= 1'b1;
        out_ctl.idx   <= '0;
        out_ctl.ant   <= pend_ant_q;
        out_ctl.tag   <= pend_tag_q;
      end else if (out_ctl.valid) begin
        out_ctl.valid <= out_ctl.idx != half_last;
        out_ctl.idx   <= out_ctl.idx + 1'b1;
      end
    end
  end

endmodule
