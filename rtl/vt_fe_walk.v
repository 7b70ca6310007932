// Front-end walk table
//
// Every walk has an entry here with its page, slot and epoch, from the walk
// start until the front end frees it, which can be long after the walker
// context that ran it has moved on. We compare a miss in L3 with the entries
// for a merge, pick the free entry for the next start and cancel a walk on a
// kill of its slot or an address fence that covers its region. A walk is
// freed once it has finished, settled and has no waiter, or early, with its
// fill dropped, while WALKS or more finished walks hold entries.

module vt_fe_walk (
    clk,
    rst_n,
    fe_page_l3,
    fe_slot_l3,
    fe_epoch_l3,
    ctx_kill,
    fe_wst_vld,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_walk,
    fe_start_walk,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_self_vld,
    ptw_self_walk,
    ptw_drop,
    ptw_filled,
    fe_walk_waited,
    ptw_fill_busy,
    fe_wfree_vld,
    fe_wfree_walk,
    fnc_afence_vld,
    fnc_afence_page,
    fnc_afence_mask,
    ptw_lvl_all,
    ptw_s1_all,
    fe_walk_busy,
    fe_walk_done,
    fe_walk_kill,
    fe_walk_cancel,
    fe_walk_hit_l3,
    fe_fin_walk,
    fe_self_walk
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this unit uses a part
  `include "vt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // clock and reset
  input clk;
  input rst_n;

  // miss in L3
  input [PAGE_W-1:0] fe_page_l3;
  input [SLOT_W-1:0] fe_slot_l3;
  input [EPOCH_W-1:0] fe_epoch_l3;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input fe_wst_vld;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  output [WALK_W-1:0] fe_wst_walk;
  output [WALK_ENTRIES-1:0] fe_start_walk;

  // walk end
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input ptw_self_vld;
  input [WALK_W-1:0] ptw_self_walk;
  input [WALK_ENTRIES-1:0] ptw_drop;
  input [WALK_ENTRIES-1:0] ptw_filled;
  input [WALK_ENTRIES-1:0] fe_walk_waited;
  input [WALK_ENTRIES-1:0] ptw_fill_busy;
  output fe_wfree_vld;
  output [WALK_W-1:0] fe_wfree_walk;

  // address-fence walk compare
  input fnc_afence_vld;
  input [PAGE_W-1:0] fnc_afence_page;
  input [SLOTS-1:0] fnc_afence_mask;
  input [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  input [WALK_ENTRIES-1:0] ptw_s1_all;

  // walk state
  output [WALK_ENTRIES-1:0] fe_walk_busy;
  output [WALK_ENTRIES-1:0] fe_walk_done;
  output [WALK_ENTRIES-1:0] fe_walk_kill;
  output [WALK_ENTRIES-1:0] fe_walk_cancel;
  output [WALK_ENTRIES-1:0] fe_walk_hit_l3;
  output [WALK_ENTRIES-1:0] fe_fin_walk;
  output [WALK_ENTRIES-1:0] fe_self_walk;

  localparam [1:0] SETTLE_DONE = 2'd3;

  genvar gw;

  // lowest set bit of a walk mask
  function [WALK_W-1:0] lowest_walk;
    input [WALK_ENTRIES-1:0] mask;
    integer i;
    begin
      lowest_walk = {WALK_W{1'b0}};
      for (i = WALK_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_walk = i[WALK_W-1:0];
        end
      end
    end
  endfunction

  // number of set bits of a walk mask
  function [WALK_W:0] count_walks;
    input [WALK_ENTRIES-1:0] mask;
    integer i;
    begin
      count_walks = {(WALK_W + 1) {1'b0}};
      for (i = 0; i < WALK_ENTRIES; i = i + 1) begin
        count_walks = count_walks + {{WALK_W{1'b0}}, mask[i]};
      end
    end
  endfunction

  // fe_walk_settle counts the cycles since ptw_filled and holds at 3
  reg [WALK_ENTRIES-1:0] fe_walk_busy;
  reg [WALK_ENTRIES-1:0] fe_walk_done;
  reg [WALK_ENTRIES-1:0] fe_walk_dead;
  reg [WALK_ENTRIES*2-1:0] fe_walk_settle;
  reg [WALK_ENTRIES*PAGE_W-1:0] fe_walk_page;
  reg [WALK_ENTRIES*SLOT_W-1:0] fe_walk_slot;
  reg [WALK_ENTRIES*EPOCH_W-1:0] fe_walk_epoch;
  reg [WALK_ENTRIES-1:0] fe_afence_hit;

  // A walk stays matchable for three cycles after ptw_filled, until every
  // lookup that read the set before the fill's write has passed L3.
  wire [WALK_ENTRIES-1:0] fe_walk_settled;
  wire [WALK_ENTRIES-1:0] fe_walk_match;

  // A walk is cancelled from P+2 of an address fence that matched it, or from
  // the cycle after a kill of its slot, until it is freed.
  assign fe_walk_cancel = fe_walk_busy & (fe_walk_dead | fe_afence_hit);

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_walk
      wire [SLOT_W-1:0] slot = fe_walk_slot[gw*SLOT_W+:SLOT_W];

      assign fe_walk_kill[gw] = ctx_kill[slot];
      assign fe_walk_settled[gw] = (fe_walk_settle[gw*2+:2] == SETTLE_DONE);
      assign fe_walk_match[gw] = fe_walk_busy[gw] & ~fe_walk_cancel[gw] & ~fe_walk_settled[gw];
    end
  endgenerate

  // merge compare in L3
  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_walk_hit
      assign fe_walk_hit_l3[gw] = fe_walk_match[gw]
          & (fe_walk_page[gw*PAGE_W+:PAGE_W] == fe_page_l3)
          & (fe_walk_slot[gw*SLOT_W+:SLOT_W] == fe_slot_l3)
          & (fe_walk_epoch[gw*EPOCH_W+:EPOCH_W] == fe_epoch_l3);
    end
  endgenerate

  // walk start
  assign fe_wst_walk = lowest_walk(~fe_walk_busy);

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_start_walk
      assign fe_start_walk[gw] = fe_wst_vld & (fe_wst_walk == gw);
    end
  endgenerate

  // walk finish, and the finish of a walk that read nothing
  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_fin
      assign fe_fin_walk[gw]  = ptw_fin_vld & (ptw_fin_walk == gw);
      assign fe_self_walk[gw] = ptw_self_vld & (ptw_self_walk == gw);
    end
  endgenerate

  // walk free
  wire [WALK_ENTRIES-1:0] fe_free_ready;
  wire [WALK_ENTRIES-1:0] fe_free_walk;
  wire [WALK_ENTRIES-1:0] fe_walk_held;
  wire [WALK_ENTRIES-1:0] fe_early_ready;
  wire fe_held_many;
  wire fe_early_vld;

  assign fe_walk_held   = fe_walk_busy & fe_walk_done;
  assign fe_held_many   = (count_walks(fe_walk_held) >= WALKS);
  assign fe_free_ready  = fe_walk_held & fe_walk_settled & ~fe_walk_waited;

  // Early free of a held walk whose fill has not reached the arrays, so that
  // a free walker context always finds an entry. It skips the settle cycles,
  // so the miss in L3 must not be joining it.
  assign fe_early_ready = fe_walk_held & ~fe_walk_waited & ~ptw_fill_busy & ~fe_walk_hit_l3;
  assign fe_early_vld   = fe_held_many & |fe_early_ready;

  wire [WALK_W-1:0] fe_normal_walk = lowest_walk(fe_free_ready);
  wire [WALK_W-1:0] fe_early_walk = lowest_walk(fe_early_ready);

  assign fe_wfree_vld  = |fe_free_ready | fe_early_vld;
  assign fe_wfree_walk = (|fe_free_ready) ? fe_normal_walk : fe_early_walk;

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_free_walk
      assign fe_free_walk[gw] = fe_wfree_vld & (fe_wfree_walk == gw);
    end
  endgenerate

  // walk-table state
  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_walk_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_walk_busy[gw] <= 1'b0;
          fe_walk_done[gw] <= 1'b0;
          fe_walk_dead[gw] <= 1'b0;
          fe_walk_settle[gw*2+:2] <= 2'd0;
        end else if (fe_start_walk[gw]) begin
          fe_walk_busy[gw] <= 1'b1;
          fe_walk_done[gw] <= 1'b0;
          fe_walk_dead[gw] <= 1'b0;
          fe_walk_settle[gw*2+:2] <= 2'd0;
        end else begin
          if (fe_free_walk[gw]) begin
            fe_walk_busy[gw] <= 1'b0;
          end
          if (fe_fin_walk[gw] | fe_self_walk[gw]) begin
            fe_walk_done[gw] <= 1'b1;
          end
          // a dropped walk finishes in its drop cycle
          if (ptw_drop[gw]) begin
            fe_walk_done[gw] <= 1'b1;
          end
          if (fe_walk_busy[gw] & (fe_walk_kill[gw] | fe_afence_hit[gw])) begin
            fe_walk_dead[gw] <= 1'b1;
          end
          if (ptw_filled[gw]) begin
            fe_walk_settle[gw*2+:2] <= 2'd1;
          end else if ((fe_walk_settle[gw*2+:2] != 2'd0) & ~fe_walk_settled[gw]) begin
            fe_walk_settle[gw*2+:2] <= fe_walk_settle[gw*2+:2] + 2'd1;
          end
        end
      end
    end
  endgenerate

  // Address-fence compare in P+1. A walk's region is the block that a
  // first-stage leaf at its level can map, so the page bits from that level
  // up must equal the fenced page. Walks started from P+1 on read after the
  // fence and are not compared.
  wire [WALK_ENTRIES-1:0] fe_afence_match;

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_afence
      wire [LEVEL_W-1:0] level = ptw_lvl_all[gw*LEVEL_W+:LEVEL_W];
      wire [ SLOT_W-1:0] slot = fe_walk_slot[gw*SLOT_W+:SLOT_W];
      wire [ PAGE_W-1:0] differ = fe_walk_page[gw*PAGE_W+:PAGE_W] ^ fnc_afence_page;
      reg  [ PAGE_W-1:0] region;

      always @(*) begin
        case (level)
          2'd0: region = {PAGE_W{1'b1}};
          2'd1: region = {{(PAGE_W - LEVEL_INDEX_W) {1'b1}}, {LEVEL_INDEX_W{1'b0}}};
          2'd2: region = {{(PAGE_W - 2 * LEVEL_INDEX_W) {1'b1}}, {(2 * LEVEL_INDEX_W) {1'b0}}};
          default: region = {{(PAGE_W - 3 * LEVEL_INDEX_W) {1'b1}}, {(3 * LEVEL_INDEX_W) {1'b0}}};
        endcase
      end

      assign fe_afence_match[gw] = fnc_afence_vld & fnc_afence_mask[slot] & ptw_s1_all[gw] &
          fe_walk_busy[gw] & ~fe_free_walk[gw] & ~|(differ & region);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_afence_hit <= {WALK_ENTRIES{1'b0}};
    end else begin
      fe_afence_hit <= fe_afence_match;
    end
  end

  always @(posedge clk) begin : p_walk_data
    integer w;
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (fe_start_walk[w]) begin
        fe_walk_page[w*PAGE_W+:PAGE_W] <= fe_wst_page;
        fe_walk_slot[w*SLOT_W+:SLOT_W] <= fe_wst_slot;
        fe_walk_epoch[w*EPOCH_W+:EPOCH_W] <= fe_wst_epoch;
      end
    end
  end

endmodule
