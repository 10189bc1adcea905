// Equalizer LLR stream output

module pxo_eq_out
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,
    input logic eq_abort,

    // Beats from the packer
    input logic     pack_out_push,
    input eq_beat_t pack_out_beat,

    // Credits, closed slots and the abort acknowledge
    output logic out_issue_beat_pop,
    output logic out_stats_closed,
    output logic eq_ctl_abort_done,

    // LLR stream
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic [  LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep,
    output logic                    m_axis_llr_tlast,
    output logic [ LLR_TUSER_W-1:0] m_axis_llr_tuser
);

  localparam int unsigned BEAT_W = $bits(eq_beat_t);

  typedef enum logic [1:0] {
    A_RUN   = 2'd0,
    A_DRAIN = 2'd1,
    A_BEAT  = 2'd2,
    A_HALT  = 2'd3
  } abort_state_e;

  abort_state_e abort_state_q;
  logic out_valid_q;
  logic out_aborted_q;
  eq_beat_t out_q;
  logic skid_valid_q;
  eq_beat_t skid_q;
  logic open_q;
  logic [7:0] open_tag_q;
  logic done_q;

  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_full;
  logic fifo_empty;
  logic [OUT_CNT_W-1:0] fifo_count;
  logic unused_fifo_flags;
  logic [BEAT_W-1:0] fifo_head_bits;
  eq_beat_t fifo_head;
  logic fifo_pop;
  logic take;
  logic out_free;
  logic open_after;
  logic [7:0] open_tag_after;
  logic load_abort;
  llr_tuser_t tuser;

  // Keep the beats in flops, so that a beat can leave in the cycle after its
  // push. The issue stage reserves every beat, so only the checker reads ready
  // and the flags.
  pxo_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(BEAT_W),
      .FLOPS(1'b1)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (pack_out_push),
      .in_ready (fifo_in_ready),
      .in_data  (pack_out_beat),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head_bits),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign fifo_head = eq_beat_t'(fifo_head_bits);
  assign unused_fifo_flags = ^{fifo_in_ready, fifo_full, fifo_empty, fifo_count};

  // Move beats forward only while no abort runs, so the sink ready stops at the skid
  assign take = out_valid_q && m_axis_llr_tready;
  assign out_free = !out_valid_q || take;
  assign fifo_pop = fifo_valid && !skid_valid_q && !eq_abort && (abort_state_q == A_RUN);
  assign out_issue_beat_pop = fifo_pop;
  assign out_stats_closed = take && out_q.last && !out_aborted_q;

  // Stream state after this cycle's transfer. A beat taken now can open a new slot, so the
  // abort beat takes its tag rather than the tag of the last slot closed.
  assign open_after = take ? !out_q.last : open_q;
  assign open_tag_after = take ? out_q.tag : open_tag_q;
  assign load_abort = (abort_state_q == A_DRAIN) && out_free && open_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_aborted_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else if (ctl_dp_clear) begin
      out_valid_q   <= 1'b0;
      out_aborted_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else if ((abort_state_q != A_RUN) || eq_abort) begin
      // Drop the skid beat from the first abort cycle, so only the beat on the port is sent
      skid_valid_q <= 1'b0;
      if (load_abort) begin
        out_valid_q   <= 1'b1;
        out_aborted_q <= 1'b1;
      end else if (take) begin
        out_valid_q <= 1'b0;
      end
    end else if (out_free) begin
      if (skid_valid_q) begin
        out_valid_q  <= 1'b1;
        skid_valid_q <= 1'b0;
      end else begin
        out_valid_q <= fifo_pop;
      end
    end else if (fifo_pop) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_abort) begin
      out_q <= '0;
      out_q.last <= 1'b1;
      out_q.tag <= open_tag_after;
    end else if ((abort_state_q == A_RUN) && !eq_abort && out_free && (skid_valid_q || fifo_pop)) begin
      out_q <= skid_valid_q ? skid_q : fifo_head;
    end
    if ((abort_state_q == A_RUN) && !out_free && fifo_pop) begin
      skid_q <= fifo_head;
    end
  end

  // Track the open slot stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
    end else if (ctl_dp_clear) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
    end else if (take) begin
      open_q <= !out_q.last;
      open_tag_q <= out_q.tag;
    end
  end

  // Close an open stream on abort, then acknowledge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_state_q <= A_RUN;
      done_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      abort_state_q <= A_RUN;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (abort_state_q)
        A_RUN: begin
          if (eq_abort) begin
            abort_state_q <= A_DRAIN;
          end
        end
        A_DRAIN: begin
          if (load_abort) begin
            abort_state_q <= A_BEAT;
          end else if (out_free) begin
            abort_state_q <= A_HALT;
            done_q <= 1'b1;
          end
        end
        A_BEAT: begin
          if (take) begin
            abort_state_q <= A_HALT;
            done_q <= 1'b1;
          end
        end
        A_HALT: begin
          abort_state_q <= A_HALT;
        end
        default: begin
          abort_state_q <= A_HALT;
        end
      endcase
    end
  end

  assign eq_ctl_abort_done = done_q;

  // Port signals
  always_comb begin
    tuser = '0;
    tuser.tag = out_q.tag;
    tuser.first = out_q.first;
    tuser.aborted = out_aborted_q;
  end

  assign m_axis_llr_tvalid = out_valid_q;
  assign m_axis_llr_tdata  = out_q.data;
  assign m_axis_llr_tkeep  = out_q.keep;
  assign m_axis_llr_tlast  = out_q.last;
  assign m_axis_llr_tuser  = tuser;

endmodule
