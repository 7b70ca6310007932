// Superpage array checker

module vt_spa_chk (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    spa_hit_l2,
    spa_size_l2,
    spa_tr_l2,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
    ctx_kill,
    ptw_fill_vld,
    ptw_fill_walk,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    fe_walk_cancel,
    spa_fill_rdy,
    spa_fill_done,
    spa_fill_done_walk,
    spa_ev_merge,
    spa_ev_alloc,
    spa_splinter_set,
    fnc_spc_vld,
    fnc_spc_page,
    fnc_spc_mask,
    ent_page,
    ent_big,
    ent_valid,
    hit_l1,
    ent_write
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this checker uses a part
  `include "vt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  input spa_hit_l2;
  input [SIZE_W-1:0] spa_size_l2;
  input [TR_W-1:0] spa_tr_l2;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;
  input [SLOTS-1:0] ctx_kill;

  // fill
  input ptw_fill_vld;
  input [WALK_W-1:0] ptw_fill_walk;
  input [PAGE_W-1:0] ptw_fill_page;
  input [SIZE_W-1:0] ptw_fill_size;
  input [TR_W-1:0] ptw_fill_tr;
  input [SLOT_W-1:0] ptw_fill_slot;
  input [EPOCH_W-1:0] ptw_fill_epoch;
  input ptw_fill_glob;
  input ptw_fill_splinter;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  input spa_fill_rdy;
  input spa_fill_done;
  input [WALK_W-1:0] spa_fill_done_walk;
  input spa_ev_merge;
  input spa_ev_alloc;
  input [SLOTS-1:0] spa_splinter_set;

  // address clear
  input fnc_spc_vld;
  input [PAGE_W-1:0] fnc_spc_page;
  input [SLOTS-1:0] fnc_spc_mask;

  // internal
  localparam LVL_BITS = 9;
  localparam SPN_W = PAGE_W - LVL_BITS;

  input [SP_ENTRIES*SPN_W-1:0] ent_page;
  input [SP_ENTRIES-1:0] ent_big;
  input [SP_ENTRIES-1:0] ent_valid;
  input [SP_ENTRIES-1:0] hit_l1;
  input [SP_ENTRIES-1:0] ent_write;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  // A kill clears a column only for a slot that is no longer LIVE, because
  // an address fence kills its targets and leaves them LIVE.
  logic [SLOTS-1:0] retired_kill;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      retired_kill[s] = ctx_kill[s] && ctx_state_all[2*s+:2] != SLOT_LIVE;
    end
  end

  // a fill is written only with the current epoch of a LIVE slot
  wire fill_write = spa_ev_merge || spa_ev_alloc;
  wire fill_current = ctx_state_all[2*ptw_fill_slot+:2] == SLOT_LIVE &&
      ptw_fill_epoch == ctx_epoch_all[ptw_fill_slot*EPOCH_W+:EPOCH_W];

  function automatic logic overlaps(int a, int b);
    logic [SPN_W-1:0] pa;
    logic [SPN_W-1:0] pb;
    pa = ent_page[a*SPN_W+:SPN_W];
    pb = ent_page[b*SPN_W+:SPN_W];
    return pa[SPN_W-1:LVL_BITS] == pb[SPN_W-1:LVL_BITS] &&
        (ent_big[a] || ent_big[b] || pa[LVL_BITS-1:0] == pb[LVL_BITS-1:0]);
  endfunction

  // Overlapping entries must not serve one slot (sharer build) or both
  // match one slot's context (tag build), so a lookup never finds two.
  logic entries_ok;

  if (DEDUP != 0) begin : g_inv
    wire [SP_ENTRIES*SLOTS-1:0] shr = vt_spa.g_shr.ent_shr;
    always_comb begin
      entries_ok = 1'b1;
      for (int a = 0; a < SP_ENTRIES; a++) begin
        for (int b = a + 1; b < SP_ENTRIES; b++) begin
          if (overlaps(a, b) && (shr[a*SLOTS+:SLOTS] & shr[b*SLOTS+:SLOTS]) != '0) begin
            entries_ok = 1'b0;
          end
        end
      end
    end

    // a retired slot is gone from every entry in the next cycle
    a_kill_clears :
    assert property (@(posedge clk) disable iff (!check_on)
        retired_kill != '0 |=> (shr & {SP_ENTRIES{$past(
        retired_kill
    )}}) == '0);
  end else begin : g_inv
    wire [  SP_ENTRIES*TC_W-1:0] tc = vt_spa.g_tag.tc_q;
    wire [SP_ENTRIES*SLOT_W-1:0] owner = vt_spa.g_tag.owner_q;
    wire [  SP_ENTRIES*TR_W-1:0] tr = vt_spa.ent_tr;
    always_comb begin
      entries_ok = 1'b1;
      for (int a = 0; a < SP_ENTRIES; a++) begin
        for (int b = a + 1; b < SP_ENTRIES; b++) begin
          if (ent_valid[a] && ent_valid[b] && overlaps(
                  a, b
              ) && same_ctx(
                  tc[a*TC_W+:TC_W],
                  tc[b*TC_W+:TC_W],
                  owner[a*SLOT_W+:SLOT_W] == owner[b*SLOT_W+:SLOT_W],
                  tr[a*TR_W+TR_P1_LSB+P1_G] || tr[b*TR_W+TR_P1_LSB+P1_G]
              )) begin
            entries_ok = 1'b0;
          end
        end
      end
    end

    function automatic logic same_ctx(logic [TC_W-1:0] a, logic [TC_W-1:0] b, logic same_owner,
                                      logic glob);
      return a[TC_S1_BIT] == b[TC_S1_BIT] && a[TC_V_BIT] == b[TC_V_BIT] &&
          (!a[TC_V_BIT] || a[TC_VMID_LSB+:VMID_W] == b[TC_VMID_LSB+:VMID_W]) &&
          ((same_owner && a[TC_ASID_LSB+:ASID_W] == b[TC_ASID_LSB+:ASID_W]) || glob);
    endfunction

    logic [SP_ENTRIES-1:0] owner_killed;
    always_comb begin
      for (int a = 0; a < SP_ENTRIES; a++) owner_killed[a] = retired_kill[owner[a*SLOT_W+:SLOT_W]];
    end

    // an entry of a retired owner is gone in the next cycle, unless a fill
    // replaced it in the kill cycle
    logic [SP_ENTRIES-1:0] killed_entries;
    assign killed_entries = owner_killed & ent_valid & ~ent_write;

    a_kill_clears :
    assert property (@(posedge clk) disable iff (!check_on) retired_kill != '0 |=> ($past(
        killed_entries
    ) & ent_valid) == '0);
  end

  // at most one entry matches any (page, slot), so a lookup finds one
  a_one_match :
  assert property (@(posedge clk) disable iff (!check_on) entries_ok);
  a_one_hit :
  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l1 && fe_live_l1 |-> $onehot0(
      hit_l1
  ));

  always @(posedge clk) begin
    if (check_on) begin
      a_fill_current_imm : assert (!fill_write || fill_current);
    end
  end

  // fill handshake, compare and write in one cycle
  wire super_fill = ptw_fill_vld && (ptw_fill_size == SIZE_2M || ptw_fill_size == SIZE_1G);

  a_fill_rdy :
  assert property (@(posedge clk) disable iff (!check_on) spa_fill_rdy == super_fill);
  a_fill_done :
  assert property (@(posedge clk) disable iff (!check_on)
      spa_fill_done == spa_fill_rdy && (!spa_fill_done || spa_fill_done_walk == ptw_fill_walk));
  a_fill_events :
  assert property (@(posedge clk) disable iff (!check_on)
      spa_ev_merge || spa_ev_alloc || spa_splinter_set != '0 |-> spa_fill_done);
  a_fill_current :
  assert property (@(posedge clk) disable iff (!check_on) fill_write |-> fill_current);
  a_merge_or_alloc :
  assert property (@(posedge clk) disable iff (!check_on) !(spa_ev_merge && spa_ev_alloc));
  a_hit_size :
  assert property (@(posedge clk) disable iff (!check_on)
      spa_hit_l2 |-> spa_size_l2 == SIZE_2M || spa_size_l2 == SIZE_1G);
  a_hit_base :
  assert property (@(posedge clk) disable iff (!check_on)
      spa_hit_l2 && spa_size_l2 == SIZE_2M |-> spa_tr_l2[TR_PPN_LSB+:LVL_BITS] == '0);

  /* verilator lint_off UNUSEDSIGNAL */  // the remaining inputs are checked by other units
  wire unused = ^{fe_page_l1, fe_slot_l1, fe_tc_l1, spa_tr_l2, ctx_key_all, ctx_gmask_all,
      ptw_fill_page, ptw_fill_tr, ptw_fill_glob, ptw_fill_splinter, fnc_spc_vld, fnc_spc_page,
      fnc_spc_mask, ent_valid, ent_write};
  /* verilator lint_on UNUSEDSIGNAL */


  // A fill of a cancelled walk, or one that covers the page of an address
  // clear in the same cycle, is taken and not written.
  wire [PAGE_W-1:0] clear_differ = ptw_fill_page ^ fnc_spc_page;
  wire clear_covers = fnc_spc_vld && (ptw_fill_size == SIZE_1G ?
      clear_differ[PAGE_W-1:2*LEVEL_INDEX_W] == '0 : clear_differ[PAGE_W-1:LEVEL_INDEX_W] == '0);

  assert property (@(posedge clk) disable iff (!check_on)
      spa_fill_rdy && (fe_walk_cancel[ptw_fill_walk] || clear_covers) |->
      !spa_ev_alloc && !spa_ev_merge && spa_splinter_set == '0);

endmodule

bind vt_spa vt_spa_chk #(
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
) u_spa_chk (.*);
