// Mixed stimulus: fast memory, many contexts over superpages, resets around fences

    // Random traffic with R beats from the cycle after AR, back to back, and
    // both ports presenting every cycle, so all IDs of a port are in use and
    // both lanes answer in one cycle
    task test_random_fastmem();
      build_world();
      image.seal();
      st.busy_hint = 1;
      mem_configure(0, 3, 0, 0);
      start_block();
      start_random(1500, 100);
      fork
        fastmem_slowdowns();
      join_none
      core_activity(1, 1, 150);
      wait_idle();
      $display("random_fastmem: at most %0d reads outstanding", st.mem_max_outstanding);
      check(st.mem_max_outstanding >= WALKS,
            $sformatf("only %0d reads outstanding at most", st.mem_max_outstanding));
    endtask

    // With R beats 0 to 3 cycles after AR six walks rarely overlap. Every
    // 2,000 to 4,000 cycles the memory slows to 20 to 40 cycles for 150
    // cycles, so that the misses of both ports pile up six reads.
    task fastmem_slowdowns();
      while (random_running()) begin
        wait_cycles($urandom_range(2000, 4000));
        mem_configure(20, 40, 0, 0);
        wait_cycles(150);
        mem_configure(0, 3, 0, 0);
      end
    endtask

    // 20 V=0 address spaces on one Sv39 table and, with HYP, 8 V=1 ones on
    // one VS table over one G table, all touching 2 MiB and 1 GiB leaves and
    // 4 KiB pages with random attributes. The superpage leaves change under
    // address fences, and fences without an address free slots, while more
    // contexts than slots take turns.
    vt_table_t mix_s1;
    vt_table_t mix_vs;
    vt_table_t mix_g;
    vt_context_t mix_ctx[$];

    function vt_fence_t mix_fence(bit v, bit addr_valid, bit [VPN_W-1:0] addr, bit asid_valid,
                                  bit [ASID_W-1:0] asid);
      if (v) return make_fence(FT_HVVMA, addr_valid, addr, asid_valid, asid, 1, 14'd9);
      return make_fence(FT_SFENCE, addr_valid, addr, asid_valid, asid);
    endfunction

    task mix_change();
      int roll;
      bit v;
      bit [VPN_W-1:0] page;
      vt_table_t t;
      v = (hyp != 0) && $urandom_range(1);
      t = v ? mix_vs : mix_s1;
      roll = $urandom_range(99);
      if (roll < 30) begin
        page = 52'h4_0000 + VPN_W'($urandom_range(511));
        if (v) builder.map(t, 52'h4_0000, 44'h10_0000, random_s1_flags(), PG_2M);
        else builder.map(t, 52'h4_0000, builder.alloc_host(PAGES_2M, PAGES_2M), random_s1_flags(),
                         PG_2M);
        wait_cycles($urandom_range(40));
        fence_now(mix_fence(v, 1, page, $urandom_range(1), 16'($urandom_range(1, 8))));
      end else if (roll < 45) begin
        page = 52'h8_0000 + VPN_W'($urandom_range(PAGES_1G - 1));
        builder.protect(t, 52'h8_0000, random_s1_flags(), PG_1G);
        wait_cycles($urandom_range(40));
        fence_now(mix_fence(v, 1, page, 0, 0));
      end else if (roll < 65) begin
        page = 52'h1000 + VPN_W'($urandom_range(15));
        builder.map(t, page, v ? PPN_W'(52'h2000 + page) : builder.alloc_host(), random_s1_flags());
        wait_cycles($urandom_range(40));
        fence_now(mix_fence(v, 1, page, 0, 0));
      end else if (roll < 80) begin
        fence_now(mix_fence(v, 0, 0, $urandom_range(1), 16'($urandom_range(1, 20))));
      end else if (roll < 90 && hyp != 0) begin
        builder.map(mix_g, 52'h10_0000, builder.alloc_host(PAGES_2M, PAGES_2M), random_g_flags(),
                    PG_2M);
        wait_cycles($urandom_range(40));
        fence_now(make_fence(FT_HGVMA, $urandom_range(1), 52'h10_0000 + VPN_W'($urandom_range(511)),
                             0, 0, $urandom_range(1), 14'd9));
      end else begin
        l1[0].issue_pct = $urandom_range(20, 100);
        l1[1].issue_pct = $urandom_range(20, 100);
      end
    endtask

    task test_super_slot_mix();
      vt_context_t c;
      vt_table_t none;
      vt_l1_req_t list[$];
      none = '0;
      mix_s1 = builder.new_s1(AMODE_SV39);
      builder.map(mix_s1, 52'h4_0000, builder.alloc_host(PAGES_2M, PAGES_2M), F_URWX, PG_2M);
      builder.map(mix_s1, 52'h8_0000, builder.alloc_host(PAGES_1G, PAGES_1G), F_URWX, PG_1G);
      for (int k = 0; k < 16; k++) builder.map(mix_s1, 52'h1000 + VPN_W'(k), builder.alloc_host(), F_URWX);
      for (int k = 0; k < 20; k++) mix_ctx.push_back(make_context(0, 0, 16'(k + 1), mix_s1, none));
      if (hyp != 0) begin
        mix_g = builder.new_g(AMODE_SV39);
        mix_vs = builder.new_vs(AMODE_SV39, mix_g);
        builder.map(mix_vs, 52'h4_0000, 44'h10_0000, F_URWX, PG_2M);
        builder.map(mix_g, 52'h10_0000, builder.alloc_host(PAGES_2M, PAGES_2M), F_G_ALL, PG_2M);
        builder.map(mix_vs, 52'h8_0000, 44'h40_0000, F_URWX, PG_1G);
        builder.map(mix_g, 52'h40_0000, builder.alloc_host(PAGES_1G, PAGES_1G), F_G_ALL, PG_1G);
        for (int k = 0; k < 16; k++) begin
          builder.map(mix_vs, 52'h1000 + VPN_W'(k), 44'h3000 + PPN_W'(k), F_URWX);
          builder.map(mix_g, 52'h3000 + VPN_W'(k), builder.alloc_host(), F_G_ALL);
        end
        for (int k = 0; k < 8; k++) mix_ctx.push_back(make_context(1, 14'd9, 16'(k + 1), mix_vs, mix_g));
      end
      foreach (mix_ctx[k]) begin
        c = mix_ctx[k];
        for (int j = 0; j < 3; j++) begin
          list.push_back(make_req(c, 52'h4_0000 + VPN_W'($urandom_range(511)), load_u()));
          list.push_back(make_req(c, 52'h8_0000 + VPN_W'($urandom_range(PAGES_1G - 1)), load_u()));
          list.push_back(make_req(c, 52'h1000 + VPN_W'($urandom_range(15)), load_u()));
        end
      end
      image.seal();
      st.busy_hint = 1;
      mem_configure(20, 80, 10, 10);
      start_block();
      l1[0].set_targets(list);
      l1[1].set_targets(list);
      l1[0].rand_attr = 1;
      l1[1].rand_attr = 1;
      l1[0].issue_pct = 70;
      l1[1].issue_pct = 70;
      l1[0].add_random(1500);
      l1[1].add_random(1500);
      while (random_running()) begin
        wait_cycles($urandom_range(20, 300));
        mix_change();
      end
      wait_idle();
      $display("super_slot_mix: %0d contexts, %0d sweep passes, %0d fences", mix_ctx.size(),
               st.events[EV_SWEEP], st.events[EV_FENCE]);
      check(st.events[EV_SWEEP] != 0, "no sweep pass ran");
    endtask

    // Resets while a fence is in progress, from its accept cycle to its
    // acknowledge, with walks in flight. After each reset a fence and a
    // request are presented in the first cycle, during the init pass. The
    // lost fence must never be acknowledged, the new fence must be
    // acknowledged within 16 cycles of the end of the init pass, and every
    // answer after the reset must come from the tables as they are then.
    task test_reset_in_fence();
      vt_fence_t f;
      int done;
      int resets;
      int tag;
      int fences;
      longint unsigned accepted;
      longint unsigned released;
      build_world();
      image.seal();
      st.busy_hint = 1;
      mem_configure(20, 60, 0, 0);
      start_block();
      start_random(100000, 60);
      fences = 0;
      for (int round = 0; round < 16; round++) begin
        int offset;
        offset = round % 4;
        wait_cycles($urandom_range(100, 400));
        change_now();
        f = random_world_fence();
        done = int'(core.completed);
        core.requests.push_back(f);
        while (!(core.state == 2 && !core.present_now)) #10;
        accepted = core.accept_cycle;
        while (st.cycle < accepted + longint'(offset)) #10;
        // the fence may have been acknowledged before the reset could be placed
        if (core.state == 2) fences++;
        resets = int'(core.resets_done);
        core.reset_cycles = $urandom_range(1, 6);
        while (st.rst_n) #10;

        // A fence and a request queued while rst_n is low are presented in
        // the first cycle after the release. Queued any later, they would
        // come a cycle after that.
        f = random_world_fence();
        done = int'(core.completed);
        core.requests.push_back(f);
        tag = next_tag++;
        l1[1].push_front(world_targets[$urandom_range(world_targets.size() - 1)], tag);
        while (int'(core.resets_done) == resets) #10;
        released = st.release_cycle;
        while (int'(core.completed) == done) #10;
        check(core.accept_cycle >= released + SETS && core.accept_cycle <= released + SETS + 16,
              $sformatf("fence presented at the release accepted %0d cycles after it",
                        core.accept_cycle - released));
        wait_done(PORT_D, tag);
      end
      l1[0].stop_random();
      l1[1].stop_random();
      wait_idle();
      $display("reset_in_fence: %0d resets with the fence in progress", fences);
      check(fences >= 8, "too few resets met a fence in progress");
    endtask

    // One leaf of the world changes, for the fences above to order
    task change_now();
      world_map_t m;
      m = world_maps[$urandom_range(world_maps.size() - 1)];
      if (m.has_s1 && (!m.has_g || $urandom_range(1)))
        builder.map(world_s1[m.ctx], m.vpn, m.has_g ? PPN_W'(m.gpn) : builder.alloc_host(),
                    random_s1_flags());
      else builder.map(world_g[m.ctx], m.gpn, builder.alloc_host(), random_g_flags());
    endtask

    function vt_fence_t random_world_fence();
      vt_context_t c;
      c = world_ctx[$urandom_range(world_ctx.size() - 1)];
      return make_fence(FT_W'($urandom_range((hyp != 0) ? 2 : 0)), $urandom_range(1),
                        52'h1000 + VPN_W'($urandom_range(23)), $urandom_range(1), c.asid,
                        $urandom_range(1), c.vmid);
    endfunction

    // Seven V=0 contexts X take slots, then seven contexts W. sfence.vma of
    // each X frees its slot, and every X presents again at once, so that
    // most of them take a slot that is still being swept. Once the passes
    // end, a new context Y takes the 15th LIVE slot and the slot table must
    // retire the least recently used context ahead of time, which at the
    // ports is W1. Every X and W2 to W7 must then still hit, and W1 walk.
    task test_slot_reserve_lru();
      vt_table_t s1;
      vt_context_t x[$];
      vt_context_t w[$];
      vt_context_t y;
      bit [PPN_W-1:0] frame[15];
      vt_l1_answer_t a;
      int tags[$];
      s1 = builder.new_s1(AMODE_SV39);
      for (int k = 0; k < 15; k++) begin
        frame[k] = builder.alloc_host();
        builder.map(s1, 52'h640 + VPN_W'(k), frame[k], F_URWX);
      end
      for (int k = 0; k < 7; k++) begin
        x.push_back(make_context(0, 0, 16'(k + 1), s1, bare_table()));
        w.push_back(make_context(0, 0, 16'(k + 21), s1, bare_table()));
      end
      y = make_context(0, 0, 16'd50, s1, bare_table());
      image.seal();
      st.busy_hint = 1;
      start_block();

      // 14 LIVE slots, X oldest
      for (int k = 0; k < 7; k++) begin
        access(k % 2, x[k], 52'h640 + VPN_W'(k), load_u(), a);
        expect_ok(a, frame[k], SIZE_4K, $sformatf("X%0d", k + 1));
      end
      for (int k = 0; k < 7; k++) begin
        access(k % 2, w[k], 52'h647 + VPN_W'(k), load_u(), a);
        expect_ok(a, frame[k + 7], SIZE_4K, $sformatf("W%0d", k + 1));
      end
      wait_cycles(2000);

      // X retired, then presented again while the pass sweeps their slots
      for (int k = 0; k < 7; k++) fence_now(make_fence(FT_SFENCE, 0, 0, 1, x[k].asid));
      for (int k = 0; k < 7; k++) tags.push_back(send(k % 2, x[k], 52'h640 + VPN_W'(k), load_u()));
      for (int k = 0; k < 7; k++) begin
        wait_done(k % 2, tags[k]);
        a = answer(k % 2, tags[k]);
        expect_ok(a, frame[k], SIZE_4K, $sformatf("X%0d after its fence", k + 1));
        check(a.retries == 0, $sformatf("X%0d answered RETRY %0d times", k + 1, a.retries));
      end
      wait_cycles(2000);

      // the 15th LIVE slot
      access(PORT_D, y, 52'h640, load_u(), a);
      expect_ok(a, frame[0], SIZE_4K, "Y");
      wait_cycles(2000);

      // only W1 lost its slot
      for (int k = 0; k < 7; k++) begin
        access(k % 2, x[k], 52'h640 + VPN_W'(k), load_u(), a);
        expect_ok(a, frame[k], SIZE_4K, $sformatf("X%0d after Y", k + 1));
        expect_lane(a, LANE_HIT, $sformatf("X%0d after Y", k + 1));
      end
      for (int k = 1; k < 7; k++) begin
        access(k % 2, w[k], 52'h647 + VPN_W'(k), load_u(), a);
        expect_ok(a, frame[k + 7], SIZE_4K, $sformatf("W%0d after Y", k + 1));
        expect_lane(a, LANE_HIT, $sformatf("W%0d after Y", k + 1));
      end
      access(PORT_I, w[0], 52'h647, load_u(), a);
      expect_ok(a, frame[7], SIZE_4K, "W1 after Y");
      expect_lane(a, LANE_WALK, "W1 after Y");
    endtask

    // walk_drop_entry: the world with three V=1 contexts whose VS root is
    // beyond the guest-physical range, reads answered 1 to 4 cycles after
    // their AR handshake, and a fence every 20 to 120 cycles
    localparam int DROP_REQUESTS = 1200;
    localparam int unsigned DROP_LATENCY = 3;
    localparam int unsigned DROP_STALL_PCT = 30;
    localparam int unsigned DROP_GAP_PCT = 10;

    // Most fences name the context of a request that is open at the time,
    // so that they cancel or kill walks in flight. One in five is a random
    // fence of the world.
    function vt_fence_t drop_pick_fence();
      vt_l1_req_t open[$];
      vt_l1_req_t r;
      bit use_addr;
      bit use_id;
      foreach (l1[p])
        foreach (l1[p].id_busy[i]) if (l1[p].id_busy[i]) open.push_back(l1[p].id_item[i].req);
      if (open.size() == 0 || $urandom_range(4) == 0) return random_world_fence();
      r = open[$urandom_range(open.size() - 1)];
      use_addr = $urandom_range(9) < 7;
      use_id = $urandom_range(9) < 7;
      if (!r.ctx.v) return make_fence(FT_SFENCE, use_addr, r.vpn, use_id, r.ctx.asid);
      if ($urandom_range(3) == 0) return make_fence(FT_HGVMA, 0, 0, 0, 0, use_id, r.ctx.vmid);
      return make_fence(FT_HVVMA, use_addr, r.vpn, use_id, r.ctx.asid, 1, r.ctx.vmid);
    endfunction

    // ARREADY is held low from up to 5 cycles before the fence to 3 to 8
    // cycles after it, so the next reads of the walks that it cancels or
    // kills in P+2 are still waiting inside the block.
    task drop_fence();
      int unsigned done;
      mem_configure(0, DROP_LATENCY, 100, DROP_GAP_PCT);
      wait_cycles($urandom_range(5));
      done = core.completed;
      core.requests.push_back(drop_pick_fence());
      wait_cycles($urandom_range(3, 8));
      mem_configure(0, DROP_LATENCY, DROP_STALL_PCT, DROP_GAP_PCT);
      while (core.completed == done) #10;
    endtask

    task test_walk_drop_entry();
      vt_context_t rootless;
      int ci;
      int fences;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      build_world();
      for (int k = 0; k < 3; k++) begin
        rootless = rootless_context(14'(30 + k), 16'(5 + k));
        ci = add_world_ctx(rootless, '0, '0);
        add_target(ci, 52'h1000 + VPN_W'(k));
        add_target(ci, 52'h9_0000 + VPN_W'(k));
      end
      image.seal();
      st.busy_hint = 1;
      mem_configure(0, DROP_LATENCY, DROP_STALL_PCT, DROP_GAP_PCT);
      start_block();
      start_random(DROP_REQUESTS, 100);

      // fences, half of them after a leaf change
      fences = 0;
      while (random_running()) begin
        wait_cycles($urandom_range(20, 120));
        if ($urandom_range(1)) change_now();
        drop_fence();
        fences++;
      end
      wait_idle();

      $display("walk_drop_entry: %0d fences in %0d cycles, %0d walk-lane RETRY answers, at most %0d reads outstanding",
               fences, st.cycle, st.events[EV_RETRY_IWALK] + st.events[EV_RETRY_DWALK],
               st.mem_max_outstanding);
      check(st.mem_max_outstanding >= WALKS,
            $sformatf("only %0d reads outstanding at most", st.mem_max_outstanding));
      check(st.events[EV_RETRY_IWALK] + st.events[EV_RETRY_DWALK] >= fences,
            $sformatf("only %0d walk-lane RETRY answers for %0d fences",
                      st.events[EV_RETRY_IWALK] + st.events[EV_RETRY_DWALK], fences));
    endtask
