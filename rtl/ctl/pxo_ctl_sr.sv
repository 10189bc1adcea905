// Soft reset sequencer

module pxo_ctl_sr (
    input logic clk,
    input logic rst_n,

    input logic regs_sr_start,
    input logic eq_ctl_abort_done,
    input logic axi_idle,

    output logic sr_busy,
    output logic sr_done,
    output logic ctl_eq_abort,
    output logic ctl_dp_clear
);

  typedef enum logic [1:0] {
    SR_IDLE   = 2'd0,
    SR_DRAIN  = 2'd1,
    SR_CLEAR0 = 2'd2,
    SR_CLEAR1 = 2'd3
  } sr_state_e;

  sr_state_e state_q;
  logic      abort_q;

  // Drain the LLR stream and the open burst, then clear
  logic      drained;

  assign drained = (!abort_q || eq_ctl_abort_done) && axi_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SR_IDLE;
    end else begin
      case (state_q)
        SR_IDLE: begin
          if (regs_sr_start) begin
            state_q <= SR_DRAIN;
          end
        end
        SR_DRAIN: begin
          if (drained) begin
            state_q <= SR_CLEAR0;
          end
        end
        SR_CLEAR0: state_q <= SR_CLEAR1;
        SR_CLEAR1: state_q <= SR_IDLE;
        default:   state_q <= SR_IDLE;
      endcase
    end
  end

  // Hold the abort request until acknowledged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (state_q == SR_IDLE) begin
      abort_q <= regs_sr_start;
    end else if (eq_ctl_abort_done) begin
      abort_q <= 1'b0;
    end
  end

  assign sr_busy = state_q != SR_IDLE;
  assign sr_done = state_q == SR_CLEAR1;
  assign ctl_eq_abort = abort_q;
  assign ctl_dp_clear = (state_q == SR_CLEAR0) || (state_q == SR_CLEAR1);

endmodule
