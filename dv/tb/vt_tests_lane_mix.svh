// Walk answers due together on a port, included in vt_test

    // kinds of load
    localparam int DUE_NONE = 0;
    localparam int DUE_WARM = 1;
    localparam int DUE_COLD = 2;

    // Warm loads walk the pages of eight 2 MiB blocks of 1 GiB region 1,
    // each block warmed by its page 0. Cold loads go round regions 2 to 255
    // of 1 GiB (Sv39) or 512 GiB (Sv48), a new 2 MiB block each time, so
    // they read every level the first time round and two or more after
    // that. The kinds never share a page number, which names the kind.
    localparam int DUE_BLOCKS = 8;
    localparam int DUE_COLD_REGIONS = 254;
    localparam int DUE_COLD_PASSES = 3;
    localparam bit [VPN_W-1:0] DUE_COLD_LOW = 52'h123;
    localparam bit [VPN_W-1:0] DUE_NONE_BASE = 52'h2_0000;
    localparam int DUE_ROUNDS = 30;
    localparam int DUE_BURSTS = 40;

    typedef struct {
      int kind;
      int port;
      vt_context_t ctx;
      bit [VPN_W-1:0] vpn;
      int tag;
    } due_load_t;

    // a second load of a page, sent to be accepted delay cycles after the first
    typedef struct {
      due_load_t load;
      int first_port;
      int first_tag;
      int delay;
    } due_second_t;

    test_space_t due_warm;
    test_space_t due_cold[2];
    vt_context_t due_none;
    int due_next_warm;
    int due_next_none;
    int due_next_cold[2];
    int due_kind[bit [VPN_W-1:0]];
    vt_context_t due_ctx[bit [VPN_W-1:0]];
    bit [PA_W-1:0] due_path[bit [VPN_W-1:0]][$];
    due_load_t due_open[$];
    due_second_t due_seconds[$];

    // AXI reads of the measured block, in AR order
    vt_axi_read_t due_trip[$];
    int due_by_id[int][$];
    int due_id_place[$];
    int due_by_leaf[bit [PA_W-4:0]][$];

    // figures
    int due_measured[3];
    int due_under[3];
    int due_late[3];
    int due_beyond[3];
    longint signed due_most_late[3];
    int due_after_checked;
    int due_after_beyond;
    longint signed due_most_wait;
    longint signed due_most_wait_over_c;
    int due_counts_exact;
    lane_order_tally_t due_order;
    int due_merged;
    int due_own_second;
    int due_second_hits;
    int due_retries;
    int due_reads[int];
    int due_offsets[int];
    int due_reported;

    function string due_kind_name(int kind);
      case (kind)
        DUE_NONE: return "no-read";
        DUE_WARM: return "warm";
        default: return "cold";
      endcase
    endfunction

    function bit [VPN_W-1:0] due_warm_page(int k);
      return region_page(AMODE_SV39, 1, (VPN_W'(k % DUE_BLOCKS) << 9) | VPN_W'(1 + k / DUE_BLOCKS));
    endfunction

    function bit [VPN_W-1:0] due_cold_page(int space, int k);
      return region_page(space ? AMODE_SV48 : AMODE_SV39, 2 + k % DUE_COLD_REGIONS,
                         (VPN_W'(k / DUE_COLD_REGIONS) << 9) | DUE_COLD_LOW);
    endfunction

    // Out of pages of a kind, a load takes another kind.
    function int due_draw_kind();
      int roll;
      int kind;
      roll = $urandom_range(99);
      if (hyp != 0) kind = (roll < 40) ? DUE_NONE : (roll < 90) ? DUE_WARM : DUE_COLD;
      else kind = (roll < 85) ? DUE_WARM : DUE_COLD;
      if (kind == DUE_COLD && due_next_cold[0] + due_next_cold[1] >= 2 * DUE_COLD_PASSES * DUE_COLD_REGIONS)
        kind = DUE_WARM;
      if (kind == DUE_WARM && due_next_warm >= DUE_BLOCKS * 511) kind = (hyp != 0) ? DUE_NONE : DUE_COLD;
      return kind;
    endfunction

    // A second load 1 cycle after the first is sent with it. On the same
    // port it is presented right behind the first, and on the other port
    // the ports take turns.
    function void due_send(int kind, int port, int second_pct, int delay = 0);
      due_load_t load;
      due_second_t second;
      int space;
      load.kind = kind;
      load.port = port;
      case (kind)
        DUE_NONE: begin
          load.ctx = due_none;
          load.vpn = DUE_NONE_BASE + VPN_W'(due_next_none);
          due_next_none++;
        end
        DUE_WARM: begin
          load.ctx = due_warm.ctx;
          load.vpn = due_warm_page(due_next_warm);
          due_next_warm++;
        end
        default: begin
          space = due_next_cold[0] > due_next_cold[1];
          load.ctx = due_cold[space].ctx;
          load.vpn = due_cold_page(space, DUE_COLD_REGIONS + due_next_cold[space]);
          due_next_cold[space]++;
        end
      endcase
      load.tag = send(port, load.ctx, load.vpn, load_u());
      due_open.push_back(load);
      due_kind[load.vpn] = kind;
      due_ctx[load.vpn] = load.ctx;

      if ($urandom_range(99) >= second_pct) return;
      second.load = load;
      second.load.port = $urandom_range(1);
      second.first_port = port;
      second.first_tag = load.tag;
      second.delay = (delay != 0) ? delay : $urandom_range(1, 6);
      if (second.delay > 1) begin
        due_seconds.push_back(second);
        return;
      end
      second.load.tag = send(second.load.port, second.load.ctx, second.load.vpn, load_u());
      due_open.push_back(second.load);
    endfunction

    // A load sent in cycle c is accepted in c+2 at the earliest.
    function void due_send_seconds();
      due_second_t s;
      longint unsigned first;
      for (int k = 0; k < due_seconds.size(); k++) begin
        s = due_seconds[k];
        if (!l1[s.first_port].is_accepted(s.first_tag)) continue;
        first = l1[s.first_port].accepted_at[s.first_tag];
        if (st.cycle + 2 < first + longint'(s.delay)) continue;
        s.load.tag = send(s.load.port, s.load.ctx, s.load.vpn, load_u());
        due_open.push_back(s.load);
        due_seconds.delete(k);
        k--;
      end
    endfunction

    function int due_open_count();
      for (int k = due_open.size() - 1; k >= 0; k--)
        if (answer(due_open[k].port, due_open[k].tag).done) due_open.delete(k);
      return due_open.size() + due_seconds.size();
    endfunction

    task due_tick(int cycles = 1);
      repeat (cycles) begin
        due_send_seconds();
        #10;
      end
    endtask

    // Two to seven loads, three in four on one port, mostly back to back,
    // or in HYP builds a run: a load walking PTEs and its second load 1 to 3
    // cycles later, and two to six no-read loads right behind them on the
    // first load's port. The next burst starts once at most three loads are
    // left open.
    task due_burst();
      int size;
      int main_port;
      int left;
      main_port = $urandom_range(1);
      if (hyp != 0 && $urandom_range(99) < 30) begin
        due_send(($urandom_range(99) < 80) ? DUE_WARM : due_draw_kind(), main_port, 100,
                 $urandom_range(1, 3));
        size = $urandom_range(2, 6);
        for (int k = 0; k < size; k++) due_send(DUE_NONE, main_port, 0);
      end else begin
        size = $urandom_range(2, 7);
        for (int k = 0; k < size; k++) begin
          due_send(due_draw_kind(), ($urandom_range(99) < 75) ? main_port : 1 - main_port,
                   40);
          if ($urandom_range(99) < 25) due_tick($urandom_range(1, 2));
        end
      end
      left = $urandom_range(3);
      while (due_open_count() > left) due_tick();
    endtask

    // Others outstanding at an acceptance, as the timing section counts
    // them: accepted earlier and answered in a later cycle
    function int due_others(int n);
      int count;
      count = 0;
      foreach (attempts[k])
        if (k != n && attempts[k].accepted < attempts[n].accepted &&
            (attempts[k].answered == 0 || attempts[k].answered > attempts[n].accepted))
          count++;
      return count;
    endfunction

    function void due_index_reads();
      due_trip = st.axi_log;
      due_trip.sort() with (item.ar_cycle);
      due_by_id.delete();
      due_id_place.delete();
      due_by_leaf.delete();
      foreach (due_trip[k]) begin
        due_id_place.push_back(due_by_id[int'(due_trip[k].id)].size());
        due_by_id[int'(due_trip[k].id)].push_back(k);
        due_by_leaf[due_trip[k].addr[PA_W-1:3]].push_back(k);
      end
    endfunction

    // The leaf read names the walk's AXI ID, and the reads of that ID just
    // before it on the page's upper path, from the walk's start on, belong to
    // the same walk.
    function void due_walk_reads(int leaf, longint unsigned from, bit [PA_W-1:0] path[$],
                                 output int reads[$]);
      bit upper[bit [PA_W-4:0]];
      int id;
      int place;
      int earlier;
      for (int j = 0; j + 1 < path.size(); j++) upper[path[j][PA_W-1:3]] = 1;
      reads.delete();
      reads.push_back(leaf);
      id = int'(due_trip[leaf].id);
      place = due_id_place[leaf];
      while (place > 0) begin
        earlier = due_by_id[id][place - 1];
        if (due_trip[earlier].ar_cycle < from || !upper.exists(due_trip[earlier].addr[PA_W-1:3]))
          break;
        reads.push_front(earlier);
        place--;
      end
    endfunction

    function string due_lane_line(int port, longint unsigned from, longint unsigned to,
                                  int walk_lane[int][longint unsigned]);
      string line;
      int m;
      line = "";
      for (longint unsigned c = from; c <= to; c++) begin
        if (!walk_lane[port].exists(c)) continue;
        m = walk_lane[port][c];
        line = {line, $sformatf(" %0d:%s id %0d vpn %h", c, due_kind_name(due_kind[attempts[m].vpn]),
                                attempts[m].id, attempts[m].vpn)};
      end
      return (line == "") ? " none" : line;
    endfunction

    // Figures of every walk-lane answer of the block
    function void due_measure(longint unsigned from, longint unsigned to);
      int pages[bit [VPN_W-1:0]][$];
      int walk_lane[int][longint unsigned];
      int list[$];
      int reads[$];
      bit claimed[int];
      bit [PA_W-1:0] path[$];
      bit [PA_W-4:0] leaf;
      vt_expect expected;
      vt_axi_read_t walk_reads[$];
      lane_walk_t walk;
      lane_due_t due;
      lane_job_t jobs[$];
      attempt_t at;
      int kind;
      int n;
      int own;
      int walk_leaf;
      int walk_first;
      int others;
      int bound;
      bit merged;
      longint unsigned walk_from;
      longint unsigned earliest;
      longint unsigned start;
      longint unsigned trips;
      longint unsigned figure;
      longint signed late;
      longint signed after;
      string reads_text;
      string what;

      collect_attempts();
      scan_axi(from, to);
      due_index_reads();
      foreach (attempts[k]) begin
        pages[attempts[k].vpn].push_back(k);
        if (attempts[k].lane == LANE_WALK) walk_lane[attempts[k].port][attempts[k].answered] = k;
      end

      foreach (pages[vpn]) begin
        list = pages[vpn];
        list.sort() with (attempts[item].accepted);
        kind = due_kind[vpn];
        if (kind != DUE_NONE) begin
          if (!due_path.exists(vpn)) begin
            expected = model.translate(due_ctx[vpn], vpn, load_u());
            due_path[vpn] = expected.path;
          end
          path = due_path[vpn];
          leaf = path[path.size() - 1][PA_W-1:3];
        end
        claimed.delete();
        walk_leaf = -1;
        walk_from = 0;
        walk_first = list[0];

        foreach (list[j]) begin
          n = list[j];
          at = attempts[n];
          what = $sformatf("%s load port %0d id %0d vpn %h accepted %0d", due_kind_name(kind),
                           at.port, at.id, at.vpn, at.accepted);
          due = '{result_low: at.accepted + 4, result: at.accepted + 4, due: 0, count: 0,
                  exact: 0, bounded: 0};
          if (at.status == ST_RETRY) begin
            due_retries++;
            if (at.lane == LANE_WALK) jobs.push_back(lane_job(n, due, what));
            continue;
          end
          if (at.lane != LANE_WALK) begin
            if (j > 0) due_second_hits++;
            continue;
          end
          if (j > 0) due_offsets[int'(at.accepted - attempts[list[0]].accepted)]++;
          others = due_others(n);
          due_measured[kind]++;
          what = {what, $sformatf(" with %0d others outstanding", others)};

          // A walk that reads nothing counts as one read of round trip zero.
          merged = 0;
          reads.delete();
          walk_reads.delete();
          if (kind == DUE_NONE) begin
            figure = at.accepted + 6;
            walk = lane_walk_of(walk_first, walk_reads);
            due = lane_due(n, j == 0, walk);
          end else begin
            own = -1;
            if (due_by_leaf.exists(leaf))
              foreach (due_by_leaf[leaf][m]) begin
                if (claimed.exists(due_by_leaf[leaf][m])) continue;
                if (due_trip[due_by_leaf[leaf][m]].ar_cycle >= at.accepted &&
                    due_trip[due_by_leaf[leaf][m]].r_cycle <= at.answered) begin
                  own = due_by_leaf[leaf][m];
                  break;
                end
              end
            if (own >= 0) begin
              claimed[own] = 1;
              walk_leaf = own;
              walk_from = at.accepted;
              walk_first = n;
              if (j > 0) due_own_second++;
            end else if (walk_leaf >= 0 && due_trip[walk_leaf].r_cycle <= at.answered) begin
              merged = 1;
              due_merged++;
            end else begin
              jobs.push_back(lane_job(n, due, what));
              fail($sformatf("walk_answer_mix: %s, answered %s on the walk lane in %0d with no read of its leaf PTE",
                             what, status_name(at.status), at.answered));
              continue;
            end

            // A merged load counts the walk's reads whole, from the walk's start.
            due_walk_reads(walk_leaf, walk_from, path, reads);
            trips = 0;
            earliest = walk_from + 3;
            reads_text = "";
            foreach (reads[r]) begin
              trips += read_trip(due_trip[reads[r]], earliest, start);
              earliest = due_trip[reads[r]].r_cycle;
              walk_reads.push_back(due_trip[reads[r]]);
              reads_text = {reads_text, $sformatf(" %0d/%0d", due_trip[reads[r]].ar_cycle,
                                                  due_trip[reads[r]].r_cycle)};
            end
            figure = at.accepted + 3 + trips + 3 * reads.size();
            due_reads[reads.size()]++;
            what = {what, $sformatf(", %0d reads (AR/R%s)", reads.size(), reads_text)};
            if (merged) what = {what, $sformatf(", merged onto the walk of the load accepted in %0d",
                                                walk_from)};

            walk = lane_walk_of(walk_first, walk_reads);
            due = lane_due(n, !merged, walk);
          end
          jobs.push_back(lane_job(n, due, what));
          if (due.exact) due_counts_exact++;

          // answer against the figure and the bound of answers due together
          late = longint'(at.answered) - longint'(figure);
          if (others <= WALKS - 1) begin
            due_under[kind]++;
            bound = others;
            if (late > 0) due_late[kind]++;
            if (late > due_most_late[kind]) due_most_late[kind] = late;
            if (late > bound) begin
              due_beyond[kind]++;
              fail($sformatf("walk_answer_mix: %s, figure %0d, answered %0d: %0d cycles beyond the figure, bound %0d",
                             what, figure, at.answered, late, bound));
              if (due_reported++ < 20)
                $display("  walk lane of port %0d from the acceptance:%s", at.port,
                         due_lane_line(at.port, at.accepted, at.answered, walk_lane));
            end
          end

          // Answer after its result. Where the start is not known the
          // count is an upper bound, and a walk that reads nothing has no
          // known result then.
          if (!due.bounded) continue;
          after = longint'(at.answered) - longint'(due.result);
          due_after_checked++;
          if (after > due_most_wait) due_most_wait = after;
          if (after - due.count > due_most_wait_over_c) due_most_wait_over_c = after - due.count;
          if (at.answered > due.due + 8) begin
            due_after_beyond++;
            fail($sformatf("walk_answer_mix: %s, result in %0d with count %0d%s, answered %0d: %0d cycles after the result, bound %0d",
                           what, due.result, due.count, due.exact ? "" : " at most", at.answered,
                           after, due.count + 8));
            if (due_reported++ < 20)
              $display("  walk lane of port %0d from the result:%s", at.port,
                       due_lane_line(at.port, due.result, at.answered, walk_lane));
          end
        end
      end

      lane_order_check("walk_answer_mix", jobs, due_order);
    endfunction

    task due_block();
      longint unsigned from;
      from = st.cycle;
      trace_ports(1);
      for (int b = 0; b < DUE_BURSTS; b++) due_burst();
      while (due_open_count() != 0) due_tick();
      wait_idle();
      while (st.mem_outstanding != 0) #10;
      wait_cycles(4);
      trace_ports(0);
      due_measure(from, st.cycle);
      st.axi_log.delete();
      st.ar_stalled.delete();
    endtask

    // Bursts on both ports of loads whose walks read nothing (a V=1 context
    // with its VS root beyond the guest range, HYP builds only), one-read
    // walks from warm blocks, second loads of a page 1 to 6 cycles after the
    // first, and a few cold walks, over 1 to 12 cycles of memory latency
    task test_walk_answer_mix();
      vt_table_t g;
      vt_table_t vs;
      vt_l1_answer_t a;
      longint unsigned start;
      string line;

      due_warm = new_space(0, AMODE_SV39, 0, 16'd61);
      for (int block = 0; block < DUE_BLOCKS; block++)
        for (int k = 0; k < 512; k++)
          void'(space_map(due_warm, region_page(AMODE_SV39, 1, (VPN_W'(block) << 9) | VPN_W'(k)), 0));
      for (int space = 0; space < 2; space++) begin
        due_cold[space] = new_space(0, space ? AMODE_SV48 : AMODE_SV39, 0, 16'(62 + space));
        for (int k = 0; k < (1 + DUE_COLD_PASSES) * DUE_COLD_REGIONS; k++)
          void'(space_map(due_cold[space], due_cold_page(space, k), 0));
      end
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        due_none = make_context(1, 14'd7, 16'd64, vs, g);
        due_none.s1_ppn = 44'h4000_0000;
      end
      image.seal();
      st.busy_hint = 1;
      mem_configure(1, 12, 0, 0);
      start_block();
      st.ar_trace = 1;

      // every context takes its slot, and each warm block its tables
      for (int block = 0; block < DUE_BLOCKS; block++)
        access(block % 2, due_warm.ctx, region_page(AMODE_SV39, 1, VPN_W'(block) << 9), load_u(), a);
      for (int space = 0; space < 2; space++)
        access(space, due_cold[space].ctx, due_cold_page(space, 0), load_u(), a);
      if (hyp != 0) begin
        access(PORT_I, due_none, DUE_NONE_BASE - 1, load_u(), a);
        expect_status(a, ST_GPF, "walk_answer_mix: load of the context with its guest root out of range");
      end
      wait_idle();
      while (st.mem_outstanding != 0) #10;
      st.axi_log.delete();
      st.ar_stalled.delete();

      foreach (due_most_late[kind]) due_most_late[kind] = -1000;
      due_most_wait = -1000;
      due_most_wait_over_c = -1000;
      start = st.cycle;
      repeat (DUE_ROUNDS) due_block();
      st.ar_trace = 0;

      foreach (due_measured[kind])
        $display("walk_answer_mix, %s loads: %0d walk-lane answers, %0d under the figure's condition, %0d late beyond the figure, largest lateness %s, %0d beyond the bound",
                 due_kind_name(kind), due_measured[kind], due_under[kind], due_late[kind],
                 figure_text(due_most_late[kind]), due_beyond[kind]);
      $display("walk_answer_mix: %0d walk-lane answers checked after their result, %0d of them with an exact count, %0d beyond c + 8, largest wait %s cycles after the result, largest %s beyond the count",
               due_after_checked, due_counts_exact, due_after_beyond, figure_text(due_most_wait),
               figure_text(due_most_wait_over_c));
      $display("walk_answer_mix: %s", lane_order_text(due_order));
      $display("walk_answer_mix: second loads %0d merged, %0d walked again, %0d hit; %0d RETRY answers",
               due_merged, due_own_second, due_second_hits, due_retries);
      line = "";
      foreach (due_reads[r]) line = {line, $sformatf(" %0d:%0d", r, due_reads[r])};
      $display("walk_answer_mix: reads:walk-lane answers of walks with a read:%s", line);
      line = "";
      foreach (due_offsets[d]) line = {line, $sformatf(" %0d:%0d", d, due_offsets[d])};
      $display("walk_answer_mix: second load's acceptance after the first:walk-lane answers:%s", line);
      $display("walk_answer_mix: %0d cycles", st.cycle - start);

      // the traffic must be the one described
      check(due_under[DUE_WARM] >= due_measured[DUE_WARM] / 2, $sformatf(
            "walk_answer_mix: only %0d of %0d warm loads under the figure's condition",
            due_under[DUE_WARM], due_measured[DUE_WARM]));
      check(due_reads.exists(1) && due_reads[1] >= due_measured[DUE_WARM] / 2, $sformatf(
            "walk_answer_mix: only %0d walk-lane answers of one-read walks for %0d warm loads",
            due_reads.exists(1) ? due_reads[1] : 0, due_measured[DUE_WARM]));
      check(due_merged != 0, "walk_answer_mix: no second load merged onto a walk");
      check(due_measured[DUE_COLD] != 0, "walk_answer_mix: no cold walk answered on the walk lane");
      if (hyp != 0)
        check(due_under[DUE_NONE] != 0, "walk_answer_mix: no load whose walk reads nothing under the condition");
      check(due_retries == 0, $sformatf("walk_answer_mix: %0d RETRY answers with no fence and four contexts",
                                        due_retries));
      check(due_order.shared != 0, "walk_answer_mix: no busy stretch of more than one answer that some order keeps");
    endtask
