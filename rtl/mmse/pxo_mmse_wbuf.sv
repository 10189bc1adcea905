// Ping-pong weight buffer

module pxo_mmse_wbuf
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Write from the pipeline
    input logic             wr_valid,
    input logic             wr_half,
    input logic  [SC_W-1:0] wr_sc,
    input wset_t            wr_wset,

    // Read port of pxo_eq
    input  logic             rd_valid,
    input  logic             rd_half,
    input  logic  [SC_W-1:0] rd_sc,
    output logic             rd_ready,
    output logic             out_valid,
    output wset_t            out_wset
);

  localparam int unsigned N_HALF = 2;
  localparam int unsigned N_BANK = 2;

  logic [N_HALF-1:0][N_BANK-1:0] bank_write;
  logic [N_HALF-1:0][N_BANK-1:0] bank_read;
  wset_t [N_HALF-1:0][N_BANK-1:0] bank_rdata;
  logic read_accept;
  logic [1:0] read_valid_q;
  logic read_half_q;
  logic read_bank_q;
  wset_t out_wset_q;

  // A write to the requested bank wins, so the reader waits
  assign rd_ready = !(wr_valid && (wr_half == rd_half) && (wr_sc[0] == rd_sc[0])) && !clear;
  assign read_accept = rd_valid && rd_ready;

  always_comb begin
    for (int unsigned half = 0; half < N_HALF; half++) begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        bank_write[half][bank] = wr_valid && (32'(wr_half) == half) && (32'(wr_sc[0]) == bank);
        bank_read[half][bank]  = read_accept && (32'(rd_half) == half) && (32'(rd_sc[0]) == bank);
      end
    end
  end

  // Banks on one-port RAMs, each a row of macros side by side
  for (genvar half = 0; half < N_HALF; half++) begin : g_half
    for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
      pxo_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WSET_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write[half][bank] || bank_read[half][bank]),
          .we   (bank_write[half][bank]),
          .addr (bank_write[half][bank] ? BANK_AW'(wr_sc[SC_W-1:1]) : BANK_AW'(rd_sc[SC_W-1:1])),
          .wdata(wr_wset),
          .rdata(bank_rdata[half][bank])
      );
    end
  end

  // Register the selected bank's data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else if (clear) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], read_accept};
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      read_half_q <= rd_half;
      read_bank_q <= rd_sc[0];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q[0]) begin
      out_wset_q <= bank_rdata[read_half_q][read_bank_q];
    end
  end

  assign out_valid = read_valid_q[1];
  assign out_wset  = out_wset_q;

endmodule
