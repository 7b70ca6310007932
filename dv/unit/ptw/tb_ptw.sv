// Unit testbench for the nested walker, its walk caches and the AXI4 read master

module tb_ptw;

  import ptw_ref_pkg::*;

  parameter int HYP = 1;
  parameter int SEED = 1;

  localparam int WALKS = 6;
  localparam int WALK_ENTRIES = 2 * WALKS;
  localparam int SLOTS = 16;
  localparam int WALK_W = 4;
  localparam int AXI_ID_W = 3;
  localparam int SLOT_W = 4;
  localparam int EPOCH_W = 4;
  localparam int PAGE_W = 38;
  localparam int PPN_W = 44;
  localparam int PA_W = 56;
  localparam int MODE_W = 2;
  localparam int KEY_W = 1 + 14 + 16 + 2 + 44 + 2 + 44;
  localparam int WS_W = 47;

  // translation {ppn, s1 perm, s2 perm, stages}
  localparam int TR_W = PPN_W + 6 + 4 + 2;
  // result {retry, s1 status, s2 status, implicit, gpa, size, translation}
  localparam int RS_W = 1 + 2 + 2 + 1 + 64 + 2 + TR_W;
  localparam bit [RS_W-1:0] DROP_RES = {1'b1, {(RS_W - 1) {1'b0}}};

  // clock and reset
  bit clk;
  bit rst_n;
  always #5 clk = !clk;

  // walker ports
  logic [WS_W-1:0] ptw_ws_l3;
  logic fe_vld_l1;
  logic [PAGE_W-1:0] fe_page_l1;
  logic [SLOT_W-1:0] fe_slot_l1;
  logic start_from_l3;
  logic [WS_W-1:0] fe_wst_ws;
  logic fnc_gfl_vld;
  logic fnc_gfl_all;
  logic [13:0] fnc_gfl_vmid;
  logic [KEY_W*SLOTS-1:0] ctx_key_all;
  logic [SLOTS-1:0] ctx_kill;
  logic ptw_start_rdy;
  logic fe_wst_vld;
  logic [WALK_W-1:0] fe_wst_walk;
  logic [PAGE_W-1:0] fe_wst_page;
  logic [SLOT_W-1:0] fe_wst_slot;
  logic [EPOCH_W-1:0] fe_wst_epoch;
  logic ptw_rd_vld;
  logic [AXI_ID_W-1:0] ptw_rd_id;
  logic [PA_W-1:0] ptw_rd_addr;
  logic [PA_W*WALKS-1:0] ptw_rd_addr_all;
  logic [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  logic [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  logic [WALKS-1:0] ptw_rd_stale;
  logic axi_rd_rdy;
  logic [WALKS-1:0] axi_rd_queued;
  logic axi_rsp_vld;
  logic [AXI_ID_W-1:0] axi_rsp_id;
  logic [63:0] axi_rsp_data;
  logic axi_rsp_err;
  logic ptw_fin_vld;
  logic [WALK_W-1:0] ptw_fin_walk;
  logic ptw_self_vld;
  logic [WALK_W-1:0] ptw_self_walk;
  logic [WALK_ENTRIES-1:0] ptw_drop;
  logic ptw_next_vld;
  logic [WALK_W-1:0] ptw_next_walk;
  logic [RS_W-1:0] ptw_fin_res;
  logic [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  logic [WALK_ENTRIES-1:0] ptw_filled;
  logic fe_wfree_vld;
  logic [WALK_W-1:0] fe_wfree_walk;
  logic [2*WALK_ENTRIES-1:0] ptw_lvl_all;
  logic [WALK_ENTRIES-1:0] ptw_s1_all;
  logic [WALK_ENTRIES-1:0] fe_walk_cancel;
  logic [WALK_ENTRIES-1:0] cancel_held;
  logic [WALK_ENTRIES-1:0] cancel_pulse;
  logic ptw_fill_vld;
  logic fill_rdy;
  logic [WALK_W-1:0] ptw_fill_walk;
  logic [PAGE_W-1:0] ptw_fill_page;
  logic [1:0] ptw_fill_size;
  logic [TR_W-1:0] ptw_fill_tr;
  logic [SLOT_W-1:0] ptw_fill_slot;
  logic [EPOCH_W-1:0] ptw_fill_epoch;
  logic ptw_fill_glob;
  logic ptw_fill_splinter;
  logic [WALK_ENTRIES-1:0] ptw_fill_busy;
  logic arr_fill_done;
  logic [WALK_W-1:0] arr_fill_done_walk;
  logic spa_fill_done;
  logic [WALK_W-1:0] spa_fill_done_walk;

  // AXI
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [PA_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic axi_ev_read;

  vt_ptw #(
      .HYP(HYP)
  ) u_ptw (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .ptw_ws_l3(ptw_ws_l3),
      .ctx_key_all(ctx_key_all),
      .ctx_kill(ctx_kill),
      .ptw_start_rdy(ptw_start_rdy),
      .fe_wst_vld(fe_wst_vld),
      .fe_wst_walk(fe_wst_walk),
      .fe_wst_page(fe_wst_page),
      .fe_wst_slot(fe_wst_slot),
      .fe_wst_epoch(fe_wst_epoch),
      .fe_wst_ws(fe_wst_ws),
      .ptw_rd_vld(ptw_rd_vld),
      .ptw_rd_id(ptw_rd_id),
      .ptw_rd_addr(ptw_rd_addr),
      .ptw_rd_addr_all(ptw_rd_addr_all),
      .ptw_rd_slot_all(ptw_rd_slot_all),
      .ptw_rd_walk_all(ptw_rd_walk_all),
      .ptw_rd_stale(ptw_rd_stale),
      .axi_rd_rdy(axi_rd_rdy),
      .axi_rd_queued(axi_rd_queued),
      .axi_rsp_vld(axi_rsp_vld),
      .axi_rsp_id(axi_rsp_id),
      .axi_rsp_data(axi_rsp_data),
      .axi_rsp_err(axi_rsp_err),
      .ptw_fin_vld(ptw_fin_vld),
      .ptw_fin_walk(ptw_fin_walk),
      .ptw_self_vld(ptw_self_vld),
      .ptw_self_walk(ptw_self_walk),
      .ptw_drop(ptw_drop),
      .ptw_next_vld(ptw_next_vld),
      .ptw_next_walk(ptw_next_walk),
      .ptw_fin_res(ptw_fin_res),
      .ptw_res_all(ptw_res_all),
      .ptw_filled(ptw_filled),
      .fe_wfree_vld(fe_wfree_vld),
      .fe_wfree_walk(fe_wfree_walk),
      .ptw_lvl_all(ptw_lvl_all),
      .ptw_s1_all(ptw_s1_all),
      .fe_walk_cancel(fe_walk_cancel),
      .ptw_fill_vld(ptw_fill_vld),
      .fill_rdy(fill_rdy),
      .ptw_fill_walk(ptw_fill_walk),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .ptw_fill_busy(ptw_fill_busy),
      .arr_fill_done(arr_fill_done),
      .arr_fill_done_walk(arr_fill_done_walk),
      .spa_fill_done(spa_fill_done),
      .spa_fill_done_walk(spa_fill_done_walk),
      .fnc_gfl_vld(fnc_gfl_vld),
      .fnc_gfl_all(fnc_gfl_all),
      .fnc_gfl_vmid(fnc_gfl_vmid)
  );

  // a walk started from L3 takes the descriptor of that cycle, as the front end does
  assign fe_wst_ws = start_from_l3 ? ptw_ws_l3 : '0;

  // Random cancels are held until the walk is freed, as the front end holds
  // them. Directed tests drive one-cycle pulses from the falling edge.
  assign fe_walk_cancel = cancel_held | cancel_pulse;

  vt_axi #(
      .HYP(HYP)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .ptw_rd_vld(ptw_rd_vld),
      .ptw_rd_id(ptw_rd_id),
      .ptw_rd_addr(ptw_rd_addr),
      .ptw_rd_addr_all(ptw_rd_addr_all),
      .ptw_rd_slot_all(ptw_rd_slot_all),
      .ptw_rd_walk_all(ptw_rd_walk_all),
      .ptw_rd_stale(ptw_rd_stale),
      .axi_rd_rdy(axi_rd_rdy),
      .axi_rd_queued(axi_rd_queued),
      .axi_rsp_vld(axi_rsp_vld),
      .axi_rsp_id(axi_rsp_id),
      .axi_rsp_data(axi_rsp_data),
      .axi_rsp_err(axi_rsp_err),
      .ctx_kill(ctx_kill),
      .fe_walk_cancel(fe_walk_cancel),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .axi_ev_read(axi_ev_read)
  );

  // test knobs
  int ar_stall_pct;
  int fill_stall_pct;
  bit fill_block;
  int kill_rate;
  int cancel_rate;
  int start_pct;
  bit traffic_on;
  int mem_delay;
  bit r_hold;

  pt_memory mem;
  longint cycle;
  int errors;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // slot keys
  int key_s1_mode[SLOTS];
  ppn_t key_s1_root[SLOTS];
  int key_s2_mode[SLOTS];
  ppn_t key_s2_root[SLOTS];
  bit [37:0] pages[SLOTS][$];
  bit [EPOCH_W-1:0] epoch[SLOTS];

  function automatic bit [37:0] canonical(int s1_mode, int s2_mode, bit [37:0] raw);
    if (s1_mode == MODE_SV39) return {{11{raw[26]}}, raw[26:0]};
    if (s1_mode == MODE_SV48) return {{2{raw[35]}}, raw[35:0]};
    if (s2_mode == MODE_SV39) return {9'b0, raw[28:0]};
    return raw;
  endfunction

  task automatic set_key(int slot, int s1_mode, int s2_mode, ppn_t s2_root);
    bit [37:0] base;
    bit [37:0] page;
    key_s1_mode[slot] = s1_mode;
    key_s2_mode[slot] = s2_mode;
    key_s2_root[slot] = s2_root;
    key_s1_root[slot] = mem.alloc_guest();
    ctx_key_all[slot*KEY_W+:KEY_W] = {
      1'(s2_mode != MODE_BARE),
      14'(s2_mode != MODE_BARE ? slot : 0),
      16'(slot),
      2'(s1_mode),
      key_s1_root[slot],
      2'(s2_mode),
      s2_root
    };

    // pages that share upper tables, plus a few far apart
    pages[slot].delete();
    base = {$urandom(), $urandom()};
    for (int n = 0; n < 24; n++) begin
      page = (n < 16) ? base + 38'($urandom_range(4095)) : {$urandom(), $urandom()};
      pages[slot].push_back(canonical(s1_mode, s2_mode, page));
    end
  endtask

  task automatic build_keys();
    ppn_t root_a = mem.alloc_groot();
    ppn_t root_b = mem.alloc_groot();
    ctx_key_all = '0;
    if (HYP == 0) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        set_key(slot, slot % 2 ? MODE_SV48 : MODE_SV39, MODE_BARE, '0);
      end
      return;
    end
    set_key(0, MODE_SV39, MODE_BARE, '0);
    set_key(1, MODE_SV48, MODE_BARE, '0);
    set_key(2, MODE_SV39, MODE_SV39, root_a);
    set_key(3, MODE_SV48, MODE_SV48, root_b);
    set_key(4, MODE_SV39, MODE_SV48, root_b);
    set_key(5, MODE_SV48, MODE_SV39, root_a);
    set_key(6, MODE_BARE, MODE_SV39, root_a);
    set_key(7, MODE_BARE, MODE_SV48, root_b);
    set_key(8, MODE_SV39, MODE_BARE, '0);
    set_key(9, MODE_SV48, MODE_BARE, '0);
    set_key(10, MODE_SV39, MODE_SV39, root_a);
    set_key(11, MODE_SV48, MODE_SV48, root_b);
    set_key(12, MODE_SV48, MODE_SV48, root_b);
    set_key(13, MODE_SV39, MODE_BARE, '0);
    set_key(14, MODE_SV39, MODE_SV39, mem.alloc_groot());
    set_key(15, MODE_SV48, MODE_SV48, mem.alloc_groot());

    // V=1 keys 8 and 9 have hgatp Bare, and keys 10 and 12 a vsatp root just
    // beyond the guest-physical range
    ctx_key_all[8*KEY_W+KEY_W-1] = 1'b1;
    ctx_key_all[9*KEY_W+KEY_W-1] = 1'b1;
    ctx_key_all[10*KEY_W+46+29] = 1'b1;
    key_s1_root[10][29] = 1'b1;
    ctx_key_all[12*KEY_W+46+38] = 1'b1;
    key_s1_root[12][38] = 1'b1;
  endtask

  // per-walk scoreboard
  typedef enum {
    W_IDLE,
    W_RUN,
    W_FILL,
    W_WRITE,
    W_DONE
  } walk_phase_t;

  walk_phase_t phase[WALK_ENTRIES];
  walk_result_t expect_res[WALK_ENTRIES];
  int walk_slot[WALK_ENTRIES];
  bit [37:0] walk_page[WALK_ENTRIES];
  bit [EPOCH_W-1:0] walk_epoch[WALK_ENTRIES];
  bit killed[WALK_ENTRIES];
  longint start_cycle[WALK_ENTRIES];
  longint filled_due[WALK_ENTRIES];
  longint free_due[WALK_ENTRIES];
  bit [RS_W-1:0] held_res[WALK_ENTRIES];
  int read_count[WALK_ENTRIES];
  longint round_trips[WALK_ENTRIES];
  int walks_done;
  int walks_killed;

  // Walk-cache legality. The page tables never change here, so whatever the
  // caches hold is right, and the question is only whether an entry could be
  // there. A G-stage leaf or a non-leaf table becomes known in the check
  // cycle of the read that brought it, if its walk was not killed by then. It
  // can be used by a lookup in a later cycle, unless a flush of its VMID or a
  // kill of its slot came in between (the lookup cycle included).
  longint g_learned[longint];
  longint n_learned[longint];
  longint flush_at[$];
  bit flush_all[$];
  int flush_vmid[$];
  longint kill_at[SLOTS][$];
  int pos[WALK_ENTRIES];
  bit cached_start[WALK_ENTRIES];
  longint ar_wait[WALK_ENTRIES];
  int contended_walks;
  int worst_contended;
  bit restarted[WALK_ENTRIES];
  int ref_of_read[WALK_ENTRIES][$];
  longint last_check[WALK_ENTRIES];
  bit beat_seen;
  int beat_walk;
  int skips_g;
  int skips_start[4];
  int gfl_rate;
  int lookup_pct;
  int cold_reads[string];
  int warm_reads[string];
  int warm_walks[string];

  // First-stage level as the specification gives it: the top level or the
  // descriptor level at the start, one level down in the cycle after the
  // check of a first-stage non-leaf PTE, the top level again after a restart
  // from the root, and no change for a G-stage PTE or a cancelled walk.
  int lvl_expect[WALK_ENTRIES];
  bit lvl_known[WALK_ENTRIES];
  bit walk_s1[WALK_ENTRIES];
  bit walk_busy[WALK_ENTRIES];

  // Walker contexts as the specification gives them: a start takes the
  // lowest free one, and a finish frees it for starts from the next cycle.
  // So does a drop: in the cycle of its kill or cancel, a walk whose read is
  // queued or not yet requested gives up its context and finishes on
  // ptw_drop with the retry bit alone. A walk that reads nothing finishes on
  // ptw_self in the cycle after its start, with the result written in its
  // start cycle, and is never dropped.
  bit id_busy[WALKS];
  int id_walk[WALKS];
  int walk_id[WALK_ENTRIES];
  bit id_inflight[WALKS];
  addr_t id_addr[WALKS];
  bit id_self[WALKS];
  bit id_presented[WALKS];
  int drops_seen;
  longint drop_at[WALK_ENTRIES];

  // A check cycle that does not finish its walk asks for the walk's next
  // read, and ptw_next_* reports it in the next cycle. A walk's pulses count
  // its reads after the first.
  bit next_expect;
  int next_expect_walk;
  int next_seen[WALK_ENTRIES];

  function automatic int free_id();
    for (int id = 0; id < WALKS; id++) if (!id_busy[id]) return id;
    return -1;
  endfunction

  // A walk reads nothing when it starts at the root and its VS root lies
  // beyond the guest-physical range of the G stage.
  function automatic bit reads_nothing(int slot, bit cached);
    if (HYP == 0 || cached || key_s1_mode[slot] == MODE_BARE || key_s2_mode[slot] == MODE_BARE)
      return 0;
    return (key_s1_root[slot] >> (key_s2_mode[slot] == MODE_SV48 ? 38 : 29)) != 0;
  endfunction

  // the walk of the read on the port, before the start is booked
  function automatic int read_walk();
    if (fe_wst_vld && int'(ptw_rd_id) == free_id()) return int'(fe_wst_walk);
    return id_walk[ptw_rd_id];
  endfunction

  // check cycles of every walk, for the directed tests: cycle and PTE kind
  // (0 G-stage, 1 first-stage non-leaf, 2 first-stage other)
  longint check_at[WALK_ENTRIES][$];
  int check_kind[WALK_ENTRIES][$];

  // directed walk start
  bit dir_start;
  int dir_walk;
  int dir_slot;
  bit [37:0] dir_page;
  bit dir_via_l1;

  function automatic int vmid_of(int slot);
    return (HYP != 0 && key_s2_mode[slot] != MODE_BARE) ? slot : 0;
  endfunction

  function automatic longint g_key(int vmid, int size, bit [63:0] gpa);
    return {8'(size), 14'(vmid), 42'(gpa >> (12 + 9 * size))};
  endfunction

  function automatic longint n_key(int slot, int level, bit [37:0] page);
    return {4'(slot), 4'(level), 56'(page >> (9 * (level + 1)))};
  endfunction

  function automatic bit flushed_between(int vmid, longint from, longint to);
    foreach (flush_at[n]) begin
      if (flush_at[n] >= from && flush_at[n] <= to && (flush_all[n] || flush_vmid[n] == vmid))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit killed_between(int slot, longint from, longint to);
    foreach (kill_at[slot][n]) if (kill_at[slot][n] >= from && kill_at[slot][n] <= to) return 1;
    return 0;
  endfunction

  function automatic bit g_known(int vmid, bit [63:0] gpa, longint at);
    for (int size = 0; size < 3; size++) begin
      automatic longint key = g_key(vmid, size, gpa);
      automatic longint learned;
      if (!g_learned.exists(key)) continue;
      learned = g_learned[key];
      if (learned < at && !flushed_between(vmid, learned, at)) return 1;
    end
    return 0;
  endfunction

  function automatic bit n_known(int slot, int level, bit [37:0] page, longint at);
    automatic longint key = n_key(slot, level, page);
    automatic longint learned;
    if (!n_learned.exists(key)) return 0;
    learned = n_learned[key];
    return learned < at && !killed_between(slot, learned, at);
  endfunction

  function automatic void g_learn(int vmid, int size, bit [63:0] gpa);
    automatic longint key = g_key(vmid, size, gpa);
    if (!g_learned.exists(key) || flushed_between(vmid, g_learned[key], cycle))
      g_learned[key] = cycle;
  endfunction

  function automatic void n_learn(int slot, int level, bit [37:0] page);
    automatic longint key = n_key(slot, level, page);
    if (!n_learned.exists(key) || killed_between(slot, n_learned[key], cycle))
      n_learned[key] = cycle;
  endfunction

  function automatic int s1_top(int slot);
    return key_s1_mode[slot] == MODE_SV48 ? 3 : 2;
  endfunction

  function automatic int vs_segment(walk_result_t e, int level);
    foreach (e.segs[n]) if (!e.segs[n].g && e.segs[n].vs_level == level) return n;
    return -1;
  endfunction

  // Move the walk's reference position over G-stage segments that the walk
  // skipped, each only if its leaf was known when the walk decided.
  function automatic bit skip_g(int w, longint decided);
    automatic walk_result_t e = expect_res[w];
    automatic int seg;
    if (pos[w] >= e.reads.size()) return 0;
    seg = e.read_seg[pos[w]];
    if (!e.segs[seg].g || e.segs[seg].first != pos[w] || !e.segs[seg].leaf_ok) return 0;
    if (!g_known(vmid_of(walk_slot[w]), e.segs[seg].gpa, decided)) return 0;
    pos[w] = e.segs[seg].first + e.segs[seg].count;
    skips_g++;
    covered[e.segs[seg].vs_level<0?"g-stage tlb final" : "g-stage tlb table"]++;
    return 1;
  endfunction

  // A first-stage fault after a start from the caches makes the walker walk
  // once more from the root, without a descriptor.
  function automatic string match_read(int w, addr_t addr, longint decided, bit may_skip);
    automatic walk_result_t e = expect_res[w];
    if (pos[w] >= e.reads.size() && cached_start[w] && !restarted[w] && e.s1_status == ST_PF) begin
      restarted[w] = 1;
      pos[w] = 0;
      may_skip = 0;
      covered["restart from the root"]++;
    end
    for (int tries = 0; tries < 2; tries++) begin
      if (pos[w] < e.reads.size() && e.reads[pos[w]] == addr) begin
        ref_of_read[w].push_back(pos[w]);
        pos[w]++;
        return "";
      end
      if (!may_skip || !skip_g(w, decided)) break;
    end
    if (pos[w] >= e.reads.size()) return $sformatf("read at %h beyond the reference walk", addr);
    return $sformatf("read at %h, expected %h (reference read %0d)", addr, e.reads[pos[w]], pos[w]);
  endfunction

  // 1 for a well-formed first-stage non-leaf PTE, 2 for a first-stage page
  // fault, 0 otherwise
  function automatic int vs_pte_kind(bit [63:0] pte, int level);
    bit bad_any = !pte[0] || (pte[2] && !pte[1]) || pte[63:54] != 0;
    bit leaf = pte[1] || pte[3];
    bit misaligned = level > 0 && (pte[53:10] & ((44'(1) << (9 * level)) - 1)) != 0;
    if (bad_any) return 2;
    if (!leaf) return (pte[4] || pte[6] || pte[7] || level == 0) ? 2 : 1;
    return (misaligned || !pte[6]) ? 2 : 0;
  endfunction

  // the level after the check cycle of reference read k
  function automatic void level_step(int w, int k);
    automatic walk_result_t e = expect_res[w];
    automatic segment_t sg = e.segs[e.read_seg[k]];
    automatic int kind = 0;
    if (!sg.g && !mem.resp.exists(e.reads[k]))
      kind = vs_pte_kind(mem.words[e.reads[k]], sg.vs_level);
    check_at[w].push_back(cycle);
    check_kind[w].push_back(sg.g ? 0 : (kind == 1 ? 1 : 2));
    if (sg.g) return;
    if (kind == 1) lvl_expect[w] = sg.vs_level - 1;
    if (kind == 2 && cached_start[w] && !restarted[w]) lvl_expect[w] = s1_top(walk_slot[w]);
  endfunction

  // learning in the check cycle of a read
  function automatic void learn(int w, int k);
    automatic walk_result_t e = expect_res[w];
    automatic int slot = walk_slot[w];
    automatic int seg = e.read_seg[k];
    automatic segment_t sg = e.segs[seg];
    automatic int next;
    if (mem.resp.exists(e.reads[k])) return;
    if (sg.g) begin
      if (k != sg.first + sg.count - 1 || !sg.leaf_ok) return;
      g_learn(vmid_of(slot), sg.leaf_size, sg.gpa);
      if (sg.vs_level >= 0 && sg.vs_level < s1_top(
              slot
          ) && seg + 1 < e.segs.size() && !e.segs[seg+1].gpath)
        n_learn(slot, sg.vs_level, walk_page[w]);
      return;
    end
    next = vs_segment(e, sg.vs_level - 1);
    if (sg.vs_level == 0 || next < 0 || e.segs[next].gpath) return;
    if (key_s2_mode[slot] == MODE_BARE || HYP == 0 || g_known(
            vmid_of(slot), e.segs[next-1].gpa, cycle
        ))
      n_learn(slot, sg.vs_level - 1, walk_page[w]);
  endfunction

  // overhead measurement
  longint overhead_sum;
  longint overhead_reads;
  int overhead_max_per_read_x100;
  int overhead_worst;
  int overhead_worst_reads;
  int worst_by_reads[25];
  bit measure;

  // coverage of walk kinds and outcomes
  int covered[string];

  function automatic int times_covered(string name);
    return covered.exists(name) ? covered[name] : 0;
  endfunction

  function automatic string kind_name(int slot);
    string s1 = key_s1_mode[slot] == MODE_SV48 ? "sv48" : key_s1_mode[slot] == MODE_SV39 ? "sv39" : "bare";
    string s2 = key_s2_mode[slot] == MODE_SV48 ? "sv48x4" : key_s2_mode[slot] == MODE_SV39 ? "sv39x4" : "bare";
    return {s1, "/", s2};
  endfunction

  function automatic bit ok(walk_result_t r);
    return !r.retry && r.s1_status == ST_OK && r.s2_status == ST_OK;
  endfunction

  // compare only the fields that the status gives meaning to
  function automatic string compare(walk_result_t e, bit [RS_W-1:0] got);
    bit retry = got[RS_W-1];
    int s1 = got[RS_W-2-:2];
    int s2 = got[RS_W-4-:2];
    bit implicit = got[RS_W-6];
    bit [63:0] gpa = got[RS_W-7-:64];
    int size = got[TR_W+1-:2];
    ppn_t ppn = got[TR_W-1-:PPN_W];
    bit [5:0] p1 = got[11:6];
    bit [3:0] p2 = got[5:2];
    bit [1:0] stages = got[1:0];
    if (retry != e.retry) return $sformatf("retry %0d, expected %0d", retry, e.retry);
    if (retry) return "";
    if (s1 != e.s1_status) return $sformatf("s1 status %0d, expected %0d", s1, e.s1_status);
    if (s1 == ST_GPF && (gpa != e.gpa || implicit != e.implicit))
      return $sformatf("s1 GPF gpa %h/%0d, expected %h/%0d", gpa, implicit, e.gpa, e.implicit);
    if (s1 != ST_OK) return "";
    if (stages != e.stages) return $sformatf("stages %b, expected %b", stages, e.stages);
    if (stages[1] && p1 != e.s1_perm) return $sformatf("s1 perm %b, expected %b", p1, e.s1_perm);
    if (s2 != e.s2_status) return $sformatf("s2 status %0d, expected %0d", s2, e.s2_status);
    if (s2 == ST_GPF && (gpa != e.gpa || implicit))
      return $sformatf("s2 GPF gpa %h/%0d, expected %h/0", gpa, implicit, e.gpa);
    if (s2 != ST_OK) return "";
    if (ppn != e.ppn) return $sformatf("ppn %h, expected %h", ppn, e.ppn);
    if (size != e.size) return $sformatf("size %0d, expected %0d", size, e.size);
    if (stages[0] && p2 != e.s2_perm) return $sformatf("s2 perm %b, expected %b", p2, e.s2_perm);
    return "";
  endfunction

  function automatic void note_cover(int slot, walk_result_t r, bit was_killed);
    string kind = kind_name(slot);
    if (was_killed) begin
      covered["retry"]++;
      return;
    end
    if (r.s1_status == ST_PF) covered["pf"]++;
    if (r.s1_status == ST_GPF && r.reads.size() == 0) covered["gpf vsatp root"]++;
    else if (r.s1_status == ST_GPF) covered["gpf implicit"]++;
    if (r.s1_status == ST_AF) covered["af s1"]++;
    if (r.s2_status == ST_GPF) covered["gpf final"]++;
    if (r.s2_status == ST_AF) covered["af s2"]++;
    if (!ok(r)) return;
    covered[{"ok ", kind}]++;
    if (r.stages[1]) covered[$sformatf("s1 leaf level %0d", r.s1_level)]++;
    if (r.stages[0]) covered[$sformatf("g leaf level %0d", r.g_level)]++;
    if (r.stages[1] && r.size < r.s1_level) covered["splinter"]++;
    if (r.stages[1] && r.s1_perm[4]) covered["global"]++;
    if (r.reads.size() == 24) covered["24 reads"]++;
    if (r.reads.size() == 15) covered["15 reads"]++;
  endfunction

  // AXI memory: random ARREADY, 40 to 120 cycles or a fixed delay, any order
  // across IDs
  typedef struct {
    int id;
    int walk;
    addr_t addr;
    longint due;
    longint issued;
  } mem_read_t;
  mem_read_t inflight[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight.delete();
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rlast   <= 1'b0;
    end else begin
      int pick;
      mem_read_t rd;
      bit error;
      bit [63:0] word;

      if (m_axi_arvalid && m_axi_arready) begin
        rd.id = m_axi_arid;
        rd.walk = id_walk[m_axi_arid];
        rd.addr = m_axi_araddr;
        rd.due = cycle + $urandom_range(120, 40);
        rd.issued = cycle;
        if (mem_delay > 0) rd.due = cycle + mem_delay;
        inflight.push_back(rd);
        if (m_axi_arprot != 3'b001 || m_axi_arcache != 4'b0011 || m_axi_arlock)
          fail("AR attributes");
        if (!mem.words.exists(m_axi_araddr))
          fail($sformatf("read of an address the reference never read: %h", m_axi_araddr));
      end
      m_axi_arready <= ($urandom_range(99) >= ar_stall_pct);

      // one beat a cycle, a random due read first, none while beats are held
      m_axi_rvalid  <= 1'b0;
      pick = -1;
      foreach (inflight[n]) begin
        if (!r_hold && inflight[n].due <= cycle && (pick < 0 || $urandom_range(1))) pick = n;
      end
      if (pick >= 0) begin
        rd = inflight[pick];
        inflight.delete(pick);
        word  = mem.words.exists(rd.addr) ? mem.words[rd.addr] : '0;
        error = mem.resp.exists(rd.addr);
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= 3'(rd.id);
        m_axi_rdata <= rd.addr[3] ? {word, $urandom(), $urandom()} : {$urandom(), $urandom(), word};
        m_axi_rresp <= error ? mem.resp[rd.addr] : 2'b00;
        m_axi_rlast <= 1'b1;
        round_trips[rd.walk] += cycle + 1 - rd.issued;
      end
    end
  end

  // front end, fill port and kills
  int fill_delay_walk[$];
  longint fill_delay_due[$];

  function automatic int free_walks();
    int count = 0;
    foreach (phase[w]) if (phase[w] == W_IDLE) count++;
    return count;
  endfunction

  int max_running;

  // walks that start from L3 after a lookup in L1
  typedef struct {
    int walk;
    int slot;
    bit [37:0] page;
    longint l1;
    bit dead;
  } lookup_t;
  lookup_t lookups[$];
  bit forget_req;

  // directed starts: one walk now, and one more in the check cycle of the
  // first R beat of meet_walk
  bit direct_req;
  int direct_walk;
  int direct_slot;
  bit [37:0] direct_page;
  int meet_walk = -1;
  int meet_start_walk;
  int meet_slot;
  bit [37:0] meet_page;
  longint meet_beat;
  longint second_read_at[WALK_ENTRIES];

  // Directed starts one a cycle, in queue order. A walk of -1 leaves its
  // cycle without a start. The kill field kills the walk's slot in its
  // start cycle (1) or in the next cycle (2).
  typedef struct {
    int walk;
    int slot;
    bit [37:0] page;
    int kill;
  } burst_t;
  burst_t burst[$];
  int kill_later = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_wst_vld <= 1'b0;
      start_from_l3 <= 1'b0;
      fe_vld_l1 <= 1'b0;
      fnc_gfl_vld <= 1'b0;
      lookups.delete();
      beat_seen = 0;
      g_learned.delete();
      n_learned.delete();
      fe_wfree_vld <= 1'b0;
      ctx_kill <= '0;
      fill_rdy <= 1'b0;
      arr_fill_done <= 1'b0;
      spa_fill_done <= 1'b0;
      fill_delay_walk.delete();
      fill_delay_due.delete();
      direct_req = 0;
      meet_walk  = -1;
      burst.delete();
      kill_later = -1;
      cancel_held <= '0;
      foreach (phase[w]) begin
        phase[w] = W_IDLE;
        filled_due[w] = -1;
        lvl_known[w] = 0;
        walk_busy[w] = 0;
      end
      foreach (id_busy[id]) begin
        id_busy[id] = 0;
        id_inflight[id] = 0;
        id_presented[id] = 0;
        id_self[id] = 0;
      end
      next_expect = 0;
    end else begin
      int running;
      string msg;
      bit freeing;
      bit start_busy;
      bit forgetting;
      bit [SLOTS-1:0] kill_next;
      int started_id;
      bit [WALK_ENTRIES-1:0] drop_expect;

      // Every read on AR was requested and not dropped, with its own
      // address, and vt_axi shows as queued exactly the requested reads that
      // it has not yet presented.
      if (m_axi_arvalid) begin
        if (int'(m_axi_arid) >= WALKS || !id_inflight[m_axi_arid])
          fail($sformatf("read on AR with ID %0d, which has no read requested", m_axi_arid));
        else if (m_axi_araddr != id_addr[m_axi_arid])
          fail($sformatf(
               "read on AR with ID %0d at %h, requested at %h",
               m_axi_arid,
               m_axi_araddr,
               id_addr[m_axi_arid]
               ));
        else id_presented[m_axi_arid] = 1;
      end
      foreach (id_inflight[id]) begin
        if (axi_rd_queued[id] != (id_inflight[id] && !id_presented[id]))
          fail($sformatf(
               "context %0d shows queued %0d, expected %0d",
               id,
               axi_rd_queued[id],
               id_inflight[id] && !id_presented[id]
               ));
      end

      // reads after the first, asked in the last cycle
      if (ptw_next_vld != next_expect || (next_expect && int'(ptw_next_walk) != next_expect_walk))
        fail($sformatf(
             "read after the first: pulse %0d for walk %0d, expected %0d for walk %0d",
             ptw_next_vld,
             ptw_next_walk,
             next_expect,
             next_expect_walk
             ));
      if (ptw_next_vld) begin
        automatic int w = ptw_next_walk;
        next_seen[w]++;
        if (phase[w] == W_RUN && !id_inflight[walk_id[w]])
          covered["later read reported while held"]++;
      end

      // first-stage levels of this cycle
      foreach (lvl_known[w]) begin
        automatic int shown = int'(ptw_lvl_all[2*w+:2]);
        if (!lvl_known[w]) continue;
        if (lvl_expect[w] < 0) lvl_expect[w] = shown;
        if (ptw_s1_all[w] != walk_s1[w])
          fail($sformatf(
               "walk %0d shows first stage %0d, expected %0d", w, ptw_s1_all[w], walk_s1[w]));
        else if (shown != lvl_expect[w])
          fail($sformatf(
               "walk %0d slot %0d page %h shows level %0d, expected %0d",
               w,
               walk_slot[w],
               walk_page[w],
               shown,
               lvl_expect[w]
               ));
      end

      // starts seen this cycle
      started_id = -1;
      if (fe_wst_vld) begin
        automatic int w = fe_wst_walk;
        automatic int slot = walk_slot[w];
        automatic int id = free_id();
        if (id < 0 || !ptw_start_rdy) fail($sformatf("walk %0d started with no free walker context", w));
        else begin
          id_busy[id] = 1;
          id_walk[id] = w;
          walk_id[w]  = id;
          id_self[id] = reads_nothing(slot, fe_wst_ws[WS_W-1]);
          started_id  = id;
          if (id_self[id] && ptw_rd_vld && int'(ptw_rd_id) == id)
            fail($sformatf("walk %0d reads nothing but asked for a read in its start cycle", w));
          if (!id_self[id] && !(ptw_rd_vld && axi_rd_rdy && int'(ptw_rd_id) == id))
            fail($sformatf("walk %0d started without its first read", w));
        end
        drop_at[w]   = -1;
        next_seen[w] = 0;
        walk_busy[w] = 1;
        walk_s1[w]   = key_s1_mode[slot] != MODE_BARE;
        lvl_known[w] = 1;
        if (!walk_s1[w]) lvl_expect[w] = -1;
        else if (fe_wst_ws[WS_W-1]) lvl_expect[w] = int'(fe_wst_ws[WS_W-2-:2]);
        else lvl_expect[w] = s1_top(slot);
        check_at[w].delete();
        check_kind[w].delete();
        phase[w] = W_RUN;
        start_cycle[w] = cycle;
        read_count[w] = 0;
        round_trips[w] = 0;
        killed[w] = 0;
        pos[w] = 0;
        cached_start[w] = fe_wst_ws[WS_W-1];
        ar_wait[w] = 0;
        restarted[w] = 0;
        ref_of_read[w].delete();
        if (fe_wst_ws[WS_W-1]) begin
          automatic int slot = walk_slot[w];
          automatic int level = int'(fe_wst_ws[WS_W-2-:2]);
          automatic int seg = vs_segment(expect_res[w], level);
          automatic bit legal;
          if (!start_from_l3) fail("descriptor hit on a start from the queue");
          if (level < s1_top(slot)) legal = n_known(slot, level, walk_page[w], cycle - 2);
          else
            legal = level == s1_top(
              slot
            ) && key_s2_mode[slot] != MODE_BARE && g_known(
              vmid_of(slot), 64'(key_s1_root[slot]) << 12, cycle - 1
            );
          if (!legal)
            fail($sformatf(
                 "walk %0d slot %0d page %h: descriptor level %0d was not cached",
                 w,
                 slot,
                 walk_page[w],
                 level
                 ));
          if (seg < 0) fail($sformatf("walk %0d: descriptor level %0d is off the walk", w, level));
          else pos[w] = expect_res[w].segs[seg].first;
          skips_start[level]++;
          covered[level==s1_top(
              slot
          )?"start at root from g-stage tlb" : $sformatf(
              "start at level %0d", level
          )]++;
        end
      end

      // The finish of a walk that read nothing comes one cycle after its
      // start, with the result that the start cycle wrote. Kills from the
      // finish cycle on are not in it, so it is checked ahead of them.
      if (ptw_self_vld) begin
        automatic int w = ptw_self_walk;
        automatic int id = walk_id[w];
        automatic walk_result_t e = expect_res[w];
        automatic bit [RS_W-1:0] res = ptw_res_all[w*RS_W+:RS_W];
        if (phase[w] != W_RUN || !id_busy[id] || id_walk[id] != w || !id_self[id])
          fail($sformatf("walk %0d finished on ptw_self but is no running walk without a read", w));
        else if (start_cycle[w] != cycle - 1)
          fail($sformatf("walk %0d finished on ptw_self %0d cycles after its start", w,
                         cycle - start_cycle[w]));
        id_busy[id] = 0;
        id_self[id] = 0;
        if (killed[w]) begin
          e.retry = 1;
          walks_killed++;
        end
        msg = compare(e, res);
        if (msg != "")
          fail($sformatf(
               "walk %0d slot %0d (%s) page %h without a read: %s",
               w,
               walk_slot[w],
               kind_name(
                   walk_slot[w]
               ),
               walk_page[w],
               msg
               ));
        note_cover(walk_slot[w], e, killed[w]);
        covered["finish without a read"]++;
        if (ptw_fin_vld) covered["finish without a read beside a finish"]++;
        if (axi_rsp_vld) covered["finish without a read beside an R beat"]++;
        held_res[w] = res;
        walks_done++;
        phase[w] = W_DONE;
        filled_due[w] = cycle + 1;
      end
      foreach (id_self[id]) begin
        if (id_busy[id] && id_self[id] && id != started_id) begin
          fail($sformatf("walk %0d read nothing and did not finish in the cycle after its start",
                         id_walk[id]));
          id_self[id] = 0;
        end
      end

      // kills and flushes
      foreach (ctx_kill[slot]) if (ctx_kill[slot]) kill_at[slot].push_back(cycle);
      foreach (phase[w]) begin
        if (phase[w] != W_IDLE && ctx_kill[walk_slot[w]]) killed[w] = 1;
        if (phase[w] != W_IDLE && fe_walk_cancel[w] && !(fe_wst_vld && fe_wst_walk == w)) begin
          if (!killed[w]) covered[phase[w]==W_RUN?"cancel running" : "cancel finished"]++;
          killed[w] = 1;
        end
      end
      if (fnc_gfl_vld) begin
        flush_at.push_back(cycle);
        flush_all.push_back(fnc_gfl_all);
        flush_vmid.push_back(int'(fnc_gfl_vmid));
      end

      // Drops finish now on ptw_drop. A walk dropped with its read in its
      // context register asked for that read and never took it.
      drop_expect = '0;
      foreach (id_busy[id]) begin
        automatic int w = id_walk[id];
        automatic bit queued = id_inflight[id] && !id_presented[id];
        automatic bit in_check = beat_seen && beat_walk == w;
        if (!id_busy[id] || id == started_id || id_self[id] || !killed[w]) continue;
        if (queued || (!id_inflight[id] && !in_check)) begin
          automatic int asked = read_count[w] + (queued ? 0 : 1);
          covered[queued?"drop queued" : "drop waiting"]++;
          if (next_seen[w] != asked - 1)
            fail($sformatf(
                 "walk %0d dropped after %0d reads asked, %0d of them reported",
                 w,
                 asked,
                 next_seen[w]
                 ));
          id_busy[id] = 0;
          id_inflight[id] = 0;
          drop_expect[w] = 1;
          drops_seen++;
        end
      end
      if (ptw_drop != drop_expect)
        fail($sformatf("dropped walks %b, expected %b", ptw_drop, drop_expect));
      foreach (drop_expect[w]) begin
        if (!drop_expect[w]) continue;
        if (phase[w] != W_RUN) fail($sformatf("drop of walk %0d that is not running", w));
        note_cover(walk_slot[w], expect_res[w], 1);
        held_res[w] = DROP_RES;
        drop_at[w]  = cycle;
        walks_done++;
        walks_killed++;
        phase[w] = W_DONE;
        filled_due[w] = cycle + 1;
      end
      if ($countones(ptw_drop) >= 2) covered["two drops in one cycle"]++;
      if (ptw_drop != '0 && ptw_fin_vld) covered["drop beside a finish"]++;

      // check cycle of last cycle's R beat
      if (beat_seen) begin
        automatic int w = beat_walk;
        last_check[w] = cycle;
        if (!killed[w] && phase[w] == W_RUN && read_count[w] > 0 &&
            ref_of_read[w].size() == read_count[w]) begin
          learn(w, ref_of_read[w][read_count[w]-1]);
          level_step(w, ref_of_read[w][read_count[w]-1]);
        end
      end
      next_expect = beat_seen && !(ptw_fin_vld && int'(ptw_fin_walk) == beat_walk);
      next_expect_walk = beat_walk;
      beat_seen = axi_rsp_vld;
      beat_walk = id_walk[axi_rsp_id];
      if (axi_rsp_vld) begin
        if (!id_inflight[axi_rsp_id]) fail($sformatf("R beat for ID %0d with no read", axi_rsp_id));
        id_inflight[axi_rsp_id] = 0;
      end

      // reads issued, checked against the reference order
      if (ptw_rd_vld && axi_rd_rdy) begin
        automatic int w = id_walk[ptw_rd_id];
        if (id_inflight[ptw_rd_id]) fail($sformatf("second read for context %0d", ptw_rd_id));
        if (id_self[ptw_rd_id] && id_busy[ptw_rd_id])
          fail($sformatf("read on context %0d of walk %0d, which reads nothing", ptw_rd_id, w));
        id_inflight[ptw_rd_id] = 1;
        id_presented[ptw_rd_id] = 0;
        id_addr[ptw_rd_id] = ptw_rd_addr;
        if (killed[w] && int'(ptw_rd_id) != started_id)
          fail($sformatf("read for walk %0d after its kill or cancel", w));
        if (phase[w] != W_RUN) fail($sformatf("read for walk %0d that is not running", w));
        else begin
          automatic longint ready = read_count[w] == 0 ? start_cycle[w] : last_check[w];
          ar_wait[w] += cycle - ready;
          msg = match_read(w, ptw_rd_addr, ready, read_count[w] > 0);
          if (msg != "") fail($sformatf("walk %0d read %0d: %s", w, read_count[w], msg));
          if (read_count[w] == 1) second_read_at[w] = cycle;
        end
        read_count[w]++;
      end

      // finish
      if (ptw_fin_vld) begin
        automatic int w = ptw_fin_walk;
        automatic walk_result_t e = expect_res[w];
        if (phase[w] != W_RUN) fail($sformatf("finish of walk %0d that is not running", w));
        id_busy[walk_id[w]] = 0;
        if (next_seen[w] != read_count[w] - 1)
          fail($sformatf(
               "walk %0d finished after %0d reads, %0d of them reported after the first",
               w,
               read_count[w],
               next_seen[w]
               ));
        if (killed[w]) begin
          e.retry = 1;
          walks_killed++;
        end else begin
          void'(skip_g(w, cycle));
          if (cached_start[w] && !restarted[w] && e.s1_status == ST_PF)
            fail($sformatf("walk %0d: cached start faulted without a new walk", w));
          if (pos[w] != e.reads.size())
            fail($sformatf(
                 "walk %0d finished after %0d reads at reference read %0d of %0d",
                 w,
                 read_count[w],
                 pos[w],
                 e.reads.size()
                 ));
        end
        msg = compare(e, ptw_fin_res);
        if (msg != "")
          fail($sformatf(
               "walk %0d slot %0d (%s) page %h: %s",
               w,
               walk_slot[w],
               kind_name(
                   walk_slot[w]
               ),
               walk_page[w],
               msg
               ));
        note_cover(walk_slot[w], e, killed[w]);
        held_res[w] = ptw_fin_res;
        walks_done++;
        if (ok(e)) begin
          phase[w] = W_FILL;
          filled_due[w] = -1;
        end else begin
          phase[w] = W_DONE;
          filled_due[w] = cycle + 1;
        end
        if (measure && !killed[w] && ok(e)) begin
          automatic string kind = kind_name(walk_slot[w]);
          cold_reads[kind] += e.reads.size();
          warm_reads[kind] += read_count[w];
          warm_walks[kind]++;
        end
        if (measure && !killed[w] && read_count[w] > 0) begin
          automatic int reads = read_count[w];
          automatic longint over = cycle - start_cycle[w] - round_trips[w];
          automatic int per_read_x100 = int'(over * 100 / reads);
          if (over > worst_by_reads[reads]) worst_by_reads[reads] = int'(over);
          overhead_sum += over;
          overhead_reads += reads;
          if (per_read_x100 > overhead_max_per_read_x100) begin
            overhead_max_per_read_x100 = per_read_x100;
            overhead_worst = int'(over);
            overhead_worst_reads = reads;
          end
          // The response unit registers the walk lane, which takes one more
          // cycle of the 3-per-read target. The AR channel takes one read a
          // cycle, so a read that was ready while another walk's read took
          // the channel waits. Under this load that wait is counted apart.
          if (ar_wait[w] > 0) begin
            contended_walks++;
            if (over > worst_contended) worst_contended = int'(over);
          end
          if (over - ar_wait[w] > 3 * reads - 1)
            fail($sformatf(
                 "walk %0d overhead %0d cycles over %0d reads, %0d of them waiting for AR",
                 w,
                 over,
                 reads,
                 ar_wait[w]
                 ));
        end
      end

      // fill handshake
      if (ptw_fill_vld && fill_rdy) begin
        automatic int w = ptw_fill_walk;
        automatic walk_result_t e = expect_res[w];
        automatic ppn_t base = e.ppn & ~((ppn_t'(1) << (9 * e.size)) - 1);
        automatic bit [TR_W-1:0] tr = {base, e.s1_perm, e.s2_perm, e.stages};
        if (phase[w] != W_FILL) fail($sformatf("fill for walk %0d in phase %0d", w, phase[w]));
        else if (ptw_fill_page != walk_page[w] || ptw_fill_size != 2'(e.size) || ptw_fill_tr != tr ||
                 ptw_fill_slot != 4'(walk_slot[w]) || ptw_fill_epoch != walk_epoch[w] ||
                 ptw_fill_glob != (e.stages[1] && e.s1_perm[4]) ||
                 ptw_fill_splinter != (e.stages[1] && e.size < e.s1_level))
          fail($sformatf(
               "walk %0d fill page %h size %0d tr %h glob %0d splinter %0d, expected %h %0d %h %0d %0d",
               w,
               ptw_fill_page,
               ptw_fill_size,
               ptw_fill_tr,
               ptw_fill_glob,
               ptw_fill_splinter,
               walk_page[w],
               e.size,
               tr,
               e.stages[1] && e.s1_perm[4],
               e.stages[1] && e.size < e.s1_level
               ));
        phase[w] = W_WRITE;
        fill_delay_walk.push_back(w);
        fill_delay_due.push_back(cycle + $urandom_range(8, 1));
        covered[ptw_fill_size==0?"fill 4k" : "fill super"]++;
      end else if (ptw_fill_vld && ctx_kill[ptw_fill_slot]) begin
        covered["fill cancelled"]++;
      end else if (ptw_fill_vld && fe_walk_cancel[ptw_fill_walk]) begin
        covered["held fill of a cancelled walk"]++;
      end

      // a pending fill is dropped by a kill or a cancel
      foreach (phase[w]) begin
        if (phase[w] == W_FILL && (ctx_kill[walk_slot[w]] || fe_walk_cancel[w]) &&
            !(ptw_fill_vld && fill_rdy && ptw_fill_walk == w)) begin
          phase[w] = W_DONE;
          filled_due[w] = cycle + 1;
        end
      end

      // fill writes
      if (arr_fill_done) begin
        phase[arr_fill_done_walk] = W_DONE;
        filled_due[arr_fill_done_walk] = cycle + 1;
      end
      if (spa_fill_done) begin
        phase[spa_fill_done_walk] = W_DONE;
        filled_due[spa_fill_done_walk] = cycle + 1;
      end

      // filled pulses and held results
      foreach (phase[w]) begin
        if (ptw_filled[w] && filled_due[w] != cycle)
          fail($sformatf("walk %0d filled pulse at %0d, expected %0d", w, cycle, filled_due[w]));
        if (!ptw_filled[w] && filled_due[w] == cycle)
          fail($sformatf("walk %0d filled pulse missing", w));
        if (ptw_filled[w]) begin
          filled_due[w] = -1;
          free_due[w]   = cycle + 3 + $urandom_range(6);
        end
        if ((phase[w] == W_FILL || phase[w] == W_WRITE || phase[w] == W_DONE) &&
            !(ptw_fin_vld && ptw_fin_walk == w) && !ptw_drop[w] &&
            ptw_res_all[w*RS_W+:RS_W] != held_res[w])
          fail($sformatf("walk %0d held result changed", w));
      end

      // drive the next cycle
      fe_wst_vld <= 1'b0;
      fe_wfree_vld <= 1'b0;
      arr_fill_done <= 1'b0;
      spa_fill_done <= 1'b0;
      fill_rdy <= ($urandom_range(99) >= fill_stall_pct) && !fill_block;

      if (fe_wfree_vld) begin
        phase[fe_wfree_walk] = W_IDLE;
        walk_busy[fe_wfree_walk] = 0;
      end
      freeing = 0;
      foreach (phase[w]) begin
        if (phase[w] == W_DONE && filled_due[w] < 0 && free_due[w] <= cycle && !freeing) begin
          freeing = 1;
          fe_wfree_vld   <= 1'b1;
          fe_wfree_walk  <= WALK_W'(w);
          cancel_held[w] <= 1'b0;
          free_due[w] = 1 << 30;
        end
      end

      if (fill_delay_walk.size() > 0 && fill_delay_due[0] <= cycle) begin
        automatic int w = fill_delay_walk.pop_front();
        void'(fill_delay_due.pop_front());
        if (expect_res[w].size == 0) begin
          arr_fill_done <= 1'b1;
          arr_fill_done_walk <= WALK_W'(w);
        end else begin
          spa_fill_done <= 1'b1;
          spa_fill_done_walk <= WALK_W'(w);
        end
      end

      fe_vld_l1 <= 1'b0;
      start_from_l3 <= 1'b0;
      fnc_gfl_vld <= 1'b0;
      start_busy = 0;

      // kills, and a kill of every slot with a full flush when the keys change
      kill_next  = '0;
      forgetting = forget_req;
      if (forget_req) begin
        kill_next  = '1;
        forget_req = 0;
        fnc_gfl_vld <= 1'b1;
        fnc_gfl_all <= 1'b1;
      end else if (kill_rate > 0 && $urandom_range(999) < kill_rate) begin
        kill_next[$urandom_range(SLOTS-1)] = 1'b1;
      end else if (kill_rate > 0 && ptw_fill_vld && $urandom_range(99) < 10) begin
        kill_next[ptw_fill_slot] = 1'b1;
      end
      if (kill_later >= 0) begin
        kill_next[kill_later] = 1'b1;
        kill_later = -1;
      end

      // G-stage TLB flushes, of one VMID or of all
      if (!forgetting && gfl_rate > 0 && $urandom_range(999) < gfl_rate) begin
        fnc_gfl_vld  <= 1'b1;
        fnc_gfl_all  <= ($urandom_range(3) == 0);
        fnc_gfl_vmid <= 14'($urandom_range(SLOTS - 1));
        covered["g-stage flush"]++;
      end

      // A kill of the slot between L1 and the start cycle turns the start
      // into RETRY in the front end, so the walk does not start.
      foreach (lookups[n]) if (ctx_kill[lookups[n].slot]) lookups[n].dead = 1;
      if (lookups.size() > 0 && lookups[0].l1 + 1 == cycle) begin
        automatic lookup_t lk = lookups.pop_front();
        if (kill_next[lk.slot]) lk.dead = 1;
        if (lk.dead) begin
          phase[lk.walk] = W_IDLE;
          covered["lookup retried"]++;
        end else begin
          start_busy = 1;
          start_from_l3 <= 1'b1;
          fe_wst_vld <= 1'b1;
          fe_wst_walk <= WALK_W'(lk.walk);
          fe_wst_page <= lk.page;
          fe_wst_slot <= 4'(lk.slot);
          fe_wst_epoch <= epoch[lk.slot];
        end
      end

      // directed starts
      if (meet_walk >= 0 && axi_rsp_vld && id_walk[axi_rsp_id] == meet_walk) begin
        direct_req  = 1;
        direct_walk = meet_start_walk;
        direct_slot = meet_slot;
        direct_page = meet_page;
        meet_beat   = cycle;
        meet_walk   = -1;
      end
      if (direct_req && !start_busy) begin
        automatic int w = direct_walk;
        automatic int slot = direct_slot;
        expect_res[w] = walk(
          mem,
          key_s1_mode[slot],
          key_s1_root[slot],
          key_s2_mode[slot],
          key_s2_root[slot],
          direct_page
        );
        walk_slot[w] = slot;
        walk_page[w] = direct_page;
        walk_epoch[w] = epoch[slot];
        phase[w] = W_RUN;
        start_busy = 1;
        direct_req = 0;
        fe_wst_vld   <= 1'b1;
        fe_wst_walk  <= WALK_W'(w);
        fe_wst_page  <= direct_page;
        fe_wst_slot  <= 4'(slot);
        fe_wst_epoch <= epoch[slot];
      end


      // address-fence cancels of started walks, held until the free, and
      // now and then of the walk whose fill is shown
      if (cancel_rate > 0 && $urandom_range(999) < cancel_rate) begin
        automatic int w = $urandom_range(WALK_ENTRIES - 1);
        if (walk_busy[w] && !(fe_wfree_vld && fe_wfree_walk == w)) cancel_held[w] <= 1'b1;
      end else if (cancel_rate > 0 && ptw_fill_vld && $urandom_range(99) < 10) begin
        cancel_held[ptw_fill_walk] <= 1'b1;
      end

      if (burst.size() > 0 && !start_busy) begin
        automatic burst_t b = burst.pop_front();
        start_busy = 1;
        if (b.walk >= 0) begin
          expect_res[b.walk] = walk(mem, key_s1_mode[b.slot], key_s1_root[b.slot],
                                    key_s2_mode[b.slot], key_s2_root[b.slot], b.page);
          walk_slot[b.walk] = b.slot;
          walk_page[b.walk] = b.page;
          walk_epoch[b.walk] = epoch[b.slot];
          phase[b.walk] = W_RUN;
          fe_wst_vld   <= 1'b1;
          fe_wst_walk  <= WALK_W'(b.walk);
          fe_wst_page  <= b.page;
          fe_wst_slot  <= 4'(b.slot);
          fe_wst_epoch <= epoch[b.slot];
          if (b.kill == 1) kill_next[b.slot] = 1'b1;
          if (b.kill == 2) kill_later = b.slot;
        end
      end

      if (dir_start && !start_busy) begin
        automatic int w = dir_walk;
        automatic int slot = dir_slot;
        expect_res[w] = walk(mem, key_s1_mode[slot], key_s1_root[slot], key_s2_mode[slot],
                             key_s2_root[slot], dir_page);
        walk_slot[w] = slot;
        walk_page[w] = dir_page;
        walk_epoch[w] = epoch[slot];
        phase[w] = W_RUN;
        if (dir_via_l1) begin
          automatic lookup_t lk;
          lk.walk = w;
          lk.slot = slot;
          lk.page = dir_page;
          lk.l1   = cycle + 1;
          lk.dead = 0;
          lookups.push_back(lk);
          fe_vld_l1  <= 1'b1;
          fe_page_l1 <= dir_page;
          fe_slot_l1 <= 4'(slot);
        end else begin
          fe_wst_vld   <= 1'b1;
          fe_wst_walk  <= WALK_W'(w);
          fe_wst_page  <= dir_page;
          fe_wst_slot  <= 4'(slot);
          fe_wst_epoch <= epoch[slot];
        end
        dir_start = 0;
      end else if (traffic_on && $urandom_range(99) < start_pct) begin
        automatic int candidates[$];
        automatic int planned = 0;
        foreach (phase[w]) if (phase[w] == W_RUN) planned++;
        foreach (phase[w]) if (phase[w] == W_IDLE) candidates.push_back(w);
        if (candidates.size() > 0 && planned < WALKS) begin
          automatic int w = candidates[$urandom_range(candidates.size()-1)];
          automatic int slot = $urandom_range(SLOTS - 1);
          automatic bit [37:0] page = pages[slot][$urandom_range(pages[slot].size()-1)];
          automatic bit via_l1 = $urandom_range(99) < lookup_pct;
          if (via_l1 || !start_busy) begin
            expect_res[w] = walk(mem, key_s1_mode[slot], key_s1_root[slot], key_s2_mode[slot],
                                 key_s2_root[slot], page);
            walk_slot[w] = slot;
            walk_page[w] = page;
            walk_epoch[w] = epoch[slot];
            phase[w] = W_RUN;
          end
          if (via_l1) begin
            automatic lookup_t lk;
            lk.walk = w;
            lk.slot = slot;
            lk.page = page;
            lk.l1   = cycle + 1;
            lk.dead = kill_next[slot];
            lookups.push_back(lk);
            fe_vld_l1  <= 1'b1;
            fe_page_l1 <= page;
            fe_slot_l1 <= 4'(slot);
          end else if (!start_busy) begin
            fe_wst_vld   <= 1'b1;
            fe_wst_walk  <= WALK_W'(w);
            fe_wst_page  <= page;
            fe_wst_slot  <= 4'(slot);
            fe_wst_epoch <= epoch[slot];

            // now and then the slot dies in the start cycle itself
            if (kill_rate > 0 && $urandom_range(99) < 5) kill_next[slot] = 1'b1;
          end
        end
      end

      // epochs follow the kills
      foreach (kill_next[slot]) if (kill_next[slot]) epoch[slot] = epoch[slot] + 1;
      ctx_kill <= kill_next;

      running = 0;
      foreach (phase[w]) if (phase[w] == W_RUN) running++;
      if (running > max_running) max_running = running;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // test sequence
  int passed;
  int failed;

  task automatic run_walks(int count, int limit);
    int target = walks_done + count;
    longint stop = cycle + limit;
    traffic_on = 1;
    while (walks_done < target && cycle < stop) @(posedge clk);
    traffic_on = 0;
    while (free_walks() < WALK_ENTRIES && cycle < stop + 2000) @(posedge clk);
    if (cycle >= stop) fail("timeout");
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // New keys reuse the VMIDs and slots, so the caches must forget the old
  // ones, as a fence would make them.
  task automatic new_keys();
    build_keys();
    forget_req = 1;
    repeat (3) @(posedge clk);
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask


  // Observation for the directed tests, on the falling edge. A start of a
  // walk clears its records.
  longint start_at[WALK_ENTRIES];
  longint ar_at[WALK_ENTRIES][$];
  longint beat_at[WALK_ENTRIES][$];
  longint fin_at[WALK_ENTRIES];
  bit [RS_W-1:0] fin_res[WALK_ENTRIES];
  longint self_at[WALK_ENTRIES];
  bit [RS_W-1:0] self_res[WALK_ENTRIES];
  longint fill_shown[WALK_ENTRIES][$];
  int lvl_trace[WALK_ENTRIES][$];
  longint lvl_change_at[WALK_ENTRIES][$];
  int lvl_last[WALK_ENTRIES];

  always @(negedge clk) begin
    if (rst_n) begin
      if (fe_wst_vld) begin
        automatic int w = fe_wst_walk;
        start_at[w] = cycle;
        ar_at[w].delete();
        beat_at[w].delete();
        fin_at[w] = -1;
        self_at[w] = -1;
        fill_shown[w].delete();
        lvl_trace[w].delete();
        lvl_change_at[w].delete();
        lvl_last[w] = -1;
      end
      if (ptw_rd_vld && axi_rd_rdy) ar_at[read_walk()].push_back(cycle);
      if (axi_rsp_vld) beat_at[id_walk[axi_rsp_id]].push_back(cycle);
      if (ptw_fin_vld) begin
        fin_at[ptw_fin_walk]  = cycle;
        fin_res[ptw_fin_walk] = ptw_fin_res;
      end
      if (ptw_self_vld) begin
        self_at[ptw_self_walk]  = cycle;
        self_res[ptw_self_walk] = ptw_res_all[ptw_self_walk*RS_W+:RS_W];
      end
      if (ptw_fill_vld) fill_shown[ptw_fill_walk].push_back(cycle);
      foreach (lvl_last[w]) begin
        automatic int shown = int'(ptw_lvl_all[2*w+:2]);
        if (fe_wst_vld && fe_wst_walk == w) continue;
        if (shown != lvl_last[w]) begin
          lvl_trace[w].push_back(shown);
          lvl_change_at[w].push_back(cycle);
          lvl_last[w] = shown;
        end
      end
    end
  end

  // A page of the slot whose reference walk is OK, non-global, and ends in a
  // first-stage leaf at the given level. With keep above zero, the page
  // number above bit keep is that of base.
  task automatic find_page(int slot, int level, bit [37:0] base, int keep, output bit [37:0] page);
    for (int n = 0; n < 4000; n++) begin
      automatic bit [37:0] raw = {$urandom(), $urandom()};
      automatic walk_result_t e;
      if (keep > 0) raw = (base & ~((38'(1) << keep) - 1)) | (raw & ((38'(1) << keep) - 1));
      page = canonical(key_s1_mode[slot], key_s2_mode[slot], raw);
      if (keep > 0 && (page >> keep) != (base >> keep)) continue;
      if (keep > 9 && (((page ^ base) >> 9) & ((38'(1) << (keep - 9)) - 1)) == 0) continue;
      e = walk(mem, key_s1_mode[slot], key_s1_root[slot], key_s2_mode[slot], key_s2_root[slot],
               page);
      if (ok(e) && e.s1_level == level && !e.s1_perm[4]) return;
    end
    fail($sformatf("no page with a level-%0d leaf for slot %0d", level, slot));
  endtask

  // start a walk and return in its start cycle, on the falling edge
  task automatic start_walk(int w, int slot, bit [37:0] page, bit via_l1);
    @(negedge clk);
    dir_walk   = w;
    dir_slot   = slot;
    dir_page   = page;
    dir_via_l1 = via_l1;
    dir_start  = 1;
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      if (fe_wst_vld && fe_wst_walk == w) return;
    end
    fail($sformatf("walk %0d did not start", w));
  endtask

  task automatic wait_free(int w);
    for (int n = 0; n < 20000; n++) begin
      if (phase[w] == W_IDLE) return;
      @(negedge clk);
    end
    fail($sformatf("walk %0d not freed", w));
  endtask

  task automatic pulse_cancel(int w);
    cancel_pulse[w] = 1'b1;
    @(negedge clk);
    cancel_pulse[w] = 1'b0;
  endtask

  // The level trace of a walk from the cycle after its start: the levels it
  // showed, each change one cycle after the check of a first-stage non-leaf
  // PTE, and every such check followed by a change.
  task automatic check_levels(int w, string name, int expect_levels[$]);
    automatic int narrowing = 0;
    automatic bit same = lvl_trace[w].size() == expect_levels.size();
    foreach (expect_levels[n]) if (same && lvl_trace[w][n] != expect_levels[n]) same = 0;
    if (!same) begin
      automatic string got = "";
      automatic string want = "";
      foreach (lvl_trace[w][n]) got = {got, $sformatf(" %0d", lvl_trace[w][n])};
      foreach (expect_levels[n]) want = {want, $sformatf(" %0d", expect_levels[n])};
      fail($sformatf("%s: walk %0d showed levels%s, expected%s", name, w, got, want));
      return;
    end
    if (lvl_change_at[w][0] != start_at[w] + 1)
      fail($sformatf(
           "%s: first level shown at %0d, start at %0d", name, lvl_change_at[w][0], start_at[w]));
    foreach (check_kind[w][n]) if (check_kind[w][n] == 1) narrowing++;
    if (narrowing != lvl_trace[w].size() - 1)
      fail($sformatf(
           "%s: %0d first-stage non-leaf checks, %0d level changes",
           name,
           narrowing,
           lvl_trace[w].size() - 1
           ));
    for (int n = 1; n < lvl_change_at[w].size(); n++) begin
      automatic bit found = 0;
      foreach (check_at[w][k])
      if (check_kind[w][k] == 1 && check_at[w][k] + 1 == lvl_change_at[w][n]) found = 1;
      if (!found)
        fail($sformatf(
             "%s: level change at %0d not after a first-stage non-leaf check",
             name,
             lvl_change_at[w][n]
             ));
    end
  endtask

  // the walk finished with RETRY at the check of its last R beat, after no
  // further read, and showed no fill after the cancel
  task automatic check_cancelled(int w, string name, longint cancel_at, int beats);
    if (beat_at[w].size() != beats || ar_at[w].size() != beats)
      fail($sformatf(
           "%s: %0d reads and %0d beats, expected %0d",
           name,
           ar_at[w].size(),
           beat_at[w].size(),
           beats
           ));
    else if (fin_at[w] != beat_at[w][beats-1] + 1)
      fail($sformatf("%s: finish at %0d, last beat at %0d", name, fin_at[w], beat_at[w][beats-1]));
    if (!fin_res[w][RS_W-1]) fail($sformatf("%s: finished without the retry bit", name));
    foreach (fill_shown[w][n])
      if (fill_shown[w][n] > cancel_at)
        fail($sformatf("%s: fill shown at %0d after the cancel", name, fill_shown[w][n]));
  endtask

  // A walk of the same page from L3 starts at the deepest table that walks
  // which were not cancelled put into the non-leaf cache.
  task automatic check_descriptor(int w, int slot, bit [37:0] page, string name, int level);
    start_walk(w, slot, page, 1);
    if (!fe_wst_ws[WS_W-1] || int'(fe_wst_ws[WS_W-2-:2]) != level)
      fail($sformatf(
           "%s: descriptor hit %0d level %0d, expected level %0d",
           name,
           fe_wst_ws[WS_W-1],
           int'(fe_wst_ws[WS_W-2-:2]),
           level
           ));
    wait_free(w);
  endtask

  task automatic directed_setup();
    new_keys();
    mem.fault_rate = 0;
    mem.error_rate = 0;
    mem.wide_rate = 0;
    ar_stall_pct = 0;
    fill_stall_pct = 0;
    kill_rate = 0;
    gfl_rate = 0;
    cancel_rate = 0;
  endtask

  task automatic test_levels();
    bit [37:0] page;
    bit [37:0] near;
    int first_error = errors;

    directed_setup();
    find_page(0, 0, '0, 0, page);
    start_walk(0, 0, page, 0);
    wait_free(0);
    check_levels(0, "sv39", '{2, 1, 0});

    find_page(1, 0, '0, 0, page);
    start_walk(0, 1, page, 0);
    wait_free(0);
    check_levels(0, "sv48", '{3, 2, 1, 0});

    find_page(1, 3, '0, 0, page);
    start_walk(1, 1, page, 0);
    wait_free(1);
    check_levels(1, "sv48 terapage", '{3});
    if (fill_shown[1].size() == 0 || int'(ptw_lvl_all[2+:2]) != 3)
      fail("sv48 terapage: no fill, or the level moved after the free");

    // A first walk fills the non-leaf cache. A walk in another 2 MiB of the
    // same 1 GiB starts at the level-1 table, one in the same 2 MiB at the
    // level-0 table.
    find_page(0, 0, '0, 0, page);
    start_walk(2, 0, page, 0);
    wait_free(2);
    find_page(0, 0, page, 18, near);
    check_descriptor(2, 0, near, "sv39 level-1 start", 1);
    check_levels(2, "sv39 level-1 start", '{1, 0});
    find_page(0, 0, page, 9, near);
    check_descriptor(3, 0, near, "sv39 level-0 start", 0);
    check_levels(3, "sv39 level-0 start", '{0});

    // nested: the G-stage reads for the tables and the final address leave
    // the level
    if (HYP != 0) begin
      int g_checks = 0;
      directed_setup();
      find_page(2, 0, '0, 0, page);
      start_walk(4, 2, page, 0);
      wait_free(4);
      check_levels(4, "sv39 over sv39x4", '{2, 1, 0});
      foreach (check_kind[4][n]) if (check_kind[4][n] == 0) g_checks++;
      if (g_checks < 3) fail($sformatf("sv39 over sv39x4: only %0d G-stage checks", g_checks));
      $display("nested walk: %0d reads, %0d of them G-stage", check_kind[4].size(), g_checks);
    end
    finish_test("first-stage level: sv39, sv48, terapage, non-leaf cache starts, nested",
                first_error);
  endtask

  task automatic test_cancels();
    bit [37:0] page;
    bit [37:0] other;
    longint cancel_at;
    int first_error = errors;
    int held;
    int next;

    // between reads: no read follows the cancel, the outstanding read's
    // check retries, and that check fills no walk cache
    directed_setup();
    find_page(1, 0, '0, 0, page);
    start_walk(3, 1, page, 0);
    while (ar_at[3].size() < 2) @(negedge clk);
    repeat (3) @(negedge clk);
    if (axi_rsp_vld && id_walk[axi_rsp_id] == 3) fail("between reads: an R beat in the cancel cycle");
    cancel_at = cycle;
    pulse_cancel(3);
    wait_free(3);
    check_cancelled(3, "between reads", cancel_at, 2);
    check_descriptor(3, 1, page, "between reads", 2);
    check_levels(3, "walk after a cancel", '{2, 1, 0});
    finish_test("cancel between reads", first_error);

    // in the cycle of the second R beat, and in its check cycle
    for (int in_check = 0; in_check < 2; in_check++) begin
      automatic int beats = 0;
      first_error = errors;
      directed_setup();
      find_page(1, 0, '0, 0, page);
      start_walk(3, 1, page, 0);
      while (beats < 2) begin
        @(negedge clk);
        if (axi_rsp_vld && id_walk[axi_rsp_id] == 3) beats++;
      end
      if (in_check) @(negedge clk);
      cancel_at = cycle;
      pulse_cancel(3);
      wait_free(3);
      check_cancelled(3, in_check ? "check cycle" : "R beat", cancel_at, 2);
      check_descriptor(3, 1, page, in_check ? "check cycle" : "R beat", 2);
      finish_test(in_check ? "cancel in the check cycle" : "cancel in the cycle of an R beat",
                  first_error);
    end

    // A finished walk holds its fill while fill_rdy is low. The cancel drops
    // it with ptw_filled in the next cycle, and the other walk's fill is
    // shown from that cycle.
    first_error = errors;
    directed_setup();
    fill_block = 1;
    find_page(0, 0, '0, 0, page);
    find_page(0, 0, '0, 0, other);
    start_walk(4, 0, page, 0);
    start_walk(5, 0, other, 0);
    while (!(phase[4] == W_FILL && phase[5] == W_FILL)) @(negedge clk);
    repeat (2) @(negedge clk);
    held = ptw_fill_walk;
    next = held == 4 ? 5 : 4;
    if (!ptw_fill_vld) fail("held fill: no fill shown");
    cancel_at = cycle;
    pulse_cancel(held);
    if (!ptw_filled[held]) fail("held fill: no filled pulse in the cycle after the cancel");
    if (!(ptw_fill_vld && ptw_fill_walk == next))
      fail("held fill: the other fill is not shown in the cycle after the cancel");
    repeat (5) @(negedge clk);
    fill_block = 0;
    wait_free(held);
    wait_free(next);
    foreach (fill_shown[held][n])
      if (fill_shown[held][n] > cancel_at) fail("held fill: shown again after the cancel");
    if (fin_res[held][RS_W-1] || fin_res[next][RS_W-1])
      fail("held fill: a walk finished with retry");
    finish_test("cancel of a finished walk holding its fill", first_error);

    // in the start cycle the start wins, also over an earlier cancel
    first_error = errors;
    directed_setup();
    find_page(0, 0, '0, 0, page);
    start_walk(3, 0, page, 0);
    pulse_cancel(3);
    wait_free(3);
    if (fin_at[3] < 0 || fin_res[3][RS_W-1]) fail("start cycle: the walk did not finish OK");
    if (fill_shown[3].size() == 0) fail("start cycle: no fill");
    check_levels(3, "start cycle", '{2, 1, 0});
    finish_test("cancel in the start cycle", first_error);
  endtask

  // With ARREADY low, the first read of walk 0 waits on AR and those of
  // walks 1 to 3 in the AR queue. A cancel of walks 1 and 2 frees their
  // contexts in the cancel cycle, so a walk started in the next cycle takes
  // context 1. Both finish on ptw_drop in the cancel cycle and show the retry
  // bit alone from the next, their reads are never presented, and the other
  // walks finish as usual once ARREADY rises.
  task automatic test_drops();
    bit [37:0] page;
    longint cancel_at;
    int first_error = errors;
    int drops_before;
    int pairs_before;

    directed_setup();
    ar_stall_pct = 100;
    for (int w = 0; w < 4; w++) begin
      find_page(0, 0, '0, 0, page);
      start_walk(w, 0, page, 0);
    end
    find_page(0, 0, '0, 0, page);
    repeat (2) @(negedge clk);
    if (!m_axi_arvalid || axi_rd_queued != 6'b001110)
      fail($sformatf("queued reads: ARVALID %0d, queued %b", m_axi_arvalid, axi_rd_queued));
    drops_before = drops_seen;
    pairs_before = times_covered("two drops in one cycle");
    cancel_at = cycle;
    cancel_pulse[1] = 1'b1;
    cancel_pulse[2] = 1'b1;
    dir_walk = 5;
    dir_slot = 0;
    dir_page = page;
    dir_via_l1 = 0;
    dir_start = 1;
    @(negedge clk);
    cancel_pulse = '0;
    if (axi_rd_queued != 6'b001000) fail($sformatf("queued %b after the cancel", axi_rd_queued));
    if (!ptw_start_rdy) fail("no free context in the cycle after the cancel");
    if (!(fe_wst_vld && fe_wst_walk == 5))
      fail("walk 5 did not start in the cycle after the cancel");
    for (int w = 1; w < 3; w++) begin
      if (!ptw_filled[w])
        fail($sformatf("walk %0d: no filled pulse in the cycle after its drop", w));
      if (ptw_res_all[w*RS_W+:RS_W] != DROP_RES)
        fail($sformatf("walk %0d: result %h after its drop", w, ptw_res_all[w*RS_W+:RS_W]));
    end
    repeat (20) @(negedge clk);
    ar_stall_pct = 0;
    foreach (phase[w]) if (w < 6) wait_free(w);
    if (drops_seen != drops_before + 2) fail($sformatf("%0d drops", drops_seen - drops_before));
    if (times_covered("two drops in one cycle") != pairs_before + 1)
      fail("the drops were not in one cycle");
    for (int w = 1; w < 3; w++) begin
      if (ar_at[w].size() != 1 || beat_at[w].size() != 0)
        fail($sformatf(
             "walk %0d: %0d reads requested and %0d beats", w, ar_at[w].size(), beat_at[w].size()));
      if (drop_at[w] != cancel_at || fin_at[w] >= 0)
        fail($sformatf(
             "walk %0d: drop at %0d, finish on ptw_fin at %0d, cancel at %0d",
             w,
             drop_at[w],
             fin_at[w],
             cancel_at
             ));
    end
    foreach (fin_at[w])
      if ((w == 0 || w == 3 || w == 5) && (fin_at[w] < 0 || fin_res[w][RS_W-1]))
        fail($sformatf("walk %0d did not finish OK", w));
    if (start_at[5] != cancel_at + 1) fail($sformatf("walk 5 started at %0d", start_at[5]));
    finish_test("cancel of walks whose reads wait in the AR queue", first_error);
  endtask

  // Walk 0 reads one PTE with ARREADY high. Then ARREADY falls and walks 1
  // to 3 start, so the read of walk 1 waits on AR and those of walks 2 and 3
  // in the AR queue. Walks 2 and 3 are cancelled in the check cycle of walk
  // 0's R beat, and they finish on ptw_drop in the cycle in which walk 0
  // finishes on ptw_fin_*.
  task automatic test_drop_beside_fin();
    bit [37:0] page;
    longint cancel_at;
    int first_error = errors;
    int beside_before;

    directed_setup();
    find_page(0, 2, '0, 0, page);
    start_walk(0, 0, page, 0);
    while (inflight.size() == 0) @(negedge clk);
    ar_stall_pct = 100;
    @(negedge clk);
    for (int w = 1; w < 4; w++) begin
      find_page(0, 0, '0, 0, page);
      start_walk(w, 0, page, 0);
    end
    repeat (2) @(negedge clk);
    if (!m_axi_arvalid || axi_rd_queued != 6'b001100 || inflight.size() != 1)
      fail($sformatf(
           "queued reads: ARVALID %0d, queued %b, %0d reads at the memory",
           m_axi_arvalid,
           axi_rd_queued,
           inflight.size()
           ));
    beside_before = times_covered("drop beside a finish");
    while (!(axi_rsp_vld && id_walk[axi_rsp_id] == 0)) @(negedge clk);
    @(negedge clk);
    cancel_at = cycle;
    cancel_pulse[2] = 1'b1;
    cancel_pulse[3] = 1'b1;
    @(negedge clk);
    cancel_pulse = '0;
    if (drop_at[2] != cancel_at || drop_at[3] != cancel_at)
      fail($sformatf("drops at %0d and %0d, cancel at %0d", drop_at[2], drop_at[3], cancel_at));
    if (fin_at[0] != cancel_at || fin_res[0][RS_W-1])
      fail($sformatf(
           "walk 0 finished at %0d, retry %0d, cancel at %0d",
           fin_at[0],
           fin_res[0][RS_W-1],
           cancel_at
           ));
    if (times_covered("drop beside a finish") != beside_before + 1)
      fail("no drop beside a finish on ptw_fin");
    ar_stall_pct = 0;
    for (int w = 0; w < 4; w++) wait_free(w);
    if (fin_at[1] < 0 || fin_res[1][RS_W-1]) fail("walk 1 did not finish OK");
    finish_test("drops beside a finish on ptw_fin", first_error);
  endtask

  // First held read after reset on the last context. Walks 0 to 4 (three
  // reads) take contexts 0 to 4 and walk 5 (four reads) context 5. With a
  // fixed memory delay walk 0 finishes before walk 5's third R beat, and walk
  // 6 starts in that beat's check cycle, so walk 5's fourth read is held and
  // must leave in the next cycle. Every other read leaves in its start or
  // check cycle, and every walk finishes within FIRST_HELD_BOUND cycles.
  localparam int FIRST_HELD_BOUND = 250;

  task automatic test_first_held();
    bit [37:0] page;
    bit [37:0] extra_page;
    longint stop;
    longint released;
    int first_error = errors;
    int late_walk = WALKS - 1;
    int extra_walk = WALKS;
    int held = -1;

    directed_setup();
    mem_delay = 40;
    reset_block(3);
    released = cycle;

    // six walks, one a context
    for (int w = 0; w < WALKS; w++) begin
      automatic int slot = (w == late_walk) ? 1 : 0;
      find_page(slot, 0, '0, 0, page);
      start_walk(w, slot, page, 0);
    end
    find_page(0, 0, '0, 0, extra_page);
    @(negedge clk);
    if (ptw_start_rdy) fail("first held read: a context is free after six starts");
    if (walk_id[late_walk] != WALKS - 1)
      fail($sformatf("first held read: walk %0d took context %0d", late_walk, walk_id[late_walk]));

    // start beside walk 5's next check once walk 0 is done
    stop = cycle + 1000;
    while (fin_at[0] < 0 && cycle < stop) @(negedge clk);
    meet_slot = 0;
    meet_page = extra_page;
    meet_start_walk = extra_walk;
    meet_walk = late_walk;

    while (cycle < stop && (meet_walk >= 0 || free_walks() < WALK_ENTRIES)) @(negedge clk);
    if (cycle >= stop) fail("first held read: timeout");
    meet_walk = -1;

    // the start meets a check that reads
    if (start_at[extra_walk] < released) begin
      fail($sformatf("first held read: walk %0d did not start", extra_walk));
    end else begin
      foreach (beat_at[late_walk][n])
      if (beat_at[late_walk][n] + 1 == start_at[extra_walk]) held = n + 1;
      if (held < 0)
        fail($sformatf(
             "first held read: walk %0d started at %0d, not in a check cycle of walk %0d",
             extra_walk,
             start_at[extra_walk],
             late_walk
             ));
      else if (held >= expect_res[late_walk].reads.size())
        fail($sformatf("first held read: walk %0d needed no read after beat %0d", late_walk, held));
      else
        $display(
            "first held read: walk %0d read %0d at %0d", late_walk, held, start_at[extra_walk]
        );
    end

    // read timing and the bound
    for (int w = 0; w <= extra_walk; w++) begin
      if (start_at[w] < released || fin_at[w] < 0) begin
        fail($sformatf("first held read: walk %0d did not finish", w));
      end else if (fin_at[w] - start_at[w] > FIRST_HELD_BOUND) begin
        fail($sformatf("first held read: walk %0d took %0d cycles", w, fin_at[w] - start_at[w]));
      end
      foreach (ar_at[w][n]) begin
        automatic longint due = (n == 0) ? start_at[w] : -1;
        if (n > 0 && n <= beat_at[w].size()) due = beat_at[w][n-1] + 1;
        if (w == late_walk && n == held) due++;
        if (ar_at[w][n] != due)
          fail($sformatf(
               "first held read: walk %0d read %0d at %0d, expected %0d", w, n, ar_at[w][n], due));
      end
    end
    if (held > 0 && ar_at[late_walk].size() <= held)
      fail($sformatf("first held read: walk %0d's held read %0d never left", late_walk, held));

    mem_delay = 0;
    reset_block(3);
    finish_test("first held read after reset on the last context", first_error);
  endtask

  // Walks that read nothing. Slots 10 and 12 have their vsatp roots beyond
  // the guest-physical range, so every walk they start reads nothing.
  function automatic bit [37:0] any_page(int slot);
    return canonical(key_s1_mode[slot], key_s2_mode[slot], {$urandom(), $urandom()});
  endfunction

  function automatic bit [63:0] root_gpa(int slot, bit [37:0] page);
    automatic int top = s1_top(slot);
    return (64'(key_s1_root[slot]) << 12) + 64'((page >> (9 * top)) & 38'h1FF) * 8;
  endfunction

  function automatic burst_t burst_of(int w, int slot, bit [37:0] page, int kill);
    burst_t b;
    b.walk = w;
    b.slot = slot;
    b.page = page;
    b.kill = kill;
    return b;
  endfunction

  // a page of the slot whose reference walk reads at least min_reads times
  task automatic find_long_page(int slot, int min_reads, output bit [37:0] page);
    for (int n = 0; n < 4000; n++) begin
      automatic walk_result_t e;
      page = any_page(slot);
      e = walk(mem, key_s1_mode[slot], key_s1_root[slot], key_s2_mode[slot], key_s2_root[slot],
               page);
      if (e.reads.size() >= min_reads) return;
    end
    fail($sformatf("no page with %0d reads for slot %0d", min_reads, slot));
  endtask

  // the finish on ptw_self one cycle after the start, with the fault at the
  // root's guest-physical address and the retry bit as given
  task automatic check_self(int w, string name, bit retry);
    automatic bit [RS_W-1:0] got = self_res[w];
    if (self_at[w] != start_at[w] + 1)
      fail($sformatf("%s: walk %0d started at %0d and finished on ptw_self at %0d", name, w,
                     start_at[w], self_at[w]));
    if (fin_at[w] >= 0) fail($sformatf("%s: walk %0d finished on ptw_fin too", name, w));
    if (got[RS_W-1] != retry)
      fail($sformatf("%s: walk %0d retry bit %0d, expected %0d", name, w, got[RS_W-1], retry));
    if (!retry && (int'(got[RS_W-2-:2]) != ST_GPF || !got[RS_W-6] ||
                   got[RS_W-7-:64] != root_gpa(walk_slot[w], walk_page[w])))
      fail($sformatf("%s: walk %0d status %0d implicit %0d gpa %h, expected a GPF at %h", name, w,
                     int'(got[RS_W-2-:2]), got[RS_W-6], got[RS_W-7-:64],
                     root_gpa(walk_slot[w], walk_page[w])));
    if (ar_at[w].size() != 0) fail($sformatf("%s: walk %0d asked for a read", name, w));
  endtask

  // Six walks that read nothing start one a cycle while four nested walks
  // keep an R beat on the port in every cycle. Each finishes one cycle after
  // its start, beside the beats, on the two contexts the nested walks leave.
  task automatic test_self_burst();
    bit [37:0] page;
    longint first;
    longint last;
    int first_error = errors;
    int quiet = 0;
    bit window = 0;
    bit done = 0;
    int runs[$] = '{4, 5, 6, 7, 8, 9};

    directed_setup();
    mem_delay = 1;
    r_hold = 1;
    for (int w = 0; w < 4; w++) begin
      find_long_page(3, 15, page);
      start_walk(w, 3, page, 0);
    end
    while (inflight.size() < 4) @(negedge clk);
    @(negedge clk);
    r_hold = 0;
    foreach (runs[n]) begin
      automatic int slot = n % 2 ? 12 : 10;
      burst.push_back(burst_of(runs[n], slot, any_page(slot), 0));
    end
    for (int n = 0; n < 40 && !done; n++) begin
      @(negedge clk);
      if (fe_wst_vld && fe_wst_walk == runs[0]) window = 1;
      if (window && !axi_rsp_vld) quiet++;
      if (ptw_self_vld && ptw_self_walk == runs[$]) done = 1;
    end
    @(negedge clk);
    first = start_at[runs[0]];
    last  = self_at[runs[$]];
    if (last < 0 || last != first + runs.size())
      fail($sformatf("self burst: starts from %0d, last finish at %0d", first, last));
    if (quiet != 0) fail($sformatf("self burst: %0d cycles without an R beat", quiet));
    foreach (runs[n]) begin
      if (start_at[runs[n]] != first + n)
        fail($sformatf("self burst: walk %0d started at %0d", runs[n], start_at[runs[n]]));
      if (walk_id[runs[n]] != 4 + n % 2)
        fail($sformatf("self burst: walk %0d on context %0d", runs[n], walk_id[runs[n]]));
      check_self(runs[n], "self burst", 0);
    end
    for (int w = 0; w < 10; w++) wait_free(w);
    for (int w = 0; w < 4; w++)
      if (fin_at[w] < 0 || fin_res[w][RS_W-1])
        fail($sformatf("self burst: walk %0d did not finish", w));
    mem_delay = 0;
    finish_test("walks that read nothing, one a cycle among R beats", first_error);
  endtask

  // One walk that reads nothing starts in the cycle its slot is killed and
  // finishes with the retry bit. The next one has its slot killed in its
  // finish cycle and keeps the fault that its start wrote.
  task automatic test_self_kill();
    int first_error = errors;

    directed_setup();
    burst.push_back(burst_of(0, 12, any_page(12), 1));
    burst.push_back(burst_of(1, 10, any_page(10), 2));
    repeat (4) @(negedge clk);
    wait_free(0);
    wait_free(1);
    check_self(0, "kill in the start cycle", 1);
    check_self(1, "kill in the finish cycle", 0);
    if (start_at[1] != start_at[0] + 1) fail("self kill: the starts were not back to back");
    finish_test("walk that reads nothing, killed in its start cycle and in the next", first_error);
  endtask

  // Five walks wait for their R beats, so a walk that reads nothing takes the
  // last context. It asks for no read and leaves no AR with its ID, and the
  // context takes the next start two cycles after its own: another walk
  // that reads nothing, and then a walk whose first read has that ID.
  task automatic test_self_context();
    bit [37:0] page;
    int first_error = errors;
    int last_id = WALKS - 1;
    longint rdy_low[$];
    bit window = 0;
    bit done = 0;

    directed_setup();
    r_hold = 1;
    for (int w = 0; w < WALKS - 1; w++) begin
      find_page(0, 0, '0, 0, page);
      start_walk(w, 0, page, 0);
    end
    find_page(0, 0, '0, 0, page);
    while (inflight.size() < WALKS - 1) @(negedge clk);
    burst.push_back(burst_of(5, 10, any_page(10), 0));
    burst.push_back(burst_of(-1, 0, '0, 0));
    burst.push_back(burst_of(6, 12, any_page(12), 0));
    burst.push_back(burst_of(-1, 0, '0, 0));
    burst.push_back(burst_of(7, 0, page, 0));
    for (int n = 0; n < 20 && !done; n++) begin
      @(negedge clk);
      if (fe_wst_vld && fe_wst_walk == 5) window = 1;
      if (window && !ptw_start_rdy) rdy_low.push_back(cycle);
      if (window) begin
        if (ptw_rd_vld && int'(ptw_rd_id) == last_id)
          fail("self context: read requested on its context");
        if (m_axi_arvalid && int'(m_axi_arid) == last_id) fail("self context: its ID on AR");
        if (axi_rd_queued[last_id]) fail("self context: a read queued on its context");
      end
      if (ptw_self_vld && ptw_self_walk == 6) window = 0;
      if (fe_wst_vld && fe_wst_walk == 7) done = 1;
    end
    @(negedge clk);
    if (start_at[6] != start_at[5] + 2 || start_at[7] != start_at[6] + 2)
      fail($sformatf(
           "self context: starts at %0d, %0d and %0d", start_at[5], start_at[6], start_at[7]));
    if (rdy_low.size() != 2 || rdy_low[0] != start_at[5] + 1 || rdy_low[1] != start_at[6] + 1)
      fail($sformatf("self context: ptw_start_rdy low in %0d cycles", rdy_low.size()));
    foreach (walk_id[w])
      if (w >= 5 && w <= 7 && walk_id[w] != last_id)
        fail($sformatf("self context: walk %0d on context %0d", w, walk_id[w]));
    if (ar_at[7].size() == 0 || ar_at[7][0] != start_at[7])
      fail("self context: the walk after them did not read in its start cycle");
    r_hold = 0;
    for (int w = 0; w < 8; w++) wait_free(w);
    check_self(5, "self context", 0);
    check_self(6, "self context", 0);
    finish_test("walks that read nothing use no AXI ID and free their context after two cycles",
                first_error);
  endtask

  string need_cancel[$] = '{
      "cancel running",
      "cancel finished",
      "held fill of a cancelled walk",
      "drop queued"
  };

  initial begin
    int first_error;
    int seed = SEED;
    cancel_pulse = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    mem = new();
    build_keys();
    start_pct = 50;
    ar_stall_pct = 30;
    fill_stall_pct = 40;
    kill_rate = 0;
    gfl_rate = 0;
    lookup_pct = 60;
    reset_block(3);

    // A check-cycle read that meets a start waits in its context's register
    // and leaves in the next cycle. Walk 5's second read is made to meet walk
    // 0's start, as the first read to wait after reset, so the round-robin
    // pointer of waiting reads is at its reset value when it picks walk 5's
    // context. That is context 0, the first taken after reset, and
    // test_first_held covers the highest one.
    first_error = errors;
    begin
      automatic int slot = 0;
      automatic int done_before = walks_done;
      automatic int pick = -1;
      automatic longint stop;
      automatic walk_result_t probe;
      foreach (pages[slot][n]) begin
        probe = walk(
            mem,
            key_s1_mode[slot],
            key_s1_root[slot],
            key_s2_mode[slot],
            key_s2_root[slot],
            pages[slot][n]
        );
        if (pick < 0 && probe.reads.size() >= 2) pick = n;
      end
      if (pick < 0) begin
        fail("no page of slot 0 with two reads");
      end else begin
        meet_walk = 5;
        meet_start_walk = 0;
        meet_slot = slot;
        meet_page = pages[slot][(pick+1)%pages[slot].size()];
        direct_walk = 5;
        direct_slot = slot;
        direct_page = pages[slot][pick];
        direct_req = 1;
        stop = cycle + 2000;
        while (cycle < stop && walks_done < done_before + 2) @(posedge clk);
        while (cycle < stop && free_walks() < WALK_ENTRIES) @(posedge clk);
        if (cycle >= stop) fail("timeout");
        else if (start_cycle[0] != meet_beat + 1)
          fail($sformatf(
               "walk 0 started at %0d, not in walk 5's check cycle %0d",
               start_cycle[0],
               meet_beat + 1
               ));
        else if (second_read_at[5] != start_cycle[0] + 1)
          fail($sformatf(
               "walk 5's second read left at %0d, expected %0d",
               second_read_at[5],
               start_cycle[0] + 1
               ));
      end
    end
    reset_block(3);
    finish_test("a waiting read is the first after reset", first_error);

    // random walks of every kind with backpressure and errors
    first_error = errors;
    repeat (6) begin
      new_keys();
      run_walks(500, 100000);
    end
    $display("random: %0d walks, at most %0d running at once", walks_done, max_running);
    if (max_running < WALKS) fail("never six walks at once");
    finish_test("random walks with backpressure and errors", first_error);

    // kills in flight
    first_error = errors;
    kill_rate   = 20;
    repeat (3) begin
      new_keys();
      run_walks(1000, 200000);
    end
    kill_rate = 0;
    $display("kills: %0d walks killed", walks_killed);
    finish_test("kills in flight", first_error);

    // G-stage TLB flushes among walks, lookups and kills
    first_error = errors;
    kill_rate = 4;
    gfl_rate = 15;
    repeat (2) begin
      new_keys();
      run_walks(1000, 200000);
    end
    kill_rate = 0;
    gfl_rate  = 0;
    finish_test("walk-cache flushes and kills", first_error);

    // reset in mid-traffic, then a start in the first cycle after it
    first_error = errors;
    traffic_on  = 1;
    repeat (300) @(posedge clk);
    start_pct  = 100;
    lookup_pct = 0;
    reset_block(4);
    @(posedge clk);
    #1;
    if (!fe_wst_vld) fail("no start in the first cycle after reset");
    start_pct  = 50;
    lookup_pct = 60;
    run_walks(500, 100000);
    finish_test("reset in traffic", first_error);

    // walker overhead with ARREADY high
    first_error = errors;
    ar_stall_pct = 0;
    mem.error_rate = 0;
    start_pct = 100;
    lookup_pct = 80;
    new_keys();
    measure = 1;
    run_walks(3000, 400000);
    measure = 0;
    $display("reads per walk with warm caches (OK walks):");
    foreach (warm_walks[kind]) begin
      $display("  %-14s %5d walks, %5.2f reads cold, %5.2f reads warm", kind, warm_walks[kind],
               real'(cold_reads[kind]) / real'(warm_walks[kind]),
               real'(warm_reads[kind]) / real'(warm_walks[kind]));
    end
    $display(
        "starts below the root: %0d, %0d, %0d, %0d at levels 0 to 3; G-stage segments skipped: %0d",
        skips_start[0], skips_start[1], skips_start[2], skips_start[3], skips_g);
    $display("overhead: %0d cycles over %0d reads, %0.2f per read, worst %0d cycles over %0d reads",
             overhead_sum, overhead_reads, real'(overhead_sum) / real'(overhead_reads),
             overhead_worst, overhead_worst_reads);
    $display("  %0d walks waited for the AR channel, worst overhead among them %0d cycles",
             contended_walks, worst_contended);
    foreach (worst_by_reads[n]) begin
      if (worst_by_reads[n] > 0)
        $display("  %2d reads: worst overhead %0d cycles", n, worst_by_reads[n]);
    end
    finish_test("walker overhead with the lane register within 3 cycles per read", first_error);

    // coverage of kinds and outcomes
    first_error = errors;
    foreach (covered[name]) $display("  cover %-20s %0d", name, covered[name]);
    begin
      string need[$] = '{
          "ok sv39/bare",
          "ok sv48/bare",
          "pf",
          "af s1",
          "retry",
          "s1 leaf level 0",
          "s1 leaf level 1",
          "s1 leaf level 2",
          "s1 leaf level 3",
          "fill 4k",
          "fill super",
          "fill cancelled",
          "start at level 0",
          "start at level 1",
          "start at level 2",
          "lookup retried",
          "restart from the root",
          "later read reported while held"
      };
      if (HYP != 0)
        need = {
          need,
          '{
              "ok sv39/sv39x4",
              "ok sv48/sv48x4",
              "ok sv39/sv48x4",
              "ok sv48/sv39x4",
              "ok bare/sv39x4",
              "ok bare/sv48x4",
              "gpf implicit",
              "gpf final",
              "gpf vsatp root",
              "finish without a read",
              "finish without a read beside a finish",
              "finish without a read beside an R beat",
              "af s2",
              "g leaf level 0",
              "g leaf level 1",
              "g leaf level 2",
              "g leaf level 3",
              "splinter",
              "global",
              "15 reads",
              "start at root from g-stage tlb",
              "g-stage tlb table",
              "g-stage tlb final",
              "g-stage flush"
          }
        };
      foreach (need[n]) if (!covered.exists(need[n])) fail({"not covered: ", need[n]});
    end
    finish_test("coverage of walk kinds and outcomes", first_error);

    // address-fence cancels, held until the free, among kills and flushes
    first_error = errors;
    ar_stall_pct = 30;
    fill_stall_pct = 40;
    mem.error_rate = 10;
    start_pct = 50;
    lookup_pct = 60;
    cancel_rate = 20;
    kill_rate = 4;
    gfl_rate = 5;
    repeat (2) begin
      new_keys();
      run_walks(1000, 200000);
    end
    cancel_rate = 0;
    kill_rate = 0;
    gfl_rate = 0;
    foreach (covered[name])
    if (name.substr(0, 5) == "cancel" || name.substr(0, 3) == "held" || name.substr(0, 3) == "drop")
      $display("  cover %-30s %0d", name, covered[name]);
    foreach (need_cancel[n])
    if (!covered.exists(need_cancel[n])) fail({"not covered: ", need_cancel[n]});
    finish_test("walk cancels in flight", first_error);

    test_levels();
    test_cancels();
    test_drops();
    test_drop_beside_fin();
    test_first_held();
    if (HYP != 0) begin
      test_self_burst();
      test_self_kill();
      test_self_context();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "walker unit test failed");
    $finish;
  end

endmodule
