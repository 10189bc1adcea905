// Skid buffer

module pxo_skid #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             accept;
  logic             load;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic             live_q;
  logic [WIDTH-1:0] skid_data_q;

  // Accept nothing until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Ready comes from flops, so it closes one cycle late and the skid
  // register catches the word accepted meanwhile.
  assign in_ready = live_q && !skid_valid_q;
  assign accept = in_valid && in_ready;
  assign load = !out_valid_q || out_ready;

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= skid_valid_q || accept;
    end
  end

  always_ff @(posedge clk) begin
    if (load && (skid_valid_q || accept)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  // Skid register, filled when the output is stalled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (load) begin
      skid_valid_q <= 1'b0;
    end else if (accept) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!load && accept) begin
      skid_data_q <= in_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
