// Ingress skew buffer

module pxo_ingress_skew
  import pxo_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic flush,

    input logic    push_valid,
    input logic    push_ahead,
    input cplx16_t push_sample,

    output logic    head_avail,
    output logic    head_hole,
    output cplx16_t head_sample,
    input  logic    head_step,

    output logic [16:0] occupancy,

    output logic drop,
    output logic overflow
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned HOLE_W = 16;
  localparam logic [HOLE_W-1:0] HOLE_MAX = '1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic    [  DEPTH-1:0][HOLE_W-1:0] holes_q;
  cplx16_t [  DEPTH-1:0]             sample_q;
  logic    [  PTR_W-1:0]             wr_ptr_q;
  logic    [  PTR_W-1:0]             rd_ptr_q;
  logic    [COUNT_W-1:0]             count_q;
  logic    [ HOLE_W-1:0]             tail_holes_q;
  logic    [ HOLE_W-1:0]             head_used_q;
  logic    [ HOLE_W-1:0]             pending_q;
  logic                              drop_q;

  logic                              full;
  logic                              empty;
  logic                              store;
  logic                              discard;
  logic                              record;
  logic                              consume_hole;
  logic                              consume_tail;
  logic                              pop;

  // Classify the transfer of this cycle, discarding a sample too far ahead of the slowest port
  assign full = (count_q == COUNT_W'(DEPTH)) || push_ahead;
  assign empty = (count_q == '0);
  assign store = push_valid && !full;
  assign discard = push_valid && full;
  assign record = discard && (pending_q != HOLE_MAX);
  assign overflow = discard && (pending_q == HOLE_MAX);

  // Present the head item, a hole or a sample
  assign head_avail = !empty || (tail_holes_q != '0);
  assign head_hole = empty || (holes_q[rd_ptr_q] != head_used_q);
  assign head_sample = sample_q[rd_ptr_q];

  // Count the vectors held, stored or pending as holes
  assign occupancy = 17'(count_q) + 17'(pending_q);

  // Consume the head item
  assign consume_hole = head_step && head_hole;
  assign consume_tail = consume_hole && empty;
  assign pop = head_step && !head_hole;

  // Store a sample with the holes before it
  always_ff @(posedge clk) begin
    if (store) begin
      sample_q[wr_ptr_q] <= push_sample;
      holes_q[wr_ptr_q]  <= tail_holes_q - HOLE_W'(consume_tail);
    end
  end

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (store) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + 1'b1;
      end
      if (store != pop) begin
        count_q <= store ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Hole counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_holes_q <= '0;
      head_used_q  <= '0;
      pending_q    <= '0;
    end else if (flush) begin
      tail_holes_q <= '0;
      head_used_q  <= '0;
      pending_q    <= '0;
    end else begin
      if (store) begin
        tail_holes_q <= '0;
      end else if (record || consume_tail) begin
        tail_holes_q <= tail_holes_q + HOLE_W'(record) - HOLE_W'(consume_tail);
      end
      if (pop) begin
        head_used_q <= '0;
      end else if (consume_hole && !empty) begin
        head_used_q <= head_used_q + 1'b1;
      end
      if (record || consume_hole) begin
        pending_q <= pending_q + HOLE_W'(record) - HOLE_W'(consume_hole);
      end
    end
  end

  // Report the discard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= record && !flush;
    end
  end

  assign drop = drop_q;

endmodule
