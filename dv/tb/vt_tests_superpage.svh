// Superpage array filled past its entry count, included in vt_test

    // We keep a picture of the array with one key per entry (-1 when empty),
    // in the order the rotating pointer will reach them. Entries whose keys we
    // know but not their places, such as fills into several empty entries,
    // share a group number. Once the pointer takes one entry of a group, any
    // key of that group may be gone, so we stay off them until it has passed
    // the whole group.
    localparam int SPA_HIT = 0;
    localparam int SPA_MERGE = 1;
    localparam int SPA_ALLOC = 2;
    localparam int SPA_OPEN = 3;
    localparam int SPA_CONTEXTS = 64;
    localparam int SPA_PAGES_2M = 40;
    localparam int SPA_PAGES_1G = 16;
    localparam int SPA_FENCES = 6;

    vt_context_t spa_ctx[$];
    vt_table_t spa_table[$];
    bit [VPN_W-1:0] spa_vpn[$];
    int spa_size[$];
    int spa_key[int];
    int spa_key_id[string];
    bit [VPN_W-1:0] spa_key_vpn[int];
    int spa_key_size[int];

    int spa_label[$];
    int spa_group[$];
    int spa_group_size[int];
    int spa_group_passed[int];
    int spa_groups;
    int spa_gone_key[$];
    int spa_gone_group[$];
    bit spa_sharer[longint];
    bit spa_evicted[int];

    int unsigned spa_hits;
    int unsigned spa_merges;
    int unsigned spa_allocs;
    int unsigned spa_evictions_seen;
    int unsigned spa_refill_hits;
    int unsigned spa_refill_reads;
    int unsigned spa_max_pairs;
    int unsigned spa_mismatches;
    int unsigned spa_fences;
    int unsigned spa_fence_kept;
    int unsigned spa_fence_removed;
    int unsigned spa_hit_bursts;
    int unsigned spa_miss_bursts;
    int unsigned spa_settles;

    function int spa_pair(int c, int p);
      return c * spa_vpn.size() + p;
    endfunction

    function longint spa_sharer_index(int key, int c);
      return longint'(key) * SPA_CONTEXTS + c;
    endfunction

    function int spa_find(int key);
      foreach (spa_label[i]) if (spa_label[i] == key) return i;
      return -1;
    endfunction

    function bit spa_group_open(int group);
      return group != 0 && spa_group_passed[group] != 0 &&
          spa_group_passed[group] != spa_group_size[group];
    endfunction

    // 0 not held, 1 held, 2 unknown
    function int spa_held(int key);
      int i;
      foreach (spa_gone_key[k])
        if (spa_gone_key[k] == key && spa_group_open(spa_gone_group[k])) return 2;
      i = spa_find(key);
      if (i < 0) return 0;
      if (spa_group_open(spa_group[i])) return 2;
      return 1;
    endfunction

    function int spa_predict(int c, int p);
      int key;
      int held;
      key = spa_key[spa_pair(c, p)];
      held = spa_held(key);
      if (held == 2) return SPA_OPEN;
      if (held == 0) return SPA_ALLOC;
      if (spa_sharer.exists(spa_sharer_index(key, c))) return SPA_HIT;
      return SPA_MERGE;
    endfunction

    // every entry at a known place, none empty
    function bit spa_settled();
      foreach (spa_label[i]) if (spa_label[i] < 0 || spa_group[i] != 0) return 0;
      return 1;
    endfunction

    function int spa_new_group(int size);
      spa_groups++;
      spa_group_size[spa_groups] = size;
      spa_group_passed[spa_groups] = 0;
      return spa_groups;
    endfunction

    function void spa_forget(int key);
      foreach (spa_ctx[c]) spa_sharer.delete(spa_sharer_index(key, c));
      spa_evicted[key] = 1;
    endfunction

    // empty after reset, pointer anywhere
    function void spa_clear_picture();
      int group;
      spa_label.delete();
      spa_group.delete();
      spa_gone_key.delete();
      spa_gone_group.delete();
      spa_sharer.delete();
      group = spa_new_group(SP_ENTRIES);
      for (int i = 0; i < SP_ENTRIES; i++) begin
        spa_label.push_back(-1);
        spa_group.push_back(group);
      end
    endfunction

    // pointer takes the next entry
    function void spa_take_next();
      int key;
      int group;
      key = spa_label.pop_front();
      group = spa_group.pop_front();
      if (group == 0) begin
        spa_forget(key);
        return;
      end
      spa_group_passed[group]++;
      spa_gone_key.push_back(key);
      spa_gone_group.push_back(group);
      if (spa_group_passed[group] == spa_group_size[group]) begin
        for (int k = spa_gone_key.size() - 1; k >= 0; k--) begin
          if (spa_gone_group[k] == group) begin
            spa_forget(spa_gone_key[k]);
            spa_gone_key.delete(k);
            spa_gone_group.delete(k);
          end
        end
      end
    endfunction

    // empty entries first, then the pointer
    function void spa_allocate(int key, int c, int group);
      int hole;
      hole = -1;
      foreach (spa_label[i]) if (hole < 0 && spa_label[i] < 0) hole = i;
      if (hole >= 0) begin
        spa_label[hole] = key;
      end else begin
        spa_take_next();
        spa_label.push_back(key);
        spa_group.push_back(group);
      end
      spa_sharer[spa_sharer_index(key, c)] = 1;
    endfunction

    function bit spa_entry_covers(int key, bit [VPN_W-1:0] page);
      int shift;
      shift = (spa_key_size[key] == PG_1G) ? 18 : 9;
      return (page >> shift) == (spa_key_vpn[key] >> shift);
    endfunction

    // A fence clears its targets' bits (their entries in the tag build) and
    // leaves the other sharers. Entries left with no sharer become empty.
    function int spa_apply_fence(vt_fence_t f);
      int key;
      int holes;
      int group;
      bit left;
      holes = 0;
      foreach (spa_label[i]) begin
        key  = spa_label[i];
        left = 0;
        foreach (spa_ctx[c]) begin
          if (!spa_sharer.exists(spa_sharer_index(key, c))) continue;
          if (board.context_covered(f, spa_ctx[c]) &&
              (!f.addr_valid || f.kind == FT_HGVMA || spa_entry_covers(key, f.addr)))
            spa_sharer.delete(spa_sharer_index(key, c));
          else left = 1;
        end
        if (!left) begin
          spa_forget(key);
          spa_label[i] = -1;
          holes++;
        end
      end
      if (holes > 1) begin
        group = spa_new_group(holes);
        foreach (spa_label[i]) if (spa_label[i] < 0) spa_group[i] = group;
      end
      return holes;
    endfunction

    function int unsigned spa_live_pairs();
      int unsigned n;
      n = 0;
      foreach (spa_ctx[c])
        foreach (spa_vpn[p]) if (spa_predict(c, p) == SPA_HIT) n++;
      return n;
    endfunction

    // contexts, tables and keys
    task spa_build();
      vt_table_t s39;
      vt_table_t s48;
      vt_table_t own;
      vt_table_t g7;
      vt_table_t g8;
      vt_table_t vs7;
      vt_table_t vs8;
      vt_table_t vs_own;
      bit [PPN_W-1:0] shared_2m;
      bit [PPN_W-1:0] own_2m;
      bit [PPN_W-1:0] shared_1g[SPA_PAGES_1G];
      bit [PPN_W-1:0] own_1g[SPA_PAGES_1G];
      bit [VPN_W-1:0] vpn;
      vt_expect e;
      string text;
      int key;

      // host frames
      shared_2m = builder.alloc_host(PAGES_1G, PAGES_1G);
      own_2m = builder.alloc_host(PAGES_1G, PAGES_1G);
      for (int j = 0; j < SPA_PAGES_1G; j++) begin
        shared_1g[j] = builder.alloc_host(PAGES_1G, PAGES_1G);
        own_1g[j] = builder.alloc_host(PAGES_1G, PAGES_1G);
      end

      // pages: 2 MiB leaves from VA 1 GiB, 1 GiB leaves from VA 8 GiB
      for (int i = 0; i < SPA_PAGES_2M; i++) begin
        spa_vpn.push_back(52'h4_0000 + VPN_W'(i) * PAGES_2M);
        spa_size.push_back(PG_2M);
      end
      for (int j = 0; j < SPA_PAGES_1G; j++) begin
        spa_vpn.push_back(VPN_W'(8 + j) * PAGES_1G);
        spa_size.push_back(PG_1G);
      end

      // V=0: two ASIDs of one Sv39 table, an Sv48 table with the same
      // mappings, and a table of its own
      s39 = builder.new_s1(AMODE_SV39);
      s48 = builder.new_s1(AMODE_SV48);
      own = builder.new_s1(AMODE_SV39);
      foreach (spa_vpn[p]) begin
        if (spa_size[p] == PG_2M) begin
          builder.map(s39, spa_vpn[p], shared_2m + PPN_W'(p) * PAGES_2M, F_URWX, PG_2M);
          builder.map(s48, spa_vpn[p], shared_2m + PPN_W'(p) * PAGES_2M, F_URWX, PG_2M);
          builder.map(own, spa_vpn[p], own_2m + PPN_W'(p) * PAGES_2M, F_URWX, PG_2M);
        end else begin
          builder.map(s39, spa_vpn[p], shared_1g[p-SPA_PAGES_2M], F_URWX, PG_1G);
          builder.map(s48, spa_vpn[p], shared_1g[p-SPA_PAGES_2M], F_URWX, PG_1G);
          builder.map(own, spa_vpn[p], own_1g[p-SPA_PAGES_2M], F_URWX, PG_1G);
        end
      end
      spa_ctx.push_back(make_context(0, 0, 16'd1, s39, bare_table()));
      spa_table.push_back(s39);
      spa_ctx.push_back(make_context(0, 0, 16'd2, s39, bare_table()));
      spa_table.push_back(s39);
      spa_ctx.push_back(make_context(0, 0, 16'd3, s48, bare_table()));
      spa_table.push_back(s48);
      spa_ctx.push_back(make_context(0, 0, 16'd4, own, bare_table()));
      spa_table.push_back(own);

      // V=1: VMIDs 7 and 8 whose G stages map the same 1 GiB guest pages to
      // the same host frames, and one address space of VMID 8 with frames
      // of its own. Guest 1 GiB pages start at guest PPN 0x20_0000, clear of
      // the 4 KiB guest pages that hold the VS tables.
      if (hyp != 0) begin
        g7 = builder.new_g(AMODE_SV39);
        g8 = builder.new_g(AMODE_SV39);
        vs7 = builder.new_vs(AMODE_SV39, g7);
        vs8 = builder.new_vs(AMODE_SV39, g8);
        vs_own = builder.new_vs(AMODE_SV39, g8);
        builder.map(g7, 52'h20_0000, shared_2m, F_G_ALL, PG_1G);
        builder.map(g8, 52'h20_0000, shared_2m, F_G_ALL, PG_1G);
        builder.map(g8, 52'h24_0000, own_2m, F_G_ALL, PG_1G);
        for (int j = 0; j < SPA_PAGES_1G; j++) begin
          builder.map(g7, VPN_W'(52'h40_0000) + VPN_W'(j) * PAGES_1G, shared_1g[j], F_G_ALL, PG_1G);
          builder.map(g8, VPN_W'(52'h40_0000) + VPN_W'(j) * PAGES_1G, shared_1g[j], F_G_ALL, PG_1G);
          builder.map(g8, VPN_W'(52'h80_0000) + VPN_W'(j) * PAGES_1G, own_1g[j], F_G_ALL, PG_1G);
        end
        foreach (spa_vpn[p]) begin
          if (spa_size[p] == PG_2M) begin
            builder.map(vs7, spa_vpn[p], 44'h20_0000 + PPN_W'(p) * PAGES_2M, F_URWX, PG_2M);
            builder.map(vs8, spa_vpn[p], 44'h20_0000 + PPN_W'(p) * PAGES_2M, F_URWX, PG_2M);
            builder.map(vs_own, spa_vpn[p], 44'h24_0000 + PPN_W'(p) * PAGES_2M, F_URWX, PG_2M);
          end else begin
            builder.map(vs7, spa_vpn[p], 44'h40_0000 + PPN_W'(p - SPA_PAGES_2M) * PAGES_1G, F_URWX,
                        PG_1G);
            builder.map(vs8, spa_vpn[p], 44'h40_0000 + PPN_W'(p - SPA_PAGES_2M) * PAGES_1G, F_URWX,
                        PG_1G);
            builder.map(vs_own, spa_vpn[p], 44'h80_0000 + PPN_W'(p - SPA_PAGES_2M) * PAGES_1G,
                        F_URWX, PG_1G);
          end
        end
        spa_ctx.push_back(make_context(1, 14'd7, 16'd1, vs7, g7));
        spa_table.push_back(vs7);
        spa_ctx.push_back(make_context(1, 14'd7, 16'd2, vs7, g7));
        spa_table.push_back(vs7);
        spa_ctx.push_back(make_context(1, 14'd8, 16'd1, vs8, g8));
        spa_table.push_back(vs8);
        spa_ctx.push_back(make_context(1, 14'd8, 16'd6, vs_own, g8));
        spa_table.push_back(vs_own);
      end

      // A key names one entry. It is the translation in the sharer build,
      // and the translation with its context in the tag build.
      foreach (spa_ctx[c]) begin
        foreach (spa_vpn[p]) begin
          e = model.translate(spa_ctx[c], spa_vpn[p], load_u());
          check(e.rsp.status == ST_OK && e.rsp.size == SIZE_W'(spa_size[p]) && e.cacheable,
                $sformatf("page %h of %s does not translate to a superpage: %s", spa_vpn[p],
                          ctx_text(spa_ctx[c]), rsp_text(e.rsp)));
          text = $sformatf("%h %0d %h %h %h %h", spa_vpn[p], e.rsp.size, e.rsp.ppn, e.rsp.s1_perm,
                           e.rsp.s2_perm, e.rsp.stages);
          if (dedup == 0) text = $sformatf("%0d %s", c, text);
          if (!spa_key_id.exists(text)) begin
            key = spa_key_id.size();
            spa_key_id[text] = key;
            spa_key_vpn[key] = spa_vpn[p];
            spa_key_size[key] = spa_size[p];
          end
          spa_key[spa_pair(c, p)] = spa_key_id[text];
          note_leaf(spa_table[c], spa_vpn[p], spa_size[p]);
        end
      end
    endtask

    function vt_attr_t spa_attr();
      case ($urandom_range(2))
        0: return fetch_u();
        1: return store_u();
        default: return load_u();
      endcase
    endfunction

    function string spa_outcome_text(int outcome);
      case (outcome)
        SPA_HIT: return "hit";
        SPA_MERGE: return "merge";
        SPA_ALLOC: return "allocation";
        default: return "either";
      endcase
    endfunction

    function string spa_lane_text(int lane);
      if (lane == LANE_HIT) return "hit";
      return "walk";
    endfunction

    // one checked access
    task spa_touch(int c, int p, output int outcome);
      int key;
      int expected;
      vt_l1_answer_t a;
      longint unsigned reads;
      longint unsigned leaf_reads;
      longint unsigned allocs;
      longint unsigned merges;
      int unsigned waited;
      string what;
      bit was_evicted;
      bit [VPN_W-1:0] page;
      key = spa_key[spa_pair(c, p)];
      expected = spa_predict(c, p);
      was_evicted = spa_evicted.exists(key);
      outcome = expected;
      if (expected == SPA_OPEN) begin
        fail($sformatf("sequence touched key %0d, which may or may not be held", key));
        return;
      end
      what = $sformatf("%s page %h, expected %s", ctx_text(spa_ctx[c]), spa_vpn[p],
                       spa_outcome_text(expected));
      reads = st.ar_reads;
      leaf_reads = st.leaf_reads;
      allocs = st.events[EV_ALLOC];
      merges = st.events[EV_MERGE];

      page = spa_vpn[p] + VPN_W'($urandom_range(pages_of(spa_size[p]) - 1));
      access($urandom_range(1), spa_ctx[c], page, spa_attr(), a);
      check(a.rsp.status == ST_OK, $sformatf("%s: answered %s", what, rsp_text(a.rsp)));

      if (expected == SPA_HIT) begin
        spa_hits++;
        if (a.lane != LANE_HIT || st.ar_reads != reads) begin
          spa_mismatches++;
          fail($sformatf("%s: answered on the %s lane after %0d reads", what, spa_lane_text(a.lane),
                         st.ar_reads - reads));
        end
        return;
      end

      // a miss fills once, by a merge or an allocation
      waited = 0;
      while (st.events[EV_ALLOC] == allocs && st.events[EV_MERGE] == merges && waited < 400) begin
        #10;
        waited++;
      end
      wait_cycles(4);
      if (a.lane != LANE_WALK || st.leaf_reads == leaf_reads) begin
        spa_mismatches++;
        fail($sformatf("%s: answered on the %s lane after %0d reads, %0d of the leaf", what,
                       spa_lane_text(a.lane), st.ar_reads - reads, st.leaf_reads - leaf_reads));
      end
      if (st.events[EV_ALLOC] - allocs != longint'(expected == SPA_ALLOC) ||
          st.events[EV_MERGE] - merges != longint'(expected == SPA_MERGE)) begin
        spa_mismatches++;
        fail($sformatf("%s: %0d allocations and %0d merges", what, st.events[EV_ALLOC] - allocs,
                       st.events[EV_MERGE] - merges));
      end
      if (expected == SPA_MERGE) begin
        spa_merges++;
        spa_sharer[spa_sharer_index(key, c)] = 1;
      end else begin
        spa_allocs++;
        if (was_evicted) begin
          spa_evictions_seen++;
          spa_refill_reads += int'(st.ar_reads - reads);
        end
        spa_allocate(key, c, 0);
      end
    endtask

    // pairs with a given next outcome
    function void spa_candidates(int outcome, bit evicted_only, ref int list[$]);
      list.delete();
      foreach (spa_ctx[c])
        foreach (spa_vpn[p])
          if (spa_predict(c, p) == outcome &&
              (!evicted_only || spa_evicted.exists(spa_key[spa_pair(c, p)])))
            list.push_back(spa_pair(c, p));
    endfunction

    // one random step
    task spa_step();
      int list[$];
      int roll;
      int pair;
      int c;
      int p;
      int outcome;
      int unsigned mismatches;
      bit refill;
      roll = $urandom_range(99);
      refill = 0;
      if (roll < 25) spa_candidates(SPA_HIT, 0, list);
      else if (roll < 45 && dedup != 0) spa_candidates(SPA_MERGE, 0, list);
      else if (roll < 70) begin
        spa_candidates(SPA_ALLOC, 1, list);
        refill = 1;
      end
      if (list.size() == 0) begin
        spa_candidates(SPA_ALLOC, 0, list);
        refill = 0;
      end
      pair = list[$urandom_range(list.size() - 1)];
      c = pair / spa_vpn.size();
      p = pair % spa_vpn.size();
      spa_touch(c, p, outcome);

      // a refilled translation must hit at once
      if (refill && $urandom_range(1)) begin
        mismatches = spa_mismatches;
        spa_touch(c, p, outcome);
        if (outcome == SPA_HIT && spa_mismatches == mismatches) spa_refill_hits++;
      end
    endtask

    // fence, then kept and removed pairs
    task spa_fence_step(int kind);
      int held[$];
      int live[$];
      int kept[$];
      int removed[$];
      int pair;
      int c;
      int p;
      int outcome;
      int holes;
      int touched;
      bit still;
      vt_context_t x;
      vt_fence_t f;
      bit [VPN_W-1:0] page;
      spa_candidates(SPA_HIT, 0, held);
      live = held;
      if (hyp != 0 && kind >= 2) begin
        for (int k = live.size() - 1; k >= 0; k--)
          if (!spa_ctx[live[k]/spa_vpn.size()].v) live.delete(k);
        if (live.size() == 0) begin
          live = held;
          kind = 0;
        end
      end
      pair = live[$urandom_range(live.size() - 1)];
      c = pair / spa_vpn.size();
      p = pair % spa_vpn.size();
      x = spa_ctx[c];
      page = spa_vpn[p] + VPN_W'($urandom_range(pages_of(spa_size[p]) - 1));
      case (kind)
        0: f = (hyp != 0 && x.v) ? make_fence(FT_HVVMA, 0, 0, 1, x.asid, 1, x.vmid) :
            make_fence(FT_SFENCE, 0, 0, 1, x.asid);
        1: f = (hyp != 0 && x.v) ? make_fence(FT_HVVMA, 1, page, 1, x.asid, 1, x.vmid) :
            make_fence(FT_SFENCE, 1, page, 1, x.asid);
        2: f = (hyp != 0) ? make_fence(FT_HGVMA, 0, 0, 0, 0, 1, x.vmid) :
            make_fence(FT_SFENCE, 1, page);
        default: f = (hyp != 0) ? make_fence(FT_HGVMA, 1, 52'h20_0000, 0, 0, 1, x.vmid) :
            make_fence(FT_SFENCE);
      endcase

      fence_now(f);
      holes = spa_apply_fence(f);
      spa_candidates(SPA_HIT, 0, kept);
      foreach (held[k]) begin
        still = 0;
        foreach (kept[j]) if (kept[j] == held[k]) still = 1;
        if (!still) removed.push_back(held[k]);
      end
      $display("super_array_full: %s emptied %0d entries, %0d of %0d live pairs kept",
               fence_text(f), holes, kept.size(), held.size());
      check(removed.size() != 0, $sformatf("%s removed no live pair", fence_text(f)));
      spa_fences++;

      // pairs the fence kept must hit, and what it removed must walk
      kept.shuffle();
      for (int k = 0; k < kept.size() && k < 6; k++) begin
        spa_touch(kept[k] / spa_vpn.size(), kept[k] % spa_vpn.size(), outcome);
        spa_fence_kept++;
      end
      removed.shuffle();
      touched = 0;
      foreach (removed[k]) begin
        c = removed[k] / spa_vpn.size();
        p = removed[k] % spa_vpn.size();
        if (touched == 6 || spa_predict(c, p) == SPA_OPEN) continue;
        spa_touch(c, p, outcome);
        spa_fence_removed++;
        touched++;
      end
    endtask

    // back-to-back hits, no reads
    task spa_hit_burst();
      int live[$];
      int ports[$];
      int tags[$];
      int pair;
      longint unsigned reads;
      longint unsigned hits;
      spa_candidates(SPA_HIT, 0, live);
      reads = st.ar_reads;
      hits  = st.events[EV_HIT];
      for (int k = 0; k < 48; k++) begin
        pair = live[$urandom_range(live.size() - 1)];
        ports.push_back(k % 2);
        tags.push_back(send(k % 2, spa_ctx[pair/spa_vpn.size()],
                            spa_vpn[pair%spa_vpn.size()] + VPN_W'($urandom_range(511)),
                            spa_attr()));
      end
      wait_idle();
      foreach (tags[k]) expect_lane(answer(ports[k], tags[k]), LANE_HIT, "hit burst");
      check(st.ar_reads == reads, $sformatf("%0d reads during the hit burst", st.ar_reads - reads));
      check(st.events[EV_HIT] - hits == 48,
            $sformatf("%0d hit events for 48 hits", st.events[EV_HIT] - hits));
      spa_hits += 48;
      spa_hit_bursts++;
    endtask

    // Walks started together finish in any order, so we put their entries in
    // one group. The entries they replace are still the next ones in the
    // pointer order.
    task spa_miss_burst(int count);
      int list[$];
      int chosen[$];
      int keys[$];
      int ports[$];
      int tags[$];
      int group;
      int key;
      bit seen;
      longint unsigned allocs;
      longint unsigned merges;
      int unsigned waited;
      spa_candidates(SPA_ALLOC, 0, list);
      list.shuffle();
      foreach (list[k]) begin
        key  = spa_key[list[k]];
        seen = 0;
        foreach (keys[j]) if (keys[j] == key) seen = 1;
        if (!seen && chosen.size() < count) begin
          chosen.push_back(list[k]);
          keys.push_back(key);
        end
      end
      allocs = st.events[EV_ALLOC];
      merges = st.events[EV_MERGE];
      foreach (chosen[k]) begin
        ports.push_back($urandom_range(1));
        tags.push_back(send(ports[k], spa_ctx[chosen[k]/spa_vpn.size()],
                            spa_vpn[chosen[k]%spa_vpn.size()], spa_attr()));
      end
      wait_idle();
      waited = 0;
      while (st.events[EV_ALLOC] - allocs < chosen.size() && waited < 400) begin
        #10;
        waited++;
      end
      wait_cycles(4);
      foreach (tags[k]) expect_lane(answer(ports[k], tags[k]), LANE_WALK, "miss burst");
      check(st.events[EV_ALLOC] - allocs == chosen.size() && st.events[EV_MERGE] == merges,
            $sformatf("miss burst of %0d: %0d allocations and %0d merges", chosen.size(),
                      st.events[EV_ALLOC] - allocs, st.events[EV_MERGE] - merges));
      group = (chosen.size() > 1) ? spa_new_group(chosen.size()) : 0;
      foreach (chosen[k]) begin
        if (spa_evicted.exists(keys[k])) spa_evictions_seen++;
        spa_allocate(keys[k], chosen[k] / spa_vpn.size(), group);
      end
      spa_allocs += chosen.size();
      spa_miss_bursts++;
    endtask

    // closing pass over the live pairs
    task spa_full_pass();
      int live[$];
      int outcome;
      bit entry_hit[int];
      int unsigned mismatches;
      mismatches = spa_mismatches;
      spa_candidates(SPA_HIT, 0, live);
      live.shuffle();
      foreach (live[k]) begin
        spa_touch(live[k] / spa_vpn.size(), live[k] % spa_vpn.size(), outcome);
        entry_hit[spa_key[live[k]]] = 1;
      end
      $display("super_array_full: closing pass, %0d pairs in %0d entries", live.size(),
               entry_hit.size());
      check(spa_settled() && entry_hit.size() == SP_ENTRIES && spa_mismatches == mismatches,
            $sformatf("closing pass hit %0d entries of %0d with %0d misses", entry_hit.size(),
                      SP_ENTRIES, spa_mismatches - mismatches));
    endtask

    // More superpage translations than the array holds, shared between
    // contexts, with refills, fences and bursts
    task test_super_array_full();
      int unsigned steps;
      int unsigned pairs;
      int fence_kind;
      int hit_bursts;
      int miss_bursts;
      spa_build();
      image.seal();
      mem_configure(40, 120, 10, 10);
      start_block();
      spa_clear_picture();

      fence_kind = 0;
      hit_bursts = 0;
      miss_bursts = 0;
      steps = 0;
      while (steps < 3000 &&
             (steps < 600 || fence_kind < SPA_FENCES || miss_bursts < 3 || hit_bursts < 3)) begin
        spa_step();
        steps++;
        pairs = spa_live_pairs();
        if (pairs > spa_max_pairs) spa_max_pairs = pairs;

        if (steps >= 100 + 150 * hit_bursts && hit_bursts < 3) begin
          spa_hit_burst();
          hit_bursts++;
        end

        // fences and miss bursts wait for every entry to have a known place
        if (!spa_settled()) continue;
        spa_settles++;
        if (steps >= 80 * (fence_kind + 1) && fence_kind < SPA_FENCES) begin
          spa_fence_step(fence_kind % 4);
          fence_kind++;
        end else if (steps >= 120 + 150 * miss_bursts && miss_bursts < 3) begin
          spa_miss_burst(10);
          miss_bursts++;
        end
      end

      // settle, then every entry must hit
      while (!spa_settled() && steps < 3200) begin
        spa_step();
        steps++;
      end
      spa_full_pass();

      $display(
          "super_array_full: %0d steps, %0d hits, %0d merges, %0d allocations, %0d evictions seen, %0d refill hits, %0d reads for refills, most live pairs %0d, %0d fences (%0d kept and %0d removed pairs touched), %0d hit bursts, %0d miss bursts, %0d steps with every place known",
          steps, spa_hits, spa_merges, spa_allocs, spa_evictions_seen, spa_refill_hits,
          spa_refill_reads, spa_max_pairs, spa_fences, spa_fence_kept, spa_fence_removed,
          spa_hit_bursts, spa_miss_bursts, spa_settles);
      check(spa_mismatches == 0, $sformatf("%0d accesses against the replacement rule",
                                           spa_mismatches));
      check(spa_fences == SPA_FENCES && spa_miss_bursts == 3 && spa_hit_bursts == 3,
            "the sequence ran out of steps before its fences and bursts");
      check(spa_allocs >= 4 * SP_ENTRIES, $sformatf("only %0d allocations", spa_allocs));
      check(spa_evictions_seen >= 40, $sformatf("only %0d evictions seen", spa_evictions_seen));
      check(spa_refill_hits >= 10, $sformatf("only %0d hits after a refill", spa_refill_hits));
      if (dedup != 0) begin
        check(spa_merges >= 20, $sformatf("only %0d merges", spa_merges));
        check(spa_max_pairs > SP_ENTRIES, $sformatf("at most %0d pairs live", spa_max_pairs));
      end
    endtask
