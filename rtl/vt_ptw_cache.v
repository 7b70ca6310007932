// Walk caches
//
// The walk caches let a walk skip reads whose result is already known. In the
// lookup pipeline the non-leaf cache (L1) and a G-stage TLB lookup of the
// vsatp root (L2) give the walk start descriptor in L3. The check cycle looks
// up the G-stage TLB again and fills both caches.

module vt_ptw_cache (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    ptw_ws_l3,
    ctx_key_all,
    ctx_kill,
    ptw_glk_vmid,
    ptw_glk_gpn,
    gtlb_glk_hit,
    gtlb_glk_ppn,
    gtlb_glk_perm,
    gtlb_glk_size,
    ptw_nfill_vld,
    ptw_nfill_slot,
    ptw_nfill_lvl,
    ptw_nfill_page,
    ptw_nfill_ppn,
    ptw_gfill_vld,
    ptw_gfill_vmid,
    ptw_gfill_gpn,
    ptw_gfill_size,
    ptw_gfill_ppn,
    ptw_gfill_perm,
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

  // check-cycle G-stage TLB lookup
  input [VMID_W-1:0] ptw_glk_vmid;
  input [PAGE_W-1:0] ptw_glk_gpn;
  output gtlb_glk_hit;
  output [PPN_W-1:0] gtlb_glk_ppn;
  output [P2_WIDTH-1:0] gtlb_glk_perm;
  output [SIZE_W-1:0] gtlb_glk_size;

  // non-leaf cache fill
  input ptw_nfill_vld;
  input [SLOT_W-1:0] ptw_nfill_slot;
  input [1:0] ptw_nfill_lvl;
  input [PAGE_W-1:0] ptw_nfill_page;
  input [PPN_W-1:0] ptw_nfill_ppn;

  // G-stage TLB fill
  input ptw_gfill_vld;
  input [VMID_W-1:0] ptw_gfill_vmid;
  input [PAGE_W-1:0] ptw_gfill_gpn;
  input [SIZE_W-1:0] ptw_gfill_size;
  input [PPN_W-1:0] ptw_gfill_ppn;
  input [P2_WIDTH-1:0] ptw_gfill_perm;

  // G-stage TLB flush
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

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
      .ptw_nfill_vld(ptw_nfill_vld),
      .ptw_nfill_slot(ptw_nfill_slot),
      .ptw_nfill_lvl(ptw_nfill_lvl),
      .ptw_nfill_page(ptw_nfill_page),
      .ptw_nfill_ppn(ptw_nfill_ppn)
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
          .ptw_glk_vmid(ptw_glk_vmid),
          .ptw_glk_gpn(ptw_glk_gpn),
          .gtlb_glk_hit(gtlb_glk_hit),
          .gtlb_glk_ppn(gtlb_glk_ppn),
          .gtlb_glk_perm(gtlb_glk_perm),
          .gtlb_glk_size(gtlb_glk_size),
          .ptw_gfill_vld(ptw_gfill_vld),
          .ptw_gfill_vmid(ptw_gfill_vmid),
          .ptw_gfill_gpn(ptw_gfill_gpn),
          .ptw_gfill_size(ptw_gfill_size),
          .ptw_gfill_ppn(ptw_gfill_ppn),
          .ptw_gfill_perm(ptw_gfill_perm),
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
          (|ptw_glk_vmid) ^ (|ptw_glk_gpn) ^ ptw_gfill_vld ^ (|ptw_gfill_vmid) ^ (|ptw_gfill_gpn) ^
          (|ptw_gfill_size) ^ (|ptw_gfill_ppn) ^ (|ptw_gfill_perm);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // the lookup needs neither V nor ASID
  wire unused_key = |lkp_key_l2;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
