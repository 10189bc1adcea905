// Framer proof harness

module pxo_fram_fv
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,
    input fram_cfg_t    ctl_fram_cfg,
    input logic         ctl_fram_slip_advance,
    input logic         ctl_fram_slip_retard,
    input abs_slot_t    ctl_fram_abs_slot,

    input logic       trk_fram_grid_valid,
    input grid_load_t trk_fram_grid,
    input logic       trk_fram_slip_advance,
    input logic       trk_fram_slip_retard,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec
);

  localparam int unsigned LENGTH = 512;
  localparam int unsigned CP_NORMAL = 36;
  localparam int unsigned CP_LONG = 44;
  localparam logic [BANK_ADDR_W-1:0] ADDR_LAST = BANK_ADDR_W'(LENGTH / 2 - 1);

  logic            fram_ctl_slot_start;
  logic            fram_ctl_slip_done;
  logic            fram_trk_sym_valid;
  fram_sym_start_t fram_trk_sym;
  logic            fram_fft_valid;
  fram_fft_beat_t  fram_fft_beat;
  fram_sym_meta_t  fram_fft_meta;
  logic            fram_ctl_busy;

  // Design under proof, with its bound checkers
  pxo_fram u_fram (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_enable        (ctl_dp_enable),
      .ctl_dp_clear         (ctl_dp_clear),
      .ctl_carrier_cfg      (ctl_carrier_cfg),
      .ctl_fram_cfg         (ctl_fram_cfg),
      .ctl_fram_slip_advance(ctl_fram_slip_advance),
      .ctl_fram_slip_retard (ctl_fram_slip_retard),
      .ctl_fram_abs_slot    (ctl_fram_abs_slot),
      .trk_fram_grid_valid  (trk_fram_grid_valid),
      .trk_fram_grid        (trk_fram_grid),
      .trk_fram_slip_advance(trk_fram_slip_advance),
      .trk_fram_slip_retard (trk_fram_slip_retard),
      .ingress_fram_valid   (ingress_fram_valid),
      .ingress_fram_vec     (ingress_fram_vec),
      .fram_ctl_slot_start  (fram_ctl_slot_start),
      .fram_ctl_slip_done   (fram_ctl_slip_done),
      .fram_trk_sym_valid   (fram_trk_sym_valid),
      .fram_trk_sym         (fram_trk_sym),
      .fram_fft_valid       (fram_fft_valid),
      .fram_fft_beat        (fram_fft_beat),
      .fram_fft_meta        (fram_fft_meta),
      .fram_ctl_busy        (fram_ctl_busy)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  logic active;
  logic slip_advance;
  logic slip_retard;

  assign active = ctl_dp_enable && !ctl_dp_clear;
  assign slip_advance = ctl_fram_slip_advance || trk_fram_slip_advance;
  assign slip_retard = ctl_fram_slip_retard || trk_fram_slip_retard;

  // Remember the environment's last cycle
  logic [1:0] loaded_q;
  logic valid_1_q;
  logic valid_2_q;
  logic advance_q;
  logic retard_q;
  logic slip_done_q;
  logic active_q;
  fram_cfg_t cfg_1_q;
  fram_cfg_t cfg_2_q;

  always_ff @(posedge clk) begin
    cfg_1_q <= ctl_fram_cfg;
    cfg_2_q <= cfg_1_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q    <= '0;
      valid_1_q   <= 1'b0;
      valid_2_q   <= 1'b0;
      advance_q   <= 1'b0;
      retard_q    <= 1'b0;
      slip_done_q <= 1'b0;
      active_q    <= 1'b0;
    end else begin
      loaded_q    <= {loaded_q[1] || (loaded_q[0] && !active), loaded_q[0] || !active};
      valid_1_q   <= ingress_fram_valid;
      valid_2_q   <= valid_1_q;
      advance_q   <= slip_advance;
      retard_q    <= slip_retard;
      slip_done_q <= fram_ctl_slip_done;
      active_q    <= active;
    end
  end

  // Environment of the smallest carrier
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end

    // Carrier of N = 512, and two disabled cycles after reset as the registers give
    assume (ctl_carrier_cfg.fft_size == FFT_512);
    assume (!active || loaded_q[1]);

    // Timing registers written at least two cycles before the enable
    assume (!active || ((ctl_fram_cfg == cfg_1_q) && (cfg_1_q == cfg_2_q)));

    // Effective back-off that pxo_ctl forms for the carrier
    assume ((ctl_fram_cfg.backoff != '0) && (ctl_fram_cfg.backoff <= 9'(CP_NORMAL)));

    // Ingress delivers at most one vector every three clocks
    assume (!ingress_fram_valid || !(valid_1_q || valid_2_q));

    // One pending slip from either requester, held until done, dropped after done
    assume (!(slip_advance && slip_retard));
    assume (!advance_q || slip_done_q || !active_q || slip_advance);
    assume (!retard_q || slip_done_q || !active_q || slip_retard);
    assume (!slip_done_q || !(slip_advance || slip_retard));

    // Grid restarts are free in time: any load in any cycle, accepted or ignored by the framer's
    // rule. A load names one of the 14 symbols, which grid.sby proves at its source.
    assume (!trk_fram_grid_valid || (trk_fram_grid.sym <= SYM_W'(N_SYM - 1)));
  end

  // The lemma_ assertions below are invariants that make the properties inductive. They are
  // proved like the properties.

  // Short names for the internal state the proof follows
  logic                       checking;
  logic                       vector_tagged;
  logic           [POS_W-1:0] grid_pos;
  logic           [SYM_W-1:0] grid_sym;
  logic           [POS_W-1:0] grid_cp;
  logic signed    [      1:0] grid_adjust;
  logic           [POS_W-1:0] grid_adjust_ext;
  logic signed    [ROT_W-1:0] grid_rotation;
  logic                       grid_in_window;
  logic                       grid_window_done;
  logic           [POS_W-1:0] backoff;
  fram_sym_info_t             info;

  assign checking = u_fram.u_pxo_fram_chk.checking;
  assign vector_tagged = u_fram.u_pxo_fram_chk.tagged_q;
  assign grid_pos = u_fram.u_grid.pos_q;
  assign grid_sym = u_fram.u_grid.sym_q;
  assign grid_cp = (grid_sym == '0) ? POS_W'(CP_LONG) : POS_W'(CP_NORMAL);
  assign grid_adjust = u_fram.u_grid.adjust_q;
  assign grid_adjust_ext = POS_W'(grid_adjust);
  assign grid_rotation = u_fram.u_grid.rotation_q;
  assign grid_in_window = (grid_pos > u_fram.u_grid.win_start_q) &&
      (grid_pos <= u_fram.u_grid.win_end_q);
  assign grid_window_done = grid_pos > u_fram.u_grid.win_end_q;
  assign backoff = u_fram.backoff_q;
  assign info = u_fram.u_grid.info_q;

  // Count cycles and vectors since the last window ended, which bounds the grid's progress
  // while its stream is read
  localparam logic [10:0] SINCE_MAX = '1;
  localparam logic [10:0] STREAM_DELAY = 11'd12;

  logic             window_end_take;
  logic [     10:0] since_q;
  logic [      9:0] takes_since_q;
  logic [POS_W-1:0] tail_q;

  assign window_end_take = u_fram.u_grid.grid_take && u_fram.u_grid.window_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q       <= SINCE_MAX;
      takes_since_q <= '0;
      tail_q        <= '0;
    end else if (!active) begin
      since_q       <= SINCE_MAX;
      takes_since_q <= '0;
    end else if (window_end_take) begin
      since_q       <= 11'd1;
      takes_since_q <= '0;
      tail_q        <= u_fram.u_grid.span_last_q - u_fram.u_grid.win_end_q;
    end else begin
      if (since_q != SINCE_MAX) begin
        since_q <= since_q + 1'b1;
      end
      if (u_fram.take && (takes_since_q != '1)) begin
        takes_since_q <= takes_since_q + 1'b1;
      end
    end
  end

  // Remember a grid offset in use for the cover of a slot start after it
  logic [15:0] grid_offset_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_offset_seen_q <= '0;
    end else if (!active) begin
      grid_offset_seen_q <= u_fram.grid_offset_q;
    end
  end

  // Follow a grid restart: loaded into the grid a cycle before its vector is taken, and then
  // placed by the checker at the take
  logic restart_loaded_q;
  logic restart_after_end_q;
  logic restarted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_loaded_q    <= 1'b0;
      restart_after_end_q <= 1'b0;
      restarted_q         <= 1'b0;
    end else if (!active) begin
      restart_loaded_q    <= 1'b0;
      restart_after_end_q <= 1'b0;
      restarted_q         <= 1'b0;
    end else begin
      if (u_fram.u_grid.restart_load) begin
        restart_loaded_q <= 1'b1;
        restarted_q      <= 1'b1;
      end else if (u_fram.take) begin
        restart_loaded_q <= 1'b0;
      end
      if (window_end_take) begin
        restart_after_end_q <= 1'b0;
      end else if (u_fram.u_grid.restart_load) begin
        restart_after_end_q <= 1'b1;
      end
    end
  end

  // Both units keep the same pending restart and number the vectors alike
  localparam logic [1:0] PHASE_SQUARE = 2'd1;
  localparam logic [1:0] PHASE_ROT_LOW = 2'd2;

  vec_idx_t restart_ahead;

  assign restart_ahead = u_fram.u_grid.restart_now.at - u_fram.u_grid.vec_idx_q;

  always_comb begin
    lemma_restart_pending :
    assert (!rst_n || ((u_fram.u_grid.restart_pending_now == u_fram.u_pxo_fram_chk.restart_open_q) &&
        (!u_fram.u_grid.restart_pending_now ||
         ((u_fram.u_grid.restart_now == u_fram.u_pxo_fram_chk.restart_q) &&
          (u_fram.u_grid.restart_now.sym <= SYM_W'(N_SYM - 1)) && !restart_ahead[VEC_IDX_W-1]))));
    lemma_restart_hit :
    assert (!rst_n || ((!u_fram.u_grid.restart_hit_q ||
        (u_fram.u_grid.restart_pending_now && (restart_ahead == '0))) &&
        (!(u_fram.u_grid.restart_pending_now && (restart_ahead == '0)) ||
         u_fram.u_grid.restart_hit_q ||
         ((u_fram.u_rot.phase_q == PHASE_SQUARE) && vector_tagged)) &&
        (!u_fram.u_grid.restart_hit_q || restart_loaded_q ||
         (u_fram.u_rot.phase_q == PHASE_ROT_LOW)) &&
        (!restart_loaded_q || u_fram.u_grid.restart_hit_q)));
    lemma_restart_loaded :
    assert (!rst_n || !restart_loaded_q || ((grid_pos == '0) &&
        (grid_sym == u_fram.u_grid.restart_now.sym) && u_fram.u_grid.run_q &&
        (grid_rotation == '0) && (grid_adjust == '0)));
    lemma_phase : assert (!rst_n || (u_fram.u_rot.phase_q != 2'd3));
    lemma_restart_seen :
    assert (!rst_n || !u_fram.u_pxo_fram_chk.restart_seen_q ||
        !u_fram.u_pxo_fram_chk.last_rotation_valid_q);
    lemma_vec_idx :
    assert (!rst_n || !active || (u_fram.u_grid.vec_idx_q == u_fram.u_pxo_fram_chk.takes_q));
  end

  // Carrier constants after the first disabled cycle
  always_comb begin
    lemma_constants :
    assert (!rst_n || ((loaded_q != 2'b10) && (!loaded_q[0] || ((u_fram.size_q == 2'd0) &&
        (u_fram.length_q == POS_W'(LENGTH)) && (u_fram.cp_normal_q == POS_W'(CP_NORMAL)) &&
        (u_fram.cp_long_q == POS_W'(CP_LONG)) && (backoff >= POS_W'(1)) &&
        (backoff <= POS_W'(CP_NORMAL))))));
  end

  // While enabled the held timing constants are those of the stable registers, which a single
  // disabled cycle reloads from the same values
  always_comb begin
    lemma_timing :
    assert (!rst_n || !active || !loaded_q[1] || ((backoff == POS_W'(ctl_fram_cfg.backoff)) &&
        (u_fram.grid_offset_q == ctl_fram_cfg.grid_offset)));
  end

  // The vector waiting to be taken is the one counted in and not yet out
  always_comb begin
    lemma_backlog :
    assert (!rst_n || (u_fram.u_pxo_fram_chk.backlog == 32'(u_fram.u_rot.hold_valid_q)));
  end

  // Before the grid runs it counts taken vectors, and the checker agrees when it runs
  always_comb begin
    lemma_offset :
    assert (!rst_n || !active || u_fram.u_grid.run_q ||
        ((u_fram.u_pxo_fram_chk.takes_q == 32'(u_fram.u_grid.offset_count_q)) &&
        (u_fram.u_grid.offset_count_q <= u_fram.grid_offset_q) && (grid_pos == '0) &&
        (grid_sym == '0) && (grid_rotation == '0) && (grid_adjust == '0) &&
        (u_fram.u_grid.parity_q != u_fram.u_pxo_fram_chk.last_parity_q) &&
        !u_fram.u_pxo_fram_chk.last_rotation_valid_q && (since_q == SINCE_MAX)));
    lemma_offset_done :
    assert (!rst_n || !checking || vector_tagged || restart_loaded_q ||
        (u_fram.u_pxo_fram_chk.offset_done_q == u_fram.u_grid.run_now));
  end

  // The grid's parity equals the checker's last one exactly while a window is open, also over
  // a disable
  always_comb begin
    lemma_parity :
    assert (!rst_n || ((u_fram.u_grid.parity_q == u_fram.u_pxo_fram_chk.last_parity_q) ==
        (u_fram.u_pxo_fram_chk.window_open_q && !(vector_tagged && u_fram.tag_q.last))));
  end

  // Checker and grid stand at the same place between vectors
  always_comb begin
    lemma_sync_start :
    assert (!rst_n || !checking || u_fram.u_pxo_fram_chk.offset_done_q ||
        ((u_fram.u_pxo_fram_chk.pos_q == '0) && (u_fram.u_pxo_fram_chk.sym_q == '0) &&
        (u_fram.u_pxo_fram_chk.rotation_q == '0) && (u_fram.u_pxo_fram_chk.adjust_q == '0) &&
        !u_fram.u_pxo_fram_chk.last_rotation_valid_q &&
        (u_fram.u_grid.parity_q != u_fram.u_pxo_fram_chk.last_parity_q)));
    lemma_sync :
    assert (!rst_n || !checking || vector_tagged || restart_loaded_q ||
        !u_fram.u_pxo_fram_chk.offset_done_q ||
        ((u_fram.u_pxo_fram_chk.pos_q == grid_pos) && (u_fram.u_pxo_fram_chk.sym_q == grid_sym) &&
        (u_fram.u_pxo_fram_chk.rotation_q == grid_rotation) &&
        (u_fram.u_pxo_fram_chk.adjust_q == grid_adjust) && ((grid_pos == '0) ||
        (u_fram.u_pxo_fram_chk.span_q == u_fram.u_grid.span_last_q + 1'b1))));
  end

  // Span and window of the grid's symbol
  always_comb begin
    lemma_geometry :
    assert (!rst_n || !active || !loaded_q[1] || ((grid_sym <= SYM_W'(N_SYM - 1)) &&
        (grid_adjust != 2'sb10) &&
        (u_fram.u_grid.win_start_q == grid_cp - backoff) &&
        (u_fram.u_grid.win_end_q == grid_cp - backoff + POS_W'(LENGTH - 1)) &&
        (u_fram.u_grid.span_last_q ==
        grid_cp + POS_W'(LENGTH - 1) + ((grid_pos == '0) ? '0 : grid_adjust_ext)) &&
        (grid_pos <= u_fram.u_grid.span_last_q)));
    lemma_window_index :
    assert (!rst_n || !active || !loaded_q[1] || !(grid_in_window ||
        (grid_pos == u_fram.u_grid.win_end_q + 1'b1)) ||
        (u_fram.u_grid.win_index_q == INDEX_W'(grid_pos - u_fram.u_grid.win_start_q)));
  end

  // The symbol description follows the last window begun
  always_comb begin
    lemma_window_info :
    assert (!rst_n || !checking || vector_tagged || restart_loaded_q ||
        !u_fram.u_pxo_fram_chk.offset_done_q ||
        (u_fram.u_pxo_fram_chk.last_rotation_valid_q ?
        ((u_fram.u_pxo_fram_chk.last_rotation_q == info.rotation) &&
        (u_fram.u_pxo_fram_chk.last_parity_q == info.parity) &&
        ((grid_in_window || grid_window_done) ?
        ((info.sym == grid_sym) && (info.rotation == grid_rotation) &&
        (u_fram.u_grid.parity_q == (info.parity ^ grid_window_done))) :
        ((u_fram.u_grid.parity_q != info.parity) &&
        (info.sym == ((grid_sym == '0) ? SYM_W'(N_SYM - 1) : grid_sym - 1'b1)) &&
        ((grid_sym == '0) ? (grid_rotation == '0) :
        ((grid_rotation - info.rotation <= ROT_W'(1)) &&
        (grid_rotation - info.rotation >= -ROT_W'(1))))))) :
        (u_fram.u_pxo_fram_chk.restart_seen_q ? (!grid_in_window && !grid_window_done) :
        ((grid_sym == '0) && !grid_in_window && !grid_window_done &&
        (u_fram.u_grid.parity_q != u_fram.u_pxo_fram_chk.last_parity_q) &&
        (since_q == SINCE_MAX)))));
  end

  // The read rotation stays within the slips a slot can hold
  logic signed [ROT_W-1:0] sym_signed;

  assign sym_signed = $signed(ROT_W'(grid_sym));

  always_comb begin
    lemma_rotation :
    assert (!rst_n || !active || !loaded_q[1] ||
        ((grid_rotation <= sym_signed) && (grid_rotation >= -sym_signed)));
  end

  // Reach a window start, a slot start, slips of both directions and restarts, one of them
  // cutting a window
  always_comb begin
    c_window_first : cover (rst_n && checking && vector_tagged && u_fram.tag_q.first);
    c_slot_start : cover (rst_n && checking && fram_ctl_slot_start && (grid_offset_seen_q != 0));
    c_slip_advance : cover (rst_n && checking && fram_ctl_slip_done && ctl_fram_slip_advance);
    c_slip_retard : cover (rst_n && checking && fram_ctl_slip_done && ctl_fram_slip_retard);
    c_slip_trk : cover (rst_n && checking && fram_ctl_slip_done && trk_fram_slip_advance);
    c_span_report : cover (rst_n && checking && fram_trk_sym_valid && fram_trk_sym.slip_retard);
    c_restart : cover (rst_n && checking && u_fram.u_pxo_fram_chk.restart_tagged_q);
    c_restart_drop :
    cover (rst_n && checking && u_fram.u_pxo_fram_chk.restart_tagged_q &&
        u_fram.u_pxo_fram_chk.window_open_q);
  end

  // Windows alternate between the buffer halves, except after a window dropped by a restart
  always_comb begin
    f_window_parity :
    assert (!rst_n || !checking || !vector_tagged || !u_fram.tag_q.first ||
        u_fram.u_pxo_fram_chk.restart_seen_q || u_fram.u_pxo_fram_chk.restart_tagged_q ||
        (info.parity != u_fram.u_pxo_fram_chk.last_parity_q));
  end

  // Each window vector is written to the buffer four cycles after its tag, with its index and
  // the parity of its symbol
  logic [3:0] write_valid_q;
  logic [3:0][INDEX_W-1:0] write_index_q;
  logic [3:0] write_parity_q;
  logic [4:0] write_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= '0;
      write_index_q  <= '0;
      write_parity_q <= '0;
      write_active_q <= '0;
    end else begin
      write_valid_q  <= {write_valid_q[2:0], vector_tagged && u_fram.tag_q.window};
      write_index_q  <= {write_index_q[2:0], u_fram.tag_q.index};
      write_parity_q <= {write_parity_q[2:0], info.parity};
      write_active_q <= {write_active_q[3:0], active};
    end
  end

  always_comb begin
    f_write_tag :
    assert (!rst_n || !active || (write_active_q != '1) || (u_fram.wr_en == write_valid_q[3]));
    f_write_index :
    assert (!rst_n || !active || (write_active_q != '1) || !u_fram.wr_en ||
        ((u_fram.wr_index == write_index_q[3]) && (u_fram.wr_parity == write_parity_q[3])));
  end

  // Each address of an antenna's banks is read exactly once per stream
  logic [BANK_ADDR_W-1:0] watch_addr;
  logic [            1:0] read_hits_q;
  logic                   read_hit;
  logic [            7:0] watch_beat;

  // Choose the watched address freely at the start
  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  assign read_hit   = u_fram.u_buf.rd_active_q && (u_fram.u_buf.rd_addr == watch_addr);
  assign watch_beat = 8'(watch_addr) + 8'(u_fram.u_buf.rd_rotation_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hits_q <= '0;
    end else if (ctl_dp_clear || !u_fram.u_buf.rd_active_q || u_fram.u_buf.rd_last_beat) begin
      read_hits_q <= '0;
    end else if (read_hit && (read_hits_q != 2'd3)) begin
      read_hits_q <= read_hits_q + 1'b1;
    end
  end

  always_comb begin
    assume (watch_addr <= ADDR_LAST);
  end

  always_comb begin
    f_read_once :
    assert (!rst_n || ctl_dp_clear || !u_fram.u_buf.rd_active_q || !u_fram.u_buf.rd_last_beat ||
        ((read_hits_q + 2'(read_hit)) == 2'd1));
    lemma_read_hits :
    assert (!rst_n || ctl_dp_clear || !loaded_q[1] || (u_fram.u_buf.rd_active_q ?
        ((u_fram.u_buf.rd_beat_q <= BANK_ADDR_W'(ADDR_LAST)) &&
        (read_hits_q == 2'(BANK_ADDR_W'(watch_beat) < u_fram.u_buf.rd_beat_q))) :
        ((read_hits_q == '0) && (u_fram.u_buf.rd_beat_q == '0) && (u_fram.u_buf.rd_ant_q == '0))));
  end

  logic [9:0] stream_read;

  // Follow a stream carried over a disable. The grid restarts with it, and its first window
  // needs more vectors than the rest of the stream leaves time for.
  logic       carried_q;
  logic [1:0] clear_q;
  logic [9:0] takes_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carried_q      <= 1'b0;
      clear_q        <= '0;
      takes_enable_q <= '0;
    end else begin
      clear_q <= {clear_q[0], ctl_dp_clear};
      if (!active) begin
        carried_q      <= 1'b1;
        takes_enable_q <= '0;
      end else begin
        if (!u_fram.u_buf.rd_active_q) begin
          carried_q <= 1'b0;
        end
        if (u_fram.take && (takes_enable_q != '1)) begin
          takes_enable_q <= takes_enable_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    lemma_carried :
    assert (!rst_n || ctl_dp_clear || !u_fram.u_buf.rd_active_q || !carried_q ||
        ((u_fram.u_buf.rd_parity_q != u_fram.u_grid.parity_q) && (!active ||
        ((since_q == SINCE_MAX) && ((grid_sym == '0) || restarted_q) && !grid_window_done &&
        (grid_pos <= POS_W'(takes_enable_q)) &&
        (13'(takes_enable_q) * 13'd3 <= 13'(stream_read) + 13'd3)))));
  end

  // Bound the grid's progress while a stream is read, so the next window's writes reach the
  // other half and the stream ends before the following window closes
  always_comb begin
    lemma_budget_pace :
    assert (!rst_n || !active || (since_q == SINCE_MAX) ||
        ((13'(takes_since_q) * 13'd3 < 13'(since_q)) && (tail_q <= POS_W'(CP_NORMAL + 1))));
    lemma_budget_place :
    assert (!rst_n || !active || !loaded_q[1] || (since_q == SINCE_MAX) ||
        (restart_after_end_q ? (!grid_window_done && (grid_pos <= POS_W'(takes_since_q))) :
        (grid_window_done ? ((grid_pos == u_fram.u_grid.win_end_q + 1'b1 + POS_W'(takes_since_q)) &&
        (tail_q == u_fram.u_grid.span_last_q - u_fram.u_grid.win_end_q)) :
        (POS_W'(takes_since_q) == tail_q + grid_pos))));
    lemma_budget_read :
    assert (!rst_n || !active || !u_fram.u_buf.rd_active_q || carried_q ||
        ((since_q == STREAM_DELAY + 11'({u_fram.u_buf.rd_ant_q, 8'(u_fram.u_buf.rd_beat_q)})) &&
        (u_fram.u_buf.rd_parity_q != u_fram.u_grid.parity_q)));
  end

  // The checker has counted every beat read except the two in the read pipeline
  logic [9:0] stream_sent;

  assign stream_read = u_fram.u_buf.rd_active_q ?
      {u_fram.u_buf.rd_ant_q, 8'(u_fram.u_buf.rd_beat_q)} : '0;
  assign stream_sent = {u_fram.u_pxo_fram_chk.beat_ant_q, 8'(u_fram.u_pxo_fram_chk.beat_count_q)};

  always_comb begin
    lemma_stream :
    assert (!rst_n || !u_fram.u_pxo_fram_chk.streaming || (clear_q != '0) ||
        ((u_fram.u_pxo_fram_chk.beat_count_q <= 12'(ADDR_LAST)) && (stream_sent ==
        stream_read - 10'(u_fram.u_buf.data_v_q) - 10'(u_fram.u_buf.out_valid_q))));
  end

endmodule
