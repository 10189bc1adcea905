// Ingress vector alignment

module pxo_ingress_align
  import pxo_pkg::*;
#(
    parameter int unsigned SKEW_DEPTH   = 16,
    parameter int unsigned BUFFER_DEPTH = 20
) (
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_enable,
    input logic ctl_dp_clear,

    input  logic [N_ANT-1:0]                 s_axis_ant_tvalid,
    output logic [N_ANT-1:0]                 s_axis_ant_tready,
    input  logic [N_ANT-1:0][2*SAMPLE_W-1:0] s_axis_ant_tdata,

    input  logic     take_slot,
    output logic     take_valid,
    output ant_vec_t take_vec,
    output logic     align_active,
    output logic     align_active_q,

    output logic [N_ANT-1:0] ingress_ctl_drop,
    output logic             ingress_ctl_align_lost
);

  logic                      ready_q;
  logic                      lost_q;
  logic                      align_lost_q;
  logic                      flush;
  logic    [N_ANT-1:0]       in_valid_q;
  cplx16_t [N_ANT-1:0]       in_sample_q;
  logic    [N_ANT-1:0]       skew_drop;
  logic    [N_ANT-1:0]       push_valid;
  logic    [N_ANT-1:0]       head_avail;
  logic    [N_ANT-1:0]       head_hole;
  logic    [N_ANT-1:0]       overflow;
  logic                      all_avail;
  logic                      any_hole;
  logic                      step;

  logic    [N_ANT-1:0][16:0] occupancy;
  logic    [N_ANT-1:0][17:0] received;
  logic    [      1:0][17:0] received_pair;
  logic    [     17:0]       received_min;
  logic    [N_ANT-1:0]       push_ahead;

  // Accept on every port once out of reset, except while clearing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_axis_ant_tready = {N_ANT{ready_q && !ctl_dp_clear}};

  // Keep samples only while enabled and aligned
  assign align_active = ctl_dp_enable && !ctl_dp_clear && !lost_q;

  // Register the accepted samples and the enable. The enable and clear inputs arrive late in
  // the cycle and would otherwise reach every buffer flop, so the buffers run a cycle behind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q     <= '0;
      align_active_q <= 1'b0;
    end else begin
      in_valid_q     <= s_axis_ant_tvalid & s_axis_ant_tready & {N_ANT{align_active}};
      align_active_q <= align_active;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned ant = 0; ant < N_ANT; ant++) begin
      if (s_axis_ant_tvalid[ant]) begin
        in_sample_q[ant] <= s_axis_ant_tdata[ant];
      end
    end
  end

  assign flush = !align_active_q;
  assign push_valid = in_valid_q & {N_ANT{align_active_q}};

  // Find the slowest port, counting the samples accepted in this cycle
  always_comb begin
    for (int unsigned ant = 0; ant < N_ANT; ant++) begin
      received[ant] = 18'(occupancy[ant]) + 18'(push_valid[ant]);
    end
    for (int unsigned pair = 0; pair < 2; pair++) begin
      received_pair[pair] = (received[2*pair] < received[2*pair+1]) ? received[2*pair] :
          received[2*pair+1];
    end
    received_min = (received_pair[0] < received_pair[1]) ? received_pair[0] : received_pair[1];
  end

  // Discard a sample that would put its port more than SKEW_DEPTH samples ahead of the slowest
  for (genvar ant = 0; ant < N_ANT; ant++) begin : g_ahead
    assign push_ahead[ant] = (18'(occupancy[ant]) >= received_min + 18'(SKEW_DEPTH));
  end

  // Skew buffers, with room for the complete vectors that wait for an output slot
  for (genvar ant = 0; ant < N_ANT; ant++) begin : g_skew
    pxo_ingress_skew #(
        .DEPTH(BUFFER_DEPTH)
    ) u_skew (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .push_valid (push_valid[ant]),
        .push_ahead (push_ahead[ant]),
        .push_sample(in_sample_q[ant]),
        .head_avail (head_avail[ant]),
        .head_hole  (head_hole[ant]),
        .head_sample(take_vec[ant]),
        .head_step  (step),
        .occupancy  (occupancy[ant]),
        .drop       (skew_drop[ant]),
        .overflow   (overflow[ant])
    );
  end

  // Step when every port has an item, holes at once and samples in an output slot
  assign all_avail = &head_avail;
  assign any_hole = |head_hole;
  assign take_valid = align_active_q && all_avail && !any_hole && take_slot;
  assign step = align_active_q && all_avail && (any_hole || take_slot);

  // Report discards only of cycles in which the datapath stayed enabled
  assign ingress_ctl_drop = skew_drop & {N_ANT{align_active_q}};

  // Lose alignment on a discard count overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q       <= 1'b0;
      align_lost_q <= 1'b0;
    end else begin
      align_lost_q <= align_active && (|overflow);
      if (!ctl_dp_enable || ctl_dp_clear) begin
        lost_q <= 1'b0;
      end else if (|overflow) begin
        lost_q <= 1'b1;
      end
    end
  end

  assign ingress_ctl_align_lost = align_lost_q;

endmodule
