// Shared cosine and sine table dump

module tb_pxo_sincos_rom;

  localparam realtime CLK_PERIOD = 2.713ns;

  logic               clk;
  logic               rd_en;
  logic        [ 9:0] rd_addr;
  logic signed [15:0] rd_cos;
  logic signed [15:0] rd_sin;
  int                 out_fd;
  string              out_path;

  pxo_sincos_rom u_rom (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_cos (rd_cos),
      .rd_sin (rd_sin)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Read every address, one per clock
  initial begin
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "sincos_rom: +out= names the dump file");
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "sincos_rom: cannot open %s", out_path);
    rd_en = 1'b1;

    for (int addr = 0; addr < 2 ** 10; addr++) begin
      rd_addr = 10'(addr);
      @(posedge clk);
      #1;
      $fdisplay(out_fd, "cos %0d %h", addr, rd_cos);
      $fdisplay(out_fd, "sin %0d %h", addr, rd_sin);
    end

    $fclose(out_fd);
    $display("sincos_rom: dumped %0d addresses", 2 ** 10);
    $finish;
  end

endmodule
