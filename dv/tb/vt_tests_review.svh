// Directed tests for the review cases, included in vt_test

    // A slot is evicted, with no fence, while its nested walk is in flight, and
    // the slot's next owner must not use walk-cache entries of that walk.
    task test_rev_evict_walk();
      vt_table_t g;
      vt_table_t vs1;
      vt_table_t vs2;
      vt_table_t s1;
      vt_context_t c1;
      vt_context_t c2;
      vt_context_t filler;
      bit [PPN_W-1:0] f1[4];
      bit [PPN_W-1:0] f2[4];
      bit [PPN_W-1:0] ffill;
      bit [VPN_W-1:0] vpn;
      int delays[$];
      int t1;
      int t2[$];
      longint unsigned sweeps;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      g = builder.new_g(AMODE_SV48);
      vs1 = builder.new_vs(AMODE_SV48, g);
      vs2 = builder.new_vs(AMODE_SV48, g);
      c1 = make_context(1, 14'd1, 16'd1, vs1, g);
      c2 = make_context(1, 14'd1, 16'd2, vs2, g);
      // same guest-virtual pages, different VS tables and frames
      for (int k = 0; k < 4; k++) begin
        vpn = (VPN_W'(3) << 27) + VPN_W'(k);
        f1[k] = builder.alloc_host();
        f2[k] = builder.alloc_host();
        builder.map(vs1, vpn, 44'h1_0000 + PPN_W'(k), F_URWX);
        builder.map(vs2, vpn, 44'h2_0000 + PPN_W'(k), F_URWX);
        builder.map(g, 52'h1_0000 + VPN_W'(k), f1[k], F_G_ALL);
        builder.map(g, 52'h2_0000 + VPN_W'(k), f2[k], F_G_ALL);
      end
      s1 = builder.new_s1(AMODE_SV39);
      ffill = builder.alloc_host();
      builder.map(s1, 52'h55, ffill, F_URWX);
      image.seal();
      st.busy_hint = 1;
      delays = '{5, 60, 200, 500, 900, 1400, 2000};

      foreach (delays[d]) begin
        mem_configure(120, 120, 0, 0);
        start_block();
        vpn = VPN_W'(3) << 27;
        t1 = send(PORT_D, c1, vpn, load_u());
        wait_cycles(delays[d]);

        // 14 new contexts take the other slots, and the slot table retires c1 ahead
        for (int k = 0; k < 14; k++) begin
          filler = make_context(0, 0, 16'(k + 1), s1, bare_table());
          void'(send(k % 2, filler, 52'h55, load_u()));
        end
        sweeps = st.events[EV_SWEEP];
        while (st.events[EV_SWEEP] == sweeps && st.cycle < st.release_cycle + 20000) #10;

        // c2 now gets the freed slot
        mem_configure(40, 120, 0, 0);
        t2.delete();
        for (int k = 0; k < 4; k++) t2.push_back(send(PORT_I, c2, vpn + VPN_W'(k), load_u()));
        wait_idle();
        expect_ok(answer(PORT_D, t1), f1[0], SIZE_4K, $sformatf("evicted context, delay %0d", delays[d]));
        foreach (t2[k])
          expect_ok(answer(PORT_I, t2[k]), f2[k], SIZE_4K,
                    $sformatf("next owner of the slot, delay %0d", delays[d]));
      end
    endtask

    // All 16 slots RETIRED or SWEEPING and none LIVE: a new V=0 context must
    // still be answered and then translated.
    task test_rev_no_live();
      vt_table_t g;
      vt_table_t none;
      vt_table_t s1;
      vt_context_t ctx;
      bit [PPN_W-1:0] gframe;
      bit [PPN_W-1:0] frame[4];
      int tags[$];
      int ports[$];
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      none = '0;
      g = builder.new_g(AMODE_SV39);
      gframe = builder.alloc_host();
      builder.map(g, 52'h42, gframe, F_G_ALL);
      s1 = builder.new_s1(AMODE_SV39);
      for (int k = 0; k < 4; k++) begin
        frame[k] = builder.alloc_host();
        builder.map(s1, 52'h60 + VPN_W'(k), frame[k], F_URWX);
      end
      image.seal();
      st.busy_hint = 1;
      start_block();

      for (int round = 0; round < 4; round++) begin
        // 16 V=1 contexts, back to back
        for (int k = 0; k < 16; k++) begin
          ctx = make_context(1, 14'(round * 16 + k + 1), 16'd0, none, g);
          void'(send(k % 2, ctx, 52'h42, load_u()));
        end
        while (l1[0].queue.size() != 0 || l1[1].queue.size() != 0 ||
               l1[0].presenting || l1[1].presenting) #10;
        if (round % 2 == 1) wait_idle();
        fence_now(make_fence(FT_HGVMA));

        // new V=0 contexts right after the fence
        tags.delete();
        ports.delete();
        for (int k = 0; k < 4; k++) begin
          ctx = make_context(0, 0, 16'(round * 4 + k + 1), s1, bare_table());
          ports.push_back(k % 2);
          tags.push_back(send(k % 2, ctx, 52'h60 + VPN_W'(k), load_u()));
        end
        wait_idle();
        foreach (tags[k])
          expect_ok(answer(ports[k], tags[k]), frame[k], SIZE_4K, "V=0 context with no LIVE slot");
      end
    endtask

    // hfence.gvma while requests wait on a reserved slot: they answer RETRY
    task test_rev_gvma_reserved();
      vt_table_t g;
      vt_table_t vs;
      vt_table_t s1;
      vt_context_t ctx;
      bit [PPN_W-1:0] frame;
      int tags[$];
      int ports[$];
      vt_l1_answer_t a;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      g = builder.new_g(AMODE_SV39);
      vs = builder.new_vs(AMODE_SV39, g);
      frame = builder.alloc_host();
      builder.map(vs, 52'h33, 44'h700, F_URWX);
      builder.map(g, 52'h700, frame, F_G_ALL);
      s1 = builder.new_s1(AMODE_SV39);
      builder.map(s1, 52'h33, builder.alloc_host(), F_URWX);
      image.seal();
      st.busy_hint = 1;

      for (int round = 0; round < 3; round++) begin
        start_block();
        for (int k = 0; k < 14; k++)
          void'(send(k % 2, make_context(0, 0, 16'(k + 1), s1, bare_table()), 52'h33, load_u()));
        wait_idle();

        // six new contexts of VMID 7, back to back, so the later ones wait for slots
        tags.delete();
        ports.delete();
        for (int k = 0; k < 6; k++) begin
          ctx = make_context(1, 14'd7, 16'(k + 1), vs, g);
          ports.push_back(k % 2);
          tags.push_back(send(k % 2, ctx, 52'h33, load_u()));
        end
        foreach (tags[k]) wait_accepted(ports[k], tags[k]);
        wait_cycles(round * 4);
        fence_now(make_fence(FT_HGVMA, 0, 0, 0, 0, 1, 14'd7));
        wait_idle();
        foreach (tags[k]) begin
          a = answer(ports[k], tags[k]);
          check(a.retries >= 1, $sformatf("request %0d of VMID 7 was not answered RETRY by the fence", k));
          expect_ok(a, frame, SIZE_4K, "VMID 7 after the reissue");
        end
      end
    endtask

    // A page cached under a canonical address and asked for under a
    // non-canonical alias
    task test_rev_noncanon();
      vt_table_t s1;
      vt_table_t g;
      vt_table_t none;
      vt_context_t c0;
      vt_context_t cg;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      none = '0;
      s1 = builder.new_s1(AMODE_SV39);
      c0 = make_context(0, 0, 16'd1, s1, none);
      frame = builder.alloc_host();
      builder.map(s1, 52'h1, frame, F_URWX);
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        cg = make_context(1, 14'd1, 16'd0, none, g);
        builder.map(g, 52'h1, frame, F_G_ALL);
      end
      image.seal();
      start_block();
      for (int round = 0; round < 2; round++) begin
        access(round, c0, 52'h1, load_u(), a);
        expect_ok(a, frame, SIZE_4K, "Sv39 VA 0x1000");
        access(round, c0, 52'h40_0000_0001, load_u(), a);
        expect_status(a, ST_PF, "Sv39 VA 0x0004_0000_0000_1000");
        expect_lane(a, LANE_HIT, "Sv39 VA 0x0004_0000_0000_1000");
        access(1 - round, c0, 52'h4_0000_0001, load_u(), a);
        expect_status(a, ST_PF, "Sv39 VA 0x0000_4000_0000_1000");
        if (hyp != 0) begin
          access(round, cg, 52'h1, load_u(), a);
          expect_ok(a, frame, SIZE_4K, "Sv39x4 GPA 0x1000");
          access(round, cg, 52'h2000_0001, load_u(), a);
          expect_gpf(a, 64'h0200_0000_1000, 0, "Sv39x4 GPA 0x200_0000_1000");
          expect_lane(a, LANE_HIT, "Sv39x4 GPA above 2^41");
          access(1 - round, cg, 52'h40_0000_0001, load_u(), a);
          expect_gpf(a, 64'h0004_0000_0000_1000, 0, "Sv39x4 GPA 0x0004_0000_0000_1000");
        end
      end
    endtask

    // vsatp Bare and Sv39 contexts with ASID 0 in one VM never share entries
    task test_rev_tag_bare();
      vt_table_t g;
      vt_table_t vs;
      vt_table_t none;
      vt_context_t cb;
      vt_context_t cs;
      bit [PPN_W-1:0] fb[8];
      bit [PPN_W-1:0] fs[8];
      int tags[$];
      int ports[$];
      int which[$];
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      none = '0;
      g = builder.new_g(AMODE_SV39);
      vs = builder.new_vs(AMODE_SV39, g);
      cb = make_context(1, 14'd9, 16'd0, none, g);
      cs = make_context(1, 14'd9, 16'd0, vs, g);
      for (int k = 0; k < 8; k++) begin
        fb[k] = builder.alloc_host();
        fs[k] = builder.alloc_host();
        builder.map(g, 52'h10 + VPN_W'(k), fb[k], F_G_ALL);
        // half of the VS pages are global
        builder.map(vs, 52'h10 + VPN_W'(k), 44'h200 + PPN_W'(k), k[0] ? (F_URWX | FLAG_G) : F_URWX);
        builder.map(g, 52'h200 + VPN_W'(k), fs[k], F_G_ALL);
      end
      image.seal();
      start_block();
      for (int round = 0; round < 6; round++) begin
        for (int k = 0; k < 8; k++) begin
          ports.push_back((round + k) % 2);
          which.push_back(round % 2);
          tags.push_back(send(ports[$], (round % 2 == 0) ? cs : cb, 52'h10 + VPN_W'(k), load_u()));
        end
        wait_idle();
      end
      foreach (tags[k])
        expect_ok(answer(ports[k], tags[k]), (which[k] == 0) ? fs[k % 8] : fb[k % 8], SIZE_4K,
                  (which[k] == 0) ? "Sv39 context, ASID 0" : "vsatp Bare context, ASID 0");
    endtask

    // A 1 GiB leaf replaces the 2 MiB leaf under it with no fence: every answer
    // is the old or the new frame, never a mix.
    task test_rev_super_replace();
      vt_table_t s1;
      vt_context_t ctx;
      bit [PPN_W-1:0] f2;
      bit [PPN_W-1:0] f1;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] offset;
      vt_l1_answer_t a;
      int tags[$];
      int ports[$];
      bit [VPN_W-1:0] offsets[$];
      s1 = builder.new_s1(AMODE_SV39);
      ctx = make_context(0, 0, 16'd1, s1, bare_table());
      f1 = builder.alloc_host(PAGES_1G, PAGES_1G);
      // old 2 MiB frame with bits set where the new 1 GiB frame has none
      f2 = builder.alloc_host(PAGES_1G * 2, PAGES_1G) + 44'h3_fe00;
      vpn = 52'h4_0000;
      builder.map(s1, vpn, f2, F_URWX, PG_2M);
      image.seal();
      start_block();
      for (int k = 0; k < 8; k++) begin
        access(k % 2, ctx, vpn + VPN_W'(k), load_u(), a);
        expect_ok(a, f2 + PPN_W'(k), SIZE_2M, "2 MiB leaf before the change");
      end

      builder.write_pte(s1, vpn, 2, make_pte(f1, F_URWX));
      for (int round = 0; round < 20; round++) begin
        offset = VPN_W'($urandom_range(1, 511)) << 9;
        ports.push_back(round % 2);
        offsets.push_back(offset);
        tags.push_back(send(round % 2, ctx, vpn + offset + VPN_W'(round % 8), load_u()));
        ports.push_back(1 - round % 2);
        offsets.push_back(VPN_W'(round % 8));
        tags.push_back(send(1 - round % 2, ctx, vpn + VPN_W'(round % 8), load_u()));
        if (round % 4 == 3) wait_idle();
      end
      wait_idle();
      foreach (tags[k]) begin
        a = answer(ports[k], tags[k]);
        if (offsets[k] < 512)
          check(a.rsp.status == ST_OK &&
                ((a.rsp.ppn == f2 + PPN_W'(offsets[k]) && a.rsp.size == SIZE_2M) ||
                 (a.rsp.ppn == f1 + PPN_W'(offsets[k]) && a.rsp.size == SIZE_1G)),
                $sformatf("page %0d of the old 2 MiB leaf: %s, expected ppn %h or %h", offsets[k],
                          rsp_text(a.rsp), f2 + PPN_W'(offsets[k]), f1 + PPN_W'(offsets[k])));
        else
          check(a.rsp.status == ST_OK && a.rsp.size == SIZE_1G, $sformatf(
                "page outside the old leaf: %s", rsp_text(a.rsp)));
      end

      // The level-2 entry was a pointer, and an address fence does not order a
      // pointer, so a walk may still use the cached level-1 table until a fence
      // without an address.
      fence_now(make_fence(FT_SFENCE, 1, vpn, 1, 16'd1));
      for (int k = 0; k < 8; k++) begin
        access(k % 2, ctx, vpn + VPN_W'(k), load_u(), a);
        check(a.rsp.status == ST_OK &&
              ((a.rsp.ppn == f2 + PPN_W'(k) && a.rsp.size == SIZE_2M) ||
               (a.rsp.ppn == f1 + PPN_W'(k) && a.rsp.size == SIZE_1G)),
              $sformatf("page %0d after the address fence: %s, expected ppn %h or %h", k,
                        rsp_text(a.rsp), f2 + PPN_W'(k), f1 + PPN_W'(k)));
      end
      fence_now(make_fence(FT_SFENCE, 0, 0, 1, 16'd1));
      for (int k = 0; k < 8; k++) begin
        access(k % 2, ctx, vpn + VPN_W'(k), load_u(), a);
        expect_ok(a, f1 + PPN_W'(k), SIZE_1G, "1 GiB leaf after the fence without an address");
      end
    endtask
