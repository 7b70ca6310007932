// Nested page-table walker. Six walk contexts share one step pipeline: an R
// beat is registered, and in the next cycle its PTE is checked against the
// walk's state, which either issues the walk's next read or finishes it. A
// nested walk translates every VS table address and the final guest-physical
// address through the G-stage TLB, or through a G-stage walk that fills it.
// The non-leaf cache and a G-stage TLB lookup of the vsatp root, both in the
// lookup pipeline, let a walk start below the root.

module vt_ptw (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    ptw_ws_l3,
    ctx_key_all,
    ctx_kill,
    fe_wst_vld,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    ptw_rd_vld,
    ptw_rd_walk,
    ptw_rd_addr,
    axi_rd_rdy,
    axi_rsp_vld,
    axi_rsp_walk,
    axi_rsp_data,
    axi_rsp_err,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_fin_res,
    ptw_res_all,
    ptw_filled,
    fe_wfree_vld,
    fe_wfree_walk,
    ptw_lvl_all,
    ptw_s1_all,
    fe_walk_cancel,
    ptw_fill_vld,
    fill_rdy,
    ptw_fill_walk,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    arr_fill_done,
    arr_fill_done_walk,
    spa_fill_done,
    spa_fill_done_walk,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // walk-cache lookup
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  output [WS_W-1:0] ptw_ws_l3;

  // slot state
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input fe_wst_vld;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;

  // memory reads
  output ptw_rd_vld;
  output [WALK_W-1:0] ptw_rd_walk;
  output [PA_W-1:0] ptw_rd_addr;
  input axi_rd_rdy;
  input axi_rsp_vld;
  input [WALK_W-1:0] axi_rsp_walk;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;

  // walk end
  output ptw_fin_vld;
  output [WALK_W-1:0] ptw_fin_walk;
  output [RS_W-1:0] ptw_fin_res;
  output [RS_W*WALKS-1:0] ptw_res_all;
  output [WALKS-1:0] ptw_filled;
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;

  // address-fence walk compare and cancel
  output [LEVEL_W*WALKS-1:0] ptw_lvl_all;
  output [WALKS-1:0] ptw_s1_all;
  input [WALKS-1:0] fe_walk_cancel;

  // fill
  output ptw_fill_vld;
  input fill_rdy;
  output [WALK_W-1:0] ptw_fill_walk;
  output [PAGE_W-1:0] ptw_fill_page;
  output [SIZE_W-1:0] ptw_fill_size;
  output [TR_W-1:0] ptw_fill_tr;
  output [SLOT_W-1:0] ptw_fill_slot;
  output [EPOCH_W-1:0] ptw_fill_epoch;
  output ptw_fill_glob;
  output ptw_fill_splinter;
  input arr_fill_done;
  input [WALK_W-1:0] arr_fill_done_walk;
  input spa_fill_done;
  input [WALK_W-1:0] spa_fill_done_walk;

  // G-stage TLB flush
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  localparam IDX_W = 9;
  localparam ROOT_IDX_W = IDX_W + 2;
  localparam [1:0] LVL_TOP39 = 2'd2;
  localparam [1:0] LVL_TOP48 = 2'd3;
  localparam [WALK_W-1:0] LAST_WALK = WALKS - 1;

  // PTE fields
  localparam PTE_VALID = 0;
  localparam PTE_READ = 1;
  localparam PTE_WRITE = 2;
  localparam PTE_EXEC = 3;
  localparam PTE_USER = 4;
  localparam PTE_GLOBAL = 5;
  localparam PTE_ACCESSED = 6;
  localparam PTE_DIRTY = 7;
  localparam PTE_PPN_LSB = 10;
  localparam PTE_RSVD_LSB = PTE_PPN_LSB + PPN_W;


  // page-table helpers
  /* verilator lint_off UNUSEDSIGNAL */  // each helper takes whole page numbers and uses the bits of its level
  function automatic [PPN_W-1:0] level_mask;
    input [1:0] level;
    begin
      case (level)
        2'd0: level_mask = {PPN_W{1'b0}};
        2'd1: level_mask = {{(PPN_W - IDX_W) {1'b0}}, {IDX_W{1'b1}}};
        2'd2: level_mask = {{(PPN_W - 2 * IDX_W) {1'b0}}, {(2 * IDX_W) {1'b1}}};
        default: level_mask = {{(PPN_W - 3 * IDX_W) {1'b0}}, {(3 * IDX_W) {1'b1}}};
      endcase
    end
  endfunction

  function automatic [PPN_W-1:0] join_ppn;
    input [PPN_W-1:0] leaf;
    input [PPN_W-1:0] low;
    input [1:0] level;
    begin
      join_ppn = (leaf & ~level_mask(level)) | (low & level_mask(level));
    end
  endfunction

  function automatic [IDX_W-1:0] page_index;
    input [PPN_W-1:0] page;
    input [1:0] level;
    begin
      case (level)
        2'd0: page_index = page[0+:IDX_W];
        2'd1: page_index = page[IDX_W+:IDX_W];
        2'd2: page_index = page[2*IDX_W+:IDX_W];
        default: page_index = page[3*IDX_W+:IDX_W];
      endcase
    end
  endfunction

  function automatic [PA_W-1:0] table_addr;
    input [PPN_W-1:0] table_ppn;
    input [PPN_W-1:0] page;
    input [1:0] level;
    begin
      table_addr = {table_ppn, page_index(page, level), 3'b000};
    end
  endfunction

  // The G-stage root is 16 KiB, so its index takes two more address bits
  // and hgatp.PPN[1:0] (zero by the specification) is not used.
  function automatic [PA_W-1:0] groot_addr;
    input [PPN_W-1:0] root_ppn;
    input [MODE_W-1:0] mode;
    input [PA_W-1:0] gpa;
    begin
      if (mode == MODE_SV48) begin
        groot_addr = {root_ppn[PPN_W-1:2], gpa[12+3*IDX_W+:ROOT_IDX_W], 3'b000};
      end else begin
        groot_addr = {root_ppn[PPN_W-1:2], gpa[12+2*IDX_W+:ROOT_IDX_W], 3'b000};
      end
    end
  endfunction

  function automatic gpa_wide;
    input [MODE_W-1:0] mode;
    input [PA_W-1:0] gpa;
    begin
      if (mode == MODE_SV48) begin
        gpa_wide = |gpa[PA_W-1:50];
      end else begin
        gpa_wide = |gpa[PA_W-1:41];
      end
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [1:0] top_level;
    input [MODE_W-1:0] mode;
    begin
      top_level = (mode == MODE_SV48) ? LVL_TOP48 : LVL_TOP39;
    end
  endfunction

  function automatic [SIZE_W-1:0] level_size;
    input [1:0] level;
    begin
      level_size = (level == 2'd3) ? SIZE_1G : level;
    end
  endfunction

  // per-walk state
  reg [WALKS-1:0] wk_stale;
  reg [WALKS-1:0] wk_rd_pend;
  reg [WALKS-1:0] wk_self;
  reg [WALKS-1:0] wk_fill_pend;

  reg [PAGE_W-1:0] wk_page[0:WALKS-1];
  reg [SLOT_W-1:0] wk_slot[0:WALKS-1];
  reg [EPOCH_W-1:0] wk_epoch[0:WALKS-1];
  reg [MODE_W-1:0] wk_s2_mode[0:WALKS-1];
  reg [VMID_W-1:0] wk_vmid[0:WALKS-1];
  reg [1:0] wk_s1_top[0:WALKS-1];
  reg [PPN_W-1:0] wk_s1_ppn[0:WALKS-1];
  reg wk_cached[0:WALKS-1];
  reg [PPN_W-1:0] wk_s2_ppn[0:WALKS-1];
  reg wk_has_s1[0:WALKS-1];
  reg wk_gstep[0:WALKS-1];
  reg wk_gfinal[0:WALKS-1];
  reg [1:0] wk_s1_lvl[0:WALKS-1];
  reg [1:0] wk_g_lvl[0:WALKS-1];
  reg [PA_W-1:0] wk_gpa[0:WALKS-1];
  reg wk_gor[0:WALKS-1];
  reg [P1_WIDTH-1:0] wk_p1[0:WALKS-1];
  reg [PA_W-1:0] wk_rd_addr[0:WALKS-1];
  reg [RS_W-1:0] wk_res[0:WALKS-1];

  // lookup pipeline: non-leaf cache in L1, vsatp root in the G-stage TLB in L2
  wire nlc_hit_l2;
  wire [1:0] nlc_lvl_l2;
  wire [PPN_W-1:0] nlc_ppn_l2;
  reg lkp_vld_l2;
  reg [SLOT_W-1:0] lkp_slot_l2;
  reg [WS_W-1:0] ws_l3_q;

  wire [KEY_W-1:0] lkp_key_l2 = ctx_key_all[lkp_slot_l2*KEY_W+:KEY_W];
  wire [MODE_W-1:0] lkp_s1_mode_l2 = lkp_key_l2[KEY_S1MODE_LSB+:MODE_W];
  wire [PPN_W-1:0] lkp_s1_ppn_l2 = lkp_key_l2[KEY_S1PPN_LSB+:PPN_W];
  wire [MODE_W-1:0] lkp_s2_mode_l2 = (HYP != 0) ? lkp_key_l2[KEY_S2MODE_LSB+:MODE_W] : MODE_BARE;
  wire [VMID_W-1:0] lkp_vmid_l2 = lkp_key_l2[KEY_VMID_LSB+:VMID_W];
  wire lkp_nested_l2 = (lkp_s1_mode_l2 != MODE_BARE) && (lkp_s2_mode_l2 != MODE_BARE);
  wire lkp_root_wide_l2 = gpa_wide(lkp_s2_mode_l2, {lkp_s1_ppn_l2, 12'h000});
  wire gtlb_grl_hit;
  wire [PPN_W-1:0] gtlb_grl_ppn;
  wire [P2_WIDTH-1:0] gtlb_grl_perm;
  wire root_hit_l2 = lkp_nested_l2 && !lkp_root_wide_l2 && gtlb_grl_hit && gtlb_grl_perm[P2_R];

  reg [WS_W-1:0] ws_l2;
  always @(*) begin
    ws_l2 = {WS_W{1'b0}};
    if (lkp_vld_l2 && nlc_hit_l2) begin
      ws_l2[WS_HIT_BIT] = 1'b1;
      ws_l2[WS_LVL_LSB+:2] = nlc_lvl_l2;
      ws_l2[WS_PPN_LSB+:PPN_W] = nlc_ppn_l2;
    end else if (lkp_vld_l2 && root_hit_l2) begin
      ws_l2[WS_HIT_BIT] = 1'b1;
      ws_l2[WS_LVL_LSB+:2] = top_level(lkp_s1_mode_l2);
      ws_l2[WS_PPN_LSB+:PPN_W] = gtlb_grl_ppn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_vld_l2 <= 1'b0;
      ws_l3_q <= {WS_W{1'b0}};
    end else begin
      lkp_vld_l2 <= fe_vld_l1;
      ws_l3_q <= ws_l2;
    end
  end

  always @(posedge clk) begin
    lkp_slot_l2 <= fe_slot_l1;
  end

  assign ptw_ws_l3 = ws_l3_q;

  // walk start
  wire [KEY_W-1:0] start_key = ctx_key_all[fe_wst_slot*KEY_W+:KEY_W];
  wire [MODE_W-1:0] start_s1_mode = start_key[KEY_S1MODE_LSB+:MODE_W];
  wire [PPN_W-1:0] start_s1_ppn = start_key[KEY_S1PPN_LSB+:PPN_W];
  wire [MODE_W-1:0] start_s2_mode = (HYP != 0) ? start_key[KEY_S2MODE_LSB+:MODE_W] : MODE_BARE;
  wire [PPN_W-1:0] start_s2_ppn = start_key[KEY_S2PPN_LSB+:PPN_W];
  wire [VMID_W-1:0] start_vmid = start_key[KEY_VMID_LSB+:VMID_W];
  wire start_has_s1 = (start_s1_mode != MODE_BARE);
  wire start_has_g = (start_s2_mode != MODE_BARE);
  wire [1:0] start_s1_top = top_level(start_s1_mode);
  wire [1:0] start_g_top = top_level(start_s2_mode);
  wire [PPN_W-1:0] start_page = {{(PPN_W - PAGE_W) {1'b0}}, fe_wst_page};
  wire [PA_W-1:0] start_vs_addr = table_addr(start_s1_ppn, start_page, start_s1_top);
  wire [PA_W-1:0] start_gpa = start_has_s1 ? start_vs_addr : {start_page, 12'h000};
  wire start_cached = fe_wst_ws[WS_HIT_BIT] && start_has_s1;
  wire [1:0] start_ws_lvl = fe_wst_ws[WS_LVL_LSB+:2];
  wire [PA_W-1:0] start_ws_addr = table_addr(
      fe_wst_ws[WS_PPN_LSB+:PPN_W], start_page, start_ws_lvl
  );
  wire start_self = !start_cached && start_has_s1 && start_has_g && gpa_wide(
      start_s2_mode, start_vs_addr
  );
  wire start_rd = fe_wst_vld && !start_self;
  wire [PA_W-1:0] start_rd_addr = start_cached ? start_ws_addr : (start_has_g ? groot_addr(
      start_s2_ppn, start_s2_mode, start_gpa
  ) : start_vs_addr);

  // check stage
  reg chk_vld;
  reg chk_self;
  reg [WALK_W-1:0] chk_walk;
  reg [PTE_W-1:0] chk_pte;
  reg chk_err;

  reg [WALK_W-1:0] self_walk;
  always @(*) begin : find_self
    integer walk;
    self_walk = {WALK_W{1'b0}};
    for (walk = WALKS - 1; walk >= 0; walk = walk - 1) begin
      if (wk_self[walk]) begin
        self_walk = walk[WALK_W-1:0];
      end
    end
  end

  // A walk whose VS root address is out of the guest-physical range needs no
  // read. It takes the check stage in a cycle without an R beat.
  wire self_take = !axi_rsp_vld && (|wk_self);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_vld  <= 1'b0;
      chk_self <= 1'b0;
    end else begin
      chk_vld  <= axi_rsp_vld || self_take;
      chk_self <= self_take;
    end
  end

  always @(posedge clk) begin
    if (axi_rsp_vld) begin
      chk_walk <= axi_rsp_walk;
      chk_pte  <= axi_rsp_data;
      chk_err  <= axi_rsp_err;
    end else begin
      chk_walk <= self_walk;
    end
  end

  // walk under check
  wire [PAGE_W-1:0] cur_page_short = wk_page[chk_walk];
  wire [PPN_W-1:0] cur_page = {{(PPN_W - PAGE_W) {1'b0}}, cur_page_short};
  wire [MODE_W-1:0] cur_s2_mode = wk_s2_mode[chk_walk];
  wire [PPN_W-1:0] cur_s2_ppn = wk_s2_ppn[chk_walk];
  wire cur_has_s1 = wk_has_s1[chk_walk];
  wire cur_has_g = (HYP != 0) && (cur_s2_mode != MODE_BARE);
  wire cur_gstep = wk_gstep[chk_walk];
  wire cur_gfinal = wk_gfinal[chk_walk];
  wire [1:0] cur_s1_lvl = wk_s1_lvl[chk_walk];
  wire [1:0] cur_g_lvl = wk_g_lvl[chk_walk];
  wire [PA_W-1:0] cur_gpa = wk_gpa[chk_walk];
  wire [PPN_W-1:0] cur_gpa_ppn = cur_gpa[PA_W-1:12];
  wire cur_gor = wk_gor[chk_walk];
  wire [P1_WIDTH-1:0] cur_p1 = wk_p1[chk_walk];
  wire [VMID_W-1:0] cur_vmid = wk_vmid[chk_walk];
  wire [1:0] cur_s1_top = wk_s1_top[chk_walk];
  wire [SLOT_W-1:0] cur_slot = wk_slot[chk_walk];
  wire cur_cached = wk_cached[chk_walk];
  wire [PA_W-1:0] cur_root_addr = table_addr(wk_s1_ppn[chk_walk], cur_page, cur_s1_top);
  wire cur_stale = wk_stale[chk_walk] || ctx_kill[cur_slot];

  // PTE checks
  wire [PPN_W-1:0] pte_ppn = chk_pte[PTE_PPN_LSB+:PPN_W];
  wire [1:0] pte_lvl = cur_gstep ? cur_g_lvl : cur_s1_lvl;
  wire pte_leaf = chk_pte[PTE_READ] || chk_pte[PTE_EXEC];
  wire pte_misaligned = |(pte_ppn & level_mask(pte_lvl));
  wire pte_bad_any = !chk_pte[PTE_VALID] || (chk_pte[PTE_WRITE] && !chk_pte[PTE_READ]) ||
      (|chk_pte[PTE_W-1:PTE_RSVD_LSB]);
  wire pte_bad_table = !pte_leaf && (chk_pte[PTE_ACCESSED] || chk_pte[PTE_DIRTY] || chk_pte[PTE_USER] ||
      (pte_lvl == 2'd0));
  wire pte_bad_leaf = pte_leaf && (pte_misaligned || !chk_pte[PTE_ACCESSED] ||
      (cur_gstep && !chk_pte[PTE_USER]));
  wire pte_bad = pte_bad_any || pte_bad_table || pte_bad_leaf;

  // next addresses
  wire [1:0] next_lvl = pte_lvl - 1'b1;
  wire [PA_W-1:0] vs_next_addr = table_addr(pte_ppn, cur_page, next_lvl);
  wire vs_next_wide = gpa_wide(cur_s2_mode, vs_next_addr);
  wire [PPN_W-1:0] vs_leaf_ppn = join_ppn(pte_ppn, cur_page, cur_s1_lvl);
  wire [PA_W-1:0] vs_leaf_gpa = {vs_leaf_ppn, 12'h000};
  wire vs_leaf_wide = gpa_wide(cur_s2_mode, vs_leaf_gpa);
  wire [PA_W-1:0] g_next_addr = table_addr(pte_ppn, cur_gpa_ppn, next_lvl);
  wire [PPN_W-1:0] g_leaf_ppn = join_ppn(pte_ppn, cur_gpa_ppn, cur_g_lvl);
  wire [PA_W-1:0] g_leaf_addr = {g_leaf_ppn, cur_gpa[11:0]};
  wire [P1_WIDTH-1:0] vs_leaf_p1 = {
    chk_pte[PTE_DIRTY],
    cur_gor || chk_pte[PTE_GLOBAL],
    chk_pte[PTE_USER],
    chk_pte[PTE_EXEC],
    chk_pte[PTE_WRITE],
    chk_pte[PTE_READ]
  };
  wire [P2_WIDTH-1:0] g_leaf_p2 = {
    chk_pte[PTE_DIRTY], chk_pte[PTE_EXEC], chk_pte[PTE_WRITE], chk_pte[PTE_READ]
  };
  wire [1:0] s1_size_lvl = cur_has_s1 ? cur_s1_lvl : 2'd3;
  wire [1:0] comb_lvl = (s1_size_lvl < cur_g_lvl) ? s1_size_lvl : cur_g_lvl;
  wire [SIZE_W-1:0] comb_size = level_size(comb_lvl);
  wire [SIZE_W-1:0] vs_leaf_size = level_size(cur_s1_lvl);
  wire [1:0] cur_g_top = top_level(cur_s2_mode);
  wire [PA_W-1:0] g_root_next = groot_addr(cur_s2_ppn, cur_s2_mode, vs_next_addr);
  wire [PA_W-1:0] g_root_final = groot_addr(cur_s2_ppn, cur_s2_mode, vs_leaf_gpa);

  // G-stage TLB lookup of the address that this PTE leads to
  wire [PA_W-1:0] glk_gpa = cur_gstep ? cur_gpa : (pte_leaf ? vs_leaf_gpa : vs_next_addr);
  wire gtlb_glk_hit;
  wire [PPN_W-1:0] gtlb_glk_ppn;
  wire [P2_WIDTH-1:0] gtlb_glk_perm;
  wire [SIZE_W-1:0] gtlb_glk_size;
  wire [PA_W-1:0] glk_next_addr = {gtlb_glk_ppn, vs_next_addr[11:0]};
  wire [1:0] glk_lvl = gtlb_glk_size;
  wire [1:0] glk_comb_lvl = (cur_s1_lvl < glk_lvl) ? cur_s1_lvl : glk_lvl;

  // walk again from the root
  wire restart_wide = cur_has_g && gpa_wide(cur_s2_mode, cur_root_addr);
  wire [PA_W-1:0] restart_addr = cur_has_g ? groot_addr(
      cur_s2_ppn, cur_s2_mode, cur_root_addr
  ) : cur_root_addr;

  // check-cycle decision
  reg c_fin;
  reg c_rd;
  reg [PA_W-1:0] c_rd_addr;
  reg c_retry;
  reg [WST_W-1:0] c_s1_st;
  reg [WST_W-1:0] c_s2_st;
  reg c_impl;
  reg [PA_W-1:0] c_res_gpa;
  reg [SIZE_W-1:0] c_size;
  reg [PPN_W-1:0] c_ppn;
  reg [P1_WIDTH-1:0] c_p1;
  reg [P2_WIDTH-1:0] c_p2;
  reg [SF_W-1:0] c_sf;
  reg c_gstep;
  reg c_gfinal;
  reg [1:0] c_s1_lvl;
  reg [1:0] c_g_lvl;
  reg [PA_W-1:0] c_gpa;
  reg c_gor;
  reg [P1_WIDTH-1:0] c_leaf_p1;
  reg c_restart;

  always @(*) begin
    c_fin = 1'b0;
    c_rd = 1'b0;
    c_rd_addr = vs_next_addr;
    c_retry = 1'b0;
    c_s1_st = WST_OK;
    c_s2_st = WST_OK;
    c_impl = 1'b0;
    c_res_gpa = cur_gpa;
    c_size = SIZE_4K;
    c_ppn = g_leaf_ppn;
    c_p1 = cur_p1;
    c_p2 = {P2_WIDTH{1'b0}};
    c_sf = {cur_has_s1, cur_has_g};
    c_gstep = cur_gstep;
    c_gfinal = cur_gfinal;
    c_s1_lvl = cur_s1_lvl;
    c_g_lvl = cur_g_lvl;
    c_gpa = cur_gpa;
    c_gor = cur_gor;
    c_leaf_p1 = cur_p1;
    c_restart = 1'b0;

    if (cur_stale) begin
      c_fin   = 1'b1;
      c_retry = 1'b1;
    end else if (chk_self) begin
      c_fin   = 1'b1;
      c_s1_st = WST_GPF;
      c_impl  = 1'b1;
    end else if (chk_err) begin
      c_fin = 1'b1;
      if (cur_gstep && cur_gfinal) begin
        c_s2_st = WST_AF;
      end else begin
        c_s1_st = WST_AF;
      end
    end else if (!cur_gstep) begin
      // VS-stage or single-stage PTE
      c_gor = cur_gor || chk_pte[PTE_GLOBAL];
      if (pte_bad) begin
        c_fin   = 1'b1;
        c_s1_st = WST_PF;
      end else if (!pte_leaf) begin
        c_s1_lvl = next_lvl;
        if (!cur_has_g) begin
          c_rd = 1'b1;
        end else if (vs_next_wide) begin
          c_fin = 1'b1;
          c_s1_st = WST_GPF;
          c_impl = 1'b1;
          c_res_gpa = vs_next_addr;
        end else if (gtlb_glk_hit && !gtlb_glk_perm[P2_R]) begin
          c_fin = 1'b1;
          c_s1_st = WST_GPF;
          c_impl = 1'b1;
          c_res_gpa = vs_next_addr;
        end else if (gtlb_glk_hit) begin
          c_rd = 1'b1;
          c_rd_addr = glk_next_addr;
          c_gpa = vs_next_addr;
        end else begin
          c_rd = 1'b1;
          c_rd_addr = g_root_next;
          c_gstep = 1'b1;
          c_gfinal = 1'b0;
          c_g_lvl = cur_g_top;
          c_gpa = vs_next_addr;
        end
      end else begin
        c_leaf_p1 = vs_leaf_p1;
        c_p1 = vs_leaf_p1;
        c_res_gpa = vs_leaf_gpa;
        if (!cur_has_g) begin
          c_fin  = 1'b1;
          c_ppn  = vs_leaf_ppn;
          c_size = vs_leaf_size;
        end else if (vs_leaf_wide) begin
          c_fin   = 1'b1;
          c_s2_st = WST_GPF;
        end else if (gtlb_glk_hit) begin
          c_fin  = 1'b1;
          c_ppn  = gtlb_glk_ppn;
          c_size = level_size(glk_comb_lvl);
          c_p2   = gtlb_glk_perm;
        end else begin
          c_rd = 1'b1;
          c_rd_addr = g_root_final;
          c_gstep = 1'b1;
          c_gfinal = 1'b1;
          c_g_lvl = cur_g_top;
          c_gpa = vs_leaf_gpa;
        end
      end
    end else begin
      // G-stage PTE, for a VS table address or for the final address
      if (pte_bad) begin
        c_fin = 1'b1;
        if (cur_gfinal) begin
          c_s2_st = WST_GPF;
        end else begin
          c_s1_st = WST_GPF;
          c_impl  = 1'b1;
        end
      end else if (!pte_leaf) begin
        c_rd = 1'b1;
        c_rd_addr = g_next_addr;
        c_g_lvl = next_lvl;
      end else if (cur_gfinal) begin
        c_fin  = 1'b1;
        c_size = comb_size;
        c_p2   = g_leaf_p2;
      end else if (!chk_pte[PTE_READ]) begin
        c_fin   = 1'b1;
        c_s1_st = WST_GPF;
        c_impl  = 1'b1;
      end else begin
        c_rd = 1'b1;
        c_rd_addr = g_leaf_addr;
        c_gstep = 1'b0;
      end
    end

    // A first-stage fault after a start from the walk caches can come from a
    // table that changed without a fence. We walk once more from the root so
    // that such a fault is reported only if the current tables have it too.
    if (c_fin && c_s1_st == WST_PF && cur_cached && !restart_wide) begin
      c_restart = 1'b1;
      c_fin = 1'b0;
      c_s1_st = WST_OK;
      c_rd = 1'b1;
      c_rd_addr = restart_addr;
      c_gstep = cur_has_g;
      c_gfinal = 1'b0;
      c_s1_lvl = cur_s1_top;
      c_g_lvl = cur_g_top;
      c_gpa = cur_root_addr;
      c_gor = 1'b0;
      c_leaf_p1 = {P1_WIDTH{1'b0}};
    end
  end

  wire c_ok = !c_retry && (c_s1_st == WST_OK) && (c_s2_st == WST_OK);
  wire fin = chk_vld && c_fin;
  wire fin_fill = fin && c_ok;
  wire chk_rd = chk_vld && !c_fin && c_rd;

  // walk-cache fills
  // A table reached through a non-leaf PTE with G set is not cached, because
  // a walk that starts below it could not learn that its leaf is global.
  wire step_ok = chk_vld && !cur_stale && !chk_self && !chk_err && !pte_bad;
  wire vs_table_next = !cur_gstep && !pte_leaf && !(cur_gor || chk_pte[PTE_GLOBAL]);
  wire nfill_direct = vs_table_next && !cur_has_g;
  wire nfill_glk = vs_table_next && cur_has_g && !vs_next_wide && gtlb_glk_hit &&
      gtlb_glk_perm[P2_R];
  wire nfill_gwalk = cur_gstep && !cur_gfinal && pte_leaf && chk_pte[PTE_READ] && !cur_gor &&
      cur_s1_lvl != cur_s1_top;
  wire nfill_vld = step_ok && (nfill_direct || nfill_glk || nfill_gwalk);
  wire [1:0] nfill_lvl = cur_gstep ? cur_s1_lvl : next_lvl;
  wire [PPN_W-1:0] nfill_ppn = cur_gstep ? g_leaf_addr[PA_W-1:12] :
      (cur_has_g ? gtlb_glk_ppn : pte_ppn);

  wire gfill_vld = step_ok && cur_gstep && pte_leaf && !gtlb_glk_hit;
  wire [SIZE_W-1:0] gfill_size = level_size(cur_g_lvl);
  wire [PPN_W-1:0] gfill_ppn = g_leaf_ppn & ~level_mask(gfill_size);

  vt_nlc #(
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
  ) u_nlc (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .nlc_hit_l2(nlc_hit_l2),
      .nlc_lvl_l2(nlc_lvl_l2),
      .nlc_ppn_l2(nlc_ppn_l2),
      .ctx_kill(ctx_kill),
      .ptw_nfill_vld(nfill_vld),
      .ptw_nfill_slot(cur_slot),
      .ptw_nfill_lvl(nfill_lvl),
      .ptw_nfill_page(cur_page_short),
      .ptw_nfill_ppn(nfill_ppn)
  );

  generate
    if (HYP != 0) begin : g_gtlb
      vt_gtlb #(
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
      ) u_gtlb (
          .clk(clk),
          .rst_n(rst_n),
          .ptw_grl_vmid(lkp_vmid_l2),
          .ptw_grl_gpn(lkp_s1_ppn_l2[PAGE_W-1:0]),
          .gtlb_grl_hit(gtlb_grl_hit),
          .gtlb_grl_ppn(gtlb_grl_ppn),
          .gtlb_grl_perm(gtlb_grl_perm),
          .ptw_glk_vmid(cur_vmid),
          .ptw_glk_gpn(glk_gpa[12+:PAGE_W]),
          .gtlb_glk_hit(gtlb_glk_hit),
          .gtlb_glk_ppn(gtlb_glk_ppn),
          .gtlb_glk_perm(gtlb_glk_perm),
          .gtlb_glk_size(gtlb_glk_size),
          .ptw_gfill_vld(gfill_vld),
          .ptw_gfill_vmid(cur_vmid),
          .ptw_gfill_gpn(cur_gpa[12+:PAGE_W]),
          .ptw_gfill_size(gfill_size),
          .ptw_gfill_ppn(gfill_ppn),
          .ptw_gfill_perm(g_leaf_p2),
          .fnc_gfl_vld(fnc_gfl_vld),
          .fnc_gfl_all(fnc_gfl_all),
          .fnc_gfl_vmid(fnc_gfl_vmid)
      );
    end else begin : g_no_gtlb
      assign gtlb_grl_hit  = 1'b0;
      assign gtlb_grl_ppn  = {PPN_W{1'b0}};
      assign gtlb_grl_perm = {P2_WIDTH{1'b0}};
      assign gtlb_glk_hit  = 1'b0;
      assign gtlb_glk_ppn  = {PPN_W{1'b0}};
      assign gtlb_glk_perm = {P2_WIDTH{1'b0}};
      assign gtlb_glk_size = SIZE_4K;

      /* verilator lint_off UNUSEDSIGNAL */  // without a G stage nothing is flushed, looked up or filled
      wire unused_gtlb = fnc_gfl_vld ^ fnc_gfl_all ^ (|fnc_gfl_vmid) ^ (|lkp_vmid_l2) ^
          (|cur_vmid) ^ (|glk_gpa) ^ gfill_vld ^ (|gfill_ppn);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign ptw_fin_vld = fin;
  assign ptw_fin_walk = chk_walk;
  assign ptw_fin_res[RS_RETRY_BIT] = c_retry;
  assign ptw_fin_res[RS_S1ST_LSB+:WST_W] = c_s1_st;
  assign ptw_fin_res[RS_S2ST_LSB+:WST_W] = c_s2_st;
  assign ptw_fin_res[RS_IMPL_BIT] = c_impl;
  assign ptw_fin_res[RS_GPA_LSB+:GPA_W] = {{(GPA_W - PA_W) {1'b0}}, c_res_gpa};
  assign ptw_fin_res[RS_SIZE_LSB+:SIZE_W] = c_size;
  assign ptw_fin_res[RS_TR_LSB+TR_PPN_LSB+:PPN_W] = c_ppn;
  assign ptw_fin_res[RS_TR_LSB+TR_P1_LSB+:P1_WIDTH] = c_p1;
  assign ptw_fin_res[RS_TR_LSB+TR_P2_LSB+:P2_WIDTH] = c_p2;
  assign ptw_fin_res[RS_TR_LSB+TR_SF_LSB+:SF_W] = c_sf;

  // read issue
  // vt_axi takes one read a cycle. A start always goes first, so a walk of one
  // read is never delayed. A later read that loses is held in its walk's
  // register and goes ahead of other later reads, in round-robin order.
  reg [WALK_W-1:0] rr_ptr;
  reg [WALK_W-1:0] pend_walk;
  reg [WALK_W-1:0] scan;
  reg pend_found;

  always @(*) begin : find_pend
    integer walk;
    pend_walk = {WALK_W{1'b0}};
    pend_found = 1'b0;
    scan = rr_ptr;
    for (walk = 0; walk < WALKS; walk = walk + 1) begin
      if (!pend_found && wk_rd_pend[scan]) begin
        pend_found = 1'b1;
        pend_walk  = scan;
      end
      scan = (scan == LAST_WALK) ? {WALK_W{1'b0}} : scan + 1'b1;
    end
  end

  wire issue_start = start_rd;
  wire issue_pend = !start_rd && pend_found;
  wire issue_chk = !start_rd && !pend_found && chk_rd;

  assign ptw_rd_vld = pend_found || chk_rd || start_rd;
  assign ptw_rd_walk = issue_start ? fe_wst_walk : (issue_pend ? pend_walk : chk_walk);
  assign ptw_rd_addr = issue_start ? start_rd_addr : (issue_pend ? wk_rd_addr[pend_walk] : c_rd_addr);

  wire rd_taken = ptw_rd_vld && axi_rd_rdy;
  wire defer_chk = chk_rd && !(issue_chk && rd_taken);
  wire defer_start = start_rd && !(issue_start && rd_taken);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= {WALK_W{1'b0}};
    end else if (issue_pend && rd_taken) begin
      rr_ptr <= (pend_walk == LAST_WALK) ? {WALK_W{1'b0}} : pend_walk + 1'b1;
    end
  end

  // fill presentation
  reg fill_lock;
  reg [WALK_W-1:0] fill_lock_walk;
  reg [WALK_W-1:0] fill_rr;
  reg [WALK_W-1:0] fill_pick;
  reg [WALK_W-1:0] fill_scan;
  reg fill_found;

  always @(*) begin : find_fill
    integer walk;
    fill_pick  = {WALK_W{1'b0}};
    fill_found = 1'b0;
    fill_scan  = fill_rr;
    for (walk = 0; walk < WALKS; walk = walk + 1) begin
      if (!fill_found && wk_fill_pend[fill_scan]) begin
        fill_found = 1'b1;
        fill_pick  = fill_scan;
      end
      fill_scan = (fill_scan == LAST_WALK) ? {WALK_W{1'b0}} : fill_scan + 1'b1;
    end
  end

  wire [WALK_W-1:0] fill_walk = fill_lock ? fill_lock_walk : fill_pick;
  wire [TR_W-1:0] fill_res_tr = wk_res[fill_walk][RS_TR_LSB+:TR_W];
  wire [SIZE_W-1:0] fill_size = wk_res[fill_walk][RS_SIZE_LSB+:SIZE_W];
  wire [PPN_W-1:0] fill_ppn = fill_res_tr[TR_PPN_LSB+:PPN_W];
  wire [P1_WIDTH-1:0] fill_p1 = fill_res_tr[TR_P1_LSB+:P1_WIDTH];
  wire [SF_W-1:0] fill_sf = fill_res_tr[TR_SF_LSB+:SF_W];
  wire fill_kill = ctx_kill[wk_slot[fill_walk]];
  wire fill_take = ptw_fill_vld && fill_rdy;

  assign ptw_fill_vld = fill_lock || fill_found;
  assign ptw_fill_walk = fill_walk;
  assign ptw_fill_page = wk_page[fill_walk];
  assign ptw_fill_size = fill_size;
  assign ptw_fill_tr[TR_PPN_LSB+:PPN_W] = fill_ppn & ~level_mask(fill_size);
  assign ptw_fill_tr[TR_PPN_LSB-1:0] = fill_res_tr[TR_PPN_LSB-1:0];
  assign ptw_fill_slot = wk_slot[fill_walk];
  assign ptw_fill_epoch = wk_epoch[fill_walk];
  assign ptw_fill_glob = fill_p1[P1_G];
  assign ptw_fill_splinter = fill_sf[SF_S1] && ({1'b0, fill_size} < {1'b0, wk_s1_lvl[fill_walk]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_lock <= 1'b0;
      fill_lock_walk <= {WALK_W{1'b0}};
      fill_rr <= {WALK_W{1'b0}};
    end else begin
      fill_lock <= ptw_fill_vld && !fill_rdy && !fill_kill;
      fill_lock_walk <= fill_walk;
      if (fill_take) begin
        fill_rr <= (fill_walk == LAST_WALK) ? {WALK_W{1'b0}} : fill_walk + 1'b1;
      end
    end
  end

  // walk control
  reg [WALKS-1:0] filled;

  always @(posedge clk or negedge rst_n) begin : walk_control
    integer walk;
    if (!rst_n) begin
      wk_stale <= {WALKS{1'b0}};
      wk_rd_pend <= {WALKS{1'b0}};
      wk_self <= {WALKS{1'b0}};
      wk_fill_pend <= {WALKS{1'b0}};
      filled <= {WALKS{1'b0}};
    end else begin
      for (walk = 0; walk < WALKS; walk = walk + 1) begin
        filled[walk] <= 1'b0;

        // kill
        if (ctx_kill[wk_slot[walk]]) begin
          wk_stale[walk] <= 1'b1;
          if (wk_fill_pend[walk] && !(fill_take && fill_walk == walk[WALK_W-1:0])) begin
            wk_fill_pend[walk] <= 1'b0;
            filled[walk] <= 1'b1;
          end
        end

        // read issue
        if (issue_pend && rd_taken && pend_walk == walk[WALK_W-1:0]) begin
          wk_rd_pend[walk] <= 1'b0;
        end
        if (defer_chk && chk_walk == walk[WALK_W-1:0]) begin
          wk_rd_pend[walk] <= 1'b1;
        end
        if (self_take && self_walk == walk[WALK_W-1:0]) begin
          wk_self[walk] <= 1'b0;
        end

        // finish
        if (fin && chk_walk == walk[WALK_W-1:0]) begin
          if (fin_fill) begin
            wk_fill_pend[walk] <= 1'b1;
          end else begin
            filled[walk] <= 1'b1;
          end
        end

        // fill handshake and write
        if (fill_take && fill_walk == walk[WALK_W-1:0]) begin
          wk_fill_pend[walk] <= 1'b0;
        end
        if ((arr_fill_done && arr_fill_done_walk == walk[WALK_W-1:0]) ||
            (spa_fill_done && spa_fill_done_walk == walk[WALK_W-1:0])) begin
          filled[walk] <= 1'b1;
        end

        // start
        if (fe_wst_vld && fe_wst_walk == walk[WALK_W-1:0]) begin
          wk_stale[walk] <= ctx_kill[fe_wst_slot];
          wk_rd_pend[walk] <= defer_start;
          wk_self[walk] <= start_self;
          wk_fill_pend[walk] <= 1'b0;
        end
      end
    end
  end

  assign ptw_filled = filled;

  // walk data
  always @(posedge clk) begin : walk_data
    integer walk;
    for (walk = 0; walk < WALKS; walk = walk + 1) begin
      if (fe_wst_vld && fe_wst_walk == walk[WALK_W-1:0]) begin
        wk_page[walk] <= fe_wst_page;
        wk_slot[walk] <= fe_wst_slot;
        wk_epoch[walk] <= fe_wst_epoch;
        wk_s2_mode[walk] <= start_s2_mode;
        wk_vmid[walk] <= start_vmid;
        wk_s1_top[walk] <= start_s1_top;
        wk_s1_ppn[walk] <= start_s1_ppn;
        wk_cached[walk] <= start_cached;
        wk_s2_ppn[walk] <= start_s2_ppn;
        wk_has_s1[walk] <= start_has_s1;
        wk_gstep[walk] <= start_has_g && !start_cached;
        wk_gfinal[walk] <= !start_has_s1;
        wk_s1_lvl[walk] <= start_cached ? start_ws_lvl : (start_has_s1 ? start_s1_top : LVL_TOP48);
        wk_g_lvl[walk] <= start_g_top;
        wk_gpa[walk] <= start_gpa;
        wk_gor[walk] <= 1'b0;
        wk_p1[walk] <= {P1_WIDTH{1'b0}};
        wk_rd_addr[walk] <= start_rd_addr;
      end
      if (chk_vld && chk_walk == walk[WALK_W-1:0]) begin
        wk_gstep[walk] <= c_gstep;
        wk_gfinal[walk] <= c_gfinal;
        wk_s1_lvl[walk] <= c_s1_lvl;
        wk_g_lvl[walk] <= c_g_lvl;
        wk_gpa[walk] <= c_gpa;
        wk_gor[walk] <= c_gor;
        wk_p1[walk] <= c_leaf_p1;
        wk_rd_addr[walk] <= c_rd_addr;
        wk_cached[walk] <= cur_cached && !c_restart;
      end
      if (fin && chk_walk == walk[WALK_W-1:0]) begin
        wk_res[walk] <= ptw_fin_res;
      end
    end
  end

  genvar slice;
  generate
    for (slice = 0; slice < WALKS; slice = slice + 1) begin : g_res
      assign ptw_res_all[slice*RS_W+:RS_W] = wk_res[slice];
    end
  endgenerate

  // Every walk shows the widest first-stage level, so an address fence
  // compares each walk of its targets at 512 GiB and cancels every walk that
  // the precise level could catch.
  assign ptw_lvl_all = {WALKS{LVL_TOP48}};
  assign ptw_s1_all  = {WALKS{1'b1}};

  /* verilator lint_off UNUSEDSIGNAL */  // a cancelled walk is left to run, and the arrays drop its fill
  wire unused_cancel = |fe_walk_cancel;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // a result stays until the walk next finishes, so a free needs no action
  wire unused_free = fe_wfree_vld ^ (|fe_wfree_walk);
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // the walk needs neither V nor ASID, PTE bits 9:8 are free for software, and a G-stage TLB tag holds GPA bits 49:12
  wire unused_key = (|start_key) ^ (|lkp_key_l2) ^ (|chk_pte[9:8]) ^ (|glk_gpa[PA_W-1:12+PAGE_W]) ^
      (|glk_gpa[11:0]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
