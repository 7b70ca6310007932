// Fence, fill and slot ordering tests, included in vt_test

    // counters
    function longint unsigned walks_seen();
      return st.events[EV_WALK];
    endfunction

    task wait_sweep(longint unsigned since, int unsigned limit = 20000);
      longint unsigned start;
      start = st.cycle;
      while (st.events[EV_SWEEP] == since && st.cycle < start + limit) #10;
      check(st.events[EV_SWEEP] != since, "no sweep pass finished");
    endtask

    // Wait until the testbench cycle count reaches at, so that something
    // pushed now is presented in cycle at + 2.
    task wait_until(longint unsigned at);
      while (st.cycle < at) #10;
    endtask

    // Send a fence so that it is presented in cycle at, and wait for its ack
    task fence_at(vt_fence_t f, longint unsigned at);
      wait_until(at - 2);
      fence_now(f);
    endtask

    // One access, answered OK from the hit lane with no walk
    task expect_hit(int port, vt_context_t ctx, bit [VPN_W-1:0] vpn, bit [PPN_W-1:0] ppn,
                    bit [SIZE_W-1:0] size, string what);
      vt_l1_answer_t a;
      longint unsigned walks;
      walks = walks_seen();
      access(port, ctx, vpn, load_u(), a);
      expect_ok(a, ppn, size, what);
      expect_lane(a, LANE_HIT, what);
      check(walks_seen() == walks, $sformatf("%s: the access walked", what));
    endtask

    // last R beat of the reads issued since a given log position
    function longint unsigned last_beat(int first);
      longint unsigned last;
      last = 0;
      for (int k = first; k < st.axi_log.size(); k++)
        if (st.axi_log[k].r_cycle > last) last = st.axi_log[k].r_cycle;
      return last;
    endfunction

    function bit read_logged(int first, bit [PA_W-1:0] addr);
      for (int k = first; k < st.axi_log.size(); k++)
        if (st.axi_log[k].addr[PA_W-1:3] == addr[PA_W-1:3]) return 1;
      return 0;
    endfunction

    function int reads_since(int first);
      return st.axi_log.size() - first;
    endfunction

    // host address of the PTE that a walk of vpn reads at one level
    function bit [PA_W-1:0] pte_host(vt_table_t t, bit [VPN_W-1:0] vpn, int level);
      return builder.table_host(t, builder.pte_addr(t, vpn, level));
    endfunction

    // A nested or single-stage context with its tables, for tests that need one
    // of each kind in every build
    typedef struct {
      vt_context_t ctx;
      vt_table_t s1;
      vt_table_t g;
      bit nested;
    } test_space_t;

    function test_space_t new_space(bit want_nested, bit [3:0] mode, bit [VMID_W-1:0] vmid,
                                    bit [ASID_W-1:0] asid, vt_table_t share_g = '0);
      test_space_t s;
      s.nested = want_nested && hyp != 0;
      if (s.nested) begin
        s.g = (share_g.mode != AMODE_BARE) ? share_g : builder.new_g(mode);
        s.s1 = builder.new_vs(mode, s.g);
        s.ctx = make_context(1, vmid, asid, s.s1, s.g);
      end else begin
        s.g = bare_table();
        s.s1 = builder.new_s1(mode);
        s.ctx = make_context(0, 0, asid, s.s1, bare_table());
      end
      return s;
    endfunction

    // Map one 4 KiB page to a new host frame. A nested space goes through a
    // guest page of its own, gpn_base plus the page's low bits.
    function bit [PPN_W-1:0] space_map(test_space_t s, bit [VPN_W-1:0] vpn, bit [VPN_W-1:0] gpn,
                                       bit [7:0] flags = F_URWX);
      bit [PPN_W-1:0] frame;
      frame = builder.alloc_host();
      if (s.nested) begin
        builder.map(s.g, gpn, frame, F_G_ALL);
        builder.map(s.s1, vpn, PPN_W'(gpn), flags);
      end else begin
        builder.map(s.s1, vpn, frame, flags);
      end
      return frame;
    endfunction

    function vt_fence_t space_fence(test_space_t s, bit use_addr, bit [VPN_W-1:0] vpn, bit use_asid);
      if (s.ctx.v) return make_fence(FT_HVVMA, use_addr, vpn, use_asid, s.ctx.asid, 1, s.ctx.vmid);
      return make_fence(FT_SFENCE, use_addr, vpn, use_asid, s.ctx.asid);
    endfunction

    // Exact address fences: the fenced page walks again and gets its new frame,
    // the context's other pages keep hitting
    task test_afence_exact();
      test_space_t sp[$];
      test_space_t mate;
      bit [PPN_W-1:0] frame[2][8];
      bit [PPN_W-1:0] mate_frame[8];
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      vt_l1_answer_t a;
      longint unsigned walks;
      int page;

      sp.push_back(new_space(0, AMODE_SV39, 0, 16'd1));
      if (hyp != 0) sp.push_back(new_space(1, AMODE_SV48, 14'd3, 16'd1));
      // an ASID of its own with identical translations, which a named-ASID fence does not cover
      mate = new_space(0, AMODE_SV39, 0, 16'd2);
      foreach (sp[s]) begin
        for (int k = 0; k < 8; k++) begin
          frame[s][k] = space_map(sp[s], 52'h2_0040 + VPN_W'(k), 52'h3_0000 + VPN_W'(k));
          if (s == 0) begin
            mate_frame[k] = frame[s][k];
            builder.map(mate.s1, 52'h2_0040 + VPN_W'(k), frame[s][k], F_URWX);
          end
        end
      end
      image.seal();
      start_block();

      foreach (sp[s]) begin
        for (int form = 0; form < 2; form++) begin
          for (int k = 0; k < 8; k++) begin
            access(k % 2, sp[s].ctx, 52'h2_0040 + VPN_W'(k), load_u(), a);
            if (s == 0) access(1 - k % 2, mate.ctx, 52'h2_0040 + VPN_W'(k), load_u(), a);
          end
          wait_cycles(50);

          page = 1 + form * 4 + s;
          vpn = 52'h2_0040 + VPN_W'(page);
          gpn = 52'h3_0100 + VPN_W'(form * 8 + page);
          frame[s][page] = space_map(sp[s], vpn, gpn);
          fence_now(space_fence(sp[s], 1, vpn, form == 0));

          walks = walks_seen();
          for (int k = 0; k < 8; k++) begin
            if (k == page) continue;
            access(k % 2, sp[s].ctx, 52'h2_0040 + VPN_W'(k), load_u(), a);
            expect_ok(a, frame[s][k], SIZE_4K, "other page after an address fence");
            expect_lane(a, LANE_HIT, $sformatf("page %0d after the address fence of page %0d", k, page));
            if (s == 0 && form == 0) begin
              access(1 - k % 2, mate.ctx, 52'h2_0040 + VPN_W'(k), load_u(), a);
              expect_lane(a, LANE_HIT, "ASID the fence did not name");
            end
          end
          check(walks_seen() == walks, $sformatf(
                "%s: %0d walks for pages it did not name", fence_text(space_fence(sp[s], 1, vpn, form == 0)),
                walks_seen() - walks));
          access(PORT_D, sp[s].ctx, vpn, load_u(), a);
          expect_ok(a, frame[s][page], SIZE_4K, "fenced page");
          expect_lane(a, LANE_WALK, "fenced page");
          wait_cycles(50);
        end
      end
    endtask

    function bit [VPN_W-1:0] big_base(int c);
      return (c < 2) ? 52'h800_0000 : 52'h1000_0000;
    endfunction

    // Splintered pages and an address fence: 2 MiB VS pages over 4 KiB G pages,
    // global or not, and 512 GiB leaves cached as 1 GiB pieces. After the
    // acknowledge every piece of every covered sharer gives the new frame.
    task test_afence_splinter();
      vt_table_t g;
      vt_table_t vs[4];
      vt_context_t vc[4];
      vt_table_t s48[4];
      vt_context_t sc[4];
      bit [PPN_W-1:0] old_frame[4];
      bit [PPN_W-1:0] new_frame[4];
      bit [PPN_W-1:0] big_old;
      bit [PPN_W-1:0] big_new;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] piece;
      vt_l1_answer_t a;

      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        for (int c = 0; c < 4; c++) begin
          vs[c] = builder.new_vs(AMODE_SV39, g);
          vc[c] = make_context(1, 14'd6, 16'(c + 1), vs[c], g);
        end
        // ASIDs 1 and 2: identical private pages; ASIDs 3 and 4: a global page
        for (int c = 0; c < 2; c++) builder.map(vs[c], 52'h800, 44'h1_0000, F_URWX, PG_2M);
        for (int c = 2; c < 4; c++) builder.map(vs[c], 52'ha00, 44'h2_0000, F_URWX | FLAG_G, PG_2M);
        for (int k = 0; k < 4; k++) begin
          old_frame[k] = builder.alloc_host();
          new_frame[k] = builder.alloc_host();
          builder.map(g, 52'h1_0000 + VPN_W'(k * 100), old_frame[k], F_G_ALL);
          builder.map(g, 52'h1_0200 + VPN_W'(k * 100), new_frame[k], F_G_ALL);
          builder.map(g, 52'h2_0000 + VPN_W'(k * 100), old_frame[k], F_G_ALL);
          builder.map(g, 52'h2_0200 + VPN_W'(k * 100), new_frame[k], F_G_ALL);
        end
      end
      // 512 GiB leaves: ASIDs 7 and 8 private and identical, 9 and 10 global,
      // in another region so that no private mapping meets the global one
      big_old = builder.alloc_host(PAGES_512G, PAGES_512G);
      big_new = builder.alloc_host(PAGES_512G, PAGES_512G);
      for (int c = 0; c < 4; c++) begin
        s48[c] = builder.new_s1(AMODE_SV48);
        sc[c] = make_context(0, 0, 16'(c + 7), s48[c], bare_table());
        builder.map(s48[c], big_base(c), big_old, (c < 2) ? F_URWX : (F_URWX | FLAG_G), PG_512G);
      end
      image.seal();
      start_block();

      if (hyp != 0) begin
        for (int c = 0; c < 4; c++)
          for (int k = 0; k < 4; k++) begin
            access((c + k) % 2, vc[c], ((c < 2) ? 52'h800 : 52'ha00) + VPN_W'(k * 100), load_u(), a);
            expect_ok(a, old_frame[k], SIZE_4K, "splintered piece before the change");
          end
        wait_cycles(50);

        // ASID 1 moves its page, and the fence names ASID 1 and one piece
        builder.map(vs[0], 52'h800, 44'h1_0200, F_URWX, PG_2M);
        fence_now(make_fence(FT_HVVMA, 1, 52'h800 + 52'd100, 1, 16'd1, 1, 14'd6));
        for (int k = 0; k < 4; k++) begin
          access(k % 2, vc[0], 52'h800 + VPN_W'(k * 100), load_u(), a);
          expect_ok(a, new_frame[k], SIZE_4K, $sformatf("ASID 1 piece %0d after the fence", k));
          access(1 - k % 2, vc[1], 52'h800 + VPN_W'(k * 100), load_u(), a);
          expect_ok(a, old_frame[k], SIZE_4K, $sformatf("ASID 2 piece %0d, not covered", k));
        end

        // the global page moves in both tables, and the fence names no ASID
        for (int c = 2; c < 4; c++) builder.map(vs[c], 52'ha00, 44'h2_0200, F_URWX | FLAG_G, PG_2M);
        fence_now(make_fence(FT_HVVMA, 1, 52'ha00 + 52'd200, 0, 0, 1, 14'd6));
        for (int c = 2; c < 4; c++)
          for (int k = 0; k < 4; k++) begin
            access((c + k) % 2, vc[c], 52'ha00 + VPN_W'(k * 100), load_u(), a);
            expect_ok(a, new_frame[k], SIZE_4K, $sformatf(
                      "global piece %0d of ASID %0d after the fence", k, c + 1));
          end
      end

      for (int c = 0; c < 4; c++)
        for (int k = 0; k < 4; k++) begin
          piece = (VPN_W'(k) << 18) + VPN_W'(k * 3 + 5);
          access((c + k) % 2, sc[c], big_base(c) + piece, load_u(), a);
          expect_ok(a, big_old + PPN_W'(piece), SIZE_1G, "1 GiB piece before the change");
        end
      wait_cycles(50);
      builder.map(s48[0], big_base(0), big_new, F_URWX, PG_512G);
      fence_now(make_fence(FT_SFENCE, 1, big_base(0) + (VPN_W'(2) << 18) + 52'd11, 1, 16'd7));
      for (int k = 0; k < 4; k++) begin
        piece = (VPN_W'(k) << 18) + VPN_W'(k * 3 + 5);
        access(k % 2, sc[0], big_base(0) + piece, load_u(), a);
        expect_ok(a, big_new + PPN_W'(piece), SIZE_1G, $sformatf("ASID 7 piece %0d after the fence", k));
        access(1 - k % 2, sc[1], big_base(1) + piece, load_u(), a);
        expect_ok(a, big_old + PPN_W'(piece), SIZE_1G, $sformatf("ASID 8 piece %0d, not covered", k));
      end
      for (int c = 2; c < 4; c++) builder.map(s48[c], big_base(c), big_new, F_URWX | FLAG_G, PG_512G);
      fence_now(make_fence(FT_SFENCE, 1, big_base(2) + (VPN_W'(1) << 18) + 52'd8));
      for (int c = 2; c < 4; c++)
        for (int k = 0; k < 4; k++) begin
          piece = (VPN_W'(k) << 18) + VPN_W'(k * 3 + 5);
          access((c + k) % 2, sc[c], big_base(c) + piece, load_u(), a);
          expect_ok(a, big_new + PPN_W'(piece), SIZE_1G, $sformatf(
                    "global 1 GiB piece %0d of ASID %0d after the fence", k, c + 7));
        end
    endtask

    // Global entries after sfence.vma x0, x0 (and hfence.vvma with no ASID),
    // also for an ASID that first appears after the fence
    task test_fence_global_tag();
      test_space_t sp[$];
      vt_context_t later;
      bit [PPN_W-1:0] frame;
      bit [VPN_W-1:0] vpn;
      vt_l1_answer_t a;
      int last;
      sp.push_back(new_space(0, AMODE_SV39, 0, 16'd1));
      if (hyp != 0) sp.push_back(new_space(1, AMODE_SV39, 14'd2, 16'd1));
      foreach (sp[s])
        for (int k = 0; k < 4; k++)
          void'(space_map(sp[s], 52'h4_0000 + VPN_W'(k), 52'h5_0000 + VPN_W'(k), F_URWX | FLAG_G));
      image.seal();
      start_block();
      last = 20;

      foreach (sp[s]) begin
        for (int round = 0; round < 4; round++) begin
          vpn = 52'h4_0000 + VPN_W'(round);
          for (int asid = 1; asid < 4; asid++) begin
            later = sp[s].ctx;
            later.asid = 16'(asid);
            for (int k = 0; k < 4; k++) access((asid + k) % 2, later, 52'h4_0000 + VPN_W'(k), load_u(), a);
          end
          wait_cycles(50);
          frame = space_map(sp[s], vpn, 52'h5_0100 + VPN_W'(round), F_URWX | FLAG_G);
          fence_now(space_fence(sp[s], round[0], vpn, 0));
          // an ASID never seen before, then the old ones
          later = sp[s].ctx;
          later.asid = 16'(last);
          last++;
          access(round % 2, later, vpn, load_u(), a);
          expect_ok(a, frame, SIZE_4K, $sformatf("new ASID after %s", fence_text(space_fence(sp[s], round[0], vpn, 0))));
          for (int asid = 1; asid < 4; asid++) begin
            later.asid = 16'(asid);
            access(asid % 2, later, vpn, load_u(), a);
            expect_ok(a, frame, SIZE_4K, $sformatf("ASID %0d after the global fence", asid));
          end
        end
      end
    endtask

    // Every fence type and form at random with six walks in flight
    task test_fence_walks_random();
      test_space_t sp[4];
      bit [VPN_W-1:0] vpn;
      bit [PPN_W-1:0] frame;
      vt_fence_t f;
      int next_page;
      int busy_fences;
      int rounds;
      int pick;
      longint unsigned start;
      for (int s = 0; s < 4; s++)
        sp[s] = new_space(s >= 2, AMODE_SV48, 14'(1 + s % 2), 16'(1 + s / 2 + s % 2));
      // each page in its own 2 MiB region, so every walk reads every level
      for (int s = 0; s < 4; s++)
        for (int p = 0; p < 512; p++)
          void'(space_map(sp[s], (VPN_W'(p) << 9) + 52'h1_0000_0003, 52'h8_0000 + VPN_W'(s * 512 + p)));
      image.seal();
      mem_configure(100, 120, 0, 0);
      st.busy_hint = 1;
      start_block();

      rounds = 60;
      next_page = 0;
      busy_fences = 0;
      for (int round = 0; round < rounds; round++) begin
        for (int k = 0; k < 6; k++) begin
          pick = $urandom_range(3);
          void'(send(k % 2, sp[pick].ctx, (VPN_W'(next_page % 512) << 9) + 52'h1_0000_0003, load_u()));
          next_page++;
        end
        start = st.cycle;
        while (st.mem_outstanding < 6 && st.cycle < start + 200) #10;
        wait_cycles($urandom_range(0, 150));
        if (st.mem_outstanding >= 5) busy_fences++;

        // sometimes a change that the fence covers
        pick = $urandom_range(3);
        vpn = (VPN_W'($urandom_range(511)) << 9) + 52'h1_0000_0003;
        if ($urandom_range(1)) begin
          frame = space_map(sp[pick], vpn, 52'h10_0000 + VPN_W'(round));
          f = fence_for(sp[pick].ctx, vpn, 0, $urandom_range(3));
        end else begin
          f = make_fence(FT_W'($urandom_range((hyp != 0) ? 2 : 0)), $urandom_range(1), vpn,
                         $urandom_range(1), sp[pick].ctx.asid, $urandom_range(1), 14'($urandom_range(1, 2)));
          if (f.kind == FT_HVVMA) f.vmid_valid = 1;
        end
        fence_now(f);
        if (round % 10 == 9) wait_idle();
      end
      wait_idle();
      $display("fences with five or six reads outstanding: %0d of %0d, max ack latency %0d",
               busy_fences, rounds, core.max_ack_latency);
      for (int k = 0; k <= 16; k++)
        if (core.ack_latency_count[k] != 0) $display("  ack after %0d cycles: %0d", k, core.ack_latency_count[k]);
      check(core.fences_done == rounds, $sformatf("%0d fences acknowledged of %0d", core.fences_done, rounds));
      check(busy_fences >= rounds / 2, $sformatf("only %0d fences met five or more walks", busy_fences));
    endtask

    // Two contexts map one address to different frames and miss together
    task test_alias_concurrent();
      test_space_t sp[4];
      bit [PPN_W-1:0] frame[4][2];
      bit [PPN_W-1:0] big[2];
      int tags[4];
      vt_l1_answer_t a;
      // V=0 pair, then a nested pair in two VMs (same guest-physical layout)
      for (int s = 0; s < 4; s++) sp[s] = new_space(s >= 2, AMODE_SV39, 14'(s - 1), 16'(s % 2 + 1));
      for (int s = 0; s < 4; s++) begin
        frame[s][0] = space_map(sp[s], 52'h300, 52'h600);
        // a 2 MiB leaf at one address, different frames
        big[s % 2] = builder.alloc_host(PAGES_2M, PAGES_2M);
        if (sp[s].nested) begin
          builder.map(sp[s].s1, 52'h1000, 44'h2000, F_URWX, PG_2M);
          builder.map(sp[s].g, 52'h2000, big[s % 2], F_G_ALL, PG_2M);
        end else begin
          builder.map(sp[s].s1, 52'h1000, big[s % 2], F_URWX, PG_2M);
        end
        frame[s][1] = big[s % 2] + 44'h7;
      end
      image.seal();
      mem_configure(60, 60, 0, 0);
      for (int gap = 0; gap < 4; gap++) begin
        start_block();
        for (int pair = 0; pair < 2; pair++) begin
          for (int page = 0; page < 2; page++) begin
            tags[0] = send(PORT_I, sp[pair * 2].ctx, page ? 52'h1007 : 52'h300, load_u());
            wait_cycles(gap);
            tags[1] = send(PORT_D, sp[pair * 2 + 1].ctx, page ? 52'h1007 : 52'h300, load_u());
            wait_idle();
            expect_ok(answer(PORT_I, tags[0]), frame[pair * 2][page], page ? SIZE_2M : SIZE_4K, "first alias");
            expect_ok(answer(PORT_D, tags[1]), frame[pair * 2 + 1][page], page ? SIZE_2M : SIZE_4K, "second alias");
            wait_cycles(40);
            for (int s = 0; s < 2; s++)
              expect_hit(s, sp[pair * 2 + s].ctx, page ? 52'h1007 : 52'h300, frame[pair * 2 + s][page],
                         page ? SIZE_2M : SIZE_4K, $sformatf("alias %0d after both fills, gap %0d", s, gap));
          end
        end
      end
    endtask

    // A 2 MiB mapping and a 4 KiB mapping of the same frame, walked together
    task test_super_4k_concurrent();
      test_space_t wide;
      test_space_t narrow;
      test_space_t nested_narrow;
      bit [PPN_W-1:0] frame;
      int t[3];
      wide = new_space(0, AMODE_SV39, 0, 16'd1);
      narrow = new_space(0, AMODE_SV39, 0, 16'd2);
      nested_narrow = new_space(1, AMODE_SV39, 14'd5, 16'd1);
      frame = builder.alloc_host(PAGES_2M, PAGES_2M);
      builder.map(wide.s1, 52'h400, frame, F_URWX, PG_2M);
      builder.map(narrow.s1, 52'h405, frame + 44'h5, F_URWX);
      if (nested_narrow.nested) begin
        // 4 KiB VS page over a 2 MiB G page of the same frame
        builder.map(nested_narrow.s1, 52'h405, 44'h4_0005, F_URWX);
        builder.map(nested_narrow.g, 52'h4_0000, frame, F_G_ALL, PG_2M);
      end else begin
        builder.map(nested_narrow.s1, 52'h405, frame + 44'h5, F_URWX);
      end
      image.seal();
      mem_configure(50, 50, 0, 0);
      for (int gap = 0; gap < 4; gap++) begin
        start_block();
        t[0] = send(PORT_I, wide.ctx, 52'h405, load_u());
        wait_cycles(gap);
        t[1] = send(PORT_D, narrow.ctx, 52'h405, load_u());
        t[2] = send(PORT_I, nested_narrow.ctx, 52'h405, load_u());
        wait_idle();
        expect_ok(answer(PORT_I, t[0]), frame + 44'h5, SIZE_2M, "2 MiB mapping");
        expect_ok(answer(PORT_D, t[1]), frame + 44'h5, SIZE_4K, "4 KiB mapping of the same frame");
        expect_ok(answer(PORT_I, t[2]), frame + 44'h5, SIZE_4K, "4 KiB page over a 2 MiB page");
        wait_cycles(40);
        expect_hit(gap % 2, wide.ctx, 52'h405, frame + 44'h5, SIZE_2M, "2 MiB mapping again");
        expect_hit(1 - gap % 2, wide.ctx, 52'h406, frame + 44'h6, SIZE_2M, "2 MiB mapping, next page");
        expect_hit(gap % 2, narrow.ctx, 52'h405, frame + 44'h5, SIZE_4K, "4 KiB mapping again");
        expect_hit(1 - gap % 2, nested_narrow.ctx, 52'h405, frame + 44'h5, SIZE_4K, "4 KiB over 2 MiB again");
      end
    endtask

    // A fence retires a slot around a lookup of it or while its walk is in
    // flight, the sweep frees the slot, and another context takes it
    task test_retire_walk_in_flight();
      test_space_t first;
      test_space_t second;
      bit [PPN_W-1:0] f1[2];
      bit [PPN_W-1:0] f2[2];
      vt_fence_t f;
      vt_l1_answer_t a;
      int t1;
      int t2[2];
      int offsets[$];
      int forms;
      int taken;
      longint unsigned sweeps;
      first = new_space(1, AMODE_SV48, 14'd1, 16'd1);
      second = new_space(1, AMODE_SV48, 14'd1, 16'd2, first.g);
      for (int k = 0; k < 2; k++) begin
        f1[k] = space_map(first, 52'h7_0000_0000 + VPN_W'(k), 52'h1_0000 + VPN_W'(k));
        f2[k] = space_map(second, 52'h7_0000_0000 + VPN_W'(k), 52'h2_0000 + VPN_W'(k));
      end
      image.seal();
      st.busy_hint = 1;
      mem_configure(120, 120, 0, 0);
      // fence presentation relative to the request's, then two in the middle of the walk
      offsets = '{-2, -1, 0, 1, 2, 3, 4, 5, 6, 40, 400};
      forms = (hyp != 0) ? 3 : 2;
      taken = 0;

      foreach (offsets[i]) begin
        // fences with no address, which retire the slot
        if (forms == 3 && i % 3 == 2) f = make_fence(FT_HGVMA, 0, 0, 0, 0, 1, 14'd1);
        else f = space_fence(first, 0, 0, i % 3 == 0);
        start_block();
        sweeps = st.events[EV_SWEEP];
        if (offsets[i] < 0) begin
          core.requests.push_back(f);
          wait_cycles(-offsets[i]);
          t1 = send(PORT_D, first.ctx, 52'h7_0000_0000, load_u());
        end else begin
          t1 = send(PORT_D, first.ctx, 52'h7_0000_0000, load_u());
          wait_cycles(offsets[i]);
          core.requests.push_back(f);
        end
        while (core.requests.size() != 0 || core.in_progress()) #10;
        wait_accepted(PORT_D, t1);
        // a fence ahead of the first lookup finds no slot to retire
        if (offsets[i] >= 0) wait_sweep(sweeps);

        // the slot is free again; the second context takes it
        for (int k = 0; k < 2; k++) t2[k] = send(PORT_I, second.ctx, 52'h7_0000_0000 + VPN_W'(k), load_u());
        wait_accepted(PORT_I, t2[1]);
        if (!l1[1].is_done(t1)) taken++;
        wait_idle();
        a = answer(PORT_D, t1);
        if (offsets[i] >= 40)
          check(a.dropped || a.retries >= 1, $sformatf("%s: the waiting request was not answered RETRY",
                                                       fence_text(f)));
        expect_ok(a, f1[0], SIZE_4K, "retired context after the reissue");
        for (int k = 0; k < 2; k++)
          expect_ok(answer(PORT_I, t2[k]), f2[k], SIZE_4K, $sformatf(
                    "new owner of the slot, page %0d, fence %0d cycles from the request", k, offsets[i]));
        wait_cycles(50);
        for (int k = 0; k < 2; k++) begin
          access(k, second.ctx, 52'h7_0000_0000 + VPN_W'(k), load_u(), a);
          expect_ok(a, f2[k], SIZE_4K, "new owner, repeat");
          access(1 - k, first.ctx, 52'h7_0000_0000 + VPN_W'(k), load_u(), a);
          expect_ok(a, f1[k], SIZE_4K, "retired context, repeat");
        end
      end
      $display("slot taken by the second context before the first request ended: %0d of %0d", taken,
               offsets.size());
    endtask

    // A fence presented in each cycle of a window around the last R beat of a
    // walk whose leaf changed after it was read
    task test_fence_around_miss();
      test_space_t sp;
      bit [PPN_W-1:0] frame;
      bit [PPN_W-1:0] next_frame;
      bit [VPN_W-1:0] vpn;
      bit [PA_W-1:0] leaf;
      vt_l1_answer_t a;
      longint unsigned accepted;
      longint unsigned rel;
      longint unsigned beat;
      int first;
      int t;
      int lo;
      int seen[int];
      sp = new_space(1, AMODE_SV39, 14'd2, 16'd1);
      vpn = 52'h123;
      frame = space_map(sp, vpn, 52'h4000);
      image.seal();
      mem_configure(40, 40, 0, 0);

      // calibrate the last beat from acceptance on a cold walk
      start_block();
      first = st.axi_log.size();
      t = send(PORT_D, sp.ctx, vpn, load_u());
      wait_done(PORT_D, t);
      rel = last_beat(first) - l1[1].accepted_at[t];
      // with a first stage alone the leaf is the last read, so the change
      // can only follow the beat
      lo = sp.nested ? -6 : 1;

      for (int form = 0; form < 2; form++) begin
        for (int offset = lo; offset <= 8; offset++) begin
          start_block();
          first = st.axi_log.size();
          leaf = pte_host(sp.s1, vpn, 0);
          t = send(PORT_D, sp.ctx, vpn, load_u());
          wait_accepted(PORT_D, t);
          accepted = l1[1].accepted_at[t];
          while (!read_logged(first, leaf) && st.cycle < accepted + rel + 20) #10;
          if (sp.nested) wait_until(accepted + rel + longint'(offset) - 8);
          else while (last_beat(first) < accepted + rel) #10;
          next_frame = space_map(sp, vpn, 52'h4100 + VPN_W'(form * 64 + offset + 8));
          fence_at(space_fence(sp, form == 0, vpn, form == 0), accepted + rel + longint'(offset));
          beat = last_beat(first);
          seen[int'(longint'(core.present_cycle) - longint'(beat))] = 1;
          for (int k = 0; k < 2; k++) begin
            access(k, sp.ctx, vpn, load_u(), a);
            expect_ok(a, next_frame, SIZE_4K, $sformatf("after a fence %0d cycles from the last beat",
                      longint'(core.present_cycle) - longint'(beat)));
          end
          wait_idle();
          frame = next_frame;
        end
      end
      $write("fence offsets from the last R beat:");
      foreach (seen[k]) $write(" %0d", k);
      $display("");
    endtask

    // Two walks fill one set in adjacent cycles
    task test_fill_same_set();
      test_space_t sp[2];
      bit [PPN_W-1:0] shared;
      bit [PPN_W-1:0] frame[2][3];
      bit [VPN_W-1:0] vpn[2][3];
      int t[2];
      for (int s = 0; s < 2; s++) sp[s] = new_space(0, AMODE_SV39, 0, 16'(s + 1));
      // kind 0 identical, kind 1 one page and two frames, kind 2 two pages of one set
      shared = builder.alloc_host();
      for (int s = 0; s < 2; s++) begin
        vpn[s][0] = 52'h1_0005;
        vpn[s][1] = 52'h1_0105;
        vpn[s][2] = 52'h2_0005 + VPN_W'(s) * 52'h1_0000;
        builder.map(sp[s].s1, vpn[s][0], shared, F_URWX);
        frame[s][0] = shared;
        frame[s][1] = space_map(sp[s], vpn[s][1], 0);
        frame[s][2] = space_map(sp[s], vpn[s][2], 0);
      end
      image.seal();
      mem_configure(60, 60, 0, 0);
      for (int gap = 0; gap < 4; gap++) begin
        start_block();
        for (int kind = 0; kind < 3; kind++) begin
          t[0] = send(PORT_I, sp[0].ctx, vpn[0][kind], load_u());
          wait_cycles(gap);
          t[1] = send(PORT_D, sp[1].ctx, vpn[1][kind], load_u());
          wait_idle();
          for (int s = 0; s < 2; s++)
            expect_ok(answer(s, t[s]), frame[s][kind], SIZE_4K, $sformatf("fill %0d of kind %0d", s, kind));
        end
        wait_cycles(40);
        for (int kind = 0; kind < 3; kind++)
          for (int s = 0; s < 2; s++)
            expect_hit((s + kind) % 2, sp[s].ctx, vpn[s][kind], frame[s][kind], SIZE_4K,
                       $sformatf("context %0d, kind %0d, gap %0d", s, kind, gap));
      end
    endtask

    // A global page and a context of the same VMID whose first stage is Bare
    task test_global_bare_context();
      vt_table_t g;
      vt_table_t vs;
      vt_table_t none;
      vt_context_t paged;
      vt_context_t bare;
      bit [PPN_W-1:0] fpaged[4];
      bit [PPN_W-1:0] fbare[4];
      vt_l1_answer_t a;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      none = '0;
      g = builder.new_g(AMODE_SV39);
      vs = builder.new_vs(AMODE_SV39, g);
      paged = make_context(1, 14'd5, 16'd1, vs, g);
      bare = make_context(1, 14'd5, 16'd1, none, g);
      for (int k = 0; k < 4; k++) begin
        fpaged[k] = builder.alloc_host();
        fbare[k] = builder.alloc_host();
        builder.map(vs, 52'h40 + VPN_W'(k), 44'h900 + PPN_W'(k), F_URWX | FLAG_G);
        builder.map(g, 52'h900 + VPN_W'(k), fpaged[k], F_G_ALL);
        builder.map(g, 52'h40 + VPN_W'(k), fbare[k], F_G_ALL);
      end
      image.seal();
      for (int order = 0; order < 3; order++) begin
        start_block();
        // order 0: the Bare context is LIVE first; 1: it comes after the fill; 2: together
        if (order == 0) begin
          access(PORT_I, bare, 52'h50, load_u(), a);
          check(a.rsp.status == ST_PF || a.rsp.status == ST_GPF || a.dropped, "unmapped guest page");
        end
        for (int k = 0; k < 4; k++) begin
          if (order == 2) void'(send(PORT_I, bare, 52'h40 + VPN_W'(k), load_u()));
          access(PORT_D, paged, 52'h40 + VPN_W'(k), load_u(), a);
          expect_ok(a, fpaged[k], SIZE_4K, "global page of the paged context");
        end
        wait_idle();
        wait_cycles(50);
        for (int k = 0; k < 4; k++) begin
          access(k % 2, bare, 52'h40 + VPN_W'(k), load_u(), a);
          expect_ok(a, fbare[k], SIZE_4K, $sformatf("Bare first stage, order %0d", order));
          access(1 - k % 2, paged, 52'h40 + VPN_W'(k), load_u(), a);
          expect_ok(a, fpaged[k], SIZE_4K, "paged context again");
        end
      end
    endtask

    // A matching miss on each cycle around the end of a walk, with a second
    // waiter that needs a different permission answer
    task test_miss_around_finish();
      test_space_t sp[2];
      bit [PPN_W-1:0] frame[2];
      vt_l1_answer_t a;
      int t[3];
      longint unsigned walk_time;
      sp[0] = new_space(0, AMODE_SV39, 0, 16'd1);
      sp[1] = new_space(1, AMODE_SV39, 14'd1, 16'd1);
      for (int s = 0; s < 2; s++) frame[s] = space_map(sp[s], 52'h321, 52'h777, F_UR);
      image.seal();
      mem_configure(50, 50, 0, 0);
      for (int s = 0; s < 2; s++) begin
        if (s == 1 && !sp[1].nested) break;
        start_block();
        access(PORT_D, sp[s].ctx, 52'h321, load_u(), a);
        walk_time = a.cycle - l1[1].accepted_at[next_tag-1];
        for (int offset = -10; offset <= 16; offset++) begin
          start_block();
          t[0] = send(PORT_D, sp[s].ctx, 52'h321, load_u());
          wait_accepted(PORT_D, t[0]);
          wait_cycles(int'(walk_time) + offset - 1);
          t[1] = send(PORT_I, sp[s].ctx, 52'h321, load_u());
          t[2] = send(PORT_D, sp[s].ctx, 52'h321, store_u());
          wait_idle();
          expect_ok(answer(PORT_D, t[0]), frame[s], SIZE_4K, "walking request");
          expect_ok(answer(PORT_I, t[1]), frame[s], SIZE_4K, $sformatf("load %0d cycles from the walk's end", offset));
          expect_status(answer(PORT_D, t[2]), ST_PF, $sformatf("store %0d cycles from the walk's end", offset));
        end
      end
    endtask

    // Superpage fills of two slots within one superpage, back to back
    task test_superpage_back_to_back();
      test_space_t sp[2];
      bit [PPN_W-1:0] f2m[1];
      bit [PPN_W-1:0] f1g[2];
      bit [VPN_W-1:0] base[2];
      int t[2];
      for (int s = 0; s < 2; s++) sp[s] = new_space(0, AMODE_SV39, 0, 16'(s + 1));
      f2m[0] = builder.alloc_host(PAGES_2M, PAGES_2M);
      f1g[0] = builder.alloc_host(PAGES_1G, PAGES_1G);
      f1g[1] = builder.alloc_host(PAGES_1G, PAGES_1G);
      base[0] = 52'h600;
      base[1] = 52'h4_0000;
      // 2 MiB identical in both, 1 GiB with different frames
      for (int s = 0; s < 2; s++) begin
        builder.map(sp[s].s1, base[0], f2m[0], F_URWX, PG_2M);
        builder.map(sp[s].s1, base[1], f1g[s], F_URWX, PG_1G);
      end
      image.seal();
      mem_configure(60, 60, 0, 0);
      for (int gap = 0; gap < 5; gap++) begin
        start_block();
        for (int size = 0; size < 2; size++) begin
          t[0] = send(PORT_I, sp[0].ctx, base[size] + 52'd1, load_u());
          wait_cycles(gap);
          t[1] = send(PORT_D, sp[1].ctx, base[size] + 52'd2, load_u());
          wait_idle();
          expect_ok(answer(PORT_I, t[0]), ((size == 0) ? f2m[0] : f1g[0]) + 44'd1, size ? SIZE_1G : SIZE_2M, "first fill");
          expect_ok(answer(PORT_D, t[1]), ((size == 0) ? f2m[0] : f1g[1]) + 44'd2, size ? SIZE_1G : SIZE_2M, "second fill");
          wait_cycles(40);
          for (int k = 0; k < 6; k++)
            for (int s = 0; s < 2; s++)
              expect_hit((s + k) % 2, sp[s].ctx, base[size] + VPN_W'(k * 61), ((size == 0) ? f2m[0] :
                         f1g[s]) + PPN_W'(k * 61), size ? SIZE_1G : SIZE_2M,
                         $sformatf("slot %0d page %0d after fills %0d cycles apart", s, k * 61, gap));
        end
      end
    endtask

    // Slot exhaustion: back-to-back requests of new contexts take one slot each,
    // and no more older contexts lose their slots than there are new ones
    task test_slot_exhaustion();
      vt_table_t s1;
      vt_context_t old_ctx[14];
      vt_context_t fresh;
      bit [PPN_W-1:0] frame[8];
      bit [PPN_W-1:0] own[14];
      vt_l1_answer_t a;
      longint unsigned walks;
      int news[3];
      int lost;
      int early;
      int tags[$];
      int ports[$];
      int pages[$];
      s1 = builder.new_s1(AMODE_SV39);
      for (int k = 0; k < 8; k++) begin
        frame[k] = builder.alloc_host();
        builder.map(s1, 52'h500 + VPN_W'(k), frame[k], F_URWX);
      end
      // each older context on a page of its own, so that no set overflows
      for (int c = 0; c < 14; c++) begin
        old_ctx[c] = make_context(0, 0, 16'(c + 1), s1, bare_table());
        own[c] = builder.alloc_host();
        builder.map(s1, 52'h600 + VPN_W'(c), own[c], F_URWX);
      end
      image.seal();
      st.busy_hint = 1;
      news = '{1, 2, 4};

      foreach (news[round]) begin
        start_block();
        // 14 contexts one at a time, then again in the same order
        for (int c = 0; c < 14; c++) access(c % 2, old_ctx[c], 52'h600 + VPN_W'(c), load_u(), a);
        wait_cycles(3000);
        early = 0;
        for (int c = 0; c < 14; c++) begin
          walks = walks_seen();
          access(c % 2, old_ctx[c], 52'h600 + VPN_W'(c), load_u(), a);
          if (walks_seen() != walks) early++;
        end

        // new contexts, four requests each, back to back on both ports
        tags.delete();
        ports.delete();
        pages.delete();
        walks = walks_seen();
        for (int n = 0; n < news[round]; n++) begin
          fresh = make_context(0, 0, 16'(100 + n), s1, bare_table());
          for (int k = 0; k < 4; k++) begin
            ports.push_back(k % 2);
            pages.push_back(k + 1);
            tags.push_back(send(k % 2, fresh, 52'h500 + VPN_W'(k + 1), load_u()));
          end
        end
        wait_idle();
        foreach (tags[k]) expect_ok(answer(ports[k], tags[k]), frame[pages[k]], SIZE_4K, "new context");
        check(walks_seen() - walks <= 4 * news[round], $sformatf(
              "%0d new contexts with four pages each took %0d walks", news[round], walks_seen() - walks));
        wait_cycles(3000);
        for (int n = 0; n < news[round]; n++) begin
          fresh = make_context(0, 0, 16'(100 + n), s1, bare_table());
          for (int k = 0; k < 4; k++)
            expect_hit(k % 2, fresh, 52'h500 + VPN_W'(k + 1), frame[k + 1], SIZE_4K,
                       "new context again, in one slot");
        end

        // newest first, so that these checks do not change who holds a slot
        lost = 0;
        for (int c = 13; c >= 0; c--) begin
          walks = walks_seen();
          access(c % 2, old_ctx[c], 52'h600 + VPN_W'(c), load_u(), a);
          expect_ok(a, own[c], SIZE_4K, "older context");
          if (walks_seen() != walks) lost++;
        end
        $display("%0d new contexts: %0d of 14 older contexts lost their slots (%0d before), %0d sweep passes",
                 news[round], lost, early, st.events[EV_SWEEP]);
        check(lost <= news[round], $sformatf("%0d new contexts made %0d older contexts lose their slots",
                                             news[round], lost));
      end
    endtask

    // Hit latency with both ports presenting every cycle during sweeps, fills and
    // address fences, then isolated hits. With active_fences the fences follow
    // changes of the pages in use.
    task busy_hits(bit active_fences);
      test_space_t hot[2];
      test_space_t cold;
      vt_context_t churn;
      vt_l1_req_t list[$];
      bit [VPN_W-1:0] vpn;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned sweeps;
      longint unsigned fills;
      int fences;
      int slow;
      hot[0] = new_space(0, AMODE_SV39, 0, 16'd1);
      hot[1] = new_space(1, AMODE_SV39, 14'd1, 16'd1);
      cold = new_space(0, AMODE_SV48, 0, 16'd2);
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 16; k++) void'(space_map(hot[s], 52'h6000 + VPN_W'(k), 52'h6000 + VPN_W'(k)));
      for (int k = 0; k < 64; k++) void'(space_map(cold, 52'h9_0000 + VPN_W'(k * 3), 0));
      image.seal();
      st.busy_hint = 1;
      mem_configure(40, 80, 0, 0);
      start_block();
      for (int s = 0; s < 2; s++) for (int k = 0; k < 16; k++) void'(send(k % 2, hot[s].ctx, 52'h6000 + VPN_W'(k), load_u()));
      wait_idle();

      // mostly hits, some misses that fill, and contexts that churn the slots
      for (int s = 0; s < 2; s++)
        for (int copy = 0; copy < 8; copy++)
          for (int k = 0; k < 16; k++) list.push_back(make_req(hot[s].ctx, 52'h6000 + VPN_W'(k), load_u()));
      for (int k = 0; k < 64; k++) list.push_back(make_req(cold.ctx, 52'h9_0000 + VPN_W'(k * 3), load_u()));
      // ten more ASIDs keep the contexts in use at 13, so no slot is evicted
      for (int k = 0; k < 10; k++) begin
        churn = hot[0].ctx;
        churn.asid = 16'(200 + k);
        list.push_back(make_req(churn, 52'h6000 + VPN_W'(k), load_u()));
      end
      l1[0].set_targets(list);
      l1[1].set_targets(list);
      l1[0].issue_pct = 100;
      l1[1].issue_pct = 100;
      l1[0].add_random(3000);
      l1[1].add_random(3000);
      sweeps = st.events[EV_SWEEP];
      fills = st.events[EV_ALLOC] + st.events[EV_MERGE];
      fences = 0;
      while (random_running()) begin
        wait_cycles(active_fences ? $urandom_range(1, 1200) : $urandom_range(1, 200));
        vpn = 52'h6000 + VPN_W'($urandom_range(15));
        if (fences % 3 == 2) begin
          // a fence with no address retires a slot, and a sweep follows
          churn = hot[0].ctx;
          churn.asid = 16'(200 + $urandom_range(9));
          fence_now(make_fence(FT_SFENCE, 0, 0, 1, churn.asid));
        end else if (active_fences) begin
          frame = space_map(hot[fences % 2], vpn, 52'h7000 + VPN_W'(fences));
          fence_now(space_fence(hot[fences % 2], $urandom_range(3) != 0, vpn, $urandom_range(1)));
        end else begin
          fence_now(space_fence(hot[fences % 2], 1, vpn, 1));
        end
        fences++;
      end
      wait_idle();
      slow = l1[0].hit_latency_count[4] + l1[0].hit_latency_count[5] + l1[1].hit_latency_count[4] +
          l1[1].hit_latency_count[5];
      $display("busy phase: %0d sweep passes, %0d fills, %0d fences, %0d hits at 4 or 5 cycles",
               st.events[EV_SWEEP] - sweeps, st.events[EV_ALLOC] + st.events[EV_MERGE] - fills, fences, slow);
      check(st.events[EV_SWEEP] != sweeps, "no sweep ran in the busy phase");
      check(st.events[EV_ALLOC] + st.events[EV_MERGE] != fills, "no fill in the busy phase");
      check(fences > 10, "too few fences in the busy phase");

      // isolated hits, once no fence has run for a while
      st.busy_hint = 0;
      l1[0].stop_random();
      l1[1].stop_random();
      wait_cycles(8100);
      for (int k = 0; k < 64; k++) begin
        access(k % 2, hot[(k / 16) % 2].ctx, 52'h6000 + VPN_W'(k % 16), load_u(), a);
        wait_cycles(20);
      end
      check(l1[0].strict_checked + l1[1].strict_checked >= 32,
            $sformatf("only %0d isolated hits were timed", l1[0].strict_checked + l1[1].strict_checked));
    endtask

    task test_hit_latency_busy();
      busy_hits(0);
    endtask
