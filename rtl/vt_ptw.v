module vt_ptw (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    ptw_ws_l3,
    ctx_key_all,
    ctx_kill,
    fe_wst_vld,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    ptw_rd_vld,
    ptw_rd_walk,
    ptw_rd_addr,
    axi_rd_rdy,
    axi_rsp_vld,
    axi_rsp_walk,
    axi_rsp_data,
    axi_rsp_err,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_fin_res,
    ptw_res_all,
    ptw_filled,
    fe_wfree_vld,
    fe_wfree_walk,
    ptw_fill_vld,
    fill_rdy,
    ptw_fill_walk,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    arr_fill_done,
    arr_fill_done_walk,
    spa_fill_done,
    spa_fill_done_walk,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

`include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // walk-cache lookup
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  output [WS_W-1:0] ptw_ws_l3;

  // slot state
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input fe_wst_vld;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;

  // memory reads
  output ptw_rd_vld;
  output [WALK_W-1:0] ptw_rd_walk;
  output [PA_W-1:0] ptw_rd_addr;
  input axi_rd_rdy;
  input axi_rsp_vld;
  input [WALK_W-1:0] axi_rsp_walk;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;

  // walk end
  output ptw_fin_vld;
  output [WALK_W-1:0] ptw_fin_walk;
  output [RS_W-1:0] ptw_fin_res;
  output [RS_W*WALKS-1:0] ptw_res_all;
  output [WALKS-1:0] ptw_filled;
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;

  // fill
  output ptw_fill_vld;
  input fill_rdy;
  output [WALK_W-1:0] ptw_fill_walk;
  output [PAGE_W-1:0] ptw_fill_page;
  output [SIZE_W-1:0] ptw_fill_size;
  output [TR_W-1:0] ptw_fill_tr;
  output [SLOT_W-1:0] ptw_fill_slot;
  output [EPOCH_W-1:0] ptw_fill_epoch;
  output ptw_fill_glob;
  output ptw_fill_splinter;
  input arr_fill_done;
  input [WALK_W-1:0] arr_fill_done_walk;
  input spa_fill_done;
  input [WALK_W-1:0] spa_fill_done_walk;

  // G-stage TLB flush
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  // BODY

endmodule
