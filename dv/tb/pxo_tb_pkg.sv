// Testbench definitions

package pxo_tb_pkg;

  import pxo_pkg::*;

  // The functions marked no_inline_task below are called from hundreds of test steps. Kept
  // out of line, they are compiled once instead of into every caller, which keeps the
  // top-level testbench's build time down.

  // Clock
  localparam int unsigned CLK_PERIOD_PS = 2713;
  localparam int unsigned CLK_HIGH_PS = 1356;
  localparam int unsigned CLK_LOW_PS = CLK_PERIOD_PS - CLK_HIGH_PS;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // LLR sink ready patterns
  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_PERIODIC,
    SINK_HOLD
  } sink_mode_e;

  // One LLR slot as received or expected
  typedef struct {
    int unsigned tag;
    int unsigned beats;
    int unsigned llr_count;
    bit          aborted;
    bit          hard_cut;
  } llr_slot_t;

  // One completed record burst
  typedef struct {
    logic [31:0] addr;
    logic [31:0] words[REC_WORDS];
    logic [1:0]  resp;
    longint      cycle;
  } rec_burst_t;

  // Search window registers
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_CTRL         = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_THR          = 12'h184;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_STATUS       = 12'h188;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_START        = 12'h18C;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_PCI          = 12'h190;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_CFO          = 12'h194;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_CFO_PARTS    = 12'h198;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_T_OFF        = 12'h19C;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_PSS_AT       = 12'h1A0;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_FRAME        = 12'h1A4;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_SSS_METRIC   = 12'h1A8;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_PBCH_METRIC  = 12'h1AC;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_ACQ_AT       = 12'h1B0;
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_ACQ_METRIC   = 12'h1B4;
  localparam int unsigned SRCH_WORDS = 14;
  localparam logic [31:0] SRCH_CTRL_RESET = 32'h0000_424C;
  localparam logic [31:0] SRCH_THR_RESET = 32'h0000_0900;
  localparam int unsigned SRCH_N_ID2_ANY = 3;

  // SRCH_STATUS.STATE
  localparam int unsigned SRCH_IDLE = 0;
  localparam int unsigned SRCH_ACQUIRE = 1;
  localparam int unsigned SRCH_CONFIRM = 2;
  localparam int unsigned SRCH_FOUND = 3;
  localparam int unsigned SRCH_NOT_FOUND = 4;
  localparam int unsigned SRCH_ABORTED = 5;

  // Outcome of a search as firmware reads it, with the whole window
  typedef struct {
    int unsigned state;
    int unsigned bursts_seen;
    bit          rate_error;
    int unsigned pci;
    int unsigned ssb_index;
    int unsigned n_id2;
    int          cfo_hz;
    int unsigned t_off;
    longint      done_vector;
    logic [31:0] window[SRCH_WORDS];
  } search_result_t;

  function automatic string srch_state_name(input int unsigned state);
    case (state)
      SRCH_IDLE: return "IDLE";
      SRCH_ACQUIRE: return "ACQUIRE";
      SRCH_CONFIRM: return "CONFIRM";
      SRCH_FOUND: return "FOUND";
      SRCH_NOT_FOUND: return "NOT_FOUND";
      SRCH_ABORTED: return "ABORTED";
      default: return $sformatf("state%0d", state);
    endcase
  endfunction

  // SRCH_CTRL.PERIOD code of an SSB period in ms, 7 for a period the register cannot hold
  function automatic int unsigned srch_period_code(input int unsigned period_ms);
    case (period_ms)
      5: return 0;
      10: return 1;
      20: return 2;
      40: return 3;
      80: return 4;
      160: return 5;
      default: return 7;
    endcase
  endfunction

  function automatic int unsigned srch_period_ms(input int unsigned code);
    case (code)
      0: return 5;
      1: return 10;
      2: return 20;
      3: return 40;
      4: return 80;
      default: return 160;
    endcase
  endfunction

  // Advance a xorshift32 state and return it
  function automatic int unsigned rand_next(ref int unsigned state);
    int unsigned x;
    x = (state == 0) ? 32'h9E37_79B9 : state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    state = x;
    return x;
  endfunction

  // Uniform value in 0 to range - 1
  function automatic int unsigned rand_below(ref int unsigned state, input int unsigned range);
    int unsigned value;
    value = rand_next(state);
    return (range == 0) ? 0 : value % range;
  endfunction

  // Samples per symbol and per slot for an FFT size
  function automatic int unsigned fft_points(input int unsigned fft_code);
    return 512 << fft_code;
  endfunction

  // Symbol 0 carries N/64 extra CP samples on top of 9N/128
  function automatic int unsigned sym_samples(input int unsigned fft_code, input int unsigned sym);
    int unsigned points;
    points = fft_points(fft_code);
    return points + (9 * points) / 128 + ((sym == 0) ? points / 64 : 0);
  endfunction

  function automatic int unsigned slot_samples(input int unsigned fft_code);
    return 15 * fft_points(fft_code);
  endfunction

  // First vector of a symbol, counted from the start of its slot
  function automatic int unsigned sym_offset(input int unsigned fft_code, input int unsigned sym);
    /* verilator no_inline_task */
    int unsigned offset;
    offset = 0;
    for (int unsigned s = 0; s < sym; s++) begin
      offset += sym_samples(fft_code, s);
    end
    return offset;
  endfunction

  // Bits per modulation symbol
  function automatic int unsigned qam_bits(input qam_e qam);
    return 2 * (int'(qam) + 1);
  endfunction

  // CDM group of a DMRS subcarrier inside its RB
  function automatic int unsigned dmrs_sc_group(input dmrs_type_e dmrs_type, input int unsigned sc);
    return (dmrs_type == DMRS_TYPE1) ? sc % 2 : (sc % 6) / 2;
  endfunction

  // Whether one RE is excluded from the LLR stream
  function automatic bit re_excluded(input slot_desc_t desc, input int unsigned sym,
                                     input int unsigned rb, input int unsigned sc);
    /* verilator no_inline_task */
    int unsigned ssb_lo;
    int unsigned ssb_hi;
    if (desc.masks.dmrs_sym_mask[sym] &&
        dmrs_sc_group(desc.mode.dmrs_type, sc) < int'(desc.mode.cdm_no_data)) begin
      return 1'b1;
    end
    ssb_lo = desc.ssb.rb_start;
    ssb_hi = ssb_lo + desc.ssb.rb_count;
    if (desc.masks.ssb_sym_mask[sym] && rb >= ssb_lo && rb < ssb_hi) begin
      return 1'b1;
    end
    for (int p = 0; p < N_RM_PATTERN; p++) begin
      rm_pattern_t pattern;
      int unsigned rm_lo;
      int unsigned rm_hi;
      int unsigned period;
      pattern = desc.rm[p];
      rm_lo = pattern.lo.rb_start;
      rm_hi = rm_lo + pattern.lo.rb_count;
      period = (pattern.lo.rb_period == 0) ? 1 : pattern.lo.rb_period;
      if (pattern.lo.enable && pattern.hi.sym_mask[sym] && pattern.hi.sc_mask[sc] &&
          rb >= rm_lo && rb < rm_hi && ((rb - rm_lo) % period) == 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Count the demapped REs of a descriptor from the LLR stream rules
  function automatic int unsigned desc_re_count(input slot_desc_t desc);
    /* verilator no_inline_task */
    int unsigned count;
    int unsigned sym_end;
    int unsigned rb_end;
    count = 0;
    sym_end = desc.mode.sym_start + desc.mode.sym_count;
    rb_end = desc.alloc.rb_start + desc.alloc.rb_count;
    for (int unsigned sym = desc.mode.sym_start; sym < sym_end && sym < N_SYM; sym++) begin
      for (int unsigned rb = desc.alloc.rb_start; rb < rb_end; rb++) begin
        for (int unsigned sc = 0; sc < SC_PER_RB; sc++) begin
          if (!re_excluded(desc, sym, rb, sc)) begin
            count++;
          end
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned desc_llr_count(input slot_desc_t desc);

    /* verilator no_inline_task */
    return desc_re_count(desc) * desc.mode.layers * qam_bits(desc.mode.qam);
  endfunction

  // A small valid descriptor: one layer of QPSK on four RBs, DMRS type 1 at symbol 2
  function automatic slot_desc_t desc_default(input int unsigned abs_slot, input int unsigned tag);
    slot_desc_t desc;
    desc = '0;
    desc.slot.abs_slot = abs_slot_t'(abs_slot);
    desc.slot.tag = 8'(tag);
    desc.slot.time_mode = TIME_HOLD;
    desc.alloc.rb_start = '0;
    desc.alloc.rb_count = 9'd4;
    desc.mode.sym_start = 4'd2;
    desc.mode.sym_count = 4'd12;
    desc.mode.layers = 3'd1;
    desc.mode.qam = QAM_QPSK;
    desc.mode.dmrs_type = DMRS_TYPE1;
    desc.mode.dmrs_double = 1'b0;
    desc.mode.cdm_no_data = 2'd1;
    desc.mode.prg_size = PRG_2;
    desc.mode.n_scid = 1'b0;
    desc.masks.dmrs_sym_mask = 14'b00_0000_0000_0100;
    desc.dmrs.port = {4'd3, 4'd2, 4'd1, 4'd0};
    desc.dmrs.n_id = 16'd501;
    desc.dmrs_ref.ref_rb = '0;
    return desc;
  endfunction

  // Descriptor word k
  function automatic logic [31:0] desc_word(input slot_desc_t desc, input int unsigned k);
    /* verilator no_inline_task */
    logic [DESC_WORDS*32-1:0] bits;
    bits = desc;
    return bits[k*32+:32];
  endfunction

  // Record field access
  function automatic comp_rec_t rec_from_words(input logic [31:0] words[REC_WORDS]);
    /* verilator no_inline_task */
    logic [REC_WORDS*32-1:0] bits;
    for (int k = 0; k < REC_WORDS; k++) begin
      bits[k*32+:32] = words[k];
    end
    return comp_rec_t'(bits);
  endfunction

  function automatic string status_name(input logic [3:0] status);
    case (status)
      4'd0: return "OK";
      4'd1: return "LATE";
      4'd2: return "OVERRUN";
      4'd3: return "INPUT_ERROR";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  function automatic string rec_string(input comp_rec_t rec);

    /* verilator no_inline_task */
    return $sformatf("tag 0x%02h slot %0d seq %0d status %s layers %0d llr %0d re %0d", rec.tag,
                     rec.abs_slot, rec.seq, status_name(rec.status), rec.layers, rec.llr_count,
                     rec.re_count);
  endfunction

  function automatic string desc_string(input slot_desc_t desc);

    /* verilator no_inline_task */
    return $sformatf("tag 0x%02h slot %0d rb %0d+%0d sym %0d+%0d layers %0d qam %0d dmrs 0x%04h",
                     desc.slot.tag, desc.slot.abs_slot, desc.alloc.rb_start,
                     desc.alloc.rb_count, desc.mode.sym_start, desc.mode.sym_count,
                     desc.mode.layers, desc.mode.qam, desc.masks.dmrs_sym_mask);
  endfunction

  // Modular slot arithmetic
  function automatic int unsigned slot_add(input int unsigned slot, input int delta);
    int value;
    value = (int'(slot) + delta) % int'(ABS_SLOT_MOD);
    if (value < 0) begin
      value += int'(ABS_SLOT_MOD);
    end
    return value;
  endfunction

endpackage
