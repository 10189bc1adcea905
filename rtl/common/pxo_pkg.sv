// Proximate-OFDM shared definitions

package pxo_pkg;

  // Carrier and array sizes
  localparam int unsigned N_ANT = 4;
  localparam int unsigned N_LAYER = 4;
  localparam int unsigned ANT_W = 2;
  localparam int unsigned LAYER_W = 2;
  localparam int unsigned FFT_LOG2_MAX = 12;
  localparam int unsigned FFT_MAX = 4096;
  localparam int unsigned BIN_W = FFT_LOG2_MAX - 1;
  localparam int unsigned N_RB_MAX = 273;
  localparam int unsigned RB_W = 9;
  localparam int unsigned SC_PER_RB = 12;
  localparam int unsigned N_SC_MAX = N_RB_MAX * SC_PER_RB;
  localparam int unsigned SC_W = 12;
  localparam int unsigned HALF_SC_MAX = N_SC_MAX / 2;
  localparam int unsigned N_SYM = 14;
  localparam int unsigned SYM_W = 4;
  localparam int unsigned N_OCC_MAX = 4;
  localparam int unsigned N_OCC_DOUBLE_MAX = 2;
  localparam int unsigned OCC_W = 2;
  localparam int unsigned N_RM_PATTERN = 4;

  // REB ring of two slots of symbols
  localparam int unsigned N_REB_POS = 2 * N_SYM;
  localparam int unsigned REB_POS_W = 5;

  // Sample and RE formats
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned ENERGY_W = 48;
  localparam int unsigned SAT_W = 16;

  // Slot numbering
  localparam int unsigned ABS_SLOT_W = 15;
  localparam int unsigned ABS_SLOT_MOD = 20480;
  localparam int unsigned ABS_SLOT_HALF = ABS_SLOT_MOD / 2;
  localparam int unsigned SLOTS_PER_FRAME = 20;

  // Queues and tables
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_CNT_W = 5;
  localparam int unsigned INFLIGHT_DEPTH = 8;
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned COMP_FIFO_DEPTH = 16;

  // Register interface
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Register windows of unit register blocks, 16 registers each
  localparam int unsigned WIN_ADDR_W = 6;
  localparam int unsigned N_WIN = 3;
  localparam int unsigned WIN_CHEST = 0;
  localparam int unsigned WIN_SRCH = 1;
  localparam int unsigned WIN_TRK = 2;

  // Completion record master
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned REC_BYTES = 64;
  localparam int unsigned REC_BEATS = REC_BYTES / (AXI_DATA_W / 8);

  // LLR stream
  localparam int unsigned LLR_W = 8;
  localparam int unsigned LLR_PER_BEAT = 16;
  localparam int unsigned LLR_DATA_W = LLR_W * LLR_PER_BEAT;
  localparam int unsigned LLR_TUSER_W = 16;
  localparam int unsigned LLR_MAX = 127;

  // REB read latency in cycles from accept to data
  localparam int unsigned REB_RD_LAT = 2;

  // Weight buffer read latency in cycles from accept to data
  localparam int unsigned WBUF_RD_LAT = 2;

  // Descriptor staging words
  localparam int unsigned DESC_WORDS = 16;
  localparam int unsigned REC_WORDS = 16;

  typedef logic [ABS_SLOT_W-1:0] abs_slot_t;
  typedef logic [INFLIGHT_W-1:0] inflight_idx_t;
  typedef logic [REB_POS_W-1:0] reb_pos_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  // Complex sample, real part in the low half
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx16_t;

  typedef cplx16_t [N_ANT-1:0] ant_vec_t;

  // Resource element from the FFT output on, with fraction bits below the sample scale
  localparam int unsigned RE_W = 19;
  localparam int unsigned RE_FRAC_W = RE_W - SAMPLE_W;

  typedef struct packed {
    logic signed [RE_W-1:0] im;
    logic signed [RE_W-1:0] re;
  } cplx_re_t;

  typedef cplx_re_t [N_ANT-1:0] re_vec_t;

  typedef enum logic [1:0] {
    FFT_512  = 2'd0,
    FFT_1024 = 2'd1,
    FFT_2048 = 2'd2,
    FFT_4096 = 2'd3
  } fft_size_e;

  typedef enum logic [1:0] {
    QAM_QPSK = 2'd0,
    QAM_16   = 2'd1,
    QAM_64   = 2'd2,
    QAM_256  = 2'd3
  } qam_e;

  typedef enum logic {
    DMRS_TYPE1 = 1'b0,
    DMRS_TYPE2 = 1'b1
  } dmrs_type_e;

  typedef enum logic {
    TIME_HOLD   = 1'b0,
    TIME_INTERP = 1'b1
  } time_mode_e;

  typedef enum logic [1:0] {
    PRG_2  = 2'd0,
    PRG_4  = 2'd1,
    PRG_WB = 2'd2
  } prg_size_e;

  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_LATE        = 4'd1,
    ST_OVERRUN     = 4'd2,
    ST_INPUT_ERROR = 4'd3
  } status_e;

  // Descriptor word 0
  typedef struct packed {
    logic [6:0]            rsvd1;
    time_mode_e            time_mode;
    logic [7:0]            tag;
    logic                  rsvd0;
    abs_slot_t             abs_slot;
  } desc_slot_t;

  // Descriptor word 1
  typedef struct packed {
    logic [6:0]            rsvd1;
    logic [RB_W-1:0]       rb_count;
    logic [6:0]            rsvd0;
    logic [RB_W-1:0]       rb_start;
  } desc_alloc_t;

  // Descriptor word 2
  typedef struct packed {
    logic [2:0]            rsvd6;
    logic                  n_scid;
    logic [1:0]            rsvd5;
    prg_size_e             prg_size;
    logic [1:0]            rsvd4;
    logic [1:0]            cdm_no_data;
    logic [1:0]            rsvd3;
    logic                  dmrs_double;
    dmrs_type_e            dmrs_type;
    logic [1:0]            rsvd2;
    qam_e                  qam;
    logic                  rsvd1;
    logic [2:0]            layers;
    logic [SYM_W-1:0]      sym_count;
    logic [SYM_W-1:0]      sym_start;
  } desc_mode_t;

  // Descriptor word 3
  typedef struct packed {
    logic [1:0]            rsvd1;
    logic [N_SYM-1:0]      ssb_sym_mask;
    logic [1:0]            rsvd0;
    logic [N_SYM-1:0]      dmrs_sym_mask;
  } desc_masks_t;

  // Descriptor word 4, port p means antenna port 1000 + p
  typedef struct packed {
    logic [15:0]           n_id;
    logic [N_LAYER-1:0][3:0] port;
  } desc_dmrs_t;

  // Descriptor word 5
  typedef struct packed {
    logic [10:0]           rsvd1;
    logic [4:0]            rb_count;
    logic [6:0]            rsvd0;
    logic [RB_W-1:0]       rb_start;
  } desc_ssb_t;

  // Descriptor word 6, signed RB offset of carrier RB 0 from the DMRS reference point
  typedef struct packed {
    logic [18:0]           rsvd0;
    logic signed [12:0]    ref_rb;
  } desc_ref_t;

  // Rate-matching pattern, low word
  typedef struct packed {
    logic                  enable;
    logic [1:0]            rsvd1;
    logic [3:0]            rb_period;
    logic [RB_W-1:0]       rb_count;
    logic [6:0]            rsvd0;
    logic [RB_W-1:0]       rb_start;
  } rm_lo_t;

  // Rate-matching pattern, high word
  typedef struct packed {
    logic [1:0]            rsvd1;
    logic [N_SYM-1:0]      sym_mask;
    logic [3:0]            rsvd0;
    logic [SC_PER_RB-1:0]  sc_mask;
  } rm_hi_t;

  typedef struct packed {
    rm_hi_t hi;
    rm_lo_t lo;
  } rm_pattern_t;

  // Slot descriptor, word k is bits [32k+31:32k]
  typedef struct packed {
    logic [31:0]                        rsvd15;
    rm_pattern_t [N_RM_PATTERN-1:0]     rm;
    desc_ref_t                          dmrs_ref;
    desc_ssb_t                          ssb;
    desc_dmrs_t                         dmrs;
    desc_masks_t                        masks;
    desc_mode_t                         mode;
    desc_alloc_t                        alloc;
    desc_slot_t                         slot;
  } slot_desc_t;

  // Completion record, word k is bits [32k+31:32k], AXI beat b holds words 4b to 4b+3
  typedef struct packed {
    logic [5:0][31:0]                   rsvd10;
    logic [15:0]                        rsvd9;
    logic [15:0]                        seq;
    logic [N_LAYER-1:0][31:0]           sinr_sum;
    logic signed [15:0]                 timing_error;
    logic signed [15:0]                 residual_cfo;
    logic [15:0]                        rsvd3;
    logic [15:0]                        clamp_count;
    logic [15:0]                        fft_sat_count;
    logic [15:0]                        re_count;
    logic [31:0]                        llr_count;
    logic                               rsvd0b;
    abs_slot_t                          abs_slot;
    logic                               rsvd0a;
    logic [2:0]                         layers;
    status_e                            status;
    logic [7:0]                         tag;
  } comp_rec_t;

  // In-flight table entry
  typedef struct packed {
    logic                               valid;
    logic                               overrun;
    logic                               input_error;
    logic signed [15:0]                 drift;
    slot_desc_t                         desc;
  } inflight_t;

  typedef inflight_t [INFLIGHT_DEPTH-1:0] inflight_table_t;

  // LLR stream sideband
  typedef struct packed {
    logic [5:0]                         rsvd;
    logic                               first;
    logic                               aborted;
    logic [7:0]                         tag;
  } llr_tuser_t;

  // Bit of SSB_CENTER for an SSB half a subcarrier above the grid
  localparam int unsigned SSB_HALF_BIT = 16;

  // Configuration from registers
  typedef struct packed {
    fft_size_e                          fft_size;
    logic [RB_W-1:0]                    n_rb;
    logic [31:0]                        f0_phase;
    logic [SC_W-1:0]                    ssb_center;
    logic                               ssb_half;
  } carrier_cfg_t;

  typedef struct packed {
    logic                               dc_enable;
    logic [15:0]                        gain;
    logic [31:0]                        nco_freq;
  } ingress_cfg_t;

  // The back-off is the effective B of 1 to 9N/128 that pxo_ctl forms, never the written field
  typedef struct packed {
    logic [15:0]                        grid_offset;
    logic [8:0]                         backoff;
  } fram_cfg_t;

  typedef struct packed {
    logic                               wiener_auto;
    logic [2:0]                         wiener_set;
    logic [15:0]                        noise_floor;
    logic signed [15:0]                 drift;
    logic [15:0]                        llr_scale;
  } be_cfg_t;

  // Framer to FFT, constant for the whole symbol
  typedef struct packed {
    abs_slot_t                          abs_slot;
    logic [SYM_W-1:0]                   sym;
    logic [SAMPLE_W-2:0]                peak;
    logic [ENERGY_W-1:0]                energy;
  } fram_sym_meta_t;

  // Framer to FFT, one beat of two samples x[n] and x[n + N/2]
  typedef struct packed {
    logic                               first;
    logic                               last;
    logic [ANT_W-1:0]                   ant;
    cplx16_t [1:0]                      sample;
  } fram_fft_beat_t;

  // FFT to REB, one beat of bins k and k + N/2
  typedef struct packed {
    abs_slot_t                          abs_slot;
    logic [SYM_W-1:0]                   sym;
    logic [ANT_W-1:0]                   ant;
    logic [BIN_W-1:0]                   bin;
    exp_t                               exponent;
    cplx_re_t [1:0]                     re;
  } fft_reb_beat_t;

  // FFT to REB, end of a symbol after antenna 3
  typedef struct packed {
    abs_slot_t                          abs_slot;
    logic [SYM_W-1:0]                   sym;
    exp_t                               exponent;
    logic [SAT_W-1:0]                   sat_count;
  } fft_reb_done_t;

  // REB per-symbol status seen by readers
  typedef struct packed {
    logic                               written;
    abs_slot_t                          abs_slot;
    exp_t                               exponent;
    logic [SAT_W-1:0]                   sat_count;
  } reb_sym_info_t;

  typedef reb_sym_info_t [N_REB_POS-1:0] reb_sym_table_t;

  // One bit per in-flight entry
  typedef logic [INFLIGHT_DEPTH-1:0] inflight_mask_t;

  // REB claim of a dispatched slot, named by its in-flight entry
  typedef struct packed {
    abs_slot_t                          abs_slot;
    inflight_idx_t                      idx;
    logic [N_SYM-1:0]                   eq_mask;
    logic [N_SYM-1:0]                   dmrs_mask;
  } reb_claim_t;

  // REB overrun reports of one cycle: a written-over beat and two dropped pending claims, each
  // with the in-flight entries that still needed the symbol
  localparam int unsigned N_REB_OVERRUN = 3;
  localparam int unsigned REB_OVERRUN_BEAT = 0;

  typedef struct packed {
    logic           valid;
    abs_slot_t      abs_slot;
    inflight_mask_t victims;
  } reb_overrun_t;

  typedef reb_overrun_t [N_REB_OVERRUN-1:0] reb_overrun_vec_t;

  // Channel estimate set from pxo_chest to pxo_mmse
  typedef struct packed {
    inflight_idx_t                      idx;
    logic [OCC_W-1:0]                   group;
    logic [SC_W-1:0]                    sc;
    logic                               first;
    logic                               last;
    exp_t                               h_exp;
    cplx16_t [N_LAYER-1:0][N_ANT-1:0]   h;
    exp_t                               nv_exp;
    logic [N_ANT-1:0][15:0]             nv;
  } chest_set_t;

  // DMRS RE index inside one CDM group of an allocation
  localparam int unsigned DMRS_RE_W = 11;

  // DMRS extraction to channel estimation, one DMRS RE of one CDM group and TD component
  typedef struct packed {
    inflight_idx_t                      idx;
    logic [OCC_W-1:0]                   occ;
    logic                               first;
    logic                               last;
    logic [1:0]                         group;
    logic                               td;
    logic [DMRS_RE_W-1:0]               re;
    exp_t                               exponent;
    re_vec_t                            ls;
  } dmrs_chest_beat_t;

  // Channel measurements of one occasion, with its correlation to the previous occasion
  typedef struct packed {
    inflight_idx_t                      idx;
    logic [OCC_W-1:0]                   occ;
    logic [DMRS_RE_W-1:0]               count;
    exp_t                               exponent;
    logic [N_ANT-1:0][31:0]             power;
    logic signed [35:0]                 corr_re;
    logic signed [35:0]                 corr_im;
    exp_t                               nv_exp;
    logic [N_ANT-1:0][15:0]             nv;
    logic                               occ_corr_valid;
    logic signed [35:0]                 occ_corr_re;
    logic signed [35:0]                 occ_corr_im;
    logic [2:0]                         wiener_set;
  } chest_meas_t;

  // Weight set held in the weight buffer and read by pxo_eq
  typedef struct packed {
    exp_t                               w_exp;
    cplx16_t [N_LAYER-1:0][N_ANT-1:0]   w;
    logic [N_LAYER-1:0][15:0]           sinr;
  } wset_t;

  // Stamp of one weight-buffer half
  typedef struct packed {
    logic                               valid;
    inflight_idx_t                      idx;
    logic [OCC_W-1:0]                   group;
    logic [SC_W:0]                      count;
  } wbuf_stamp_t;

  // Slot statistics from pxo_eq at the end of a slot
  typedef struct packed {
    inflight_idx_t                      idx;
    logic                               aborted;
    logic [31:0]                        llr_count;
    logic [15:0]                        re_count;
    logic [15:0]                        fft_sat_count;
    logic [N_LAYER-1:0][31:0]           sinr_sum;
  } eq_slot_stats_t;

  // Access to a unit register window. The block answers with win_rsp_t from addr, wdata and
  // locked alone, and takes a write in the cycle commit is high.
  typedef struct packed {
    logic                  sel;
    logic                  write;
    logic                  commit;
    logic                  locked;
    logic [WIN_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } win_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  refused;
    logic [31:0]           rdata;
  } win_rsp_t;

  // Vector index, counted from 0 at enable over the vectors pxo_ingress emits
  localparam int unsigned VEC_IDX_W = 32;
  typedef logic [VEC_IDX_W-1:0] vec_idx_t;

  // Framer to tracking and search, one per symbol span
  typedef struct packed {
    abs_slot_t                          abs_slot;
    logic [SYM_W-1:0]                   sym;
    vec_idx_t                           start;
    logic                               slip_advance;
    logic                               slip_retard;
  } fram_sym_start_t;

  // NCO word taking effect from vector at on, phase continuous
  typedef struct packed {
    vec_idx_t                           at;
    logic [31:0]                        freq;
  } nco_load_t;

  // Grid restart: vector at is the first vector of symbol sym of a slot
  typedef struct packed {
    vec_idx_t                           at;
    logic [SYM_W-1:0]                   sym;
  } grid_load_t;

  // Tracking figures for the completion record
  typedef struct packed {
    logic signed [15:0]                 residual_cfo;
    logic signed [15:0]                 timing_error;
  } trk_stats_t;

  // First PSS detection of a search, handed to pxo_trk
  typedef struct packed {
    vec_idx_t                           pss_at;
    logic [1:0]                         n_id2;
    logic signed [2:0]                  cfo_hyp;
  } srch_acq_t;

  // Slot alignment of a found cell: vector of the final restart and the whole CFO estimate
  typedef struct packed {
    vec_idx_t                           at;
    logic signed [2:0]                  cfo_hyp;
    logic signed [15:0]                 cfo_frac;
  } srch_align_t;

  // PSS detector widths
  localparam int unsigned PSS_METRIC_W = 43;
  localparam int unsigned PSS_LEVEL_W = 42;
  localparam int unsigned PSS_THR_W = 16;

  // Search sequencer to PSS detector, sampled when the run level rises
  typedef struct packed {
    logic [1:0]                         n_id2_sel;
    logic [PSS_THR_W-1:0]               thr;
  } pss_cfg_t;

  // One evaluated decimated sample: its last input vector and its best metric
  typedef struct packed {
    vec_idx_t                           at;
    logic [PSS_METRIC_W-1:0]            metric;
    logic [1:0]                         n_id2;
    logic signed [2:0]                  cfo_hyp;
  } pss_tick_t;

  // PSS detection
  typedef struct packed {
    vec_idx_t                           pss_at;
    logic [1:0]                         n_id2;
    logic signed [2:0]                  cfo_hyp;
    logic [PSS_METRIC_W-1:0]            metric;
    logic [PSS_LEVEL_W-1:0]             level;
  } pss_det_t;

  // Search exclusion windows for the PSS detector, each start x - 8D of a rejected burst
  localparam int unsigned SRCH_EXCL_N = 4;

  typedef struct packed {
    logic                               valid;
    logic [1:0]                         n_id2;
    vec_idx_t                           start;
  } srch_excl_entry_t;

  typedef srch_excl_entry_t [SRCH_EXCL_N-1:0] srch_excl_t;

  // Register byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID           = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION      = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL         = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS       = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS   = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE   = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CARRIER      = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_F0_PHASE     = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SSB_CENTER   = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_INGRESS      = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_FREQ     = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING       = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_SLIP         = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ABS_SLOT     = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT        = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CHEST        = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_NOISE_FLOOR  = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_LLR_SCALE    = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_COUNT0  = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_DATA0   = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_PUSH    = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_QUEUE_STATUS = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE    = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE    = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WPTR    = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_RING_RPTR    = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERR_ADDR = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERR_CNT  = 12'h0E4;
  localparam logic [APB_ADDR_W-1:0] REG_LATE_CNT     = 12'h0E8;
  localparam logic [APB_ADDR_W-1:0] REG_OVERRUN_CNT  = 12'h0EC;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_INFO    = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_COUNT   = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_POWER0  = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_CORR_RE = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_CORR_IM = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_NV01    = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_NV23    = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_MEAS_NV_EXP  = 12'h128;


  // Unit register windows
  localparam logic [APB_ADDR_W-1:0] REG_WIN_CHEST = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_SRCH  = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_TRK   = 12'h1C0;

  localparam logic [31:0] PXO_ID = 32'h5058_4F31;
  localparam logic [31:0] PXO_VERSION = 32'h0001_0000;

  // Interrupt bits
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_INPUT_OVERFLOW = 1;
  localparam int unsigned IRQ_REB_OVERRUN = 2;
  localparam int unsigned IRQ_AXI_ERROR = 3;
  localparam int unsigned IRQ_LATE = 4;
  localparam int unsigned IRQ_SEARCH_DONE = 5;
  localparam int unsigned IRQ_SOFT_RESET_DONE = 6;
  localparam int unsigned IRQ_ALIGN_LOST = 7;
  localparam int unsigned IRQ_W = 8;

  // Round half up, then arithmetic shift
  function automatic logic signed [63:0] pxo_rnd_shift(input logic signed [63:0] value,
                                                       input int unsigned shift);
    logic signed [63:0] bias;
    if (shift == 0) begin
      return value;
    end
    bias = 64'sd1 <<< (shift - 1);
    return (value + bias) >>> shift;
  endfunction

  // Saturate symmetrically to a signed width
  function automatic logic signed [63:0] pxo_sat(input logic signed [63:0] value,
                                                 input int unsigned width);
    logic signed [63:0] limit;
    limit = (64'sd1 <<< (width - 1)) - 64'sd1;
    if (value > limit) begin
      return limit;
    end
    if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // FFT size in samples
  function automatic logic [FFT_LOG2_MAX:0] pxo_fft_len(input fft_size_e size);
    return (FFT_LOG2_MAX + 1)'(unsigned'(512)) << size;
  endfunction

  // Slot a is later than slot b under the half-range rule
  function automatic logic pxo_slot_after(input abs_slot_t a, input abs_slot_t b);
    logic [ABS_SLOT_W:0] diff;
    diff = (a >= b) ? ({1'b0, a} - {1'b0, b}) : ({1'b0, a} + (ABS_SLOT_W + 1)'(ABS_SLOT_MOD) - {1'b0, b});
    return (diff != 0) && (diff < (ABS_SLOT_W + 1)'(ABS_SLOT_HALF));
  endfunction

  // REB ring position of a symbol, an even slot in the lower half. Only the slot's parity
  // picks the half, so its other bits stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reb_pos_t pxo_reb_pos(input abs_slot_t slot, input logic [SYM_W-1:0] sym);
    return (slot[0] ? REB_POS_W'(N_SYM) : '0) + REB_POS_W'(sym);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Next absolute slot number
  function automatic abs_slot_t pxo_slot_next(input abs_slot_t a);
    return (a == abs_slot_t'(ABS_SLOT_MOD - 1)) ? '0 : a + 1'b1;
  endfunction

  // Symbols that start a DMRS occasion
  function automatic logic [N_SYM-1:0] pxo_occ_starts(input slot_desc_t desc);
    logic [N_SYM-1:0] starts;
    logic             skip;
    starts = '0;
    skip = 1'b0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      if (skip) begin
        skip = 1'b0;
      end else if (desc.masks.dmrs_sym_mask[sym]) begin
        starts[sym] = 1'b1;
        skip = desc.mode.dmrs_double;
      end
    end
    return starts;
  endfunction

  // Symbols that end a DMRS occasion
  function automatic logic [N_SYM-1:0] pxo_occ_ends(input slot_desc_t desc);
    logic [N_SYM-1:0] starts;
    starts = pxo_occ_starts(desc);
    return desc.mode.dmrs_double ? (starts << 1) : starts;
  endfunction

  // Number of DMRS occasions
  function automatic logic [OCC_W:0] pxo_occ_count(input slot_desc_t desc);
    logic [N_SYM-1:0] starts;
    logic [OCC_W:0]   count;
    starts = pxo_occ_starts(desc);
    count = '0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      count = count + (OCC_W + 1)'(starts[sym]);
    end
    return count;
  endfunction

  // Symbol group of a symbol in HOLD mode
  function automatic logic [OCC_W-1:0] pxo_hold_group(input slot_desc_t desc,
                                                      input logic [SYM_W-1:0] sym);
    logic [N_SYM-1:0] ends;
    logic [OCC_W:0]   seen;
    logic [OCC_W:0]   group;
    ends = pxo_occ_ends(desc);
    seen = '0;
    group = '0;
    for (int unsigned s = 0; s < N_SYM; s++) begin
      if (ends[s] && (SYM_W'(s) < sym)) begin
        seen = seen + 1'b1;
      end
    end
    group = (seen == 0) ? '0 : seen - 1'b1;
    if (group >= pxo_occ_count(desc)) begin
      group = (pxo_occ_count(desc) == 0) ? '0 : pxo_occ_count(desc) - 1'b1;
    end
    return group[OCC_W-1:0];
  endfunction

  // Groups up to the group of the last PDSCH symbol, which are the groups that serve REs
  function automatic logic [OCC_W:0] pxo_used_groups(input slot_desc_t desc);
    logic [SYM_W:0] last;
    logic [OCC_W:0] used;
    last = (SYM_W + 1)'(desc.mode.sym_start) + (SYM_W + 1)'(desc.mode.sym_count);
    if (desc.mode.sym_count != '0) begin
      last = last - 1'b1;
    end
    if (last > (SYM_W + 1)'(N_SYM - 1)) begin
      last = (SYM_W + 1)'(N_SYM - 1);
    end
    used = (OCC_W + 1)'(pxo_hold_group(desc, SYM_W'(last))) + 1'b1;
    if (used > pxo_occ_count(desc)) begin
      used = pxo_occ_count(desc);
    end
    return used;
  endfunction

  // Arctangent of 2^-step in 2^-16 turn, for the CORDICs of the search and the loops
  function automatic logic [15:0] pxo_atan_step(input logic [3:0] step);
    case (step)
      4'd0: return 16'd8192;
      4'd1: return 16'd4836;
      4'd2: return 16'd2555;
      4'd3: return 16'd1297;
      4'd4: return 16'd651;
      4'd5: return 16'd326;
      4'd6: return 16'd163;
      4'd7: return 16'd81;
      4'd8: return 16'd41;
      4'd9: return 16'd20;
      4'd10: return 16'd10;
      4'd11: return 16'd5;
      4'd12: return 16'd3;
      4'd13: return 16'd1;
      default: return 16'd0;
    endcase
  endfunction

endpackage
