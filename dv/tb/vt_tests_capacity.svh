// Walk-cache capacity tests, included in vt_test

    localparam int WC_NLC = 0;
    localparam int WC_GTLB = 1;
    localparam int WC_IN = 0;
    localparam int WC_OUT = 1;
    localparam int WC_UNKNOWN = 2;
    localparam int WC_BLOCK_PAGES = 12;
    localparam int WC_POOL = 24;
    localparam int WC_POOL_REPS = 8;

    // A 2 MiB block of one context, and how many of its pages were probed
    typedef struct {
      int ci;
      bit [VPN_W-1:0] base;
      int used;
    } wc_block_t;

    test_space_t wc_spaces[$];
    wc_block_t wc_blocks[$];
    bit [VPN_W-1:0] wc_pool_base[$];
    int wc_pool_next[$];
    int wc_gtlb_first;
    int wc_port;

    // The caches as the ports show them. Each fill takes the next entry in
    // turn, so a cache holds its last 32 or 64 fills. The fills of one walk
    // form a group whose order inside the group we do not rely on, so a key
    // whose group straddles the oldest entry is unknown.
    int wc_count[2];
    int wc_from[string];
    int wc_to[string];
    int wc_refills[2];

    // outcomes
    int wc_start_seen[string];
    int wc_hits[2];
    int wc_misses[2];
    int wc_rewalks[2];
    int wc_probes;
    int wc_skipped;

    function int wc_entries(int cache);
      return (cache == WC_NLC) ? NLC_ENTRIES : GTLB_ENTRIES;
    endfunction

    function void wc_clear();
      wc_count = '{0, 0};
      wc_from.delete();
      wc_to.delete();
    endfunction

    function int wc_state(int cache, string key);
      int oldest;
      oldest = wc_count[cache] - wc_entries(cache);
      if (!wc_from.exists(key) || wc_to[key] < oldest) return WC_OUT;
      if (wc_from[key] >= oldest) return WC_IN;
      return WC_UNKNOWN;
    endfunction

    function void wc_fill(int cache, string keys[$]);
      foreach (keys[k]) begin
        if (wc_from.exists(keys[k])) wc_refills[cache]++;
        wc_from[keys[k]] = wc_count[cache];
        wc_to[keys[k]] = wc_count[cache] + keys.size() - 1;
      end
      wc_count[cache] += keys.size();
    endfunction

    // A first-stage table at a level is known by the address bits above the
    // range it maps
    function string wc_nlc_key(int ci, bit [VPN_W-1:0] vpn, int level);
      return $sformatf("n%0d.%0d.%h", ci, level, vpn >> (9 * (level + 1)));
    endfunction

    function string wc_gtlb_key(int ci, bit [VPN_W-1:0] gpn);
      return $sformatf("g%0d.%h", wc_spaces[ci].ctx.vmid, gpn);
    endfunction

    // A G-stage translation: no read on a hit, a walk from the G root on a miss
    function bit wc_gstage(int ci, bit [VPN_W-1:0] gpn, ref bit [PA_W-1:0] reads[$],
                           ref string gtlb_new[$], ref int gtlb_hits);
      string key;
      int state;
      key = wc_gtlb_key(ci, gpn);
      state = wc_state(WC_GTLB, key);
      if (state == WC_UNKNOWN) return 0;
      if (state == WC_IN) begin
        gtlb_hits++;
        return 1;
      end
      for (int l = levels_of(wc_spaces[ci].g.mode) - 1; l >= 0; l--)
        reads.push_back(pte_host(wc_spaces[ci].g, gpn, l));
      gtlb_new.push_back(key);
      return 1;
    endfunction

    // Reads of one walk from the cache contents. The walk starts at the
    // deepest cached table of its context, or at the root, and every pointer
    // it reads fills the table below. In a nested walk each guest-physical
    // address (the tables it reads and the final one) goes through the
    // G-stage TLB, except the table that the non-leaf cache gave.
    function bit wc_predict(int ci, bit [VPN_W-1:0] vpn, ref bit [PA_W-1:0] reads[$],
                            ref string nlc_new[$], ref string gtlb_new[$], output int start,
                            output int gtlb_hits);
      test_space_t s;
      int top;
      int state;
      bit cached;
      s = wc_spaces[ci];
      top = levels_of(s.s1.mode) - 1;
      reads.delete();
      nlc_new.delete();
      gtlb_new.delete();
      gtlb_hits = 0;
      start = top;
      cached = 0;
      for (int l = 0; l < top && !cached; l++) begin
        state = wc_state(WC_NLC, wc_nlc_key(ci, vpn, l));
        if (state == WC_UNKNOWN) return 0;
        if (state == WC_IN) begin
          start = l;
          cached = 1;
        end
      end
      for (int l = start; l >= 0; l--) begin
        if (s.nested && !(cached && l == start))
          if (!wc_gstage(ci, VPN_W'(builder.pte_addr(s.s1, vpn, l) >> 12), reads, gtlb_new,
                         gtlb_hits))
            return 0;
        reads.push_back(pte_host(s.s1, vpn, l));
        if (l > 0) nlc_new.push_back(wc_nlc_key(ci, vpn, l - 1));
      end
      if (s.nested)
        if (!wc_gstage(ci, VPN_W'(builder.read_pte(s.s1, vpn, 0) >> 10), reads, gtlb_new,
                       gtlb_hits))
          return 0;
      return 1;
    endfunction

    function string wc_reads_text(bit [PA_W-1:0] reads[$]);
      string text;
      text = "";
      foreach (reads[k]) text = {text, $sformatf(" %h", reads[k])};
      return text;
    endfunction

    // One access to a page no access has touched, so it misses both arrays
    // and walks. Its AXI reads must be exactly the predicted ones.
    task wc_probe(int ci, bit [VPN_W-1:0] vpn, string what);
      bit [PA_W-1:0] expected[$];
      bit [PA_W-1:0] seen[$];
      string nlc_new[$];
      string gtlb_new[$];
      int start;
      int gtlb_hits;
      int first;
      bit same;
      vt_l1_answer_t a;
      if (!wc_predict(ci, vpn, expected, nlc_new, gtlb_new, start, gtlb_hits)) begin
        fail($sformatf("%s: probe of vpn %h has no certain outcome", what, vpn));
        return;
      end
      wait_idle();
      first = st.axi_log.size();
      access(wc_port, wc_spaces[ci].ctx, vpn, load_u(), a);
      wc_port ^= 1;
      wait_cycles(4);
      for (int k = first; k < st.axi_log.size(); k++) seen.push_back(st.axi_log[k].addr);
      same = seen.size() == expected.size();
      foreach (expected[k])
        if (same && seen[k][PA_W-1:3] != expected[k][PA_W-1:3]) same = 0;
      expect_status(a, ST_OK, $sformatf("%s vpn %h", what, vpn));
      expect_lane(a, LANE_WALK, $sformatf("%s vpn %h", what, vpn));
      if (!same) begin
        fail($sformatf("%s (%s) vpn %h: %0d reads, expected %0d from level %0d with %0d G-stage TLB hits",
                       what, ctx_text(wc_spaces[ci].ctx), vpn, seen.size(), expected.size(),
                       start, gtlb_hits));
        $display("  expected:%s", wc_reads_text(expected));
        $display("  seen:    %s", wc_reads_text(seen));
      end

      // outcome counts
      wc_probes++;
      wc_start_seen[$sformatf("%0d levels from level %0d", levels_of(wc_spaces[ci].s1.mode), start)]++;
      if (start < levels_of(wc_spaces[ci].s1.mode) - 1) wc_hits[WC_NLC]++;
      foreach (nlc_new[k]) begin
        wc_misses[WC_NLC]++;
        if (wc_from.exists(nlc_new[k])) wc_rewalks[WC_NLC]++;
      end
      wc_hits[WC_GTLB] += gtlb_hits;
      foreach (gtlb_new[k]) begin
        wc_misses[WC_GTLB]++;
        if (wc_from.exists(gtlb_new[k])) wc_rewalks[WC_GTLB]++;
      end
      wc_fill(WC_NLC, nlc_new);
      wc_fill(WC_GTLB, gtlb_new);
    endtask

    // Probe a block's next page if its outcome is certain
    task wc_probe_block(int b, string what, output bit done);
      bit [PA_W-1:0] reads[$];
      string nlc_new[$];
      string gtlb_new[$];
      int start;
      int gtlb_hits;
      bit [VPN_W-1:0] vpn;
      done = 0;
      if (wc_blocks[b].used >= WC_BLOCK_PAGES) return;
      vpn = wc_blocks[b].base + VPN_W'((wc_blocks[b].used * 37 + 5) % 512);
      if (!wc_predict(wc_blocks[b].ci, vpn, reads, nlc_new, gtlb_new, start, gtlb_hits)) begin
        wc_skipped++;
        return;
      end
      wc_blocks[b].used++;
      wc_probe(wc_blocks[b].ci, vpn, what);
      done = 1;
    endtask

    // Contexts of the non-leaf cache phase and their blocks: Sv39 spaces with
    // three 2 MiB blocks in each of three 1 GiB regions, Sv48 spaces with two
    // blocks in each of two 1 GiB regions of two 512 GiB regions
    function void wc_nlc_space(test_space_t s);
      int ci;
      wc_block_t b;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      ci = wc_spaces.size();
      wc_spaces.push_back(s);
      b.ci = ci;
      b.used = 0;
      if (s.s1.mode == AMODE_SV39) begin
        for (int q = 1; q <= 3; q++)
          for (int r = 0; r < 3; r++) begin
            b.base = (VPN_W'(q) << 18) + (VPN_W'(r * 5 + q) << 9);
            wc_blocks.push_back(b);
          end
      end else begin
        for (int p = 1; p <= 2; p++)
          for (int q = 0; q < 2; q++)
            for (int r = 0; r < 2; r++) begin
              b.base = (VPN_W'(p) << 27) + (VPN_W'(q * 3 + p) << 18) + (VPN_W'(r * 7 + q) << 9);
              wc_blocks.push_back(b);
            end
      end

      // pages; two contexts can share one table
      foreach (wc_blocks[k]) begin
        if (wc_blocks[k].ci != ci) continue;
        for (int j = 0; j < WC_BLOCK_PAGES; j++) begin
          vpn = wc_blocks[k].base + VPN_W'((j * 37 + 5) % 512);
          if (builder.read_pte(s.s1, vpn, 0) != 0) continue;
          if (s.nested) begin
            gpn = 52'h2_0000 + VPN_W'(j % 4);
            builder.map(s.s1, vpn, PPN_W'(gpn), F_URWX);
          end else begin
            builder.map(s.s1, vpn, builder.alloc_host(), F_URWX);
          end
        end
      end
    endfunction

    // VS stage over a Bare G stage, or a V=0 space in the HYP=0 build
    function test_space_t wc_vs_only(bit [3:0] mode, bit [VMID_W-1:0] vmid, bit [ASID_W-1:0] asid);
      test_space_t s;
      if (hyp == 0) return new_space(0, mode, 0, asid);
      s.nested = 0;
      s.g = bare_table();
      s.s1 = builder.new_vs(mode, bare_table());
      s.ctx = make_context(1, vmid, asid, s.s1, bare_table());
      return s;
    endfunction

    // One VM of the G-stage TLB phase: two address spaces whose pages in one
    // 2 MiB block all map to a pool of guest pages
    function void wc_gtlb_vm(int vm);
      vt_table_t g;
      test_space_t s;
      bit [VPN_W-1:0] pool[WC_POOL];
      bit [VPN_W-1:0] vpn;
      int j;
      g = builder.new_g(vm[0] ? AMODE_SV48 : AMODE_SV39);
      for (int k = 0; k < WC_POOL; k++) begin
        pool[k] = 52'h2_0000 + VPN_W'(k * 3);
        builder.map(g, pool[k], builder.alloc_host(), F_G_ALL);
      end
      for (int asid = 1; asid <= 2; asid++) begin
        s = new_space(1, AMODE_SV39, 14'(11 + vm), 16'(asid), g);
        wc_spaces.push_back(s);
        wc_pool_base.push_back(52'h4_0000);
        for (int k = 0; k < WC_POOL; k++) wc_pool_next.push_back(0);
        for (int n = 0; n < WC_POOL_REPS; n++)
          for (int k = 0; k < WC_POOL; k++) begin
            j = n * WC_POOL + k;
            vpn = 52'h4_0000 + VPN_W'((j * 37 + 3) % 512);
            builder.map(s.s1, vpn, PPN_W'(pool[k]), F_URWX);
          end
      end
    endfunction

    // Probe guest page k of a VM through one of its spaces, on a page of that
    // space not yet touched
    task wc_probe_pool(int vm, int k, int pick, string what, output bit done);
      bit [PA_W-1:0] reads[$];
      string nlc_new[$];
      string gtlb_new[$];
      int start;
      int gtlb_hits;
      int ci;
      int n;
      bit [VPN_W-1:0] vpn;
      done = 0;
      for (int tries = 0; tries < 2 && !done; tries++) begin
        ci = wc_gtlb_first + vm * 2 + ((pick + tries) % 2);
        n = wc_pool_next[(ci - wc_gtlb_first) * WC_POOL + k];
        if (n >= WC_POOL_REPS) continue;
        vpn = wc_pool_base[ci - wc_gtlb_first] + VPN_W'(((n * WC_POOL + k) * 37 + 3) % 512);
        if (!wc_predict(ci, vpn, reads, nlc_new, gtlb_new, start, gtlb_hits)) begin
          wc_skipped++;
          return;
        end
        wc_pool_next[(ci - wc_gtlb_first) * WC_POOL + k]++;
        wc_probe(ci, vpn, what);
        done = 1;
      end
    endtask

    function void wc_report(string phase);
      string line;
      line = "";
      foreach (wc_start_seen[key]) line = {line, $sformatf(" %s: %0d,", key, wc_start_seen[key])};
      $display("walk caches, %s: %0d probes (%0d choices skipped as uncertain), walk starts:%s",
               phase, wc_probes, wc_skipped, line);
      $display("walk caches, %s: non-leaf cache %0d fills (%0d refills), %0d probes started below the root, %0d tables read again after eviction",
               phase, wc_count[WC_NLC], wc_refills[WC_NLC], wc_hits[WC_NLC], wc_rewalks[WC_NLC]);
      $display("walk caches, %s: G-stage TLB %0d fills (%0d refills), %0d hits, %0d misses, %0d translations walked again after eviction",
               phase, wc_count[WC_GTLB], wc_refills[WC_GTLB], wc_hits[WC_GTLB],
               wc_misses[WC_GTLB], wc_rewalks[WC_GTLB]);
    endfunction

    function void wc_reset_counts();
      wc_start_seen.delete();
      wc_hits = '{0, 0};
      wc_misses = '{0, 0};
      wc_rewalks = '{0, 0};
      wc_refills = '{0, 0};
      wc_probes = 0;
      wc_skipped = 0;
    endfunction

    // Fill the non-leaf cache and the G-stage TLB far past their sizes, one
    // walk at a time, and check every walk's reads against the caches'
    // replacement rule
    task test_wcache_capacity();
      int nlc_blocks;
      int order[$];
      int b;
      int vm;
      int k;
      bit done;

      // non-leaf cache phase: ten address spaces, two on one table
      begin
        test_space_t shared;
        shared = new_space(0, AMODE_SV39, 0, 16'd1);
        wc_nlc_space(shared);
        shared.ctx.asid = 16'd2;
        wc_nlc_space(shared);
        wc_nlc_space(new_space(0, AMODE_SV48, 0, 16'd3));
        wc_nlc_space(new_space(0, AMODE_SV39, 0, 16'd4));
        wc_nlc_space(wc_vs_only(AMODE_SV39, 14'd7, 16'd5));
        wc_nlc_space(wc_vs_only(AMODE_SV48, 14'd7, 16'd6));
        shared = new_space(1, AMODE_SV39, 14'd8, 16'd7);
        wc_nlc_space(shared);
        wc_nlc_space(new_space(1, AMODE_SV39, 14'd8, 16'd8, shared.g));
        wc_nlc_space(new_space(0, AMODE_SV48, 0, 16'd9));
        wc_nlc_space(new_space(0, AMODE_SV39, 0, 16'd10));
        if (hyp != 0)
          for (int j = 0; j < 4; j++) builder.map(shared.g, 52'h2_0000 + VPN_W'(j), builder.alloc_host(), F_G_ALL);
      end
      nlc_blocks = wc_blocks.size();

      // G-stage TLB phase: four VMs of two address spaces each
      wc_gtlb_first = wc_spaces.size();
      if (hyp != 0) for (int m = 0; m < 4; m++) wc_gtlb_vm(m);

      image.seal();
      mem_configure(20, 60, 0, 0);
      start_block();

      // blocks in rotation over the spaces, twice forward and once backward
      wc_clear();
      wc_reset_counts();
      for (int r = 0; r < 9; r++)
        for (int ci = 0; ci < wc_gtlb_first; ci++) begin
          int seen;
          seen = 0;
          foreach (wc_blocks[j])
            if (wc_blocks[j].ci == ci) begin
              if (seen == r) order.push_back(j);
              seen++;
            end
        end
      for (int pass = 0; pass < 3; pass++)
        for (int j = 0; j < order.size(); j++) begin
          b = (pass == 2) ? order[order.size() - 1 - j] : order[j];
          wc_probe_block(b, $sformatf("non-leaf cache pass %0d", pass), done);
        end
      for (int j = 0; j < 200; j++) begin
        done = 0;
        for (int tries = 0; tries < 50 && !done; tries++)
          wc_probe_block($urandom_range(nlc_blocks - 1), "non-leaf cache random", done);
      end
      wc_report("non-leaf cache phase");
      check(wc_count[WC_NLC] >= 3 * NLC_ENTRIES,
            $sformatf("%0d non-leaf cache fills, fewer than three times its size", wc_count[WC_NLC]));
      check(wc_hits[WC_NLC] != 0 && wc_rewalks[WC_NLC] != 0,
            "the non-leaf cache phase lacks walks that reuse a table or read one again");
      check(wc_start_seen.exists("3 levels from level 0") && wc_start_seen.exists("3 levels from level 1") &&
            wc_start_seen.exists("3 levels from level 2") && wc_start_seen.exists("4 levels from level 0") &&
            wc_start_seen.exists("4 levels from level 1") && wc_start_seen.exists("4 levels from level 2") &&
            wc_start_seen.exists("4 levels from level 3"),
            "some walk start level was never seen");
      if (hyp == 0) return;

      // The G-stage TLB phase starts from reset. Every space's first walk is
      // cold, then each space keeps its two tables in the non-leaf cache and
      // every later walk reads its leaf PTE and, on a miss, the G stage.
      start_block();
      wc_clear();
      wc_reset_counts();
      for (int ci = wc_gtlb_first; ci < wc_spaces.size(); ci++)
        wc_probe_pool((ci - wc_gtlb_first) / 2, 0, (ci - wc_gtlb_first) % 2, "G-stage TLB cold walk", done);

      // 96 guest pages in order twice, so the second pass misses throughout,
      // then backwards, where the last 64 hit and the rest miss
      for (int pass = 0; pass < 3; pass++)
        for (int j = 0; j < 4 * WC_POOL; j++) begin
          k = (pass == 2) ? 4 * WC_POOL - 1 - j : j;
          wc_probe_pool(k % 4, k / 4, pass, $sformatf("G-stage TLB pass %0d", pass), done);
          check(done, $sformatf("G-stage TLB pass %0d: no certain probe of guest page %0d of VM %0d",
                                pass, k / 4, k % 4));
        end
      for (int j = 0; j < 200; j++) begin
        done = 0;
        for (int tries = 0; tries < 50 && !done; tries++) begin
          vm = $urandom_range(3);
          wc_probe_pool(vm, $urandom_range(WC_POOL - 1), $urandom_range(1), "G-stage TLB random",
                        done);
        end
      end
      wc_report("G-stage TLB phase");
      check(wc_count[WC_GTLB] >= 3 * GTLB_ENTRIES,
            $sformatf("%0d G-stage TLB fills, fewer than three times its size", wc_count[WC_GTLB]));
      check(wc_hits[WC_GTLB] != 0 && wc_rewalks[WC_GTLB] != 0,
            "the G-stage TLB phase lacks walks that reuse a translation or walk one again");
    endtask
