// Channel estimation

module pxo_chest
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic            ctl_dp_clear,
    input carrier_cfg_t    ctl_carrier_cfg,
    input fram_cfg_t       ctl_fram_cfg,
    input be_cfg_t         ctl_be_cfg,
    input inflight_table_t ctl_be_table,

    // LS values from DMRS extraction
    input  logic             dmrs_chest_valid,
    output logic             dmrs_chest_ready,
    input  dmrs_chest_beat_t dmrs_chest_beat,

    // Channel sets
    output logic       chest_mmse_valid,
    input  logic       chest_mmse_ready,
    output chest_set_t chest_mmse_set,

    // Measurements
    output logic        chest_meas_valid,
    output chest_meas_t chest_meas
);

  assign dmrs_chest_ready = 1'b0;
  assign chest_mmse_valid = 1'b0;
  assign chest_mmse_set = '0;
  assign chest_meas_valid = 1'b0;
  assign chest_meas = '0;

endmodule
