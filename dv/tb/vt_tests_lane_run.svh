// Walk answers due together on one port, included in vt_test

    // Z, its neighbour and the five other walked pages share one 2 MiB block
    // of the V=0 context. The block's warm page lies in another 2 MiB block
    // of the same 1 GiB region, so it leaves only the level-1 table cached.
    localparam bit [VPN_W-1:0] RUN_Z = 52'h3_0a45;
    localparam bit [VPN_W-1:0] RUN_NEIGHBOUR = 52'h3_0a44;
    localparam bit [VPN_W-1:0] RUN_BLOCK_WARM = 52'h3_0c10;
    localparam bit [VPN_W-1:0] RUN_FAR_BASE = 52'h1_2000;
    localparam int RUN_BLOCK_WALKS = 5;
    localparam int RUN_ROUNDS = 24;

    // F's VS root is guest PPN 0x20000005, beyond the 41-bit guest-physical
    // range of Sv39x4, so every walk of F ends without a read.
    localparam bit [43:0] RUN_FAR_ROOT = 44'h2000_0005;

    // The walk behind a walk-lane answer, as the ports show it. start is
    // exact with start_known set, and otherwise the L3 cycle of the walk's
    // first request, which the start never precedes. check is the check
    // cycle of a walk that reads.
    typedef struct {
      int reads;
      longint unsigned start;
      bit start_known;
      longint unsigned check;
    } lane_walk_t;

    // Result and count of a walk-lane answer. The answer must be decided
    // by due, the cycle of its result plus its count, and is seen a cycle
    // later. due is exact with exact set, an upper bound with only bounded
    // set, and unknown with neither. The result is there from the cycle
    // result at the latest and result_low at the earliest.
    typedef struct {
      longint unsigned result_low;
      longint unsigned result;
      longint unsigned due;
      int count;
      bit exact;
      bit bounded;
    } lane_due_t;

    // One walk-lane answer for the order check
    typedef struct {
      int port;
      longint unsigned result;
      longint unsigned due;
      longint unsigned decided;
      int count;
      bit exact;
      string label;
    } lane_job_t;

    typedef struct {
      int stretches;
      int unknown;
      int open;
      int kept;
      int shared;
      int answers;
      int late;
    } lane_order_tally_t;

    int lane_order_shown;

    function int lane_cap(longint signed count);
      return (count > 15) ? 15 : (count < 0) ? 0 : int'(count);
    endfunction

    // A miss starts its walk in its own L3 when a walker context is free
    // and no queued leader takes the start. With no fence and no slot wait,
    // six running walks or a queued leader in that cycle mean at least five
    // other requests outstanding at the miss's acceptance, so with at most
    // WALKS-2 the start is known. Otherwise a walk that reads shows its
    // start when its first read is on AR the cycle after the first
    // request's L3, or when AR was idle in the cycle before that read,
    // since a read requested in an earlier cycle would have gone onto AR
    // there.
    function lane_walk_t lane_walk_of(int first, vt_axi_read_t reads[$]);
      lane_walk_t walk;
      longint unsigned ar;
      walk.reads = reads.size();
      walk.start = attempts[first].accepted + 3;
      walk.start_known = others_outstanding(first) <= WALKS - 2;
      walk.check = 0;
      if (reads.size() == 0) return walk;
      ar = reads[0].ar_cycle;
      walk.check = reads[reads.size() - 1].r_cycle + 1;
      if (ar == walk.start + 1) begin
        walk.start_known = 1;
      end else if (!walk.start_known && !ar_ids.exists(ar - 1) && !st.ar_stalled.exists(ar - 1)) begin
        walk.start = ar - 1;
        walk.start_known = 1;
      end
      return walk;
    endfunction

    // Count of answer n on the given walk, own set for the request that
    // started it. scan_axi must have covered the walk's reads.
    function lane_due_t lane_due(int n, bit own, lane_walk_t walk);
      lane_due_t due;
      longint unsigned q;
      longint unsigned finish;
      int spare;
      q = attempts[n].accepted + 3;
      spare = (walk.reads == 0) ? 0 : walk.reads - 1;
      due.exact = 0;
      due.bounded = 1;
      due.count = 0;

      // a walk that reads nothing finishes two cycles after its start
      if (walk.reads == 0) begin
        due.result_low = own ? q + 2 : q + 1;
        due.result = due.result_low;
        if (!walk.start_known) begin
          due.bounded = 0;
          due.due = due.result;
          return due;
        end
        finish = walk.start + 2;
        if (own || q < finish) begin
          due.result_low = finish;
          due.result = finish;
          due.count = own ? 0 : lane_cap(longint'(q) - longint'(walk.start));
          due.exact = 1;
        end else begin
          // A merge onto the finished walk (result in q+1, count 1) and a
          // walk of its own after the entry's free (result in q+2, count 0)
          // are both due in q+2, and that walk starts in L3 under the
          // same rule as above.
          due.result_low = q + 1;
          due.result = q + 2;
          due.exact = others_outstanding(n) <= WALKS - 2;
          due.bounded = due.exact;
        end
        due.due = due.result + longint'(due.count);
        return due;
      end

      // A request that is not the walk's own may also have followed a
      // queued leader, whose count is the spare less a debt, so without a
      // known start its count is an upper bound.
      finish = walk.check;
      due.result = (own || q < finish) ? finish : q + 1;
      due.result_low = due.result;
      if (own) begin
        due.count = lane_cap(spare);
        due.exact = walk.start_known && walk.start == q;
      end else if (q < finish) begin
        due.count = lane_cap(longint'(q) - longint'(walk.start) + spare);
        if (q < walk.start) due.count = lane_cap(spare);
        due.exact = walk.start_known && q >= walk.start;
      end else begin
        due.count = lane_cap(longint'(finish) - longint'(walk.start) + spare) - 1;
        due.exact = walk.start_known;
      end
      due.due = due.result + longint'(due.count);
      return due;
    endfunction

    function lane_job_t lane_job(int n, lane_due_t due, string label);
      lane_job_t job;
      job.port = attempts[n].port;
      job.exact = due.exact;
      job.result = due.exact ? due.result : due.result_low;
      job.due = due.due;
      job.count = due.count;
      job.decided = attempts[n].answered - 1;
      job.label = label;
      return job;
    endfunction

    // Earliest due first over one busy stretch of a lane. Unit answers, so
    // EDF keeps every due cycle whenever any order does.
    function bit lane_edf_keeps(lane_job_t stretch[$]);
      bit done[int];
      longint unsigned t;
      int left;
      int pick;
      t = stretch[0].result;
      left = stretch.size();
      while (left > 0) begin
        pick = -1;
        foreach (stretch[k])
          if (!done.exists(k) && stretch[k].result <= t &&
              (pick < 0 || stretch[k].due < stretch[pick].due))
            pick = k;
        if (pick < 0) begin
          t = '1;
          foreach (stretch[k])
            if (!done.exists(k) && stretch[k].result < t) t = stretch[k].result;
          continue;
        end
        if (t > stretch[pick].due) return 0;
        done[pick] = 1;
        left--;
        t++;
      end
      return 1;
    endfunction

    function void lane_stretch(string what, lane_job_t stretch[$], inout lane_order_tally_t tally);
      string line;
      bit shown;
      tally.stretches++;
      foreach (stretch[k])
        if (!stretch[k].exact) begin
          tally.unknown++;
          return;
        end
      if (!lane_edf_keeps(stretch)) begin
        tally.open++;
        return;
      end
      tally.kept++;
      tally.answers += stretch.size();
      if (stretch.size() > 1) tally.shared++;
      shown = 0;
      foreach (stretch[k]) begin
        if (stretch[k].decided <= stretch[k].due) continue;
        tally.late++;
        fail($sformatf("%s: %s answered in %0d, seen in %0d, due in %0d (result in %0d, count %0d), while an order of the %0d answers of its stretch of port %0d keeps every count",
                       what, stretch[k].label, stretch[k].decided, stretch[k].decided + 1,
                       stretch[k].due, stretch[k].result, stretch[k].count, stretch.size(),
                       stretch[k].port));
        if (shown || lane_order_shown >= 10) continue;
        shown = 1;
        lane_order_shown++;
        line = "";
        foreach (stretch[j])
          line = {line, $sformatf("\n    %s: result %0d, count %0d, due %0d, answered %0d",
                                  stretch[j].label, stretch[j].result, stretch[j].count,
                                  stretch[j].due, stretch[j].decided)};
        $display("  stretch of port %0d:%s", stretch[k].port, line);
      end
    endfunction

    // Where some order of one answer a cycle keeps every count of a busy
    // stretch of a port, the port must keep them all. A busy stretch is a
    // run of answers whose spans, from the result to the later of the due
    // cycle and the answer, overlap, and stretches with an answer of
    // unknown count are skipped.
    function void lane_order_check(string what, lane_job_t jobs[$], inout lane_order_tally_t tally);
      lane_job_t port_jobs[$];
      lane_job_t stretch[$];
      longint unsigned reach;
      longint unsigned end_at;
      for (int port = 0; port < 2; port++) begin
        port_jobs = jobs.find() with (item.port == port);
        port_jobs.sort() with (item.result);
        stretch.delete();
        reach = 0;
        foreach (port_jobs[k]) begin
          if (stretch.size() != 0 && port_jobs[k].result > reach) begin
            lane_stretch(what, stretch, tally);
            stretch.delete();
          end
          stretch.push_back(port_jobs[k]);
          end_at = port_jobs[k].decided;
          if (port_jobs[k].exact && port_jobs[k].due > end_at) end_at = port_jobs[k].due;
          if (port_jobs[k].result > end_at) end_at = port_jobs[k].result;
          if (stretch.size() == 1 || end_at > reach) reach = end_at;
        end
        if (stretch.size() != 0) lane_stretch(what, stretch, tally);
      end
    endfunction

    function string lane_order_text(lane_order_tally_t tally);
      return $sformatf("%0d busy stretches of the walk lanes, %0d with an answer whose count the ports do not show, %0d that no order keeps, %0d that some order keeps (%0d of them with more than one answer, %0d answers), %0d answers beyond their due cycle in those",
                       tally.stretches, tally.unknown, tally.open, tally.kept, tally.shared,
                       tally.answers, tally.late);
    endfunction

    typedef struct {
      string name;
      int rounds;
      int unbuilt;
      int measured;
      int under;
      int beyond;
      int late;
      int passed;
      int slow;
      int second_beyond;
      longint signed most;
      longint signed most_second;
      longint signed most_far;
      longint signed most_wait;
      string most_at;
      lane_order_tally_t order;
    } run_tally_t;

    test_space_t run_space;
    vt_context_t run_far;

    function bit run_is_far(bit [VPN_W-1:0] vpn);
      return vpn >= RUN_FAR_BASE && vpn < RUN_FAR_BASE + 52'h1000;
    endfunction

    function run_tally_t run_tally(string name);
      run_tally_t tally;
      tally.name = name;
      tally.rounds = 0;
      tally.unbuilt = 0;
      tally.measured = 0;
      tally.under = 0;
      tally.beyond = 0;
      tally.late = 0;
      tally.passed = 0;
      tally.slow = 0;
      tally.second_beyond = 0;
      tally.most = -1000;
      tally.most_second = -1000;
      tally.most_far = -1000;
      tally.most_wait = -1000;
      tally.most_at = "-";
      tally.order = '{default: 0};
      return tally;
    endfunction

    // The first acceptance of a page in the round, which started its walk
    function int run_first(int n);
      int first;
      first = n;
      foreach (attempts[k])
        if (attempts[k].vpn == attempts[n].vpn && attempts[k].accepted < attempts[first].accepted)
          first = k;
      return first;
    endfunction

    function string run_label(int n, longint unsigned a);
      string name;
      if (attempts[n].vpn == RUN_Z && run_first(n) == n) name = "first load of Z";
      else if (attempts[n].vpn == RUN_Z) name = "second load of Z";
      else if (run_is_far(attempts[n].vpn)) name = "load of F";
      else name = $sformatf("load of Z+%0d", attempts[n].vpn - RUN_Z);
      return $sformatf("%s (ID %0d, accepted %s, answered %s)", name, attempts[n].id,
                       a_offset(longint'(attempts[n].accepted - a)),
                       a_offset(longint'(attempts[n].answered - a)));
    endfunction

    // A walk keeps its walker context, which is its AXI ID. Its leaf read is
    // the first one of the page's leaf PTE from its first acceptance on, and
    // its earlier reads are those of the same ID on the page's path just
    // before it.
    function void run_walk_reads(int first, bit [PA_W-1:0] path[$], output vt_axi_read_t reads[$]);
      vt_axi_read_t log[$];
      bit on_path[bit [PA_W-4:0]];
      int leaf;
      reads.delete();
      if (path.size() == 0) return;
      foreach (path[j]) on_path[path[j][PA_W-1:3]] = 1;
      log = st.axi_log;
      log.sort() with (item.ar_cycle);
      leaf = -1;
      foreach (log[k])
        if (leaf < 0 && log[k].ar_cycle >= attempts[first].accepted &&
            log[k].addr[PA_W-1:3] == path[path.size() - 1][PA_W-1:3])
          leaf = k;
      if (leaf < 0) return;
      reads.push_back(log[leaf]);
      for (int k = leaf - 1; k >= 0; k--) begin
        if (log[k].ar_cycle < attempts[first].accepted) break;
        if (log[k].id != log[leaf].id) continue;
        if (!on_path.exists(log[k].addr[PA_W-1:3])) break;
        reads.push_front(log[k]);
      end
    endfunction

    // Cycles beyond the round trips from 3 cycles after acceptance, as in
    // walk_figure. A request that merged counts the whole walk from the
    // first request's acceptance on.
    function longint signed run_overhead(int n, int first, vt_axi_read_t reads[$]);
      longint unsigned earliest;
      longint unsigned start;
      longint unsigned trips;
      longint unsigned forced;
      earliest = attempts[first].accepted + 3;
      trips = 0;
      forced = 0;
      foreach (reads[j]) begin
        trips += read_trip(reads[j], earliest, start);
        if (j == 0) forced = forced_wait(attempts[first].accepted, start, 0);
        earliest = reads[j].r_cycle;
      end
      return longint'(attempts[n].answered) - longint'(attempts[n].accepted + 3) -
          longint'(trips + forced);
    endfunction

    // Every walk-lane answer of the round against the walker figure, the
    // bound for answers due together and the wait from its result. Returns
    // the lateness of the second load of Z.
    function longint signed run_measure(string what, longint unsigned a, inout run_tally_t tally);
      vt_expect expected;
      vt_axi_read_t reads[$];
      lane_walk_t walk;
      lane_due_t due;
      lane_job_t jobs[$];
      int first;
      int others;
      longint signed overhead;
      longint signed lateness;
      longint signed bound;
      longint signed second;
      longint signed most;
      longint signed waited;
      string most_at;
      string second_at;

      stale_moments.delete();
      scan_axi(a, st.cycle);
      second = -1000;
      second_at = "-";
      most = -1000;
      most_at = "-";
      foreach (attempts[n]) begin
        if (attempts[n].lane != LANE_WALK) begin
          fail($sformatf("%s: %s answered %s on the %s lane, expected the walk lane", what,
                         run_label(n, a), status_name(attempts[n].status),
                         lane_text(attempts[n].lane)));
          continue;
        end
        first = run_first(n);
        expected = model.translate(run_is_far(attempts[n].vpn) ? run_far : run_space.ctx,
                                   attempts[n].vpn, load_u());
        run_walk_reads(first, expected.path, reads);
        walk = lane_walk_of(first, reads);
        due = lane_due(n, n == first, walk);
        if (expected.path.size() != 0 && reads.size() == 0) begin
          due.exact = 0;
          jobs.push_back(lane_job(n, due, run_label(n, a)));
          fail($sformatf("%s: %s, no read of its leaf PTE", what, run_label(n, a)));
          continue;
        end
        jobs.push_back(lane_job(n, due, run_label(n, a)));
        overhead = run_overhead(n, first, reads);
        lateness = overhead - 3 * ((reads.size() == 0) ? 1 : reads.size());
        others = others_outstanding(n);
        tally.measured++;

        // answers due together, under the figure's condition
        if (others <= WALKS - 1) begin
          tally.under++;
          bound = others;
          if (lateness > 0) tally.beyond++;
          if (reads.size() == 0 && lateness > tally.most_far) tally.most_far = lateness;
          if (lateness > most) begin
            most = lateness;
            most_at = run_label(n, a);
          end
          if (lateness > tally.most) begin
            tally.most = lateness;
            tally.most_at = {what, ", ", run_label(n, a)};
          end
          if (lateness > bound) begin
            tally.late++;
            fail($sformatf("%s: %s with %0d others outstanding, %0d reads, %0d cycles beyond the walker figure, expected at most %0d (answer by %s)",
                           what, run_label(n, a), others, reads.size(), lateness, bound,
                           a_offset(longint'(attempts[n].answered - a) - lateness + bound)));
          end
        end
        if (attempts[n].vpn == RUN_Z && n != first) begin
          second = lateness;
          second_at = a_offset(longint'(attempts[n].answered - a) - lateness);
        end

        // Wait from the result, where the ports show the count or a bound
        if (!due.bounded) continue;
        waited = longint'(attempts[n].answered) - longint'(due.result);
        if (waited - due.count > tally.most_wait) tally.most_wait = waited - due.count;
        if (attempts[n].answered > due.due + 8) begin
          tally.slow++;
          fail($sformatf("%s: %s answered %0d cycles after its result in %s, count %0d%s, expected at most %0d",
                         what, run_label(n, a), waited, a_offset(longint'(due.result - a)),
                         due.count, due.exact ? "" : " at most", due.count + 8));
        end
      end
      lane_order_check(what, jobs, tally.order);

      if (second > tally.most_second) tally.most_second = second;
      if (second > 0) tally.second_beyond++;
      $display("%s: largest lateness under the condition %s (%s); second load of Z %s cycles beyond its figure %s",
               what, figure_text(most), most_at, figure_text(second), second_at);
      return second;
    endfunction

    // Loads of F answered after a load of F accepted after them
    function int run_passed(string what, longint unsigned a, bit strict);
      int count;
      int by;
      count = 0;
      foreach (attempts[n]) begin
        if (!run_is_far(attempts[n].vpn)) continue;
        by = -1;
        foreach (attempts[k])
          if (run_is_far(attempts[k].vpn) && attempts[k].accepted > attempts[n].accepted &&
              attempts[k].answered < attempts[n].answered && by < 0)
            by = k;
        if (by < 0) continue;
        count++;
        if (strict)
          fail($sformatf("%s: %s answered after the %s", what, run_label(n, a), run_label(by, a)));
      end
      return count;
    endfunction

    function void run_total(run_tally_t tally, bit show_far);
      $display("%s: %0d rounds, %0d not built, %0d answers measured, %0d under the figure's condition, %0d beyond the figure, %0d beyond the bound for answers due together, %0d beyond their count plus 8 after the result%s",
               tally.name, tally.rounds, tally.unbuilt, tally.measured, tally.under, tally.beyond,
               tally.late, tally.slow,
               show_far ? $sformatf(", %0d loads of F passed by a later one", tally.passed) : "");
      $display("%s: largest lateness %s (%s), second load of Z beyond its figure in %0d rounds, by at most %s%s, largest wait after the result over the count %s",
               tally.name, figure_text(tally.most), tally.most_at, tally.second_beyond,
               figure_text(tally.most_second),
               show_far ? $sformatf(", largest lateness of a load of F %s",
                                    figure_text(tally.most_far)) : "",
               figure_text(tally.most_wait));
      $display("%s: %s", tally.name, lane_order_text(tally.order));
    endfunction

    function void run_trace_start();
      st.axi_log.delete();
      st.ar_stalled.delete();
      trace_ports(1);
      st.ar_trace = 1;
    endfunction

    task run_trace_stop();
      wait_idle();
      while (st.mem_outstanding != 0) #10;
      wait_cycles(4);
      trace_ports(0);
      st.ar_trace = 0;
      collect_attempts();
    endtask

    // Z in A and A+1 on the instruction port with IDs 0 and 5, then loads of
    // F as fast as the port takes them, each of a new page. Z's walk reads
    // its leaf alone.
    task run_round(inout run_tally_t tally, input int latency, input int loads, input bit example);
      vt_l1_answer_t a;
      vt_axi_read_t reads[$];
      vt_expect expected;
      longint unsigned start;
      longint unsigned plan[$];
      int far_loads[$];
      int z[$];
      int passed;
      bit built;
      string what;
      string line;

      what = example ? "walk_answer_run, the example" :
          $sformatf("walk_answer_run, latency %0d, %0d loads of F", latency, loads);
      // The memory model's latency counts from the cycle after the AR
      // handshake, so a round trip of n cycles takes n-1.
      mem_configure(latency - 1, latency - 1, 0, 0);
      start_block();
      foreach (l1[port]) l1[port].id_plan.delete();
      access(PORT_I, run_space.ctx, RUN_NEIGHBOUR, load_u(), a);
      expect_status(a, ST_OK, {what, ": warm neighbour"});
      access(PORT_I, run_far, RUN_FAR_BASE + 52'hfff, load_u(), a);
      expect_status(a, ST_GPF, {what, ": warm load of F"});
      wait_cycles(20);

      run_trace_start();
      l1[0].id_plan = '{0, 5, 1, 2, 3, 4, 6, 7};
      void'(send(PORT_I, run_space.ctx, RUN_Z, load_u()));
      void'(send(PORT_I, run_space.ctx, RUN_Z, load_u()));
      for (int k = 0; k < loads; k++)
        void'(send(PORT_I, run_far, RUN_FAR_BASE + VPN_W'(k), load_u()));
      run_trace_stop();

      // the case as built
      z.delete();
      far_loads.delete();
      foreach (attempts[n]) begin
        if (attempts[n].vpn == RUN_Z) z.push_back(n);
        if (run_is_far(attempts[n].vpn)) far_loads.push_back(n);
      end
      far_loads.sort() with (attempts[item].accepted);
      built = z.size() == 2 && far_loads.size() == loads;
      start = (z.size() != 0) ? attempts[z[0]].accepted : st.cycle;
      if (built) begin
        built = attempts[z[0]].id == 0 && attempts[z[1]].id == 5 &&
            attempts[z[1]].accepted == start + 1;
        plan = '{2, 3, 4, 5, 6, 7, 9, 10};
        foreach (far_loads[k])
          if (k < 6 || (example && k < 8))
            built &= attempts[far_loads[k]].accepted == start + plan[k];
      end
      expected = model.translate(run_space.ctx, RUN_Z, load_u());
      reads.delete();
      if (z.size() != 0) run_walk_reads(z[0], expected.path, reads);
      built &= reads.size() == 1 && others_outstanding(z[0]) == 0;
      if (example && reads.size() == 1)
        built &= reads[0].ar_cycle == start + 4 && reads[0].r_cycle == start + 6;

      line = "";
      foreach (far_loads[k])
        if (k < 8)
          line = {line, $sformatf(" %s/%s",
                                  a_offset(longint'(attempts[far_loads[k]].accepted - start)),
                                  a_offset(longint'(attempts[far_loads[k]].answered - start)))};
      if (far_loads.size() > 8) line = {line, " ..."};
      $display("%s: Z's reads %0d, leaf AR in %s and beat in %s, Z answered in %s and %s, F accepted/answered%s",
               what, reads.size(),
               (reads.size() == 0) ? "-" : a_offset(longint'(reads[0].ar_cycle - start)),
               (reads.size() == 0) ? "-" : a_offset(longint'(reads[0].r_cycle - start)),
               (z.size() > 0) ? a_offset(longint'(attempts[z[0]].answered - start)) : "-",
               (z.size() > 1) ? a_offset(longint'(attempts[z[1]].answered - start)) : "-", line);
      tally.rounds++;
      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built", what));
        return;
      end

      passed = run_passed(what, start, example);
      tally.passed += passed;
      if (run_measure(what, start, tally) > 0 && example)
        fail($sformatf("%s: second load of Z answered in %s, beyond its figure", what,
                       a_offset(longint'(attempts[z[1]].answered - start))));
      $display("%s: %0d loads of F answered after a later load of F", what, passed);
    endtask

    // The example of the fault, then rounds of memory latency 2 to 12 and 8
    // to 80 loads of F
    task test_walk_answer_run();
      vt_table_t g;
      vt_table_t vs;
      run_tally_t example;
      run_tally_t sweep;

      run_space = new_space(0, AMODE_SV39, 0, 16'd40);
      void'(space_map(run_space, RUN_NEIGHBOUR, 0));
      void'(space_map(run_space, RUN_Z, 0));
      g = builder.new_g(AMODE_SV39);
      vs = builder.new_vs(AMODE_SV39, g);
      run_far = make_context(1, 14'd5, 16'd7, vs, g);
      run_far.s1_ppn = RUN_FAR_ROOT;
      image.seal();
      st.busy_hint = 1;

      example = run_tally("walk_answer_run, the example");
      sweep = run_tally("walk_answer_run, the sweep");
      run_round(example, 2, 8, 1);
      for (int r = 0; r < RUN_ROUNDS; r++)
        run_round(sweep, 2 + r % 11, 8 + 72 * r / (RUN_ROUNDS - 1), 0);

      run_total(example, 1);
      run_total(sweep, 1);
    endtask

    // Z in A and A+1 on the instruction port with IDs 0 and 5, and five
    // other pages of its block from A+1+gap. Each walk reads the level-1
    // PTE and its leaf. With placed set the memory model returns the six
    // leaf reads one a cycle from A+2*latency+16, well after the last leaf
    // AR, so that the five walks finish right after Z's at any latency.
    task block_round(inout run_tally_t tally, input int latency, input int gap, input bit placed);
      vt_l1_answer_t a;
      vt_axi_read_t reads[$];
      vt_expect expected;
      longint unsigned accepted;
      longint unsigned start;
      longint unsigned finish[$];
      int walks[$];
      int z[$];
      bit built;
      string what;
      string line;

      what = $sformatf("walk_answer_block, latency %0d, gap %0d", latency, gap);
      if (placed) what = {what, ", leaf beats placed"};
      mem_configure(latency - 1, latency - 1, 0, 0);
      start_block();
      foreach (l1[port]) l1[port].id_plan.delete();
      access(PORT_I, run_space.ctx, RUN_BLOCK_WARM, load_u(), a);
      expect_status(a, ST_OK, {what, ": warm page of another block"});
      wait_cycles(20);

      run_trace_start();
      l1[0].id_plan = '{0, 5, 1, 2, 3, 4, 6};
      void'(send(PORT_I, run_space.ctx, RUN_Z, load_u()));
      void'(send(PORT_I, run_space.ctx, RUN_Z, load_u()));
      while (!l1[0].presenting) #10;
      accepted = st.cycle + 1;
      if (placed)
        for (int k = 0; k <= RUN_BLOCK_WALKS; k++)
          mem_place_beat(pte_host(run_space.s1, RUN_Z + VPN_W'(k), 0),
                         accepted + longint'(2 * latency + 16 + k), .once(1));
      while (st.cycle + 2 < accepted + 1 + longint'(gap)) #10;
      for (int k = 1; k <= RUN_BLOCK_WALKS; k++)
        void'(send(PORT_I, run_space.ctx, RUN_Z + VPN_W'(k), load_u()));
      run_trace_stop();

      // the case as built
      z.delete();
      walks.delete();
      foreach (attempts[n])
        if (attempts[n].vpn == RUN_Z) z.push_back(n);
        else walks.push_back(n);
      walks.sort() with (attempts[item].accepted);
      built = z.size() == 2 && walks.size() == RUN_BLOCK_WALKS;
      start = (z.size() != 0) ? attempts[z[0]].accepted : st.cycle;
      if (built)
        built = attempts[z[0]].id == 0 && attempts[z[1]].id == 5 &&
            attempts[z[1]].accepted == start + 1 && others_outstanding(z[0]) == 0;
      finish.delete();
      line = "";
      foreach (walks[k])
        if (built) built &= attempts[walks[k]].accepted == start + 1 + longint'(gap + k);
      if (z.size() != 0) walks.push_front(z[0]);
      foreach (walks[k]) begin
        expected = model.translate(run_space.ctx, attempts[walks[k]].vpn, load_u());
        run_walk_reads(walks[k], expected.path, reads);
        built &= reads.size() == 2;
        finish.push_back((reads.size() == 0) ? 0 : reads[reads.size() - 1].r_cycle + 1);
        line = {line, $sformatf(" %s:%0d/%s/%s", (k == 0) ? "Z" : $sformatf("Z+%0d", k),
                                reads.size(),
                                a_offset(longint'(finish[k] - start)),
                                a_offset(longint'(attempts[walks[k]].answered - start)))};
        if (k > 0) built &= finish[k] == finish[0] + longint'(k);
        if (placed) built &= finish[k] == start + longint'(2 * latency + 17 + k);
      end
      $display("%s: reads/check cycle/answer%s, second load of Z answered in %s", what, line,
               (z.size() > 1) ? a_offset(longint'(attempts[z[1]].answered - start)) : "-");
      tally.rounds++;
      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built", what));
        return;
      end
      if (run_measure(what, start, tally) > 0)
        fail($sformatf("%s: second load of Z answered in %s, beyond its figure", what,
                       a_offset(longint'(attempts[z[1]].answered - start))));
    endtask

    task test_walk_answer_block();
      run_tally_t tally;
      run_space = new_space(0, AMODE_SV39, 0, 16'd40);
      void'(space_map(run_space, RUN_BLOCK_WARM, 0));
      for (int k = 0; k <= RUN_BLOCK_WALKS; k++) void'(space_map(run_space, RUN_Z + VPN_W'(k), 0));
      image.seal();
      st.busy_hint = 1;
      tally = run_tally("walk_answer_block");
      // Unplaced, the five walks finish right after Z's only up to a latency
      // of 4. With a latency of 2 and a gap of 2 the last walk finds the
      // level-1 PTE cached.
      for (int latency = 2; latency <= 4; latency++) block_round(tally, latency, 1, 0);
      for (int latency = 2; latency <= 12; latency++)
        for (int gap = 1; gap <= 2; gap++)
          if (latency > 2 || gap == 1) block_round(tally, latency, gap, 1);
      run_total(tally, 0);
    endtask
