// Framer grid restart next to a window end

module tb_pxo_fram_restart;
  import pxo_pkg::*;

  localparam int unsigned N = 512;
  localparam int unsigned CP_LONG = 11 * N / 128;
  localparam int unsigned CP_NORMAL = 9 * N / 128;
  localparam int unsigned SLOT = 7;
  localparam int unsigned RESTART_SYM = 5;
  localparam int unsigned N_STREAMS = 3;
  localparam int unsigned LAST_VECTOR = 1700;

  localparam int unsigned SPAN_NORMAL = CP_NORMAL + N;

  // The back-off is CP_NORMAL - gap. The window of symbol 0 ends at vector CP_LONG - BACKOFF +
  // N - 1 and the restart comes at the next vector, so the restart symbol's window starts gap
  // vectors after the end of the window before it.
  int unsigned     gap;
  int unsigned     late;
  int unsigned     backoff;
  int unsigned     restart_at;
  string           test_name;

  logic            clk;
  logic            rst_n;
  logic            ctl_dp_enable;
  logic            ctl_dp_clear;
  carrier_cfg_t    carrier_cfg;
  fram_cfg_t       fram_cfg;
  logic            grid_valid;
  grid_load_t      grid_load;
  logic            vec_valid;
  ant_vec_t        vec;

  logic            slot_start;
  logic            slip_done;
  logic            sym_valid;
  fram_sym_start_t sym_start;
  logic            fft_valid;
  fram_fft_beat_t  fft_beat;
  fram_sym_meta_t  fft_meta;
  logic            fram_busy;
  logic            unused_outputs;

  ant_vec_t        sent_vec       [LAST_VECTOR];
  int unsigned     sent;
  longint          cycle;
  int unsigned     errors;
  int unsigned     streams;
  int unsigned     beat_in_stream;
  int unsigned     window_first   [  N_STREAMS];
  int unsigned     window_sym     [  N_STREAMS];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pxo_fram u_fram (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_enable        (ctl_dp_enable),
      .ctl_dp_clear         (ctl_dp_clear),
      .ctl_carrier_cfg      (carrier_cfg),
      .ctl_fram_cfg         (fram_cfg),
      .ctl_fram_slip_advance(1'b0),
      .ctl_fram_slip_retard (1'b0),
      .ctl_fram_abs_slot    (abs_slot_t'(SLOT)),
      .trk_fram_grid_valid  (grid_valid),
      .trk_fram_grid        (grid_load),
      .trk_fram_slip_advance(1'b0),
      .trk_fram_slip_retard (1'b0),
      .ingress_fram_valid   (vec_valid),
      .ingress_fram_vec     (vec),
      .fram_ctl_slot_start  (slot_start),
      .fram_ctl_slip_done   (slip_done),
      .fram_trk_sym_valid   (sym_valid),
      .fram_trk_sym         (sym_start),
      .fram_fft_valid       (fft_valid),
      .fram_fft_beat        (fft_beat),
      .fram_fft_meta        (fft_meta),
      .fram_ctl_busy        (fram_busy)
  );

  assign unused_outputs = ^{slot_start, slip_done, sym_valid, sym_start, fram_busy};

  // Round half up by 15 bits and saturate, the carrier phase rotation at F0_PHASE 0
  function automatic logic signed [15:0] rotate(input logic signed [15:0] value);
    longint product;
    longint rounded;
    product = longint'(value) * 32767;
    rounded = (product + 16384) >>> 15;
    if (rounded > 32767) begin
      rounded = 32767;
    end
    if (rounded < -32767) begin
      rounded = -32767;
    end
    return 16'(rounded);
  endfunction

  // Vectors index an array of LAST_VECTOR entries, so their upper bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cplx16_t expected_sample(input int vector, input int ant);
    cplx16_t value;
    value.re = rotate(sent_vec[vector][ant].re);
    value.im = rotate(sent_vec[vector][ant].im);
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Peak and energy of a window over its four antennas
  task automatic window_measure(input int first, output longint peak, output longint energy);
    peak   = 0;
    energy = 0;
    for (int i = 0; i < N; i++) begin
      for (int ant = 0; ant < N_ANT; ant++) begin
        cplx16_t value;
        longint  re;
        longint  im;
        value  = expected_sample(first + i, ant);
        re     = longint'(value.re);
        im     = longint'(value.im);
        peak   = (re < 0 ? -re : re) > peak ? (re < 0 ? -re : re) : peak;
        peak   = (im < 0 ? -im : im) > peak ? (im < 0 ? -im : im) : peak;
        energy = energy + re * re + im * im;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Feed one vector every three clocks
  always @(posedge clk) begin
    if (!rst_n || !ctl_dp_enable) begin
      vec_valid <= 1'b0;
    end else if ((cycle % 3) == 0 && sent < LAST_VECTOR) begin
      ant_vec_t next;
      for (int ant = 0; ant < N_ANT; ant++) begin
        next[ant].re = 16'($urandom_range(0, 60000)) - 16'sd30000;
        next[ant].im = 16'($urandom_range(0, 60000)) - 16'sd30000;
      end
      sent_vec[sent] = next;
      vec <= next;
      vec_valid <= 1'b1;
      sent <= sent + 1;
    end else begin
      vec_valid <= 1'b0;
    end
  end

  // Compare every beat of the first streams with the window the page gives
  always @(posedge clk) begin
    if (rst_n && fft_valid && streams < N_STREAMS) begin
      int unsigned n;
      int unsigned ant;
      cplx16_t     low;
      cplx16_t     high;
      n    = beat_in_stream % (N / 2);
      ant  = beat_in_stream / (N / 2);
      low  = expected_sample(int'(window_first[streams] + n), int'(ant));
      high = expected_sample(int'(window_first[streams] + n + N / 2), int'(ant));
      if (beat_in_stream == 0) begin
        longint peak;
        longint energy;
        window_measure(int'(window_first[streams]), peak, energy);
        $display("fram_restart: stream %0d starts, meta slot %0d symbol %0d, expected %0d %0d",
                 streams, fft_meta.abs_slot, fft_meta.sym, SLOT, window_sym[streams]);
        if (fft_meta.sym != SYM_W'(window_sym[streams]) ||
            fft_meta.abs_slot != abs_slot_t'(SLOT)) begin
          $display("fram_restart: FAIL stream %0d meta slot %0d symbol %0d", streams,
                   fft_meta.abs_slot, fft_meta.sym);
          errors++;
        end
        if (longint'(fft_meta.peak) != peak || longint'(fft_meta.energy) != energy) begin
          $display("fram_restart: FAIL stream %0d peak %0d energy %0d, expected %0d %0d", streams,
                   fft_meta.peak, fft_meta.energy, peak, energy);
          errors++;
        end
      end
      if (fft_beat.ant != ANT_W'(ant) || fft_beat.first != (n == 0) ||
          fft_beat.last != (n == N / 2 - 1)) begin
        $display("fram_restart: FAIL stream %0d beat %0d: antenna %0d first %0d last %0d", streams,
                 beat_in_stream, fft_beat.ant, fft_beat.first, fft_beat.last);
        errors++;
      end
      if (fft_beat.sample[0] != low || fft_beat.sample[1] != high) begin
        if (errors < 20) begin
          $display({"fram_restart: FAIL stream %0d antenna %0d beat %0d: samples %08h %08h, ",
                    "expected %08h %08h (vectors %0d and %0d)"}, streams, ant, n,
                     fft_beat.sample[0], fft_beat.sample[1], low, high, window_first[streams] + n,
                     window_first[streams] + n + N / 2);
        end
        errors++;
      end
      if (beat_in_stream == 2 * N - 1) begin
        beat_in_stream = 0;
        streams++;
      end else begin
        beat_in_stream++;
      end
    end
  end

  initial begin
    errors = 0;
    streams = 0;
    beat_in_stream = 0;
    sent = 0;
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "fram_restart_unit";
    end
    if (!$value$plusargs("gap=%d", gap)) begin
      gap = 0;
    end
    if (!$value$plusargs("late=%d", late)) begin
      late = 0;
    end
    backoff = CP_NORMAL - gap;
    restart_at = CP_LONG - backoff + N;
    window_first[0] = CP_LONG - backoff;
    window_sym[0] = 0;
    window_first[1] = restart_at + gap;
    window_sym[1] = RESTART_SYM;
    window_first[2] = restart_at + SPAN_NORMAL + gap;
    window_sym[2] = RESTART_SYM + 1;

    rst_n = 1'b1;
    #(1ps);
    rst_n = 1'b0;
    ctl_dp_enable = 1'b0;
    ctl_dp_clear = 1'b0;
    carrier_cfg = '0;
    carrier_cfg.fft_size = FFT_512;
    fram_cfg = '{grid_offset: 16'd0, backoff: 9'(late != 0 ? backoff - 5 : backoff)};
    grid_valid = 1'b0;
    grid_load = '0;
    vec = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Settle the back-off only at the last edge before the enable, the latest that the
    // two-cycle timing exception on the configuration ports allows
    if (late != 0) begin
      @(negedge clk);
      fram_cfg.backoff = 9'(backoff);
      @(negedge clk);
      $display("fram_restart: back-off settled at the last edge before the enable");
    end
    ctl_dp_enable = 1'b1;
    $display("fram_restart: enabled, N = %0d, back-off %0d, restart at vector %0d symbol %0d", N,
             backoff, restart_at, RESTART_SYM);

    // Present the restart far ahead of its vector
    wait (sent > restart_at - 200);
    @(negedge clk);
    grid_valid = 1'b1;
    grid_load  = '{at: 32'(restart_at), sym: SYM_W'(RESTART_SYM)};
    @(negedge clk);
    grid_valid = 1'b0;
    $display("fram_restart: restart presented after %0d vectors", sent);

    wait (sent == LAST_VECTOR);
    repeat (4000) @(posedge clk);

    if (streams != N_STREAMS) begin
      $display("fram_restart: FAIL %0d of %0d streams seen", streams, N_STREAMS);
      errors++;
    end
    $display("fram_restart: %0d streams compared, %0d errors", streams, errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
    end
    $finish;
  end

endmodule
