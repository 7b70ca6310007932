// VS-stage non-leaf cache
//
// Each entry holds the host PPN of a first-stage table below the root, tagged
// by slot, table level and the virtual page bits above that level. The lookup
// in L1 compares every entry and registers the deepest level that hit for L2.
// A fill refreshes the entry with the same tag or replaces the one under a
// rotating pointer, and ctx_kill clears every entry of its slots.

module vt_nlc (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    nlc_hit_l2,
    nlc_lvl_l2,
    nlc_ppn_l2,
    ctx_kill,
    ptw_nfill_vld,
    ptw_nfill_slot,
    ptw_nfill_lvl,
    ptw_nfill_page,
    ptw_nfill_ppn
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  output nlc_hit_l2;
  output [1:0] nlc_lvl_l2;
  output [PPN_W-1:0] nlc_ppn_l2;

  // slot kill
  input [SLOTS-1:0] ctx_kill;

  // fill
  input ptw_nfill_vld;
  input [SLOT_W-1:0] ptw_nfill_slot;
  input [1:0] ptw_nfill_lvl;
  input [PAGE_W-1:0] ptw_nfill_page;
  input [PPN_W-1:0] ptw_nfill_ppn;

  localparam IDX_W = 9;
  localparam PFX_W = PAGE_W - IDX_W;
  localparam [NLC_W-1:0] LAST_ENTRY = NLC_ENTRIES[NLC_W-1:0] - 1'b1;

  // page bits above the table of this level
  /* verilator lint_off UNUSEDSIGNAL */  // the index bits of level 0 are never part of a tag
  function automatic [PFX_W-1:0] prefix;
    input [PAGE_W-1:0] page;
    input [1:0] level;
    begin
      case (level)
        2'd0: prefix = page[PAGE_W-1:IDX_W];
        2'd1: prefix = {{IDX_W{1'b0}}, page[PAGE_W-1:2*IDX_W]};
        default: prefix = {{(2 * IDX_W) {1'b0}}, page[PAGE_W-1:3*IDX_W]};
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // entries
  reg [NLC_ENTRIES-1:0] ent_vld;
  reg [NLC_ENTRIES*SLOT_W-1:0] ent_slot;
  reg [NLC_ENTRIES*2-1:0] ent_lvl;
  reg [NLC_ENTRIES*PFX_W-1:0] ent_pfx;
  reg [NLC_ENTRIES*PPN_W-1:0] ent_ppn;
  reg [NLC_W-1:0] ptr_q;

  // lookup compare
  wire [PFX_W-1:0] pfx0_l1 = prefix(fe_page_l1, 2'd0);
  wire [PFX_W-1:0] pfx1_l1 = prefix(fe_page_l1, 2'd1);
  wire [PFX_W-1:0] pfx2_l1 = prefix(fe_page_l1, 2'd2);
  wire [PFX_W-1:0] fill_pfx = prefix(ptw_nfill_page, ptw_nfill_lvl);

  reg [NLC_ENTRIES-1:0] hit0;
  reg [NLC_ENTRIES-1:0] hit1;
  reg [NLC_ENTRIES-1:0] hit2;
  reg [NLC_ENTRIES-1:0] fill_match;

  always @(*) begin : compare
    integer e;
    reg [1:0] level;
    reg [PFX_W-1:0] pfx;
    reg same_slot;
    for (e = 0; e < NLC_ENTRIES; e = e + 1) begin
      level = ent_lvl[e*2+:2];
      pfx = ent_pfx[e*PFX_W+:PFX_W];
      same_slot = ent_vld[e] && ent_slot[e*SLOT_W+:SLOT_W] == fe_slot_l1;
      hit0[e] = same_slot && level == 2'd0 && pfx == pfx0_l1;
      hit1[e] = same_slot && level == 2'd1 && pfx == pfx1_l1;
      hit2[e] = same_slot && level == 2'd2 && pfx == pfx2_l1;
      fill_match[e] = ent_vld[e] && ent_slot[e*SLOT_W+:SLOT_W] == ptw_nfill_slot &&
          level == ptw_nfill_lvl && pfx == fill_pfx;
    end
  end

  // Deepest level wins. A fill rewrites the entry that holds its tag, so no
  // tag is held twice and at most one entry hits per level.
  wire any0 = |hit0;
  wire any1 = |hit1;
  wire any2 = |hit2;
  wire [NLC_ENTRIES-1:0] pick = any0 ? hit0 : (any1 ? hit1 : hit2);
  wire [1:0] pick_lvl = any0 ? 2'd0 : (any1 ? 2'd1 : 2'd2);

  reg [PPN_W-1:0] pick_ppn;
  always @(*) begin : select
    integer e;
    pick_ppn = {PPN_W{1'b0}};
    for (e = 0; e < NLC_ENTRIES; e = e + 1) begin
      pick_ppn = pick_ppn | ({PPN_W{pick[e]}} & ent_ppn[e*PPN_W+:PPN_W]);
    end
  end

  // A lookup in its slot's kill cycle belongs to the old owner and will be
  // answered RETRY, so it gets no hit.
  wire hit_l1 = fe_vld_l1 && (any0 || any1 || any2) && !ctx_kill[fe_slot_l1];

  reg hit_l2_q;
  reg [1:0] lvl_l2_q;
  reg [PPN_W-1:0] ppn_l2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_l2_q <= 1'b0;
    end else begin
      hit_l2_q <= hit_l1;
    end
  end

  always @(posedge clk) begin
    lvl_l2_q <= pick_lvl;
    ppn_l2_q <= pick_ppn;
  end

  assign nlc_hit_l2 = hit_l2_q;
  assign nlc_lvl_l2 = lvl_l2_q;
  assign nlc_ppn_l2 = ppn_l2_q;

  // fill target: the entry with the same tag, else the rotating pointer
  wire any_same = |fill_match;
  wire fill_we = ptw_nfill_vld && !ctx_kill[ptw_nfill_slot];
  wire use_ptr = !any_same;

  reg [NLC_ENTRIES-1:0] target;
  always @(*) begin : victim
    integer e;
    for (e = 0; e < NLC_ENTRIES; e = e + 1) begin
      target[e] = any_same ? fill_match[e] : ptr_q == e[NLC_W-1:0];
    end
  end

  // kill, then fill
  always @(posedge clk or negedge rst_n) begin : control
    integer e;
    if (!rst_n) begin
      ent_vld <= {NLC_ENTRIES{1'b0}};
      ptr_q   <= {NLC_W{1'b0}};
    end else begin
      for (e = 0; e < NLC_ENTRIES; e = e + 1) begin
        if (ctx_kill[ent_slot[e*SLOT_W+:SLOT_W]]) begin
          ent_vld[e] <= 1'b0;
        end
        if (fill_we && target[e]) begin
          ent_vld[e] <= 1'b1;
        end
      end
      if (fill_we && use_ptr) begin
        ptr_q <= (ptr_q == LAST_ENTRY) ? {NLC_W{1'b0}} : ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : data
    integer e;
    for (e = 0; e < NLC_ENTRIES; e = e + 1) begin
      if (fill_we && target[e]) begin
        ent_slot[e*SLOT_W+:SLOT_W] <= ptw_nfill_slot;
        ent_lvl[e*2+:2] <= ptw_nfill_lvl;
        ent_pfx[e*PFX_W+:PFX_W] <= fill_pfx;
        ent_ppn[e*PPN_W+:PPN_W] <= ptw_nfill_ppn;
      end
    end
  end

endmodule
