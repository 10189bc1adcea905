// LS intake, derotation and occasion measurements

module pxo_chest_ingest
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  clear,
    input inflight_table_t       ctl_be_table,
    input logic                  wiener_auto,
    input logic            [2:0] wiener_set,
    input logic            [8:0] backoff,
    input fft_size_e             fft_size,

    // Automatic set choice, and whether an earlier slot's choice is still open
    input  logic [2:0] auto_set,
    input  logic       auto_pending,
    output logic       occ0_open,

    // LS values from DMRS extraction
    input  logic             beat_valid,
    output logic             beat_ready,
    input  dmrs_chest_beat_t beat,

    // Store write port
    output logic                       wr_valid,
    output logic    [      PAGE_W-1:0] wr_page,
    output logic    [STORE_ADDR_W-1:0] wr_addr,
    output ls_vec_t                    wr_data,

    // Store pages freed by the walker
    input logic [N_PAGE-1:0] page_release,

    // Completed occasions
    output logic     rec_valid,
    input  logic     rec_pop,
    output occ_rec_t rec
);

  localparam int unsigned CLOSE_LAT = 10;
  localparam int unsigned SQ_W = 2 * LS_W + 1;
  localparam int unsigned PROD_W = LS_W + ROT_W;
  localparam int unsigned ROT_SUM_W = PROD_W + 1;
  localparam int unsigned MAG_W = LS_W - 1;
  localparam int unsigned MEAS_STAGES = 5;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ROT_SUM_W-1:0] rot_sum_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  localparam logic [SQ_W-1:0] SQ_HALF = SQ_W'(1) << (MEAS_SHIFT - 1);
  localparam sq_t CROSS_HALF = sq_t'(1) <<< (MEAS_SHIFT - 1);
  localparam rot_sum_t ROT_HALF = rot_sum_t'(16384);
  localparam rot_sum_t LS_MAX = rot_sum_t'((1 << (LS_W - 1)) - 1);

  typedef struct packed {
    logic [PAGE_W-1:0]       page;
    logic [STORE_ADDR_W-1:0] addr;
    ls_vec_t                 ls;
  } wr_stage_t;

  // Only the DMRS fields of the descriptor are read
  /* verilator lint_off UNUSEDSIGNAL */
  slot_desc_t                                           desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 type2;
  logic                                                 double_symbol;
  logic                                                 accept;
  logic                                                 first_ok;
  logic                                                 open_q;
  logic          [             PAGE_W-1:0]              page_q;
  logic          [             PAGE_W-1:0]              next_page_q;
  logic          [             PAGE_W-1:0]              second_page;
  logic          [             N_PAGE-1:0]              busy_q;
  logic          [             N_PAGE-1:0]              busy_next;
  logic          [                    2:0]              set_q;
  logic          [                    2:0]              set_now;
  logic          [            PHASE_W-1:0]              theta_q;
  logic          [            PHASE_W-1:0]              theta_now;
  logic          [               SC_W-1:0]              rot_sc_q;
  logic                                                 opening;
  logic          [                    1:0]              c0_group;
  logic                                                 c0_td;

  // Pipeline
  logic          [              ROT_LAT:0]              wr_valid_q;
  wr_stage_t     [              ROT_LAT:0]              wr_stage_q;
  logic signed   [              ROT_W-1:0]              rot_cos;
  logic signed   [              ROT_W-1:0]              rot_sin;
  logic                                                 prod_valid_q;
  logic          [             PAGE_W-1:0]              prod_page_q;
  logic          [       STORE_ADDR_W-1:0]              prod_addr_q;
  prod_t         [              N_ANT-1:0][        3:0] prod_q;
  logic                                                 out_valid_q;
  wr_stage_t                                            out_stage_q;
  logic          [              MAG_W-1:0]              peak_or_q;

  // Measurements, a cycle after the beat
  logic                                                 accept_q;
  logic                                                 opening_q;
  inflight_idx_t                                        meas_idx_q;
  logic          [                    1:0]              meas_group_q;
  logic                                                 meas_td_q;
  logic                                                 meas_type2;
  logic                                                 c0_beat;
  logic          [        MEAS_STAGES-1:0]              meas_valid_q;
  logic          [        MEAS_STAGES-1:0]              meas_lag_q;
  ls_vec_t                                              prev1_q;
  ls_vec_t                                              prev2_q;
  ls_vec_t                                              m0_z_q;
  ls_vec_t                                              m0_prev_q;
  sq_t           [              N_ANT-1:0][        5:0] m1_prod_q;
  logic          [              N_ANT-1:0][   SQ_W-1:0] m2_sq_q;
  sq_t           [              N_ANT-1:0][        1:0] m2_cross_q;
  logic          [              N_ANT-1:0][POWER_W-1:0] m3_power_q;
  corr_t         [              N_ANT-1:0][        1:0] m3_cross_q;
  corr_t         [                    1:0]              m4_cross_q;
  logic          [          DMRS_RE_W-1:0]              c0_count_q;
  logic          [              N_ANT-1:0][POWER_W-1:0] power_q;
  logic signed   [             CORR_W-1:0]              corr_re_q;
  logic signed   [             CORR_W-1:0]              corr_im_q;

  // Occasion close and records
  logic          [          CLOSE_LAT-1:0]              close_q;
  occ_rec_t                                             open_rec_q;
  occ_rec_t                                             close_rec;
  logic                                                 rec_in_ready;
  logic                                                 rec_full;
  logic                                                 rec_empty;
  logic          [$clog2(REC_DEPTH+1)-1:0]              rec_count;

  // Saturate a derotated value to the store width
  function automatic ls_t sat_ls(input rot_sum_t value);
    if (value > LS_MAX) begin
      return LS_W'(LS_MAX);
    end
    if (value < -LS_MAX) begin
      return LS_W'(-LS_MAX);
    end
    return LS_W'(value);
  endfunction

  // Magnitude of a stored value, which is never the most negative word
  function automatic logic [MAG_W-1:0] magnitude(input ls_t value);
    return unsigned'(MAG_W'((value < 0) ? -value : value));
  endfunction

  // Bits needed to write a magnitude
  function automatic logic [4:0] bit_length(input logic [MAG_W-1:0] value);
    logic [4:0] length;
    length = '0;
    for (int unsigned b = 0; b < MAG_W; b++) begin
      if (value[b]) begin
        length = 5'(b + 1);
      end
    end
    return length;
  endfunction

  assign desc = ctl_be_table[beat.idx].desc;
  assign type2 = (desc.mode.dmrs_type == DMRS_TYPE2);
  assign double_symbol = desc.mode.dmrs_double;

  // Find the CDM group and TD component of layer 0
  assign meas_type2 = (ctl_be_table[meas_idx_q].desc.mode.dmrs_type == DMRS_TYPE2);

  always_comb begin
    logic [3:0] port;
    port = ctl_be_table[meas_idx_q].desc.dmrs.port[0];
    if (!meas_type2) begin
      c0_group = {1'b0, port[1]};
      c0_td = port[2];
    end else begin
      c0_td = (port >= 4'd6);
      c0_group = c0_td ? 2'((port - 4'd6) >> 1) : 2'(port >> 1);
    end
  end

  // Open an occasion when its store pages are free, the record FIFO has room and, for a
  // slot's first occasion, every earlier set choice is made
  assign second_page = next_page_q + 1'b1;
  assign first_ok = beat.first && (close_q == '0) && (rec_count < $bits(
      rec_count
  )'(REC_DEPTH)) && !busy_q[next_page_q] && !(double_symbol && busy_q[second_page]) &&
      !((beat.occ == '0) && auto_pending);

  // Gate the opening ready with valid, because the payload is unknown while valid is low
  assign beat_ready = open_q || (beat_valid && first_ok);
  assign accept = beat_valid && beat_ready;
  assign opening = accept && !open_q;
  assign set_now = wiener_auto ? auto_set : wiener_set;
  assign occ0_open = opening && (beat.occ == '0);

  // Mark the pages of an opening occasion busy and free those the walker releases
  always_comb begin
    busy_next = busy_q & ~page_release;
    if (opening) begin
      busy_next[next_page_q] = 1'b1;
      if (double_symbol) begin
        busy_next[second_page] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      page_q <= '0;
      next_page_q <= '0;
      busy_q <= '0;
      set_q <= '0;
      close_q <= '0;
    end else if (clear) begin
      open_q <= 1'b0;
      page_q <= '0;
      next_page_q <= '0;
      busy_q <= '0;
      set_q <= '0;
      close_q <= '0;
    end else begin
      close_q <= {close_q[CLOSE_LAT-2:0], accept && beat.last};
      busy_q  <= busy_next;
      if (opening) begin
        open_q <= !beat.last;
        page_q <= next_page_q;
        next_page_q <= double_symbol ? (next_page_q + 2'd2) : second_page;
        if (beat.occ == '0) begin
          set_q <= set_now;
        end
      end else if (accept && beat.last) begin
        open_q <= 1'b0;
      end
    end
  end


  // Phase slope of the window back-off and the set's window centre, fixed at a slot's start
  assign theta_now = (opening && (beat.occ == '0)) ?
      (({11'b0, backoff} << (4'd11 - 4'(fft_size))) +
       (set_now[2] ? CENTRE_NARROW : CENTRE_WIDE)) : theta_q;

  always_ff @(posedge clk) begin
    if (opening) begin
      theta_q <= theta_now;
    end
  end

  // Register each accepted beat with its store address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= '0;
      prod_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if (clear) begin
      wr_valid_q   <= '0;
      prod_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      wr_valid_q   <= {wr_valid_q[ROT_LAT-1:0], accept};
      prod_valid_q <= wr_valid_q[ROT_LAT];
      out_valid_q  <= prod_valid_q;
    end
  end

  // Capture every offered beat to keep the ready off these enables. Only an accepted beat
  // moves on, because the stages advance with wr_valid_q.
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      logic [STORE_ADDR_W-1:0] region;
      region = type2 ? REGION_TYPE2 : REGION_TYPE1;
      rot_sc_q <= re_subcarrier(type2, beat.group, beat.re);
      wr_stage_q[0].page <= (open_q ? page_q : next_page_q) + PAGE_W'(double_symbol && beat.td);
      wr_stage_q[0].addr <= region * STORE_ADDR_W'(beat.group) + STORE_ADDR_W'(beat.re);
      for (int unsigned a = 0; a < N_ANT; a++) begin
        wr_stage_q[0].ls[a].re <= beat.ls[a].re;
        wr_stage_q[0].ls[a].im <= beat.ls[a].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned stage = 1; stage <= ROT_LAT; stage++) begin
      if (wr_valid_q[stage-1]) begin
        wr_stage_q[stage] <= wr_stage_q[stage-1];
      end
    end
  end

  // Look up the derotation factor of the RE's subcarrier
  pxo_chest_rot u_rot (
      .clk      (clk),
      .rot_en   (wr_valid_q[ROT_LAT-1:0]),
      .rot_sc   (rot_sc_q),
      .rot_theta(theta_q),
      .rot_cos  (rot_cos),
      .rot_sin  (rot_sin)
  );

  // Multiply by cos and sin
  always_ff @(posedge clk) begin
    if (wr_valid_q[ROT_LAT]) begin
      prod_page_q <= wr_stage_q[ROT_LAT].page;
      prod_addr_q <= wr_stage_q[ROT_LAT].addr;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        prod_q[a][0] <= prod_t'(wr_stage_q[ROT_LAT].ls[a].re) * prod_t'(rot_cos);
        prod_q[a][1] <= prod_t'(wr_stage_q[ROT_LAT].ls[a].im) * prod_t'(rot_sin);
        prod_q[a][2] <= prod_t'(wr_stage_q[ROT_LAT].ls[a].re) * prod_t'(rot_sin);
        prod_q[a][3] <= prod_t'(wr_stage_q[ROT_LAT].ls[a].im) * prod_t'(rot_cos);
      end
    end
  end

  // Sum and round to the store format, z exp(j phi)
  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      out_stage_q.page <= prod_page_q;
      out_stage_q.addr <= prod_addr_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        rot_sum_t sum_re;
        rot_sum_t sum_im;
        sum_re = (rot_sum_t'(prod_q[a][0]) - rot_sum_t'(prod_q[a][1]) + ROT_HALF) >>> 15;
        sum_im = (rot_sum_t'(prod_q[a][2]) + rot_sum_t'(prod_q[a][3]) + ROT_HALF) >>> 15;
        out_stage_q.ls[a].re <= sat_ls(sum_re);
        out_stage_q.ls[a].im <= sat_ls(sum_im);
      end
    end
  end

  assign wr_valid = out_valid_q;
  assign wr_page  = out_stage_q.page;
  assign wr_addr  = out_stage_q.addr;
  assign wr_data  = out_stage_q.ls;

  // Track the largest stored magnitude of the occasion
  always_ff @(posedge clk) begin
    if (opening_q) begin
      peak_or_q <= '0;
    end else if (out_valid_q) begin
      logic [MAG_W-1:0] acc;
      acc = peak_or_q;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        acc = acc | magnitude(out_stage_q.ls[a].re) | magnitude(out_stage_q.ls[a].im);
      end
      peak_or_q <= acc;
    end
  end

  // Register the accepted beat's combo for the measurements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q  <= 1'b0;
      opening_q <= 1'b0;
    end else if (clear) begin
      accept_q  <= 1'b0;
      opening_q <= 1'b0;
    end else begin
      accept_q  <= accept;
      opening_q <= opening;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      meas_idx_q   <= beat.idx;
      meas_group_q <= beat.group;
      meas_td_q    <= beat.td;
    end
  end

  // Take each value of layer 0's combo with the one two REs before it
  assign c0_beat = accept_q && (meas_group_q == c0_group) && (meas_td_q == c0_td);

  always_ff @(posedge clk) begin
    if (c0_beat) begin
      prev1_q <= wr_stage_q[0].ls;
      prev2_q <= prev1_q;
      m0_z_q <= wr_stage_q[0].ls;
      m0_prev_q <= prev2_q;
    end
  end

  // Square and multiply
  always_ff @(posedge clk) begin
    if (meas_valid_q[0]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        m1_prod_q[a][0] <= sq_t'(m0_z_q[a].re) * sq_t'(m0_z_q[a].re);
        m1_prod_q[a][1] <= sq_t'(m0_z_q[a].im) * sq_t'(m0_z_q[a].im);
        m1_prod_q[a][2] <= sq_t'(m0_z_q[a].re) * sq_t'(m0_prev_q[a].re);
        m1_prod_q[a][3] <= sq_t'(m0_z_q[a].im) * sq_t'(m0_prev_q[a].im);
        m1_prod_q[a][4] <= sq_t'(m0_z_q[a].im) * sq_t'(m0_prev_q[a].re);
        m1_prod_q[a][5] <= sq_t'(m0_z_q[a].re) * sq_t'(m0_prev_q[a].im);
      end
    end
  end

  // Add to power and lag products
  always_ff @(posedge clk) begin
    if (meas_valid_q[1]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        m2_sq_q[a] <= unsigned'(m1_prod_q[a][0] + m1_prod_q[a][1]);
        m2_cross_q[a][0] <= m1_prod_q[a][2] + m1_prod_q[a][3];
        m2_cross_q[a][1] <= m1_prod_q[a][4] - m1_prod_q[a][5];
      end
    end
  end

  // Round each antenna's terms
  always_ff @(posedge clk) begin
    if (meas_valid_q[2]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        m3_power_q[a] <= POWER_W'((m2_sq_q[a] + SQ_HALF) >> MEAS_SHIFT);
        m3_cross_q[a][0] <= CORR_W'((m2_cross_q[a][0] + CROSS_HALF) >>> MEAS_SHIFT);
        m3_cross_q[a][1] <= CORR_W'((m2_cross_q[a][1] + CROSS_HALF) >>> MEAS_SHIFT);
      end
    end
  end

  // Sum the lag terms over the antennas
  always_ff @(posedge clk) begin
    if (meas_valid_q[3]) begin
      m4_cross_q[0] <= m3_cross_q[0][0] + m3_cross_q[1][0] + m3_cross_q[2][0] + m3_cross_q[3][0];
      m4_cross_q[1] <= m3_cross_q[0][1] + m3_cross_q[1][1] + m3_cross_q[2][1] + m3_cross_q[3][1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_valid_q <= '0;
      meas_lag_q   <= '0;
    end else if (clear) begin
      meas_valid_q <= '0;
      meas_lag_q   <= '0;
    end else begin
      meas_valid_q <= {meas_valid_q[MEAS_STAGES-2:0], c0_beat};
      if (c0_beat) begin
        meas_lag_q[0] <= !opening_q && (c0_count_q >= DMRS_RE_W'(2'd2));
      end
      for (int unsigned stage = 1; stage < MEAS_STAGES; stage++) begin
        if (meas_valid_q[stage-1]) begin
          meas_lag_q[stage] <= meas_lag_q[stage-1];
        end
      end
    end
  end

  // Count, and accumulate power and lag correlation, the lag from the third value on
  always_ff @(posedge clk) begin
    if (opening_q) begin
      c0_count_q <= DMRS_RE_W'(c0_beat);
    end else if (c0_beat) begin
      c0_count_q <= c0_count_q + 1'b1;
    end
    if (opening_q) begin
      power_q <= '0;
    end else if (meas_valid_q[3]) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        power_q[a] <= power_q[a] + m3_power_q[a];
      end
    end
    if (opening_q) begin
      corr_re_q <= '0;
      corr_im_q <= '0;
    end else if (meas_valid_q[4] && meas_lag_q[4]) begin
      corr_re_q <= corr_re_q + m4_cross_q[0];
      corr_im_q <= corr_im_q + m4_cross_q[1];
    end
  end

  // Latch the occasion's fixed fields when it opens
  always_ff @(posedge clk) begin
    if (opening) begin
      open_rec_q <= '0;
      open_rec_q.idx <= beat.idx;
      open_rec_q.occ <= beat.occ;
      open_rec_q.page <= next_page_q;
      open_rec_q.double_symbol <= double_symbol;
      open_rec_q.exponent <= beat.exponent;
      open_rec_q.wiener_set <= (beat.occ == '0) ? set_now : set_q;
    end
  end

  // Push a record once the occasion's last write is done
  always_comb begin
    close_rec = open_rec_q;
    close_rec.theta = theta_q;
    close_rec.peak_bits = bit_length(peak_or_q);
    close_rec.count = c0_count_q;
    close_rec.power = power_q;
    close_rec.corr_re = corr_re_q;
    close_rec.corr_im = corr_im_q;
  end

  // Room is checked when the occasion opens, so a push is never refused
  pxo_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH($bits(occ_rec_t)),
      .FLOPS(1'b1)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (close_q[CLOSE_LAT-1]),
      .in_ready (rec_in_ready),
      .in_data  (close_rec),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec),
      .full     (rec_full),
      .empty    (rec_empty),
      .count    (rec_count)
  );

  logic unused_rec_flags;
  assign unused_rec_flags = ^{rec_in_ready, rec_full, rec_empty};

endmodule
