// Platform macro names over the project's macro models

`define PXO_GATE_RAM_SHAPE(NAME, SHAPE_ID) \
module NAME \
  import pxo_mem_pkg::*; \
( \
    input  logic                                           clk, \
    input  logic                                           ce_in, \
    input  logic                                           we_in, \
    input  logic [$clog2(shape_info(SHAPE_ID).depth)-1:0] addr_in, \
    input  logic [       shape_info(SHAPE_ID).width-1:0] wd_in, \
    output logic [       shape_info(SHAPE_ID).width-1:0] rd_out \
); \
  pxo_ram_macro #( \
      .SHAPE(SHAPE_ID) \
  ) u_model ( \
      .clk  (clk), \
      .ce   (ce_in), \
      .we   (we_in), \
      .addr (addr_in), \
      .wdata(wd_in), \
      .rdata(rd_out) \
  ); \
endmodule

// The netlists tie every write-mask bit high, so the model takes whole words and checks that
`define PXO_GATE_RF_SHAPE(NAME, SHAPE_ID) \
module NAME \
  import pxo_mem_pkg::*; \
( \
    input  logic                                           wclk, \
    input  logic                                           wen_in, \
    input  logic [$clog2(shape_info(SHAPE_ID).depth)-1:0] waddr_in, \
    input  logic [       shape_info(SHAPE_ID).width-1:0] wdata_in, \
    input  logic [       shape_info(SHAPE_ID).width-1:0] wmask_in, \
    input  logic                                           rclk, \
    input  logic                                           ren_in, \
    input  logic [$clog2(shape_info(SHAPE_ID).depth)-1:0] raddr_in, \
    output logic [       shape_info(SHAPE_ID).width-1:0] rdata_out \
); \
  pxo_rf_macro #( \
      .SHAPE(SHAPE_ID) \
  ) u_model ( \
      .clk  (wclk), \
      .we   (wen_in), \
      .waddr(waddr_in), \
      .wdata(wdata_in), \
      .re   (ren_in), \
      .raddr(raddr_in), \
      .rdata(rdata_out) \
  ); \
  always_ff @(posedge rclk) begin \
    if (wen_in && !(&wmask_in)) begin \
      $error("%m: write with a partial mask"); \
    end \
  end \
endmodule

`PXO_GATE_RAM_SHAPE(fakeram7_2048x39, RAM_2048X39)
`PXO_GATE_RAM_SHAPE(fakeram7_256x256, RAM_256X256)
`PXO_GATE_RAM_SHAPE(fakeram_256x128, RAM_256X128)
`PXO_GATE_RAM_SHAPE(fakeram_256x64, RAM_256X64)
`PXO_GATE_RAM_SHAPE(fakeram7_256x34, RAM_256X34)
`PXO_GATE_RAM_SHAPE(fakeram7_256x32, RAM_256X32)
`PXO_GATE_RAM_SHAPE(fakeram7_128x64, RAM_128X64)
`PXO_GATE_RAM_SHAPE(fakeram7_64x256, RAM_64X256)
`PXO_GATE_RAM_SHAPE(fakeram_512x8, RAM_512X8)
`PXO_GATE_RAM_SHAPE(fakeram_32x46, RAM_32X46)
`PXO_GATE_RAM_SHAPE(fakeram7_64x28, RAM_64X28)
`PXO_GATE_RAM_SHAPE(fakeram7_64x25, RAM_64X25)
`PXO_GATE_RAM_SHAPE(fakeram_64x22, RAM_64X22)
`PXO_GATE_RAM_SHAPE(fakeram7_64x21, RAM_64X21)
`PXO_GATE_RAM_SHAPE(fakeram_64x20, RAM_64X20)
`PXO_GATE_RF_SHAPE(fakeregfile_128x64, RF_128X64)
`PXO_GATE_RF_SHAPE(fakeregfile_64x64, RF_64X64)
`PXO_GATE_RF_SHAPE(fakeregfile_32x46, RF_32X46)
