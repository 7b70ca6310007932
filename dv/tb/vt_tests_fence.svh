// Address fences against walks: storms that must spare walks, and fences that
// must cancel them, included in vt_test

    bit storm_hold;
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
    test_space_t storm_space;
    bit [VPN_W-1:0] storm_pages[$];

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
        // half the fences follow a change of the fenced page
        if ($urandom_range(1)) begin
          addr = storm_pages[$urandom_range(storm_pages.size() - 1)];
          builder.map(storm_space.s1, addr, PPN_W'(storm_space_gpn(addr)), F_URWX);
        end else begin
          addr = region_page(mode, $urandom_range(128, 255), {$urandom, $urandom});
        end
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

    // guest pages of the fenced pages, two each so that a change can move a page
    function bit [VPN_W-1:0] storm_space_gpn(bit [VPN_W-1:0] vpn);
      bit [VPN_W-1:0] old_gpn;
      old_gpn = VPN_W'(builder.read_pte(storm_space.s1, vpn, PG_4K) >> 10);
      if (old_gpn == 0) return 52'h7_0000 + (vpn & 52'hff0);
      return old_gpn ^ 52'h1;
    endfunction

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
      storm_space = sp;
      storm_pages.delete();
      for (int k = 0; k < 16; k++) begin
        vpn = region_page(mode, 128 + k * 8, {$urandom, $urandom});
        storm_pages.push_back(vpn);
        builder.map(sp.g, storm_space_gpn(vpn), builder.alloc_host(), F_G_ALL);
        builder.map(sp.g, storm_space_gpn(vpn) ^ 52'h1, builder.alloc_host(), F_G_ALL);
        builder.map(sp.s1, vpn, PPN_W'(storm_space_gpn(vpn)), F_URWX);
      end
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

        // every walk filled, once the last fill must have been written
        wait_cycles(50);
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
    // before the fence. A waiter answered after P+2 (P the accept cycle) must
    // have been answered RETRY, the cancelled walk must not fill, and the
    // page must end with the new frame, cached.
    task fence_hit_case(string what, test_space_t sp, bit [VPN_W-1:0] vpn, int after, int delay,
                        bit [VPN_W-1:0] fence_vpn, bit [PPN_W-1:0] new_frame,
                        bit [SIZE_W-1:0] size, bit must_retry, output vt_l1_answer_t a,
                        output longint unsigned accept_cycle, input bit cold = 1);
      vt_expect e;
      vt_l1_answer_t again;
      int first;
      int t;
      bit seen;
      longint unsigned ars;
      longint unsigned walks;
      wait_idle();
      if (cold) cold_caches(sp);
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
      // an answer seen up to P+2 comes from a check cycle no later than P+1
      if (must_retry || a.cycle > accept_cycle + 2)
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
    // fixed, so the beat is known from the last AR. A waiter answered in P+3
    // or later (P the accept cycle) must get RETRY, and the walk must not fill.
    task fence_after_last_read(test_space_t sp, bit [VPN_W-1:0] vpn, int delta,
                               bit [PPN_W-1:0] new_frame, inout int retried,
                               input vt_l1_req_t hot[$] = {});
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
      // hits on the instruction port every cycle keep the array busy, so the
      // fill can wait for its turn
      if (hot.size() != 0) begin
        l1[0].set_targets(hot);
        l1[0].issue_pct = 100;
        l1[0].add_random(150);
      end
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
          check(a.cycle <= core.accept_cycle + 2, $sformatf(
                "fence %0d cycles after the last R beat: a waiter was answered %s %0d cycles after the fence, with no RETRY",
                delta, rsp_text(a.rsp), a.cycle - core.accept_cycle));
        end else begin
          late++;
          expect_ok(a, new_frame, SIZE_4K, "reissue after the fence");
        end
      end
      if (late != 0) retried++;
      l1[0].stop_random();
      wait_idle();
      if (hot.size() != 0)
        $display("fence %0d cycles after the last R beat, hits on the other port: %0d waiters answered by P+2, %0d answered RETRY",
                 delta, early, late);
      else
        $display("fence %0d cycles after the last R beat: %0d waiters answered by P+2, %0d answered RETRY",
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
      test_space_t hot_space;
      vt_l1_req_t hot_list[$];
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
      // pages that hit, on another context
      hot_space = new_space(0, AMODE_SV39, 0, 16'd9);
      for (int k = 0; k < 8; k++) begin
        void'(space_map(hot_space, 52'h6000 + VPN_W'(k), 0));
        hot_list.push_back(make_req(hot_space.ctx, 52'h6000 + VPN_W'(k), load_u()));
      end
      // last read to fill: 4 KiB pages
      for (int k = 0; k < 16; k++)
        void'(space_map(sp, 52'hc_0000 + (VPN_W'(k) << 9) + 52'h7, 52'h2_0000 + (VPN_W'(k) << 9) + 52'h7));
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      case_table = sp.s1;
      foreach (hot_list[k]) void'(send(k % 2, hot_list[k].ctx, hot_list[k].vpn, load_u()));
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

      // around the R beat of the last PTE read, with six waiters, the second
      // half with hits on the other port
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
        if (k < 8) fence_after_last_read(sp, vpn, k - 1, frame, retried);
        else fence_after_last_read(sp, vpn, k - 9, frame, retried, hot_list);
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

    // A walk under an Sv39 1 GiB leaf, still at its level-2 PTE, and an
    // address fence in another 2 MiB block of the same 1 GiB: the walk must
    // not fill
    task test_afence_gigapage();
      test_space_t sp;
      bit [VPN_W-1:0] base;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] away;
      bit [VPN_W-1:0] old_guest;
      bit [VPN_W-1:0] new_guest;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned accepted;
      int after;
      sp = new_space(1, AMODE_SV39, 14'd9, 16'd6);
      // Nested, the leaf moves between two guest 1 GiB blocks, and the G
      // stage maps the page the test touches in each with a 4 KiB leaf.
      for (int k = 0; k < 6; k++) begin
        base = VPN_W'(k + 1) << 18;
        vpn = base + (VPN_W'(3 + k) << 9) + VPN_W'(5 + k);
        if (sp.nested) begin
          old_guest = VPN_W'(2 * k + 16) << 18;
          new_guest = VPN_W'(2 * k + 17) << 18;
          builder.map(sp.s1, base, PPN_W'(old_guest), F_URWX, PG_1G);
          builder.map(sp.g, old_guest + vpn - base, builder.alloc_host(), F_G_ALL);
          builder.map(sp.g, new_guest + vpn - base, builder.alloc_host(), F_G_ALL);
        end else begin
          builder.map(sp.s1, base, builder.alloc_host(PAGES_1G, PAGES_1G), F_URWX, PG_1G);
        end
      end
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      case_table = sp.s1;

      for (int k = 0; k < 6; k++) begin
        base = VPN_W'(k + 1) << 18;
        vpn = base + (VPN_W'(3 + k) << 9) + VPN_W'(5 + k);
        away = base + (VPN_W'(200 + 40 * k) << 9) + VPN_W'(77 * k);
        case_leaf_vpn = base;
        case_leaf_size = PG_1G;
        if (sp.nested) begin
          new_guest = VPN_W'(2 * k + 17) << 18;
          case_leaf_ppn = PPN_W'(new_guest);
          frame = PPN_W'(builder.read_pte(sp.g, new_guest + vpn - base, PG_4K) >> 10);
          // from the G-stage reads of the root table to the final G-stage walk
          after = k;
        end else begin
          case_leaf_ppn = builder.alloc_host(PAGES_1G, PAGES_1G);
          frame = case_leaf_ppn + PPN_W'(vpn - base);
          // the only read is in flight
          after = 0;
        end
        fence_hit_case($sformatf("1 GiB leaf walk, fence in another 2 MiB block after %0d R beats", after), sp,
                       vpn, after, 0, away, frame, sp.nested ? SIZE_4K : SIZE_1G, 1, a, accepted);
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
      vt_l1_answer_t neighbour;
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
        access(PORT_I, sp.ctx, vpn[k] + 52'h400, load_u(), neighbour);
        fence_spare_case($sformatf("fence in another 2 MiB region, walk from the non-leaf cache, case %0d", k - 56),
                         sp, vpn[k], 0, vpn[k] + 52'h200 + 52'h11, frame[k], 0, reads, retries);
        $display("walk from the non-leaf cache: %0d reads (cold %0d), %0d RETRY", reads, cold, retries);
        if (reads < cold)
          check(retries == 0, $sformatf(
                "walk from the non-leaf cache answered RETRY %0d times for a fence in another 2 MiB region", retries));
      end
    endtask

    // A V=1 context with no first stage: hfence.vvma with an address on the
    // pages of its walks, in flight and finished, must never RETRY it
    task test_afence_gonly();
      vt_table_t g[2];
      vt_context_t ctx[2];
      bit [VPN_W-1:0] pages[2][$];
      bit [VPN_W-1:0] vpn;
      int tags[$];
      int ports[$];
      int which;
      vt_l1_answer_t a;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      g[0] = builder.new_g(AMODE_SV48);
      g[1] = builder.new_g(AMODE_SV39);
      ctx[0] = make_context(1, 14'd11, 16'd0, bare_table(), g[0]);
      ctx[1] = make_context(1, 14'd12, 16'd0, bare_table(), g[1]);
      // a 512 GiB and a 1 GiB G-stage leaf, and 4 KiB pages elsewhere
      builder.map(g[0], VPN_W'(1) << 27, builder.alloc_host(PAGES_512G, PAGES_512G), F_G_ALL, PG_512G);
      builder.map(g[1], VPN_W'(3) << 18, builder.alloc_host(PAGES_1G, PAGES_1G), F_G_ALL, PG_1G);
      for (int k = 0; k < 12; k++) begin
        pages[0].push_back((VPN_W'(1) << 27) + VPN_W'(k * 4099));
        pages[1].push_back((VPN_W'(3) << 18) + VPN_W'(k * 1031));
        vpn = (VPN_W'(2 + k) << 18) + VPN_W'(k);
        builder.map(g[0], vpn, builder.alloc_host(), F_G_ALL);
        builder.map(g[1], vpn, builder.alloc_host(), F_G_ALL);
        pages[0].push_back(vpn);
        pages[1].push_back(vpn);
      end
      image.seal();
      mem_configure(40, 120, 0, 0);
      st.busy_hint = 1;
      start_block();

      for (int round = 0; round < 24; round++) begin
        tags.delete();
        ports.delete();
        for (int k = 0; k < 6; k++) begin
          which = (round + k) % 2;
          ports.push_back(k % 2);
          tags.push_back(send(k % 2, ctx[which], pages[which][(round * 7 + k) % pages[which].size()], load_u()));
        end
        wait_cycles($urandom_range(1, 150));
        which = round % 2;
        // own pages of walks in flight, or of pages already cached
        vpn = pages[which][(round * 7 + $urandom_range(5)) % pages[which].size()];
        fence_now(make_fence(FT_HVVMA, 1, vpn, $urandom_range(1), 16'd0, 1, ctx[which].vmid));
        wait_idle();
        foreach (tags[k]) begin
          a = answer(ports[k], tags[k]);
          check(a.retries == 0, $sformatf("G-only context answered RETRY after hfence.vvma of %h", vpn));
        end
        access(round % 2, ctx[which], vpn, load_u(), a);
        check(a.retries == 0, "G-only context answered RETRY after the fence");
      end
    endtask

    // Fences on a walk's own page around the walk's end, then a miss of
    // another page accepted in P+7 that may reuse the walk's index. The miss
    // is not exposed to the fence, so it must be answered without RETRY.
    task test_afence_free_race();
      test_space_t sp;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] other;
      bit [PA_W-1:0] leaf;
      vt_expect e;
      vt_l1_answer_t a;
      longint unsigned leaf_reads;
      longint unsigned beat;
      longint unsigned fence_cycle;
      int first;
      int t;
      int u;
      sp = new_space(1, AMODE_SV39, 14'd8, 16'd4);
      for (int k = 0; k < 40; k++) begin
        void'(space_map(sp, 52'h9_0000 + (VPN_W'(k) << 9), 52'h2_0000 + (VPN_W'(k) << 9)));
        void'(space_map(sp, 52'h9_0100 + (VPN_W'(k) << 9), 52'h2_0100 + (VPN_W'(k) << 9)));
      end
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();

      for (int k = 0; k < 40; k++) begin
        vpn = 52'h9_0000 + (VPN_W'(k) << 9);
        other = 52'h9_0100 + (VPN_W'(k) << 9);
        wait_idle();
        e = model.translate(sp.ctx, vpn, load_u());
        leaf = e.path[e.path.size() - 1];
        st.leaf_pte[leaf>>3] = 1;
        leaf_reads = st.leaf_reads;
        first = st.axi_log.size();
        t = send(PORT_D, sp.ctx, vpn, load_u());
        while (st.leaf_reads == leaf_reads) #10;
        st.leaf_pte.delete(leaf>>3);
        beat = st.cycle + 60;
        // from just before the last R beat to well after the fill
        fence_cycle = beat + longint'(k % 20) - 2;
        wait_until(fence_cycle - 2);
        fork
          fence_now(space_fence(sp, 1, vpn, k % 2));
        join_none
        wait_until(fence_cycle + 5);
        u = send(PORT_I, sp.ctx, other, load_u());
        wait_done(PORT_I, u);
        wait fork;
        a = answer(PORT_I, u);
        check(a.retries == 0, $sformatf("miss accepted after a fence %0d cycles from the last R beat answered RETRY",
                                        k % 20 - 2));
        check(l1[0].accepted_at[u] == fence_cycle + 7, $sformatf("miss accepted %0d cycles after the fence",
                                                                 l1[0].accepted_at[u] - fence_cycle));
        wait_done(PORT_D, t);
      end
    endtask

    // Misses that start from the non-leaf cache and reach L3 in each cycle
    // from P-2 to P+2 of an address fence on their 2 MiB block or on another
    // 2 MiB block of the same 1 GiB
    task test_afence_nlc_start();
      test_space_t sp;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] fenced;
      bit [PPN_W-1:0] frame;
      vt_l1_answer_t a;
      longint unsigned p;
      int cold;
      int first;
      int t;
      sp = new_space(0, AMODE_SV39, 0, 16'd3);
      for (int k = 0; k < 48; k++) void'(space_map(sp, 52'h4_0000 + VPN_W'(k), 0));
      for (int k = 0; k < 16; k++) void'(space_map(sp, 52'h4_0100 + VPN_W'(k), 0));
      void'(space_map(sp, 52'h4_0600, 0));
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      cold = model.translate(sp.ctx, 52'h4_0000, load_u()).reads;
      access(PORT_D, sp.ctx, 52'h4_0000, load_u(), a);

      for (int k = 0; k < 20; k++) begin
        vpn = 52'h4_0001 + VPN_W'(k);
        // (a) the same 2 MiB block, its leaf changed; (b) another 2 MiB block
        fenced = (k < 10) ? 52'h4_0100 + VPN_W'(k) : 52'h4_0600;
        if (k < 10) frame = space_map(sp, fenced, 0);
        wait_idle();
        wait_cycles(20);
        first = st.axi_log.size();
        p = st.cycle + 12;
        // accepted in p-5+d, so in L3 in p-2+d
        wait_until(p - 5 + longint'(k % 5) - 2);
        t = send(PORT_D, sp.ctx, vpn, load_u());
        fence_at(space_fence(sp, 1, fenced, k % 2), p);
        wait_done(PORT_D, t);
        a = answer(PORT_D, t);
        $display("miss in L3 at P offset %0d, fence %s: %0d reads (cold %0d), %0d RETRY", k % 5 - 2,
                 (k < 10) ? "in its 2 MiB" : "in another 2 MiB", reads_since(first), cold, a.retries);
        check(core.accept_cycle == p, $sformatf("fence accepted at %0d, wanted %0d", core.accept_cycle, p));
        if (k >= 10 && reads_since(first) < cold)
          check(a.retries == 0, $sformatf(
                "walk from the non-leaf cache, L3 at P offset %0d, answered RETRY for a fence in another 2 MiB block",
                k % 5 - 2));
        if (k < 10) begin
          access(PORT_I, sp.ctx, fenced, load_u(), a);
          expect_ok(a, frame, SIZE_4K, "fenced page after the acknowledge");
        end
      end
    endtask

    // Sv48 512 GiB leaf at VA 0: one 1 GiB piece already filled, a walk of
    // VA 0x40_0000_0000 in flight, the leaf changed, and sfence.vma of VA
    // 0x1000. The walk must not fill, and both pages give the new frame.
    task test_afence_piece_written();
      test_space_t sp;
      bit [PPN_W-1:0] old_big;
      bit [PPN_W-1:0] new_big;
      vt_l1_answer_t a;
      longint unsigned accepted;
      sp = new_space(0, AMODE_SV48, 0, 16'd5);
      old_big = builder.alloc_host(PAGES_512G, PAGES_512G);
      builder.map(sp.s1, 52'h0, old_big, F_URWX, PG_512G);
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();
      case_table = sp.s1;
      for (int round = 0; round < 4; round++) begin
        access(PORT_I, sp.ctx, 52'h2, load_u(), a);
        expect_ok(a, (round == 0 ? old_big : new_big) + 44'h2, SIZE_1G, "piece at VA 0x2000 before the change");
        new_big = builder.alloc_host(PAGES_512G, PAGES_512G);
        case_leaf_vpn = 0;
        case_leaf_size = PG_512G;
        case_leaf_ppn = new_big;
        fence_hit_case($sformatf("terapage walk with a piece cached, round %0d", round), sp,
                       52'h400_0000 + (VPN_W'(round) << 18), 0, round, 52'h1,
                       new_big + 44'h400_0000 + (PPN_W'(round) << 18), SIZE_1G, 1, a, accepted, 0);
        access(PORT_D, sp.ctx, 52'h2, load_u(), a);
        expect_ok(a, new_big + 44'h2, SIZE_1G, "piece at VA 0x2000 after the fence");
      end
    endtask

    // Two V=0 address spaces share a global leaf. A's walk ends around the
    // accept cycle P of an address fence that names no ASID, and B's first
    // request is accepted in P. After the acknowledge B gets the new frame.
    task global_new_slot(bit [3:0] mode);
      vt_table_t s1;
      vt_context_t a_ctx;
      vt_context_t b_ctx;
      bit [VPN_W-1:0] base;
      bit [VPN_W-1:0] walked;
      bit [VPN_W-1:0] fenced;
      bit [VPN_W-1:0] b_page;
      bit [PPN_W-1:0] frame;
      bit [PA_W-1:0] leaf;
      bit [SIZE_W-1:0] size;
      longint unsigned leaf_reads;
      longint unsigned p;
      vt_expect e;
      vt_l1_answer_t a;
      int ta;
      int tb;
      int level;
      int same_cycle;
      same_cycle = 0;
      s1 = builder.new_s1(mode);
      level = (mode == AMODE_SV48) ? PG_512G : PG_2M;
      base = (mode == AMODE_SV48) ? 52'h0 : 52'h200;
      walked = (mode == AMODE_SV48) ? 52'h400_0000 : 52'h305;
      fenced = (mode == AMODE_SV48) ? 52'h1 : 52'h201;
      b_page = (mode == AMODE_SV48) ? 52'h200_0000 : 52'h3ff;
      size = (mode == AMODE_SV48) ? SIZE_1G : SIZE_2M;
      frame = builder.alloc_host(pages_of(level), pages_of(level));
      builder.map(s1, base, frame, F_URWX | FLAG_G, level);
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      for (int k = 0; k < 21; k++) begin
        start_block();
        a_ctx = make_context(0, 0, 16'd1, s1, bare_table());
        b_ctx = make_context(0, 0, 16'(20 + k), s1, bare_table());
        e = model.translate(a_ctx, walked, load_u());
        leaf = e.path[e.path.size() - 1];
        st.leaf_pte[leaf>>3] = 1;
        leaf_reads = st.leaf_reads;
        ta = send(PORT_D, a_ctx, walked, load_u());
        while (st.leaf_reads == leaf_reads) #10;
        st.leaf_pte.delete(leaf>>3);
        // The walk ends two cycles after its R beat, and P goes from 3 cycles
        // after that to 3 before. B is presented from P-1 to P+1.
        p = st.cycle + 60 + 2 + 3 - longint'(k / 3);
        wait_until(p - 3 + longint'(k % 3));
        tb = send(PORT_I, b_ctx, b_page, load_u());
        wait_until(p - 2);
        frame = builder.alloc_host(pages_of(level), pages_of(level));
        builder.map(s1, base, frame, F_URWX | FLAG_G, level);
        fence_now(make_fence(FT_SFENCE, 1, fenced));
        wait_idle();
        $display("%s: A's walk ends at P offset %0d, B's first request accepted at P offset %0d",
                 (mode == AMODE_SV48) ? "Sv48" : "Sv39", k / 3 - 3,
                 longint'(l1[0].accepted_at[tb]) - longint'(core.accept_cycle));
        if (l1[0].accepted_at[tb] == core.accept_cycle) same_cycle++;
        foreach (l1[q]) begin
          access(q, b_ctx, walked, load_u(), a);
          expect_ok(a, frame + PPN_W'(walked - base), size, $sformatf("B, walked page, A's walk ending at P offset %0d", k / 3 - 3));
          access(q, b_ctx, b_page, load_u(), a);
          expect_ok(a, frame + PPN_W'(b_page - base), size, $sformatf("B, its own page, A's walk ending at P offset %0d", k / 3 - 3));
          access(q, a_ctx, fenced, load_u(), a);
          expect_ok(a, frame + PPN_W'(fenced - base), size, "A, fenced page");
        end
      end
      // The block may hold a request presented with a fence for a cycle, so P
      // itself is not always reached.
      $display("%s: B's first request accepted in the fence's accept cycle %0d times of 21",
               (mode == AMODE_SV48) ? "Sv48" : "Sv39", same_cycle);
    endtask

    task test_afence_global_new_slot();
      global_new_slot(AMODE_SV48);
      global_new_slot(AMODE_SV39);
    endtask

    // Fences without an address against a global superpage fill and a new
    // slot. Contexts A and B of one V and VMID share a global leaf (1 GiB, or
    // 512 GiB under Sv48). The leaf changes (or, for hfence.gvma, the G-stage
    // leaf under it) while A's walk runs, the fence is accepted in P at an
    // offset from A's last R beat, and B's first request takes a FREE slot in
    // P-1, P or P+1. After the acknowledge A and B must get the new frame.
    localparam int NEW_SLOT_LATENCY = 40;
    localparam int NEW_SLOT_SFENCE = 0;
    localparam int NEW_SLOT_HVVMA = 1;
    localparam int NEW_SLOT_HGVMA = 2;

    typedef struct packed {
      int kind;
      bit [3:0] mode;
      vt_context_t a;
      vt_context_t b;
      vt_table_t s1;
      vt_table_t g;
      int level;
      bit [VPN_W-1:0] base;
      bit [VPN_W-1:0] walked;
      bit [VPN_W-1:0] b_page;
      bit [1:0][VPN_W-1:0] guest;
      bit [1:0][PPN_W-1:0] host;
      int target;
      bit [PPN_W-1:0] frame;
      vt_fence_t fence;
    } new_slot_pass_t;

    new_slot_pass_t global_pass;

    // first walk-lane answer on the data port and first fill event of a case
    int unsigned new_slot_answers;
    int unsigned new_slot_retries;
    longint unsigned new_slot_fills;
    bit new_slot_answer_seen;
    bit new_slot_answer_retry;
    longint unsigned new_slot_answer_cycle;
    bit new_slot_fill_seen;
    longint unsigned new_slot_fill_cycle;

    task new_slot_tick();
      #10;
      if (!new_slot_answer_seen && l1[1].walk_answers != new_slot_answers) begin
        new_slot_answer_seen = 1;
        new_slot_answer_cycle = st.cycle;
        new_slot_answer_retry = l1[1].retries != new_slot_retries;
      end
      if (!new_slot_fill_seen && st.events[EV_ALLOC] + st.events[EV_MERGE] != new_slot_fills) begin
        new_slot_fill_seen = 1;
        new_slot_fill_cycle = st.cycle;
      end
    endtask

    task new_slot_until(longint unsigned at);
      while (st.cycle < at) new_slot_tick();
    endtask

    function string p_offset(longint offset);
      if (offset == 0) return "P";
      return (offset > 0) ? $sformatf("P+%0d", offset) : $sformatf("P%0d", offset);
    endfunction

    function string cycle_from(longint unsigned at, longint unsigned p);
      return p_offset(longint'(at) - longint'(p));
    endfunction

    function string new_slot_name();
      string kind;
      kind = (global_pass.kind == NEW_SLOT_SFENCE) ? "V=0 sfence.vma" :
          (global_pass.kind == NEW_SLOT_HVVMA) ? "V=1 hfence.vvma" : "V=1 hfence.gvma";
      return {(global_pass.mode == AMODE_SV48) ? "Sv48 " : "Sv39 ", kind};
    endfunction

    // Tables of one pass. Under V=1 the VS leaf points at one of two guest
    // regions, each mapped by a G-stage leaf of the same size.
    function void new_slot_setup(int kind, bit [3:0] mode);
      bit sv48;
      sv48 = mode == AMODE_SV48;
      global_pass.kind = kind;
      global_pass.mode = mode;
      global_pass.level = sv48 ? PG_512G : PG_1G;
      global_pass.base = sv48 ? 52'h0 : 52'h4_0000;
      global_pass.walked = global_pass.base + (sv48 ? 52'h400_0123 : 52'h2_0123);
      global_pass.b_page = sv48 ? (VPN_W'(1) << 27) + 52'h5 : 52'hc_0005;
      global_pass.target = 0;
      if (kind == NEW_SLOT_SFENCE) begin
        global_pass.g = bare_table();
        global_pass.s1 = builder.new_s1(mode);
        global_pass.a = make_context(0, 0, 16'd1, global_pass.s1, global_pass.g);
        global_pass.b = make_context(0, 0, 16'd2, global_pass.s1, global_pass.g);
        global_pass.frame = builder.alloc_host(pages_of(global_pass.level), pages_of(global_pass.level));
        builder.map(global_pass.s1, global_pass.base, global_pass.frame, F_URWX | FLAG_G, global_pass.level);
        builder.map(global_pass.s1, global_pass.b_page, builder.alloc_host(), F_URWX);
        global_pass.fence = make_fence(FT_SFENCE);
      end else begin
        global_pass.g = builder.new_g(mode);
        global_pass.s1 = builder.new_vs(mode, global_pass.g);
        global_pass.a = make_context(1, 14'd5, 16'd1, global_pass.s1, global_pass.g);
        global_pass.b = make_context(1, 14'd5, 16'd2, global_pass.s1, global_pass.g);
        for (int k = 0; k < 2; k++) begin
          global_pass.guest[k] = sv48 ? (VPN_W'(k + 1) << 27) : (VPN_W'(k + 4) << 18);
          global_pass.host[k] = builder.alloc_host(pages_of(global_pass.level), pages_of(global_pass.level));
          builder.map(global_pass.g, global_pass.guest[k], global_pass.host[k], F_G_ALL, global_pass.level);
        end
        global_pass.frame = global_pass.host[0];
        builder.map(global_pass.s1, global_pass.base, PPN_W'(global_pass.guest[0]), F_URWX | FLAG_G, global_pass.level);
        builder.map(global_pass.g, 52'h6_0005, builder.alloc_host(), F_G_ALL);
        builder.map(global_pass.s1, global_pass.b_page, 44'h6_0005, F_URWX);
        global_pass.fence = make_fence((kind == NEW_SLOT_HVVMA) ? FT_HVVMA : FT_HGVMA, 0, 0, 0, 0, 1, 14'd5);
      end
    endfunction

    // The change that the fence orders: a new frame for the first-stage
    // leaf, the VS leaf moved to the other guest region, or a new frame for
    // the G-stage leaf
    function void new_slot_change();
      case (global_pass.kind)
        NEW_SLOT_SFENCE: begin
          global_pass.frame = builder.alloc_host(pages_of(global_pass.level), pages_of(global_pass.level));
          builder.map(global_pass.s1, global_pass.base, global_pass.frame, F_URWX | FLAG_G, global_pass.level);
        end
        NEW_SLOT_HVVMA: begin
          global_pass.target = 1 - global_pass.target;
          global_pass.frame = global_pass.host[global_pass.target];
          builder.map(global_pass.s1, global_pass.base, PPN_W'(global_pass.guest[global_pass.target]), F_URWX | FLAG_G, global_pass.level);
        end
        default: begin
          global_pass.frame = builder.alloc_host(pages_of(global_pass.level), pages_of(global_pass.level));
          global_pass.host[global_pass.target] = global_pass.frame;
          builder.map(global_pass.g, global_pass.guest[global_pass.target], global_pass.frame, F_G_ALL, global_pass.level);
        end
      endcase
    endfunction

    // One case from reset: the fence is accepted `offset` cycles after A's
    // last R beat and B is presented `b_offset` cycles from P. The change is
    // made in P-1, so A reads the old leaf when its R beat is no later than
    // that.
    task new_slot_case(int offset, int b_offset, inout int reached, inout int reached_old);
      vt_expect e;
      vt_l1_answer_t a;
      bit [PA_W-1:0] leaf;
      bit [PPN_W-1:0] old_ppn;
      bit [PPN_W-1:0] new_ppn;
      longint unsigned leaf_reads;
      longint unsigned beat;
      longint unsigned seen_beat;
      longint unsigned p;
      longint unsigned start;
      int unsigned done;
      int first;
      int ta;
      int tb;
      string what;
      string result;
      string mark;
      bit hit;

      start_block();
      what = $sformatf("%s, fence %0d cycles from A's last R beat, B presented at %s",
                       new_slot_name(), offset, p_offset(b_offset));
      old_ppn = global_pass.frame + PPN_W'(global_pass.walked - global_pass.base);
      e = model.translate(global_pass.a, global_pass.walked, load_u());
      check(e.rsp.status == ST_OK && e.rsp.ppn == old_ppn && e.rsp.size == SIZE_1G, $sformatf(
            "%s: the model gives %s before the change, expected ppn %h", what, rsp_text(e.rsp), old_ppn));
      leaf = e.path[e.path.size() - 1];
      st.leaf_pte[leaf>>3] = 1;
      leaf_reads = st.leaf_reads;
      first = st.axi_log.size();
      new_slot_answers = l1[1].walk_answers;
      new_slot_retries = l1[1].retries;
      new_slot_fills = st.events[EV_ALLOC] + st.events[EV_MERGE];
      new_slot_answer_seen = 0;
      new_slot_answer_retry = 0;
      new_slot_fill_seen = 0;

      ta = send(PORT_D, global_pass.a, global_pass.walked, load_u());
      start = st.cycle;
      while (st.leaf_reads == leaf_reads && st.cycle < start + 20000) new_slot_tick();
      st.leaf_pte.delete(leaf>>3);
      if (st.leaf_reads == leaf_reads) begin
        fail($sformatf("%s: A's walk never read its last PTE", what));
        return;
      end
      // the R beat of an AR in cycle n comes in n + latency + 1
      beat = st.cycle + NEW_SLOT_LATENCY + 1;
      p = beat + longint'(offset);

      // B, the fence and the change in the order of their cycles
      new_slot_until(p - 3);
      if (b_offset < 0) tb = send(PORT_I, global_pass.b, global_pass.b_page, load_u());
      new_slot_until(p - 2);
      if (b_offset == 0) tb = send(PORT_I, global_pass.b, global_pass.b_page, load_u());
      done = core.completed;
      core.requests.push_back(global_pass.fence);
      new_slot_until(p - 1);
      new_slot_change();
      if (b_offset > 0) tb = send(PORT_I, global_pass.b, global_pass.b_page, load_u());
      while (core.completed == done) new_slot_tick();
      start = st.cycle;
      while ((!answer(PORT_D, ta).done || st.cycle < p + 8) && st.cycle < start + 20000) new_slot_tick();
      wait_done(PORT_D, ta);
      wait_done(PORT_I, tb);

      check(core.accept_cycle == p, $sformatf("%s: fence accepted at %s", what, cycle_from(core.accept_cycle, p)));
      seen_beat = 0;
      for (int k = first; k < st.axi_log.size() && seen_beat == 0; k++)
        if (st.axi_log[k].addr[PA_W-1:3] == leaf[PA_W-1:3]) seen_beat = st.axi_log[k].r_cycle + st.cycle - st.mem_cycle;
      check(seen_beat == beat, $sformatf("%s: A's last R beat at %s, predicted %s", what,
                                         cycle_from(seen_beat, p), cycle_from(beat, p)));

      // what the case reached
      a = answer(PORT_D, ta);
      if (!new_slot_answer_seen) result = "no answer";
      else if (new_slot_answer_retry) result = "RETRY";
      else if (a.rsp.status == ST_OK && a.rsp.ppn == old_ppn) result = "OK old frame";
      else if (a.rsp.status == ST_OK) result = "OK new frame";
      else result = rsp_text(a.rsp);
      hit = l1[0].accepted_at[tb] == p && new_slot_answer_seen && !new_slot_answer_retry &&
          (new_slot_answer_cycle == p + 1 || new_slot_answer_cycle == p + 2);
      mark = "";
      if (hit) begin
        mark = " (reached)";
        reached++;
        if (result == "OK old frame") reached_old++;
      end
      $display("%s: B accepted at %s, A's walk answered %s at %s, first fill at %s%s", what,
               cycle_from(l1[0].accepted_at[tb], p), result,
               new_slot_answer_seen ? cycle_from(new_slot_answer_cycle, p) : "-",
               new_slot_fill_seen ? cycle_from(new_slot_fill_cycle, p) : "-",
               mark);

      // B first, so that no later fill of A takes B's bit off the old entry
      new_ppn = global_pass.frame + PPN_W'(global_pass.walked - global_pass.base);
      foreach (l1[q]) begin
        access(q, global_pass.b, global_pass.walked, load_u(), a);
        expect_ok(a, new_ppn, SIZE_1G, $sformatf("%s: B after the acknowledge, port %0d", what, q));
        access(q, global_pass.a, global_pass.walked, load_u(), a);
        expect_ok(a, new_ppn, SIZE_1G, $sformatf("%s: A after the acknowledge, port %0d", what, q));
      end
      wait_idle();
    endtask

    task new_slot_pass(int kind, bit [3:0] mode);
      int reached;
      int reached_old;
      new_slot_setup(kind, mode);
      image.seal();
      mem_configure(NEW_SLOT_LATENCY, NEW_SLOT_LATENCY, 0, 0);
      st.busy_hint = 1;
      reached = 0;
      reached_old = 0;
      for (int offset = -2; offset <= 6; offset++)
        for (int b_offset = -1; b_offset <= 1; b_offset++)
          new_slot_case(offset, b_offset, reached, reached_old);
      $display("%s: B accepted in P with A's walk answered in P+1 or P+2 in %0d of 27 cases, %0d of them with the old frame",
               new_slot_name(), reached, reached_old);
      check(reached != 0, $sformatf(
            "%s: no case had B accepted in P with A's walk answered in P+1 or P+2", new_slot_name()));
      check(reached_old != 0, $sformatf(
            "%s: no case had B accepted in P with A's walk answered in P+1 or P+2 with the old frame",
            new_slot_name()));
    endtask

    task test_fence_global_new_slot();
      bit [3:0] modes[2];
      modes = '{AMODE_SV48, AMODE_SV39};
      foreach (modes[m]) begin
        new_slot_pass(NEW_SLOT_SFENCE, modes[m]);
        if (hyp == 0) begin
          $display("%s: the V=1 passes need HYP=1, skipped", (modes[m] == AMODE_SV48) ? "Sv48" : "Sv39");
          continue;
        end
        new_slot_pass(NEW_SLOT_HVVMA, modes[m]);
        new_slot_pass(NEW_SLOT_HGVMA, modes[m]);
      end
    endtask

    // Split pages and address fences, for the scoreboard's split-page rule:
    // a 1 GiB or 2 MiB VS leaf over smaller G pages walks and fills around a
    // fence outside its region (or inside it), while another walk of the
    // context waits, then a second fence follows. A context that never split
    // (a new ASID after the split one was retired) must see no RETRY.
    task test_afence_split_window();
      test_space_t sp;
      test_space_t fresh_space;
      vt_table_t vs2;
      vt_context_t later;
      bit [PA_W-1:0] leaf;
      bit [VPN_W-1:0] split_vpn;
      bit [VPN_W-1:0] slow_vpn;
      bit [VPN_W-1:0] fenced;
      longint unsigned leaf_reads;
      longint unsigned p;
      vt_expect e;
      vt_l1_answer_t a;
      int ts;
      int tw;
      int tl;
      longint unsigned walks;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      sp = new_space(1, AMODE_SV39, 14'd13, 16'd1);
      // 1 GiB VS leaf at VA 0x4000_0000 over 2 MiB G pages, 2 MiB VS leaves at
      // VA 0x8000_0000 over 4 KiB G pages, slow 4 KiB pages near VA 0x1000
      builder.map(sp.s1, 52'h4_0000, 44'h10_0000, F_URWX, PG_1G);
      for (int k = 0; k < 8; k++)
        builder.map(sp.g, 52'h10_0000 + VPN_W'(k * 512), builder.alloc_host(PAGES_2M, PAGES_2M), F_G_ALL, PG_2M);
      for (int k = 0; k < 8; k++) begin
        builder.map(sp.s1, 52'h8_0000 + VPN_W'(k * 512), 44'h20_0000 + PPN_W'(k * 512), F_URWX, PG_2M);
        builder.map(sp.g, 52'h20_0000 + VPN_W'(k * 512 + 1), builder.alloc_host(), F_G_ALL);
      end
      for (int k = 0; k < 16; k++) void'(space_map(sp, 52'h1 + (VPN_W'(k) << 9), 52'h30_0000 + VPN_W'(k)));
      vs2 = builder.new_vs(AMODE_SV39, sp.g);
      fresh_space = sp;
      fresh_space.s1 = vs2;
      fresh_space.ctx = make_context(1, 14'd13, 16'd7, vs2, sp.g);
      for (int k = 0; k < 8; k++) void'(space_map(fresh_space, 52'h2 + (VPN_W'(k) << 9), 52'h31_0000 + VPN_W'(k)));
      image.seal();
      mem_configure(60, 60, 0, 0);
      st.busy_hint = 1;
      start_block();

      for (int k = 0; k < 16; k++) begin
        wait_idle();
        cold_caches(sp);
        // the slow walk first, then the split walk, and the fence around the
        // split walk's last R beat
        slow_vpn = 52'h1 + (VPN_W'(k) << 9);
        split_vpn = (k < 8) ? 52'h4_0000 + VPN_W'(k * 512) : 52'h8_0001 + VPN_W'((k - 8) * 512);
        fenced = (k < 8) ? 52'h7_0000 : 52'h8_0200 + VPN_W'((k - 8) * 512) + 52'h4_0000;
        tw = send(PORT_I, sp.ctx, slow_vpn, load_u());
        wait_cycles(30);
        e = model.translate(sp.ctx, split_vpn, load_u());
        leaf = e.path[e.path.size() - 1];
        st.leaf_pte[leaf>>3] = 1;
        leaf_reads = st.leaf_reads;
        ts = send(PORT_D, sp.ctx, split_vpn, load_u());
        while (st.leaf_reads == leaf_reads && !l1[1].is_done(ts)) #10;
        st.leaf_pte.delete(leaf>>3);
        p = st.cycle + 60 + longint'(k % 4);
        wait_until(p - 2);
        fence_now(space_fence(sp, 1, fenced, 1));
        // a second fence outside every region, while the slow walk may still run
        tl = send(PORT_D, sp.ctx, slow_vpn + 52'h100, load_u());
        wait_cycles(k % 3);
        fence_now(space_fence(sp, 1, 52'hc_0000 + VPN_W'(k), 0));
        wait_idle();
        walks = walks_seen();
        access(PORT_D, sp.ctx, split_vpn, load_u(), a);
        $display("split walk %0d: fence at beat offset %0d, slow waiter %0d RETRY, split waiter %0d RETRY, %0d walks again",
                 k, k % 4, answer(PORT_I, tw).retries, answer(PORT_D, ts).retries, walks_seen() - walks);
      end

      // a context that never split must not inherit the split state
      wait_idle();
      fence_now(space_fence(sp, 0, 0, 0));
      wait_cycles(600);
      for (int k = 0; k < 8; k++) begin
        tw = send(k % 2, fresh_space.ctx, 52'h2 + (VPN_W'(k) << 9), load_u());
        wait_cycles($urandom_range(30, 300));
        fence_now(space_fence(fresh_space, 1, 52'hc_0000 + VPN_W'(k), k % 2));
        wait_done(k % 2, tw);
        check(answer(k % 2, tw).retries == 0, "new context answered RETRY for a fence outside its region");
      end
    endtask

    // Split page set too late for one address fence and seen by the next.
    // Context C walks VA 0x4000_1000 under a 2 MiB VS leaf over 4 KiB G pages,
    // and hfence.vvma of VA 0x8020_0000 is accepted in P at an offset from the
    // walk's last R beat, optionally with hits of another context on the
    // instruction port every cycle. After its acknowledge C waits on walks
    // from VA 0x1000 with a queued miss behind them, and hfence.vvma of VA
    // 0xC000_0000 follows. Each case prints the split answer and the first
    // fill event relative to P, and the RETRY answers of both fences.
    localparam int SPLIT_LATENCY = 60;
    vt_l1_req_t split_hot[$];
    longint split_nearest;

    task split_twice_case(test_space_t sp, int offset, bit hot, bit [VPN_W-1:0] split_vpn,
                          bit [PPN_W-1:0] split_frame, inout int reached);
      vt_expect e;
      vt_l1_answer_t a;
      bit [PA_W-1:0] leaf;
      longint unsigned leaf_reads;
      longint unsigned beat;
      longint unsigned p;
      longint unsigned p2;
      longint unsigned start;
      longint unsigned walks;
      longint unsigned walk_starts;
      longint unsigned answered;
      int unsigned done;
      int unsigned retries_before;
      int unsigned retries_first;
      int unsigned retries_second;
      int ts[6];
      int tw[$];
      int ports[$];
      int tq;
      string what;
      bit hit;

      wait_idle();
      cold_caches(sp);
      wait_cycles(20);
      what = $sformatf("first fence %0d cycles from the split walk's last R beat", offset);
      if (hot) what = {what, ", hits on the other port"};
      e = model.translate(sp.ctx, split_vpn, load_u());
      leaf = e.path[e.path.size() - 1];
      st.leaf_pte[leaf>>3] = 1;
      leaf_reads = st.leaf_reads;
      new_slot_answers = l1[1].walk_answers;
      new_slot_retries = l1[1].retries;
      new_slot_fills = st.events[EV_ALLOC] + st.events[EV_MERGE];
      new_slot_answer_seen = 0;
      new_slot_answer_retry = 0;
      new_slot_fill_seen = 0;
      walk_starts = walks_seen();

      // three waiters a port on the split page, then four slow walks
      for (int k = 0; k < 6; k++) ts[k] = send(hot ? PORT_D : k % 2, sp.ctx, split_vpn, load_u());
      tw.delete();
      ports.delete();
      start = st.cycle;
      while (st.leaf_reads == leaf_reads && st.cycle < start + 20000) begin
        new_slot_tick();
        if (st.cycle == start + 150)
          for (int k = 0; k < 4; k++) begin
            ports.push_back(k % 2);
            tw.push_back(send(k % 2, sp.ctx, 52'h1 + (VPN_W'(k) << 9), load_u()));
          end
      end
      st.leaf_pte.delete(leaf>>3);
      if (st.leaf_reads == leaf_reads || tw.size() == 0) begin
        fail($sformatf("%s: the split walk read its last PTE too early or never", what));
        return;
      end
      beat = st.cycle + SPLIT_LATENCY + 1;
      p = beat + longint'(offset);

      // first fence, outside the split leaf
      if (hot) begin
        new_slot_until(p - 12);
        l1[0].set_targets(split_hot);
        l1[0].issue_pct = 100;
        l1[0].add_random(40);
      end
      new_slot_until(p - 2);
      retries_before = l1[0].retries + l1[1].retries;
      done = core.completed;
      core.requests.push_back(make_fence(FT_HVVMA, 1, 52'h8_0200, offset[0], sp.ctx.asid, 1, sp.ctx.vmid));
      while (core.completed == done) new_slot_tick();
      check(core.accept_cycle == p, $sformatf("%s: accepted at %s", what, cycle_from(core.accept_cycle, p)));
      p = core.accept_cycle;
      new_slot_until(p + 12);
      l1[0].stop_random();
      foreach (ts[k]) wait_done(hot ? PORT_D : k % 2, ts[k]);

      // a sixth walk and a queued miss, then the second fence
      ports.push_back(PORT_D);
      tw.push_back(send(PORT_D, sp.ctx, 52'h1 + (VPN_W'(4) << 9), load_u()));
      tq = send(PORT_I, sp.ctx, 52'h1 + (VPN_W'(5) << 9), load_u());
      wait_accepted(PORT_I, tq);
      wait_cycles(4);
      retries_first = l1[0].retries + l1[1].retries - retries_before;
      answered = 0;
      foreach (tw[k]) if (answer(ports[k], tw[k]).done) answered++;
      fence_now(make_fence(FT_HVVMA, 1, 52'hc_0000, offset[1], sp.ctx.asid, 1, sp.ctx.vmid));
      p2 = core.accept_cycle;
      walk_starts = walks_seen() - walk_starts;
      wait_idle();
      retries_second = l1[0].retries + l1[1].retries - retries_before - retries_first;

      // the second fence ends the split page: the page walks again
      walks = walks_seen();
      access(PORT_D, sp.ctx, split_vpn, load_u(), a);
      expect_ok(a, split_frame, SIZE_4K, $sformatf("%s: split page after the second fence", what));
      check(walks_seen() > walks, $sformatf("%s: the split page hit after the second fence", what));

      // The set operation holds back fills that have not read by P, so the
      // nearest fill event at or after P+2 stands for a fill in P+2.
      hit = new_slot_answer_seen && new_slot_answer_cycle <= p + 2 && new_slot_fill_seen &&
          new_slot_fill_cycle >= p + 2 && retries_first == 0 && retries_second != 0;
      if (hit) begin
        reached++;
        if (split_nearest < 0 || longint'(new_slot_fill_cycle - p) < split_nearest)
          split_nearest = longint'(new_slot_fill_cycle - p);
      end
      $display("%s: split answered at %s, first fill event at %s, first fence %0d RETRY, second fence (P+%0d) %0d RETRY with %0d of 6 walks answered and %0d walk starts for 8 misses, split page walked again%s",
               what, new_slot_answer_seen ? cycle_from(new_slot_answer_cycle, p) : "-",
               new_slot_fill_seen ? cycle_from(new_slot_fill_cycle, p) : "-", retries_first,
               p2 - p, retries_second, answered, walk_starts, hit ? " (reached)" : "");
      if (new_slot_fill_seen && new_slot_fill_cycle >= p + 2)
        check(retries_first == 0, $sformatf(
              "%s: first fill event at %s, and C answered RETRY %0d times for the first fence",
              what, cycle_from(new_slot_fill_cycle, p), retries_first));
    endtask

    task test_afence_split_twice();
      test_space_t sp;
      test_space_t hot_space;
      vt_l1_answer_t a;
      bit [PPN_W-1:0] split_frame;
      int reached;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      sp = new_space(1, AMODE_SV39, 14'd14, 16'd3);
      builder.map(sp.s1, 52'h4_0000, 44'h20_0000, F_URWX, PG_2M);
      split_frame = builder.alloc_host();
      builder.map(sp.g, 52'h20_0001, split_frame, F_G_ALL);
      for (int k = 0; k < 6; k++) void'(space_map(sp, 52'h1 + (VPN_W'(k) << 9), 52'h30_0000 + VPN_W'(k)));
      hot_space = new_space(0, AMODE_SV39, 0, 16'd9);
      split_hot.delete();
      for (int k = 0; k < 8; k++) begin
        void'(space_map(hot_space, 52'h6000 + VPN_W'(k), 0));
        split_hot.push_back(make_req(hot_space.ctx, 52'h6000 + VPN_W'(k), load_u()));
      end
      image.seal();
      mem_configure(SPLIT_LATENCY, SPLIT_LATENCY, 0, 0);
      st.busy_hint = 1;
      start_block();
      foreach (split_hot[k]) begin
        access(k % 2, split_hot[k].ctx, split_hot[k].vpn, load_u(), a);
      end
      reached = 0;
      split_nearest = -1;
      for (int hot = 0; hot < 2; hot++)
        for (int offset = -2; offset <= 10; offset++)
          split_twice_case(sp, offset, hot[0], 52'h4_0001, split_frame, reached);
      $display("split answered by P+2 and filled from P+2 of the first fence, RETRY only from the second: %0d of 26 cases, nearest fill event P+%0d",
               reached, split_nearest);
      check(reached != 0, "no case had the split page filled from P+2 of the first fence with RETRY only from the second");
    endtask

    // Splinter flag across a reuse of the slot. Context A splinters its slot
    // and a fence without an address retires it. After the sweep a new
    // context K of the same VMID (or, at V=0, the same table kind) takes a
    // slot, and address fences outside K's region must never answer it RETRY.
    typedef struct {
      test_space_t a;
      test_space_t k;
      bit [VPN_W-1:0] split_vpn;
      bit [VPN_W-1:0] away[2];
      vt_fence_t retire;
      vt_table_t filler;
    } reuse_pass_t;

    function vt_fence_t reuse_fence(reuse_pass_t rp, int n);
      return space_fence(rp.k, 1, rp.away[n % 2] + VPN_W'(n * 7), n % 3 == 0);
    endfunction

    // K walks its pages under address fences outside its region
    task reuse_walks(reuse_pass_t rp, string what, int first);
      int t;
      for (int n = 0; n < 6; n++) begin
        t = send(n % 2, rp.k.ctx, 52'h1 + (VPN_W'(first + n) << 9), load_u());
        wait_cycles($urandom_range(20, 250));
        fence_now(reuse_fence(rp, n));
        wait_done(n % 2, t);
        check(answer(n % 2, t).retries == 0, $sformatf(
              "%s: K answered RETRY for %s", what, fence_text(reuse_fence(rp, n))));
      end
    endtask

    // The slot is FREE again when K's first request takes it
    task reuse_allocated(reuse_pass_t rp, string what);
      vt_l1_answer_t r;
      longint unsigned sweeps;
      start_block();
      access(PORT_D, rp.a.ctx, rp.split_vpn, load_u(), r);
      wait_cycles(20);
      sweeps = st.events[EV_SWEEP];
      fence_now(rp.retire);
      wait_sweep(sweeps);
      reuse_walks(rp, what, 0);
      $display("%s: K took a FREE slot after the sweep", what);
    endtask

    // Thirteen V=0 contexts and A hold slots, A is retired, and two more
    // contexts take the FREE slots, so that K's first request finds none and
    // reserves a slot. The address fence is accepted `offset` cycles from the
    // predicted end of the pass that A's slot is swept in. `expected` is 0 on
    // the calibration run, which measures that end from A's retirement.
    task reuse_reserved(reuse_pass_t rp, int offset, inout longint unsigned expected,
                        inout int reached);
      vt_l1_answer_t r;
      vt_context_t filler;
      longint unsigned sweeps;
      longint unsigned retired;
      longint unsigned sweep_end;
      longint unsigned walk_start;
      longint unsigned walks;
      longint unsigned p;
      int t;
      int u;
      string what;
      bit hit;
      what = $sformatf("reserved slot, fence %0d cycles from the pass end", offset);
      start_block();
      access(PORT_D, rp.a.ctx, rp.split_vpn, load_u(), r);
      for (int c = 0; c < 13; c++) begin
        filler = make_context(0, 0, 16'(c + 1), rp.filler, bare_table());
        access(c % 2, filler, 52'h55, load_u(), r);
      end
      access(PORT_I, rp.a.ctx, rp.split_vpn, load_u(), r);
      wait_idle();
      sweeps = st.events[EV_SWEEP];
      fence_now(rp.retire);
      retired = core.accept_cycle;
      for (int c = 13; c < 15; c++) begin
        u = send(c % 2, make_context(0, 0, 16'(c + 1), rp.filler, bare_table()), 52'h55, load_u());
        wait_accepted(c % 2, u);
      end
      wait_cycles(4);
      walks = walks_seen();
      t = send(PORT_D, rp.k.ctx, 52'h1, load_u());
      wait_accepted(PORT_D, t);

      sweep_end = 0;
      walk_start = 0;
      if (expected != 0) begin
        p = retired + expected + longint'(offset) - 1;
        if (p < st.cycle + 3) begin
          fail($sformatf("%s: K's request came after the fence's cycle", what));
          return;
        end
        fork
          fence_at(reuse_fence(rp, offset + 8), p);
        join_none
      end
      while (!answer(PORT_D, t).done) begin
        #10;
        if (sweep_end == 0 && st.events[EV_SWEEP] != sweeps) sweep_end = st.cycle;
        if (walk_start == 0 && walks_seen() != walks) walk_start = st.cycle;
      end
      wait fork;
      check(answer(PORT_D, t).retries == 0, $sformatf("%s: K's first request answered RETRY", what));
      if (sweep_end == 0) begin
        fail($sformatf("%s: no sweep pass ended before K was answered", what));
        return;
      end
      if (expected == 0) begin
        expected = sweep_end - retired;
        $display("reserved slot, calibration: pass end %0d cycles after A's retirement, K's walk started %0d cycles after it",
                 expected, longint'(walk_start) - longint'(sweep_end));
        return;
      end
      hit = sweep_end == core.accept_cycle + 1 && walk_start > sweep_end && walk_start <= sweep_end + 8;
      if (hit) reached++;
      $display("%s: pass end at %s, K's walk started at %s%s", what,
               cycle_from(sweep_end, core.accept_cycle),
               walk_start == 0 ? "-" : cycle_from(walk_start, core.accept_cycle), hit ? " (reached)" : "");
      reuse_walks(rp, what, 1);
    endtask

    task test_afence_flag_reuse();
      reuse_pass_t rp;
      vt_table_t vs;
      test_space_t k_space;
      longint unsigned expected;
      int reached;

      // V=0: a 512 GiB Sv48 leaf splits into 1 GiB pieces
      rp.a = new_space(0, AMODE_SV48, 0, 16'd1);
      builder.map(rp.a.s1, VPN_W'(1) << 27, builder.alloc_host(PAGES_512G, PAGES_512G), F_URWX, PG_512G);
      rp.k = new_space(0, AMODE_SV48, 0, 16'd2);
      for (int k = 0; k < 8; k++) void'(space_map(rp.k, 52'h1 + (VPN_W'(k) << 9), 0));
      rp.split_vpn = (VPN_W'(1) << 27) + (VPN_W'(5) << 18) + 52'h9;
      rp.away[0] = (VPN_W'(1) << 27) + 52'h3;
      rp.away[1] = VPN_W'(2) << 27;
      rp.retire = make_fence(FT_SFENCE, 0, 0, 1, 16'd1);
      rp.filler = builder.new_s1(AMODE_SV39);
      builder.map(rp.filler, 52'h55, builder.alloc_host(), F_URWX);
      if (hyp == 0) begin
        image.seal();
        mem_configure(40, 40, 0, 0);
        st.busy_hint = 1;
        reuse_allocated(rp, "V=0 Sv48, sfence.vma");
        $display("the V=1 passes need HYP=1, skipped");
        return;
      end

      // V=1: a 2 MiB VS leaf over 4 KiB G pages, K on VS tables of its own
      begin
        reuse_pass_t v0;
        v0 = rp;
        rp.a = new_space(1, AMODE_SV39, 14'd9, 16'd1);
        builder.map(rp.a.s1, 52'h4_0000, 44'h20_0000, F_URWX, PG_2M);
        builder.map(rp.a.g, 52'h20_0009, builder.alloc_host(), F_G_ALL);
        vs = builder.new_vs(AMODE_SV39, rp.a.g);
        k_space = rp.a;
        k_space.s1 = vs;
        k_space.ctx = make_context(1, 14'd9, 16'd2, vs, rp.a.g);
        rp.k = k_space;
        for (int k = 0; k < 8; k++) void'(space_map(rp.k, 52'h1 + (VPN_W'(k) << 9), 52'h31_0000 + VPN_W'(k)));
        rp.split_vpn = 52'h4_0009;
        rp.away[0] = 52'h4_0003;
        rp.away[1] = 52'hc_0000;
        rp.retire = make_fence(FT_HVVMA, 0, 0, 1, 16'd1, 1, 14'd9);
        image.seal();
        mem_configure(40, 40, 0, 0);
        st.busy_hint = 1;
        reuse_allocated(v0, "V=0 Sv48, sfence.vma");
      end
      reuse_allocated(rp, "V=1 Sv39, hfence.vvma");
      rp.retire = make_fence(FT_HGVMA, 0, 0, 0, 0, 1, 14'd9);
      reuse_allocated(rp, "V=1 Sv39, hfence.gvma");

      rp.retire = make_fence(FT_HVVMA, 0, 0, 1, 16'd1, 1, 14'd9);
      expected = 0;
      reached = 0;
      for (int offset = -4; offset <= 4; offset++) reuse_reserved(rp, (offset == -4) ? 0 : offset, expected, reached);
      $display("reserved slot: pass end in P+1 of the address fence with K's walk after it in %0d of 8 cases", reached);
      check(reached != 0, "no case had the reserved slot's pass end in P+1 of an address fence");
    endtask
