// Framer carrier phase table

module pxo_fram_phase
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        active,
    input logic [ 1:0] size,
    input logic [31:0] f0_phase,

    input  logic                  rd_parity,
    input  logic      [SYM_W-1:0] rd_sym,
    output fram_rot_t             rd_factor
);

  localparam int unsigned ENTRY_W = $clog2(N_PHASE_ENTRY);
  localparam int unsigned MULT_W = 12;
  localparam int unsigned HALF_W = MULT_W / 2;
  localparam int unsigned TABLE_ADDR_W = 10;
  localparam int unsigned TABLE_INDEX_W = TABLE_ADDR_W + 2;
  localparam logic [MULT_W-1:0] SLOT_STEP = MULT_W'(1920);
  localparam logic [MULT_W-1:0] SYM_STEP = MULT_W'(137);
  localparam logic [MULT_W-1:0] FIRST_OFFSET = MULT_W'(11);

  logic        [      ENTRY_W-1:0] issue_q;
  logic                            issue_busy;
  logic        [       MULT_W-1:0] multiple;

  logic                            count_v_q;
  logic        [      ENTRY_W-1:0] count_entry_q;
  logic        [       MULT_W-1:0] count_q;

  logic                            prod_v_q;
  logic        [      ENTRY_W-1:0] prod_entry_q;
  logic        [             31:0] prod_low_q;
  logic        [             31:0] prod_high_q;

  logic                            word_v_q;
  logic        [      ENTRY_W-1:0] word_entry_q;
  logic        [TABLE_INDEX_W-1:0] word_index_q;
  logic        [             31:0] phase_word;
  logic        [             12:0] phase_top;

  logic                            read_v_q;
  logic        [      ENTRY_W-1:0] read_entry_q;
  logic        [              1:0] read_quadrant_q;
  logic signed [             15:0] table_cos;
  logic signed [             15:0] table_sin;

  fram_rot_t                       factor_q        [N_PHASE_ENTRY];

  // Step through the entries once after enable, symbol 0 first
  assign issue_busy = (issue_q != ENTRY_W'(N_PHASE_ENTRY));
  assign multiple = (issue_q[0] ? SLOT_STEP : '0) + MULT_W'(issue_q[ENTRY_W-1:1]) * SYM_STEP +
      FIRST_OFFSET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (!active) begin
      issue_q <= '0;
    end else if (issue_busy) begin
      issue_q <= issue_q + 1'b1;
    end
  end

  // Count the samples from the subframe start in units of N/128
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_v_q <= 1'b0;
    end else begin
      count_v_q <= active && issue_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_busy) begin
      count_entry_q <= issue_q;
      count_q       <= multiple;
    end
  end

  // Multiply the phase word by the count in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_v_q <= 1'b0;
    end else begin
      prod_v_q <= active && count_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if (count_v_q) begin
      prod_entry_q <= count_entry_q;
      prod_low_q   <= f0_phase * 32'(count_q[HALF_W-1:0]);
      prod_high_q  <= f0_phase * 32'(count_q[MULT_W-1:HALF_W]);
    end
  end

  // Scale by N/128 and round to the table index
  assign phase_word = (prod_low_q + (prod_high_q << HALF_W)) << (3'(size) + 3'd2);

  assign phase_top  = 13'(phase_word >> 19);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_v_q <= 1'b0;
    end else begin
      word_v_q <= active && prod_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_v_q) begin
      word_entry_q <= prod_entry_q;
      word_index_q <= phase_top[12:1] + TABLE_INDEX_W'(phase_top[0]);
    end
  end

  // Read the quarter-wave table
  pxo_sincos_rom u_sincos (
      .clk    (clk),
      .rd_en  (word_v_q),
      .rd_addr(word_index_q[TABLE_ADDR_W-1:0]),
      .rd_cos (table_cos),
      .rd_sin (table_sin)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_v_q <= 1'b0;
    end else begin
      read_v_q <= active && word_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_v_q) begin
      read_entry_q    <= word_entry_q;
      read_quadrant_q <= word_index_q[TABLE_INDEX_W-1:TABLE_ADDR_W];
    end
  end

  // Map the quadrant into the entry
  always_ff @(posedge clk) begin
    if (read_v_q) begin
      case (read_quadrant_q)
        2'd0: factor_q[read_entry_q] <= '{cos_value: table_cos, sin_value: table_sin};
        2'd1: factor_q[read_entry_q] <= '{cos_value: -table_sin, sin_value: table_cos};
        2'd2: factor_q[read_entry_q] <= '{cos_value: -table_cos, sin_value: -table_sin};
        default: factor_q[read_entry_q] <= '{cos_value: table_sin, sin_value: -table_cos};
      endcase
    end
  end

  // Look up the factor of a symbol
  assign rd_factor = factor_q[{rd_sym, rd_parity}];

endmodule
