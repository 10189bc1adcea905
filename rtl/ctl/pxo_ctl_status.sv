// Control status, counters and interrupts

module pxo_ctl_status
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  wr_irq_status,
    input logic                  wr_irq_enable,
    input logic                  wr_abs_slot,
    input logic                  wr_ring_base,
    input logic                  wr_ring_size,
    input logic                  wr_ring_rptr,
    input logic                  regs_dp_enable,
    input logic                  enable_rise,

    // Slot counter
    input  logic            fram_ctl_slot_start,
    input  logic            srch_ctl_slot_valid,
    input  abs_slot_t       srch_ctl_slot,
    input  logic            srch_slot_align,
    output abs_slot_t       regs_cur_slot,
    output logic            regs_slot_valid,
    output logic      [1:0] regs_ring_clean,

    // Completion ring
    output logic      [AXI_ADDR_W-1:0] regs_ring_base,
    output ring_idx_t                  regs_ring_size,
    output ring_idx_t                  regs_ring_wptr,
    output ring_idx_t                  regs_ring_rptr,
    input  logic                       axi_regs_done,
    input  logic                       axi_regs_error,
    input  logic      [AXI_ADDR_W-1:0] axi_regs_addr,

    // Events
    input logic                         queue_regs_late,
    input logic                         retire_regs_overrun,
    input logic             [N_ANT-1:0] ingress_ctl_drop,
    input logic                         ingress_ctl_align_lost,
    input reb_overrun_vec_t             reb_ctl_overrun,
    input logic                         srch_ctl_done,
    input logic                         sr_regs_done,
    input logic                         sr_regs_clear,

    // Channel measurements
    input logic        chest_ctl_meas_valid,
    input chest_meas_t chest_ctl_meas,
    input abs_slot_t   chest_ctl_meas_slot,

    // Register values
    output logic      [     IRQ_W-1:0]              stat_irq_status,
    output logic      [     IRQ_W-1:0]              stat_irq_enable,
    output logic      [     N_ANT-1:0][COUNT_W-1:0] stat_drop_count,
    output logic      [AXI_ADDR_W-1:0]              stat_axi_err_addr,
    output logic      [   COUNT_W-1:0]              stat_axi_err_cnt,
    output logic      [   COUNT_W-1:0]              stat_late_cnt,
    output logic      [   COUNT_W-1:0]              stat_overrun_cnt,
    output meas_reg_t                               stat_meas,
    output abs_slot_t                               stat_meas_slot,

    output logic irq
);

  localparam int unsigned RING_BASE_LSB = 6;
  localparam int unsigned ABS_SLOT_SHORT = 8192;

  // Register state
  logic      [                 IRQ_W-1:0]              irq_status_q;
  logic      [                 IRQ_W-1:0]              irq_enable_q;
  abs_slot_t                                           next_slot_q;
  abs_slot_t                                           cur_slot_q;
  logic                                                slot_valid_q;
  logic      [                 N_ANT-1:0][COUNT_W-1:0] drop_count_q;
  logic      [AXI_ADDR_W-1:RING_BASE_LSB]              ring_base_q;
  ring_idx_t                                           ring_size_q;
  ring_idx_t                                           ring_wptr_q;
  ring_idx_t                                           ring_rptr_q;
  logic      [            AXI_ADDR_W-1:0]              axi_err_addr_q;
  logic      [               COUNT_W-1:0]              axi_err_cnt_q;
  logic      [               COUNT_W-1:0]              late_cnt_q;
  logic      [               COUNT_W-1:0]              overrun_cnt_q;
  meas_reg_t                                           meas_q;
  abs_slot_t                                           meas_slot_q;

  // Interrupt status, an event wins over its clear
  logic      [                 IRQ_W-1:0]              irq_event;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_COMPLETION] = axi_regs_done;
    irq_event[IRQ_INPUT_OVERFLOW] = |ingress_ctl_drop;
    for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
      irq_event[IRQ_REB_OVERRUN] = irq_event[IRQ_REB_OVERRUN] || reb_ctl_overrun[lane].valid;
    end
    irq_event[IRQ_AXI_ERROR] = axi_regs_done && axi_regs_error;
    irq_event[IRQ_LATE] = queue_regs_late;
    irq_event[IRQ_SEARCH_DONE] = srch_ctl_done;
    irq_event[IRQ_SOFT_RESET_DONE] = sr_regs_done;
    irq_event[IRQ_ALIGN_LOST] = ingress_ctl_align_lost;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~(wr_irq_status ? pwdata[IRQ_W-1:0] : '0)) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_irq_enable) begin
      irq_enable_q <= pwdata[IRQ_W-1:0];
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Absolute slot counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
    end else if (wr_abs_slot) begin
      next_slot_q <= pwdata[ABS_SLOT_W-1:0];
    end else if (srch_ctl_slot_valid) begin
      next_slot_q <= srch_ctl_slot;
    end else if (fram_ctl_slot_start) begin
      next_slot_q <= pxo_slot_next(next_slot_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_slot_q <= '0;
    end else if (fram_ctl_slot_start) begin
      cur_slot_q <= next_slot_q;
    end
  end

  // Ring halves that may hold symbols of an older numbering
  logic            ring_used_q;
  logic            renumber_q;
  logic      [1:0] ring_clean_q;
  logic            slot_load;
  abs_slot_t       slot_step;
  logic            slot_step_short;

  assign slot_load = wr_abs_slot || srch_ctl_slot_valid;

  // A short step forward leaves every symbol in the buffer earlier than the new slots
  assign slot_step = (next_slot_q >= cur_slot_q) ? next_slot_q - cur_slot_q :
      abs_slot_t'(ABS_SLOT_MOD) - cur_slot_q + next_slot_q;
  assign slot_step_short = (slot_step != '0) && (slot_step < abs_slot_t'(ABS_SLOT_SHORT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_used_q  <= 1'b0;
      renumber_q   <= 1'b0;
      ring_clean_q <= 2'b11;
    end else if (sr_regs_clear) begin
      ring_used_q  <= 1'b0;
      renumber_q   <= 1'b0;
      ring_clean_q <= 2'b11;
    end else if (srch_slot_align) begin
      // The search's alignment flushes the buffer, so it counts as a load after a reset
      ring_used_q  <= 1'b0;
      renumber_q   <= 1'b0;
      ring_clean_q <= 2'b11;
    end else begin
      if (fram_ctl_slot_start) begin
        ring_used_q <= 1'b1;
      end
      if (slot_load && (ring_used_q || fram_ctl_slot_start)) begin
        renumber_q <= 1'b1;
      end else if (fram_ctl_slot_start) begin
        renumber_q <= 1'b0;
      end
      if (fram_ctl_slot_start && renumber_q) begin
        if (!((ring_clean_q == 2'b11) && slot_step_short)) begin
          ring_clean_q <= 2'b00;
        end
      end else if (fram_ctl_slot_start && slot_valid_q) begin
        ring_clean_q[cur_slot_q[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else if (sr_regs_clear || !regs_dp_enable || srch_slot_align) begin
      // The slot in progress at the alignment carries a provisional number, so the queue
      // waits for the first aligned slot
      slot_valid_q <= 1'b0;
    end else if (fram_ctl_slot_start) begin
      slot_valid_q <= 1'b1;
    end
  end

  // Drop counters, cleared when the datapath is enabled
  for (genvar port = 0; port < N_ANT; port++) begin : g_drop_count
    pxo_sat_count #(
        .WIDTH(COUNT_W)
    ) u_drop_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (enable_rise),
        .increment(ingress_ctl_drop[port]),
        .count    (drop_count_q[port])
    );
  end

  // Completion ring
  ring_idx_t ring_wptr_inc;

  assign ring_wptr_inc = (ring_wptr_q + 1'b1 == ring_size_q) ? '0 : ring_wptr_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q <= '0;
    end else if (wr_ring_base) begin
      ring_base_q <= pwdata[AXI_ADDR_W-1:RING_BASE_LSB];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size_q <= '0;
    end else if (wr_ring_size) begin
      ring_size_q <= pwdata[RING_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wptr_q <= '0;
    end else if (wr_ring_base || wr_ring_size) begin
      ring_wptr_q <= '0;
    end else if (axi_regs_done) begin
      ring_wptr_q <= ring_wptr_inc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rptr_q <= '0;
    end else if (wr_ring_base || wr_ring_size) begin
      ring_rptr_q <= '0;
    end else if (wr_ring_rptr) begin
      ring_rptr_q <= pwdata[RING_IDX_W-1:0];
    end
  end

  // Error and retirement counters
  logic axi_error;

  assign axi_error = axi_regs_done && axi_regs_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_err_addr_q <= '0;
    end else if (axi_error) begin
      axi_err_addr_q <= axi_regs_addr;
    end
  end

  pxo_sat_count #(
      .WIDTH(COUNT_W)
  ) u_axi_err_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .increment(axi_error),
      .count    (axi_err_cnt_q)
  );

  pxo_sat_count #(
      .WIDTH(COUNT_W)
  ) u_late_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .increment(queue_regs_late),
      .count    (late_cnt_q)
  );

  // Count an OVERRUN record from a flop
  // Its status follows the overrun reports of the retire cycle, which come late from pxo_reb, so
  // the count takes it one cycle after the retire.
  logic overrun_retired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_retired_q <= 1'b0;
    end else begin
      overrun_retired_q <= retire_regs_overrun;
    end
  end

  pxo_sat_count #(
      .WIDTH(COUNT_W)
  ) u_overrun_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .increment(overrun_retired_q),
      .count    (overrun_cnt_q)
  );

  // The caller resolves the in-flight index to the slot number, and the correlation with the
  // previous occasion is meant for tracking
  logic unused_meas_idx;

  assign unused_meas_idx = ^{chest_ctl_meas.idx, chest_ctl_meas.occ_corr_valid, chest_ctl_meas.wiener_set,
                             chest_ctl_meas.occ_corr_re, chest_ctl_meas.occ_corr_im};

  // Keep the latest channel measurements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_q <= '0;
      meas_slot_q <= '0;
    end else if (chest_ctl_meas_valid) begin
      meas_q <= '{
          occ: chest_ctl_meas.occ,
          count: chest_ctl_meas.count,
          exponent: chest_ctl_meas.exponent,
          power: chest_ctl_meas.power,
          corr_re: chest_ctl_meas.corr_re[35:4],
          corr_im: chest_ctl_meas.corr_im[35:4],
          nv_exp: chest_ctl_meas.nv_exp,
          nv: chest_ctl_meas.nv
      };
      meas_slot_q <= chest_ctl_meas_slot;
    end
  end

  // Outputs
  assign regs_cur_slot = cur_slot_q;
  assign regs_slot_valid = slot_valid_q;
  assign regs_ring_clean = ring_clean_q;
  assign regs_ring_base = {ring_base_q, RING_BASE_LSB'(0)};
  assign regs_ring_size = ring_size_q;
  assign regs_ring_wptr = ring_wptr_q;
  assign regs_ring_rptr = ring_rptr_q;
  assign stat_irq_status = irq_status_q;
  assign stat_irq_enable = irq_enable_q;
  assign stat_drop_count = drop_count_q;
  assign stat_axi_err_addr = axi_err_addr_q;
  assign stat_axi_err_cnt = axi_err_cnt_q;
  assign stat_late_cnt = late_cnt_q;
  assign stat_overrun_cnt = overrun_cnt_q;
  assign stat_meas = meas_q;
  assign stat_meas_slot = meas_slot_q;

endmodule
