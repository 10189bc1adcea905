// Channel estimator ROM dump

module pxo_chest_rom_tb;

  localparam realtime CLK_PERIOD = 2.713ns;

  logic          clk;
  logic          rom_en;
  logic  [  9:0] wiener_addr;
  logic  [255:0] wiener_row;
  logic  [  4:0] noise_addr;
  logic  [527:0] noise_row;
  logic  [ 10:0] sin_addr;
  logic  [ 14:0] sin_value;
  int            out_fd;
  string         out_path;

  pxo_chest_wiener_rom u_wiener (
      .clk     (clk),
      .rom_en  (rom_en),
      .rom_addr(wiener_addr),
      .rom_row (wiener_row)
  );

  pxo_chest_noise_rom u_noise (
      .clk     (clk),
      .rom_en  (rom_en),
      .rom_addr(noise_addr),
      .rom_row (noise_row)
  );

  pxo_chest_sin_rom u_sin (
      .clk      (clk),
      .rom_en   (rom_en),
      .rom_addr (sin_addr),
      .rom_value(sin_value)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Read every address of the three ROMs, one per clock
  initial begin
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "chest_rom: +out= names the dump file");
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "chest_rom: cannot open %s", out_path);
    rom_en      = 1'b1;
    wiener_addr = '0;
    noise_addr  = '0;
    sin_addr    = '0;

    for (int addr = 0; addr < 2 ** 11; addr++) begin
      wiener_addr = 10'(addr);
      noise_addr  = 5'(addr);
      sin_addr    = 11'(addr);
      @(posedge clk);
      #1;
      if (addr < 2 ** 10) $fdisplay(out_fd, "wiener %0d %h", addr, wiener_row);
      if (addr < 2 ** 5) $fdisplay(out_fd, "noise %0d %h", addr, noise_row);
      $fdisplay(out_fd, "sin %0d %h", addr, sin_value);
    end

    $fclose(out_fd);
    $display("chest_rom: dumped %0d addresses", 2 ** 11);
    $finish;
  end

endmodule
