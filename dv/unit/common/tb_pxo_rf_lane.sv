// Register file test lane

module tb_pxo_rf_lane #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned access_percent,
    input  int unsigned window,
    output int unsigned reads_checked,
    output int unsigned same_word_reads,
    output int unsigned errors
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  bit                expect_valid;
  logic [ WIDTH-1:0] expect_data;
  logic [ADDR_W-1:0] expect_addr;

  pxo_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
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

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(window < DEPTH ? window - 1 : DEPTH - 1));
  endfunction

  // Drive both ports independently between edges
  always @(negedge clk) begin
    we <= $urandom_range(99) < access_percent;
    re <= $urandom_range(99) < access_percent;
    waddr <= random_address();
    raddr <= random_address();
    wdata <= random_word();
  end

  // Check last cycle's read, then read before this cycle's write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Contents are undefined after reset
      expect_valid = 1'b0;
      for (int unsigned word = 0; word < DEPTH; word++) written[word] = 1'b0;
    end else begin
      if (expect_valid) begin
        reads_checked++;
        if (rdata !== expect_data) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL: rf %0dx%0d at %0t: address %0d read %h, expected %h", DEPTH, WIDTH,
                     $time, expect_addr, rdata, expect_data);
          end
        end
      end
      expect_valid = 1'b0;
      if (re) begin
        expect_valid = written[raddr];
        expect_data  = model[raddr];
        expect_addr  = raddr;
        if (we && waddr == raddr && written[raddr]) same_word_reads++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
  end

  initial begin
    reads_checked = 0;
    same_word_reads = 0;
    errors = 0;
    we = 1'b0;
    re = 1'b0;
  end

endmodule
