// Walker for the equivalence runs, payloads seen only under their valid

module vt_ptw_equiv (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    ptw_ws_l3,
    ctx_key_all,
    ctx_kill,
    fe_wst_vld,
    ptw_start_rdy,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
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
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_fin_res,
    ptw_res_all,
    ptw_filled,
    fe_wfree_vld,
    fe_wfree_walk,
    ptw_lvl_all,
    ptw_s1_all,
    fe_walk_cancel,
    ptw_fill_vld,
    fill_rdy,
    ptw_fill_busy,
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

  input clk;
  input rst_n;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  output [WS_W-1:0] ptw_ws_l3;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS-1:0] ctx_kill;
  input fe_wst_vld;
  output ptw_start_rdy;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;
  output ptw_rd_vld;
  output [AXI_ID_W-1:0] ptw_rd_id;
  output [PA_W-1:0] ptw_rd_addr;
  output [PA_W*WALKS-1:0] ptw_rd_addr_all;
  output [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  output [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  output [WALKS-1:0] ptw_rd_stale;
  input axi_rd_rdy;
  input [WALKS-1:0] axi_rd_queued;
  input axi_rsp_vld;
  input [AXI_ID_W-1:0] axi_rsp_id;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;
  output ptw_fin_vld;
  output [WALK_W-1:0] ptw_fin_walk;
  output [RS_W-1:0] ptw_fin_res;
  output [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  output [WALK_ENTRIES-1:0] ptw_filled;
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;
  output [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  output [WALK_ENTRIES-1:0] ptw_s1_all;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  output ptw_fill_vld;
  input fill_rdy;
  output [WALK_ENTRIES-1:0] ptw_fill_busy;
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
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  wire [PA_W-1:0] rd_addr;
  wire [RS_W-1:0] fin_res;

  vt_ptw #(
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
  ) u_ptw (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .ptw_ws_l3(ptw_ws_l3),
      .ctx_key_all(ctx_key_all),
      .ctx_kill(ctx_kill),
      .fe_wst_vld(fe_wst_vld),
      .ptw_start_rdy(ptw_start_rdy),
      .fe_wst_walk(fe_wst_walk),
      .fe_wst_page(fe_wst_page),
      .fe_wst_slot(fe_wst_slot),
      .fe_wst_epoch(fe_wst_epoch),
      .fe_wst_ws(fe_wst_ws),
      .ptw_rd_vld(ptw_rd_vld),
      .ptw_rd_id(ptw_rd_id),
      .ptw_rd_addr(rd_addr),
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
      .ptw_fin_vld(ptw_fin_vld),
      .ptw_fin_walk(ptw_fin_walk),
      .ptw_fin_res(fin_res),
      .ptw_res_all(ptw_res_all),
      .ptw_filled(ptw_filled),
      .fe_wfree_vld(fe_wfree_vld),
      .fe_wfree_walk(fe_wfree_walk),
      .ptw_lvl_all(ptw_lvl_all),
      .ptw_s1_all(ptw_s1_all),
      .fe_walk_cancel(fe_walk_cancel),
      .ptw_fill_vld(ptw_fill_vld),
      .fill_rdy(fill_rdy),
      .ptw_fill_busy(ptw_fill_busy),
      .ptw_fill_walk(ptw_fill_walk),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .arr_fill_done(arr_fill_done),
      .arr_fill_done_walk(arr_fill_done_walk),
      .spa_fill_done(spa_fill_done),
      .spa_fill_done_walk(spa_fill_done_walk),
      .fnc_gfl_vld(fnc_gfl_vld),
      .fnc_gfl_all(fnc_gfl_all),
      .fnc_gfl_vmid(fnc_gfl_vmid)
  );

  // Zero both payloads while their valid is low. The interface defines them
  // only with the valid, and a mutant may change them outside it.
  assign ptw_rd_addr = ptw_rd_vld ? rd_addr : {PA_W{1'b0}};
  assign ptw_fin_res = ptw_fin_vld ? fin_res : {RS_W{1'b0}};

endmodule
