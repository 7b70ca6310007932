module vt_arr (
    clk,
    rst_n,
    fe_req_present,
    fe_vld_l0,
    fe_vpn_l0,
    arr_lkp_rdy,
    arr_init_done,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    arr_hit_l2,
    arr_tr_l2,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
    ptw_fill_vld,
    ptw_fill_walk,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    arr_fill_rdy,
    arr_fill_done,
    arr_fill_done_walk,
    arr_ev_merge,
    arr_ev_alloc,
    arr_splinter_set,
    fnc_fop_vld,
    fnc_fop_page,
    fnc_fop_mask,
    arr_fop_rdy,
    arr_fop_done,
    fnc_sop_vld,
    fnc_sop_set,
    fnc_sop_mask,
    arr_sop_rdy,
    arr_sop_done
);

`include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_req_present;
  input fe_vld_l0;
  input [VPN_W-1:0] fe_vpn_l0;
  output arr_lkp_rdy;
  output arr_init_done;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  output arr_hit_l2;
  output [TR_W-1:0] arr_tr_l2;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;

  // fill
  input ptw_fill_vld;
  input [WALK_W-1:0] ptw_fill_walk;
  input [PAGE_W-1:0] ptw_fill_page;
  input [SIZE_W-1:0] ptw_fill_size;
  input [TR_W-1:0] ptw_fill_tr;
  input [SLOT_W-1:0] ptw_fill_slot;
  input [EPOCH_W-1:0] ptw_fill_epoch;
  input ptw_fill_glob;
  input ptw_fill_splinter;
  output arr_fill_rdy;
  output arr_fill_done;
  output [WALK_W-1:0] arr_fill_done_walk;
  output arr_ev_merge;
  output arr_ev_alloc;
  output [SLOTS-1:0] arr_splinter_set;

  // address fence operation
  input fnc_fop_vld;
  input [PAGE_W-1:0] fnc_fop_page;
  input [SLOTS-1:0] fnc_fop_mask;
  output arr_fop_rdy;
  output arr_fop_done;

  // sweep operation
  input fnc_sop_vld;
  input [SET_W-1:0] fnc_sop_set;
  input [SLOTS-1:0] fnc_sop_mask;
  output arr_sop_rdy;
  output arr_sop_done;

  // BODY

endmodule
