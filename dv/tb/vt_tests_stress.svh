// Random traffic, resets, latency and the dedup workload, included in vt_test

    // a leaf that the random tests may change
    typedef struct {
      int ctx;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      bit has_s1;
      bit has_g;
      bit mapped;
    } world_map_t;

    vt_context_t world_ctx[$];
    vt_table_t world_s1[$];
    vt_table_t world_g[$];
    vt_l1_req_t world_targets[$];
    world_map_t world_maps[$];
    bit world_built;

    localparam bit [7:0] F_NO_D = FLAG_V | FLAG_R | FLAG_W | FLAG_U | FLAG_A;

    function bit [7:0] random_s1_flags();
      bit [7:0] choice[$];
      choice = '{F_UR, F_URW, F_UX, F_URX, F_SRWX, F_NO_D};
      if ($urandom_range(9) < 6) return F_URWX;
      return choice[$urandom_range(choice.size() - 1)];
    endfunction

    function bit [7:0] random_g_flags();
      bit [7:0] choice[$];
      choice = '{F_G_R, F_URW, F_URX, F_NO_D, FLAG_V | FLAG_X | FLAG_U | FLAG_A};
      if ($urandom_range(9) < 7) return F_G_ALL;
      return choice[$urandom_range(choice.size() - 1)];
    endfunction

    function int add_world_ctx(vt_context_t ctx, vt_table_t s1, vt_table_t g);
      world_ctx.push_back(ctx);
      world_s1.push_back(s1);
      world_g.push_back(g);
      return world_ctx.size() - 1;
    endfunction

    function void add_target(int ci, bit [VPN_W-1:0] vpn);
      world_targets.push_back(make_req(world_ctx[ci], vpn, load_u()));
    endfunction

    // One 4 KiB page of context ci: first stage vpn -> gpn (or a host frame
    // with no G stage), G stage gpn -> a host frame.
    function void world_page(int ci, bit [VPN_W-1:0] vpn, bit [VPN_W-1:0] gpn, bit map_g,
                             bit [7:0] s1_flags, bit [7:0] g_flags);
      world_map_t m;
      bit has_s1;
      bit has_g;
      has_s1 = world_ctx[ci].s1_mode != AMODE_BARE;
      has_g = world_ctx[ci].v && world_ctx[ci].s2_mode != AMODE_BARE && hyp != 0;
      if (has_s1) builder.map(world_s1[ci], vpn, has_g ? PPN_W'(gpn) : builder.alloc_host(), s1_flags);
      if (has_g && map_g) builder.map(world_g[ci], has_s1 ? gpn : vpn, builder.alloc_host(), g_flags);
      m.ctx = ci;
      m.vpn = vpn;
      m.gpn = has_s1 ? gpn : vpn;
      m.has_s1 = has_s1;
      m.has_g = has_g;
      m.mapped = 1;
      world_maps.push_back(m);
      add_target(ci, vpn);
    endfunction

    // Contexts of every kind with 4 KiB, 2 MiB, shared and global pages
    task build_world();
      vt_table_t none;
      vt_table_t t0;
      vt_table_t t1;
      vt_table_t g1;
      vt_table_t g2;
      vt_table_t g3;
      vt_table_t vs4;
      vt_table_t vs5;
      vt_table_t vs6;
      vt_table_t vs8;
      bit [PPN_W-1:0] frame;
      bit [PPN_W-1:0] shared[16];
      int ci;
      none = '0;
      if (world_built) return;
      world_built = 1;

      // V=0: two ASIDs on one Sv39 table, one Sv48, identity
      t0 = builder.new_s1(AMODE_SV39);
      t1 = builder.new_s1(AMODE_SV48);
      void'(add_world_ctx(make_context(0, 0, 16'd1, t0, none), t0, none));
      void'(add_world_ctx(make_context(0, 0, 16'd2, t0, none), t0, none));
      void'(add_world_ctx(make_context(0, 0, 16'd3, t1, none), t1, none));
      ci = add_world_ctx(make_context(0, 0, 16'd4, none, none), none, none);
      for (int k = 0; k < 4; k++) add_target(ci, 52'h8_0000 + VPN_W'(k * 7));
      for (int k = 0; k < 24; k++) world_page(0, 52'h1000 + VPN_W'(k), 0, 0, random_s1_flags(), 0);
      for (int k = 0; k < 2; k++) add_target(1, 52'h1000 + VPN_W'(k));
      for (int k = 0; k < 24; k++) world_page(2, 52'h1000 + VPN_W'(k), 0, 0, random_s1_flags(), 0);
      // a global page must be the same in every address space that maps it
      frame = builder.alloc_host(PAGES_2M, PAGES_2M);
      builder.map(t0, 52'h2_0000, frame, F_URWX | FLAG_G, PG_2M);
      builder.map(t1, 52'h2_0000, frame, F_URWX | FLAG_G, PG_2M);
      for (int k = 0; k < 4; k++) begin
        add_target(0, 52'h2_0000 + VPN_W'(k * 100));
        add_target(1, 52'h2_0000 + VPN_W'(k * 100));
        add_target(2, 52'h2_0000 + VPN_W'(k * 100));
      end

      if (hyp != 0) begin
        g1 = builder.new_g(AMODE_SV39);
        g2 = builder.new_g(AMODE_SV48);
        g3 = builder.new_g(AMODE_SV39);
        vs4 = builder.new_vs(AMODE_SV39, g1);
        vs5 = builder.new_vs(AMODE_SV48, g1);
        vs6 = builder.new_vs(AMODE_SV39, g2);
        vs8 = builder.new_vs(AMODE_SV39, bare_table());
        void'(add_world_ctx(make_context(1, 14'd1, 16'd1, vs4, g1), vs4, g1));
        void'(add_world_ctx(make_context(1, 14'd1, 16'd2, vs5, g1), vs5, g1));
        void'(add_world_ctx(make_context(1, 14'd2, 16'd1, vs6, g2), vs6, g2));
        void'(add_world_ctx(make_context(1, 14'd3, 16'd0, none, g3), none, g3));
        void'(add_world_ctx(make_context(1, 14'd4, 16'd1, vs8, none), vs8, none));
        ci = add_world_ctx(make_context(1, 14'd5, 16'd1, none, none), none, none);
        for (int k = 0; k < 4; k++) add_target(ci, 52'h9_0000 + VPN_W'(k * 3));

        for (int k = 0; k < 24; k++) begin
          world_page(4, 52'h1000 + VPN_W'(k), 52'h1000 + VPN_W'(k), 1, random_s1_flags(),
                     random_g_flags());
          world_page(6, 52'h1000 + VPN_W'(k), 52'h1000 + VPN_W'(k), 1, random_s1_flags(),
                     random_g_flags());
          world_page(7, 52'h1000 + VPN_W'(k), 0, 1, 0, random_g_flags());
          world_page(8, 52'h1000 + VPN_W'(k), 0, 0, random_s1_flags(), 0);
        end
        // context 5: 4 KiB VS pages over one 2 MiB G leaf
        builder.map(g1, 52'h1200, builder.alloc_host(PAGES_2M, PAGES_2M), F_G_ALL, PG_2M);
        for (int k = 0; k < 24; k++) world_page(5, 52'h1000 + VPN_W'(k), 52'h1200 + VPN_W'(k), 0,
                                                random_s1_flags(), 0);
        // 2 MiB VS pages, over 4 KiB G pages (splintered) and over a 2 MiB G page
        builder.map(vs4, 52'h2_0000, 44'h4_0000, F_URWX | FLAG_G, PG_2M);
        builder.map(vs5, 52'h2_0000, 44'h4_0000, F_URWX | FLAG_G, PG_2M);
        builder.map(vs6, 52'h2_0000, 44'h4_0000, F_URWX, PG_2M);
        builder.map(g2, 52'h4_0000, builder.alloc_host(PAGES_2M, PAGES_2M), F_G_ALL, PG_2M);
        for (int k = 0; k < 6; k++) begin
          builder.map(g1, 52'h4_0000 + VPN_W'(k * 50), builder.alloc_host(), F_G_ALL);
          add_target(4, 52'h2_0000 + VPN_W'(k * 50));
          add_target(5, 52'h2_0000 + VPN_W'(k * 50));
          add_target(6, 52'h2_0000 + VPN_W'(k * 50));
        end
        // pages that two VMs map identically, at different guest-physical addresses
        for (int k = 0; k < 16; k++) begin
          shared[k] = builder.alloc_host();
          builder.map(vs4, 52'h3000 + VPN_W'(k), 44'h3000 + PPN_W'(k), F_URWX);
          builder.map(g1, 52'h3000 + VPN_W'(k), shared[k], F_G_ALL);
          builder.map(vs6, 52'h3000 + VPN_W'(k), 44'h3400 + PPN_W'(k), F_URWX);
          builder.map(g2, 52'h3400 + VPN_W'(k), shared[k], F_G_ALL);
          add_target(4, 52'h3000 + VPN_W'(k));
          add_target(6, 52'h3000 + VPN_W'(k));
        end
      end
    endtask

    // Change one leaf and send a fence that covers it, in a random form
    task change_and_fence();
      world_map_t m;
      int pick;
      int ci;
      bit g_change;
      vt_fence_t f;
      if (world_maps.size() == 0) return;
      pick = $urandom_range(world_maps.size() - 1);
      m = world_maps[pick];
      ci = m.ctx;
      g_change = m.has_g && (!m.has_s1 || $urandom_range(1));
      if (g_change) begin
        if ($urandom_range(9) == 0) builder.unmap(world_g[ci], m.gpn);
        else builder.map(world_g[ci], m.gpn, builder.alloc_host(), random_g_flags());
        f = fence_for(world_ctx[ci], m.gpn, 1, $urandom_range(3));
      end else begin
        if ($urandom_range(9) == 0) begin
          builder.unmap(world_s1[ci], m.vpn);
        end else if (m.has_g) begin
          builder.map(world_s1[ci], m.vpn, PPN_W'(m.gpn), random_s1_flags());
        end else begin
          builder.map(world_s1[ci], m.vpn, builder.alloc_host(), random_s1_flags());
        end
        f = fence_for(world_ctx[ci], m.vpn, 0, $urandom_range(3));
      end
      // traffic sees the old or the new entry for a while
      wait_cycles($urandom_range(100));
      fence_now(f);
    endtask

    task random_fence();
      vt_context_t c;
      c = world_ctx[$urandom_range(world_ctx.size() - 1)];
      fence_now(make_fence(FT_W'($urandom_range((hyp != 0) ? 2 : 0)), $urandom_range(1),
                           52'h1000 + VPN_W'($urandom_range(23)), $urandom_range(1), c.asid,
                           $urandom_range(1), c.vmid));
    endtask

    task switch_targets();
      vt_l1_req_t list[$];
      foreach (world_targets[k]) if ($urandom_range(3) != 0) list.push_back(world_targets[k]);
      if (list.size() == 0) list = world_targets;
      l1[0].set_targets(list);
      l1[1].set_targets(list);
    endtask

    // +RANDOM_SCALE=n multiplies the request count, for long runs outside CI
    function void start_random(int unsigned per_port, int unsigned pct);
      int unsigned scale;
      if ($value$plusargs("RANDOM_SCALE=%d", scale) && scale > 1) per_port *= scale;
      l1[0].set_targets(world_targets);
      l1[1].set_targets(world_targets);
      l1[0].rand_attr = 1;
      l1[1].rand_attr = 1;
      l1[0].issue_pct = pct;
      l1[1].issue_pct = pct;
      l1[0].add_random(per_port);
      l1[1].add_random(per_port);
    endfunction

    function bit random_running();
      return l1[0].random_left != 0 || l1[1].random_left != 0;
    endfunction

    // core activity while the L1 models run, so fences come from 1 cycle apart
    task core_activity(bit allow_errors, bit allow_reset, int unsigned gap = 400);
      int roll;
      while (random_running()) begin
        wait_cycles($urandom_range(1, gap));
        roll = $urandom_range(99);
        if (roll < 35) begin
          change_and_fence();
        end else if (roll < 55) begin
          random_fence();
        end else if (roll < 70) begin
          switch_targets();
        end else if (roll < 80) begin
          l1[0].issue_pct = $urandom_range(10, 100);
          l1[1].issue_pct = $urandom_range(10, 100);
        end else if (roll < 88 && allow_errors) begin
          mem_error_rate($urandom_range(1) ? 0 : 10, $urandom_range(1) ? RESP_SLVERR : RESP_DECERR);
        end else if (roll < 91 && allow_reset) begin
          if (world_reset_in_fence && $urandom_range(1)) reset_during_fence();
          else reset_block($urandom_range(1, 30));
          while (!st.ready_seen) #10;
        end
      end
      mem_error_rate(0, RESP_SLVERR);
    endtask

    // Half the resets of random come 0 to 4 cycles after a fence was
    // accepted, so the fence is still in progress
    bit world_reset_in_fence;
    int world_fence_resets;

    task reset_during_fence();
      int resets;
      core.requests.push_back(random_world_fence());
      while (!(core.state == 2 && !core.present_now)) #10;
      wait_cycles($urandom_range(4));
      if (core.state == 2) world_fence_resets++;
      resets = int'(core.resets_done);
      core.reset_cycles = $urandom_range(1, 20);
      while (int'(core.resets_done) == resets) #10;
    endtask

    // One frame at two page sizes: a 2 MiB leaf of the first Sv39 table over
    // frames that the Sv48 table maps 4 KiB at a time, and a 1 GiB leaf of
    // the Sv48 table over frames that the Sv39 table maps by 2 MiB leaves
    function void world_size_pairs();
      bit [PPN_W-1:0] big;
      bit [PPN_W-1:0] giant;
      int picks[4];
      big = builder.alloc_host(PAGES_2M, PAGES_2M);
      builder.map(world_s1[0], 52'h4_0000, big, F_URWX, PG_2M);
      picks = '{0, 5, 77, 300};
      foreach (picks[k]) begin
        builder.map(world_s1[2], 52'h6_1000 + VPN_W'(picks[k]), big + PPN_W'(picks[k]), F_URWX);
        add_target(0, 52'h4_0000 + VPN_W'(picks[k]));
        add_target(1, 52'h4_0000 + VPN_W'(picks[k]));
        add_target(2, 52'h6_1000 + VPN_W'(picks[k]));
      end
      giant = builder.alloc_host(int'(PAGES_1G), int'(PAGES_1G));
      builder.map(world_s1[2], 52'h100_0000, giant, F_URWX, PG_1G);
      for (int j = 0; j < 2; j++) begin
        builder.map(world_s1[0], 52'hC_0000 + VPN_W'(j * 1536), giant + PPN_W'(j * 1536), F_URWX, PG_2M);
        add_target(0, 52'hC_0000 + VPN_W'(j * 1536 + 9));
        add_target(2, 52'h100_0000 + VPN_W'(j * 1536 + 9));
      end
    endfunction

    task test_random();
      build_world();
      world_size_pairs();
      image.seal();
      st.busy_hint = 1;
      world_reset_in_fence = 1;
      mem_configure(40, 120, 10, 10);
      start_block();
      start_random(6000, 70);
      core_activity(1, 1);
      wait_idle();
      $display("random: %0d resets with a fence in progress", world_fence_resets);
      check(world_fence_resets != 0, "no reset came while a fence was in progress");
    endtask

    task test_ar_backpressure();
      build_world();
      image.seal();
      st.busy_hint = 1;
      mem_configure(40, 120, 70, 30);
      start_block();
      start_random(3000, 60);
      core_activity(0, 0);
      wait_idle();
    endtask

    task test_axi_errors();
      build_world();
      image.seal();
      st.busy_hint = 1;
      start_block();
      mem_error_rate(20, RESP_SLVERR);
      start_random(1500, 60);
      while (random_running()) begin
        wait_cycles(500);
        mem_error_rate(20, ($urandom_range(1) != 0) ? RESP_DECERR : RESP_SLVERR);
        if ($urandom_range(2) == 0) change_and_fence();
      end
      mem_error_rate(0, RESP_SLVERR);
      wait_idle();
      check(st.mem_errors_sent != 0, "no AXI error was sent");
    endtask

    // Resets in mid-traffic, with a request presented in the first cycle after
    // each reset, or held through the reset, the last two with a fence in
    // progress
    task test_reset_traffic();
      int ti;
      int td;
      longint unsigned released;
      vt_l1_answer_t a;
      build_world();
      image.seal();
      st.busy_hint = 1;
      start_block();
      start_random(4000, 60);
      fork
        core_activity(1, 0);
      join_none
      for (int r = 0; r < 6; r++) begin
        wait_cycles($urandom_range(300, 3000));
        // the last two resets wait for a fence in progress
        if (r >= 4) begin
          longint unsigned give_up;
          give_up = st.cycle + 5000;
          while (!(core.state == 2 && !core.present_now) && st.cycle < give_up) #10;
        end
        l1[0].present_in_reset = r[0];
        l1[1].present_in_reset = r[0];
        fork
          reset_block($urandom_range(1, 20));
        join_none
        while (st.rst_n) #10;
        wait_cycles(1);
        if (!r[0]) begin
          ti = next_tag++;
          td = next_tag++;
          l1[0].push_front(world_targets[$urandom_range(world_targets.size() - 1)], ti);
          l1[1].push_front(world_targets[$urandom_range(world_targets.size() - 1)], td);
        end
        while (!st.rst_n) #10;
        released = st.release_cycle;
        if (!r[0]) begin
          wait_done(PORT_I, ti);
          wait_done(PORT_D, td);
          check(l1[0].accepted_at[ti] >= released + SETS &&
                l1[0].accepted_at[ti] <= released + SETS + 16,
                $sformatf("request presented after reset accepted %0d cycles after release",
                          l1[0].accepted_at[ti] - released));
          check(l1[1].accepted_at[td] >= released + SETS &&
                l1[1].accepted_at[td] <= released + SETS + 16,
                $sformatf("request presented after reset accepted %0d cycles after release",
                          l1[1].accepted_at[td] - released));
          a = answer(PORT_I, ti);
          check(!a.dropped, "request after reset dropped");
        end
        l1[0].present_in_reset = 0;
        l1[1].present_in_reset = 0;
      end
      l1[0].stop_random();
      l1[1].stop_random();
      wait_idle();
      wait fork;
    endtask

    // Power-on reset low from time zero with no falling edge (the test name
    // makes the core model hold rst_n low from the start). One request is held
    // through the reset and one is presented in the first cycle after it, then
    // random traffic runs with fences and resets.
    task test_reset_zero_traffic();
      int ti;
      int td;
      longint unsigned released;
      vt_l1_answer_t a;
      build_world();
      image.seal();
      st.busy_hint = 1;
      check(!st.rst_n && core.resets_done == 0, "rst_n is not held low from time zero");
      ti = next_tag++;
      td = next_tag++;
      l1[0].present_in_reset = 1;
      l1[0].push(world_targets[$urandom_range(world_targets.size() - 1)], ti);
      l1[1].push(world_targets[$urandom_range(world_targets.size() - 1)], td);
      reset_block($urandom_range(2, 12));
      released = st.release_cycle;
      l1[0].present_in_reset = 0;
      wait_done(PORT_I, ti);
      wait_done(PORT_D, td);
      foreach (l1[p]) begin
        int tag;
        tag = (p == 0) ? ti : td;
        check(l1[p].accepted_at.exists(tag) && l1[p].accepted_at[tag] >= released + SETS &&
              l1[p].accepted_at[tag] <= released + SETS + 16,
              $sformatf("%s request %s the first reset accepted %0d cycles after release",
                        l1[p].name, (p == 0) ? "held through" : "presented in the first cycle after",
                        l1[p].accepted_at[tag] - released));
        a = answer(p, tag);
        check(!a.dropped, $sformatf("%s request around the first reset dropped", l1[p].name));
      end
      $display("first release at cycle %0d, requests accepted at cycles %0d and %0d", released,
               l1[0].accepted_at[ti], l1[1].accepted_at[td]);

      start_random(3000, 60);
      core_activity(1, 1);
      wait_idle();
    endtask

    // Cycle by cycle through the window: the six deep requests stay unanswered,
    // every cycle with a request presented accepts one, and each accepted
    // request is an OK answer on the hit lane three cycles later. The AXI IDs
    // are checked once the walks end, since the log holds finished reads only.
    task throughput_window(int deep_tags[$], int axi_start, int unsigned length,
                           int unsigned presented_before, int unsigned accepted_before);
      longint unsigned first;
      longint unsigned last;
      longint unsigned presented_then;
      longint unsigned accepted_then;
      longint unsigned accept_cycles[$];
      int presented;
      int accepted;
      int stalls;
      int hits;
      int fewest_reads;
      int six_read_cycles;
      int read_sum;
      int deep_open;
      bit matched;
      longint unsigned id_first_ar[int];
      longint unsigned id_last_r[int];
      vt_l1_event_t e;
      vt_l1_event_t reply;
      vt_axi_read_t r;

      foreach (l1[p]) begin
        l1[p].trace_log.delete();
        l1[p].trace = 1;
      end
      first = st.cycle + 1;
      last = st.cycle + length;
      presented_then = st.presented_cycles;
      accepted_then = st.accepted_cycles;
      stalls = 0;
      fewest_reads = WALKS;
      six_read_cycles = 0;
      read_sum = 0;

      // per cycle
      for (int unsigned n = 0; n < length; n++) begin
        #10;
        deep_open = 0;
        foreach (deep_tags[k]) if (!answer(k % 2, deep_tags[k]).done) deep_open++;
        check(deep_open == deep_tags.size(),
              $sformatf("cycle %0d of the window: %0d of the %0d deep requests unanswered", n,
                        deep_open, deep_tags.size()));
        if (st.presented_cycles != presented_then && st.accepted_cycles == accepted_then) begin
          stalls++;
          fail($sformatf("cycle %0d of the window: a request presented and none accepted", n));
        end
        presented_then = st.presented_cycles;
        accepted_then = st.accepted_cycles;
        if (int'(st.mem_outstanding) < fewest_reads) fewest_reads = int'(st.mem_outstanding);
        if (st.mem_outstanding == WALKS) six_read_cycles++;
        read_sum += int'(st.mem_outstanding);
      end

      // whole-window counts
      presented = int'(st.presented_cycles - presented_before);
      accepted = int'(st.accepted_cycles - accepted_before);
      $display("hit throughput under six walks: %0d accepted in %0d cycles with a request presented",
               accepted, presented);
      check(presented > 150 && accepted == presented,
            $sformatf("hit throughput %0d of %0d cycles with six walks in flight", accepted,
                      presented));

      // answers of the last acceptances
      wait_cycles(4);
      foreach (l1[p]) l1[p].trace = 0;

      // every acceptance in the window is a hit answered three cycles later
      hits = 0;
      foreach (l1[p]) begin
        foreach (l1[p].trace_log[k]) begin
          e = l1[p].trace_log[k];
          if (!e.accept && e.lane == LANE_WALK && e.cycle >= first && e.cycle <= last)
            fail($sformatf("%s walk-lane answer id %0d in cycle %0d of the window", l1[p].name,
                           e.id, e.cycle - first));
          if (!e.accept || e.cycle < first || e.cycle > last) continue;
          accept_cycles.push_back(e.cycle);
          matched = 0;
          for (int j = k + 1; j < l1[p].trace_log.size(); j++) begin
            reply = l1[p].trace_log[j];
            if (reply.accept || reply.id != e.id) continue;
            matched = 1;
            if (reply.lane == LANE_HIT && reply.cycle == e.cycle + 3 && reply.status == ST_OK)
              hits++;
            else
              fail($sformatf(
                   "%s id %0d vpn %h accepted in cycle %0d of the window: %s lane, %s, after %0d cycles",
                   l1[p].name, e.id, e.vpn, e.cycle - first,
                   (reply.lane == LANE_HIT) ? "hit" : "walk", status_name(reply.status),
                   reply.cycle - e.cycle));
            break;
          end
          if (!matched)
            fail($sformatf("%s request id %0d accepted in cycle %0d of the window is not answered",
                           l1[p].name, e.id, e.cycle - first));
        end
      end
      accept_cycles.sort();
      foreach (accept_cycles[k])
        if (k > 0 && accept_cycles[k] == accept_cycles[k-1])
          fail($sformatf("two requests accepted in cycle %0d of the window",
                         accept_cycles[k] - first));
      $display(
          "window cycles %0d to %0d: %0d accepted, %0d OK on the hit lane 3 cycles later, %0d stalled",
          first, last, accept_cycles.size(), hits, stalls);
      $display("reads outstanding in the window: fewest %0d, mean %0.2f, six in %0d of %0d cycles",
               fewest_reads, real'(read_sum) / real'(length), six_read_cycles, length);

      // Each walk holds its AXI ID until its answer and no walk answered in the
      // window, so an ID whose reads span the window is one walk in flight.
      wait_idle();
      for (int k = axi_start; k < st.axi_log.size(); k++) begin
        r = st.axi_log[k];
        if (!id_first_ar.exists(int'(r.id)) || r.ar_cycle < id_first_ar[int'(r.id)])
          id_first_ar[int'(r.id)] = r.ar_cycle;
        if (!id_last_r.exists(int'(r.id)) || r.r_cycle > id_last_r[int'(r.id)])
          id_last_r[int'(r.id)] = r.r_cycle;
      end
      for (int id = 0; id < WALKS; id++) begin
        check(id_first_ar.exists(id) && id_first_ar[id] <= first && id_last_r[id] >= last,
              $sformatf("AXI ID %0d has no walk spanning window cycles %0d to %0d", id, first,
                        last));
      end
    endtask

    // Hit latency with both ports presenting every cycle, hit throughput under
    // six walks, and the 3-cycle figure with nothing else going on
    task test_hit_latency();
      vt_table_t s1;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t extra;
      vt_context_t deep;
      vt_context_t warm_ctx;
      vt_l1_req_t warm[$];
      vt_l1_answer_t a;
      int unsigned presented;
      int unsigned accepted;
      int tags[$];
      int deep_reads;

      build_world();
      // extra contexts on table 0 force evictions and sweeps
      for (int k = 0; k < 5; k++) begin
        extra = world_ctx[0];
        extra.asid = 16'(100 + k);
        world_targets.push_back(make_req(extra, 52'h1000 + VPN_W'(k), load_u()));
      end
      // a deep nested context for long walks
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV48);
        vs = builder.new_vs(AMODE_SV48, g);
        deep = make_context(1, 14'd20, 16'd1, vs, g);
        for (int k = 0; k < 6; k++) begin
          builder.map(vs, (VPN_W'(k + 1) << 27) + 52'h5, 44'h10_0000 + (PPN_W'(k) << 18), F_URWX);
          builder.map(g, 52'h10_0000 + (VPN_W'(k) << 18), builder.alloc_host(), F_G_ALL);
        end
      end else begin
        s1 = builder.new_s1(AMODE_SV48);
        deep = make_context(0, 0, 16'd20, s1, bare_table());
        for (int k = 0; k < 6; k++) builder.map(s1, (VPN_W'(k + 1) << 27) + 52'h5, builder.alloc_host(), F_URWX);
      end
      // pages that always hit, for the throughput and isolated phases
      s1 = builder.new_s1(AMODE_SV39);
      warm_ctx = make_context(0, 0, 16'd50, s1, bare_table());
      for (int k = 0; k < 8; k++) begin
        builder.map(s1, 52'h7000 + VPN_W'(k), builder.alloc_host(), F_URWX);
        warm.push_back(make_req(warm_ctx, 52'h7000 + VPN_W'(k), load_u()));
      end
      image.seal();
      st.busy_hint = 1;
      start_block();

      // both ports every cycle, with fences, changes and sweeps; most requests
      // go to pages that hit
      start_random(5000, 100);
      for (int copy = 0; copy < 40; copy++) begin
        foreach (warm[k]) begin
          world_targets.push_back(warm[k]);
        end
      end
      l1[0].set_targets(world_targets);
      l1[1].set_targets(world_targets);
      core_activity(0, 0, 1500);
      wait_idle();

      // hit throughput while six long walks are in flight, from a fresh reset so
      // that no slot is evicted meanwhile
      start_block();
      mem_configure(120, 120, 0, 0);
      foreach (warm[k]) void'(send(k % 2, warm[k].ctx, warm[k].vpn, warm[k].attr));
      wait_idle();
      deep_reads = st.axi_log.size();
      for (int k = 0; k < 6; k++) tags.push_back(send(k % 2, deep, (VPN_W'(k + 1) << 27) + 52'h5, load_u()));
      while (st.mem_outstanding < 6) #10;
      l1[0].set_targets(warm);
      l1[1].set_targets(warm);
      l1[0].rand_attr = 0;
      l1[1].rand_attr = 0;
      l1[0].issue_pct = 100;
      l1[1].issue_pct = 100;
      l1[0].add_random(300);
      l1[1].add_random(300);
      wait_cycles(8);
      presented = st.presented_cycles;
      accepted = st.accepted_cycles;
      throughput_window(tags, deep_reads, 200, presented, accepted);
      wait_idle();
      mem_configure(40, 120, 0, 0);

      // nothing else going on: exactly 3 cycles
      st.busy_hint = 0;
      wait_cycles(8100);
      for (int k = 0; k < 40; k++) begin
        access(k % 2, warm[k % 8].ctx, warm[k % 8].vpn, load_u(), a);
        expect_lane(a, LANE_HIT, "isolated hit");
        wait_cycles(20);
      end
      check(l1[0].strict_checked + l1[1].strict_checked >= 40,
            $sformatf("only %0d hits were checked for the 3-cycle figure",
                      l1[0].strict_checked + l1[1].strict_checked));
    endtask

    // 8 V=1 contexts x 400 pages, 300 of them identical, 16,000 touches
    task test_dedup_workload();
      localparam int CONTEXTS = 8;
      localparam int PAGES = 400;
      localparam int SHARED = 300;
      localparam int TOUCHES = 16000;
      vt_table_t g[CONTEXTS];
      vt_table_t vs[CONTEXTS];
      vt_context_t ctx[CONTEXTS];
      bit [PPN_W-1:0] shared[SHARED];
      vt_l1_req_t list[$];
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      bit v;
      v = hyp != 0;

      for (int p = 0; p < SHARED; p++) shared[p] = builder.alloc_host();
      for (int c = 0; c < CONTEXTS; c++) begin
        if (v) begin
          g[c] = builder.new_g(AMODE_SV39);
          vs[c] = builder.new_vs(AMODE_SV39, g[c]);
        end else begin
          g[c] = bare_table();
          vs[c] = builder.new_s1(AMODE_SV39);
        end
        ctx[c] = make_context(v, 14'(c + 1), v ? 16'd1 : 16'(c + 1), vs[c], g[c]);
        for (int p = 0; p < PAGES; p++) begin
          vpn = 52'h1_0000 + VPN_W'(p);
          gpn = 52'h2_0000 + VPN_W'(c * 1024 + p);
          if (v) begin
            builder.map(vs[c], vpn, PPN_W'(gpn), F_URW);
            builder.map(g[c], gpn, (p < SHARED) ? shared[p] : builder.alloc_host(), F_G_ALL);
          end else begin
            builder.map(vs[c], vpn, (p < SHARED) ? shared[p] : builder.alloc_host(), F_URW);
          end
          note_leaf(vs[c], vpn, 0);
        end
      end
      image.seal();
      start_block();

      // one random order for both ports, from the seed
      for (int t = 0; t < TOUCHES / 2; t++) begin
        void'(send(PORT_I, ctx[$urandom_range(CONTEXTS - 1)], 52'h1_0000 + VPN_W'($urandom_range(PAGES - 1)), load_u()));
        void'(send(PORT_D, ctx[$urandom_range(CONTEXTS - 1)], 52'h1_0000 + VPN_W'($urandom_range(PAGES - 1)), load_u()));
      end
      wait_idle();
      $display("dedup workload DEDUP=%0d HYP=%0d: walks %0d (walk-start events), leaf PTE reads %0d, PTE reads %0d, merges %0d, allocations %0d",
               dedup, hyp, st.events[EV_WALK], st.leaf_reads, st.ar_reads, st.events[EV_MERGE], st.events[EV_ALLOC]);
    endtask
