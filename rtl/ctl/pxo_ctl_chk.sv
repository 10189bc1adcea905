// Control unit checker

module pxo_ctl_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pready,

    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,

    input logic ctl_dp_clear,
    input logic ctl_eq_abort,
    input logic eq_ctl_abort_done,
    input logic ctl_fram_slip_advance,
    input logic ctl_fram_slip_retard
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB completes in its first access cycle
  a_apb_ready :
  assert property (psel && penable |-> pready);

  // AXI address and data held until accepted
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr));
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // Response accepted only while no address or data is open
  a_b_after_w :
  assert property (m_axi_bready |-> !m_axi_awvalid && !m_axi_wvalid);

  // Clear lasts exactly two cycles
  a_clear_two :
  assert property ($rose(ctl_dp_clear) |=> ctl_dp_clear ##1 !ctl_dp_clear);

  // Abort held until acknowledged
  a_abort_hold :
  assert property (ctl_eq_abort && !eq_ctl_abort_done |=> ctl_eq_abort);

  // One slip direction at a time
  a_slip_one :
  assert property (!(ctl_fram_slip_advance && ctl_fram_slip_retard));

endmodule
