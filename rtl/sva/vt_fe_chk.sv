// Front-end checker

module vt_fe_chk (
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
    fe_ev_walk,
    fe_pend_lead,
    fe_pend_follow,
    fe_pend_stale,
    fe_pend_mark,
    fe_pend_wait,
    fe_pend_leader,
    fe_pend_write,
    fe_queue_pick,
    fe_queue_any,
    fe_queue_ready,
    fe_start_l3,
    fe_walk_busy,
    fe_walk_hit_l3,
    fe_walk_age,
    fe_walk_spare,
    fe_pend_slack,
    fe_pend_debt
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // instruction request port
  input ireq_valid;
  input ireq_ready;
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
  input dreq_ready;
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
  input fe_req_present;
  input fe_vld_l0;
  input [VPN_W-1:0] fe_vpn_l0;
  input [KEY_W-1:0] fe_key_l0;
  input [2-1:0] ctx_lst_l0;
  input [SLOT_W-1:0] ctx_slot_l0;
  input [EPOCH_W-1:0] ctx_epoch_l0;

  // lookup pipeline
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  input fe_vld_l2;
  input fe_port_l2;
  input [ID_W-1:0] fe_id_l2;
  input [VPN_W-1:0] fe_vpn_l2;
  input [ATTR_W-1:0] fe_attr_l2;
  input [2-1:0] fe_lst_l2;
  input [MODE_W-1:0] fe_s1mode_l2;
  input [MODE_W-1:0] fe_s2mode_l2;
  input rsp_miss_l3;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input [WS_W-1:0] ptw_ws_l3;
  input ptw_start_rdy;
  input fe_wst_vld;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;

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
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;
  input fnc_afence_vld;
  input [PAGE_W-1:0] fnc_afence_page;
  input [SLOTS-1:0] fnc_afence_mask;
  input [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  input [WALK_ENTRIES-1:0] ptw_s1_all;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;

  // stale requests of a fence
  input fnc_stale_mark;
  input fe_fence_stale;

  // walk-lane answers
  input [PORTS-1:0] fe_ans_vld;
  input [PORTS*ID_W-1:0] fe_ans_id;
  input [PORTS*ATTR_W-1:0] fe_ans_attr;
  input [PORTS*WALK_W-1:0] fe_ans_walk;
  input [PORTS-1:0] fe_ans_retry;
  input [PORTS-1:0] fe_ans_fin;

  // events
  input fe_ev_walk;

  // front-end state
  input [PEND-1:0] fe_pend_lead;
  input [PEND-1:0] fe_pend_follow;
  input [PEND-1:0] fe_pend_stale;
  input [PEND-1:0] fe_pend_mark;
  input [PEND*WALK_ENTRIES-1:0] fe_pend_wait;
  input [PEND*PEND_W-1:0] fe_pend_leader;
  input [PEND-1:0] fe_pend_write;
  input [PEND-1:0] fe_queue_pick;
  input fe_queue_any;
  input [PEND-1:0] fe_queue_ready;
  input fe_start_l3;
  input [WALK_ENTRIES-1:0] fe_walk_busy;
  input [WALK_ENTRIES-1:0] fe_walk_hit_l3;
  input [WALK_ENTRIES*4-1:0] fe_walk_age;
  input [WALK_ENTRIES*4-1:0] fe_walk_spare;
  input [PEND*4-1:0] fe_pend_slack;
  input [PEND-1:0] fe_pend_debt;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  localparam IDS = 1 << ID_W;

  wire i_accept = ireq_valid & ireq_ready;
  wire d_accept = dreq_valid & dreq_ready;
  wire accept = i_accept | d_accept;
  wire [PEND_W-1:0] accept_entry = d_accept ? {1'b1, dreq_id} : {1'b0, ireq_id};

  // request handshake
  assert property (@(posedge clk) disable iff (!check_on)
      ireq_valid && !ireq_ready |=> ireq_valid && $stable(
      {ireq_id, ireq_vpn, ireq_acc, ireq_hlvx,
      ireq_priv, ireq_sum, ireq_mxr, ireq_vmxr, ireq_v, ireq_vmid, ireq_asid, ireq_s1_mode,
      ireq_s1_ppn, ireq_s2_mode, ireq_s2_ppn}
  ));

  assert property (@(posedge clk) disable iff (!check_on)
      dreq_valid && !dreq_ready |=> dreq_valid && $stable(
      {dreq_id, dreq_vpn, dreq_acc, dreq_hlvx,
      dreq_priv, dreq_sum, dreq_mxr, dreq_vmxr, dreq_v, dreq_vmid, dreq_asid, dreq_s1_mode,
      dreq_s1_ppn, dreq_s2_mode, dreq_s2_ppn}
  ));

  assert property (@(posedge clk) disable iff (!check_on) !(i_accept && d_accept));

  assert property (@(posedge clk) disable iff (!check_on)
      (ireq_ready || dreq_ready) |-> arr_init_done && arr_lkp_rdy);

  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l0 == accept);

  assert property (@(posedge clk) disable iff (!check_on)
      fe_req_present == (ireq_valid || dreq_valid));

  // the port served last waits when both present
  reg last_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_data <= 1'b1;
    end else if (accept) begin
      last_data <= d_accept;
    end
  end

  assert property (@(posedge clk) disable iff (!check_on)
      accept && ireq_valid && dreq_valid |-> d_accept != last_data);

  // shadow of the lookup pipeline
  reg vld_l1;
  reg vld_l2;
  reg vld_l3;
  reg [EPOCH_W-1:0] epoch_l1;
  reg [EPOCH_W-1:0] epoch_l2;
  reg [EPOCH_W-1:0] epoch_l3;
  reg [SLOT_W-1:0] slot_l2;
  reg [SLOT_W-1:0] slot_l3;
  reg [PAGE_W-1:0] page_l2;
  reg [PAGE_W-1:0] page_l3;
  reg [1:0] lst_l1;
  reg [1:0] lst_l3;
  reg [PEND_W-1:0] entry_l3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_l1 <= 1'b0;
      vld_l2 <= 1'b0;
      vld_l3 <= 1'b0;
    end else begin
      vld_l1 <= fe_vld_l0;
      vld_l2 <= vld_l1;
      vld_l3 <= vld_l2;
    end
  end

  always @(posedge clk) begin
    epoch_l1 <= ctx_epoch_l0;
    lst_l1   <= ctx_lst_l0;
    epoch_l2 <= epoch_l1;
    slot_l2  <= fe_slot_l1;
    page_l2  <= fe_page_l1;
    epoch_l3 <= epoch_l2;
    slot_l3  <= slot_l2;
    page_l3  <= page_l2;
    lst_l3   <= fe_lst_l2;
    entry_l3 <= {fe_port_l2, fe_id_l2};
  end

  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l1 == vld_l1);
  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l2 == vld_l2);
  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l1 |-> fe_live_l1 == (lst_l1 == LST_HIT));
  assert property (@(posedge clk) disable iff (!check_on) rsp_miss_l3 |-> vld_l3);
  assert property (@(posedge clk) disable iff (!check_on) rsp_miss_l3 |-> lst_l3 != LST_NONE);

  // shadow of the walk table
  reg [WALK_ENTRIES-1:0] walk_busy;
  reg [WALK_ENTRIES-1:0] walk_done;
  reg [WALK_ENTRIES-1:0] walk_dead;
  reg [WALK_ENTRIES-1:0] walk_filled;
  reg [1:0] walk_age[WALK_ENTRIES];
  reg [PAGE_W-1:0] walk_page[WALK_ENTRIES];
  reg [SLOT_W-1:0] walk_slot[WALK_ENTRIES];
  reg [EPOCH_W-1:0] walk_epoch[WALK_ENTRIES];
  wire [WALK_ENTRIES-1:0] walk_match;
  wire [WALK_ENTRIES-1:0] walk_same;

  // Address-fence compare of every walk that is busy and not freed in the
  // compare cycle, at the block that a leaf at the walk's level maps.
  reg [WALK_ENTRIES-1:0] afence_hit;
  wire [WALK_ENTRIES-1:0] afence_now;
  wire [WALK_ENTRIES-1:0] walk_cancel = walk_busy & (walk_dead | afence_hit);

  for (genvar w = 0; w < WALK_ENTRIES; w = w + 1) begin : g_afence
    wire [PAGE_W-1:0] differ = walk_page[w] ^ fnc_afence_page;
    wire [LEVEL_W-1:0] level = ptw_lvl_all[w*LEVEL_W+:LEVEL_W];
    wire freed = fe_wfree_vld && fe_wfree_walk == w;

    assign afence_now[w] = fnc_afence_vld && fnc_afence_mask[walk_slot[w]] && ptw_s1_all[w] &&
        walk_busy[w] && !freed && (differ >> (LEVEL_INDEX_W * level)) == '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afence_hit <= '0;
    end else begin
      afence_hit <= afence_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy   <= '0;
      walk_done   <= '0;
      walk_dead   <= '0;
      walk_filled <= '0;
      for (int w = 0; w < WALK_ENTRIES; w++) begin
        walk_age[w] <= 2'd0;
      end
    end else begin
      for (int w = 0; w < WALK_ENTRIES; w++) begin
        if (walk_filled[w] && walk_age[w] != 2'd3) begin
          walk_age[w] <= walk_age[w] + 2'd1;
        end
        if (ptw_filled[w]) begin
          walk_filled[w] <= 1'b1;
          walk_age[w] <= 2'd1;
        end
        if (walk_busy[w] && (ctx_kill[walk_slot[w]] || afence_hit[w])) begin
          walk_dead[w] <= 1'b1;
        end
        if ((ptw_fin_vld && ptw_fin_walk == w) || (ptw_self_vld && ptw_self_walk == w) ||
            ptw_drop[w]) begin
          walk_done[w] <= 1'b1;
        end
        if (fe_wfree_vld && fe_wfree_walk == w) begin
          walk_busy[w] <= 1'b0;
        end
        if (fe_wst_vld && fe_wst_walk == w) begin
          walk_busy[w] <= 1'b1;
          walk_done[w] <= 1'b0;
          walk_dead[w] <= 1'b0;
          walk_filled[w] <= 1'b0;
          walk_age[w] <= 2'd0;
          walk_page[w] <= fe_wst_page;
          walk_slot[w] <= fe_wst_slot;
          walk_epoch[w] <= fe_wst_epoch;
        end
      end
    end
  end

  generate
    for (genvar w = 0; w < WALK_ENTRIES; w = w + 1) begin : g_walk
      assign walk_match[w] = walk_busy[w] && !walk_cancel[w] && !(walk_filled[w] && walk_age[w] == 2'd3);
      assign walk_same[w] = walk_match[w] && walk_page[w] == fe_wst_page && walk_slot[w] == fe_wst_slot
          && walk_epoch[w] == fe_wst_epoch;
    end
  endgenerate

  // finished walks that hold entries, and those that the early free may take
  wire [WALK_ENTRIES-1:0] walk_held = walk_busy & walk_done;
  wire [WALK_ENTRIES-1:0] walk_settled;
  wire [WALK_ENTRIES-1:0] walk_waited;
  wire [WALK_ENTRIES-1:0] early_ok;
  wire [WALK_W:0] held_count = (WALK_W + 1)'($countones(walk_held));

  for (genvar w = 0; w < WALK_ENTRIES; w = w + 1) begin : g_held
    wire [PEND-1:0] waiting;

    for (genvar e = 0; e < PEND; e = e + 1) begin : g_wait
      assign waiting[e] = fe_pend_wait[e*WALK_ENTRIES+w];
    end

    assign walk_settled[w] = walk_filled[w] && walk_age[w] == 2'd3;
    assign walk_waited[w] = waiting != '0;
    assign early_ok[w] = walk_held[w] && !walk_waited[w] && !ptw_fill_busy[w] && !fe_walk_hit_l3[w];
  end

  // outstanding requests and pending entries, by {port, id}
  reg [PEND-1:0] outstanding;
  reg [PEND-1:0] pending;
  reg [SLOT_W-1:0] pending_slot[PEND];
  wire [PEND-1:0] answered;
  wire [PORTS-1:0] answer_pending;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [PEND_W-1:0] entry = {p[0], fe_ans_id[p*ID_W+:ID_W]};
      wire [WALK_W-1:0] walk = fe_ans_walk[p*WALK_W+:WALK_W];

      for (genvar i = 0; i < IDS; i = i + 1) begin : g_id
        assign answered[p*IDS+i] = fe_ans_vld[p] && fe_ans_id[p*ID_W+:ID_W] == i;
      end

      // every walk-lane answer goes to a pending request
      assign answer_pending[p] = !fe_ans_vld[p] || pending[entry];

      assert property (@(posedge clk) disable iff (!check_on) fe_ans_vld[p] |-> pending[entry]);

      // a request of a slot killed in this cycle gets RETRY
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] && ctx_kill[pending_slot[entry]] |-> fe_ans_retry[p]);

      // an answer from a finishing walk names that walk
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] && fe_ans_fin[p] |-> ptw_fin_vld && walk == ptw_fin_walk);

      // an answer from a held result needs a finished walk
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] && !fe_ans_fin[p] && !fe_ans_retry[p] |-> walk < WALK_ENTRIES && walk_busy[walk]
          && walk_done[walk]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      pending <= '0;
    end else begin
      for (int e = 0; e < PEND; e++) begin
        if (answered[e]) begin
          outstanding[e] <= 1'b0;
          pending[e] <= 1'b0;
        end
      end
      if (vld_l3 && !rsp_miss_l3) begin
        outstanding[entry_l3] <= 1'b0;
      end
      if (vld_l3 && rsp_miss_l3) begin
        pending[entry_l3] <= 1'b1;
      end
      if (accept) begin
        outstanding[accept_entry] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (vld_l3 && rsp_miss_l3) begin
      pending_slot[entry_l3] <= slot_l3;
    end
  end

  // request IDs are unique among outstanding requests of a port
  assert property (@(posedge clk) disable iff (!check_on)
      accept |-> !outstanding[accept_entry] || (vld_l3 && !rsp_miss_l3 && entry_l3 == accept_entry));

  // the pending table takes a miss only into a free entry
  assert property (@(posedge clk) disable iff (!check_on) vld_l3 && rsp_miss_l3 |-> !pending[entry_l3]);

  // no two matchable walks for one (page, slot, epoch)
  generate
    for (genvar i = 0; i < WALK_ENTRIES; i = i + 1) begin : g_pair_row
      for (genvar j = i + 1; j < WALK_ENTRIES; j = j + 1) begin : g_pair_col
        assert property (@(posedge clk) disable iff (!check_on)
            !(walk_match[i] && walk_match[j] && walk_page[i] == walk_page[j]
            && walk_slot[i] == walk_slot[j] && walk_epoch[i] == walk_epoch[j]));
      end
    end
  endgenerate

  // a walk started from L3 carries the lookup and its descriptor
  assert property (@(posedge clk) disable iff (!check_on)
      fe_start_l3 |-> fe_wst_vld && fe_wst_page == page_l3 && fe_wst_slot == slot_l3
      && fe_wst_epoch == epoch_l3 && fe_wst_ws == ptw_ws_l3);

  // Descriptor kept by each pending entry, and whether its slot was killed
  // since the walk caches were read. A kill in the lookup's L1 follows a
  // retirement in its L0, and both caches already miss for it then, so the
  // window opens in L2.
  reg killed_l3;
  reg [WS_W-1:0] kept_ws[PEND];
  reg [PEND-1:0] kept_killed;
  reg [WS_W-1:0] picked_ws;
  reg picked_killed;

  always @(posedge clk) begin
    killed_l3 <= ctx_kill[slot_l2];
    if (vld_l3 && rsp_miss_l3) begin
      kept_ws[entry_l3] <= ptw_ws_l3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_killed <= '0;
    end else begin
      for (int e = 0; e < PEND; e++) begin
        if (vld_l3 && rsp_miss_l3 && entry_l3 == e) begin
          kept_killed[e] <= killed_l3 || ctx_kill[slot_l3];
        end else if (ctx_kill[pending_slot[e]]) begin
          kept_killed[e] <= 1'b1;
        end
      end
    end
  end

  always @(*) begin
    picked_ws = '0;
    picked_killed = 1'b0;
    for (int e = 0; e < PEND; e++) begin
      if (fe_queue_pick[e]) begin
        picked_ws = kept_ws[e];
        picked_killed = kept_killed[e] || ctx_kill[pending_slot[e]];
      end
    end
  end

  // a walk started from the queue carries its leader's kept descriptor, and
  // never a hit bit across a kill of the slot
  p_queue_ws :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wst_vld && !fe_start_l3 |-> fe_queue_pick != '0 && fe_wst_ws == picked_ws);
  p_queue_ws_kill :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wst_vld && !fe_start_l3 && fe_wst_ws[WS_HIT_BIT] |-> !picked_killed);

  // walk start and free
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wst_vld |-> fe_wst_walk < WALK_ENTRIES && !walk_busy[fe_wst_walk]);

  assert property (@(posedge clk) disable iff (!check_on) fe_wst_vld |-> walk_same == '0);

  assert property (@(posedge clk) disable iff (!check_on)
      fe_wfree_vld |-> fe_wfree_walk < WALK_ENTRIES && walk_busy[fe_wfree_walk] && walk_done[fe_wfree_walk]
      && (walk_settled[fe_wfree_walk] || early_ok[fe_wfree_walk]));

  // A walk starts only on a free walker context, and a free context finds a
  // free entry while at most WALKS finished walks hold entries.
  p_start_context :
  assert property (@(posedge clk) disable iff (!check_on) fe_wst_vld |-> ptw_start_rdy);
  p_entry_for_context :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_start_rdy && held_count <= WALKS |-> walk_busy != {WALK_ENTRIES{1'b1}});

  // Early free: while WALKS or more finished walks hold entries and no entry
  // is freed the normal way, one that can go is freed in every cycle.
  p_early_free :
  assert property (@(posedge clk) disable iff (!check_on)
      held_count >= WALKS && early_ok != '0 |-> fe_wfree_vld);
  p_early_settled :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wfree_vld && !walk_settled[fe_wfree_walk] |-> held_count >= WALKS);

  assert property (@(posedge clk) disable iff (!check_on) fe_ev_walk == fe_wst_vld);
  assert property (@(posedge clk) disable iff (!check_on) fe_walk_busy == walk_busy);

  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fin_vld |-> ptw_fin_walk < WALK_ENTRIES && walk_busy[ptw_fin_walk] && !walk_done[ptw_fin_walk]);

  // A walk that reads nothing finishes on ptw_self in the cycle after its
  // start, and never also on ptw_fin.
  reg [WALK_ENTRIES-1:0] walk_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_started <= '0;
    else walk_started <= fe_wst_vld ? WALK_ENTRIES'(1) << fe_wst_walk : '0;
  end

  assert property (@(posedge clk) disable iff (!check_on)
      ptw_self_vld |-> ptw_self_walk < WALK_ENTRIES && walk_started[ptw_self_walk]
      && !walk_done[ptw_self_walk]);
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_self_vld && ptw_fin_vld |-> ptw_self_walk != ptw_fin_walk);

  // A walk is dropped only while it runs and is killed or cancelled, and
  // never also finishes in that cycle. A read after a walk's first is
  // reported only while the walk runs.
  generate
    for (genvar w = 0; w < WALK_ENTRIES; w = w + 1) begin : g_drop
      p_drop_running :
      assert property (@(posedge clk) disable iff (!check_on)
          ptw_drop[w] |-> walk_busy[w] && !walk_done[w] && (walk_cancel[w] || ctx_kill[walk_slot[w]]));
      p_drop_alone :
      assert property (@(posedge clk) disable iff (!check_on)
          ptw_drop[w] |-> !(ptw_fin_vld && ptw_fin_walk == w) && !(ptw_self_vld && ptw_self_walk == w));
    end
  endgenerate

  p_next_running :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_next_vld |-> ptw_next_walk < WALK_ENTRIES && walk_busy[ptw_next_walk] && !walk_done[ptw_next_walk]
      && !(ptw_fin_vld && ptw_fin_walk == ptw_next_walk) && !(ptw_self_vld && ptw_self_walk == ptw_next_walk));

  // pending-entry states are exclusive, and a follower's leader is queued
  generate
    for (genvar e = 0; e < PEND; e = e + 1) begin : g_entry
      wire [ WALK_ENTRIES-1:0] wait_on = fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES];
      wire [PEND_W-1:0] leader = fe_pend_leader[e*PEND_W+:PEND_W];

      assert property (@(posedge clk) disable iff (!check_on) $onehot0(
          {fe_pend_lead[e], fe_pend_follow[e], fe_pend_stale[e], wait_on}
      ));

      assert property (@(posedge clk) disable iff (!check_on) (wait_on & ~fe_walk_busy) == '0);

      assert property (@(posedge clk) disable iff (!check_on) fe_pend_follow[e] |-> fe_pend_lead[leader]);

      // a kill turns every request of the slot that is not answered now stale
      assert property (@(posedge clk) disable iff (!check_on)
          pending[e] && ctx_kill[pending_slot[e]] && !answered[e] |=> fe_pend_stale[e]);

      assert property (@(posedge clk) disable iff (!check_on)
          pending[e] == (fe_pend_lead[e] || fe_pend_follow[e] || fe_pend_stale[e] || wait_on != '0));
    end
  endgenerate

  // the queue takes misses only into idle entries, and starts its oldest
  // ready leader whenever a walk entry and a walker context are free
  assert property (@(posedge clk) disable iff (!check_on)
      (fe_pend_write & (fe_pend_lead | fe_pend_follow | fe_pend_stale)) == '0);

  assert property (@(posedge clk) disable iff (!check_on) $onehot0(fe_queue_pick));

  assert property (@(posedge clk) disable iff (!check_on) fe_queue_any |-> !fe_start_l3);

  // the leader that starts is the oldest one that can
  reg [31:0] now;
  reg [31:0] arrival[PEND];
  reg [31:0] oldest_ready;
  reg [31:0] picked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1;
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < PEND; e++) begin
      if (fe_pend_write[e]) begin
        arrival[e] <= now;
      end
    end
  end

  always @(*) begin
    oldest_ready = '1;
    picked = '1;
    for (int e = 0; e < PEND; e++) begin
      if (fe_queue_ready[e] && arrival[e] < oldest_ready) begin
        oldest_ready = arrival[e];
      end
      if (fe_queue_pick[e]) begin
        picked = arrival[e];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!check_on) fe_queue_any |-> picked == oldest_ready);

  assert property (@(posedge clk) disable iff (!check_on)
      fe_queue_any && walk_busy != {WALK_ENTRIES{1'b1}} && ptw_start_rdy |-> fe_wst_vld);

  // address-fence cancel
  assert property (@(posedge clk) disable iff (!check_on) fe_walk_cancel == walk_cancel);

  assert property (@(posedge clk) disable iff (!check_on) (afence_hit & ~walk_busy) == '0);

  assert property (@(posedge clk) disable iff (!check_on) fe_wst_vld |-> !fe_walk_cancel[fe_wst_walk]);

  for (genvar w = 0; w < WALK_ENTRIES; w = w + 1) begin : g_cancel
    wire [PEND-1:0] waiting;

    for (genvar e = 0; e < PEND; e = e + 1) begin : g_waiting
      assign waiting[e] = fe_pend_wait[e*WALK_ENTRIES+w];
    end

    // a cancelled walk takes no new waiter and keeps none
    assert property (@(posedge clk) disable iff (!check_on)
        fe_walk_cancel[w] && !(fe_wfree_vld && fe_wfree_walk == w) |=> waiting == '0);

    // its answers are RETRY
    for (genvar q = 0; q < PORTS; q = q + 1) begin : g_answer_port
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[q] && fe_ans_walk[q*WALK_W+:WALK_W] == w && fe_walk_cancel[w] |->
          fe_ans_retry[q]);
    end
  end

  // Fence marks. An entry that turns stale while the window is open is
  // marked until its answer, and no other entry is. fe_fence_stale is the
  // registered "some entry is marked", which the fence engine waits for.
  reg [PEND-1:0] stale_before;
  reg [PEND-1:0] mark_expected_q;
  reg window_before;
  reg [ID_W+1:0] window_closed;
  wire [PEND-1:0] mark_expected = fe_pend_stale & (mark_expected_q | (~stale_before & {PEND{window_before}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_before <= '0;
      mark_expected_q <= '0;
      window_before <= 1'b0;
      window_closed <= '0;
    end else begin
      stale_before <= fe_pend_stale;
      mark_expected_q <= mark_expected;
      window_before <= fnc_stale_mark;
      if (fnc_stale_mark) window_closed <= '0;
      else if (window_closed != '1) window_closed <= window_closed + 1'b1;
    end
  end

  a_mark_expected :
  assert property (@(posedge clk) disable iff (!check_on) fe_pend_mark == mark_expected);

  a_fence_stale :
  assert property (@(posedge clk) disable iff (!check_on) fe_fence_stale == (fe_pend_mark != '0));

  // Walk-lane order. Every port answers, of its ready waiters and stale
  // entries, the one with the smallest count, the oldest first among equal
  // counts. The first waiter of the walk that finishes now on ptw_fin takes
  // part with its count for the finish. From P+6, while a port has a marked
  // entry, only waiters with a clear spent flag take part, and with none of
  // them the port answers its lowest mark. Marks are set only while
  // fnc_stale_mark is high, so a mark with the window closed is after it.
  //
  // The walk ages and spares, the counts and debts and the spent flags are
  // kept here from the starts, merges, reads, finishes and answers seen. A
  // walk's age counts the cycles since its start, up to 15, and stops at its
  // finish, and its spare counts the ptw_next pulses, up to 15. A request
  // that starts a walk, or joins the walk that its leader starts, counts 0,
  // one that merges onto a running walk the walk's age, and one that merges
  // onto a walk that finishes then or has finished the age plus the spare,
  // at most 15, less one. A queued request holds a debt, which grows by one
  // in every cycle in which it could have started but another leader took
  // the start, its L3 cycle included. The finish on ptw_fin gives a waiter
  // its count plus the spare, at most 15, or with a debt the spare less the
  // debt, at least 0, and counts it down at once. A finish on ptw_self puts
  // a debt to 0. A waiter's count goes down in every cycle after its walk's
  // finish, down to 0. A stale entry counts 7 in its first stale cycle and
  // one less in each cycle after. An ID answered from P+6 while its port has
  // a mark is spent until the port has none.
  localparam [3:0] COUNT_MAX = 4'd15;

  function automatic [ID_W-1:0] lowest_id(input [IDS-1:0] mask);
    lowest_id = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (mask[i]) lowest_id = ID_W'(i);
    end
  endfunction

  function automatic [3:0] add_sat(input [3:0] a, input [3:0] b);
    add_sat = (5'(a) + 5'(b) > 5'(COUNT_MAX)) ? COUNT_MAX : a + b;
  endfunction

  function automatic [3:0] step_down(input [3:0] a);
    step_down = (a == '0) ? '0 : a - 4'd1;
  endfunction

  // count of a waiter at its walk's finish, before it goes down
  function automatic [3:0] finish_count(input has_debt, input [3:0] count, input [3:0] spare);
    if (has_debt) finish_count = (spare > count) ? spare - count : '0;
    else finish_count = add_sat(count, spare);
  endfunction

  wire [WALK_ENTRIES-1:0] walk_fin_now = ptw_fin_vld ? WALK_ENTRIES'(1) << ptw_fin_walk : '0;
  wire [WALK_ENTRIES-1:0] walk_self_now = ptw_self_vld ? WALK_ENTRIES'(1) << ptw_self_walk : '0;
  wire [WALK_ENTRIES-1:0] walk_finished = walk_busy & walk_done;
  wire [WALK_ENTRIES-1:0] walk_next_now = ptw_next_vld ? WALK_ENTRIES'(1) << ptw_next_walk : '0;
  wire walk_idle = ptw_start_rdy && walk_busy != {WALK_ENTRIES{1'b1}};
  wire stale_l3 = ctx_epoch_all[EPOCH_W*slot_l3+:EPOCH_W] != epoch_l3 || ctx_kill[slot_l3];
  wire live_l3 = ctx_state_all[2*slot_l3+:2] == SLOT_LIVE;
  wire start_l3 = fe_wst_vld && fe_wst_page == page_l3 && fe_wst_slot == slot_l3 &&
      fe_wst_epoch == epoch_l3;

  reg [3:0] walk_count[WALK_ENTRIES];
  reg [3:0] walk_spare[WALK_ENTRIES];
  reg [3:0] slack[PEND];
  reg [PEND-1:0] debt;
  reg [2:0] stale_count[PEND];
  reg [3:0] merge_count;
  reg merge_spare;
  reg [PAGE_W-1:0] pending_page[PEND];
  reg [EPOCH_W-1:0] pending_epoch[PEND];

  always @(posedge clk) begin
    if (vld_l3 && rsp_miss_l3) begin
      pending_page[entry_l3]  <= page_l3;
      pending_epoch[entry_l3] <= epoch_l3;
    end
  end

  // the count of a miss written in L3 that merges
  always @(*) begin
    merge_count = '0;
    merge_spare = 1'b0;
    for (int w = 0; w < WALK_ENTRIES; w++) begin
      if (fe_walk_hit_l3[w]) begin
        merge_count = (walk_done[w] || walk_fin_now[w]) ?
            step_down(add_sat(walk_count[w], walk_spare[w])) : walk_count[w];
        merge_spare = walk_spare[w] != '0;
      end
    end
  end

  // per pending entry: it could start now, it starts now, and its walk
  reg [PEND-1:0] could_start;
  reg [PEND-1:0] starting;
  reg [PEND-1:0] wait_fin;
  reg [PEND-1:0] wait_self;
  reg [PEND-1:0] wait_done;
  reg [3:0] wait_spare[PEND];

  always @(*) begin
    for (int e = 0; e < PEND; e++) begin
      could_start[e] = ctx_state_all[2*pending_slot[e]+:2] == SLOT_LIVE &&
          ctx_epoch_all[EPOCH_W*pending_slot[e]+:EPOCH_W] == pending_epoch[e] &&
          !ctx_kill[pending_slot[e]];
      starting[e] = fe_wst_vld && fe_wst_page == pending_page[e] && fe_wst_slot == pending_slot[e] &&
          fe_wst_epoch == pending_epoch[e];
      wait_fin[e] = (fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] & walk_fin_now) != '0;
      wait_self[e] = (fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] & walk_self_now) != '0;
      wait_done[e] = (fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] & walk_finished) != '0;
      wait_spare[e] = '0;
      for (int w = 0; w < WALK_ENTRIES; w++) begin
        if (fe_pend_wait[e*WALK_ENTRIES+w]) wait_spare[e] = walk_spare[w];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WALK_ENTRIES; w++) begin
        walk_count[w] <= '0;
        walk_spare[w] <= '0;
      end
      for (int e = 0; e < PEND; e++) begin
        slack[e] <= '0;
        stale_count[e] <= 3'd7;
      end
      debt <= '0;
    end else begin
      for (int w = 0; w < WALK_ENTRIES; w++) begin
        if (fe_wst_vld && fe_wst_walk == w) begin
          walk_count[w] <= 4'd1;
          walk_spare[w] <= '0;
        end else begin
          if (walk_busy[w] && !walk_done[w] && !walk_fin_now[w] && walk_count[w] != COUNT_MAX)
            walk_count[w] <= walk_count[w] + 4'd1;
          if (walk_next_now[w] && walk_spare[w] != COUNT_MAX) walk_spare[w] <= walk_spare[w] + 4'd1;
        end
      end
      for (int e = 0; e < PEND; e++) begin
        if (fe_pend_write[e]) begin
          if (fe_walk_hit_l3 != '0 || start_l3) begin
            slack[e] <= merge_count;
            debt[e]  <= 1'b0;
          end else begin
            slack[e] <= (live_l3 && !stale_l3 && walk_idle) ? 4'd1 : 4'd0;
            debt[e]  <= 1'b1;
          end
        end else if ((fe_pend_lead[e] || fe_pend_follow[e]) && !starting[e]) begin
          if (could_start[e] && walk_idle) slack[e] <= add_sat(slack[e], 4'd1);
        end else if (wait_fin[e]) begin
          slack[e] <= step_down(finish_count(debt[e], slack[e], wait_spare[e]));
          debt[e]  <= 1'b0;
        end else if (wait_self[e] && debt[e]) begin
          slack[e] <= '0;
          debt[e]  <= 1'b0;
        end else if (wait_done[e]) begin
          slack[e] <= step_down(slack[e]);
        end
        if (!fe_pend_stale[e]) stale_count[e] <= 3'd7;
        else if (stale_count[e] != '0) stale_count[e] <= stale_count[e] - 3'd1;
      end
    end
  end

  // The design's ages, spares, counts and debts are the ones kept here.
  generate
    for (genvar w = 0; w < WALK_ENTRIES; w = w + 1) begin : g_age
      a_walk_age :
      assert property (@(posedge clk) disable iff (!check_on)
          walk_busy[w] |-> fe_walk_age[w*4+:4] == walk_count[w] && fe_walk_spare[w*4+:4] == walk_spare[w]);
    end

    for (genvar e = 0; e < PEND; e = e + 1) begin : g_count
      a_pend_count :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_pend_lead[e] || fe_pend_follow[e] || fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] != '0 |->
          fe_pend_slack[e*4+:4] == slack[e] && fe_pend_debt[e] == debt[e]);
      a_stale_count :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_pend_stale[e] |-> fe_pend_slack[e*4+:4] == 4'(stale_count[e]));
    end
  endgenerate

  wire [PORTS-1:0] cover_fin_marks;
  wire [PORTS-1:0] cover_mark_after_walk;
  wire [PORTS-1:0] cover_due_before_fin;
  wire [PORTS-1:0] cover_fin_before_due;
  wire [PORTS-1:0] cover_ready_passed;
  wire [PORTS-1:0] cover_due_marks;
  wire [PORTS-1:0] cover_stale_first;
  wire [PORTS-1:0] cover_younger_first;
  wire [PORTS-1:0] cover_fin_passed;

  for (genvar q = 0; q < PORTS; q = q + 1) begin : g_order
    wire [IDS-1:0] marked = fe_pend_mark[q*IDS+:IDS];
    wire [IDS-1:0] stale = fe_pend_stale[q*IDS+:IDS];
    wire [IDS-1:0] fin_wait;
    wire [IDS-1:0] ready;
    wire [3:0] key[IDS];
    wire [ID_W-1:0] answer_id = fe_ans_id[q*ID_W+:ID_W];
    wire [WALK_W-1:0] answer_walk = fe_ans_walk[q*WALK_W+:WALK_W];
    wire answer = fe_ans_vld[q];
    wire answer_fin = fe_ans_fin[q];
    wire answer_waits = answer_walk < WALK_ENTRIES &&
        fe_pend_wait[{q[0], answer_id}*WALK_ENTRIES+answer_walk];

    for (genvar i = 0; i < IDS; i = i + 1) begin : g_wait
      wire [WALK_ENTRIES-1:0] wait_on = fe_pend_wait[(q*IDS+i)*WALK_ENTRIES+:WALK_ENTRIES];

      assign fin_wait[i] = (wait_on & walk_fin_now) != '0;
      assign ready[i] = (wait_on & walk_finished) != '0;
      assign key[i] = stale[i] ? 4'(stale_count[q*IDS+i]) : slack[q*IDS+i];
    end

    reg [IDS-1:0] spent_q;
    reg walk_beside_q;
    wire any_mark = marked != '0;
    wire marks_after = !fnc_stale_mark && any_mark;
    wire [IDS-1:0] spent = spent_q & {IDS{any_mark}};
    wire [IDS-1:0] clear = marks_after ? ~spent : '1;
    wire [IDS-1:0] choice = marks_after ? ready & clear : ready | stale;
    wire [IDS-1:0] fin_clear = fin_wait & clear;
    wire [ID_W-1:0] stale_first = lowest_id(any_mark ? marked : stale);
    wire mark_answer = answer && fe_ans_retry[q] && marked[answer_id];

    // The pick, by count and then by arrival: pending entries are written
    // in the order of acceptance. The first waiter of the finishing walk
    // goes when its count for the finish is below the pick's, or equal and
    // it is older.
    reg [ID_W-1:0] first_pick;
    reg [ID_W-1:0] first_fin;
    reg [3:0] fin_key;
    reg fin_first;
    reg answer_oldest;
    reg older_ready_behind;

    always @(*) begin
      first_pick = lowest_id(choice);
      first_fin  = lowest_id(fin_clear);
      for (int i = 0; i < IDS; i++) begin
        if (choice[i] && (key[i] < key[first_pick] ||
                          key[i] == key[first_pick] && arrival[q*IDS+i] < arrival[q*IDS+first_pick]))
          first_pick = ID_W'(i);
        if (fin_clear[i] && arrival[q*IDS+i] < arrival[q*IDS+first_fin]) first_fin = ID_W'(i);
      end
      fin_key = finish_count(debt[q*IDS+first_fin], slack[q*IDS+first_fin],
                             wait_spare[q*IDS+first_fin]);
      fin_first = fin_clear != '0 && (choice == '0 || fin_key < key[first_pick] ||
          fin_key == key[first_pick] && arrival[q*IDS+first_fin] < arrival[q*IDS+first_pick]);
      answer_oldest = answer_walk < WALK_ENTRIES;
      older_ready_behind = 1'b0;
      for (int i = 0; i < IDS; i++) begin
        if (answer_walk < WALK_ENTRIES && fe_pend_wait[(q*IDS+i)*WALK_ENTRIES+answer_walk] &&
            arrival[q*IDS+i] < arrival[{q[0], answer_id}])
          answer_oldest = 1'b0;
        if (choice[i] && ready[i] && arrival[q*IDS+i] < arrival[{q[0], answer_id}] &&
            key[answer_id] < key[i])
          older_ready_behind = 1'b1;
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spent_q <= '0;
        walk_beside_q <= 1'b0;
      end else begin
        for (int i = 0; i < IDS; i++) begin
          if (!any_mark) spent_q[i] <= 1'b0;
          else if (!fnc_stale_mark && answer && answer_id == i) spent_q[i] <= 1'b1;
        end
        if (!any_mark) walk_beside_q <= 1'b0;
        else if (marks_after && answer && !mark_answer) walk_beside_q <= 1'b1;
      end
    end

    // the first waiter of the finishing walk
    a_lane_fin :
    assert property (@(posedge clk) disable iff (!check_on)
        fin_first |-> answer && answer_fin && answer_id == first_fin);

    // the pick
    a_lane_pick :
    assert property (@(posedge clk) disable iff (!check_on)
        choice != '0 && !fin_first |-> answer && !answer_fin && answer_id == first_pick &&
        (stale[first_pick] ? fe_ans_retry[q] : answer_waits));

    // after the window, the lowest mark
    a_lane_stale :
    assert property (@(posedge clk) disable iff (!check_on)
        choice == '0 && fin_clear == '0 && stale != '0 |->
        answer && fe_ans_retry[q] && answer_id == stale_first && (!marks_after || mark_answer));

    a_lane_idle :
    assert property (@(posedge clk) disable iff (!check_on)
        choice == '0 && fin_clear == '0 && stale == '0 |-> !answer);

    // A walk's waiters on the port answer oldest first. Spent flags can hold
    // an older waiter behind the marks while a younger one goes, so this
    // holds only while the port has no mark.
    a_walk_oldest :
    assert property (@(posedge clk) disable iff (!check_on)
        answer && answer_waits && !any_mark |-> answer_oldest);

    wire [IDS-1:0] due;

    for (genvar i = 0; i < IDS; i = i + 1) begin : g_due
      assign due[i] = choice[i] && key[i] == '0;
    end

    assign cover_fin_marks[q] = marks_after && answer && answer_fin;
    assign cover_mark_after_walk[q] = marks_after && mark_answer && walk_beside_q;
    assign cover_due_before_fin[q] = answer && !answer_fin && due[answer_id] && fin_clear != '0;
    assign cover_fin_before_due[q] = answer && answer_fin && due != '0;
    assign cover_ready_passed[q] = answer && answer_fin && (choice & ready & ~due) != '0;
    assign cover_due_marks[q] = marks_after && answer && !answer_fin && due[answer_id];
    assign cover_stale_first[q] = answer && !answer_fin && stale[answer_id] &&
        ((choice & ready) != '0 || fin_clear != '0);
    assign cover_younger_first[q] = answer && !answer_fin && older_ready_behind;
    assign cover_fin_passed[q] = answer && !answer_fin && fin_clear != '0 && key[answer_id] < fin_key;
  end

  // No entry is marked from P+14. window_closed is 0 in P+6, the first
  // cycle after the window, and every answer from there sets a clear flag.
  a_mark_drained :
  assert property (@(posedge clk) disable iff (!check_on)
      window_closed >= IDS |-> fe_pend_mark == '0);

  // A miss gets its entry at the end of L3 and is answered later.
  generate
    for (genvar q = 0; q < PORTS; q = q + 1) begin : g_answer_write
      a_answer_after_write :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[q] |-> !fe_pend_write[{q[0], fe_ans_id[q*ID_W+:ID_W]}]);
    end
  endgenerate

  // Entries with a debt at their walk's finish, merges onto a walk with a
  // spare, and drops of two walks or more in one cycle.
  wire cover_debt_finish;
  wire cover_merge_spare = vld_l3 && rsp_miss_l3 && !stale_l3 && fe_walk_hit_l3 != '0 && merge_spare;
  wire cover_drop_pair = $countones(ptw_drop) >= 2;
  reg [PEND-1:0] debt_finish;

  always @(*) begin
    for (int e = 0; e < PEND; e++) debt_finish[e] = wait_fin[e] && debt[e] && slack[e] != '0;
  end

  assign cover_debt_finish = debt_finish != '0;

  // cover points, printed at the end of the run
  int fin_marks_count;
  int mark_after_walk_count;
  int due_before_fin_count;
  int fin_before_due_count;
  int ready_passed_count;
  int due_marks_count;
  int stale_first_count;
  int younger_first_count;
  int fin_passed_count;
  int merge_spare_count;
  int debt_finish_count;
  int drop_pair_count;

  always @(posedge clk) begin
    if (check_on) begin
      fin_marks_count <= fin_marks_count + $countones(cover_fin_marks);
      mark_after_walk_count <= mark_after_walk_count + $countones(cover_mark_after_walk);
      due_before_fin_count <= due_before_fin_count + $countones(cover_due_before_fin);
      fin_before_due_count <= fin_before_due_count + $countones(cover_fin_before_due);
      ready_passed_count <= ready_passed_count + $countones(cover_ready_passed);
      due_marks_count <= due_marks_count + $countones(cover_due_marks);
      stale_first_count <= stale_first_count + $countones(cover_stale_first);
      younger_first_count <= younger_first_count + $countones(cover_younger_first);
      fin_passed_count <= fin_passed_count + $countones(cover_fin_passed);
      merge_spare_count <= merge_spare_count + int'(cover_merge_spare);
      debt_finish_count <= debt_finish_count + $countones(debt_finish);
      drop_pair_count <= drop_pair_count + int'(cover_drop_pair);
    end
  end

  initial begin
    fin_marks_count = 0;
    mark_after_walk_count = 0;
    due_before_fin_count = 0;
    fin_before_due_count = 0;
    ready_passed_count = 0;
    due_marks_count = 0;
    stale_first_count = 0;
    younger_first_count = 0;
    fin_passed_count = 0;
    merge_spare_count = 0;
    debt_finish_count = 0;
    drop_pair_count = 0;
  end

  final
    $display(
        "  fe checker: %0d check-cycle answers beside marks, %0d marks after a walk answer, %0d due answers ahead of a finishing walk, %0d finishing walks ahead of due answers, %0d ready waiters passed by a finishing walk, %0d due answers beside marks, %0d stale entries ahead of waiters, %0d smaller counts ahead of older ready waiters, %0d finishing walks passed by a smaller count, %0d merges with a spare, %0d debts at a finish, %0d cycles with two drops or more",
        fin_marks_count, mark_after_walk_count, due_before_fin_count, fin_before_due_count,
        ready_passed_count, due_marks_count, stale_first_count, younger_first_count, fin_passed_count,
        merge_spare_count, debt_finish_count, drop_pair_count);

  // single-cycle forms for formal
  always @(posedge clk) begin
    if (check_on) begin
      a_one_accept_imm : assert (!(i_accept && d_accept));
      a_pend_free_imm : assert (!(vld_l3 && rsp_miss_l3 && pending[entry_l3]));
      a_start_free_imm : assert (!(fe_wst_vld && fe_walk_busy[fe_wst_walk]));
      a_free_settled_imm :
      assert (!(fe_wfree_vld && !walk_settled[fe_wfree_walk] && !early_ok[fe_wfree_walk]));
      a_answer_pending_imm : assert (&answer_pending);
    end
  end

endmodule

bind vt_fe vt_fe_chk #(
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
) u_fe_chk (
    .*,
    .fe_pend_lead(u_pend.fe_pend_lead),
    .fe_pend_follow(u_pend.fe_pend_follow),
    .fe_pend_stale(u_pend.fe_pend_stale),
    .fe_pend_mark(u_pend.fe_pend_mark),
    .fe_pend_wait(u_pend.fe_pend_wait),
    .fe_pend_leader(u_pend.fe_pend_leader),
    .fe_pend_write(u_pend.fe_pend_write),
    .fe_queue_pick(u_pend.fe_queue_pick),
    .fe_queue_any(u_pend.fe_queue_any),
    .fe_queue_ready(u_pend.fe_queue_ready),
    .fe_start_l3(u_pend.fe_start_l3),
    .fe_walk_hit_l3(u_walk.fe_walk_hit_l3),
    .fe_walk_age(u_pend.fe_walk_age),
    .fe_walk_spare(u_pend.fe_walk_spare),
    .fe_pend_slack(u_pend.fe_pend_slack),
    .fe_pend_debt(u_pend.fe_pend_debt)
);
