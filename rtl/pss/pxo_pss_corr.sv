// PSS correlator, 16 complex MACs per clock

module pxo_pss_corr
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pss_clear,

    input logic     fir_corr_valid,
    input ant_vec_t fir_corr_vec,

    output logic       corr_comb_valid,
    output pss_group_t corr_comb_group,
    output logic       corr_top_rate_error
);

  localparam logic [PSS_SLOT_W-1:0] SLOT_LAST = PSS_SLOT_W'(PSS_PASS - 1);

  typedef struct packed {
    logic signed [PSS_PROD_W-1:0] re_re;
    logic signed [PSS_PROD_W-1:0] im_im;
    logic signed [PSS_PROD_W-1:0] im_re;
    logic signed [PSS_PROD_W-1:0] re_im;
  } tap_prod_t;

  // Hold one decimated sample until its pass can start
  logic                      pend_valid_q;
  ant_vec_t                  pend_vec_q;
  logic                      issue_q;
  logic     [PSS_SLOT_W-1:0] slot_q;
  logic                      pass_start;

  assign pass_start = pend_valid_q && (!issue_q || (slot_q == SLOT_LAST));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q        <= 1'b0;
      corr_top_rate_error <= 1'b0;
    end else if (pss_clear) begin
      pend_valid_q        <= 1'b0;
      corr_top_rate_error <= 1'b0;
    end else begin
      corr_top_rate_error <= fir_corr_valid && pend_valid_q && !pass_start;
      if (fir_corr_valid) begin
        pend_valid_q <= 1'b1;
      end else if (pass_start) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fir_corr_valid && (!pend_valid_q || pass_start)) begin
      pend_vec_q <= fir_corr_vec;
    end
  end

  // Count passes and issue cycles
  logic [31:0] pass_count_q;
  logic [31:0] pass_j_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q      <= 1'b0;
      slot_q       <= '0;
      pass_count_q <= '0;
      pass_j_q     <= '0;
    end else if (pss_clear) begin
      issue_q      <= 1'b0;
      slot_q       <= '0;
      pass_count_q <= '0;
      pass_j_q     <= '0;
    end else if (pass_start) begin
      issue_q      <= 1'b1;
      slot_q       <= '0;
      pass_count_q <= pass_count_q + 1'b1;
      pass_j_q     <= pass_count_q;
    end else if (issue_q) begin
      if (slot_q == SLOT_LAST) begin
        issue_q <= 1'b0;
      end else begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // Shift the delay line at a pass start, newest sample at the top
  cplx16_t line_q[N_ANT][PSS_TAPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned i = 0; i < PSS_TAPS; i++) begin
          line_q[a][i] <= '0;
        end
      end
    end else if (pss_clear) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned i = 0; i < PSS_TAPS; i++) begin
          line_q[a][i] <= '0;
        end
      end
    end else if (pass_start) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned i = 0; i < PSS_TAPS - 1; i++) begin
          line_q[a][i] <= line_q[a][i+1];
        end
        line_q[a][PSS_TAPS-1] <= pend_vec_q[a];
      end
    end
  end

  // Select the chunk of this issue cycle
  logic [PSS_GROUP_W-1:0] issue_group;
  logic [PSS_CHUNK_W-1:0] issue_chunk;
  logic [            1:0] issue_n_id2;
  logic [      ANT_W-1:0] issue_ant;

  assign issue_group = slot_q[PSS_SLOT_W-1:PSS_CHUNK_W];
  assign issue_chunk = slot_q[PSS_CHUNK_W-1:0];
  assign issue_n_id2 = issue_group[3:2];
  assign issue_ant   = issue_group[1:0];

  pss_coef_vec_t rom_coef;

  pxo_pss_seq_rom u_rom (
      .clk     (clk),
      .rd_en   (issue_q),
      .rd_n_id2(issue_n_id2),
      .rd_chunk(issue_chunk),
      .rd_coef (rom_coef)
  );

  logic                      c0_valid_q;
  logic    [PSS_CHUNK_W-1:0] c0_chunk_q;
  logic    [            1:0] c0_n_id2_q;
  logic    [      ANT_W-1:0] c0_ant_q;
  logic    [           31:0] c0_j_q;
  cplx16_t                   c0_sample_q[PSS_CHUNK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
    end else begin
      c0_valid_q <= issue_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      c0_chunk_q <= issue_chunk;
      c0_n_id2_q <= issue_n_id2;
      c0_ant_q   <= issue_ant;
      c0_j_q     <= pass_j_q;
      for (int unsigned i = 0; i < PSS_CHUNK; i++) begin
        c0_sample_q[i] <= line_q[issue_ant][PSS_CHUNK*32'(issue_chunk)+i];
      end
    end
  end

  // Multiply by the conjugate taps
  logic                        c1_valid_q;
  logic      [PSS_CHUNK_W-1:0] c1_chunk_q;
  logic      [            1:0] c1_n_id2_q;
  logic      [      ANT_W-1:0] c1_ant_q;
  logic      [           31:0] c1_j_q;
  tap_prod_t                   c1_prod_q  [PSS_CHUNK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= c0_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (c0_valid_q) begin
      c1_chunk_q <= c0_chunk_q;
      c1_n_id2_q <= c0_n_id2_q;
      c1_ant_q   <= c0_ant_q;
      c1_j_q     <= c0_j_q;
      for (int unsigned i = 0; i < PSS_CHUNK; i++) begin
        c1_prod_q[i].re_re <= PSS_PROD_W'(c0_sample_q[i].re) * PSS_PROD_W'(rom_coef[i].re);
        c1_prod_q[i].im_im <= PSS_PROD_W'(c0_sample_q[i].im) * PSS_PROD_W'(rom_coef[i].im);
        c1_prod_q[i].im_re <= PSS_PROD_W'(c0_sample_q[i].im) * PSS_PROD_W'(rom_coef[i].re);
        c1_prod_q[i].re_im <= PSS_PROD_W'(c0_sample_q[i].re) * PSS_PROD_W'(rom_coef[i].im);
      end
    end
  end

  // Add the taps in pairs
  localparam int unsigned PAIRS = PSS_CHUNK / 2;

  logic                          c2_valid_q;
  logic        [PSS_CHUNK_W-1:0] c2_chunk_q;
  logic        [            1:0] c2_n_id2_q;
  logic        [      ANT_W-1:0] c2_ant_q;
  logic        [           31:0] c2_j_q;
  logic signed [ PSS_PART_W-1:0] c2_re_q    [PAIRS];
  logic signed [ PSS_PART_W-1:0] c2_im_q    [PAIRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid_q) begin
      c2_chunk_q <= c1_chunk_q;
      c2_n_id2_q <= c1_n_id2_q;
      c2_ant_q   <= c1_ant_q;
      c2_j_q     <= c1_j_q;
      for (int unsigned i = 0; i < PAIRS; i++) begin
        c2_re_q[i] <= PSS_PART_W'(c1_prod_q[2*i].re_re) + PSS_PART_W'(c1_prod_q[2*i].im_im)
            + PSS_PART_W'(c1_prod_q[2*i+1].re_re) + PSS_PART_W'(c1_prod_q[2*i+1].im_im);
        c2_im_q[i] <= PSS_PART_W'(c1_prod_q[2*i].im_re) - PSS_PART_W'(c1_prod_q[2*i].re_im)
            + PSS_PART_W'(c1_prod_q[2*i+1].im_re) - PSS_PART_W'(c1_prod_q[2*i+1].re_im);
      end
    end
  end

  // Reduce eight pair sums to two
  logic                          c3_valid_q;
  logic        [PSS_CHUNK_W-1:0] c3_chunk_q;
  logic        [            1:0] c3_n_id2_q;
  logic        [      ANT_W-1:0] c3_ant_q;
  logic        [           31:0] c3_j_q;
  logic signed [ PSS_PART_W-1:0] c3_re_q    [2];
  logic signed [ PSS_PART_W-1:0] c3_im_q    [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (c2_valid_q) begin
      c3_chunk_q <= c2_chunk_q;
      c3_n_id2_q <= c2_n_id2_q;
      c3_ant_q   <= c2_ant_q;
      c3_j_q     <= c2_j_q;
      for (int unsigned h = 0; h < 2; h++) begin
        c3_re_q[h] <= c2_re_q[4*h] + c2_re_q[4*h+1] + c2_re_q[4*h+2] + c2_re_q[4*h+3];
        c3_im_q[h] <= c2_im_q[4*h] + c2_im_q[4*h+1] + c2_im_q[4*h+2] + c2_im_q[4*h+3];
      end
    end
  end

  // Sum the chunk
  logic                        c4_valid_q;
  logic      [PSS_CHUNK_W-1:0] c4_chunk_q;
  logic      [            1:0] c4_n_id2_q;
  logic      [      ANT_W-1:0] c4_ant_q;
  logic      [           31:0] c4_j_q;
  pss_part_t                   c4_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid_q <= 1'b0;
    end else begin
      c4_valid_q <= c3_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (c3_valid_q) begin
      c4_chunk_q  <= c3_chunk_q;
      c4_n_id2_q  <= c3_n_id2_q;
      c4_ant_q    <= c3_ant_q;
      c4_j_q      <= c3_j_q;
      c4_sum_q.re <= c3_re_q[0] + c3_re_q[1];
      c4_sum_q.im <= c3_im_q[0] + c3_im_q[1];
    end
  end

  // Join the two chunks of a part, and send the group after its last part
  pss_part_t half_q;
  pss_part_t part_q[PSS_PARTS-1];
  pss_part_t part_sum;
  logic [1:0] part_index;

  assign part_sum.re = half_q.re + c4_sum_q.re;
  assign part_sum.im = half_q.im + c4_sum_q.im;
  assign part_index  = c4_chunk_q[2:1];

  always_ff @(posedge clk) begin
    if (c4_valid_q) begin
      if (!c4_chunk_q[0]) begin
        half_q <= c4_sum_q;
      end else if (part_index != 2'd3) begin
        part_q[part_index] <= part_sum;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_comb_valid <= 1'b0;
    end else begin
      corr_comb_valid <= c4_valid_q && (c4_chunk_q == 3'd7) && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (c4_valid_q && (c4_chunk_q == 3'd7)) begin
      corr_comb_group.j       <= c4_j_q;
      corr_comb_group.n_id2   <= c4_n_id2_q;
      corr_comb_group.ant     <= c4_ant_q;
      corr_comb_group.part[0] <= part_q[0];
      corr_comb_group.part[1] <= part_q[1];
      corr_comb_group.part[2] <= part_q[2];
      corr_comb_group.part[3] <= part_sum;
    end
  end

endmodule
