// Walk-lane counts at a lost queue start and at a kill in a walk's finish cycle, included in vt_test

    // One walk-lane answer of a port as the timing rules see it. The answer
    // may be given from cycle result on and is due by result + count. A timed
    // answer has a walk answer figure, the last cycle in which it may be
    // seen, and others counts the requests outstanding at its acceptance.
    typedef struct {
      int at;
      string name;
      longint unsigned result;
      int count;
      bit timed;
      longint unsigned figure;
      int others;
    } lane_item_t;

    function longint unsigned item_deadline(lane_item_t item);
      return item.result + longint'(item.count);
    endfunction

    function longint unsigned item_seen(lane_item_t item);
      return attempts[item.at].answered;
    endfunction

    // One answer a cycle from cycle `from`, earliest deadline first. For
    // answers of one cycle each this keeps every deadline whenever some
    // order does.
    function bit run_feasible(lane_item_t items[$], int members[$], longint unsigned from);
      bit placed[int];
      longint unsigned t;
      longint unsigned next;
      int left;
      int pick;
      t = from;
      left = members.size();
      while (left > 0) begin
        pick = -1;
        next = '1;
        foreach (members[j]) begin
          if (placed.exists(j)) continue;
          if (items[members[j]].result > t) begin
            if (items[members[j]].result < next) next = items[members[j]].result;
            continue;
          end
          if (pick < 0 || item_deadline(items[members[j]]) < item_deadline(items[members[pick]]))
            pick = j;
        end
        if (pick < 0) begin
          t = next;
          continue;
        end
        if (item_deadline(items[members[pick]]) < t) return 0;
        placed[pick] = 1;
        left--;
        t++;
      end
      return 1;
    endfunction

    // The timing rules for the walk-lane answers of one port:
    //  - seen from the cycle after the result, and by result + count + 8;
    //  - a run of cycles with an answer to give that some order can answer
    //    within count + 1 of each result is answered so, and its timed
    //    answers with the result in time keep their figure;
    //  - in any other run a timed answer with the result in time comes at
    //    most `others` cycles after its figure.
    // A timed answer whose result comes too late for its figure is held to
    // `others` as well, which the rules do not promise. keeps[k] tells
    // whether the run of item k has an order within count + 1. Returns the
    // number of failures.
    function int lane_check(lane_item_t items[$], string what, output bit keeps[$]);
      int run_of[$];
      int members[$];
      longint unsigned first;
      longint unsigned last;
      longint unsigned from;
      longint unsigned seen;
      longint signed late;
      bit busy;
      bit open;
      bit feasible;
      int runs;
      int bad;
      int failed;
      string line;

      bad = 0;
      keeps.delete();
      first = '1;
      last = 0;
      foreach (items[k]) begin
        keeps.push_back(0);
        run_of.push_back(-1);
        seen = item_seen(items[k]);
        if (seen < items[k].result + 1) begin
          bad++;
          fail($sformatf("%s: %s seen %0d cycles before the cycle after its result", what,
                         items[k].name, longint'(items[k].result + 1) - longint'(seen)));
          continue;
        end
        if (items[k].result < first) first = items[k].result;
        if (seen - 1 > last) last = seen - 1;
        if (seen > items[k].result + longint'(items[k].count) + 8) begin
          bad++;
          fail($sformatf("%s: %s seen %0d cycles after its result, beyond c + 8 with c = %0d", what,
                         items[k].name, seen - items[k].result, items[k].count));
        end
      end
      if (first == '1) return bad;

      // runs of cycles in which some answer is there and not yet given
      runs = 0;
      busy = 0;
      for (longint unsigned d = first; d <= last; d++) begin
        open = 0;
        foreach (items[k])
          if (items[k].result <= d && item_seen(items[k]) >= d + 1 &&
              item_seen(items[k]) >= items[k].result + 1)
            open = 1;
        if (open && !busy) runs++;
        busy = open;
        foreach (items[k])
          if (item_seen(items[k]) == d + 1 && items[k].result <= d) run_of[k] = runs - 1;
      end

      for (int r = 0; r < runs; r++) begin
        members.delete();
        from = '1;
        foreach (items[k])
          if (run_of[k] == r) begin
            members.push_back(k);
            if (items[k].result < from) from = items[k].result;
          end
        feasible = run_feasible(items, members, from);
        failed = bad;
        foreach (members[j]) begin
          lane_item_t item;
          item = items[members[j]];
          keeps[members[j]] = feasible;
          seen = item_seen(item);
          late = longint'(seen) - longint'(item.figure);
          if (feasible && seen > item.result + longint'(item.count) + 1) begin
            bad++;
            fail($sformatf("%s: %s seen %0d cycles after its result with c = %0d, while an order of its run sees every answer within c + 1",
                           what, item.name, seen - item.result, item.count));
          end
          if (!item.timed) continue;
          if (item.result + 1 <= item.figure) begin
            if (feasible && late > 0) begin
              bad++;
              fail($sformatf("%s: %s seen %0d cycles after its figure with its result in time, while an order of its run sees every answer within c + 1",
                             what, item.name, late));
            end else if (late > longint'(item.others)) begin
              bad++;
              fail($sformatf("%s: %s seen %0d cycles after its figure with its result in time, more than the %0d others outstanding at its acceptance",
                             what, item.name, late, item.others));
            end
          end else if (late > longint'(item.others)) begin
            bad++;
            fail($sformatf("%s: %s seen %0d cycles after its figure, more than the %0d others outstanding at its acceptance, with its result %0d cycles too late for the figure",
                           what, item.name, late, item.others, item.result + 1 - item.figure));
          end
        end

        // the run in answer order, result/c/seen from its first result
        if (bad == failed) continue;
        members.sort() with (item_seen(items[item]));
        line = "";
        foreach (members[j])
          line = {line, $sformatf(" %s %0d/%0d/%0d;", items[members[j]].name,
                                  items[members[j]].result - from, items[members[j]].count,
                                  item_seen(items[members[j]]) - from)};
        $display("  run of %0d answers from %0d:%s", members.size(), from, line);
      end
      return bad;
    endfunction

    // reads of one request's walk, in AR order
    function void own_reads(attempt_t at, bit [PA_W-1:0] path[$], ref vt_axi_read_t mine[$]);
      bit on_path[bit [PA_W-4:0]];
      mine.delete();
      foreach (path[j]) on_path[path[j][PA_W-1:3]] = 1;
      foreach (st.axi_log[k])
        if (st.axi_log[k].ar_cycle >= at.accepted && st.axi_log[k].r_cycle <= at.answered &&
            on_path.exists(st.axi_log[k].addr[PA_W-1:3]))
          mine.push_back(st.axi_log[k]);
      mine.sort() with (item.ar_cycle);
    endfunction

    // Round trips of a walk's reads as the figure counts them while ARREADY
    // stays high. A first read goes to AR in the cycle after its start,
    // ahead of any other read. A later read may wait a cycle behind a start's
    // read, and only such a cycle, with another read on AR, counts as round
    // trip before its handshake.
    function longint unsigned walk_trips(vt_axi_read_t mine[$]);
      bit taken[longint unsigned];
      longint unsigned trips;
      foreach (st.axi_log[k]) taken[st.axi_log[k].ar_cycle] = 1;
      trips = 0;
      foreach (mine[j]) begin
        trips += mine[j].r_cycle - mine[j].ar_cycle;
        if (j > 0)
          for (longint unsigned c = mine[j-1].r_cycle + 2; c < mine[j].ar_cycle; c++)
            if (taken.exists(c)) trips++;
      end
      return trips;
    endfunction

    function string item_text(lane_item_t item, longint unsigned base, bit keeps);
      string text;
      text = $sformatf("%s %s in %s", item.name, status_name(attempts[item.at].status),
                       f_offset(longint'(item_seen(item)) - longint'(base)));
      text = {text, $sformatf(" (result %s, c = %0d", f_offset(longint'(item.result) - longint'(base)),
                              item.count)};
      if (item.timed)
        text = {text, $sformatf(", figure %s, late %0d, %0d others",
                                f_offset(longint'(item.figure) - longint'(base)),
                                longint'(item_seen(item)) - longint'(item.figure), item.others)};
      if (!keeps) text = {text, ", no order keeps c + 1"};
      return {text, ")"};
    endfunction

    // walk_answer_queue_late pages and contexts. K's 2 MiB leaf is read at
    // levels 2 and 1, since K has no slot and so nothing in the non-leaf
    // cache. J's context has its VS root beyond the guest-physical range.
    localparam bit [VPN_W-1:0] QUEUE_L_PAGE = 52'h4_0200;
    localparam bit [VPN_W-1:0] QUEUE_J_PAGE = 52'h1_2340;

    // The memory model's latency counts from the cycle after the AR
    // handshake, so 1 gives R beats 2 cycles after AR.
    localparam int QUEUE_LATENCY = 1;

    vt_table_t queue_warm;
    vt_table_t queue_late;
    vt_context_t queue_k;
    vt_context_t queue_j;

    typedef struct {
      int rounds;
      int unbuilt;
      int lost_start;
      int bound_kept;
      int bound_broken;
      int beyond_n;
      int together;
      int behind_l;
      int failures;
      longint signed r_latest;
      string cases;
    } queue_tally_t;

    // One run from a fresh block. L is accepted first and waits for its
    // reserved slot. R and J follow on the same port r_plan and j_plan
    // cycles after L's acceptance, each left out when negative. L's second
    // beat and R's leaf beat come l_beat and r_beat cycles after L's
    // acceptance.
    task queue_round(longint signed r_plan, longint signed j_plan, longint signed l_beat,
                     longint signed r_beat, output longint unsigned l_accepted);
      vt_l1_answer_t a;
      int tag;
      start_block();
      mem_configure(QUEUE_LATENCY, QUEUE_LATENCY, 0, 0);

      // 14 slots with J's context among them, then the two oldest retired ahead
      for (int k = 0; k < 12; k++) access(k % 2, sweep_fillers[k], SWEEP_FILL + VPN_W'(k), load_u(), a);
      access(PORT_I, queue_j, QUEUE_J_PAGE, load_u(), a);
      access(PORT_D, sweep_probe, SWEEP_WARM, load_u(), a);
      access(PORT_I, sweep_fillers[13], SWEEP_FILL + VPN_W'(13), load_u(), a);
      access(PORT_D, sweep_fillers[14], SWEEP_FILL + VPN_W'(14), load_u(), a);

      trace_ports(1);
      st.ar_trace = 1;
      sweep_ends.delete();
      sweep_watch = 1;
      fork
        watch_sweeps();
      join_none
      l1[0].id_plan = '{0, 1, 2};
      tag = send(PORT_I, queue_k, QUEUE_L_PAGE, load_u());
      wait_accepted(PORT_I, tag);
      l_accepted = l1[0].accepted_at[tag];
      if (l_beat >= 0)
        mem_place_beat(pte_host(queue_late, QUEUE_L_PAGE, 1), l_accepted + longint'(l_beat), .once(1));
      if (r_beat >= 0)
        mem_place_beat(pte_host(queue_warm, SWEEP_PAGE, 0), l_accepted + longint'(r_beat), .once(1));
      if (r_plan >= 0) begin
        wait_until(l_accepted + longint'(r_plan) - 2);
        void'(send(PORT_I, sweep_probe, SWEEP_PAGE, load_u()));
      end
      if (j_plan >= 0) begin
        wait_until(l_accepted + longint'(j_plan) - 2);
        void'(send(PORT_I, queue_j, QUEUE_J_PAGE + 1, load_u()));
      end
      wait_idle();
      sweep_watch = 0;
      wait_cycles(2);
      trace_ports(0);
      st.ar_trace = 0;
      st.ar_stalled.delete();
      l1[0].id_plan.delete();
    endtask

    // The answers of L, R and J in the last round against the timing rules.
    // start_after and finish_after are L's start and finish less its
    // acceptance, r_offset is R's L3 less L's start, and j_offset and
    // r_result are J's result and R's less L's finish.
    task queue_check(string what, longint unsigned l_accepted, inout queue_tally_t tally,
                     output longint signed start_after, output longint signed finish_after,
                     output longint signed r_offset, output longint signed j_offset,
                     output longint signed r_result);
      vt_expect l_expected;
      vt_expect r_expected;
      vt_axi_read_t mine[$];
      lane_item_t items[$];
      lane_item_t item;
      bit keeps[$];
      int l_at;
      int r_at;
      int j_at;
      int passes;
      int bad;
      longint signed late;
      longint unsigned s_l;
      longint unsigned f_l;
      longint unsigned q;
      longint unsigned r_start;
      longint unsigned slot_end;
      longint unsigned lost;
      string line;

      start_after = -1000;
      finish_after = -1000;
      r_offset = -1000;
      j_offset = -1000;
      r_result = -1000;
      collect_attempts();
      tally.rounds++;
      l_at = -1;
      r_at = -1;
      j_at = -1;
      foreach (attempts[n]) begin
        if (attempts[n].port != PORT_I || attempts[n].accepted < l_accepted) continue;
        if (attempts[n].vpn == QUEUE_L_PAGE) l_at = n;
        if (attempts[n].vpn == SWEEP_PAGE) r_at = n;
        if (attempts[n].vpn == QUEUE_J_PAGE + 1) j_at = n;
      end
      if (l_at < 0) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built, no acceptance of L traced", what));
        return;
      end

      // L: a queued leader whose slot goes LIVE at a sweep-pass end
      l_expected = model.translate(queue_k, QUEUE_L_PAGE, load_u());
      own_reads(attempts[l_at], l_expected.path, mine);
      if (mine.size() != 2 || attempts[l_at].lane != LANE_WALK || attempts[l_at].status != ST_OK) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built, L answered %s on the %s lane after %0d reads, expected OK after 2",
                       what, status_name(attempts[l_at].status), lane_text(attempts[l_at].lane),
                       mine.size()));
        return;
      end
      s_l = mine[0].ar_cycle - 1;
      f_l = mine[1].r_cycle + 1;
      start_after = longint'(s_l) - longint'(l_accepted);
      finish_after = longint'(f_l) - longint'(l_accepted);
      q = attempts[l_at].accepted + 3;

      // L's context may wait for a slot, so its cycles from L3 to its first
      // read count as round trip, up to the second pass end after acceptance.
      passes = 0;
      slot_end = mine[0].ar_cycle;
      foreach (sweep_ends[k]) begin
        if (sweep_ends[k] <= attempts[l_at].accepted) continue;
        passes++;
        if (passes == 2 && sweep_ends[k] < slot_end) slot_end = sweep_ends[k];
      end
      item.at = l_at;
      item.name = "L";
      item.result = f_l;
      item.count = 1;
      item.timed = 1;
      item.figure = q + 6 + ((slot_end > q) ? slot_end - q : 0) + walk_trips(mine);
      item.others = others_outstanding(l_at);
      items.push_back(item);

      // R: its lost start cycles come off its count
      if (r_at >= 0) begin
        r_expected = model.translate(sweep_probe, SWEEP_PAGE, load_u());
        own_reads(attempts[r_at], r_expected.path, mine);
        q = attempts[r_at].accepted + 3;
        r_offset = longint'(q) - longint'(s_l);
        if (mine.size() != 1 || attempts[r_at].lane != LANE_WALK || attempts[r_at].status != ST_OK) begin
          tally.unbuilt++;
          fail($sformatf("%s: case not built, R answered %s on the %s lane after %0d reads, expected OK after its leaf read",
                         what, status_name(attempts[r_at].status), lane_text(attempts[r_at].lane),
                         mine.size()));
          return;
        end
        r_start = mine[0].ar_cycle - 1;
        lost = (r_start > q) ? r_start - q : 0;
        if (r_offset == 0 && lost != 0) tally.lost_start++;
        item.at = r_at;
        item.name = "R";
        item.result = mine[0].r_cycle + 1;
        item.count = 0;
        item.figure = q + 3 + walk_trips(mine);
        item.others = others_outstanding(r_at);
        items.push_back(item);
        r_result = longint'(item.result) - longint'(f_l);
      end

      // J: a walk that reads nothing, started in its L3
      if (j_at >= 0) begin
        q = attempts[j_at].accepted + 3;
        if (attempts[j_at].lane != LANE_WALK || attempts[j_at].status != ST_GPF) begin
          tally.unbuilt++;
          fail($sformatf("%s: case not built, J answered %s on the %s lane, expected GPF on the walk lane",
                         what, status_name(attempts[j_at].status), lane_text(attempts[j_at].lane)));
          return;
        end
        item.at = j_at;
        item.name = "J";
        item.result = q + 2;
        item.count = 0;
        item.figure = q + 3;
        item.others = others_outstanding(j_at);
        items.push_back(item);
        j_offset = longint'(item.result) - longint'(f_l);
      end

      bad = lane_check(items, what, keeps);
      tally.failures += bad;
      line = "";
      foreach (items[k]) line = {line, "; ", item_text(items[k], f_l, keeps[k])};
      $display("%s: L in L3 %0d cycles before its start, %0d sweep passes waited, R in L3 %s after L's start and started %0d cycles after its L3, F = L's finish %0d cycles after its start%s",
               what, longint'(s_l) - longint'(attempts[l_at].accepted + 3), passes,
               (r_at >= 0) ? $sformatf("%0d cycles", r_offset) : "never",
               (r_at >= 0) ? lost : 0, f_l - s_l, line);
      if (r_at < 0 || r_offset != 0 || j_at < 0) return;

      // the review case: R loses its start to L
      foreach (items[k]) begin
        if (items[k].name != "R") continue;
        late = longint'(item_seen(items[k])) - longint'(items[k].figure);
        if (keeps[k]) tally.bound_kept++;
        else tally.bound_broken++;
        if (late > longint'(items[k].others)) tally.beyond_n++;
        if (late > tally.r_latest) tally.r_latest = late;
        if (r_result == 1 && j_offset == 1) tally.together++;
        if (r_result == 1 && j_offset == 0) tally.behind_l++;
        tally.cases = {tally.cases, $sformatf(" R %s J %s:%0d", f_offset(r_result), f_offset(j_offset),
                                              late)};
      end
    endtask

    // A queued miss L of a context without a slot starts in the cycle S in
    // which its slot goes LIVE at a sweep-pass end, and R reaches L3 in S, so
    // R starts one cycle later with no spare to cover it. L reads two PTEs,
    // the second in 3 cycles, and finishes in F = S+9. We slow L's second
    // read because the port holds off a request presented in S+3, so with
    // F = S+8 no walk that reads nothing could have its result in F. R's
    // leaf read takes 5, 7 or 8 cycles, for its result in F-1, F+1 or F+2,
    // and J's result is planned from F-2 to F+3.
    task test_walk_answer_queue_late();
      vt_table_t fill;
      queue_tally_t tally;
      longint unsigned accepted;
      longint signed start_after;
      longint signed finish_after;
      longint signed measured_start;
      longint signed measured_finish;
      longint signed chosen_start;
      longint signed r_offset;
      longint signed j_offset;
      longint signed r_result;
      longint signed r_plan;
      int trips[$];
      string what;

      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      fill = builder.new_s1(AMODE_SV39);
      builder.map(fill, SWEEP_FILL, builder.alloc_host(PAGES_1G, PAGES_1G), F_URWX, PG_1G);
      for (int k = 0; k < 15; k++)
        sweep_fillers.push_back(make_context(0, 0, 16'(k + 1), fill, bare_table()));
      queue_warm = builder.new_s1(AMODE_SV39);
      builder.map(queue_warm, SWEEP_WARM, builder.alloc_host(), F_URWX);
      builder.map(queue_warm, SWEEP_PAGE, builder.alloc_host(), F_URWX);
      sweep_probe = make_context(0, 0, 16'd30, queue_warm, bare_table());
      queue_late = builder.new_s1(AMODE_SV39);
      builder.map(queue_late, QUEUE_L_PAGE, builder.alloc_host(PAGES_2M, PAGES_2M), F_URWX, PG_2M);
      queue_k = make_context(0, 0, 16'd40, queue_late, bare_table());
      queue_j = rootless_context(14'd5, 16'd41);
      image.seal();
      st.busy_hint = 1;
      tally = '{r_latest: -1000, cases: "", default: 0};

      // L's start on its own
      queue_round(-1, -1, -1, -1, accepted);
      queue_check("walk_answer_queue_late, L alone", accepted, tally, start_after, finish_after,
                  r_offset, j_offset, r_result);
      if (start_after < 0) return;

      // R presented around L's start, which R's presentation can move
      chosen_start = -1;
      r_plan = -1;
      for (int shift = -3; shift <= 3; shift++) begin
        what = $sformatf("walk_answer_queue_late, R planned in L3 %0d cycles after L's start", shift);
        queue_round(start_after - 3 + shift, -1, start_after + 8, start_after + 2 + 7, accepted);
        queue_check(what, accepted, tally, measured_start, measured_finish, r_offset, j_offset, r_result);
        if (r_offset == 0 && r_plan < 0) begin
          r_plan = start_after - 3 + shift;
          chosen_start = measured_start;
        end
      end
      check(r_plan >= 0, "walk_answer_queue_late: R never reached L3 in L's start cycle");
      if (r_plan < 0) return;

      // the review case over J's result and R's round trip
      trips = '{5, 7, 8};
      foreach (trips[t])
        for (int offset = -2; offset <= 3; offset++) begin
          what = $sformatf("walk_answer_queue_late, R's round trip %0d, J's result planned in %s",
                           trips[t], f_offset(offset));
          queue_round(r_plan, chosen_start + 9 + offset - 5, chosen_start + 8,
                      chosen_start + 2 + trips[t], accepted);
          queue_check(what, accepted, tally, measured_start, measured_finish, r_offset, j_offset,
                      r_result);
          if (r_offset != 0 || measured_finish != chosen_start + 9) begin
            tally.unbuilt++;
            fail($sformatf("%s: case not built, R in L3 %0d cycles after L's start, L finished %0d cycles after it",
                           what, r_offset, measured_finish - measured_start));
          end
        end

      $display("walk_answer_queue_late: %0d rounds, %0d not built, %0d failures, %0d rounds with R in L3 in L's start cycle and started a cycle later, %0d of them with an order that keeps c + 1 and %0d without, %0d with R more than n cycles after its figure, latest R %0d cycles after its figure; R's lateness by R's and J's results:%s",
               tally.rounds, tally.unbuilt, tally.failures, tally.lost_start, tally.bound_kept,
               tally.bound_broken, tally.beyond_n, tally.r_latest, tally.cases);
      check(tally.bound_kept != 0 && tally.bound_broken != 0, $sformatf(
            "walk_answer_queue_late: R lost its start in %0d rounds with an order that keeps c + 1 and %0d without, expected both",
            tally.bound_kept, tally.bound_broken));
      check(tally.together != 0 && tally.behind_l != 0, $sformatf(
            "walk_answer_queue_late: R's result in F+1 with J's in F+1 in %0d rounds and with J's in F in %0d, expected both",
            tally.together, tally.behind_l));
    endtask

    // walk_answer_kill_finish. W reads the root, level-1 and leaf PTEs of
    // the victim's cold page. Its root beat is held while the slot table is
    // set up, and its other two reads take 2 cycles each, so it finishes
    // KILL_HOLD + 9 cycles after the hold is placed.
    localparam int KILL_HOLD = 400;
    localparam int KILL_BURST = 6;
    localparam int KILL_FIRST_DELTA = -2;
    localparam int KILL_LAST_DELTA = 2;

    typedef struct {
      int kind;
      int age;
      int rounds;
      int unbuilt;
      int retried;
      int answered_ok;
      int failures;
      int longest_busy;
      longint signed latest;
      string seen;
    } kill_tally_t;

    function string kill_form_name(kill_tally_t tally);
      return $sformatf("%s, X merged at age %0d", victim_kind_name(tally.kind), tally.age);
    endfunction

    // W's answer or X's: the walk's result by the kill cycle E+1, or RETRY
    // from E+2
    function bit kill_item(int at, string name, int ok_count, longint unsigned f_w,
                           longint unsigned e, string what, output lane_item_t item);
      item.at = at;
      item.name = name;
      item.result = e + 2;
      item.count = 7;
      item.timed = 0;
      item.figure = 0;
      item.others = 0;
      if (attempts[at].lane != LANE_WALK || (attempts[at].status != ST_OK &&
                                             attempts[at].status != ST_RETRY)) begin
        fail($sformatf("%s: %s answered %s on the %s lane, expected OK or RETRY on the walk lane",
                       what, name, status_name(attempts[at].status), lane_text(attempts[at].lane)));
        return 0;
      end
      if (attempts[at].status == ST_RETRY && attempts[at].answered > e + 2) return 1;

      // A RETRY given before the load is stale is the result of a walk killed
      // in its check cycle, and is timed as that result.
      item.result = f_w;
      item.count = (ok_count > 15) ? 15 : ok_count;
      if (attempts[at].status == ST_OK && attempts[at].answered > e + 2) begin
        fail($sformatf("%s: %s answered OK in %s, after it turned stale in %s", what, name,
                       f_offset(longint'(attempts[at].answered) - longint'(f_w)),
                       f_offset(longint'(e + 2) - longint'(f_w))));
        return 0;
      end
      return 1;
    endfunction

    // One round. W's first load and X wait on W on the instruction port,
    // X merging at the tally's age. Every other context is used again, and
    // four new contexts make the slot table retire the two old ones ahead of
    // time and reserve their slots. Z's run then finishes its first walk in
    // F-1, where F is W's finish, and the fifth new context, accepted in
    // E = F + delta - 1 with no slot FREE, evicts the victim's slot, so the
    // kill comes in F + delta and W's loads are stale from E+2.
    task kill_round(inout kill_tally_t tally, input int delta);
      vt_l1_answer_t a;
      vt_expect w_expected;
      vt_axi_read_t mine[$];
      victim_walk_t walks[$];
      victim_walk_t walk;
      vt_axi_read_t read;
      lane_item_t items[$];
      lane_item_t item;
      bit keeps[$];
      bit on_path[bit [PA_W-4:0]];
      bit seen_at[longint unsigned];
      bit [PA_W-1:0] x_root;
      bit [PA_W-1:0] z_root;
      int tags[$];
      int new_tags[5];
      int w_tag;
      int x_tag;
      int w_at;
      int x_at;
      int bad;
      int busy;
      int run_answers;
      longint unsigned hold;
      longint unsigned f_plan;
      longint unsigned a0_plan;
      longint unsigned aw;
      longint unsigned ax;
      longint unsigned a0;
      longint unsigned e;
      longint unsigned f_w;
      longint unsigned new_from;
      longint unsigned setup_end;
      longint unsigned m;
      longint unsigned age;
      longint unsigned busy_from;
      longint signed got;
      bit built;
      string why;
      string what;
      string line;

      x_root = pte_host(victim_x.s1, VICTIM_PAGE, 2);
      z_root = pte_host(victim_run.s1, VICTIM_Z, 2);
      what = $sformatf("walk_answer_kill_finish, %s, kill in %s", kill_form_name(tally),
                       f_offset(delta));
      start_block();
      mem_configure(VICTIM_LATENCY, VICTIM_LATENCY, 0, 0);
      victim_slots();
      wait_cycles(10);

      trace_ports(1);
      st.ar_trace = 1;
      sweep_ends.delete();
      sweep_watch = 1;
      fork
        watch_sweeps();
      join_none
      l1[0].retry_delay = VICTIM_REISSUE;

      // W's first load, then X
      hold = st.cycle + KILL_HOLD;
      mem_place_beat(x_root, hold, .once(1));
      mem_place_beat(pte_host(victim_x.s1, VICTIM_PAGE, 1), hold + 4, .once(1));
      mem_place_beat(pte_host(victim_x.s1, VICTIM_PAGE, 0), hold + 8, .once(1));
      f_plan = hold + 9;
      l1[0].id_plan = '{0, 1};
      w_tag = send(PORT_I, victim_x.ctx, VICTIM_PAGE, load_u());
      wait_accepted(PORT_I, w_tag);
      aw = l1[0].accepted_at[w_tag];
      wait_until(aw + longint'(tally.age) - 2);
      x_tag = send(PORT_I, victim_x.ctx, VICTIM_PAGE, load_u());
      wait_accepted(PORT_I, x_tag);
      ax = l1[0].accepted_at[x_tag];

      // every other context used again, the old ones retired ahead
      access(PORT_I, victim_run.ctx, VICTIM_RUN_WARM, load_u(), a);
      if (hyp != 0) access(PORT_I, victim_rootless, VICTIM_ROOTLESS + 52'h1fe, load_u(), a);
      foreach (victim_fillers[k]) access(k % 2, victim_fillers[k], VICTIM_FILL, load_u(), a);
      new_from = st.cycle;
      for (int k = 0; k < 2; k++) begin
        access(PORT_D, victim_new[k], VICTIM_FILL, load_u(), a);
        wait_cycles(20);
      end
      for (int k = 2; k < 4; k++) new_tags[k] = send(PORT_D, victim_new[k], VICTIM_FILL, load_u());
      wait_accepted(PORT_D, new_tags[3]);
      wait_cycles(4);
      setup_end = st.cycle;

      // Z's run, and the fifth new context in E
      a0_plan = f_plan - 1 - longint'(VICTIM_BEAT + 1);
      wait_until(a0_plan - 2);
      for (int k = 0; k < KILL_BURST; k++) tags.push_back(send(PORT_I, victim_run.ctx, VICTIM_Z, load_u()));
      for (int k = 0; k < VICTIM_RELOADS; k++) begin
        if (tally.kind == VICTIM_FAULTING) tags.push_back(send(PORT_I, victim_run.ctx, VICTIM_Z, load_u()));
        else tags.push_back(send(PORT_I, victim_rootless, VICTIM_ROOTLESS + VPN_W'(k), load_u()));
      end
      wait_accepted(PORT_I, tags[0]);
      a0 = l1[0].accepted_at[tags[0]];
      mem_place_beat(z_root, a0 + VICTIM_BEAT, .once(1));
      wait_until(f_plan + longint'(delta) - 3);
      new_tags[4] = send(PORT_D, victim_new[4], VICTIM_FILL, load_u());
      wait_accepted(PORT_D, new_tags[4]);
      e = l1[1].accepted_at[new_tags[4]];
      wait_idle();
      sweep_watch = 0;
      trace_ports(0);
      st.ar_trace = 0;
      st.ar_stalled.delete();
      l1[0].retry_delay = 0;
      collect_attempts();
      tally.rounds++;

      // W's reads and Z's walks, each walk from one cycle before its first
      // AR handshake to one cycle after its last R beat
      w_expected = model.translate(victim_x.ctx, VICTIM_PAGE, load_u());
      foreach (w_expected.path[j]) on_path[w_expected.path[j][PA_W-1:3]] = 1;
      foreach (st.axi_log[k])
        if (st.axi_log[k].ar_cycle > aw && st.axi_log[k].ar_cycle <= f_plan &&
            on_path.exists(st.axi_log[k].addr[PA_W-1:3]))
          mine.push_back(st.axi_log[k]);
      mine.sort() with (item.ar_cycle);
      f_w = (mine.size() != 0) ? mine[mine.size()-1].r_cycle + 1 : f_plan;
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
      w_at = attempt_at(PORT_I, aw);
      x_at = attempt_at(PORT_I, ax);
      if (mine.size() != 3 || mine[0].ar_cycle != aw + 4 || f_w != f_plan) begin
        built = 0;
        why = {why, $sformatf(" W made %0d reads, the first on AR %0d cycles after its first load's acceptance, and finished %0d cycles after its planned finish,",
                              mine.size(), (mine.size() != 0) ? longint'(mine[0].ar_cycle) - longint'(aw) : -1,
                              longint'(f_w) - longint'(f_plan))};
      end
      if (ax != aw + longint'(tally.age)) begin
        built = 0;
        why = {why, $sformatf(" X accepted %0d cycles after W's first load,", ax - aw)};
      end
      if (setup_end + 2 > a0_plan) begin
        built = 0;
        why = {why, $sformatf(" the slot table set up by %s, after Z's run was due,",
                              f_offset(longint'(setup_end) - longint'(f_w)))};
      end
      if (walks.size() == 0 || walks[0].start != a0 + 3 || walks[0].finish + 1 != f_w) begin
        built = 0;
        why = {why, " Z's first walk not finished in F-1,"};
      end
      if (e + 1 != f_w + longint'(delta)) begin
        built = 0;
        why = {why, $sformatf(" the fifth new context accepted in %s,", f_offset(longint'(e) - longint'(f_w)))};
      end
      foreach (sweep_ends[k])
        if (sweep_ends[k] > new_from && sweep_ends[k] <= e) begin
          built = 0;
          why = {why, $sformatf(" a sweep pass ended in %s,", f_offset(longint'(sweep_ends[k]) - longint'(f_w)))};
        end
      if (w_at < 0 || x_at < 0) begin
        built = 0;
        why = {why, " W's first load or X not traced,"};
      end
      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built:%s", what, why.substr(0, why.len() - 2)));
        return;
      end

      // W's loads, by the kill
      items.delete();
      bad = 0;
      if (!kill_item(w_at, "W's first load", 2, f_w, e, what, item)) bad++;
      items.push_back(item);
      if (!kill_item(x_at, "X", tally.age + 2, f_w, e, what, item)) bad++;
      items.push_back(item);
      expect_ok(answer(PORT_I, w_tag), w_expected.rsp.ppn, w_expected.rsp.size, {what, ": W's first load at last"});
      expect_ok(answer(PORT_I, x_tag), w_expected.rsp.ppn, w_expected.rsp.size, {what, ": X at last"});

      // the run: a load of Z starts a walk, joins a running one with the
      // walk's age as its count, or joins a finished one with its age less
      // one, and a load of the rootless context is due 2 cycles after its L3
      item.timed = 0;
      item.figure = 0;
      item.others = 0;
      run_answers = 0;
      foreach (attempts[n]) begin
        if (attempts[n].port != PORT_I || attempts[n].accepted < a0) continue;
        if (attempts[n].vpn != VICTIM_Z && !(attempts[n].vpn >= VICTIM_ROOTLESS &&
                                             attempts[n].vpn < VICTIM_ROOTLESS + VICTIM_RELOADS))
          continue;
        if (attempts[n].lane != LANE_WALK ||
            attempts[n].status != ((attempts[n].vpn == VICTIM_Z) ? ST_PF : ST_GPF)) begin
          bad++;
          fail($sformatf("%s: id %0d vpn %h answered %s on the %s lane", what, attempts[n].id,
                         attempts[n].vpn, status_name(attempts[n].status), lane_text(attempts[n].lane)));
          continue;
        end
        run_answers++;
        m = attempts[n].accepted + 3;
        item.at = n;
        item.name = $sformatf("id %0d vpn %h accepted in %s", attempts[n].id, attempts[n].vpn,
                              f_offset(longint'(attempts[n].accepted) - longint'(f_w)));
        if (attempts[n].vpn != VICTIM_Z) begin
          item.result = m + 2;
          item.count = 0;
        end else begin
          walk = walks[0];
          foreach (walks[w]) if (walks[w].start <= m) walk = walks[w];
          if (walk.start == m) begin
            item.result = walk.finish;
            item.count = 0;
          end else if (m < walk.finish) begin
            age = m - walk.start;
            item.result = walk.finish;
            item.count = (age > 15) ? 15 : int'(age);
          end else begin
            age = walk.finish - walk.start;
            item.result = m + 1;
            item.count = ((age > 15) ? 15 : int'(age)) - 1;
          end
        end
        items.push_back(item);
      end
      bad += lane_check(items, what, keeps);
      tally.failures += bad;

      // the longest stretch of answers from F on
      seen_at.delete();
      foreach (items[k]) seen_at[item_seen(items[k])] = 1;
      busy = 0;
      busy_from = f_w;
      foreach (seen_at[c]) begin
        if (c <= f_w) continue;
        if (!seen_at.exists(c - 1) || c - 1 <= f_w) busy_from = c;
        if (int'(c - busy_from + 1) > busy) busy = int'(c - busy_from + 1);
      end
      if (busy > tally.longest_busy) tally.longest_busy = busy;

      line = {item_text(items[0], f_w, keeps[0]), "; ", item_text(items[1], f_w, keeps[1])};
      if (attempts[x_at].status == ST_RETRY) begin
        tally.retried++;
        got = longint'(attempts[x_at].answered) - longint'(e + 2);
        if (got > tally.latest) tally.latest = got;
        tally.seen = {tally.seen, $sformatf(" %s:%0d", f_offset(delta), got)};
      end else begin
        tally.answered_ok++;
        tally.seen = {tally.seen, $sformatf(" %s:OK", f_offset(delta))};
      end
      $display("%s: W started %0d cycles after its first load's acceptance and finished in F, stale from %s; %s; %0d answers of Z's run, lane busy in %0d cycles in a row from F+1, %0d failures",
               what, mine[0].ar_cycle - 1 - aw, f_offset(longint'(e + 2) - longint'(f_w)), line,
               run_answers, busy, bad);
    endtask

    // A waiter X merges at age 10 or 13 onto a running walk W of 3 reads,
    // and the slot table evicts their slot so that the kill comes from 2
    // cycles before to 2 after W's finish, beside a run of walk answers on
    // the same port
    task test_walk_answer_kill_finish();
      vt_table_t fill;
      kill_tally_t tallies[$];
      kill_tally_t tally;
      int ages[$];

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

      ages = '{10, 13};
      tally = '{latest: -1000, seen: "", default: 0};
      foreach (ages[g]) begin
        tally.age = ages[g];
        tally.kind = VICTIM_FAULTING;
        tallies.push_back(tally);
        if (hyp != 0) begin
          tally.kind = VICTIM_NO_READ;
          tallies.push_back(tally);
        end
      end
      foreach (tallies[m])
        for (int delta = KILL_FIRST_DELTA; delta <= KILL_LAST_DELTA; delta++) kill_round(tallies[m], delta);

      foreach (tallies[m])
        $display("walk_answer_kill_finish, %s: %0d rounds, %0d not built, %0d failures, X answered RETRY in %0d rounds and OK in %0d, latest RETRY %0d cycles after X turned stale, longest busy lane %0d cycles; X's RETRY after it turned stale by kill cycle:%s",
                 kill_form_name(tallies[m]), tallies[m].rounds, tallies[m].unbuilt, tallies[m].failures,
                 tallies[m].retried, tallies[m].answered_ok, tallies[m].latest,
                 tallies[m].longest_busy, tallies[m].seen);
    endtask
