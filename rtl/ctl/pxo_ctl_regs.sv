// Control register file

module pxo_ctl_regs
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Configuration
    output logic         regs_dp_enable,
    output carrier_cfg_t regs_carrier_cfg,
    output ingress_cfg_t regs_ingress_cfg,
    output fram_cfg_t    regs_fram_cfg,
    output be_cfg_t      regs_be_cfg,
    output slot_desc_t   regs_staged_desc,

    // Descriptor push
    input  logic                   chk_regs_desc_ok,
    input  logic [QUEUE_CNT_W-1:0] queue_regs_count,
    input  seq_t                   queue_regs_next_seq,
    output logic                   regs_queue_push,

    // Slot counter and slip
    input  logic            fram_ctl_slot_start,
    input  logic            fram_ctl_slip_done,
    input  logic            fram_ctl_busy,
    input  logic            fft_ctl_busy,
    output abs_slot_t       regs_cur_slot,
    output logic            regs_slot_valid,
    output logic      [1:0] regs_ring_clean,
    output logic            regs_slip_advance,
    output logic            regs_slip_retard,

    // Completion ring
    output logic      [AXI_ADDR_W-1:0] regs_ring_base,
    output ring_idx_t                  regs_ring_size,
    output ring_idx_t                  regs_ring_wptr,
    output ring_idx_t                  regs_ring_rptr,
    input  logic                       axi_regs_done,
    input  logic                       axi_regs_error,
    input  logic      [AXI_ADDR_W-1:0] axi_regs_addr,

    // Status and events
    input logic             [  INFLIGHT_W:0] inflight_regs_count,
    input logic             [COMP_CNT_W-1:0] retire_regs_comp_count,
    input logic                              queue_regs_late,
    input logic                              retire_regs_overrun,
    input logic             [     N_ANT-1:0] ingress_ctl_drop,
    input logic                              ingress_ctl_align_lost,
    input reb_overrun_vec_t                  reb_ctl_overrun,

    // Channel measurements
    input logic        chest_ctl_meas_valid,
    input chest_meas_t chest_ctl_meas,
    input abs_slot_t   chest_ctl_meas_slot,

    // Unit register windows
    output win_req_t [N_WIN-1:0] regs_win_req,
    input  win_rsp_t [N_WIN-1:0] win_regs_rsp,

    // Tracking loops
    input logic        trk_ctl_fll_on,
    input logic        trk_ctl_dll_on,
    input logic [15:0] trk_ctl_drift,

    // Cell search
    input logic      srch_ctl_busy,
    input logic      srch_ctl_done,
    input logic      srch_ctl_slot_valid,
    input abs_slot_t srch_ctl_slot,
    input logic      srch_slot_align,

    // Soft reset
    input  logic sr_regs_busy,
    input  logic sr_regs_done,
    input  logic sr_regs_clear,
    output logic regs_sr_start,

    output logic irq
);

  localparam logic [3:0] STRB_ALL = 4'hF;
  localparam logic [APB_ADDR_W-1:0] DESC_SPAN_MASK = 12'hFC0;
  localparam logic [APB_ADDR_W-1:0] DROP_SPAN_MASK = 12'hFF0;
  localparam int unsigned DESC_IDX_W = 4;
  localparam abs_slot_t SLOT_LAST = abs_slot_t'(ABS_SLOT_MOD - 1);
  // The search window's SRCH_FRAME, refused here because it renumbers the slots
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_FRAME = REG_WIN_SRCH + 12'h024;
  // The search window's SRCH_CTRL, whose START is refused here for an SSB outside the carrier
  localparam logic [APB_ADDR_W-1:0] REG_SRCH_CTRL = REG_WIN_SRCH;
  localparam int unsigned FFT_POINTS_MIN = 512;
  localparam int unsigned CP_NORMAL_MIN = 36;
  localparam int unsigned SSB_HALF_WIDTH = 120;
  localparam int unsigned CARRIER_SC_W = SC_W + 2;
  // Low data bits that the write checks read
  localparam int unsigned CHECK_W = 16;

  // Register state
  logic                             enable_q;
  fft_size_e                        fft_size_q;
  logic      [      RB_W-1:0]       n_rb_q;
  logic      [          31:0]       f0_phase_q;
  logic      [      SC_W-1:0]       ssb_center_q;
  logic                             ssb_half_q;
  logic                             dc_enable_q;
  logic      [          15:0]       gain_q;
  logic      [          31:0]       nco_freq_q;
  logic      [          15:0]       grid_offset_q;
  logic      [           8:0]       backoff_q;
  logic                             slip_advance_q;
  logic                             slip_retard_q;
  logic      [          15:0]       drift_q;
  logic      [           2:0]       wiener_set_q;
  logic                             wiener_auto_q;
  logic      [          15:0]       noise_floor_q;
  logic      [          15:0]       llr_scale_q;
  logic      [DESC_WORDS-1:0][31:0] desc_word_q;

  // Address decode
  logic      [APB_ADDR_W-1:0]       apb_addr_q;
  logic      [   CHECK_W-1:0]       apb_wdata_q;
  logic      [           3:0]       apb_strb_q;
  logic                             access;
  logic                             hit_desc_data;
  logic                             hit_drop_count;
  logic                             hit_win;
  logic      [     N_WIN-1:0]       win_sel;
  win_rsp_t                         win_rsp;
  logic                             win_wait;
  logic                             win_commit;
  logic      [DESC_IDX_W-1:0]       desc_idx;
  logic      [     ANT_W-1:0]       drop_idx;
  logic                             addr_valid;
  logic                             addr_read_only;
  logic                             addr_locked;
  logic                             locked;
  logic                             slots_held;
  logic                             slots_in_flight;
  logic                             fe_busy;
  logic                             write_refused;
  logic                             write_ok;
  logic      [APB_DATA_W-1:0]       read_data;

  // Decode the access phase from the request of the cycle before
  // APB4 holds the request from the setup phase through the access phase, so these copies equal
  // the port in every access phase, and the read multiplexer and pslverr start from flops instead
  // of the port. They load in every cycle and have no reset, because an access phase that began
  // in reset must find its request in the first cycle out of reset.
  always_ff @(posedge clk) begin
    apb_addr_q  <= paddr;
    apb_wdata_q <= pwdata[CHECK_W-1:0];
    apb_strb_q  <= pstrb;
  end

  assign pready = rst_n && !win_wait;
  assign access = psel && penable;
  assign hit_desc_data = (apb_addr_q & DESC_SPAN_MASK) == REG_DESC_DATA0;
  assign hit_drop_count = (apb_addr_q & DROP_SPAN_MASK) == REG_DROP_COUNT0;
  assign hit_win = (apb_addr_q[APB_ADDR_W-1:8] == 4'h1) && (apb_addr_q[7:6] != 2'b00);
  assign desc_idx = apb_addr_q[DESC_IDX_W+1:2];
  assign drop_idx = apb_addr_q[ANT_W+1:2];
  assign slots_in_flight = inflight_regs_count != '0;
  assign slots_held = (queue_regs_count != '0) || slots_in_flight;
  assign fe_busy = fram_ctl_busy || fft_ctl_busy;
  assign locked = enable_q || sr_regs_busy || slots_held || fe_busy;

  // Carrier that the FFT size holds: 1 to 273 RBs and 12 N_RB at most N
  logic [CARRIER_SC_W-1:0] carrier_sc;
  logic [CARRIER_SC_W-1:0] fft_points;
  logic                    carrier_ok;

  assign carrier_sc = CARRIER_SC_W'(n_rb_q) * CARRIER_SC_W'(SC_PER_RB);
  assign fft_points = CARRIER_SC_W'(FFT_POINTS_MIN) << fft_size_q;
  assign carrier_ok = (n_rb_q != '0) && (n_rb_q <= RB_W'(N_RB_MAX)) && (carrier_sc <= fft_points);

  // SSB inside the carrier: 120 subcarriers below its centre, 120 above and a half step
  logic [CARRIER_SC_W-1:0] ssb_top;
  logic                    ssb_ok;

  assign ssb_top = CARRIER_SC_W'(ssb_center_q) + CARRIER_SC_W'(SSB_HALF_WIDTH) +
      CARRIER_SC_W'(ssb_half_q);
  assign ssb_ok = (ssb_center_q >= SC_W'(SSB_HALF_WIDTH)) && (ssb_top <= carrier_sc);

  always_comb begin
    addr_valid = apb_addr_q[1:0] == 2'b00;
    addr_read_only = 1'b0;
    addr_locked = 1'b0;
    if (hit_win) begin
      addr_valid = addr_valid && win_rsp.valid;
    end else if (hit_desc_data || hit_drop_count) begin
      addr_read_only = hit_drop_count;
    end else begin
      case (apb_addr_q)
        REG_ID, REG_VERSION, REG_STATUS, REG_QUEUE_STATUS, REG_RING_WPTR, REG_AXI_ERR_ADDR,
        REG_AXI_ERR_CNT, REG_LATE_CNT, REG_OVERRUN_CNT, REG_MEAS_INFO, REG_MEAS_COUNT,
        REG_MEAS_POWER0, REG_MEAS_POWER0 + 12'h4, REG_MEAS_POWER0 + 12'h8, REG_MEAS_POWER0 + 12'hC,
        REG_MEAS_CORR_RE, REG_MEAS_CORR_IM, REG_MEAS_NV01, REG_MEAS_NV23, REG_MEAS_NV_EXP:
        addr_read_only = 1'b1;
        REG_CARRIER, REG_F0_PHASE, REG_SSB_CENTER, REG_TIMING, REG_RING_BASE, REG_RING_SIZE:
        addr_locked = 1'b1;
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_INGRESS, REG_NCO_FREQ, REG_SLIP,
        REG_ABS_SLOT, REG_DRIFT, REG_CHEST, REG_NOISE_FLOOR, REG_LLR_SCALE, REG_DESC_PUSH,
        REG_RING_RPTR: begin
        end
        default: addr_valid = 1'b0;
      endcase
    end
  end

  // Refuse writes by the access rules
  always_comb begin
    write_refused = 1'b0;
    if (apb_strb_q != STRB_ALL || addr_read_only || (addr_locked && locked)) begin
      write_refused = 1'b1;
    end
    if (hit_win && win_rsp.refused) begin
      write_refused = 1'b1;
    end
    if (apb_addr_q == REG_DESC_PUSH) begin
      write_refused = write_refused || (queue_regs_count == QUEUE_CNT_W'(QUEUE_DEPTH)) ||
          sr_regs_busy || !chk_regs_desc_ok || srch_ctl_busy;
    end
    if (apb_addr_q == REG_SLIP) begin
      write_refused = write_refused || (apb_wdata_q[1:0] == 2'b11) || slip_advance_q ||
          slip_retard_q || trk_ctl_dll_on || srch_ctl_busy;
    end
    if (apb_addr_q == REG_NCO_FREQ) begin
      write_refused = write_refused || trk_ctl_fll_on;
    end
    if (apb_addr_q == REG_RING_SIZE) begin
      write_refused = write_refused || (apb_wdata_q[15:0] < 16'd2);
    end
    if (apb_addr_q == REG_ABS_SLOT) begin
      write_refused = write_refused || (apb_wdata_q[ABS_SLOT_W-1:0] > SLOT_LAST) || slots_in_flight;
    end
    if (apb_addr_q == REG_SRCH_FRAME) begin
      write_refused = write_refused || slots_in_flight;
    end
    if (apb_addr_q == REG_CTRL) begin
      write_refused = write_refused ||
          (apb_wdata_q[0] && !apb_wdata_q[1] && !sr_regs_busy && !carrier_ok);
    end
    if (apb_addr_q == REG_SRCH_CTRL) begin
      write_refused = write_refused || (apb_wdata_q[0] && !ssb_ok);
    end
  end

  assign pslverr  = access && !win_wait && (!addr_valid || (pwrite && write_refused));
  assign write_ok = access && pwrite && !pslverr;

  // Capture window requests in the setup phase
  // Register the request while APB4 holds it in the setup phase, because a request from the
  // port would cross pxo_ctl and the window block twice before the commit. An access phase
  // that began in reset had no setup cycle and waits one cycle for its request.
  typedef struct packed {
    logic [N_WIN-1:0]      sel;
    logic                  write;
    logic                  write_ok;
    logic                  srch_frame;
    logic                  srch_ctrl;
    logic [WIN_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } win_stage_t;

  win_stage_t win_stage_q;

  always_comb begin
    for (int unsigned win = 0; win < N_WIN; win++) begin
      win_sel[win] = (paddr[APB_ADDR_W-1:8] == 4'h1) && (paddr[7:6] == 2'(win + 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_stage_q <= '0;
    end else if (access && !win_wait) begin
      win_stage_q.sel <= '0;
    end else if (psel) begin
      win_stage_q <= '{
          sel: win_sel,
          write: pwrite,
          write_ok: (pstrb == STRB_ALL) && (paddr[1:0] == 2'b00),
          srch_frame: paddr == REG_SRCH_FRAME,
          srch_ctrl: paddr == REG_SRCH_CTRL,
          addr: paddr[WIN_ADDR_W-1:0],
          wdata: pwdata
      };
    end
  end

  assign win_wait = access && hit_win && (win_stage_q.sel == '0);

  // Forward window accesses, window w at REG_WIN_CHEST + 64w
  always_comb begin
    win_rsp = '0;
    for (int unsigned win = 0; win < N_WIN; win++) begin
      if (win_stage_q.sel[win]) begin
        win_rsp = win_regs_rsp[win];
      end
    end
  end

  assign win_commit = win_stage_q.write && win_stage_q.write_ok && win_rsp.valid &&
      !win_rsp.refused && !(win_stage_q.srch_frame && slots_in_flight) &&
      !(win_stage_q.srch_ctrl && win_stage_q.wdata[0] && !ssb_ok);

  always_comb begin
    for (int unsigned win = 0; win < N_WIN; win++) begin
      regs_win_req[win] = '{
          sel: win_stage_q.sel[win],
          write: win_stage_q.write,
          commit: win_stage_q.sel[win] && win_commit,
          locked: locked,
          addr: win_stage_q.addr,
          wdata: win_stage_q.wdata
      };
    end
  end

  // Write strobes
  logic wr_ctrl;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_carrier;
  logic wr_f0_phase;
  logic wr_ssb_center;
  logic wr_ingress;
  logic wr_nco_freq;
  logic wr_timing;
  logic wr_slip;
  logic wr_abs_slot;
  logic wr_drift;
  logic wr_chest;
  logic wr_noise_floor;
  logic wr_llr_scale;
  logic wr_desc_data;
  logic wr_ring_base;
  logic wr_ring_size;
  logic wr_ring_rptr;

  assign wr_ctrl = write_ok && (apb_addr_q == REG_CTRL);
  assign wr_irq_status = write_ok && (apb_addr_q == REG_IRQ_STATUS);
  assign wr_irq_enable = write_ok && (apb_addr_q == REG_IRQ_ENABLE);
  assign wr_carrier = write_ok && (apb_addr_q == REG_CARRIER);
  assign wr_f0_phase = write_ok && (apb_addr_q == REG_F0_PHASE);
  assign wr_ssb_center = write_ok && (apb_addr_q == REG_SSB_CENTER);
  assign wr_ingress = write_ok && (apb_addr_q == REG_INGRESS);
  assign wr_nco_freq = write_ok && (apb_addr_q == REG_NCO_FREQ);
  assign wr_timing = write_ok && (apb_addr_q == REG_TIMING);
  assign wr_slip = write_ok && (apb_addr_q == REG_SLIP);
  assign wr_abs_slot = write_ok && (apb_addr_q == REG_ABS_SLOT);
  assign wr_drift = write_ok && (apb_addr_q == REG_DRIFT);
  assign wr_chest = write_ok && (apb_addr_q == REG_CHEST);
  assign wr_noise_floor = write_ok && (apb_addr_q == REG_NOISE_FLOOR);
  assign wr_llr_scale = write_ok && (apb_addr_q == REG_LLR_SCALE);
  assign wr_desc_data = write_ok && hit_desc_data;
  assign wr_ring_base = write_ok && (apb_addr_q == REG_RING_BASE);
  assign wr_ring_size = write_ok && (apb_addr_q == REG_RING_SIZE);
  assign wr_ring_rptr = write_ok && (apb_addr_q == REG_RING_RPTR);
  assign regs_queue_push = write_ok && (apb_addr_q == REG_DESC_PUSH);

  // Control, ignored while a soft reset runs
  logic ctrl_take;
  logic enable_rise;

  assign ctrl_take = wr_ctrl && !sr_regs_busy;
  assign regs_sr_start = ctrl_take && pwdata[1];
  assign enable_rise = ctrl_take && !pwdata[1] && pwdata[0] && !enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (sr_regs_done) begin
      enable_q <= 1'b0;
    end else if (ctrl_take && !pwdata[1]) begin
      enable_q <= pwdata[0];
    end
  end

  // Status, counters and interrupts
  logic      [     IRQ_W-1:0]              stat_irq_status;
  logic      [     IRQ_W-1:0]              stat_irq_enable;
  logic      [     N_ANT-1:0][COUNT_W-1:0] stat_drop_count;
  logic      [AXI_ADDR_W-1:0]              stat_axi_err_addr;
  logic      [   COUNT_W-1:0]              stat_axi_err_cnt;
  logic      [   COUNT_W-1:0]              stat_late_cnt;
  logic      [   COUNT_W-1:0]              stat_overrun_cnt;
  meas_reg_t                               stat_meas;
  abs_slot_t                               stat_meas_slot;

  pxo_ctl_status u_status (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pwdata                (pwdata),
      .wr_irq_status         (wr_irq_status),
      .wr_irq_enable         (wr_irq_enable),
      .wr_abs_slot           (wr_abs_slot),
      .wr_ring_base          (wr_ring_base),
      .wr_ring_size          (wr_ring_size),
      .wr_ring_rptr          (wr_ring_rptr),
      .regs_dp_enable        (regs_dp_enable),
      .enable_rise           (enable_rise),
      .fram_ctl_slot_start   (fram_ctl_slot_start),
      .srch_ctl_slot_valid   (srch_ctl_slot_valid),
      .srch_ctl_slot         (srch_ctl_slot),
      .srch_slot_align       (srch_slot_align),
      .regs_cur_slot         (regs_cur_slot),
      .regs_slot_valid       (regs_slot_valid),
      .regs_ring_clean       (regs_ring_clean),
      .regs_ring_base        (regs_ring_base),
      .regs_ring_size        (regs_ring_size),
      .regs_ring_wptr        (regs_ring_wptr),
      .regs_ring_rptr        (regs_ring_rptr),
      .axi_regs_done         (axi_regs_done),
      .axi_regs_error        (axi_regs_error),
      .axi_regs_addr         (axi_regs_addr),
      .queue_regs_late       (queue_regs_late),
      .retire_regs_overrun   (retire_regs_overrun),
      .ingress_ctl_drop      (ingress_ctl_drop),
      .ingress_ctl_align_lost(ingress_ctl_align_lost),
      .reb_ctl_overrun       (reb_ctl_overrun),
      .srch_ctl_done         (srch_ctl_done),
      .sr_regs_done          (sr_regs_done),
      .sr_regs_clear         (sr_regs_clear),
      .chest_ctl_meas_valid  (chest_ctl_meas_valid),
      .chest_ctl_meas        (chest_ctl_meas),
      .chest_ctl_meas_slot   (chest_ctl_meas_slot),
      .stat_irq_status       (stat_irq_status),
      .stat_irq_enable       (stat_irq_enable),
      .stat_drop_count       (stat_drop_count),
      .stat_axi_err_addr     (stat_axi_err_addr),
      .stat_axi_err_cnt      (stat_axi_err_cnt),
      .stat_late_cnt         (stat_late_cnt),
      .stat_overrun_cnt      (stat_overrun_cnt),
      .stat_meas             (stat_meas),
      .stat_meas_slot        (stat_meas_slot),
      .irq                   (irq)
  );

  // Carrier and front-end configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_size_q <= FFT_4096;
      n_rb_q <= RB_W'(N_RB_MAX);
    end else if (wr_carrier) begin
      fft_size_q <= fft_size_e'(pwdata[1:0]);
      n_rb_q <= pwdata[16+:RB_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_phase_q <= '0;
    end else if (wr_f0_phase) begin
      f0_phase_q <= pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssb_center_q <= '0;
      ssb_half_q   <= 1'b0;
    end else if (wr_ssb_center) begin
      ssb_center_q <= pwdata[SC_W-1:0];
      ssb_half_q   <= pwdata[SSB_HALF_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_enable_q <= 1'b1;
      gain_q <= 16'h1000;
    end else if (wr_ingress) begin
      dc_enable_q <= pwdata[0];
      gain_q <= pwdata[31:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_freq_q <= '0;
    end else if (wr_nco_freq) begin
      nco_freq_q <= pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_offset_q <= '0;
      backoff_q <= '0;
    end else if (wr_timing) begin
      grid_offset_q <= pwdata[15:0];
      backoff_q <= pwdata[24:16];
    end
  end

  // Form the effective back-off B that every unit uses
  // B is decoded from TIMING and CARRIER without a register of its own, so that it changes at the
  // edge that writes them, like every other field of the locked configuration. The two-cycle
  // timing exception on the configuration ports relies on that.
  logic [8:0] cp_normal;
  logic [8:0] backoff_floor;
  logic [8:0] backoff_eff;

  assign cp_normal = 9'(CP_NORMAL_MIN) << fft_size_q;
  assign backoff_floor = (backoff_q == '0) ? 9'd1 : backoff_q;
  assign backoff_eff = (backoff_floor > cp_normal) ? cp_normal : backoff_floor;

  // Back-end configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_q <= '0;
    end else if (wr_drift) begin
      drift_q <= pwdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wiener_set_q  <= '0;
      wiener_auto_q <= 1'b1;
    end else if (wr_chest) begin
      wiener_set_q  <= pwdata[2:0];
      wiener_auto_q <= pwdata[3];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_floor_q <= 16'h0010;
    end else if (wr_noise_floor) begin
      noise_floor_q <= pwdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_scale_q <= 16'h0100;
    end else if (wr_llr_scale) begin
      llr_scale_q <= pwdata[15:0];
    end
  end

  // Slip request, held until the framer applies it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_advance_q <= 1'b0;
      slip_retard_q  <= 1'b0;
    end else if (sr_regs_clear || fram_ctl_slip_done) begin
      slip_advance_q <= 1'b0;
      slip_retard_q  <= 1'b0;
    end else if (wr_slip) begin
      slip_advance_q <= pwdata[0];
      slip_retard_q  <= pwdata[1];
    end
  end


  // Descriptor staging words, defined bits only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_word_q <= '0;
    end else if (wr_desc_data) begin
      desc_word_q[desc_idx] <= pwdata & DESC_WORD_MASK[desc_idx];
    end
  end


  // Read multiplexer
  always_comb begin
    read_data = '0;
    if (hit_win) begin
      read_data = win_rsp.rdata;
    end else if (hit_desc_data) begin
      read_data = desc_word_q[desc_idx];
    end else if (hit_drop_count) begin
      read_data = stat_drop_count[drop_idx];
    end else begin
      case (apb_addr_q)
        REG_ID: read_data = PXO_ID;
        REG_VERSION: read_data = PXO_VERSION;
        REG_CTRL: read_data[1:0] = {sr_regs_busy, enable_q};
        REG_STATUS: begin
          read_data[0] = sr_regs_busy;
          read_data[1] = enable_q;
          read_data[2] = regs_slot_valid;
          read_data[3] = fe_busy;
          read_data[8:4] = queue_regs_count;
          read_data[19:16] = inflight_regs_count;
          read_data[28:24] = retire_regs_comp_count;
        end
        REG_IRQ_STATUS: read_data[IRQ_W-1:0] = stat_irq_status;
        REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = stat_irq_enable;
        REG_CARRIER: begin
          read_data[1:0] = fft_size_q;
          read_data[16+:RB_W] = n_rb_q;
        end
        REG_F0_PHASE: read_data = f0_phase_q;
        REG_SSB_CENTER: begin
          read_data[SC_W-1:0] = ssb_center_q;
          read_data[SSB_HALF_BIT] = ssb_half_q;
        end
        REG_INGRESS: begin
          read_data[0] = dc_enable_q;
          read_data[31:16] = gain_q;
        end
        REG_NCO_FREQ: read_data = nco_freq_q;
        REG_TIMING: begin
          read_data[15:0]  = grid_offset_q;
          read_data[24:16] = backoff_q;
        end
        REG_SLIP: read_data[1:0] = {slip_retard_q, slip_advance_q};
        REG_ABS_SLOT: read_data[ABS_SLOT_W-1:0] = regs_cur_slot;
        REG_DRIFT: read_data[15:0] = drift_q;
        REG_CHEST: read_data[3:0] = {wiener_auto_q, wiener_set_q};
        REG_NOISE_FLOOR: read_data[15:0] = noise_floor_q;
        REG_LLR_SCALE: read_data[15:0] = llr_scale_q;
        REG_QUEUE_STATUS: begin
          read_data[4:0] = queue_regs_count;
          read_data[8] = queue_regs_count == QUEUE_CNT_W'(QUEUE_DEPTH);
          read_data[31:16] = queue_regs_next_seq;
        end
        REG_RING_BASE: read_data[AXI_ADDR_W-1:0] = regs_ring_base;
        REG_RING_SIZE: read_data[RING_IDX_W-1:0] = regs_ring_size;
        REG_RING_WPTR: read_data[RING_IDX_W-1:0] = regs_ring_wptr;
        REG_RING_RPTR: read_data[RING_IDX_W-1:0] = regs_ring_rptr;
        REG_AXI_ERR_ADDR: read_data = stat_axi_err_addr;
        REG_AXI_ERR_CNT: read_data = stat_axi_err_cnt;
        REG_LATE_CNT: read_data = stat_late_cnt;
        REG_OVERRUN_CNT: read_data = stat_overrun_cnt;
        REG_MEAS_INFO: begin
          read_data[ABS_SLOT_W-1:0] = stat_meas_slot;
          read_data[16+:OCC_W] = stat_meas.occ;
          read_data[31:24] = unsigned'(stat_meas.exponent);
        end
        REG_MEAS_COUNT: read_data[DMRS_RE_W-1:0] = stat_meas.count;
        REG_MEAS_POWER0: read_data = stat_meas.power[0];
        REG_MEAS_POWER0 + 12'h4: read_data = stat_meas.power[1];
        REG_MEAS_POWER0 + 12'h8: read_data = stat_meas.power[2];
        REG_MEAS_POWER0 + 12'hC: read_data = stat_meas.power[3];
        REG_MEAS_CORR_RE: read_data = stat_meas.corr_re;
        REG_MEAS_CORR_IM: read_data = stat_meas.corr_im;
        REG_MEAS_NV01: read_data = {stat_meas.nv[1], stat_meas.nv[0]};
        REG_MEAS_NV23: read_data = {stat_meas.nv[3], stat_meas.nv[2]};
        REG_MEAS_NV_EXP: read_data[EXP_W-1:0] = unsigned'(stat_meas.nv_exp);
        default: read_data = '0;
      endcase
    end
  end

  assign prdata = (access && !pwrite && addr_valid) ? read_data : '0;

  // Outputs
  assign regs_dp_enable = enable_q;
  assign regs_carrier_cfg = '{
          fft_size: fft_size_q,
          n_rb: n_rb_q,
          f0_phase: f0_phase_q,
          ssb_center: ssb_center_q,
          ssb_half: ssb_half_q
      };
  assign regs_ingress_cfg = '{dc_enable: dc_enable_q, gain: gain_q, nco_freq: nco_freq_q};
  assign regs_fram_cfg = '{grid_offset: grid_offset_q, backoff: backoff_eff};
  assign regs_be_cfg = '{
          wiener_auto: wiener_auto_q,
          wiener_set: wiener_set_q,
          noise_floor: noise_floor_q,
          drift: $signed(trk_ctl_dll_on ? trk_ctl_drift : drift_q),
          llr_scale: llr_scale_q
      };
  assign regs_staged_desc = slot_desc_t'(desc_word_q);
  assign regs_slip_advance = slip_advance_q;
  assign regs_slip_retard = slip_retard_q;

endmodule
