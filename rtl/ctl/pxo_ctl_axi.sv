// Completion record write master

module pxo_ctl_axi
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sr_axi_busy,

    // Record at the head of the completion FIFO
    input  logic      retire_axi_valid,
    input  comp_rec_t retire_axi_record,
    output logic      axi_retire_done,

    // Ring registers
    input  logic      [AXI_ADDR_W-1:0] regs_ring_base,
    input  ring_idx_t                  regs_ring_size,
    input  ring_idx_t                  regs_ring_wptr,
    input  ring_idx_t                  regs_ring_rptr,
    output logic                       axi_regs_error,
    output logic      [AXI_ADDR_W-1:0] axi_regs_addr,
    output logic                       axi_idle,

    // AXI4 write master
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp
);

  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(REC_BEATS - 1);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0010;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned REC_ADDR_LSB = 6;
  localparam ring_idx_t RING_SIZE_MIN = 16'd2;

  typedef logic [REC_BEATS-1:0][AXI_DATA_W-1:0] record_beats_t;

  typedef enum logic [1:0] {
    AXI_IDLE = 2'd0,
    AXI_SEND = 2'd1,
    AXI_RESP = 2'd2
  } axi_state_e;

  axi_state_e                  state_q;
  logic                        awvalid_q;
  logic                        wvalid_q;
  logic                        wlast_q;
  logic                        bready_q;
  logic       [    BEAT_W-1:0] beat_q;
  logic       [AXI_ADDR_W-1:0] awaddr_q;
  logic       [AXI_DATA_W-1:0] wdata_q;

  // Test the ring for a free slot, a ring below two records is never written
  ring_idx_t                   wptr_inc;
  logic                        ring_full;
  logic                        issue;

  assign wptr_inc = (regs_ring_wptr + 1'b1 == regs_ring_size) ? '0 : regs_ring_wptr + 1'b1;
  assign ring_full = (wptr_inc == regs_ring_rptr) || (regs_ring_size < RING_SIZE_MIN);
  assign issue = (state_q == AXI_IDLE) && retire_axi_valid && !ring_full && !sr_axi_busy;

  // Track the address and data handshakes
  logic w_fire;
  logic aw_open;
  logic w_open;
  logic b_fire;

  assign w_fire  = wvalid_q && m_axi_wready;
  assign aw_open = awvalid_q && !m_axi_awready;
  assign w_open  = wvalid_q && !(m_axi_wready && wlast_q);
  assign b_fire  = bready_q && m_axi_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= AXI_IDLE;
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      bready_q  <= 1'b0;
    end else begin
      case (state_q)
        AXI_IDLE: begin
          if (issue) begin
            state_q   <= AXI_SEND;
            awvalid_q <= 1'b1;
            wvalid_q  <= 1'b1;
          end
        end
        AXI_SEND: begin
          awvalid_q <= aw_open;
          wvalid_q  <= w_open;
          if (!aw_open && !w_open) begin
            state_q  <= AXI_RESP;
            bready_q <= 1'b1;
          end
        end
        AXI_RESP: begin
          if (b_fire) begin
            state_q  <= AXI_IDLE;
            bready_q <= 1'b0;
          end
        end
        default: state_q <= AXI_IDLE;
      endcase
    end
  end

  // Address of the record slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaddr_q <= '0;
    end else if (issue) begin
      awaddr_q <= regs_ring_base + (AXI_ADDR_W'(regs_ring_wptr) << REC_ADDR_LSB);
    end
  end

  // Load each data beat from the record
  record_beats_t record_beats;
  logic [BEAT_W-1:0] beat_next;

  assign record_beats = record_beats_t'(retire_axi_record);
  assign beat_next = beat_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      wlast_q <= 1'b0;
      wdata_q <= '0;
    end else if (issue) begin
      beat_q  <= '0;
      wlast_q <= 1'b0;
      wdata_q <= record_beats[0];
    end else if (w_fire && !wlast_q) begin
      beat_q  <= beat_next;
      wlast_q <= beat_next == BEAT_LAST;
      wdata_q <= record_beats[beat_next];
    end
  end

  // Outputs
  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awid = '0;
  assign m_axi_awlen = 8'(REC_BEATS - 1);
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_wvalid = wvalid_q;
  assign m_axi_wdata = wdata_q;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = wlast_q;
  assign m_axi_bready = bready_q;

  assign axi_retire_done = b_fire;
  assign axi_regs_error = m_axi_bresp != RESP_OKAY;
  assign axi_regs_addr = awaddr_q;
  assign axi_idle = state_q == AXI_IDLE;

endmodule
