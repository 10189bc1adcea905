// Weight buffer checker

module pxo_mmse_wbuf_chk (
    input logic            clk,
    input logic            rst_n,
    input logic [1:0][1:0] bank_write,
    input logic [1:0][1:0] bank_read
);

  // One owner per cycle on every bank
  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      pxo_ram_collision_chk u_collision (
          .clk   (clk),
          .rst_n (rst_n),
          .rd_req(bank_read[half][bank]),
          .wr_req(bank_write[half][bank])
      );
    end
  end

endmodule
