// Fence acknowledge against a full walk lane, included in vt_test

    // One fence form of fence_ack_busy_lane, with what its rounds measured
    typedef struct {
      bit [FT_W-1:0] kind;
      bit use_addr;
      bit use_id;
      int rounds;
      int spared;
      int worst_ack;
      int worst_round;
      int retried;
      int late;
      int last_retry;
      int held_back;
      int worst_delay;
      int joins;
      int beyond;
    } busy_form_t;

    // One round on one port. The marked IDs wait on `cancelled` walks, or
    // queue behind the walker when it is 0, and the cancelled walks' reads
    // return in P+hold. The other IDs wait on at most `walks` walks that
    // finish one a cycle from P+first_finish, and the other port's walk that
    // new requests join finishes in P+joined_finish.
    typedef struct {
      int port;
      int marked;
      int cancelled;
      int walks;
      int first_finish;
      int joined_finish;
      int hold;
    } busy_round_t;

    localparam int BUSY_LEAD = 60;
    localparam int BUSY_ROUNDS = 56;
    localparam int BUSY_PAGES_PER_ROUND = 10;
    localparam int BUSY_FILLER_GAP = 4;
    localparam int BUSY_U_REGION = 250;

    // covered spaces (V=0, V=1 for hfence.vvma, V=1 for hfence.gvma) and
    // unaffected ones (V=0, V=1 with no G stage)
    test_space_t busy_a[3];
    test_space_t busy_u[2];
    int busy_region[3];
    int busy_page[2];
    int busy_ack_count[int][int];

    // The cancelled walks' pages lie in a 1 GiB region of their own in every
    // round, in two 2 MiB blocks, so their walks read the root first.
    function bit [VPN_W-1:0] busy_a_page(int region, int which);
      return region_page(AMODE_SV39, region, 52'h123 + VPN_W'(which) * 52'h200);
    endfunction

    function bit [VPN_W-1:0] busy_a_gpn(int region, int which);
      return 52'h10_0000 + VPN_W'(2 * region + which);
    endfunction

    function bit [VPN_W-1:0] busy_u_page(int k);
      return region_page(AMODE_SV39, BUSY_U_REGION, 52'h40 + VPN_W'(k));
    endfunction

    function bit [VPN_W-1:0] busy_next_u(int space);
      busy_page[space]++;
      return busy_u_page(busy_page[space] - 1);
    endfunction

    function string busy_form_name(busy_form_t form);
      string name;
      name = (form.kind == FT_HGVMA) ? "hfence.gvma" : (form.kind == FT_HVVMA) ? "hfence.vvma" :
          "sfence.vma";
      name = {name, form.use_addr ? " with an address" : " without an address"};
      if (form.kind == FT_HGVMA) name = {name, form.use_id ? ", one VMID" : ", every VMID"};
      else name = {name, form.use_id ? ", one ASID" : ", every ASID"};
      return name;
    endfunction

    function string busy_round_name(busy_round_t r);
      string waits;
      waits = (r.cancelled == 0) ? "queued" : $sformatf("on %0d walks", r.cancelled);
      return $sformatf("port %0d, %0d marked %s, %0d walks finish from P+%0d, joined walk P+%0d, reads held to P+%0d",
                       r.port, r.marked, waits, r.walks, r.first_finish, r.joined_finish, r.hold);
    endfunction

    // The fence retires its targets, so a queued miss of theirs is answered RETRY
    function bit busy_kills(busy_form_t form);
      return !form.use_addr || form.kind == FT_HGVMA;
    endfunction

    function int busy_a_space(busy_form_t form);
      return (form.kind == FT_SFENCE) ? 0 : (form.kind == FT_HVVMA) ? 1 : 2;
    endfunction

    // Without HYP every context is V=0, so sfence.vma of every ASID and no
    // address covers the unaffected space too.
    function int busy_u_space(busy_form_t form, int index);
      if (hyp == 0) return 0;
      if (form.kind == FT_SFENCE && !form.use_addr && !form.use_id) return 1;
      if (form.kind == FT_HGVMA && !form.use_id) return 0;
      return (index / 2) % 2;
    endfunction

    function vt_fence_t busy_fence(busy_form_t form, test_space_t a, int region);
      if (form.kind == FT_HGVMA)
        return make_fence(FT_HGVMA, form.use_addr, busy_a_gpn(region, 0), 0, 0, form.use_id,
                          a.ctx.vmid);
      if (form.kind == FT_HVVMA)
        return make_fence(FT_HVVMA, form.use_addr, busy_a_page(region, 0), form.use_id,
                          a.ctx.asid, 1, a.ctx.vmid);
      return make_fence(FT_SFENCE, form.use_addr, busy_a_page(region, 0), form.use_id,
                        a.ctx.asid);
    endfunction

    // Rounds 0 to 7 have one to four marked IDs with the finishes from P+3
    // and from P+6. The others sweep the first finish from P+2 to P+9 with
    // one or two marked IDs, the joined walk 5, 6 or 7 cycles later and
    // three unaffected walks or as many as the walker takes. A fence that
    // retires its targets finds every second set of marked IDs queued.
    function busy_round_t busy_plan(busy_form_t form, int k, int index);
      busy_round_t r;
      int s;
      r.port = index % 2;
      r.hold = $urandom_range(1, 12);
      r.walks = WALKS;
      if (k < 8) begin
        r.marked = 1 + k % 4;
        r.first_finish = (k < 4) ? 3 : 6;
        r.joined_finish = r.first_finish + 7;
        r.cancelled = (r.marked >= 3) ? 2 : 1;
        if (busy_kills(form) && r.marked % 2 == 0) r.cancelled = 0;
      end else begin
        s = k - 8;
        r.marked = 1 + s % 2;
        r.first_finish = 2 + (s / 2) % 8;
        r.joined_finish = r.first_finish + 5 + s / 16;
        r.cancelled = (busy_kills(form) && r.marked == 2) ? 0 : 1;
        if ($urandom_range(1) != 0) r.walks = 3;
      end
      return r;
    endfunction

    // R beat of the read of vpn's leaf PTE, the last of its cold walk
    function bit [PA_W-1:0] busy_leaf(test_space_t s, bit [VPN_W-1:0] vpn);
      vt_expect e;
      e = model.translate(s.ctx, vpn, load_u());
      return e.path[e.path.size()-1];
    endfunction

    function longint signed busy_first_beat(int first, bit [PA_W-1:0] addr);
      longint unsigned ar;
      longint signed beat;
      beat = -1;
      ar = 0;
      for (int k = first; k < st.axi_log.size(); k++)
        if (st.axi_log[k].addr[PA_W-1:3] == addr[PA_W-1:3] && (beat < 0 || st.axi_log[k].ar_cycle < ar)) begin
          ar = st.axi_log[k].ar_cycle;
          beat = longint'(st.axi_log[k].r_cycle);
        end
      return beat;
    endfunction

    // Reads of a walk after its first, from the reads of vpn's path that
    // were on AR after the walk's start and returned by its leaf beat. Reads
    // of a shared table by a neighbour's walk can count too, so this is at
    // least the walk's spare.
    function int busy_spare(int first, test_space_t s, bit [VPN_W-1:0] vpn, longint unsigned start,
                            longint unsigned beat);
      vt_expect e;
      bit on_path[bit [PA_W-4:0]];
      int n;
      e = model.translate(s.ctx, vpn, load_u());
      foreach (e.path[j]) on_path[e.path[j][PA_W-1:3]] = 1;
      n = 0;
      for (int k = first; k < st.axi_log.size(); k++)
        if (on_path.exists(st.axi_log[k].addr[PA_W-1:3]) && st.axi_log[k].ar_cycle > start &&
            st.axi_log[k].r_cycle <= beat)
          n++;
      return (n > 0) ? n - 1 : 0;
    endfunction

    function bit busy_beat_taken(longint unsigned beat[$], longint unsigned from, int count);
      foreach (beat[j]) if (beat[j] >= from && beat[j] < from + longint'(count)) return 1;
      return 0;
    endfunction

    function int busy_reads_of(int first, bit [PA_W-1:0] addr);
      int n;
      n = 0;
      for (int k = first; k < st.axi_log.size(); k++)
        if (st.axi_log[k].addr[PA_W-1:3] == addr[PA_W-1:3]) n++;
      return n;
    endfunction

    // One round: all eight IDs of the port in use at the fence, some waiting
    // on walks that the fence cancels or on misses it kills, the others on
    // walks of an unaffected space placed to finish one a cycle. Requests
    // queued behind them take the IDs as they free up, four of them for the
    // other port's walk that finishes later.
    task busy_round(inout busy_form_t form, input busy_round_t r, input int form_index);
      test_space_t a;
      test_space_t u;
      int region;
      int port;
      int other;
      int u_ids;
      int walks;
      int fillers;
      int waiters[$];
      int pages;
      bit [VPN_W-1:0] y[$];
      longint unsigned beat[$];
      bit [PA_W-1:0] leaf[$];
      bit [VPN_W-1:0] x[2];
      bit [VPN_W-1:0] joined;
      bit [VPN_W-1:0] fresh;
      vt_fence_t f;
      vt_expect e;
      bit u_retired;
      bit is_u;
      longint unsigned start;
      longint unsigned p;
      longint unsigned presented;
      longint unsigned acked;
      longint unsigned natural;
      longint signed got;
      int first;
      int busy;
      int retried;
      int late;
      int last_retry;
      int held_back;
      int worst_delay;
      int joins;
      int beyond;
      int latency;
      int w;
      longint unsigned walk_start[$];
      int walk_spare[$];
      longint unsigned l3;
      longint unsigned result;
      longint unsigned limit;
      longint unsigned count;
      string note;

      a = busy_a[busy_a_space(form)];
      region = busy_region[busy_a_space(form)]++;
      u = busy_u[busy_u_space(form, form.rounds)];
      port = r.port;
      other = 1 - port;
      f = busy_fence(form, a, region);
      u_retired = board.context_covered(f, u.ctx) && busy_kills(form);

      // walks and their waiters, with the walker's six contexts all taken
      u_ids = 8 - r.marked;
      walks = WALKS - r.cancelled - 1;
      if (walks > u_ids) walks = u_ids;
      if (walks > r.walks) walks = r.walks;
      r.walks = walks;
      fillers = WALKS - r.cancelled - 1 - walks;
      for (int j = 0; j < walks; j++) waiters.push_back(0);
      for (int k = 0; k < u_ids; k++) waiters[k % walks]++;
      pages = (r.cancelled != 0) ? r.cancelled : (r.marked >= 2) ? 2 : 1;
      for (int k = 0; k < 2; k++) x[k] = busy_a_page(region, k);

      wait_idle();
      while (st.mem_outstanding != 0) #10;
      trace_ports(1);
      first = st.axi_log.size();
      start = st.cycle;
      p = start + BUSY_LEAD;

      // R beats from P on
      for (int j = 0; j < walks; j++) begin
        y.push_back(busy_next_u(busy_u_space(form, form.rounds)));
        beat.push_back(p + longint'(r.first_finish + j - 1));
      end
      joined = busy_next_u(busy_u_space(form, form.rounds));
      y.push_back(joined);
      beat.push_back(p + longint'(r.joined_finish - 1));
      for (int k = 0; k < fillers; k++) begin
        y.push_back(busy_next_u(busy_u_space(form, form.rounds)));
        beat.push_back(p + longint'(r.joined_finish + BUSY_FILLER_GAP + k));
      end
      fresh = busy_next_u(busy_u_space(form, form.rounds));
      foreach (y[j]) begin
        leaf.push_back(busy_leaf(u, y[j]));
        mem_place_beat(leaf[j], beat[j], beat[j]);
      end

      // The cancelled walks' first reads share a word and return one a
      // cycle, in beats that no other placed read takes. Reads issued from
      // P on, by the reissues, get the usual latency.
      if (r.cancelled != 0) begin
        while (busy_beat_taken(beat, p + longint'(r.hold), pages)) r.hold++;
        for (int k = 0; k < pages; k++) begin
          e = model.translate(a.ctx, x[k], load_u());
          foreach (e.path[n]) mem_place_beat(e.path[n], p + longint'(r.hold), p);
        end
      end

      // the other port starts its walks first, so that the marked misses
      // come last and queue when the walker is full
      void'(send(other, u.ctx, joined, load_u()));
      for (int k = 0; k < fillers; k++) void'(send(other, u.ctx, y[walks + 1 + k], load_u()));
      for (int j = 0; j < walks; j++)
        for (int n = 0; n < waiters[j]; n++) void'(send(port, u.ctx, y[j], load_u()));
      for (int k = 0; k < r.marked; k++) void'(send(port, a.ctx, x[k % pages], load_u()));
      for (int k = 0; k < 4; k++) void'(send(port, u.ctx, joined, load_u()));
      void'(send(port, u.ctx, y[0], load_u()));
      void'(send(port, u.ctx, y[walks - 1], load_u()));
      void'(send(port, u.ctx, fresh, load_u()));
      void'(send(port, a.ctx, x[0], load_u()));

      wait_until(p - 2);
      fence_now(f);
      presented = core.present_cycle;
      acked = core.ack_cycle;
      check(presented == p && core.accept_cycle == p, $sformatf(
            "%s, %s: fence presented in %0d and accepted in %0d, planned %0d",
            busy_form_name(form), busy_round_name(r), presented, core.accept_cycle, p));
      p = core.accept_cycle;
      wait_idle();
      while (st.mem_outstanding != 0) #10;
      trace_ports(0);
      collect_attempts();

      // every ID of the port in use at the fence
      busy = 0;
      foreach (attempts[n])
        if (attempts[n].port == port && attempts[n].accepted < p &&
            (attempts[n].answered == 0 || attempts[n].answered > p))
          busy++;
      check(busy == 8, $sformatf("%s, %s: %0d IDs of the port in use at the fence",
                                 busy_form_name(form), busy_round_name(r), busy));

      // every placed beat where it was planned
      if (!u_retired) begin
        foreach (leaf[j]) begin
          got = busy_first_beat(first, leaf[j]);
          check(got == longint'(beat[j]), $sformatf(
                "%s, %s: leaf read of vpn %h returned in %s, placed in %s", busy_form_name(form),
                busy_round_name(r), y[j], (got < 0) ? "no cycle" : cycle_from(longint'(got), p),
                cycle_from(beat[j], p)));
        end
      end

      // RETRY answers to exposed requests, each before the acknowledge.
      // Every late one is printed, beyond the usual cap on messages.
      retried = 0;
      late = 0;
      last_retry = 0;
      foreach (attempts[n]) begin
        if (attempts[n].lane != LANE_WALK || attempts[n].status != ST_RETRY) continue;
        if (attempts[n].accepted > p + 2 || attempts[n].answered < p) continue;
        retried++;
        if (attempts[n].port == port && int'(attempts[n].answered - p) > last_retry)
          last_retry = int'(attempts[n].answered - p);
        if (attempts[n].answered < acked) continue;
        late++;
        errors++;
        $display("ERROR test cycle %0d: %s accepted in cycle P=%0d, fence_ack in %s: walk-lane RETRY in %s to port %0d id %0d vpn %h accepted in %s (%s)",
                 st.cycle, fence_text(f), p, cycle_from(acked, p),
                 cycle_from(attempts[n].answered, p), attempts[n].port, attempts[n].id,
                 attempts[n].vpn, cycle_from(attempts[n].accepted, p), busy_round_name(r));
      end
      check(retried != 0, $sformatf("%s, %s: no walk-lane RETRY, so nothing was marked",
                                    busy_form_name(form), busy_round_name(r)));

      // Walk answers of the port against the time their walks finished: the
      // delay past two cycles after the R beat, and how many were ready
      // before the last RETRY and came after it
      held_back = 0;
      worst_delay = 0;
      joins = 0;
      beyond = 0;

      // Each unaffected walk and the joined one starts in the L3 cycle of
      // its first request, sent before the fence.
      for (int j = 0; j <= walks; j++) begin
        walk_start.push_back(0);
        foreach (attempts[n])
          if (attempts[n].vpn == y[j] && attempts[n].accepted < p &&
              (walk_start[j] == 0 || attempts[n].accepted + 3 < walk_start[j]))
            walk_start[j] = attempts[n].accepted + 3;
        walk_spare.push_back(busy_spare(first, u, y[j], walk_start[j], beat[j]));
      end

      foreach (attempts[n]) begin
        if (attempts[n].port != port || attempts[n].lane != LANE_WALK ||
            attempts[n].status == ST_RETRY)
          continue;
        is_u = 0;
        w = -1;
        for (int j = 0; j < walks; j++) begin
          if (attempts[n].vpn != y[j] || attempts[n].accepted >= p) continue;
          is_u = 1;
          w = j;
          natural = beat[j] + 2;
        end
        if (attempts[n].vpn == joined && attempts[n].accepted > p &&
            busy_reads_of(first, leaf[walks]) == 1) begin
          joins++;
          is_u = 1;
          w = walks;
          natural = beat[walks] + 2;
          if (natural < attempts[n].accepted + 4) natural = attempts[n].accepted + 4;
        end
        if (!is_u) continue;
        if (int'(attempts[n].answered - natural) > worst_delay)
          worst_delay = int'(attempts[n].answered - natural);
        if (natural <= p + longint'(last_retry) && attempts[n].answered > p + longint'(last_retry))
          held_back++;

        // Seen at most c + 8 cycles after the result, or c + 15 while the
        // port's marked RETRYs wait, with c the request's count from the
        // walk's start, its finish F and its spare.
        l3 = attempts[n].accepted + 3;
        result = beat[w] + 1;
        if (l3 <= walk_start[w]) begin
          count = walk_spare[w];
        end else if (l3 < result) begin
          count = l3 - walk_start[w] + walk_spare[w];
        end else begin
          count = result - walk_start[w] + walk_spare[w];
          if (count > 15) count = 15;
          count--;
          result = l3 + 1;
        end
        if (count > 15) count = 15;
        limit = result + count + ((result < p + longint'(last_retry)) ? 15 : 8);
        if (attempts[n].answered > limit) begin
          beyond++;
          fail($sformatf("%s, %s: walk answer port %0d id %0d vpn %h accepted in %s seen in %s, result in %s with count %0d, bound %s",
                         busy_form_name(form), busy_round_name(r), port, attempts[n].id, attempts[n].vpn,
                         cycle_from(attempts[n].accepted, p), cycle_from(attempts[n].answered, p),
                         cycle_from(result, p), count, cycle_from(limit, p)));
        end
      end

      latency = int'(acked - presented);
      busy_ack_count[form_index][latency]++;
      if (latency > form.worst_ack) begin
        form.worst_ack = latency;
        form.worst_round = form.rounds;
      end
      if (last_retry > form.last_retry) form.last_retry = last_retry;
      if (worst_delay > form.worst_delay) form.worst_delay = worst_delay;
      form.retried += retried;
      form.late += late;
      form.held_back += held_back;
      form.joins += joins;
      form.beyond += beyond;
      if (!u_retired) form.spared++;
      form.rounds++;
      check(latency <= 16, $sformatf("%s, %s: acknowledged %0d cycles after presentation",
                                     busy_form_name(form), busy_round_name(r), latency));
      note = busy_round_name(r);
      if (u_retired) note = {note, ", the unaffected space is covered too"};
      $display("fence_ack_busy_lane: %s, round %0d (%s): P=%0d, ack after %0d cycles, %0d RETRY, last in P+%0d, %0d walk answers behind it, walk answers up to %0d cycles late, %0d joined",
               busy_form_name(form), form.rounds - 1, note, p, latency, retried, last_retry,
               held_back, worst_delay, joins);
    endtask

    // Fences of every form with targets, against a port whose eight IDs are
    // all in use, on walks the fence cancels and on walks that finish around
    // the end of its marking window. The memory latency is 4 cycles outside
    // the placed beats. At most five contexts take slots, so every RETRY
    // comes from a fence.
    task test_fence_ack_busy_lane();
      busy_form_t forms[$];
      busy_form_t form;
      busy_round_t r;
      int spaces;
      int index;
      int worst;
      int counts[int];
      string line;

      busy_a[0] = new_space(0, AMODE_SV39, 0, 16'd1);
      busy_u[0] = new_space(0, AMODE_SV39, 0, 16'd2);
      spaces = 1;
      if (hyp != 0) begin
        busy_a[1] = new_space(1, AMODE_SV39, 14'd6, 16'd1);
        busy_a[2] = new_space(1, AMODE_SV39, 14'd8, 16'd1);
        busy_u[1] = wc_vs_only(AMODE_SV39, 14'd7, 16'd2);
        spaces = 3;
      end

      form = '{default: 0};
      for (int kind = 0; kind < spaces; kind++) begin
        for (int k = 0; k < 4; k++) begin
          form.kind = (kind == 0) ? FT_SFENCE : (kind == 1) ? FT_HVVMA : FT_HGVMA;
          form.use_addr = k[0];
          form.use_id = k[1];
          forms.push_back(form);
        end
      end

      // pages of every round, mapped before the image is sealed
      for (int s = 0; s < spaces; s++) begin
        for (int g = 1; g <= 4 * BUSY_ROUNDS; g++)
          for (int k = 0; k < 2; k++)
            void'(space_map(busy_a[s], busy_a_page(g, k), busy_a_gpn(g, k)));
      end
      for (int s = 0; s < ((hyp != 0) ? 2 : 1); s++)
        for (int k = 0; k < forms.size() * BUSY_ROUNDS * BUSY_PAGES_PER_ROUND; k++)
          void'(space_map(busy_u[s], busy_u_page(k), 0));
      image.seal();
      mem_configure(4, 4, 0, 0);
      st.busy_hint = 1;
      start_block();

      busy_region = '{1, 1, 1};
      busy_page = '{0, 0};
      index = 0;
      foreach (forms[m]) begin
        for (int k = 0; k < BUSY_ROUNDS; k++) begin
          r = busy_plan(forms[m], k, index);
          busy_round(forms[m], r, m);
          index++;
        end
      end

      worst = 0;
      foreach (forms[m]) begin
        line = "";
        counts = busy_ack_count[m];
        foreach (counts[n]) line = {line, $sformatf(" %0d:%0d", n, counts[n])};
        $display("fence_ack_busy_lane: %s, %0d rounds: largest ack %0d cycles (round %0d), ack after N cycles:%s",
                 busy_form_name(forms[m]), forms[m].rounds, forms[m].worst_ack,
                 forms[m].worst_round, line);
        $display("fence_ack_busy_lane: %s: %0d RETRY answers to exposed requests, %0d at or after fence_ack, last in P+%0d, %0d walk answers behind the last RETRY, walk answers up to %0d cycles late, %0d beyond their count's bound, %0d joined the other port's walk",
                 busy_form_name(forms[m]), forms[m].retried, forms[m].late, forms[m].last_retry,
                 forms[m].held_back, forms[m].worst_delay, forms[m].beyond, forms[m].joins);
        if (forms[m].spared != 0)
          check(forms[m].joins != 0, $sformatf(
                "%s: no new request joined the other port's walk in %0d rounds",
                busy_form_name(forms[m]), forms[m].spared));
        if (forms[m].worst_ack > worst) worst = forms[m].worst_ack;
      end
      $display("fence_ack_busy_lane: largest ack %0d cycles over every form, design worst case 15, limit 16",
               worst);
      check(board.retries_late == 0, $sformatf("the scoreboard refused %0d RETRY answers after fence_ack",
                                               board.retries_late));
    endtask
