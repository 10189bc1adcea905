// DMRS read walk

module pxo_dmrs_walk
  import pxo_pkg::*;
  import pxo_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          clear,
    input logic          walk_start,
    input logic          walk_run,
    input dmrs_occ_cfg_t cfg,

    output logic        gold_step,
    input  logic [11:0] gold_bits_a,
    input  logic [11:0] gold_bits_b,

    output logic                dmrs_reb_rd_valid,
    output reb_pos_t            dmrs_reb_rd_pos,
    output logic     [SC_W-1:0] dmrs_reb_rd_sc,
    input  logic                reb_dmrs_rd_ready,

    output logic           rd_accept,
    output dmrs_read_tag_t walk_tag,
    output logic           walk_done,
    input  logic           pipe_done,
    input  logic           fifo_push,
    input  logic           fifo_pop,

    output logic [CREDIT_W-1:0] reads_open_q,
    output logic                first_pending_q
);

  logic [     RB_W-1:0] walk_rb_q;
  logic [          3:0] walk_pos_q;
  logic                 walk_second_q;
  logic [DMRS_RE_W-1:0] walk_re_base_q;
  logic [ CREDIT_W-1:0] credit_used_q;

  logic [          1:0] read_beats;
  logic                 credit_ok;
  logic [          3:0] next_pos;
  logic                 next_pos_found;
  logic                 walk_last;

  // Find the next used position of the RB
  always_comb begin
    next_pos = '0;
    next_pos_found = 1'b0;
    for (int unsigned p = 0; p < SC_PER_RB; p++) begin
      if (cfg.pos_mask[p] && (4'(p) > walk_pos_q) && !next_pos_found) begin
        next_pos = 4'(p);
        next_pos_found = 1'b1;
      end
    end
  end

  // Build the tag of the read in front of the walk
  always_comb begin
    logic [ 1:0] group;
    logic [ 2:0] re_in_rb;
    logic [ 3:0] bit_index;
    logic [11:0] bits;
    if (cfg.dmrs_type == DMRS_TYPE1) begin
      group = {1'b0, walk_pos_q[0]};
      re_in_rb = {walk_pos_q[3:2], walk_pos_q[1]};
    end else begin
      group = (walk_pos_q >= 4'd6) ? 2'((walk_pos_q - 4'd6) >> 1) : 2'(walk_pos_q >> 1);
      re_in_rb = {1'b0, (walk_pos_q >= 4'd6), walk_pos_q[0]};
    end
    bit_index = {re_in_rb, 1'b0};
    bits = walk_second_q ? gold_bits_b : gold_bits_a;
    walk_tag.second = walk_second_q;
    walk_tag.group = group;
    walk_tag.re = walk_re_base_q + DMRS_RE_W'(re_in_rb);
    walk_tag.gold = {bits[bit_index+1'b1], bits[bit_index]};
    walk_tag.emit_td0 = cfg.combo_used[group][0] && (walk_second_q || !cfg.dmrs_double);
    walk_tag.emit_td1 = cfg.combo_used[group][1] && walk_second_q;
    walk_tag.last = walk_last;
  end

  assign walk_last = (walk_rb_q == cfg.rb_count - 1'b1) && !next_pos_found &&
      (walk_second_q || !cfg.dmrs_double);
  assign read_beats = 2'(walk_tag.emit_td0) + 2'(walk_tag.emit_td1);
  assign credit_ok = (credit_used_q + CREDIT_W'(read_beats)) <= CREDIT_W'(FIFO_DEPTH);

  // Issue reads, never depending on ready
  assign dmrs_reb_rd_valid = walk_run && credit_ok;
  assign dmrs_reb_rd_pos = pxo_reb_pos(cfg.abs_slot, walk_second_q ? cfg.sym_b : cfg.sym_a);
  assign dmrs_reb_rd_sc = (SC_W'(cfg.rb_start) + SC_W'(walk_rb_q)) * SC_W'(SC_PER_RB) +
      SC_W'(walk_pos_q);
  assign rd_accept = dmrs_reb_rd_valid && reb_dmrs_rd_ready;
  assign gold_step = rd_accept && !next_pos_found && (walk_second_q || !cfg.dmrs_double) && !walk_last;

  // Step the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_rb_q <= '0;
      walk_pos_q <= '0;
      walk_second_q <= 1'b0;
      walk_re_base_q <= '0;
    end else if (clear || walk_start) begin
      walk_rb_q <= '0;
      walk_second_q <= 1'b0;
      walk_re_base_q <= '0;
      walk_pos_q <= (cfg.dmrs_type == DMRS_TYPE1) ? (cfg.pos_mask[0] ? 4'd0 : 4'd1) :
          (cfg.pos_mask[0] ? 4'd0 : (cfg.pos_mask[2] ? 4'd2 : 4'd4));
    end else if (rd_accept) begin
      if (cfg.dmrs_double && !walk_second_q) begin
        walk_second_q <= 1'b1;
      end else begin
        walk_second_q <= 1'b0;
        if (next_pos_found) begin
          walk_pos_q <= next_pos;
        end else begin
          walk_rb_q <= walk_rb_q + 1'b1;
          walk_re_base_q <= walk_re_base_q + ((cfg.dmrs_type == DMRS_TYPE1) ? DMRS_RE_W'(3'd6) :
              DMRS_RE_W'(3'd4));
          walk_pos_q <= (cfg.dmrs_type == DMRS_TYPE1) ? (cfg.pos_mask[0] ? 4'd0 : 4'd1) :
              (cfg.pos_mask[0] ? 4'd0 : (cfg.pos_mask[2] ? 4'd2 : 4'd4));
        end
      end
    end
  end

  // Track reserved beats and open reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= '0;
      reads_open_q <= '0;
      first_pending_q <= 1'b0;
    end else if (clear) begin
      credit_used_q <= '0;
      reads_open_q <= '0;
      first_pending_q <= 1'b0;
    end else begin
      credit_used_q <= credit_used_q + (rd_accept ? CREDIT_W'(read_beats) : '0) -
          CREDIT_W'(fifo_pop);
      reads_open_q <= reads_open_q + CREDIT_W'(rd_accept) - CREDIT_W'(pipe_done);
      if (walk_start) begin
        first_pending_q <= 1'b1;
      end else if (fifo_push) begin
        first_pending_q <= 1'b0;
      end
    end
  end

  assign walk_done = rd_accept && walk_last;

  // The exponents and labels of the occasion belong to the pipe
  logic unused_cfg;
  assign unused_cfg = ^{cfg.idx, cfg.occ, cfg.shift_a, cfg.shift_b, cfg.exponent};

endmodule
