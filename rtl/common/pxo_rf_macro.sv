// Register-file macro or its model

module pxo_rf_macro
  import pxo_mem_pkg::*;
#(
    parameter  int unsigned SHAPE  = RF_128X64,
    localparam int unsigned DEPTH  = shape_info(SHAPE).depth,
    localparam int unsigned WIDTH  = shape_info(SHAPE).width,
    localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH))
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  // Instantiate the platform macro with every write-mask bit set
  if (SHAPE == RF_128X64) begin : g_rf128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata)
    );
  end else if (SHAPE == RF_64X64) begin : g_rf64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata)
    );
  end else if (SHAPE == RF_32X46) begin : g_rf32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata)
    );
  end else begin : g_no_shape
    $error("pxo_rf_macro: SHAPE %0d is not a register-file macro", SHAPE);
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

  // Model the write port
  always_ff @(posedge clk) begin
    if (we) begin
      mem_q[waddr] <= wdata;
    end
  end

  // Model the read port, scrambling a read of the word being written
  always_ff @(posedge clk) begin
    read_q <= re;
    if (re && !(we && waddr == raddr)) begin
      rdata <= mem_q[raddr];
    end else if (re || read_q) begin
      rdata <= noise();
    end
  end

`endif

endmodule
