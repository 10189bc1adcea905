// MMSE weight solver

module pxo_mmse
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic            ctl_dp_clear,
    input be_cfg_t         ctl_be_cfg,
    input inflight_table_t ctl_be_table,

    // Channel sets
    input  logic       chest_mmse_valid,
    output logic       chest_mmse_ready,
    input  chest_set_t chest_mmse_set,

    // Weight buffer stamps and release
    output wbuf_stamp_t [1:0] mmse_eq_stamp,
    input  logic              eq_mmse_release,
    input  logic              eq_mmse_release_half,

    // Weight buffer read port
    input  logic             eq_mmse_rd_valid,
    input  logic             eq_mmse_rd_half,
    input  logic  [SC_W-1:0] eq_mmse_rd_sc,
    output logic             mmse_eq_rd_ready,
    output logic             mmse_eq_rd_valid,
    output wset_t            mmse_eq_rd_wset,

    // Clamped pivots
    output logic          mmse_ctl_clamp,
    output inflight_idx_t mmse_ctl_clamp_idx
);

  assign chest_mmse_ready = 1'b0;
  assign mmse_eq_stamp = '0;
  assign mmse_eq_rd_ready = 1'b0;
  assign mmse_eq_rd_valid = 1'b0;
  assign mmse_eq_rd_wset = '0;
  assign mmse_ctl_clamp = 1'b0;
  assign mmse_ctl_clamp_idx = '0;

endmodule
