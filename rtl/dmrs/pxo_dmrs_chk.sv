// DMRS extraction checker

module pxo_dmrs_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic                dmrs_reb_rd_valid,
    input reb_pos_t            dmrs_reb_rd_pos,
    input logic     [SC_W-1:0] dmrs_reb_rd_sc,
    input logic                reb_dmrs_rd_ready,
    input logic                reb_dmrs_rd_valid,
    input logic                dmrs_reb_release,

    input logic             dmrs_chest_valid,
    input logic             dmrs_chest_ready,
    input dmrs_chest_beat_t dmrs_chest_beat,

    // Internal state
    input logic [           3:0] fifo_count,
    input logic                  fifo_push,
    input logic                  fifo_in_ready,
    input logic                  fifo_pop,
    input logic                  td1_pending_q,
    input logic                  s3_emit,
    input logic [           3:0] reads_open_q,
    input logic [           3:0] credit_used_q,
    input logic [REB_RD_LAT-1:0] tag_valid_q
);

  localparam int unsigned FIFO_DEPTH = 8;

  // Hold a read request until accepted
  property p_rd_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      dmrs_reb_rd_valid && !reb_dmrs_rd_ready |=>
        dmrs_reb_rd_valid && $stable(
        dmrs_reb_rd_pos
    ) && $stable(
        dmrs_reb_rd_sc
    );
  endproperty
  a_rd_hold :
  assert property (p_rd_hold);

  // Read only subcarriers of the carrier
  a_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    dmrs_reb_rd_valid |-> (dmrs_reb_rd_sc < SC_W'(N_SC_MAX)));

  // Every returned RE belongs to an accepted read
  a_rd_tagged :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    reb_dmrs_rd_valid |-> tag_valid_q[REB_RD_LAT-1]);

  // Hold a beat until accepted
  property p_beat_hold;
    @(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      dmrs_chest_valid && !dmrs_chest_ready |=> dmrs_chest_valid && $stable(
        dmrs_chest_beat
    );
  endproperty
  a_beat_hold :
  assert property (p_beat_hold);

  // Never push into a full FIFO
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    fifo_push |-> fifo_in_ready && (fifo_count < 4'(FIFO_DEPTH)));

  // Reserved beats cover the FIFO contents
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    (fifo_count <= credit_used_q) && (credit_used_q <= 4'(FIFO_DEPTH)));

  // The held difference beat never meets a new beat
  a_td1_alone :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear) td1_pending_q |-> !s3_emit);

  // Release a symbol only when its reads are done
  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    dmrs_reb_release |-> (reads_open_q == '0));

  // Pop only a valid beat
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
    fifo_pop |-> (fifo_count != '0));

endmodule
