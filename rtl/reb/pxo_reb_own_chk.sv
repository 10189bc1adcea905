// Resource-element buffer ownership checker

module pxo_reb_own_chk
  import pxo_pkg::*;
  import pxo_reb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_clear,

    input logic          wr_valid,
    input reb_pos_t      wr_pos,
    input abs_slot_t     wr_slot,
    input logic          done_valid,
    input fft_reb_done_t done,
    input reb_pos_t      done_pos,

    input reb_sym_table_t                                            table_q,
    input logic           [        1:0][N_REB_POS-1:0][INFLIGHT_W:0] need_q,
    input reb_pending_t   [N_CLAIM-1:0]                              pending_q,

    input logic victim_beat,
    input logic victim_drop,
    input logic report_next_q,
    input logic reb_ctl_overrun
);

  logic out_of_reset_q;
  logic checking;
  logic new_slot_write;
  logic needed;

  // Hold the checks off until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign checking = out_of_reset_q && !ctl_dp_clear;
  assign new_slot_write = wr_valid && (table_q[wr_pos].abs_slot != wr_slot);
  assign needed = (need_q[0][wr_pos] != '0) || (need_q[1][wr_pos] != '0);

  // A write of a new slot over a needed symbol is an overrun, reported the next cycle
  f_overrun_seen :
  assert property (@(posedge clk) !checking || !new_slot_write || !needed || victim_beat);
  a_overrun_seen :
  assert property (@(posedge clk) disable iff (!checking)
      new_slot_write && needed |=> reb_ctl_overrun);

  // Overrun pulses come only from a victim
  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!checking) reb_ctl_overrun |-> $past(
      victim_beat || victim_drop || report_next_q
  ));

  // At most two victims wait for a report
  f_report_room :
  assert property (@(posedge clk) !checking || !(report_next_q && (victim_beat || victim_drop)));
  a_report_room :
  assert property (@(posedge clk) disable iff (!checking)
      report_next_q |-> !victim_beat && !victim_drop);

  // No pending claim waits for a symbol that the table holds written with the claim's slot
  logic [N_CLAIM-1:0][N_SYM-1:0] pending_stale;

  always_comb begin
    for (int unsigned entry = 0; entry < N_CLAIM; entry++) begin
      for (int unsigned sym = 0; sym < N_SYM; sym++) begin
        reb_pos_t pos;
        pos = pxo_reb_pos(pending_q[entry].abs_slot, SYM_W'(sym));
        pending_stale[entry][sym] = pending_q[entry].valid &&
            ((pending_q[entry].count[READER_DMRS][sym] != '0) ||
             (pending_q[entry].count[READER_EQ][sym] != '0)) &&
            table_q[pos].written && (table_q[pos].abs_slot == pending_q[entry].abs_slot);
      end
    end
  end

  f_pending_not_written :
  assert property (@(posedge clk) !checking || (pending_stale == '0));
  a_pending_not_written :
  assert property (@(posedge clk) disable iff (!checking) pending_stale == '0);

  // Every symbol of a slot has its own ring position
  a_pos_of_symbol :
  assert property (@(posedge clk) disable iff (!checking) done_valid |-> done_pos == pxo_reb_pos(
      done.abs_slot, done.sym
  ));

  // A done record closes a symbol that the FFT has just written for that slot
  a_done_after_write :
  assert property (@(posedge clk) disable iff (!checking)
      done_valid |-> (table_q[done_pos].abs_slot == done.abs_slot) && !table_q[done_pos].written);

  // The table takes the exponent and saturation count of the done record
  a_done_recorded :
  assert property (@(posedge clk) disable iff (!checking) done_valid |=> table_q[$past(
      done_pos
  )].written && (table_q[$past(
      done_pos
  )].exponent == $past(
      done.exponent
  )) && (table_q[$past(
      done_pos
  )].sat_count == $past(
      done.sat_count
  )));

endmodule
