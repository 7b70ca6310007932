// Walker waits and early-freed fills, included in vt_test

    // one acceptance of a request and the answer that ended it
    typedef struct {
      int port;
      bit [ID_W-1:0] id;
      bit [VPN_W-1:0] vpn;
      longint unsigned accepted;
      longint unsigned answered;
      int lane;
      bit [ST_W-1:0] status;
    } attempt_t;

    typedef struct {
      int reads;
      longint signed overhead;
      longint signed ar_wait;
      longint signed raw;
      longint signed first_read;
      longint signed forced;
    } walk_figure_t;

    attempt_t attempts[$];

    function void trace_ports(bit on);
      foreach (l1[port]) begin
        if (on) l1[port].trace_log.delete();
        l1[port].trace = on;
      end
    endfunction

    function void collect_attempts();
      int open[int];
      attempt_t item;
      vt_l1_event_t e;
      attempts.delete();
      for (int port = 0; port < 2; port++) begin
        open.delete();
        foreach (l1[port].trace_log[k]) begin
          e = l1[port].trace_log[k];
          if (e.accept) begin
            item.port = port;
            item.id = e.id;
            item.vpn = e.vpn;
            item.accepted = e.cycle;
            item.answered = 0;
            item.lane = LANE_ANY;
            item.status = ST_OK;
            open[int'(e.id)] = attempts.size();
            attempts.push_back(item);
          end else if (open.exists(int'(e.id))) begin
            attempts[open[int'(e.id)]].answered = e.cycle;
            attempts[open[int'(e.id)]].lane = e.lane;
            attempts[open[int'(e.id)]].status = e.status;
            open.delete(int'(e.id));
          end
        end
      end
    endfunction

    // A request answered in the cycle of the acceptance still counts as
    // outstanding.
    function int others_outstanding(int n);
      int count;
      count = 0;
      foreach (attempts[k])
        if (k != n && attempts[k].accepted <= attempts[n].accepted &&
            (attempts[k].answered == 0 || attempts[k].answered >= attempts[n].accepted))
          count++;
      return count;
    endfunction

    // Walker figure of one attempt, with AR waits and forced waits counted
    // as round trip as in overhead_walks, and beside it the figure with AR
    // waits alone and the one over plain AR-to-R trips. stale_moments must
    // hold the fence acknowledges and walk-lane RETRY answers before it.
    function walk_figure_t walk_figure(attempt_t at, bit [PA_W-1:0] path[$], bit slot_wait = 0);
      walk_figure_t figure;
      bit on_path[bit [PA_W-4:0]];
      vt_axi_read_t mine[$];
      longint unsigned earliest;
      longint unsigned start;
      longint unsigned trips;
      longint unsigned raw_trips;

      foreach (path[j]) on_path[path[j][PA_W-1:3]] = 1;
      foreach (st.axi_log[k])
        if (st.axi_log[k].ar_cycle >= at.accepted && st.axi_log[k].r_cycle <= at.answered &&
            on_path.exists(st.axi_log[k].addr[PA_W-1:3]))
          mine.push_back(st.axi_log[k]);
      mine.sort() with (item.ar_cycle);
      scan_axi(at.accepted + 3, at.answered + 1);

      trips = 0;
      raw_trips = 0;
      earliest = at.accepted + 3;
      figure.first_read = -1;
      figure.forced = 0;
      foreach (mine[j]) begin
        trips += read_trip(mine[j], earliest, start);
        if (j == 0) begin
          figure.first_read = longint'(mine[j].ar_cycle) - longint'(at.accepted + 3);
          figure.forced = longint'(forced_wait(at.accepted, start, slot_wait));
        end
        raw_trips += mine[j].r_cycle - mine[j].ar_cycle;
        earliest = mine[j].r_cycle;
      end
      figure.reads = mine.size();
      figure.ar_wait = longint'(at.answered) - longint'(at.accepted + 3) - longint'(trips);
      figure.overhead = figure.ar_wait - figure.forced;
      figure.raw = longint'(at.answered) - longint'(at.accepted + 3) - longint'(raw_trips);
      return figure;
    endfunction

    // A context may wait for a slot when it has not taken one since the
    // reset or lost it to a fence. The slot table retires a slot on its own
    // only while 15 are LIVE, and a slot stops being FREE only when a
    // context without one takes it, so from SLOTS-1 takings on any context
    // may have lost its slot. The attempts must cover everything since the
    // reset, with one page per context, and a fence in cycle retired_at (0
    // for none) retired every slot.
    function bit may_wait_for_slot(int n, longint unsigned retired_at);
      bit holder[bit [VPN_W-1:0]];
      bit retired;
      int takings;
      attempt_t sorted[$];
      sorted = attempts;
      sorted.sort() with (item.accepted);
      takings = 0;
      retired = retired_at == 0;
      foreach (sorted[m]) begin
        if (sorted[m].accepted >= attempts[n].accepted) break;
        if (!retired && sorted[m].accepted > retired_at) begin
          holder.delete();
          retired = 1;
        end
        if (!holder.exists(sorted[m].vpn)) takings++;
        holder[sorted[m].vpn] = 1;
      end
      if (!retired && attempts[n].accepted > retired_at) holder.delete();
      return !holder.exists(attempts[n].vpn) || takings >= SLOTS - 1;
    endfunction

    // Cancelled walks keep their walker contexts until their root reads
    // return, so the reissues, or a new context's miss, wait for one.
    task test_walk_wait_cancel();
      localparam int LATENCY = 100;
      localparam bit [VPN_W-1:0] FENCED = 52'h7_f0f0;
      test_space_t spaces[$];
      test_space_t probe;
      bit [VPN_W-1:0] pages[$];
      bit [VPN_W-1:0] probe_page;
      vt_context_t ctx;
      vt_expect expected;
      walk_figure_t figure;
      longint unsigned reads_before;
      longint unsigned fenced_at;
      longint unsigned last_retry;
      int delays[2];
      int retried;
      int measured;
      int outside;
      int slot_waits;
      bit slot_wait;
      int over;
      int over_ar_wait;
      int others;
      int probe_tag;
      longint signed worst;
      int worst_reads;
      longint signed worst_ar_wait;
      int worst_ar_wait_reads;
      string kind;

      for (int k = 0; k < WALKS; k++) begin
        spaces.push_back(new_space(0, AMODE_SV39, 0, 16'(k + 1)));
        pages.push_back(52'h4_0000 + VPN_W'(k * 'h201));
        void'(space_map(spaces[k], pages[k], 0));
      end
      probe = new_space(0, AMODE_SV39, 0, 16'd50);
      probe_page = 52'h4_1234;
      void'(space_map(probe, probe_page, 0));
      image.seal();
      st.busy_hint = 1;
      mem_configure(LATENCY, LATENCY, 0, 0);
      delays = '{0, 50};

      for (int kill = 0; kill < 2; kill++) begin
        foreach (delays[d]) begin
          kind = kill ? "slot retirement" : "address fence";
          start_block();
          st.ar_trace = 1;
          trace_ports(1);
          stale_moments.delete();
          sweep_ends.delete();
          sweep_watch = 1;
          fork
            watch_sweeps();
          join_none

          // six walks on their root reads
          reads_before = st.ar_reads;
          for (int k = 0; k < WALKS; k++) void'(send(k % 2, spaces[k].ctx, pages[k], load_u()));
          while (st.ar_reads < reads_before + WALKS) #10;
          wait_cycles(delays[d]);

          // The reissues of the retired contexts are held back, so that the
          // new context's miss is the only request outstanding.
          if (kill) begin
            l1[0].retry_delay = 4000;
            l1[1].retry_delay = 4000;
            fence_now(make_fence(FT_SFENCE));
            fenced_at = core.accept_cycle;
            stale_moments.push_back(core.ack_cycle);
            while (l1[0].outstanding() + l1[1].outstanding() != 0) #10;
            probe_tag = send(PORT_D, probe.ctx, probe_page, load_u());
            wait_done(PORT_D, probe_tag);
          end else begin
            fence_now(make_fence(FT_SFENCE, 1, FENCED));
            fenced_at = core.accept_cycle;
            stale_moments.push_back(core.ack_cycle);
          end
          wait_idle();
          sweep_watch = 0;
          l1[0].retry_delay = 0;
          l1[1].retry_delay = 0;
          trace_ports(0);
          collect_attempts();
          foreach (attempts[n])
            if (attempts[n].status == ST_RETRY && attempts[n].lane == LANE_WALK)
              stale_moments.push_back(attempts[n].answered);

          // walk-lane answers after the fence
          retried = 0;
          measured = 0;
          outside = 0;
          slot_waits = 0;
          over = 0;
          over_ar_wait = 0;
          worst = -1000;
          worst_reads = 0;
          worst_ar_wait = -1000;
          worst_ar_wait_reads = 0;
          foreach (attempts[n]) if (attempts[n].status == ST_RETRY) retried++;
          foreach (attempts[n]) begin
            if (attempts[n].status == ST_RETRY || attempts[n].lane != LANE_WALK ||
                attempts[n].accepted <= fenced_at)
              continue;
            last_retry = 0;
            foreach (attempts[r])
              if (attempts[r].status == ST_RETRY && attempts[r].answered <= attempts[n].accepted &&
                  attempts[r].answered > last_retry)
                last_retry = attempts[r].answered;
            ctx = probe.ctx;
            foreach (pages[k]) if (pages[k] == attempts[n].vpn) ctx = spaces[k].ctx;
            expected = model.translate(ctx, attempts[n].vpn, load_u());
            slot_wait = may_wait_for_slot(n, kill ? fenced_at : 0);
            figure = walk_figure(attempts[n], expected.path, slot_wait);
            others = others_outstanding(n);
            $display("walk_wait_cancel, %s %0d cycles after the root reads: vpn %h accepted %0d with %0d others outstanding, %0d cycles after the last RETRY, %s, %0d reads, overhead %0d with %0d cycles of forced wait, %0d with AR waits alone, %0d over AR-to-R trips, first read %0d cycles after the walk could start",
                     kind, delays[d], attempts[n].vpn, attempts[n].accepted, others,
                     longint'(attempts[n].accepted) - longint'(last_retry),
                     slot_wait ? "may wait for a slot" : "holds its slot", figure.reads,
                     figure.overhead, figure.forced, figure.ar_wait, figure.raw, figure.first_read);
            check(attempts[n].status == ST_OK && figure.reads > 0, $sformatf(
                  "%s: vpn %h answered %s with %0d reads", kind, attempts[n].vpn,
                  status_name(attempts[n].status), figure.reads));
            if (others > WALKS - 1) begin
              outside++;
              continue;
            end
            if (slot_wait) slot_waits++;
            measured++;
            if (figure.ar_wait > 3 * figure.reads) over_ar_wait++;
            if (figure.ar_wait - 3 * figure.reads > worst_ar_wait - 3 * worst_ar_wait_reads) begin
              worst_ar_wait = figure.ar_wait;
              worst_ar_wait_reads = figure.reads;
            end
            if (figure.overhead - 3 * figure.reads > worst - 3 * worst_reads) begin
              worst = figure.overhead;
              worst_reads = figure.reads;
            end
            if (figure.overhead > 3 * figure.reads) begin
              over++;
              fail($sformatf("%s %0d cycles after the root reads: vpn %h, accepted with %0d others outstanding, overhead %0d cycles for %0d reads with forced waits counted",
                             kind, delays[d], attempts[n].vpn, others, figure.overhead,
                             figure.reads));
            end
          end
          $display("walk_wait_cancel, %s %0d cycles after the root reads: %0d RETRY answers, %0d walks measured (%0d over the bound), %0d with six others outstanding, %0d of the measured may wait for a slot, worst %0d cycles for %0d reads",
                   kind, delays[d], retried, measured, over, outside, slot_waits, worst, worst_reads);
          $display("walk_wait_cancel, %s %0d cycles after the root reads, AR waits alone: %0d walks over the bound, worst %0d cycles for %0d reads",
                   kind, delays[d], over_ar_wait, worst_ar_wait, worst_ar_wait_reads);
          check(retried != 0, $sformatf("%s %0d cycles after the root reads: no walk was cancelled",
                                        kind, delays[d]));
          check(measured != 0, $sformatf("%s %0d cycles after the root reads: no walk measured",
                                         kind, delays[d]));
          st.ar_trace = 0;
          st.ar_stalled.delete();
        end
      end
    endtask

    // ARREADY low from stall_start until stall_end
    longint unsigned stall_end;

    task release_arready(int unsigned latency);
      while (st.cycle < stall_end) #10;
      mem_configure(latency, latency, 0, 0);
    endtask

    // Six walks are cancelled while ARREADY is low and only the first root
    // read is on AR. A cancelled walk whose read was not yet presented must
    // issue none, so the new context's lone miss gets a walker context at
    // once and its first read waits on AR behind the stalled one.
    task test_walk_wait_cancel_stall();
      localparam int ROUNDS = 3;
      localparam bit [VPN_W-1:0] REGION_PAGE = 52'h4_0100;
      localparam bit [VPN_W-1:0] PROBE_WARM = 52'h8_0010;
      localparam bit [VPN_W-1:0] PROBE_PAGE = 52'h10_0040;
      test_space_t spaces[$];
      test_space_t probe;
      bit [VPN_W-1:0] pages[$];
      bit on_path[int][bit [PA_W-4:0]];
      bit probe_path[bit [PA_W-4:0]];
      vt_expect expected;
      vt_expect probe_expected;
      vt_l1_answer_t a;
      walk_figure_t figure;
      vt_axi_read_t read;
      longint unsigned retried_at[int];
      longint unsigned reissued_at[int];
      longint unsigned fence_first;
      longint unsigned last_retry;
      longint unsigned window_end;
      longint unsigned stall_start;
      longint unsigned released;
      longint unsigned low;
      int tags[$];
      int probe_tag;
      int probe_index;
      int first_log;
      int owner;
      int latency;
      int stall;
      int fence_delay;
      int gap;
      int cancelled;
      int others;
      int stray_reads;
      bit slot_wait;
      string slot_text;
      string kind;

      for (int k = 0; k < WALKS; k++) begin
        spaces.push_back(new_space(0, AMODE_SV39, 0, 16'(90 + k)));
        pages.push_back(52'h4_0000 + VPN_W'(k * 'h201));
        void'(space_map(spaces[k], pages[k], 0));
      end
      probe = new_space(0, AMODE_SV39, 0, 16'd200);
      void'(space_map(probe, PROBE_WARM, 0));
      void'(space_map(probe, PROBE_PAGE, 0));
      image.seal();
      st.busy_hint = 1;
      foreach (pages[k]) begin
        expected = model.translate(spaces[k].ctx, pages[k], load_u());
        foreach (expected.path[j]) on_path[k][expected.path[j][PA_W-1:3]] = 1;
      end
      probe_expected = model.translate(probe.ctx, PROBE_PAGE, load_u());
      foreach (probe_expected.path[j]) probe_path[probe_expected.path[j][PA_W-1:3]] = 1;

      for (int form = 0; form < 3; form++) begin
        case (form)
          0: kind = "address fence";
          1: kind = "fence without address or ASID";
          default: kind = "fences naming each ASID";
        endcase
        for (int round = 0; round < ROUNDS; round++) begin
          latency = $urandom_range(120, 40);
          stall = (form == 2) ? $urandom_range(300, 200) : $urandom_range(300, 150);
          fence_delay = $urandom_range(20, 5);
          gap = $urandom_range(20, 0);
          start_block();
          mem_configure(latency, latency, 0, 0);

          // the new context takes its slot on a page of another region
          access(PORT_D, probe.ctx, PROBE_WARM, load_u(), a);
          wait_cycles(4);

          st.ar_trace = 1;
          trace_ports(1);
          stale_moments.delete();
          sweep_ends.delete();
          sweep_watch = 1;
          fork
            watch_sweeps();
          join_none
          first_log = st.axi_log.size();
          l1[0].retry_delay = 4000;
          l1[1].retry_delay = 4000;

          // ARREADY low, six misses
          mem_configure(latency, latency, 100, 0);
          stall_start = st.cycle;
          stall_end = stall_start + longint'(stall);
          fork
            release_arready(latency);
          join_none
          tags.delete();
          for (int k = 0; k < WALKS; k++) tags.push_back(send(k % 2, spaces[k].ctx, pages[k], load_u()));
          foreach (tags[k]) wait_accepted(k % 2, tags[k]);
          while (st.ar_stalled.size() == 0 && st.cycle < stall_end) #10;
          wait_cycles(fence_delay);

          fence_first = 0;
          if (form == 2) begin
            foreach (spaces[k]) begin
              fence_now(make_fence(FT_SFENCE, 0, 0, 1, spaces[k].ctx.asid));
              if (fence_first == 0) fence_first = core.accept_cycle;
              stale_moments.push_back(core.ack_cycle);
            end
          end else begin
            fence_now((form == 0) ? make_fence(FT_SFENCE, 1, REGION_PAGE) : make_fence(FT_SFENCE));
            fence_first = core.accept_cycle;
            stale_moments.push_back(core.ack_cycle);
          end

          // the new context's miss, alone
          while (l1[0].outstanding() + l1[1].outstanding() != 0 && st.cycle < stall_end) #10;
          check(l1[0].outstanding() + l1[1].outstanding() == 0, $sformatf(
                "%s, round %0d: %0d of the six requests still open when ARREADY rose", kind, round,
                l1[0].outstanding() + l1[1].outstanding()));
          wait_cycles(gap);
          probe_tag = send(PORT_D, probe.ctx, PROBE_PAGE, load_u());
          wait_done(PORT_D, probe_tag);
          wait_idle();
          sweep_watch = 0;
          l1[0].retry_delay = 0;
          l1[1].retry_delay = 0;
          trace_ports(0);
          collect_attempts();
          foreach (attempts[n])
            if (attempts[n].status == ST_RETRY && attempts[n].lane == LANE_WALK)
              stale_moments.push_back(attempts[n].answered);

          // RETRY of each walk and its reissue
          retried_at.delete();
          reissued_at.delete();
          cancelled = 0;
          last_retry = 0;
          probe_index = -1;
          foreach (attempts[n]) begin
            if (attempts[n].vpn == PROBE_PAGE) probe_index = n;
            foreach (pages[k]) begin
              if (attempts[n].vpn != pages[k]) continue;
              if (!retried_at.exists(k) && attempts[n].status == ST_RETRY &&
                  attempts[n].lane == LANE_WALK) begin
                retried_at[k] = attempts[n].answered;
                cancelled++;
                if (attempts[n].answered > last_retry) last_retry = attempts[n].answered;
              end else if (retried_at.exists(k) && !reissued_at.exists(k)) begin
                reissued_at[k] = attempts[n].accepted;
              end
            end
          end
          check(cancelled == WALKS, $sformatf("%s, round %0d: %0d of the six walks answered RETRY",
                                              kind, round, cancelled));
          if (probe_index < 0) begin
            fail($sformatf("%s, round %0d: no acceptance of the new context's miss traced", kind,
                           round));
            st.ar_trace = 0;
            st.ar_stalled.delete();
            continue;
          end

          // Reads after the RETRY answers, up to the first reissue, belong
          // to the stalled read or to the new context's walk.
          window_end = attempts[probe_index].answered;
          foreach (reissued_at[k]) if (reissued_at[k] < window_end) window_end = reissued_at[k];
          check(window_end == attempts[probe_index].answered, $sformatf(
                "%s, round %0d: a reissue was accepted before the new context's answer", kind,
                round));
          released = 0;
          stray_reads = 0;
          for (int j = first_log; j < st.axi_log.size(); j++) begin
            read = st.axi_log[j];
            if (read.ar_cycle < stall_start || read.ar_cycle > window_end) continue;
            if (released == 0 || read.ar_cycle < released) released = read.ar_cycle;
            if (probe_path.exists(read.addr[PA_W-1:3]) && read.ar_cycle >= attempts[probe_index].accepted)
              continue;
            low = first_valid(read);
            owner = -1;
            foreach (pages[k]) if (on_path[k].exists(read.addr[PA_W-1:3])) owner = k;
            if (owner >= 0 && retried_at.exists(owner) && low > retried_at[owner]) begin
              stray_reads++;
              fail($sformatf("%s, round %0d: read %h (ID %0d) of the cancelled walk of vpn %h first presented in %0d, after its RETRY in %0d, handshake %0d",
                             kind, round, read.addr, read.id, pages[owner], low, retried_at[owner],
                             read.ar_cycle));
            end else if (owner < 0 && low > fence_first) begin
              stray_reads++;
              fail($sformatf("%s, round %0d: read %h (ID %0d) of no live walk first presented in %0d",
                             kind, round, read.addr, read.id, low));
            end
          end

          // the new context's figure
          slot_wait = form == 1;
          slot_text = "holds its slot";
          if (slot_wait) slot_text = "may wait for a slot";
          figure = walk_figure(attempts[probe_index], probe_expected.path, slot_wait);
          others = others_outstanding(probe_index);
          $display("walk_wait_cancel_stall, %s, round %0d: latency %0d, ARREADY low from %0d for %0d cycles (first handshake %0d), fence %0d cycles after the root read, last RETRY %0d, new miss accepted %0d (%0d others outstanding, %s), first read %0d cycles after the walk could start, %0d reads, overhead %0d with %0d cycles of forced wait (%0d over AR-to-R trips), %0d stray reads",
                   kind, round, latency, stall_start, stall, released, fence_delay, last_retry,
                   attempts[probe_index].accepted, others,
                   slot_text, figure.first_read,
                   figure.reads, figure.overhead, figure.forced, figure.raw, stray_reads);
          check(attempts[probe_index].lane == LANE_WALK && attempts[probe_index].status == ST_OK &&
                figure.reads > 0, $sformatf("%s, round %0d: new miss answered %s with %0d reads",
                                            kind, round, status_name(attempts[probe_index].status),
                                            figure.reads));
          check(others == 0, $sformatf("%s, round %0d: new miss accepted with %0d others outstanding",
                                       kind, round, others));
          check(attempts[probe_index].accepted < released, $sformatf(
                "%s, round %0d: new miss accepted in %0d, after ARREADY rose", kind, round,
                attempts[probe_index].accepted));
          if (others <= WALKS - 1 && figure.overhead > 3 * figure.reads)
            fail($sformatf("%s, round %0d: new miss accepted in %0d, ARREADY low until %0d, overhead %0d cycles for %0d reads with %0d cycles of forced wait counted, first read %0d cycles after the walk could start",
                           kind, round, attempts[probe_index].accepted, released, figure.overhead,
                           figure.reads, figure.forced, figure.first_read));
          st.ar_trace = 0;
          st.ar_stalled.delete();
        end
      end
    endtask

    vt_context_t sweep_fillers[$];
    vt_context_t sweep_probe;

    localparam bit [VPN_W-1:0] SWEEP_FILL = 52'h4_0000;
    localparam bit [VPN_W-1:0] SWEEP_WARM = 52'h1_0100;
    localparam bit [VPN_W-1:0] SWEEP_PAGE = 52'h1_0101;
    localparam bit [VPN_W-1:0] SWEEP_LATE = 52'h4_0100;

    // One run from a fresh block, with the probe presented plan cycles after
    // the late acceptance, or not at all when plan is negative. The fillers'
    // 1 GiB leaves fill no non-leaf cache entry, so the probe's level-0
    // table stays cached and its walk reads one PTE.
    task sweep_end_round(vt_context_t late, longint signed plan, output int late_tag,
                         output int probe_tag);
      vt_l1_answer_t a;
      longint unsigned accepted;
      start_block();

      // 14 slots, then the two oldest retired ahead of time
      for (int k = 0; k < 13; k++)
        access(k % 2, sweep_fillers[k], SWEEP_FILL + VPN_W'(k), load_u(), a);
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
      late_tag = send(PORT_I, late, SWEEP_LATE, load_u());
      wait_accepted(PORT_I, late_tag);
      accepted = l1[0].accepted_at[late_tag];
      probe_tag = -1;
      if (plan >= 0) begin
        wait_until(accepted + longint'(plan) - 2);
        probe_tag = send(PORT_D, sweep_probe, SWEEP_PAGE, load_u());
      end
      wait_idle();
      sweep_watch = 0;
      wait_cycles(2);
      trace_ports(0);
      st.ar_trace = 0;
      st.ar_stalled.delete();
    endtask

    // first AR handshake of a page's path at or after a cycle, 0 if none
    function longint unsigned first_read_at(bit [PA_W-1:0] path[$], longint unsigned from);
      longint unsigned found;
      found = 0;
      foreach (st.axi_log[k])
        foreach (path[j])
          if (st.axi_log[k].addr[PA_W-1:3] == path[j][PA_W-1:3] && st.axi_log[k].ar_cycle >= from &&
              (found == 0 || st.axi_log[k].ar_cycle < found))
            found = st.axi_log[k].ar_cycle;
      return found;
    endfunction

    // The second late context has a VS root beyond the guest-physical range
    // and faults without a read. That leaves the AR channel free beside the
    // probe's first read, so no AR wait can hide a late start.
    task test_walk_wait_sweep_end();
      vt_table_t fill;
      vt_table_t warm;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t lates[$];
      string late_names[$];
      vt_expect late_expected;
      vt_expect probe_expected;
      walk_figure_t figure;
      vt_l1_answer_t a;
      int late_tag;
      int probe_tag;
      int probe_index;
      int passes;
      int others;
      longint unsigned late_accepted;
      longint unsigned late_end;
      longint unsigned pass_end;
      longint signed late_to_end;
      longint signed end_to_start;
      longint signed start;
      longint signed offset;
      longint signed worst[int];
      longint signed worst_raw[int];
      string line;

      fill = builder.new_s1(AMODE_SV39);
      builder.map(fill, SWEEP_FILL, builder.alloc_host(PAGES_1G, PAGES_1G), F_URWX, PG_1G);
      for (int k = 0; k < 15; k++)
        sweep_fillers.push_back(make_context(0, 0, 16'(k + 1), fill, bare_table()));
      warm = builder.new_s1(AMODE_SV39);
      builder.map(warm, SWEEP_WARM, builder.alloc_host(), F_URWX);
      builder.map(warm, SWEEP_PAGE, builder.alloc_host(), F_URWX);
      sweep_probe = make_context(0, 0, 16'd30, warm, bare_table());
      lates.push_back(make_context(0, 0, 16'd40, fill, bare_table()));
      late_names.push_back("late walk of one read");
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        lates.push_back(make_context(1, 14'd5, 16'd41, vs, g));
        lates[1].s1_ppn = 44'h4000_0000;
        late_names.push_back("late walk with no read");
      end
      image.seal();
      st.busy_hint = 1;
      mem_configure(40, 40, 0, 0);
      probe_expected = model.translate(sweep_probe, SWEEP_PAGE, load_u());
      end_to_start = 0;

      foreach (lates[variant]) begin
        late_expected = model.translate(lates[variant], SWEEP_LATE, load_u());

        // timing of the pass end and the late walk, without the probe
        sweep_end_round(lates[variant], -1, late_tag, probe_tag);
        late_accepted = l1[0].accepted_at[late_tag];
        late_end = (late_expected.path.size() != 0) ?
            first_read_at(late_expected.path, late_accepted) : answer(PORT_I, late_tag).cycle;
        pass_end = 0;
        foreach (sweep_ends[k]) if (sweep_ends[k] <= late_end) pass_end = sweep_ends[k];
        check(pass_end > late_accepted, $sformatf("%s: no sweep pass ended before the late walk",
                                                  late_names[variant]));
        if (pass_end <= late_accepted) continue;
        late_to_end = longint'(pass_end) - longint'(late_accepted);
        if (late_expected.path.size() != 0)
          end_to_start = longint'(late_end) - 1 - longint'(pass_end);
        $display("walk_wait_sweep_end, %s: pass end %0d cycles after the late acceptance, walk start %0d cycles after the pass end",
                 late_names[variant], late_to_end, end_to_start);

        // The ordering rules let the late request wait for its slot, so its
        // own figure is printed and not held to the walker bound.
        if (late_expected.path.size() != 0) begin
          collect_attempts();
          foreach (attempts[n]) begin
            if (attempts[n].port != PORT_I || attempts[n].vpn != SWEEP_LATE) continue;
            figure = walk_figure(attempts[n], late_expected.path);
            $display("walk_wait_sweep_end, %s: late request accepted with %0d others outstanding, %0d reads, overhead %0d cycles with the wait for its slot",
                     late_names[variant], others_outstanding(n), figure.reads, figure.overhead);
          end
        end

        worst.delete();
        worst_raw.delete();
        for (int shift = -8; shift <= 6; shift++) begin
          sweep_end_round(lates[variant], late_to_end + end_to_start + shift - 3, late_tag,
                          probe_tag);
          collect_attempts();
          late_accepted = l1[0].accepted_at[late_tag];
          a = answer(PORT_I, late_tag);
          late_end = (late_expected.path.size() != 0) ?
              first_read_at(late_expected.path, late_accepted) : a.cycle;
          passes = 0;
          foreach (sweep_ends[k]) if (sweep_ends[k] > late_accepted && sweep_ends[k] <= late_end) passes++;
          check(passes != 0, $sformatf("%s shift %0d: the late context did not wait for a sweep pass",
                                       late_names[variant], shift));
          check(passes <= 2, $sformatf("%s shift %0d: the late context waited for %0d sweep passes",
                                       late_names[variant], shift, passes));
          if (passes == 0) continue;
          pass_end = sweep_ends[0];
          foreach (sweep_ends[k]) if (sweep_ends[k] <= late_end) pass_end = sweep_ends[k];
          start = longint'(pass_end) + end_to_start;

          probe_index = -1;
          foreach (attempts[n])
            if (attempts[n].port == PORT_D && attempts[n].vpn == SWEEP_PAGE) probe_index = n;
          if (probe_index < 0) begin
            fail($sformatf("%s shift %0d: no probe acceptance traced", late_names[variant], shift));
            continue;
          end
          figure = walk_figure(attempts[probe_index], probe_expected.path);
          others = others_outstanding(probe_index);
          offset = longint'(attempts[probe_index].accepted) + 3 - start;
          $display("walk_wait_sweep_end, %s: probe in L3 %0d cycles after the late walk start, %0d others outstanding, %0d reads, overhead %0d (%0d over AR-to-R trips), %0d sweep passes waited",
                   late_names[variant], offset, others, figure.reads, figure.overhead, figure.raw,
                   passes);
          check(attempts[probe_index].lane == LANE_WALK && attempts[probe_index].status == ST_OK,
                $sformatf("%s shift %0d: probe answered %s", late_names[variant], shift,
                          status_name(attempts[probe_index].status)));
          check(figure.reads == 1, $sformatf(
                "%s: probe in L3 %0d cycles after the late walk start read %0d PTEs, with its level-0 table in the non-leaf cache",
                late_names[variant], offset, figure.reads));
          if (!worst.exists(int'(offset)) || figure.overhead > worst[int'(offset)])
            worst[int'(offset)] = figure.overhead;
          if (!worst_raw.exists(int'(offset)) || figure.raw > worst_raw[int'(offset)])
            worst_raw[int'(offset)] = figure.raw;
          if (others <= WALKS - 1 && figure.overhead > 3 * figure.reads)
            fail($sformatf("%s: probe in L3 %0d cycles after the late walk start, overhead %0d cycles for %0d reads",
                           late_names[variant], offset, figure.overhead, figure.reads));
        end
        line = "";
        foreach (worst[n]) line = {line, $sformatf(" %0d:%0d/%0d", n, worst[n], worst_raw[n])};
        $display("walk_wait_sweep_end, %s: probe offset from the late walk start:overhead/raw overhead:%s",
                 late_names[variant], line);
        check(worst.exists(0), $sformatf("%s: the probe never reached L3 in the late walk's start cycle",
                                         late_names[variant]));
      end
    endtask

    // address fences of a bystander, back to back
    bit early_stop;
    bit early_fencing;

    task early_fences(test_space_t bystander);
      int k;
      early_fencing = 1;
      k = 0;
      while (!early_stop) begin
        if (core.requests.size() == 0) begin
          core.requests.push_back(space_fence(bystander, 1, 52'h8_0000 + VPN_W'((k % 64) * 7), 1));
          k++;
        end
        #10;
      end
      while (core.in_progress() || core.requests.size() != 0) #10;
      early_fencing = 0;
    endtask

    // A second request that walks again found the finished walk's entry
    // freed early, with its fill dropped.
    task test_walk_again_early_free();
      localparam int PAGES = 160;
      localparam int REGIONS = 4;
      test_space_t space;
      test_space_t bystander;
      bit [VPN_W-1:0] pages[$];
      bit [PA_W-4:0] leaf[$];
      vt_expect expected;
      vt_l1_answer_t a;
      int walk_tags[$];
      int check_tags[$];
      int leaf_reads[bit [PA_W-4:0]];
      int next;
      int pending;
      int first_log;
      int hits;
      int from_walk;
      int again;
      int read_twice;
      int walked_again;
      longint unsigned accepted;
      longint unsigned walks_before;
      longint unsigned fills_before;
      int unsigned fences_before;
      string phase;

      space = new_space(0, AMODE_SV39, 0, 16'd1);
      bystander = new_space(0, AMODE_SV39, 0, 16'd99);
      for (int k = 0; k < PAGES; k++) begin
        pages.push_back(52'h1_0000 + VPN_W'((k % REGIONS) * 'h200 + k));
        void'(space_map(space, pages[k], 52'h2_0000 + VPN_W'(k)));
      end
      void'(space_map(bystander, 52'h8_0000, 52'h3_0000));
      image.seal();
      st.busy_hint = 1;
      foreach (pages[k]) begin
        expected = model.translate(space.ctx, pages[k], load_u());
        leaf.push_back(expected.path[expected.path.size()-1][PA_W-1:3]);
      end

      for (int fenced = 0; fenced < 2; fenced++) begin
        phase = fenced ? "address fences back to back" : "no fence";
        start_block();
        mem_configure(8, 16, 0, 0);
        access(PORT_I, bystander.ctx, 52'h8_0000, load_u(), a);
        walks_before = st.events[EV_WALK];
        fills_before = st.events[EV_ALLOC] + st.events[EV_MERGE];
        fences_before = core.fences_done;
        first_log = st.axi_log.size();
        early_stop = 0;
        if (fenced) begin
          fork
            early_fences(bystander);
          join_none
          wait_cycles(20);
        end

        // stream, and a second request after each answer
        walk_tags.delete();
        check_tags.delete();
        next = 0;
        do begin
          pending = 0;
          foreach (walk_tags[k]) begin
            if (check_tags[k] < 0 && answer(k % 2, walk_tags[k]).done)
              check_tags[k] = send(k % 2, space.ctx, pages[k], load_u());
            if (check_tags[k] < 0) pending++;
          end
          if (next < PAGES && open_requests(walk_tags) < WALKS) begin
            walk_tags.push_back(send(next % 2, space.ctx, pages[next], load_u()));
            check_tags.push_back(-1);
            next++;
            pending++;
          end
          #10;
        end while (next < PAGES || pending != 0);
        wait_idle();
        early_stop = 1;
        while (early_fencing) #10;
        wait_idle();

        // outcome of each second request
        hits = 0;
        from_walk = 0;
        again = 0;
        foreach (check_tags[k]) begin
          a = answer(k % 2, walk_tags[k]);
          check(a.rsp.status == ST_OK && a.lane == LANE_WALK, $sformatf(
                "%s: walk of vpn %h answered %s", phase, pages[k], status_name(a.rsp.status)));
          a = answer(k % 2, check_tags[k]);
          check(a.rsp.status == ST_OK && a.retries == 0, $sformatf(
                "%s: second request for vpn %h answered %s after %0d RETRY", phase, pages[k],
                status_name(a.rsp.status), a.retries));
          accepted = l1[k % 2].accepted_at[check_tags[k]];
          walked_again = 0;
          for (int j = first_log; j < st.axi_log.size(); j++)
            if (st.axi_log[j].addr[PA_W-1:3] == leaf[k] && st.axi_log[j].ar_cycle >= accepted &&
                st.axi_log[j].r_cycle <= a.cycle)
              walked_again = 1;
          if (a.lane == LANE_HIT) hits++;
          else if (walked_again) again++;
          else from_walk++;
        end
        leaf_reads.delete();
        for (int j = first_log; j < st.axi_log.size(); j++) leaf_reads[st.axi_log[j].addr[PA_W-1:3]]++;
        read_twice = 0;
        foreach (leaf[k]) if (leaf_reads.exists(leaf[k]) && leaf_reads[leaf[k]] > 1) read_twice++;

        $display("walk_again_early_free, %s: %0d walks, %0d fences; second requests: %0d hit, %0d answered from the finished walk, %0d walked again; %0d pages with their leaf PTE read more than once; %0d walks started, %0d fills written",
                 phase, PAGES, core.fences_done - fences_before, hits, from_walk, again, read_twice,
                 st.events[EV_WALK] - walks_before,
                 st.events[EV_ALLOC] + st.events[EV_MERGE] - fills_before);
        if (fenced)
          check(core.fences_done - fences_before >= 20, $sformatf(
                "%s: only %0d fences beside the stream", phase, core.fences_done - fences_before));
      end
    endtask
