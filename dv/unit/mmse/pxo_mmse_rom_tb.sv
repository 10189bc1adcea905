// Reciprocal seed table dump

module pxo_mmse_rom_tb;

  logic  [ 8:0] index;
  logic  [18:0] value;
  int           out_fd;
  string        out_path;

  pxo_mmse_recip_table u_table (
      .index(index),
      .value(value)
  );

  // Read every index
  initial begin
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "mmse_rom: +out= names the dump file");
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "mmse_rom: cannot open %s", out_path);

    for (int i = 0; i < 2 ** 9; i++) begin
      index = 9'(i);
      #1;
      $fdisplay(out_fd, "recip %0d %h", i, value);
    end

    $fclose(out_fd);
    $display("mmse_rom: dumped %0d indices", 2 ** 9);
    $finish;
  end

endmodule
