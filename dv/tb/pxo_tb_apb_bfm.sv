// APB4 requester

module pxo_tb_apb_bfm
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [3:0]            pstrb,
    output logic [2:0]            pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  // Accesses, checks and the edge of the last completion
  longint      accesses;
  longint      checks;
  longint      cycle;
  longint      done_cycle;
  time         done_time;
  int unsigned rise_edges;
  int unsigned prot_state;
  int unsigned gap;
  bit          verbose;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    accesses = 0;
    checks = 0;
    cycle = 0;
    done_cycle = -1;
    done_time = 0;
    rise_edges = 0;
    prot_state = 32'h1234_5678;
    if (!$value$plusargs("apb_gap=%d", gap)) begin
      gap = 0;
    end
    verbose = $test$plusargs("apb_verbose");
  end

  // Count edges since rst_n rose, the logic is out of reset after two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_edges <= 0;
    end else if (rise_edges < 1000) begin
      rise_edges <= rise_edges + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic bit out_of_reset();
    return rst_n && rise_edges >= 2;
  endfunction

  // Issue one access, starting at a falling edge
  // Signals change only at falling edges, so the rising edges that the design samples never
  // see a value set and cleared in one time step.
  task automatic issue(input bit write, input logic [APB_ADDR_W-1:0] addr,
                       input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                       output logic [APB_DATA_W-1:0] rdata, output bit err);
    bit first;

    // Drive the setup phase
    paddr = addr;
    pwrite = write;
    pwdata = write ? wdata : '0;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'(rand_next(prot_state));
    psel = 1'b1;
    penable = 1'b0;

    // Enter the access phase and wait for pready
    @(negedge clk);
    penable = 1'b1;
    first = 1'b1;
    forever begin
      #((CLK_LOW_PS / 2) * 1ps);
      if (pready === 1'b1) begin
        break;
      end
      if (first && out_of_reset()) begin
        $fatal(1, "FAIL apb: pready low in the first access cycle at 0x%03h out of reset", addr);
      end
      first = 1'b0;
      @(negedge clk);
    end
    rdata = prdata;
    err = pslverr;
    if ($isunknown(pslverr) || (!write && !err && $isunknown(prdata))) begin
      $fatal(1, "FAIL apb: unknown response at 0x%03h: pslverr %b prdata %h", addr, pslverr,
             prdata);
    end

    // Complete on the rising edge, then leave the bus idle unless another access follows
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    accesses++;
    done_cycle = cycle;
    done_time = $time;
    if (verbose) begin
      $display("[%0d] apb: %s 0x%03h data %08h err %0d", cycle, write ? "write" : "read", addr,
               write ? wdata : rdata, err);
    end
  endtask

  // Serve queued accesses one after the other
  // Callers only queue a request and wait for its completion, so the long access sequence
  // exists once instead of being inlined into every call site of the tests. An access starts
  // at the next falling edge unless one has just completed at this one, so accesses run back
  // to back unless a gap of idle cycles is asked for.
  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } apb_request_t;

  apb_request_t          requests[$];
  longint                requested;
  longint                served;
  logic [APB_DATA_W-1:0] served_rdata;
  bit                    served_err;
  event                  request_event;
  event                  served_event;

  initial begin
    apb_request_t          request;
    logic [APB_DATA_W-1:0] rdata;
    bit                    err;
    requested = 0;
    served = 0;
    served_rdata = '0;
    served_err = 1'b0;
    // Wait on events, not on expressions, which the simulator would evaluate at every step
    forever begin
      while (requests.size() == 0) begin
        @(request_event);
      end
      request = requests.pop_front();
      if ($time != done_time || done_cycle < 0) begin
        @(negedge clk);
      end
      repeat (gap) @(negedge clk);
      issue(request.write, request.addr, request.wdata, request.strb, rdata, err);
      served_rdata = rdata;
      served_err = err;
      served++;
      ->served_event;
    end
  end

  task automatic access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                        output logic [APB_DATA_W-1:0] rdata, output bit err);
    longint ticket;
    requests.push_back('{write: write, addr: addr, wdata: wdata, strb: strb});
    requested++;
    ticket = requested;
    ->request_event;
    while (served < ticket) begin
      @(served_event);
    end
    rdata = served_rdata;
    err = served_err;
  endtask

  // Falling edges since time zero, for writes placed at a given edge
  longint falls;

  initial falls = 0;

  always @(negedge clk) begin
    falls = falls + 1;
  end

  // Start a write whose access phase is the cycle of falling edge target. Its setup phase is
  // driven from the edge before, which must not have passed yet.
  task automatic write_at(input longint target, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] data, output bit err);
    logic [31:0] rdata;

    // Let the edge counter settle first, because a caller woken by a falling edge can run
    // before the count of that edge and would place its access a cycle late
    #1ps;
    if (falls >= target - 1) begin
      $fatal(1, "FAIL apb: access for falling edge %0d asked for at edge %0d", target, falls);
    end
    while (falls < target - 1) begin
      @(negedge clk);
      #1ps;
    end
    issue(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                              input bit expect_err);
    logic [31:0] rdata;
    bit          err;
    access(1'b1, addr, data, 4'hF, rdata, err);
    checks++;
    if (err != expect_err) begin
      $fatal(1, "FAIL apb: write 0x%03h data %08h: pslverr %0d, expected %0d", addr, data, err,
             expect_err);
    end
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    write_expect(addr, data, 1'b0);
  endtask

  task automatic write_err(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    write_expect(addr, data, 1'b1);
  endtask

  task automatic write_strb(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input bit expect_err);
    logic [31:0] rdata;
    bit          err;
    access(1'b1, addr, data, strb, rdata, err);
    checks++;
    if (err != expect_err) begin
      $fatal(1, "FAIL apb: write 0x%03h strobes %04b: pslverr %0d, expected %0d", addr, strb,
             err, expect_err);
    end
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                             input bit expect_err);
    bit err;
    access(1'b0, addr, '0, 4'h0, data, err);
    checks++;
    if (err != expect_err) begin
      $fatal(1, "FAIL apb: read 0x%03h: pslverr %0d, expected %0d (prdata %08h)", addr, err,
             expect_err, data);
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    read_expect(addr, data, 1'b0);
  endtask

  task automatic read_err(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    read_expect(addr, data, 1'b1);
  endtask

  // Read and compare under a mask
  task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    read(addr, data);
    checks++;
    if ((data & mask) !== (expected & mask)) begin
      $fatal(1, "FAIL apb: %s at 0x%03h reads %08h, expected %08h under mask %08h", what, addr,
             data, expected, mask);
    end
  endtask

endmodule
