// Registers of the tracking window

module pxo_trk_regs
  import pxo_pkg::*;
  import pxo_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  win_req_t ctl_win_req,
    output win_rsp_t win_ctl_rsp,

    input  trk_state_t regs_state,
    output trk_cfg_t   regs_cfg,
    output logic       regs_fll_restart,
    output logic       regs_dll_restart
);

  trk_cfg_t cfg_q;
  logic     take;
  logic     read_only;

  // Answer from the offset alone
  always_comb begin
    win_ctl_rsp = '0;
    read_only   = 1'b0;
    if (ctl_win_req.sel) begin
      win_ctl_rsp.valid = 1'b1;
      case (ctl_win_req.addr)
        TRK_CTRL: win_ctl_rsp.rdata = {30'd0, cfg_q.dll_en, cfg_q.fll_en};
        TRK_FLL_GAIN: win_ctl_rsp.rdata = {cfg_q.fll_ki, cfg_q.fll_kp};
        TRK_DLL_GAIN: win_ctl_rsp.rdata = {cfg_q.dll_ki, cfg_q.dll_kp};
        TRK_CP_THR: win_ctl_rsp.rdata = {24'd0, cfg_q.cp_thr};
        TRK_DL_SLOTS: win_ctl_rsp.rdata = {12'd0, cfg_q.dl_slots};
        TRK_DL_SPECIAL: win_ctl_rsp.rdata = {12'd0, cfg_q.dl_special};
        TRK_DL_SYMS: win_ctl_rsp.rdata = {18'd0, cfg_q.dl_syms};
        TRK_DLL_TARGET: win_ctl_rsp.rdata = {16'd0, cfg_q.dll_target};
        TRK_STATUS: begin
          win_ctl_rsp.rdata = {regs_state.fll_updates, regs_state.late};
          read_only = 1'b1;
        end
        TRK_NCO: begin
          win_ctl_rsp.rdata = regs_state.nco;
          read_only = 1'b1;
        end
        TRK_TAU: begin
          win_ctl_rsp.rdata = $unsigned(regs_state.tau);
          read_only = 1'b1;
        end
        TRK_RATE: begin
          win_ctl_rsp.rdata = $unsigned(regs_state.rate);
          read_only = 1'b1;
        end
        default: win_ctl_rsp.valid = 1'b0;
      endcase
      win_ctl_rsp.refused = ctl_win_req.write && read_only;
    end
  end

  assign take = ctl_win_req.sel && ctl_win_req.write && ctl_win_req.commit && win_ctl_rsp.valid &&
      !win_ctl_rsp.refused;

  // Take a write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q          <= '0;
      cfg_q.cp_thr   <= CP_THR_RESET;
      cfg_q.dl_slots <= DL_SLOTS_RESET;
    end else if (take) begin
      case (ctl_win_req.addr)
        TRK_CTRL: begin
          cfg_q.fll_en <= ctl_win_req.wdata[0];
          cfg_q.dll_en <= ctl_win_req.wdata[1];
        end
        TRK_FLL_GAIN: begin
          cfg_q.fll_kp <= ctl_win_req.wdata[15:0];
          cfg_q.fll_ki <= ctl_win_req.wdata[31:16];
        end
        TRK_DLL_GAIN: begin
          cfg_q.dll_kp <= ctl_win_req.wdata[15:0];
          cfg_q.dll_ki <= ctl_win_req.wdata[31:16];
        end
        TRK_CP_THR: cfg_q.cp_thr <= ctl_win_req.wdata[7:0];
        TRK_DL_SLOTS: cfg_q.dl_slots <= ctl_win_req.wdata[19:0];
        TRK_DL_SPECIAL: cfg_q.dl_special <= ctl_win_req.wdata[19:0];
        TRK_DL_SYMS: cfg_q.dl_syms <= ctl_win_req.wdata[13:0];
        TRK_DLL_TARGET: cfg_q.dll_target <= $signed(ctl_win_req.wdata[15:0]);
        default: ;
      endcase
    end
  end

  // A write that sets an enable restarts its loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fll_restart <= 1'b0;
      regs_dll_restart <= 1'b0;
    end else begin
      regs_fll_restart <= take && (ctl_win_req.addr == TRK_CTRL) && ctl_win_req.wdata[0] &&
          !cfg_q.fll_en;
      regs_dll_restart <= take && (ctl_win_req.addr == TRK_CTRL) && ctl_win_req.wdata[1] &&
          !cfg_q.dll_en;
    end
  end

  logic unused_locked;

  assign unused_locked = ctl_win_req.locked;

  assign regs_cfg = cfg_q;

endmodule
