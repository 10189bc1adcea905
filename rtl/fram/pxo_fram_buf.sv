// Framer symbol buffer and FFT stream

module pxo_fram_buf
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             active,
    input logic             clear,
    input logic [POS_W-1:0] length,

    input logic                   wr_en,
    input logic                   wr_parity,
    input logic     [INDEX_W-1:0] wr_index,
    input ant_vec_t               wr_vec,

    input logic                       done_valid,
    input logic                       done_parity,
    input logic signed    [ROT_W-1:0] done_rotation,
    input fram_sym_meta_t             done_meta,

    output logic           fram_fft_valid,
    output fram_fft_beat_t fram_fft_beat,
    output fram_sym_meta_t fram_fft_meta,

    output logic stream_busy
);

  localparam int unsigned N_PARITY = 2;
  localparam int unsigned N_HALF = 2;

  logic           [BANK_ADDR_W-1:0]                                         half_mask;
  logic           [    INDEX_W-1:0]                                         index_mask;
  logic                                                                     wr_half;
  logic           [BANK_ADDR_W-1:0]                                         wr_addr;

  logic                                                                     rd_active_q;
  logic                                                                     rd_parity_q;
  logic signed    [      ROT_W-1:0]                                         rd_rotation_q;
  logic           [      ANT_W-1:0]                                         rd_ant_q;
  logic           [BANK_ADDR_W-1:0]                                         rd_beat_q;
  logic           [    INDEX_W-1:0]                                         rd_index;
  logic                                                                     rd_high;
  logic           [BANK_ADDR_W-1:0]                                         rd_addr;
  logic                                                                     rd_last_beat;

  logic                                                                     data_v_q;
  logic                                                                     data_high_q;
  logic                                                                     data_first_q;
  logic                                                                     data_last_q;
  logic           [      ANT_W-1:0]                                         data_ant_q;
  logic                                                                     data_parity_q;

  logic                                                                     out_valid_q;
  fram_fft_beat_t                                                           out_beat_q;
  fram_sym_meta_t                                                           meta_q;

  logic           [   N_PARITY-1:0][N_ANT-1:0][N_HALF-1:0]                  bank_ce;
  logic           [   N_PARITY-1:0][N_ANT-1:0][N_HALF-1:0]                  bank_we;
  logic           [   N_PARITY-1:0][N_ANT-1:0][N_HALF-1:0][BANK_ADDR_W-1:0] bank_addr;
  cplx16_t        [   N_PARITY-1:0][N_ANT-1:0][N_HALF-1:0]                  bank_rdata;

  // Split a window index into half and address
  assign half_mask = BANK_ADDR_W'((length >> 1) - 1'b1);
  assign index_mask = INDEX_W'(length - 1'b1);
  assign wr_half = |(wr_index & INDEX_W'(length >> 1));
  assign wr_addr = BANK_ADDR_W'(wr_index) & half_mask;

  // Rotate the read address by the symbol's window slips
  assign rd_index = (INDEX_W'(rd_beat_q) - $unsigned(INDEX_W'(rd_rotation_q))) & index_mask;
  assign rd_high = |(rd_index & INDEX_W'(length >> 1));
  assign rd_addr = BANK_ADDR_W'(rd_index) & half_mask;
  assign rd_last_beat = (rd_beat_q == half_mask);

  // Drive the banks, writes to one parity and reads from the other
  always_comb begin
    for (int unsigned parity = 0; parity < N_PARITY; parity++) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        for (int unsigned half = 0; half < N_HALF; half++) begin
          bank_we[parity][ant][half] = wr_en && (wr_parity == parity[0]) && (wr_half == half[0]);
          bank_ce[parity][ant][half] = bank_we[parity][ant][half] ||
              (rd_active_q && (rd_parity_q == parity[0]) && (rd_ant_q == ant[ANT_W-1:0]));
          bank_addr[parity][ant][half] = bank_we[parity][ant][half] ? wr_addr : rd_addr;
        end
      end
    end
  end

  for (genvar parity = 0; parity < N_PARITY; parity++) begin : g_parity
    for (genvar ant = 0; ant < N_ANT; ant++) begin : g_ant
      for (genvar half = 0; half < N_HALF; half++) begin : g_half
        pxo_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(2 * SAMPLE_W)
        ) u_bank (
            .clk  (clk),
            .en   (bank_ce[parity][ant][half]),
            .we   (bank_we[parity][ant][half]),
            .addr (bank_addr[parity][ant][half]),
            .wdata(wr_vec[ant]),
            .rdata(bank_rdata[parity][ant][half])
        );
      end
    end
  end

  // Step through the beats of four antennas
  // A started stream runs to its end after a disable, because the FFT takes whole antennas and
  // has no enable. Only the soft-reset clear cuts it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q   <= 1'b0;
      rd_parity_q   <= 1'b0;
      rd_rotation_q <= '0;
      rd_ant_q      <= '0;
      rd_beat_q     <= '0;
    end else if (clear) begin
      rd_active_q <= 1'b0;
      rd_ant_q    <= '0;
      rd_beat_q   <= '0;
    end else if (active && done_valid) begin
      rd_active_q   <= 1'b1;
      rd_parity_q   <= done_parity;
      rd_rotation_q <= done_rotation;
      rd_ant_q      <= '0;
      rd_beat_q     <= '0;
    end else if (rd_active_q) begin
      if (rd_last_beat) begin
        rd_beat_q <= '0;
        rd_ant_q  <= rd_ant_q + 1'b1;
        if (rd_ant_q == ANT_W'(N_ANT - 1)) begin
          rd_active_q <= 1'b0;
        end
      end else begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
    end
  end

  // Hold the symbol description for the whole stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (active && done_valid) begin
      meta_q <= done_meta;
    end
  end

  // Track the read through the bank latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_v_q      <= 1'b0;
      data_high_q   <= 1'b0;
      data_first_q  <= 1'b0;
      data_last_q   <= 1'b0;
      data_ant_q    <= '0;
      data_parity_q <= 1'b0;
    end else begin
      data_v_q <= !clear && rd_active_q;
      if (rd_active_q) begin
        data_high_q   <= rd_high;
        data_first_q  <= (rd_beat_q == '0);
        data_last_q   <= rd_last_beat;
        data_ant_q    <= rd_ant_q;
        data_parity_q <= rd_parity_q;
      end
    end
  end

  // Put x[n] first and x[n + N/2] second
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= !clear && data_v_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_v_q) begin
      out_beat_q.first     <= data_first_q;
      out_beat_q.last      <= data_last_q;
      out_beat_q.ant       <= data_ant_q;
      out_beat_q.sample[0] <= bank_rdata[data_parity_q][data_ant_q][data_high_q];
      out_beat_q.sample[1] <= bank_rdata[data_parity_q][data_ant_q][!data_high_q];
    end
  end

  assign fram_fft_valid = out_valid_q;
  assign fram_fft_beat = out_beat_q;
  assign fram_fft_meta = meta_q;

  // Report a stream from its set-up to its last beat on the port
  assign stream_busy = rd_active_q || data_v_q || out_valid_q;

endmodule
