// Memory macro models for gate-level simulation

`timescale 1ns / 1ps

// One-port macro without write mask
module pxo_gate_ram #(
    parameter DEPTH  = 2048,
    parameter WIDTH  = 39,
    parameter ADDR_W = 11
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Write, and lose every word on an unknown enable or address
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read with one cycle of latency. The output is unknown after every cycle that was not a
  // clean read, because the macro does not promise to hold it.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// Register file with one write and one read port
module pxo_gate_rf #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 46,
    parameter ADDR_W = 5
) (
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out
);

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Write the masked bits, and lose every word on an unknown enable or address
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read with one cycle of latency. A read of the word being written and the output after a
  // cycle without a read are unknown.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && (wen_in === 1'b0 || (waddr_in != raddr_in) === 1'b1)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// Platform names and shapes
`define PXO_GATE_RAM_SHAPE(NAME, WORDS, BITS, ABITS) \
module NAME ( \
    input               clk, \
    input               ce_in, \
    input               we_in, \
    input  [ABITS-1:0] addr_in, \
    input  [ BITS-1:0] wd_in, \
    output [ BITS-1:0] rd_out \
); \
  pxo_gate_ram #( \
      .DEPTH (WORDS), \
      .WIDTH (BITS), \
      .ADDR_W(ABITS) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define PXO_GATE_RF_SHAPE(NAME, WORDS, BITS, ABITS) \
module NAME ( \
    input               wclk, \
    input               wen_in, \
    input  [ABITS-1:0] waddr_in, \
    input  [ BITS-1:0] wdata_in, \
    input  [ BITS-1:0] wmask_in, \
    input               rclk, \
    input               ren_in, \
    input  [ABITS-1:0] raddr_in, \
    output [ BITS-1:0] rdata_out \
); \
  pxo_gate_rf #( \
      .DEPTH (WORDS), \
      .WIDTH (BITS), \
      .ADDR_W(ABITS) \
  ) u_model ( \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

`PXO_GATE_RAM_SHAPE(fakeram7_2048x39, 2048, 39, 11)
`PXO_GATE_RAM_SHAPE(fakeram7_256x256, 256, 256, 8)
`PXO_GATE_RAM_SHAPE(fakeram_256x128, 256, 128, 8)
`PXO_GATE_RAM_SHAPE(fakeram_256x64, 256, 64, 8)
`PXO_GATE_RAM_SHAPE(fakeram7_256x34, 256, 34, 8)
`PXO_GATE_RAM_SHAPE(fakeram7_256x32, 256, 32, 8)
`PXO_GATE_RAM_SHAPE(fakeram7_128x64, 128, 64, 7)
`PXO_GATE_RAM_SHAPE(fakeram7_64x256, 64, 256, 6)
`PXO_GATE_RAM_SHAPE(fakeram_512x8, 512, 8, 9)
`PXO_GATE_RAM_SHAPE(fakeram_32x46, 32, 46, 5)
`PXO_GATE_RAM_SHAPE(fakeram7_64x28, 64, 28, 6)
`PXO_GATE_RAM_SHAPE(fakeram7_64x25, 64, 25, 6)
`PXO_GATE_RAM_SHAPE(fakeram_64x22, 64, 22, 6)
`PXO_GATE_RAM_SHAPE(fakeram7_64x21, 64, 21, 6)
`PXO_GATE_RAM_SHAPE(fakeram_64x20, 64, 20, 6)
`PXO_GATE_RF_SHAPE(fakeregfile_128x64, 128, 64, 7)
`PXO_GATE_RF_SHAPE(fakeregfile_64x64, 64, 64, 6)
`PXO_GATE_RF_SHAPE(fakeregfile_32x46, 32, 46, 5)
