// Veldt-TLB top level
//
// A shared second-level TLB for an RV64 core with the hypervisor extension.
// Identical guest-virtual to host-physical translations of different address
// spaces share one entry that carries a sharer bit per context slot. The units
// below are wired by name, and every width comes from vt_defs.vh.

module vt_tlb (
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
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    fence_valid,
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid,
    ireq_ready,
    dreq_ready,
    m_axi_arvalid,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rready,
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
    fence_ready,
    fence_ack,
    perf_event
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // instruction request port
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

  // data request port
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

  // AXI4 read address channel
  input m_axi_arready;

  // AXI4 read data channel
  input m_axi_rvalid;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [2-1:0] m_axi_rresp;
  input m_axi_rlast;

  // fence port
  input fence_valid;
  input [FT_W-1:0] fence_type;
  input fence_addr_valid;
  input [VPN_W-1:0] fence_addr;
  input fence_asid_valid;
  input [ASID_W-1:0] fence_asid;
  input fence_vmid_valid;
  input [VMID_W-1:0] fence_vmid;

  // instruction request port
  output ireq_ready;

  // data request port
  output dreq_ready;

  // AXI4 read address channel
  output m_axi_arvalid;
  output [AXI_ID_W-1:0] m_axi_arid;
  output [PA_W-1:0] m_axi_araddr;
  output [8-1:0] m_axi_arlen;
  output [3-1:0] m_axi_arsize;
  output [2-1:0] m_axi_arburst;
  output m_axi_arlock;
  output [4-1:0] m_axi_arcache;
  output [3-1:0] m_axi_arprot;

  // AXI4 read data channel
  output m_axi_rready;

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

  // fence port
  output fence_ready;
  output fence_ack;

  // performance events
  output [EV_N-1:0] perf_event;

  // internal nets
  wire rst_n_sync;
  wire fill_rdy;
  wire [SLOTS-1:0] fill_splinter_set;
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
  wire [2-1:0] ctx_lst_l0;
  wire [SLOT_W-1:0] ctx_slot_l0;
  wire [EPOCH_W-1:0] ctx_epoch_l0;
  wire [SLOTS-1:0] ctx_fmatch;
  wire [2*SLOTS-1:0] ctx_state_all;
  wire [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  wire [KEY_W*SLOTS-1:0] ctx_key_all;
  wire [SLOTS*SLOTS-1:0] ctx_gmask_all;
  /* verilator lint_off UNUSEDSIGNAL */  // reservation flags are read by the bound checkers only
  wire [SLOTS-1:0] ctx_rsv;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS-1:0] ctx_splinter;
  wire [SLOTS-1:0] ctx_kill;
  wire arr_lkp_rdy;
  wire arr_init_done;
  wire arr_hit_l2;
  wire [TR_W-1:0] arr_tr_l2;
  wire arr_fill_rdy;
  wire arr_fill_done;
  wire [WALK_W-1:0] arr_fill_done_walk;
  wire arr_ev_merge;
  wire arr_ev_alloc;
  wire [SLOTS-1:0] arr_splinter_set;
  wire arr_fop_rdy;
  wire arr_fop_done;
  wire arr_sop_rdy;
  wire arr_sop_done;
  wire spa_hit_l2;
  wire [SIZE_W-1:0] spa_size_l2;
  wire [TR_W-1:0] spa_tr_l2;
  wire spa_fill_rdy;
  wire spa_fill_done;
  wire [WALK_W-1:0] spa_fill_done_walk;
  wire spa_ev_merge;
  wire spa_ev_alloc;
  wire [SLOTS-1:0] spa_splinter_set;
  wire [WS_W-1:0] ptw_ws_l3;
  wire ptw_rd_vld;
  wire [AXI_ID_W-1:0] ptw_rd_id;
  wire [PA_W-1:0] ptw_rd_addr;
  wire [PA_W*WALKS-1:0] ptw_rd_addr_all;
  wire [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  wire [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  wire [WALKS-1:0] ptw_rd_stale;
  wire ptw_fin_vld;
  wire [WALK_W-1:0] ptw_fin_walk;
  wire ptw_self_vld;
  wire [WALK_W-1:0] ptw_self_walk;
  wire [WALK_ENTRIES-1:0] ptw_drop;
  wire ptw_next_vld;
  wire [WALK_W-1:0] ptw_next_walk;
  wire [RS_W-1:0] ptw_fin_res;
  wire [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  wire [WALK_ENTRIES-1:0] ptw_filled;
  wire [WALK_ENTRIES-1:0] ptw_fill_busy;
  wire ptw_start_rdy;
  wire ptw_fill_vld;
  wire [WALK_W-1:0] ptw_fill_walk;
  wire [PAGE_W-1:0] ptw_fill_page;
  wire [SIZE_W-1:0] ptw_fill_size;
  wire [TR_W-1:0] ptw_fill_tr;
  wire [SLOT_W-1:0] ptw_fill_slot;
  wire [EPOCH_W-1:0] ptw_fill_epoch;
  wire ptw_fill_glob;
  wire ptw_fill_splinter;
  wire axi_rd_rdy;
  wire [WALKS-1:0] axi_rd_queued;
  wire axi_rsp_vld;
  wire [AXI_ID_W-1:0] axi_rsp_id;
  wire [PTE_W-1:0] axi_rsp_data;
  wire axi_rsp_err;
  wire axi_ev_read;
  wire rsp_miss_l3;
  wire rsp_ev_hit;
  wire rsp_ev_miss;
  wire [4-1:0] rsp_ev_retry;
  wire [FT_W-1:0] fnc_fq_type;
  wire fnc_fq_asid_vld;
  wire [ASID_W-1:0] fnc_fq_asid;
  wire fnc_fq_vmid_vld;
  wire [VMID_W-1:0] fnc_fq_vmid;
  wire fnc_retire_vld;
  wire [SLOTS-1:0] fnc_retire_mask;
  wire fnc_sweep_start;
  wire fnc_sweep_end;
  wire fnc_fop_vld;
  wire [PAGE_W-1:0] fnc_fop_page;
  wire [SLOTS-1:0] fnc_fop_mask;
  wire fnc_sop_vld;
  wire [SET_W-1:0] fnc_sop_set;
  wire [SLOTS-1:0] fnc_sop_mask;
  wire fnc_spc_vld;
  wire [PAGE_W-1:0] fnc_spc_page;
  wire [SLOTS-1:0] fnc_spc_mask;
  wire fnc_afence_vld;
  wire [PAGE_W-1:0] fnc_afence_page;
  wire [SLOTS-1:0] fnc_afence_mask;
  wire fnc_stale_mark;
  wire fe_fence_stale;
  wire [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  wire [WALK_ENTRIES-1:0] ptw_s1_all;
  wire fnc_gfl_vld;
  wire fnc_gfl_all;
  wire [VMID_W-1:0] fnc_gfl_vmid;
  wire fnc_ev_fence;
  wire fnc_ev_sweep;

  // reset release
  vt_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  // fills go to the array of their size; the other one holds its ready low
  assign fill_rdy = arr_fill_rdy | spa_fill_rdy;
  assign fill_splinter_set = arr_splinter_set | spa_splinter_set;

  // performance events
  assign perf_event[EV_HIT] = rsp_ev_hit;
  assign perf_event[EV_MISS] = rsp_ev_miss;
  assign perf_event[EV_WALK] = fe_ev_walk;
  assign perf_event[EV_PTE_READ] = axi_ev_read;
  assign perf_event[EV_MERGE] = arr_ev_merge | spa_ev_merge;
  assign perf_event[EV_ALLOC] = arr_ev_alloc | spa_ev_alloc;
  assign perf_event[EV_FENCE] = fnc_ev_fence;
  assign perf_event[EV_SWEEP] = fnc_ev_sweep;
  assign perf_event[EV_RETRY_DWALK:EV_RETRY_IHIT] = rsp_ev_retry;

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
      .rst_n(rst_n_sync),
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

  vt_ctx #(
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
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fe_vld_l0(fe_vld_l0),
      .fe_key_l0(fe_key_l0),
      .ctx_lst_l0(ctx_lst_l0),
      .ctx_slot_l0(ctx_slot_l0),
      .ctx_epoch_l0(ctx_epoch_l0),
      .fnc_fq_type(fnc_fq_type),
      .fnc_fq_asid_vld(fnc_fq_asid_vld),
      .fnc_fq_asid(fnc_fq_asid),
      .fnc_fq_vmid_vld(fnc_fq_vmid_vld),
      .fnc_fq_vmid(fnc_fq_vmid),
      .ctx_fmatch(ctx_fmatch),
      .fnc_retire_vld(fnc_retire_vld),
      .fnc_retire_mask(fnc_retire_mask),
      .fnc_sweep_start(fnc_sweep_start),
      .fnc_sweep_end(fnc_sweep_end),
      .fill_splinter_set(fill_splinter_set),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_key_all(ctx_key_all),
      .ctx_gmask_all(ctx_gmask_all),
      .ctx_rsv(ctx_rsv),
      .ctx_splinter(ctx_splinter),
      .ctx_kill(ctx_kill)
  );

  vt_arr #(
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
  ) u_arr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fe_req_present(fe_req_present),
      .fe_vld_l0(fe_vld_l0),
      .fe_vpn_l0(fe_vpn_l0),
      .arr_lkp_rdy(arr_lkp_rdy),
      .arr_init_done(arr_init_done),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .fe_live_l1(fe_live_l1),
      .fe_tc_l1(fe_tc_l1),
      .arr_hit_l2(arr_hit_l2),
      .arr_tr_l2(arr_tr_l2),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_key_all(ctx_key_all),
      .ctx_gmask_all(ctx_gmask_all),
      .ptw_fill_vld(ptw_fill_vld),
      .ptw_fill_walk(ptw_fill_walk),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .fe_walk_cancel(fe_walk_cancel),
      .arr_fill_rdy(arr_fill_rdy),
      .arr_fill_done(arr_fill_done),
      .arr_fill_done_walk(arr_fill_done_walk),
      .arr_ev_merge(arr_ev_merge),
      .arr_ev_alloc(arr_ev_alloc),
      .arr_splinter_set(arr_splinter_set),
      .fnc_fop_vld(fnc_fop_vld),
      .fnc_fop_page(fnc_fop_page),
      .fnc_fop_mask(fnc_fop_mask),
      .arr_fop_rdy(arr_fop_rdy),
      .arr_fop_done(arr_fop_done),
      .fnc_sop_vld(fnc_sop_vld),
      .fnc_sop_set(fnc_sop_set),
      .fnc_sop_mask(fnc_sop_mask),
      .arr_sop_rdy(arr_sop_rdy),
      .arr_sop_done(arr_sop_done)
  );

  vt_spa #(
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
  ) u_spa (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .fe_live_l1(fe_live_l1),
      .fe_tc_l1(fe_tc_l1),
      .spa_hit_l2(spa_hit_l2),
      .spa_size_l2(spa_size_l2),
      .spa_tr_l2(spa_tr_l2),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_key_all(ctx_key_all),
      .ctx_gmask_all(ctx_gmask_all),
      .ctx_kill(ctx_kill),
      .ptw_fill_vld(ptw_fill_vld),
      .ptw_fill_walk(ptw_fill_walk),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .fe_walk_cancel(fe_walk_cancel),
      .spa_fill_rdy(spa_fill_rdy),
      .spa_fill_done(spa_fill_done),
      .spa_fill_done_walk(spa_fill_done_walk),
      .spa_ev_merge(spa_ev_merge),
      .spa_ev_alloc(spa_ev_alloc),
      .spa_splinter_set(spa_splinter_set),
      .fnc_spc_vld(fnc_spc_vld),
      .fnc_spc_page(fnc_spc_page),
      .fnc_spc_mask(fnc_spc_mask)
  );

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
      .rst_n(rst_n_sync),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .ptw_ws_l3(ptw_ws_l3),
      .ctx_key_all(ctx_key_all),
      .ctx_kill(ctx_kill),
      .ptw_start_rdy(ptw_start_rdy),
      .fe_wst_vld(fe_wst_vld),
      .fe_wst_walk(fe_wst_walk),
      .fe_wst_page(fe_wst_page),
      .fe_wst_slot(fe_wst_slot),
      .fe_wst_epoch(fe_wst_epoch),
      .fe_wst_ws(fe_wst_ws),
      .ptw_rd_vld(ptw_rd_vld),
      .ptw_rd_id(ptw_rd_id),
      .ptw_rd_addr(ptw_rd_addr),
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
      .ptw_self_vld(ptw_self_vld),
      .ptw_self_walk(ptw_self_walk),
      .ptw_drop(ptw_drop),
      .ptw_next_vld(ptw_next_vld),
      .ptw_next_walk(ptw_next_walk),
      .ptw_fin_res(ptw_fin_res),
      .ptw_res_all(ptw_res_all),
      .ptw_filled(ptw_filled),
      .fe_wfree_vld(fe_wfree_vld),
      .fe_wfree_walk(fe_wfree_walk),
      .ptw_lvl_all(ptw_lvl_all),
      .ptw_s1_all(ptw_s1_all),
      .fe_walk_cancel(fe_walk_cancel),
      .ptw_fill_vld(ptw_fill_vld),
      .fill_rdy(fill_rdy),
      .ptw_fill_walk(ptw_fill_walk),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .ptw_fill_busy(ptw_fill_busy),
      .arr_fill_done(arr_fill_done),
      .arr_fill_done_walk(arr_fill_done_walk),
      .spa_fill_done(spa_fill_done),
      .spa_fill_done_walk(spa_fill_done_walk),
      .fnc_gfl_vld(fnc_gfl_vld),
      .fnc_gfl_all(fnc_gfl_all),
      .fnc_gfl_vmid(fnc_gfl_vmid)
  );

  vt_axi #(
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
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n_sync),
      .ptw_rd_vld(ptw_rd_vld),
      .ptw_rd_id(ptw_rd_id),
      .ptw_rd_addr(ptw_rd_addr),
      .ptw_rd_addr_all(ptw_rd_addr_all),
      .ptw_rd_slot_all(ptw_rd_slot_all),
      .ptw_rd_walk_all(ptw_rd_walk_all),
      .ptw_rd_stale(ptw_rd_stale),
      .axi_rd_rdy(axi_rd_rdy),
      .ctx_kill(ctx_kill),
      .fe_walk_cancel(fe_walk_cancel),
      .axi_rd_queued(axi_rd_queued),
      .axi_rsp_vld(axi_rsp_vld),
      .axi_rsp_id(axi_rsp_id),
      .axi_rsp_data(axi_rsp_data),
      .axi_rsp_err(axi_rsp_err),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .axi_ev_read(axi_ev_read)
  );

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
      .rst_n(rst_n_sync),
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

  vt_fnc #(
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
  ) u_fnc (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fence_valid(fence_valid),
      .fence_ready(fence_ready),
      .fence_type(fence_type),
      .fence_addr_valid(fence_addr_valid),
      .fence_addr(fence_addr),
      .fence_asid_valid(fence_asid_valid),
      .fence_asid(fence_asid),
      .fence_vmid_valid(fence_vmid_valid),
      .fence_vmid(fence_vmid),
      .fence_ack(fence_ack),
      .arr_init_done(arr_init_done),
      .fnc_fq_type(fnc_fq_type),
      .fnc_fq_asid_vld(fnc_fq_asid_vld),
      .fnc_fq_asid(fnc_fq_asid),
      .fnc_fq_vmid_vld(fnc_fq_vmid_vld),
      .fnc_fq_vmid(fnc_fq_vmid),
      .ctx_fmatch(ctx_fmatch),
      .fnc_retire_vld(fnc_retire_vld),
      .fnc_retire_mask(fnc_retire_mask),
      .ctx_state_all(ctx_state_all),
      .ctx_splinter(ctx_splinter),
      .fnc_sweep_start(fnc_sweep_start),
      .fnc_sweep_end(fnc_sweep_end),
      .fnc_fop_vld(fnc_fop_vld),
      .fnc_fop_page(fnc_fop_page),
      .fnc_fop_mask(fnc_fop_mask),
      .arr_fop_rdy(arr_fop_rdy),
      .arr_fop_done(arr_fop_done),
      .fnc_sop_vld(fnc_sop_vld),
      .fnc_sop_set(fnc_sop_set),
      .fnc_sop_mask(fnc_sop_mask),
      .arr_sop_rdy(arr_sop_rdy),
      .arr_sop_done(arr_sop_done),
      .fnc_spc_vld(fnc_spc_vld),
      .fnc_spc_page(fnc_spc_page),
      .fnc_spc_mask(fnc_spc_mask),
      .fnc_afence_vld(fnc_afence_vld),
      .fnc_afence_page(fnc_afence_page),
      .fnc_afence_mask(fnc_afence_mask),
      .fnc_stale_mark(fnc_stale_mark),
      .fe_fence_stale(fe_fence_stale),
      .fnc_gfl_vld(fnc_gfl_vld),
      .fnc_gfl_all(fnc_gfl_all),
      .fnc_gfl_vmid(fnc_gfl_vmid),
      .fnc_ev_fence(fnc_ev_fence),
      .fnc_ev_sweep(fnc_ev_sweep)
  );

endmodule
