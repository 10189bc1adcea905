// Equalizer join and weight multiply

module tb_pxo_eq_mac;
  import pxo_pkg::*;
  import pxo_eq_pkg::*;

  localparam int unsigned MAX_CASES = 20000;
  localparam int unsigned CASE_FIELDS = 3 + 2 * N_ANT + 2 * N_LAYER * N_ANT;
  localparam longint unsigned TIMEOUT_CYCLES = 200000;

  logic                                          clk;
  logic                                          rst_n;
  logic                                          ctl_dp_clear;
  logic                                          tok_valid;
  eq_tok_t                                       tok;
  logic                                          tok_pop;
  logic                                          y_valid;
  re_vec_t                                       y;
  logic                                          w_valid;
  wset_t                                         wset;
  logic                                          mac_valid;
  eq_zside_t                                     mac_side;
  zcplx_t          [ITEM_LAYERS-1:0]             mac_z;
  logic                                          stats_re;
  logic                                          stats_end;
  inflight_idx_t                                 stats_idx;
  qam_e                                          stats_qam;
  logic            [            2:0]             stats_layers;
  logic            [      SAT_W-1:0]             stats_fft_sat;
  logic            [    N_LAYER-1:0][SINR_W-1:0] stats_sinr;
  eq_item_t                                      item;
  logic                                          item_valid;
  logic                                          unused_outputs;

  // Cases, driver and monitor state
  int                                            values         [    MAX_CASES] [CASE_FIELDS];
  int unsigned                                   case_count;
  int unsigned                                   gap_percent;
  int unsigned                                   sent;
  int unsigned                                   in_flight;
  int unsigned                                   items_out;
  longint unsigned                               cycle;
  int                                            out_fd;
  bit                                            drive_on;
  int                                            z_out          [2*ITEM_LAYERS];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pxo_eq_join u_join (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .issue_join_tok_valid(tok_valid),
      .issue_join_tok      (tok),
      .join_issue_tok_pop  (tok_pop),
      .reb_eq_rd_valid     (y_valid),
      .reb_eq_rd_data      (y),
      .mmse_eq_rd_valid    (w_valid),
      .mmse_eq_rd_wset     (wset),
      .join_stats_re       (stats_re),
      .join_stats_end      (stats_end),
      .join_stats_idx      (stats_idx),
      .join_stats_qam      (stats_qam),
      .join_stats_layers   (stats_layers),
      .join_stats_fft_sat  (stats_fft_sat),
      .join_stats_sinr     (stats_sinr),
      .join_mac_valid_s1   (item_valid),
      .join_mac_item_s1    (item)
  );

  pxo_eq_mac u_mac (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_dp_clear     (ctl_dp_clear),
      .join_mac_valid_s1(item_valid),
      .join_mac_item_s1 (item),
      .mac_rot_valid_s7 (mac_valid),
      .mac_rot_side_s7  (mac_side),
      .mac_rot_z_s7     (mac_z)
  );

  assign unused_outputs = ^{stats_re, stats_end, stats_idx, stats_qam, stats_layers, stats_fft_sat, stats_sinr, mac_side};

  // Read the case file
  task automatic read_cases(input string path);
    int    fd;
    int    code;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "eq_mac: cannot open case file %s", path);
    code = $fscanf(fd, "%s %d", kind, gap_percent);
    if (code != 2 || kind != "config") $fatal(1, "eq_mac: bad config line");
    case_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind != "re" && kind != "end") $fatal(1, "eq_mac: bad line kind %s", kind);
      if (case_count >= MAX_CASES) $fatal(1, "eq_mac: more than %0d cases", MAX_CASES);
      values[case_count][0] = (kind == "end") ? 1 : 0;
      for (int unsigned n = 1; n < CASE_FIELDS; n++) begin
        code = $fscanf(fd, "%d", values[case_count][n]);
        if (code != 1) $fatal(1, "eq_mac: bad case line %0d", case_count);
      end
      case_count++;
    end
    $fclose(fd);
  endtask

  // Build the token and read data of one case
  task automatic drive_case(input int unsigned index);
    int unsigned n;
    if (index >= MAX_CASES) $fatal(1, "eq_mac: case %0d out of range", index);
    tok = '0;
    tok.slot_end = values[index][0] != 0;
    tok.ctx.tag = 8'(index);
    tok.ctx.layers = 3'(N_LAYER);
    tok.sym_exp = exp_t'(values[index][1]);
    wset = '0;
    wset.w_exp = exp_t'(values[index][2]);
    n = 3;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      y[a].re = RE_W'(values[index][n]);
      y[a].im = RE_W'(values[index][n+1]);
      n += 2;
    end
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        wset.w[v][a].re = SAMPLE_W'(values[index][n]);
        wset.w[v][a].im = SAMPLE_W'(values[index][n+1]);
        n += 2;
      end
    end
    tok_valid = 1'b1;
    y_valid   = !tok.slot_end;
    w_valid   = !tok.slot_end;
  endtask

  // Push one case at a time within the join's four tokens, with random gaps
  always @(negedge clk) begin
    tok_valid = 1'b0;
    y_valid   = 1'b0;
    w_valid   = 1'b0;
    if (!rst_n) begin
      sent = 0;
    end else if (drive_on && sent < case_count && in_flight < DATA_DEPTH && ($urandom_range(
            99
        ) >= gap_percent)) begin
      drive_case(sent);
      sent++;
    end
  end

  // Count tokens and write every item with its cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      in_flight <= 0;
      items_out <= 0;
    end else begin
      cycle <= cycle + 1;
      in_flight <= in_flight + (tok_valid ? 1 : 0) - (tok_pop ? 1 : 0);
      if (tok_pop) begin
        $fdisplay(out_fd, "pop %0d", cycle);
      end
      if (mac_valid) begin
        for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
          z_out[2*l]   = int'(mac_z[l].re);
          z_out[2*l+1] = int'(mac_z[l].im);
        end
        $fdisplay(out_fd, "item %0d %0d %0d %0d %0d %0d %0d %0d", cycle, mac_side.lside.tag,
                  mac_side.lside.slot_end, mac_side.lside.hi, z_out[0], z_out[1], z_out[2],
                  z_out[3]);
        items_out <= items_out + 1;
      end
    end
  end

  initial begin
    string cases_path;
    string out_path;
    if (!$value$plusargs("cases=%s", cases_path)) $fatal(1, "eq_mac: +cases= names the cases");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "eq_mac: +out= names the output");
    read_cases(cases_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "eq_mac: cannot open %s", out_path);
    $display("eq_mac: %0d cases, %0d%% gaps", case_count, gap_percent);

    // Reset, then run until the pipeline is empty
    ctl_dp_clear = 1'b0;
    drive_on = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Start one edge after reset, when the FIFOs accept
    @(negedge clk);
    drive_on = 1'b1;
    while (!(sent == case_count && in_flight == 0) && cycle < TIMEOUT_CYCLES) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (cycle >= TIMEOUT_CYCLES) $fatal(1, "eq_mac: watchdog after %0d cycles", cycle);
    $fclose(out_fd);
    $display("eq_mac: %0d cases sent, %0d items written", sent, items_out);
    $finish;
  end

endmodule
