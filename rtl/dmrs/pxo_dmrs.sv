// DMRS extraction

module pxo_dmrs
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic            ctl_dp_clear,
    input inflight_table_t ctl_be_table,

    // REB symbol status
    input reb_sym_table_t reb_sym_table,

    // REB read port
    output logic                 dmrs_reb_rd_valid,
    output logic     [SYM_W-1:0] dmrs_reb_rd_sym,
    output logic     [ SC_W-1:0] dmrs_reb_rd_sc,
    input  logic                 reb_dmrs_rd_ready,
    input  logic                 reb_dmrs_rd_valid,
    input  ant_vec_t             reb_dmrs_rd_data,

    // REB symbol release
    output logic             dmrs_reb_release,
    output logic [SYM_W-1:0] dmrs_reb_release_sym,

    // LS values to channel estimation
    output logic             dmrs_chest_valid,
    input  logic             dmrs_chest_ready,
    output dmrs_chest_beat_t dmrs_chest_beat
);

  assign dmrs_reb_rd_valid = 1'b0;
  assign dmrs_reb_rd_sym = '0;
  assign dmrs_reb_rd_sc = '0;
  assign dmrs_reb_release = 1'b0;
  assign dmrs_reb_release_sym = '0;
  assign dmrs_chest_valid = 1'b0;
  assign dmrs_chest_beat = '0;

endmodule
