module vt_rsp (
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

  // clock and reset
  input clk;
  input rst_n;

  // lookup pipeline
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
  output rsp_miss_l3;

  // walk-lane answers
  input [PORTS-1:0] fe_ans_vld;
  input [PORTS*ID_W-1:0] fe_ans_id;
  input [PORTS*ATTR_W-1:0] fe_ans_attr;
  input [PORTS*WALK_W-1:0] fe_ans_walk;
  input [PORTS-1:0] fe_ans_retry;
  input [PORTS-1:0] fe_ans_fin;
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input [RS_W-1:0] ptw_fin_res;
  input [RS_W*WALKS-1:0] ptw_res_all;

  // instruction hit lane
  output irsp_hit_valid;
  output [ID_W-1:0] irsp_hit_id;
  output [ST_W-1:0] irsp_hit_status;
  output [PPN_W-1:0] irsp_hit_ppn;
  output [SIZE_W-1:0] irsp_hit_size;
  output [P1_WIDTH-1:0] irsp_hit_s1_perm;
  output [P2_WIDTH-1:0] irsp_hit_s2_perm;
  output [SF_W-1:0] irsp_hit_stages;
  output [GPA_W-1:0] irsp_hit_gpa;
  output irsp_hit_implicit;

  // instruction walk lane
  output irsp_walk_valid;
  output [ID_W-1:0] irsp_walk_id;
  output [ST_W-1:0] irsp_walk_status;
  output [PPN_W-1:0] irsp_walk_ppn;
  output [SIZE_W-1:0] irsp_walk_size;
  output [P1_WIDTH-1:0] irsp_walk_s1_perm;
  output [P2_WIDTH-1:0] irsp_walk_s2_perm;
  output [SF_W-1:0] irsp_walk_stages;
  output [GPA_W-1:0] irsp_walk_gpa;
  output irsp_walk_implicit;

  // data hit lane
  output drsp_hit_valid;
  output [ID_W-1:0] drsp_hit_id;
  output [ST_W-1:0] drsp_hit_status;
  output [PPN_W-1:0] drsp_hit_ppn;
  output [SIZE_W-1:0] drsp_hit_size;
  output [P1_WIDTH-1:0] drsp_hit_s1_perm;
  output [P2_WIDTH-1:0] drsp_hit_s2_perm;
  output [SF_W-1:0] drsp_hit_stages;
  output [GPA_W-1:0] drsp_hit_gpa;
  output drsp_hit_implicit;

  // data walk lane
  output drsp_walk_valid;
  output [ID_W-1:0] drsp_walk_id;
  output [ST_W-1:0] drsp_walk_status;
  output [PPN_W-1:0] drsp_walk_ppn;
  output [SIZE_W-1:0] drsp_walk_size;
  output [P1_WIDTH-1:0] drsp_walk_s1_perm;
  output [P2_WIDTH-1:0] drsp_walk_s2_perm;
  output [SF_W-1:0] drsp_walk_stages;
  output [GPA_W-1:0] drsp_walk_gpa;
  output drsp_walk_implicit;

  // events
  output rsp_ev_hit;
  output rsp_ev_miss;
  output [4-1:0] rsp_ev_retry;

  // BODY

endmodule
