// Response unit checker

module vt_rsp_chk (
    clk,
    rst_n,
    fe_vld_l2,
    fe_port_l2,
    fe_id_l2,
    fe_vpn_l2,
    fe_attr_l2,
    fe_lst_l2,
    fe_s1mode_l2,
    fe_s2mode_l2,
    arr_hit_l2,
    arr_tr_l2,
    spa_hit_l2,
    spa_size_l2,
    spa_tr_l2,
    rsp_miss_l3,
    fe_ans_vld,
    fe_ans_id,
    fe_ans_attr,
    fe_ans_walk,
    fe_ans_retry,
    fe_ans_fin,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_fin_res,
    ptw_res_all,
    irsp_hit_valid,
    irsp_hit_id,
    irsp_hit_status,
    irsp_hit_ppn,
    irsp_hit_size,
    irsp_hit_s1_perm,
    irsp_hit_s2_perm,
    irsp_hit_stages,
    irsp_hit_gpa,
    irsp_hit_implicit,
    irsp_walk_valid,
    irsp_walk_id,
    irsp_walk_status,
    irsp_walk_ppn,
    irsp_walk_size,
    irsp_walk_s1_perm,
    irsp_walk_s2_perm,
    irsp_walk_stages,
    irsp_walk_gpa,
    irsp_walk_implicit,
    drsp_hit_valid,
    drsp_hit_id,
    drsp_hit_status,
    drsp_hit_ppn,
    drsp_hit_size,
    drsp_hit_s1_perm,
    drsp_hit_s2_perm,
    drsp_hit_stages,
    drsp_hit_gpa,
    drsp_hit_implicit,
    drsp_walk_valid,
    drsp_walk_id,
    drsp_walk_status,
    drsp_walk_ppn,
    drsp_walk_size,
    drsp_walk_s1_perm,
    drsp_walk_s2_perm,
    drsp_walk_stages,
    drsp_walk_gpa,
    drsp_walk_implicit,
    rsp_ev_hit,
    rsp_ev_miss,
    rsp_ev_retry
);

  `include "vt_defs.vh"

  input clk;
  input rst_n;
  input fe_vld_l2;
  input fe_port_l2;
  input [ID_W-1:0] fe_id_l2;
  input [VPN_W-1:0] fe_vpn_l2;
  input [ATTR_W-1:0] fe_attr_l2;
  input [2-1:0] fe_lst_l2;
  input [MODE_W-1:0] fe_s1mode_l2;
  input [MODE_W-1:0] fe_s2mode_l2;
  input arr_hit_l2;
  input [TR_W-1:0] arr_tr_l2;
  input spa_hit_l2;
  input [SIZE_W-1:0] spa_size_l2;
  input [TR_W-1:0] spa_tr_l2;
  input rsp_miss_l3;
  input [PORTS-1:0] fe_ans_vld;
  input [PORTS*ID_W-1:0] fe_ans_id;
  input [PORTS*ATTR_W-1:0] fe_ans_attr;
  input [PORTS*WALK_W-1:0] fe_ans_walk;
  input [PORTS-1:0] fe_ans_retry;
  input [PORTS-1:0] fe_ans_fin;
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input [RS_W-1:0] ptw_fin_res;
  input [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  input irsp_hit_valid;
  input [ID_W-1:0] irsp_hit_id;
  input [ST_W-1:0] irsp_hit_status;
  input [PPN_W-1:0] irsp_hit_ppn;
  input [SIZE_W-1:0] irsp_hit_size;
  input [P1_WIDTH-1:0] irsp_hit_s1_perm;
  input [P2_WIDTH-1:0] irsp_hit_s2_perm;
  input [SF_W-1:0] irsp_hit_stages;
  input [GPA_W-1:0] irsp_hit_gpa;
  input irsp_hit_implicit;
  input irsp_walk_valid;
  input [ID_W-1:0] irsp_walk_id;
  input [ST_W-1:0] irsp_walk_status;
  input [PPN_W-1:0] irsp_walk_ppn;
  input [SIZE_W-1:0] irsp_walk_size;
  input [P1_WIDTH-1:0] irsp_walk_s1_perm;
  input [P2_WIDTH-1:0] irsp_walk_s2_perm;
  input [SF_W-1:0] irsp_walk_stages;
  input [GPA_W-1:0] irsp_walk_gpa;
  input irsp_walk_implicit;
  input drsp_hit_valid;
  input [ID_W-1:0] drsp_hit_id;
  input [ST_W-1:0] drsp_hit_status;
  input [PPN_W-1:0] drsp_hit_ppn;
  input [SIZE_W-1:0] drsp_hit_size;
  input [P1_WIDTH-1:0] drsp_hit_s1_perm;
  input [P2_WIDTH-1:0] drsp_hit_s2_perm;
  input [SF_W-1:0] drsp_hit_stages;
  input [GPA_W-1:0] drsp_hit_gpa;
  input drsp_hit_implicit;
  input drsp_walk_valid;
  input [ID_W-1:0] drsp_walk_id;
  input [ST_W-1:0] drsp_walk_status;
  input [PPN_W-1:0] drsp_walk_ppn;
  input [SIZE_W-1:0] drsp_walk_size;
  input [P1_WIDTH-1:0] drsp_walk_s1_perm;
  input [P2_WIDTH-1:0] drsp_walk_s2_perm;
  input [SF_W-1:0] drsp_walk_stages;
  input [GPA_W-1:0] drsp_walk_gpa;
  input drsp_walk_implicit;
  input rsp_ev_hit;
  input rsp_ev_miss;
  input [4-1:0] rsp_ev_retry;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  localparam LANES = 4;

  // lanes in event order {D walk, D hit, I walk, I hit}
  wire [LANES-1:0] valid;
  wire [LANES*ID_W-1:0] id;
  wire [LANES*ST_W-1:0] status;
  wire [LANES*PPN_W-1:0] ppn;
  wire [LANES*SIZE_W-1:0] size;
  wire [LANES*P1_WIDTH-1:0] s1_perm;
  wire [LANES*P2_WIDTH-1:0] s2_perm;
  wire [LANES*SF_W-1:0] stages;
  wire [LANES*GPA_W-1:0] gpa;
  wire [LANES-1:0] implicit;

  assign valid = {drsp_walk_valid, drsp_hit_valid, irsp_walk_valid, irsp_hit_valid};
  assign id = {drsp_walk_id, drsp_hit_id, irsp_walk_id, irsp_hit_id};
  assign status = {drsp_walk_status, drsp_hit_status, irsp_walk_status, irsp_hit_status};
  assign ppn = {drsp_walk_ppn, drsp_hit_ppn, irsp_walk_ppn, irsp_hit_ppn};
  assign size = {drsp_walk_size, drsp_hit_size, irsp_walk_size, irsp_hit_size};
  assign s1_perm = {drsp_walk_s1_perm, drsp_hit_s1_perm, irsp_walk_s1_perm, irsp_hit_s1_perm};
  assign s2_perm = {drsp_walk_s2_perm, drsp_hit_s2_perm, irsp_walk_s2_perm, irsp_hit_s2_perm};
  assign stages = {drsp_walk_stages, drsp_hit_stages, irsp_walk_stages, irsp_hit_stages};
  assign gpa = {drsp_walk_gpa, drsp_hit_gpa, irsp_walk_gpa, irsp_hit_gpa};
  assign implicit = {drsp_walk_implicit, drsp_hit_implicit, irsp_walk_implicit, irsp_hit_implicit};

  // control outputs never unknown
  a_known :
  assert property (@(posedge clk) disable iff (!check_on) !$isunknown(
      {valid, rsp_miss_l3, rsp_ev_hit, rsp_ev_miss, rsp_ev_retry}
  ));

  // per-lane fields
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [ST_W-1:0] st;
      wire ok;
      wire gpf;

      assign st  = status[l*ST_W+:ST_W];
      assign ok  = st == ST_OK;
      assign gpf = st == ST_GPF;

      a_status_known :
      assert property (@(posedge clk) disable iff (!check_on) valid[l] |-> !$isunknown(
          {id[l*ID_W+:ID_W], st}
      ) && st <= ST_RETRY);

      a_ok_size :
      assert property (@(posedge clk) disable iff (!check_on)
          valid[l] && ok |-> size[l*SIZE_W+:SIZE_W] <= SIZE_1G);

      a_fault_fields :
      assert property (@(posedge clk) disable iff (!check_on)
          valid[l] && !ok |-> ppn[l*PPN_W+:PPN_W] == '0 && size[l*SIZE_W+:SIZE_W] == '0
          && s1_perm[l*P1_WIDTH+:P1_WIDTH] == '0 && s2_perm[l*P2_WIDTH+:P2_WIDTH] == '0
          && stages[l*SF_W+:SF_W] == '0);

      a_gpa_fields :
      assert property (@(posedge clk) disable iff (!check_on)
          valid[l] && !gpf |-> gpa[l*GPA_W+:GPA_W] == '0 && !implicit[l]);

      a_retry_event :
      assert property (@(posedge clk) disable iff (!check_on)
          rsp_ev_retry[l] == (valid[l] && st == ST_RETRY));
    end
  endgenerate

  // one hit-lane answer or miss per lookup, on its own port
  a_one_answer :
  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l2 |=> $countones(
      {drsp_hit_valid, irsp_hit_valid, rsp_miss_l3}
  ) == 1);

  a_no_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      !fe_vld_l2 |=> !drsp_hit_valid && !irsp_hit_valid && !rsp_miss_l3);

  a_hit_iport :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l2 && !fe_port_l2 |=> !drsp_hit_valid);

  a_hit_dport :
  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l2 && fe_port_l2 |=> !irsp_hit_valid);

  a_hit_iid :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l2 && !fe_port_l2 |=> !irsp_hit_valid || irsp_hit_id == $past(
      fe_id_l2
  ));

  a_hit_did :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l2 && fe_port_l2 |=> !drsp_hit_valid || drsp_hit_id == $past(
      fe_id_l2
  ));

  a_hit_implicit :
  assert property (@(posedge clk) disable iff (!check_on)
      !(irsp_hit_valid && irsp_hit_implicit) && !(drsp_hit_valid && drsp_hit_implicit));

  a_hit_event :
  assert property (@(posedge clk) disable iff (!check_on)
      rsp_ev_hit |-> (irsp_hit_valid || drsp_hit_valid)
      && (irsp_hit_valid ? irsp_hit_status : drsp_hit_status) inside {ST_OK, ST_PF});

  a_miss_event :
  assert property (@(posedge clk) disable iff (!check_on) rsp_ev_miss == rsp_miss_l3);

  // no hit without a live slot
  a_hit_needs_slot :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l2 && fe_lst_l2 != LST_HIT |=> !rsp_ev_hit);

  // walk lanes follow the front end's answers one cycle later
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire walk_valid;
      wire [ID_W-1:0] walk_id;
      wire [ST_W-1:0] walk_status;

      assign walk_valid = valid[2*p+1];
      assign walk_id = id[(2*p+1)*ID_W+:ID_W];
      assign walk_status = status[(2*p+1)*ST_W+:ST_W];

      a_walk_valid :
      assert property (@(posedge clk) disable iff (!check_on) walk_valid == $past(fe_ans_vld[p]));

      a_walk_id :
      assert property (@(posedge clk) disable iff (!check_on) fe_ans_vld[p] |=> walk_id == $past(
          fe_ans_id[p*ID_W+:ID_W]
      ));

      a_walk_retry :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] && fe_ans_retry[p] |=> walk_status == ST_RETRY);

      a_fin_walk :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] && !fe_ans_retry[p] && fe_ans_fin[p]
          |-> ptw_fin_vld && ptw_fin_walk == fe_ans_walk[p*WALK_W+:WALK_W]);

      a_held_walk :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] && !fe_ans_retry[p] && !fe_ans_fin[p]
          |-> fe_ans_walk[p*WALK_W+:WALK_W] < WALK_ENTRIES);

      a_attr_acc :
      assert property (@(posedge clk) disable iff (!check_on)
          fe_ans_vld[p] |-> fe_ans_attr[p*ATTR_W+ATTR_ACC_LSB+:2] <= ACC_STORE);
    end
  endgenerate

  a_lookup_acc :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l2 |-> fe_attr_l2[ATTR_ACC_LSB+:2] <= ACC_STORE);

  // single-cycle forms for formal
  reg lookup_l3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_l3 <= 1'b0;
    end else begin
      lookup_l3 <= fe_vld_l2;
    end
  end

  always @(posedge clk) begin
    if (check_on) begin
      a_one_answer_imm : assert (lookup_l3 == (irsp_hit_valid | drsp_hit_valid | rsp_miss_l3));
      a_hit_lanes_imm : assert (!(irsp_hit_valid & drsp_hit_valid));
      a_answer_or_miss_imm : assert (!(rsp_miss_l3 & (irsp_hit_valid | drsp_hit_valid)));
    end
  end

endmodule

bind vt_rsp vt_rsp_chk #(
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
) u_rsp_chk (.*);
