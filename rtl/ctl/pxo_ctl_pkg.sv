// Control unit internal types

package pxo_ctl_pkg;

  import pxo_pkg::*;

  localparam int unsigned SEQ_W = 16;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned CLAMP_W = 16;
  localparam int unsigned RETIRE_DEPTH = 16;
  localparam int unsigned RETIRE_PTR_W = 4;
  localparam int unsigned COMP_CNT_W = 5;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned BEAT_W = 2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // Defined bits of each descriptor word
  localparam logic [DESC_WORDS-1:0][31:0] DESC_WORD_MASK = {
    32'h0000_0000,
    32'h3FFF_0FFF,
    32'h9FFF_01FF,
    32'h3FFF_0FFF,
    32'h9FFF_01FF,
    32'h3FFF_0FFF,
    32'h9FFF_01FF,
    32'h3FFF_0FFF,
    32'h9FFF_01FF,
    32'h0000_1FFF,
    32'h001F_01FF,
    32'hFFFF_FFFF,
    32'h3FFF_3FFF,
    32'h1333_37FF,
    32'h01FF_01FF,
    32'h01FF_7FFF
  };

  localparam int unsigned DESC_BITS = DESC_WORDS * 32;

  // Count the defined descriptor bits
  function automatic int unsigned pxo_ctl_desc_defined();
    int unsigned count;
    count = 0;
    for (int unsigned bit_index = 0; bit_index < DESC_BITS; bit_index++) begin
      if (DESC_WORD_MASK[bit_index/32][bit_index%32]) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam int unsigned DESC_PACKED_W = pxo_ctl_desc_defined();

  typedef logic [DESC_PACKED_W-1:0] desc_packed_t;

  // Keep only the defined bits of a descriptor, lowest first
  function automatic desc_packed_t pxo_ctl_desc_pack(input slot_desc_t desc);
    logic [DESC_BITS-1:0] bits;
    desc_packed_t packed_bits;
    int unsigned index;
    bits = desc;
    packed_bits = '0;
    index = 0;
    for (int unsigned bit_index = 0; bit_index < DESC_BITS; bit_index++) begin
      if (DESC_WORD_MASK[bit_index/32][bit_index%32]) begin
        packed_bits[index] = bits[bit_index];
        index++;
      end
    end
    return packed_bits;
  endfunction

  // Restore a descriptor, with its reserved bits zero
  function automatic slot_desc_t pxo_ctl_desc_unpack(input desc_packed_t packed_bits);
    logic [DESC_BITS-1:0] bits;
    int unsigned index;
    bits  = '0;
    index = 0;
    for (int unsigned bit_index = 0; bit_index < DESC_BITS; bit_index++) begin
      if (DESC_WORD_MASK[bit_index/32][bit_index%32]) begin
        bits[bit_index] = packed_bits[index];
        index++;
      end
    end
    return slot_desc_t'(bits);
  endfunction

  // Queue entry, the descriptor with its push number and derived masks
  typedef struct packed {
    slot_desc_t       desc;
    seq_t             seq;
    logic [N_SYM-1:0] eq_mask;
    logic [N_SYM-1:0] dmrs_first;
  } queue_entry_t;

  // Queue entry as stored, the descriptor without its reserved bits
  typedef struct packed {
    desc_packed_t     desc;
    seq_t             seq;
    logic [N_SYM-1:0] eq_mask;
    logic [N_SYM-1:0] dmrs_first;
  } queue_store_t;

  // Retire-order entry, one per descriptor that left the queue
  typedef struct packed {
    logic       late;
    seq_t       seq;
    logic [7:0] tag;
    abs_slot_t  abs_slot;
    logic [2:0] layers;
  } retire_entry_t;

  // Completion FIFO entry, the non-constant fields of a record
  typedef struct packed {
    logic [7:0]               tag;
    status_e                  status;
    logic [2:0]               layers;
    abs_slot_t                abs_slot;
    logic [31:0]              llr_count;
    logic [15:0]              re_count;
    logic [15:0]              fft_sat_count;
    logic [CLAMP_W-1:0]       clamp_count;
    logic [N_LAYER-1:0][31:0] sinr_sum;
    logic signed [15:0]       residual_cfo;
    logic signed [15:0]       timing_error;
    seq_t                     seq;
  } comp_entry_t;

  // Completion record from a FIFO entry
  function automatic comp_rec_t pxo_ctl_record(input comp_entry_t entry);
    comp_rec_t rec;
    rec = '0;
    rec.tag = entry.tag;
    rec.status = entry.status;
    rec.layers = entry.layers;
    rec.abs_slot = entry.abs_slot;
    rec.llr_count = entry.llr_count;
    rec.re_count = entry.re_count;
    rec.fft_sat_count = entry.fft_sat_count;
    rec.clamp_count = entry.clamp_count;
    rec.sinr_sum = entry.sinr_sum;
    rec.residual_cfo = entry.residual_cfo;
    rec.timing_error = entry.timing_error;
    rec.seq = entry.seq;
    return rec;
  endfunction

  // Latest channel measurements as firmware reads them
  typedef struct packed {
    logic [OCC_W-1:0]       occ;
    logic [DMRS_RE_W-1:0]   count;
    exp_t                   exponent;
    logic [N_ANT-1:0][31:0] power;
    logic [31:0]            corr_re;
    logic [31:0]            corr_im;
    exp_t                   nv_exp;
    logic [N_ANT-1:0][15:0] nv;
  } meas_reg_t;

endpackage
