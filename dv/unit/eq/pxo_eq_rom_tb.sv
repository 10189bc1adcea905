// Equalizer ROM dump

module pxo_eq_rom_tb;

  logic        [ 8:0] trig_addr;
  logic        [14:0] trig_value;
  logic        [ 1:0] demap_qam;
  logic        [ 1:0] demap_level;
  logic        [ 3:0] demap_region;
  logic signed [ 4:0] demap_slope;
  logic signed [ 4:0] demap_centre;
  int                 out_fd;
  string              out_path;

  pxo_eq_trig_rom u_trig (
      .addr (trig_addr),
      .value(trig_value)
  );

  pxo_eq_demap_rom u_demap (
      .qam   (demap_qam),
      .level (demap_level),
      .region(demap_region),
      .slope (demap_slope),
      .centre(demap_centre)
  );

  // Read every address of both tables
  initial begin
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "eq_rom: +out= names the dump file");
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "eq_rom: cannot open %s", out_path);

    for (int addr = 0; addr < 2 ** 9; addr++) begin
      trig_addr = 9'(addr);
      #1;
      $fdisplay(out_fd, "trig %0d %h", addr, trig_value);
    end

    // Address {qam, level, region}
    for (int addr = 0; addr < 2 ** 8; addr++) begin
      {demap_qam, demap_level, demap_region} = 8'(addr);
      #1;
      $fdisplay(out_fd, "demap_slope %0d %h", addr, demap_slope & 5'h1f);
      $fdisplay(out_fd, "demap_centre %0d %h", addr, demap_centre & 5'h1f);
    end

    $fclose(out_fd);
    $display("eq_rom: dumped %0d trig and %0d demapper addresses", 2 ** 9, 2 ** 8);
    $finish;
  end

endmodule
