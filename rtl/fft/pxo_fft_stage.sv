// FFT butterfly stage

module pxo_fft_stage
  import pxo_pkg::*;
  import pxo_fft_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    localparam int unsigned IN_STAGE_W = stage_width(STAGE) - 1,
    localparam int unsigned OUT_STAGE_W = stage_width(STAGE)
) (
    input logic clk,
    input logic rst_n,

    input logic             clear,
    // The last stage has no commutator, so it leaves the size unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BIN_W-1:0] half_last,
    /* verilator lint_on UNUSEDSIGNAL */

    input fft_ctl_t                       in_ctl,
    input logic     [1:0][IN_STAGE_W-1:0] in_re,
    input logic     [1:0][IN_STAGE_W-1:0] in_im,

    output fft_ctl_t                        out_ctl,
    output logic     [1:0][OUT_STAGE_W-1:0] out_re,
    output logic     [1:0][OUT_STAGE_W-1:0] out_im
);

  localparam bit TRIVIAL = (STAGE % 2) == 1;
  localparam bit TWIDDLE = !TRIVIAL && (STAGE < STAGES);
  localparam bit COMMUTE = STAGE < STAGES;
  localparam int unsigned W = OUT_STAGE_W;

  typedef logic signed [W-1:0] comp_t;
  typedef logic signed [TW_W-1:0] tw_t;

  logic           rotate_j;
  comp_t    [1:0] bf_re;
  comp_t    [1:0] bf_im;
  comp_t    [1:0] bf_re_q;
  comp_t    [1:0] bf_im_q;
  fft_ctl_t       bf_ctl_q;
  comp_t    [1:0] rot_re;
  comp_t    [1:0] rot_im;
  fft_ctl_t       rot_ctl;

  // Multiply the difference by -j in the second half of each block
  if (TRIVIAL) begin : g_trivial
    assign rotate_j = in_ctl.idx[STAGES-1-STAGE];
  end else begin : g_plain
    assign rotate_j = 1'b0;
  end

  // Add and subtract the lane pair
  always_comb begin
    bf_re[0] = comp_t'($signed(in_re[0])) + comp_t'($signed(in_re[1]));
    bf_im[0] = comp_t'($signed(in_im[0])) + comp_t'($signed(in_im[1]));
    if (rotate_j) begin
      bf_re[1] = comp_t'($signed(in_im[0])) - comp_t'($signed(in_im[1]));
      bf_im[1] = comp_t'($signed(in_re[1])) - comp_t'($signed(in_re[0]));
    end else begin
      bf_re[1] = comp_t'($signed(in_re[0])) - comp_t'($signed(in_re[1]));
      bf_im[1] = comp_t'($signed(in_im[0])) - comp_t'($signed(in_im[1]));
    end
  end

  always_ff @(posedge clk) begin
    if (in_ctl.valid) begin
      bf_re_q <= bf_re;
      bf_im_q <= bf_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_ctl_q <= '0;
    end else if (clear) begin
      bf_ctl_q <= '0;
    end else if (in_ctl.valid) begin
      bf_ctl_q <= in_ctl;
    end else begin
      bf_ctl_q.valid <= 1'b0;
    end
  end

  if (TWIDDLE) begin : g_twiddle
    localparam int unsigned J_W = STAGES - STAGE;
    localparam int unsigned TW_STEP = STAGE - 2;

    logic     [     J_W-1:0]      j;
    logic                         k1;
    logic     [TW_EXP_W-1:0]      exp_upper;
    logic     [TW_EXP_W-1:0]      exp_lower;
    tw_t      [         1:0]      tw_re;
    tw_t      [         1:0]      tw_im;
    comp_t    [         1:0][1:0] wait_re_q;
    comp_t    [         1:0][1:0] wait_im_q;
    fft_ctl_t [         1:0]      wait_ctl_q;
    fft_ctl_t                     mul_ctl_q;
    fft_ctl_t                     add_ctl_q;

    // Index the twiddles of this beat
    assign j = in_ctl.idx[J_W-1:0];
    assign k1 = in_ctl.idx[J_W];
    assign exp_upper = k1 ? TW_EXP_W'(j) << TW_STEP : '0;
    assign exp_lower = (TW_EXP_W'({j, 1'b0}) + (k1 ? TW_EXP_W'(j) : '0)) << TW_STEP;

    pxo_fft_twiddle u_twiddle_upper (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .valid   (in_ctl.valid),
        .exponent(exp_upper),
        .tw_re   (tw_re[0]),
        .tw_im   (tw_im[0])
    );

    pxo_fft_twiddle u_twiddle_lower (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .valid   (in_ctl.valid),
        .exponent(exp_lower),
        .tw_re   (tw_re[1]),
        .tw_im   (tw_im[1])
    );

    // Wait for the twiddle lookup
    always_ff @(posedge clk) begin
      if (bf_ctl_q.valid) begin
        wait_re_q[0] <= bf_re_q;
        wait_im_q[0] <= bf_im_q;
      end
      if (wait_ctl_q[0].valid) begin
        wait_re_q[1] <= wait_re_q[0];
        wait_im_q[1] <= wait_im_q[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_ctl_q <= '0;
        mul_ctl_q  <= '0;
        add_ctl_q  <= '0;
      end else if (clear) begin
        wait_ctl_q <= '0;
        mul_ctl_q  <= '0;
        add_ctl_q  <= '0;
      end else begin
        if (bf_ctl_q.valid) begin
          wait_ctl_q[0] <= bf_ctl_q;
        end else begin
          wait_ctl_q[0].valid <= 1'b0;
        end
        if (wait_ctl_q[0].valid) begin
          wait_ctl_q[1] <= wait_ctl_q[0];
        end else begin
          wait_ctl_q[1].valid <= 1'b0;
        end
        if (wait_ctl_q[1].valid) begin
          mul_ctl_q <= wait_ctl_q[1];
        end else begin
          mul_ctl_q.valid <= 1'b0;
        end
        if (mul_ctl_q.valid) begin
          add_ctl_q <= mul_ctl_q;
        end else begin
          add_ctl_q.valid <= 1'b0;
        end
      end
    end

    // Rotate both lanes
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      pxo_fft_rotate #(
          .WIDTH(W)
      ) u_rotate (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid_mul(wait_ctl_q[1].valid),
          .z_re     (wait_re_q[1][lane]),
          .z_im     (wait_im_q[1][lane]),
          .tw_re    (tw_re[lane]),
          .tw_im    (tw_im[lane]),
          .rot_re   (rot_re[lane]),
          .rot_im   (rot_im[lane])
      );
    end

    assign rot_ctl = add_ctl_q;
  end else begin : g_direct
    assign rot_re  = bf_re_q;
    assign rot_im  = bf_im_q;
    assign rot_ctl = bf_ctl_q;
  end

  if (COMMUTE) begin : g_commute
    localparam int unsigned DEPTH = stage_delay(STAGE);
    localparam bit USE_RAM = DEPTH >= RAM_MIN_DELAY;

    logic     [2*W-1:0] lower_delayed;
    logic     [2*W-1:0] upper_switched;
    logic     [2*W-1:0] lower_switched;
    logic     [2*W-1:0] upper_delayed;
    logic               swap_lanes;
    fft_ctl_t           commute_ctl;

    // Cross the lanes in the second half of each block
    assign swap_lanes = rot_ctl.valid && rot_ctl.idx[STAGES-1-STAGE];
    assign upper_switched = swap_lanes ? lower_delayed : {rot_im[0], rot_re[0]};
    assign lower_switched = swap_lanes ? {rot_im[0], rot_re[0]} : lower_delayed;

    // Delay the lower lane ahead of the switch and the upper lane behind it. Both lines have
    // the same delay, so they share one line of double width. The switch feeds the line from
    // its registered output, so the sharing closes no combinational loop.
    pxo_fft_delay #(
        .WIDTH  (4 * W),
        .DEPTH  (DEPTH),
        .USE_RAM(USE_RAM)
    ) u_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .line_in ({upper_switched, rot_im[1], rot_re[1]}),
        .line_out({upper_delayed, lower_delayed})
    );

    pxo_fft_run_delay #(
        .DELAY(DEPTH)
    ) u_run_delay (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .half_last(half_last),
        .in_ctl   (rot_ctl),
        .out_ctl  (commute_ctl)
    );

    // Register the pair for the next stage
    always_ff @(posedge clk) begin
      if (commute_ctl.valid) begin
        out_re <= {lower_switched[W-1:0], upper_delayed[W-1:0]};
        out_im <= {lower_switched[2*W-1:W], upper_delayed[2*W-1:W]};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_ctl <= '0;
      end else if (clear) begin
        out_ctl <= '0;
      end else if (commute_ctl.valid) begin
        out_ctl <= commute_ctl;
      end else begin
        out_ctl.valid <= 1'b0;
      end
    end
  end else begin : g_last
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign out_re[lane] = $unsigned(rot_re[lane]);
      assign out_im[lane] = $unsigned(rot_im[lane]);
    end
    assign out_ctl = rot_ctl;
  end

endmodule
