// Walk-lane RETRY of a retired slot and address fences against walks that read nothing, included in vt_test

    // walk_answer_retry pages. Z lies in a 1 GiB region of the run context
    // with no table, so its walk reads the root PTE alone and faults, and a
    // fault is never cached. The victim's page is cold and its walk waits on
    // its root read. Z's walk has no fill to wait for, so loads of Z that
    // reach L3 a few cycles after its finish start a walk of their own, and
    // the loads after them join that walk.
    localparam bit [VPN_W-1:0] VICTIM_RUN_WARM = 52'h4_0010;
    localparam bit [VPN_W-1:0] VICTIM_Z = 52'h8_0020;
    localparam bit [VPN_W-1:0] VICTIM_WARM = 52'h4_0030;
    localparam bit [VPN_W-1:0] VICTIM_PAGE = 52'hc_0040;
    localparam bit [VPN_W-1:0] VICTIM_FILL = 52'h500;
    localparam bit [VPN_W-1:0] VICTIM_ROOTLESS = 52'h10_0000;

    localparam int VICTIM_LATENCY = 10;
    localparam int VICTIM_BEAT = 18;
    localparam int VICTIM_BURST = 7;
    localparam int VICTIM_RELOADS = 40;
    localparam int VICTIM_HOLD = 1500;
    localparam int VICTIM_REISSUE = 400;
    localparam int VICTIM_FIRST_OFFSET = -10;
    localparam int VICTIM_LAST_OFFSET = 12;

    localparam int VICTIM_FAULTING = 0;
    localparam int VICTIM_NO_READ = 1;

    typedef struct {
      int kind;
      int rounds;
      int unbuilt;
      int late;
      int disorder;
      int early;
      longint signed latest;
      int longest_busy;
    } victim_tally_t;

    // One walk-lane entry of a port as the answer order sees it: the cycles
    // from which it may and must be ready, and in which its count may and
    // must reach zero
    typedef struct {
      int at;
      bit stale;
      longint unsigned ready_lo;
      longint unsigned ready_hi;
      longint unsigned due_lo;
      longint unsigned due_hi;
    } victim_entry_t;

    typedef struct {
      longint unsigned start;
      longint unsigned finish;
    } victim_walk_t;

    test_space_t victim_run;
    test_space_t victim_x;
    vt_context_t victim_rootless;
    vt_context_t victim_old[2];
    vt_context_t victim_fillers[$];
    vt_context_t victim_new[5];

    function string victim_kind_name(int kind);
      if (kind == VICTIM_FAULTING) return "loads of Z, whose walk faults";
      return "loads of a context whose guest root is out of range";
    endfunction

    function string e_offset(longint offset);
      if (offset == 0) return "E";
      return (offset > 0) ? $sformatf("E+%0d", offset) : $sformatf("E%0d", offset);
    endfunction

    function string f_offset(longint offset);
      if (offset == 0) return "F";
      return (offset > 0) ? $sformatf("F+%0d", offset) : $sformatf("F%0d", offset);
    endfunction

    // A V=1 Sv39 context whose VS root lies beyond the 2^41 bytes of Sv39x4
    function vt_context_t rootless_context(bit [VMID_W-1:0] vmid, bit [ASID_W-1:0] asid);
      vt_table_t g;
      vt_table_t vs;
      vt_context_t ctx;
      g = builder.new_g(AMODE_SV39);
      vs = builder.new_vs(AMODE_SV39, g);
      ctx = make_context(1, vmid, asid, vs, g);
      ctx.s1_ppn = 44'h4000_0000;
      return ctx;
    endfunction

    // Check the walk-lane answers of a port decided from cycle `from` to
    // cycle `to` against the answer order: the port answers the ready entry
    // with the smallest count, the oldest first among equal counts, and is
    // never idle while an entry must be ready. An entry's count in cycle d
    // is its due cycle less d, at least 0. An answer is wrong only where an
    // entry that must be ready must also have a smaller count than the
    // answer, or a count no larger and an older acceptance. Returns the
    // number of answers out of order.
    function int victim_order(victim_entry_t entries[$], int port, longint unsigned from,
                              longint unsigned to, string what, output int early);
      int by_decision[longint unsigned];
      int bad;
      int a;
      longint signed count_lo[$];
      longint signed count_hi[$];
      bit sure_ready[$];
      bit open[$];
      bit older;
      string why;

      early = 0;
      foreach (entries[k]) by_decision[attempts[entries[k].at].answered - 1] = k;
      bad = 0;
      for (longint unsigned d = from; d <= to; d++) begin
        count_lo.delete();
        count_hi.delete();
        sure_ready.delete();
        open.delete();
        foreach (entries[k]) begin
          open.push_back(attempts[entries[k].at].accepted + 4 <= d &&
                         attempts[entries[k].at].answered - 1 >= d);
          sure_ready.push_back(d >= entries[k].ready_hi);
          count_lo.push_back((entries[k].due_lo > d) ? longint'(entries[k].due_lo - d) : 0);
          count_hi.push_back((entries[k].due_hi > d) ? longint'(entries[k].due_hi - d) : 0);
        end
        a = by_decision.exists(d) ? by_decision[d] : -1;
        why = "";
        if (a >= 0 && d < entries[a].ready_lo) begin
          early++;
          $display("%s: port %0d id %0d vpn %h answered in %0d, before the cycle %0d in which its result is there",
                   what, port, attempts[entries[a].at].id, attempts[entries[a].at].vpn, d + 1,
                   entries[a].ready_lo + 1);
        end
        foreach (entries[k]) begin
          if (k == a || !open[k] || !sure_ready[k]) continue;
          if (a < 0) begin
            why = {why, $sformatf(" idle while id %0d vpn %h is %s;", attempts[entries[k].at].id,
                                  attempts[entries[k].at].vpn, entries[k].stale ? string'("stale") : string'("ready"))};
            continue;
          end
          older = attempts[entries[k].at].accepted < attempts[entries[a].at].accepted;
          if (count_hi[k] < count_lo[a] || (older && count_hi[k] <= count_lo[a]))
            why = {why, $sformatf(" passes %s id %0d vpn %h with count %0d%s against %0d%s;",
                                  entries[k].stale ? string'("stale") : string'("ready"),
                                  attempts[entries[k].at].id, attempts[entries[k].at].vpn, count_lo[k],
                                  (count_hi[k] != count_lo[k]) ? $sformatf(" or %0d", count_hi[k]) : string'(""),
                                  count_lo[a],
                                  (count_hi[a] != count_lo[a]) ? $sformatf(" or %0d", count_hi[a]) : string'(""))};
        end
        if (why == "") continue;
        bad++;
        if (bad <= 4)
          fail($sformatf("%s: walk lane of port %0d seen in %0d: %s:%s", what, port, d + 1,
                         (a < 0) ? "no answer" : $sformatf("id %0d vpn %h %s", attempts[entries[a].at].id,
                                                          attempts[entries[a].at].vpn,
                                                          status_name(attempts[entries[a].at].status)),
                         why.substr(0, why.len() - 2)));
      end
      return bad;
    endfunction

    // Slots, oldest use first: the two old contexts, the run contexts, the
    // victim's warm page, the fillers. That is 14 LIVE slots and two FREE.
    task victim_slots();
      vt_l1_answer_t a;
      foreach (victim_old[k]) access(PORT_D, victim_old[k], VICTIM_FILL, load_u(), a);
      access(PORT_I, victim_run.ctx, VICTIM_RUN_WARM, load_u(), a);
      if (hyp != 0) access(PORT_I, victim_rootless, VICTIM_ROOTLESS + 52'h1ff, load_u(), a);
      access(PORT_I, victim_x.ctx, VICTIM_WARM, load_u(), a);
      foreach (victim_fillers[k]) access(k % 2, victim_fillers[k], VICTIM_FILL, load_u(), a);
    endtask

    // One round. The victim's request waits on its root read while the other
    // contexts are used again. Two new contexts take the FREE slots, so the
    // slot table retires the two old ones ahead of time, and two more new
    // contexts reserve those. Seven loads of Z then wait on Z's walk on the
    // instruction port, and more loads follow as their IDs free up. The
    // fifth new context is accepted in E with no slot FREE and none
    // unreserved RETIRED or SWEEPING, so its L0 retires the least recently
    // used LIVE slot, the victim's. ctx_kill follows in E+1, so the
    // victim's request is stale from E+2, and a RETRY has c = 7, so it must
    // be seen from E+2 to E+17. The victim is the oldest request of its port,
    // so it must also go as soon as its count of 7 runs out, in E+8 or E+9,
    // and be seen by E+10.
    //
    // The sweep pass that the retirements start takes one SRAM cycle in
    // three while requests are presented, so the port accepts at most two
    // requests in three cycles. The lane then stays busy only while the
    // waiters of Z's walk and the loads right after them last, about ten
    // cycles.
    task victim_round(inout victim_tally_t tally, input int offset);
      vt_l1_answer_t a;
      victim_entry_t entries[$];
      victim_entry_t entry;
      victim_walk_t walks[$];
      victim_walk_t walk;
      vt_axi_read_t read;
      bit [PA_W-1:0] x_root;
      bit [PA_W-1:0] z_root;
      bit seen_at[longint unsigned];
      int tags[$];
      int x_tag;
      int new_tags[5];
      int x_at;
      int burst;
      int bad;
      int early;
      int busy;
      int answers;
      int joined[3];
      longint unsigned ax;
      longint unsigned a0;
      longint unsigned f;
      longint unsigned e;
      longint unsigned s;
      longint unsigned e_plan;
      longint unsigned new_from;
      longint unsigned last_seen;
      longint unsigned busy_from;
      longint unsigned busy_to;
      longint unsigned m;
      longint unsigned age;
      longint signed got;
      bit built;
      string why;
      string what;

      x_root = pte_host(victim_x.s1, VICTIM_PAGE, 2);
      z_root = pte_host(victim_run.s1, VICTIM_Z, 2);
      what = $sformatf("walk_answer_retry, %s, victim planned stale in %s", victim_kind_name(tally.kind),
                       f_offset(offset));
      start_block();
      mem_configure(VICTIM_LATENCY, VICTIM_LATENCY, 0, 0);
      victim_slots();
      wait_cycles(10);

      // the victim's request, then every context but the two old ones again
      trace_ports(1);
      st.ar_trace = 1;
      sweep_ends.delete();
      sweep_watch = 1;
      fork
        watch_sweeps();
      join_none
      l1[0].retry_delay = VICTIM_REISSUE;
      mem_place_beat(x_root, st.cycle + VICTIM_HOLD, .once(1));
      l1[0].id_plan = '{0};
      x_tag = send(PORT_I, victim_x.ctx, VICTIM_PAGE, load_u());
      wait_accepted(PORT_I, x_tag);
      ax = l1[0].accepted_at[x_tag];
      access(PORT_I, victim_run.ctx, VICTIM_RUN_WARM, load_u(), a);
      if (hyp != 0) access(PORT_I, victim_rootless, VICTIM_ROOTLESS + 52'h1fe, load_u(), a);
      foreach (victim_fillers[k]) access(k % 2, victim_fillers[k], VICTIM_FILL, load_u(), a);

      // the old contexts retired ahead, their slots reserved
      new_from = st.cycle;
      for (int k = 0; k < 2; k++) begin
        access(PORT_D, victim_new[k], VICTIM_FILL, load_u(), a);
        wait_cycles(20);
      end
      for (int k = 2; k < 4; k++) new_tags[k] = send(PORT_D, victim_new[k], VICTIM_FILL, load_u());
      wait_accepted(PORT_D, new_tags[3]);
      wait_cycles(4);

      // the run, Z's root beat, and the fifth new context
      tags.delete();
      for (int k = 0; k < VICTIM_BURST; k++) tags.push_back(send(PORT_I, victim_run.ctx, VICTIM_Z, load_u()));
      for (int k = 0; k < VICTIM_RELOADS; k++) begin
        if (tally.kind == VICTIM_FAULTING) tags.push_back(send(PORT_I, victim_run.ctx, VICTIM_Z, load_u()));
        else tags.push_back(send(PORT_I, victim_rootless, VICTIM_ROOTLESS + VPN_W'(k), load_u()));
      end
      wait_accepted(PORT_I, tags[0]);
      a0 = l1[0].accepted_at[tags[0]];
      mem_place_beat(z_root, a0 + VICTIM_BEAT, .once(1));
      e_plan = a0 + VICTIM_BEAT + longint'(offset);
      wait_until(e_plan - 2);
      new_tags[4] = send(PORT_D, victim_new[4], VICTIM_FILL, load_u());
      wait_accepted(PORT_D, new_tags[4]);
      e = l1[1].accepted_at[new_tags[4]];
      s = e + 1;
      wait_idle();
      sweep_watch = 0;
      trace_ports(0);
      st.ar_trace = 0;
      st.ar_stalled.delete();
      l1[0].retry_delay = 0;
      collect_attempts();
      tally.rounds++;

      // Z's walks, from their root reads: start one cycle before the AR
      // handshake, finish one cycle after the R beat
      walks.delete();
      foreach (st.axi_log[k]) begin
        read = st.axi_log[k];
        if (read.ar_cycle < a0 || read.addr[PA_W-1:3] != z_root[PA_W-1:3]) continue;
        walk.start = read.ar_cycle - 1;
        walk.finish = read.r_cycle + 1;
        walks.push_back(walk);
      end
      walks.sort() with (item.start);

      // the case as built
      built = 1;
      why = "";
      x_at = attempt_at(PORT_I, ax);
      if (walks.size() == 0 || walks[0].start != a0 + 3 || walks[0].finish != a0 + VICTIM_BEAT + 1) begin
        built = 0;
        why = {why, $sformatf(" Z's first walk not started in A+3 with its beat in A+%0d,", VICTIM_BEAT)};
      end
      f = (walks.size() != 0) ? walks[0].finish : a0 + VICTIM_BEAT + 1;
      burst = 0;
      for (int k = 0; k < VICTIM_BURST; k++)
        if (l1[0].accepted_at[tags[k]] + 3 < f) burst++;
      if (burst != VICTIM_BURST) begin
        built = 0;
        why = {why, $sformatf(" %0d of the first %0d loads of Z reached L3 before its walk finished,", burst,
                              VICTIM_BURST)};
      end
      foreach (sweep_ends[k])
        if (sweep_ends[k] > new_from && sweep_ends[k] <= e) begin
          built = 0;
          why = {why, $sformatf(" a sweep pass ended in %s,", e_offset(longint'(sweep_ends[k]) - longint'(e)))};
        end
      if (x_at < 0 || attempts[x_at].lane != LANE_WALK || attempts[x_at].status != ST_RETRY) begin
        built = 0;
        why = {why, " the victim was not answered RETRY on the walk lane,"};
      end else if (attempts[x_at].answered < e + 2) begin
        built = 0;
        why = {why, $sformatf(" the victim's RETRY seen in %s, before the eviction could act,",
                              e_offset(longint'(attempts[x_at].answered) - longint'(e)))};
      end
      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built (stale in %s):%s", what, f_offset(longint'(s) - longint'(f)),
                       why.substr(0, why.len() - 2)));
        return;
      end

      // the port's walk-lane entries from Z's first load on, and the victim
      entry = '{at: x_at, stale: 1, ready_lo: s, ready_hi: s + 1, due_lo: s + 7, due_hi: s + 8};
      entries.delete();
      entries.push_back(entry);
      answers = 0;
      joined = '{0, 0, 0};
      last_seen = 0;
      seen_at.delete();
      foreach (attempts[n]) begin
        if (attempts[n].port != PORT_I || attempts[n].accepted < a0) continue;
        if (attempts[n].vpn != VICTIM_Z && !(attempts[n].vpn >= VICTIM_ROOTLESS &&
                                             attempts[n].vpn < VICTIM_ROOTLESS + VICTIM_RELOADS))
          continue;
        if (attempts[n].lane != LANE_WALK ||
            attempts[n].status != ((attempts[n].vpn == VICTIM_Z) ? ST_PF : ST_GPF)) begin
          fail($sformatf("%s: id %0d vpn %h answered %s on the %s lane", what, attempts[n].id,
                         attempts[n].vpn, status_name(attempts[n].status), lane_text(attempts[n].lane)));
          continue;
        end
        answers++;
        if (attempts[n].answered > last_seen) last_seen = attempts[n].answered;
        seen_at[attempts[n].answered] = 1;
        entry.at = n;
        entry.stale = 0;
        m = attempts[n].accepted + 3;

        // Every walk here reads one PTE or none, so its spare is 0. A
        // request that starts a walk, or waits on one that reads nothing,
        // counts 0, and a merge counts the walk's age.
        if (attempts[n].vpn != VICTIM_Z) begin
          entry.ready_lo = m + 2;
          entry.ready_hi = m + 2;
          entry.due_lo = m + 2;
          entry.due_hi = m + 2;
        end else begin
          walk = walks[0];
          foreach (walks[w]) if (walks[w].start <= m) walk = walks[w];
          age = walk.finish - walk.start;
          if (age > 15) age = 15;
          if (walk.start == m) begin
            joined[0]++;
            entry.ready_lo = walk.finish;
            entry.ready_hi = walk.finish;
            entry.due_lo = walk.finish;
            entry.due_hi = walk.finish;
          end else if (m < walk.finish) begin
            joined[1]++;
            age = m - walk.start;
            if (age > 15) age = 15;
            entry.ready_lo = walk.finish;
            entry.ready_hi = walk.finish + 1;
            entry.due_lo = walk.finish + age - 1;
            entry.due_hi = walk.finish + age;
          end else begin
            joined[2]++;
            entry.ready_lo = m + 1;
            entry.ready_hi = m + 1;
            entry.due_lo = m + age - 1;
            entry.due_hi = m + age;
          end
        end
        entries.push_back(entry);
      end
      seen_at[attempts[x_at].answered] = 1;
      if (attempts[x_at].answered > last_seen) last_seen = attempts[x_at].answered;

      // the longest stretch of answers from f+1 on
      busy_from = 0;
      busy_to = 0;
      busy = 0;
      for (longint unsigned c = f + 1; c <= last_seen; c++) begin
        if (!seen_at.exists(c)) continue;
        if (!seen_at.exists(c - 1) || c == f + 1) busy_from = c;
        if (int'(c - busy_from + 1) > busy) begin
          busy = int'(c - busy_from + 1);
          busy_to = c;
        end
      end
      if (busy > tally.longest_busy) tally.longest_busy = busy;

      bad = victim_order(entries, PORT_I, a0 + 4, last_seen - 1, what, early);
      tally.disorder += (bad != 0);
      tally.early += early;
      got = longint'(attempts[x_at].answered) - longint'(e);
      if (got > tally.latest) tally.latest = got;
      $display("%s: Z's first walk finished in F = A+%0d, stale in %s, victim's RETRY seen in %s; %0d answers of the run, loads of Z: %0d started a walk, %0d joined one before its finish and %0d after; lane busy in %0d cycles from %s to %s, %0d answers out of order",
               what, f - a0, f_offset(longint'(s) - longint'(f)), e_offset(got), answers, joined[0],
               joined[1], joined[2], busy, e_offset(longint'(busy_to - busy + 1) - longint'(e)),
               e_offset(longint'(busy_to) - longint'(e)), bad);
      if (got > 17) begin
        tally.late++;
        fail($sformatf("%s: victim's RETRY seen in %s, expected from E+2 to E+17 (stale from E+2, c + 8 with c = 7)",
                       what, e_offset(got)));
      end
    endtask

    // A RETRY that no fence marks, on the instruction port, beside a run of
    // walk answers, with the request turning stale from 10 cycles before to
    // 12 after the finish of the walk that starts the run
    task test_walk_answer_retry();
      vt_table_t fill;
      victim_tally_t tallies[$];
      victim_tally_t tally;

      victim_run = new_space(0, AMODE_SV39, 0, 16'd60);
      void'(space_map(victim_run, VICTIM_RUN_WARM, 0));
      victim_x = new_space(0, AMODE_SV39, 0, 16'd61);
      void'(space_map(victim_x, VICTIM_WARM, 0));
      void'(space_map(victim_x, VICTIM_PAGE, 0));
      fill = builder.new_s1(AMODE_SV39);
      builder.map(fill, VICTIM_FILL, builder.alloc_host(), F_URWX);
      foreach (victim_old[k]) victim_old[k] = make_context(0, 0, 16'(70 + k), fill, bare_table());
      for (int k = 0; k < 10 - ((hyp != 0) ? 1 : 0); k++)
        victim_fillers.push_back(make_context(0, 0, 16'(80 + k), fill, bare_table()));
      foreach (victim_new[k]) victim_new[k] = make_context(0, 0, 16'(100 + k), fill, bare_table());
      if (hyp != 0) victim_rootless = rootless_context(14'd21, 16'd62);
      image.seal();
      st.busy_hint = 1;

      tally = '{latest: -1000, default: 0};
      tally.kind = VICTIM_FAULTING;
      tallies.push_back(tally);
      if (hyp != 0) begin
        tally.kind = VICTIM_NO_READ;
        tallies.push_back(tally);
      end
      foreach (tallies[m])
        for (int offset = VICTIM_FIRST_OFFSET; offset <= VICTIM_LAST_OFFSET; offset++)
          victim_round(tallies[m], offset);

      foreach (tallies[m])
        $display("walk_answer_retry, %s: %0d rounds, %0d not built, %0d late RETRY answers, %0d rounds with answers out of order, %0d answers before their result was there, latest RETRY seen in %s, longest busy lane %0d cycles",
                 victim_kind_name(tallies[m].kind), tallies[m].rounds, tallies[m].unbuilt,
                 tallies[m].late, tallies[m].disorder, tallies[m].early,
                 e_offset(tallies[m].latest), tallies[m].longest_busy);
    endtask

    // fence_self_level pages: a 512 GiB leaf of an Sv48 context, and the
    // loads of the rootless context in Sv39 region 1
    localparam bit [VPN_W-1:0] SELF_TERA = 52'h800_0000;
    localparam int SELF_LOADS = 3;
    localparam int SELF_REGION = 1;
    localparam int SELF_OTHER_REGION = 2;
    localparam int SELF_FIRST_DELTA = 0;
    localparam int SELF_LAST_DELTA = 3;

    typedef struct {
      bit own_block;
      bit use_asid;
      int rounds;
      int unbuilt;
      int retried;
      int forbidden;
      string deltas;
    } self_tally_t;

    test_space_t self_tera;
    vt_context_t self_rootless;

    function bit [VPN_W-1:0] self_tera_page(int k);
      return SELF_TERA + VPN_W'(k) * VPN_W'(PAGES_1G) + 52'h15;
    endfunction

    function bit [VPN_W-1:0] self_page(int k);
      return region_page(AMODE_SV39, SELF_REGION, 52'h40 + VPN_W'(k));
    endfunction

    function string self_form_name(self_tally_t t);
      string block;
      string asid;
      block = "in another 1 GiB block of their 512 GiB";
      if (t.own_block) block = "in the loads' 1 GiB block";
      asid = "every ASID";
      if (t.use_asid) asid = "one ASID";
      return $sformatf("hfence.vvma %s, %s", block, asid);
    endfunction

    function vt_fence_t self_fence(self_tally_t t);
      bit [VPN_W-1:0] page;
      page = t.own_block ? region_page(AMODE_SV39, SELF_REGION, 52'h1ff) :
          region_page(AMODE_SV39, SELF_OTHER_REGION, 52'h40);
      return make_fence(FT_HVVMA, 1, page, t.use_asid, self_rootless.asid, 1, self_rootless.vmid);
    endfunction

    // One round. The rootless context takes its slot, and its walk frees
    // entry 0 again. Three walks of the Sv48 context then end on the 512 GiB
    // leaf in entries 0 to 2, which keep level 3 after their frees. The
    // three loads start walks that read nothing in A+3 to A+5, lowest free
    // entry first, and the fence is accepted in P = A+3+delta.
    task self_round(inout self_tally_t tally, input int delta);
      vt_l1_answer_t a;
      vt_fence_t f;
      int tera_tags[$];
      int tags[$];
      int first;
      int tera_reads;
      int at;
      int retried;
      int done;
      longint unsigned a0;
      longint unsigned p;
      bit built;
      string line;
      string what;

      f = self_fence(tally);
      what = $sformatf("fence_self_level, %s, P = S+%0d", self_form_name(tally), delta);
      start_block();
      mem_configure(20, 20, 0, 0);
      access(PORT_I, self_rootless, region_page(AMODE_SV39, 3, 52'h77), load_u(), a);
      expect_status(a, ST_GPF, {what, ": rootless context's first load"});
      wait_cycles(30);

      first = st.axi_log.size();
      for (int k = 0; k < SELF_LOADS; k++)
        tera_tags.push_back(send(PORT_D, self_tera.ctx, self_tera_page(k), load_u()));
      wait_idle();
      wait_cycles(40);
      tera_reads = reads_since(first);
      built = tera_reads == SELF_LOADS;
      foreach (tera_tags[k]) begin
        a = answer(PORT_D, tera_tags[k]);
        expect_lane(a, LANE_WALK, $sformatf("%s: terapage load %0d", what, k));
        check(a.rsp.status == ST_OK && a.rsp.size == SIZE_1G, $sformatf(
              "%s: terapage load %0d answered %s, expected OK of size 1 GiB", what, k, rsp_text(a.rsp)));
        built &= read_logged(first, pte_host(self_tera.s1, self_tera_page(k), 3));
      end

      // the loads, one a cycle from A, and the fence in P
      trace_ports(1);
      tags.delete();
      for (int k = 0; k < SELF_LOADS; k++) tags.push_back(send(PORT_I, self_rootless, self_page(k), load_u()));
      a0 = st.cycle + 2;
      p = a0 + 3 + longint'(delta);
      wait_until(p - 2);
      done = core.completed;
      core.requests.push_back(f);
      while (core.completed == done) #10;
      wait_idle();
      trace_ports(0);
      collect_attempts();
      tally.rounds++;

      built &= core.present_cycle == p && core.accept_cycle == p;
      for (int k = 0; k < SELF_LOADS; k++) begin
        at = attempt_at(PORT_I, a0 + longint'(k));
        built &= at >= 0 && attempts[at].vpn == self_page(k);
      end
      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built (terapage walks read %0d PTEs, fence presented in %0d and accepted in %0d for P = %0d, loads accepted from %0d)",
                       what, tera_reads, core.present_cycle, core.accept_cycle, p, a0));
      end

      // RETRY only inside the fence's region, the loads' own 1 GiB block
      retried = 0;
      line = "";
      foreach (attempts[n]) begin
        if (attempts[n].port != PORT_I) continue;
        line = {line, $sformatf(" %h %s in %s;", attempts[n].vpn, status_name(attempts[n].status),
                                cycle_from(attempts[n].answered, p))};
        if (attempts[n].status != ST_RETRY) continue;
        retried++;
        if (!tally.own_block) begin
          tally.forbidden++;
          fail($sformatf("%s: load of vpn %h accepted in %s answered RETRY in %s, outside the fence's 1 GiB region (fence_ack in %s)",
                         what, attempts[n].vpn, cycle_from(attempts[n].accepted, p),
                         cycle_from(attempts[n].answered, p), cycle_from(core.ack_cycle, p)));
        end
      end
      foreach (tags[k]) expect_status(answer(PORT_I, tags[k]), ST_GPF, $sformatf("%s: load %0d", what, k));
      tally.retried += retried;
      if (retried != 0) tally.deltas = {tally.deltas, $sformatf(" %0d", delta)};
      $display("%s: loads accepted in %s to %s, answers seen:%s fence_ack in %s",
               what, cycle_from(a0, p), cycle_from(a0 + SELF_LOADS - 1, p), line,
               cycle_from(core.ack_cycle, p));
    endtask

    // Address fences against walks that read nothing, in walk entries whose
    // last walk ended on a 512 GiB leaf, from the first start to the cycle
    // after the last
    task test_fence_self_level();
      self_tally_t tallies[$];
      self_tally_t tally;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      self_tera = new_space(0, AMODE_SV48, 0, 16'd63);
      builder.map(self_tera.s1, SELF_TERA, builder.alloc_host(PAGES_512G, PAGES_512G), F_URWX, PG_512G);
      self_rootless = rootless_context(14'd22, 16'd64);
      image.seal();
      st.busy_hint = 1;

      tally = '{deltas: "", default: 0};
      for (int own = 0; own < 2; own++)
        for (int asid = 0; asid < 2; asid++) begin
          tally.own_block = own;
          tally.use_asid = asid;
          tallies.push_back(tally);
        end
      foreach (tallies[m])
        for (int delta = SELF_FIRST_DELTA; delta <= SELF_LAST_DELTA; delta++) self_round(tallies[m], delta);

      foreach (tallies[m])
        $display("fence_self_level, %s: %0d rounds, %0d not built, %0d RETRY answers (fence in S+delta for delta:%s), %0d outside the fence's region",
                 self_form_name(tallies[m]), tallies[m].rounds, tallies[m].unbuilt, tallies[m].retried,
                 (tallies[m].deltas == "") ? " none" : tallies[m].deltas, tallies[m].forbidden);
      check(board.retries_late == 0, $sformatf("the scoreboard refused %0d RETRY answers after fence_ack",
                                               board.retries_late));
    endtask
