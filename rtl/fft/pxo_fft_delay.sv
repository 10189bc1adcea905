// FFT commutator delay line

module pxo_fft_delay #(
    parameter int unsigned WIDTH   = 36,
    parameter int unsigned DEPTH   = 1,
    parameter bit          USE_RAM = 1'b0
) (
    input logic clk,
    // Flop delay lines hold data only, so they leave the reset and clear unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    input logic clear,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [WIDTH-1:0] line_in,
    output logic [WIDTH-1:0] line_out
);

  if (USE_RAM) begin : g_ram
    localparam int unsigned BANK_DEPTH = DEPTH / 2;
    localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);

    logic              phase_q;
    logic [ADDR_W-1:0] count_q;
    logic [ADDR_W-1:0] addr0;
    logic [ADDR_W-1:0] addr1;
    logic [ WIDTH-1:0] rdata0;
    logic [ WIDTH-1:0] rdata1;
    logic              read_bank_q;

    // Alternate the banks every cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q     <= 1'b0;
        count_q     <= '0;
        read_bank_q <= 1'b0;
      end else if (clear) begin
        phase_q     <= 1'b0;
        count_q     <= '0;
        read_bank_q <= 1'b0;
      end else begin
        phase_q     <= !phase_q;
        count_q     <= phase_q ? count_q + 1'b1 : count_q;
        read_bank_q <= !phase_q;
      end
    end

    // Read each word one cycle before its slot is written again
    assign addr0 = phase_q ? count_q + 1'b1 : count_q;
    assign addr1 = count_q;

    pxo_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank0 (
        .clk  (clk),
        .en   (1'b1),
        .we   (!phase_q),
        .addr (addr0),
        .wdata(line_in),
        .rdata(rdata0)
    );

    pxo_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank1 (
        .clk  (clk),
        .en   (1'b1),
        .we   (phase_q),
        .addr (addr1),
        .wdata(line_in),
        .rdata(rdata1)
    );

    assign line_out = read_bank_q ? rdata1 : rdata0;
  end else if (DEPTH == 1) begin : g_reg
    logic [WIDTH-1:0] line_q;

    // Delay by one register
    always_ff @(posedge clk) begin
      line_q <= line_in;
    end

    assign line_out = line_q;
  end else begin : g_shift
    logic [DEPTH-1:0][WIDTH-1:0] line_q;

    // Shift one word per cycle
    always_ff @(posedge clk) begin
      line_q[0] <= line_in;
      for (int unsigned slot = 1; slot < DEPTH; slot++) begin
        line_q[slot] <= line_q[slot-1];
      end
    end

    assign line_out = line_q[DEPTH-1];
  end

endmodule
