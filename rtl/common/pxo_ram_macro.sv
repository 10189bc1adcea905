// One-port macro or its model

module pxo_ram_macro
  import pxo_mem_pkg::*;
#(
    parameter  int unsigned SHAPE  = RAM_2048X39,
    localparam int unsigned DEPTH  = shape_info(SHAPE).depth,
    localparam int unsigned WIDTH  = shape_info(SHAPE).width,
    localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH))
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  // Instantiate the platform macro
  if (SHAPE == RAM_2048X39) begin : g_m2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_256X256) begin : g_m256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_256X128) begin : g_m256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_256X64) begin : g_m256x64
    fakeram_256x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_256X34) begin : g_m256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_256X32) begin : g_m256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_128X64) begin : g_m128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_64X256) begin : g_m64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_512X8) begin : g_m512x8
    fakeram_512x8 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_32X46) begin : g_m32x46
    fakeram_32x46 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_64X28) begin : g_m64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_64X25) begin : g_m64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_64X22) begin : g_m64x22
    fakeram_64x22 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_64X21) begin : g_m64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (SHAPE == RAM_64X20) begin : g_m64x20
    fakeram_64x20 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_no_shape
    $error("pxo_ram_macro: SHAPE %0d is not a one-port macro", SHAPE);
  end

`else

  localparam int unsigned NOISE_WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem_q  [DEPTH];
  logic             read_q;

  // Draw random bits for outputs that carry no data
  function automatic logic [WIDTH-1:0] noise();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned word = 0; word < NOISE_WORDS; word++) begin
      value = WIDTH'({value, $urandom});
    end
    return value;
  endfunction

  // Model the macro: write, or read with one cycle latency
  always_ff @(posedge clk) begin
    if (ce && we) begin
      mem_q[addr] <= wdata;
    end
  end

  // Scramble the output after any cycle that was not a read, because the
  // macro does not promise to hold it.
  always_ff @(posedge clk) begin
    read_q <= ce && !we;
    if (ce && !we) begin
      rdata <= mem_q[addr];
    end else if (read_q) begin
      rdata <= noise();
    end
  end

`endif

endmodule
