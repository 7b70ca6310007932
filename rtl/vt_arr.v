// Veldt-TLB main array
//
// Eight single-port way RAMs hold the 4 KiB entries, read by the L0 lookup and
// by read-modify-write operations (fills, address fences, sweeps). An
// operation reads its set, computes the new row in the next cycle and writes
// it when the SRAM is next free, holding a lock on the set in between. While a
// request is presented, operations get at most one SRAM cycle in three. A
// fence operation goes first and holds back new fills and sweeps until it has
// written.

module vt_arr (
    clk,
    rst_n,
    fe_req_present,
    fe_vld_l0,
    fe_vpn_l0,
    arr_lkp_rdy,
    arr_init_done,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    arr_hit_l2,
    arr_tr_l2,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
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
    arr_fill_rdy,
    arr_fill_done,
    arr_fill_done_walk,
    arr_ev_merge,
    arr_ev_alloc,
    arr_splinter_set,
    fnc_fop_vld,
    fnc_fop_page,
    fnc_fop_mask,
    arr_fop_rdy,
    arr_fop_done,
    fnc_sop_vld,
    fnc_sop_set,
    fnc_sop_mask,
    arr_sop_rdy,
    arr_sop_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this unit uses a part
  `include "vt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_req_present;
  input fe_vld_l0;
  input [VPN_W-1:0] fe_vpn_l0;
  output arr_lkp_rdy;
  output arr_init_done;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  output arr_hit_l2;
  output [TR_W-1:0] arr_tr_l2;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;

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
  output arr_fill_rdy;
  output arr_fill_done;
  output [WALK_W-1:0] arr_fill_done_walk;
  output arr_ev_merge;
  output arr_ev_alloc;
  output [SLOTS-1:0] arr_splinter_set;

  // address fence operation
  input fnc_fop_vld;
  input [PAGE_W-1:0] fnc_fop_page;
  input [SLOTS-1:0] fnc_fop_mask;
  output arr_fop_rdy;
  output arr_fop_done;

  // sweep operation
  input fnc_sop_vld;
  input [SET_W-1:0] fnc_sop_set;
  input [SLOTS-1:0] fnc_sop_mask;
  output arr_sop_rdy;
  output arr_sop_done;

  localparam OPS = 2;
  localparam [OP_W-1:0] OP_FILL = 2'd2;
  localparam EN_S1_BIT = EN_SF_LSB + ((HYP != 0) ? SF_S1 : 0);
  localparam EN_G_BIT = EN_P1_LSB + P1_G;

  genvar w;
  genvar s;

  // slot state
  wire [SLOTS-1:0] live;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_live
      assign live[s] = ctx_state_all[2*s+:2] == SLOT_LIVE;
    end
  endgenerate

  // way RAMs
  wire ram_ce;
  wire ram_we;
  wire [SET_W-1:0] ram_addr;
  wire [WAYS*RAM_W-1:0] ram_wdata;
  wire [WAYS*RAM_W-1:0] ram_rdata;

  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_ram
      vt_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk(clk),
          .ce(ram_ce),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_wdata[w*RAM_W+:RAM_W]),
          .rdata(ram_rdata[w*RAM_W+:RAM_W])
      );
    end
  endgenerate

  // init pass
  reg init_busy_q;
  reg [SET_W-1:0] init_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_set_q  <= {SET_W{1'b0}};
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (&init_set_q) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign arr_init_done = !init_busy_q;

  // operation slots
  reg [OPS-1:0] op_busy_q;
  reg [OPS-1:0] op_wrdy_q;
  reg op_older_q;
  reg [OPS*OP_W-1:0] op_kind_q;
  reg [OPS*SET_W-1:0] op_set_q;
  reg [OPS*TAG_W-1:0] op_tag_q;
  reg [OPS*SLOTS-1:0] op_mask_q;
  reg [OPS*WALK_W-1:0] op_walk_q;
  reg [OPS*TR_W-1:0] op_tr_q;
  reg [OPS*SLOT_W-1:0] op_slot_q;
  reg [OPS*EPOCH_W-1:0] op_epoch_q;
  reg [OPS-1:0] op_splinter_q;
  reg [OPS*WAYS*EN_W-1:0] op_row_q;
  reg [OPS*WAYS-1:0] op_add_q;
  reg [OPS-1:0] op_merge_q;
  reg [OPS-1:0] op_alloc_q;
  reg [OPS*WAY_W-1:0] op_way_q;
  reg cmp_vld_q;
  reg cmp_idx_q;

  // SRAM cycles taken from lookups in the last two cycles
  reg taken1_q;
  reg taken2_q;

  wire op_room;
  wire op_go;
  wire rd_go;
  wire wr_go;

  // candidates, fence op before fill before sweep
  wire [SET_W-1:0] fop_set = fnc_fop_page[SET_W-1:0];
  wire [SET_W-1:0] fill_set = ptw_fill_page[SET_W-1:0];
  wire [OPS-1:0] fop_lock;
  wire [OPS-1:0] fill_lock;
  wire [OPS-1:0] sop_lock;

  generate
    for (w = 0; w < OPS; w = w + 1) begin : g_lock
      assign fop_lock[w]  = op_busy_q[w] && op_set_q[w*SET_W+:SET_W] == fop_set;
      assign fill_lock[w] = op_busy_q[w] && op_set_q[w*SET_W+:SET_W] == fill_set;
      assign sop_lock[w]  = op_busy_q[w] && op_set_q[w*SET_W+:SET_W] == fnc_sop_set;
    end
  endgenerate

  // Fills and sweeps start no read from the cycle a fence operation is
  // offered until it has written, so it waits only for the operations already
  // in flight. This keeps the fence acknowledge within its limit.
  wire [OPS-1:0] fop_busy;
  wire fop_hold = fnc_fop_vld || |fop_busy;

  generate
    for (w = 0; w < OPS; w = w + 1) begin : g_fop_busy
      assign fop_busy[w] = op_busy_q[w] && op_kind_q[w*OP_W+:OP_W] == OP_AFENCE;
    end
  endgenerate

  wire fop_ok = fnc_fop_vld && !(|fop_lock);
  wire fill_ok = ptw_fill_vld && ptw_fill_size == SIZE_4K && !(|fill_lock) && !fop_hold;
  wire sop_ok = fnc_sop_vld && !(|sop_lock) && !fop_hold;
  wire new_ok = fop_ok || fill_ok || sop_ok;

  wire free_any = !(&op_busy_q);
  wire free_idx = op_busy_q[0];
  wire wrdy_any = |op_wrdy_q;
  wire wsel = op_wrdy_q[op_older_q] ? op_older_q : !op_older_q;

  assign op_room = arr_init_done && (!fe_req_present || (!taken1_q && !taken2_q));
  assign wr_go = op_room && wrdy_any;
  assign rd_go = op_room && !wrdy_any && free_any && new_ok;
  assign op_go = wr_go || rd_go;

  assign arr_lkp_rdy = arr_init_done && !op_go;
  assign arr_fop_rdy = rd_go && fop_ok;
  assign arr_fill_rdy = rd_go && !fop_ok && fill_ok;
  assign arr_sop_rdy = rd_go && !fop_ok && !fill_ok && sop_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken1_q <= 1'b1;
      taken2_q <= 1'b1;
    end else begin
      taken1_q <= !arr_lkp_rdy;
      taken2_q <= taken1_q;
    end
  end

  // new operation fields
  reg  [ OP_W-1:0] rd_kind;
  reg  [SET_W-1:0] rd_set;
  reg  [TAG_W-1:0] rd_tag;
  reg  [SLOTS-1:0] rd_mask;

  wire [SLOTS-1:0] fill_hot = {{(SLOTS - 1) {1'b0}}, 1'b1} << ptw_fill_slot;
  wire [SLOTS-1:0] fill_gmask = ctx_gmask_all[ptw_fill_slot*SLOTS+:SLOTS];

  always @* begin
    if (fop_ok) begin
      rd_kind = OP_AFENCE;
      rd_set  = fop_set;
      rd_tag  = fnc_fop_page[PAGE_W-1:SET_W];
      rd_mask = fnc_fop_mask;
    end else if (fill_ok) begin
      rd_kind = OP_FILL;
      rd_set  = fill_set;
      rd_tag  = ptw_fill_page[PAGE_W-1:SET_W];
      rd_mask = ptw_fill_glob ? (fill_gmask | fill_hot) : fill_hot;
    end else begin
      rd_kind = OP_SWEEP;
      rd_set  = fnc_sop_set;
      rd_tag  = {TAG_W{1'b0}};
      rd_mask = fnc_sop_mask;
    end
  end

  // compare stage inputs
  wire [OP_W-1:0] c_kind = op_kind_q[cmp_idx_q*OP_W+:OP_W];
  wire [SET_W-1:0] c_set = op_set_q[cmp_idx_q*SET_W+:SET_W];
  wire [TAG_W-1:0] c_tag = op_tag_q[cmp_idx_q*TAG_W+:TAG_W];
  wire [SLOTS-1:0] c_mask = op_mask_q[cmp_idx_q*SLOTS+:SLOTS];
  wire [TR_W-1:0] c_tr = op_tr_q[cmp_idx_q*TR_W+:TR_W];
  wire c_fill = c_kind == OP_FILL;
  wire c_fop = c_kind == OP_AFENCE;

  // compare stage results
  wire [WAYS*EN_W-1:0] c_row;
  wire [WAYS-1:0] c_add;
  wire c_merge;
  wire c_alloc;
  wire [WAY_W-1:0] c_way;

  // new entry of a fill, with the tag build's context ORed in
  reg [EN_W-1:0] c_word_tr;
  wire [EN_W-1:0] c_word_ctx;
  wire [EN_W-1:0] c_word = c_word_tr | c_word_ctx;

  // PLRU bits, one tree per set
  wire [SETS*PLRU_W-1:0] plru_all;
  wire [PLRU_W-1:0] c_plru = plru_all[c_set*PLRU_W+:PLRU_W];
  wire [WAY_W-1:0] c_plru_way = plru_victim(c_plru);

  // lookup compare
  wire [TAG_W-1:0] tag_l1 = fe_page_l1[PAGE_W-1:SET_W];
  wire [WAYS-1:0] way_hit_l1;
  wire [WAYS-1:0] way_first_l1 = way_hit_l1 & ~(way_hit_l1 - 1'b1);
  reg [EN_W-1:0] sel_l1;
  reg [TR_W-1:0] tr_l1;
  reg [WAY_W-1:0] way_l1;
  wire hit_l1 = fe_vld_l1 && fe_live_l1 && |way_hit_l1;

  integer k;

  always @* begin
    sel_l1 = {EN_W{1'b0}};
    way_l1 = {WAY_W{1'b0}};
    for (k = 0; k < WAYS; k = k + 1) begin
      if (way_first_l1[k]) begin
        sel_l1 = sel_l1 | ram_rdata[k*RAM_W+:EN_W];
        way_l1 = way_l1 | k[WAY_W-1:0];
      end
    end
  end

  generate
    if (HYP != 0) begin : g_hyp_fields
      always @* begin
        c_word_tr = {EN_W{1'b0}};
        c_word_tr[EN_TAG_LSB+:TAG_W] = c_tag;
        c_word_tr[EN_PPN_LSB+:PPN_W] = c_tr[TR_PPN_LSB+:PPN_W];
        c_word_tr[EN_P1_LSB+:P1_WIDTH] = c_tr[TR_P1_LSB+:P1_WIDTH];
        c_word_tr[EN_P2_LSB+:P2_WIDTH] = c_tr[TR_P2_LSB+:P2_WIDTH];
        c_word_tr[EN_SF_LSB+:SF_W] = c_tr[TR_SF_LSB+:SF_W];
      end

      always @* begin
        tr_l1 = {TR_W{1'b0}};
        tr_l1[TR_PPN_LSB+:PPN_W] = sel_l1[EN_PPN_LSB+:PPN_W];
        tr_l1[TR_P1_LSB+:P1_WIDTH] = sel_l1[EN_P1_LSB+:P1_WIDTH];
        tr_l1[TR_P2_LSB+:P2_WIDTH] = sel_l1[EN_P2_LSB+:P2_WIDTH];
        tr_l1[TR_SF_LSB+:SF_W] = sel_l1[EN_SF_LSB+:SF_W];
      end
    end else begin : g_no_hyp_fields
      // only the first-stage flag is stored
      always @* begin
        c_word_tr = {EN_W{1'b0}};
        c_word_tr[EN_TAG_LSB+:TAG_W] = c_tag;
        c_word_tr[EN_PPN_LSB+:PPN_W] = c_tr[TR_PPN_LSB+:PPN_W];
        c_word_tr[EN_P1_LSB+:P1_WIDTH] = c_tr[TR_P1_LSB+:P1_WIDTH];
        c_word_tr[EN_S1_BIT] = c_tr[TR_SF_LSB+SF_S1];
      end

      always @* begin
        tr_l1 = {TR_W{1'b0}};
        tr_l1[TR_PPN_LSB+:PPN_W] = sel_l1[EN_PPN_LSB+:PPN_W];
        tr_l1[TR_P1_LSB+:P1_WIDTH] = sel_l1[EN_P1_LSB+:P1_WIDTH];
        tr_l1[TR_SF_LSB+SF_S1] = sel_l1[EN_S1_BIT];
      end
    end
  endgenerate

  // compare, per build
  generate
    if (DEDUP != 0) begin : g_shr
      // A way that the fill's own removals leave without sharers counts as
      // empty for the victim, so a changed translation replaces its old entry.
      wire [WAYS-1:0] valid;
      wire [WAYS-1:0] tag_hit;
      wire [WAYS-1:0] same;
      wire [WAYS-1:0] free;
      wire [WAYS-1:0] same_first = same & ~(same - 1'b1);
      wire [WAYS-1:0] free_first = free & ~(free - 1'b1);
      wire [WAYS-1:0] plru_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << c_plru_way;
      wire [WAYS-1:0] victim = (|free) ? free_first : plru_hot;
      wire has_same = |same;
      wire [SLOTS-1:0] slot_hot_l1 = {{(SLOTS - 1) {1'b0}}, 1'b1} << fe_slot_l1;
      wire [EN_W-1:0] shr_field = {{(EN_W - SLOTS) {1'b0}}, {SLOTS{1'b1}}} << EN_SHR_LSB;

      for (w = 0; w < WAYS; w = w + 1) begin : g_way
        wire [EN_W-1:0] rd = ram_rdata[w*RAM_W+:EN_W];
        wire [SLOTS-1:0] shr = rd[EN_SHR_LSB+:SLOTS];
        wire strip = c_fill ? (tag_hit[w] && !same_first[w]) : (!c_fop || tag_hit[w]);
        wire [SLOTS-1:0] left = strip ? (shr & ~c_mask) : shr;
        wire [EN_W-1:0] kept = (rd & ~shr_field) | ({{(EN_W - SLOTS) {1'b0}}, left} << EN_SHR_LSB);

        assign valid[w] = |shr;
        assign tag_hit[w] = valid[w] && rd[EN_TAG_LSB+:TAG_W] == c_tag;
        assign same[w] = tag_hit[w] && rd[EN_W-1:EN_SF_LSB] == c_word[EN_W-1:EN_SF_LSB];
        assign free[w] = ~|left;
        assign c_row[w*EN_W+:EN_W] = (c_alloc && victim[w]) ? c_word : kept;
        assign c_add[w] = c_fill && (has_same ? same_first[w] : victim[w]);

        assign way_hit_l1[w] = rd[EN_TAG_LSB+:TAG_W] == tag_l1 && |(shr & slot_hot_l1);
      end

      assign c_merge = c_fill && has_same;
      assign c_alloc = c_fill && !has_same;
      assign c_way = way_index(victim);
      assign c_word_ctx = {EN_W{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */  // sharer entries need no context
      wire unused_tc = (^fe_tc_l1) ^ (^ctx_key_all);
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_tag
      wire [WAYS-1:0] valid;
      wire [WAYS-1:0] tag_hit;
      wire [WAYS-1:0] same_ctx;
      wire [WAYS-1:0] owner_hit;
      wire [WAYS-1:0] same_first = same_ctx & ~(same_ctx - 1'b1);
      wire [WAYS-1:0] empty_first = ~valid & ~((~valid) - 1'b1);
      wire [WAYS-1:0] plru_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << c_plru_way;
      wire [WAYS-1:0] victim = (|same_ctx) ? same_first : (|(~valid)) ? empty_first : plru_hot;
      wire [SLOT_W-1:0] c_slot = op_slot_q[cmp_idx_q*SLOT_W+:SLOT_W];
      wire [KEY_W-1:0] fill_key = ctx_key_all[ptw_fill_slot*KEY_W+:KEY_W];
      reg [TC_W-1:0] fill_tc;
      reg [OPS*TC_W-1:0] tc_q;
      reg [OPS-1:0] glob_q;
      wire [TC_W-1:0] c_tc = tc_q[cmp_idx_q*TC_W+:TC_W];
      wire c_glob = glob_q[cmp_idx_q];
      reg [EN_W-1:0] word_ctx;
      wire [EN_W-1:0] word_v;

      // fill context, taken from the slot key at acceptance
      always @* begin
        fill_tc = {TC_W{1'b0}};
        fill_tc[TC_V_BIT] = fill_key[KEY_V_BIT];
        fill_tc[TC_VMID_LSB+:VMID_W] = fill_key[KEY_VMID_LSB+:VMID_W];
        fill_tc[TC_ASID_LSB+:ASID_W] = fill_key[KEY_ASID_LSB+:ASID_W];
        fill_tc[TC_S1_BIT] = ptw_fill_tr[TR_SF_LSB+SF_S1];
      end

      always @(posedge clk) begin
        if (rd_go) begin
          tc_q[free_idx*TC_W+:TC_W] <= fill_tc;
          glob_q[free_idx] <= ptw_fill_glob;
        end
      end

      always @* begin
        word_ctx = {EN_W{1'b0}};
        word_ctx[EN_VALID_LSB] = 1'b1;
        word_ctx[EN_OWNER_LSB+:SLOT_W] = c_slot;
        word_ctx[EN_ASID_LSB+:ASID_W] = c_tc[TC_ASID_LSB+:ASID_W];
      end

      for (w = 0; w < WAYS; w = w + 1) begin : g_way
        wire [EN_W-1:0] rd = ram_rdata[w*RAM_W+:EN_W];
        wire [SLOT_W-1:0] owner = rd[EN_OWNER_LSB+:SLOT_W];
        wire [ASID_W-1:0] asid = rd[EN_ASID_LSB+:ASID_W];
        wire s1 = rd[EN_S1_BIT];
        wire glob = rd[EN_G_BIT];
        wire vm_ok_c;
        wire vm_ok_l1;
        wire own_c;
        wire own_l1;
        wire ctx_c;
        wire ctx_l1;
        wire clear;

        if (HYP != 0) begin : g_vm
          wire v = rd[EN_V_LSB];
          wire [VMID_W-1:0] vmid = rd[EN_VMID_LSB+:VMID_W];
          wire vmid_eq_c = vmid == c_tc[TC_VMID_LSB+:VMID_W];
          wire vmid_eq_l1 = vmid == fe_tc_l1[TC_VMID_LSB+:VMID_W];
          assign vm_ok_c  = v == c_tc[TC_V_BIT] && (!v || vmid_eq_c);
          assign vm_ok_l1 = v == fe_tc_l1[TC_V_BIT] && (!v || vmid_eq_l1);
        end else begin : g_no_vm
          assign vm_ok_c  = 1'b1;
          assign vm_ok_l1 = 1'b1;
        end

        // A non-global entry serves only the slot that filled it, because
        // contexts that differ only in root or mode share V, VMID and ASID.
        assign own_c = owner == c_slot && asid == c_tc[TC_ASID_LSB+:ASID_W];
        assign own_l1 = owner == fe_slot_l1 && asid == fe_tc_l1[TC_ASID_LSB+:ASID_W];
        assign ctx_c = vm_ok_c && s1 == c_tc[TC_S1_BIT] && (own_c || glob || c_glob);
        assign ctx_l1 = vm_ok_l1 && s1 == fe_tc_l1[TC_S1_BIT] && (own_l1 || glob);

        assign valid[w] = rd[EN_VALID_LSB];
        assign tag_hit[w] = valid[w] && rd[EN_TAG_LSB+:TAG_W] == c_tag;
        assign same_ctx[w] = tag_hit[w] && ctx_c;
        assign owner_hit[w] = c_mask[owner];
        assign clear = c_fill ? (same_ctx[w] && !victim[w]) :
            c_fop ? (tag_hit[w] && owner_hit[w]) : (valid[w] && owner_hit[w]);
        assign c_row[w*EN_W+:EN_W] = (c_fill && victim[w]) ? c_word :
            clear ? (rd & ~({{(EN_W - 1) {1'b0}}, 1'b1} << EN_VALID_LSB)) : rd;
        assign c_add[w] = 1'b0;

        assign way_hit_l1[w] = valid[w] && rd[EN_TAG_LSB+:TAG_W] == tag_l1 && ctx_l1 && live[owner];
      end

      if (HYP != 0) begin : g_word_vm
        assign word_v = ({{(EN_W - 1) {1'b0}}, c_tc[TC_V_BIT]} << EN_V_LSB) |
            ({{(EN_W - VMID_W) {1'b0}}, c_tc[TC_VMID_LSB+:VMID_W]} << EN_VMID_LSB);
      end else begin : g_word_no_vm
        assign word_v = {EN_W{1'b0}};
      end

      assign c_merge = 1'b0;
      assign c_alloc = c_fill;
      assign c_way = way_index(victim);
      assign c_word_ctx = word_ctx | word_v;
    end
  endgenerate

  // operation slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_busy_q  <= {OPS{1'b0}};
      op_wrdy_q  <= {OPS{1'b0}};
      op_older_q <= 1'b0;
      op_kind_q  <= {(OPS * OP_W) {1'b0}};
      op_set_q   <= {(OPS * SET_W) {1'b0}};
      cmp_vld_q  <= 1'b0;
      cmp_idx_q  <= 1'b0;
    end else begin
      cmp_vld_q <= rd_go;

      if (rd_go) begin
        op_busy_q[free_idx] <= 1'b1;
        op_older_q <= op_busy_q[!free_idx] ? !free_idx : free_idx;
        op_kind_q[free_idx*OP_W+:OP_W] <= rd_kind;
        op_set_q[free_idx*SET_W+:SET_W] <= rd_set;
        cmp_idx_q <= free_idx;
      end

      if (cmp_vld_q) begin
        op_wrdy_q[cmp_idx_q] <= 1'b1;
      end

      if (wr_go) begin
        op_busy_q[wsel] <= 1'b0;
        op_wrdy_q[wsel] <= 1'b0;
        op_older_q <= !wsel;
      end
    end
  end

  // operation data, qualified by op_busy_q
  always @(posedge clk) begin
    if (rd_go) begin
      op_tag_q[free_idx*TAG_W+:TAG_W] <= rd_tag;
      op_mask_q[free_idx*SLOTS+:SLOTS] <= rd_mask;
      op_walk_q[free_idx*WALK_W+:WALK_W] <= ptw_fill_walk;
      op_tr_q[free_idx*TR_W+:TR_W] <= ptw_fill_tr;
      op_slot_q[free_idx*SLOT_W+:SLOT_W] <= ptw_fill_slot;
      op_epoch_q[free_idx*EPOCH_W+:EPOCH_W] <= ptw_fill_epoch;
      op_splinter_q[free_idx] <= ptw_fill_splinter;
    end

    if (cmp_vld_q) begin
      op_row_q[cmp_idx_q*WAYS*EN_W+:WAYS*EN_W] <= c_row;
      op_add_q[cmp_idx_q*WAYS+:WAYS] <= c_add;
      op_merge_q[cmp_idx_q] <= c_merge;
      op_alloc_q[cmp_idx_q] <= c_alloc;
      op_way_q[cmp_idx_q*WAY_W+:WAY_W] <= c_way;
    end
  end

  // write stage
  wire [OP_W-1:0] w_kind = op_kind_q[wsel*OP_W+:OP_W];
  wire [SET_W-1:0] w_set = op_set_q[wsel*SET_W+:SET_W];
  wire [SLOTS-1:0] w_mask = op_mask_q[wsel*SLOTS+:SLOTS];
  wire [SLOT_W-1:0] w_slot = op_slot_q[wsel*SLOT_W+:SLOT_W];
  wire [EPOCH_W-1:0] w_epoch = op_epoch_q[wsel*EPOCH_W+:EPOCH_W];
  wire [WAYS*EN_W-1:0] w_row = op_row_q[wsel*WAYS*EN_W+:WAYS*EN_W];
  wire [WAYS-1:0] w_add = op_add_q[wsel*WAYS+:WAYS];
  wire w_fill = w_kind == OP_FILL;

  // A fill whose slot was retired or reallocated since its walk started, or
  // whose walk an address fence cancelled, is dropped here, and only slots
  // still LIVE are added as sharers.
  wire [WALK_W-1:0] w_walk = op_walk_q[wsel*WALK_W+:WALK_W];
  wire w_stale = w_epoch != ctx_epoch_all[w_slot*EPOCH_W+:EPOCH_W];
  wire w_drop = w_fill && (!live[w_slot] || w_stale || fe_walk_cancel[w_walk]);
  wire w_write = wr_go && !w_drop;
  wire [SLOTS-1:0] w_add_bits = w_mask & live;
  wire [EN_W-1:0] w_add_word;

  generate
    if (DEDUP != 0) begin : g_add_word
      assign w_add_word = {{(EN_W - SLOTS) {1'b0}}, w_add_bits} << EN_SHR_LSB;
    end else begin : g_no_add_word
      assign w_add_word = {EN_W{1'b0}};
    end

    for (w = 0; w < WAYS; w = w + 1) begin : g_wdata
      wire [EN_W-1:0] word = w_row[w*EN_W+:EN_W] | (w_add[w] ? w_add_word : {EN_W{1'b0}});
      assign ram_wdata[w*RAM_W+:RAM_W] = init_busy_q ? {RAM_W{1'b0}} :
          {{(RAM_W - EN_W) {1'b0}}, word};
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // the lookup needs only the set index in L0
  wire unused_vpn = ^fe_vpn_l0[VPN_W-1:SET_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_ce = init_busy_q || w_write || rd_go || fe_vld_l0;
  assign ram_we = init_busy_q || wr_go;
  assign ram_addr = init_busy_q ? init_set_q : wr_go ? w_set : rd_go ? rd_set :
      fe_vpn_l0[SET_W-1:0];

  // completions
  assign arr_fill_done = wr_go && w_fill;
  assign arr_fill_done_walk = w_walk;
  assign arr_ev_merge = w_write && w_fill && op_merge_q[wsel];
  assign arr_ev_alloc = w_write && w_fill && op_alloc_q[wsel];
  assign arr_splinter_set = (w_write && w_fill && op_splinter_q[wsel]) ? w_add_bits : {SLOTS{1'b0}};
  assign arr_fop_done = wr_go && w_kind == OP_AFENCE;
  assign arr_sop_done = wr_go && w_kind == OP_SWEEP;

  // lookup result
  reg hit_l2_q;
  reg [TR_W-1:0] tr_l2_q;
  reg [SET_W-1:0] set_l2_q;
  reg [WAY_W-1:0] way_l2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_l2_q <= 1'b0;
    end else begin
      hit_l2_q <= hit_l1;
    end
  end

  always @(posedge clk) begin
    if (fe_vld_l1) begin
      tr_l2_q  <= tr_l1;
      set_l2_q <= fe_page_l1[SET_W-1:0];
      way_l2_q <= way_l1;
    end
  end

  assign arr_hit_l2 = hit_l2_q;
  assign arr_tr_l2  = tr_l2_q;

  // PLRU update, an allocating fill wins over a hit on the same set
  wire fill_touch = w_write && w_fill && op_alloc_q[wsel];
  wire [SETS-1:0] fill_touch_set = {{(SETS - 1) {1'b0}}, fill_touch} << w_set;
  wire [SETS-1:0] hit_touch_set = {{(SETS - 1) {1'b0}}, hit_l2_q} << set_l2_q;
  wire [2*PLRU_W-1:0] fill_path = plru_path(op_way_q[wsel*WAY_W+:WAY_W]);
  wire [2*PLRU_W-1:0] hit_path = plru_path(way_l2_q);

  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_plru
      reg [PLRU_W-1:0] bits_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bits_q <= {PLRU_W{1'b0}};
        end else if (fill_touch_set[s]) begin
          bits_q <= (bits_q & ~fill_path[PLRU_W+:PLRU_W]) | fill_path[PLRU_W-1:0];
        end else if (hit_touch_set[s]) begin
          bits_q <= (bits_q & ~hit_path[PLRU_W+:PLRU_W]) | hit_path[PLRU_W-1:0];
        end
      end

      assign plru_all[s*PLRU_W+:PLRU_W] = bits_q;
    end
  endgenerate

  // Tree PLRU over WAYS leaves, node n has children 2n+1 and 2n+2. A node
  // bit of 0 sends the victim search left (toward way 0).
  function [WAY_W-1:0] plru_victim;
    input [PLRU_W-1:0] bits;
    integer lvl;
    integer node;
    begin
      plru_victim = {WAY_W{1'b0}};
      node = 0;
      for (lvl = 0; lvl < WAY_W; lvl = lvl + 1) begin
        plru_victim[WAY_W-1-lvl] = bits[node];
        node = 2 * node + 1 + bits[node];
      end
    end
  endfunction

  // {node mask, node value} that points every node on the way's path away
  function [2*PLRU_W-1:0] plru_path;
    input [WAY_W-1:0] way;
    integer lvl;
    integer node;
    reg [PLRU_W-1:0] mask;
    reg [PLRU_W-1:0] value;
    begin
      mask  = {PLRU_W{1'b0}};
      value = {PLRU_W{1'b0}};
      node  = 0;
      for (lvl = 0; lvl < WAY_W; lvl = lvl + 1) begin
        mask[node] = 1'b1;
        value[node] = !way[WAY_W-1-lvl];
        node = 2 * node + 1 + way[WAY_W-1-lvl];
      end
      plru_path = {mask, value};
    end
  endfunction

  function [WAY_W-1:0] way_index;
    input [WAYS-1:0] hot;
    integer i;
    begin
      way_index = {WAY_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        if (hot[i]) begin
          way_index = way_index | i[WAY_W-1:0];
        end
      end
    end
  endfunction

endmodule
