// Bound checker for the AXI4 read master

module vt_axi_chk (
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
  input axi_rd_rdy;
  input axi_rsp_vld;
  input [AXI_ID_W-1:0] axi_rsp_id;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;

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

  reg [WALKS-1:0] outstanding;
  integer walk;

  wire ar_hs = m_axi_arvalid && m_axi_arready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (walk = 0; walk < WALKS; walk = walk + 1) begin
        if (ar_hs && m_axi_arid == walk) begin
          outstanding[walk] <= 1'b1;
        end
        if (m_axi_rvalid && m_axi_rid == walk) begin
          outstanding[walk] <= 1'b0;
        end
      end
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
    .axi_rd_rdy(axi_rd_rdy),
    .axi_rsp_vld(axi_rsp_vld),
    .axi_rsp_id(axi_rsp_id),
    .axi_rsp_data(axi_rsp_data),
    .axi_rsp_err(axi_rsp_err),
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
