// Framer symbol buffer checker

module pxo_fram_buf_chk
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic clear,
    input logic wr_en,
    input logic wr_parity,
    input logic wr_half,
    input logic done_valid,
    input logic rd_active_q,
    input logic rd_parity_q,
    input logic [1:0] rd_ant_q,

    input logic [BANK_ADDR_W-1:0] rd_addr,
    input logic                   rd_last_beat,
    input logic [BANK_ADDR_W-1:0] half_mask
);

  logic                  out_of_reset_q;
  logic [BANK_DEPTH-1:0] read_seen_q;
  logic [ BANK_ADDR_W:0] read_count_q;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Single-expression forms for the proof flow

  // Reads and writes never meet in one bank
  f_bank_apart :
  assert property (@(posedge clk)
      !out_of_reset_q || !(wr_en && rd_active_q && (wr_parity == rd_parity_q)));

  // A symbol stream ends before the next one starts
  f_stream_apart :
  assert property (@(posedge clk) !out_of_reset_q || !active || !(done_valid && rd_active_q));

  // Concurrent forms and per-bank checks, which the proof flow does not read
`ifndef FORMAL

  // Mark the addresses read in the current antenna's pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q  <= '0;
      read_count_q <= '0;
    end else if (clear || !rd_active_q || rd_last_beat) begin
      read_seen_q  <= '0;
      read_count_q <= '0;
    end else begin
      read_seen_q[rd_addr] <= 1'b1;
      read_count_q         <= read_count_q + 1'b1;
    end
  end

  // Each stream reads every address of an antenna's banks exactly once
  a_read_once :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || clear)
      rd_active_q |-> !read_seen_q[rd_addr]);
  a_read_all :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || clear)
      rd_active_q && rd_last_beat |-> (read_count_q == (BANK_ADDR_W + 1)'(half_mask)));

  a_bank_apart :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      wr_en && rd_active_q |-> (wr_parity != rd_parity_q));

  a_stream_apart :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !active) done_valid |-> !rd_active_q);

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    for (genvar ant = 0; ant < 4; ant++) begin : g_ant
      for (genvar half = 0; half < 2; half++) begin : g_half
        pxo_ram_collision_chk u_collision (
            .clk   (clk),
            .rst_n (rst_n),
            .rd_req(rd_active_q && (rd_parity_q == parity[0]) && (rd_ant_q == ant[1:0])),
            .wr_req(wr_en && (wr_parity == parity[0]) && (wr_half == half[0]))
        );
      end
    end
  end
`endif

endmodule
