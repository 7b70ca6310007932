// Merges, contexts, slots and fences, included in vt_test

    // Requests with different access types on one page, presented together so
    // that they share a walk, each with its own permission check
    task test_merge_access();
      vt_table_t s1;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t c0;
      vt_context_t c1;
      bit [PPN_W-1:0] frame0;
      bit [PPN_W-1:0] frame1;
      int ti[$];
      int td[$];
      vt_attr_t sup;
      s1 = builder.new_s1(AMODE_SV39);
      c0 = make_context(0, 0, 16'd1, s1, bare_table());
      frame0 = builder.alloc_host();
      builder.map(s1, 52'h77, frame0, F_UR);
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        c1 = make_context(1, 14'd1, 16'd1, vs, g);
        frame1 = builder.alloc_host();
        builder.map(vs, 52'h77, 44'h400, F_URWX);
        builder.map(g, 52'h400, frame1, F_G_R);
      end
      image.seal();
      start_block();

      for (int round = 0; round < 2; round++) begin
        ti.delete();
        td.delete();
        sup = make_attr(ACC_LOAD, 1, 0);
        ti.push_back(send(PORT_I, c0, 52'h77, fetch_u()));
        td.push_back(send(PORT_D, c0, 52'h77, load_u()));
        td.push_back(send(PORT_D, c0, 52'h77, store_u()));
        ti.push_back(send(PORT_I, c0, 52'h77, sup));
        sup.sum = 1;
        td.push_back(send(PORT_D, c0, 52'h77, sup));
        ti.push_back(send(PORT_I, c0, 52'h77, load_u()));
        wait_idle();
        expect_status(answer(PORT_I, ti[0]), ST_PF, "merged fetch of a read-only page");
        expect_ok(answer(PORT_D, td[0]), frame0, SIZE_4K, "merged load");
        expect_status(answer(PORT_D, td[1]), ST_PF, "merged store to a read-only page");
        expect_status(answer(PORT_I, ti[1]), ST_PF, "merged S-mode load of a U page, SUM clear");
        expect_ok(answer(PORT_D, td[2]), frame0, SIZE_4K, "merged S-mode load with SUM");
        expect_ok(answer(PORT_I, ti[2]), frame0, SIZE_4K, "merged load, other port");

        if (hyp != 0) begin
          ti.delete();
          td.delete();
          td.push_back(send(PORT_D, c1, 52'h77, store_u()));
          ti.push_back(send(PORT_I, c1, 52'h77, load_u()));
          ti.push_back(send(PORT_I, c1, 52'h77, fetch_u()));
          td.push_back(send(PORT_D, c1, 52'h77, load_u()));
          wait_idle();
          expect_gpf(answer(PORT_D, td[0]), {52'h400, 12'd0}, 0, "merged store, G read-only");
          expect_ok(answer(PORT_I, ti[0]), frame1, SIZE_4K, "merged nested load");
          expect_gpf(answer(PORT_I, ti[1]), {52'h400, 12'd0}, 0, "merged fetch, G not executable");
          expect_ok(answer(PORT_D, td[1]), frame1, SIZE_4K, "merged nested load, other port");
        end
      end
    endtask

    // Two contexts map one address to different frames
    task test_ctx_alias();
      vt_table_t s1[2];
      vt_table_t g[2];
      vt_table_t vs[2];
      vt_context_t ctx[$];
      bit [PPN_W-1:0] frame[$];
      int tags[$];
      int ports[$];
      int which[$];
      for (int k = 0; k < 2; k++) begin
        s1[k] = builder.new_s1(AMODE_SV39);
        ctx.push_back(make_context(0, 0, 16'(k + 1), s1[k], bare_table()));
        frame.push_back(builder.alloc_host());
        builder.map(s1[k], 52'h300, frame[k], F_URWX);
      end
      if (hyp != 0) begin
        // two VMs with the same guest-physical layout
        for (int k = 0; k < 2; k++) begin
          g[k] = builder.new_g(AMODE_SV39);
          vs[k] = builder.new_vs(AMODE_SV39, g[k]);
          ctx.push_back(make_context(1, 14'(k + 1), 16'd1, vs[k], g[k]));
          frame.push_back(builder.alloc_host());
          builder.map(vs[k], 52'h300, 44'h300, F_URWX);
          builder.map(g[k], 52'h300, frame[k+2], F_G_ALL);
        end
        // and two ASIDs of one VM
        vs[0] = builder.new_vs(AMODE_SV39, g[0]);
        ctx.push_back(make_context(1, 14'd1, 16'd2, vs[0], g[0]));
        frame.push_back(builder.alloc_host());
        builder.map(vs[0], 52'h300, 44'h301, F_URWX);
        builder.map(g[0], 52'h301, frame[4], F_G_ALL);
      end
      image.seal();
      start_block();
      for (int round = 0; round < 6; round++) begin
        foreach (ctx[k]) begin
          ports.push_back((round + k) % 2);
          which.push_back(k);
          tags.push_back(send(ports[$], ctx[k], 52'h300, load_u()));
        end
        if (round % 2 == 1) wait_idle();
      end
      wait_idle();
      foreach (tags[k])
        expect_ok(answer(ports[k], tags[k]), frame[which[k]], SIZE_4K,
                  $sformatf("alias %s", ctx_text(ctx[which[k]])));
    endtask

    // A 2 MiB mapping and a 4 KiB mapping of the same frame
    task test_super_mix();
      vt_table_t a;
      vt_table_t b;
      vt_context_t ca;
      vt_context_t cb;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t r;
      a = builder.new_s1(AMODE_SV39);
      b = builder.new_s1(AMODE_SV39);
      ca = make_context(0, 0, 16'd1, a, bare_table());
      cb = make_context(0, 0, 16'd2, b, bare_table());
      frame = builder.alloc_host(PAGES_2M, PAGES_2M);
      builder.map(a, 52'h400, frame, F_URWX, PG_2M);
      builder.map(b, 52'h405, frame + 44'h5, F_URWX);
      image.seal();
      start_block();

      for (int round = 0; round < 3; round++) begin
        access(round % 2, ca, 52'h405, load_u(), r);
        expect_ok(r, frame + 44'h5, SIZE_2M, "2 MiB mapping");
        access(round % 2, cb, 52'h405, load_u(), r);
        expect_ok(r, frame + 44'h5, SIZE_4K, "4 KiB mapping of a page in it");
        access(1 - round % 2, ca, 52'h406, load_u(), r);
        expect_ok(r, frame + 44'h6, SIZE_2M, "2 MiB mapping, next page");
      end

      // same context: the 2 MiB leaf becomes a table with one 4 KiB page
      builder.unmap(a, 52'h400, PG_2M);
      builder.map(a, 52'h405, frame + 44'h5, F_URWX);
      for (int k = 0; k < 8; k++) void'(send(k % 2, ca, 52'h405, load_u()));
      wait_idle();
      fence_now(make_fence(FT_SFENCE, 1, 52'h405, 1, 16'd1));
      access(PORT_D, ca, 52'h405, load_u(), r);
      expect_ok(r, frame + 44'h5, SIZE_4K, "4 KiB page after the fence");
      access(PORT_I, ca, 52'h406, load_u(), r);
      expect_status(r, ST_PF, "unmapped page after the fence");
    endtask

    // 20 contexts in rotation over 16 slots, several back-to-back requests of
    // each new context
    task test_slot_exhaust();
      vt_table_t s1;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t ctx[$];
      bit [PPN_W-1:0] frame[$];
      int tags[$];
      int ports[$];
      int pages[$];
      int page;
      s1 = builder.new_s1(AMODE_SV39);
      for (int k = 0; k < 8; k++) begin
        frame.push_back(builder.alloc_host());
        builder.map(s1, 52'h500 + VPN_W'(k), frame[k], F_URWX);
      end
      for (int k = 0; k < 20; k++) ctx.push_back(make_context(0, 0, 16'(k + 1), s1, bare_table()));
      image.seal();
      st.busy_hint = 1;
      start_block();

      for (int round = 0; round < 4; round++) begin
        foreach (ctx[c]) begin
          for (int k = 0; k < 4; k++) begin
            page = (c + k + round) % 8;
            ports.push_back(k % 2);
            pages.push_back(page);
            tags.push_back(send(k % 2, ctx[c], 52'h500 + VPN_W'(page), load_u()));
          end
        end
        wait_idle();
      end
      foreach (tags[k]) expect_ok(answer(ports[k], tags[k]), frame[pages[k]], SIZE_4K, "rotation");

      // the same with V=1 contexts, two VMs
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        for (int k = 0; k < 8; k++) begin
          builder.map(g, 52'h900 + VPN_W'(k), frame[k], F_G_ALL);
          builder.map(vs, 52'h500 + VPN_W'(k), 44'h900 + PPN_W'(k), F_URWX);
        end
        ctx.delete();
        for (int k = 0; k < 20; k++) ctx.push_back(make_context(1, 14'(k % 2 + 1), 16'(k), vs, g));
        tags.delete();
        ports.delete();
        pages.delete();
        for (int round = 0; round < 3; round++) begin
          foreach (ctx[c]) begin
            for (int k = 0; k < 3; k++) begin
              page = (c * 3 + k) % 8;
              ports.push_back(k % 2);
              pages.push_back(page);
              tags.push_back(send(k % 2, ctx[c], 52'h500 + VPN_W'(page), load_u()));
            end
          end
        end
        wait_idle();
        foreach (tags[k])
          expect_ok(answer(ports[k], tags[k]), frame[pages[k]], SIZE_4K, "V=1 rotation");
      end
    endtask

    // Every fence type and form, each after a change that it covers
    task test_fence_forms();
      vt_table_t s0;
      vt_table_t s1;
      vt_table_t g0;
      vt_table_t g1;
      vt_table_t vs0;
      vt_table_t vs1;
      vt_table_t vs2;
      vt_context_t c[$];
      vt_table_t t[$];
      vt_fence_t f;
      vt_l1_answer_t r;
      bit [PPN_W-1:0] frame;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      int target;
      bit [PPN_W-1:0] vvma_frame[4];

      s0 = builder.new_s1(AMODE_SV39);
      s1 = builder.new_s1(AMODE_SV48);
      c.push_back(make_context(0, 0, 16'd1, s0, bare_table()));
      c.push_back(make_context(0, 0, 16'd2, s1, bare_table()));
      t.push_back(s0);
      t.push_back(s1);
      if (hyp != 0) begin
        g0 = builder.new_g(AMODE_SV39);
        g1 = builder.new_g(AMODE_SV48);
        vs0 = builder.new_vs(AMODE_SV39, g0);
        vs1 = builder.new_vs(AMODE_SV48, g0);
        vs2 = builder.new_vs(AMODE_SV39, g1);
        c.push_back(make_context(1, 14'd3, 16'd1, vs0, g0));
        c.push_back(make_context(1, 14'd3, 16'd2, vs1, g0));
        c.push_back(make_context(1, 14'd4, 16'd1, vs2, g1));
        t.push_back(vs0);
        t.push_back(vs1);
        t.push_back(vs2);
      end
      // 16 pages in every context, on guest pages from 0x800 up
      for (int k = 0; k < 16; k++) begin
        vpn = 52'h10 + VPN_W'(k);
        foreach (c[i]) begin
          if (c[i].v) begin
            gpn = 52'h800 + VPN_W'(i * 16 + k);
            builder.map(t[i], vpn, PPN_W'(gpn), F_URWX);
            builder.map((i == 4) ? g1 : g0, gpn, builder.alloc_host(), F_G_ALL);
          end else begin
            builder.map(t[i], vpn, builder.alloc_host(), F_URWX);
          end
        end
      end
      if (hyp != 0) begin
        for (int k = 0; k < 4; k++) begin
          vvma_frame[k] = builder.alloc_host();
          builder.map(g0, 52'h904 + VPN_W'(k), vvma_frame[k], F_G_ALL);
        end
      end
      image.seal();
      start_block();

      for (int form = 0; form < 12; form++) begin
        if (hyp == 0 && form >= 4) break;
        // forms 0 to 3 are sfence.vma, 4 to 7 hfence.vvma, 8 to 11 hfence.gvma, and
        // bits 0 and 1 add the address and the ASID or VMID
        target = (form < 4) ? 0 : 2;
        vpn = 52'h10 + VPN_W'(form);
        gpn = 52'h800 + VPN_W'(target * 16 + form);

        // cache everything
        foreach (c[i]) for (int k = 0; k < 16; k++) void'(send(k % 2, c[i], 52'h10 + VPN_W'(k), load_u()));
        wait_idle();

        frame = builder.alloc_host();
        if (form < 4) begin
          builder.map(t[0], vpn, frame, F_URWX);
          f = fence_for(c[0], vpn, 0, form % 4);
        end else if (form < 8) begin
          builder.map(t[2], vpn, 44'h900 + PPN_W'(form), F_URWX);
          frame = vvma_frame[form-4];
          f = fence_for(c[2], vpn, 0, form % 4);
        end else begin
          builder.map(g0, gpn, frame, F_G_ALL);
          f = fence_for(c[2], gpn, 1, form % 4);
        end
        fence_now(f);
        access(form % 2, c[target], vpn, load_u(), r);
        expect_ok(r, frame, SIZE_4K, $sformatf("after %s", fence_text(f)));
        foreach (c[i]) for (int k = 0; k < 16; k++) void'(send(k % 2, c[i], 52'h10 + VPN_W'(k), store_u()));
        wait_idle();
      end

      // HYP=0 acknowledges the hfence types with no effect
      if (hyp == 0) begin
        fence_now(make_fence(FT_HVVMA, 0, 0, 0, 0, 1, 14'd3));
        fence_now(make_fence(FT_HGVMA));
        fence_now(make_fence(FT_HGVMA, 1, 52'h12, 0, 0, 1, 14'd3));
      end
    endtask

    // A new satp for an ASID takes effect with no fence
    task test_ctx_switch();
      vt_table_t a;
      vt_table_t b;
      vt_context_t ca;
      vt_context_t cb;
      bit [PPN_W-1:0] fa[$];
      bit [PPN_W-1:0] fb[$];
      vt_l1_answer_t r;
      vt_l1_req_t list[$];
      a = builder.new_s1(AMODE_SV39);
      b = builder.new_s1(AMODE_SV39);
      for (int k = 0; k < 8; k++) begin
        fa.push_back(builder.alloc_host());
        fb.push_back(builder.alloc_host());
        builder.map(a, 52'h40 + VPN_W'(k), fa[k], F_URWX);
        builder.map(b, 52'h40 + VPN_W'(k), fb[k], F_URWX);
      end
      ca = make_context(0, 0, 16'd5, a, bare_table());
      cb = make_context(0, 0, 16'd5, b, bare_table());
      build_world();
      image.seal();
      start_block();
      for (int round = 0; round < 6; round++) begin
        for (int k = 0; k < 8; k++) begin
          access(k % 2, ca, 52'h40 + VPN_W'(k), load_u(), r);
          expect_ok(r, fa[k], SIZE_4K, "ASID 5 on table A");
        end
        for (int k = 0; k < 8; k++) begin
          access(k % 2, cb, 52'h40 + VPN_W'(k), load_u(), r);
          expect_ok(r, fb[k], SIZE_4K, "ASID 5 on table B");
        end
      end

      // random traffic, the context set changed every few hundred cycles
      st.busy_hint = 1;
      for (int phase = 0; phase < 12; phase++) begin
        list.delete();
        foreach (world_targets[k]) if ($urandom_range(2) == 0) list.push_back(world_targets[k]);
        if (list.size() == 0) list.push_back(world_targets[0]);
        l1[0].set_targets(list);
        l1[1].set_targets(list);
        l1[0].rand_attr = 1;
        l1[1].rand_attr = 1;
        l1[0].add_random(200);
        l1[1].add_random(200);
        wait_cycles(300);
      end
      wait_idle();
    endtask

    // A store to a shared page that is read-only in the G stage, from two VMs
    // with different guest-physical addresses
    task test_gstore_shared();
      vt_table_t g[2];
      vt_table_t vs[2];
      vt_context_t ctx[2];
      bit [PPN_W-1:0] frame;
      bit [VPN_W-1:0] gpn[2];
      vt_l1_answer_t r;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      frame = builder.alloc_host();
      gpn[0] = 52'h1234;
      gpn[1] = 52'h5678;
      for (int k = 0; k < 2; k++) begin
        g[k] = builder.new_g(AMODE_SV39);
        vs[k] = builder.new_vs(AMODE_SV39, g[k]);
        ctx[k] = make_context(1, 14'(k + 1), 16'd1, vs[k], g[k]);
        builder.map(vs[k], 52'h2_0000, PPN_W'(gpn[k]), F_URW);
        builder.map(g[k], gpn[k], frame, F_G_R);
      end
      image.seal();
      start_block();
      for (int round = 0; round < 3; round++) begin
        for (int k = 0; k < 2; k++) begin
          access(k, ctx[k], 52'h2_0000, load_u(), r);
          expect_ok(r, frame, SIZE_4K, "load of the shared page");
        end
        for (int k = 0; k < 2; k++) begin
          access(1 - k, ctx[k], 52'h2_0000, store_u(), r);
          expect_gpf(r, {gpn[k], 12'd0}, 0, $sformatf("store from VM %0d", k + 1));
          expect_lane(r, LANE_WALK, "store to a G read-only page");
        end
      end
    endtask

    // A global 2 MiB VS page over 4 KiB G pages is cached in pieces by two
    // ASIDs. An address fence on one piece must remove every piece.
    task test_splinter_fence();
      vt_table_t g;
      vt_table_t vs[2];
      vt_context_t ctx[2];
      bit [PPN_W-1:0] old_frame[4];
      bit [PPN_W-1:0] new_frame[4];
      vt_l1_answer_t a;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      g = builder.new_g(AMODE_SV39);
      for (int c = 0; c < 2; c++) begin
        vs[c] = builder.new_vs(AMODE_SV39, g);
        ctx[c] = make_context(1, 14'd4, 16'(c + 1), vs[c], g);
        builder.map(vs[c], 52'h800, 44'h1_0000, F_URWX | FLAG_G, PG_2M);
      end
      for (int k = 0; k < 4; k++) begin
        old_frame[k] = builder.alloc_host();
        new_frame[k] = builder.alloc_host();
        builder.map(g, 52'h1_0000 + VPN_W'(k * 100), old_frame[k], F_G_ALL);
        builder.map(g, 52'h1_0200 + VPN_W'(k * 100), new_frame[k], F_G_ALL);
      end
      image.seal();
      start_block();
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 4; k++) begin
          access(k % 2, ctx[c], 52'h800 + VPN_W'(k * 100), load_u(), a);
          expect_ok(a, old_frame[k], SIZE_4K, "splintered piece before the change");
        end
      end
      wait_cycles(50);

      // move the 2 MiB page to other guest-physical pages in both tables
      for (int c = 0; c < 2; c++) builder.map(vs[c], 52'h800, 44'h1_0200, F_URWX | FLAG_G, PG_2M);
      fence_now(make_fence(FT_HVVMA, 1, 52'h800, 0, 0, 1, 14'd4));
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 4; k++) begin
          access(k % 2, ctx[c], 52'h800 + VPN_W'(k * 100), load_u(), a);
          expect_ok(a, new_frame[k], SIZE_4K, $sformatf("piece %0d of ASID %0d after the fence", k,
                                                        c + 1));
        end
      end
    endtask

    // With 15 contexts LIVE only one slot is FREE, so the table must retire its
    // least recently used slot on its own and sweep it. The first context is
    // the oldest and must miss when it comes back.
    task test_retire_ahead();
      vt_table_t s1;
      vt_context_t ctx[$];
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned sweeps;
      longint unsigned retry_events;
      s1 = builder.new_s1(AMODE_SV39);
      frame = builder.alloc_host();
      builder.map(s1, 52'h640, frame, F_URWX);
      for (int k = 0; k < 16; k++) ctx.push_back(make_context(0, 0, 16'(k + 1), s1, bare_table()));
      image.seal();
      st.busy_hint = 1;
      start_block();

      // fill 15 slots one at a time
      for (int k = 0; k < 15; k++) begin
        if (k == 14) sweeps = st.events[EV_SWEEP];
        access(k % 2, ctx[k], 52'h640, load_u(), a);
        expect_ok(a, frame, SIZE_4K, $sformatf("context %0d", k + 1));
      end

      // idle, no fence
      wait_cycles(2000);
      check(st.events[EV_SWEEP] > sweeps, "no sweep pass after the 15th context took a slot");

      // 16th context
      retry_events = st.events[EV_RETRY_IHIT] + st.events[EV_RETRY_IWALK] +
          st.events[EV_RETRY_DHIT] + st.events[EV_RETRY_DWALK];
      access(PORT_D, ctx[15], 52'h640, load_u(), a);
      expect_ok(a, frame, SIZE_4K, "context 16");
      check(a.retries == 0, $sformatf("context 16 was answered RETRY %0d times", a.retries));
      check(st.events[EV_RETRY_IHIT] + st.events[EV_RETRY_IWALK] + st.events[EV_RETRY_DHIT] +
            st.events[EV_RETRY_DWALK] == retry_events, "RETRY event while context 16 took a slot");

      // oldest context retired
      wait_cycles(50);
      access(PORT_I, ctx[0], 52'h640, load_u(), a);
      expect_ok(a, frame, SIZE_4K, "context 1 again");
      expect_lane(a, LANE_WALK, "context 1 after retire-ahead");
    endtask

    localparam int ISO_VAS = 12;

    // Frame of context c at address k, aligned for every leaf size, so that
    // its owner can be read back from the PPN
    function bit [PPN_W-1:0] iso_frame(int c, int k);
      return (PPN_W'(c + 1) << 26) | (PPN_W'(k) << 18);
    endfunction

    function bit [VPN_W-1:0] iso_gpn(int c, int k);
      return (VPN_W'(c + 1) << 22) | (VPN_W'(k) << 18);
    endfunction

    // Addresses 1 GiB apart from VA 0x4000_0000. The first half has one leaf
    // size in every context, the second half a size per context.
    function bit [VPN_W-1:0] iso_page(int k);
      return VPN_W'(k + 1) << 18;
    endfunction

    function int iso_size(int c, int k);
      return (k < ISO_VAS / 2) ? k % 3 : (k + c) % 3;
    endfunction

    function void iso_map(vt_table_t t, int c);
      for (int k = 0; k < ISO_VAS; k++)
        builder.map(t, iso_page(k), iso_frame(c, k), F_URWX, iso_size(c, k));
    endfunction

    // The same page through a VS leaf over a G leaf of one size, with the
    // guest page given by gpn_owner
    function void iso_map_nested(vt_table_t vs, vt_table_t g, int c, int gpn_owner);
      for (int k = 0; k < ISO_VAS; k++) begin
        builder.map(vs, iso_page(k), PPN_W'(iso_gpn(gpn_owner, k)), F_URWX, iso_size(c, k));
        builder.map(g, iso_gpn(gpn_owner, k), iso_frame(c, k), F_G_ALL, iso_size(c, k));
      end
    endfunction

    // Contexts that differ only in root, first-stage mode or G stage map the
    // same twelve addresses to frames of their own, none global. Loads of
    // random pages by random contexts go one at a time, and each must get
    // its own context's frame, on either lane.
    task test_tag_ctx_isolation();
      localparam int LOADS = 400;
      localparam int ALIAS_HITS_MIN = 20;
      bit [VPN_W-1:0] offsets[5];
      vt_context_t ctx[$];
      string label[$];
      vt_table_t t;
      vt_table_t g;
      vt_table_t vs;
      int unsigned answered_by[bit [VPN_W-1:0]];
      bit [VPN_W-1:0] offset;
      bit [VPN_W-1:0] vpn;
      bit [PPN_W-1:0] own;
      vt_l1_answer_t a;
      int c;
      int k;
      int size;
      int owner;
      int hits;
      int alias_hits;
      int wrong;
      int confused[string];
      string whose;
      string pair;
      string lane;

      offsets = '{52'h0, 52'h1, 52'h2, 52'h203, 52'h3_0005};

      // A and B: ASID 7, two Sv39 roots. C and D: ASID 8, Sv48 and Sv39.
      for (int n = 0; n < 4; n++) begin
        t = builder.new_s1((n == 2) ? AMODE_SV48 : AMODE_SV39);
        ctx.push_back(make_context(0, 0, (n < 2) ? 16'd7 : 16'd8, t, bare_table()));
        iso_map(t, n);
      end

      // E and F: ASID 9 and one root, read as Sv39 and as Sv48. F's walks
      // go through root entry 0, which E never reads.
      t = builder.new_s1(AMODE_SV39);
      ctx.push_back(make_context(0, 0, 16'd9, t, bare_table()));
      iso_map(t, 4);
      t.mode = AMODE_SV48;
      ctx.push_back(make_context(0, 0, 16'd9, t, bare_table()));
      iso_map(t, 5);

      if (hyp != 0) begin
        // G and H: VMID 5 and ASID 10 over one G stage, two vsatp roots
        g = builder.new_g(AMODE_SV39);
        for (int n = 6; n < 8; n++) begin
          vs = builder.new_vs(AMODE_SV39, g);
          ctx.push_back(make_context(1, 14'd5, 16'd10, vs, g));
          iso_map_nested(vs, g, n, n);
        end

        // I and J: VMIDs 6 and 7, ASID 10, the same vsatp root and guest
        // pages over G stages of their own
        for (int n = 8; n < 10; n++) begin
          g = builder.new_g(AMODE_SV39);
          vs = builder.new_vs(AMODE_SV39, g);
          ctx.push_back(make_context(1, 14'(n - 2), 16'd10, vs, g));
          iso_map_nested(vs, g, n, 8);
        end
        check(ctx[8].s1_ppn == ctx[9].s1_ppn, $sformatf(
              "I and J were built with vsatp roots %h and %h", ctx[8].s1_ppn, ctx[9].s1_ppn));
      end
      foreach (ctx[n]) label.push_back($sformatf("%c", 8'(65 + n)));
      foreach (ctx[n]) $display("tag_ctx_isolation: context %s is %s", label[n], ctx_text(ctx[n]));

      image.seal();
      mem_configure(2, 20, 0, 0);
      start_block();

      hits = 0;
      alias_hits = 0;
      wrong = 0;
      for (int n = 0; n < LOADS; n++) begin
        c = $urandom_range(ctx.size() - 1);
        k = $urandom_range(ISO_VAS - 1);
        size = iso_size(c, k);
        do offset = offsets[$urandom_range(4)]; while (offset >= pages_of(size));
        vpn = iso_page(k) + offset;
        own = iso_frame(c, k) + PPN_W'(offset);
        access(n % 2, ctx[c], vpn, load_u(), a);
        if (a.rsp.status == ST_OK && a.rsp.ppn == own && a.rsp.size == SIZE_W'(size)) begin
          if (a.lane == LANE_HIT) begin
            hits++;
            if (answered_by.exists(vpn) && (answered_by[vpn] & ~(32'd1 << c)) != 0) alias_hits++;
          end
          answered_by[vpn] = (answered_by.exists(vpn) ? answered_by[vpn] : 0) | (32'd1 << c);
          continue;
        end

        // name the context whose frame came back
        wrong++;
        lane = (a.lane == LANE_HIT) ? "hit" : "walk";
        owner = int'(a.rsp.ppn >> 26) - 1;
        if (a.rsp.status == ST_OK && owner >= 0 && owner < ctx.size() && owner != c) begin
          whose = $sformatf("%s's frame (%s's own is ppn %h, size %0d)", label[owner], label[c],
                            own, size);
          pair = $sformatf("%s answered with %s's frame on the %s lane", label[c], label[owner],
                           lane);
        end else begin
          whose = $sformatf("expected ppn %h, size %0d", own, size);
          pair = $sformatf("%s answered on the %s lane with no context's frame", label[c], lane);
        end
        confused[pair] = confused.exists(pair) ? confused[pair] + 1 : 1;
        fail($sformatf("load by %s of VA %h answered on the %s lane in cycle %0d with %s, %s",
                       label[c], {vpn, 12'h000}, lane, a.cycle, rsp_text(a.rsp), whose));
      end

      $display("tag_ctx_isolation: %0d loads in %0d contexts, %0d hit-lane answers, %0d of them for a page that another context had loaded, %0d wrong answers",
               LOADS, ctx.size(), hits, alias_hits, wrong);
      foreach (confused[p]) $display("tag_ctx_isolation: %s %0d times", p, confused[p]);
      check(alias_hits >= ALIAS_HITS_MIN, $sformatf(
            "only %0d hit-lane answers for pages that another context had loaded", alias_hits));
    endtask
