// Channel-estimation register window

module pxo_chest_regs
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    // Window access from pxo_ctl
    input  win_req_t ctl_win_req,
    output win_rsp_t win_ctl_rsp,

    // Thresholds to pxo_chest and the figures of each automatic choice
    output sel_cfg_t    regs_chest_sel,
    input  logic        chest_regs_sel_valid,
    input  sel_status_t chest_regs_sel
);

  localparam logic [WIN_ADDR_W-1:0] OFF_DS_THR = 6'h00;
  localparam logic [WIN_ADDR_W-1:0] OFF_SNR_THR = 6'h04;
  localparam logic [WIN_ADDR_W-1:0] OFF_STATUS = 6'h08;
  localparam logic [WIN_ADDR_W-1:0] OFF_DS_MEAS = 6'h0C;
  localparam logic [WIN_ADDR_W-1:0] OFF_DS_CORR = 6'h10;

  localparam logic [31:0] DS_THR_RESET = 32'hF8D6_FCC5;
  localparam logic [23:0] SNR_THR_RESET = 24'h0E_141D;

  logic [31:0] ds_thr_q;
  logic [23:0] snr_thr_q;
  logic chosen_q;
  sel_status_t status_q;
  logic write_ds_thr;
  logic write_snr_thr;

  // Answer from the request alone
  always_comb begin
    win_ctl_rsp = '0;
    if (ctl_win_req.sel) begin
      case (ctl_win_req.addr)
        OFF_DS_THR: begin
          win_ctl_rsp.valid   = 1'b1;
          win_ctl_rsp.refused = ctl_win_req.write && ctl_win_req.locked;
          win_ctl_rsp.rdata   = ds_thr_q;
        end
        OFF_SNR_THR: begin
          win_ctl_rsp.valid   = 1'b1;
          win_ctl_rsp.refused = ctl_win_req.write && ctl_win_req.locked;
          win_ctl_rsp.rdata   = {8'b0, snr_thr_q};
        end
        OFF_STATUS: begin
          win_ctl_rsp.valid = 1'b1;
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata = {
            1'b0, status_q.abs_slot, status_q.snr, 3'b0, status_q.narrow, chosen_q, status_q.set
          };
        end
        OFF_DS_MEAS: begin
          win_ctl_rsp.valid   = 1'b1;
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = {11'b0, status_q.shift, 1'b0, status_q.power};
        end
        OFF_DS_CORR: begin
          win_ctl_rsp.valid   = 1'b1;
          win_ctl_rsp.refused = ctl_win_req.write;
          win_ctl_rsp.rdata   = {status_q.corr_im, status_q.corr_re};
        end
        default: begin
          win_ctl_rsp = '0;
        end
      endcase
    end
  end

  // Take a write in its commit cycle
  assign write_ds_thr = ctl_win_req.sel && ctl_win_req.write && ctl_win_req.commit &&
      (ctl_win_req.addr == OFF_DS_THR);
  assign write_snr_thr = ctl_win_req.sel && ctl_win_req.write && ctl_win_req.commit &&
      (ctl_win_req.addr == OFF_SNR_THR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_thr_q  <= DS_THR_RESET;
      snr_thr_q <= SNR_THR_RESET;
    end else begin
      if (write_ds_thr) begin
        ds_thr_q <= ctl_win_req.wdata;
      end
      if (write_snr_thr) begin
        snr_thr_q <= ctl_win_req.wdata[23:0];
      end
    end
  end

  // Keep the figures of the last choice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q <= 1'b0;
      status_q <= '0;
    end else if (ctl_dp_clear) begin
      chosen_q <= 1'b0;
      status_q <= '0;
    end else if (chest_regs_sel_valid) begin
      chosen_q <= 1'b1;
      status_q <= chest_regs_sel;
    end
  end

  always_comb begin
    regs_chest_sel.ds_thr[0]  = ds_thr_q[15:0];
    regs_chest_sel.ds_thr[1]  = ds_thr_q[31:16];
    regs_chest_sel.snr_thr[0] = snr_thr_q[7:0];
    regs_chest_sel.snr_thr[1] = snr_thr_q[15:8];
    regs_chest_sel.snr_thr[2] = snr_thr_q[23:16];
  end

endmodule
