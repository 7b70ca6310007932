module vt_axi (
    clk,
    rst_n,
    ptw_rd_vld,
    ptw_rd_walk,
    ptw_rd_addr,
    axi_rd_rdy,
    axi_rsp_vld,
    axi_rsp_walk,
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
  input [WALK_W-1:0] ptw_rd_walk;
  input [PA_W-1:0] ptw_rd_addr;
  output axi_rd_rdy;
  output axi_rsp_vld;
  output [WALK_W-1:0] axi_rsp_walk;
  output [PTE_W-1:0] axi_rsp_data;
  output axi_rsp_err;

  // AXI4 read address channel
  output m_axi_arvalid;
  input m_axi_arready;
  output [WALK_W-1:0] m_axi_arid;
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
  input [WALK_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [2-1:0] m_axi_rresp;
  input m_axi_rlast;

  // events
  output axi_ev_read;

  // BODY

endmodule
