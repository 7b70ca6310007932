// Formal top for the response unit

module vt_rsp_formal (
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
    fe_ans_vld,
    fe_ans_id,
    fe_ans_attr,
    fe_ans_walk,
    fe_ans_retry,
    fe_ans_fin,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_fin_res,
    ptw_res_all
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

  wire rsp_miss_l3;
  wire irsp_hit_valid;
  wire [ID_W-1:0] irsp_hit_id;
  wire [ST_W-1:0] irsp_hit_status;
  wire [PPN_W-1:0] irsp_hit_ppn;
  wire [SIZE_W-1:0] irsp_hit_size;
  wire [P1_WIDTH-1:0] irsp_hit_s1_perm;
  wire [P2_WIDTH-1:0] irsp_hit_s2_perm;
  wire [SF_W-1:0] irsp_hit_stages;
  wire [GPA_W-1:0] irsp_hit_gpa;
  wire irsp_hit_implicit;
  wire irsp_walk_valid;
  wire [ID_W-1:0] irsp_walk_id;
  wire [ST_W-1:0] irsp_walk_status;
  wire [PPN_W-1:0] irsp_walk_ppn;
  wire [SIZE_W-1:0] irsp_walk_size;
  wire [P1_WIDTH-1:0] irsp_walk_s1_perm;
  wire [P2_WIDTH-1:0] irsp_walk_s2_perm;
  wire [SF_W-1:0] irsp_walk_stages;
  wire [GPA_W-1:0] irsp_walk_gpa;
  wire irsp_walk_implicit;
  wire drsp_hit_valid;
  wire [ID_W-1:0] drsp_hit_id;
  wire [ST_W-1:0] drsp_hit_status;
  wire [PPN_W-1:0] drsp_hit_ppn;
  wire [SIZE_W-1:0] drsp_hit_size;
  wire [P1_WIDTH-1:0] drsp_hit_s1_perm;
  wire [P2_WIDTH-1:0] drsp_hit_s2_perm;
  wire [SF_W-1:0] drsp_hit_stages;
  wire [GPA_W-1:0] drsp_hit_gpa;
  wire drsp_hit_implicit;
  wire drsp_walk_valid;
  wire [ID_W-1:0] drsp_walk_id;
  wire [ST_W-1:0] drsp_walk_status;
  wire [PPN_W-1:0] drsp_walk_ppn;
  wire [SIZE_W-1:0] drsp_walk_size;
  wire [P1_WIDTH-1:0] drsp_walk_s1_perm;
  wire [P2_WIDTH-1:0] drsp_walk_s2_perm;
  wire [SF_W-1:0] drsp_walk_stages;
  wire [GPA_W-1:0] drsp_walk_gpa;
  wire drsp_walk_implicit;
  wire rsp_ev_hit;
  wire rsp_ev_miss;
  wire [4-1:0] rsp_ev_retry;

  vt_rsp #(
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
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l2(fe_vld_l2),
      .fe_port_l2(fe_port_l2),
      .fe_id_l2(fe_id_l2),
      .fe_vpn_l2(fe_vpn_l2),
      .fe_attr_l2(fe_attr_l2),
      .fe_lst_l2(fe_lst_l2),
      .fe_s1mode_l2(fe_s1mode_l2),
      .fe_s2mode_l2(fe_s2mode_l2),
      .arr_hit_l2(arr_hit_l2),
      .arr_tr_l2(arr_tr_l2),
      .spa_hit_l2(spa_hit_l2),
      .spa_size_l2(spa_size_l2),
      .spa_tr_l2(spa_tr_l2),
      .rsp_miss_l3(rsp_miss_l3),
      .fe_ans_vld(fe_ans_vld),
      .fe_ans_id(fe_ans_id),
      .fe_ans_attr(fe_ans_attr),
      .fe_ans_walk(fe_ans_walk),
      .fe_ans_retry(fe_ans_retry),
      .fe_ans_fin(fe_ans_fin),
      .ptw_fin_vld(ptw_fin_vld),
      .ptw_fin_walk(ptw_fin_walk),
      .ptw_fin_res(ptw_fin_res),
      .ptw_res_all(ptw_res_all),
      .irsp_hit_valid(irsp_hit_valid),
      .irsp_hit_id(irsp_hit_id),
      .irsp_hit_status(irsp_hit_status),
      .irsp_hit_ppn(irsp_hit_ppn),
      .irsp_hit_size(irsp_hit_size),
      .irsp_hit_s1_perm(irsp_hit_s1_perm),
      .irsp_hit_s2_perm(irsp_hit_s2_perm),
      .irsp_hit_stages(irsp_hit_stages),
      .irsp_hit_gpa(irsp_hit_gpa),
      .irsp_hit_implicit(irsp_hit_implicit),
      .irsp_walk_valid(irsp_walk_valid),
      .irsp_walk_id(irsp_walk_id),
      .irsp_walk_status(irsp_walk_status),
      .irsp_walk_ppn(irsp_walk_ppn),
      .irsp_walk_size(irsp_walk_size),
      .irsp_walk_s1_perm(irsp_walk_s1_perm),
      .irsp_walk_s2_perm(irsp_walk_s2_perm),
      .irsp_walk_stages(irsp_walk_stages),
      .irsp_walk_gpa(irsp_walk_gpa),
      .irsp_walk_implicit(irsp_walk_implicit),
      .drsp_hit_valid(drsp_hit_valid),
      .drsp_hit_id(drsp_hit_id),
      .drsp_hit_status(drsp_hit_status),
      .drsp_hit_ppn(drsp_hit_ppn),
      .drsp_hit_size(drsp_hit_size),
      .drsp_hit_s1_perm(drsp_hit_s1_perm),
      .drsp_hit_s2_perm(drsp_hit_s2_perm),
      .drsp_hit_stages(drsp_hit_stages),
      .drsp_hit_gpa(drsp_hit_gpa),
      .drsp_hit_implicit(drsp_hit_implicit),
      .drsp_walk_valid(drsp_walk_valid),
      .drsp_walk_id(drsp_walk_id),
      .drsp_walk_status(drsp_walk_status),
      .drsp_walk_ppn(drsp_walk_ppn),
      .drsp_walk_size(drsp_walk_size),
      .drsp_walk_s1_perm(drsp_walk_s1_perm),
      .drsp_walk_s2_perm(drsp_walk_s2_perm),
      .drsp_walk_stages(drsp_walk_stages),
      .drsp_walk_gpa(drsp_walk_gpa),
      .drsp_walk_implicit(drsp_walk_implicit),
      .rsp_ev_hit(rsp_ev_hit),
      .rsp_ev_miss(rsp_ev_miss),
      .rsp_ev_retry(rsp_ev_retry)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  // lookups and walk answers one cycle back
  reg lookup_q;
  reg port_q;
  reg [ID_W-1:0] id_q;
  reg [PORTS-1:0] ans_q;
  reg [PORTS*ID_W-1:0] ans_id_q;
  reg [PORTS-1:0] ans_retry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
      ans_q <= {PORTS{1'b0}};
    end else begin
      lookup_q <= fe_vld_l2;
      ans_q <= fe_ans_vld;
    end
  end

  always @(posedge clk) begin
    port_q <= fe_port_l2;
    id_q <= fe_id_l2;
    ans_id_q <= fe_ans_id;
    ans_retry_q <= fe_ans_retry;
  end

  // lanes in event order {D walk, D hit, I walk, I hit}
  wire [4-1:0] retry_lanes = {
    drsp_walk_valid && drsp_walk_status == ST_RETRY,
    drsp_hit_valid && drsp_hit_status == ST_RETRY,
    irsp_walk_valid && irsp_walk_status == ST_RETRY,
    irsp_hit_valid && irsp_hit_status == ST_RETRY
  };

  // Every lookup leaves L3 exactly once, as a hit-lane answer on its own
  // port or as a miss, and every walk answer of the front end leaves on its
  // own port's walk lane in the next cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      a_one_answer :
      assert ({1'b0, irsp_hit_valid} + drsp_hit_valid + rsp_miss_l3 == {1'b0, lookup_q});
      a_hit_ilane : assert (!irsp_hit_valid || (!port_q && irsp_hit_id == id_q));
      a_hit_dlane : assert (!drsp_hit_valid || (port_q && drsp_hit_id == id_q));
      a_walk_ilane :
      assert (irsp_walk_valid == ans_q[0] && (!ans_q[0] || irsp_walk_id == ans_id_q[0+:ID_W]));
      a_walk_dlane :
      assert (drsp_walk_valid == ans_q[1] && (!ans_q[1] || drsp_walk_id == ans_id_q[ID_W+:ID_W]));
      a_walk_retry :
      assert ((!(ans_q[0] && ans_retry_q[0]) || irsp_walk_status == ST_RETRY) &&
              (!(ans_q[1] && ans_retry_q[1]) || drsp_walk_status == ST_RETRY));
      a_retry_event : assert (rsp_ev_retry == retry_lanes);
    end
  end

endmodule
