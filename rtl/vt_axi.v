// AXI4 read master for the walker, one 8-byte read per walk with ARID =
// walker context. The AR queue holds one read per context, takes its address
// from the walker's context register and presents the oldest read first. A
// queued read of a stale walk is dropped before it reaches AR.

module vt_axi (
    clk,
    rst_n,
    ptw_rd_vld,
    ptw_rd_id,
    ptw_rd_addr,
    ptw_rd_addr_all,
    ptw_rd_slot_all,
    ptw_rd_walk_all,
    ptw_rd_stale,
    axi_rd_rdy,
    axi_rd_queued,
    axi_rsp_vld,
    axi_rsp_id,
    axi_rsp_data,
    axi_rsp_err,
    ctx_kill,
    fe_walk_cancel,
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
  input [PA_W*WALKS-1:0] ptw_rd_addr_all;
  input [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  input [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  input [WALKS-1:0] ptw_rd_stale;
  output axi_rd_rdy;
  output [WALKS-1:0] axi_rd_queued;
  output axi_rsp_vld;
  output [AXI_ID_W-1:0] axi_rsp_id;
  output [PTE_W-1:0] axi_rsp_data;
  output axi_rsp_err;

  // kill and cancel
  input [SLOTS-1:0] ctx_kill;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;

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
  localparam AGE_PAIRS = (WALKS * (WALKS - 1)) >> 1;

  reg ar_valid;
  reg [AXI_ID_W-1:0] ar_id;
  reg [PA_W-1:0] ar_addr;

  reg [WALKS-1:0] queued;
  reg [AGE_PAIRS-1:0] queue_age;

  // The walker drops the read of a stale walk in the cycle of the kill or
  // cancel, so the queue works out the same stale bit from the inputs of
  // that cycle and holds the read back.
  reg [WALKS-1:0] queue_stale;

  always @(*) begin : find_stale
    integer id;
    for (id = 0; id < WALKS; id = id + 1) begin
      queue_stale[id] = ptw_rd_stale[id] || ctx_kill[ptw_rd_slot_all[id*SLOT_W+:SLOT_W]] ||
          fe_walk_cancel[ptw_rd_walk_all[id*WALK_W+:WALK_W]];
    end
  end

  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  wire take = ptw_rd_vld && axi_rd_rdy;
  wire [WALKS-1:0] take_hot = {{(WALKS - 1) {1'b0}}, take} << ptw_rd_id;
  wire [WALKS-1:0] queue_ready = queued & ~queue_stale;
  wire ar_free = !ar_valid || m_axi_arready;
  wire pop = ar_free && (|queue_ready);
  wire bypass = ar_free && !(|queue_ready) && take;
  wire push = take && !bypass;

  // Each context has one read at most, so its entry is always free.
  assign axi_rd_rdy = 1'b1;
  assign axi_rd_queued = queued;

  // Bit (i, j) with i < j of the age order is set when the read of context
  // i was queued before that of context j.
  wire [WALKS*WALKS-1:0] queue_older;
  wire [WALKS-1:0] queue_pick;
  wire [WALKS-1:0] push_hot = push ? take_hot : {WALKS{1'b0}};

  genvar row;
  genvar col;
  generate
    for (row = 0; row < WALKS; row = row + 1) begin : g_older_row
      for (col = 0; col < WALKS; col = col + 1) begin : g_older_col
        if (col < row) begin : g_below
          localparam integer PAIR = ((col * (2 * WALKS - col - 1)) >> 1) + row - col - 1;
          assign queue_older[col*WALKS+row] = queue_age[PAIR];
        end else if (col > row) begin : g_above
          localparam integer PAIR = ((row * (2 * WALKS - row - 1)) >> 1) + col - row - 1;
          assign queue_older[col*WALKS+row] = ~queue_age[PAIR];
        end else begin : g_self
          assign queue_older[col*WALKS+row] = 1'b0;
        end
      end
    end

    for (row = 0; row < WALKS; row = row + 1) begin : g_pick
      wire [WALKS-1:0] ahead;

      for (col = 0; col < WALKS; col = col + 1) begin : g_ahead
        assign ahead[col] = queue_ready[col] & queue_older[col*WALKS+row];
      end

      assign queue_pick[row] = queue_ready[row] & ~|ahead;
    end

    for (row = 0; row < WALKS; row = row + 1) begin : g_age_row
      for (col = row + 1; col < WALKS; col = col + 1) begin : g_age_col
        localparam integer PAIR = ((row * (2 * WALKS - row - 1)) >> 1) + col - row - 1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            queue_age[PAIR] <= 1'b0;
          end else if (push_hot[col]) begin
            queue_age[PAIR] <= 1'b1;
          end else if (push_hot[row]) begin
            queue_age[PAIR] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // oldest queued read
  reg [AXI_ID_W-1:0] pick_id;
  reg [PA_W-1:0] pick_addr;

  always @(*) begin : find_pick
    integer id;
    pick_id   = {AXI_ID_W{1'b0}};
    pick_addr = {PA_W{1'b0}};
    for (id = 0; id < WALKS; id = id + 1) begin
      pick_id   = pick_id | ({AXI_ID_W{queue_pick[id]}} & id[AXI_ID_W-1:0]);
      pick_addr = pick_addr | ({PA_W{queue_pick[id]}} & ptw_rd_addr_all[id*PA_W+:PA_W]);
    end
  end

  // A dropped read leaves the queue without reaching AR.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      queued   <= {WALKS{1'b0}};
    end else begin
      if (ar_free) begin
        ar_valid <= (|queue_ready) || take;
      end
      queued <= (queued & ~queue_stale & ~(pop ? queue_pick : {WALKS{1'b0}})) | push_hot;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      ar_id   <= pick_id;
      ar_addr <= pick_addr;
    end else if (bypass) begin
      ar_id   <= ptw_rd_id;
      ar_addr <= ptw_rd_addr;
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

  // PTE lane, from address bit 3 of the read, which the walker holds until
  // the R beat
  reg rsp_high;

  always @(*) begin : find_lane
    integer id;
    rsp_high = 1'b0;
    for (id = 0; id < WALKS; id = id + 1) begin
      if (m_axi_rid == id[AXI_ID_W-1:0]) begin
        rsp_high = ptw_rd_addr_all[id*PA_W+3];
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
