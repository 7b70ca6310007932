// Corner-case counters of the top-level testbench, seen from the ports

// verilator lint_off DECLFILENAME
package vt_corner_pkg;

  import vt_model_pkg::*;
  import vt_tb_pkg::*;

  // one accepted request as the monitor follows it
  class vt_corner_req;
    vt_l1_req_t req;
    vt_context_t key;
    longint unsigned accept;
    bit on_path[bit [PA_W-4:0]];
    int reads_by_id[1 << AXI_ID_W];
    bit no_free_slot;
    bit [PA_W-4:0] leaf[$];
    int path_size;
    int path_reads;
    bit walking;
    bit new_key;
  endclass

  // a walk-lane answer that installs a translation
  typedef struct {
    longint unsigned cycle;
    vt_context_t key;
    bit [VPN_W-1:0] vpn;
    bit [PPN_W-1:0] ppn;
    bit [SIZE_W-1:0] size;
  } vt_corner_fill_t;

  typedef string vt_names_t[$];

  typedef struct {
    vt_fence_t f;
    longint unsigned cycle;
    int index;
  } vt_corner_fence_t;

  class vt_corner_monitor;
    localparam int IDS = 1 << ID_W;
    localparam int RECENT = 64;
    localparam int SWEEP_START_MAX = 8;
    localparam int FULL_WALK = 24;

    vt_ref_model model;
    vt_scoreboard board;
    longint unsigned cycle;

    // what the ports have shown
    vt_corner_req reqs[2][IDS];
    bit [PA_W-4:0] ar_addr[1 << AXI_ID_W];
    bit ar_busy[1 << AXI_ID_W];
    longint unsigned beat_at[bit [PA_W-4:0]];
    vt_corner_fence_t fences[$];
    int fence_count;
    bit fence_open;
    vt_fence_t fence_current;
    bit fence_in_window[int];
    bit fence_retired_walk[int];
    vt_corner_fill_t fills[$];
    longint unsigned accepts_recent[$];
    vt_context_t accept_keys[$];
    bit [VPN_W-1:0] accept_vpns[$];
    longint unsigned last_sweep;
    longint unsigned sweeps;
    bit race_counted[longint unsigned];

    // translations given since the last reset
    bit [PPN_W-1:0] frame_of[vt_context_t][bit [VPN_W-1:0]];
    vt_rsp_t rsp_of[vt_context_t][bit [VPN_W-1:0]];
    vt_attr_t attr_of[vt_context_t][bit [VPN_W-1:0]];
    bit [3:0] sizes_of[bit [PPN_W-1:0]];
    bit removed[vt_context_t][bit [VPN_W-1:0]];

    // slot estimate: holders with their last use, retirements awaiting a sweep
    longint unsigned holder_use[vt_context_t];
    longint unsigned retired_at_sweep[$];

    // reset state
    bit in_reset;
    bit after_release;
    bit wait_first_ready;
    bit wait_first_fence_ready;
    longint unsigned release_cycle;
    bit released_once;

    // counts by case name
    longint unsigned counts[string];
    int fence_offsets[int];
    int longest_walk_reads;

    function new(vt_ref_model reference_model, vt_scoreboard scoreboard);
      model = reference_model;
      board = scoreboard;
      foreach (reqs[p, i]) reqs[p][i] = null;
      foreach (ar_busy[i]) ar_busy[i] = 0;
      foreach (case_names[k]) counts[case_names[k]] = 0;
    endfunction

    vt_names_t case_names = '{
        "alias_answer",
        "alias_hit",
        "size_mix_answer",
        "size_mix_hit",
        "retire_walk_fence",
        "retire_walk_slot",
        "fence_fill_window",
        "same_set_adjacent",
        "same_set_identical",
        "super_adjacent",
        "fill_race",
        "fence_reask",
        "fence_reask_hit",
        "no_free_slot",
        "sweep_then_walk",
        "sweep_wait",
        "walk_24_reads",
        "reset_idle",
        "reset_mid_traffic",
        "reset_walks",
        "reset_fence",
        "reset_walks_fence",
        "first_cycle_request",
        "first_ready_accept",
        "first_cycle_fence",
        "first_ready_fence"
    };

    function void bump(string name);
      counts[name]++;
    endfunction

    function longint unsigned count(string name);
      return counts.exists(name) ? counts[name] : 0;
    endfunction

    function int outstanding();
      int n;
      n = 0;
      foreach (reqs[p, i]) if (reqs[p][i] != null) n++;
      return n;
    endfunction

    function int reads_outstanding();
      int n;
      n = 0;
      foreach (ar_busy[i]) if (ar_busy[i]) n++;
      return n;
    endfunction

    // retirement of a fence without an address, or any hfence.gvma
    function bit retires(vt_fence_t f, vt_context_t ctx);
      return board.context_covered(f, ctx) && (!f.addr_valid || f.kind == FT_HGVMA);
    endfunction

    // cycle bookkeeping
    function void begin_cycle(longint unsigned now, bit rst_n, bit [EV_N-1:0] events,
                              bit any_valid, bit fence_valid, bit fence_presenting);
      cycle = now;
      if (!rst_n) begin
        if (!in_reset) reset_start(fence_presenting);
        in_reset = 1;
        return;
      end
      if (in_reset) begin
        in_reset = 0;
        release_cycle = cycle;
        released_once = 1;
        wait_first_ready = 1;
        wait_first_fence_ready = 1;
      end

      // rst_n rises between edges, so the first whole cycle after it is the next one
      if (released_once && cycle == release_cycle + 1) begin
        if (any_valid) bump("first_cycle_request");
        if (fence_valid) bump("first_cycle_fence");
      end
      if (events[EV_SWEEP]) begin
        last_sweep = cycle;
        sweeps++;
        while (retired_at_sweep.size() != 0 && sweeps >= retired_at_sweep[0] + 2)
          void'(retired_at_sweep.pop_front());
      end
    endfunction

    function void ready_seen(bit any_ready, bit accepted, bit fence_ready, bit fence_accepted);
      if (in_reset) return;
      if (wait_first_ready && any_ready) begin
        wait_first_ready = 0;
        if (accepted) bump("first_ready_accept");
      end
      if (wait_first_fence_ready && fence_ready) begin
        wait_first_fence_ready = 0;
        if (fence_accepted) bump("first_ready_fence");
      end
    endfunction

    function void reset_start(bit fence_presenting);
      int requests;
      int reads;
      requests = outstanding();
      reads = reads_outstanding();
      if (requests == 0 && reads == 0 && !fence_open && !fence_presenting) bump("reset_idle");
      else bump("reset_mid_traffic");
      if (reads != 0) bump("reset_walks");
      if (fence_open) bump("reset_fence");
      if (reads != 0 && fence_open) bump("reset_walks_fence");

      // the block forgets everything
      foreach (reqs[p, i]) reqs[p][i] = null;
      foreach (ar_busy[i]) ar_busy[i] = 0;
      beat_at.delete();
      fences.delete();
      fence_open = 0;
      fills.delete();
      accepts_recent.delete();
      accept_keys.delete();
      accept_vpns.delete();
      race_counted.delete();
      frame_of.delete();
      rsp_of.delete();
      attr_of.delete();
      sizes_of.delete();
      removed.delete();
      holder_use.delete();
      retired_at_sweep.delete();
    endfunction

    // requests
    function void accept(int port, bit [ID_W-1:0] id, vt_l1_req_t r);
      vt_corner_req q;
      vt_expect e;
      int leaf_index;
      q = new();
      q.req = r;
      q.key = board.slot_key(r.ctx);
      q.accept = cycle;
      e = model.translate(r.ctx, r.vpn, r.attr);
      foreach (e.path[k]) q.on_path[e.path[k][PA_W-1:3]] = 1;
      q.path_size = e.path.size();
      if (e.path.size() != 0) begin
        q.leaf.push_back(e.path[e.path.size()-1][PA_W-1:3]);
        if (e.s1_size >= 0 && e.s2_size >= 0 && e.cacheable) begin
          leaf_index = e.path.size() - 1 - (levels_of(r.ctx.s2_mode) - e.s2_size);
          if (leaf_index >= 0) q.leaf.push_back(e.path[leaf_index][PA_W-1:3]);
        end
      end
      reqs[port][id] = q;

      // a second request of the page between its walk's leaf read and answer
      foreach (fills[k]) begin
        if (fills[k].key == q.key && fills[k].vpn == r.vpn && cycle <= fills[k].cycle + 3 &&
            cycle > fills[k].cycle && !race_counted.exists(cycle)) begin
          race_counted[cycle] = 1;
          bump("fill_race");
        end
      end
      accepts_recent.push_back(cycle);
      accept_keys.push_back(q.key);
      accept_vpns.push_back(r.vpn);
      while (accepts_recent.size() != 0 && accepts_recent[0] + RECENT < cycle) begin
        void'(accepts_recent.pop_front());
        void'(accept_keys.pop_front());
        void'(accept_vpns.pop_front());
      end

      if (board.takes_slot(r.ctx)) slot_accept(q);
    endfunction

    // The slot table is estimated from the interface rules: a new context
    // takes a FREE slot, the least recently used one is retired when fewer
    // than two slots are not LIVE, and a retired slot is usable again once
    // the running sweep pass and the next one have ended.
    function void slot_accept(vt_corner_req q);
      vt_context_t oldest;
      longint unsigned oldest_use;
      int free_slots;
      if (!holder_use.exists(q.key)) begin
        q.new_key = 1;
        free_slots = SLOTS - holder_use.num() - retired_at_sweep.size();
        if (free_slots <= 0 && retired_at_sweep.size() != 0) begin
          q.no_free_slot = 1;
          bump("no_free_slot");
        end
      end
      holder_use[q.key] = cycle;
      while (SLOTS - holder_use.num() < 2) begin
        oldest_use = cycle + 1;
        foreach (holder_use[k]) begin
          if (holder_use[k] < oldest_use) begin
            oldest_use = holder_use[k];
            oldest = k;
          end
        end
        holder_use.delete(oldest);
        retired_at_sweep.push_back(sweeps);
      end
    endfunction

    // AXI
    function void ar(bit [AXI_ID_W-1:0] id, bit [PA_W-1:0] addr);
      ar_busy[id] = 1;
      ar_addr[id] = addr[PA_W-1:3];
      foreach (reqs[p, i]) begin
        if (reqs[p][i] != null && reqs[p][i].on_path.exists(addr[PA_W-1:3])) begin
          if (!reqs[p][i].walking && reqs[p][i].new_key && last_sweep > reqs[p][i].accept &&
              cycle - last_sweep <= SWEEP_START_MAX)
            bump("sweep_then_walk");
          reqs[p][i].walking = 1;
          reqs[p][i].reads_by_id[id]++;
          if (reqs[p][i].reads_by_id[id] > reqs[p][i].path_reads)
            reqs[p][i].path_reads = reqs[p][i].reads_by_id[id];
        end
      end
    endfunction

    function void beat(bit [AXI_ID_W-1:0] id);
      if (!ar_busy[id]) return;
      ar_busy[id] = 0;
      beat_at[ar_addr[id]] = cycle;
    endfunction

    // fences
    function void fence_accept(vt_fence_t f);
      vt_corner_fence_t rec;
      vt_context_t gone[$];
      bit walk_hit;
      rec.f = f;
      rec.cycle = cycle;
      rec.index = fence_count++;
      fences.push_back(rec);
      while (fences.size() > 16) void'(fences.pop_front());
      fence_open = 1;
      fence_current = f;

      // retirement of a slot whose walk is in flight
      walk_hit = 0;
      foreach (reqs[p, i])
        if (reqs[p][i] != null && reqs[p][i].walking && retires(f, reqs[p][i].req.ctx)) walk_hit = 1;
      if (walk_hit) bump("retire_walk_fence");
      gone.delete();
      foreach (holder_use[k]) if (retires(f, k)) gone.push_back(k);
      foreach (gone[k]) begin
        holder_use.delete(gone[k]);
        retired_at_sweep.push_back(sweeps);
      end
    endfunction

    function void fence_ack();
      vt_fence_t f;
      vt_expect e;
      vt_context_t gone[$];
      bit [VPN_W-1:0] pages[$];
      if (!fence_open) return;
      fence_open = 0;
      f = fence_current;

      // translations that the fence removed and the tables changed
      foreach (rsp_of[k]) begin
        if (!board.context_covered(f, k)) continue;
        pages.delete();
        foreach (rsp_of[k][vpn]) pages.push_back(vpn);
        foreach (pages[n]) begin
          int span;
          span = 9 * int'(rsp_of[k][pages[n]].size);
          if (f.addr_valid && f.kind != FT_HGVMA && (f.addr >> span) != (pages[n] >> span)) continue;
          e = model.translate(k, pages[n], attr_of[k][pages[n]]);
          if (!e.accepts(rsp_of[k][pages[n]])) begin
            removed[k][pages[n]] = 1;
            rsp_of[k].delete(pages[n]);
          end
        end
      end
      gone.delete();
      foreach (frame_of[k]) if (retires(f, k)) gone.push_back(k);
      foreach (gone[k]) frame_of.delete(gone[k]);
    endfunction

    // answers
    function void answer(int port, int lane, bit [ID_W-1:0] id, vt_rsp_t rsp);
      vt_corner_req q;
      q = reqs[port][id];
      if (q == null) return;
      reqs[port][id] = null;
      if (lane == LANE_WALK) walk_answer(q, rsp);
      if (rsp.status == ST_RETRY) return;

      if (removed.exists(q.key) && removed[q.key].exists(q.req.vpn)) begin
        bump("fence_reask");
        if (lane == LANE_HIT) bump("fence_reask_hit");
        removed[q.key].delete(q.req.vpn);
      end
      if (rsp.status != ST_OK || rsp.stages == 2'b00) return;

      // two contexts, one address, two frames
      foreach (frame_of[k]) begin
        if (k != q.key && frame_of[k].exists(q.req.vpn) && frame_of[k][q.req.vpn] != rsp.ppn) begin
          bump("alias_answer");
          if (lane == LANE_HIT) bump("alias_hit");
          break;
        end
      end
      frame_of[q.key][q.req.vpn] = rsp.ppn;
      rsp_of[q.key][q.req.vpn] = rsp;
      attr_of[q.key][q.req.vpn] = q.req.attr;

      // one frame under two page sizes
      if (sizes_of.exists(rsp.ppn) && (sizes_of[rsp.ppn] & ~(4'd1 << rsp.size)) != 0) begin
        bump("size_mix_answer");
        if (lane == LANE_HIT) bump("size_mix_hit");
      end
      if (!sizes_of.exists(rsp.ppn)) sizes_of[rsp.ppn] = 0;
      sizes_of[rsp.ppn] |= 4'd1 << rsp.size;
    endfunction

    function void walk_answer(vt_corner_req q, vt_rsp_t rsp);
      longint unsigned leaf_beat;
      bit found;
      vt_corner_fill_t fill;
      bit covered_fence;

      // last leaf read of the walk, if recent
      found = 0;
      leaf_beat = 0;
      foreach (q.leaf[k]) begin
        if (beat_at.exists(q.leaf[k]) && beat_at[q.leaf[k]] + RECENT >= cycle &&
            beat_at[q.leaf[k]] >= leaf_beat) begin
          leaf_beat = beat_at[q.leaf[k]];
          found = 1;
        end
      end

      // a covering fence between that read and this answer
      covered_fence = 0;
      if (found) begin
        foreach (fences[k]) begin
          if (fences[k].cycle >= leaf_beat && fences[k].cycle <= cycle &&
              board.context_covered(fences[k].f, q.req.ctx) && !fence_in_window.exists(fences[k].index)) begin
            fence_in_window[fences[k].index] = 1;
            fence_offsets[int'(fences[k].cycle - leaf_beat)]++;
            bump("fence_fill_window");
          end
        end
      end

      // a slot retired by the slot table, not by a fence, while the walk ran
      if (rsp.status == ST_RETRY) begin
        foreach (fences[k])
          if (fences[k].cycle + 2 >= q.accept && board.context_covered(fences[k].f, q.req.ctx))
            covered_fence = 1;
        if (!covered_fence && q.walking) bump("retire_walk_slot");
        return;
      end

      if (q.no_free_slot && last_sweep > q.accept) bump("sweep_wait");
      if (q.path_reads > longest_walk_reads) longest_walk_reads = q.path_reads;
      if (q.path_reads >= FULL_WALK) bump("walk_24_reads");

      // second request of the page accepted after the leaf read
      if (found) begin
        foreach (accepts_recent[k])
          if (accepts_recent[k] > leaf_beat && accepts_recent[k] <= cycle &&
              accept_keys[k] == q.key && accept_vpns[k] == q.req.vpn &&
              accepts_recent[k] != q.accept && !race_counted.exists(accepts_recent[k])) begin
            race_counted[accepts_recent[k]] = 1;
            bump("fill_race");
          end
      end

      // fills of one set, or of the superpage array, in adjacent cycles
      if (rsp.status != ST_OK) return;
      fill.cycle = cycle;
      fill.key = q.key;
      fill.vpn = q.req.vpn;
      fill.ppn = rsp.ppn;
      fill.size = rsp.size;
      while (fills.size() != 0 && fills[0].cycle + 3 < cycle) void'(fills.pop_front());
      foreach (fills[k]) begin
        if (fills[k].cycle + 1 < cycle) continue;
        if (fills[k].key == fill.key && fills[k].vpn == fill.vpn) continue;
        if (fill.size == SIZE_4K && fills[k].size == SIZE_4K &&
            fills[k].vpn[SET_W-1:0] == fill.vpn[SET_W-1:0]) begin
          bump("same_set_adjacent");
          if (fills[k].vpn == fill.vpn && fills[k].ppn == fill.ppn) bump("same_set_identical");
        end
        if (fill.size != SIZE_4K && fills[k].size != SIZE_4K) bump("super_adjacent");
      end
      fills.push_back(fill);
    endfunction

    // Cases that a test claims, by test name. Without HYP there is no
    // 24-read walk, and the leaf that fence_around_miss and mc_fill_hold
    // change is the walk's last read, so their fence comes after the answer.
    static function vt_names_t claims(string test, int hyp);
      vt_names_t names;
      if (hyp == 0 && (test == "walk_overhead" || test == "fence_around_miss" ||
                       test == "mc_fill_hold"))
        return names;
      case (test)
        "ctx_alias", "alias_concurrent", "rev_tag_bare", "global_bare_context":
          names = '{"alias_hit"};
        "super_mix", "super_4k_concurrent": names = '{"size_mix_hit"};
        "retire_walk_in_flight", "rev_evict_walk", "evict_walk_in_flight", "mc_evict_reuse":
          names = '{"retire_walk"};
        "fence_around_miss", "afence_hit_walk", "mc_fill_hold", "afence_free_race",
        "fence_global_new_slot", "fence_leaf_window":
          names = '{"fence_fill_window"};
        "fill_same_set", "same_set_burst": names = '{"same_set_adjacent", "same_set_identical"};
        "super_fill_pair", "superpage_back_to_back": names = '{"super_adjacent"};
        "walk_finish_race", "miss_around_finish": names = '{"fill_race"};
        "fence_forms", "afence_exact", "splinter_fence", "wcache_gvma", "wcache_nonleaf":
          names = '{"fence_reask"};
        "mc_no_slot", "slot_reserve_lru": names = '{"no_free_slot", "sweep_wait"};
        "walk_overhead": names = '{"walk_24_reads"};
        "reset_traffic":
          names = '{"reset_mid_traffic", "reset_walks", "reset_fence", "reset_walks_fence",
                    "first_cycle_request", "first_ready_accept"};
        "random": names = '{"reset_walks_fence", "size_mix_hit"};
        "reset_zero_traffic": names = '{"first_cycle_request", "first_ready_accept"};
        "reset_in_fence":
          names = '{"reset_mid_traffic", "reset_fence", "first_cycle_fence", "first_ready_fence",
                    "first_cycle_request", "first_ready_accept"};
        default: ;
      endcase
      return names;
    endfunction

    function longint unsigned claimed_count(string name);
      if (name == "retire_walk") return count("retire_walk_fence") + count("retire_walk_slot");
      return count(name);
    endfunction

    function void report();
      $display("  corners: alias %0d (%0d hits), size mix %0d (%0d hits), retire with walk %0d by fence, %0d by slot table",
               count("alias_answer"), count("alias_hit"), count("size_mix_answer"),
               count("size_mix_hit"), count("retire_walk_fence"), count("retire_walk_slot"));
      $display("  corners: fences between leaf read and answer %0d, same-set fills in adjacent cycles %0d (%0d identical), superpage fills %0d",
               count("fence_fill_window"), count("same_set_adjacent"), count("same_set_identical"),
               count("super_adjacent"));
      $display("  corners: fill races %0d, re-asks after a fence removed the translation %0d (%0d hits), no free slot %0d, answered after a sweep end %0d (walk started right after it %0d)",
               count("fill_race"), count("fence_reask"), count("fence_reask_hit"),
               count("no_free_slot"), count("sweep_wait"), count("sweep_then_walk"));
      $display("  corners: longest walk %0d reads, %0d walks of 24 reads", longest_walk_reads,
               count("walk_24_reads"));
      $display("  corners: resets %0d idle, %0d in traffic (%0d with reads, %0d with a fence, %0d with both), first cycle %0d requests %0d fences, first ready %0d requests %0d fences",
               count("reset_idle"), count("reset_mid_traffic"), count("reset_walks"),
               count("reset_fence"), count("reset_walks_fence"), count("first_cycle_request"),
               count("first_cycle_fence"),
               count("first_ready_accept"), count("first_ready_fence"));
      if (fence_offsets.num() != 0) begin
        $write("  corners: fence offsets from the leaf read:");
        foreach (fence_offsets[k]) $write(" %0d(%0d)", k, fence_offsets[k]);
        $display("");
      end
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
