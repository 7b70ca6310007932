// Formal top for the AXI4 read master

module vt_axi_formal (
    clk,
    rst_n,
    ptw_rd_vld,
    ptw_rd_id,
    ptw_rd_addr,
    ptw_rd_addr_all,
    ptw_rd_slot_all,
    ptw_rd_walk_all,
    ptw_rd_stale,
    ctx_kill,
    fe_walk_cancel,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast
);

  `include "vt_defs.vh"

  input clk;
  input rst_n;
  input ptw_rd_vld;
  input [AXI_ID_W-1:0] ptw_rd_id;
  input [PA_W-1:0] ptw_rd_addr;
  input [PA_W*WALKS-1:0] ptw_rd_addr_all;
  input [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  input [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  input [WALKS-1:0] ptw_rd_stale;
  input [SLOTS-1:0] ctx_kill;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  input m_axi_arready;
  input m_axi_rvalid;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [2-1:0] m_axi_rresp;
  input m_axi_rlast;

  wire axi_rd_rdy;
  wire [WALKS-1:0] axi_rd_queued;
  wire axi_rsp_vld;
  wire [AXI_ID_W-1:0] axi_rsp_id;
  wire [PTE_W-1:0] axi_rsp_data;
  wire axi_rsp_err;
  wire m_axi_arvalid;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [8-1:0] m_axi_arlen;
  wire [3-1:0] m_axi_arsize;
  wire [2-1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [4-1:0] m_axi_arcache;
  wire [3-1:0] m_axi_arprot;
  wire m_axi_rready;
  wire axi_ev_read;

  vt_axi #(
      .DEDUP(DEDUP),
      .HYP(HYP),
      .SETS(SETS),
      .WAYS(WAYS),
      .SP_ENTRIES(SP_ENTRIES),
      .SLOTS(SLOTS),
      .WALKS(WALKS),
      .GTLB_ENTRIES(GTLB_ENTRIES),
      .NLC_ENTRIES(NLC_ENTRIES),
      .ID_W(ID_W)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .ptw_rd_vld(ptw_rd_vld),
      .ptw_rd_id(ptw_rd_id),
      .ptw_rd_addr(ptw_rd_addr),
      .ptw_rd_addr_all(ptw_rd_addr_all),
      .ptw_rd_slot_all(ptw_rd_slot_all),
      .ptw_rd_walk_all(ptw_rd_walk_all),
      .ptw_rd_stale(ptw_rd_stale),
      .axi_rd_rdy(axi_rd_rdy),
      .axi_rd_queued(axi_rd_queued),
      .axi_rsp_vld(axi_rsp_vld),
      .axi_rsp_id(axi_rsp_id),
      .axi_rsp_data(axi_rsp_data),
      .axi_rsp_err(axi_rsp_err),
      .ctx_kill(ctx_kill),
      .fe_walk_cancel(fe_walk_cancel),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .axi_ev_read(axi_ev_read)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  // Per walk, a read is queued from its take to its AR handshake or its
  // drop, and outstanding from the handshake to its R beat. A dropped read
  // stays dropped until the next take of its walk.
  wire take = ptw_rd_vld && axi_rd_rdy;
  wire ar_hs = m_axi_arvalid && m_axi_arready;

  reg [WALKS-1:0] queued_q;
  reg [WALKS-1:0] outstanding_q;
  reg [WALKS-1:0] dropped_q;
  reg [WALKS*PA_W-1:0] addr_q;

  // The walker drops a walk whose read waits in the queue, not on AR, in a
  // cycle in which the walk is stale.
  reg [WALKS-1:0] on_ar;
  reg [WALKS-1:0] stale;
  reg [WALKS-1:0] drop;

  integer w;

  always @* begin
    for (w = 0; w < WALKS; w = w + 1) begin
      on_ar[w] = m_axi_arvalid && m_axi_arid == w;
      stale[w] = ptw_rd_stale[w] || ctx_kill[ptw_rd_slot_all[w*SLOT_W+:SLOT_W]] ||
          fe_walk_cancel[ptw_rd_walk_all[w*WALK_W+:WALK_W]];
      drop[w] = queued_q[w] && !on_ar[w] && stale[w];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= {WALKS{1'b0}};
      outstanding_q <= {WALKS{1'b0}};
      dropped_q <= {WALKS{1'b0}};
    end else begin
      for (w = 0; w < WALKS; w = w + 1) begin
        if (m_axi_rvalid && m_axi_rid == w) outstanding_q[w] <= 1'b0;
        if (ar_hs && m_axi_arid == w) begin
          queued_q[w] <= 1'b0;
          outstanding_q[w] <= 1'b1;
        end
        if (drop[w]) begin
          queued_q[w]  <= 1'b0;
          dropped_q[w] <= 1'b1;
        end
        if (take && ptw_rd_id == w) begin
          queued_q[w]  <= 1'b1;
          dropped_q[w] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < WALKS; w = w + 1) begin
      if (take && ptw_rd_id == w) addr_q[w*PA_W+:PA_W] <= ptw_rd_addr;
    end
  end

  reg [PA_W-1:0] ar_addr;
  reg [PA_W-1:0] rsp_addr;

  always @* begin
    ar_addr  = {PA_W{1'b0}};
    rsp_addr = {PA_W{1'b0}};
    for (w = 0; w < WALKS; w = w + 1) begin
      if (m_axi_arid == w) ar_addr = addr_q[w*PA_W+:PA_W];
      if (m_axi_rid == w) rsp_addr = addr_q[w*PA_W+:PA_W];
    end
  end

  // The walker asks for a walk's next read no earlier than the R beat of
  // the last one or its drop, and holds the read's address in its context
  // register from the cycle after the take until then. The slave answers
  // only reads it has taken.
  wire walk_open = !queued_q[ptw_rd_id] &&
      (!outstanding_q[ptw_rd_id] || (m_axi_rvalid && m_axi_rid == ptw_rd_id));

  // Addresses are opaque to the queue, so four low bits are enough.
  always @* begin
    assume (ptw_rd_addr < 16);
    if (ptw_rd_vld) assume (ptw_rd_id < WALKS && walk_open);
    if (m_axi_rvalid) assume (m_axi_rid < WALKS && outstanding_q[m_axi_rid]);
    for (w = 0; w < WALKS; w = w + 1) begin
      if (queued_q[w] || outstanding_q[w])
        assume (ptw_rd_addr_all[w*PA_W+:PA_W] == addr_q[w*PA_W+:PA_W]);
    end
  end

  // the PTE lane of a beat
  wire [PTE_W-1:0] rsp_pte = rsp_addr[3] ? m_axi_rdata[2*PTE_W-1:PTE_W] : m_axi_rdata[PTE_W-1:0];

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_per_id : assert (!ar_hs || !outstanding_q[m_axi_arid]);
      a_ar_pending : assert (queued_q == {WALKS{1'b0}} || m_axi_arvalid);
      a_ar_queued : assert (!m_axi_arvalid || (m_axi_arid < WALKS && queued_q[m_axi_arid]));
      a_ar_addr : assert (!m_axi_arvalid || m_axi_araddr == ar_addr);
      a_room : assert (!ptw_rd_vld || axi_rd_rdy);
      a_rsp_lane : assert (!axi_rsp_vld || (axi_rsp_id == m_axi_rid && axi_rsp_data == rsp_pte));
      a_queued_ports : assert (axi_rd_queued == (queued_q & ~on_ar));
      a_drop_never_presented : assert (!m_axi_arvalid || !dropped_q[m_axi_arid]);
    end
  end

endmodule
