// Channel estimation checker

module pxo_chest_chk
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            ctl_dp_clear,
    input inflight_table_t ctl_be_table,

    input logic             dmrs_chest_valid,
    input logic             dmrs_chest_ready,
    input dmrs_chest_beat_t dmrs_chest_beat,

    input logic       chest_mmse_valid,
    input logic       chest_mmse_ready,
    input chest_set_t chest_mmse_set,

    // Internal state
    input logic                     wr_valid,
    input logic     [   PAGE_W-1:0] wr_page,
    input logic                     op_valid,
    // Only the page and the correlation row of an operation are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input mac_op_t                  op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [OUT_CNT_W-1:0] sets_open_q,
    input logic                     set_issue,
    // Only the slot of the group in the walk is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input occ_rec_t                 cfg_rec
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [SC_W-1:0] next_sc_q;
  logic group_open_q;
  logic [OCC_W:0] set_used_groups;

  // Hold a channel set until accepted
  property p_set_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      chest_mmse_valid && !chest_mmse_ready |=> chest_mmse_valid && $stable(
        chest_mmse_set
    );
  endproperty
  a_set_hold :
  assert property (p_set_hold);

  // Hold a beat until accepted
  property p_beat_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      dmrs_chest_valid && !dmrs_chest_ready |=> dmrs_chest_valid && $stable(
        dmrs_chest_beat
    );
  endproperty
  a_beat_hold :
  assume property (p_beat_hold);

  // Drive a known ready out of reset. Verilator is two-state, so only a four-state simulator
  // can see this fail.
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dmrs_chest_ready))
  else $error("dmrs_chest_ready is unknown");

  // Never write and read one store page in the same cycle
  a_store_owner :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    wr_valid && op_valid |-> (wr_page != op.page));

  // Keep the sets in flight within the output FIFO
  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    (sets_open_q <= OUT_CNT_W'(OUT_DEPTH)) && !(set_issue && (sets_open_q == OUT_CNT_W'(OUT_DEPTH))));

  // Stream the sets of a group from subcarrier 0 without gaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_sc_q <= '0;
      group_open_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      next_sc_q <= '0;
      group_open_q <= 1'b0;
    end else if (chest_mmse_valid && chest_mmse_ready) begin
      next_sc_q <= chest_mmse_set.sc + 1'b1;
      group_open_q <= !chest_mmse_set.last;
    end
  end

  a_set_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    chest_mmse_valid |-> (chest_mmse_set.first == (chest_mmse_set.sc == '0)) &&
      (group_open_q ? (chest_mmse_set.sc == next_sc_q) : chest_mmse_set.first));

  // Stream sets only for a slot in flight and a group that serves REs
  assign set_used_groups = pxo_used_groups(ctl_be_table[chest_mmse_set.idx].desc);

  a_set_group :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    chest_mmse_valid |-> ctl_be_table[chest_mmse_set.idx].valid &&
      ((OCC_W + 1)'(chest_mmse_set.group) < set_used_groups));

  // Zero the layers above the slot's layer count
  a_unused_layers :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    chest_mmse_valid && ctl_be_table[chest_mmse_set.idx].valid |->
      (ctl_be_table[chest_mmse_set.idx].desc.mode.layers >= 3'd4 ||
       chest_mmse_set.h[N_LAYER-1] == '0));

  // Read correlation rows inside the region of combo 0's CDM group
  logic corr_type2;
  logic [3:0] corr_port;
  logic [RB_W-1:0] corr_rb_count;
  logic [1:0] corr_group;
  logic [STORE_ADDR_W:0] corr_region_lo;
  logic [STORE_ADDR_W:0] corr_region_hi;
  logic [STORE_ADDR_W:0] corr_row_end;

  assign corr_type2 = (ctl_be_table[cfg_rec.idx].desc.mode.dmrs_type == DMRS_TYPE2);
  assign corr_port = ctl_be_table[cfg_rec.idx].desc.dmrs.port[0];
  assign corr_rb_count = ctl_be_table[cfg_rec.idx].desc.alloc.rb_count;

  always_comb begin
    if (corr_type2) begin
      corr_group = (corr_port >= 4'd6) ? 2'((corr_port - 4'd6) >> 1) : 2'(corr_port >> 1);
      corr_region_lo = (STORE_ADDR_W + 1)'(REGION_TYPE2) * (STORE_ADDR_W + 1)'(corr_group);
      corr_region_hi = corr_region_lo + (STORE_ADDR_W + 1)'(corr_rb_count) * 4;
    end else begin
      corr_group = {1'b0, corr_port[1]};
      corr_region_lo = (STORE_ADDR_W + 1)'(REGION_TYPE1) * (STORE_ADDR_W + 1)'(corr_group);
      corr_region_hi = corr_region_lo + (STORE_ADDR_W + 1)'(corr_rb_count) * 6;
    end
  end

  assign corr_row_end = (STORE_ADDR_W + 1)'(op.base) + (STORE_ADDR_W + 1)'(op.corr_count);

  a_corr_region :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    op_valid && op.corr |-> (op.corr_count != '0) && (op.corr_count <= (BANK_W + 1)'(N_BANK)) &&
      ((STORE_ADDR_W + 1)'(op.base) >= corr_region_lo) && (corr_row_end <= corr_region_hi));

endmodule
