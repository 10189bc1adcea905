// Control unit

module pxo_ctl
  import pxo_pkg::*;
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
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // AXI4 write master for completion records
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    output logic irq,

    // Configuration and datapath control
    output logic            ctl_dp_enable,
    output logic            ctl_dp_clear,
    output carrier_cfg_t    ctl_carrier_cfg,
    output ingress_cfg_t    ctl_ingress_cfg,
    output fram_cfg_t       ctl_fram_cfg,
    output be_cfg_t         ctl_be_cfg,
    output logic            ctl_fram_slip_advance,
    output logic            ctl_fram_slip_retard,
    output abs_slot_t       ctl_fram_abs_slot,
    output logic            ctl_reb_claim_valid,
    output reb_claim_t      ctl_reb_claim,
    output inflight_table_t ctl_be_table,
    output logic            ctl_eq_abort,
    output logic            ctl_eq_stats_ready,

    // Events and status from the datapath
    input logic                       fram_ctl_slot_start,
    input logic                       fram_ctl_slip_done,
    input logic           [N_ANT-1:0] ingress_ctl_drop,
    input logic                       ingress_ctl_align_lost,
    input reb_sym_table_t             reb_sym_table,
    input logic                       reb_ctl_overrun,
    input abs_slot_t                  reb_ctl_overrun_slot,
    input logic                       mmse_ctl_clamp,
    input inflight_idx_t              mmse_ctl_clamp_idx,
    input logic                       eq_ctl_stats_valid,
    input eq_slot_stats_t             eq_ctl_stats,
    input logic                       eq_ctl_abort_done
);

endmodule
