// Retire order and completion FIFO

module pxo_ctl_retire
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sr_retire_clear,
    input logic sr_retire_busy,

    // Descriptors leaving the queue
    input logic            queue_dispatch,
    input logic            queue_late,
    input seq_t            queue_head_seq,
    input logic      [7:0] queue_head_tag,
    input abs_slot_t       queue_head_abs_slot,
    input logic      [2:0] queue_head_layers,

    // Slot statistics from the equalizer
    input  logic           eq_ctl_stats_valid,
    input  eq_slot_stats_t eq_ctl_stats,
    output logic           ctl_eq_stats_ready,

    // Oldest in-flight entry
    input  logic                        inflight_free_overrun,
    input  logic                        inflight_free_input_error,
    input  logic          [CLAMP_W-1:0] inflight_free_clamp_count,
    output logic                        retire_inflight_free,
    output inflight_idx_t               retire_inflight_idx,

    // Records for the AXI master
    input  logic                       axi_retire_done,
    output logic                       retire_axi_valid,
    output comp_rec_t                  retire_axi_record,
    output logic      [COMP_CNT_W-1:0] retire_comp_count,

    output logic retire_queue_full,
    output logic retire_overrun
);

  localparam int unsigned RETIRE_CNT_W = RETIRE_PTR_W + 1;
  // Retire-order FIFO
  retire_entry_t [RETIRE_DEPTH-1:0] order_q;
  logic          [RETIRE_PTR_W-1:0] order_wr_q;
  logic          [RETIRE_PTR_W-1:0] order_rd_q;
  logic          [RETIRE_CNT_W-1:0] order_count_q;
  retire_entry_t                    order_head;
  logic                             order_push;
  logic                             order_pop;

  assign order_push = queue_dispatch || queue_late;
  assign order_head = order_q[order_rd_q];

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_q[order_wr_q] <= '{
          late: queue_late,
          seq: queue_head_seq,
          tag: queue_head_tag,
          abs_slot: queue_head_abs_slot,
          layers: queue_head_layers
      };
    end
  end

  // Completion FIFO
  comp_entry_t [COMP_FIFO_DEPTH-1:0] comp_q;
  logic        [     COMP_PTR_W-1:0] comp_wr_q;
  logic        [     COMP_PTR_W-1:0] comp_rd_q;
  logic        [     COMP_CNT_W-1:0] comp_count_q;
  logic                              comp_full;
  logic                              comp_push;
  comp_entry_t                       comp_entry;

  assign comp_full = comp_count_q == COMP_CNT_W'(COMP_FIFO_DEPTH);

  // Choose the next record by the retire head
  logic order_valid;
  logic late_record;
  logic stats_take;
  logic stats_record;
  status_e stats_status;

  assign order_valid = order_count_q != '0;
  assign late_record = order_valid && order_head.late && !comp_full && !sr_retire_busy;
  assign ctl_eq_stats_ready = sr_retire_busy || (order_valid && !order_head.late && !comp_full);
  assign stats_take = eq_ctl_stats_valid && ctl_eq_stats_ready && !sr_retire_busy;
  assign stats_record = stats_take && !eq_ctl_stats.aborted;

  always_comb begin
    if (inflight_free_overrun) begin
      stats_status = ST_OVERRUN;
    end else if (inflight_free_input_error) begin
      stats_status = ST_INPUT_ERROR;
    end else begin
      stats_status = ST_OK;
    end
  end

  always_comb begin
    comp_entry = '0;
    comp_entry.tag = order_head.tag;
    comp_entry.layers = order_head.layers;
    comp_entry.abs_slot = order_head.abs_slot;
    comp_entry.seq = order_head.seq;
    if (order_head.late) begin
      comp_entry.status = ST_LATE;
    end else begin
      comp_entry.status = stats_status;
      comp_entry.llr_count = eq_ctl_stats.llr_count;
      comp_entry.re_count = eq_ctl_stats.re_count;
      comp_entry.fft_sat_count = eq_ctl_stats.fft_sat_count;
      comp_entry.clamp_count = inflight_free_clamp_count;
      comp_entry.sinr_sum = eq_ctl_stats.sinr_sum;
    end
  end

  assign comp_push = late_record || stats_record;
  assign order_pop = late_record || stats_take;

  always_ff @(posedge clk) begin
    if (comp_push) begin
      comp_q[comp_wr_q] <= comp_entry;
    end
  end

  // Advance the retire-order pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
    end else if (sr_retire_clear) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (order_pop) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
      if (order_push && !order_pop) begin
        order_count_q <= order_count_q + 1'b1;
      end else if (order_pop && !order_push) begin
        order_count_q <= order_count_q - 1'b1;
      end
    end
  end

  // Advance the completion FIFO pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_wr_q <= '0;
      comp_rd_q <= '0;
      comp_count_q <= '0;
    end else if (sr_retire_clear) begin
      comp_wr_q <= '0;
      comp_rd_q <= '0;
      comp_count_q <= '0;
    end else begin
      if (comp_push) begin
        comp_wr_q <= comp_wr_q + 1'b1;
      end
      if (axi_retire_done) begin
        comp_rd_q <= comp_rd_q + 1'b1;
      end
      if (comp_push && !axi_retire_done) begin
        comp_count_q <= comp_count_q + 1'b1;
      end else if (axi_retire_done && !comp_push) begin
        comp_count_q <= comp_count_q - 1'b1;
      end
    end
  end

  assign retire_inflight_free = stats_take;
  assign retire_inflight_idx = eq_ctl_stats.idx;
  assign retire_overrun = stats_record && (stats_status == ST_OVERRUN);
  assign retire_queue_full = order_count_q == RETIRE_CNT_W'(RETIRE_DEPTH);
  assign retire_axi_valid = comp_count_q != '0;
  assign retire_axi_record = pxo_ctl_record(comp_q[comp_rd_q]);
  assign retire_comp_count = comp_count_q;

endmodule
