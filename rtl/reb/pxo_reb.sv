// Resource-element buffer

module pxo_reb
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,

    input logic          fft_reb_valid,
    input fft_reb_beat_t fft_reb_beat,
    input logic          fft_reb_done_valid,
    input fft_reb_done_t fft_reb_done,

    input logic       ctl_reb_claim_valid,
    input reb_claim_t ctl_reb_claim,

    input  logic                 dmrs_reb_rd_valid,
    input  logic     [SYM_W-1:0] dmrs_reb_rd_sym,
    input  logic     [ SC_W-1:0] dmrs_reb_rd_sc,
    output logic                 reb_dmrs_rd_ready,
    output logic                 reb_dmrs_rd_valid,
    output ant_vec_t             reb_dmrs_rd_data,
    input  logic                 dmrs_reb_release,
    input  logic     [SYM_W-1:0] dmrs_reb_release_sym,

    input  logic                 eq_reb_rd_valid,
    input  logic     [SYM_W-1:0] eq_reb_rd_sym,
    input  logic     [ SC_W-1:0] eq_reb_rd_sc,
    output logic                 reb_eq_rd_ready,
    output logic                 reb_eq_rd_valid,
    output ant_vec_t             reb_eq_rd_data,
    input  logic                 eq_reb_release,
    input  logic     [SYM_W-1:0] eq_reb_release_sym,

    output reb_sym_table_t reb_sym_table,
    output logic           reb_ctl_overrun,
    output abs_slot_t      reb_ctl_overrun_slot
);

  assign reb_dmrs_rd_ready    = 1'b0;
  assign reb_dmrs_rd_valid    = 1'b0;
  assign reb_dmrs_rd_data     = '0;
  assign reb_eq_rd_ready      = 1'b0;
  assign reb_eq_rd_valid      = 1'b0;
  assign reb_eq_rd_data       = '0;
  assign reb_sym_table        = '0;
  assign reb_ctl_overrun      = 1'b0;
  assign reb_ctl_overrun_slot = '0;

endmodule
