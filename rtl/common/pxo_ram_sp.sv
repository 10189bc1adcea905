// One-port RAM

module pxo_ram_sp
  import pxo_mem_pkg::*;
#(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH > 1 ? DEPTH : 2))
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  if (DEPTH * WIDTH <= MACRO_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

`ifdef SYNTHESIS
    // Read with one cycle latency
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem_q[addr];
      end
    end
`else
    localparam int unsigned NOISE_WORDS = (WIDTH + 31) / 32;

    logic read_q;

    function automatic logic [WIDTH-1:0] noise();
      logic [WIDTH-1:0] value;
      value = '0;
      for (int unsigned word = 0; word < NOISE_WORDS; word++) begin
        value = WIDTH'({value, $urandom});
      end
      return value;
    endfunction

    // Read with one cycle latency, and scramble the output after a cycle
    // that was not a read, as the macros do, so that no user relies on the
    // flops holding it.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) begin
        rdata <= mem_q[addr];
      end else if (read_q) begin
        rdata <= noise();
      end
    end
`endif

  end else begin : g_macros

    localparam int unsigned SHAPE = pick_ram(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = shape_info(SHAPE).depth;
    localparam int unsigned MACRO_WIDTH = shape_info(SHAPE).width;
    localparam int unsigned MACRO_ADDR_W = unsigned'($clog2(MACRO_DEPTH));
    localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = unsigned'($clog2(ROWS > 1 ? ROWS : 2));
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] row_q;
    logic [    PADDED_W-1:0] macro_wdata;
    logic [    PADDED_W-1:0] row_rdata   [ROWS];

    // Split the address into row and macro word
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = addr;
      end
      assign row = '0;
    end

    // Pad the word to whole macros
    always_comb begin
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = wdata;
    end

    // Tile rows by depth and columns by width
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        pxo_ram_macro #(
            .SHAPE(SHAPE)
        ) u_macro (
            .clk  (clk),
            .ce   (en && row == ROW_ID),
            .we   (we),
            .addr (macro_addr),
            .wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember the row of each read for the output select
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];

  end

endmodule
