// Nested page-table walker. Six walker contexts share one step pipeline: an
// R beat is registered, and in the next cycle its PTE is checked against the
// context's state (vt_ptw_step), which either issues the next read or
// finishes the walk and frees the context. Each walk also has a walk entry,
// which keeps its result, level and fill after the finish until the front
// end frees it. The walk caches sit in vt_ptw_cache.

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
    ptw_start_rdy,
    ptw_rd_vld,
    ptw_rd_id,
    ptw_rd_addr,
    ptw_rd_addr_all,
    ptw_rd_slot_all,
    ptw_rd_walk_all,
    ptw_rd_stale,
    axi_rd_rdy,
    axi_rd_queued,
    axi_rsp_vld,
    axi_rsp_id,
    axi_rsp_data,
    axi_rsp_err,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_self_vld,
    ptw_self_walk,
    ptw_drop,
    ptw_next_vld,
    ptw_next_walk,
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
    ptw_fill_busy,
    arr_fill_done,
    arr_fill_done_walk,
    spa_fill_done,
    spa_fill_done_walk,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

  `include "vt_defs.vh"
  `include "vt_ptw_defs.vh"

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
  output ptw_start_rdy;
  input fe_wst_vld;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;

  // memory reads
  output ptw_rd_vld;
  output [AXI_ID_W-1:0] ptw_rd_id;
  output [PA_W-1:0] ptw_rd_addr;
  output [PA_W*WALKS-1:0] ptw_rd_addr_all;
  output [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  output [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  output [WALKS-1:0] ptw_rd_stale;
  input axi_rd_rdy;
  input [WALKS-1:0] axi_rd_queued;
  input axi_rsp_vld;
  input [AXI_ID_W-1:0] axi_rsp_id;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;

  // walk end
  output ptw_fin_vld;
  output [WALK_W-1:0] ptw_fin_walk;
  output ptw_self_vld;
  output [WALK_W-1:0] ptw_self_walk;
  output [WALK_ENTRIES-1:0] ptw_drop;
  output ptw_next_vld;
  output [WALK_W-1:0] ptw_next_walk;
  output [RS_W-1:0] ptw_fin_res;
  output [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  output [WALK_ENTRIES-1:0] ptw_filled;
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;

  // address-fence walk compare and cancel
  output [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  output [WALK_ENTRIES-1:0] ptw_s1_all;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;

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
  output [WALK_ENTRIES-1:0] ptw_fill_busy;
  input arr_fill_done;
  input [WALK_W-1:0] arr_fill_done_walk;
  input spa_fill_done;
  input [WALK_W-1:0] spa_fill_done_walk;

  // G-stage TLB flush
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  localparam [AXI_ID_W-1:0] LAST_ID = WALKS - 1;
  localparam AGE_PAIRS = (WALK_ENTRIES * (WALK_ENTRIES - 1)) >> 1;

  // walker context state
  reg [WALKS-1:0] wk_busy;
  reg [WALKS-1:0] wk_stale;
  reg [WALKS-1:0] wk_rd_pend;

  reg [WALK_W-1:0] wk_walk[0:WALKS-1];
  reg [PAGE_W-1:0] wk_page[0:WALKS-1];
  reg [SLOT_W-1:0] wk_slot[0:WALKS-1];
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

  // walk entry state
  reg [WALK_ENTRIES-1:0] ent_fill_pend;
  reg [WALK_ENTRIES-1:0] ent_fill_out;
  reg [WALK_ENTRIES-1:0] ent_has_s1;

  reg [PAGE_W-1:0] ent_page[0:WALK_ENTRIES-1];
  reg [SLOT_W-1:0] ent_slot[0:WALK_ENTRIES-1];
  reg [EPOCH_W-1:0] ent_epoch[0:WALK_ENTRIES-1];
  reg [1:0] ent_s1_lvl[0:WALK_ENTRIES-1];
  reg [RS_W-1:0] ent_res[0:WALK_ENTRIES-1];

  // lowest free walker context
  reg [AXI_ID_W-1:0] start_id;

  always @(*) begin : find_start
    integer id;
    start_id = {AXI_ID_W{1'b0}};
    for (id = WALKS - 1; id >= 0; id = id - 1) begin
      if (!wk_busy[id]) begin
        start_id = id[AXI_ID_W-1:0];
      end
    end
  end

  assign ptw_start_rdy = ~&wk_busy;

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
  wire [1:0] start_s1_lvl = start_cached ? start_ws_lvl : (start_has_s1 ? start_s1_top : LVL_TOP48);
  wire [PA_W-1:0] start_rd_addr = start_cached ? start_ws_addr : (start_has_g ? groot_addr(
      start_s2_ppn, start_s2_mode, start_gpa
  ) : start_vs_addr);

  // A walk whose VS root is beyond the guest-physical range reads nothing.
  // Its fault goes into the walk entry in the start cycle and is reported on
  // ptw_self_* in the next, so it never waits for the check stage. A kill in
  // the start cycle sets the retry bit, as it sets the stale bit of a context.
  wire self_start = fe_wst_vld && start_self;
  wire [RS_W-1:0] self_res;

  assign self_res[RS_RETRY_BIT] = ctx_kill[fe_wst_slot];
  assign self_res[RS_S1ST_LSB+:WST_W] = WST_GPF;
  assign self_res[RS_S2ST_LSB+:WST_W] = WST_OK;
  assign self_res[RS_IMPL_BIT] = 1'b1;
  assign self_res[RS_GPA_LSB+:GPA_W] = {{(GPA_W - PA_W) {1'b0}}, start_vs_addr};
  assign self_res[RS_SIZE_LSB+:SIZE_W] = SIZE_4K;
  assign self_res[RS_TR_LSB+TR_PPN_LSB+:PPN_W] = {PPN_W{1'b0}};
  assign self_res[RS_TR_LSB+TR_P1_LSB+:P1_WIDTH] = {P1_WIDTH{1'b0}};
  assign self_res[RS_TR_LSB+TR_P2_LSB+:P2_WIDTH] = {P2_WIDTH{1'b0}};
  assign self_res[RS_TR_LSB+TR_SF_LSB+:SF_W] = 2'b11;

  // A walk is stale from the cycle of its kill or cancel on.
  reg [WALKS-1:0] stale_now;

  always @(*) begin : find_stale
    integer id;
    for (id = 0; id < WALKS; id = id + 1) begin
      stale_now[id] = wk_stale[id] || ctx_kill[wk_slot[id]] || fe_walk_cancel[wk_walk[id]];
    end
  end

  // check stage
  reg chk_vld;
  reg [AXI_ID_W-1:0] chk_id;
  reg [WALK_W-1:0] chk_walk;
  reg [PTE_W-1:0] chk_pte;
  reg chk_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_vld <= 1'b0;
    end else begin
      chk_vld <= axi_rsp_vld;
    end
  end

  always @(posedge clk) begin
    if (axi_rsp_vld) begin
      chk_id   <= axi_rsp_id;
      chk_walk <= wk_walk[axi_rsp_id];
      chk_pte  <= axi_rsp_data;
      chk_err  <= axi_rsp_err;
    end
  end

  // walk under check
  wire [PAGE_W-1:0] cur_page_short = wk_page[chk_id];
  wire [MODE_W-1:0] cur_s2_mode = wk_s2_mode[chk_id];
  wire [PPN_W-1:0] cur_s2_ppn = wk_s2_ppn[chk_id];
  wire cur_has_s1 = wk_has_s1[chk_id];
  wire cur_gstep = wk_gstep[chk_id];
  wire cur_gfinal = wk_gfinal[chk_id];
  wire [1:0] cur_s1_lvl = wk_s1_lvl[chk_id];
  wire [1:0] cur_g_lvl = wk_g_lvl[chk_id];
  wire [PA_W-1:0] cur_gpa = wk_gpa[chk_id];
  wire cur_gor = wk_gor[chk_id];
  wire [P1_WIDTH-1:0] cur_p1 = wk_p1[chk_id];
  wire [VMID_W-1:0] cur_vmid = wk_vmid[chk_id];
  wire [1:0] cur_s1_top = wk_s1_top[chk_id];
  wire [SLOT_W-1:0] cur_slot = wk_slot[chk_id];
  wire cur_cached = wk_cached[chk_id];
  wire [PPN_W-1:0] cur_s1_ppn = wk_s1_ppn[chk_id];
  wire cur_stale = wk_stale[chk_id] || ctx_kill[cur_slot] || fe_walk_cancel[chk_walk];

  // check cycle
  wire [PAGE_W-1:0] chk_glk_gpn;
  wire gtlb_glk_hit;
  wire [PPN_W-1:0] gtlb_glk_ppn;
  wire [P2_WIDTH-1:0] gtlb_glk_perm;
  wire [SIZE_W-1:0] gtlb_glk_size;
  wire chk_fin;
  wire chk_fill;
  wire [RS_W-1:0] chk_res;
  wire chk_rd;
  wire [PA_W-1:0] chk_rd_addr;
  wire chk_gstep;
  wire chk_gfinal;
  wire [1:0] chk_s1_lvl;
  wire [1:0] chk_g_lvl;
  wire [PA_W-1:0] chk_gpa;
  wire chk_gor;
  wire [P1_WIDTH-1:0] chk_p1;
  wire chk_cached;
  wire chk_nfill_vld;
  wire [1:0] chk_nfill_lvl;
  wire [PPN_W-1:0] chk_nfill_ppn;
  wire chk_gfill_vld;
  wire [SIZE_W-1:0] chk_gfill_size;
  wire [PPN_W-1:0] chk_gfill_ppn;
  wire [P2_WIDTH-1:0] chk_gfill_perm;

  vt_ptw_step #(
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
  ) u_step (
      .chk_vld(chk_vld),
      .chk_err(chk_err),
      .chk_pte(chk_pte),
      .cur_page_short(cur_page_short),
      .cur_s1_ppn(cur_s1_ppn),
      .cur_s1_top(cur_s1_top),
      .cur_s2_mode(cur_s2_mode),
      .cur_s2_ppn(cur_s2_ppn),
      .cur_has_s1(cur_has_s1),
      .cur_gstep(cur_gstep),
      .cur_gfinal(cur_gfinal),
      .cur_s1_lvl(cur_s1_lvl),
      .cur_g_lvl(cur_g_lvl),
      .cur_gpa(cur_gpa),
      .cur_gor(cur_gor),
      .cur_p1(cur_p1),
      .cur_cached(cur_cached),
      .cur_stale(cur_stale),
      .chk_glk_gpn(chk_glk_gpn),
      .gtlb_glk_hit(gtlb_glk_hit),
      .gtlb_glk_ppn(gtlb_glk_ppn),
      .gtlb_glk_perm(gtlb_glk_perm),
      .gtlb_glk_size(gtlb_glk_size),
      .chk_fin(chk_fin),
      .chk_fill(chk_fill),
      .chk_res(chk_res),
      .chk_rd(chk_rd),
      .chk_rd_addr(chk_rd_addr),
      .chk_gstep(chk_gstep),
      .chk_gfinal(chk_gfinal),
      .chk_s1_lvl(chk_s1_lvl),
      .chk_g_lvl(chk_g_lvl),
      .chk_gpa(chk_gpa),
      .chk_gor(chk_gor),
      .chk_p1(chk_p1),
      .chk_cached(chk_cached),
      .chk_nfill_vld(chk_nfill_vld),
      .chk_nfill_lvl(chk_nfill_lvl),
      .chk_nfill_ppn(chk_nfill_ppn),
      .chk_gfill_vld(chk_gfill_vld),
      .chk_gfill_size(chk_gfill_size),
      .chk_gfill_ppn(chk_gfill_ppn),
      .chk_gfill_perm(chk_gfill_perm)
  );

  // read drop
  // In the cycle of its kill or cancel, a walk whose next read is held here
  // or waits in the AR queue of vt_axi gives up its context, and vt_axi drops
  // the queued read in the same cycle. The walk finishes then as well, on
  // ptw_drop, and its entry keeps the retry bit alone as its result.
  localparam [RS_W-1:0] DROP_RES = {{(RS_W - 1) {1'b0}}, 1'b1} << RS_RETRY_BIT;

  wire [WALKS-1:0] drop = stale_now & (wk_rd_pend | axi_rd_queued);
  reg [WALK_ENTRIES-1:0] drop_hot;

  always @(*) begin : find_drop
    integer id;
    drop_hot = {WALK_ENTRIES{1'b0}};
    for (id = 0; id < WALKS; id = id + 1) begin
      drop_hot = drop_hot | ({{(WALK_ENTRIES - 1) {1'b0}}, drop[id]} << wk_walk[id]);
    end
  end

  assign ptw_drop = drop_hot;

  // check-stage finish
  assign ptw_fin_vld = chk_fin;
  assign ptw_fin_walk = chk_walk;
  assign ptw_fin_res = chk_res;

  // finish of a walk that read nothing
  reg self_fin;
  reg [AXI_ID_W-1:0] self_id;
  reg [WALK_W-1:0] self_walk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_fin <= 1'b0;
    end else begin
      self_fin <= self_start;
    end
  end

  always @(posedge clk) begin
    if (self_start) begin
      self_id   <= start_id;
      self_walk <= fe_wst_walk;
    end
  end

  assign ptw_self_vld  = self_fin;
  assign ptw_self_walk = self_walk;

  // Every check cycle that asks for a read is reported in the next cycle,
  // also when the read is held there behind a start.
  reg next_vld;
  reg [WALK_W-1:0] next_walk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_vld <= 1'b0;
    end else begin
      next_vld <= chk_rd;
    end
  end

  always @(posedge clk) begin
    if (chk_vld) begin
      next_walk <= chk_walk;
    end
  end

  assign ptw_next_vld  = next_vld;
  assign ptw_next_walk = next_walk;

  // walk caches
  vt_ptw_cache #(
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
  ) u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .ptw_ws_l3(ptw_ws_l3),
      .ctx_key_all(ctx_key_all),
      .ctx_kill(ctx_kill),
      .ptw_glk_vmid(cur_vmid),
      .ptw_glk_gpn(chk_glk_gpn),
      .gtlb_glk_hit(gtlb_glk_hit),
      .gtlb_glk_ppn(gtlb_glk_ppn),
      .gtlb_glk_perm(gtlb_glk_perm),
      .gtlb_glk_size(gtlb_glk_size),
      .ptw_nfill_vld(chk_nfill_vld),
      .ptw_nfill_slot(cur_slot),
      .ptw_nfill_lvl(chk_nfill_lvl),
      .ptw_nfill_page(cur_page_short),
      .ptw_nfill_ppn(chk_nfill_ppn),
      .ptw_gfill_vld(chk_gfill_vld),
      .ptw_gfill_vmid(cur_vmid),
      .ptw_gfill_gpn(cur_gpa[12+:PAGE_W]),
      .ptw_gfill_size(chk_gfill_size),
      .ptw_gfill_ppn(chk_gfill_ppn),
      .ptw_gfill_perm(chk_gfill_perm),
      .fnc_gfl_vld(fnc_gfl_vld),
      .fnc_gfl_all(fnc_gfl_all),
      .fnc_gfl_vmid(fnc_gfl_vmid)
  );

  // read issue
  // vt_axi takes one read a cycle. A start always goes first, so a walk of one
  // read is never delayed. A later read that loses is held in its context's
  // register and goes ahead of other later reads, in round-robin order.
  reg [AXI_ID_W-1:0] rr_ptr;
  reg [AXI_ID_W-1:0] pend_id;
  reg [AXI_ID_W-1:0] scan;
  reg pend_found;

  always @(*) begin : find_pend
    integer id;
    pend_id = {AXI_ID_W{1'b0}};
    pend_found = 1'b0;
    scan = rr_ptr;
    for (id = 0; id < WALKS; id = id + 1) begin
      if (!pend_found && wk_rd_pend[scan] && !stale_now[scan]) begin
        pend_found = 1'b1;
        pend_id = scan;
      end
      scan = (scan == LAST_ID) ? {AXI_ID_W{1'b0}} : scan + 1'b1;
    end
  end

  wire issue_start = start_rd;
  wire issue_pend = !start_rd && pend_found;
  wire issue_chk = !start_rd && !pend_found && chk_rd;

  assign ptw_rd_vld = pend_found || chk_rd || start_rd;
  assign ptw_rd_id = issue_start ? start_id : (issue_pend ? pend_id : chk_id);
  assign ptw_rd_addr = issue_start ? start_rd_addr : (issue_pend ? wk_rd_addr[pend_id] : chk_rd_addr);

  wire rd_taken = ptw_rd_vld && axi_rd_rdy;
  wire defer_chk = chk_rd && !(issue_chk && rd_taken);
  wire defer_start = start_rd && !(issue_start && rd_taken);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= {AXI_ID_W{1'b0}};
    end else if (issue_pend && rd_taken) begin
      rr_ptr <= (pend_id == LAST_ID) ? {AXI_ID_W{1'b0}} : pend_id + 1'b1;
    end
  end

  // Fills are presented oldest first. Bit (i, j) with i < j of the age order
  // is set when entry i finished with its fill before entry j.
  reg [AGE_PAIRS-1:0] fill_age;
  wire [WALK_ENTRIES*WALK_ENTRIES-1:0] fill_older;
  wire [WALK_ENTRIES-1:0] fill_pick;
  wire chk_push = chk_fin && chk_fill;
  wire [WALK_ENTRIES-1:0] push_hot = {{(WALK_ENTRIES - 1) {1'b0}}, chk_push} << chk_walk;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < WALK_ENTRIES; row = row + 1) begin : g_older_row
      for (col = 0; col < WALK_ENTRIES; col = col + 1) begin : g_older_col
        if (col < row) begin : g_below
          localparam integer PAIR = ((col * (2 * WALK_ENTRIES - col - 1)) >> 1) + row - col - 1;
          assign fill_older[col*WALK_ENTRIES+row] = fill_age[PAIR];
        end else if (col > row) begin : g_above
          localparam integer PAIR = ((row * (2 * WALK_ENTRIES - row - 1)) >> 1) + col - row - 1;
          assign fill_older[col*WALK_ENTRIES+row] = ~fill_age[PAIR];
        end else begin : g_self
          assign fill_older[col*WALK_ENTRIES+row] = 1'b0;
        end
      end
    end

    for (row = 0; row < WALK_ENTRIES; row = row + 1) begin : g_fill_pick
      wire [WALK_ENTRIES-1:0] ahead;

      for (col = 0; col < WALK_ENTRIES; col = col + 1) begin : g_ahead
        assign ahead[col] = ent_fill_pend[col] & fill_older[col*WALK_ENTRIES+row];
      end

      assign fill_pick[row] = ent_fill_pend[row] & ~|ahead;
    end

    for (row = 0; row < WALK_ENTRIES; row = row + 1) begin : g_age_row
      for (col = row + 1; col < WALK_ENTRIES; col = col + 1) begin : g_age_col
        localparam integer PAIR = ((row * (2 * WALK_ENTRIES - row - 1)) >> 1) + col - row - 1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fill_age[PAIR] <= 1'b0;
          end else if (push_hot[col]) begin
            fill_age[PAIR] <= 1'b1;
          end else if (push_hot[row]) begin
            fill_age[PAIR] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // fill presentation
  reg [WALK_W-1:0] fill_walk;

  always @(*) begin : find_fill
    integer walk;
    fill_walk = {WALK_W{1'b0}};
    for (walk = 0; walk < WALK_ENTRIES; walk = walk + 1) begin
      fill_walk = fill_walk | ({WALK_W{fill_pick[walk]}} & walk[WALK_W-1:0]);
    end
  end

  wire [TR_W-1:0] fill_res_tr = ent_res[fill_walk][RS_TR_LSB+:TR_W];
  wire [SIZE_W-1:0] fill_size = ent_res[fill_walk][RS_SIZE_LSB+:SIZE_W];
  wire [PPN_W-1:0] fill_ppn = fill_res_tr[TR_PPN_LSB+:PPN_W];
  wire [P1_WIDTH-1:0] fill_p1 = fill_res_tr[TR_P1_LSB+:P1_WIDTH];
  wire [SF_W-1:0] fill_sf = fill_res_tr[TR_SF_LSB+:SF_W];
  wire fill_take = ptw_fill_vld && fill_rdy;

  assign ptw_fill_vld = |fill_pick;
  assign ptw_fill_walk = fill_walk;
  assign ptw_fill_page = ent_page[fill_walk];
  assign ptw_fill_size = fill_size;
  assign ptw_fill_tr[TR_PPN_LSB+:PPN_W] = fill_ppn & ~level_mask(fill_size);
  assign ptw_fill_tr[TR_PPN_LSB-1:0] = fill_res_tr[TR_PPN_LSB-1:0];
  assign ptw_fill_slot = ent_slot[fill_walk];
  assign ptw_fill_epoch = ent_epoch[fill_walk];
  assign ptw_fill_glob = fill_p1[P1_G];
  assign ptw_fill_splinter = fill_sf[SF_S1] && ({1'b0, fill_size} < {1'b0, ent_s1_lvl[fill_walk]});
  assign ptw_fill_busy = ent_fill_out | fill_pick;

  // walker contexts
  always @(posedge clk or negedge rst_n) begin : context_control
    integer id;
    if (!rst_n) begin
      wk_busy <= {WALKS{1'b0}};
      wk_stale <= {WALKS{1'b0}};
      wk_rd_pend <= {WALKS{1'b0}};
    end else begin
      for (id = 0; id < WALKS; id = id + 1) begin
        // kill or cancel
        if (wk_busy[id] && stale_now[id]) begin
          wk_stale[id] <= 1'b1;
        end

        // read issue
        if (issue_pend && rd_taken && pend_id == id[AXI_ID_W-1:0]) begin
          wk_rd_pend[id] <= 1'b0;
        end
        if (defer_chk && chk_id == id[AXI_ID_W-1:0]) begin
          wk_rd_pend[id] <= 1'b1;
        end

        // The context is free from the cycle after the finish or the drop.
        if ((chk_fin && chk_id == id[AXI_ID_W-1:0]) || (self_fin && self_id == id[AXI_ID_W-1:0]) ||
            drop[id]) begin
          wk_busy[id] <= 1'b0;
          wk_stale[id] <= 1'b0;
          wk_rd_pend[id] <= 1'b0;
        end

        // start
        if (fe_wst_vld && start_id == id[AXI_ID_W-1:0]) begin
          wk_busy[id] <= 1'b1;
          wk_stale[id] <= ctx_kill[fe_wst_slot];
          wk_rd_pend[id] <= defer_start;
        end
      end
    end
  end

  // walk entries
  reg [WALK_ENTRIES-1:0] filled;

  always @(posedge clk or negedge rst_n) begin : walk_control
    integer walk;
    if (!rst_n) begin
      ent_fill_pend <= {WALK_ENTRIES{1'b0}};
      ent_fill_out <= {WALK_ENTRIES{1'b0}};
      filled <= {WALK_ENTRIES{1'b0}};
    end else begin
      for (walk = 0; walk < WALK_ENTRIES; walk = walk + 1) begin
        filled[walk] <= 1'b0;

        // kill or cancel
        if (ctx_kill[ent_slot[walk]] || fe_walk_cancel[walk]) begin
          if (ent_fill_pend[walk] && !(fill_take && fill_walk == walk[WALK_W-1:0])) begin
            ent_fill_pend[walk] <= 1'b0;
            filled[walk] <= 1'b1;
          end
        end

        // fill handshake and write
        if (fill_take && fill_walk == walk[WALK_W-1:0]) begin
          ent_fill_pend[walk] <= 1'b0;
          ent_fill_out[walk]  <= 1'b1;
        end
        if ((arr_fill_done && arr_fill_done_walk == walk[WALK_W-1:0]) ||
            (spa_fill_done && spa_fill_done_walk == walk[WALK_W-1:0])) begin
          ent_fill_out[walk] <= 1'b0;
          filled[walk] <= 1'b1;
        end

        // finish and drop
        if (chk_fin && chk_walk == walk[WALK_W-1:0]) begin
          if (chk_fill) begin
            ent_fill_pend[walk] <= 1'b1;
          end else begin
            filled[walk] <= 1'b1;
          end
        end
        if (drop_hot[walk]) begin
          filled[walk] <= 1'b1;
        end
        if (self_fin && self_walk == walk[WALK_W-1:0]) begin
          filled[walk] <= 1'b1;
        end

        // An early free drops a fill that is still held here, with no
        // filled pulse, since the entry may start again in the next cycle.
        if (fe_wfree_vld && fe_wfree_walk == walk[WALK_W-1:0]) begin
          ent_fill_pend[walk] <= 1'b0;
          filled[walk] <= 1'b0;
        end

        // start
        if (fe_wst_vld && fe_wst_walk == walk[WALK_W-1:0]) begin
          ent_fill_pend[walk] <= 1'b0;
          ent_fill_out[walk]  <= 1'b0;
        end
      end
    end
  end

  assign ptw_filled = filled;

  // context data
  always @(posedge clk) begin : context_data
    integer id;
    for (id = 0; id < WALKS; id = id + 1) begin
      if (fe_wst_vld && start_id == id[AXI_ID_W-1:0]) begin
        wk_walk[id] <= fe_wst_walk;
        wk_page[id] <= fe_wst_page;
        wk_slot[id] <= fe_wst_slot;
        wk_s2_mode[id] <= start_s2_mode;
        wk_vmid[id] <= start_vmid;
        wk_s1_top[id] <= start_s1_top;
        wk_s1_ppn[id] <= start_s1_ppn;
        wk_cached[id] <= start_cached;
        wk_s2_ppn[id] <= start_s2_ppn;
        wk_has_s1[id] <= start_has_s1;
        wk_gstep[id] <= start_has_g && !start_cached;
        wk_gfinal[id] <= !start_has_s1;
        wk_s1_lvl[id] <= start_s1_lvl;
        wk_g_lvl[id] <= start_g_top;
        wk_gpa[id] <= start_gpa;
        wk_gor[id] <= 1'b0;
        wk_p1[id] <= {P1_WIDTH{1'b0}};
        wk_rd_addr[id] <= start_rd_addr;
      end
      if (chk_vld && chk_id == id[AXI_ID_W-1:0]) begin
        wk_gstep[id] <= chk_gstep;
        wk_gfinal[id] <= chk_gfinal;
        wk_s1_lvl[id] <= chk_s1_lvl;
        wk_g_lvl[id] <= chk_g_lvl;
        wk_gpa[id] <= chk_gpa;
        wk_gor[id] <= chk_gor;
        wk_p1[id] <= chk_p1;
        wk_rd_addr[id] <= chk_rd_addr;
        wk_cached[id] <= chk_cached;
      end
    end
  end

  // entry data
  always @(posedge clk) begin : walk_data
    integer walk;
    for (walk = 0; walk < WALK_ENTRIES; walk = walk + 1) begin
      if (fe_wst_vld && fe_wst_walk == walk[WALK_W-1:0]) begin
        ent_page[walk]   <= fe_wst_page;
        ent_slot[walk]   <= fe_wst_slot;
        ent_epoch[walk]  <= fe_wst_epoch;
        ent_s1_lvl[walk] <= start_s1_lvl;
        ent_has_s1[walk] <= start_has_s1;
        if (start_self) begin
          ent_res[walk] <= self_res;
        end
      end
      if (chk_vld && chk_walk == walk[WALK_W-1:0]) begin
        ent_s1_lvl[walk] <= chk_s1_lvl;
      end
      if (chk_fin && chk_walk == walk[WALK_W-1:0]) begin
        ent_res[walk] <= chk_res;
      end
      if (drop_hot[walk]) begin
        ent_res[walk] <= DROP_RES;
      end
    end
  end

  // context registers for the AR queue
  genvar slice;
  generate
    for (slice = 0; slice < WALKS; slice = slice + 1) begin : g_rd_ctx
      assign ptw_rd_addr_all[slice*PA_W+:PA_W] = wk_rd_addr[slice];
      assign ptw_rd_slot_all[slice*SLOT_W+:SLOT_W] = wk_slot[slice];
      assign ptw_rd_walk_all[slice*WALK_W+:WALK_W] = wk_walk[slice];
    end
  endgenerate

  assign ptw_rd_stale = wk_stale;

  // results and first-stage levels for the front end
  generate
    for (slice = 0; slice < WALK_ENTRIES; slice = slice + 1) begin : g_res
      assign ptw_res_all[slice*RS_W+:RS_W] = ent_res[slice];
      assign ptw_lvl_all[slice*LEVEL_W+:LEVEL_W] = ent_s1_lvl[slice];
      assign ptw_s1_all[slice] = ent_has_s1[slice];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // the walk needs neither V nor ASID
  wire unused_key = |start_key;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
