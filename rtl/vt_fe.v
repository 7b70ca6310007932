// Request front end
//
// We take one request a cycle from the instruction and data ports in round
// robin, build its slot key for the context table and carry it down the
// lookup pipeline. A miss that comes back at L3 joins a walk or a queued miss
// with the same page, slot and epoch, starts a walk, or waits in the miss
// queue. The pending table then answers every waiter on the walk lane.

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
    fnc_afence_vld,
    fnc_afence_page,
    fnc_afence_mask,
    ptw_lvl_all,
    ptw_s1_all,
    fe_walk_cancel,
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

  // address-fence walk compare
  input fnc_afence_vld;
  input [PAGE_W-1:0] fnc_afence_page;
  input [SLOTS-1:0] fnc_afence_mask;
  input [LEVEL_W*WALKS-1:0] ptw_lvl_all;
  input [WALKS-1:0] ptw_s1_all;
  output [WALKS-1:0] fe_walk_cancel;

  // walk-lane answers
  output [PORTS-1:0] fe_ans_vld;
  output [PORTS*ID_W-1:0] fe_ans_id;
  output [PORTS*ATTR_W-1:0] fe_ans_attr;
  output [PORTS*WALK_W-1:0] fe_ans_walk;
  output [PORTS-1:0] fe_ans_retry;
  output [PORTS-1:0] fe_ans_fin;

  // events
  output fe_ev_walk;

  // table shapes
  localparam IDS = 1 << ID_W;
  localparam AGE_PAIRS = (PEND * (PEND - 1)) >> 1;
  localparam [1:0] SETTLE_DONE = 2'd3;

  genvar gi;
  genvar gj;
  genvar gp;
  genvar gw;

  // lowest set bit of a port's ID mask
  function [ID_W-1:0] lowest_id;
    input [IDS-1:0] mask;
    integer i;
    begin
      lowest_id = {ID_W{1'b0}};
      for (i = IDS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_id = i[ID_W-1:0];
        end
      end
    end
  endfunction

  // lowest set bit of a walk mask
  function [WALK_W-1:0] lowest_walk;
    input [WALKS-1:0] mask;
    integer i;
    begin
      lowest_walk = {WALK_W{1'b0}};
      for (i = WALKS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_walk = i[WALK_W-1:0];
        end
      end
    end
  endfunction

  // lowest set bit of a pending-entry mask
  function [PEND_W-1:0] lowest_entry;
    input [PEND-1:0] mask;
    integer i;
    begin
      lowest_entry = {PEND_W{1'b0}};
      for (i = PEND - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_entry = i[PEND_W-1:0];
        end
      end
    end
  endfunction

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

  // An entry is idle, a queued leader, a follower of a queued leader, a
  // waiter on one walk (one-hot in fe_pend_wait) or stale. Followers have the
  // page, slot and epoch of their leader and start with it.
  reg [PEND-1:0] fe_pend_lead;
  reg [PEND-1:0] fe_pend_follow;
  reg [PEND-1:0] fe_pend_stale;
  reg [PEND*WALKS-1:0] fe_pend_wait;
  reg [PEND*PAGE_W-1:0] fe_pend_page;
  reg [PEND*SLOT_W-1:0] fe_pend_slot;
  reg [PEND*EPOCH_W-1:0] fe_pend_epoch;
  reg [PEND*ATTR_W-1:0] fe_pend_attr;
  reg [PEND*PEND_W-1:0] fe_pend_leader;

  // Bit (i, j) with i < j is set when leader i was queued before leader j
  reg [AGE_PAIRS-1:0] fe_queue_age;

  // fe_walk_settle counts the cycles since ptw_filled and holds at 3
  reg [WALKS-1:0] fe_walk_busy;
  reg [WALKS-1:0] fe_walk_done;
  reg [WALKS-1:0] fe_walk_dead;
  reg [WALKS*2-1:0] fe_walk_settle;
  reg [WALKS*PAGE_W-1:0] fe_walk_page;
  reg [WALKS*SLOT_W-1:0] fe_walk_slot;
  reg [WALKS*EPOCH_W-1:0] fe_walk_epoch;
  reg [WALKS-1:0] fe_afence_hit;

  // per-entry slot view
  wire [PEND-1:0] fe_pend_queued;
  wire [PEND-1:0] fe_pend_waiting;
  wire [PEND-1:0] fe_pend_kill;
  wire [PEND-1:0] fe_pend_live;
  wire [PEND-1:0] fe_pend_epoch_ok;
  wire [PEND-1:0] fe_pend_to_stale;
  wire [PEND-1:0] fe_queue_ready;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_pend
      wire [ SLOT_W-1:0] slot = fe_pend_slot[gi*SLOT_W+:SLOT_W];
      wire [EPOCH_W-1:0] epoch = fe_pend_epoch[gi*EPOCH_W+:EPOCH_W];

      assign fe_pend_queued[gi] = fe_pend_lead[gi] | fe_pend_follow[gi];
      assign fe_pend_waiting[gi] = |fe_pend_wait[gi*WALKS+:WALKS];
      assign fe_pend_kill[gi] = ctx_kill[slot];
      assign fe_pend_live[gi] = (ctx_state_all[2*slot+:2] == SLOT_LIVE);
      assign fe_pend_epoch_ok[gi] = (ctx_epoch_all[EPOCH_W*slot+:EPOCH_W] == epoch);

      // Compare a queued miss with its slot's epoch in every cycle. This
      // covers the compare at walk start too, since a leader that fails it
      // never starts.
      assign fe_pend_to_stale[gi] = ((fe_pend_queued[gi] | fe_pend_waiting[gi]) & fe_pend_kill[gi])
          | (fe_pend_queued[gi] & ~fe_pend_epoch_ok[gi])
          | (|(fe_pend_wait[gi*WALKS+:WALKS] & fe_walk_cancel));
      assign fe_queue_ready[gi] = fe_pend_lead[gi] & fe_pend_live[gi] & fe_pend_epoch_ok[gi]
          & ~fe_pend_kill[gi];
    end
  endgenerate

  // A walk stays matchable for three cycles after ptw_filled, until every
  // lookup that read the set before the fill's write has passed L3.
  wire [WALKS-1:0] fe_walk_kill;
  wire [WALKS-1:0] fe_walk_settled;
  wire [WALKS-1:0] fe_walk_match;

  // A walk is cancelled from P+2 of an address fence that matched it, or from
  // the cycle after a kill of its slot, until it is freed.
  assign fe_walk_cancel = fe_walk_busy & (fe_walk_dead | fe_afence_hit);

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_walk
      wire [SLOT_W-1:0] slot = fe_walk_slot[gw*SLOT_W+:SLOT_W];

      assign fe_walk_kill[gw] = ctx_kill[slot];
      assign fe_walk_settled[gw] = (fe_walk_settle[gw*2+:2] == SETTLE_DONE);
      assign fe_walk_match[gw] = fe_walk_busy[gw] & ~fe_walk_cancel[gw] & ~fe_walk_settled[gw];
    end
  endgenerate

  // miss queue order, where older[j*PEND+i] is set when leader j was
  // queued before leader i
  wire [PEND*PEND-1:0] fe_queue_older;
  wire [PEND-1:0] fe_queue_pick;
  wire fe_queue_any;
  wire [PEND_W-1:0] fe_queue_index;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_older_row
      for (gj = 0; gj < PEND; gj = gj + 1) begin : g_older_col
        if (gj < gi) begin : g_below
          localparam integer PAIR = ((gj * (2 * PEND - gj - 1)) >> 1) + gi - gj - 1;
          assign fe_queue_older[gj*PEND+gi] = fe_queue_age[PAIR];
        end else if (gj > gi) begin : g_above
          localparam integer PAIR = ((gi * (2 * PEND - gi - 1)) >> 1) + gj - gi - 1;
          assign fe_queue_older[gj*PEND+gi] = ~fe_queue_age[PAIR];
        end else begin : g_self
          assign fe_queue_older[gj*PEND+gi] = 1'b0;
        end
      end
    end

    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_pick
      wire [PEND-1:0] ahead;

      for (gj = 0; gj < PEND; gj = gj + 1) begin : g_ahead
        assign ahead[gj] = fe_queue_ready[gj] & fe_queue_older[gj*PEND+gi];
      end

      assign fe_queue_pick[gi] = fe_queue_ready[gi] & ~|ahead;
    end
  endgenerate

  assign fe_queue_any   = |fe_queue_ready;
  assign fe_queue_index = lowest_entry(fe_queue_pick);

  // L3 merge, start or queue

  wire fe_miss_l3;
  wire [PEND_W-1:0] fe_entry_l3;
  wire fe_stale_l3;
  wire fe_live_l3;
  wire [WALKS-1:0] fe_walk_hit_l3;
  wire [PEND-1:0] fe_lead_hit_l3;
  wire fe_join_start_l3;
  wire fe_start_l3;
  wire fe_queue_start;
  wire [WALKS-1:0] fe_start_walk;

  assign fe_miss_l3 = fe_vld_l3 & rsp_miss_l3 & (fe_lst_l3 != LST_NONE);
  assign fe_entry_l3 = {fe_port_l3, fe_id_l3};
  assign fe_stale_l3 = (ctx_epoch_all[EPOCH_W*fe_slot_l3+:EPOCH_W] != fe_epoch_l3)
      | ctx_kill[fe_slot_l3];
  assign fe_live_l3 = (ctx_state_all[2*fe_slot_l3+:2] == SLOT_LIVE);

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_walk_hit
      assign fe_walk_hit_l3[gw] = fe_walk_match[gw]
          & (fe_walk_page[gw*PAGE_W+:PAGE_W] == fe_page_l3)
          & (fe_walk_slot[gw*SLOT_W+:SLOT_W] == fe_slot_l3)
          & (fe_walk_epoch[gw*EPOCH_W+:EPOCH_W] == fe_epoch_l3);
    end

    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_lead_hit
      assign fe_lead_hit_l3[gi] = fe_pend_lead[gi]
          & (fe_pend_page[gi*PAGE_W+:PAGE_W] == fe_page_l3)
          & (fe_pend_slot[gi*SLOT_W+:SLOT_W] == fe_slot_l3)
          & (fe_pend_epoch[gi*EPOCH_W+:EPOCH_W] == fe_epoch_l3);
    end
  endgenerate

  // walk start
  wire fe_walk_idle;

  assign fe_walk_idle = ~&fe_walk_busy;

  // A queued leader that can start is older than the miss in L3. It takes
  // the one start of the cycle and the miss queues behind it.
  assign fe_queue_start = fe_queue_any & fe_walk_idle;
  assign fe_start_l3 = fe_miss_l3 & ~fe_stale_l3 & ~|fe_walk_hit_l3 & ~|fe_lead_hit_l3
      & fe_live_l3 & fe_walk_idle & ~fe_queue_any;

  // The leader that starts now stops being a leader, so a miss that matches
  // it joins the new walk directly.
  assign fe_join_start_l3 = fe_queue_start & |(fe_lead_hit_l3 & fe_queue_pick);

  assign fe_wst_vld = fe_queue_start | fe_start_l3;
  assign fe_wst_walk = lowest_walk(~fe_walk_busy);
  assign fe_ev_walk = fe_wst_vld;

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_start_walk
      assign fe_start_walk[gw] = fe_wst_vld & (fe_wst_walk == gw);
    end
  endgenerate

  reg [ PAGE_W-1:0] fe_queue_page;
  reg [ SLOT_W-1:0] fe_queue_slot;
  reg [EPOCH_W-1:0] fe_queue_epoch;

  always @(*) begin : p_queue_mux
    integer e;
    fe_queue_page  = {PAGE_W{1'b0}};
    fe_queue_slot  = {SLOT_W{1'b0}};
    fe_queue_epoch = {EPOCH_W{1'b0}};
    for (e = 0; e < PEND; e = e + 1) begin
      fe_queue_page = fe_queue_page | ({PAGE_W{fe_queue_pick[e]}} & fe_pend_page[e*PAGE_W+:PAGE_W]);
      fe_queue_slot = fe_queue_slot | ({SLOT_W{fe_queue_pick[e]}} & fe_pend_slot[e*SLOT_W+:SLOT_W]);
      fe_queue_epoch = fe_queue_epoch
          | ({EPOCH_W{fe_queue_pick[e]}} & fe_pend_epoch[e*EPOCH_W+:EPOCH_W]);
    end
  end

  assign fe_wst_page = fe_queue_start ? fe_queue_page : fe_page_l3;
  assign fe_wst_slot = fe_queue_start ? fe_queue_slot : fe_slot_l3;
  assign fe_wst_epoch = fe_queue_start ? fe_queue_epoch : fe_epoch_l3;
  assign fe_wst_ws = fe_queue_start ? {WS_W{1'b0}} : ptw_ws_l3;

  // new entry state for the miss in L3
  wire fe_new_stale;
  wire fe_new_follow;
  wire fe_new_lead;
  wire [WALKS-1:0] fe_new_wait;
  wire [PEND-1:0] fe_pend_write;
  wire [PEND-1:0] fe_queue_push;

  assign fe_new_stale = fe_stale_l3;
  assign fe_new_wait = fe_stale_l3 ? {WALKS{1'b0}}
      : (|fe_walk_hit_l3) ? fe_walk_hit_l3
      : (fe_join_start_l3 | fe_start_l3) ? fe_start_walk
      : {WALKS{1'b0}};
  assign fe_new_follow = ~fe_stale_l3 & ~|fe_walk_hit_l3 & (|fe_lead_hit_l3) & ~fe_join_start_l3;
  assign fe_new_lead = ~fe_stale_l3 & ~|fe_walk_hit_l3 & ~|fe_lead_hit_l3 & ~fe_start_l3;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_write
      assign fe_pend_write[gi] = fe_miss_l3 & (fe_entry_l3 == gi);
      assign fe_queue_push[gi] = fe_pend_write[gi] & fe_new_lead;
    end
  endgenerate

  // queued entries that join the walk started from the queue
  wire [PEND-1:0] fe_pend_start;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_start
      assign fe_pend_start[gi] = fe_queue_start & (fe_queue_pick[gi]
          | (fe_pend_follow[gi] & (fe_pend_leader[gi*PEND_W+:PEND_W] == fe_queue_index)));
    end
  endgenerate

  // Walk-lane answers. The first waiter of each walk and port comes from
  // flops only, and the late ptw_fin_walk just picks one of six.
  wire [WALKS*PORTS-1:0] fe_first_any;
  wire [WALKS*PORTS*ID_W-1:0] fe_first_id;
  wire [WALKS*PORTS*ATTR_W-1:0] fe_first_attr;
  wire [WALKS-1:0] fe_walk_waited;
  wire [PEND-1:0] fe_answer_clear;

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_first_walk
      for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_first_port
        wire [ IDS-1:0] mask;
        wire [ID_W-1:0] first;

        for (gi = 0; gi < IDS; gi = gi + 1) begin : g_mask
          assign mask[gi] = fe_pend_wait[(gp*IDS+gi)*WALKS+gw];
        end

        assign first = lowest_id(mask);
        assign fe_first_any[gw*PORTS+gp] = |mask;
        assign fe_first_id[(gw*PORTS+gp)*ID_W+:ID_W] = first;
        assign fe_first_attr[(gw*PORTS+gp)*ATTR_W+:ATTR_W] =
            fe_pend_attr[(gp*IDS+first)*ATTR_W+:ATTR_W];
      end

      assign fe_walk_waited[gw] = |fe_first_any[gw*PORTS+:PORTS];
    end
  endgenerate

  wire [WALKS-1:0] fe_fin_walk;

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_fin
      assign fe_fin_walk[gw] = ptw_fin_vld & (ptw_fin_walk == gw);
    end

    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_answer
      wire [WALKS-1:0] fin_hit;
      wire [WALKS-1:0] held_hit;
      wire [WALK_W-1:0] held_walk;
      wire [IDS-1:0] stale;
      wire [ID_W-1:0] stale_id;
      reg [ID_W-1:0] fin_id;
      reg [ATTR_W-1:0] fin_attr;
      reg fin_kill;
      reg [ID_W-1:0] id;
      reg [ATTR_W-1:0] attr;
      reg [WALK_W-1:0] walk;
      reg retry;
      reg fin;
      reg valid;

      for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_hit
        assign fin_hit[gw]  = fe_fin_walk[gw] & fe_first_any[gw*PORTS+gp];
        assign held_hit[gw] = fe_walk_done[gw] & fe_first_any[gw*PORTS+gp];
      end

      assign held_walk = lowest_walk(held_hit);
      assign stale = fe_pend_stale[gp*IDS+:IDS];
      assign stale_id = lowest_id(stale);

      always @(*) begin : p_fin
        integer w;
        fin_id   = {ID_W{1'b0}};
        fin_attr = {ATTR_W{1'b0}};
        fin_kill = 1'b0;
        for (w = 0; w < WALKS; w = w + 1) begin
          fin_id = fin_id | ({ID_W{fe_fin_walk[w]}} & fe_first_id[(w*PORTS+gp)*ID_W+:ID_W]);
          fin_attr = fin_attr | ({ATTR_W{fe_fin_walk[w]}} & fe_first_attr[(w*PORTS+gp)*ATTR_W+:ATTR_W]);
          fin_kill = fin_kill | (fe_fin_walk[w] & (fe_walk_kill[w] | fe_walk_cancel[w]));
        end
      end

      // walk finishing now, then finished walks, then stale entries
      always @(*) begin
        valid = 1'b1;
        id = {ID_W{1'b0}};
        attr = {ATTR_W{1'b0}};
        walk = {WALK_W{1'b0}};
        retry = 1'b0;
        fin = 1'b0;
        if (|fin_hit) begin
          id = fin_id;
          attr = fin_attr;
          walk = ptw_fin_walk;
          retry = fin_kill;
          fin = 1'b1;
        end else if (|held_hit) begin
          id = fe_first_id[(held_walk*PORTS+gp)*ID_W+:ID_W];
          attr = fe_first_attr[(held_walk*PORTS+gp)*ATTR_W+:ATTR_W];
          walk = held_walk;
          retry = fe_walk_kill[held_walk] | fe_walk_cancel[held_walk];
        end else if (|stale) begin
          id = stale_id;
          attr = fe_pend_attr[(gp*IDS+stale_id)*ATTR_W+:ATTR_W];
          retry = 1'b1;
        end else begin
          valid = 1'b0;
        end
      end

      assign fe_ans_vld[gp] = valid;
      assign fe_ans_id[gp*ID_W+:ID_W] = id;
      assign fe_ans_attr[gp*ATTR_W+:ATTR_W] = attr;
      assign fe_ans_walk[gp*WALK_W+:WALK_W] = walk;
      assign fe_ans_retry[gp] = retry;
      assign fe_ans_fin[gp] = fin;

      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_clear
        assign fe_answer_clear[gp*IDS+gi] = valid & (id == gi);
      end
    end
  endgenerate

  // walk free
  wire [WALKS-1:0] fe_free_ready;
  wire [WALKS-1:0] fe_free_walk;

  assign fe_free_ready = fe_walk_busy & fe_walk_done & fe_walk_settled & ~fe_walk_waited;
  assign fe_wfree_vld  = |fe_free_ready;
  assign fe_wfree_walk = lowest_walk(fe_free_ready);

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_free_walk
      assign fe_free_walk[gw] = fe_wfree_vld & (fe_wfree_walk == gw);
    end
  endgenerate

  // pending-table state
  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_pend_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_pend_lead[gi] <= 1'b0;
          fe_pend_follow[gi] <= 1'b0;
          fe_pend_stale[gi] <= 1'b0;
          fe_pend_wait[gi*WALKS+:WALKS] <= {WALKS{1'b0}};
        end else if (fe_pend_write[gi]) begin
          fe_pend_lead[gi] <= fe_new_lead;
          fe_pend_follow[gi] <= fe_new_follow;
          fe_pend_stale[gi] <= fe_new_stale;
          fe_pend_wait[gi*WALKS+:WALKS] <= fe_new_wait;
        end else if (fe_answer_clear[gi]) begin
          fe_pend_stale[gi] <= 1'b0;
          fe_pend_wait[gi*WALKS+:WALKS] <= {WALKS{1'b0}};
        end else if (fe_pend_to_stale[gi]) begin
          fe_pend_lead[gi] <= 1'b0;
          fe_pend_follow[gi] <= 1'b0;
          fe_pend_stale[gi] <= 1'b1;
          fe_pend_wait[gi*WALKS+:WALKS] <= {WALKS{1'b0}};
        end else if (fe_pend_start[gi]) begin
          fe_pend_lead[gi] <= 1'b0;
          fe_pend_follow[gi] <= 1'b0;
          fe_pend_wait[gi*WALKS+:WALKS] <= fe_start_walk;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin : p_pend_data
    integer e;
    for (e = 0; e < PEND; e = e + 1) begin
      if (fe_pend_write[e]) begin
        fe_pend_page[e*PAGE_W+:PAGE_W] <= fe_page_l3;
        fe_pend_slot[e*SLOT_W+:SLOT_W] <= fe_slot_l3;
        fe_pend_epoch[e*EPOCH_W+:EPOCH_W] <= fe_epoch_l3;
        fe_pend_attr[e*ATTR_W+:ATTR_W] <= fe_attr_l3;
        fe_pend_leader[e*PEND_W+:PEND_W] <= lowest_entry(fe_lead_hit_l3);
      end
    end
  end

  // queue age, written for every pair of a new leader
  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_age_row
      for (gj = gi + 1; gj < PEND; gj = gj + 1) begin : g_age_col
        localparam integer PAIR = ((gi * (2 * PEND - gi - 1)) >> 1) + gj - gi - 1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fe_queue_age[PAIR] <= 1'b0;
          end else if (fe_queue_push[gj]) begin
            fe_queue_age[PAIR] <= 1'b1;
          end else if (fe_queue_push[gi]) begin
            fe_queue_age[PAIR] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // walk-table state
  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_walk_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_walk_busy[gw] <= 1'b0;
          fe_walk_done[gw] <= 1'b0;
          fe_walk_dead[gw] <= 1'b0;
          fe_walk_settle[gw*2+:2] <= 2'd0;
        end else if (fe_start_walk[gw]) begin
          fe_walk_busy[gw] <= 1'b1;
          fe_walk_done[gw] <= 1'b0;
          fe_walk_dead[gw] <= 1'b0;
          fe_walk_settle[gw*2+:2] <= 2'd0;
        end else begin
          if (fe_free_walk[gw]) begin
            fe_walk_busy[gw] <= 1'b0;
          end
          if (fe_fin_walk[gw]) begin
            fe_walk_done[gw] <= 1'b1;
          end
          if (fe_walk_busy[gw] & (fe_walk_kill[gw] | fe_afence_hit[gw])) begin
            fe_walk_dead[gw] <= 1'b1;
          end
          if (ptw_filled[gw]) begin
            fe_walk_settle[gw*2+:2] <= 2'd1;
          end else if ((fe_walk_settle[gw*2+:2] != 2'd0) & ~fe_walk_settled[gw]) begin
            fe_walk_settle[gw*2+:2] <= fe_walk_settle[gw*2+:2] + 2'd1;
          end
        end
      end
    end
  endgenerate

  // Address-fence compare in P+1. A walk's region is the block that a
  // first-stage leaf at its level can map, so the page bits from that level
  // up must equal the fenced page. Walks started from P+1 on read after the
  // fence and are not compared.
  wire [WALKS-1:0] fe_afence_match;

  generate
    for (gw = 0; gw < WALKS; gw = gw + 1) begin : g_afence
      wire [LEVEL_W-1:0] level = ptw_lvl_all[gw*LEVEL_W+:LEVEL_W];
      wire [ SLOT_W-1:0] slot = fe_walk_slot[gw*SLOT_W+:SLOT_W];
      wire [ PAGE_W-1:0] differ = fe_walk_page[gw*PAGE_W+:PAGE_W] ^ fnc_afence_page;
      reg  [ PAGE_W-1:0] region;

      always @(*) begin
        case (level)
          2'd0: region = {PAGE_W{1'b1}};
          2'd1: region = {{(PAGE_W - LEVEL_INDEX_W) {1'b1}}, {LEVEL_INDEX_W{1'b0}}};
          2'd2: region = {{(PAGE_W - 2 * LEVEL_INDEX_W) {1'b1}}, {(2 * LEVEL_INDEX_W) {1'b0}}};
          default: region = {{(PAGE_W - 3 * LEVEL_INDEX_W) {1'b1}}, {(3 * LEVEL_INDEX_W) {1'b0}}};
        endcase
      end

      assign fe_afence_match[gw] = fnc_afence_vld & fnc_afence_mask[slot] & ptw_s1_all[gw] &
          fe_walk_busy[gw] & ~fe_free_walk[gw] & ~|(differ & region);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_afence_hit <= {WALKS{1'b0}};
    end else begin
      fe_afence_hit <= fe_afence_match;
    end
  end

  always @(posedge clk) begin : p_walk_data
    integer w;
    for (w = 0; w < WALKS; w = w + 1) begin
      if (fe_start_walk[w]) begin
        fe_walk_page[w*PAGE_W+:PAGE_W] <= fe_wst_page;
        fe_walk_slot[w*SLOT_W+:SLOT_W] <= fe_wst_slot;
        fe_walk_epoch[w*EPOCH_W+:EPOCH_W] <= fe_wst_epoch;
      end
    end
  end

endmodule
