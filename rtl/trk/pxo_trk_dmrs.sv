// DMRS timing and frequency estimates, held per slot until due

module pxo_trk_dmrs
  import pxo_pkg::*;
  import pxo_trk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
    input fft_size_e       fft_size,
    input logic [8:0]      backoff,
    input inflight_table_t ctl_be_table,
    input logic signed [15:0] dll_target,

    input logic        meas_valid,
    input chest_meas_t meas,

    input logic            span_valid,
    input fram_sym_start_t span,

    output logic                        apply_valid,
    output logic                        apply_timing_valid,
    output logic signed [DLL_ERR_W-1:0] apply_timing,
    output logic                        apply_cfo_valid,
    output logic signed [         15:0] apply_cfo,
    output logic                        late
);

  localparam int unsigned CORR_W = 36;
  localparam int unsigned TIME_W = 48;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DIST_W = 4;
  localparam int unsigned PHASE_W = 20;
  localparam int unsigned TYPE2_W = PHASE_W + 15;
  localparam int unsigned CFO_PROD_W = ANGLE_W + 15;
  localparam logic [15:0] CENTRE_WIDE = 16'd42467;
  localparam logic [15:0] CENTRE_NARROW = 16'd15729;

  // Distance in symbols from occasion 0 to occasion 1
  function automatic logic [DIST_W-1:0] occ_distance(input logic [N_SYM-1:0] starts);
    logic [DIST_W-1:0] first;
    logic [DIST_W-1:0] second;
    logic              found;
    logic              found2;
    first  = '0;
    second = '0;
    found  = 1'b0;
    found2 = 1'b0;
    for (int unsigned sym = 0; sym < N_SYM; sym++) begin
      if (starts[sym] && found && !found2) begin
        second = DIST_W'(sym);
        found2 = 1'b1;
      end
      if (starts[sym] && !found) begin
        first = DIST_W'(sym);
        found = 1'b1;
      end
    end
    return found2 ? second - first : '0;
  endfunction

  // Hz per 2^-16 turn over D symbols, in 2^-16
  function automatic logic [14:0] cfo_scale(input logic [DIST_W-1:0] distance);
    case (distance)
      4'd1: cfo_scale = 15'd28029;
      4'd2: cfo_scale = 15'd14015;
      4'd3: cfo_scale = 15'd9343;
      4'd4: cfo_scale = 15'd7007;
      4'd5: cfo_scale = 15'd5606;
      4'd6: cfo_scale = 15'd4672;
      4'd7: cfo_scale = 15'd4004;
      4'd8: cfo_scale = 15'd3504;
      4'd9: cfo_scale = 15'd3114;
      4'd10: cfo_scale = 15'd2803;
      4'd11: cfo_scale = 15'd2548;
      4'd12: cfo_scale = 15'd2336;
      4'd13: cfo_scale = 15'd2156;
      default: cfo_scale = 15'd0;
    endcase
  endfunction

  // Look up the slot of the measurement
  slot_desc_t meas_desc;
  abs_slot_t  meas_slot;
  logic       due_valid_q;
  abs_slot_t  due_slot_q;
  logic       meas_late;
  logic       take_timing;
  logic       take_cfo;

  assign meas_desc = ctl_be_table[meas.idx].desc;
  assign meas_slot = meas_desc.slot.abs_slot;
  assign meas_late = due_valid_q && !pxo_slot_after(meas_slot, due_slot_q);
  assign take_timing = meas_valid && !meas_late && (meas.occ == '0) &&
      ((meas.corr_re != '0) || (meas.corr_im != '0));
  assign take_cfo = meas_valid && !meas_late && (meas.occ == OCC_W'(1'b1)) && meas.occ_corr_valid &&
      ((meas.occ_corr_re != '0) || (meas.occ_corr_im != '0));

  // Pending measurements, one of each kind
  typedef struct packed {
    logic                     valid;
    abs_slot_t                slot;
    logic                     type2;
    logic                     narrow;
    logic [DIST_W-1:0]        distance;
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } pend_t;

  pend_t pend_timing_q;
  pend_t pend_cfo_q;
  logic  pick_timing;
  logic  pick_cfo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_timing_q <= '0;
      pend_cfo_q    <= '0;
      late          <= 1'b0;
    end else if (clear) begin
      pend_timing_q <= '0;
      pend_cfo_q    <= '0;
      late          <= 1'b0;
    end else begin
      late <= meas_valid && meas_late;
      if (take_timing) begin
        pend_timing_q <= '{
            valid: 1'b1,
            slot: meas_slot,
            type2: meas_desc.mode.dmrs_type == DMRS_TYPE2,
            narrow: meas.wiener_set[2],
            distance: '0,
            re: meas.corr_re,
            im: meas.corr_im
        };
      end else if (pick_timing) begin
        pend_timing_q.valid <= 1'b0;
      end
      if (take_cfo) begin
        pend_cfo_q <= '{
            valid: 1'b1,
            slot: meas_slot,
            type2: 1'b0,
            narrow: 1'b0,
            distance: occ_distance(pxo_occ_starts(meas_desc)),
            re: meas.occ_corr_re,
            im: meas.occ_corr_im
        };
      end else if (pick_cfo) begin
        pend_cfo_q.valid <= 1'b0;
      end
    end
  end

  // One measurement at a time through normalization and angle
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ABS,
    ST_SHIFT,
    ST_NORM,
    ST_START,
    ST_WAIT,
    ST_PHASE,
    ST_PROD,
    ST_DELAY,
    ST_SUM,
    ST_WRITE
  } state_e;

  state_e                             state_q;
  pend_t                              work_q;
  logic                               work_cfo_q;
  logic        [        CORR_W-1:0]   abs_re_q;
  logic        [        CORR_W-1:0]   abs_im_q;
  logic        [       SHIFT_W-1:0]   shift_q;
  logic signed [        NORM_W-1:0]   norm_re_q;
  logic signed [        NORM_W-1:0]   norm_im_q;
  logic                               angle_busy;
  logic                               angle_done;
  logic signed [       ANGLE_W-1:0]   angle;
  logic signed [       ANGLE_W-1:0]   angle_q;
  logic        [       PHASE_W-1:0]   slope_q;
  logic        [       PHASE_W-1:0]   lag_q;
  logic signed [       PHASE_W-1:0]   phase_q;
  logic signed [       TYPE2_W-1:0]   type2_prod_q;
  logic signed [    CFO_PROD_W-1:0]   cfo_prod_q;
  logic signed [     DLL_ERR_W-1:0]   timing_q;
  logic signed [                15:0] cfo_q;

  assign pick_timing = (state_q == ST_IDLE) && pend_timing_q.valid;
  assign pick_cfo = (state_q == ST_IDLE) && !pend_timing_q.valid && pend_cfo_q.valid;

  // Leading one of the larger magnitude
  logic [CORR_W-1:0] abs_max;
  logic [SHIFT_W-1:0] shift;

  assign abs_max = (abs_re_q > abs_im_q) ? abs_re_q : abs_im_q;

  always_comb begin
    shift = '0;
    for (int unsigned b = 15; b < CORR_W; b++) begin
      if (abs_max[b]) begin
        shift = SHIFT_W'(b - 14);
      end
    end
  end

  // Timing and frequency from the angle
  logic        [3:0] fft_log2;
  logic signed [TIME_W-1:0] delay_q;
  logic        [15:0] centre;
  logic        [PHASE_W-1:0] slope;
  logic        [PHASE_W-1:0] lag;
  logic signed [TIME_W-1:0] timing_type1;
  logic signed [TIME_W-1:0] timing_type2;
  logic signed [TIME_W-1:0] timing_centre;
  logic signed [TIME_W-1:0] timing_target;
  logic signed [CFO_PROD_W-15:0] cfo_round;

  assign fft_log2 = 4'd9 + 4'(fft_size);
  assign centre = work_q.narrow ? CENTRE_NARROW : CENTRE_WIDE;
  assign timing_centre = $signed(TIME_W'(centre) << (fft_log2 - 4'd4));

  // Derotation slope of pxo_chest, times the lag
  assign slope = (PHASE_W'(backoff) << (5'd20 - 5'(fft_log2))) + PHASE_W'(centre);
  assign lag = work_q.type2 ? (slope_q << 2) + (slope_q << 1) : slope_q << 2;

  assign timing_type1 = -(TIME_W'(phase_q) <<< (fft_log2 - 4'd6));
  assign timing_type2 = -(((TIME_W'(type2_prod_q) <<< (fft_log2 - 4'd5)) + TIME_W'(32768)) >>> 16);
  assign timing_target = TIME_W'(dll_target) <<< 8;
  assign cfo_round = (CFO_PROD_W - 14)'((cfo_prod_q + CFO_PROD_W'(32768)) >>> 16);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      work_q       <= '0;
      work_cfo_q   <= 1'b0;
      abs_re_q     <= '0;
      abs_im_q     <= '0;
      shift_q      <= '0;
      norm_re_q    <= '0;
      norm_im_q    <= '0;
      angle_q      <= '0;
      slope_q      <= '0;
      lag_q        <= '0;
      phase_q      <= '0;
      type2_prod_q <= '0;
      cfo_prod_q   <= '0;
      timing_q     <= '0;
      cfo_q        <= '0;
      delay_q      <= '0;
    end else if (clear) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick_timing || pick_cfo) begin
            work_q     <= pick_timing ? pend_timing_q : pend_cfo_q;
            work_cfo_q <= !pick_timing;
            state_q    <= ST_ABS;
          end
        end
        ST_ABS: begin
          slope_q  <= slope;
          abs_re_q <= $unsigned((work_q.re < 0) ? -work_q.re : work_q.re);
          abs_im_q <= $unsigned((work_q.im < 0) ? -work_q.im : work_q.im);
          state_q  <= ST_SHIFT;
        end
        ST_SHIFT: begin
          shift_q <= shift;
          lag_q   <= lag;
          state_q <= ST_NORM;
        end
        ST_NORM: begin
          norm_re_q <= NORM_W'(work_q.re >>> shift_q);
          norm_im_q <= NORM_W'(work_q.im >>> shift_q);
          state_q   <= ST_START;
        end
        ST_START: begin
          if (!angle_busy) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (angle_done) begin
            angle_q <= angle;
            state_q <= ST_PHASE;
          end
        end
        // Add back the derotation of pxo_chest over the lag
        ST_PHASE: begin
          phase_q <= $signed(PHASE_W'($unsigned(angle_q)) << 4) + $signed(lag_q);
          state_q <= ST_PROD;
        end
        ST_PROD: begin
          type2_prod_q <= TYPE2_W'(phase_q) * TYPE2_W'(signed'({1'b0, 15'd21845}));
          cfo_prod_q   <= CFO_PROD_W'(angle_q) * CFO_PROD_W'(signed'({1'b0, cfo_scale(work_q.distance)}));
          state_q      <= ST_DELAY;
        end
        ST_DELAY: begin
          delay_q <= work_q.type2 ? timing_type2 : timing_type1;
          state_q <= ST_SUM;
        end
        ST_SUM: begin
          timing_q <= DLL_ERR_W'(delay_q + timing_centre - timing_target);
          cfo_q <= trk_sat16(48'(cfo_round));
          state_q <= ST_WRITE;
        end
        ST_WRITE: begin
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  pxo_trk_angle u_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(state_q == ST_START),
      .in_re(norm_re_q),
      .in_im(norm_im_q),
      .busy (angle_busy),
      .done (angle_done),
      .angle(angle)
  );

  // Estimates per slot parity
  typedef struct packed {
    logic                        valid;
    abs_slot_t                   slot;
    logic                        timing_valid;
    logic signed [DLL_ERR_W-1:0] timing;
    logic                        cfo_valid;
    logic signed [15:0]          cfo;
  } entry_t;

  entry_t [1:0] entry_q;
  logic         write;
  logic         write_side;
  logic         due;
  abs_slot_t    due_slot;
  logic         due_side;

  assign write = (state_q == ST_WRITE);
  assign write_side = work_q.slot[0];
  assign due = span_valid && (span.sym == SYM_W'(N_SYM - 1));
  assign due_slot = (span.abs_slot == '0) ? abs_slot_t'(ABS_SLOT_MOD - 1) : span.abs_slot - 1'b1;
  assign due_side = due_slot[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q            <= '0;
      due_valid_q        <= 1'b0;
      due_slot_q         <= '0;
      apply_valid        <= 1'b0;
      apply_timing_valid <= 1'b0;
      apply_timing       <= '0;
      apply_cfo_valid    <= 1'b0;
      apply_cfo          <= '0;
    end else if (clear) begin
      entry_q            <= '0;
      due_valid_q        <= 1'b0;
      apply_valid        <= 1'b0;
      apply_timing_valid <= 1'b0;
      apply_cfo_valid    <= 1'b0;
    end else begin
      apply_valid <= 1'b0;

      // Store an estimate, replacing another slot's
      if (write) begin
        if (!entry_q[write_side].valid || (entry_q[write_side].slot != work_q.slot)) begin
          entry_q[write_side] <= '0;
          entry_q[write_side].valid <= 1'b1;
          entry_q[write_side].slot <= work_q.slot;
        end
        if (work_cfo_q) begin
          entry_q[write_side].cfo_valid <= 1'b1;
          entry_q[write_side].cfo <= cfo_q;
        end else begin
          entry_q[write_side].timing_valid <= 1'b1;
          entry_q[write_side].timing <= timing_q;
        end
      end

      // Apply the previous slot's estimates at symbol 13
      if (due) begin
        due_valid_q <= 1'b1;
        due_slot_q  <= due_slot;
        entry_q[due_side] <= '0;
        apply_valid <= 1'b1;
        apply_timing_valid <= entry_q[due_side].valid && (entry_q[due_side].slot == due_slot) &&
            entry_q[due_side].timing_valid;
        apply_timing <= entry_q[due_side].timing;
        apply_cfo_valid <= entry_q[due_side].valid && (entry_q[due_side].slot == due_slot) &&
            entry_q[due_side].cfo_valid;
        apply_cfo <= entry_q[due_side].cfo;
      end
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{
    meas.count,
    meas.exponent,
    meas.power,
    meas.nv_exp,
    meas.nv,
    meas.wiener_set[1:0],
    span.start,
    span.slip_advance,
    span.slip_retard,
    work_q.valid
  };

endmodule
