// Top-level testbench harness

module pxo_tb_top
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  logic clk;
  logic rst_n;

  // Sample ports
  logic [N_ANT-1:0]       s_axis_ant_tvalid;
  logic [N_ANT-1:0]       s_axis_ant_tready;
  logic [N_ANT-1:0][31:0] s_axis_ant_tdata;

  // APB4
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  // AXI4 write master
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_ID_W-1:0]   m_axi_awid;
  logic [7:0]            m_axi_awlen;
  logic [2:0]            m_axi_awsize;
  logic [1:0]            m_axi_awburst;
  logic                  m_axi_awlock;
  logic [3:0]            m_axi_awcache;
  logic [2:0]            m_axi_awprot;
  logic [3:0]            m_axi_awqos;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [AXI_ID_W-1:0]   m_axi_bid;
  logic [1:0]            m_axi_bresp;

  // LLR stream
  logic                    m_axis_llr_tvalid;
  logic                    m_axis_llr_tready;
  logic [LLR_DATA_W-1:0]   m_axis_llr_tdata;
  logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep;
  logic                    m_axis_llr_tlast;
  logic [LLR_TUSER_W-1:0]  m_axis_llr_tuser;

  logic irq;

  pxo_tb_clk_rst clk_rst (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Give every flop a reset edge at time zero
  // An event-driven simulator applies an asynchronous reset only on its falling edge. With
  // random initial values the synchronized reset may already be low at time zero, and the
  // flops behind it would keep their random values until the first clock edge, which real
  // level-sensitive reset pins never do.
  initial begin
    force dut.rst_sync_n = 1'b1;
    #(1ps);
    force dut.rst_sync_n = 1'b0;
    #(1ps);
    release dut.rst_sync_n;
  end

  pxo_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_ant_tvalid(s_axis_ant_tvalid),
      .s_axis_ant_tready(s_axis_ant_tready),
      .s_axis_ant_tdata (s_axis_ant_tdata),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .irq              (irq)
  );

  pxo_tb_ant_bfm ant (
      .clk   (clk),
      .tvalid(s_axis_ant_tvalid),
      .tready(s_axis_ant_tready),
      .tdata (s_axis_ant_tdata)
  );

  pxo_tb_apb_bfm apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  pxo_tb_fw fw ();

  pxo_tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr (m_axi_awaddr),
      .awid   (m_axi_awid),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  pxo_tb_llr_sink sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  pxo_tb_scoreboard sb (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  pxo_tb_watchdog dog (
      .clk     (clk),
      .progress((m_axis_llr_tvalid && m_axis_llr_tready) || (m_axi_bvalid && m_axi_bready))
  );

`ifdef PXO_TB_UNIT_MON
  pxo_tb_unit_mon mon ();
`endif

`ifdef PXO_TB_COVER
  pxo_tb_cover plan_cover ();
`endif

  // Test selection and verdict
  string       test_name;
  bit          test_claimed;
  longint      checks;
  int unsigned seed;

  initial begin
    checks = 0;
    test_claimed = 1'b0;
    if (!$value$plusargs("name=%s", test_name) && !$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    #(10 * CLK_PERIOD_PS * 1ps);
    if (!test_claimed) begin
      $fatal(1, "FAIL %s: no test of that name in this build", test_name);
    end
  end

  // Release the power-on reset after a few cycles
  initial begin
    clk_rst.release_reset(5);
  end

  function automatic bit test_is(input string name);
    string requested;
    if (!$value$plusargs("test=%s", requested) || requested != name) begin
      return 1'b0;
    end
    test_claimed = 1'b1;
    return 1'b1;
  endfunction

  function automatic int unsigned test_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  task automatic fail(input string message);
    $display("FAIL %s: %s", test_name, message);
    $fatal(1, "FAIL %s", test_name);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  task automatic check_eq(input longint actual, input longint expected, input string what);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is %0d (0x%0h), expected %0d (0x%0h)", what, actual, actual, expected,
                     expected));
    end
  endtask

  // Print the verdict only when checks ran
  task automatic pass();
    longint total;
    total = checks + apb.checks + sb.checks;
    if (total == 0) begin
      fail("no check ran");
    end

    // Refuse a pass while the scoreboard still waits for a slot or a record
    if (!sb.all_done()) begin
      fail("the scoreboard still expects a slot or a record");
    end
    $display("checks: %0d test, %0d APB, %0d scoreboard", checks, apb.checks, sb.checks);
    $display("PASS %s", test_name);
    $finish;
  endtask

  task automatic wait_reset_done();
    while (!rst_n) begin
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
  endtask

  // Record of a dispatched slot with its counts from the RE map
  function automatic comp_rec_t slot_record(input slot_desc_t desc, input int unsigned seq,
                                            input status_e status);
    comp_rec_t rec;
    rec = '0;
    rec.tag = desc.slot.tag;
    rec.status = status;
    rec.layers = desc.mode.layers;
    rec.abs_slot = desc.slot.abs_slot;
    rec.llr_count = desc_llr_count(desc);
    rec.re_count = 16'(desc_re_count(desc));
    rec.seq = 16'(seq);
    return rec;
  endfunction

  // Leave out the fields that depend on the samples
  function automatic comp_rec_t slot_record_mask();
    comp_rec_t mask;
    mask = '1;
    mask.fft_sat_count = '0;
    mask.clamp_count = '0;
    mask.sinr_sum = '0;
    return mask;
  endfunction

  // Expected record of a dispatched slot. A test that checks the tracking figures on its own
  // leaves them out of the record compare.
  task automatic expect_ok(input slot_desc_t desc, input int unsigned seq, input bit may_overrun,
                           input bit skip_tracking = 1'b0);
    comp_rec_t mask;
    mask = slot_record_mask();
    if (may_overrun) begin
      mask.status = status_e'(4'd0);
    end
    if (skip_tracking) begin
      mask.residual_cfo = '0;
      mask.timing_error = '0;
    end
    sb.expect_record(slot_record(desc, seq, ST_OK), mask, 1'b0);
    sb.expect_slot(desc.slot.tag, desc.slot.abs_slot, desc_llr_count(desc), 1'b0);
  endtask

  // Expected record of a dispatched slot that completes OVERRUN with its full counts
  task automatic expect_overrun(input slot_desc_t desc, input int unsigned seq);
    sb.expect_record(slot_record(desc, seq, ST_OVERRUN), slot_record_mask(), 1'b0);
    sb.expect_slot(desc.slot.tag, desc.slot.abs_slot, desc_llr_count(desc), 1'b0);
  endtask

  // Expected record of a descriptor retired LATE, with no counts, which may be missing when
  // optional
  task automatic expect_late(input slot_desc_t desc, input int unsigned seq,
                             input bit optional = 1'b0);
    comp_rec_t rec;
    rec = slot_record(desc, seq, ST_LATE);
    rec.llr_count = '0;
    rec.re_count = '0;
    sb.expect_record(rec, '1, optional);
  endtask

  // Slot number that ABS_SLOT reads
  task automatic expect_abs_slot(input int unsigned slot, input string when);
    int unsigned current;
    fw.current_slot(current);
    check_eq(current, slot, {"ABS_SLOT ", when});
  endtask

  // Wait for every expected slot and record, failing after a bound of idle cycles
  task automatic wait_all(input longint idle_bound, input string what);
    dog.arm(idle_bound, what);
    while (!sb.all_done()) begin
      repeat (64) @(posedge clk);
      sb.check_records(fw.ring_base, fw.ring_size);
    end
    dog.disarm();
    sb.final_check();
  endtask

  // Wait until the given number of record bursts has completed
  task automatic wait_bursts(input int unsigned count, input longint idle_bound,
                             input string what);
    dog.arm(idle_bound, what);
    while (mem.bursts.size() < count) begin
      @(posedge clk);
    end
    dog.disarm();
    #1ps;
  endtask

  // Wait for a number of cycles, watching the records
  task automatic run_cycles(input longint cycles);
    for (longint i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i % 256 == 255) begin
        sb.check_records(fw.ring_base, fw.ring_size);
      end
    end
    #1ps;
  endtask

  // Every port idle, as the table of port states in reset gives
  function automatic string ports_busy();
    string busy;
    busy = "";
    if (s_axis_ant_tready !== '0) busy = {busy, " s_axis_ant_tready"};
    if (pready !== 1'b0) busy = {busy, " pready"};
    if (m_axi_awvalid !== 1'b0) busy = {busy, " m_axi_awvalid"};
    if (m_axi_wvalid !== 1'b0) busy = {busy, " m_axi_wvalid"};
    if (m_axi_bready !== 1'b0) busy = {busy, " m_axi_bready"};
    if (m_axis_llr_tvalid !== 1'b0) busy = {busy, " m_axis_llr_tvalid"};
    if (irq !== 1'b0) busy = {busy, " irq"};
    return busy;
  endfunction

  // Small carrier, known timing, ring of 64 records, noise on the antennas
  task automatic setup_basic(input int unsigned fft_code, input int unsigned n_rb,
                             input int unsigned first_slot);
    wait_reset_done();
    fw.pxo_carrier(fft_points(fft_code), 30, n_rb, 4, 0.0);
    fw.pxo_ssb_center(0, 1'b0);
    fw.pxo_timing(0, 4);
    fw.pxo_ring(32'h1000_0000, 64);
    fw.pxo_abs_slot(first_slot);
    ant.use_noise(2000, test_seed());
    ant.set_pace(3);
  endtask

  // Vector index where slot k after enable starts
  function automatic longint slot_vector(input int unsigned k);
    return longint'(fw.grid_offset) + longint'(k) * slot_samples(fw.fft_code);
  endfunction

  task automatic wait_slot_point(input int unsigned k, input int unsigned sym,
                                 input int unsigned extra);
    ant.wait_vectors(slot_vector(k) + sym_offset(fw.fft_code, sym) + extra);
  endtask

endmodule
