// Antenna sample source

module pxo_tb_ant_bfm
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
(
    input  logic                    clk,
    output logic [N_ANT-1:0]        tvalid,
    input  logic [N_ANT-1:0]        tready,
    output logic [N_ANT-1:0][31:0]  tdata
);

  localparam longint SKEW_DEPTH = 16;

  // Settings written by the test
  int unsigned pace;
  int unsigned lag[N_ANT];
  int unsigned noise_amplitude;
  int unsigned noise_seed;
  bit          use_file;
  logic [31:0] file_words[$];
  longint      file_vectors;
  longint      replay_vectors;

  // Requests from the test, counted so that only the clocked block changes the state
  int unsigned start_requests;
  longint      start_line;
  int unsigned stop_requests;
  int unsigned hold_requests[N_ANT];
  int unsigned hold_clocks[N_ANT];

  // State owned by the clocked block
  int unsigned start_seen;
  int unsigned stop_seen;
  int unsigned hold_seen[N_ANT];
  int unsigned hold_left[N_ANT];
  bit          catch_up[N_ANT];
  longint      hold_lag[N_ANT];
  bit          lag_taken[N_ANT];
  int unsigned space_left[N_ANT];
  bit          running;
  int unsigned pace_count;
  longint      due;
  longint      base;
  longint      sent[N_ANT];
  longint      total[N_ANT];
  longint      skew_drops[N_ANT];
  logic [N_ANT-1:0] pending;

  initial begin
    pace = 3;
    noise_amplitude = 2000;
    noise_seed = 1;
    use_file = 1'b0;
    file_vectors = 0;
    replay_vectors = 0;
    start_requests = 0;
    start_line = -1;
    stop_requests = 0;
    start_seen = 0;
    stop_seen = 0;
    running = 1'b0;
    pace_count = 0;
    due = 0;
    base = 0;
    pending = '0;
    tvalid = '0;
    tdata = '0;
    for (int p = 0; p < N_ANT; p++) begin
      lag[p] = 0;
      hold_requests[p] = 0;
      hold_clocks[p] = 0;
      hold_seen[p] = 0;
      hold_left[p] = 0;
      catch_up[p] = 1'b0;
      hold_lag[p] = 0;
      lag_taken[p] = 1'b0;
      space_left[p] = 0;
      sent[p] = 0;
      total[p] = 0;
      skew_drops[p] = 0;
    end
  end

  // Hash a sample index into a bounded signed value
  function automatic logic [15:0] noise_value(input longint index, input int unsigned port,
                                              input int unsigned part);
    int unsigned state;
    int unsigned span;
    int          value;
    state = noise_seed ^ (32'(index) * 32'h9E37_79B1) ^ (port * 32'h85EB_CA6B) ^
        (part * 32'hC2B2_AE35) ^ 32'(index >> 32);
    void'(rand_next(state));
    void'(rand_next(state));
    span = 2 * noise_amplitude + 1;
    value = int'(rand_next(state) % span) - int'(noise_amplitude);
    return 16'(value);
  endfunction

  function automatic logic [31:0] sample(input longint index, input int unsigned port);
    int position;
    if (use_file) begin
      if (index >= stream_vectors()) begin
        return '0;
      end
      position = int'(index % file_vectors) * N_ANT + int'(port);
      return file_words[position];
    end
    return {noise_value(index, port, 1), noise_value(index, port, 0)};
  endfunction

  // Vectors of the whole stream, the file repeated when a replay is set
  function automatic longint stream_vectors();
    return (replay_vectors > 0) ? replay_vectors : file_vectors;
  endfunction

  function automatic longint limit();
    return use_file ? stream_vectors() - base : 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // Offer, account and pace on every rising edge
  always @(posedge clk) begin
    bit     waiting;
    longint slowest;
    for (int p = 0; p < N_ANT; p++) begin
      if (tvalid[p] && tready[p]) begin
        sent[p] = sent[p] + 1;
        total[p] = total[p] + 1;
        pending[p] = 1'b0;
      end
    end

    // Count the samples that the skew rule discards
    // Sample n accepted in a cycle is discarded when n is at least the slowest port's count,
    // the samples accepted in the same cycle included, plus the skew depth.
    slowest = sent[0];
    for (int p = 1; p < N_ANT; p++) begin
      if (sent[p] < slowest) begin
        slowest = sent[p];
      end
    end
    for (int p = 0; p < N_ANT; p++) begin
      if (running && tvalid[p] && tready[p] && sent[p] - 1 >= slowest + SKEW_DEPTH) begin
        skew_drops[p] = skew_drops[p] + 1;
      end
    end

    if (stop_seen != stop_requests) begin
      stop_seen = stop_requests;
      running = 1'b0;
    end
    if (start_seen != start_requests) begin
      longint next_line;
      start_seen = start_requests;
      next_line = base;
      for (int p = 0; p < N_ANT; p++) begin
        if (base + sent[p] > next_line) begin
          next_line = base + sent[p];
        end
        sent[p] = 0;
        skew_drops[p] = 0;
      end
      base = (start_line >= 0) ? start_line : next_line;
      due = 0;
      pace_count = 0;
      running = 1'b1;
    end

    // Every port waits while a held port catches up
    for (int p = 0; p < N_ANT; p++) begin
      if (catch_up[p] && sent[p] + lag[p] >= due) begin
        catch_up[p] = 1'b0;
      end
    end
    waiting = 1'b0;
    for (int p = 0; p < N_ANT; p++) begin
      waiting |= catch_up[p];
    end
    if (running && !waiting) begin
      pace_count = pace_count + 1;
      if (pace_count >= pace) begin
        pace_count = 0;
        if (due < limit()) begin
          due = due + 1;
        end
      end
    end

    for (int p = 0; p < N_ANT; p++) begin
      if (hold_seen[p] != hold_requests[p]) begin
        hold_seen[p] = hold_requests[p];
        hold_left[p] = hold_clocks[p];
      end else if (hold_left[p] != 0) begin
        hold_left[p] = hold_left[p] - 1;
        catch_up[p] = (hold_left[p] == 0);
      end
      if (space_left[p] != 0) begin
        space_left[p] = space_left[p] - 1;
      end

      // Keep an offered sample until it is taken, and catch up at the pace
      if (!pending[p] && running && hold_left[p] == 0 && space_left[p] == 0 &&
          sent[p] + lag[p] < due) begin
        pending[p] = 1'b1;
        tdata[p] <= sample(base + sent[p], p);
        space_left[p] = catch_up[p] ? pace - 1 : 0;
      end
    end
    tvalid <= pending;

    // Track how far the other ports run ahead of a held port, in accepted samples
    // An offered sample counts only once its handshake is seen, because sample n is the n-th
    // accepted transfer, so the largest lead is taken on every edge of the hold and catch-up.
    for (int p = 0; p < N_ANT; p++) begin
      if (hold_left[p] != 0 || catch_up[p]) begin
        if (!lag_taken[p]) begin
          hold_lag[p] = 0;
        end
        for (int q = 0; q < N_ANT; q++) begin
          if (sent[q] - sent[p] > hold_lag[p]) begin
            hold_lag[p] = sent[q] - sent[p];
          end
        end
      end
      lag_taken[p] = (hold_left[p] != 0 || catch_up[p]);
    end
  end

  // Load a waveform file of four hexadecimal words per line
  task automatic load_file(input string path);
    int          fd;
    string       line;
    logic [31:0] words[N_ANT];
    int          fields;
    file_words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL antenna: cannot open %s", path);
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      fields = $sscanf(line, "%h %h %h %h", words[0], words[1], words[2], words[3]);
      if (fields != N_ANT) begin
        $fatal(1, "FAIL antenna: bad line in %s: %s", path, line);
      end
      for (int p = 0; p < N_ANT; p++) begin
        file_words.push_back(words[p]);
      end
    end
    $fclose(fd);
    use_file = 1'b1;
    replay_vectors = 0;
    file_vectors = file_words.size() / N_ANT;
    $display("antenna: %0d vectors from %s", file_vectors, path);
  endtask

  // Send the file cyclically until the given number of vectors has gone out
  task automatic replay(input longint vectors);
    if (!use_file || file_vectors == 0) begin
      $fatal(1, "FAIL antenna: replay without a waveform file");
    end
    replay_vectors = vectors;
    $display("antenna: file of %0d vectors replayed to %0d vectors", file_vectors, vectors);
  endtask

  task automatic use_noise(input int unsigned amplitude, input int unsigned seed);
    use_file = 1'b0;
    noise_amplitude = amplitude;
    noise_seed = seed;
  endtask

  task automatic set_pace(input int unsigned clocks);
    if (clocks < 3) begin
      $fatal(1, "FAIL antenna: pace %0d is below 3 clocks per vector", clocks);
    end
    pace = clocks;
  endtask

  // Start counting samples from zero, as the datapath does at enable
  task automatic start();
    start_line = -1;
    start_requests++;
    @(posedge clk);
    #1ps;
  endtask

  // Start from a given line of the waveform
  task automatic start_at(input longint line);
    start_line = line;
    start_requests++;
    @(posedge clk);
    #1ps;
  endtask

  task automatic stop();
    stop_requests++;
    @(posedge clk);
    #1ps;
  endtask

  task automatic hold(input int unsigned port, input int unsigned vectors);
    hold_clocks[port] = vectors * pace;
    hold_requests[port]++;
  endtask

  function automatic longint accepted_min();
    longint value;
    value = sent[0];
    for (int p = 1; p < N_ANT; p++) begin
      if (sent[p] < value) begin
        value = sent[p];
      end
    end
    return value;
  endfunction

  task automatic wait_vectors(input longint count);
    while (accepted_min() < count) begin
      @(posedge clk);
    end
    #1ps;
  endtask

  function automatic bit finished();
    return use_file && accepted_min() >= stream_vectors() - base;
  endfunction

endmodule
