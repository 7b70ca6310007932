// Address fences against walks: storms that must spare walks, and fences that
// must cancel them, included in vt_test

    bit storm_hold;
    vt_l1_answer_t a_scratch;
    bit storm_stop;
    bit storm_busy;
    int unsigned storm_fences;
    longint unsigned storm_cycles;
    longint unsigned storm_max_gap;

    // One walk as seen on AXI: first AR to last R of one ID within a wave
    typedef struct {
      longint unsigned first_ar;
      longint unsigned last_r;
      int reads;
    } axi_walk_t;

    function void axi_walks(int first, ref axi_walk_t walks[int]);
      int id;
      walks.delete();
      for (int k = first; k < st.axi_log.size(); k++) begin
        id = int'(st.axi_log[k].id);
        if (!walks.exists(id)) begin
          walks[id].first_ar = st.axi_log[k].ar_cycle;
          walks[id].last_r = st.axi_log[k].r_cycle;
          walks[id].reads = 0;
        end
        if (st.axi_log[k].ar_cycle < walks[id].first_ar) walks[id].first_ar = st.axi_log[k].ar_cycle;
        if (st.axi_log[k].r_cycle > walks[id].last_r) walks[id].last_r = st.axi_log[k].r_cycle;
        walks[id].reads++;
      end
    endfunction

    // A page number in region index `region` of the first-stage mode, with
    // the lower index bits from `low`
    function bit [VPN_W-1:0] region_page(bit [3:0] mode, int region, bit [VPN_W-1:0] low);
      int shift;
      shift = (mode == AMODE_SV48) ? 27 : 18;
      return (VPN_W'(region) << shift) | (low & ((VPN_W'(1) << shift) - 1));
    endfunction

    // Address fences for one context, presented every 20 to 200 cycles on
    // pages in first-stage regions 128 to 255, where no walk of the test runs
    task storm_run(vt_context_t ctx, bit [3:0] mode);
      longint unsigned next;
      longint unsigned last;
      bit [VPN_W-1:0] addr;
      vt_fence_t f;
      int unsigned done;
      next = st.cycle + $urandom_range(20, 200);
      last = 0;
      while (!storm_stop) begin
        #10;
        if (storm_hold) begin
          next = st.cycle + $urandom_range(20, 200);
          last = 0;
          continue;
        end
        storm_cycles++;
        if (st.cycle + 2 < next) continue;
        storm_busy = 1;
        addr = region_page(mode, $urandom_range(128, 255), {$urandom, $urandom});
        f = make_fence(FT_HVVMA, 1, addr, $urandom_range(1), ctx.asid, 1, ctx.vmid);
        done = core.completed;
        core.requests.push_back(f);
        while (core.completed == done) #10;
        storm_fences++;
        if (last != 0 && core.present_cycle - last > storm_max_gap)
          storm_max_gap = core.present_cycle - last;
        last = core.present_cycle;
        next = last + $urandom_range(20, 200);
        storm_busy = 0;
      end
    endtask

    // Nested walks of one context in waves of six, each from cold walk caches,
    // while the storm runs for at least 20,000 cycles. Every walk must end
    // without RETRY and fill.
    task fence_storm(bit [3:0] mode);
      localparam int WAVE = 6;
      localparam longint unsigned STORM_MIN = 20000;
      localparam longint unsigned WAVE_LIMIT = 20000;
      test_space_t sp;
      bit [VPN_W-1:0] pages[$];
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      bit [PPN_W-1:0] frames[$];
      vt_l1_answer_t a;
      axi_walk_t walks[int];
      int tags[WAVE];
      int first;
      int waves;
      int cold_reads;
      int min_reads;
      int max_reads;
      int long_reads;
      int p;
      longint unsigned start;
      longint unsigned walk_events;
      longint unsigned longest_axi;
      longint unsigned longest_request;
      bit stuck;

      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      sp = new_space(1, mode, 14'd9, 16'd3);
      for (int k = 0; k < 40 * WAVE; k++) begin
        // every page in a first-stage region of its own, under 128
        vpn = region_page(mode, 1 + k % 127, (VPN_W'(k * 37 % 512) << 18) | (VPN_W'(k * 5 % 512) << 9) |
                          VPN_W'(k % 512));
        gpn = (mode == AMODE_SV48) ? ((VPN_W'(k + 1) << 18) | VPN_W'(k % 512)) :
            ((VPN_W'(k + 256) << 9) | VPN_W'(k % 512));
        pages.push_back(vpn);
        frames.push_back(space_map(sp, vpn, gpn));
      end
      cold_reads = model.translate(sp.ctx, pages[0], load_u()).reads;
      image.seal();
      mem_configure(40, 120, 0, 0);
      st.busy_hint = 1;
      start_block();

      storm_hold = 1;
      storm_stop = 0;
      storm_busy = 0;
      storm_fences = 0;
      storm_cycles = 0;
      storm_max_gap = 0;
      fork
        storm_run(sp.ctx, mode);
      join_none

      waves = 0;
      p = 0;
      min_reads = 1000;
      max_reads = 0;
      long_reads = 0;
      longest_axi = 0;
      longest_request = 0;
      stuck = 0;
      while ((storm_cycles < STORM_MIN || waves < 4) && p + WAVE <= pages.size() && !stuck) begin
        // The storm pauses while hfence.gvma empties the walk caches and the
        // wave waits for its new slot, so that every walk of the wave starts cold.
        storm_hold = 1;
        while (storm_busy || core.in_progress() || core.requests.size() != 0) #10;
        fence_now(make_fence(FT_HGVMA, 0, 0, 0, 0, 1, sp.ctx.vmid));
        first = st.axi_log.size();
        walk_events = st.events[EV_WALK];
        for (int k = 0; k < WAVE; k++) tags[k] = send(k % 2, sp.ctx, pages[p + k], load_u());
        start = st.cycle;
        while (st.events[EV_WALK] < walk_events + WAVE && st.cycle < start + WAVE_LIMIT) #10;
        storm_hold = 0;

        start = st.cycle;
        for (int k = 0; k < WAVE; k++) begin
          while (!answer(k % 2, tags[k]).done && st.cycle < start + WAVE_LIMIT) #10;
          a = answer(k % 2, tags[k]);
          if (!a.done) begin
            fail($sformatf("wave %0d: the walk of vpn %h did not end within %0d cycles of the storm",
                           waves, pages[p + k], WAVE_LIMIT));
            stuck = 1;
            break;
          end
          expect_ok(a, frames[p + k], SIZE_4K, $sformatf("wave %0d page %0d", waves, k));
          expect_lane(a, LANE_WALK, $sformatf("wave %0d page %0d", waves, k));
          check(a.retries == 0, $sformatf(
                "wave %0d: vpn %h answered RETRY %0d times under fences outside its region", waves,
                pages[p + k], a.retries));
          if (k % 2 == 0) begin
            if (a.cycle - l1[0].accepted_at[tags[k]] > longest_request)
              longest_request = a.cycle - l1[0].accepted_at[tags[k]];
          end else if (a.cycle - l1[1].accepted_at[tags[k]] > longest_request) begin
            longest_request = a.cycle - l1[1].accepted_at[tags[k]];
          end
        end
        if (stuck) break;

        axi_walks(first, walks);
        foreach (walks[id]) begin
          if (walks[id].last_r - walks[id].first_ar > longest_axi) begin
            longest_axi = walks[id].last_r - walks[id].first_ar;
            long_reads = walks[id].reads;
          end
          if (walks[id].reads < min_reads) min_reads = walks[id].reads;
          if (walks[id].reads > max_reads) max_reads = walks[id].reads;
        end

        // every walk filled
        for (int k = 0; k < WAVE; k++)
          expect_hit(k % 2, sp.ctx, pages[p + k], frames[p + k], SIZE_4K, $sformatf(
                     "wave %0d page %0d after its walk", waves, k));
        p += WAVE;
        waves++;
      end
      storm_stop = 1;
      storm_hold = 0;
      wait fork;

      $display("fence storm %s: %0d waves of %0d nested walks (%0d reads cold, %0d to %0d reads seen)",
               (mode == AMODE_SV48) ? "Sv48 over Sv48x4" : "Sv39 over Sv39x4", waves, WAVE, cold_reads,
               min_reads, max_reads);
      $display("fence storm: %0d address fences in %0d storm cycles, at most %0d cycles apart",
               storm_fences, storm_cycles, storm_max_gap);
      $display("longest walk: %0d cycles from first AR to last R (%0d reads), %0d cycles from acceptance to answer with the slot wait",
               longest_axi, long_reads, longest_request);
      check(!stuck, "a walk never ended under the fence storm");
      check(storm_cycles >= STORM_MIN, $sformatf("the storm ran for %0d cycles only", storm_cycles));
      check(storm_fences >= STORM_MIN / 220, $sformatf("only %0d fences in the storm", storm_fences));
      check(max_reads >= 15, $sformatf("the longest walk made %0d reads", max_reads));
    endtask

    task test_fence_storm_sv39();
      fence_storm(AMODE_SV39);
    endtask

    task test_fence_storm_sv48();
      fence_storm(AMODE_SV48);
    endtask

    // Empty the walk caches and the arrays of the space's context, so that
    // its next walk reads every level
    task cold_caches(test_space_t sp);
      if (sp.nested) fence_now(make_fence(FT_HGVMA, 0, 0, 0, 0, 1, sp.ctx.vmid));
      else fence_now(space_fence(sp, 0, 0, 1));
    endtask

    // Wait until a walk started after log position first and AR count ars
    // has made progress: after > 0 waits for that many R beats, 0 for the
    // first AR, and -1 for the R beat of the last read of the cold path.
    task wait_progress(int first, longint unsigned ars, int after, vt_expect e, int t,
                       output bit seen);
      longint unsigned start;
      start = st.cycle;
      seen = 0;
      while (!seen && !l1[1].is_done(t) && st.cycle < start + 20000) begin
        #10;
        if (after > 0) seen = reads_since(first) >= after;
        else if (after == 0) seen = st.ar_reads > ars;
        else seen = read_logged(first, e.path[e.path.size()-1]);
      end
    endtask

    // the mapping change that fence_hit_case makes before its fence
    vt_table_t case_table;
    bit [VPN_W-1:0] case_leaf_vpn;
    int case_leaf_size;
    bit [PPN_W-1:0] case_leaf_ppn;

    // One request from cold caches, and an address fence while its walk runs
    // (see wait_progress, then delay cycles), with the leaf changed just
    // before the fence. A waiter answered after the fence was accepted must
    // have been answered RETRY, the cancelled walk must not fill, and the
    // page must end with the new frame, cached.
    task fence_hit_case(string what, test_space_t sp, bit [VPN_W-1:0] vpn, int after, int delay,
                        bit [VPN_W-1:0] fence_vpn, bit [PPN_W-1:0] new_frame,
                        bit [SIZE_W-1:0] size, bit must_retry, output vt_l1_answer_t a,
                        output longint unsigned accept_cycle);
      vt_expect e;
      vt_l1_answer_t again;
      int first;
      int t;
      bit seen;
      longint unsigned ars;
      longint unsigned walks;
      wait_idle();
      cold_caches(sp);
      e = model.translate(sp.ctx, vpn, load_u());
      first = st.axi_log.size();
      ars = st.ar_reads;
      walks = walks_seen();
      t = send(PORT_D, sp.ctx, vpn, load_u());
      wait_progress(first, ars, after, e, t, seen);
      check(seen, $sformatf("%s: the walk ended or stalled before the point of the fence", what));
      wait_cycles(delay);
      builder.map(case_table, case_leaf_vpn, case_leaf_ppn, F_URWX, case_leaf_size);
      fence_now(space_fence(sp, 1, fence_vpn, $urandom_range(1)));
      accept_cycle = core.accept_cycle;
      wait_done(PORT_D, t);
      a = answer(PORT_D, t);
      if (must_retry || a.cycle > accept_cycle)
        check(a.retries >= 1, $sformatf(
              "%s: the waiter was answered %s %0d cycles after the fence was accepted, with no RETRY",
              what, rsp_text(a.rsp), longint'(a.cycle) - longint'(accept_cycle)));
      if (a.retries == 0) begin
        // answered before the fence: the next access walks again
        access(PORT_D, sp.ctx, vpn, load_u(), again);
        expect_ok(again, new_frame, size, $sformatf("%s, access after the fence", what));
      end else begin
        expect_ok(a, new_frame, size, $sformatf("%s, reissue", what));
      end
      check(walks_seen() >= walks + 2, $sformatf(
            "%s: %0d walk, so the cancelled walk filled", what, walks_seen() - walks));
      wait_cycles(50);
      expect_hit(PORT_I, sp.ctx, vpn, new_frame, size, $sformatf("%s, after the new walk", what));
    endtask

    // Six requests for one page share a walk, and an address fence of the
    // page is presented `delta` cycles after the R beat of the walk's last
    // read, with the leaf changed just before it. The memory latency is
    // fixed, so the beat is known from the last AR. A waiter answered in P+2
    // or later (P the accept cycle) must get RETRY, and the walk must not fill.
    task fence_after_last_read(test_space_t sp, bit [VPN_W-1:0] vpn, int delta,
                               bit [PPN_W-1:0] new_frame, inout int retried);
      vt_expect e;
      vt_l1_answer_t a;
      int tags[6];
      int first;
      int early;
      int late;
      longint unsigned walks;
      longint unsigned last_ar;
      longint unsigned beat;
      longint unsigned start;
      longint unsigned latency;
      longint unsigned leaf_reads;
      bit [PA_W-1:0] leaf;
      wait_idle();
      cold_caches(sp);
      e = model.translate(sp.ctx, vpn, load_u());
      first = st.axi_log.size();
      walks = walks_seen();
      leaf = e.path[e.path.size() - 1];
      st.leaf_pte[leaf>>3] = 1;
      leaf_reads = st.leaf_reads;
      for (int k = 0; k < 6; k++) tags[k] = send(k % 2, sp.ctx, vpn, load_u());
      start = st.cycle;
      while (st.leaf_reads == leaf_reads && st.cycle < start + 20000) #10;
      st.leaf_pte.delete(leaf>>3);
      last_ar = st.cycle;
      check(st.leaf_reads != leaf_reads, $sformatf(
            "fence %0d cycles after the last R beat: the last PTE was never read", delta));
      latency = st.axi_log[first].r_cycle - st.axi_log[first].ar_cycle;
      beat = last_ar + latency;
      wait_until(beat + longint'(delta) - 2);
      builder.map(case_table, case_leaf_vpn, case_leaf_ppn, F_URWX, case_leaf_size);
      fence_now(space_fence(sp, 1, vpn, $urandom_range(1)));
      check(core.accept_cycle == beat + longint'(delta), $sformatf(
            "fence accepted %0d cycles after the last R beat, %0d wanted",
            longint'(core.accept_cycle) - longint'(beat), delta));
      wait_cycles(2);
      check(last_beat(first) + st.cycle - st.mem_cycle == beat, $sformatf(
            "last R beat in cycle %0d, predicted %0d", last_beat(first) + st.cycle - st.mem_cycle, beat));
      early = 0;
      late = 0;
      for (int k = 0; k < 6; k++) begin
        wait_done(k % 2, tags[k]);
        a = answer(k % 2, tags[k]);
        if (a.retries == 0) begin
          early++;
          check(a.cycle < core.accept_cycle + 2, $sformatf(
                "fence %0d cycles after the last R beat: a waiter was answered %s %0d cycles after the fence, with no RETRY",
                delta, rsp_text(a.rsp), a.cycle - core.accept_cycle));
        end else begin
          late++;
          expect_ok(a, new_frame, SIZE_4K, "reissue after the fence");
        end
      end
      if (late != 0) retried++;
      $display("fence %0d cycles after the last R beat: %0d waiters answered before P+2, %0d answered RETRY",
               delta, early, late);
      // the walk must not have filled: the next access walks unless a reissue did
      access(PORT_D, sp.ctx, vpn, load_u(), a);
      expect_ok(a, new_frame, SIZE_4K, "access after the fence");
      check(walks_seen() >= walks + 2, $sformatf(
            "fence %0d cycles after the last R beat: %0d walk, so the cancelled walk filled", delta,
            walks_seen() - walks));
      wait_cycles(50);
      expect_hit(PORT_I, sp.ctx, vpn, new_frame, SIZE_4K, "page after the new walk");
    endtask

    // Address fences that hit a walk: on its own page, on another 4 KiB page
    // under its 2 MiB leaf, and between its last PTE read and its fill
    task test_afence_hit_walk();
      test_space_t sp;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned accepted;
      int reads;
      int retried;
      sp = new_space(1, AMODE_SV39, 14'd5, 16'd1);
      // own page: 4 KiB pages in 2 MiB regions of their own
      for (int k = 0; k < 16; k++)
        void'(space_map(sp, 52'h4_0000 + (VPN_W'(k) << 9) + 52'h3, 52'h1_0000 + (VPN_W'(k) << 9) + 52'h3));
      // 2 MiB first-stage leaves, nested over 2 MiB G-stage leaves
      for (int k = 0; k < 4; k++) begin
        vpn = 52'h8_0000 + (VPN_W'(k) << 9);
        if (sp.nested) begin
          gpn = 52'h4_0000 + (VPN_W'(k) << 10);
          builder.map(sp.g, gpn, builder.alloc_host(PAGES_2M, PAGES_2M), F_G_ALL, PG_2M);
          builder.map(sp.g, gpn + 52'h200, builder.alloc_host(PAGES_2M, PAGES_2M), F_G_ALL, PG_2M);
          builder.map(sp.s1, vpn, PPN_W'(gpn), F_URWX, PG_2M);
        end else begin
          builder.map(sp.s1, vpn, builder.alloc_host(PAGES_2M, PAGES_2M), F_URWX, PG_2M);
        end
      end
      // last read to fill: 4 KiB pages
      for (int k = 0; k < 16; k++)
        void'(space_map(sp, 52'hc_0000 + (VPN_W'(k) << 9) + 52'h7, 52'h2_0000 + (VPN_W'(k) << 9) + 52'h7));
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      case_table = sp.s1;
      reads = model.translate(sp.ctx, 52'h4_0003, load_u()).reads;

      // own page, after the first AR and after each R beat but the last
      for (int k = 0; k < 16 && k < reads; k++) begin
        vpn = 52'h4_0000 + (VPN_W'(k) << 9) + 52'h3;
        frame = builder.alloc_host();
        if (sp.nested) begin
          gpn = 52'h3_0000 + (VPN_W'(k) << 9);
          builder.map(sp.g, gpn, frame, F_G_ALL);
          case_leaf_ppn = PPN_W'(gpn);
        end else begin
          case_leaf_ppn = frame;
        end
        case_leaf_vpn = vpn;
        case_leaf_size = PG_4K;
        fence_hit_case($sformatf("fence on its own page after %0d of %0d R beats", k, reads), sp, vpn, k, 0,
                       vpn, frame, SIZE_4K, 1, a, accepted);
      end

      // another 4 KiB page under the same 2 MiB leaf
      reads = model.translate(sp.ctx, 52'h8_0005, load_u()).reads;
      for (int k = 0; k < 4; k++) begin
        vpn = 52'h8_0000 + (VPN_W'(k) << 9) + VPN_W'(5 + k * 40);
        case_leaf_vpn = 52'h8_0000 + (VPN_W'(k) << 9);
        case_leaf_size = PG_2M;
        if (sp.nested) begin
          gpn = 52'h4_0000 + (VPN_W'(k) << 10) + 52'h200;
          frame = PPN_W'(builder.read_pte(sp.g, gpn, PG_2M) >> 10);
          case_leaf_ppn = PPN_W'(gpn);
        end else begin
          frame = builder.alloc_host(PAGES_2M, PAGES_2M);
          case_leaf_ppn = frame;
        end
        fence_hit_case($sformatf("fence on another page of its 2 MiB leaf after %0d R beats", k * (reads - 1) / 3),
                       sp, vpn, k * (reads - 1) / 3, 0, case_leaf_vpn + VPN_W'(300 - k),
                       frame + PPN_W'(5 + k * 40), SIZE_2M, 1, a, accepted);
      end

      // around the R beat of the last PTE read, with six waiters
      retried = 0;
      for (int k = 0; k < 16; k++) begin
        vpn = 52'hc_0000 + (VPN_W'(k) << 9) + 52'h7;
        frame = builder.alloc_host();
        if (sp.nested) begin
          gpn = 52'h5_0000 + (VPN_W'(k) << 9);
          builder.map(sp.g, gpn, frame, F_G_ALL);
          case_leaf_ppn = PPN_W'(gpn);
        end else begin
          case_leaf_ppn = frame;
        end
        case_leaf_vpn = vpn;
        case_leaf_size = PG_4K;
        fence_after_last_read(sp, vpn, k / 2 - 1, frame, retried);
      end
      check(retried != 0, "no fence around the last R beat met a waiter");
    endtask

    // A walk under an Sv48 512 GiB leaf and an address fence elsewhere in the
    // same 512 GiB: the walk must not fill
    task test_afence_terapage();
      test_space_t sp;
      bit [VPN_W-1:0] base;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] away;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned accepted;
      int after;
      sp = new_space(1, AMODE_SV48, 14'd6, 16'd2);
      // Nested, each terapage maps guest-physical 0 and moves to 512 GiB, and the
      // G stage maps the pages the test touches with 4 KiB leaves.
      for (int k = 0; k < 6; k++) begin
        base = VPN_W'(k + 2) << 27;
        vpn = base + (VPN_W'(3) << 18) + VPN_W'(5 + k);
        if (sp.nested) begin
          builder.map(sp.s1, base, 44'h0, F_URWX, PG_512G);
          builder.map(sp.g, vpn - base, builder.alloc_host(), F_G_ALL);
          builder.map(sp.g, (VPN_W'(1) << 27) + vpn - base, builder.alloc_host(), F_G_ALL);
        end else begin
          builder.map(sp.s1, base, builder.alloc_host(PAGES_512G, PAGES_512G), F_URWX, PG_512G);
        end
      end
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      case_table = sp.s1;

      for (int k = 0; k < 6; k++) begin
        base = VPN_W'(k + 2) << 27;
        vpn = base + (VPN_W'(3) << 18) + VPN_W'(5 + k);
        away = base + (VPN_W'(200 + k) << 18) + VPN_W'(77 * k);
        case_leaf_vpn = base;
        case_leaf_size = PG_512G;
        if (sp.nested) begin
          case_leaf_ppn = PPN_W'(1) << 27;
          frame = PPN_W'(builder.read_pte(sp.g, (VPN_W'(1) << 27) + vpn - base, PG_4K) >> 10);
          // after the first-stage leaf read (the fifth of nine) or later
          after = 5 + k % 4;
        end else begin
          case_leaf_ppn = builder.alloc_host(PAGES_512G, PAGES_512G);
          frame = case_leaf_ppn + PPN_W'(vpn - base);
          // the only read is in flight
          after = 0;
        end
        fence_hit_case($sformatf("terapage walk, fence 200 GiB away after %0d R beats", after), sp, vpn,
                       after, 0, away, frame, sp.nested ? SIZE_4K : SIZE_1G, 1, a, accepted);
      end
    endtask

    // Position in the cold path of one first-stage PTE read, plus one: the
    // R beats a walk has had once it has that PTE
    function int beats_to(test_space_t sp, bit [VPN_W-1:0] vpn, int level);
      vt_expect e;
      bit [PA_W-1:0] addr;
      e = model.translate(sp.ctx, vpn, load_u());
      addr = pte_host(sp.s1, vpn, level);
      foreach (e.path[k]) if (e.path[k] == addr) return k + 1;
      return -1;
    endfunction

    // One request and an address fence that must spare its walk, sent after
    // R beat `beats` once the walk has issued its next read (or after the
    // first AR for beats 0). The waiter must be answered without RETRY and
    // the walk must fill.
    task fence_spare_case(string what, test_space_t sp, bit [VPN_W-1:0] vpn, int beats,
                          bit [VPN_W-1:0] fence_vpn, bit [PPN_W-1:0] frame, bit cold,
                          output int reads, output int retries);
      vt_expect e;
      vt_l1_answer_t a;
      int first;
      int t;
      bit seen;
      longint unsigned ars;
      wait_idle();
      if (cold) cold_caches(sp);
      e = model.translate(sp.ctx, vpn, load_u());
      first = st.axi_log.size();
      ars = st.ar_reads;
      t = send(PORT_D, sp.ctx, vpn, load_u());
      wait_progress(first, ars, beats, e, t, seen);
      if (beats > 0) begin
        ars = st.ar_reads;
        while (st.ar_reads == ars && !l1[1].is_done(t)) #10;
      end
      check(seen && !l1[1].is_done(t), $sformatf("%s: the walk ended before the point of the fence", what));
      fence_now(space_fence(sp, 1, fence_vpn, $urandom_range(1)));
      wait_done(PORT_D, t);
      a = answer(PORT_D, t);
      reads = reads_since(first);
      retries = a.retries;
      expect_ok(a, frame, SIZE_4K, what);
      wait_cycles(50);
      expect_hit(PORT_I, sp.ctx, vpn, frame, SIZE_4K, $sformatf("%s, after its walk", what));
    endtask

    // Address fences that must spare a walk: outside the largest first-stage
    // leaf's region at any time, outside the 2 MiB region once the walk has
    // read its level-2 pointer, on another 4 KiB page once it has read its
    // level-1 pointer, and outside the 2 MiB region for a walk that starts
    // from the non-leaf cache
    task test_afence_spare_walk();
      test_space_t sp;
      bit [PPN_W-1:0] frame[64];
      bit [VPN_W-1:0] vpn[64];
      int reads;
      int cold;
      int retries;
      int beats;
      sp = new_space(1, AMODE_SV39, 14'd7, 16'd1);
      for (int k = 0; k < 64; k++) begin
        vpn[k] = (VPN_W'(2 + k) << 18) + (VPN_W'(k) << 9) + VPN_W'(9 + k);
        frame[k] = space_map(sp, vpn[k], (VPN_W'(k + 64) << 9) + VPN_W'(k));
      end
      // neighbours of the last eight, in another 2 MiB region of their 1 GiB
      for (int k = 56; k < 64; k++) void'(space_map(sp, vpn[k] + 52'h400, (VPN_W'(k + 160) << 9) + VPN_W'(k)));
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      cold = model.translate(sp.ctx, vpn[0], load_u()).reads;

      // another 1 GiB region, after the first AR and after every R beat but the last
      for (int k = 0; k < cold && k < 24; k++) begin
        fence_spare_case($sformatf("fence in another 1 GiB region after %0d R beats", k), sp, vpn[k], k,
                         vpn[k] + (VPN_W'(1) << 18) + 52'h33, frame[k], 1, reads, retries);
        check(retries == 0, $sformatf("walk answered RETRY %0d times for a fence in another 1 GiB region, after %0d R beats",
                                      retries, k));
      end

      // level-2 pointer read: another 2 MiB region of the same 1 GiB
      for (int k = 24; k < 40; k++) begin
        beats = beats_to(sp, vpn[k], 2) + (k - 24) % 4;
        if (beats >= cold) beats = cold - 1;
        fence_spare_case($sformatf("fence in another 2 MiB region after %0d R beats", beats), sp, vpn[k], beats,
                         vpn[k] + 52'h200 + 52'h11, frame[k], 1, reads, retries);
        check(retries == 0, $sformatf(
              "walk answered RETRY %0d times for a fence in another 2 MiB region after its level-2 pointer", retries));
      end

      // level-1 pointer read: another 4 KiB page of the same 2 MiB
      for (int k = 40; k < 56; k++) begin
        beats = beats_to(sp, vpn[k], 1) + (k - 40) % 4;
        if (beats >= cold) beats = cold - 1;
        fence_spare_case($sformatf("fence on another page of its 2 MiB after %0d R beats", beats), sp, vpn[k], beats,
                         vpn[k] + 52'h5, frame[k], 1, reads, retries);
        check(retries == 0, $sformatf(
              "walk answered RETRY %0d times for a fence on another 4 KiB page after its level-1 pointer", retries));
      end

      // A neighbour 2 MiB region walked first leaves the level-2 pointer in
      // the non-leaf cache, so the walk can start below the root. Only a walk
      // that did (fewer reads than cold) must be spared.
      for (int k = 56; k < 64; k++) begin
        wait_idle();
        cold_caches(sp);
        access(PORT_I, sp.ctx, vpn[k] + 52'h400, load_u(), a_scratch);
        fence_spare_case($sformatf("fence in another 2 MiB region, walk from the non-leaf cache, case %0d", k - 56),
                         sp, vpn[k], 0, vpn[k] + 52'h200 + 52'h11, frame[k], 0, reads, retries);
        $display("walk from the non-leaf cache: %0d reads (cold %0d), %0d RETRY", reads, cold, retries);
        if (reads < cold)
          check(retries == 0, $sformatf(
                "walk from the non-leaf cache answered RETRY %0d times for a fence in another 2 MiB region", retries));
      end
    endtask
