// FIFO checker

module pxo_fifo_chk
  import pxo_mem_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    parameter  bit          FLOPS   = 1'b0,
    parameter  bit          MACROS  = 1'b0,
    parameter  bit          FORWARD = 1'b0,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // Entries reach the output at once from flops or with forwarding, or within
  // three cycles through the register file and its fetch buffer.
  localparam bit IN_FLOPS = FLOPS || (!MACROS && DEPTH * WIDTH <= MACRO_BITS_MAX);
  localparam int unsigned OUT_LATENCY = IN_FLOPS || FORWARD ? 0 : 3;

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] expected     [$];
  int               count_next_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Check the output side's own handshake. A clear may withdraw the head, so
  // no handshake rule starts in a clear cycle.
  pxo_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n && !clear),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // Keep the count and flags consistent
  if (2 ** COUNT_W - 1 != DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
    else $error("count %0d above depth %0d", count, DEPTH);
  end

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)))
  else $error("full flag disagrees with count %0d", count);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("empty flag disagrees with count %0d", count);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !in_ready)
  else $error("ready while full");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !full |-> in_ready)
  else $error("not ready while there is room");

  // Apply the reset rule from the second edge in reset
  bit reset_edge_seen;

  pxo_reset_edge_chk u_reset_edge (
      .clk            (clk),
      .rst_n          (rst_n),
      .reset_edge_seen(reset_edge_seen)
  );

  // Accept and offer nothing in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !in_ready && !out_valid)
  else $error("handshake open in reset");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid)
  else $error("valid while empty");

  always_ff @(posedge clk) begin
    count_next_q <= clear ? 0 : int'(count) + int'(push) - int'(pop);
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 int'(count) == count_next_q)
  else $error("count moved by other than push minus pop, or kept entries over a clear");

  a_output_progress :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   !empty |-> ##[0:OUT_LATENCY] out_valid)
  else $error("entry did not reach the output within %0d cycles", OUT_LATENCY);

  // Empty at once on a clear
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty && !out_valid)
  else $error("entries left after a clear");

  // Compare the output with the order of pushes, and forget every entry on a
  // clear after checking the pop of its cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop) begin
        if (expected.size() == 0) begin
          $error("pop with no entry pushed");
        end else begin
          a_data_order :
          assert (out_data == expected[0])
          else $error("out_data %h, expected %h", out_data, expected[0]);
          void'(expected.pop_front());
        end
      end
      if (clear) begin
        expected.delete();
      end else if (push) begin
        expected.push_back(in_data);
      end
    end
  end

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expected.size())
  else $error("count %0d, %0d entries pushed and not popped", count, expected.size());

  // See the FIFO fill and drain
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && pop);

  c_clear_full :
  cover property (@(posedge clk) disable iff (!rst_n) clear && full);

  c_clear_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) clear && push && pop);

endmodule
