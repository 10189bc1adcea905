// Phase ramp rotation factor

module pxo_chest_rot
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,

    input  logic        [  ROT_LAT-1:0] rot_en,
    input  logic        [   SC_W-1:0] rot_sc,
    input  logic        [PHASE_W-1:0] rot_theta,
    output logic signed [  ROT_W-1:0] rot_cos,
    output logic signed [  ROT_W-1:0] rot_sin
);

  localparam int unsigned INDEX_W = 12;
  localparam int unsigned INDEX_SHIFT = PHASE_W - INDEX_W;
  localparam logic [PHASE_W-1:0] PHASE_HALF_STEP = 20'd128;

  logic        [   PHASE_W-1:0] phase_q;
  logic        [   INDEX_W-1:0] index;
  logic        [SIN_ADDR_W-1:0] addr_low;
  logic        [SIN_ADDR_W-1:0] addr_high;
  logic        [           1:0] quadrant_q;
  logic        [     SIN_W-1:0] sin_low;
  logic        [     SIN_W-1:0] sin_high;
  logic signed [     ROT_W-1:0] low;
  logic signed [     ROT_W-1:0] high;

  // Multiply the subcarrier by the slope
  always_ff @(posedge clk) begin
    if (rot_en[0]) begin
      phase_q <= PHASE_W'(rot_sc) * rot_theta;
    end
  end

  // Round to 4,096 steps per turn and fold into one quadrant
  always_ff @(posedge clk) begin
    if (rot_en[1]) begin
      index <= INDEX_W'((phase_q + PHASE_HALF_STEP) >> INDEX_SHIFT);
    end
  end

  assign addr_low  = {1'b0, index[9:0]};
  assign addr_high = 11'd1024 - {1'b0, index[9:0]};

  always_ff @(posedge clk) begin
    if (rot_en[2]) begin
      quadrant_q <= index[11:10];
    end
  end

  pxo_chest_sin_rom u_sin_low (
      .clk      (clk),
      .rom_en   (rot_en[2]),
      .rom_addr (addr_low),
      .rom_value(sin_low)
  );

  pxo_chest_sin_rom u_sin_high (
      .clk      (clk),
      .rom_en   (rot_en[2]),
      .rom_addr (addr_high),
      .rom_value(sin_high)
  );

  // Unfold the quadrant
  assign low  = signed'({1'b0, sin_low});
  assign high = signed'({1'b0, sin_high});

  always_ff @(posedge clk) begin
    if (rot_en[3]) begin
      case (quadrant_q)
        2'd0: begin
          rot_cos <= high;
          rot_sin <= low;
        end
        2'd1: begin
          rot_cos <= -low;
          rot_sin <= high;
        end
        2'd2: begin
          rot_cos <= -high;
          rot_sin <= -low;
        end
        default: begin
          rot_cos <= low;
          rot_sin <= -high;
        end
      endcase
    end
  end

endmodule
