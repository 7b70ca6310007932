// Walker check cycle
//
// The check cycle takes the registered R beat of one walk with that walk's
// state and decides its next step: the next read and its address, a finish
// with the walk result, or a walk again from the root. The PTE checks, the
// next-address arithmetic and the use of the G-stage TLB lookup of the address
// that the PTE leads to all sit in this one cycle, the walker's deepest path.
// The logic is combinational, and vt_ptw registers what it decides.

module vt_ptw_step (
    chk_vld,
    chk_err,
    chk_pte,
    cur_page_short,
    cur_s1_ppn,
    cur_s1_top,
    cur_s2_mode,
    cur_s2_ppn,
    cur_has_s1,
    cur_gstep,
    cur_gfinal,
    cur_s1_lvl,
    cur_g_lvl,
    cur_gpa,
    cur_gor,
    cur_p1,
    cur_cached,
    cur_stale,
    chk_glk_gpn,
    gtlb_glk_hit,
    gtlb_glk_ppn,
    gtlb_glk_perm,
    gtlb_glk_size,
    chk_fin,
    chk_fill,
    chk_res,
    chk_rd,
    chk_rd_addr,
    chk_gstep,
    chk_gfinal,
    chk_s1_lvl,
    chk_g_lvl,
    chk_gpa,
    chk_gor,
    chk_p1,
    chk_cached,
    chk_nfill_vld,
    chk_nfill_lvl,
    chk_nfill_ppn,
    chk_gfill_vld,
    chk_gfill_size,
    chk_gfill_ppn,
    chk_gfill_perm
);

  `include "vt_defs.vh"
  `include "vt_ptw_defs.vh"

  // registered R beat
  input chk_vld;
  input chk_err;
  input [PTE_W-1:0] chk_pte;

  // walk under check
  input [PAGE_W-1:0] cur_page_short;
  input [PPN_W-1:0] cur_s1_ppn;
  input [1:0] cur_s1_top;
  input [MODE_W-1:0] cur_s2_mode;
  input [PPN_W-1:0] cur_s2_ppn;
  input cur_has_s1;
  input cur_gstep;
  input cur_gfinal;
  input [1:0] cur_s1_lvl;
  input [1:0] cur_g_lvl;
  input [PA_W-1:0] cur_gpa;
  input cur_gor;
  input [P1_WIDTH-1:0] cur_p1;
  input cur_cached;
  input cur_stale;

  // G-stage TLB lookup
  output [PAGE_W-1:0] chk_glk_gpn;
  input gtlb_glk_hit;
  input [PPN_W-1:0] gtlb_glk_ppn;
  input [P2_WIDTH-1:0] gtlb_glk_perm;
  input [SIZE_W-1:0] gtlb_glk_size;

  // finish
  output chk_fin;
  output chk_fill;
  output [RS_W-1:0] chk_res;

  // next read and walk state
  output chk_rd;
  output [PA_W-1:0] chk_rd_addr;
  output chk_gstep;
  output chk_gfinal;
  output [1:0] chk_s1_lvl;
  output [1:0] chk_g_lvl;
  output [PA_W-1:0] chk_gpa;
  output chk_gor;
  output [P1_WIDTH-1:0] chk_p1;
  output chk_cached;

  // walk-cache fills
  output chk_nfill_vld;
  output [1:0] chk_nfill_lvl;
  output [PPN_W-1:0] chk_nfill_ppn;
  output chk_gfill_vld;
  output [SIZE_W-1:0] chk_gfill_size;
  output [PPN_W-1:0] chk_gfill_ppn;
  output [P2_WIDTH-1:0] chk_gfill_perm;

  // walk under check
  wire [PPN_W-1:0] cur_page = {{(PPN_W - PAGE_W) {1'b0}}, cur_page_short};
  wire cur_has_g = (HYP != 0) && (cur_s2_mode != MODE_BARE);
  wire [PPN_W-1:0] cur_gpa_ppn = cur_gpa[PA_W-1:12];
  wire [PA_W-1:0] cur_root_addr = table_addr(cur_s1_ppn, cur_page, cur_s1_top);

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
  wire [PA_W-1:0] glk_next_addr = {gtlb_glk_ppn, vs_next_addr[11:0]};
  wire [1:0] glk_lvl = gtlb_glk_size;
  wire [1:0] glk_comb_lvl = (cur_s1_lvl < glk_lvl) ? cur_s1_lvl : glk_lvl;

  // walk again from the root
  // The restart is decoded from the PTE checks alone, without the G-stage TLB
  // lookup, so that the first-stage level register stays off the deepest path.
  wire restart_wide = cur_has_g && gpa_wide(cur_s2_mode, cur_root_addr);
  wire s1_fault = !cur_stale && !chk_err && !cur_gstep && pte_bad;
  wire restart = s1_fault && cur_cached && !restart_wide;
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
    if (restart) begin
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
  wire chk_fin = chk_vld && c_fin;
  wire chk_fill = chk_fin && c_ok;
  wire chk_rd = chk_vld && !c_fin && c_rd;

  // walk-cache fills
  // A table reached through a non-leaf PTE with G set is not cached, because
  // a walk that starts below it could not learn that its leaf is global.
  wire step_ok = chk_vld && !cur_stale && !chk_err && !pte_bad;
  wire vs_table_next = !cur_gstep && !pte_leaf && !(cur_gor || chk_pte[PTE_GLOBAL]);
  wire nfill_direct = vs_table_next && !cur_has_g;
  wire nfill_glk = vs_table_next && cur_has_g && !vs_next_wide && gtlb_glk_hit &&
      gtlb_glk_perm[P2_R];
  wire nfill_gwalk = cur_gstep && !cur_gfinal && pte_leaf && chk_pte[PTE_READ] && !cur_gor &&
      cur_s1_lvl != cur_s1_top;
  wire chk_nfill_vld = step_ok && (nfill_direct || nfill_glk || nfill_gwalk);
  wire [1:0] chk_nfill_lvl = cur_gstep ? cur_s1_lvl : next_lvl;
  wire [PPN_W-1:0] chk_nfill_ppn = cur_gstep ? g_leaf_addr[PA_W-1:12] :
      (cur_has_g ? gtlb_glk_ppn : pte_ppn);

  wire chk_gfill_vld = step_ok && cur_gstep && pte_leaf && !gtlb_glk_hit;
  wire [SIZE_W-1:0] chk_gfill_size = level_size(cur_g_lvl);
  wire [PPN_W-1:0] chk_gfill_ppn = g_leaf_ppn & ~level_mask(chk_gfill_size);

  // outputs
  assign chk_glk_gpn = glk_gpa[12+:PAGE_W];
  assign chk_rd_addr = c_rd_addr;
  assign chk_gstep = c_gstep;
  assign chk_gfinal = c_gfinal;
  assign chk_s1_lvl = c_s1_lvl;
  assign chk_g_lvl = c_g_lvl;
  assign chk_gpa = c_gpa;
  assign chk_gor = c_gor;
  assign chk_p1 = c_leaf_p1;
  assign chk_cached = cur_cached && !c_restart;
  assign chk_gfill_perm = g_leaf_p2;

  assign chk_res[RS_RETRY_BIT] = c_retry;
  assign chk_res[RS_S1ST_LSB+:WST_W] = c_s1_st;
  assign chk_res[RS_S2ST_LSB+:WST_W] = c_s2_st;
  assign chk_res[RS_IMPL_BIT] = c_impl;
  assign chk_res[RS_GPA_LSB+:GPA_W] = {{(GPA_W - PA_W) {1'b0}}, c_res_gpa};
  assign chk_res[RS_SIZE_LSB+:SIZE_W] = c_size;
  assign chk_res[RS_TR_LSB+TR_PPN_LSB+:PPN_W] = c_ppn;
  assign chk_res[RS_TR_LSB+TR_P1_LSB+:P1_WIDTH] = c_p1;
  assign chk_res[RS_TR_LSB+TR_P2_LSB+:P2_WIDTH] = c_p2;
  assign chk_res[RS_TR_LSB+TR_SF_LSB+:SF_W] = c_sf;

  /* verilator lint_off UNUSEDSIGNAL */  // PTE bits 9:8 are free for software, and a G-stage TLB tag holds GPA bits 49:12
  wire unused_pte = (|chk_pte[9:8]) ^ (|glk_gpa[PA_W-1:12+PAGE_W]) ^ (|glk_gpa[11:0]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
