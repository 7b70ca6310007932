module vt_fe (
    clk,
    rst_n,
    ireq_valid,
    ireq_ready,
    ireq_id,
    ireq_vpn,
    ireq_acc,
    ireq_hlvx,
    ireq_priv,
    ireq_sum,
    ireq_mxr,
    ireq_vmxr,
    ireq_v,
    ireq_vmid,
    ireq_asid,
    ireq_s1_mode,
    ireq_s1_ppn,
    ireq_s2_mode,
    ireq_s2_ppn,
    dreq_valid,
    dreq_ready,
    dreq_id,
    dreq_vpn,
    dreq_acc,
    dreq_hlvx,
    dreq_priv,
    dreq_sum,
    dreq_mxr,
    dreq_vmxr,
    dreq_v,
    dreq_vmid,
    dreq_asid,
    dreq_s1_mode,
    dreq_s1_ppn,
    dreq_s2_mode,
    dreq_s2_ppn,
    arr_init_done,
    arr_lkp_rdy,
    fe_req_present,
    fe_vld_l0,
    fe_vpn_l0,
    fe_key_l0,
    ctx_lst_l0,
    ctx_slot_l0,
    ctx_epoch_l0,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    fe_vld_l2,
    fe_port_l2,
    fe_id_l2,
    fe_vpn_l2,
    fe_attr_l2,
    fe_lst_l2,
    fe_s1mode_l2,
    fe_s2mode_l2,
    rsp_miss_l3,
    ctx_state_all,
    ctx_epoch_all,
    ctx_kill,
    ptw_ws_l3,
    fe_wst_vld,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_filled,
    fe_wfree_vld,
    fe_wfree_walk,
    fe_ans_vld,
    fe_ans_id,
    fe_ans_attr,
    fe_ans_walk,
    fe_ans_retry,
    fe_ans_fin,
    fe_ev_walk
);

`include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // instruction request port
  input ireq_valid;
  output ireq_ready;
  input [ID_W-1:0] ireq_id;
  input [VPN_W-1:0] ireq_vpn;
  input [2-1:0] ireq_acc;
  input ireq_hlvx;
  input ireq_priv;
  input ireq_sum;
  input ireq_mxr;
  input ireq_vmxr;
  input ireq_v;
  input [VMID_W-1:0] ireq_vmid;
  input [ASID_W-1:0] ireq_asid;
  input [4-1:0] ireq_s1_mode;
  input [PPN_W-1:0] ireq_s1_ppn;
  input [4-1:0] ireq_s2_mode;
  input [PPN_W-1:0] ireq_s2_ppn;

  // data request port
  input dreq_valid;
  output dreq_ready;
  input [ID_W-1:0] dreq_id;
  input [VPN_W-1:0] dreq_vpn;
  input [2-1:0] dreq_acc;
  input dreq_hlvx;
  input dreq_priv;
  input dreq_sum;
  input dreq_mxr;
  input dreq_vmxr;
  input dreq_v;
  input [VMID_W-1:0] dreq_vmid;
  input [ASID_W-1:0] dreq_asid;
  input [4-1:0] dreq_s1_mode;
  input [PPN_W-1:0] dreq_s1_ppn;
  input [4-1:0] dreq_s2_mode;
  input [PPN_W-1:0] dreq_s2_ppn;

  // lookup issue
  input arr_init_done;
  input arr_lkp_rdy;
  output fe_req_present;
  output fe_vld_l0;
  output [VPN_W-1:0] fe_vpn_l0;
  output [KEY_W-1:0] fe_key_l0;
  input [2-1:0] ctx_lst_l0;
  input [SLOT_W-1:0] ctx_slot_l0;
  input [EPOCH_W-1:0] ctx_epoch_l0;

  // lookup pipeline
  output fe_vld_l1;
  output [PAGE_W-1:0] fe_page_l1;
  output [SLOT_W-1:0] fe_slot_l1;
  output fe_live_l1;
  output [TC_W-1:0] fe_tc_l1;
  output fe_vld_l2;
  output fe_port_l2;
  output [ID_W-1:0] fe_id_l2;
  output [VPN_W-1:0] fe_vpn_l2;
  output [ATTR_W-1:0] fe_attr_l2;
  output [2-1:0] fe_lst_l2;
  output [MODE_W-1:0] fe_s1mode_l2;
  output [MODE_W-1:0] fe_s2mode_l2;
  input rsp_miss_l3;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input [WS_W-1:0] ptw_ws_l3;
  output fe_wst_vld;
  output [WALK_W-1:0] fe_wst_walk;
  output [PAGE_W-1:0] fe_wst_page;
  output [SLOT_W-1:0] fe_wst_slot;
  output [EPOCH_W-1:0] fe_wst_epoch;
  output [WS_W-1:0] fe_wst_ws;

  // walk end
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input [WALKS-1:0] ptw_filled;
  output fe_wfree_vld;
  output [WALK_W-1:0] fe_wfree_walk;

  // walk-lane answers
  output [PORTS-1:0] fe_ans_vld;
  output [PORTS*ID_W-1:0] fe_ans_id;
  output [PORTS*ATTR_W-1:0] fe_ans_attr;
  output [PORTS*WALK_W-1:0] fe_ans_walk;
  output [PORTS-1:0] fe_ans_retry;
  output [PORTS-1:0] fe_ans_fin;

  // events
  output fe_ev_walk;

  // BODY

endmodule
