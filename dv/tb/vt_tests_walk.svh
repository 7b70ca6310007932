// Walk kinds and identity answers, included in vt_test

    // a page to check, with its hand-computed answer
    typedef struct {
      vt_context_t ctx;
      bit [VPN_W-1:0] vpn;
      bit [PPN_W-1:0] ppn;
      int size;
    } page_case_t;

    page_case_t cases[$];

    function void add_case(vt_context_t ctx, bit [VPN_W-1:0] vpn, bit [PPN_W-1:0] ppn, int size);
      page_case_t c;
      c.ctx = ctx;
      c.vpn = vpn;
      c.ppn = ppn;
      c.size = (size > PG_1G) ? PG_1G : size;
      cases.push_back(c);
    endfunction

    // The first access walks. The repeat waits until the fill must have been
    // written, because until then it is answered from the walk on the walk lane.
    task walk_and_hit(page_case_t c);
      vt_l1_answer_t a;
      string what;
      what = $sformatf("%s vpn %h", ctx_text(c.ctx), c.vpn);
      access(PORT_D, c.ctx, c.vpn, load_u(), a);
      expect_ok(a, c.ppn, SIZE_W'(c.size), {what, " first access"});
      expect_lane(a, LANE_WALK, {what, " first access"});
      wait_cycles(50);
      access(PORT_I, c.ctx, c.vpn, load_u(), a);
      expect_ok(a, c.ppn, SIZE_W'(c.size), {what, " repeat"});
      expect_lane(a, LANE_HIT, {what, " repeat"});
    endtask

    task run_cases();
      foreach (cases[k]) walk_and_hit(cases[k]);
    endtask

    task test_smoke();
      vt_table_t s1;
      bit [PPN_W-1:0] frame;
      s1 = builder.new_s1(AMODE_SV39);
      frame = builder.alloc_host();
      builder.map(s1, 52'h100, frame, F_URWX);
      add_case(make_context(0, 0, 16'd1, s1, bare_table()), 52'h100, frame, PG_4K);
      image.seal();
      start_block();
      run_cases();
    endtask

    // V=0, Sv39 and Sv48, every leaf size, low and high halves
    task test_walk_v0();
      vt_table_t s1;
      vt_context_t ctx;
      bit [PPN_W-1:0] frame;
      bit [VPN_W-1:0] high;

      for (int mode = 0; mode < 2; mode++) begin
        s1 = builder.new_s1(mode == 0 ? AMODE_SV39 : AMODE_SV48);
        ctx = make_context(0, 0, 16'(mode + 1), s1, bare_table());

        frame = builder.alloc_host();
        builder.map(s1, 52'h100, frame, F_URWX);
        add_case(ctx, 52'h100, frame, PG_4K);

        frame = builder.alloc_host(PAGES_2M, PAGES_2M);
        builder.map(s1, 52'h400, frame, F_URWX, PG_2M);
        add_case(ctx, 52'h407, frame + 44'h7, PG_2M);

        frame = builder.alloc_host(PAGES_1G, PAGES_1G);
        builder.map(s1, 52'h40000, frame, F_URWX, PG_1G);
        add_case(ctx, 52'h41234, frame + 44'h1234, PG_1G);

        // top of the address space, sign-extended
        high = (mode == 0) ? 52'hf_ffff_fc00_0010 : 52'hf_fff8_0000_0010;
        frame = builder.alloc_host();
        builder.map(s1, high, frame, F_URWX);
        add_case(ctx, high, frame, PG_4K);

        if (mode == 1) begin
          frame = builder.alloc_host(PAGES_512G, PAGES_512G);
          builder.map(s1, 52'h800_0000, frame, F_URWX, PG_512G);
          add_case(ctx, 52'h812_3456, frame + 44'h12_3456, PG_512G);
        end
      end
      image.seal();
      start_block();
      run_cases();
    endtask

    // One VS leaf of vs_size over one G leaf of g_size, in its own 1 GiB (or
    // 512 GiB) region of guest-virtual and guest-physical space.
    function void map_nested(vt_table_t vs, vt_table_t g, vt_context_t ctx, int region,
                             int vs_size, int g_size);
      bit [VPN_W-1:0] va_base;
      bit [VPN_W-1:0] gpn_base;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      bit [VPN_W-1:0] g_base;
      bit [PPN_W-1:0] host;
      longint unsigned span;
      span = (vs_size == PG_512G || g_size == PG_512G) ? PAGES_512G : PAGES_1G;
      va_base = VPN_W'(span * longint'(region + 1));
      gpn_base = VPN_W'(span * longint'(region + 4));
      vpn = va_base + ((vs_size > PG_4K) ? 52'h15 : 52'h0);
      gpn = gpn_base + (vpn - va_base);
      g_base = gpn - (gpn % VPN_W'(pages_of(g_size)));
      host = builder.alloc_host(int'(pages_of(g_size)), int'(pages_of(g_size)));
      builder.map(vs, va_base, PPN_W'(gpn_base), F_URWX, vs_size);
      builder.map(g, g_base, host, F_G_ALL, g_size);
      add_case(ctx, vpn, host + PPN_W'(gpn - g_base), (vs_size < g_size) ? vs_size : g_size);
    endfunction

    // V=1, VS stage over G stage, every mode pair and leaf size pair
    task test_walk_nested();
      vt_table_t g;
      vt_table_t vs;
      vt_context_t ctx;
      int region;
      int sizes[$];
      sizes = '{PG_4K, PG_4K, PG_2M, PG_4K, PG_4K, PG_2M, PG_2M, PG_2M, PG_1G, PG_2M, PG_2M,
                PG_1G, PG_1G, PG_1G};

      for (int pair = 0; pair < 4; pair++) begin
        g = builder.new_g(pair[1] ? AMODE_SV48 : AMODE_SV39);
        vs = builder.new_vs(pair[0] ? AMODE_SV48 : AMODE_SV39, g);
        ctx = make_context(1, 14'(pair + 1), 16'd1, vs, g);
        region = 0;
        for (int k = 0; k < sizes.size(); k += 2) begin
          map_nested(vs, g, ctx, region, sizes[k], sizes[k+1]);
          region++;
        end
        if (pair == 3) begin
          map_nested(vs, g, ctx, region, PG_512G, PG_2M);
          map_nested(vs, g, ctx, region + 1, PG_2M, PG_512G);
          map_nested(vs, g, ctx, region + 2, PG_512G, PG_512G);
        end
      end
      image.seal();
      start_block();
      run_cases();
    endtask

    // V=1 with one stage only: G only (vsatp Bare) and VS only (hgatp Bare)
    task test_walk_single();
      vt_table_t g;
      vt_table_t vs;
      vt_table_t none;
      vt_context_t ctx;
      bit [PPN_W-1:0] frame;
      none = '0;

      for (int mode = 0; mode < 2; mode++) begin
        g = builder.new_g(mode == 0 ? AMODE_SV39 : AMODE_SV48);
        ctx = make_context(1, 14'(10 + mode), 16'd0, none, g);
        frame = builder.alloc_host();
        builder.map(g, 52'h123, frame, F_G_ALL);
        add_case(ctx, 52'h123, frame, PG_4K);
        frame = builder.alloc_host(PAGES_2M, PAGES_2M);
        builder.map(g, 52'h1_0000, frame, F_G_ALL, PG_2M);
        add_case(ctx, 52'h1_0042, frame + 44'h42, PG_2M);
        frame = builder.alloc_host(PAGES_1G, PAGES_1G);
        builder.map(g, 52'h10_0000, frame, F_G_ALL, PG_1G);
        add_case(ctx, 52'h10_4321, frame + 44'h4321, PG_1G);
        // highest guest-physical page of the mode
        frame = builder.alloc_host();
        builder.map(g, (mode == 0) ? 52'h1fff_ffff : 52'h3f_ffff_ffff, frame, F_G_ALL);
        add_case(ctx, (mode == 0) ? 52'h1fff_ffff : 52'h3f_ffff_ffff, frame, PG_4K);

        vs = builder.new_vs(mode == 0 ? AMODE_SV39 : AMODE_SV48, bare_table());
        ctx = make_context(1, 14'(12 + mode), 16'd3, vs, bare_table());
        frame = builder.alloc_host();
        builder.map(vs, 52'h321, frame, F_URWX);
        add_case(ctx, 52'h321, frame, PG_4K);
        frame = builder.alloc_host(PAGES_2M, PAGES_2M);
        builder.map(vs, 52'h2_0000, frame, F_URWX, PG_2M);
        add_case(ctx, 52'h2_0101, frame + 44'h101, PG_2M);
      end
      image.seal();
      start_block();
      run_cases();
    endtask

    // No stage: identity on the hit lane, nothing cached
    task test_identity();
      vt_table_t none;
      vt_context_t ctxs[$];
      vt_l1_answer_t a;
      bit [VPN_W-1:0] vpns[$];
      none = '0;
      ctxs.push_back(make_context(0, 0, 16'd4, none, none));
      ctxs.push_back(make_context(1, 14'd9, 16'd4, none, none));
      vpns = '{52'h0, 52'h1_2345, 52'h0_0fff_ffff_ffff, 52'h1_0000_0000_0000, 52'hf_ffff_ffff_ffff};
      image.seal();
      start_block();
      foreach (ctxs[c]) begin
        foreach (vpns[k]) begin
          for (int round = 0; round < 2; round++) begin
            access(round, ctxs[c], vpns[k], (round == 0) ? load_u() : fetch_u(), a);
            if (vpns[k][VPN_W-1:PPN_W] != 0) expect_status(a, ST_AF, "identity above 56 bits");
            else expect_ok(a, vpns[k][PPN_W-1:0], SIZE_4K, "identity");
            expect_lane(a, LANE_HIT, "identity");
          end
        end
      end
      check(st.mem_reads == 0, "identity answers read memory");
    endtask

    // Walker overhead: the walk-lane answer, counted from 3 cycles after
    // acceptance and less the AXI round trips, within 3 cycles per read
    task walk_overhead_case(vt_context_t ctx, bit [VPN_W-1:0] vpn, string what);
      vt_l1_answer_t a;
      int tag;
      int first;
      int reads;
      longint unsigned accepted;
      longint unsigned trips;
      longint signed overhead;
      first = st.axi_log.size();
      tag = send(PORT_D, ctx, vpn, load_u());
      wait_done(PORT_D, tag);
      a = answer(PORT_D, tag);
      accepted = l1[1].accepted_at[tag];
      trips = 0;
      reads = 0;
      for (int k = first; k < st.axi_log.size(); k++) begin
        if (st.axi_log[k].ar_cycle >= accepted && st.axi_log[k].r_cycle <= a.cycle) begin
          trips += st.axi_log[k].r_cycle - st.axi_log[k].ar_cycle;
          reads++;
        end
      end
      overhead = longint'(a.cycle) - longint'(accepted + 3) - longint'(trips);
      $display("walker overhead %s: %0d reads, %0d cycles beyond the round trips", what, reads,
               overhead);
      check(a.lane == LANE_WALK && reads > 0, $sformatf("%s: no walk", what));
      check(overhead <= 3 * reads, $sformatf("%s: walker overhead %0d cycles for %0d reads", what,
                                             overhead, reads));
      wait_cycles(50);
    endtask

    task test_walk_overhead();
      vt_table_t s39;
      vt_table_t s48;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t c39;
      vt_context_t c48;
      vt_context_t cn;
      vt_context_t cn48;
      vt_table_t g48;
      vt_table_t vs48;
      s39 = builder.new_s1(AMODE_SV39);
      s48 = builder.new_s1(AMODE_SV48);
      c39 = make_context(0, 0, 16'd1, s39, bare_table());
      c48 = make_context(0, 0, 16'd2, s48, bare_table());
      for (int k = 0; k < 2; k++) begin
        builder.map(s39, 52'h100 + VPN_W'(k), builder.alloc_host(), F_URWX);
        builder.map(s48, 52'h100 + VPN_W'(k), builder.alloc_host(), F_URWX);
      end
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        cn = make_context(1, 14'd1, 16'd1, vs, g);
        g48 = builder.new_g(AMODE_SV48);
        vs48 = builder.new_vs(AMODE_SV48, g48);
        cn48 = make_context(1, 14'd2, 16'd1, vs48, g48);
        for (int k = 0; k < 2; k++) begin
          builder.map(vs, 52'h100 + VPN_W'(k), 44'h2_0000 + PPN_W'(k * 1024), F_URWX);
          builder.map(g, 52'h2_0000 + VPN_W'(k * 1024), builder.alloc_host(), F_G_ALL);
          builder.map(vs48, 52'h100 + VPN_W'(k), 44'h2_0000 + PPN_W'(k * 1024), F_URWX);
          builder.map(g48, 52'h2_0000 + VPN_W'(k * 1024), builder.alloc_host(), F_G_ALL);
        end
      end
      image.seal();
      mem_configure(40, 120, 0, 0);
      start_block();
      // cold walks, then a neighbour page that can use the walk caches
      for (int k = 0; k < 2; k++) begin
        walk_overhead_case(c39, 52'h100 + VPN_W'(k), $sformatf("Sv39 page %0d", k));
        walk_overhead_case(c48, 52'h100 + VPN_W'(k), $sformatf("Sv48 page %0d", k));
        if (hyp != 0) begin
          walk_overhead_case(cn, 52'h100 + VPN_W'(k), $sformatf("Sv39 over Sv39x4 page %0d", k));
          walk_overhead_case(cn48, 52'h100 + VPN_W'(k), $sformatf("Sv48 over Sv48x4 page %0d", k));
        end
      end
    endtask

    // walker overhead figures, per phase
    int six_walks;
    int six_waits;
    longint unsigned six_wait_cycles;
    longint signed six_margin;
    int six_over;
    int six_late_starts;
    int six_forced_walks;
    bit six_slot_holders[vt_context_t];
    longint signed six_most[int];
    longint signed six_most_raw[int];

    // requests sent on alternate ports and not yet answered
    function int open_requests(int tags[$]);
      int count;
      count = 0;
      foreach (tags[k]) if (!answer(k % 2, tags[k]).done) count++;
      return count;
    endfunction

    // AR handshakes by cycle, and the cycles in which every AXI ID is busy
    // and one of them holds a stale read
    int ar_ids[longint unsigned];
    bit ids_stale_full[longint unsigned];

    // stale reads of the last scan, first ARVALID and R beat
    longint unsigned stale_first[$];
    longint unsigned stale_beat[$];

    // fence acknowledges and walk-lane RETRY answers, and sweep-pass ends
    longint unsigned stale_moments[$];
    longint unsigned sweep_ends[$];

    // A read's ARVALID stays high from its first cycle to its handshake, so
    // the ARREADY-low run just before the handshake is its own.
    function longint unsigned first_valid(vt_axi_read_t read);
      longint unsigned c;
      c = read.ar_cycle;
      while (c > 0 && st.ar_stalled.exists(c - 1)) c--;
      return c;
    endfunction

    // An ID is busy from the first ARVALID of its read until 2 cycles after
    // the R beat. A read is stale when it was outstanding (first ARVALID to
    // R beat) at a fence acknowledge or a walk-lane RETRY.
    function void scan_axi(longint unsigned from, longint unsigned to);
      int busy_delta[longint unsigned];
      int stale_delta[longint unsigned];
      int busy;
      int stale;
      bit is_stale;
      longint unsigned low;
      longint unsigned high;
      ar_ids.delete();
      ids_stale_full.delete();
      stale_first.delete();
      stale_beat.delete();
      busy = 0;
      stale = 0;
      foreach (st.axi_log[k]) begin
        ar_ids[st.axi_log[k].ar_cycle] = int'(st.axi_log[k].id);
        low = first_valid(st.axi_log[k]);
        high = st.axi_log[k].r_cycle + 3;
        if (high <= from || low >= to) continue;
        is_stale = 0;
        foreach (stale_moments[m])
          if (stale_moments[m] >= low && stale_moments[m] <= st.axi_log[k].r_cycle) is_stale = 1;
        if (is_stale) begin
          stale_first.push_back(low);
          stale_beat.push_back(st.axi_log[k].r_cycle);
        end
        if (low <= from) begin
          busy++;
          if (is_stale) stale++;
        end else begin
          busy_delta[low]++;
          if (is_stale) stale_delta[low]++;
        end
        if (high < to) begin
          busy_delta[high]--;
          if (is_stale) stale_delta[high]--;
        end
      end
      for (longint unsigned c = from; c < to; c++) begin
        if (busy_delta.exists(c)) busy += busy_delta[c];
        if (stale_delta.exists(c)) stale += stale_delta[c];
        if (busy >= WALKS && stale > 0) ids_stale_full[c] = 1;
      end
    endfunction

    // Round trip of one read of a walk. We stretch it back from the AR
    // handshake over the AR channel's busy run (other IDs' handshakes, and
    // ARVALID high with ARREADY low), since the read may have queued that
    // long, but not past earliest, the walk's previous R beat or 3 cycles
    // after acceptance.
    function longint unsigned read_trip(vt_axi_read_t read, longint unsigned earliest,
                                        output longint unsigned start);
      start = read.ar_cycle;
      while (start > earliest &&
             ((ar_ids.exists(start - 1) && ar_ids[start - 1] != int'(read.id)) ||
              st.ar_stalled.exists(start - 1)))
        start--;
      return read.r_cycle - start;
    endfunction

    // Forced waits before a walk's first read, from 3 cycles after
    // acceptance to the start of that read's round trip. A cycle counts when
    // every ID is busy with a stale read among them, and for a context that
    // may wait for a slot every cycle counts up to the second sweep-pass end
    // after acceptance. With behind_stale set, for a request accepted while
    // WALKS-1 others were outstanding, every cycle also counts up to 2 cycles
    // after the R beat of a stale read first presented before the first
    // read, since walks queued behind it inside the block can hold the other
    // walker contexts. scan_axi must have covered the span.
    function longint unsigned forced_wait(longint unsigned accepted, longint unsigned first_start,
                                          bit slot_wait, bit behind_stale = 0);
      longint unsigned slot_end;
      longint unsigned stale_end;
      longint unsigned held;
      int ends;
      slot_end = accepted + 3;
      stale_end = 0;
      if (behind_stale)
        foreach (stale_first[k])
          if (stale_first[k] < first_start && stale_beat[k] + 3 > stale_end)
            stale_end = stale_beat[k] + 3;
      if (slot_wait) begin
        slot_end = first_start;
        ends = 0;
        foreach (sweep_ends[k]) begin
          if (sweep_ends[k] > accepted) ends++;
          if (ends == 2) begin
            if (sweep_ends[k] < slot_end) slot_end = sweep_ends[k];
            break;
          end
        end
      end
      held = 0;
      for (longint unsigned c = accepted + 3; c < first_start; c++)
        if (c < slot_end || c < stale_end || ids_stale_full.exists(c)) held++;
      return held;
    endfunction

    // sweep-pass ends, logged while sweep_watch is set
    bit sweep_watch;

    task watch_sweeps();
      longint unsigned seen;
      seen = st.events[EV_SWEEP];
      while (sweep_watch) begin
        if (st.events[EV_SWEEP] != seen) begin
          sweep_ends.push_back(st.cycle);
          seen = st.events[EV_SWEEP];
        end
        #10;
      end
    endtask

    // Walks of the listed pages, six at a time, and their overhead. With
    // stream set a new request goes out as soon as fewer than six are open,
    // so walks start while others are between reads.
    task overhead_walks(vt_context_t ctxs[$], bit [VPN_W-1:0] vpns[$], string phase, bit stream,
                        bit fences = 0);
      int tags[$];
      bit on_path[int][bit [PA_W-4:0]];
      int port;
      int first;
      int reads;
      int waited;
      int walk_id[$];
      bit [PA_W-1:0] leaf[$];
      vt_axi_read_t trip[$];
      vt_axi_read_t mine[$];
      vt_expect expected;
      vt_l1_answer_t a;
      longint unsigned run_start;
      longint unsigned accepted;
      longint unsigned after;
      longint unsigned earliest;
      longint unsigned start;
      longint unsigned trips;
      longint unsigned forced;
      longint unsigned raw_trips;
      longint signed overhead;
      longint signed raw_overhead;
      longint signed first_wait;
      bit slot_wait;
      string line;

      // expected last read of each walk
      foreach (vpns[k]) begin
        expected = model.translate(ctxs[k], vpns[k], load_u());
        check(expected.path.size() != 0, $sformatf("%s walk %0d: the model reads nothing", phase, k));
        leaf.push_back((expected.path.size() != 0) ? expected.path[expected.path.size()-1] : '0);
        foreach (expected.path[j]) on_path[k][expected.path[j][PA_W-1:3]] = 1;
      end

      first = st.axi_log.size();
      run_start = st.cycle;
      stale_moments.delete();
      sweep_ends.delete();
      sweep_watch = 1;
      fork
        watch_sweeps();
      join_none
      stream_stop = 0;
      if (fences) begin
        fork
          stream_fences(ctxs, leaf);
        join_none
      end
      foreach (vpns[k]) begin
        while (open_requests(tags) + stream_extra_open() >= WALKS ||
               (!stream && k % WALKS == 0 && open_requests(tags) != 0))
          #10;
        tags.push_back(send(k % 2, ctxs[k], vpns[k], load_u()));
      end
      foreach (tags[k]) wait_done(k % 2, tags[k]);
      stream_stop = 1;
      while (stream_fencing != 0) #10;

      // Every read of the run must be logged before the AXI IDs are counted,
      // including those of bystander requests still open.
      wait_idle();
      sweep_watch = 0;
      for (int k = first; k < st.axi_log.size(); k++) trip.push_back(st.axi_log[k]);
      trip.sort() with (item.ar_cycle);
      scan_axi(run_start, st.cycle);

      // A walk's ID is the one whose last read before the answer is at the
      // model's last PTE address for that page.
      foreach (tags[k]) begin
        a = answer(k % 2, tags[k]);
        walk_id.push_back(-1);
        for (int id = 0; id < WALKS; id++) begin
          mine = trip.find() with (int'(item.id) == id && item.r_cycle <= a.cycle);
          if (mine.size() != 0 && mine[mine.size()-1].addr == leaf[k]) walk_id[k] = id;
        end
      end

      foreach (tags[k]) begin
        port = k % 2;
        a = answer(port, tags[k]);
        accepted = l1[port].accepted_at[tags[k]];
        check(a.lane == LANE_WALK && a.rsp.status == ST_OK,
              $sformatf("%s walk %0d vpn %h: %s on the %s lane", phase, k, vpns[k],
                        status_name(a.rsp.status), (a.lane == LANE_HIT) ? "hit" : "walk"));
        if (walk_id[k] < 0) begin
          fail($sformatf("%s walk %0d vpn %h: no AXI ID ends with its last PTE read %h", phase, k,
                         vpns[k], leaf[k]));
          continue;
        end

        // An ID that an earlier walk of the wave used is taken over after that
        // walk's answer.
        after = 0;
        foreach (tags[other])
          if (other != k && walk_id[other] == walk_id[k] &&
              answer(other % 2, tags[other]).cycle < a.cycle &&
              answer(other % 2, tags[other]).cycle > after)
            after = answer(other % 2, tags[other]).cycle;
        mine = trip.find() with (int'(item.id) == walk_id[k] && item.r_cycle <= a.cycle &&
                                 item.r_cycle > after && on_path[k].exists(item.addr[PA_W-1:3]));

        // round trips, each stretched over the busy run before its handshake
        reads = mine.size();
        trips = 0;
        forced = 0;
        raw_trips = 0;
        earliest = accepted + 3;

        // A context may wait for a slot until its first request since the
        // reset has one.
        slot_wait = !six_slot_holders.exists(ctxs[k]);
        foreach (tags[other])
          if (ctxs[other] == ctxs[k] && l1[other % 2].accepted_at[tags[other]] < accepted)
            slot_wait = 0;

        foreach (mine[j]) begin
          trips += read_trip(mine[j], earliest, start);
          if (j == 0) begin
            first_wait = longint'(start) - longint'(accepted + 3) - 1;
            forced = forced_wait(accepted, start, slot_wait);
          end
          waited = int'(mine[j].ar_cycle - start);
          if (waited != 0) begin
            six_waits++;
            six_wait_cycles += longint'(waited);
          end
          raw_trips += mine[j].r_cycle - mine[j].ar_cycle;
          earliest = mine[j].r_cycle;
        end
        if (forced != 0) six_forced_walks++;
        trips += forced;
        overhead = longint'(a.cycle) - longint'(accepted + 3) - longint'(trips);
        raw_overhead = longint'(a.cycle) - longint'(accepted + 3) - longint'(raw_trips);

        // figures
        six_walks++;
        if (longint'(3 * reads) - overhead < six_margin) six_margin = longint'(3 * reads) - overhead;
        if (!six_most.exists(reads) || overhead > six_most[reads]) six_most[reads] = overhead;
        if (!six_most_raw.exists(reads) || raw_overhead > six_most_raw[reads])
          six_most_raw[reads] = raw_overhead;
        $display("%s walk %0d (%s, port %0d, ID %0d): %0d reads, overhead %0d, %0d over AR-to-R trips",
                 phase, k, ctx_text(ctxs[k]), port, walk_id[k], reads, overhead, raw_overhead);
        if (overhead > 3 * reads) six_over++;
        if (overhead > 3 * reads) begin
          // A walk that started late, behind six busy walks, meets the
          // bound once the wait before its first read is left out
          if (overhead - first_wait <= 3 * reads) six_late_starts++;
          fail($sformatf("%s walk %0d vpn %h: overhead %0d cycles for %0d reads with six walks, %0d of them before its first read",
                         phase, k, vpns[k], overhead, reads, first_wait));
          line = "";
          foreach (mine[j])
            line = {line, $sformatf(" %0d/%0d", mine[j].ar_cycle, mine[j].r_cycle)};
          $display("  accepted %0d, answered %0d, AR/R cycles%s", accepted, a.cycle, line);
        end
      end
      foreach (ctxs[k]) six_slot_holders[ctxs[k]] = 1;
      wait_idle();
      wait_cycles(20);
    endtask

    // Fences and slot kills beside a stream of walks. When the last R beat
    // of a walk arrives and no fence is in progress, a fence is presented 2
    // to 4 cycles later, 1 to 3 cycles after the walk's finish. It is an
    // address fence of the walk's own context in a 512 GiB region where no
    // walk runs (with or without the ASID), or a fence with no address of a
    // bystander context, which kills the bystander's slot. The bystander
    // then sends a request again to take a new slot, and that request counts
    // as one of the six walks.
    bit stream_stop;
    int stream_fencing;
    vt_context_t stream_bystander;
    int stream_extra_tags[$];
    int stream_offsets[int];
    int stream_address_fences;
    int stream_kills;

    function int stream_extra_open();
      int count;
      count = 0;
      foreach (stream_extra_tags[k]) if (!answer(PORT_I, stream_extra_tags[k]).done) count++;
      return count;
    endfunction

    function void stream_bystander_request();
      stream_extra_tags.push_back(send(PORT_I, stream_bystander,
                                       52'h7_7000 + VPN_W'($urandom_range(7)), load_u()));
    endfunction

    task stream_fences(vt_context_t ctxs[$], bit [PA_W-1:0] leaf[$]);
      vt_fence_t f;
      bit [VPN_W-1:0] far;
      longint unsigned beat;
      int walk;
      bit kill;
      stream_fencing = 1;
      stream_bystander_request();
      while (!stream_stop) begin
        #10;
        walk = -1;
        beat = st.beat_cycle;
        if (beat == st.cycle)
          foreach (leaf[k]) if (leaf[k][PA_W-1:3] == st.beat_addr[PA_W-1:3]) walk = k;
        if (walk < 0 || core.in_progress() || core.requests.size() != 0) continue;

        // A kill needs the bystander to hold a slot, which its answered
        // request shows. Every second fence is a kill where it can be, so
        // that a stream of short walks still meets a few.
        kill = $urandom_range(1) == 0 && stream_extra_open() == 0;
        far = (VPN_W'($urandom_range(1, 200)) << 27) + VPN_W'($urandom_range(511));
        if (kill) f = make_fence(FT_SFENCE, 0, 0, 1, stream_bystander.asid);
        else if (hyp != 0 && ctxs[walk].v)
          f = make_fence(FT_HVVMA, 1, far, $urandom_range(1), ctxs[walk].asid, 1, ctxs[walk].vmid);
        else f = make_fence(FT_SFENCE, 1, far, $urandom_range(1), ctxs[walk].asid);
        wait_cycles($urandom_range(2));
        fence_now(f);
        stale_moments.push_back(core.ack_cycle);
        stream_offsets[int'(core.present_cycle) - int'(beat)]++;
        if (kill) begin
          stream_kills++;
          stream_bystander_request();
        end else begin
          stream_address_fences++;
        end
      end
      stream_fencing = 0;
    endtask

    // Six walks at once over 40 to 120 cycles of memory latency. A phase is
    // 0 for waves with ARREADY high, 1 for waves with ARREADY stalls and R
    // gaps, 2 for a stream with ARREADY high, 3 for a stream with fences and
    // slot kills, and 4 for that stream with ARREADY stalls and R gaps.
    task overhead_phases(int phases[$]);
      localparam int WAVES = 6;
      vt_table_t s1[4];
      vt_table_t g[2];
      vt_context_t kinds[4];
      vt_context_t ctxs[$];
      bit [VPN_W-1:0] vpns[$];
      bit [VPN_W-1:0] last_vpn[4];
      bit [VPN_W-1:0] last_gpn[4];
      bit seen[4];
      bit [VPN_W-1:0] earlier_vpn[4];
      bit [VPN_W-1:0] earlier_gpn[4];
      bit earlier_seen[4];
      int plan_kind[$];
      bit [VPN_W-1:0] plan_vpn[$];
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      int kind;
      int page;
      string phase;
      string line;

      // two V=1 kinds over their own G stage when the build has it
      for (int k = 0; k < 4; k++) begin
        seen[k] = 0;
        if (hyp != 0 && k < 2) begin
          g[k] = builder.new_g(k == 0 ? AMODE_SV48 : AMODE_SV39);
          s1[k] = builder.new_vs(k == 0 ? AMODE_SV48 : AMODE_SV39, g[k]);
          kinds[k] = make_context(1, 14'(k + 1), 16'd1, s1[k], g[k]);
        end else begin
          s1[k] = builder.new_s1(k[0] ? AMODE_SV39 : AMODE_SV48);
          kinds[k] = make_context(0, 0, 16'(k + 1), s1[k], bare_table());
        end
      end

      // Most pages sit in their own 1 GiB region, with the guest page in its
      // own 2 MiB. The last two of a wave are neighbours of a page of their
      // context in the wave before, so that the walk caches give short walks.
      for (int wave = 0; wave < phases.size() * WAVES; wave++) begin
        earlier_vpn = last_vpn;
        earlier_gpn = last_gpn;
        earlier_seen = seen;
        for (int j = 0; j < 6; j++) begin
          page = wave * 6 + j;
          kind = (wave + j) % 4;
          if (j >= 4 && earlier_seen[kind]) begin
            vpn = earlier_vpn[kind] + 1;
            gpn = earlier_gpn[kind] + 1;
          end else begin
            vpn = (VPN_W'(page + 1) << 18) + VPN_W'(page);
            gpn = 52'h2_0000 + VPN_W'(page * 1024);
          end
          if (kinds[kind].v) begin
            builder.map(s1[kind], vpn, PPN_W'(gpn), F_URWX);
            builder.map(g[kind], gpn, builder.alloc_host(), F_G_ALL);
          end else begin
            builder.map(s1[kind], vpn, builder.alloc_host(), F_URWX);
          end
          seen[kind] = 1;
          last_vpn[kind] = vpn;
          last_gpn[kind] = gpn;
          plan_kind.push_back(kind);
          plan_vpn.push_back(vpn);
        end
      end
      // the bystander of the fence phases, on a table of its own
      foreach (phases[k])
        if (phases[k] >= 3 && stream_bystander.s1_mode == AMODE_BARE) begin
          vt_table_t t;
          t = builder.new_s1(AMODE_SV39);
          for (int j = 0; j < 8; j++) builder.map(t, 52'h7_7000 + VPN_W'(j), builder.alloc_host(), F_URWX);
          stream_bystander = make_context(0, 0, 16'd9, t, bare_table());
        end
      image.seal();
      start_block();
      six_slot_holders.delete();
      st.ar_trace = 1;

      foreach (phases[phase_index]) begin
        case (phases[phase_index])
          0: begin
            phase = "waves, ARREADY high";
            mem_configure(40, 120, 0, 0);
          end
          1: begin
            phase = "waves, backpressure";
            mem_configure(40, 120, 25, 25);
          end
          2: begin
            phase = "stream, ARREADY high";
            mem_configure(40, 120, 0, 0);
          end
          3: begin
            phase = "stream with fences, ARREADY high";
            mem_configure(40, 120, 0, 0);
          end
          default: begin
            phase = "stream with fences, backpressure";
            mem_configure(40, 120, 25, 25);
          end
        endcase
        stream_offsets.delete();
        stream_address_fences = 0;
        stream_kills = 0;
        six_walks = 0;
        six_waits = 0;
        six_wait_cycles = 0;
        six_margin = 1000;
        six_over = 0;
        six_late_starts = 0;
        six_forced_walks = 0;
        six_most.delete();
        six_most_raw.delete();
        wait_cycles(2);

        ctxs.delete();
        vpns.delete();
        for (int n = phase_index * WAVES * 6; n < (phase_index + 1) * WAVES * 6; n++) begin
          ctxs.push_back(kinds[plan_kind[n]]);
          vpns.push_back(plan_vpn[n]);
        end
        overhead_walks(ctxs, vpns, phase, phases[phase_index] >= 2, phases[phase_index] >= 3);
        if (phases[phase_index] >= 3) begin
          line = "";
          foreach (stream_offsets[n]) line = {line, $sformatf(" %0d:%0d", n, stream_offsets[n])};
          $display("walker overhead with six walks, %s: %0d address fences and %0d slot kills, presented N cycles after a walk's last R beat:%s",
                   phase, stream_address_fences, stream_kills, line);
          check(stream_address_fences >= 10 && stream_kills >= 3, $sformatf(
                "%s: only %0d address fences and %0d slot kills", phase, stream_address_fences,
                stream_kills));
        end

        line = "";
        foreach (six_most[reads])
          line = {line, $sformatf(" %0d/%0d/%0d", reads, six_most[reads], six_most_raw[reads])};
        $display("walker overhead with six walks, %s: %0d walks, %0d reads with %0d cycles of AR wait, %0d walks with a forced wait, least margin %0d",
                 phase, six_walks, six_waits, six_wait_cycles, six_forced_walks, six_margin);
        $display("walker overhead with six walks, %s: reads/most overhead/most over AR-to-R trips:%s",
                 phase, line);
        if (six_over != 0)
          $display("walker overhead with six walks, %s: %0d walks over the bound, %0d of them within it once the wait before the first read is left out",
                   phase, six_over, six_late_starts);
        check(six_over == six_late_starts, $sformatf(
              "%s: %0d walks over the bound even without the wait before their first read", phase,
              six_over - six_late_starts));
        check(six_walks == WAVES * 6,
              $sformatf("%s: %0d of %0d walks measured", phase, six_walks, WAVES * 6));
      end
      st.ar_trace = 0;
      st.ar_stalled.delete();
    endtask

    task test_walk_overhead_six();
      overhead_phases('{0, 1});
    endtask

    // A new walk starts each time one of six answers, so walks start while
    // the others are between reads
    task test_walk_overhead_stream();
      overhead_phases('{2});
    endtask

    task test_walk_overhead_stream_fence();
      overhead_phases('{3});
    endtask

    task test_walk_overhead_stream_stall();
      overhead_phases('{4});
    endtask

    // A second request for a page lands on each cycle around the end of the
    // first one's walk
    task test_walk_finish_race();
      vt_table_t s1;
      vt_context_t ctx;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      int first;
      int second;
      longint unsigned walk_time;
      s1 = builder.new_s1(AMODE_SV39);
      ctx = make_context(0, 0, 16'd1, s1, bare_table());
      frame = builder.alloc_host();
      builder.map(s1, 52'h321, frame, F_URWX);
      image.seal();
      mem_configure(60, 60, 0, 0);

      // calibrate with one walk
      start_block();
      access(PORT_D, ctx, 52'h321, load_u(), a);
      walk_time = a.cycle - l1[1].accepted_at[next_tag-1];
      for (int offset = -8; offset <= 12; offset++) begin
        start_block();
        first = send(PORT_D, ctx, 52'h321, load_u());
        wait_accepted(PORT_D, first);
        wait_cycles(int'(walk_time) + offset);
        second = send(PORT_I, ctx, 52'h321, load_u());
        wait_idle();
        expect_ok(answer(PORT_D, first), frame, SIZE_4K, "first request");
        expect_ok(answer(PORT_I, second), frame, SIZE_4K,
                  $sformatf("second request %0d cycles from the walk's end", offset));
      end
    endtask

    // Two slots fill different 4 KiB pages of one 2 MiB page in adjacent cycles
    task test_super_fill_pair();
      vt_table_t s1;
      vt_context_t ca;
      vt_context_t cb;
      bit [PPN_W-1:0] frame;
      int ta;
      int tb;
      vt_l1_answer_t a;
      s1 = builder.new_s1(AMODE_SV39);
      ca = make_context(0, 0, 16'd1, s1, bare_table());
      cb = make_context(0, 0, 16'd2, s1, bare_table());
      frame = builder.alloc_host(PAGES_2M, PAGES_2M);
      builder.map(s1, 52'h600, frame, F_URWX, PG_2M);
      image.seal();
      mem_configure(60, 60, 0, 0);
      for (int gap = 0; gap < 4; gap++) begin
        start_block();
        ta = send(PORT_I, ca, 52'h601, load_u());
        wait_cycles(gap);
        tb = send(PORT_D, cb, 52'h602, load_u());
        wait_idle();
        expect_ok(answer(PORT_I, ta), frame + 44'h1, SIZE_2M, "first superpage fill");
        expect_ok(answer(PORT_D, tb), frame + 44'h2, SIZE_2M, "second superpage fill");
        wait_cycles(50);
        for (int k = 0; k < 4; k++) begin
          access(k % 2, (k < 2) ? ca : cb, 52'h600 + VPN_W'(k * 7), load_u(), a);
          expect_ok(a, frame + PPN_W'(k * 7), SIZE_2M, "superpage after the pair of fills");
          expect_lane(a, LANE_HIT, "superpage after the pair of fills");
        end
      end
    endtask

    // G set in a pointer PTE makes the leaf below it global
    task test_global_pointer();
      vt_table_t s1;
      vt_context_t ctx[2];
      bit [PPN_W-1:0] frame;
      bit [63:0] pte;
      vt_l1_answer_t a;
      s1 = builder.new_s1(AMODE_SV39);
      frame = builder.alloc_host();
      builder.map(s1, 52'h100, frame, F_URWX);
      pte = builder.read_pte(s1, 52'h100, 1);
      builder.write_pte(s1, 52'h100, 1, pte | 64'(FLAG_G));
      for (int c = 0; c < 2; c++) ctx[c] = make_context(0, 0, 16'(c + 1), s1, bare_table());
      image.seal();
      start_block();
      for (int round = 0; round < 2; round++) begin
        for (int c = 0; c < 2; c++) begin
          access(c, ctx[c], 52'h100, load_u(), a);
          expect_ok(a, frame, SIZE_4K, "leaf under a global pointer");
          check(a.dropped || a.rsp.s1_perm == 6'b111111,
                $sformatf("leaf under a global pointer: s1_perm %b, expected 111111", a.rsp.s1_perm));
          wait_cycles(50);
        end
      end
    endtask

    // Event 0 counts every hit and event 1 every miss, one pulse each
    task test_hit_event_count();
      vt_table_t s1;
      vt_context_t ctx;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned hits;
      longint unsigned misses;
      s1 = builder.new_s1(AMODE_SV39);
      frame = builder.alloc_host();
      builder.map(s1, 52'h230, frame, F_URWX);
      ctx = make_context(0, 0, 16'd3, s1, bare_table());
      image.seal();
      start_block();

      // warm the page
      access(PORT_D, ctx, 52'h230, load_u(), a);
      expect_ok(a, frame, SIZE_4K, "first access");
      wait_cycles(50);

      hits = st.events[EV_HIT];
      misses = st.events[EV_MISS];
      for (int k = 0; k < 16; k++) begin
        access(k % 2, ctx, 52'h230, load_u(), a);
        expect_ok(a, frame, SIZE_4K, $sformatf("hit %0d", k));
        expect_lane(a, LANE_HIT, $sformatf("hit %0d", k));
      end
      wait_cycles(10);
      check(st.events[EV_HIT] - hits == 16,
            $sformatf("%0d hit events for 16 hits", st.events[EV_HIT] - hits));
      check(st.events[EV_MISS] == misses,
            $sformatf("%0d miss events for 16 hits", st.events[EV_MISS] - misses));
    endtask
