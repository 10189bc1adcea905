// Register map, reset values and access rules

module pxo_test_regs
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_LOCKED,
    ACC_W1C,
    ACC_WO,
    ACC_SPECIAL
  } access_e;

  typedef struct {
    logic [11:0] addr;
    string       name;
    access_e     access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t regs[$];

  // Window registers of the interface page
  localparam logic [11:0] REG_SEL_DS_THR = REG_WIN_CHEST + 12'h000;
  localparam logic [11:0] REG_SEL_SNR_THR = REG_WIN_CHEST + 12'h004;
  localparam logic [11:0] REG_SEL_STATUS = REG_WIN_CHEST + 12'h008;
  localparam logic [11:0] REG_SEL_DS_MEAS = REG_WIN_CHEST + 12'h00C;
  localparam logic [11:0] REG_SEL_DS_CORR = REG_WIN_CHEST + 12'h010;

  localparam logic [11:0] REG_TRK_CTRL = REG_WIN_TRK + 12'h000;
  localparam logic [11:0] REG_TRK_FLL_GAIN = REG_WIN_TRK + 12'h004;
  localparam logic [11:0] REG_TRK_DLL_GAIN = REG_WIN_TRK + 12'h008;
  localparam logic [11:0] REG_TRK_CP_THR = REG_WIN_TRK + 12'h00C;
  localparam logic [11:0] REG_TRK_DL_SLOTS = REG_WIN_TRK + 12'h010;
  localparam logic [11:0] REG_TRK_DL_SPECIAL = REG_WIN_TRK + 12'h014;
  localparam logic [11:0] REG_TRK_DL_SYMS = REG_WIN_TRK + 12'h018;
  localparam logic [11:0] REG_TRK_DLL_TARGET = REG_WIN_TRK + 12'h01C;
  localparam logic [11:0] REG_TRK_STATUS = REG_WIN_TRK + 12'h020;
  localparam logic [11:0] REG_TRK_NCO = REG_WIN_TRK + 12'h024;
  localparam logic [11:0] REG_TRK_TAU = REG_WIN_TRK + 12'h028;
  localparam logic [11:0] REG_TRK_RATE = REG_WIN_TRK + 12'h02C;

  // Writable fields of SRCH_CTRL without START
  localparam logic [31:0] SRCH_CTRL_MASK = 32'h0000_FFFC;

  function automatic void add(input logic [11:0] addr, input string name, input access_e access,
                              input logic [31:0] reset, input logic [31:0] mask);
    reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    regs.push_back(entry);
  endfunction

  // Defined bits of one staging word
  function automatic logic [31:0] desc_field_mask(input int unsigned k);
    slot_desc_t ones;
    ones = '1;
    ones.slot.rsvd0 = '0;
    ones.slot.rsvd1 = '0;
    ones.alloc.rsvd0 = '0;
    ones.alloc.rsvd1 = '0;
    ones.mode.rsvd1 = '0;
    ones.mode.rsvd2 = '0;
    ones.mode.rsvd3 = '0;
    ones.mode.rsvd4 = '0;
    ones.mode.rsvd5 = '0;
    ones.mode.rsvd6 = '0;
    ones.masks.rsvd0 = '0;
    ones.masks.rsvd1 = '0;
    ones.ssb.rsvd0 = '0;
    ones.ssb.rsvd1 = '0;
    ones.dmrs_ref.rsvd0 = '0;
    for (int p = 0; p < N_RM_PATTERN; p++) begin
      ones.rm[p].lo.rsvd0 = '0;
      ones.rm[p].lo.rsvd1 = '0;
      ones.rm[p].hi.rsvd0 = '0;
      ones.rm[p].hi.rsvd1 = '0;
    end
    ones.rsvd15 = '0;
    return desc_word(ones, k);
  endfunction

  // The register map of the interface specification
  function automatic void build_map();
    add(REG_ID, "ID", ACC_RO, PXO_ID, '1);
    add(REG_VERSION, "VERSION", ACC_RO, PXO_VERSION, '1);
    add(REG_CTRL, "CTRL", ACC_SPECIAL, 32'h0, 32'h3);
    add(REG_STATUS, "STATUS", ACC_RO, 32'h0, '1);
    add(REG_IRQ_STATUS, "IRQ_STATUS", ACC_W1C, 32'h0, 32'hFF);
    add(REG_IRQ_ENABLE, "IRQ_ENABLE", ACC_RW, 32'h0, 32'hFF);
    add(REG_CARRIER, "CARRIER", ACC_LOCKED, 32'h0111_0003, 32'h01FF_0003);
    add(REG_F0_PHASE, "F0_PHASE", ACC_LOCKED, 32'h0, '1);
    add(REG_SSB_CENTER, "SSB_CENTER", ACC_LOCKED, 32'h0, 32'h0001_0FFF);
    add(REG_INGRESS, "INGRESS", ACC_RW, 32'h1000_0001, 32'hFFFF_0001);
    add(REG_NCO_FREQ, "NCO_FREQ", ACC_RW, 32'h0, '1);
    add(REG_TIMING, "TIMING", ACC_LOCKED, 32'h0, 32'h01FF_FFFF);
    add(REG_SLIP, "SLIP", ACC_SPECIAL, 32'h0, 32'h3);
    add(REG_ABS_SLOT, "ABS_SLOT", ACC_SPECIAL, 32'h0, 32'h7FFF);
    add(REG_DRIFT, "DRIFT", ACC_RW, 32'h0, 32'h0000_FFFF);
    add(REG_CHEST, "CHEST", ACC_RW, 32'h8, 32'h0000_000F);
    add(REG_NOISE_FLOOR, "NOISE_FLOOR", ACC_RW, 32'h0010, 32'h0000_FFFF);
    add(REG_LLR_SCALE, "LLR_SCALE", ACC_RW, 32'h0100, 32'h0000_FFFF);
    for (int n = 0; n < N_ANT; n++) begin
      add(REG_DROP_COUNT0 + 12'(4 * n), $sformatf("DROP_COUNT%0d", n), ACC_RO, 32'h0, '1);
    end
    for (int k = 0; k < DESC_WORDS; k++) begin
      add(REG_DESC_DATA0 + 12'(4 * k), $sformatf("DESC_DATA%0d", k), ACC_RW, 32'h0,
          desc_field_mask(k));
    end
    add(REG_DESC_PUSH, "DESC_PUSH", ACC_WO, 32'h0, 32'h0);
    add(REG_QUEUE_STATUS, "QUEUE_STATUS", ACC_RO, 32'h0, '1);
    add(REG_RING_BASE, "RING_BASE", ACC_LOCKED, 32'h0, 32'hFFFF_FFC0);
    add(REG_RING_SIZE, "RING_SIZE", ACC_SPECIAL, 32'h0, 32'h0000_FFFF);
    add(REG_RING_WPTR, "RING_WPTR", ACC_RO, 32'h0, '1);
    add(REG_RING_RPTR, "RING_RPTR", ACC_RW, 32'h0, 32'h0000_FFFF);
    add(REG_AXI_ERR_ADDR, "AXI_ERR_ADDR", ACC_RO, 32'h0, '1);
    add(REG_AXI_ERR_CNT, "AXI_ERR_CNT", ACC_RO, 32'h0, '1);
    add(REG_LATE_CNT, "LATE_CNT", ACC_RO, 32'h0, '1);
    add(REG_OVERRUN_CNT, "OVERRUN_CNT", ACC_RO, 32'h0, '1);
    add(REG_MEAS_INFO, "MEAS_INFO", ACC_RO, 32'h0, '1);
    add(REG_MEAS_COUNT, "MEAS_COUNT", ACC_RO, 32'h0, '1);
    for (int n = 0; n < N_ANT; n++) begin
      add(REG_MEAS_POWER0 + 12'(4 * n), $sformatf("MEAS_POWER%0d", n), ACC_RO, 32'h0, '1);
    end
    add(REG_MEAS_CORR_RE, "MEAS_CORR_RE", ACC_RO, 32'h0, '1);
    add(REG_MEAS_CORR_IM, "MEAS_CORR_IM", ACC_RO, 32'h0, '1);
    add(REG_MEAS_NV01, "MEAS_NV01", ACC_RO, 32'h0, '1);
    add(REG_MEAS_NV23, "MEAS_NV23", ACC_RO, 32'h0, '1);
    add(REG_MEAS_NV_EXP, "MEAS_NV_EXP", ACC_RO, 32'h0, '1);

    // Channel-estimation window
    add(REG_SEL_DS_THR, "SEL_DS_THR", ACC_LOCKED, 32'hF8D6_FCC5, '1);
    add(REG_SEL_SNR_THR, "SEL_SNR_THR", ACC_LOCKED, 32'h000E_141D, 32'h00FF_FFFF);
    add(REG_SEL_STATUS, "SEL_STATUS", ACC_RO, 32'h0, '1);
    add(REG_SEL_DS_MEAS, "SEL_DS_MEAS", ACC_RO, 32'h0, '1);
    add(REG_SEL_DS_CORR, "SEL_DS_CORR", ACC_RO, 32'h0, '1);

    // Search window
    add(REG_SRCH_CTRL, "SRCH_CTRL", ACC_SPECIAL, SRCH_CTRL_RESET, SRCH_CTRL_MASK);
    add(REG_SRCH_THR, "SRCH_THR", ACC_RW, 32'h0000_0900, 32'h0000_FFFF);
    add(REG_SRCH_STATUS, "SRCH_STATUS", ACC_RO, 32'h0, '1);
    add(REG_SRCH_START, "SRCH_START", ACC_RO, 32'h0, '1);
    add(REG_SRCH_PCI, "SRCH_PCI", ACC_RO, 32'h0, '1);
    add(REG_SRCH_CFO, "SRCH_CFO", ACC_RO, 32'h0, '1);
    add(REG_SRCH_CFO_PARTS, "SRCH_CFO_PARTS", ACC_RO, 32'h0, '1);
    add(REG_SRCH_T_OFF, "SRCH_T_OFF", ACC_RO, 32'h0, '1);
    add(REG_SRCH_PSS_AT, "SRCH_PSS_AT", ACC_RO, 32'h0, '1);
    add(REG_SRCH_FRAME, "SRCH_FRAME", ACC_RW, 32'h0, 32'h0001_03FF);
    add(REG_SRCH_SSS_METRIC, "SRCH_SSS_METRIC", ACC_RO, 32'h0, '1);
    add(REG_SRCH_PBCH_METRIC, "SRCH_PBCH_METRIC", ACC_RO, 32'h0, '1);
    add(REG_SRCH_ACQ_AT, "SRCH_ACQ_AT", ACC_RO, 32'h0, '1);
    add(REG_SRCH_ACQ_METRIC, "SRCH_ACQ_METRIC", ACC_RO, 32'h0, '1);

    // Tracking window
    add(REG_TRK_CTRL, "TRK_CTRL", ACC_RW, 32'h0, 32'h0000_0003);
    add(REG_TRK_FLL_GAIN, "TRK_FLL_GAIN", ACC_RW, 32'h0, '1);
    add(REG_TRK_DLL_GAIN, "TRK_DLL_GAIN", ACC_RW, 32'h0, '1);
    add(REG_TRK_CP_THR, "TRK_CP_THR", ACC_RW, 32'h0000_0040, 32'h0000_00FF);
    add(REG_TRK_DL_SLOTS, "TRK_DL_SLOTS", ACC_RW, 32'h000F_FFFF, 32'h000F_FFFF);
    add(REG_TRK_DL_SPECIAL, "TRK_DL_SPECIAL", ACC_RW, 32'h0, 32'h000F_FFFF);
    add(REG_TRK_DL_SYMS, "TRK_DL_SYMS", ACC_RW, 32'h0, 32'h0000_3FFF);
    add(REG_TRK_DLL_TARGET, "TRK_DLL_TARGET", ACC_RW, 32'h0, 32'h0000_FFFF);
    add(REG_TRK_STATUS, "TRK_STATUS", ACC_RO, 32'h0, '1);
    add(REG_TRK_NCO, "TRK_NCO", ACC_RO, 32'h0, '1);
    add(REG_TRK_TAU, "TRK_TAU", ACC_RO, 32'h0, '1);
    add(REG_TRK_RATE, "TRK_RATE", ACC_RO, 32'h0, '1);
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Read every register and compare with its reset value
  task automatic check_reset_values();
    foreach (regs[i]) begin
      if (regs[i].access != ACC_WO) begin
        tb.apb.read_check(regs[i].addr, regs[i].reset, '1, {regs[i].name, " reset value"});
      end
    end
    $display("regs: %0d reset values match", regs.size() - 1);
  endtask

  // Snapshot of the plain read-write registers, to show that refused accesses change nothing
  task automatic snapshot(output logic [31:0] values[$]);
    values.delete();
    foreach (regs[i]) begin
      logic [31:0] value;
      if (regs[i].access == ACC_RW || regs[i].access == ACC_LOCKED) begin
        tb.apb.read(regs[i].addr, value);
        values.push_back(value);
      end
    end
  endtask

  task automatic check_snapshot(input logic [31:0] values[$], input string after);
    int index;
    index = 0;
    foreach (regs[i]) begin
      logic [31:0] value;
      if (regs[i].access == ACC_RW || regs[i].access == ACC_LOCKED) begin
        tb.apb.read(regs[i].addr, value);
        tb.check(value == values[index], $sformatf("%s changed from %08h to %08h after %s",
                                                   regs[i].name, values[index], value, after));
        index++;
      end
    end
  endtask

  // Fill the writable registers with a seeded pattern
  task automatic fill_pattern(input int unsigned seed);
    int unsigned state;
    state = seed;
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW || regs[i].access == ACC_LOCKED) begin
        tb.apb.write(regs[i].addr, rand_next(state));
      end
    end
  endtask

  task automatic check_read_write();
    logic [31:0] patterns[4];
    patterns[0] = '1;
    patterns[1] = 32'hA5A5_5A5A;
    patterns[2] = 32'h5A5A_A5A5;
    patterns[3] = 32'h0;
    foreach (regs[i]) begin
      if (regs[i].access != ACC_RW && regs[i].access != ACC_LOCKED) begin
        continue;
      end
      foreach (patterns[j]) begin
        tb.apb.write(regs[i].addr, patterns[j]);
        tb.apb.read_check(regs[i].addr, patterns[j] & regs[i].mask, '1,
                          $sformatf("%s after writing %08h", regs[i].name, patterns[j]));
      end
      tb.apb.write(regs[i].addr, regs[i].reset);
    end
    $display("regs: read-write registers keep their fields, reserved bits read zero");
  endtask

  task automatic check_unmapped(input int unsigned seed);
    logic [11:0] addrs[$];
    int unsigned state;
    logic [31:0] saved[$];
    addrs = '{12'h018, 12'h01C, 12'h060, 12'h07C, 12'h0C8, 12'h0CC, 12'h0F0, 12'h0FC, 12'h12C,
              12'h13C, 12'h154, 12'h158, 12'h160, 12'h17C, 12'h1B8, 12'h1BC, 12'h1F0, 12'h1F4,
              12'h1F8, 12'h1FC, 12'h200, 12'h800, 12'hFFC};
    state = seed;
    while (addrs.size() < 40) begin
      logic [11:0] addr;
      addr = 12'(rand_next(state)) & 12'hFFC;
      if (!mapped(addr)) begin
        addrs.push_back(addr);
      end
    end
    snapshot(saved);
    foreach (addrs[i]) begin
      tb.apb.read_err(addrs[i]);
      tb.apb.write_err(addrs[i], rand_next(state));
    end

    // Every unaligned byte address of every register
    foreach (regs[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        tb.apb.read_err(regs[i].addr + 12'(offset));
        tb.apb.write_err(regs[i].addr + 12'(offset), rand_next(state));
      end
    end
    check_snapshot(saved, "unmapped and unaligned accesses");
    $display("regs: %0d unmapped and %0d unaligned addresses refused", addrs.size(),
             3 * regs.size());
  endtask

  task automatic check_read_only();
    logic [31:0] saved[$];
    snapshot(saved);
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RO) begin
        tb.apb.write_err(regs[i].addr, ~regs[i].reset);
        tb.apb.read_check(regs[i].addr, regs[i].reset, '1,
                          {regs[i].name, " after a refused write"});
      end
    end
    check_snapshot(saved, "writes to read-only registers");
    $display("regs: writes to read-only registers refused");
  endtask

  // Partial strobes are refused on every writable register and on the push
  task automatic check_strobes();
    logic [31:0] saved[$];
    logic [3:0]  strobes[5];
    logic [31:0] queue;
    strobes = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1011};
    snapshot(saved);
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RO) begin
        continue;
      end
      foreach (strobes[j]) begin
        tb.apb.write_strb(regs[i].addr, 32'hFFFF_FFFF, strobes[j], 1'b1);
      end
    end
    check_snapshot(saved, "partial-strobe writes");
    tb.apb.read_check(REG_QUEUE_STATUS, 32'h0, '1, "QUEUE_STATUS after partial-strobe pushes");
    tb.apb.read(REG_CTRL, queue);
    tb.check_eq(queue, 0, "CTRL after partial-strobe writes");
    $display("regs: partial-strobe writes refused without effect");
  endtask

  // Locked registers refuse writes while enabled
  task automatic check_locked();
    logic [31:0] saved[$];
    logic [31:0] status;
    fill_pattern(7);
    tb.apb.write(REG_RING_SIZE, 32'd8);

    // Keep a carrier that the enable takes
    tb.apb.write(REG_CARRIER, 32'h0018_0000);

    // Keep the tracking loops off, so that NCO_FREQ takes writes
    tb.apb.write(REG_TRK_CTRL, 32'h0);
    snapshot(saved);
    tb.apb.write(REG_CTRL, 32'h1);
    tb.apb.read_check(REG_CTRL, 32'h1, '1, "CTRL after enable");
    tb.apb.read(REG_STATUS, status);
    tb.check(status[1] == 1'b1, "STATUS.ENABLED low after enable");
    foreach (regs[i]) begin
      if (regs[i].access == ACC_LOCKED || regs[i].name == "RING_SIZE") begin
        tb.apb.write_err(regs[i].addr, ~regs[i].reset);
      end
    end
    check_snapshot(saved, "writes to locked registers while enabled");

    // Unlocked registers stay writable while enabled
    tb.apb.write(REG_NCO_FREQ, 32'h1234_5678);
    tb.apb.read_check(REG_NCO_FREQ, 32'h1234_5678, '1, "NCO_FREQ written while enabled");
    tb.apb.write(REG_RING_RPTR, 32'd3);
    tb.apb.read_check(REG_RING_RPTR, 32'd3, '1, "RING_RPTR written while enabled");
    tb.apb.write(REG_CTRL, 32'h0);
    tb.apb.read(REG_STATUS, status);
    tb.check(status[1] == 1'b0, "STATUS.ENABLED high after disable");
    tb.apb.write(REG_CARRIER, 32'h0018_0000);
    tb.apb.read_check(REG_CARRIER, 32'h0018_0000, '1, "CARRIER written after disable");
    $display("regs: locked registers refuse writes while enabled");
  endtask

  // Ring size below 2 is refused, and ring writes restart both pointers
  task automatic check_ring();
    tb.apb.write(REG_RING_SIZE, 32'd6);
    tb.apb.write_err(REG_RING_SIZE, 32'd0);
    tb.apb.write_err(REG_RING_SIZE, 32'd1);
    tb.apb.read_check(REG_RING_SIZE, 32'd6, '1, "RING_SIZE after refused sizes");
    tb.apb.write(REG_RING_SIZE, 32'd2);
    tb.apb.read_check(REG_RING_SIZE, 32'd2, '1, "RING_SIZE of 2");
    tb.apb.write(REG_RING_RPTR, 32'd5);
    tb.apb.read_check(REG_RING_RPTR, 32'd5, '1, "RING_RPTR");
    tb.apb.write(REG_RING_BASE, 32'h8000_0040);
    tb.apb.read_check(REG_RING_RPTR, 32'd0, '1, "RING_RPTR after a RING_BASE write");
    tb.apb.read_check(REG_RING_WPTR, 32'd0, '1, "RING_WPTR after a RING_BASE write");
    tb.apb.write(REG_RING_RPTR, 32'd1);
    tb.apb.write(REG_RING_SIZE, 32'd4);
    tb.apb.read_check(REG_RING_RPTR, 32'd0, '1, "RING_RPTR after a RING_SIZE write");
    tb.apb.write(REG_RING_BASE, 32'hFFFF_FFFF);
    tb.apb.read_check(REG_RING_BASE, 32'hFFFF_FFC0, '1, "RING_BASE low bits");
    $display("regs: ring size and pointer rules hold");
  endtask

  // Slip requests: one bit at a time, none while pending
  task automatic check_slip();
    tb.apb.write_err(REG_SLIP, 32'h3);
    tb.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after a two-bit request");
    tb.apb.write(REG_SLIP, 32'h0);
    tb.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after writing zero");
    tb.apb.write(REG_SLIP, 32'h1);
    tb.apb.read_check(REG_SLIP, 32'h1, '1, "SLIP pending advance");
    tb.apb.write_err(REG_SLIP, 32'h2);
    tb.apb.write_err(REG_SLIP, 32'h1);
    tb.apb.read_check(REG_SLIP, 32'h1, '1, "SLIP after requests while pending");
    $display("regs: slip requests refused while pending or with both bits");
  endtask

  task automatic check_misc();
    logic [31:0] value;

    // A read of the push register is not an error and pushes nothing
    tb.apb.read(REG_DESC_PUSH, value);
    tb.apb.read_check(REG_QUEUE_STATUS, 32'h0, '1, "QUEUE_STATUS after reading DESC_PUSH");

    // The slot in progress is not the written next slot
    tb.apb.write(REG_ABS_SLOT, 32'd123);
    tb.apb.read_check(REG_ABS_SLOT, 32'd0, '1, "ABS_SLOT before any slot started");

    // Slot numbers past 20,479 are refused, the upper bits are ignored
    tb.apb.write_err(REG_ABS_SLOT, 32'd20480);
    tb.apb.write_err(REG_ABS_SLOT, 32'h0000_7FFF);
    tb.apb.write_err(REG_ABS_SLOT, 32'hFFFF_FFFF);
    tb.apb.write(REG_ABS_SLOT, 32'd20479);
    tb.apb.write(REG_ABS_SLOT, 32'hFFFF_0000);
    tb.apb.read_check(REG_ABS_SLOT, 32'd0, '1, "ABS_SLOT after refused slot numbers");

    // The zero staging words break the descriptor checks
    tb.apb.write_err(REG_DESC_PUSH, 32'h1);
    tb.apb.read_check(REG_QUEUE_STATUS, 32'h0, '1, "QUEUE_STATUS after a refused push");
  endtask

  // Wiener set thresholds: locked while enabled, status registers read-only
  task automatic check_chest_window();
    logic [31:0] value;
    tb.apb.write(REG_SEL_DS_THR, 32'h1234_8765);
    tb.apb.write(REG_SEL_SNR_THR, 32'hFF80_7F01);
    tb.apb.read_check(REG_SEL_DS_THR, 32'h1234_8765, '1, "SEL_DS_THR written while disabled");
    tb.apb.read_check(REG_SEL_SNR_THR, 32'h0080_7F01, '1, "SEL_SNR_THR written while disabled");
    tb.apb.write(REG_CTRL, 32'h1);
    tb.apb.write_err(REG_SEL_DS_THR, 32'h0);
    tb.apb.write_err(REG_SEL_SNR_THR, 32'h0);
    tb.apb.read_check(REG_SEL_DS_THR, 32'h1234_8765, '1, "SEL_DS_THR after a locked write");
    tb.apb.read_check(REG_SEL_SNR_THR, 32'h0080_7F01, '1, "SEL_SNR_THR after a locked write");

    // CHEST stays writable while enabled
    tb.apb.write(REG_CHEST, 32'h5);
    tb.apb.read_check(REG_CHEST, 32'h5, '1, "CHEST written while enabled");
    tb.apb.write(REG_CHEST, 32'h8);
    tb.apb.write(REG_CTRL, 32'h0);
    tb.apb.read(REG_STATUS, value);
    tb.check(value[1] == 1'b0, "STATUS.ENABLED high after disable");
    tb.apb.write(REG_SEL_DS_THR, 32'hF8D6_FCC5);
    tb.apb.write(REG_SEL_SNR_THR, 32'h000E_141D);
    tb.apb.read_check(REG_SEL_DS_THR, 32'hF8D6_FCC5, '1, "SEL_DS_THR restored");
    tb.apb.read_check(REG_SEL_SNR_THR, 32'h000E_141D, '1, "SEL_SNR_THR restored");

    // No slot ran, so no choice is reported
    tb.apb.read_check(REG_SEL_STATUS, 32'h0, '1, "SEL_STATUS without a slot");
    $display("regs: WIN_CHEST thresholds lock while enabled, status stays zero without a slot");
  endtask

  // SRCH_CTRL fields, and the writes it refuses with no search running
  task automatic check_search_window();
    tb.apb.write(REG_SRCH_CTRL, 32'h0000_05F4);
    tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_05F4, '1, "SRCH_CTRL N_ID2 1, BURSTS 15, PERIOD 5");
    tb.apb.write(REG_SRCH_CTRL, 32'hFFFF_F82E);
    tb.apb.read_check(REG_SRCH_CTRL, 32'hFFFF_F82E & SRCH_CTRL_MASK, '1,
                      "SRCH_CTRL reserved bits");

    // BURSTS below 2 and PERIOD above 5 are refused
    tb.apb.write(REG_SRCH_CTRL, SRCH_CTRL_RESET);
    tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_020C);
    tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_021C);
    tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_064C);
    tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_074C);
    tb.apb.read_check(REG_SRCH_CTRL, SRCH_CTRL_RESET, '1, "SRCH_CTRL after refused fields");

    // START is refused while CTRL.ENABLE is low
    tb.apb.write_err(REG_SRCH_CTRL, SRCH_CTRL_RESET | 32'h1);
    tb.apb.read_check(REG_SRCH_CTRL, SRCH_CTRL_RESET, '1, "SRCH_CTRL after START while disabled");
    tb.apb.read_check(REG_SRCH_STATUS, 32'h0, '1, "SRCH_STATUS after START while disabled");
    $display("regs: SRCH_CTRL keeps its fields and refuses bad fields and START while disabled");
  endtask

  // Soft reset while idle keeps the configuration and raises its interrupt
  task automatic check_soft_reset_idle();
    logic [31:0] saved[$];
    logic [IRQ_W-1:0] status;
    tb.fw.irq_enable(8'h40);
    tb.check(tb.irq == 1'b0, "irq high before any event");
    snapshot(saved);
    tb.fw.pxo_soft_reset();
    check_snapshot(saved, "a soft reset");
    tb.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after a soft reset");
    tb.apb.read_check(REG_STATUS, 32'h0, 32'h0000_0007, "STATUS flags after a soft reset");
    tb.fw.irq_status(status);
    tb.check(status == 8'h40, $sformatf("IRQ_STATUS %02h after a soft reset, expected 40", status));
    @(negedge tb.clk);
    tb.check(tb.irq == 1'b1, "irq low with SOFT_RESET_DONE enabled and set");

    // W1C: zeros leave it, a one clears it
    tb.fw.irq_clear(8'hBF);
    tb.fw.irq_status(status);
    tb.check(status == 8'h40, "IRQ_STATUS bit 6 cleared by a write of zero to it");
    tb.fw.irq_enable(8'h00);
    @(negedge tb.clk);
    tb.check(tb.irq == 1'b0, "irq high with IRQ_ENABLE zero");
    tb.fw.irq_enable(8'h40);
    tb.fw.irq_clear(8'h40);
    tb.fw.irq_status(status);
    tb.check(status == 8'h00, "IRQ_STATUS bit 6 not cleared by W1C");
    @(negedge tb.clk);
    tb.check(tb.irq == 1'b0, "irq high after W1C");
    $display("regs: soft reset while idle keeps the registers, W1C and irq behave");
  endtask

  initial begin
    if (tb.test_is("top_regs")) begin
      tb.wait_reset_done();
      build_map();
      $display("regs: %0d registers in the map", regs.size());
      check_reset_values();
      check_unmapped(tb.test_seed());
      check_read_only();
      check_read_write();
      check_strobes();
      check_locked();
      check_ring();
      check_slip();
      check_misc();
      check_chest_window();
      check_search_window();
      check_soft_reset_idle();
      tb.pass();
    end
  end

endmodule
