// PSS detector ROM dump

module pxo_pss_rom_tb;

  import pxo_pkg::*;
  import pxo_pss_pkg::*;

  localparam realtime CLK_PERIOD = 2.713ns;

  logic                            clk;
  logic                            rd_en;
  fft_size_e                       fir_fft_size;
  logic          [FIR_PHASE_W-1:0] fir_phase;
  fir_coef_vec_t                   fir_coef;
  logic          [            1:0] seq_n_id2;
  logic          [PSS_CHUNK_W-1:0] seq_chunk;
  pss_coef_vec_t                   seq_coef;
  int                              out_fd;
  string                           out_path;

  pxo_pss_fir_rom u_fir (
      .clk        (clk),
      .rd_en      (rd_en),
      .rd_fft_size(fir_fft_size),
      .rd_phase   (fir_phase),
      .rd_coef    (fir_coef)
  );

  pxo_pss_seq_rom u_seq (
      .clk     (clk),
      .rd_en   (rd_en),
      .rd_n_id2(seq_n_id2),
      .rd_chunk(seq_chunk),
      .rd_coef (seq_coef)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Read every address of both tables, one per clock
  initial begin
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "pss_rom: +out= names the dump file");
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "pss_rom: cannot open %s", out_path);
    rd_en = 1'b1;

    for (int addr = 0; addr < 2 ** (FIR_PHASE_W + 2); addr++) begin
      {fir_fft_size, fir_phase} = (FIR_PHASE_W + 2)'(addr);
      {seq_n_id2, seq_chunk}    = (PSS_CHUNK_W + 2)'(addr);
      @(posedge clk);
      #1;
      $fdisplay(out_fd, "fir %0d %h", addr, fir_coef);
      if (addr < 2 ** (PSS_CHUNK_W + 2)) $fdisplay(out_fd, "seq %0d %h", addr, seq_coef);
    end

    $fclose(out_fd);
    $display("pss_rom: dumped %0d addresses", 2 ** (FIR_PHASE_W + 2));
    $finish;
  end

endmodule
