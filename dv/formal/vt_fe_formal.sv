// Formal top for the request front end

module vt_fe_formal (
    clk,
    rst_n,
    ireq_valid,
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
    ctx_lst_l0,
    ctx_slot_l0,
    ctx_epoch_l0,
    rsp_miss_l3,
    ctx_state_all,
    ctx_epoch_all,
    ptw_ws_l3,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_self_vld,
    ptw_self_walk,
    ptw_drop,
    ptw_next_vld,
    ptw_next_walk,
    ptw_filled,
    ptw_start_rdy,
    ptw_fill_busy,
    fnc_afence_vld,
    fnc_afence_page,
    fnc_afence_mask,
    ptw_lvl_all,
    ptw_s1_all,
    fnc_stale_mark
);

  `include "vt_defs.vh"

  // With LIVENESS set, the environment is fair within these bounds and
  // every request must be answered within ANSWER_MAX cycles. With FREE set
  // as well, every walk must be freed within WALK_MAX cycles instead.
  parameter LIVENESS = 0;
  parameter FREE = 0;
  parameter FIN_MAX = 3;
  parameter FILL_MAX = 2;
  parameter SLOT_MAX = 3;
  parameter ANSWER_MAX = 17;
  parameter WALK_MAX = 12;

  localparam IDS = 1 << ID_W;
  localparam AGE_W = 6;
  localparam WAIT_W = 3;

  input clk;
  input rst_n;
  input ireq_valid;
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
  input dreq_valid;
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
  input arr_init_done;
  input arr_lkp_rdy;
  input [2-1:0] ctx_lst_l0;
  input [SLOT_W-1:0] ctx_slot_l0;
  input [EPOCH_W-1:0] ctx_epoch_l0;
  input rsp_miss_l3;
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [WS_W-1:0] ptw_ws_l3;
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input ptw_self_vld;
  input [WALK_W-1:0] ptw_self_walk;
  input [WALK_ENTRIES-1:0] ptw_drop;
  input ptw_next_vld;
  input [WALK_W-1:0] ptw_next_walk;
  input [WALK_ENTRIES-1:0] ptw_filled;
  input ptw_start_rdy;
  input [WALK_ENTRIES-1:0] ptw_fill_busy;
  input fnc_afence_vld;
  input [PAGE_W-1:0] fnc_afence_page;
  input [SLOTS-1:0] fnc_afence_mask;
  input [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  input [WALK_ENTRIES-1:0] ptw_s1_all;
  input fnc_stale_mark;

  wire ireq_ready;
  wire dreq_ready;
  wire fe_req_present;
  wire fe_vld_l0;
  wire [VPN_W-1:0] fe_vpn_l0;
  wire [KEY_W-1:0] fe_key_l0;
  wire fe_vld_l1;
  wire [PAGE_W-1:0] fe_page_l1;
  wire [SLOT_W-1:0] fe_slot_l1;
  wire fe_live_l1;
  wire [TC_W-1:0] fe_tc_l1;
  wire fe_vld_l2;
  wire fe_port_l2;
  wire [ID_W-1:0] fe_id_l2;
  wire [VPN_W-1:0] fe_vpn_l2;
  wire [ATTR_W-1:0] fe_attr_l2;
  wire [2-1:0] fe_lst_l2;
  wire [MODE_W-1:0] fe_s1mode_l2;
  wire [MODE_W-1:0] fe_s2mode_l2;
  wire fe_wst_vld;
  wire [WALK_W-1:0] fe_wst_walk;
  wire [PAGE_W-1:0] fe_wst_page;
  wire [SLOT_W-1:0] fe_wst_slot;
  wire [EPOCH_W-1:0] fe_wst_epoch;
  wire [WS_W-1:0] fe_wst_ws;
  wire fe_wfree_vld;
  wire [WALK_W-1:0] fe_wfree_walk;
  wire [PORTS-1:0] fe_ans_vld;
  wire [PORTS*ID_W-1:0] fe_ans_id;
  wire [PORTS*ATTR_W-1:0] fe_ans_attr;
  wire [PORTS*WALK_W-1:0] fe_ans_walk;
  wire [PORTS-1:0] fe_ans_retry;
  wire [PORTS-1:0] fe_ans_fin;
  wire fe_ev_walk;
  wire [WALK_ENTRIES-1:0] fe_walk_cancel;
  wire fe_fence_stale;

  // kill pulses, registered from the epoch advance as the slot table does
  reg [EPOCH_W*SLOTS-1:0] epoch_prev_q;
  reg epoch_prev_vld_q;
  reg [SLOTS-1:0] ctx_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_prev_vld_q <= 1'b0;
    else epoch_prev_vld_q <= 1'b1;
  end

  always @(posedge clk) epoch_prev_q <= ctx_epoch_all;

  always @* begin : p_kill
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      ctx_kill[s] = epoch_prev_vld_q &&
          ctx_epoch_all[EPOCH_W*s+:EPOCH_W] != epoch_prev_q[EPOCH_W*s+:EPOCH_W];
    end
  end

  vt_fe #(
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
  ) u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .ireq_valid(ireq_valid),
      .ireq_ready(ireq_ready),
      .ireq_id(ireq_id),
      .ireq_vpn(ireq_vpn),
      .ireq_acc(ireq_acc),
      .ireq_hlvx(ireq_hlvx),
      .ireq_priv(ireq_priv),
      .ireq_sum(ireq_sum),
      .ireq_mxr(ireq_mxr),
      .ireq_vmxr(ireq_vmxr),
      .ireq_v(ireq_v),
      .ireq_vmid(ireq_vmid),
      .ireq_asid(ireq_asid),
      .ireq_s1_mode(ireq_s1_mode),
      .ireq_s1_ppn(ireq_s1_ppn),
      .ireq_s2_mode(ireq_s2_mode),
      .ireq_s2_ppn(ireq_s2_ppn),
      .dreq_valid(dreq_valid),
      .dreq_ready(dreq_ready),
      .dreq_id(dreq_id),
      .dreq_vpn(dreq_vpn),
      .dreq_acc(dreq_acc),
      .dreq_hlvx(dreq_hlvx),
      .dreq_priv(dreq_priv),
      .dreq_sum(dreq_sum),
      .dreq_mxr(dreq_mxr),
      .dreq_vmxr(dreq_vmxr),
      .dreq_v(dreq_v),
      .dreq_vmid(dreq_vmid),
      .dreq_asid(dreq_asid),
      .dreq_s1_mode(dreq_s1_mode),
      .dreq_s1_ppn(dreq_s1_ppn),
      .dreq_s2_mode(dreq_s2_mode),
      .dreq_s2_ppn(dreq_s2_ppn),
      .arr_init_done(arr_init_done),
      .arr_lkp_rdy(arr_lkp_rdy),
      .fe_req_present(fe_req_present),
      .fe_vld_l0(fe_vld_l0),
      .fe_vpn_l0(fe_vpn_l0),
      .fe_key_l0(fe_key_l0),
      .ctx_lst_l0(ctx_lst_l0),
      .ctx_slot_l0(ctx_slot_l0),
      .ctx_epoch_l0(ctx_epoch_l0),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .fe_live_l1(fe_live_l1),
      .fe_tc_l1(fe_tc_l1),
      .fe_vld_l2(fe_vld_l2),
      .fe_port_l2(fe_port_l2),
      .fe_id_l2(fe_id_l2),
      .fe_vpn_l2(fe_vpn_l2),
      .fe_attr_l2(fe_attr_l2),
      .fe_lst_l2(fe_lst_l2),
      .fe_s1mode_l2(fe_s1mode_l2),
      .fe_s2mode_l2(fe_s2mode_l2),
      .rsp_miss_l3(rsp_miss_l3),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_kill(ctx_kill),
      .ptw_ws_l3(ptw_ws_l3),
      .ptw_start_rdy(ptw_start_rdy),
      .fe_wst_vld(fe_wst_vld),
      .fe_wst_walk(fe_wst_walk),
      .fe_wst_page(fe_wst_page),
      .fe_wst_slot(fe_wst_slot),
      .fe_wst_epoch(fe_wst_epoch),
      .fe_wst_ws(fe_wst_ws),
      .ptw_fin_vld(ptw_fin_vld),
      .ptw_fin_walk(ptw_fin_walk),
      .ptw_self_vld(ptw_self_vld),
      .ptw_self_walk(ptw_self_walk),
      .ptw_drop(ptw_drop),
      .ptw_next_vld(ptw_next_vld),
      .ptw_next_walk(ptw_next_walk),
      .ptw_filled(ptw_filled),
      .ptw_fill_busy(ptw_fill_busy),
      .fe_wfree_vld(fe_wfree_vld),
      .fe_wfree_walk(fe_wfree_walk),
      .fnc_afence_vld(fnc_afence_vld),
      .fnc_afence_page(fnc_afence_page),
      .fnc_afence_mask(fnc_afence_mask),
      .ptw_lvl_all(ptw_lvl_all),
      .ptw_s1_all(ptw_s1_all),
      .fe_walk_cancel(fe_walk_cancel),
      .fnc_stale_mark(fnc_stale_mark),
      .fe_fence_stale(fe_fence_stale),
      .fe_ans_vld(fe_ans_vld),
      .fe_ans_id(fe_ans_id),
      .fe_ans_attr(fe_ans_attr),
      .fe_ans_walk(fe_ans_walk),
      .fe_ans_retry(fe_ans_retry),
      .fe_ans_fin(fe_ans_fin),
      .fe_ev_walk(fe_ev_walk)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  integer e;
  integer s;
  integer w;

  // L3 of the lookup pipeline
  reg vld_l3_q;
  reg [PORTS*IDS-1:0] entry_l3_hot_q;
  reg [1:0] lst_l3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vld_l3_q <= 1'b0;
    else vld_l3_q <= fe_vld_l2;
  end

  always @(posedge clk) begin
    entry_l3_hot_q <= {{(PORTS * IDS - 1) {1'b0}}, 1'b1} << {fe_port_l2, fe_id_l2};
    lst_l3_q <= fe_lst_l2;
  end

  wire miss_l3 = vld_l3_q && rsp_miss_l3;
  wire hit_l3 = vld_l3_q && !rsp_miss_l3;

  // requests by {port, id}: outstanding from acceptance to either answer,
  // pending from the L3 miss to the walk-lane answer
  wire [PORTS*IDS-1:0] accept_hot =
      ({{(PORTS * IDS - 1) {1'b0}}, ireq_valid && ireq_ready} << {1'b0, ireq_id}) |
      ({{(PORTS * IDS - 1) {1'b0}}, dreq_valid && dreq_ready} << {1'b1, dreq_id});
  reg [PORTS*IDS-1:0] answer_hot;

  always @* begin
    for (e = 0; e < PORTS * IDS; e = e + 1) begin
      answer_hot[e] = fe_ans_vld[e/IDS] && fe_ans_id[(e/IDS)*ID_W+:ID_W] == e % IDS;
    end
  end

  reg [PORTS*IDS-1:0] outstanding_q;
  reg [PORTS*IDS-1:0] pending_q;
  reg [PORTS*IDS*AGE_W-1:0] age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {(PORTS * IDS) {1'b0}};
      pending_q <= {(PORTS * IDS) {1'b0}};
      age_q <= {(PORTS * IDS * AGE_W) {1'b0}};
    end else begin
      outstanding_q <= (outstanding_q & ~answer_hot & ~({(PORTS * IDS) {hit_l3}} & entry_l3_hot_q))
          | accept_hot;
      pending_q <= (pending_q & ~answer_hot) | ({(PORTS * IDS) {miss_l3}} & entry_l3_hot_q);
      for (e = 0; e < PORTS * IDS; e = e + 1) begin
        if (accept_hot[e]) age_q[e*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        else if (outstanding_q[e] && age_q[e*AGE_W+:AGE_W] != {AGE_W{1'b1}})
          age_q[e*AGE_W+:AGE_W] <= age_q[e*AGE_W+:AGE_W] + 1'b1;
      end
    end
  end

  // An ID is reused only once answered, at the earliest in the cycle of its
  // hit-lane answer.
  wire [PORTS*IDS-1:0] reusable = ~outstanding_q | ({(PORTS * IDS) {hit_l3}} & entry_l3_hot_q);
  wire [PORTS*IDS-1:0] present_hot =
      ({{(PORTS * IDS - 1) {1'b0}}, ireq_valid} << {1'b0, ireq_id}) |
      ({{(PORTS * IDS - 1) {1'b0}}, dreq_valid} << {1'b1, dreq_id});

  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= arr_init_done;
  end

  // Pages are limited to four values and the context fields that the front
  // end only passes on are held at zero, to keep the solver fast.
  always @* begin
    assume (ireq_vpn < 4 && dreq_vpn < 4);
    assume (ireq_vmid == 0 && ireq_asid == 0 && ireq_s1_ppn == 0 && ireq_s2_ppn == 0);
    assume (dreq_vmid == 0 && dreq_asid == 0 && dreq_s1_ppn == 0 && dreq_s2_ppn == 0);
  end

  always @* begin
    assume ((present_hot & ~reusable) == {(PORTS * IDS) {1'b0}});
    if (init_done_q) assume (arr_init_done);
    if (rsp_miss_l3) assume (vld_l3_q && lst_l3_q != LST_NONE);
  end

  // Epochs step by one, a slot leaves LIVE only with an epoch advance, and
  // a slot that is not LIVE becomes LIVE or is retired again within
  // SLOT_MAX cycles.
  reg [SLOTS*WAIT_W-1:0] slot_wait_q;
  reg [SLOTS-1:0] live_prev_q;

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) live_prev_q[s] <= ctx_state_all[2*s+:2] == SLOT_LIVE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wait_q <= {(SLOTS * WAIT_W) {1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (ctx_state_all[2*s+:2] == SLOT_LIVE || ctx_kill[s])
          slot_wait_q[s*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        else if (slot_wait_q[s*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
          slot_wait_q[s*WAIT_W+:WAIT_W] <= slot_wait_q[s*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (epoch_prev_vld_q) begin
        assume (ctx_epoch_all[EPOCH_W*s+:EPOCH_W] == epoch_prev_q[EPOCH_W*s+:EPOCH_W] ||
                ctx_epoch_all[EPOCH_W*s+:EPOCH_W] == epoch_prev_q[EPOCH_W*s+:EPOCH_W] + 1'b1);
        if (live_prev_q[s] && ctx_state_all[2*s+:2] != SLOT_LIVE) assume (ctx_kill[s]);
      end
      if (LIVENESS != 0) assume (slot_wait_q[s*WAIT_W+:WAIT_W] < SLOT_MAX);
    end
  end

  // The walker finishes a started walk within FIN_MAX cycles and reports
  // its fill within FILL_MAX cycles after that, once. A walk that reads
  // nothing may finish on ptw_self in the cycle after its start instead,
  // and a dropped walk finishes on ptw_drop (see the cancel model below).
  // The walker reports reads after a walk's first only while the walk runs.
  reg [WALK_ENTRIES-1:0] walk_busy_q;
  reg [WALK_ENTRIES-1:0] walk_done_q;
  reg [WALK_ENTRIES-1:0] walk_filled_q;
  reg [WALK_ENTRIES-1:0] walk_started_q;
  reg [WALK_ENTRIES*WAIT_W-1:0] walk_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= {WALK_ENTRIES{1'b0}};
      walk_done_q <= {WALK_ENTRIES{1'b0}};
      walk_filled_q <= {WALK_ENTRIES{1'b0}};
      walk_started_q <= {WALK_ENTRIES{1'b0}};
      walk_age_q <= {(WALK_ENTRIES * WAIT_W) {1'b0}};
    end else begin
      for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
        walk_started_q[w] <= fe_wst_vld && fe_wst_walk == w;
        if (fe_wst_vld && fe_wst_walk == w) begin
          walk_busy_q[w] <= 1'b1;
          walk_done_q[w] <= 1'b0;
          walk_filled_q[w] <= 1'b0;
          walk_age_q[w*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else begin
          if (fe_wfree_vld && fe_wfree_walk == w) walk_busy_q[w] <= 1'b0;
          if ((ptw_fin_vld && ptw_fin_walk == w) || (ptw_self_vld && ptw_self_walk == w) ||
              ptw_drop[w]) begin
            walk_done_q[w] <= 1'b1;
            walk_age_q[w*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
          end else if (walk_age_q[w*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}}) begin
            walk_age_q[w*WAIT_W+:WAIT_W] <= walk_age_q[w*WAIT_W+:WAIT_W] + 1'b1;
          end
          if (ptw_filled[w]) walk_filled_q[w] <= 1'b1;
        end
      end
    end
  end

  always @* begin
    if (ptw_fin_vld) begin
      assume (ptw_fin_walk < WALK_ENTRIES && walk_busy_q[ptw_fin_walk] && !walk_done_q[ptw_fin_walk]);
    end
    if (ptw_self_vld) begin
      assume (ptw_self_walk < WALK_ENTRIES && walk_started_q[ptw_self_walk] && walk_busy_q[ptw_self_walk] &&
              !walk_done_q[ptw_self_walk] && !(ptw_fin_vld && ptw_fin_walk == ptw_self_walk));
    end
    if (ptw_next_vld) begin
      assume (ptw_next_walk < WALK_ENTRIES && walk_busy_q[ptw_next_walk] && !walk_done_q[ptw_next_walk] &&
              !(ptw_fin_vld && ptw_fin_walk == ptw_next_walk) &&
              !(ptw_self_vld && ptw_self_walk == ptw_next_walk));
    end
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (ptw_filled[w]) assume (walk_busy_q[w] && walk_done_q[w] && !walk_filled_q[w]);
      if (LIVENESS != 0 && walk_busy_q[w] && !walk_done_q[w]) begin
        assume (walk_age_q[w*WAIT_W+:WAIT_W] < FIN_MAX);
      end
      if (LIVENESS != 0 && walk_busy_q[w] && walk_done_q[w] && !walk_filled_q[w]) begin
        assume (walk_age_q[w*WAIT_W+:WAIT_W] < FILL_MAX);
      end
    end
  end

  // Walker contexts: one per running walk, free from the cycle after the
  // finish. The fill of a finished walk is in the arrays, or presented, only
  // until its filled pulse.
  reg [WALK_W:0] running_count;

  always @* begin
    running_count = {(WALK_W + 1) {1'b0}};
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      running_count = running_count + {{WALK_W{1'b0}}, walk_busy_q[w] && !walk_done_q[w]};
    end
    assume (ptw_start_rdy == (running_count < WALKS));
    assume ((ptw_fill_busy & ~(walk_busy_q & walk_done_q & ~walk_filled_q)) == {WALK_ENTRIES{1'b0}});

    // The bounds take every unreported fill as busy, which only keeps the
    // early free from speeding a walk up, to keep the solver fast.
    if (LIVENESS != 0) assume (ptw_fill_busy == (walk_busy_q & walk_done_q & ~walk_filled_q));
  end

  // Address fence: valid for one cycle at a time, at most every other
  // cycle. Levels and first-stage flags are free. The answer bound needs
  // only some fence pages that match and some that do not, and takes the
  // four request pages to save time.
  reg afence_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) afence_q <= 1'b0;
    else afence_q <= fnc_afence_vld;
  end

  always @* begin
    if (afence_q) assume (!fnc_afence_vld);
    if (LIVENESS != 0) assume (fnc_afence_page < 4);
  end

  // Marking window of a fence: three or four cycles (P+3 or P+2 to P+5),
  // and at least four cycles apart, since the next fence is accepted after
  // the acknowledge in P+7 at the earliest.
  localparam CLOSED_W = ID_W + 2;

  reg [2:0] window_run_q;
  reg [CLOSED_W-1:0] window_closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_run_q <= 3'd0;
      window_closed_q <= {CLOSED_W{1'b1}};
    end else if (fnc_stale_mark) begin
      window_run_q <= window_run_q + 3'd1;
      window_closed_q <= {CLOSED_W{1'b0}};
    end else begin
      window_run_q <= 3'd0;
      if (window_closed_q != {CLOSED_W{1'b1}}) window_closed_q <= window_closed_q + 1'b1;
    end
  end

  always @* begin
    if (window_run_q == 3'd4) assume (!fnc_stale_mark);
    if (window_run_q != 3'd0 && window_run_q < 3'd3) assume (fnc_stale_mark);
    if (window_run_q == 3'd0 && window_closed_q < 4) assume (!fnc_stale_mark);
  end

  // Cancel model. A walk busy in P+1 and not freed then is compared at its
  // level, and a match cancels it from P+2 until it is freed. A kill of its
  // slot cancels it from the next cycle.
  reg [WALK_ENTRIES*PAGE_W-1:0] walk_page_q;
  reg [WALK_ENTRIES*SLOT_W-1:0] walk_slot_q;
  reg [WALK_ENTRIES-1:0] fence_hit_q;
  reg [WALK_ENTRIES-1:0] walk_dead_q;
  reg [WALK_ENTRIES-1:0] fence_match;
  reg [PAGE_W-1:0] fence_differ;

  always @* begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      fence_differ = (walk_page_q[w*PAGE_W+:PAGE_W] ^ fnc_afence_page) >>
          (LEVEL_INDEX_W * ptw_lvl_all[w*LEVEL_W+:LEVEL_W]);
      fence_match[w] = fnc_afence_vld && fnc_afence_mask[walk_slot_q[w*SLOT_W+:SLOT_W]] &&
          ptw_s1_all[w] && walk_busy_q[w] && !(fe_wfree_vld && fe_wfree_walk == w) &&
          fence_differ == {PAGE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (fe_wst_vld && fe_wst_walk == w) begin
        walk_page_q[w*PAGE_W+:PAGE_W] <= fe_wst_page;
        walk_slot_q[w*SLOT_W+:SLOT_W] <= fe_wst_slot;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_hit_q <= {WALK_ENTRIES{1'b0}};
      walk_dead_q <= {WALK_ENTRIES{1'b0}};
    end else begin
      fence_hit_q <= fence_match;
      for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
        if (fe_wst_vld && fe_wst_walk == w) walk_dead_q[w] <= 1'b0;
        else if (walk_busy_q[w] && (fence_hit_q[w] || ctx_kill[walk_slot_q[w*SLOT_W+:SLOT_W]]))
          walk_dead_q[w] <= 1'b1;
      end
    end
  end

  wire [WALK_ENTRIES-1:0] cancel_model = walk_busy_q & (walk_dead_q | fence_hit_q);

  // Any number of running walks that are cancelled or whose slot is killed
  // may be dropped in a cycle, other than a walk that finishes then.
  always @* begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (ptw_drop[w]) begin
        assume (walk_busy_q[w] && !walk_done_q[w] &&
                (fe_walk_cancel[w] || ctx_kill[walk_slot_q[w*SLOT_W+:SLOT_W]]) &&
                !(ptw_fin_vld && ptw_fin_walk == w) && !(ptw_self_vld && ptw_self_walk == w));
      end
    end
  end
  reg  [PORTS-1:0] answer_retry_ok;

  always @* begin
    for (e = 0; e < PORTS; e = e + 1) begin
      answer_retry_ok[e] = !fe_ans_vld[e] || fe_ans_retry[e] ||
          !cancel_model[fe_ans_walk[e*WALK_W+:WALK_W]];
    end
  end

  // held walks, and those that the early free may take: no waiter, no fill
  // in the arrays and no merge of the miss in L3
  reg [WALK_W:0] held_count;
  reg [WALK_ENTRIES-1:0] early_ok;
  reg [WALK_ENTRIES-1:0] waited;

  always @* begin
    held_count = {(WALK_W + 1) {1'b0}};
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      held_count = held_count + {{WALK_W{1'b0}}, walk_busy_q[w] && walk_done_q[w]};
      waited[w] = 1'b0;
      for (e = 0; e < PORTS * IDS; e = e + 1) begin
        waited[w] = waited[w] | u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+w];
      end
      early_ok[w] = walk_busy_q[w] && walk_done_q[w] && !waited[w] && !ptw_fill_busy[w] &&
          !u_fe.u_walk.fe_walk_hit_l3[w];
    end
  end

  // Descriptor kept by each pending entry, and a kill of its slot from its
  // L3 on. Epochs are free here, so an earlier kill is left to the checker.
  // Only the safety task checks them, which keeps the descriptor out of the
  // bounded answer run.
  reg [SLOT_W-1:0] slot_l2_q;
  reg [SLOT_W-1:0] slot_l3_q;
  reg [PORTS*IDS*WS_W-1:0] kept_ws_q;
  reg [PORTS*IDS*SLOT_W-1:0] kept_slot_q;
  reg [PORTS*IDS-1:0] kept_killed_q;
  reg [WS_W-1:0] picked_ws;
  reg picked_killed;

  always @(posedge clk) begin
    slot_l2_q <= fe_slot_l1;
    slot_l3_q <= slot_l2_q;
    for (e = 0; e < PORTS * IDS; e = e + 1) begin
      if (miss_l3 && entry_l3_hot_q[e]) begin
        kept_ws_q[e*WS_W+:WS_W] <= ptw_ws_l3;
        kept_slot_q[e*SLOT_W+:SLOT_W] <= slot_l3_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_killed_q <= {(PORTS * IDS) {1'b0}};
    end else begin
      for (e = 0; e < PORTS * IDS; e = e + 1) begin
        if (miss_l3 && entry_l3_hot_q[e]) kept_killed_q[e] <= ctx_kill[slot_l3_q];
        else if (ctx_kill[kept_slot_q[e*SLOT_W+:SLOT_W]]) kept_killed_q[e] <= 1'b1;
      end
    end
  end

  always @* begin
    picked_ws = {WS_W{1'b0}};
    picked_killed = 1'b0;
    for (e = 0; e < PORTS * IDS; e = e + 1) begin
      if (u_fe.u_pend.fe_queue_pick[e]) begin
        picked_ws = kept_ws_q[e*WS_W+:WS_W];
        picked_killed = kept_killed_q[e] || ctx_kill[kept_slot_q[e*SLOT_W+:SLOT_W]];
      end
    end
  end

  wire queue_start = fe_wst_vld && !u_fe.u_pend.fe_start_l3;

  // Walk-lane order, against walk ages and spares, counts, debts and spent
  // flags kept here from the starts, merges, reads, finishes and answers. A
  // port answers, of its waiters of finished walks and its stale entries,
  // the one with the smallest count, the oldest first among equal counts.
  // The first (oldest) waiter of the walk that finishes now on ptw_fin takes
  // part with its count for the finish: its count plus the walk's spare, at
  // most 15, or with a debt the spare less the debt, at least 0. An ID
  // answered while its port has a mark after the window is spent until the
  // port has none, and the pick then takes only waiters with a clear flag,
  // and with none of them the lowest mark.
  //
  // A walk's age counts the cycles since its start, up to 15, and stops at
  // its finish (on ptw_self or ptw_drop, from the cycle after). Its spare
  // counts the ptw_next pulses, up to 15. A merge onto a running walk has
  // the walk's age as its count, a merge onto a walk that finishes then or
  // has finished the age plus the spare, at most 15, less one, and a request
  // that starts a walk, or joins the walk that its leader starts, 0. A
  // request that queues holds a debt, 1 if it could have started in its L3
  // cycle, and one more in every cycle in which it could have started but
  // another leader took the start. The finish on ptw_fin counts a waiter
  // down from its count for the finish, and one on ptw_self puts a debt to
  // 0. A waiter's count goes down in every cycle after its walk's finish. A
  // stale entry counts 7 in its first stale cycle and one less in each
  // cycle after. The slot view of the pending entries and of the miss in L3
  // is taken from the design.
  //
  // The merge takes the OR of the counts of the walks that the miss matches,
  // and a waiter the OR of the spares of the walks it waits on, as the
  // design does. A miss matches at most one walk, but the proof does not
  // show that, and a count taken from one of the walks would leave it to
  // find that out.
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  function [ID_W-1:0] lowest_id;
    input [IDS-1:0] mask;
    integer i;
    begin
      lowest_id = {ID_W{1'b0}};
      for (i = IDS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) lowest_id = i[ID_W-1:0];
      end
    end
  endfunction

  function automatic [COUNT_W-1:0] add_sat;
    input [COUNT_W-1:0] a;
    input [COUNT_W-1:0] b;
    begin
      add_sat = ({1'b0, a} + {1'b0, b} > {1'b0, COUNT_MAX}) ? COUNT_MAX : a + b;
    end
  endfunction

  function automatic [COUNT_W-1:0] step_down;
    input [COUNT_W-1:0] a;
    begin
      step_down = (a == {COUNT_W{1'b0}}) ? a : a - 1'b1;
    end
  endfunction

  function automatic [COUNT_W-1:0] finish_count;
    input has_debt;
    input [COUNT_W-1:0] count;
    input [COUNT_W-1:0] spare;
    begin
      if (has_debt) finish_count = (spare > count) ? spare - count : {COUNT_W{1'b0}};
      else finish_count = add_sat(count, spare);
    end
  endfunction

  reg [PORTS*IDS-1:0] spent_q;
  reg [WALK_ENTRIES-1:0] fin_now;
  reg [WALK_ENTRIES-1:0] self_now;
  reg [PORTS*IDS-1:0] fin_wait;
  reg [PORTS*IDS-1:0] self_wait;
  reg [PORTS*IDS-1:0] done_wait;
  reg [PORTS*IDS-1:0] queued;
  reg [PORTS*IDS-1:0] lost;
  reg [PORTS*IDS*COUNT_W-1:0] key;
  reg [PORTS*IDS*COUNT_W-1:0] wait_spare;
  reg [PORTS-1:0] any_mark;
  reg [PORTS-1:0] mark_answer;
  reg [PORTS-1:0] lane_pick_ok;
  reg [PORTS-1:0] lane_fin_ok;
  reg [PORTS-1:0] lane_stale_ok;
  reg [IDS-1:0] marked;
  reg [IDS-1:0] stale;
  reg [IDS-1:0] clear;
  reg [IDS-1:0] choice;
  reg [IDS-1:0] fin_clear;
  reg [ID_W-1:0] answer_id;
  reg [WALK_W-1:0] answer_walk;
  reg answer_waits;
  reg fin_first;
  reg [ID_W-1:0] first_pick;
  reg [ID_W-1:0] first_fin;
  reg [ID_W-1:0] first_stale;
  reg [COUNT_W-1:0] pick_key;
  reg [COUNT_W-1:0] fin_key;
  integer i;

  // older_q[e*IDS+j] is set when entry j of e's port was written before e
  reg [PORTS*IDS*IDS-1:0] older_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= {(PORTS * IDS * IDS) {1'b0}};
    end else if (miss_l3) begin
      for (e = 0; e < PORTS * IDS; e = e + 1) begin
        for (i = 0; i < IDS; i = i + 1) begin
          if (entry_l3_hot_q[e]) older_q[e*IDS+i] <= i != e % IDS;
          else if (entry_l3_hot_q[(e/IDS)*IDS+i]) older_q[e*IDS+i] <= 1'b0;
        end
      end
    end
  end

  // walk ages and spares, counts, debts and stale counts
  reg [WALK_ENTRIES*COUNT_W-1:0] count_q;
  reg [WALK_ENTRIES*COUNT_W-1:0] spare_q;
  reg [PORTS*IDS*COUNT_W-1:0] slack_q;
  reg [PORTS*IDS-1:0] debt_q;
  reg [PORTS*IDS*3-1:0] stale_count_q;
  reg [COUNT_W-1:0] merge_count;
  reg [COUNT_W-1:0] merge_after;
  reg merge_late;
  wire walk_idle = u_fe.u_pend.fe_walk_idle;
  wire could_l3 = u_fe.u_pend.fe_live_l3 && !u_fe.u_pend.fe_stale_l3 && walk_idle;

  always @* begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      fin_now[w]  = ptw_fin_vld && ptw_fin_walk == w;
      self_now[w] = ptw_self_vld && ptw_self_walk == w;
    end
    merge_count = {COUNT_W{1'b0}};
    merge_after = {COUNT_W{1'b0}};
    merge_late  = 1'b0;
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (u_fe.u_walk.fe_walk_hit_l3[w]) begin
        merge_count = merge_count | count_q[w*COUNT_W+:COUNT_W];
        merge_after = merge_after |
            step_down(add_sat(count_q[w*COUNT_W+:COUNT_W], spare_q[w*COUNT_W+:COUNT_W]));
        merge_late = merge_late | walk_done_q[w] | fin_now[w];
      end
    end
    if (merge_late) merge_count = merge_after;
  end

  always @* begin
    for (e = 0; e < PORTS * IDS; e = e + 1) begin
      fin_wait[e] = |(u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] & fin_now);
      self_wait[e] = |(u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] & self_now);
      done_wait[e] = |(u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] & walk_busy_q & walk_done_q);
      queued[e] = u_fe.u_pend.fe_pend_lead[e] || u_fe.u_pend.fe_pend_follow[e];
      lost[e] = queued[e] && u_fe.u_pend.fe_pend_live[e] && u_fe.u_pend.fe_pend_epoch_ok[e] &&
          !u_fe.u_pend.fe_pend_kill[e] && walk_idle && !u_fe.u_pend.fe_pend_start[e];
      wait_spare[e*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
        if (u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+w])
          wait_spare[e*COUNT_W+:COUNT_W] = wait_spare[e*COUNT_W+:COUNT_W] | spare_q[w*COUNT_W+:COUNT_W];
      end
      key[e*COUNT_W+:COUNT_W] = u_fe.u_pend.fe_pend_stale[e] ? {1'b0, stale_count_q[e*3+:3]} :
          slack_q[e*COUNT_W+:COUNT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(WALK_ENTRIES * COUNT_W) {1'b0}};
      spare_q <= {(WALK_ENTRIES * COUNT_W) {1'b0}};
      slack_q <= {(PORTS * IDS * COUNT_W) {1'b0}};
      debt_q <= {(PORTS * IDS) {1'b0}};
      stale_count_q <= {(PORTS * IDS) {3'd7}};
    end else begin
      for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
        if (fe_wst_vld && fe_wst_walk == w) begin
          count_q[w*COUNT_W+:COUNT_W] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
          spare_q[w*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          if (walk_busy_q[w] && !walk_done_q[w] && !fin_now[w] && count_q[w*COUNT_W+:COUNT_W] != COUNT_MAX)
            count_q[w*COUNT_W+:COUNT_W] <= count_q[w*COUNT_W+:COUNT_W] + 1'b1;
          if (ptw_next_vld && ptw_next_walk == w && spare_q[w*COUNT_W+:COUNT_W] != COUNT_MAX)
            spare_q[w*COUNT_W+:COUNT_W] <= spare_q[w*COUNT_W+:COUNT_W] + 1'b1;
        end
      end
      for (e = 0; e < PORTS * IDS; e = e + 1) begin
        if (miss_l3 && entry_l3_hot_q[e]) begin
          slack_q[e*COUNT_W+:COUNT_W] <= u_fe.u_pend.fe_new_debt ? {{(COUNT_W - 1) {1'b0}}, could_l3} :
              merge_count;
          debt_q[e] <= u_fe.u_pend.fe_new_debt;
        end else if (queued[e]) begin
          if (lost[e]) slack_q[e*COUNT_W+:COUNT_W] <= add_sat(slack_q[e*COUNT_W+:COUNT_W], 4'd1);
        end else if (u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] == {WALK_ENTRIES{1'b0}}) begin
          slack_q[e*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          debt_q[e] <= 1'b0;
        end else if (fin_wait[e]) begin
          slack_q[e*COUNT_W+:COUNT_W] <= step_down(finish_count(debt_q[e], slack_q[e*COUNT_W+:COUNT_W],
                                                                wait_spare[e*COUNT_W+:COUNT_W]));
          debt_q[e] <= 1'b0;
        end else if (self_wait[e] && debt_q[e]) begin
          slack_q[e*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          debt_q[e] <= 1'b0;
        end else if (done_wait[e]) begin
          slack_q[e*COUNT_W+:COUNT_W] <= step_down(slack_q[e*COUNT_W+:COUNT_W]);
        end
        if (!u_fe.u_pend.fe_pend_stale[e]) stale_count_q[e*3+:3] <= 3'd7;
        else if (stale_count_q[e*3+:3] != 3'd0) stale_count_q[e*3+:3] <= stale_count_q[e*3+:3] - 3'd1;
      end
    end
  end

  always @* begin
    for (e = 0; e < PORTS; e = e + 1) begin
      marked = u_fe.u_pend.fe_pend_mark[e*IDS+:IDS];
      stale = u_fe.u_pend.fe_pend_stale[e*IDS+:IDS];
      any_mark[e] = |marked;
      answer_id = fe_ans_id[e*ID_W+:ID_W];
      answer_walk = fe_ans_walk[e*WALK_W+:WALK_W];
      answer_waits = u_fe.u_pend.fe_pend_wait[(e*IDS+answer_id)*WALK_ENTRIES+answer_walk];
      mark_answer[e] = fe_ans_vld[e] && fe_ans_retry[e] && marked[answer_id];
      clear = (!fnc_stale_mark && any_mark[e]) ? ~spent_q[e*IDS+:IDS] : {IDS{1'b1}};
      choice = (!fnc_stale_mark && any_mark[e]) ? done_wait[e*IDS+:IDS] & clear :
          done_wait[e*IDS+:IDS] | stale;
      fin_clear = fin_wait[e*IDS+:IDS] & clear;
      first_pick = lowest_id(choice);
      first_fin = lowest_id(fin_clear);
      first_stale = lowest_id(any_mark[e] ? marked : stale);
      for (i = 0; i < IDS; i = i + 1) begin
        if (choice[i] && (key[(e*IDS+i)*COUNT_W+:COUNT_W] < key[(e*IDS+first_pick)*COUNT_W+:COUNT_W] ||
                          key[(e*IDS+i)*COUNT_W+:COUNT_W] == key[(e*IDS+first_pick)*COUNT_W+:COUNT_W] &&
                          older_q[(e*IDS+first_pick)*IDS+i]))
          first_pick = i[ID_W-1:0];
        if (fin_clear[i] && older_q[(e*IDS+first_fin)*IDS+i]) first_fin = i[ID_W-1:0];
      end
      pick_key = key[(e*IDS+first_pick)*COUNT_W+:COUNT_W];
      fin_key = finish_count(debt_q[e*IDS+first_fin], slack_q[(e*IDS+first_fin)*COUNT_W+:COUNT_W],
                             wait_spare[(e*IDS+first_fin)*COUNT_W+:COUNT_W]);
      fin_first = fin_clear != {IDS{1'b0}} && (choice == {IDS{1'b0}} || fin_key < pick_key ||
          fin_key == pick_key && older_q[(e*IDS+first_pick)*IDS+first_fin]);
      lane_fin_ok[e] = !fin_first || (fe_ans_vld[e] && fe_ans_fin[e] && answer_id == first_fin);
      lane_pick_ok[e] = choice == {IDS{1'b0}} || fin_first ||
          (fe_ans_vld[e] && !fe_ans_fin[e] && answer_id == first_pick &&
           (stale[first_pick] ? fe_ans_retry[e] : answer_waits));
      lane_stale_ok[e] = choice != {IDS{1'b0}} || fin_clear != {IDS{1'b0}} ||
          (stale == {IDS{1'b0}} ? !fe_ans_vld[e] :
           fe_ans_vld[e] && fe_ans_retry[e] && answer_id == first_stale &&
           (fnc_stale_mark || !any_mark[e] || mark_answer[e]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spent_q <= {(PORTS * IDS) {1'b0}};
    end else begin
      for (e = 0; e < PORTS * IDS; e = e + 1) begin
        if (!any_mark[e/IDS]) spent_q[e] <= 1'b0;
        else if (!fnc_stale_mark && answer_hot[e]) spent_q[e] <= 1'b1;
      end
    end
  end

  // Count lemmas: the design's walk ages and spares, and the counts and
  // debts of its queued entries, waiters and stale entries, are the ones
  // kept here.
  reg [WALK_ENTRIES-1:0] age_ok;
  reg [PORTS*IDS-1:0] slack_ok;

  always @* begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      age_ok[w] = !walk_busy_q[w] ||
          (u_fe.u_pend.fe_walk_age[w*COUNT_W+:COUNT_W] == count_q[w*COUNT_W+:COUNT_W] &&
           u_fe.u_pend.fe_walk_spare[w*COUNT_W+:COUNT_W] == spare_q[w*COUNT_W+:COUNT_W]);
    end
    for (e = 0; e < PORTS * IDS; e = e + 1) begin
      slack_ok[e] = (!queued[e] && u_fe.u_pend.fe_pend_wait[e*WALK_ENTRIES+:WALK_ENTRIES] == {WALK_ENTRIES{1'b0}} ||
          u_fe.u_pend.fe_pend_slack[e*COUNT_W+:COUNT_W] == slack_q[e*COUNT_W+:COUNT_W] &&
          u_fe.u_pend.fe_pend_debt[e] == debt_q[e]) &&
          (!u_fe.u_pend.fe_pend_stale[e] ||
           u_fe.u_pend.fe_pend_slack[e*COUNT_W+:COUNT_W] == {1'b0, stale_count_q[e*3+:3]});
    end
  end

  // Spent-flag lemmas. After the window a port with a mark spends one clear
  // ID a cycle, so its spent count equals the cycles since the window closed.
  // The free bound is proved with them, because its induction needs that
  // count to see the marks drain. They also need the marks gone before the
  // next window, which the window spacing above gives only up to two-bit IDs.
  reg [PORTS-1:0] spent_ok;
  reg [CLOSED_W-1:0] spent_count;

  always @* begin
    for (e = 0; e < PORTS; e = e + 1) begin
      spent_count = {CLOSED_W{1'b0}};
      for (s = 0; s < IDS; s = s + 1) begin
        spent_count = spent_count + {{(CLOSED_W - 1) {1'b0}}, u_fe.u_pend.fe_pend_spent[e*IDS+s]};
      end
      spent_ok[e] = (u_fe.u_pend.fe_pend_spent[e*IDS+:IDS] == {IDS{1'b0}} ||
          (!fnc_stale_mark && u_fe.u_pend.fe_pend_mark[e*IDS+:IDS] != {IDS{1'b0}})) &&
          (fnc_stale_mark || u_fe.u_pend.fe_pend_mark[e*IDS+:IDS] == {IDS{1'b0}} ||
           spent_count == window_closed_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_spent_mark :
      assert ((u_fe.u_pend.fe_pend_spent & u_fe.u_pend.fe_pend_mark) == {(PORTS * IDS) {1'b0}});
      a_spent_count : assert (&spent_ok);
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n && LIVENESS == 0) begin
      a_queue_ws : assert (!queue_start || fe_wst_ws == picked_ws);
      a_queue_ws_kill : assert (!queue_start || !fe_wst_ws[WS_HIT_BIT] || !picked_killed);
    end
  end

  always @(posedge clk) begin
    if (rst_n && FREE == 0) begin
      a_cancel : assert (fe_walk_cancel == cancel_model);
      a_cancel_retry : assert (&answer_retry_ok);
      a_one_accept : assert (!(ireq_valid && ireq_ready && dreq_valid && dreq_ready));
      a_pend_free : assert (!miss_l3 || (pending_q & entry_l3_hot_q) == {(PORTS * IDS) {1'b0}});
      a_answer_pending : assert ((answer_hot & ~pending_q) == {(PORTS * IDS) {1'b0}});
      a_start_context : assert (!fe_wst_vld || running_count < WALKS);
      a_start_entry : assert (!fe_wst_vld || !walk_busy_q[fe_wst_walk]);
      a_early_free : assert (!(held_count >= WALKS && early_ok != {WALK_ENTRIES{1'b0}}) || fe_wfree_vld);
      a_free_fill : assert (!fe_wfree_vld || !ptw_fill_busy[fe_wfree_walk]);
      a_fence_stale : assert (fe_fence_stale == |u_fe.u_pend.fe_pend_mark);
      a_mark_stale :
      assert ((u_fe.u_pend.fe_pend_mark & ~u_fe.u_pend.fe_pend_stale) == {(PORTS * IDS) {1'b0}});
      a_mark_drained : assert (fnc_stale_mark || window_closed_q < IDS || !fe_fence_stale);
    end
    if (rst_n && LIVENESS == 0) begin
      a_age : assert (&age_ok);
      a_slack : assert (&slack_ok);
      a_lane_fin : assert (&lane_fin_ok);
      a_lane_pick : assert (&lane_pick_ok);
      a_lane_stale : assert (&lane_stale_ok);
    end
  end

  // walk age from its start, for the free bound
  reg [WALK_ENTRIES*AGE_W-1:0] busy_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_age_q <= {(WALK_ENTRIES * AGE_W) {1'b0}};
    end else begin
      for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
        if (fe_wst_vld && fe_wst_walk == w) busy_age_q[w*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        else if (busy_age_q[w*AGE_W+:AGE_W] != {AGE_W{1'b1}})
          busy_age_q[w*AGE_W+:AGE_W] <= busy_age_q[w*AGE_W+:AGE_W] + 1'b1;
      end
    end
  end

  generate
    genvar g;
    for (g = 0; g < WALK_ENTRIES; g = g + 1) begin : g_walk
      always @(posedge clk) begin
        if (rst_n && LIVENESS != 0 && FREE != 0) begin
          a_walk_free : assert (!walk_busy_q[g] || busy_age_q[g*AGE_W+:AGE_W] <= WALK_MAX);
        end
      end
    end

    for (g = 0; g < PORTS * IDS; g = g + 1) begin : g_entry
      always @(posedge clk) begin
        if (rst_n && LIVENESS != 0 && FREE == 0) begin
          a_answer_bound : assert (!outstanding_q[g] || age_q[g*AGE_W+:AGE_W] <= ANSWER_MAX);
        end
      end
    end
  endgenerate

endmodule
