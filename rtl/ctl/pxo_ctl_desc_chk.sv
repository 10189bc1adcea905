// Staged descriptor checks

module pxo_ctl_desc_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Checked fields of the staging words
    input abs_slot_t                      regs_abs_slot,
    input logic        [   RB_W-1:0]      regs_rb_start,
    input logic        [   RB_W-1:0]      regs_rb_count,
    input logic        [  SYM_W-1:0]      regs_sym_start,
    input logic        [  SYM_W-1:0]      regs_sym_count,
    input logic        [        2:0]      regs_layers,
    input dmrs_type_e                     regs_dmrs_type,
    input logic                           regs_dmrs_double,
    input logic        [        1:0]      regs_cdm_no_data,
    input logic        [  N_SYM-1:0]      regs_dmrs_sym_mask,
    input logic        [N_LAYER-1:0][3:0] regs_port,
    input logic signed [       12:0]      regs_ref_rb,
    input prg_size_e                      regs_prg_size,
    input logic        [   RB_W-1:0]      regs_n_rb,

    output logic             chk_desc_ok,
    output logic [N_SYM-1:0] chk_eq_mask,
    output logic [N_SYM-1:0] chk_dmrs_first
);

  localparam int unsigned SYM_SUM_W = SYM_W + 1;
  localparam int unsigned RB_SUM_W = RB_W + 1;
  localparam int unsigned REF_SUM_W = 14;
  localparam int unsigned OCC_CNT_W = 4;
  localparam int unsigned PORT_W = 4;
  localparam logic [PORT_W-1:0] TYPE1_PORTS = 4'd8;
  localparam logic [PORT_W-1:0] TYPE2_PORTS = 4'd12;
  localparam logic [PORT_W-1:0] TYPE1_TD_FIRST = 4'd4;
  localparam logic [PORT_W-1:0] TYPE2_TD_FIRST = 4'd6;
  localparam logic [2:0] LAYERS_MAX = 3'(N_LAYER);
  localparam logic [1:0] CDM_GROUPS_TYPE2 = 2'd3;
  localparam abs_slot_t SLOT_LAST = abs_slot_t'(ABS_SLOT_MOD - 1);

  // Slot number inside the frame counter range
  logic slot_ok;

  assign slot_ok = regs_abs_slot <= SLOT_LAST;

  // Allocation in the carrier
  logic rb_ok;

  assign rb_ok = (regs_rb_count != '0) &&
      ((RB_SUM_W'(regs_rb_start) + RB_SUM_W'(regs_rb_count)) <= RB_SUM_W'(regs_n_rb));

  // Symbol range and its mask
  logic [SYM_SUM_W-1:0] sym_end;
  logic                 sym_ok;
  logic [    N_SYM-1:0] eq_mask;

  assign sym_end = SYM_SUM_W'(regs_sym_start) + SYM_SUM_W'(regs_sym_count);
  assign sym_ok  = (regs_sym_count != '0) && (sym_end <= SYM_SUM_W'(N_SYM));

  always_comb begin
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      eq_mask[sym] = (SYM_SUM_W'(sym) >= SYM_SUM_W'(regs_sym_start)) && (SYM_SUM_W'(sym) < sym_end);
    end
  end

  // Occasions inside the PDSCH symbols
  slot_desc_t                 occ_desc;
  logic       [    N_SYM-1:0] occ_starts;
  logic       [OCC_CNT_W-1:0] occ_count;
  logic                       pairs_ok;
  logic                       dmrs_ok;

  always_comb begin
    occ_desc = '0;
    occ_desc.mode.dmrs_double = regs_dmrs_double;
    occ_desc.masks.dmrs_sym_mask = regs_dmrs_sym_mask;
  end

  assign occ_starts = pxo_occ_starts(occ_desc);
  assign pairs_ok = !regs_dmrs_double ||
      (!occ_starts[N_SYM-1] && ((occ_starts << 1) & ~regs_dmrs_sym_mask) == '0);

  always_comb begin
    occ_count = '0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      occ_count = occ_count + OCC_CNT_W'(occ_starts[sym]);
    end
  end

  // NR allows one additional position with double-symbol DMRS, and the channel estimator's
  // store holds two double occasions for INTERP
  logic [OCC_CNT_W-1:0] occ_limit;

  assign occ_limit = regs_dmrs_double ? OCC_CNT_W'(N_OCC_DOUBLE_MAX) : OCC_CNT_W'(N_OCC_MAX);
  assign dmrs_ok = (regs_dmrs_sym_mask != '0) && ((regs_dmrs_sym_mask & ~eq_mask) == '0) &&
      pairs_ok && (occ_count <= occ_limit);

  // CDM groups without data
  logic cdm_ok;

  assign cdm_ok = (regs_cdm_no_data != 2'd0) &&
      ((regs_dmrs_type == DMRS_TYPE2) || (regs_cdm_no_data != CDM_GROUPS_TYPE2));

  // Ports of the used layers
  logic [N_LAYER-1:0][       1:0] port_group;
  logic [N_LAYER-1:0]             port_in_range;
  logic [N_LAYER-1:0][PORT_W-1:0] port_in_group;
  logic [N_LAYER-1:0]             port_needs_double;
  logic [N_LAYER-1:0]             port_ok;
  logic                           ports_differ;
  logic                           layers_ok;

  assign layers_ok = (regs_layers != '0) && (regs_layers <= LAYERS_MAX);

  // Type 2 groups repeat every six ports, two ports per group
  always_comb begin
    for (int unsigned layer = 0; layer < N_LAYER; layer++) begin
      port_in_group[layer] = (regs_port[layer] >= TYPE2_TD_FIRST) ?
          regs_port[layer] - TYPE2_TD_FIRST : regs_port[layer];
    end
  end

  always_comb begin
    for (int unsigned layer = 0; layer < N_LAYER; layer++) begin
      if (regs_dmrs_type == DMRS_TYPE1) begin
        port_in_range[layer] = regs_port[layer] < TYPE1_PORTS;
        port_group[layer] = {1'b0, regs_port[layer][1]};
        port_needs_double[layer] = regs_port[layer] >= TYPE1_TD_FIRST;
      end else begin
        port_in_range[layer] = regs_port[layer] < TYPE2_PORTS;
        port_group[layer] = port_in_group[layer][2:1];
        port_needs_double[layer] = regs_port[layer] >= TYPE2_TD_FIRST;
      end
      port_ok[layer] = (3'(layer) >= regs_layers) ||
          (port_in_range[layer] && (port_group[layer] < regs_cdm_no_data) &&
           (regs_dmrs_double || !port_needs_double[layer]));
    end
  end

  always_comb begin
    ports_differ = 1'b1;
    for (int unsigned first = 0; first < N_LAYER; first++) begin
      for (int unsigned second = first + 1; second < N_LAYER; second++) begin
        if ((3'(second) < regs_layers) && (regs_port[first] == regs_port[second])) begin
          ports_differ = 1'b0;
        end
      end
    end
  end

  // PRG size other than the reserved encoding
  logic prg_ok;

  assign prg_ok = (regs_prg_size == PRG_2) || (regs_prg_size == PRG_4) || (regs_prg_size == PRG_WB);

  // Reference RB of the first allocated RB
  logic signed [REF_SUM_W-1:0] ref_first;
  logic                        ref_ok;

  assign ref_first = REF_SUM_W'(regs_ref_rb) + REF_SUM_W'($signed({1'b0, regs_rb_start}));
  assign ref_ok = !ref_first[REF_SUM_W-1];

  // Register the verdict and the derived masks
  logic desc_ok;

  assign desc_ok = slot_ok && layers_ok && rb_ok && sym_ok && dmrs_ok && cdm_ok && (&port_ok) &&
      ports_differ && ref_ok && prg_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_desc_ok <= 1'b0;
      chk_eq_mask <= '0;
      chk_dmrs_first <= '0;
    end else begin
      chk_desc_ok <= desc_ok;
      chk_eq_mask <= eq_mask;
      chk_dmrs_first <= regs_dmrs_sym_mask & (~regs_dmrs_sym_mask + 1'b1);
    end
  end

endmodule
