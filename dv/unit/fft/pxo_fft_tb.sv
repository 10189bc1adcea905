// FFT unit testbench

module pxo_fft_tb;

  import pxo_pkg::*;

  localparam realtime CLK_PERIOD = 2.713ns;
  localparam longint WATCHDOG_CYCLES = 200000;

  logic           clk;
  logic           rst_n;
  logic           ctl_dp_clear;
  carrier_cfg_t   ctl_carrier_cfg;
  logic           fram_fft_valid;
  fram_fft_beat_t fram_fft_beat;
  fram_sym_meta_t fram_fft_meta;
  logic           fft_reb_valid;
  fft_reb_beat_t  fft_reb_beat;
  logic           fft_reb_done_valid;
  fft_reb_done_t  fft_reb_done;
  logic           fft_ctl_busy;

  int             stim_fd;
  int             out_fd;
  longint         cycle;
  longint         last_progress;
  int             beats_in;
  int             beats_out;
  int             symbols_in;
  int             symbols_done;

  pxo_fft u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_clear      (ctl_dp_clear),
      .ctl_carrier_cfg   (ctl_carrier_cfg),
      .fram_fft_valid    (fram_fft_valid),
      .fram_fft_beat     (fram_fft_beat),
      .fram_fft_meta     (fram_fft_meta),
      .fft_reb_valid     (fft_reb_valid),
      .fft_reb_beat      (fft_reb_beat),
      .fft_reb_done_valid(fft_reb_done_valid),
      .fft_reb_done      (fft_reb_done),
      .fft_ctl_busy      (fft_ctl_busy)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // Record every output beat and every done
  always @(posedge clk) begin
    exp_t beat_exponent;
    exp_t done_exponent;
    beat_exponent = fft_reb_beat.exponent;
    done_exponent = fft_reb_done.exponent;
    cycle++;
    if (rst_n && fft_reb_valid) begin
      $fdisplay(out_fd, "beat %0d %0d %0d %0d %0d %010h %010h", fft_reb_beat.abs_slot,
                fft_reb_beat.sym, fft_reb_beat.ant, fft_reb_beat.bin, beat_exponent,
                fft_reb_beat.re[0], fft_reb_beat.re[1]);
      beats_out++;
    end
    if (rst_n && fft_reb_done_valid) begin
      $fdisplay(out_fd, "done %0d %0d %0d %0d", fft_reb_done.abs_slot, fft_reb_done.sym,
                done_exponent, fft_reb_done.sat_count);
      symbols_done++;
    end
    if (fram_fft_valid || fft_reb_valid) begin
      last_progress = cycle;
    end
    if (cycle - last_progress > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: no beat for %0d cycles at cycle %0d", WATCHDOG_CYCLES, cycle);
      $fatal(1);
    end
  end

  // Hold the inputs idle for some cycles
  task automatic idle(input int cycles);
    fram_fft_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // Send one antenna of beats from the stimulus file
  task automatic send_antenna(input int ant, input int half);
    logic [31:0] word0;
    logic [31:0] word1;
    int          items;
    for (int beat = 0; beat < half; beat++) begin
      items = $fscanf(stim_fd, "%h %h\n", word0, word1);
      if (items != 2) begin
        $display("FAIL stimulus: short antenna %0d at beat %0d", ant, beat);
        $fatal(1);
      end
      fram_fft_valid       <= 1'b1;
      fram_fft_beat.first  <= beat == 0;
      fram_fft_beat.last   <= beat == half - 1;
      fram_fft_beat.ant    <= ANT_W'(ant);
      fram_fft_beat.sample <= {word1, word0};
      @(posedge clk);
      beats_in++;
    end
  endtask

  // Wait until every beat sent has left
  task automatic drain();
    longint start;
    fram_fft_valid <= 1'b0;
    start = cycle;
    while (beats_out < beats_in) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG_CYCLES) begin
        $display("FAIL drain: %0d of %0d beats left the FFT", beats_out, beats_in);
        $fatal(1);
      end
    end
    repeat (4) @(posedge clk);
    if (fft_ctl_busy) begin
      $display("FAIL drain: fft_ctl_busy high with every beat out");
      $fatal(1);
    end
  endtask

  // Run the stimulus commands
  initial begin
    string                    stim_path;
    string                    out_path;
    string                    command;
    int                       items;
    int                       value;
    int                       gap;
    int                       ant;
    int                       half;
    abs_slot_t                slot;
    logic      [   SYM_W-1:0] sym;
    logic      [SAMPLE_W-2:0] peak;
    logic      [ENERGY_W-1:0] energy;

    cycle         = 0;
    last_progress = 0;
    beats_in      = 0;
    beats_out     = 0;
    symbols_in    = 0;
    symbols_done  = 0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL usage: +stim=<file> +out=<file>");
      $fatal(1);
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $display("FAIL cannot open %s or %s", stim_path, out_path);
      $fatal(1);
    end

    half                     = 2048;
    rst_n                    = 1'b0;
    ctl_dp_clear             = 1'b0;
    ctl_carrier_cfg          = '0;
    ctl_carrier_cfg.fft_size = FFT_4096;
    fram_fft_valid           = 1'b0;
    fram_fft_beat            = '0;
    fram_fft_meta            = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while (!$feof(
        stim_fd
    )) begin
      items = $fscanf(stim_fd, "%s", command);
      if (items != 1) begin
        break;
      end
      case (command)
        "size": begin
          items = $fscanf(stim_fd, "%d\n", value);
          fram_fft_valid <= 1'b0;
          ctl_carrier_cfg.fft_size <= fft_size_e'(value);
          half = 256 << value;
          $display("cycle %0d: FFT size %0d", cycle, 2 * half);
          @(posedge clk);
        end
        "sym": begin
          items = $fscanf(stim_fd, "%d %d %d %h\n", slot, sym, peak, energy);
          fram_fft_meta.abs_slot <= slot;
          fram_fft_meta.sym      <= sym;
          fram_fft_meta.peak     <= peak;
          fram_fft_meta.energy   <= energy;
          symbols_in++;
        end
        "ant": begin
          items = $fscanf(stim_fd, "%d %d\n", ant, gap);
          if (gap > 0) begin
            idle(gap);
          end
          send_antenna(ant, half);
        end
        "idle": begin
          items = $fscanf(stim_fd, "%d\n", value);
          idle(value);
        end
        "drain": begin
          drain();
          $display("cycle %0d: %0d symbols in, %0d done, %0d beats out", cycle, symbols_in,
                   symbols_done, beats_out);
        end
        "clear": begin
          fram_fft_valid <= 1'b0;
          ctl_dp_clear   <= 1'b1;
          repeat (2) @(posedge clk);
          ctl_dp_clear <= 1'b0;
          $fdisplay(out_fd, "mark clear");
          beats_in = beats_out;
          $display("cycle %0d: datapath clear", cycle);
        end
        "reset": begin
          #(CLK_PERIOD / 3);
          rst_n = 1'b0;
          fram_fft_valid <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
          $fdisplay(out_fd, "mark reset");
          beats_in = beats_out;
          $display("cycle %0d: reset", cycle);
        end
        "end": begin
          break;
        end
        default: begin
          $display("FAIL stimulus: unknown command '%s'", command);
          $fatal(1);
        end
      endcase
    end

    drain();
    $fdisplay(out_fd, "end");
    $fclose(out_fd);
    $display("cycle %0d: %0d symbols in, %0d done, %0d beats out", cycle, symbols_in, symbols_done,
             beats_out);
    $display("simulation finished");
    $finish;
  end

endmodule
