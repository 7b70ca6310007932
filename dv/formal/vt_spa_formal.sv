// Formal top for the superpage array

module vt_spa_formal (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
    ctx_kill,
    ptw_fill_vld,
    ptw_fill_walk,
    fe_walk_cancel,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    fnc_spc_vld,
    fnc_spc_page,
    fnc_spc_mask
);

  `include "vt_defs.vh"

  localparam LVL_BITS = 9;
  localparam SPN_W = PAGE_W - LVL_BITS;

  input clk;
  input rst_n;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;
  input [SLOTS-1:0] ctx_kill;
  input ptw_fill_vld;
  input [WALK_W-1:0] ptw_fill_walk;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  input [PAGE_W-1:0] ptw_fill_page;
  input [SIZE_W-1:0] ptw_fill_size;
  input [TR_W-1:0] ptw_fill_tr;
  input [SLOT_W-1:0] ptw_fill_slot;
  input [EPOCH_W-1:0] ptw_fill_epoch;
  input ptw_fill_glob;
  input ptw_fill_splinter;
  input fnc_spc_vld;
  input [PAGE_W-1:0] fnc_spc_page;
  input [SLOTS-1:0] fnc_spc_mask;

  wire spa_hit_l2;
  wire [SIZE_W-1:0] spa_size_l2;
  wire [TR_W-1:0] spa_tr_l2;
  wire spa_fill_rdy;
  wire spa_fill_done;
  wire [WALK_W-1:0] spa_fill_done_walk;
  wire spa_ev_merge;
  wire spa_ev_alloc;
  wire [SLOTS-1:0] spa_splinter_set;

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
      .rst_n(rst_n),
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
      .fe_walk_cancel(fe_walk_cancel),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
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

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  // the walker marks a global fill with the leaf's G bit
  always @* begin
    if (ptw_fill_vld) assume (ptw_fill_glob == ptw_fill_tr[TR_P1_LSB+P1_G]);
  end

  // entry state
  wire [SP_ENTRIES*SPN_W-1:0] page = u_spa.ent_page;
  wire [SP_ENTRIES-1:0] big = u_spa.ent_big;
  wire [SP_ENTRIES*TR_W-1:0] tr = u_spa.ent_tr;
  wire [SP_ENTRIES-1:0] valid = u_spa.ent_valid;
  reg [SP_ENTRIES*SLOTS-1:0] shr;
  reg [SP_ENTRIES*TC_W-1:0] tc;
  reg [SP_ENTRIES*SLOT_W-1:0] owner;

  generate
    if (DEDUP != 0) begin : g_shr
      always @* begin
        shr   = u_spa.g_shr.ent_shr;
        tc    = {(SP_ENTRIES * TC_W) {1'b0}};
        owner = {(SP_ENTRIES * SLOT_W) {1'b0}};
      end
    end else begin : g_tag
      always @* begin
        shr   = {(SP_ENTRIES * SLOTS) {1'b0}};
        tc    = u_spa.g_tag.tc_q;
        owner = u_spa.g_tag.owner_q;
      end
    end
  endgenerate

  // Two entries overlap when their page numbers agree above the larger of
  // the two sizes, so a 1 GiB entry overlaps every 2 MiB entry inside it.
  function automatic logic overlaps(input int a, input int b);
    logic [SPN_W-1:0] pa;
    logic [SPN_W-1:0] pb;
    pa = page[a*SPN_W+:SPN_W];
    pb = page[b*SPN_W+:SPN_W];
    return pa[SPN_W-1:LVL_BITS] == pb[SPN_W-1:LVL_BITS] &&
        (big[a] || big[b] || pa[LVL_BITS-1:0] == pb[LVL_BITS-1:0]);
  endfunction

  function automatic logic same_ctx(input int a, input int b);
    logic [TC_W-1:0] ta;
    logic [TC_W-1:0] tb;
    ta = tc[a*TC_W+:TC_W];
    tb = tc[b*TC_W+:TC_W];
    return ta[TC_S1_BIT] == tb[TC_S1_BIT] && ta[TC_V_BIT] == tb[TC_V_BIT] &&
        (!ta[TC_V_BIT] || ta[TC_VMID_LSB+:VMID_W] == tb[TC_VMID_LSB+:VMID_W]) &&
        ((owner[a*SLOT_W+:SLOT_W] == owner[b*SLOT_W+:SLOT_W] &&
          ta[TC_ASID_LSB+:ASID_W] == tb[TC_ASID_LSB+:ASID_W]) ||
         tr[a*TR_W+TR_P1_LSB+P1_G] || tr[b*TR_W+TR_P1_LSB+P1_G]);
  endfunction

  // Overlapping entries must not share a slot (sharer build) or both match
  // one slot's context (tag build), so at most one entry matches any (page,
  // slot).
  reg one_match;

  always @* begin
    one_match = 1'b1;
    for (int a = 0; a < SP_ENTRIES; a++) begin
      for (int b = a + 1; b < SP_ENTRIES; b++) begin
        if (overlaps(a, b)) begin
          if (DEDUP != 0) begin
            if ((shr[a*SLOTS+:SLOTS] & shr[b*SLOTS+:SLOTS]) != '0) one_match = 1'b0;
          end else if (valid[a] && valid[b] && same_ctx(a, b)) begin
            one_match = 1'b0;
          end
        end
      end
    end
  end

  wire [SP_ENTRIES-1:0] hit = u_spa.hit_l1;

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_match : assert (one_match);
      a_one_hit : assert (!(fe_vld_l1 && fe_live_l1) || (hit & (hit - 1'b1)) == '0);
      a_cancel_drop :
      assert (!(spa_fill_rdy && ptw_fill_vld && fe_walk_cancel[ptw_fill_walk]) ||
              (!spa_ev_alloc && !spa_ev_merge && spa_splinter_set == '0));
    end
  end

  // A 2 MiB and a 1 GiB entry that overlap can stand side by side for
  // different slots or contexts, so the one-match proof covers that case.
  reg nested;

  always @* begin
    nested = 1'b0;
    for (int a = 0; a < SP_ENTRIES; a++) begin
      for (int b = 0; b < SP_ENTRIES; b++) begin
        if (a != b && valid[a] && valid[b] && big[a] && !big[b] && overlaps(a, b)) nested = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_nested : cover (nested);
      c_nested_hit : cover (nested && fe_vld_l1 && fe_live_l1 && hit != '0);
    end
  end

endmodule
