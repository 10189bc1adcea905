// Resource-element buffer checker

module pxo_reb_chk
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
    input re_vec_t             reb_dmrs_rd_data,

    input logic                eq_reb_rd_valid,
    input reb_pos_t            eq_reb_rd_pos,
    input logic     [SC_W-1:0] eq_reb_rd_sc,
    input logic                reb_eq_rd_ready,
    input logic                reb_eq_rd_valid,
    input re_vec_t             reb_eq_rd_data,

    input logic [1:0] rd_half,
    input logic [1:0] rd_accept,

    input logic                                     wr_valid_q,
    input reb_pos_t                                 wr_pos_q,
    input logic     [    ANT_W-1:0]                 wr_ant_q,
    input logic     [          1:0]                 wr_half_en_q,
    input logic     [N_REB_POS-1:0][N_ANT-1:0][1:0] bank_we,

    input logic     done_valid_q,
    input reb_pos_t done_pos_q,

    input reb_overrun_vec_t reb_ctl_overrun
);

  localparam int unsigned READ_FIELDS_W = REB_POS_W + SC_W;

  logic out_of_reset_q;
  logic checking;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign checking = out_of_reset_q && !ctl_dp_clear;

  // Readers hold their requests until accepted
  pxo_handshake_chk #(
      .WIDTH(READ_FIELDS_W)
  ) u_dmrs_request (
      .clk  (clk),
      .rst_n(checking),
      .valid(dmrs_reb_rd_valid),
      .ready(reb_dmrs_rd_ready),
      .data ({dmrs_reb_rd_pos, dmrs_reb_rd_sc})
  );

  pxo_handshake_chk #(
      .WIDTH(READ_FIELDS_W)
  ) u_eq_request (
      .clk  (clk),
      .rst_n(checking),
      .valid(eq_reb_rd_valid),
      .ready(reb_eq_rd_ready),
      .data ({eq_reb_rd_pos, eq_reb_rd_sc})
  );

  // Give every bank its collision check, with accepted reads against the write
  for (genvar pos = 0; pos < N_REB_POS; pos++) begin : g_pos
    for (genvar ant = 0; ant < N_ANT; ant++) begin : g_ant
      for (genvar half = 0; half < 2; half++) begin : g_half
        pxo_ram_collision_chk u_collision (
            .clk(clk),
            .rst_n(checking),
            .rd_req((rd_accept[0] && (dmrs_reb_rd_pos == pos[REB_POS_W-1:0]) &&
                     (rd_half[0] == half[0])) ||
                    (rd_accept[1] && (eq_reb_rd_pos == pos[REB_POS_W-1:0]) &&
                     (rd_half[1] == half[0]))),
            .wr_req(bank_we[pos][ant][half])
        );
      end
    end
  end

  // The two readers never share a bank
  f_readers_apart :
  assert property (@(posedge clk) !checking || !(rd_accept[0] && rd_accept[1] &&
      (dmrs_reb_rd_pos == eq_reb_rd_pos) && (rd_half[0] == rd_half[1])));
  a_readers_apart :
  assert property (@(posedge clk) disable iff (!checking)
      rd_accept[0] && rd_accept[1] |-> (dmrs_reb_rd_pos != eq_reb_rd_pos) ||
      (rd_half[0] != rd_half[1]));

  // An FFT write blocks every read of its position
  a_write_wins :
  assert property (@(posedge clk) disable iff (!checking)
      wr_valid_q && dmrs_reb_rd_valid && (dmrs_reb_rd_pos == wr_pos_q) |-> !reb_dmrs_rd_ready);
  a_write_wins_eq :
  assert property (@(posedge clk) disable iff (!checking)
      wr_valid_q && eq_reb_rd_valid && (eq_reb_rd_pos == wr_pos_q) |-> !reb_eq_rd_ready);

  // pxo_dmrs blocks pxo_eq on its position
  a_dmrs_wins :
  assert property (@(posedge clk) disable iff (!checking)
      dmrs_reb_rd_valid && eq_reb_rd_valid && (dmrs_reb_rd_pos == eq_reb_rd_pos) |->
      !reb_eq_rd_ready);

  // pxo_dmrs waits only for the FFT
  a_dmrs_first :
  assert property (@(posedge clk) disable iff (!checking)
      dmrs_reb_rd_valid && !(wr_valid_q && (dmrs_reb_rd_pos == wr_pos_q)) |->
      reb_dmrs_rd_ready);

  // pxo_eq waits only for the FFT and pxo_dmrs
  a_eq_second :
  assert property (@(posedge clk) disable iff (!checking)
      eq_reb_rd_valid && !(wr_valid_q && (eq_reb_rd_pos == wr_pos_q)) &&
      !(dmrs_reb_rd_valid && (dmrs_reb_rd_pos == eq_reb_rd_pos)) |-> reb_eq_rd_ready);

  // Data returns exactly two cycles after the accept
  a_dmrs_latency :
  assert property (@(posedge clk) disable iff (!checking)
      rd_accept[0] |-> ##REB_RD_LAT reb_dmrs_rd_valid);
  a_dmrs_latency_only :
  assert property (@(posedge clk) disable iff (!checking) reb_dmrs_rd_valid |-> $past(
      rd_accept[0], REB_RD_LAT
  ));
  a_eq_latency :
  assert property (@(posedge clk) disable iff (!checking)
      rd_accept[1] |-> ##REB_RD_LAT reb_eq_rd_valid);
  a_eq_latency_only :
  assert property (@(posedge clk) disable iff (!checking) reb_eq_rd_valid |-> $past(
      rd_accept[1], REB_RD_LAT
  ));

  // Returned data is known
  a_dmrs_known :
  assert property (@(posedge clk) disable iff (!checking) reb_dmrs_rd_valid |-> !$isunknown(
      reb_dmrs_rd_data
  ));
  a_eq_known :
  assert property (@(posedge clk) disable iff (!checking) reb_eq_rd_valid |-> !$isunknown(
      reb_eq_rd_data
  ));

  // A write beat goes to one antenna's banks
  a_write_one_antenna :
  assert property (@(posedge clk) disable iff (!checking) wr_valid_q |-> ($countones(
      bank_we
  ) == $countones(
      wr_half_en_q
  )) && (bank_we[wr_pos_q][wr_ant_q] == wr_half_en_q));

  // Overrun reports carry a known slot and known victims
  for (genvar lane = 0; lane < N_REB_OVERRUN; lane++) begin : g_overrun_known
    a_overrun_known :
    assert property (@(posedge clk) disable iff (!checking)
        reb_ctl_overrun[lane].valid |-> !$isunknown(
        {reb_ctl_overrun[lane].abs_slot, reb_ctl_overrun[lane].victims}
    ));
  end

  // A done record follows the beats of its own symbol, from the first edge after reset on
  logic     beat_seen_q;
  reb_pos_t beat_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_seen_q <= 1'b0;
      beat_pos_q  <= '0;
    end else if (ctl_dp_clear || done_valid_q) begin
      beat_seen_q <= 1'b0;
    end else if (wr_valid_q) begin
      beat_seen_q <= 1'b1;
      beat_pos_q  <= wr_pos_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_clear)
      done_valid_q |-> (beat_seen_q && (beat_pos_q == done_pos_q)));

endmodule
