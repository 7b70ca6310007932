// Superpage array unit testbench

module tb_spa;

`include "vt_defs.vh"

  parameter int CYCLES = 40000;

  localparam int LVL_BITS = 9;
  localparam int SPN_W = PAGE_W - LVL_BITS;
  localparam int HOT_GIGS = 3;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic fe_vld_l1;
  logic [PAGE_W-1:0] fe_page_l1;
  logic [SLOT_W-1:0] fe_slot_l1;
  logic fe_live_l1;
  logic [TC_W-1:0] fe_tc_l1;
  wire spa_hit_l2;
  wire [SIZE_W-1:0] spa_size_l2;
  wire [TR_W-1:0] spa_tr_l2;
  logic [2*SLOTS-1:0] ctx_state_all;
  logic [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  logic [KEY_W*SLOTS-1:0] ctx_key_all;
  logic [SLOTS*SLOTS-1:0] ctx_gmask_all;
  logic [SLOTS-1:0] ctx_kill;
  logic ptw_fill_vld;
  logic [WALK_W-1:0] ptw_fill_walk;
  logic [PAGE_W-1:0] ptw_fill_page;
  logic [SIZE_W-1:0] ptw_fill_size;
  logic [TR_W-1:0] ptw_fill_tr;
  logic [SLOT_W-1:0] ptw_fill_slot;
  logic [EPOCH_W-1:0] ptw_fill_epoch;
  logic ptw_fill_glob;
  logic ptw_fill_splinter;
  wire spa_fill_rdy;
  wire spa_fill_done;
  wire [WALK_W-1:0] spa_fill_done_walk;
  wire spa_ev_merge;
  wire spa_ev_alloc;
  wire [SLOTS-1:0] spa_splinter_set;
  logic fnc_spc_vld;
  logic [PAGE_W-1:0] fnc_spc_page;
  logic [SLOTS-1:0] fnc_spc_mask;

  vt_spa #(
      .DEDUP(DEDUP),
      .HYP(HYP)
  ) dut (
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
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .fe_walk_cancel('0),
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

  // reference model, entry by entry

  typedef struct packed {
    logic v;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic s1;
  } ctx_t;

  typedef struct {
    logic [SPN_W-1:0] spn;
    logic big;
    logic [TR_W-1:0] tr;
    logic [SLOTS-1:0] shr;
    logic valid;
    logic [SLOT_W-1:0] owner;
    ctx_t ctx;
  } entry_t;

  entry_t model[SP_ENTRIES];
  int ptr;

  logic [1:0] slot_state[SLOTS];
  logic [EPOCH_W-1:0] slot_epoch[SLOTS];
  ctx_t slot_ctx[SLOTS];

  function automatic logic [SLOTS-1:0] live_mask();
    logic [SLOTS-1:0] m;
    for (int s = 0; s < SLOTS; s++) m[s] = slot_state[s] == SLOT_LIVE;
    return m;
  endfunction

  function automatic logic [SLOTS-1:0] gmask_row(int s);
    logic [SLOTS-1:0] m;
    for (int t = 0; t < SLOTS; t++) begin
      m[t] = slot_state[t] == SLOT_LIVE && slot_ctx[t].v == slot_ctx[s].v &&
          slot_ctx[t].vmid == slot_ctx[s].vmid && slot_ctx[t].s1;
    end
    return m;
  endfunction

  function automatic logic valid_of(entry_t e);
    return (DEDUP != 0) ? (e.shr != '0) : e.valid;
  endfunction

  // does the entry cover this 4 KiB page number
  function automatic logic covers(entry_t e, logic [PAGE_W-1:0] page);
    logic [SPN_W-1:0] spn = page[PAGE_W-1:LVL_BITS];
    return spn[SPN_W-1:LVL_BITS] == e.spn[SPN_W-1:LVL_BITS] &&
        (e.big || spn[LVL_BITS-1:0] == e.spn[LVL_BITS-1:0]);
  endfunction

  // Tag-build context match. A global request or entry matches every ASID,
  // any other entry only the slot that filled it.
  function automatic logic ctx_match(entry_t e, ctx_t c, int slot, logic req_glob);
    return e.ctx.s1 == c.s1 && e.ctx.v == c.v && (!c.v || e.ctx.vmid == c.vmid) &&
        ((e.owner == slot && e.ctx.asid == c.asid) || e.tr[TR_P1_LSB+P1_G] || req_glob);
  endfunction

  function automatic ctx_t random_ctx();
    ctx_t c;
    c.v = (HYP != 0) ? 1'($urandom_range(1)) : 1'b0;
    c.vmid = c.v ? VMID_W'($urandom_range(2, 1)) : '0;
    c.asid = ASID_W'($urandom_range(5));
    c.s1 = (HYP == 0) || ($urandom_range(9) != 0);
    return c;
  endfunction

  task automatic drive_slots();
    for (int s = 0; s < SLOTS; s++) begin
      logic [KEY_W-1:0] key;
      key = '0;
      key[KEY_V_BIT] = slot_ctx[s].v;
      key[KEY_VMID_LSB+:VMID_W] = slot_ctx[s].vmid;
      key[KEY_ASID_LSB+:ASID_W] = slot_ctx[s].asid;
      key[KEY_S1MODE_LSB+:MODE_W] = !slot_ctx[s].s1 ? MODE_BARE : s[0] ? MODE_SV48 : MODE_SV39;
      key[KEY_S1PPN_LSB+:PPN_W] = PPN_W'(s);
      ctx_state_all[2*s+:2] = slot_state[s];
      ctx_epoch_all[EPOCH_W*s+:EPOCH_W] = slot_epoch[s];
      ctx_key_all[KEY_W*s+:KEY_W] = key;
      ctx_gmask_all[SLOTS*s+:SLOTS] = gmask_row(s);
    end
  endtask

  // stimulus

  logic [PAGE_W-1-2*LVL_BITS:0] hot_gig[HOT_GIGS];

  // a 4 KiB page inside a few 1 GiB regions, in a few 2 MiB pieces
  function automatic logic [PAGE_W-1:0] random_page();
    return {hot_gig[$urandom_range(HOT_GIGS-1)], LVL_BITS'($urandom_range(3)),
            LVL_BITS'($urandom)};
  endfunction

  function automatic logic [TR_W-1:0] random_tr(logic [PAGE_W-1:0] page, logic big, ctx_t c,
                                                logic glob);
    logic [TR_W-1:0] tr = '0;
    logic [P1_WIDTH-1:0] p1 = ($urandom_range(1) != 0) ? 6'b100111 : 6'b000011;
    logic [PPN_W-1:0] ppn = PPN_W'({page[PAGE_W-1:LVL_BITS], LVL_BITS'(0)}) +
        PPN_W'($urandom_range(1) << (2 * LVL_BITS));
    if (big) ppn[2*LVL_BITS-1:0] = '0;
    p1[P1_G] = glob;
    tr[TR_PPN_LSB+:PPN_W] = ppn;
    if (c.s1) tr[TR_P1_LSB+:P1_WIDTH] = p1;
    if (c.v && HYP != 0) tr[TR_P2_LSB+:P2_WIDTH] = 4'b1111;
    tr[TR_SF_LSB+SF_S1] = c.s1;
    if (HYP != 0) tr[TR_SF_LSB+SF_S2] = c.v;
    return tr;
  endfunction

  function automatic int random_slot();
    int s = $urandom_range(SLOTS - 1);
    for (int i = 0; i < 4 && slot_state[s] != SLOT_LIVE; i++) s = $urandom_range(SLOTS - 1);
    return s;
  endfunction

  longint cycle;

  // Address fence as the fence engine runs it. In step 1 the page is
  // cleared, in step 2 the targets get a new epoch and a kill but stay LIVE.
  // A target walk that read the old PTE offers its fill in every step.
  int fence_step;
  logic [PAGE_W-1:0] fence_page;
  logic [SLOTS-1:0] fence_targets;
  logic fence_verify;

  task automatic stale_fill();
    int s;
    do s = $urandom_range(SLOTS - 1); while (!fence_targets[s]);
    ptw_fill_vld = 1'b1;
    ptw_fill_slot = SLOT_W'(s);
    ptw_fill_walk = WALK_W'($urandom_range(WALKS - 1));
    ptw_fill_page = fence_page;
    ptw_fill_size = ($urandom_range(1) != 0) ? SIZE_1G : SIZE_2M;
    ptw_fill_epoch = (fence_step >= 2) ? slot_epoch[s] - 1'b1 : slot_epoch[s];
    ptw_fill_glob = 1'b0;
    ptw_fill_splinter = $urandom_range(3) == 0;
    ptw_fill_tr = random_tr(ptw_fill_page, ptw_fill_size == SIZE_1G, slot_ctx[s], 1'b0);
  endtask

  task automatic fence_drive();
    fence_verify = fence_step >= 3;
    if (fence_step == 1) begin
      fnc_spc_vld  = 1'b1;
      fnc_spc_page = fence_page;
      fnc_spc_mask = fence_targets;
    end
    if (fence_step == 2) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (fence_targets[s]) slot_epoch[s] = slot_epoch[s] + 1'b1;
      end
      ctx_kill = fence_targets;
      drive_slots();
    end
    if (fence_step <= 3) stale_fill();
    fence_step = (fence_step == 4) ? 0 : fence_step + 1;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      fe_vld_l1 = 1'b0;
      ptw_fill_vld = 1'b0;
      fnc_spc_vld = 1'b0;
      ctx_kill = '0;
      fence_step = 0;
      fence_verify = 1'b0;
    end else begin
      int s;
      ctx_t c;

      // slot changes, with the kill pulse one cycle after a retirement
      ctx_kill = '0;
      if (fence_step == 0 && $urandom_range(30) == 0) begin
        s = $urandom_range(SLOTS - 1);
        if (slot_state[s] == SLOT_LIVE) begin
          slot_state[s] = SLOT_RETIRED;
          slot_epoch[s] = slot_epoch[s] + 1'b1;
          ctx_kill[s] = 1'b1;
        end else begin
          c = random_ctx();
          slot_ctx[s] = c;
          slot_state[s] = SLOT_LIVE;
        end
      end
      drive_slots();

      // lookup
      fe_vld_l1 = $urandom_range(1) != 0;
      fe_page_l1 = random_page();
      fe_slot_l1 = SLOT_W'(random_slot());
      fe_live_l1 = slot_state[fe_slot_l1] == SLOT_LIVE;
      fe_tc_l1 = slot_ctx[fe_slot_l1];

      // fill, about one cycle in three, some of them 4 KiB
      ptw_fill_vld = $urandom_range(2) == 0;
      s = random_slot();
      ptw_fill_slot = SLOT_W'(s);
      ptw_fill_walk = WALK_W'($urandom_range(WALKS - 1));
      ptw_fill_page = random_page();
      ptw_fill_size = ($urandom_range(9) == 0) ? SIZE_4K :
          ($urandom_range(2) == 0) ? SIZE_1G : SIZE_2M;
      ptw_fill_epoch = ($urandom_range(9) == 0) ? slot_epoch[s] - 1'b1 : slot_epoch[s];
      ptw_fill_glob = slot_ctx[s].s1 && $urandom_range(4) == 0;
      ptw_fill_splinter = $urandom_range(7) == 0;
      ptw_fill_tr = random_tr(ptw_fill_page, ptw_fill_size == SIZE_1G, slot_ctx[s], ptw_fill_glob);

      // address clear
      fnc_spc_vld = $urandom_range(40) == 0;
      fnc_spc_page = random_page();
      fnc_spc_mask = SLOTS'($urandom) & SLOTS'($urandom);

      // address fence, on a page that often holds an entry
      if (fence_step == 0 && $urandom_range(50) == 0) begin
        fence_targets = SLOTS'($urandom) & live_mask();
        if (fence_targets != '0) begin
          fence_page = ptw_fill_page;
          fence_step = 1;
        end
      end
      if (fence_step != 0) begin
        fnc_spc_vld = 1'b0;
        fence_drive();
      end else begin
        fence_verify = 1'b0;
      end
    end
  end

  // checks on the rising edge

  int errors = 0;
  logic exp_vld;
  logic exp_hit;
  logic exp_big;
  logic [TR_W-1:0] exp_tr;
  int n_lookups, n_hits, n_fills, n_merges, n_allocs, n_drops, n_overlaps, n_clears;
  int n_fences, n_kept, n_alias;

  task automatic error(string msg);
    errors++;
    if (errors <= 20) $display("%0d ERROR %s", cycle, msg);
  endtask

  task automatic lookup_expect();
    logic [SLOTS-1:0] live = live_mask();
    int hits = 0;
    exp_hit = 1'b0;
    exp_big = 1'b0;
    exp_tr  = '0;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      logic hit;
      if (DEDUP != 0) hit = model[i].shr[fe_slot_l1] && covers(model[i], fe_page_l1);
      else hit = model[i].valid && covers(model[i], fe_page_l1) &&
          ctx_match(model[i], fe_tc_l1, fe_slot_l1, 1'b0) && live[model[i].owner];
      if (DEDUP == 0 && model[i].valid && covers(model[i], fe_page_l1) &&
          live[model[i].owner] && model[i].owner != fe_slot_l1 && !model[i].tr[TR_P1_LSB+P1_G] &&
          ctx_match(model[i], fe_tc_l1, model[i].owner, 1'b0)) begin
        n_alias++;
      end
      if (hit && fe_live_l1) begin
        if (hits == 0) begin
          exp_hit = 1'b1;
          exp_big = model[i].big;
          exp_tr  = model[i].tr;
        end
        hits++;
      end
    end
    if (hits > 1) error("model holds two matches");
  endtask

  task automatic apply_fill(output logic merge, output logic alloc,
                            output logic [SLOTS-1:0] splinter);
    logic [SLOTS-1:0] live = live_mask();
    logic [SLOTS-1:0] mask = (SLOTS'(1) << ptw_fill_slot) |
        (ptw_fill_glob ? gmask_row(ptw_fill_slot) : '0);
    logic [SLOTS-1:0] add = mask & live;
    logic big = ptw_fill_size == SIZE_1G;
    logic [SPN_W-1:0] spn = ptw_fill_page[PAGE_W-1:LVL_BITS];
    logic [SP_ENTRIES-1:0] overlap;
    ctx_t c = slot_ctx[ptw_fill_slot];
    int same = -1;
    int victim = -1;
    entry_t fresh;
    merge = 1'b0;
    alloc = 1'b0;
    splinter = '0;
    if (big) spn[LVL_BITS-1:0] = '0;
    c.s1 = ptw_fill_tr[TR_SF_LSB+SF_S1];
    if (slot_state[ptw_fill_slot] != SLOT_LIVE || slot_epoch[ptw_fill_slot] != ptw_fill_epoch) begin
      n_drops++;
      return;
    end

    for (int i = 0; i < SP_ENTRIES; i++) begin
      overlap[i] = valid_of(model[i]) && spn[SPN_W-1:LVL_BITS] == model[i].spn[SPN_W-1:LVL_BITS] &&
          (big || model[i].big || spn[LVL_BITS-1:0] == model[i].spn[LVL_BITS-1:0]);
      if (overlap[i] && model[i].big != big) n_overlaps++;
    end

    fresh.spn = spn;
    fresh.big = big;
    fresh.tr = ptw_fill_tr;
    fresh.shr = add;
    fresh.valid = 1'b1;
    fresh.owner = ptw_fill_slot;
    fresh.ctx = c;

    // a fill that covers the page of an address clear in the same cycle is
    // not written
    if (fnc_spc_vld && covers(fresh, fnc_spc_page)) begin
      n_drops++;
      return;
    end

    if (DEDUP != 0) begin
      for (int i = 0; i < SP_ENTRIES; i++) begin
        if (overlap[i] && model[i].big == big && model[i].tr == ptw_fill_tr && same < 0) same = i;
      end
      for (int i = 0; i < SP_ENTRIES; i++) begin
        if (overlap[i] && i != same) model[i].shr &= ~mask;
      end
      if (same >= 0) begin
        model[same].shr |= add;
        merge = 1'b1;
      end else begin
        for (int i = SP_ENTRIES - 1; i >= 0; i--) if (model[i].shr == '0) victim = i;
        if (victim < 0) begin
          victim = ptr;
          ptr = (ptr + 1) % SP_ENTRIES;
        end
        model[victim] = fresh;
        alloc = 1'b1;
      end
    end else begin
      for (int i = SP_ENTRIES - 1; i >= 0; i--) begin
        if (overlap[i] && ctx_match(model[i], c, ptw_fill_slot, ptw_fill_glob)) victim = i;
      end
      for (int i = 0; i < SP_ENTRIES; i++) begin
        if (overlap[i] && ctx_match(model[i], c, ptw_fill_slot, ptw_fill_glob) && i != victim) begin
          model[i].valid = 1'b0;
        end
      end
      if (victim < 0) for (int i = SP_ENTRIES - 1; i >= 0; i--) if (!model[i].valid) victim = i;
      if (victim < 0) begin
        victim = ptr;
        ptr = (ptr + 1) % SP_ENTRIES;
      end
      model[victim] = fresh;
      alloc = 1'b1;
    end
    if (ptw_fill_splinter) splinter = add;
  endtask

  // Kills of retired slots and address clears win over a fill in the same
  // cycle. A LIVE slot keeps its entries through a kill.
  task automatic apply_clears();
    logic [SLOTS-1:0] live = live_mask();
    logic [SLOTS-1:0] retired_kill = ctx_kill & ~live;
    logic [SLOTS-1:0] live_kill = ctx_kill & live;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      logic hit = fnc_spc_vld && covers(model[i], fnc_spc_page);
      if (DEDUP != 0) begin
        model[i].shr &= ~retired_kill;
        if (hit) model[i].shr &= ~fnc_spc_mask;
        if ((model[i].shr & live_kill) != '0) n_kept++;
      end else begin
        if (retired_kill[model[i].owner] || (hit && fnc_spc_mask[model[i].owner])) begin
          model[i].valid = 1'b0;
        end
        if (model[i].valid && live_kill[model[i].owner]) n_kept++;
      end
    end
    if (fnc_spc_vld) n_clears++;
    if (live_kill != '0) n_fences++;
  endtask

  // DUT entries that serve a fence target
  logic [SP_ENTRIES-1:0] dut_target;

  if (DEDUP != 0) begin : g_target_shr
    always_comb begin
      for (int i = 0; i < SP_ENTRIES; i++) begin
        dut_target[i] = (dut.g_shr.ent_shr[i*SLOTS+:SLOTS] & fence_targets) != '0;
      end
    end
  end else begin : g_target_tag
    always_comb begin
      for (int i = 0; i < SP_ENTRIES; i++) begin
        dut_target[i] = fence_targets[dut.g_tag.owner_q[i*SLOT_W+:SLOT_W]];
      end
    end
  end

  // after a fence no target finds the fenced page in the DUT
  task automatic fence_check();
    logic [SPN_W-1:0] spn = fence_page[PAGE_W-1:LVL_BITS];
    for (int i = 0; i < SP_ENTRIES; i++) begin
      logic [SPN_W-1:0] page = dut.ent_page[i*SPN_W+:SPN_W];
      logic covered = dut.ent_valid[i] && spn[SPN_W-1:LVL_BITS] == page[SPN_W-1:LVL_BITS] &&
          (dut.ent_big[i] || spn[LVL_BITS-1:0] == page[LVL_BITS-1:0]);
      if (covered && dut_target[i]) error($sformatf("entry %0d still serves a target of the fence", i));
    end
  endtask

  // the DUT's entries against the model, in the cycle after each change
  task automatic compare_state();
    for (int i = 0; i < SP_ENTRIES; i++) begin
      logic v = valid_of(model[i]);
      logic dut_v = dut.ent_valid[i];
      if (dut_v !== v) error($sformatf("entry %0d valid %b, expected %b", i, dut_v, v));
      if (v && (dut.ent_page[i*SPN_W+:SPN_W] !== model[i].spn || dut.ent_big[i] !== model[i].big ||
                dut.ent_tr[i*TR_W+:TR_W] !== model[i].tr)) begin
        error($sformatf("entry %0d holds page %h big %b tr %h, expected %h %b %h", i,
                        dut.ent_page[i*SPN_W+:SPN_W], dut.ent_big[i], dut.ent_tr[i*TR_W+:TR_W],
                        model[i].spn, model[i].big, model[i].tr));
      end
    end
  endtask

  logic [SLOTS-1:0] model_shr_q[SP_ENTRIES];

  if (DEDUP != 0) begin : g_shr_cmp
    always @(posedge clk) begin
      if (rst_n && cycle > 2) begin
        for (int i = 0; i < SP_ENTRIES; i++) begin
          if (dut.g_shr.ent_shr[i*SLOTS+:SLOTS] !== model_shr_q[i]) begin
            error($sformatf("entry %0d sharers %h, expected %h", i,
                            dut.g_shr.ent_shr[i*SLOTS+:SLOTS], model_shr_q[i]));
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SP_ENTRIES; i++) begin
        model[i].shr = '0;
        model[i].valid = 1'b0;
        model_shr_q[i] <= '0;
      end
      ptr = 0;
      exp_vld = 1'b0;
    end else begin
      logic merge, alloc;
      logic [SLOTS-1:0] splinter;
      logic super_fill;

      compare_state();
      if (fence_verify) fence_check();

      if (exp_vld) begin
        if (spa_hit_l2 !== exp_hit || (exp_hit && (spa_tr_l2 !== exp_tr ||
            spa_size_l2 !== (exp_big ? SIZE_1G : SIZE_2M)))) begin
          error($sformatf("lookup hit %b tr %h size %0d, expected %b %h big %b", spa_hit_l2,
                          spa_tr_l2, spa_size_l2, exp_hit, exp_tr, exp_big));
        end
        n_hits += int'(exp_hit);
      end else if (spa_hit_l2) begin
        error("hit without a lookup");
      end
      exp_vld = fe_vld_l1;
      if (fe_vld_l1) begin
        lookup_expect();
        n_lookups++;
      end

      super_fill = ptw_fill_vld && ptw_fill_size != SIZE_4K;
      if (spa_fill_rdy !== super_fill || spa_fill_done !== super_fill) error("fill handshake");
      merge = 1'b0;
      alloc = 1'b0;
      splinter = '0;
      if (super_fill) begin
        n_fills++;
        apply_fill(merge, alloc, splinter);
        n_merges += int'(merge);
        n_allocs += int'(alloc);
        if (spa_fill_done_walk !== ptw_fill_walk) error("fill done with the wrong walk");
      end
      if (spa_ev_merge !== merge || spa_ev_alloc !== alloc || spa_splinter_set !== splinter) begin
        error($sformatf("fill events merge %b alloc %b splinter %h, expected %b %b %h",
                        spa_ev_merge, spa_ev_alloc, spa_splinter_set, merge, alloc, splinter));
      end
      apply_clears();
      for (int i = 0; i < SP_ENTRIES; i++) model_shr_q[i] <= model[i].shr;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    n_lookups = 0;
    n_hits = 0;
    n_fills = 0;
    n_merges = 0;
    n_allocs = 0;
    n_drops = 0;
    n_overlaps = 0;
    n_clears = 0;
    n_fences = 0;
    n_kept = 0;
    n_alias = 0;
    for (int i = 0; i < HOT_GIGS; i++) hot_gig[i] = $urandom;
    for (int s = 0; s < SLOTS; s++) begin
      slot_epoch[s] = EPOCH_W'($urandom);
      slot_ctx[s] = random_ctx();
      slot_state[s] = SLOT_LIVE;
    end
    ctx_kill = '0;
    drive_slots();
    fe_vld_l1 = 1'b0;
    ptw_fill_vld = 1'b0;
    fnc_spc_vld = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);

    $display("DEDUP=%0d HYP=%0d: %0d lookups, %0d hits, %0d fills (%0d merges, %0d allocations,",
             DEDUP, HYP, n_lookups, n_hits, n_fills, n_merges, n_allocs);
    $display("  %0d dropped, %0d size overlaps), %0d address clears", n_drops, n_overlaps,
             n_clears);
    $display("  %0d address fences, %0d entries kept by LIVE targets through the kill",
             n_fences, n_kept);
    if (DEDUP == 0) begin
      $display("  %0d lookups over an entry of another slot with the same context tags", n_alias);
    end
    if ((n_merges == 0 && DEDUP != 0) || n_overlaps == 0 || n_hits == 0 || n_drops == 0 ||
        n_fences == 0 || n_kept == 0 || (n_alias == 0 && DEDUP == 0)) begin
      $display("ERROR stimulus missed a case (merges, overlaps, hits, drops, fences or aliases)");
      errors++;
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
