// Request front end
//
// We take one request a cycle from the instruction and data ports in round
// robin, build its slot key for the context table and carry it down the
// lookup pipeline. A miss that comes back at L3 goes to the pending table
// (vt_fe_pend), which merges it, starts a walk or queues it and answers every
// waiter on the walk lane. The walk table with its merge and fence compares
// sits in vt_fe_walk.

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
    ptw_start_rdy,
    fe_wst_vld,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_self_vld,
    ptw_self_walk,
    ptw_drop,
    ptw_next_vld,
    ptw_next_walk,
    ptw_filled,
    ptw_fill_busy,
    fe_wfree_vld,
    fe_wfree_walk,
    fnc_afence_vld,
    fnc_afence_page,
    fnc_afence_mask,
    ptw_lvl_all,
    ptw_s1_all,
    fe_walk_cancel,
    fnc_stale_mark,
    fe_fence_stale,
    fe_ans_vld,
    fe_ans_id,
    fe_ans_attr,
    fe_ans_walk,
    fe_ans_retry,
    fe_ans_fin,
    fe_ev_walk
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this unit uses a part
  `include "vt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  input ptw_start_rdy;
  output fe_wst_vld;
  output [WALK_W-1:0] fe_wst_walk;
  output [PAGE_W-1:0] fe_wst_page;
  output [SLOT_W-1:0] fe_wst_slot;
  output [EPOCH_W-1:0] fe_wst_epoch;
  output [WS_W-1:0] fe_wst_ws;

  // walk end
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input ptw_self_vld;
  input [WALK_W-1:0] ptw_self_walk;
  input [WALK_ENTRIES-1:0] ptw_drop;
  input ptw_next_vld;
  input [WALK_W-1:0] ptw_next_walk;
  input [WALK_ENTRIES-1:0] ptw_filled;
  input [WALK_ENTRIES-1:0] ptw_fill_busy;
  output fe_wfree_vld;
  output [WALK_W-1:0] fe_wfree_walk;

  // address-fence walk compare
  input fnc_afence_vld;
  input [PAGE_W-1:0] fnc_afence_page;
  input [SLOTS-1:0] fnc_afence_mask;
  input [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  input [WALK_ENTRIES-1:0] ptw_s1_all;
  output [WALK_ENTRIES-1:0] fe_walk_cancel;

  // stale requests of a fence
  input fnc_stale_mark;
  output fe_fence_stale;

  // walk-lane answers
  output [PORTS-1:0] fe_ans_vld;
  output [PORTS*ID_W-1:0] fe_ans_id;
  output [PORTS*ATTR_W-1:0] fe_ans_attr;
  output [PORTS*WALK_W-1:0] fe_ans_walk;
  output [PORTS-1:0] fe_ans_retry;
  output [PORTS-1:0] fe_ans_fin;

  // events
  output fe_ev_walk;

  // satp, vsatp and hgatp MODE to MODE_*
  function [MODE_W-1:0] short_mode;
    input [3:0] mode;
    begin
      case (mode)
        4'd8: short_mode = MODE_SV39;
        4'd9: short_mode = MODE_SV48;
        default: short_mode = MODE_BARE;
      endcase
    end
  endfunction

  // L0 arbitration and key

  reg  fe_rr_data;
  wire fe_open;
  wire fe_pick_data;

  assign fe_open = arr_init_done & arr_lkp_rdy;
  assign fe_pick_data = dreq_valid & (~ireq_valid | fe_rr_data);
  assign ireq_ready = fe_open & ~fe_pick_data;
  assign dreq_ready = fe_open & fe_pick_data;
  assign fe_req_present = ireq_valid | dreq_valid;
  assign fe_vld_l0 = fe_open & fe_req_present;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_rr_data <= 1'b0;
    end else if (fe_vld_l0) begin
      fe_rr_data <= ~fe_pick_data;
    end
  end

  // selected request
  wire [ID_W-1:0] fe_id_l0;
  wire [1:0] fe_acc_l0;
  wire fe_hlvx_l0;
  wire fe_priv_l0;
  wire fe_sum_l0;
  wire fe_mxr_l0;
  wire fe_vmxr_l0;
  wire fe_v_l0;
  wire [VMID_W-1:0] fe_vmid_l0;
  wire [ASID_W-1:0] fe_asid_l0;
  wire [MODE_W-1:0] fe_s1mode_l0;
  wire [PPN_W-1:0] fe_s1ppn_l0;
  wire [MODE_W-1:0] fe_s2mode_l0;
  wire [PPN_W-1:0] fe_s2ppn_l0;

  assign fe_id_l0 = fe_pick_data ? dreq_id : ireq_id;
  assign fe_vpn_l0 = fe_pick_data ? dreq_vpn : ireq_vpn;
  assign fe_acc_l0 = fe_pick_data ? dreq_acc : ireq_acc;
  assign fe_hlvx_l0 = fe_pick_data ? dreq_hlvx : ireq_hlvx;
  assign fe_priv_l0 = fe_pick_data ? dreq_priv : ireq_priv;
  assign fe_sum_l0 = fe_pick_data ? dreq_sum : ireq_sum;
  assign fe_mxr_l0 = fe_pick_data ? dreq_mxr : ireq_mxr;
  assign fe_asid_l0 = fe_pick_data ? dreq_asid : ireq_asid;
  assign fe_s1mode_l0 = short_mode(fe_pick_data ? dreq_s1_mode : ireq_s1_mode);
  assign fe_s1ppn_l0 = fe_pick_data ? dreq_s1_ppn : ireq_s1_ppn;

  // Zero the G-stage fields of a V=0 context, to keep the host from taking
  // a slot per VM.
  assign fe_v_l0 = (HYP != 0) & (fe_pick_data ? dreq_v : ireq_v);
  assign fe_vmxr_l0 = fe_v_l0 & (fe_pick_data ? dreq_vmxr : ireq_vmxr);
  assign fe_vmid_l0 = fe_v_l0 ? (fe_pick_data ? dreq_vmid : ireq_vmid) : {VMID_W{1'b0}};
  assign fe_s2mode_l0 = fe_v_l0 ? short_mode(
      fe_pick_data ? dreq_s2_mode : ireq_s2_mode
  ) : MODE_BARE;
  assign fe_s2ppn_l0 = fe_v_l0 ? (fe_pick_data ? dreq_s2_ppn : ireq_s2_ppn) : {PPN_W{1'b0}};

  assign fe_key_l0[KEY_S2PPN_LSB+:PPN_W] = fe_s2ppn_l0;
  assign fe_key_l0[KEY_S2MODE_LSB+:MODE_W] = fe_s2mode_l0;
  assign fe_key_l0[KEY_S1PPN_LSB+:PPN_W] = fe_s1ppn_l0;
  assign fe_key_l0[KEY_S1MODE_LSB+:MODE_W] = fe_s1mode_l0;
  assign fe_key_l0[KEY_ASID_LSB+:ASID_W] = fe_asid_l0;
  assign fe_key_l0[KEY_VMID_LSB+:VMID_W] = fe_vmid_l0;
  assign fe_key_l0[KEY_V_BIT] = fe_v_l0;

  wire [ATTR_W-1:0] fe_attr_l0;

  assign fe_attr_l0[ATTR_ACC_LSB+:2] = fe_acc_l0;
  assign fe_attr_l0[ATTR_HLVX_BIT] = fe_hlvx_l0;
  assign fe_attr_l0[ATTR_PRIV_BIT] = fe_priv_l0;
  assign fe_attr_l0[ATTR_SUM_BIT] = fe_sum_l0;
  assign fe_attr_l0[ATTR_MXR_BIT] = fe_mxr_l0;
  assign fe_attr_l0[ATTR_VMXR_BIT] = fe_vmxr_l0;
  assign fe_attr_l0[ATTR_V_BIT] = fe_v_l0;

  wire [TC_W-1:0] fe_tc_l0;

  assign fe_tc_l0[TC_S1_BIT] = (fe_s1mode_l0 != MODE_BARE);
  assign fe_tc_l0[TC_ASID_LSB+:ASID_W] = fe_asid_l0;
  assign fe_tc_l0[TC_VMID_LSB+:VMID_W] = fe_vmid_l0;
  assign fe_tc_l0[TC_V_BIT] = fe_v_l0;

  // lookup pipeline registers

  reg fe_vld_l1;
  reg fe_port_l1;
  reg [ID_W-1:0] fe_id_l1;
  reg [VPN_W-1:0] fe_vpn_l1;
  reg [ATTR_W-1:0] fe_attr_l1;
  reg [1:0] fe_lst_l1;
  reg [SLOT_W-1:0] fe_slot_l1;
  reg [EPOCH_W-1:0] fe_epoch_l1;
  reg fe_live_l1;
  reg [TC_W-1:0] fe_tc_l1;
  reg [MODE_W-1:0] fe_s1mode_l1;
  reg [MODE_W-1:0] fe_s2mode_l1;

  reg fe_vld_l2;
  reg fe_port_l2;
  reg [ID_W-1:0] fe_id_l2;
  reg [VPN_W-1:0] fe_vpn_l2;
  reg [ATTR_W-1:0] fe_attr_l2;
  reg [2-1:0] fe_lst_l2;
  reg [SLOT_W-1:0] fe_slot_l2;
  reg [EPOCH_W-1:0] fe_epoch_l2;
  reg [MODE_W-1:0] fe_s1mode_l2;
  reg [MODE_W-1:0] fe_s2mode_l2;

  reg fe_vld_l3;
  reg fe_port_l3;
  reg [ID_W-1:0] fe_id_l3;
  reg [PAGE_W-1:0] fe_page_l3;
  reg [ATTR_W-1:0] fe_attr_l3;
  reg [1:0] fe_lst_l3;
  reg [SLOT_W-1:0] fe_slot_l3;
  reg [EPOCH_W-1:0] fe_epoch_l3;

  assign fe_page_l1 = fe_vpn_l1[PAGE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_vld_l1 <= 1'b0;
      fe_vld_l2 <= 1'b0;
      fe_vld_l3 <= 1'b0;
    end else begin
      fe_vld_l1 <= fe_vld_l0;
      fe_vld_l2 <= fe_vld_l1;
      fe_vld_l3 <= fe_vld_l2;
    end
  end

  always @(posedge clk) begin
    if (fe_vld_l0) begin
      fe_port_l1 <= fe_pick_data;
      fe_id_l1 <= fe_id_l0;
      fe_vpn_l1 <= fe_vpn_l0;
      fe_attr_l1 <= fe_attr_l0;
      fe_lst_l1 <= ctx_lst_l0;
      fe_slot_l1 <= ctx_slot_l0;
      fe_epoch_l1 <= ctx_epoch_l0;
      fe_live_l1 <= (ctx_lst_l0 == LST_HIT);
      fe_tc_l1 <= fe_tc_l0;
      fe_s1mode_l1 <= fe_s1mode_l0;
      fe_s2mode_l1 <= fe_s2mode_l0;
    end
    if (fe_vld_l1) begin
      fe_port_l2 <= fe_port_l1;
      fe_id_l2 <= fe_id_l1;
      fe_vpn_l2 <= fe_vpn_l1;
      fe_attr_l2 <= fe_attr_l1;
      fe_lst_l2 <= fe_lst_l1;
      fe_slot_l2 <= fe_slot_l1;
      fe_epoch_l2 <= fe_epoch_l1;
      fe_s1mode_l2 <= fe_s1mode_l1;
      fe_s2mode_l2 <= fe_s2mode_l1;
    end
    if (fe_vld_l2) begin
      fe_port_l3 <= fe_port_l2;
      fe_id_l3 <= fe_id_l2;
      fe_page_l3 <= fe_vpn_l2[PAGE_W-1:0];
      fe_attr_l3 <= fe_attr_l2;
      fe_lst_l3 <= fe_lst_l2;
      fe_slot_l3 <= fe_slot_l2;
      fe_epoch_l3 <= fe_epoch_l2;
    end
  end

  // pending table, miss queue and answers
  wire [WALK_ENTRIES-1:0] fe_walk_busy;
  wire [WALK_ENTRIES-1:0] fe_walk_done;
  wire [WALK_ENTRIES-1:0] fe_walk_kill;
  wire [WALK_ENTRIES-1:0] fe_walk_hit_l3;
  wire [WALK_ENTRIES-1:0] fe_walk_waited;
  wire [WALK_ENTRIES-1:0] fe_start_walk;
  wire [WALK_ENTRIES-1:0] fe_fin_walk;
  wire [WALK_ENTRIES-1:0] fe_self_walk;

  assign fe_ev_walk = fe_wst_vld;

  vt_fe_pend #(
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
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l3(fe_vld_l3),
      .fe_port_l3(fe_port_l3),
      .fe_id_l3(fe_id_l3),
      .fe_page_l3(fe_page_l3),
      .fe_attr_l3(fe_attr_l3),
      .fe_lst_l3(fe_lst_l3),
      .fe_slot_l3(fe_slot_l3),
      .fe_epoch_l3(fe_epoch_l3),
      .rsp_miss_l3(rsp_miss_l3),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_kill(ctx_kill),
      .ptw_ws_l3(ptw_ws_l3),
      .ptw_start_rdy(ptw_start_rdy),
      .fe_walk_busy(fe_walk_busy),
      .fe_walk_hit_l3(fe_walk_hit_l3),
      .fe_start_walk(fe_start_walk),
      .fe_wst_vld(fe_wst_vld),
      .fe_wst_page(fe_wst_page),
      .fe_wst_slot(fe_wst_slot),
      .fe_wst_epoch(fe_wst_epoch),
      .fe_wst_ws(fe_wst_ws),
      .ptw_fin_walk(ptw_fin_walk),
      .fe_fin_walk(fe_fin_walk),
      .fe_self_walk(fe_self_walk),
      .ptw_next_vld(ptw_next_vld),
      .ptw_next_walk(ptw_next_walk),
      .fe_walk_done(fe_walk_done),
      .fe_walk_kill(fe_walk_kill),
      .fe_walk_cancel(fe_walk_cancel),
      .fe_walk_waited(fe_walk_waited),
      .fnc_stale_mark(fnc_stale_mark),
      .fe_fence_stale(fe_fence_stale),
      .fe_ans_vld(fe_ans_vld),
      .fe_ans_id(fe_ans_id),
      .fe_ans_attr(fe_ans_attr),
      .fe_ans_walk(fe_ans_walk),
      .fe_ans_retry(fe_ans_retry),
      .fe_ans_fin(fe_ans_fin)
  );

  // walk table
  vt_fe_walk #(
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
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .fe_page_l3(fe_page_l3),
      .fe_slot_l3(fe_slot_l3),
      .fe_epoch_l3(fe_epoch_l3),
      .ctx_kill(ctx_kill),
      .fe_wst_vld(fe_wst_vld),
      .fe_wst_page(fe_wst_page),
      .fe_wst_slot(fe_wst_slot),
      .fe_wst_epoch(fe_wst_epoch),
      .fe_wst_walk(fe_wst_walk),
      .fe_start_walk(fe_start_walk),
      .ptw_fin_vld(ptw_fin_vld),
      .ptw_fin_walk(ptw_fin_walk),
      .ptw_self_vld(ptw_self_vld),
      .ptw_self_walk(ptw_self_walk),
      .ptw_drop(ptw_drop),
      .ptw_filled(ptw_filled),
      .fe_walk_waited(fe_walk_waited),
      .ptw_fill_busy(ptw_fill_busy),
      .fe_wfree_vld(fe_wfree_vld),
      .fe_wfree_walk(fe_wfree_walk),
      .fnc_afence_vld(fnc_afence_vld),
      .fnc_afence_page(fnc_afence_page),
      .fnc_afence_mask(fnc_afence_mask),
      .ptw_lvl_all(ptw_lvl_all),
      .ptw_s1_all(ptw_s1_all),
      .fe_walk_busy(fe_walk_busy),
      .fe_walk_done(fe_walk_done),
      .fe_walk_kill(fe_walk_kill),
      .fe_walk_cancel(fe_walk_cancel),
      .fe_walk_hit_l3(fe_walk_hit_l3),
      .fe_fin_walk(fe_fin_walk),
      .fe_self_walk(fe_self_walk)
  );

endmodule
