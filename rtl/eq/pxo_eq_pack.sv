// Equalizer LLR packing

module pxo_eq_pack
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,

    // LLRs of two layers
    input logic                                               demap_pack_valid_s16,
    input eq_lside_t                                          demap_pack_side_s16,
    input logic      [ITEM_LAYERS-1:0][QM_MAX-1:0][LLR_W-1:0] demap_pack_llr_s16,

    // Beats to the output FIFO
    output logic     pack_out_push,
    output eq_beat_t pack_out_beat
);

  localparam int unsigned RES_W = 4;
  localparam int unsigned HOLD_BYTES = LLR_PER_BEAT - 1;
  localparam int unsigned JOIN_BYTES = LLR_PER_BEAT + HOLD_BYTES;
  localparam logic [LLR_PER_BEAT-1:0] KEEP_ONE = LLR_PER_BEAT'(1);

  // Compacted item
  logic valid_s17;
  logic end_s17;
  logic [7:0] tag_s17;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] bytes_s17;
  logic [LLR_CNT_W-1:0] count_s17;

  // Gearbox state
  logic [HOLD_BYTES*LLR_W-1:0] hold_q;
  logic [RES_W-1:0] res_q;
  logic first_q;
  logic pend_valid_q;
  eq_beat_t pend_q;

  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] bytes_d;
  logic [LLR_CNT_W-1:0] count_d;
  logic [3:0] qm;
  logic layer0_on;
  logic layer1_on;
  logic [JOIN_BYTES*LLR_W-1:0] joined;
  logic [LLR_CNT_W:0] total;
  logic form;
  logic end_beat;
  logic close_pend;
  eq_beat_t beat_d;

  // Place layer 0 then layer 1 without gaps
  always_comb begin
    qm = eq_qm(demap_pack_side_s16.qam);
    if (demap_pack_side_s16.hi) begin
      layer0_on = (demap_pack_side_s16.layers >= 3'd3);
      layer1_on = (demap_pack_side_s16.layers >= 3'd4);
    end else begin
      layer0_on = 1'b1;
      layer1_on = (demap_pack_side_s16.layers >= 3'd2);
    end
    bytes_d = '0;
    for (int unsigned j = 0; j < LLR_PER_BEAT; j++) begin
      if (j < 32'(qm)) begin
        if (layer0_on) begin
          bytes_d[j] = demap_pack_llr_s16[0][j];
        end
      end else if ((j < 2 * 32'(qm)) && layer1_on) begin
        bytes_d[j] = demap_pack_llr_s16[1][j-32'(qm)];
      end
    end
    count_d = LLR_CNT_W'(qm) * (LLR_CNT_W'(layer0_on) + LLR_CNT_W'(layer1_on));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s17 <= 1'b0;
    end else if (ctl_dp_clear) begin
      valid_s17 <= 1'b0;
    end else begin
      valid_s17 <= demap_pack_valid_s16;
    end
  end

  always_ff @(posedge clk) begin
    if (demap_pack_valid_s16) begin
      end_s17   <= demap_pack_side_s16.slot_end;
      tag_s17   <= demap_pack_side_s16.tag;
      bytes_s17 <= bytes_d;
      count_s17 <= demap_pack_side_s16.slot_end ? '0 : count_d;
    end
  end

  // Append the item behind the held LLRs
  always_comb begin
    joined = {{LLR_DATA_W{1'b0}}, hold_q} | ((JOIN_BYTES * LLR_W)'(bytes_s17) << (LLR_W * res_q));
    total  = (LLR_CNT_W + 1)'(res_q) + (LLR_CNT_W + 1)'(count_s17);
  end

  // Form a full beat, or the closing beat of a slot
  always_comb begin
    form = 1'b0;
    end_beat = 1'b0;
    close_pend = 1'b0;
    beat_d = '0;
    beat_d.tag = tag_s17;
    beat_d.first = first_q;
    if (valid_s17 && !end_s17) begin
      form = (total >= (LLR_CNT_W + 1)'(LLR_PER_BEAT));
      beat_d.data = joined[LLR_DATA_W-1:0];
      beat_d.keep = '1;
    end else if (valid_s17 && end_s17) begin
      if ((res_q != '0) || first_q) begin
        end_beat = 1'b1;
        beat_d.data = {{LLR_W{1'b0}}, hold_q};
        beat_d.keep = (KEEP_ONE << res_q) - KEEP_ONE;
        beat_d.last = 1'b1;
      end else begin
        close_pend = 1'b1;
      end
    end
  end

  // Push the pending beat once its successor or its slot end is known
  always_comb begin
    pack_out_push = pend_valid_q && (form || end_beat || close_pend || pend_q.last);
    pack_out_beat = pend_q;
    if (close_pend) begin
      pack_out_beat.last = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_q <= '0;
      first_q <= 1'b1;
      pend_valid_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      res_q <= '0;
      first_q <= 1'b1;
      pend_valid_q <= 1'b0;
    end else begin
      if (valid_s17 && end_s17) begin
        res_q   <= '0;
        first_q <= 1'b1;
      end else if (valid_s17) begin
        res_q <= form ? RES_W'(total - (LLR_CNT_W + 1)'(LLR_PER_BEAT)) : RES_W'(total);
        if (form) begin
          first_q <= 1'b0;
        end
      end
      if (form || end_beat) begin
        pend_valid_q <= 1'b1;
      end else if (pack_out_push) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  // Bytes above the held count stay zero, so the append can use an OR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (ctl_dp_clear || (valid_s17 && end_s17)) begin
      hold_q <= '0;
    end else if (valid_s17) begin
      hold_q <= form ? joined[JOIN_BYTES*LLR_W-1:LLR_DATA_W] : joined[HOLD_BYTES*LLR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (form || end_beat) begin
      pend_q <= beat_d;
    end
  end

endmodule
