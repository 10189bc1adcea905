// Equalizer and LLR demapper

module pxo_eq
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and control
    input  logic            ctl_dp_clear,
    input  carrier_cfg_t    ctl_carrier_cfg,
    input  be_cfg_t         ctl_be_cfg,
    input  inflight_table_t ctl_be_table,
    input  logic            ctl_eq_abort,
    output logic            eq_ctl_abort_done,

    // Slot statistics
    output logic           eq_ctl_stats_valid,
    input  logic           ctl_eq_stats_ready,
    output eq_slot_stats_t eq_ctl_stats,

    // Resource-element buffer read port
    input  reb_sym_table_t             reb_sym_table,
    output logic                       eq_reb_rd_valid,
    output logic           [SYM_W-1:0] eq_reb_rd_sym,
    output logic           [ SC_W-1:0] eq_reb_rd_sc,
    input  logic                       reb_eq_rd_ready,
    input  logic                       reb_eq_rd_valid,
    input  ant_vec_t                   reb_eq_rd_data,
    output logic                       eq_reb_release,
    output logic           [SYM_W-1:0] eq_reb_release_sym,

    // Weight buffer read port
    input  wbuf_stamp_t [     1:0] mmse_eq_stamp,
    output logic                   eq_mmse_release,
    output logic                   eq_mmse_release_half,
    output logic                   eq_mmse_rd_valid,
    output logic                   eq_mmse_rd_half,
    output logic        [SC_W-1:0] eq_mmse_rd_sc,
    input  logic                   mmse_eq_rd_ready,
    input  logic                   mmse_eq_rd_valid,
    input  wset_t                  mmse_eq_rd_wset,

    // LLR stream
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic [  LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep,
    output logic                    m_axis_llr_tlast,
    output logic [ LLR_TUSER_W-1:0] m_axis_llr_tuser
);

  assign eq_ctl_abort_done = 1'b0;
  assign eq_ctl_stats_valid = 1'b0;
  assign eq_ctl_stats = '0;
  assign eq_reb_rd_valid = 1'b0;
  assign eq_reb_rd_sym = '0;
  assign eq_reb_rd_sc = '0;
  assign eq_reb_release = 1'b0;
  assign eq_reb_release_sym = '0;
  assign eq_mmse_release = 1'b0;
  assign eq_mmse_release_half = 1'b0;
  assign eq_mmse_rd_valid = 1'b0;
  assign eq_mmse_rd_half = 1'b0;
  assign eq_mmse_rd_sc = '0;
  assign m_axis_llr_tvalid = 1'b0;
  assign m_axis_llr_tdata = '0;
  assign m_axis_llr_tkeep = '0;
  assign m_axis_llr_tlast = 1'b0;
  assign m_axis_llr_tuser = '0;

endmodule
