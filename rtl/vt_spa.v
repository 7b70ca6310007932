// Veldt-TLB superpage array
//
// The 2 MiB and 1 GiB entries sit in flops and are compared in parallel in
// L1, next to the main array. A fill compares and writes in one cycle, so two
// superpage fills never overlap, and every entry that overlaps the new page
// counts as a tag match. Kills of retired slots and address clears act at
// once and win over a fill in the same cycle.

module vt_spa (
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
    fnc_spc_mask
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this unit uses a part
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
  output spa_hit_l2;
  output [SIZE_W-1:0] spa_size_l2;
  output [TR_W-1:0] spa_tr_l2;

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
  output spa_fill_rdy;
  output spa_fill_done;
  output [WALK_W-1:0] spa_fill_done_walk;
  output spa_ev_merge;
  output spa_ev_alloc;
  output [SLOTS-1:0] spa_splinter_set;

  // address clear
  input fnc_spc_vld;
  input [PAGE_W-1:0] fnc_spc_page;
  input [SLOTS-1:0] fnc_spc_mask;

  localparam LVL_BITS = 9;
  localparam SPN_W = PAGE_W - LVL_BITS;
  localparam [TR_W-1:0] TR_KEEP = (HYP != 0) ? {TR_W{1'b1}} :
      ~(({{(TR_W - P2_WIDTH) {1'b0}}, {P2_WIDTH{1'b1}}} << TR_P2_LSB) |
        ({{(TR_W - 1) {1'b0}}, 1'b1} << (TR_SF_LSB + SF_S2)));

  genvar e;
  genvar s;

  // slot state
  wire [SLOTS-1:0] live;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_live
      assign live[s] = ctx_state_all[2*s+:2] == SLOT_LIVE;
    end
  endgenerate

  // Only slots that are no longer LIVE lose their whole column. A reserved
  // slot that a fence targets in the cycle its sweep ends is LIVE and clean
  // when its kill arrives.
  wire [SLOTS-1:0] kill_column = ctx_kill & ~live;

  // entries hold 2 MiB page numbers, zero below the entry size
  reg [SP_ENTRIES*SPN_W-1:0] ent_page;
  reg [SP_ENTRIES-1:0] ent_big;
  reg [SP_ENTRIES*TR_W-1:0] ent_tr;
  wire [SP_ENTRIES-1:0] ent_valid;
  wire [SP_ENTRIES-1:0] ent_write;
  reg [SP_W-1:0] ptr_q;

  // fill
  wire fill_take = ptw_fill_vld && (ptw_fill_size == SIZE_2M || ptw_fill_size == SIZE_1G);
  wire fill_big = ptw_fill_size == SIZE_1G;
  wire fill_stale = ptw_fill_epoch != ctx_epoch_all[ptw_fill_slot*EPOCH_W+:EPOCH_W];
  wire spc_fill;

  // A fill that covers the page of an address clear in the same cycle is not
  // written at all, because its global sharers can hold a slot that went
  // LIVE after the fence took its mask.
  wire fill_go = fill_take && live[ptw_fill_slot] && !fill_stale && !fe_walk_cancel[ptw_fill_walk] &&
      !spc_fill;
  wire [SLOTS-1:0] fill_hot = {{(SLOTS - 1) {1'b0}}, 1'b1} << ptw_fill_slot;
  wire [SLOTS-1:0] fill_gmask = ctx_gmask_all[ptw_fill_slot*SLOTS+:SLOTS];
  wire [SLOTS-1:0] fill_mask = ptw_fill_glob ? (fill_gmask | fill_hot) : fill_hot;
  wire [SLOTS-1:0] fill_add = fill_mask & live;
  wire [TR_W-1:0] fill_tr = ptw_fill_tr & TR_KEEP;
  wire [SPN_W-1:0] fill_spn = {
    ptw_fill_page[PAGE_W-1:2*LVL_BITS],
    fill_big ? {LVL_BITS{1'b0}} : ptw_fill_page[2*LVL_BITS-1:LVL_BITS]
  };
  wire [SPN_W-1:0] spc_spn = fnc_spc_page[PAGE_W-1:LVL_BITS];
  wire [SPN_W-1:0] spn_l1 = fe_page_l1[PAGE_W-1:LVL_BITS];
  assign spc_fill = fnc_spc_vld && spc_spn[SPN_W-1:LVL_BITS] == fill_spn[SPN_W-1:LVL_BITS] &&
      (fill_big || spc_spn[LVL_BITS-1:0] == fill_spn[LVL_BITS-1:0]);

  /* verilator lint_off UNUSEDSIGNAL */  // superpages ignore the page-number bits below 2 MiB
  wire unused_low = (^fe_page_l1[LVL_BITS-1:0]) ^ (^ptw_fill_page[LVL_BITS-1:0]) ^
      (^fnc_spc_page[LVL_BITS-1:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  // per-entry compares
  wire [SP_ENTRIES-1:0] free;
  wire [SP_ENTRIES-1:0] entry_hit_l1;
  wire [SP_ENTRIES-1:0] hit_l1;
  wire [SP_ENTRIES-1:0] overlap;
  wire [SP_ENTRIES-1:0] same_tr;
  wire [SP_ENTRIES-1:0] spc_cover;

  generate
    for (e = 0; e < SP_ENTRIES; e = e + 1) begin : g_cmp
      wire [SPN_W-1:0] spn = ent_page[e*SPN_W+:SPN_W];
      wire big = ent_big[e];
      wire l1_cover = spn_l1[SPN_W-1:LVL_BITS] == spn[SPN_W-1:LVL_BITS] &&
          (big || spn_l1[LVL_BITS-1:0] == spn[LVL_BITS-1:0]);
      wire fill_hi = fill_spn[SPN_W-1:LVL_BITS] == spn[SPN_W-1:LVL_BITS];
      wire fill_mid = fill_spn[LVL_BITS-1:0] == spn[LVL_BITS-1:0];

      // an overlap compares only the bits above the larger of the two sizes
      assign overlap[e] = ent_valid[e] && fill_hi && (big || fill_big || fill_mid);
      assign same_tr[e] = big == fill_big && ent_tr[e*TR_W+:TR_W] == fill_tr;
      assign spc_cover[e] = fnc_spc_vld && spc_spn[SPN_W-1:LVL_BITS] == spn[SPN_W-1:LVL_BITS] &&
          (big || spc_spn[LVL_BITS-1:0] == spn[LVL_BITS-1:0]);
      assign hit_l1[e] = l1_cover && entry_hit_l1[e];
    end
  endgenerate

  // victim choice, an entry that is or becomes empty before the pointer
  wire [SP_ENTRIES-1:0] free_first = free & ~(free - 1'b1);
  wire [SP_ENTRIES-1:0] ptr_hot = {{(SP_ENTRIES - 1) {1'b0}}, 1'b1} << ptr_q;
  wire [SP_ENTRIES-1:0] victim;
  wire fill_alloc;
  wire ptr_used;

  assign ent_write = (fill_go && fill_alloc) ? victim : {SP_ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= {SP_W{1'b0}};
    end else if (fill_go && ptr_used) begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  always @(posedge clk) begin : p_entry_data
    integer i;
    for (i = 0; i < SP_ENTRIES; i = i + 1) begin
      if (ent_write[i]) begin
        ent_page[i*SPN_W+:SPN_W] <= fill_spn;
        ent_big[i] <= fill_big;
        ent_tr[i*TR_W+:TR_W] <= fill_tr;
      end
    end
  end

  // per-build sharers or tags
  generate
    if (DEDUP != 0) begin : g_shr
      reg [SP_ENTRIES*SLOTS-1:0] ent_shr;
      wire [SP_ENTRIES*SLOTS-1:0] shr_next;
      wire [SP_ENTRIES-1:0] same = overlap & same_tr;
      wire [SP_ENTRIES-1:0] same_first = same & ~(same - 1'b1);
      wire has_same = |same;

      for (e = 0; e < SP_ENTRIES; e = e + 1) begin : g_ent
        wire [SLOTS-1:0] shr = ent_shr[e*SLOTS+:SLOTS];
        wire strip = fill_go && overlap[e] && !same_first[e];
        wire [SLOTS-1:0] left = strip ? (shr & ~fill_mask) : shr;
        wire [SLOTS-1:0] merged = (fill_go && has_same && same_first[e]) ? (left | fill_add) : left;
        wire [SLOTS-1:0] filled = ent_write[e] ? fill_add : merged;
        wire spc_hit = !ent_write[e] && spc_cover[e];
        wire [SLOTS-1:0] spc_bits = spc_hit ? fnc_spc_mask : {SLOTS{1'b0}};

        // kills and address clears win over the fill
        assign shr_next[e*SLOTS+:SLOTS] = filled & ~kill_column & ~spc_bits;
        assign free[e] = ~|left;
        assign ent_valid[e] = |shr;
        assign entry_hit_l1[e] = shr[fe_slot_l1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_shr <= {(SP_ENTRIES * SLOTS) {1'b0}};
        end else begin
          ent_shr <= shr_next;
        end
      end

      assign victim = (|free) ? free_first : ptr_hot;
      assign fill_alloc = !has_same;
      assign ptr_used = !has_same && !(|free);
      assign spa_ev_merge = fill_go && has_same;
      assign spa_ev_alloc = fill_go && !has_same;

      /* verilator lint_off UNUSEDSIGNAL */  // sharer entries need no context
      wire unused_ctx = (^fe_tc_l1) ^ (^ctx_key_all);
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_tag
      reg [SP_ENTRIES-1:0] valid_q;
      reg [SP_ENTRIES*SLOT_W-1:0] owner_q;
      reg [SP_ENTRIES*TC_W-1:0] tc_q;
      reg [SP_ENTRIES-1:0] valid_next;
      wire [SP_ENTRIES-1:0] match;
      wire [SP_ENTRIES-1:0] match_first = match & ~(match - 1'b1);
      wire [KEY_W-1:0] fill_key = ctx_key_all[ptw_fill_slot*KEY_W+:KEY_W];
      reg [TC_W-1:0] fill_tc;

      // fill context from the slot key, V and VMID only with the hypervisor
      always @* begin
        fill_tc = {TC_W{1'b0}};
        fill_tc[TC_ASID_LSB+:ASID_W] = fill_key[KEY_ASID_LSB+:ASID_W];
        fill_tc[TC_S1_BIT] = fill_tr[TR_SF_LSB+SF_S1];
        if (HYP != 0) begin
          fill_tc[TC_V_BIT] = fill_key[KEY_V_BIT];
          fill_tc[TC_VMID_LSB+:VMID_W] = fill_key[KEY_VMID_LSB+:VMID_W];
        end
      end

      for (e = 0; e < SP_ENTRIES; e = e + 1) begin : g_ent
        wire [TC_W-1:0] tc = tc_q[e*TC_W+:TC_W];
        wire [SLOT_W-1:0] owner = owner_q[e*SLOT_W+:SLOT_W];
        wire glob = ent_tr[e*TR_W+TR_P1_LSB+P1_G];

        wire ctx_fill = ctx_match(tc, glob, owner == ptw_fill_slot, fill_tc, ptw_fill_glob);
        wire ctx_l1 = ctx_match(tc, glob, owner == fe_slot_l1, fe_tc_l1, 1'b0);

        assign match[e] = overlap[e] && ctx_fill;
        assign free[e] = !valid_q[e];
        assign ent_valid[e] = valid_q[e];
        assign entry_hit_l1[e] = valid_q[e] && ctx_l1 && live[owner];
      end

      // a kill or an address clear of the (new) owner wins over the fill
      always @* begin : p_valid_next
        integer i;
        reg [SLOT_W-1:0] owner;
        reg covered;
        for (i = 0; i < SP_ENTRIES; i = i + 1) begin
          owner = ent_write[i] ? ptw_fill_slot : owner_q[i*SLOT_W+:SLOT_W];
          covered = !ent_write[i] && spc_cover[i];
          valid_next[i] = ent_write[i] || (valid_q[i] && !(fill_go && match[i]));
          if (kill_column[owner] || (covered && fnc_spc_mask[owner])) begin
            valid_next[i] = 1'b0;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= {SP_ENTRIES{1'b0}};
        end else begin
          valid_q <= valid_next;
        end
      end

      always @(posedge clk) begin : p_tag_data
        integer i;
        for (i = 0; i < SP_ENTRIES; i = i + 1) begin
          if (ent_write[i]) begin
            owner_q[i*SLOT_W+:SLOT_W] <= ptw_fill_slot;
            tc_q[i*TC_W+:TC_W] <= fill_tc;
          end
        end
      end

      // an overlapping entry of the same context is replaced, others go
      assign victim = (|match) ? match_first : (|free) ? free_first : ptr_hot;
      assign fill_alloc = 1'b1;
      assign ptr_used = !(|match) && !(|free);
      assign spa_ev_merge = 1'b0;
      assign spa_ev_alloc = fill_go;

      /* verilator lint_off UNUSEDSIGNAL */  // tag entries need no translation compare
      wire unused_tag = ^same_tr;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // lookup result
  wire [SP_ENTRIES-1:0] hit_first_l1 = hit_l1 & ~(hit_l1 - 1'b1);
  reg [TR_W-1:0] tr_l1;
  reg big_l1;
  reg hit_l2_q;
  reg big_l2_q;
  reg [TR_W-1:0] tr_l2_q;

  always @* begin : p_select_l1
    integer i;
    tr_l1  = {TR_W{1'b0}};
    big_l1 = 1'b0;
    for (i = 0; i < SP_ENTRIES; i = i + 1) begin
      if (hit_first_l1[i]) begin
        tr_l1  = tr_l1 | ent_tr[i*TR_W+:TR_W];
        big_l1 = big_l1 | ent_big[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_l2_q <= 1'b0;
    end else begin
      hit_l2_q <= fe_vld_l1 && fe_live_l1 && |hit_l1;
    end
  end

  always @(posedge clk) begin
    if (fe_vld_l1) begin
      tr_l2_q  <= tr_l1;
      big_l2_q <= big_l1;
    end
  end

  assign spa_hit_l2 = hit_l2_q;
  assign spa_size_l2 = big_l2_q ? SIZE_1G : SIZE_2M;
  assign spa_tr_l2 = tr_l2_q;

  // fill handshake, compare and write in one cycle
  assign spa_fill_rdy = fill_take;
  assign spa_fill_done = fill_take;
  assign spa_fill_done_walk = ptw_fill_walk;
  assign spa_splinter_set = (fill_go && ptw_fill_splinter) ? fill_add : {SLOTS{1'b0}};

  // Tag-build context match. A global entry or fill matches every ASID of its
  // V and VMID, and any other entry only the slot that filled it, because
  // contexts that differ only in root or mode share V, VMID and ASID.
  function ctx_match;
    input [TC_W-1:0] entry_tc;
    input entry_glob;
    input same_owner;
    input [TC_W-1:0] tc;
    input glob;
    begin
      ctx_match = entry_tc[TC_S1_BIT] == tc[TC_S1_BIT] &&
          entry_tc[TC_V_BIT] == tc[TC_V_BIT] &&
          (!tc[TC_V_BIT] || entry_tc[TC_VMID_LSB+:VMID_W] == tc[TC_VMID_LSB+:VMID_W]) &&
          ((same_owner && entry_tc[TC_ASID_LSB+:ASID_W] == tc[TC_ASID_LSB+:ASID_W]) ||
           entry_glob || glob);
    end
  endfunction

endmodule
