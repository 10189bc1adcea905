// Equalizer checker

module pxo_eq_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,
    input logic ctl_eq_abort,
    input logic eq_ctl_abort_done,

    input logic           eq_ctl_stats_valid,
    input logic           ctl_eq_stats_ready,
    input eq_slot_stats_t eq_ctl_stats,

    input logic             eq_reb_rd_valid,
    input logic [SYM_W-1:0] eq_reb_rd_sym,
    input logic [ SC_W-1:0] eq_reb_rd_sc,
    input logic             reb_eq_rd_ready,

    input logic            eq_mmse_rd_valid,
    input logic            eq_mmse_rd_half,
    input logic [SC_W-1:0] eq_mmse_rd_sc,
    input logic            mmse_eq_rd_ready,

    input logic                    m_axis_llr_tvalid,
    input logic                    m_axis_llr_tready,
    input logic [  LLR_DATA_W-1:0] m_axis_llr_tdata,
    input logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep,
    input logic                    m_axis_llr_tlast,
    input logic [ LLR_TUSER_W-1:0] m_axis_llr_tuser
);

  // Hold the LLR beat until accepted
  property p_llr_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(
        {m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser}
    );
  endproperty
  a_llr_hold :
  assert property (p_llr_hold);

endmodule
