// Main array unit testbench

module tb_arr;

`include "vt_defs.vh"

  parameter int CYCLES = 100000;
  parameter int RESET_AT = 43000;

  localparam int HOT_SETS = 6;
  localparam int HOT_TAGS = 12;
  localparam int MAX_WAIT = 2;
  localparam int OP_SRAM_CYCLES = 2;
  localparam int FOP_MAX = 11;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // lookup
  logic fe_req_present;
  logic fe_vld_l0;
  logic [VPN_W-1:0] fe_vpn_l0;
  wire arr_lkp_rdy;
  wire arr_init_done;
  logic fe_vld_l1;
  logic [PAGE_W-1:0] fe_page_l1;
  logic [SLOT_W-1:0] fe_slot_l1;
  logic fe_live_l1;
  logic [TC_W-1:0] fe_tc_l1;
  wire arr_hit_l2;
  wire [TR_W-1:0] arr_tr_l2;

  // slot state
  logic [2*SLOTS-1:0] ctx_state_all;
  logic [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  logic [KEY_W*SLOTS-1:0] ctx_key_all;
  logic [SLOTS*SLOTS-1:0] ctx_gmask_all;

  // fill
  logic ptw_fill_vld;
  logic [WALK_W-1:0] ptw_fill_walk;
  logic [PAGE_W-1:0] ptw_fill_page;
  logic [SIZE_W-1:0] ptw_fill_size;
  logic [TR_W-1:0] ptw_fill_tr;
  logic [SLOT_W-1:0] ptw_fill_slot;
  logic [EPOCH_W-1:0] ptw_fill_epoch;
  logic ptw_fill_glob;
  logic ptw_fill_splinter;
  wire arr_fill_rdy;
  wire arr_fill_done;
  wire [WALK_W-1:0] arr_fill_done_walk;
  wire arr_ev_merge;
  wire arr_ev_alloc;
  wire [SLOTS-1:0] arr_splinter_set;

  // fence and sweep operations
  logic fnc_fop_vld;
  logic [PAGE_W-1:0] fnc_fop_page;
  logic [SLOTS-1:0] fnc_fop_mask;
  wire arr_fop_rdy;
  wire arr_fop_done;
  logic fnc_sop_vld;
  logic [SET_W-1:0] fnc_sop_set;
  logic [SLOTS-1:0] fnc_sop_mask;
  wire arr_sop_rdy;
  wire arr_sop_done;

  vt_arr #(
      .DEDUP(DEDUP),
      .HYP(HYP)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_req_present(fe_req_present),
      .fe_vld_l0(fe_vld_l0),
      .fe_vpn_l0(fe_vpn_l0),
      .arr_lkp_rdy(arr_lkp_rdy),
      .arr_init_done(arr_init_done),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .fe_live_l1(fe_live_l1),
      .fe_tc_l1(fe_tc_l1),
      .arr_hit_l2(arr_hit_l2),
      .arr_tr_l2(arr_tr_l2),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_key_all(ctx_key_all),
      .ctx_gmask_all(ctx_gmask_all),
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
      .arr_fill_rdy(arr_fill_rdy),
      .arr_fill_done(arr_fill_done),
      .arr_fill_done_walk(arr_fill_done_walk),
      .arr_ev_merge(arr_ev_merge),
      .arr_ev_alloc(arr_ev_alloc),
      .arr_splinter_set(arr_splinter_set),
      .fnc_fop_vld(fnc_fop_vld),
      .fnc_fop_page(fnc_fop_page),
      .fnc_fop_mask(fnc_fop_mask),
      .arr_fop_rdy(arr_fop_rdy),
      .arr_fop_done(arr_fop_done),
      .fnc_sop_vld(fnc_sop_vld),
      .fnc_sop_set(fnc_sop_set),
      .fnc_sop_mask(fnc_sop_mask),
      .arr_sop_rdy(arr_sop_rdy),
      .arr_sop_done(arr_sop_done)
  );

  // reference model of the array, per set and way

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [TR_W-1:0] tr;
    logic [SLOTS-1:0] shr;
    logic valid;
    logic [SLOT_W-1:0] owner;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic v;
  } entry_t;

  typedef struct packed {
    logic v;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic s1;
  } ctx_t;

  typedef enum int {
    K_FILL,
    K_FOP,
    K_SOP
  } kind_t;

  typedef struct {
    kind_t kind;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [SLOTS-1:0] mask;
    logic [WALK_W-1:0] walk;
    logic [TR_W-1:0] tr;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic glob;
    logic splinter;
    ctx_t ctx;
    logic [PLRU_W-1:0] plru;
    longint accepted;
  } op_t;

  entry_t model[SETS][WAYS];
  logic [PLRU_W-1:0] plru[SETS];

  // A tree node bit of 0 sends the victim search toward way 0, and a touch
  // points every node on the way's path away from it.
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] bits);
    int node = 0;
    logic [WAY_W-1:0] way = '0;
    for (int lvl = 0; lvl < WAY_W; lvl++) begin
      way[WAY_W-1-lvl] = bits[node];
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits,
                                                   logic [WAY_W-1:0] way);
    int node = 0;
    for (int lvl = 0; lvl < WAY_W; lvl++) begin
      bits[node] = !way[WAY_W-1-lvl];
      node = 2 * node + 1 + int'(way[WAY_W-1-lvl]);
    end
    return bits;
  endfunction

  // stored form of a translation, without G-stage fields in the HYP=0 build
  function automatic logic [TR_W-1:0] stored_tr(logic [TR_W-1:0] tr);
    if (HYP == 0) begin
      tr[TR_P2_LSB+:P2_WIDTH] = '0;
      tr[TR_SF_LSB+SF_S2] = 1'b0;
    end
    return tr;
  endfunction

  function automatic logic [RAM_W-1:0] pack(entry_t e);
    logic [RAM_W-1:0] word = '0;
    word[EN_TAG_LSB+:TAG_W] = e.tag;
    word[EN_PPN_LSB+:PPN_W] = e.tr[TR_PPN_LSB+:PPN_W];
    word[EN_P1_LSB+:P1_WIDTH] = e.tr[TR_P1_LSB+:P1_WIDTH];
    if (HYP != 0) begin
      word[EN_P2_LSB+:P2_WIDTH] = e.tr[TR_P2_LSB+:P2_WIDTH];
      word[EN_SF_LSB+:SF_W] = e.tr[TR_SF_LSB+:SF_W];
    end else begin
      word[EN_SF_LSB] = e.tr[TR_SF_LSB+SF_S1];
    end
    if (DEDUP != 0) begin
      word[EN_SHR_LSB+:SLOTS] = e.shr;
    end else begin
      word[EN_VALID_LSB] = e.valid;
      word[EN_OWNER_LSB+:SLOT_W] = e.owner;
      word[EN_ASID_LSB+:ASID_W] = e.asid;
      if (HYP != 0) begin
        word[EN_VMID_LSB+:VMID_W] = e.vmid;
        word[EN_V_LSB] = e.v;
      end
    end
    return word;
  endfunction

  function automatic logic entry_valid(entry_t e);
    return (DEDUP != 0) ? (e.shr != '0) : e.valid;
  endfunction

  // Tag-build context match. A global request or entry matches every ASID,
  // any other entry only the slot that filled it.
  function automatic logic ctx_match(entry_t e, ctx_t c, int slot, logic req_glob);
    logic vm_ok = 1'b1;
    if (HYP != 0) vm_ok = e.v == c.v && (!c.v || e.vmid == c.vmid);
    return vm_ok && e.tr[TR_SF_LSB+SF_S1] == c.s1 &&
        ((e.owner == slot && e.asid == c.asid) || e.tr[TR_P1_LSB+P1_G] || req_glob);
  endfunction

  // slot table seen by the array

  logic [1:0] slot_state[SLOTS];
  logic [EPOCH_W-1:0] slot_epoch[SLOTS];
  ctx_t slot_ctx[SLOTS];

  function automatic logic [SLOTS-1:0] live_mask();
    logic [SLOTS-1:0] m;
    for (int s = 0; s < SLOTS; s++) m[s] = slot_state[s] == SLOT_LIVE;
    return m;
  endfunction

  function automatic logic [SLOTS-1:0] gmask_row(int s);
    logic [SLOTS-1:0] m = '0;
    for (int t = 0; t < SLOTS; t++) begin
      m[t] = slot_state[t] == SLOT_LIVE && slot_ctx[t].v == slot_ctx[s].v &&
          slot_ctx[t].vmid == slot_ctx[s].vmid && slot_ctx[t].s1;
    end
    return m;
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
      logic [KEY_W-1:0] key = '0;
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

  // retire, sweep, free and reallocate slots at random
  task automatic step_slots();
    int s = $urandom_range(SLOTS - 1);
    case (slot_state[s])
      SLOT_LIVE: begin
        if ($urandom_range(3) == 0) begin
          slot_state[s] = SLOT_RETIRED;
          slot_epoch[s] = slot_epoch[s] + 1'b1;
        end
      end
      SLOT_RETIRED: slot_state[s] = SLOT_SWEEPING;
      SLOT_SWEEPING: slot_state[s] = SLOT_FREE;
      default: begin
        slot_ctx[s]   = random_ctx();
        slot_state[s] = SLOT_LIVE;
      end
    endcase
    if ($urandom_range(7) == 0) slot_epoch[s] = slot_epoch[s] + 1'b1;
  endtask

  // stimulus pools

  logic [SET_W-1:0] hot_set[HOT_SETS];
  logic [TAG_W-1:0] hot_tag[HOT_TAGS];

  function automatic logic [PAGE_W-1:0] random_page();
    return {hot_tag[$urandom_range(HOT_TAGS-1)], hot_set[$urandom_range(HOT_SETS-1)]};
  endfunction

  // Two frames and two permission sets per page give identical and
  // conflicting translations between slots.
  function automatic logic [TR_W-1:0] random_tr(logic [PAGE_W-1:0] page, ctx_t c, logic glob);
    logic [TR_W-1:0] tr = '0;
    logic [P1_WIDTH-1:0] p1;
    tr[TR_PPN_LSB+:PPN_W] = PPN_W'({page, 2'($urandom_range(3) == 0)});
    p1 = ($urandom_range(3) != 0) ? 6'b100111 : 6'b000011;
    p1[P1_G] = glob;
    if (c.s1) tr[TR_P1_LSB+:P1_WIDTH] = p1;
    if (c.v) tr[TR_P2_LSB+:P2_WIDTH] = ($urandom_range(3) != 0) ? 4'b1111 : 4'b0101;
    tr[TR_SF_LSB+SF_S1] = c.s1;
    tr[TR_SF_LSB+SF_S2] = c.v;
    return stored_tr(tr);
  endfunction

  // drivers (change inputs on the falling edge)

  logic present[PORTS];
  longint present_since[PORTS];
  logic [PAGE_W-1:0] port_page[PORTS];
  logic [SLOT_W-1:0] port_slot[PORTS];
  logic rr;
  int port_sel;
  logic [PAGE_W-1:0] page_l0;
  logic [SLOT_W-1:0] slot_l0;

  assign port_sel = (present[0] && present[1]) ? int'(rr) : (present[1] ? 1 : 0);
  assign fe_req_present = present[0] || present[1];
  assign fe_vld_l0 = fe_req_present && arr_lkp_rdy;
  assign page_l0 = port_page[port_sel];
  assign slot_l0 = port_slot[port_sel];
  assign fe_vpn_l0 = VPN_W'(page_l0);

  // set by the checking side on the rising edge, consumed here
  logic acc_port_vld;
  int acc_port;
  logic fill_taken;
  logic fop_taken;
  logic sop_taken;
  logic fop_open;

  longint cycle;
  int phase;
  int present_pct;
  logic [SET_W-1:0] sweep_next;
  logic [SET_W-1:0] last_fill_set;
  int fill_age;

  // mostly a LIVE slot, sometimes any
  function automatic int random_slot();
    int s = $urandom_range(SLOTS - 1);
    for (int i = 0; i < 4 && slot_state[s] != SLOT_LIVE; i++) s = $urandom_range(SLOTS - 1);
    return s;
  endfunction

  // recent fills, so that lookups find something
  logic [PAGE_W-1:0] recent_page[8];
  logic [SLOT_W-1:0] recent_slot[8];

  task automatic new_fill();
    int s = random_slot();
    int r = $urandom_range(7);
    logic [PAGE_W-1:0] page = random_page();
    logic glob;
    if ($urandom_range(2) == 0) page[SET_W-1:0] = last_fill_set;
    glob = slot_ctx[s].s1 && $urandom_range(4) == 0;
    ptw_fill_vld = 1'b1;
    ptw_fill_walk = WALK_W'($urandom_range(WALKS - 1));
    ptw_fill_page = page;
    ptw_fill_size = ($urandom_range(19) == 0) ? SIZE_2M : SIZE_4K;
    ptw_fill_slot = SLOT_W'(s);
    ptw_fill_epoch = ($urandom_range(9) == 0) ? slot_epoch[s] - 1'b1 : slot_epoch[s];
    ptw_fill_glob = glob;
    ptw_fill_splinter = $urandom_range(7) == 0;
    ptw_fill_tr = random_tr(page, slot_ctx[s], glob);
    last_fill_set = page[SET_W-1:0];
    fill_age = 0;
    recent_page[r] = page;
    recent_slot[r] = SLOT_W'(s);
  endtask

  task automatic drive_reset_idle();
    present[0] = 1'b0;
    present[1] = 1'b0;
    ptw_fill_vld = 1'b0;
    fnc_fop_vld = 1'b0;
    fnc_sop_vld = 1'b0;
  endtask

  logic draining;

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_reset_idle();
    end else begin
      // slot table
      if ($urandom_range(40) == 0) step_slots();
      drive_slots();

      // lookup ports
      if (acc_port_vld) begin
        present[acc_port] = 1'b0;
        rr = (acc_port == 0);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (!present[p] && !draining && arr_init_done && $urandom_range(99) < present_pct) begin
          present[p] = 1'b1;
          present_since[p] = cycle;
          if ($urandom_range(1) == 0) begin
            int r;
            r = $urandom_range(7);
            port_page[p] = recent_page[r];
            port_slot[p] = ($urandom_range(3) == 0) ? SLOT_W'(random_slot()) : recent_slot[r];
          end else begin
            port_page[p] = random_page();
            port_slot[p] = SLOT_W'(random_slot());
          end
        end
      end

      // fills are held until taken, and a superpage fill leaves after a cycle
      fill_age = fill_age + 1;
      if (fill_taken || (ptw_fill_vld && ptw_fill_size != SIZE_4K && fill_age > 1)) begin
        ptw_fill_vld = 1'b0;
      end
      if (!ptw_fill_vld && !draining && $urandom_range(3) == 0) new_fill();

      // address fences, one at a time after the init pass, often on the set
      // of the last fill so that they wait for its lock
      if (fop_taken) fnc_fop_vld = 1'b0;
      if (!fnc_fop_vld && !fop_open && !draining && arr_init_done && $urandom_range(60) == 0) begin
        fnc_fop_vld  = 1'b1;
        fnc_fop_page = random_page();
        if ($urandom_range(1) == 0) fnc_fop_page[SET_W-1:0] = last_fill_set;
        fnc_fop_mask = SLOTS'($urandom) & SLOTS'($urandom);
      end

      // sweeps, back to back in the sweep phase
      if (sop_taken) fnc_sop_vld = 1'b0;
      if (!fnc_sop_vld && !draining && (phase == 3 || $urandom_range(30) == 0)) begin
        fnc_sop_vld = 1'b1;
        if (phase == 3) begin
          fnc_sop_set = sweep_next;
          sweep_next  = sweep_next + 1'b1;
        end else begin
          fnc_sop_set = ($urandom_range(1) != 0) ? hot_set[$urandom_range(HOT_SETS-1)] :
              SET_W'($urandom);
        end
        fnc_sop_mask = '0;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_state[s] == SLOT_SWEEPING || $urandom_range(15) == 0) fnc_sop_mask[s] = 1'b1;
        end
      end
    end
  end

  // L1 copies of the accepted lookup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_vld_l1 <= 1'b0;
    end else begin
      fe_vld_l1  <= fe_vld_l0;
      fe_page_l1 <= page_l0;
      fe_slot_l1 <= slot_l0;
      fe_live_l1 <= slot_state[slot_l0] == SLOT_LIVE && $urandom_range(19) != 0;
      fe_tc_l1   <= slot_ctx[slot_l0];
    end
  end

  // checking side (samples on the rising edge)

  int errors = 0;
  op_t ops[$];
  logic exp_vld;
  logic exp_hit;
  logic [TR_W-1:0] exp_tr;
  logic [SET_W-1:0] exp_set;
  logic [WAY_W-1:0] exp_way;
  logic cmp_pending;

  // counters
  int n_lookups, n_hits, n_fills, n_merges, n_allocs, n_evicts, n_drops, n_fops, n_sops;
  int n_refused, n_held, max_wait, n_phase3_cycles, n_phase3_ops;
  int n_back_to_back, n_global, n_conflicts, n_alias;
  int max_fop_wait, n_fop_held;
  longint fop_since;
  longint last_fill_accept;
  logic [SET_W-1:0] last_accept_set;
  int init_cycles;

  // row compare against the RAMs, one cycle after the model changed
  logic row_chk_vld;
  logic [SET_W-1:0] row_chk_set;
  logic [RAM_W-1:0] row_exp[WAYS];
  int row_errors[WAYS];

  for (genvar w = 0; w < WAYS; w++) begin : g_peek
    initial row_errors[w] = 0;
    always @(posedge clk) begin
      if (rst_n && row_chk_vld && dut.g_ram[w].u_ram.mem[row_chk_set] !== row_exp[w]) begin
        $display("%0d ERROR ram set %0d way %0d: %h, expected %h", cycle, row_chk_set, w,
                 dut.g_ram[w].u_ram.mem[row_chk_set], row_exp[w]);
        row_errors[w]++;
      end
    end
  end

  task automatic error(string msg);
    errors++;
    if (errors <= 20) $display("%0d ERROR %s", cycle, msg);
  endtask

  task automatic model_reset();
    for (int s = 0; s < SETS; s++) begin
      plru[s] = '0;
      for (int w = 0; w < WAYS; w++) model[s][w] = '0;
    end
    ops.delete();
    exp_vld = 1'b0;
    cmp_pending = 1'b0;
  endtask

  // expected lookup result from the rows read in L0
  task automatic lookup_expect();
    logic [SET_W-1:0] set = fe_page_l1[SET_W-1:0];
    logic [TAG_W-1:0] tag = fe_page_l1[PAGE_W-1:SET_W];
    logic [SLOTS-1:0] live = live_mask();
    int hits = 0;
    exp_hit = 1'b0;
    exp_tr  = '0;
    exp_set = set;
    exp_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      entry_t e = model[set][w];
      logic hit;
      if (DEDUP != 0) hit = e.shr[fe_slot_l1] && e.tag == tag;
      else hit = e.valid && e.tag == tag && ctx_match(e, fe_tc_l1, fe_slot_l1, 1'b0) &&
          live[e.owner];
      if (DEDUP == 0 && e.valid && e.tag == tag && live[e.owner] && e.owner != fe_slot_l1 &&
          !e.tr[TR_P1_LSB+P1_G] && ctx_match(e, fe_tc_l1, e.owner, 1'b0)) begin
        n_alias++;
      end
      if (hit && fe_live_l1) begin
        if (hits == 0) begin
          exp_hit = 1'b1;
          exp_tr  = e.tr;
          exp_way = WAY_W'(w);
        end
        hits++;
      end
    end
    if (hits > 1) error($sformatf("model holds %0d matches for page %h slot %0d", hits,
                                  fe_page_l1, fe_slot_l1));
    exp_vld = 1'b1;
  endtask

  // Fills, fences and sweeps take effect in their write cycle. The set lock
  // keeps the row unchanged between the operation's read and its write, so
  // applying the operation to the current row gives what the write holds.
  logic fill_touch;
  logic [SET_W-1:0] fill_touch_set;
  logic [WAY_W-1:0] fill_touch_way;

  task automatic apply_fill(op_t op, output logic merge, output logic alloc,
                            output logic [SLOTS-1:0] splinter);
    logic [SLOTS-1:0] live = live_mask();
    logic [SLOTS-1:0] add = op.mask & live;
    int same = -1;
    int victim = -1;
    logic [WAYS-1:0] match = '0;
    merge = 1'b0;
    alloc = 1'b0;
    splinter = '0;
    if (slot_state[op.slot] != SLOT_LIVE || slot_epoch[op.slot] != op.epoch) begin
      n_drops++;
      return;
    end

    if (DEDUP != 0) begin
      for (int w = 0; w < WAYS; w++) begin
        entry_t e = model[op.set][w];
        match[w] = e.shr != '0 && e.tag == op.tag;
        if (match[w] && e.tr == op.tr && same < 0) same = w;
      end
      for (int w = 0; w < WAYS; w++) begin
        if (match[w] && w != same) begin
          if ((model[op.set][w].shr & op.mask) != '0) n_conflicts++;
          model[op.set][w].shr &= ~op.mask;
        end
      end
      if (same >= 0) begin
        model[op.set][same].shr |= add;
        merge = 1'b1;
      end else begin
        for (int w = WAYS - 1; w >= 0; w--) if (model[op.set][w].shr == '0) victim = w;
        if (victim < 0) begin
          victim = int'(plru_victim(op.plru));
          n_evicts++;
        end
        model[op.set][victim] = '0;
        model[op.set][victim].tag = op.tag;
        model[op.set][victim].tr = op.tr;
        model[op.set][victim].shr = add;
        alloc = 1'b1;
      end
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        entry_t e = model[op.set][w];
        match[w] = e.valid && e.tag == op.tag && ctx_match(e, op.ctx, op.slot, op.glob);
      end
      for (int w = WAYS - 1; w >= 0; w--) if (match[w]) victim = w;
      if (victim < 0) for (int w = WAYS - 1; w >= 0; w--) if (!model[op.set][w].valid) victim = w;
      if (victim < 0) begin
        victim = int'(plru_victim(op.plru));
        n_evicts++;
      end
      for (int w = 0; w < WAYS; w++) begin
        if (match[w] && w != victim) begin
          model[op.set][w].valid = 1'b0;
          n_conflicts++;
        end
      end
      model[op.set][victim] = '0;
      model[op.set][victim].tag = op.tag;
      model[op.set][victim].tr = op.tr;
      model[op.set][victim].valid = 1'b1;
      model[op.set][victim].owner = op.slot;
      model[op.set][victim].asid = op.ctx.asid;
      if (HYP != 0) begin
        model[op.set][victim].vmid = op.ctx.vmid;
        model[op.set][victim].v = op.ctx.v;
      end
      alloc = 1'b1;
    end

    if ($countones(add) > 1) n_global++;
    if (alloc) begin
      fill_touch = 1'b1;
      fill_touch_set = op.set;
      fill_touch_way = WAY_W'(victim);
    end
    if (op.splinter) splinter = add;
  endtask

  task automatic apply_clear(op_t op);
    for (int w = 0; w < WAYS; w++) begin
      entry_t e = model[op.set][w];
      logic tag_ok = op.kind == K_SOP || e.tag == op.tag;
      if (DEDUP != 0) begin
        if (tag_ok) model[op.set][w].shr = e.shr & ~op.mask;
      end else if (e.valid && tag_ok && op.mask[e.owner]) begin
        model[op.set][w].valid = 1'b0;
      end
    end
  endtask

  function automatic op_t blank_op();
    op_t op;
    op.kind = K_SOP;
    op.set = '0;
    op.tag = '0;
    op.mask = '0;
    op.walk = '0;
    op.tr = '0;
    op.slot = '0;
    op.epoch = '0;
    op.glob = 1'b0;
    op.splinter = 1'b0;
    op.ctx = '0;
    op.plru = '0;
    op.accepted = 0;
    return op;
  endfunction

  task automatic schedule_row_check(logic [SET_W-1:0] set);
    row_chk_vld <= 1'b1;
    row_chk_set <= set;
    for (int w = 0; w < WAYS; w++) row_exp[w] <= pack(model[set][w]);
  endtask

  logic [2:0] lkp_rdy_hist;
  int sweep_check_set;
  logic was_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      fop_open = 1'b0;
      acc_port_vld <= 1'b0;
      fill_taken <= 1'b0;
      fop_taken <= 1'b0;
      sop_taken <= 1'b0;
      row_chk_vld <= 1'b0;
      lkp_rdy_hist <= 3'b000;
      init_cycles = 0;
      was_reset = 1'b1;
    end else begin
      logic did_write;
      logic [SET_W-1:0] write_set;
      logic hit_touch;
      logic [SET_W-1:0] hit_set;
      logic [WAY_W-1:0] hit_way;
      kind_t kind;
      int waited;
      op_t op;
      did_write = 1'b0;
      write_set = '0;
      hit_touch = 1'b0;
      hit_set = '0;
      hit_way = '0;
      fill_touch = 1'b0;
      row_chk_vld <= 1'b0;

      // init pass
      if (!arr_init_done) begin
        init_cycles++;
        if (arr_lkp_rdy || arr_fill_rdy || arr_fop_rdy || arr_sop_rdy) begin
          error("ready during the init pass");
        end
      end else if (was_reset) begin
        was_reset = 1'b0;
        if (init_cycles != SETS) error($sformatf("init pass took %0d cycles", init_cycles));
      end

      // L2 result of the lookup that was in L1 last cycle
      if (exp_vld) begin
        if (arr_hit_l2 !== exp_hit || (exp_hit && arr_tr_l2 !== exp_tr)) begin
          error($sformatf("lookup set %0d: hit %b tr %h, expected hit %b tr %h", exp_set,
                          arr_hit_l2, arr_tr_l2, exp_hit, exp_tr));
        end
        n_hits += int'(exp_hit);
        hit_touch = exp_hit;
        hit_set = exp_set;
        hit_way = exp_way;
        exp_vld = 1'b0;
      end else if (arr_hit_l2) begin
        error("hit without a lookup");
      end

      // a fill victim uses the PLRU bits of its compare cycle
      if (cmp_pending) begin
        ops[ops.size()-1].plru = plru[ops[ops.size()-1].set];
        cmp_pending = 1'b0;
      end

      // expectation for the lookup in L1
      if (fe_vld_l1) begin
        lookup_expect();
        n_lookups++;
      end

      // fence operation from its offer to its write
      if (fnc_fop_vld && !fop_open) begin
        fop_open  = 1'b1;
        fop_since = cycle;
      end

      // operations accepted this cycle
      if (int'(arr_fill_rdy) + int'(arr_fop_rdy) + int'(arr_sop_rdy) > 1) begin
        error("two operations accepted in one cycle");
      end
      if ((arr_fill_rdy || arr_sop_rdy) && fop_open) begin
        error("fill or sweep accepted while a fence operation is offered or in flight");
      end
      if (fop_open && (ptw_fill_vld && ptw_fill_size == SIZE_4K || fnc_sop_vld)) n_fop_held++;
      if (arr_fill_rdy && (!ptw_fill_vld || ptw_fill_size != SIZE_4K)) error("bad fill accept");
      if (ptw_fill_vld && ptw_fill_size != SIZE_4K) n_refused++;
      if (arr_fill_rdy || arr_fop_rdy || arr_sop_rdy) begin
        op = blank_op();
        op.accepted = cycle;
        if (arr_fill_rdy) begin
          op.kind = K_FILL;
          op.set = ptw_fill_page[SET_W-1:0];
          op.tag = ptw_fill_page[PAGE_W-1:SET_W];
          op.mask = (SLOTS'(1) << ptw_fill_slot) | (ptw_fill_glob ? gmask_row(ptw_fill_slot) : '0);
          op.walk = ptw_fill_walk;
          op.tr = ptw_fill_tr;
          op.slot = ptw_fill_slot;
          op.epoch = ptw_fill_epoch;
          op.glob = ptw_fill_glob;
          op.splinter = ptw_fill_splinter;
          op.ctx = slot_ctx[ptw_fill_slot];
          op.ctx.s1 = ptw_fill_tr[TR_SF_LSB+SF_S1];
          if (cycle - last_fill_accept <= 6 && last_accept_set == op.set) n_back_to_back++;
          last_fill_accept = cycle;
          last_accept_set  = op.set;
        end else if (arr_fop_rdy) begin
          if (!fnc_fop_vld) error("fence op accepted without valid");
          op.kind = K_FOP;
          op.set  = fnc_fop_page[SET_W-1:0];
          op.tag  = fnc_fop_page[PAGE_W-1:SET_W];
          op.mask = fnc_fop_mask;
        end else begin
          if (!fnc_sop_vld) error("sweep accepted without valid");
          op.kind = K_SOP;
          op.set  = fnc_sop_set;
          op.mask = fnc_sop_mask;
        end
        ops.push_back(op);
        cmp_pending = 1'b1;
      end
      fill_taken <= arr_fill_rdy;
      fop_taken  <= arr_fop_rdy;
      sop_taken  <= arr_sop_rdy;

      // writes, in acceptance order
      if (int'(arr_fill_done) + int'(arr_fop_done) + int'(arr_sop_done) > 1) begin
        error("two operations written in one cycle");
      end
      if (arr_fill_done || arr_fop_done || arr_sop_done) begin
        kind = arr_fill_done ? K_FILL : arr_fop_done ? K_FOP : K_SOP;
        if (ops.size() == 0 || ops[0].kind != kind) begin
          error($sformatf("write of kind %0d does not match the oldest operation", kind));
          if (ops.size() != 0) void'(ops.pop_front());
        end else begin
          op = ops.pop_front();
          if (op.accepted + OP_SRAM_CYCLES > cycle) error("operation written too early");
          did_write = 1'b1;
          write_set = op.set;
          if (phase == 3) n_phase3_ops++;
          if (kind == K_FILL) begin
            logic merge, alloc;
            logic [SLOTS-1:0] splinter;
            n_fills++;
            apply_fill(op, merge, alloc, splinter);
            n_merges += int'(merge);
            n_allocs += int'(alloc);
            if (arr_fill_done_walk !== op.walk) error("fill done with the wrong walk");
            if (arr_ev_merge !== merge || arr_ev_alloc !== alloc || arr_splinter_set !== splinter)
              error($sformatf("fill events merge %b alloc %b splinter %h, expected %b %b %h",
                              arr_ev_merge, arr_ev_alloc, arr_splinter_set, merge, alloc,
                              splinter));
          end else begin
            if (kind == K_FOP) begin
              n_fops++;
              if (int'(cycle - fop_since) > max_fop_wait) max_fop_wait = int'(cycle - fop_since);
              if (cycle - fop_since > FOP_MAX) begin
                error($sformatf("fence operation written %0d cycles after its offer",
                                cycle - fop_since));
              end
              fop_open = 1'b0;
            end else begin
              n_sops++;
            end
            apply_clear(op);
          end
        end
      end else if (arr_ev_merge || arr_ev_alloc || arr_splinter_set != '0) begin
        error("fill event without a fill write");
      end
      if (did_write) schedule_row_check(write_set);
      if (draining && !did_write && ops.size() == 0 && sweep_check_set < SETS) begin
        schedule_row_check(SET_W'(sweep_check_set));
        sweep_check_set++;
      end

      // PLRU update, an allocating fill wins over a hit on the same set
      if (fill_touch) plru[fill_touch_set] = plru_touch(plru[fill_touch_set], fill_touch_way);
      if (hit_touch && !(fill_touch && fill_touch_set == hit_set)) begin
        plru[hit_set] = plru_touch(plru[hit_set], hit_way);
      end

      // lookup acceptance and its wait
      acc_port_vld <= fe_vld_l0;
      acc_port <= port_sel;
      if (fe_vld_l0) begin
        waited = int'(cycle - present_since[port_sel]);
        if (waited > max_wait) max_wait = waited;
        if (waited > MAX_WAIT) error($sformatf("lookup waited %0d cycles", waited));
      end

      // SRAM sharing, one operation cycle in three while a request waits,
      // and no operation cycle without an operation to run
      if (arr_init_done && !arr_lkp_rdy) begin
        if (fe_req_present && lkp_rdy_hist[1:0] != 2'b11) error("1-in-3 rule broken");
        if (ops.size() == 0 && !did_write && !arr_fill_rdy && !arr_fop_rdy && !arr_sop_rdy) begin
          error("lookup refused with no operation to run");
        end
        if (fe_req_present) n_held++;
      end
      lkp_rdy_hist <= {lkp_rdy_hist[1:0], arr_lkp_rdy};
      if (phase == 3) n_phase3_cycles++;
    end
  end

  // test sequence

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int total_errors;
    cycle = 0;
    phase = 2;
    present_pct = 30;
    draining = 1'b0;
    sweep_next = '0;
    sweep_check_set = SETS;
    rr = 1'b0;
    fill_age = 0;
    last_fill_set = '0;
    acc_port_vld = 1'b0;
    fill_taken = 1'b0;
    fop_taken = 1'b0;
    sop_taken = 1'b0;
    present[0] = 1'b0;
    present[1] = 1'b0;
    present_since[0] = 0;
    present_since[1] = 0;
    port_page[0] = '0;
    port_page[1] = '0;
    port_slot[0] = '0;
    port_slot[1] = '0;
    ptw_fill_vld = 1'b0;
    fnc_fop_vld = 1'b0;
    fnc_sop_vld = 1'b0;
    n_lookups = 0;
    n_hits = 0;
    n_fills = 0;
    n_merges = 0;
    n_allocs = 0;
    n_evicts = 0;
    n_drops = 0;
    n_fops = 0;
    n_sops = 0;
    n_refused = 0;
    n_held = 0;
    max_wait = 0;
    n_phase3_cycles = 0;
    n_phase3_ops = 0;
    n_back_to_back = 0;
    n_global = 0;
    n_conflicts = 0;
    n_alias = 0;
    max_fop_wait = 0;
    n_fop_held = 0;
    fop_open = 1'b0;
    fop_since = 0;
    last_fill_accept = 0;
    last_accept_set = '0;

    // pools with the first and last set and a few others, more tags than ways
    hot_set[0] = '0;
    hot_set[1] = '1;
    for (int i = 2; i < HOT_SETS; i++) hot_set[i] = SET_W'($urandom);
    for (int i = 0; i < HOT_TAGS; i++) hot_tag[i] = TAG_W'($urandom);
    for (int i = 0; i < 8; i++) begin
      recent_page[i] = '0;
      recent_slot[i] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_epoch[s] = EPOCH_W'($urandom);
      slot_state[s] = SLOT_LIVE;
      slot_ctx[s]   = random_ctx();
    end
    drive_slots();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < CYCLES; t++) begin
      @(negedge clk);
      if (t % 500 == 0) begin
        phase = $urandom_range(3);
        present_pct = (phase == 0) ? 95 : (phase == 1 || phase == 3) ? 0 : 30;
      end
      if (t == RESET_AT) begin
        // reset in mid-traffic, released on a falling edge
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    // drain, then compare every row
    draining = 1'b1;
    phase = 2;
    present_pct = 0;
    repeat (40) @(negedge clk);
    sweep_check_set = 0;
    repeat (SETS + 40) @(negedge clk);

    total_errors = errors;
    for (int w = 0; w < WAYS; w++) total_errors += row_errors[w];
    if (ops.size() != 0) begin
      $display("ERROR %0d operations never written", ops.size());
      total_errors++;
    end
    $display("DEDUP=%0d HYP=%0d: %0d lookups, %0d hits, %0d fills (%0d merges, %0d allocations,",
             DEDUP, HYP, n_lookups, n_hits, n_fills, n_merges, n_allocs);
    $display("  %0d evictions, %0d dropped), %0d fence ops, %0d sweeps, %0d superpage fills refused",
             n_evicts, n_drops, n_fops, n_sops, n_refused);
    $display("  longest lookup wait %0d cycles, %0d cycles held for operations", max_wait, n_held);
    $display("  %0d same-set fills back to back, %0d fills to several sharers, %0d conflicts",
             n_back_to_back, n_global, n_conflicts);
    $display("  longest fence operation %0d cycles from offer to write, %0d cycles held for it",
             max_fop_wait, n_fop_held);
    if (DEDUP == 0) begin
      $display("  %0d lookups over an entry of another slot with the same context tags", n_alias);
    end
    if (n_phase3_cycles > 0) begin
      $display("  idle sweep rate %0.3f operations per cycle", real'(n_phase3_ops) /
               real'(n_phase3_cycles));
      if (real'(n_phase3_ops) / real'(n_phase3_cycles) < 0.45) begin
        $display("ERROR operations do not run back to back when no request is presented");
        total_errors++;
      end
    end
    if ((n_merges == 0 && DEDUP != 0) || n_evicts == 0 || n_drops == 0 || n_hits == 0 ||
        n_back_to_back == 0 || (n_global == 0 && DEDUP != 0) || n_conflicts == 0 ||
        n_fops == 0 || n_sops == 0 || n_fop_held == 0 || (n_alias == 0 && DEDUP == 0)) begin
      $display("ERROR stimulus missed a case");
      total_errors++;
    end
    if (total_errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", total_errors);
    $finish;
  end

endmodule
