// AXI4 write slave for the completion ring

module pxo_tb_axi_mem
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [AXI_ID_W-1:0]   awid,
    input  logic [7:0]            awlen,
    input  logic [2:0]            awsize,
    input  logic [1:0]            awburst,
    input  logic                  awlock,
    input  logic [3:0]            awcache,
    input  logic [2:0]            awprot,
    input  logic [3:0]            awqos,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [AXI_ID_W-1:0]   bid,
    output logic [1:0]            bresp
);

  // Settings written by the test
  int unsigned aw_delay;
  int unsigned w_delay;
  int unsigned b_delay;
  int unsigned random_max;
  int unsigned seed;
  int unsigned seed_requests;
  bit          hold_aw;
  bit          hold_w;
  bit          hold_b;
  int          w_stall_beat;
  logic [1:0]  resp_map[int unsigned];

  // Completed bursts, in response order, and the memory they wrote
  rec_burst_t  bursts[$];
  logic [31:0] memory[logic [31:0]];
  int unsigned aw_count;
  int unsigned b_count;
  longint      cycle;

  // Channel state owned by the clocked block
  logic [31:0]       aw_queue[$];
  logic [AXI_ID_W-1:0] id_queue[$];
  logic [AXI_DATA_W-1:0] w_queue[$];
  int unsigned       w_beat;
  int unsigned       aw_wait;
  int unsigned       w_wait;
  int unsigned       b_wait;
  int unsigned       aw_need;
  int unsigned       w_need;
  int unsigned       b_need;
  bit                b_busy;
  logic [31:0]       b_addr;
  logic [1:0]        b_resp;
  int unsigned       outstanding;
  int unsigned       rand_state;
  int unsigned       seed_seen;
  logic              awvalid_q;
  logic              awready_q;
  logic [71:0]       aw_payload_q;
  logic              wvalid_q;
  logic              wready_q;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_payload_q;
  logic [AXI_DATA_W-1:0] b_beats[REC_BEATS];

  initial begin
    aw_delay = 0;
    w_delay = 0;
    b_delay = 0;
    random_max = 0;
    seed = 1;
    seed_requests = 0;
    seed_seen = 0;
    hold_aw = 1'b0;
    hold_w = 1'b0;
    hold_b = 1'b0;
    w_stall_beat = -1;
    aw_count = 0;
    b_count = 0;
    cycle = 0;
    rand_state = 1;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    clear_state();
  end

  function automatic void clear_state();
    aw_queue.delete();
    id_queue.delete();
    w_queue.delete();
    w_beat = 0;
    aw_wait = 0;
    w_wait = 0;
    b_wait = 0;
    aw_need = 0;
    w_need = 0;
    b_need = 0;
    b_busy = 1'b0;
    b_addr = '0;
    b_resp = '0;
    outstanding = 0;
    awvalid_q = 1'b0;
    awready_q = 1'b0;
    aw_payload_q = '0;
    wvalid_q = 1'b0;
    wready_q = 1'b0;
    w_payload_q = '0;
  endfunction

  function automatic int unsigned pick_delay(input int unsigned fixed);
    if (random_max == 0) begin
      return fixed;
    end
    return fixed + rand_below(rand_state, random_max + 1);
  endfunction

  function automatic logic [71:0] aw_payload();
    return {awaddr, awid, awlen, awsize, awburst, awlock, awcache, awprot, awqos, 3'd0};
  endfunction

  // Check the fixed address attributes of a record burst
  function automatic void check_aw();
    if (awid != '0 || awlen != 8'd3 || awsize != 3'd4 || awburst != 2'b01 || awlock != 1'b0 ||
        awcache != 4'b0010 || awprot != 3'b000 || awqos != 4'd0) begin
      $fatal(1, "FAIL axi: address attributes id %0d len %0d size %0d burst %0d lock %0d %s",
             awid, awlen, awsize, awburst, awlock,
             $sformatf("cache %04b prot %03b qos %0d", awcache, awprot, awqos));
    end
    if (awaddr[5:0] != 6'd0) begin
      $fatal(1, "FAIL axi: address %08h is not 64-byte aligned", awaddr);
    end
  endfunction

  // Accept, check and respond on every rising edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= '0;
      bid <= '0;
    end else begin
      cycle = cycle + 1;
      if (seed_seen != seed_requests) begin
        seed_seen = seed_requests;
        rand_state = seed;
      end

      // Check that a waiting transfer stays put
      if (awvalid_q && !awready_q && (!awvalid || aw_payload() != aw_payload_q)) begin
        $fatal(1, "FAIL axi: awvalid or address changed before awready");
      end
      if (wvalid_q && !wready_q && (!wvalid || {wlast, wstrb, wdata} != w_payload_q)) begin
        $fatal(1, "FAIL axi: wvalid or write data changed before wready");
      end
      if ($isunknown({awvalid, wvalid, bready})) begin
        $fatal(1, "FAIL axi: unknown valid or ready out of reset");
      end

      // Take an address
      if (awvalid && awready) begin
        check_aw();
        if (outstanding != 0) begin
          $fatal(1, "FAIL axi: second burst at %08h while one is outstanding", awaddr);
        end
        outstanding++;
        aw_queue.push_back(awaddr);
        id_queue.push_back(awid);
        aw_count++;
        aw_wait = 0;
        aw_need = pick_delay(aw_delay);
      end else if (awvalid) begin
        aw_wait++;
      end

      // Take a data beat
      if (wvalid && wready) begin
        if (wstrb != '1) begin
          $fatal(1, "FAIL axi: write strobes %04h are not all ones", wstrb);
        end
        if (wlast != (w_beat == REC_BEATS - 1)) begin
          $fatal(1, "FAIL axi: wlast %0d on beat %0d of a %0d-beat burst", wlast, w_beat,
                 REC_BEATS);
        end
        if (w_queue.size() >= REC_BEATS || b_busy) begin
          $fatal(1, "FAIL axi: write data of a second burst before the response of the first");
        end
        w_queue.push_back(wdata);
        w_beat = (w_beat + 1) % REC_BEATS;
        w_wait = 0;
        w_need = pick_delay(w_delay);
      end else if (wvalid) begin
        w_wait++;
      end

      // Finish a response
      if (bvalid && bready) begin
        rec_burst_t burst;
        burst.addr = b_addr;
        for (int k = 0; k < REC_WORDS; k++) begin
          burst.words[k] = b_beats[k/4][(k%4)*32+:32];
          memory[b_addr+32'(4*k)] = burst.words[k];
        end
        burst.resp = b_resp;
        burst.cycle = cycle;
        bursts.push_back(burst);
        b_count++;
        b_busy = 1'b0;
        outstanding--;
      end

      // Start a response once address and four beats are in
      if (!b_busy && aw_queue.size() != 0 && w_queue.size() == REC_BEATS) begin
        b_busy = 1'b1;
        b_addr = aw_queue.pop_front();
        bid <= id_queue.pop_front();
        for (int b = 0; b < REC_BEATS; b++) begin
          b_beats[b] = w_queue.pop_front();
        end
        b_resp = resp_map.exists(b_count) ? resp_map[b_count] : RESP_OKAY;
        b_wait = 0;
        b_need = pick_delay(b_delay);
      end else if (b_busy && !bvalid) begin
        b_wait++;
      end

      // Drive the readies and the response for the next cycle
      awready <= !hold_aw && (aw_wait >= aw_need);
      wready <= !hold_w && (w_wait >= w_need) &&
          !(w_stall_beat >= 0 && int'(w_beat) == w_stall_beat);
      bvalid <= b_busy && !hold_b && (b_wait >= b_need) && !(bvalid && bready);
      bresp <= b_resp;

      awvalid_q = awvalid;
      awready_q = awready;
      aw_payload_q = aw_payload();
      wvalid_q = wvalid;
      wready_q = wready;
      w_payload_q = {wlast, wstrb, wdata};
    end
  end

  // Random extra delays of up to max cycles on every channel
  task automatic set_random(input int unsigned max, input int unsigned new_seed);
    random_max = max;
    seed = new_seed;
    seed_requests++;
  endtask

  // A burst is open from its first transfer to its response
  function automatic bit burst_open();
    return outstanding != 0 || w_queue.size() != 0 || b_busy;
  endfunction

  function automatic int unsigned beats_waiting();
    return w_queue.size();
  endfunction

endmodule
