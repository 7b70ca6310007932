// Fence marks beside a stream of one-read walks, included in vt_test

    // The main context walks 16 neighbouring 2 MiB blocks of one 1 GiB region
    // in page order, so its level-1 and current level-0 tables stay in the
    // non-leaf cache and most walks read only the leaf. 8192 pages are four
    // times the main array, so a page has been evicted when it comes round
    // again.
    localparam bit [VPN_W-1:0] MARK_MAIN_BASE = 52'h4_0000;
    localparam int MARK_MAIN_PAGES = 16 * 512;
    localparam bit [VPN_W-1:0] MARK_MAIN_WARM = MARK_MAIN_BASE + 52'h2000;
    localparam int MARK_OTHERS = 4;
    localparam int MARK_OTHER_PAGES = 1024;
    localparam int MARK_BLOCK = 1000;

    typedef struct {
      vt_fence_t f;
      longint unsigned presented;
      longint unsigned accepted;
      longint unsigned acked;
    } mark_fence_t;

    test_space_t mark_main;
    test_space_t mark_others[MARK_OTHERS];
    bit [PA_W-1:0] mark_path[MARK_MAIN_PAGES][3];
    int mark_next_main;
    int mark_next_other[MARK_OTHERS];

    // requests sent and not yet answered, main (-1) or other context
    int mark_open_port[$];
    int mark_open_tag[$];
    int mark_open_owner[$];
    bit [VPN_W-1:0] mark_open_vpn[$];

    // fence stream
    bit mark_stop;
    bit mark_hold;
    bit mark_fencing;
    bit mark_in_fence;
    mark_fence_t mark_fence_log[$];

    // figures of the running phase
    string mark_phase_name;
    int mark_measured;
    int mark_under;
    int mark_five;
    int mark_late;
    int mark_late_retry;
    int mark_late_first_rule;
    int mark_together;
    int mark_beside_marks;
    int mark_kept_order;
    int mark_beyond_count;
    int mark_behind_stale;
    int mark_hits;
    int mark_retries;
    int mark_fences;
    int mark_worst_ack;
    int mark_reads[int];
    longint signed mark_most[int];
    int mark_tails[int];
    int mark_after[int];

    // reads of the block by AR cycle and by PTE, the leaf PTE of every other
    // context's page, and per port the cycles in which a marked RETRY waits
    // (any, and after its fence's window)
    vt_axi_read_t mark_trip[$];
    int mark_by_leaf[bit [PA_W-4:0]][$];
    bit [PA_W-1:0] mark_other_leaf[bit [VPN_W-1:0]];
    bit mark_held[int][longint unsigned];
    bit mark_late_held[int][longint unsigned];
    int mark_lane[int][longint unsigned];

    // four 2 MiB blocks of the context's own 1 GiB region, in turn
    function bit [VPN_W-1:0] mark_other_page(int owner, int index);
      int page;
      page = index % MARK_OTHER_PAGES;
      return region_page(AMODE_SV39, 2 + owner, (VPN_W'(page % 4) << 9) | VPN_W'(page / 4));
    endfunction

    function bit mark_is_main(bit [VPN_W-1:0] vpn);
      return vpn >= MARK_MAIN_BASE && vpn < MARK_MAIN_BASE + VPN_W'(MARK_MAIN_PAGES);
    endfunction

    function void mark_prune();
      for (int k = mark_open_tag.size() - 1; k >= 0; k--) begin
        if (!answer(mark_open_port[k], mark_open_tag[k]).done) continue;
        mark_open_port.delete(k);
        mark_open_tag.delete(k);
        mark_open_owner.delete(k);
        mark_open_vpn.delete(k);
      end
    endfunction

    function int mark_other_open();
      int count;
      count = 0;
      foreach (mark_open_owner[k]) if (mark_open_owner[k] >= 0) count++;
      return count;
    endfunction

    function void mark_send(int owner, vt_context_t ctx, bit [VPN_W-1:0] vpn);
      int port;
      port = $urandom_range(1);
      mark_open_port.push_back(port);
      mark_open_tag.push_back(send(port, ctx, vpn, load_u()));
      mark_open_owner.push_back(owner);
      mark_open_vpn.push_back(vpn);
    endfunction

    function void mark_send_main();
      mark_send(-1, mark_main.ctx, MARK_MAIN_BASE + VPN_W'(mark_next_main % MARK_MAIN_PAGES));
      mark_next_main++;
    endfunction

    // Requests of one page share its walk, and each of them is marked when
    // a fence cancels it.
    int mark_copies;

    function void mark_send_other();
      int owner;
      bit [VPN_W-1:0] vpn;
      owner = $urandom_range(MARK_OTHERS - 1);
      vpn = mark_other_page(owner, mark_next_other[owner]);
      mark_next_other[owner]++;
      repeat ($urandom_range(1, mark_copies)) mark_send(owner, mark_others[owner].ctx, vpn);
    endfunction

    // An other context with a request open is named when there is one. In
    // the address phase three fences in four name the page of the request
    // sent last among those, which is the likeliest to wait still, and the
    // fourth a page of the main context outside its 1 GiB region, with or
    // without its ASID.
    function vt_fence_t mark_pick_fence(int phase);
      int waiting[$];
      int pick;
      int owner;
      bit [VPN_W-1:0] page;
      foreach (mark_open_owner[k]) if (mark_open_owner[k] >= 0) waiting.push_back(k);
      pick = -1;
      if (waiting.size() != 0)
        pick = (phase == 0) ? waiting[$urandom_range(waiting.size() - 1)] : waiting[waiting.size() - 1];
      owner = (pick >= 0) ? mark_open_owner[pick] : $urandom_range(MARK_OTHERS - 1);
      if (phase == 0) return make_fence(FT_SFENCE, 0, 0, 1, mark_others[owner].ctx.asid);

      if ($urandom_range(3) != 0) begin
        if (pick >= 0) page = mark_open_vpn[pick];
        else page = mark_other_page(owner, $urandom_range(MARK_OTHER_PAGES - 1));
        return make_fence(FT_SFENCE, 1, page, 1, mark_others[owner].ctx.asid);
      end
      page = region_page(AMODE_SV39, $urandom_range(64, 127), VPN_W'($urandom_range('h3_ffff)));
      return make_fence(FT_SFENCE, 1, page, $urandom_range(1), mark_main.ctx.asid);
    endfunction

    // One fence presented 20 to 80 cycles after the last one, held back
    // while a block is measured
    task mark_fence_stream(int phase);
      mark_fence_t record;
      longint unsigned next;
      mark_fencing = 1;
      next = st.cycle + longint'($urandom_range(20, 80));
      while (!mark_stop) begin
        if (mark_hold || st.cycle + 2 < next) begin
          #10;
          continue;
        end
        mark_in_fence = 1;
        record.f = mark_pick_fence(phase);
        fence_now(record.f);
        record.presented = core.present_cycle;
        record.accepted = core.accept_cycle;
        record.acked = core.ack_cycle;
        mark_fence_log.push_back(record);
        mark_in_fence = 0;
        next = core.present_cycle + longint'($urandom_range(20, 80));
      end
      mark_fencing = 0;
    endtask

    // The fence accepted last at or before a cycle, or the first one after it
    function int mark_nearest_fence(longint unsigned at);
      int found;
      found = -1;
      foreach (mark_fence_log[k]) if (mark_fence_log[k].accepted <= at) found = k;
      if (found < 0 && mark_fence_log.size() != 0) found = 0;
      return found;
    endfunction

    function string mark_fence_line(int k, longint unsigned accepted, longint unsigned answered);
      mark_fence_t r;
      if (k < 0) return "no fence";
      r = mark_fence_log[k];
      return $sformatf("%s presented %0d, accepted P=%0d, fence_ack %s, miss accepted %s and answered %s",
                       fence_text(r.f), r.presented, r.accepted, cycle_from(r.acked, r.accepted),
                       cycle_from(accepted, r.accepted), cycle_from(answered, r.accepted));
    endfunction

    function bit [PA_W-1:0] mark_leaf(bit [VPN_W-1:0] vpn);
      vt_expect e;
      if (mark_is_main(vpn)) return mark_path[int'(vpn - MARK_MAIN_BASE)][2];
      if (!mark_other_leaf.exists(vpn)) begin
        e = model.translate(mark_others[int'(vpn >> 18) - 2].ctx, vpn, load_u());
        mark_other_leaf[vpn] = e.path[e.path.size() - 1];
      end
      return mark_other_leaf[vpn];
    endfunction

    // The fence whose span from acceptance to fence_ack holds a cycle, or -1
    function int mark_fence_of(longint unsigned at);
      foreach (mark_fence_log[k])
        if (mark_fence_log[k].accepted <= at && at < mark_fence_log[k].acked) return k;
      return -1;
    endfunction

    // One walk-lane answer as a job of the port's lane: a cycle by which it
    // can be answered, and a cycle no later than the one in which its count
    // reaches zero. An answer from a walk can be answered one cycle after
    // the walk's finish F, or in the cycle after its L3 for a merge in or
    // after F. Its count is at least 0, at least m for a merge m cycles
    // after the start while the walk runs, and at least f - 1 for a merge
    // in or after F, where the start comes before the leaf read's AR
    // handshake. A RETRY of a fence accepted in P is stale by P+6 with a
    // count of 7 from P+2 on. A RETRY can also be a waiter's answer whose
    // walk was killed or cancelled as it was taken, so it gets the earlier
    // bounds of the two.
    function void mark_job(int n, output longint unsigned ready_at, output longint unsigned zero_at);
      attempt_t at;
      bit [PA_W-4:0] leaf;
      longint unsigned decided;
      longint unsigned l3;
      longint unsigned finish;
      longint unsigned ar;
      longint unsigned span;
      longint unsigned stale_by;
      int k;
      int found;

      at = attempts[n];
      decided = at.answered - 1;
      ready_at = decided;
      zero_at = at.accepted + 4;

      // as a waiter
      leaf = mark_leaf(at.vpn) >> 3;
      found = -1;
      if (mark_by_leaf.exists(leaf))
        foreach (mark_by_leaf[leaf][j])
          if (mark_trip[mark_by_leaf[leaf][j]].r_cycle + 2 <= at.answered) found = mark_by_leaf[leaf][j];
      if (found >= 0) begin
        finish = mark_trip[found].r_cycle + 1;
        ar = mark_trip[found].ar_cycle;
        l3 = at.accepted + 3;
        if (l3 >= finish) begin
          if (l3 + 1 < ready_at) ready_at = l3 + 1;
          span = finish - ar + 1;
          zero_at = l3 + ((span > 15) ? 15 : span) - 1;
        end else begin
          if (finish + 1 < ready_at) ready_at = finish + 1;
          span = (l3 >= ar) ? l3 - ar + 1 : 0;
          zero_at = finish + ((span > 15) ? 15 : span);
        end
      end
      if (at.status != ST_RETRY) return;

      // as a stale entry
      k = mark_fence_of(at.answered);
      if (k < 0) begin
        ready_at = decided;
        zero_at = at.accepted + 4;
        return;
      end
      stale_by = mark_fence_log[k].accepted + 6;
      if (found < 0 || ready_at < stale_by) ready_at = (stale_by < decided) ? stale_by : decided;
      if (found < 0 || mark_fence_log[k].accepted + 9 < zero_at) zero_at = mark_fence_log[k].accepted + 9;
    endfunction

    // Whether some cycles a to b, with a from `from` and b from first_end to
    // last_end, must answer more of the port's jobs than they have cycles.
    // The jobs are the port's walk-lane answers seen up to `seen_to`.
    function bit mark_overload(int port, longint unsigned from, longint unsigned first_end,
                               longint unsigned last_end, longint unsigned seen_to, output string line);
      longint unsigned ready_at[$];
      longint unsigned zero_at[$];
      longint unsigned r;
      longint unsigned d;
      int demand;

      line = "";
      for (longint unsigned c = from + 1; c <= seen_to; c++) begin
        if (!mark_lane[port].exists(c)) continue;
        mark_job(mark_lane[port][c], r, d);
        ready_at.push_back(r);
        zero_at.push_back(d);
        line = {line, $sformatf(" %0d:%s id %0d vpn %h ready %0d count zero %0d;", c,
                                status_name(attempts[mark_lane[port][c]].status),
                                attempts[mark_lane[port][c]].id, attempts[mark_lane[port][c]].vpn,
                                r, d)};
      end
      for (longint unsigned b = first_end; b <= last_end; b++)
        for (longint unsigned a = from; a <= b; a++) begin
          demand = 0;
          foreach (ready_at[j]) if (ready_at[j] >= a && zero_at[j] <= b) demand++;
          if (demand > int'(b - a + 1)) return 1;
        end
      return 0;
    endfunction

    // Walker figure of every main miss of the block, with the reads, round
    // trips and forced waits of overhead_walks
    function void mark_measure(longint unsigned from, longint unsigned to);
      vt_axi_read_t trip[$];
      vt_axi_read_t mine[$];
      int by_id[int][$];
      int id_place[$];
      int by_leaf[bit [PA_W-4:0]][$];
      int leaf_reads[$];
      bit [PA_W-4:0] leaf;
      bit [PA_W-4:0] upper[2];
      attempt_t at;
      int page;
      int found;
      int id;
      int place;
      int earlier;
      int others;
      int reads;
      int nearest;
      bit behind_retry;
      bit behind_older;
      longint unsigned earliest;
      longint unsigned start;
      longint unsigned trips;
      longint unsigned forced;
      longint unsigned forced_first;
      longint signed head;
      longint signed tail;
      longint signed overhead;
      longint unsigned finish;
      longint unsigned bound;
      longint unsigned busy_from;
      longint unsigned figure_end;
      longint signed lateness;
      bit held;
      int k;
      string line;
      string jobs;

      collect_attempts();
      mark_lane.delete();
      mark_held.delete();
      mark_late_held.delete();
      stale_moments.delete();
      foreach (mark_fence_log[k]) begin
        stale_moments.push_back(mark_fence_log[k].acked);
        mark_fences++;
        if (int'(mark_fence_log[k].acked - mark_fence_log[k].presented) > mark_worst_ack)
          mark_worst_ack = int'(mark_fence_log[k].acked - mark_fence_log[k].presented);
      end

      // Only fences give RETRY here, each between its acceptance and its
      // acknowledge, since five contexts never run out of slots.
      foreach (attempts[n]) begin
        if (attempts[n].lane == LANE_WALK) mark_lane[attempts[n].port][attempts[n].answered] = n;
        if (attempts[n].status != ST_RETRY || attempts[n].lane != LANE_WALK) continue;
        stale_moments.push_back(attempts[n].answered);
        mark_retries++;
        found = 0;
        foreach (mark_fence_log[k])
          if (mark_fence_log[k].accepted <= attempts[n].answered &&
              attempts[n].answered < mark_fence_log[k].acked)
            found = 1;
        if (!found)
          fail($sformatf("%s: walk-lane RETRY in cycle %0d to port %0d id %0d vpn %h accepted %0d, outside every fence's span from acceptance to fence_ack (%s)",
                         mark_phase_name, attempts[n].answered, attempts[n].port, attempts[n].id,
                         attempts[n].vpn, attempts[n].accepted,
                         mark_fence_line(mark_nearest_fence(attempts[n].answered),
                                         attempts[n].accepted, attempts[n].answered)));

        // Every such RETRY is marked, from P+2 to the cycle before it is seen.
        k = mark_fence_of(attempts[n].answered);
        if (k < 0) continue;
        for (longint unsigned c = mark_fence_log[k].accepted + 2; c < attempts[n].answered; c++) begin
          mark_held[attempts[n].port][c] = 1;
          if (c >= mark_fence_log[k].accepted + 6) mark_late_held[attempts[n].port][c] = 1;
        end
      end

      scan_axi(from, to);
      trip = st.axi_log;
      trip.sort() with (item.ar_cycle);
      foreach (trip[k]) begin
        id_place.push_back(by_id[int'(trip[k].id)].size());
        by_id[int'(trip[k].id)].push_back(k);
        by_leaf[trip[k].addr[PA_W-1:3]].push_back(k);
      end
      mark_trip = trip;
      mark_by_leaf = by_leaf;

      foreach (attempts[n]) begin
        at = attempts[n];
        if (!mark_is_main(at.vpn) || at.status == ST_RETRY) continue;
        if (at.lane == LANE_HIT) begin
          mark_hits++;
          continue;
        end
        if (at.status != ST_OK) begin
          fail($sformatf("%s: main miss vpn %h answered %s", mark_phase_name, at.vpn,
                         status_name(at.status)));
          continue;
        end

        // The leaf read names the walk's AXI ID, and the reads of that ID
        // just before it on the page's path belong to the same walk.
        page = int'(at.vpn - MARK_MAIN_BASE);
        leaf = mark_path[page][2][PA_W-1:3];
        upper[0] = mark_path[page][0][PA_W-1:3];
        upper[1] = mark_path[page][1][PA_W-1:3];
        found = -1;
        leaf_reads.delete();
        if (by_leaf.exists(leaf)) leaf_reads = by_leaf[leaf];
        foreach (leaf_reads[j])
          if (trip[leaf_reads[j]].ar_cycle >= at.accepted && trip[leaf_reads[j]].r_cycle <= at.answered)
            found = leaf_reads[j];
        if (found < 0) begin
          fail($sformatf("%s: main miss port %0d id %0d vpn %h accepted %0d, answered OK on the walk lane in %0d with no read of its leaf PTE",
                         mark_phase_name, at.port, at.id, at.vpn, at.accepted, at.answered));
          continue;
        end
        mine.delete();
        mine.push_back(trip[found]);
        id = int'(trip[found].id);
        place = id_place[found];
        while (place > 0) begin
          earlier = by_id[id][place - 1];
          if (trip[earlier].ar_cycle < at.accepted ||
              (trip[earlier].addr[PA_W-1:3] != upper[0] && trip[earlier].addr[PA_W-1:3] != upper[1]))
            break;
          mine.push_front(trip[earlier]);
          place--;
        end

        others = others_outstanding(n);
        reads = mine.size();
        trips = 0;
        forced = 0;
        forced_first = 0;
        head = 0;
        earliest = at.accepted + 3;
        foreach (mine[j]) begin
          trips += read_trip(mine[j], earliest, start);
          if (j == 0) begin
            head = longint'(start) - longint'(at.accepted + 3);
            forced = forced_wait(at.accepted, start, 0, others == WALKS - 1);
            forced_first = forced_wait(at.accepted, start, 0);
          end
          earliest = mine[j].r_cycle;
        end
        overhead = longint'(at.answered) - longint'(at.accepted + 3) - longint'(trips + forced);
        tail = longint'(at.answered) - longint'(mine[reads - 1].r_cycle);

        // Any request: seen at most c + 8 cycles after its result, c + 15
        // while marked RETRYs wait, with c at most the walk's spare.
        finish = mine[reads - 1].r_cycle + 1;
        held = 0;
        for (longint unsigned c = finish; c < at.answered; c++) if (mark_held[at.port].exists(c)) held = 1;
        bound = finish + longint'((reads > 16) ? 15 : reads - 1) + (held ? 15 : 8);
        if (at.answered > bound) begin
          mark_beyond_count++;
          fail($sformatf("%s: main miss port %0d id %0d vpn %h with %0d reads seen in %0d, %0d cycles after its result in %0d, bound %0d%s",
                         mark_phase_name, at.port, at.id, at.vpn, reads, at.answered,
                         at.answered - finish, finish, bound - finish,
                         held ? " with marked RETRYs waiting" : ""));
        end

        mark_measured++;
        if (others > WALKS - 1) continue;
        mark_under++;
        if (others == WALKS - 1) mark_five++;
        if (forced != forced_first) mark_behind_stale++;
        mark_reads[reads]++;
        mark_tails[int'(tail)]++;
        if (!mark_most.exists(reads) || overhead > mark_most[reads]) mark_most[reads] = overhead;
        if (overhead + longint'(forced) - longint'(forced_first) > 3 * reads) mark_late_first_rule++;
        if (overhead <= 3 * reads) continue;
        lateness = overhead - 3 * reads;
        mark_after[int'(lateness)]++;

        // The order by counts (interface specification, timing) holds while
        // the port has no marked RETRY left after its fence's window, here
        // from the start of the port's busy lane to the miss's answer. The
        // bound of n cycles holds beside such marks as well.
        busy_from = at.answered - 1;
        while (mark_lane[at.port].exists(busy_from)) busy_from--;
        held = 0;
        for (longint unsigned c = busy_from; c < at.answered; c++)
          if (mark_late_held[at.port].exists(c)) held = 1;
        if (held) begin
          mark_beside_marks++;
          if (lateness > longint'(others)) begin
            errors++;
            $display("ERROR test cycle %0d: %s: main miss port %0d id %0d vpn %h accepted %0d, seen %0d, %0d cycles after its figure beside marked RETRYs, more than the %0d others outstanding at its acceptance",
                     st.cycle, mark_phase_name, at.port, at.id, at.vpn, at.accepted, at.answered,
                     lateness, others);
          end
          continue;
        end

        // A miss comes after its figure only if no order of one answer a
        // cycle keeps every count of its port. The port answers the
        // smallest count first, so some cycles a to b, with b from the
        // miss's finish to its figure, must then hold more answers that
        // can go no earlier than a and have a count of zero by b than they
        // have cycles.
        figure_end = at.answered - 1 - longint'(lateness);
        if (!mark_overload(at.port, busy_from, finish, figure_end, figure_end + 64, jobs)) begin
          mark_kept_order++;
          errors++;
          $display("ERROR test cycle %0d: %s: main miss port %0d id %0d vpn %h accepted %0d, finished %0d, seen %0d, %0d cycles after its figure, while an order of the port's answers kept every count",
                   st.cycle, mark_phase_name, at.port, at.id, at.vpn, at.accepted, finish,
                   at.answered, lateness);
          $display("  port %0d lane busy from %0d, answers as jobs (seen: ready, count zero):%s", at.port,
                   busy_from, jobs);
          continue;
        end

        // Otherwise a miss may come after its figure only behind answers
        // of requests accepted before it, in every cycle from its figure
        // on, and by at most n cycles for n others outstanding at its
        // acceptance.
        behind_older = overhead - 3 * reads <= others;
        for (longint unsigned c = at.answered - longint'(overhead - 3 * reads); c < at.answered; c++)
          if (!mark_lane[at.port].exists(c) || attempts[mark_lane[at.port][c]].accepted >= at.accepted)
            behind_older = 0;
        if (behind_older) begin
          mark_together++;
          continue;
        end

        // the port's walk lane between the last R beat and the answer
        behind_retry = 0;
        line = "";
        for (longint unsigned c = mine[reads - 1].r_cycle + 1; c < at.answered; c++) begin
          if (!mark_lane[at.port].exists(c)) continue;
          line = {line, $sformatf(" %0d:%s id %0d vpn %h", c,
                                  status_name(attempts[mark_lane[at.port][c]].status),
                                  attempts[mark_lane[at.port][c]].id,
                                  attempts[mark_lane[at.port][c]].vpn)};
          if (attempts[mark_lane[at.port][c]].status == ST_RETRY) behind_retry = 1;
        end
        if (line == "") line = " none";
        mark_late++;
        if (behind_retry) mark_late_retry++;
        nearest = mark_nearest_fence(at.answered);

        // Every late miss is printed, beyond the usual cap on messages.
        errors++;
        $display("ERROR test cycle %0d: %s: main miss port %0d id %0d vpn %h accepted %0d with %0d others outstanding, %0d reads, answered %0d, overhead %0d cycles over %0d allowed (%0d cycles of forced wait, %0d before the first read's round trip, answer %0d cycles after the last R beat); nearest fence %s",
                 st.cycle, mark_phase_name, at.port, at.id, at.vpn, at.accepted, others, reads,
                 at.answered, overhead, 3 * reads, forced, head, tail,
                 mark_fence_line(nearest, at.accepted, at.answered));
        $display("  walk lane of port %0d after the last R beat:%s", at.port, line);
      end
    endfunction

    // Misses of the main context, MARK_BLOCK to a block. At most six
    // requests are open at once, or seven in about a quarter of the 64-cycle
    // stretches, and one to three of them belong to the other contexts.
    task mark_block(int misses);
      longint unsigned from;
      int sent;
      int cap;
      int other_target;
      from = st.cycle;
      trace_ports(1);
      sent = 0;
      cap = WALKS;
      other_target = 2;
      while (sent < misses) begin
        if (st.cycle % 64 == 0) begin
          cap = ($urandom_range(3) == 0) ? WALKS + 1 : WALKS;
          other_target = $urandom_range(1, 3);
        end
        mark_prune();
        while (mark_open_tag.size() < cap && sent < misses) begin
          if (mark_other_open() < other_target) begin
            mark_send_other();
          end else begin
            mark_send_main();
            sent++;
          end
        end
        #10;
      end
      while (mark_open_tag.size() != 0) begin
        mark_prune();
        #10;
      end

      // Every read and fence of the block must be over before its figures.
      mark_hold = 1;
      while (mark_in_fence) #10;
      while (st.mem_outstanding != 0) #10;
      wait_cycles(4);
      trace_ports(0);
      mark_measure(from, st.cycle);
      st.axi_log.delete();
      st.ar_stalled.delete();
      mark_fence_log.delete();
      mark_hold = 0;
    endtask

    task mark_phase(int phase, int misses);
      longint unsigned start;
      string line;
      string after;
      mark_phase_name = (phase == 0) ? "sfence.vma of other ASIDs" : "address fences";
      mark_copies = (phase == 0) ? 2 : 3;
      mark_measured = 0;
      mark_under = 0;
      mark_five = 0;
      mark_late = 0;
      mark_late_retry = 0;
      mark_late_first_rule = 0;
      mark_together = 0;
      mark_beside_marks = 0;
      mark_kept_order = 0;
      mark_beyond_count = 0;
      mark_behind_stale = 0;
      mark_hits = 0;
      mark_retries = 0;
      mark_fences = 0;
      mark_worst_ack = 0;
      mark_reads.delete();
      mark_most.delete();
      mark_tails.delete();
      mark_after.delete();
      start = st.cycle;

      mark_stop = 0;
      mark_hold = 0;
      fork
        mark_fence_stream(phase);
      join_none
      for (int done = 0; done < misses; done += MARK_BLOCK) mark_block(MARK_BLOCK);
      mark_stop = 1;
      while (mark_fencing) #10;

      line = "";
      foreach (mark_most[reads])
        line = {line, $sformatf(" %0d:%0d/%0d", reads, mark_reads[reads], mark_most[reads])};
      $display("fence_mark_stream, %s: %0d misses measured, %0d under the figure's condition (%0d with five others outstanding), %0d late (%0d behind walk-lane RETRYs of their port), %0d after the figure behind older answers due together, %0d after the figure beside marked RETRYs after their window, %0d after the figure although an order kept every count, %0d hits, %0d cycles",
               mark_phase_name, mark_measured, mark_under, mark_five, mark_late, mark_late_retry,
               mark_together, mark_beside_marks, mark_kept_order, mark_hits, st.cycle - start);
      after = "";
      foreach (mark_after[n]) after = {after, $sformatf(" %0d:%0d", n, mark_after[n])};
      if (after == "") after = " none";
      $display("fence_mark_stream, %s: cycles after the figure:misses under the condition:%s",
               mark_phase_name, after);
      $display("fence_mark_stream, %s: reads:misses/largest overhead under the condition:%s",
               mark_phase_name, line);
      line = "";
      foreach (mark_tails[n]) line = {line, $sformatf(" %0d:%0d", n, mark_tails[n])};
      $display("fence_mark_stream, %s: answer cycles after the last R beat:misses:%s",
               mark_phase_name, line);
      $display("fence_mark_stream, %s: %0d fences, largest ack %0d cycles after presentation, %0d walk-lane RETRY answers, %0d misses credited with a wait behind a stale read (%0d would be late without that credit), %0d seen beyond c + 8 after their result (c + 15 with marks waiting)",
               mark_phase_name, mark_fences, mark_worst_ack, mark_retries, mark_behind_stale,
               mark_late_first_rule, mark_beyond_count);

      // the stream must be the one described
      check(mark_under >= misses * 6 / 10, $sformatf("%s: only %0d of %0d misses under the condition",
                                                   mark_phase_name, mark_under, misses));
      check(mark_reads.exists(1) && mark_reads[1] >= mark_under * 9 / 10, $sformatf(
            "%s: only %0d of %0d measured misses read their leaf alone", mark_phase_name,
            mark_reads.exists(1) ? mark_reads[1] : 0, mark_under));
      check(mark_fences >= (st.cycle - start) / 100, $sformatf(
            "%s: only %0d fences in %0d cycles", mark_phase_name, mark_fences, st.cycle - start));
      check(mark_retries >= mark_fences / ((phase == 0) ? 1 : 4), $sformatf(
            "%s: only %0d walk-lane RETRY answers for %0d fences", mark_phase_name, mark_retries,
            mark_fences));
    endtask

    // One main context, four others whose requests wait on walks, and a fence
    // naming one of the others every 20 to 80 cycles, with 1 to 3 cycles of
    // memory latency and ARREADY low a quarter of the cycles
    task test_fence_mark_stream();
      vt_expect expected;
      mark_main = new_space(0, AMODE_SV39, 0, 16'd1);
      for (int k = 0; k < MARK_MAIN_PAGES; k++)
        void'(space_map(mark_main, MARK_MAIN_BASE + VPN_W'(k), 0));
      void'(space_map(mark_main, MARK_MAIN_WARM, 0));
      for (int owner = 0; owner < MARK_OTHERS; owner++) begin
        mark_others[owner] = new_space(0, owner[0] ? AMODE_SV48 : AMODE_SV39, 0, 16'(11 + owner));
        for (int k = 0; k < MARK_OTHER_PAGES; k++)
          void'(space_map(mark_others[owner], mark_other_page(owner, k), 0));
      end
      image.seal();
      for (int k = 0; k < MARK_MAIN_PAGES; k++) begin
        expected = model.translate(mark_main.ctx, MARK_MAIN_BASE + VPN_W'(k), load_u());
        check(expected.path.size() == 3, $sformatf("main page %0d: a path of %0d reads", k,
                                                   expected.path.size()));
        if (expected.path.size() == 3) for (int j = 0; j < 3; j++) mark_path[k][j] = expected.path[j];
      end

      st.busy_hint = 1;
      mem_configure(1, 3, 25, 0);
      start_block();
      st.ar_trace = 1;

      // every context takes its slot, and the main context's level-1 table
      // is cached
      void'(send(PORT_D, mark_main.ctx, MARK_MAIN_WARM, load_u()));
      foreach (mark_others[owner])
        void'(send(owner % 2, mark_others[owner].ctx, mark_other_page(owner, MARK_OTHER_PAGES - 1),
                   load_u()));
      wait_idle();
      while (st.mem_outstanding != 0) #10;
      st.axi_log.delete();
      st.ar_stalled.delete();

      mark_phase(0, 60 * MARK_BLOCK);
      mark_phase(1, 20 * MARK_BLOCK);
      st.ar_trace = 0;
      st.ar_stalled.delete();
    endtask
