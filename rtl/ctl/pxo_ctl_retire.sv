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
    input  trk_stats_t                  inflight_free_trk_stats,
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
  retire_entry_t                    order_entry;
  retire_entry_t                    order_head;
  logic                             order_valid;
  logic                             order_push;
  logic                             order_pop;
  logic                             order_in_ready;
  logic                             order_full;
  logic                             order_empty;
  logic          [RETIRE_CNT_W-1:0] order_count;

  assign order_push = queue_dispatch || queue_late;
  assign order_entry = '{
          late: queue_late,
          seq: queue_head_seq,
          tag: queue_head_tag,
          abs_slot: queue_head_abs_slot,
          layers: queue_head_layers
      };

  // The queue stops examining its head while this FIFO is full, so only the checker reads ready
  pxo_fifo #(
      .DEPTH(RETIRE_DEPTH),
      .WIDTH($bits(retire_entry_t))
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sr_retire_clear),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (order_entry),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .full     (order_full),
      .empty    (order_empty),
      .count    (order_count)
  );

  // Completion FIFO
  comp_entry_t                  comp_entry;
  comp_entry_t                  comp_head;
  logic                         comp_push;
  logic                         comp_valid;
  logic                         comp_in_ready;
  logic                         comp_full;
  logic                         comp_empty;
  logic        [COMP_CNT_W-1:0] comp_count;

  // Keep the records in register-file macros, although they fit under the macro size. A record
  // stays at the head until its write response, and nothing is pushed while full.
  pxo_fifo #(
      .DEPTH  (COMP_FIFO_DEPTH),
      .WIDTH  ($bits(comp_entry_t)),
      .MACROS (1'b1),
      .FORWARD(1'b1)
  ) u_comp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sr_retire_clear),
      .in_valid (comp_push),
      .in_ready (comp_in_ready),
      .in_data  (comp_entry),
      .out_valid(comp_valid),
      .out_ready(axi_retire_done),
      .out_data (comp_head),
      .full     (comp_full),
      .empty    (comp_empty),
      .count    (comp_count)
  );

  logic unused_fifo_flags;

  assign unused_fifo_flags = ^{order_in_ready, order_empty, order_count, comp_in_ready, comp_empty};

  // Choose the next record by the retire head
  logic late_record;
  logic stats_take;
  logic stats_record;
  status_e stats_status;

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
      comp_entry.residual_cfo = inflight_free_trk_stats.residual_cfo;
      comp_entry.timing_error = inflight_free_trk_stats.timing_error;
      comp_entry.sinr_sum = eq_ctl_stats.sinr_sum;
    end
  end

  assign comp_push = late_record || stats_record;
  assign order_pop = late_record || stats_take;

  assign retire_inflight_free = stats_take;
  assign retire_inflight_idx = eq_ctl_stats.idx;
  assign retire_overrun = stats_record && (stats_status == ST_OVERRUN);
  assign retire_queue_full = order_full;
  assign retire_axi_valid = comp_valid;
  assign retire_axi_record = pxo_ctl_record(comp_head);
  assign retire_comp_count = comp_count;

endmodule
