// AXI4 read master for the walker, one 8-byte read per walk with ARID = walk index

module vt_axi (
    clk,
    rst_n,
    ptw_rd_vld,
    ptw_rd_id,
    ptw_rd_addr,
    axi_rd_rdy,
    axi_rsp_vld,
    axi_rsp_id,
    axi_rsp_data,
    axi_rsp_err,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    axi_ev_read
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // walker side
  input ptw_rd_vld;
  input [AXI_ID_W-1:0] ptw_rd_id;
  input [PA_W-1:0] ptw_rd_addr;
  output axi_rd_rdy;
  output axi_rsp_vld;
  output [AXI_ID_W-1:0] axi_rsp_id;
  output [PTE_W-1:0] axi_rsp_data;
  output axi_rsp_err;

  // AXI4 read address channel
  output m_axi_arvalid;
  input m_axi_arready;
  output [AXI_ID_W-1:0] m_axi_arid;
  output [PA_W-1:0] m_axi_araddr;
  output [8-1:0] m_axi_arlen;
  output [3-1:0] m_axi_arsize;
  output [2-1:0] m_axi_arburst;
  output m_axi_arlock;
  output [4-1:0] m_axi_arcache;
  output [3-1:0] m_axi_arprot;

  // AXI4 read data channel
  input m_axi_rvalid;
  output m_axi_rready;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [2-1:0] m_axi_rresp;
  input m_axi_rlast;

  // events
  output axi_ev_read;

  // AR queue
  localparam QCNT_W = $clog2(WALKS + 1);
  localparam [QCNT_W-1:0] QUEUE_FULL = WALKS;
  localparam [AXI_ID_W-1:0] LAST_ENTRY = WALKS - 1;

  reg ar_valid;
  reg [AXI_ID_W-1:0] ar_id;
  reg [PA_W-1:0] ar_addr;

  reg [AXI_ID_W-1:0] queue_walk[0:WALKS-1];
  reg [PA_W-1:0] queue_addr[0:WALKS-1];
  reg [AXI_ID_W-1:0] queue_head;
  reg [AXI_ID_W-1:0] queue_tail;
  reg [QCNT_W-1:0] queue_count;

  reg [WALKS-1:0] lane_high;

  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  wire take = ptw_rd_vld && axi_rd_rdy;
  wire ar_free = !ar_valid || m_axi_arready;
  wire queue_empty = (queue_count == {QCNT_W{1'b0}});
  wire pop = ar_free && !queue_empty;
  wire bypass = ar_free && queue_empty && take;
  wire push = take && !bypass;

  assign axi_rd_rdy = (queue_count != QUEUE_FULL);

  function automatic [AXI_ID_W-1:0] wrap_next;
    input [AXI_ID_W-1:0] ptr;
    begin
      wrap_next = (ptr == LAST_ENTRY) ? {AXI_ID_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      queue_head <= {AXI_ID_W{1'b0}};
      queue_tail <= {AXI_ID_W{1'b0}};
      queue_count <= {QCNT_W{1'b0}};
    end else begin
      if (ar_free) begin
        ar_valid <= !queue_empty || take;
      end
      if (pop) begin
        queue_head <= wrap_next(queue_head);
      end
      if (push) begin
        queue_tail <= wrap_next(queue_tail);
      end
      if (push && !pop) begin
        queue_count <= queue_count + 1'b1;
      end else if (pop && !push) begin
        queue_count <= queue_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      ar_id   <= queue_walk[queue_head];
      ar_addr <= queue_addr[queue_head];
    end else if (bypass) begin
      ar_id   <= ptw_rd_id;
      ar_addr <= ptw_rd_addr;
    end
    if (push) begin
      queue_walk[queue_tail] <= ptw_rd_id;
      queue_addr[queue_tail] <= ptw_rd_addr;
    end
  end

  // AR channel
  assign m_axi_arvalid = ar_valid;
  assign m_axi_arid = ar_id;
  assign m_axi_araddr = ar_addr;
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd3;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b001;
  assign axi_ev_read = m_axi_arvalid && m_axi_arready;

  // PTE lane per walk
  always @(posedge clk) begin
    if (take) begin
      lane_high[ptw_rd_id] <= ptw_rd_addr[3];
    end
  end

  reg rsp_high;

  always @(*) begin : find_lane
    integer walk;
    rsp_high = 1'b0;
    for (walk = 0; walk < WALKS; walk = walk + 1) begin
      if (m_axi_rid == walk[AXI_ID_W-1:0]) begin
        rsp_high = lane_high[walk];
      end
    end
  end

  // R channel
  assign m_axi_rready = 1'b1;
  assign axi_rsp_vld  = m_axi_rvalid;
  assign axi_rsp_id   = m_axi_rid;
  assign axi_rsp_data = rsp_high ? m_axi_rdata[2*PTE_W-1:PTE_W] : m_axi_rdata[PTE_W-1:0];
  assign axi_rsp_err  = (m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR);

  /* verilator lint_off UNUSEDSIGNAL */  // RLAST comes with every single beat, the checker verifies it
  wire unused_rlast = m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
