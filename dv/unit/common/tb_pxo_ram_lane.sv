// One-port RAM test lane

module tb_pxo_ram_lane #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  int unsigned access_percent,
    input  int unsigned window,
    input  logic        sweep,
    output int unsigned reads_checked,
    output int unsigned errors
);

  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;
  logic        [ WIDTH-1:0] model        [DEPTH];
  bit                       written      [DEPTH];
  bit                       expect_valid;
  logic        [ WIDTH-1:0] expect_data;
  logic        [ADDR_W-1:0] expect_addr;
  int unsigned              sweep_addr;

  pxo_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned word = 0; word < (WIDTH + 31) / 32; word++) begin
      value = WIDTH'({value, $urandom});
    end
    return value;
  endfunction

  // Drive one access per cycle, or write every word in order while sweeping
  always @(negedge clk) begin
    if (sweep) begin
      en <= 1'b1;
      we <= 1'b1;
      addr <= ADDR_W'(sweep_addr);
      sweep_addr <= sweep_addr == DEPTH - 1 ? 0 : sweep_addr + 1;
    end else begin
      en   <= $urandom_range(99) < access_percent;
      we   <= 1'($urandom_range(1));
      addr <= ADDR_W'($urandom_range(window < DEPTH ? window - 1 : DEPTH - 1));
    end
    wdata <= random_word();
  end

  // Check last cycle's read and apply this cycle's access to the model
  always @(posedge clk) begin
    if (expect_valid) begin
      reads_checked++;
      if (rdata !== expect_data) begin
        errors++;
        if (errors <= 10) begin
          $display("FAIL: ram %0dx%0d at %0t: address %0d read %h, expected %h", DEPTH, WIDTH,
                   $time, expect_addr, rdata, expect_data);
        end
      end
    end
    expect_valid = 1'b0;
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end else if (en) begin
      expect_valid = written[addr];
      expect_data  = model[addr];
      expect_addr  = addr;
    end
  end

  initial begin
    reads_checked = 0;
    errors = 0;
    sweep_addr = 0;
    expect_valid = 1'b0;
    en = 1'b0;
  end

endmodule
