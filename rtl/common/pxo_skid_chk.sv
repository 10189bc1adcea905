// Skid buffer checker

module pxo_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] expected[$];

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Check the output side's own handshake
  pxo_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // Hold at most two words and show the oldest
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) expected.size() <= 2)
  else $error("%0d words held", expected.size());

  a_no_ready_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> expected.size() < 2)
  else $error("in_ready with %0d words held", expected.size());

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && expected.size() < 2 |-> in_ready)
  else $error("not ready with %0d words held", expected.size());

  // Accept and offer nothing in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("handshake open in reset");

  a_valid_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (expected.size() > 0))
  else $error("out_valid %b with %0d words held", out_valid, expected.size());

  // Compare the output with the order of pushes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && expected.size() > 0) begin
        a_data_order :
        assert (out_data == expected[0])
        else $error("out_data %h, expected %h", out_data, expected[0]);
        void'(expected.pop_front());
      end
      if (push) begin
        expected.push_back(in_data);
      end
    end
  end

  // See the skid register used
  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) !in_ready && out_valid && out_ready);

endmodule
