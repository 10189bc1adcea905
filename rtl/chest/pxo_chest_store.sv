// LS store, four pages of sixteen banks

module pxo_chest_store
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,

    // Write one RE
    input logic                       wr_valid,
    input logic    [      PAGE_W-1:0] wr_page,
    input logic    [STORE_ADDR_W-1:0] wr_addr,
    input ls_vec_t                    wr_data,

    // Read sixteen consecutive REs from base, in bank order one cycle later
    input  logic                       rd_valid,
    input  logic    [      PAGE_W-1:0] rd_page,
    input  logic    [STORE_ADDR_W-1:0] rd_base,
    output ls_vec_t [      N_BANK-1:0] rd_data
);

  localparam int unsigned WORD_W = N_ANT * 2 * LS_W;
  localparam int unsigned LOW_W = 128;
  localparam int unsigned HIGH_W = WORD_W - LOW_W;
  localparam logic [BANK_ROW_W-1:0] LAST_ROW = BANK_ROW_W'(BANK_DEPTH - 1);

  typedef logic [WORD_W-1:0] word_t;

  logic [BANK_W-1:0] wr_bank;
  logic [BANK_ROW_W-1:0] wr_row;
  logic [BANK_W-1:0] rd_low;
  logic [BANK_ROW_W-1:0] rd_row;
  logic [N_BANK-1:0] row_bump;
  logic [WORD_W-1:0] wr_word;
  logic [PAGE_W-1:0] rd_page_q;
  logic [N_PAGE-1:0][N_BANK-1:0][WORD_W-1:0] bank_rdata;

  assign wr_bank  = wr_addr[BANK_W-1:0];
  assign wr_row   = BANK_ROW_W'(wr_addr >> BANK_W);
  assign rd_low   = rd_base[BANK_W-1:0];
  assign rd_row   = BANK_ROW_W'(rd_base >> BANK_W);
  assign row_bump = ~({N_BANK{1'b1}} << rd_low);
  assign wr_word  = word_t'(wr_data);

  for (genvar page = 0; page < N_PAGE; page++) begin : g_page
    for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
      localparam logic [PAGE_W-1:0] PAGE_ID = page[PAGE_W-1:0];
      localparam logic [BANK_W-1:0] BANK_ID = bank[BANK_W-1:0];
      logic write;
      logic read;
      logic [BANK_ROW_W-1:0] row;
      logic [BANK_ROW_W-1:0] read_row;

      // Banks below the base's bank hold the window's REs one row further on
      assign read_row = rd_row + BANK_ROW_W'(row_bump[bank]);
      assign write = wr_valid && (wr_page == PAGE_ID) && (wr_bank == BANK_ID);
      assign read = rd_valid && (rd_page == PAGE_ID);
      assign row = write ? wr_row : ((read_row > LAST_ROW) ? LAST_ROW : read_row);

      // Split the word so that it maps to one 256 x 128 and one 256 x 32 macro
      pxo_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(LOW_W)
      ) u_ram_low (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (row),
          .wdata(wr_word[LOW_W-1:0]),
          .rdata(bank_rdata[page][bank][LOW_W-1:0])
      );

      pxo_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(HIGH_W)
      ) u_ram_high (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (row),
          .wdata(wr_word[WORD_W-1:LOW_W]),
          .rdata(bank_rdata[page][bank][WORD_W-1:LOW_W])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_page_q <= rd_page;
    end
  end

  // Select the page that was read
  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_out
    assign rd_data[bank] = ls_vec_t'(bank_rdata[rd_page_q][bank]);
  end

endmodule
