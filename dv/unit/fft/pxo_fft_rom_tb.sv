// FFT twiddle table dump

module pxo_fft_rom_tb;

  logic  [ 9:0] addr;
  logic  [14:0] cos_value;
  logic  [14:0] sin_value;
  int           out_fd;
  string        out_path;

  pxo_fft_twiddle_rom u_rom (
      .addr     (addr),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  // Read every address
  initial begin
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "fft_rom: +out= names the dump file");
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "fft_rom: cannot open %s", out_path);

    for (int i = 0; i < 2 ** 10; i++) begin
      addr = 10'(i);
      #1;
      $fdisplay(out_fd, "cos %0d %h", i, cos_value);
      $fdisplay(out_fd, "sin %0d %h", i, sin_value);
    end

    $fclose(out_fd);
    $display("fft_rom: dumped %0d addresses", 2 ** 10);
    $finish;
  end

endmodule
