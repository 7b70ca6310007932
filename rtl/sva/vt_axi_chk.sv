// Bound checker for the AXI4 read master

module vt_axi_chk (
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
  input axi_rd_rdy;
  input [WALKS-1:0] axi_rd_queued;
  input axi_rsp_vld;
  input [AXI_ID_W-1:0] axi_rsp_id;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;

  // kill and cancel
  input [SLOTS-1:0] ctx_kill;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;

  // AXI4 read address channel
  input m_axi_arvalid;
  input m_axi_arready;
  input [AXI_ID_W-1:0] m_axi_arid;
  input [PA_W-1:0] m_axi_araddr;
  input [8-1:0] m_axi_arlen;
  input [3-1:0] m_axi_arsize;
  input [2-1:0] m_axi_arburst;
  input m_axi_arlock;
  input [4-1:0] m_axi_arcache;
  input [3-1:0] m_axi_arprot;

  // AXI4 read data channel
  input m_axi_rvalid;
  input m_axi_rready;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [2-1:0] m_axi_rresp;
  input m_axi_rlast;

  // events
  input axi_ev_read;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  // Per context, a read is held from its take to its R beat or its drop,
  // outstanding from its AR handshake to its R beat, and dropped from its
  // drop to the next take.
  reg [WALKS-1:0] outstanding;
  reg [WALKS-1:0] held;
  reg [WALKS-1:0] dropped;
  reg [PA_W-1:0] taken_addr[0:WALKS-1];
  integer walk;

  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire take = ptw_rd_vld && axi_rd_rdy;
  logic [WALKS-1:0] drop_now;
  always_comb begin
    for (int id = 0; id < WALKS; id++) begin
      drop_now[id] = axi_rd_queued[id] && (ptw_rd_stale[id] ||
          ctx_kill[ptw_rd_slot_all[id*SLOT_W+:SLOT_W]] ||
          fe_walk_cancel[ptw_rd_walk_all[id*WALK_W+:WALK_W]]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      held <= '0;
      dropped <= '0;
    end else begin
      for (walk = 0; walk < WALKS; walk = walk + 1) begin
        if (ar_hs && m_axi_arid == walk) begin
          outstanding[walk] <= 1'b1;
        end
        if (m_axi_rvalid && m_axi_rid == walk) begin
          outstanding[walk] <= 1'b0;
          held[walk] <= 1'b0;
        end
        if (drop_now[walk]) begin
          held[walk] <= 1'b0;
          dropped[walk] <= 1'b1;
        end
        if (take && ptw_rd_id == walk) begin
          held[walk] <= 1'b1;
          dropped[walk] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (walk = 0; walk < WALKS; walk = walk + 1) begin
      if (take && ptw_rd_id == walk) taken_addr[walk] <= ptw_rd_addr;
    end
  end

  logic [WALKS-1:0] addr_kept;
  always_comb begin
    for (int id = 0; id < WALKS; id++) begin
      addr_kept[id] = !held[id] || ptw_rd_addr_all[id*PA_W+:PA_W] == taken_addr[id];
    end
  end

  // AR stability
  p_ar_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ) && $stable(
      m_axi_arlock
  ) && $stable(
      m_axi_arcache
  ) && $stable(
      m_axi_arprot
  ));
  // every read on AR is held, with its own address
  p_ar_held :
  assert property (@(posedge clk) disable iff (!check_on)
      m_axi_arvalid |-> m_axi_arid < WALKS && held[m_axi_arid] &&
      m_axi_araddr == taken_addr[m_axi_arid]);
  p_ar_fields :
  assert property (@(posedge clk) disable iff (!check_on)
      m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 &&
      m_axi_araddr[2:0] == 3'b000 && m_axi_arid < WALKS);

  // one read per ID, at most WALKS in flight
  p_one_per_id :
  assert property (@(posedge clk) disable iff (!check_on) ar_hs |-> !outstanding[m_axi_arid]);
  p_r_owed :
  assert property (@(posedge clk) disable iff (!check_on)
      m_axi_rvalid |-> m_axi_rid < WALKS && outstanding[m_axi_rid]);
  p_r_last :
  assert property (@(posedge clk) disable iff (!check_on) m_axi_rvalid |-> m_axi_rlast);
  p_r_ready :
  assert property (@(posedge clk) disable iff (!check_on) m_axi_rready);
  p_walker_room :
  assert property (@(posedge clk) disable iff (!check_on) axi_rd_rdy);
  p_take_free :
  assert property (@(posedge clk) disable iff (!check_on)
      take |-> ptw_rd_id < WALKS && !held[ptw_rd_id]);

  // The walker keeps a context's read address from the take to the R beat,
  // since the queue and the PTE lane read it there.
  p_addr_kept :
  assert property (@(posedge clk) disable iff (!check_on) &addr_kept);

  // A queued read is neither on AR nor outstanding, and a dropped one is
  // never presented.
  p_queued_alone :
  assert property (@(posedge clk) disable iff (!check_on)
      (axi_rd_queued & ~held) == '0 && (axi_rd_queued & outstanding) == '0 &&
      !(m_axi_arvalid && m_axi_arid < WALKS && axi_rd_queued[m_axi_arid]));
  p_drop_never_presented :
  assert property (@(posedge clk) disable iff (!check_on) m_axi_arvalid |-> !dropped[m_axi_arid]);

  always @(posedge clk) begin
    if (check_on) begin
      a_in_flight : assert ($countones(outstanding) <= WALKS);
    end
  end

endmodule

bind vt_axi vt_axi_chk #(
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
) u_vt_axi_chk (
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
