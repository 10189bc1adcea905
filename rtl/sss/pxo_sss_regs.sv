// Search register window

module pxo_sss_regs
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  win_req_t ctl_win_req,
    output win_rsp_t win_ctl_rsp,

    input logic ctl_dp_enable,
    input logic ctl_srch_idle,

    input logic               seq_regs_running,
    input srch_state_e        seq_regs_state,
    input logic        [ 3:0] seq_regs_bursts_seen,
    input logic               seq_regs_rate_error,
    input logic        [ 3:0] seq_regs_restarts,
    input vec_idx_t           seq_regs_start,
    input logic        [31:0] seq_regs_pci,
    input logic        [31:0] seq_regs_cfo,
    input logic        [31:0] seq_regs_cfo_parts,
    input logic        [31:0] seq_regs_t_off,
    input vec_idx_t           seq_regs_pss_at,
    input logic        [31:0] seq_regs_sss_metric,
    input logic        [31:0] seq_regs_pbch_metric,
    input vec_idx_t           seq_regs_acq_at,
    input logic        [31:0] seq_regs_acq_metric,

    output logic            regs_seq_start,
    output srch_cfg_t       regs_seq_cfg,
    output logic            regs_seq_frame_write,
    output logic      [9:0] regs_seq_frame_sfn,
    output logic            regs_seq_frame_half,
    output logic      [9:0] regs_seq_sfn,
    output logic            regs_seq_half
);

  logic [9:0] sfn_q;
  logic       half_q;

  // Decode the access
  logic       ctrl_refused;
  logic       thr_refused;
  logic       ro_refused;
  logic       start_bit;
  logic [3:0] bursts_field;
  logic [2:0] period_field;

  assign start_bit = ctl_win_req.wdata[0];
  assign bursts_field = ctl_win_req.wdata[7:4];
  assign period_field = ctl_win_req.wdata[10:8];
  assign ctrl_refused = seq_regs_running || (bursts_field < 4'd2) || (period_field > 3'd5)
      || (start_bit && (!ctl_dp_enable || !ctl_srch_idle));
  assign thr_refused = seq_regs_running;
  assign ro_refused = 1'b1;

  always_comb begin
    win_ctl_rsp = '0;
    if (ctl_win_req.sel) begin
      win_ctl_rsp.valid = 1'b1;
      case (ctl_win_req.addr)
        SRCH_CTRL: begin
          win_ctl_rsp.refused = ctl_win_req.write && ctrl_refused;
          win_ctl_rsp.rdata = {
            16'd0,
            regs_seq_cfg.max_restarts,
            regs_seq_cfg.lmax4,
            regs_seq_cfg.period,
            regs_seq_cfg.bursts,
            regs_seq_cfg.n_id2_sel,
            1'b0,
            seq_regs_running
          };
        end
        SRCH_THR: begin
          win_ctl_rsp.refused = ctl_win_req.write && thr_refused;
          win_ctl_rsp.rdata   = 32'(regs_seq_cfg.thr);
        end
        SRCH_STATUS: begin
          win_ctl_rsp.refused = ctl_win_req.write && ro_refused;
          win_ctl_rsp.rdata = {
            16'd0,
            seq_regs_restarts,
            3'd0,
            seq_regs_rate_error,
            seq_regs_bursts_seen,
            1'b0,
            seq_regs_state
          };
        end
        SRCH_START: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_start;
        end
        SRCH_PCI: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_pci;
        end
        SRCH_CFO: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_cfo;
        end
        SRCH_CFO_PARTS: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_cfo_parts;
        end
        SRCH_T_OFF: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_t_off;
        end
        SRCH_PSS_AT: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_pss_at;
        end
        SRCH_FRAME: begin
          win_ctl_rsp.rdata = {15'd0, half_q, 6'd0, sfn_q};
        end
        SRCH_SSS_METRIC: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_sss_metric;
        end
        SRCH_PBCH_METRIC: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_pbch_metric;
        end
        SRCH_ACQ_AT: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_acq_at;
        end
        SRCH_ACQ_METRIC: begin
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = seq_regs_acq_metric;
        end
        default: begin
          win_ctl_rsp.valid = 1'b0;
        end
      endcase
    end
  end

  // Take the writes, a start in the cycle of its commit
  logic take;

  assign take = ctl_win_req.sel && ctl_win_req.write && ctl_win_req.commit && win_ctl_rsp.valid
      && !win_ctl_rsp.refused;
  assign regs_seq_start = take && (ctl_win_req.addr == SRCH_CTRL) && start_bit;

  // Decode a SRCH_FRAME write apart from take. The register is never refused, and its slot
  // load must not wait for the refusal checks of the other registers.
  assign regs_seq_frame_write = ctl_win_req.sel && ctl_win_req.write && ctl_win_req.commit
      && (ctl_win_req.addr == SRCH_FRAME);

  // Pass the written and the held frame number, the slot load picks one after its sums
  assign regs_seq_frame_sfn = ctl_win_req.wdata[9:0];
  assign regs_seq_frame_half = ctl_win_req.wdata[16];
  assign regs_seq_sfn = sfn_q;
  assign regs_seq_half = half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_cfg.bursts       <= SRCH_CTRL_RESET[7:4];
      regs_seq_cfg.period       <= SRCH_CTRL_RESET[10:8];
      regs_seq_cfg.n_id2_sel    <= SRCH_CTRL_RESET[3:2];
      regs_seq_cfg.lmax4        <= SRCH_CTRL_RESET[11];
      regs_seq_cfg.max_restarts <= SRCH_CTRL_RESET[15:12];
      regs_seq_cfg.thr          <= SRCH_THR_RESET;
      sfn_q                     <= '0;
      half_q                    <= 1'b0;
    end else begin
      if (take && (ctl_win_req.addr == SRCH_CTRL)) begin
        regs_seq_cfg.bursts       <= bursts_field;
        regs_seq_cfg.period       <= period_field;
        regs_seq_cfg.n_id2_sel    <= ctl_win_req.wdata[3:2];
        regs_seq_cfg.lmax4        <= ctl_win_req.wdata[11];
        regs_seq_cfg.max_restarts <= ctl_win_req.wdata[15:12];
      end
      if (take && (ctl_win_req.addr == SRCH_THR)) begin
        regs_seq_cfg.thr <= ctl_win_req.wdata[PSS_THR_W-1:0];
      end
      if (regs_seq_frame_write) begin
        sfn_q  <= ctl_win_req.wdata[9:0];
        half_q <= ctl_win_req.wdata[16];
      end
    end
  end

  // The search needs the datapath enabled, so the lock does not apply here.
  logic unused_locked;

  assign unused_locked = ctl_win_req.locked;

endmodule
