// Register file with one read and one write port

module pxo_rf_1r1w
  import pxo_mem_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    // Use macros at any size
    parameter  bit          MACROS = 1'b0,
    localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH > 1 ? DEPTH : 2))
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  if (!MACROS && DEPTH * WIDTH <= MACRO_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write
    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

`ifdef SYNTHESIS
    // Read the word as it was before this cycle's write
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem_q[raddr];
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

    // Read the word as it was before this cycle's write, and scramble the
    // output after a cycle without a read, as the macros do.
    always_ff @(posedge clk) begin
      read_q <= re;
      if (re) begin
        rdata <= mem_q[raddr];
      end else if (read_q) begin
        rdata <= noise();
      end
    end
`endif

  end else begin : g_macros

    localparam int unsigned SHAPE = pick_rf(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = shape_info(SHAPE).depth;
    localparam int unsigned MACRO_WIDTH = shape_info(SHAPE).width;
    localparam int unsigned MACRO_ADDR_W = unsigned'($clog2(MACRO_DEPTH));
    localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = unsigned'($clog2(ROWS > 1 ? ROWS : 2));
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic                    pending_q;
    logic [      ADDR_W-1:0] pending_addr_q;
    logic [       WIDTH-1:0] pending_data_q;
    logic [       WIDTH-1:0] bypass_data_q;
    logic                    bypass_q;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] read_row_q;
    logic [    PADDED_W-1:0] macro_wdata;
    logic [    PADDED_W-1:0] row_rdata      [ROWS];

    // Hold each write for a cycle, so that a read of the word being written
    // sees the old value and the macro never reads and writes one word at once.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= 1'b0;
      end else begin
        pending_q <= we;
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        pending_addr_q <= waddr;
        pending_data_q <= wdata;
      end
    end

    // Serve a read of the held word from the hold register
    always_ff @(posedge clk) begin
      if (re) begin
        bypass_q <= pending_q && pending_addr_q == raddr;
        bypass_data_q <= pending_data_q;
        read_row_q <= read_row;
      end
    end

    // Split the addresses into row and macro word
    if (ROWS > 1) begin : g_rows
      assign macro_waddr = pending_addr_q[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign write_row = pending_addr_q[ADDR_W-1:MACRO_ADDR_W];
      assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      always_comb begin
        macro_waddr = '0;
        macro_raddr = '0;
        macro_waddr[ADDR_W-1:0] = pending_addr_q;
        macro_raddr[ADDR_W-1:0] = raddr;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Pad the word to whole macros
    always_comb begin
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = pending_data_q;
    end

    // Tile rows by depth and columns by width
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        pxo_rf_macro #(
            .SHAPE(SHAPE)
        ) u_macro (
            .clk  (clk),
            .we   (pending_q && write_row == ROW_ID),
            .waddr(macro_waddr),
            .wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .re   (re && read_row == ROW_ID),
            .raddr(macro_raddr),
            .rdata(row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = bypass_q ? bypass_data_q : row_rdata[read_row_q][WIDTH-1:0];

  end

endmodule
