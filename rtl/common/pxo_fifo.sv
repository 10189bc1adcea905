// Synchronous FIFO

module pxo_fifo
  import pxo_mem_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    // Keep the entries in flops at any size, so that an entry is at the
    // output in the cycle after its push
    parameter  bit          FLOPS   = 1'b0,
    // Keep the entries in register-file macros at any size
    parameter  bit          MACROS  = 1'b0,
    // In the register-file form, write a push straight into the output buffer
    // while nothing older waits in the register file, so that an entry is at
    // the output in the cycle after its push, as with flops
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
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic               read_step;
  logic               write_step;
  logic               live_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Count every entry, including those still on their way to the output.
  // A clear empties the FIFO at the next edge and drops the push of its cycle.
  // It leaves in_ready and out_valid alone, so a pop in that cycle still takes
  // the head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign full  = count_q == COUNT_FULL;
  assign empty = count_q == '0;
  assign count = count_q;

  // Accept nothing until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign in_ready = live_q && !full;

  // Advance the pointers with wrap at DEPTH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (clear) begin
      write_ptr_q <= '0;
    end else if (write_step) begin
      write_ptr_q <= write_ptr_q == PTR_LAST ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (clear) begin
      read_ptr_q <= '0;
    end else if (read_step) begin
      read_ptr_q <= read_ptr_q == PTR_LAST ? '0 : read_ptr_q + 1'b1;
    end
  end

  if (FLOPS || (!MACROS && DEPTH * WIDTH <= MACRO_BITS_MAX)) begin : g_flops

    // Use a packed array, so that synthesis builds flops and no memory
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;

    // Store and show the oldest entry
    always_ff @(posedge clk) begin
      if (push) begin
        mem_q[write_ptr_q] <= in_data;
      end
    end

    assign write_step = push;
    assign read_step  = pop;
    assign out_valid  = !empty;
    assign out_data   = mem_q[read_ptr_q];

  end else begin : g_rf

    localparam int unsigned BUFFER_DEPTH = 3;
    localparam logic [1:0] BUFFER_LAST = 2'(BUFFER_DEPTH - 1);
    localparam logic [2:0] BUFFER_FULL = 3'(BUFFER_DEPTH);

    logic [COUNT_W-1:0] stored_q;
    logic               fetch;
    logic               fetch_q;
    logic               store_push;
    logic               direct;
    logic [        1:0] buffer_count_q;
    logic [        1:0] buffer_write_q;
    logic [        1:0] buffer_direct;
    logic [        1:0] buffer_read_q;
    logic [  WIDTH-1:0] buffer_q       [BUFFER_DEPTH];
    logic [  WIDTH-1:0] store_rdata;

    pxo_rf_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MACROS(1'b1)
    ) u_store (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (store_push),
        .waddr(write_ptr_q),
        .wdata(in_data),
        .re   (fetch),
        .raddr(read_ptr_q),
        .rdata(store_rdata)
    );

    // Fetch ahead into a three-entry buffer. Counting the fetch in flight
    // keeps out_ready off the register-file enable and still allows one
    // entry per cycle.
    assign fetch = stored_q != '0 && {1'b0, buffer_count_q} + {2'b0, fetch_q} < BUFFER_FULL;
    assign read_step = fetch;

    // A forwarded push lands behind the fetch in flight, in the same cycle
    if (FORWARD) begin : g_forward
      assign direct = push && stored_q == '0 &&
          {1'b0, buffer_count_q} + {2'b0, fetch_q} < BUFFER_FULL;
    end else begin : g_no_forward
      assign direct = 1'b0;
    end

    assign store_push = push && !direct;
    assign write_step = store_push;
    assign buffer_direct = !fetch_q ? buffer_write_q :
        buffer_write_q == BUFFER_LAST ? '0 : buffer_write_q + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q <= '0;
        fetch_q  <= 1'b0;
      end else if (clear) begin
        stored_q <= '0;
        fetch_q  <= 1'b0;
      end else begin
        fetch_q <= fetch;
        if (store_push != fetch) begin
          stored_q <= store_push ? stored_q + 1'b1 : stored_q - 1'b1;
        end
      end
    end

    // Keep fetched and forwarded entries in order, and drop a fetch in flight
    // on a clear
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_count_q <= '0;
        buffer_write_q <= '0;
        buffer_read_q  <= '0;
      end else if (clear) begin
        buffer_count_q <= '0;
        buffer_write_q <= '0;
        buffer_read_q  <= '0;
      end else begin
        buffer_count_q <= buffer_count_q + 2'(fetch_q) + 2'(direct) - 2'(pop);
        if (direct) begin
          buffer_write_q <= buffer_direct == BUFFER_LAST ? '0 : buffer_direct + 1'b1;
        end else if (fetch_q) begin
          buffer_write_q <= buffer_direct;
        end
        if (pop) begin
          buffer_read_q <= buffer_read_q == BUFFER_LAST ? '0 : buffer_read_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (fetch_q) begin
        buffer_q[buffer_write_q] <= store_rdata;
      end
      if (direct) begin
        buffer_q[buffer_direct] <= in_data;
      end
    end

    assign out_valid = buffer_count_q != '0;
    assign out_data  = buffer_q[buffer_read_q];

  end

endmodule
