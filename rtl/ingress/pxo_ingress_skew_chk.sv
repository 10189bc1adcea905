// Ingress skew buffer checker

module pxo_ingress_skew_chk #(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic flush,
    input logic push_valid,
    input logic push_ahead,
    input logic head_avail,
    input logic head_step,
    input logic drop,
    input logic overflow,

    input logic [$clog2(DEPTH)-1:0]       wr_ptr_q,
    input logic [$clog2(DEPTH)-1:0]       rd_ptr_q,
    input logic [  $clog2(DEPTH):0]       count_q,
    input logic [             15:0]       tail_holes_q,
    input logic [             15:0]       head_used_q,
    input logic [             15:0]       pending_q,
    input logic [        DEPTH-1:0][15:0] holes_q
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SUM_W = 16 + PTR_W + 1;

  logic [SUM_W-1:0] hole_sum;

  logic out_of_reset_q;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Add the holes of every stored entry and the tail
  always_comb begin
    hole_sum = SUM_W'(tail_holes_q) - SUM_W'(head_used_q);
    for (int unsigned offset = 0; offset < DEPTH; offset++) begin
      if (offset < count_q) begin
        hole_sum += SUM_W'(holes_q[(32'(rd_ptr_q)+offset)%DEPTH]);
      end
    end
  end

  // Occupancy stays within the buffer
  a_count_range :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) count_q <= (PTR_W + 1)'(DEPTH));
  a_count_pointers :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      ((32'(wr_ptr_q) + DEPTH - 32'(rd_ptr_q)) % DEPTH) == (32'(count_q) % DEPTH));
  a_pointer_range :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      (32'(wr_ptr_q) < DEPTH) && (32'(rd_ptr_q) < DEPTH));

  // Pending holes match the holes held in the entries and the tail
  a_pending_total :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) SUM_W'(pending_q) == hole_sum);
  a_tail_empty :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) (count_q == '0) |-> (head_used_q == '0));

  // The head is consumed only when present
  a_step_avail :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) head_step |-> head_avail);

  // A drop is reported for every discard that was recorded
  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      push_valid && ((count_q == (PTR_W + 1)'(DEPTH)) || push_ahead) && !overflow && !flush |=>
      drop);
  a_drop_cause :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) drop |-> $past(
      push_valid && ((count_q == (PTR_W + 1)'(DEPTH)) || push_ahead)
  ));

endmodule
