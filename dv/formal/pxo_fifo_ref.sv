// Flop FIFO for the control unit proof

module pxo_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    parameter  bit          FLOPS   = 1'b0,
    parameter  bit          MACROS  = 1'b0,
    parameter  bit          FORWARD = 1'b0,
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = unsigned'($clog2(DEPTH > 1 ? DEPTH : 2));
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic                          push;
  logic                          pop;
  logic [COUNT_W-1:0]            count_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [  DEPTH-1:0][WIDTH-1:0] mem_q;

  // The storage form, forwarding included, changes no port cycle
  logic                          unused_form;

  assign unused_form = FLOPS ^ MACROS ^ FORWARD;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign full = count_q == COUNT_W'(DEPTH);
  assign empty = count_q == '0;
  assign count = count_q;
  assign in_ready = !full;
  assign out_valid = !empty;
  assign out_data = mem_q[read_ptr_q];

  // Count, and clear at the next edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Advance the pointers with wrap at DEPTH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == PTR_LAST ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == PTR_LAST ? '0 : read_ptr_q + 1'b1;
      end
    end
  end

  // Store
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[write_ptr_q] <= in_data;
    end
  end

endmodule
