// Walk-cache tests and the protocol-model traces, included in vt_test

    // PTE reads of one access, counted on AXI with nothing else running
    task counted_access(int port, vt_context_t ctx, bit [VPN_W-1:0] vpn, output vt_l1_answer_t a,
                        output int reads);
      int first;
      wait_idle();
      first = st.axi_log.size();
      access(port, ctx, vpn, load_u(), a);
      wait_cycles(4);
      reads = reads_since(first);
    endtask

    // Copy the guest page that holds a VS table to a new host frame, change one
    // entry of the copy, and point the G stage at the copy
    function void move_table_page(vt_table_t vs, bit [VPN_W-1:0] vpn, int level, bit [63:0] entry);
      bit [63:0] gpa;
      bit [PA_W-1:0] old_host;
      bit [PA_W-1:0] entry_host;
      bit [PPN_W-1:0] copy;
      gpa = builder.pte_addr(vs, vpn, level);
      old_host = builder.table_host(vs, {gpa[63:12], 12'd0});
      copy = builder.alloc_host();
      for (int k = 0; k < 512; k++)
        image.poke({copy, 12'd0} + PA_W'(k * 8), image.read(old_host + PA_W'(k * 8)));
      entry_host = {copy, gpa[11:0]};
      image.poke(entry_host, entry);
      builder.map(builder.g_of(vs), VPN_W'(gpa >> 12), copy, 8'hd7);
    endfunction

    // A context switch and return walks with fewer reads, from the non-leaf
    // cache while the slot lives and from the G-stage TLB after an eviction
    task test_wcache_return();
      test_space_t a;
      test_space_t b;
      vt_table_t s1;
      vt_l1_answer_t r;
      int cold;
      int warm;
      bit [PPN_W-1:0] fa[8];
      a = new_space(1, AMODE_SV39, 14'd1, 16'd1);
      b = new_space(1, AMODE_SV39, 14'd2, 16'd1);
      for (int k = 0; k < 8; k++) begin
        fa[k] = space_map(a, 52'h2_0000 + VPN_W'(k), 52'h3_0000 + VPN_W'(k));
        void'(space_map(b, 52'h2_0000 + VPN_W'(k), 52'h3_0000 + VPN_W'(k)));
      end
      s1 = builder.new_s1(AMODE_SV39);
      builder.map(s1, 52'h55, builder.alloc_host(), F_URWX);
      image.seal();
      start_block();

      counted_access(PORT_D, a.ctx, 52'h2_0000, r, cold);
      expect_ok(r, fa[0], SIZE_4K, "cold walk");
      for (int k = 0; k < 4; k++) access(k % 2, b.ctx, 52'h2_0000 + VPN_W'(k), load_u(), r);
      counted_access(PORT_I, a.ctx, 52'h2_0001, r, warm);
      expect_ok(r, fa[1], SIZE_4K, "neighbour page after a switch and return");
      $display("reads: cold walk %0d, neighbour after a switch and return %0d", cold, warm);
      check(warm < cold, $sformatf("walk after a switch and return made %0d reads, a cold walk %0d",
                                   warm, cold));

      // 16 more contexts take every slot; the G stage stays cached by VMID
      if (a.nested) begin
        for (int c = 0; c < 16; c++) access(c % 2, make_context(0, 0, 16'(c + 1), s1, bare_table()), 52'h55, load_u(), r);
        counted_access(PORT_D, a.ctx, 52'h2_0002, r, warm);
        expect_ok(r, fa[2], SIZE_4K, "page after an eviction");
        $display("reads: cold walk %0d, after an eviction %0d", cold, warm);
        check(warm < cold, $sformatf("walk after an eviction made %0d reads, a cold walk %0d", warm, cold));
      end
    endtask

    // hfence.gvma in every form makes the next nested walk read the G stage
    // again, for the final address and for a VS table page
    task test_wcache_gvma();
      test_space_t a;
      bit [PPN_W-1:0] frame[8];
      bit [PPN_W-1:0] moved;
      vt_fence_t f;
      vt_l1_answer_t r;
      bit [VPN_W-1:0] gpn;
      bit [63:0] table_gpa;
      int first;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      a = new_space(1, AMODE_SV39, 14'd3, 16'd1);
      for (int k = 0; k < 8; k++) frame[k] = space_map(a, 52'h2_0000 + VPN_W'(k), 52'h3_0000 + VPN_W'(k));
      image.seal();
      start_block();

      for (int form = 0; form < 4; form++) begin
        for (int k = 0; k < 8; k++) access(k % 2, a.ctx, 52'h2_0000 + VPN_W'(k), load_u(), r);
        wait_cycles(50);
        gpn = 52'h3_0000 + VPN_W'(form);
        frame[form] = builder.alloc_host();
        builder.map(a.g, gpn, frame[form], F_G_ALL);
        f = make_fence(FT_HGVMA, form[0], gpn, 0, 0, !form[1], 14'd3);
        fence_now(f);
        first = st.axi_log.size();
        access(form % 2, a.ctx, 52'h2_0000 + VPN_W'(form), load_u(), r);
        expect_ok(r, frame[form], SIZE_4K, $sformatf("after %s", fence_text(f)));
        check(read_logged(first, pte_host(a.g, gpn, 0)), $sformatf(
              "no read of the G-stage leaf after %s", fence_text(f)));
      end

      // the guest page of the VS leaf table moves to another host frame
      for (int k = 0; k < 8; k++) access(k % 2, a.ctx, 52'h2_0000 + VPN_W'(k), load_u(), r);
      wait_cycles(50);
      moved = builder.alloc_host();
      builder.map(a.g, 52'h3_0100, moved, F_G_ALL);
      table_gpa = builder.pte_addr(a.s1, 52'h2_0005, 0);
      move_table_page(a.s1, 52'h2_0005, 0, make_pte(44'h3_0100, F_URWX));
      f = make_fence(FT_HGVMA, 1, VPN_W'(table_gpa >> 12), 0, 0, 1, 14'd3);
      fence_now(f);
      access(PORT_D, a.ctx, 52'h2_0005, load_u(), r);
      expect_ok(r, moved, SIZE_4K, "leaf table moved, after the hfence.gvma of its guest page");
      access(PORT_I, a.ctx, 52'h2_0006, load_u(), r);
      expect_ok(r, frame[6], SIZE_4K, "neighbour in the moved table");
    endtask

    // A pointer PTE changes and sfence.vma with no address makes the next walk
    // use the new table
    task test_wcache_nonleaf();
      test_space_t sp[2];
      bit [PPN_W-1:0] table_ppn;
      bit [PA_W-1:0] table_host;
      bit [PPN_W-1:0] frame[2][8];
      bit [VPN_W-1:0] vpn;
      vt_l1_answer_t r;
      sp[0] = new_space(0, AMODE_SV48, 0, 16'd1);
      sp[1] = new_space(1, AMODE_SV48, 14'd4, 16'd1);
      foreach (sp[s])
        for (int k = 0; k < 8; k++) frame[s][k] = space_map(sp[s], 52'h2_0000 + VPN_W'(k), 52'h3_0000 + VPN_W'(k));
      image.seal();
      start_block();

      foreach (sp[s]) begin
        for (int round = 0; round < 2; round++) begin
          for (int k = 0; k < 4; k++) access(k % 2, sp[s].ctx, 52'h2_0000 + VPN_W'(k), load_u(), r);
          wait_cycles(50);

          // a new leaf table, written before it is linked
          if (sp[s].nested) begin
            table_ppn = builder.alloc_guest(sp[s].g);
            table_host = builder.host_addr(sp[s].g, {8'd0, table_ppn, 12'd0});
          end else begin
            table_ppn = builder.alloc_host();
            table_host = {table_ppn, 12'd0};
          end
          for (int k = 0; k < 8; k++) begin
            vpn = 52'h2_0000 + VPN_W'(k);
            frame[s][k] = builder.alloc_host();
            if (sp[s].nested) begin
              builder.map(sp[s].g, 52'h3_1000 + VPN_W'(round * 8 + k), frame[s][k], F_G_ALL);
              image.poke(table_host + PA_W'(k * 8), make_pte(44'h3_1000 + PPN_W'(round * 8 + k), F_URWX));
            end else begin
              image.poke(table_host + PA_W'(k * 8), make_pte(frame[s][k], F_URWX));
            end
          end
          builder.write_pte(sp[s].s1, 52'h2_0000, 1, make_pte(table_ppn, FLAG_V));
          fence_now(space_fence(sp[s], 0, 0, round == 0));

          // an untouched page first, then the cached ones
          access(PORT_D, sp[s].ctx, 52'h2_0006, load_u(), r);
          expect_ok(r, frame[s][6], SIZE_4K, "untouched page after the pointer change");
          for (int k = 0; k < 4; k++) begin
            access(k % 2, sp[s].ctx, 52'h2_0000 + VPN_W'(k), load_u(), r);
            expect_ok(r, frame[s][k], SIZE_4K, "cached page after the pointer change");
          end
        end
      end
    endtask

    // Fill 16 other contexts, one at a time or back to back, while a nested
    // walk of the first context is in flight
    task fill_slots(vt_table_t s1, int count, bit burst);
      int tag;
      for (int c = 0; c < count; c++) begin
        tag = send(c % 2, make_context(0, 0, 16'(c + 1), s1, bare_table()), 52'h55, load_u());
        if (!burst) begin
          wait_accepted(c % 2, tag);
          wait_cycles(4);
        end
      end
    endtask

    // The first context's slot goes while its walk runs; after the sweep a
    // context with other VS tables must get its own frames, neighbours included
    task evict_reuse(int fillers, bit burst, bit want_retry);
      test_space_t first;
      test_space_t second;
      vt_table_t s1;
      bit [PPN_W-1:0] f1[4];
      bit [PPN_W-1:0] f2[4];
      bit [VPN_W-1:0] vpn;
      vt_l1_answer_t r;
      int delays[$];
      int t1;
      int t2[$];
      longint unsigned sweeps;
      first = new_space(1, AMODE_SV48, 14'd1, 16'd1);
      second = new_space(1, AMODE_SV48, 14'd1, 16'd2, first.g);
      for (int k = 0; k < 4; k++) begin
        vpn = (VPN_W'(3) << 27) + VPN_W'(k);
        f1[k] = space_map(first, vpn, 52'h1_0000 + VPN_W'(k));
        f2[k] = space_map(second, vpn, 52'h2_0000 + VPN_W'(k));
      end
      s1 = builder.new_s1(AMODE_SV39);
      builder.map(s1, 52'h55, builder.alloc_host(), F_URWX);
      image.seal();
      st.busy_hint = 1;
      delays = '{5, 300, 900};

      foreach (delays[d]) begin
        mem_configure(120, 120, 0, 0);
        start_block();
        vpn = VPN_W'(3) << 27;
        t1 = send(PORT_D, first.ctx, vpn, load_u());
        wait_accepted(PORT_D, t1);
        wait_cycles(delays[d]);
        sweeps = st.events[EV_SWEEP];
        fill_slots(s1, fillers, burst);
        wait_sweep(sweeps);
        mem_configure(40, 120, 0, 0);
        t2.delete();
        for (int k = 0; k < 4; k++) t2.push_back(send(k % 2, second.ctx, vpn + VPN_W'(k), load_u()));
        wait_idle();
        r = answer(PORT_D, t1);
        if (want_retry)
          check(r.dropped || r.retries >= 1, $sformatf("first context not answered RETRY, delay %0d", delays[d]));
        expect_ok(r, f1[0], SIZE_4K, $sformatf("first context after losing its slot, delay %0d", delays[d]));
        foreach (t2[k])
          expect_ok(answer(k % 2, t2[k]), f2[k], SIZE_4K, $sformatf(
                    "second context, page %0d, delay %0d", k, delays[d]));
        wait_cycles(50);
        for (int k = 0; k < 4; k++) begin
          access(k % 2, second.ctx, vpn + VPN_W'(k), load_u(), r);
          expect_ok(r, f2[k], SIZE_4K, "second context, repeat");
        end
      end
    endtask

    task test_evict_walk_in_flight();
      evict_reuse(16, 1, 1);
    endtask

    task test_mc_evict_reuse();
      evict_reuse(15, 0, 1);
    endtask

    // Every slot reserved during a sweep pass: a 33rd context gets RETRY on the
    // hit lane and is translated after the pass
    task test_mc_no_slot();
      vt_table_t s1;
      vt_table_t none;
      vt_l1_req_t identity[$];
      bit [PPN_W-1:0] frame[3];
      vt_l1_answer_t r;
      int last;
      int tags[$];
      int ports[$];
      longint unsigned hit_retries;
      longint unsigned sweeps;
      none = '0;
      s1 = builder.new_s1(AMODE_SV39);
      for (int k = 0; k < 3; k++) begin
        frame[k] = builder.alloc_host();
        builder.map(s1, 52'h60 + VPN_W'(k), frame[k], F_URWX);
      end
      for (int k = 0; k < 4; k++) identity.push_back(make_req(make_context(0, 0, 16'd0, none, none), 52'h100 + VPN_W'(k), load_u()));
      image.seal();
      st.busy_hint = 1;
      // Short walks, and identity requests that take no slot but slow the
      // sweep down, so that the first 16 contexts are done well inside the pass.
      mem_configure(10, 10, 0, 0);
      l1[0].retry_limit = 5000;
      l1[1].retry_limit = 5000;
      l1[0].retry_delay = 150;
      l1[1].retry_delay = 150;

      for (int round = 0; round < 2; round++) begin
        start_block();
        l1[0].set_targets(identity);
        l1[0].issue_pct = 100;
        l1[0].add_random(100000);
        tags.delete();
        for (int c = 0; c < 16; c++) tags.push_back(send(PORT_D, make_context(0, 0, 16'(c + 1), s1, bare_table()), 52'h60, load_u()));
        foreach (tags[k]) wait_done(PORT_D, tags[k]);
        sweeps = st.events[EV_SWEEP];
        hit_retries = st.events[EV_RETRY_IHIT] + st.events[EV_RETRY_DHIT];
        tags.delete();
        ports.delete();
        for (int c = 0; c < 16; c++) begin
          ports.push_back(c % 2);
          tags.push_back(send(c % 2, make_context(0, 0, 16'(c + 17), s1, bare_table()), 52'h61, load_u()));
        end
        foreach (tags[k]) wait_accepted(ports[k], tags[k]);

        // The 16 waiting requests hold every request ID. A fence answers them
        // RETRY and keeps their reservations, and the L1 models hold the
        // reissues back, so that the 33rd context can be presented.
        fence_now(make_fence(FT_SFENCE));
        last = send(round, make_context(0, 0, 16'd33, s1, bare_table()), 52'h62, load_u());
        wait_done(round, last);
        r = answer(round, last);
        $display("33rd context: %0d hit-lane RETRY answers, %0d retries, answered after %0d sweep passes",
                 st.events[EV_RETRY_IHIT] + st.events[EV_RETRY_DHIT] - hit_retries, r.retries,
                 st.events[EV_SWEEP] - sweeps);
        check(r.retries >= 1, "33rd context was not answered RETRY while every slot was reserved");
        check(st.events[EV_RETRY_IHIT] + st.events[EV_RETRY_DHIT] > hit_retries,
              "no RETRY on a hit lane while every slot was reserved");
        expect_ok(r, frame[2], SIZE_4K, "33rd context after the reissue");
        l1[0].stop_random();
        wait_idle();
        foreach (tags[k]) expect_ok(answer(ports[k], tags[k]), frame[1], SIZE_4K, "reserved contexts");
      end
    endtask

    // hfence.gvma at each offset from -4 to +4 cycles around the end of the
    // sweep pass that makes a waiting V=1 reservation LIVE
    task test_mc_gvma_sweep_end();
      test_space_t a;
      vt_table_t s1;
      vt_l1_answer_t r;
      bit [PPN_W-1:0] frame;
      bit [VPN_W-1:0] gpn;
      longint unsigned sweep_end;
      longint unsigned sweeps;
      longint unsigned start;
      longint unsigned expected;
      int t;
      int seen[int];
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      a = new_space(1, AMODE_SV39, 14'd7, 16'd1);
      frame = space_map(a, 52'h33, 52'h700);
      s1 = builder.new_s1(AMODE_SV39);
      builder.map(s1, 52'h55, builder.alloc_host(), F_URWX);
      image.seal();
      mem_configure(40, 40, 0, 0);
      st.busy_hint = 1;
      expected = 0;

      // Offset -8 is the calibration run. The pass end moves by a cycle or two
      // with the fence, so the window starts early to cover -4.
      for (int offset = -8; offset <= 4; offset++) begin
        start_block();
        access(PORT_D, a.ctx, 52'h33, load_u(), r);
        wait_idle();
        start = st.cycle;
        sweeps = st.events[EV_SWEEP];
        fill_slots(s1, 15, 0);
        if (offset == -8) begin
          while (st.events[EV_SWEEP] == sweeps) #10;
          expected = st.cycle - start;
          wait_idle();
          continue;
        end

        fork
          begin
            while (st.events[EV_SWEEP] == sweeps) #10;
            sweep_end = st.cycle;
          end
        join_none

        // the request reaches L0 two cycles before the predicted pass end
        wait_until(start + expected - 4);
        t = send(PORT_D, a.ctx, 52'h33, load_u());
        wait_until(start + expected + longint'(offset) - 3);
        gpn = 52'h700;
        frame = builder.alloc_host();
        builder.map(a.g, gpn, frame, F_G_ALL);
        fence_at(make_fence(FT_HGVMA, offset[0], gpn, 0, 0, 1, 14'd7), start + expected + longint'(offset));
        wait_idle();
        wait fork;
        seen[int'(longint'(core.present_cycle) - longint'(sweep_end))] = 1;
        r = answer(PORT_D, t);
        for (int k = 0; k < 2; k++) begin
          access(k, a.ctx, 52'h33, load_u(), r);
          expect_ok(r, frame, SIZE_4K, $sformatf("after hfence.gvma %0d cycles from the sweep end", offset));
        end
      end
      $write("hfence.gvma offsets from the sweep pass end:");
      foreach (seen[k]) $write(" %0d", k);
      $display("");
    endtask

    // With the G-stage TLB warm, a G leaf changes, hfence.gvma is presented and
    // requests of the VMID follow in each of the next six cycles
    task test_mc_gtlb_flush();
      test_space_t a;
      vt_context_t other;
      bit [PPN_W-1:0] old_frame[6];
      bit [PPN_W-1:0] frame[6];
      vt_fence_t f;
      vt_l1_answer_t r;
      int tags[6];
      longint unsigned ack;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      a = new_space(1, AMODE_SV39, 14'd3, 16'd1);
      for (int k = 0; k < 6; k++) old_frame[k] = space_map(a, 52'h2_0000 + VPN_W'(k), 52'h3_0000 + VPN_W'(k));
      image.seal();
      mem_configure(40, 60, 0, 0);
      start_block();

      for (int form = 0; form < 6; form++) begin
        for (int k = 0; k < 6; k++) access(k % 2, a.ctx, 52'h2_0000 + VPN_W'(k), load_u(), r);
        wait_cycles(50);
        frame[form] = builder.alloc_host();
        builder.map(a.g, 52'h3_0000 + VPN_W'(form), frame[form], F_G_ALL);
        f = make_fence(FT_HGVMA, form[0], 52'h3_0000 + VPN_W'(form), 0, 0, form < 4, 14'd3);
        core.requests.push_back(f);
        for (int k = 0; k < 6; k++) begin
          wait_cycles(1);
          // other ASIDs of the VMID share the G stage and walk from a new slot
          other = a.ctx;
          other.asid = 16'(10 + form * 6 + k);
          tags[k] = send(k % 2, (k % 3 == 0) ? a.ctx : other, 52'h2_0000 + VPN_W'(form), load_u());
        end
        while (core.requests.size() != 0 || core.in_progress()) #10;
        ack = core.ack_cycle;
        wait_idle();
        for (int k = 0; k < 6; k++) begin
          r = answer(k % 2, tags[k]);
          if (r.cycle > ack)
            expect_ok(r, frame[form], SIZE_4K, $sformatf("request %0d cycles after %s", k + 1, fence_text(f)));
        end
      end
    endtask

    // Random traffic over more contexts than slots, with fences sent at the end
    // of sweep passes so that they meet reservations and retire-ahead
    task test_mc_fence_storm();
      vt_context_t extra;
      longint unsigned sweeps;
      int fences;
      build_world();
      for (int k = 0; k < 12; k++) begin
        extra = world_ctx[k % 2];
        extra.asid = 16'(300 + k);
        world_targets.push_back(make_req(extra, 52'h1000 + VPN_W'(k), load_u()));
        if (hyp != 0) begin
          extra = world_ctx[4];
          extra.asid = 16'(300 + k);
          world_targets.push_back(make_req(extra, 52'h1000 + VPN_W'(k), load_u()));
        end
      end
      image.seal();
      st.busy_hint = 1;
      mem_configure(40, 100, 0, 0);
      start_block();
      // slot pressure alone sweeps less often without the hypervisor
      start_random((hyp != 0) ? 1500 : 4000, 80);
      fences = 0;
      while (random_running()) begin
        sweeps = st.events[EV_SWEEP];
        while (st.events[EV_SWEEP] == sweeps && random_running()) #10;
        wait_cycles($urandom_range(0, 3));
        // without the hypervisor hfence.gvma retires nothing, so a whole
        // address space is fenced instead to keep the sweeps coming
        if ($urandom_range(1)) random_fence();
        else if (hyp != 0) fence_now(make_fence(FT_HGVMA, 0, 0, 0, 0, 1, 14'd1));
        else fence_now(make_fence(FT_SFENCE, 0, 0, 1, world_ctx[$urandom_range(1)].asid));
        fences++;
      end
      wait_idle();
      $display("fences at sweep ends: %0d", fences);
      check(fences >= 5, "too few sweep passes for the fence storm");
    endtask

    task test_mc_busy_fence();
      busy_hits(1);
    endtask

    // A walk that read a leaf before it changed, with its fill held back by
    // traffic on the other port, and an address fence of the page
    task test_mc_fill_hold();
      test_space_t sp;
      test_space_t hot;
      vt_l1_req_t list[$];
      bit [PPN_W-1:0] frame;
      bit [VPN_W-1:0] vpn;
      bit [PA_W-1:0] leaf;
      vt_l1_answer_t r;
      int first;
      int t;
      sp = new_space(1, AMODE_SV39, 14'd2, 16'd1);
      hot = new_space(0, AMODE_SV39, 0, 16'd9);
      for (int k = 0; k < 8; k++) begin
        void'(space_map(hot, 52'h6000 + VPN_W'(k), 0));
        list.push_back(make_req(hot.ctx, 52'h6000 + VPN_W'(k), load_u()));
      end
      for (int k = 0; k < 120; k++) void'(space_map(sp, 52'h8000 + VPN_W'(k), 52'h9000 + VPN_W'(k)));
      image.seal();
      st.busy_hint = 1;
      mem_configure(40, 40, 0, 0);
      start_block();
      foreach (list[k]) void'(send(k % 2, list[k].ctx, list[k].vpn, load_u()));
      wait_idle();

      for (int round = 0; round < 24; round++) begin
        // the instruction port presents hits every cycle
        l1[0].set_targets(list);
        l1[0].issue_pct = 100;
        l1[0].add_random(200);
        vpn = 52'h8000 + VPN_W'(round * 5);
        leaf = pte_host(sp.s1, vpn, 0);
        first = st.axi_log.size();
        for (int k = 1; k < 5; k++) void'(send(PORT_D, sp.ctx, vpn + VPN_W'(k), load_u()));
        t = send(PORT_D, sp.ctx, vpn, load_u());
        while (!read_logged(first, leaf) && !l1[1].is_done(t)) #10;
        wait_cycles(round % 8);
        frame = space_map(sp, vpn, 52'ha000 + VPN_W'(round));
        fence_now(space_fence(sp, 1, vpn, round[0]));
        access(PORT_D, sp.ctx, vpn, load_u(), r);
        expect_ok(r, frame, SIZE_4K, "page after its address fence");
        l1[0].stop_random();
        wait_idle();
      end
    endtask
