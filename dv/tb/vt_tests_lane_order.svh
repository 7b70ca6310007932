// Walk-lane order of merged requests and of held-back waiters, included in vt_test

    // pages of walk_first_request, one 2 MiB block
    localparam bit [VPN_W-1:0] FIRST_PAGE = 52'h6_0213;
    localparam bit [VPN_W-1:0] FIRST_WARM = 52'h6_0212;

    // the leaf beat of the first request's walk, after its acceptance
    localparam int FIRST_BEAT = 16;

    typedef struct {
      string name;
      int rounds;
      int late;
      int unbuilt;
      longint signed most;
      longint signed most_merged;
    } first_tally_t;

    test_space_t first_space;

    function string a_offset(longint offset);
      if (offset == 0) return "A";
      return (offset > 0) ? $sformatf("A+%0d", offset) : $sformatf("A%0d", offset);
    endfunction

    // The attempt of one port and ID first accepted at or after a cycle
    function int attempt_of(int port, int id, longint unsigned from);
      foreach (attempts[n])
        if (attempts[n].port == port && int'(attempts[n].id) == id && attempts[n].accepted >= from)
          return n;
      return -1;
    endfunction

    // Walker figure of a request that merged onto a walk started by the
    // attempt at index first. The walk's reads count whole from 3 cycles
    // after that start, so only the later acceptance is taken off.
    function longint signed merged_overhead(int n, int first, bit [PA_W-1:0] path[$]);
      attempt_t walk;
      walk_figure_t figure;
      walk = attempts[first];
      walk.answered = attempts[n].answered;
      figure = walk_figure(walk, path);
      return figure.overhead - (longint'(attempts[n].accepted) - longint'(attempts[first].accepted));
    endfunction

    // One round: the first request (ID ids[0]) in cycle A, the others of the
    // same page in A+delays[k] on ports[k], and the leaf beat in A+16.
    task first_round(inout first_tally_t tally, input int ports[$], input int ids[$], input int delays[$]);
      vt_l1_answer_t a;
      vt_l1_answer_t answers[$];
      vt_expect expected;
      walk_figure_t figure;
      bit [PA_W-1:0] leaf;
      int tags[$];
      int at[$];
      int reads;
      int leaf_reads;
      int others;
      longint unsigned accepted;
      longint unsigned beat;
      longint signed overheads[$];
      bit built;
      string what;
      string line;

      leaf = pte_host(first_space.s1, FIRST_PAGE, 0);
      what = $sformatf("walk_first_request, %s", tally.name);
      foreach (ids[k])
        what = {what, $sformatf("%s ID %0d on %s in %s", (k == 0) ? ":" : ",", ids[k],
                                (ports[k] == PORT_I) ? "I" : "D", a_offset(delays[k]))};
      start_block();

      // the neighbour leaves both tables of the page in the non-leaf cache
      access(PORT_I, first_space.ctx, FIRST_WARM, load_u(), a);
      expect_status(a, ST_OK, {what, ": warm neighbour"});
      wait_cycles(20);

      trace_ports(1);
      st.ar_trace = 1;
      foreach (l1[port]) l1[port].id_plan.delete();
      foreach (ports[k]) l1[ports[k]].id_plan.push_back(ids[k]);
      tags.delete();
      tags.push_back(send(ports[0], first_space.ctx, FIRST_PAGE, load_u()));
      while (!l1[ports[0]].presenting) #10;
      accepted = st.cycle + 1;
      mem_place_beat(leaf, accepted + FIRST_BEAT, .once(1));

      // a request sent in cycle c is accepted in c+2
      for (int k = 1; k < ids.size(); k++) begin
        while (st.cycle + 2 < accepted + longint'(delays[k])) #10;
        tags.push_back(send(ports[k], first_space.ctx, FIRST_PAGE, load_u()));
      end
      wait_idle();
      trace_ports(0);
      st.ar_trace = 0;
      collect_attempts();

      // the case as built
      built = 1;
      at.delete();
      foreach (ids[k]) begin
        at.push_back(attempt_of(ports[k], ids[k], accepted));
        built &= at[k] >= 0;
        if (at[k] >= 0) built &= attempts[at[k]].accepted == accepted + longint'(delays[k]);
        answers.push_back(answer(ports[k], tags[k]));
      end
      reads = 0;
      leaf_reads = 0;
      beat = 0;
      foreach (st.axi_log[k]) begin
        if (st.axi_log[k].ar_cycle < accepted) continue;
        reads++;
        if (st.axi_log[k].addr[PA_W-1:3] == leaf[PA_W-1:3]) begin
          leaf_reads++;
          if (beat == 0) beat = st.axi_log[k].r_cycle;
        end
      end
      built &= beat == accepted + FIRST_BEAT;
      others = (at[0] >= 0) ? others_outstanding(at[0]) : -1;
      built &= others == 0;
      tally.rounds++;
      if (!built) begin
        line = "";
        foreach (at[k])
          line = {line, $sformatf(" ID %0d in %s,", ids[k], (at[k] < 0) ? "-" :
                                  a_offset(longint'(attempts[at[k]].accepted - accepted)))};
        tally.unbuilt++;
        fail($sformatf("%s: case not built (accepted:%s leaf beat in %s, %0d others outstanding at the first acceptance)",
                       what, line, (beat == 0) ? "-" : a_offset(longint'(beat - accepted)), others));
        return;
      end

      // overheads, the walk's own request over its own read and the others
      // over the whole walk
      stale_moments.delete();
      expected = model.translate(first_space.ctx, FIRST_PAGE, load_u());
      figure = walk_figure(attempts[at[0]], expected.path);
      overheads.delete();
      line = "";
      foreach (ids[k]) begin
        overheads.push_back((k == 0) ? figure.overhead : merged_overhead(at[k], at[0], expected.path));
        if (k == 0 && overheads[k] > tally.most) tally.most = overheads[k];
        if (k != 0 && overheads[k] > tally.most_merged) tally.most_merged = overheads[k];
        line = {line, $sformatf("; ID %0d answered %s in %s (beat+%0d), overhead %0d", ids[k],
                                status_name(attempts[at[k]].status),
                                a_offset(longint'(attempts[at[k]].answered - accepted)),
                                longint'(attempts[at[k]].answered) - longint'(beat), overheads[k])};
      end
      $display("%s: leaf beat in %s, %0d reads, %0d of the leaf%s", what,
               a_offset(longint'(beat - accepted)), reads, leaf_reads, line);

      check(figure.reads == 1, $sformatf("%s: the walk read %0d PTEs, expected its leaf only", what,
                                         figure.reads));
      check(reads == 1 && leaf_reads == 1, $sformatf(
            "%s: %0d reads on AR, %0d of the leaf, expected the one leaf read of a merged walk",
            what, reads, leaf_reads));
      foreach (ids[k]) begin
        check(attempts[at[k]].lane == LANE_WALK && attempts[at[k]].status == ST_OK, $sformatf(
              "%s: ID %0d answered %s on the %s lane, expected OK from the walk", what, ids[k],
              status_name(attempts[at[k]].status),
              lane_text(attempts[at[k]].lane)));
        if (k != 0)
          check(answers[k].rsp.ppn == answers[0].rsp.ppn && answers[k].rsp.size == answers[0].rsp.size,
                $sformatf("%s: ID %0d got ppn %h size %0d, ID %0d got ppn %h size %0d", what, ids[k],
                          answers[k].rsp.ppn, answers[k].rsp.size, ids[0], answers[0].rsp.ppn,
                          answers[0].rsp.size));
        if (overheads[k] > 3) begin
          tally.late++;
          fail($sformatf("%s: ID %0d answered in %s (beat+%0d), overhead %0d cycles for 1 read, expected at most 3 (answer by %s)",
                         what, ids[k], a_offset(longint'(attempts[at[k]].answered - accepted)),
                         longint'(attempts[at[k]].answered) - longint'(beat), overheads[k],
                         a_offset(longint'(attempts[at[k]].answered - accepted) - overheads[k] + 3)));
        end
      end
    endtask

    // A request with a high ID starts a one-read walk and requests of the
    // same page with lower IDs merge onto it 1 to 14 cycles later. The
    // walk's own request must take the check-cycle answer of its port.
    task test_walk_first_request();
      first_tally_t tallies[3];
      int delays[$];

      first_space = new_space(0, AMODE_SV39, 0, 16'd41);
      void'(space_map(first_space, FIRST_WARM, 0));
      void'(space_map(first_space, FIRST_PAGE, 0));
      image.seal();
      mem_configure(40, 40, 0, 0);
      st.busy_hint = 1;

      tallies[0] = '{name: "same port", most: -1000, most_merged: -1000, default: 0};
      tallies[1] = '{name: "other port", most: -1000, most_merged: -1000, default: 0};
      tallies[2] = '{name: "three on one port", most: -1000, most_merged: -1000, default: 0};

      for (int delay = 1; delay <= FIRST_BEAT - 2; delay++) begin
        first_round(tallies[0], '{PORT_I, PORT_I}, '{5, 2}, '{0, delay});
        first_round(tallies[1], '{PORT_I, PORT_D}, '{5, 2}, '{0, delay});
      end
      for (int first = 1; first <= 10; first += 3) begin
        delays = '{first + 1, first + 4, FIRST_BEAT - 2};
        foreach (delays[k]) begin
          if (delays[k] > FIRST_BEAT - 2 || (k > 0 && delays[k] <= delays[k - 1])) continue;
          first_round(tallies[2], '{PORT_I, PORT_I, PORT_I}, '{6, 4, 2}, '{0, first, delays[k]});
        end
      end

      foreach (tallies[m])
        $display("walk_first_request, %s: %0d rounds, %0d late answers, %0d not built, largest overhead %0d of the walk's own request and %0d of a merged one",
                 tallies[m].name, tallies[m].rounds, tallies[m].late, tallies[m].unbuilt,
                 tallies[m].most, tallies[m].most_merged);
    endtask

    // cases of fence_held_back
    localparam int HELD_LATE_MARK = 0;
    localparam int HELD_CANCEL = 1;
    localparam int HELD_WAITER = 2;

    // fence forms
    localparam int HELD_NOADDR = 0;
    localparam int HELD_VVMA_NOADDR = 1;
    localparam int HELD_GVMA = 2;
    localparam int HELD_GVMA_ADDR = 3;
    localparam int HELD_ADDR_ASID = 4;
    localparam int HELD_ADDR = 5;
    localparam int HELD_VVMA_ADDR = 6;
    localparam int HELD_NONE = 7;

    // The walks read their leaf PTEs only, in one warm 2 MiB block of a V=0
    // context. The marked requests belong to a second context, whose warm
    // page, late page and page X lie in other 1 GiB regions.
    localparam bit [VPN_W-1:0] HELD_WARM = 52'h5_0400;
    localparam bit [VPN_W-1:0] HELD_MARK_WARM = 52'h7_0000;
    localparam bit [VPN_W-1:0] HELD_LATE_PAGE = 52'h7_0101;
    localparam bit [VPN_W-1:0] HELD_X = 52'hc_0123;
    localparam bit [VPN_W-1:0] HELD_GPN = 52'h20_0000;

    // the fence's cycle P after the first acceptance
    localparam int HELD_LEAD = 20;

    // One request of a round. Requests before the fence are accepted one a
    // cycle in list order, the others in their planned cycle from P.
    typedef struct {
      string name;
      int port;
      int walk;
      bit mark;
      bit after;
      int at;
      int id;
      bit timed;
    } held_item_t;

    typedef struct {
      int kind;
      int form;
      int rounds;
      int late;
      int unbuilt;
      int unreached;
      longint signed most;
      longint signed slowest_waiter;
      longint signed worst_ack;
    } held_tally_t;

    test_space_t held_walks;
    test_space_t held_marked;
    test_space_t held_marked_v1;

    function string held_case_name(int kind);
      case (kind)
        HELD_LATE_MARK: return "r after a late mark";
        HELD_CANCEL: return "r after the marks of a cancelled walk";
        default: return "held-back waiter";
      endcase
    endfunction

    function string held_form_name(int form);
      case (form)
        HELD_NOADDR: return "sfence.vma without an address, one ASID";
        HELD_VVMA_NOADDR: return "hfence.vvma without an address, one ASID";
        HELD_GVMA: return "hfence.gvma without an address, one VMID";
        HELD_GVMA_ADDR: return "hfence.gvma with an address, one VMID";
        HELD_ADDR_ASID: return "sfence.vma of X, one ASID";
        HELD_ADDR: return "sfence.vma of X, every ASID";
        HELD_VVMA_ADDR: return "hfence.vvma of X, one ASID";
        default: return "no fence";
      endcase
    endfunction

    function bit held_form_v1(int form);
      return form == HELD_VVMA_NOADDR || form == HELD_GVMA || form == HELD_GVMA_ADDR ||
          form == HELD_VVMA_ADDR;
    endfunction

    function vt_fence_t held_fence(int form);
      test_space_t s;
      s = held_form_v1(form) ? held_marked_v1 : held_marked;
      case (form)
        HELD_GVMA: return make_fence(FT_HGVMA, 0, 0, 0, 0, 1, s.ctx.vmid);
        HELD_GVMA_ADDR:
        return make_fence(FT_HGVMA, 1, HELD_GPN + (HELD_LATE_PAGE & 52'h1ff), 0, 0, 1, s.ctx.vmid);
        HELD_ADDR_ASID, HELD_VVMA_ADDR: return space_fence(s, 1, HELD_X, 1);
        HELD_ADDR: return space_fence(s, 1, HELD_X, 0);
        default: return space_fence(s, 0, 0, 1);
      endcase
    endfunction

    function held_item_t held_item(string name, int port, int walk, int id, bit timed = 0);
      held_item_t item;
      item = '{name: name, port: port, walk: walk, id: id, timed: timed, default: 0};
      return item;
    endfunction

    function held_item_t held_later(string name, int walk, bit mark, int at, int id);
      held_item_t item;
      item = '{name: name, port: PORT_I, walk: walk, mark: mark, after: 1, at: at, id: id,
               default: 0};
      return item;
    endfunction

    // Layouts of the instruction port, with the answers the specification
    // gives them (decisions, seen one cycle later):
    //   late mark: v0 P+5, u P+6, v1 to v4 P+7 to P+10, j P+11, m P+12,
    //     r P+13, h P+14
    //   cancel: six of the seven marks P+3 to P+8, j1 P+9, j2 P+10,
    //     j3 P+11, the last mark P+12, r P+13, h P+14
    //   waiter: v0 P+5, u P+6, v1 to v4 P+7 to P+10, w P+11, m P+12, h P+13
    // The port holds eight requests before the fence, so a request after it
    // reuses an ID as soon as its answer is seen. h's ID was answered in
    // P+6, which spends it, and h merges onto a walk in that walk's check
    // cycle. In the cancel layout no walk finishes before P+9, so no fill
    // takes the array from the four acceptances of P+5 to P+8.
    function void held_layout(int kind, int r_beat, output held_item_t items[$],
                              output int beats[$]);
      items.delete();
      case (kind)
        HELD_LATE_MARK: begin
          beats = '{4, 5, 10, r_beat};
          items.push_back(held_item("r", PORT_I, 3, 0, 1));
          items.push_back(held_item("v0", PORT_I, 0, 1, 1));
          items.push_back(held_item("u", PORT_I, 1, 2, 1));
          items.push_back(held_item("wd", PORT_D, 2, 0));
          for (int k = 1; k <= 4; k++)
            items.push_back(held_item($sformatf("v%0d", k), PORT_I, 0, k + 2));
          items.push_back(held_later("m", -1, 1, 1, 7));
          items.push_back(held_later("j", 2, 0, 7, 1));
          items.push_back(held_later("h", 2, 0, 8, 2));
        end
        HELD_CANCEL: begin
          beats = '{8, 10, r_beat};
          items.push_back(held_item("r", PORT_I, 2, 0, 1));
          items.push_back(held_item("wd1", PORT_D, 0, 0));
          items.push_back(held_item("wd3", PORT_D, 1, 1));
          for (int k = 1; k <= 7; k++) begin
            items.push_back(held_item($sformatf("x%0d", k), PORT_I, -1, k));
            items[$].mark = 1;
          end
          items.push_back(held_later("j1", 0, 0, 5, -1));
          items.push_back(held_later("j2", 0, 0, 6, -1));
          items.push_back(held_later("j3", 1, 0, 7, -1));
          items.push_back(held_later("h", 1, 0, 8, -1));
        end
        default: begin
          beats = '{4, 5, 10};
          items.push_back(held_item("v0", PORT_I, 0, 0, 1));
          items.push_back(held_item("u", PORT_I, 1, 5, 1));
          items.push_back(held_item("w", PORT_I, 2, 6, 1));
          for (int k = 1; k <= 4; k++)
            items.push_back(held_item($sformatf("v%0d", k), PORT_I, 0, k));
          items.push_back(held_later("m", -1, 1, 1, 7));
          items.push_back(held_later("h", 2, 0, 8, 5));
        end
      endcase
    endfunction

    function bit [VPN_W-1:0] held_page(held_item_t item, int kind);
      if (!item.mark) return HELD_WARM + 1 + VPN_W'(item.walk);
      return (kind == HELD_CANCEL) ? HELD_X : HELD_LATE_PAGE;
    endfunction

    function string figure_text(longint signed value);
      if (value == -1000) return "-";
      return $sformatf("%0d", value);
    endfunction

    function string port_letter(int port);
      if (port == PORT_I) return "I";
      return "D";
    endfunction

    function string lane_text(int lane);
      if (lane == LANE_HIT) return "hit";
      return "walk";
    endfunction

    // The attempt of a port accepted in one cycle, or -1
    function int attempt_at(int port, longint unsigned cycle);
      foreach (attempts[n]) if (attempts[n].port == port && attempts[n].accepted == cycle) return n;
      return -1;
    endfunction

    // The cycle in which the previous request with the same port and ID was
    // seen answered, or 0
    function longint unsigned freed_at(int n);
      longint unsigned last;
      last = 0;
      foreach (attempts[k])
        if (attempts[k].port == attempts[n].port && attempts[k].id == attempts[n].id &&
            attempts[k].answered != 0 && attempts[k].answered <= attempts[n].accepted &&
            attempts[k].answered > last)
          last = attempts[k].answered;
      return last;
    endfunction

    task held_round(inout held_tally_t tally, input int r_beat);
      held_item_t items[$];
      int beats[$];
      test_space_t marked;
      vt_l1_answer_t a;
      vt_expect expected;
      walk_figure_t figure;
      vt_axi_read_t read;
      bit [PA_W-1:0] leaf[$];
      int at[$];
      int order[$];
      int leaf_reads[$];
      longint unsigned leaf_beat[$];
      longint unsigned planned;
      longint unsigned accepted;
      longint unsigned p;
      longint unsigned acked;
      longint unsigned freed;
      longint unsigned last_mark;
      longint signed x_ar;
      longint signed x_r;
      int done;
      int first_mark;
      int h_at;
      int others;
      int marks_left;
      int retried;
      int late_retries;
      bit built;
      bit on_leaf;
      string what;
      string why;
      string line;

      held_layout(tally.kind, r_beat, items, beats);
      marked = held_form_v1(tally.form) ? held_marked_v1 : held_marked;
      leaf.delete();
      foreach (beats[w]) leaf.push_back(pte_host(held_walks.s1, HELD_WARM + 1 + VPN_W'(w), 0));
      what = $sformatf("fence_held_back, %s, %s", held_case_name(tally.kind),
                       held_form_name(tally.form));
      if (tally.kind != HELD_WAITER) what = {what, $sformatf(", r's beat in P+%0d", r_beat)};
      start_block();

      // the walks' tables, and a slot for the marked context
      access(PORT_I, held_walks.ctx, HELD_WARM, load_u(), a);
      expect_status(a, ST_OK, {what, ": warm page"});
      access(PORT_D, marked.ctx, HELD_MARK_WARM, load_u(), a);
      expect_status(a, ST_OK, {what, ": warm page of the marked context"});
      wait_cycles(20);

      trace_ports(1);
      st.ar_trace = 1;
      st.ireq_stalled.delete();
      st.dreq_stalled.delete();

      // IDs as planned, and RETRY answers presented again only after the case
      foreach (l1[port]) begin
        l1[port].id_plan.delete();
        l1[port].retry_delay = 80;
      end
      foreach (items[k]) if (items[k].id >= 0) l1[items[k].port].id_plan.push_back(items[k].id);

      // one acceptance a cycle up to the fence, the beats from P
      first_mark = -1;
      void'(send(items[0].port, held_walks.ctx, held_page(items[0], tally.kind), load_u()));
      while (!l1[items[0].port].presenting) #10;
      accepted = st.cycle + 1;
      p = accepted + HELD_LEAD;
      foreach (beats[w]) mem_place_beat(leaf[w], p + longint'(beats[w]), .once(1));
      foreach (items[k]) begin
        if (k == 0 || items[k].after) continue;
        while (st.cycle + 2 < accepted + longint'(k)) #10;
        void'(send(items[k].port, items[k].mark ? marked.ctx : held_walks.ctx,
                   held_page(items[k], tally.kind), load_u()));
      end
      while (st.cycle < p - 2) #10;
      done = core.completed;
      if (tally.form != HELD_NONE) core.requests.push_back(held_fence(tally.form));
      #10;
      foreach (items[k])
        if (items[k].after)
          void'(send(items[k].port, items[k].mark ? marked.ctx : held_walks.ctx,
                     held_page(items[k], tally.kind), load_u()));
      acked = 0;
      if (tally.form != HELD_NONE) begin
        while (core.completed == done) #10;
        acked = core.ack_cycle;
      end
      wait_idle();
      trace_ports(0);
      st.ar_trace = 0;
      foreach (l1[port]) l1[port].retry_delay = 0;
      collect_attempts();

      // the case as built: acceptances, IDs, beats, the fence and the marks
      built = 1;
      why = "";
      if (tally.form != HELD_NONE && !(core.present_cycle == p && core.accept_cycle == p)) begin
        built = 0;
        why = $sformatf(" fence presented in %s and accepted in %s,", cycle_from(core.present_cycle, p),
                        cycle_from(core.accept_cycle, p));
      end
      at.delete();
      h_at = -1;
      foreach (items[k]) begin
        planned = items[k].after ? p + longint'(items[k].at) : accepted + longint'(k);
        at.push_back(attempt_at(items[k].port, planned));
        if (at[k] < 0 || (items[k].id >= 0 && int'(attempts[at[k]].id) != items[k].id)) begin
          built = 0;
          why = {why, $sformatf(" %s not accepted in %s", items[k].name, cycle_from(planned, p))};
          if (st.ireq_stalled.exists(planned)) why = {why, " (ready low)"};
          if (items[k].after && items[k].id >= 0) begin
            freed = 0;
            foreach (attempts[n])
              if (attempts[n].port == items[k].port && int'(attempts[n].id) == items[k].id &&
                  attempts[n].accepted < p)
                freed = attempts[n].answered;
            why = {why, $sformatf(" (its ID %0d answered in %s)", items[k].id,
                                  (freed == 0) ? "-" : cycle_from(freed, p))};
          end
          why = {why, ","};
          at[k] = -1;
          continue;
        end

        // a request after P takes its ID as soon as the ID's answer is seen
        if (items[k].after && !items[k].mark) begin
          freed = freed_at(at[k]);
          if (freed + 1 != attempts[at[k]].accepted) begin
            built = 0;
            why = {why, $sformatf(" %s's ID %0d last answered in %s,", items[k].name,
                                  attempts[at[k]].id, (freed == 0) ? "-" : cycle_from(freed, p))};
          end
        end
        if (items[k].mark && tally.form != HELD_NONE &&
            !(attempts[at[k]].lane == LANE_WALK && attempts[at[k]].status == ST_RETRY)) begin
          built = 0;
          why = {why, $sformatf(" %s answered %s,", items[k].name,
                                status_name(attempts[at[k]].status))};
        end
        if (items[k].name == "h" && tally.form != HELD_NONE) begin
          marks_left = 0;
          foreach (items[m])
            if (items[m].mark && at[m] >= 0 && attempts[at[m]].status == ST_RETRY &&
                attempts[at[m]].answered > freed)
              marks_left++;
          if (freed < p + 7 || marks_left == 0) begin
            built = 0;
            why = {why, $sformatf(" h's ID answered in %s with %0d marks left after it,",
                                  (freed == 0) ? "-" : cycle_from(freed, p), marks_left)};
          end
        end
        if (items[k].mark && first_mark < 0) first_mark = k;
        if (items[k].name == "h") h_at = at[k];
      end
      leaf_reads.delete();
      leaf_beat.delete();
      x_ar = -100;
      x_r = -100;
      foreach (beats[w]) begin
        leaf_reads.push_back(0);
        leaf_beat.push_back(0);
      end
      foreach (st.axi_log[k]) begin
        read = st.axi_log[k];
        if (read.ar_cycle < accepted || read.ar_cycle > p + 40) continue;
        on_leaf = 0;
        foreach (leaf[w])
          if (read.addr[PA_W-1:3] == leaf[w][PA_W-1:3]) begin
            on_leaf = 1;
            leaf_reads[w]++;
            if (leaf_beat[w] == 0) leaf_beat[w] = read.r_cycle;
          end
        if (tally.kind == HELD_CANCEL && x_ar == -100 && first_mark >= 0 && at[first_mark] >= 0 &&
            read.ar_cycle > attempts[at[first_mark]].accepted && !on_leaf) begin
          x_ar = longint'(read.ar_cycle) - longint'(p);
          x_r = longint'(read.r_cycle) - longint'(p);
        end
      end
      foreach (beats[w])
        if (leaf_beat[w] != p + longint'(beats[w])) begin
          built = 0;
          why = {why, $sformatf(" beat of walk %0d in %s,", w, (leaf_beat[w] == 0) ? "-" :
                                cycle_from(leaf_beat[w], p))};
        end
      if (tally.kind == HELD_CANCEL && !(x_ar < 2 && x_r >= 2)) begin
        built = 0;
        why = {why, $sformatf(" X's first read from %s to %s,", p_offset(x_ar), p_offset(x_r))};
      end

      // RETRY answers of the fence and its acknowledge
      stale_moments.delete();
      if (acked != 0) stale_moments.push_back(acked);
      retried = 0;
      late_retries = 0;
      foreach (attempts[n]) begin
        if (attempts[n].lane != LANE_WALK || attempts[n].status != ST_RETRY) continue;
        stale_moments.push_back(attempts[n].answered);
        if (attempts[n].accepted > p + 2 || attempts[n].answered < p) continue;
        retried++;
        if (acked == 0 || attempts[n].answered >= acked) late_retries++;
      end
      tally.rounds++;
      if (acked != 0 && longint'(acked - core.present_cycle) > tally.worst_ack)
        tally.worst_ack = longint'(acked - core.present_cycle);

      // the port's answers in order
      order.delete();
      foreach (at[k]) if (at[k] >= 0) order.push_back(k);
      order.sort() with (attempts[at[item]].answered);
      line = "";
      foreach (order[j]) begin
        line = {line, $sformatf(" %s(%s %0d) ", items[order[j]].name,
                                port_letter(items[order[j]].port), attempts[at[order[j]]].id)};
        if (attempts[at[order[j]]].status != ST_OK)
          line = {line, status_name(attempts[at[order[j]]].status), " "};
        line = {line, cycle_from(attempts[at[order[j]]].answered, p)};
      end
      $display("%s: answers seen%s; %0d RETRY answers, fence_ack in %s", what, line, retried,
               (acked == 0) ? "-" : cycle_from(acked, p));

      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built:%s", what, why.substr(0, why.len() - 2)));
      end

      // every request of the walks answered OK, each walk read once
      foreach (items[k]) begin
        if (items[k].mark || at[k] < 0) continue;
        check(attempts[at[k]].lane == LANE_WALK && attempts[at[k]].status == ST_OK, $sformatf(
              "%s: %s answered %s on the %s lane, expected OK from its walk", what, items[k].name,
              status_name(attempts[at[k]].status),
              lane_text(attempts[at[k]].lane)));
      end
      foreach (leaf_reads[w])
        check(leaf_reads[w] == 1, $sformatf("%s: %0d reads of walk %0d's leaf, expected one walk for its requests",
                                            what, leaf_reads[w], w));

      // walker figures of r and of the walks the case is timed by
      foreach (items[k]) begin
        if (!items[k].timed || at[k] < 0) continue;
        expected = model.translate(held_walks.ctx, held_page(items[k], tally.kind), load_u());
        figure = walk_figure(attempts[at[k]], expected.path);
        others = others_outstanding(at[k]);
        if (items[k].name == "r") begin
          $display("%s: r answered %s in %s, beat+%0d, overhead %0d for %0d read, %0d others outstanding at acceptance",
                   what, status_name(attempts[at[k]].status),
                   cycle_from(attempts[at[k]].answered, p),
                   longint'(attempts[at[k]].answered) - longint'(leaf_beat[items[k].walk]),
                   figure.overhead, figure.reads, others);
          if (figure.overhead > tally.most) tally.most = figure.overhead;
        end
        if (others > WALKS - 1 || figure.reads != 1) begin
          fail($sformatf("%s: %s read %0d PTEs with %0d others outstanding, outside the case",
                         what, items[k].name, figure.reads, others));
          continue;
        end
        if (figure.overhead > 3) begin
          tally.late++;
          fail($sformatf("%s: %s answered in %s, beat+%0d, overhead %0d cycles for 1 read, expected at most 3 (answer by %s)",
                         what, items[k].name, cycle_from(attempts[at[k]].answered, p),
                         longint'(attempts[at[k]].answered) - longint'(leaf_beat[items[k].walk]),
                         figure.overhead, p_offset(longint'(attempts[at[k]].answered) -
                                                   longint'(p) - figure.overhead + 3)));
        end
      end

      // The last mark falls where the specification's order puts it: right
      // before r's walk finishes, or right after if r's walk finishes in P+12.
      if (tally.form != HELD_NONE) begin
        last_mark = 0;
        foreach (items[k])
          if (items[k].mark && at[k] >= 0 && attempts[at[k]].status == ST_RETRY &&
              attempts[at[k]].answered > last_mark)
            last_mark = attempts[at[k]].answered;
        planned = p + ((tally.kind != HELD_WAITER && r_beat == 11) ? 14 : 13);
        if (last_mark != planned) begin
          tally.unreached++;
          fail($sformatf("%s: case not reached, the last marked RETRY seen in %s, planned %s (then %s)",
                         what, (last_mark == 0) ? "-" : cycle_from(last_mark, p), cycle_from(planned, p),
                         (tally.kind == HELD_WAITER) ? "h in P+14" :
                         (r_beat <= 12) ? $sformatf("r in P+%0d, h in P+15", r_beat + 2) :
                         $sformatf("h in P+14, r in P+%0d", r_beat + 2)));
        end
      end

      // the held-back waiter: a mark answered in a+4 or later is seen from a+5
      if (h_at >= 0) begin
        marks_left = 0;
        foreach (items[k])
          if (items[k].mark && at[k] >= 0 && attempts[at[k]].status == ST_RETRY &&
              attempts[at[k]].answered >= attempts[h_at].accepted + 5)
            marks_left++;
        others = others_outstanding(h_at);
        $display("%s: h (ID %0d) accepted in %s, answered in %s, %0d cycles after acceptance, %0d others outstanding, %0d marks left at a+4",
                 what, attempts[h_at].id, cycle_from(attempts[h_at].accepted, p),
                 cycle_from(attempts[h_at].answered, p),
                 attempts[h_at].answered - attempts[h_at].accepted, others, marks_left);
        if (tally.kind == HELD_WAITER) begin
          if (longint'(attempts[h_at].answered - attempts[h_at].accepted) > tally.slowest_waiter)
            tally.slowest_waiter = longint'(attempts[h_at].answered - attempts[h_at].accepted);
          if (others <= WALKS - 1 && attempts[h_at].answered > attempts[h_at].accepted + 6) begin
            tally.late++;
            fail($sformatf("%s: h answered %0d cycles after its acceptance with %0d others outstanding, expected at most 6 (answer by %s)",
                           what, attempts[h_at].answered - attempts[h_at].accepted, others,
                           cycle_from(attempts[h_at].accepted + 6, p)));
          end
        end
      end

      check(late_retries == 0, $sformatf("%s: %0d RETRY answers at or after fence_ack in %s", what,
                                         late_retries, (acked == 0) ? "-" : cycle_from(acked, p)));
      if (acked != 0)
        check(acked <= core.present_cycle + 16, $sformatf(
              "%s: fence_ack %0d cycles after presentation", what, acked - core.present_cycle));
    endtask

    // Held-back waiters against the walk that finishes right after a
    // fence's last marked RETRY, and the held-back waiter's own bound.
    task test_fence_held_back();
      held_tally_t tallies[$];
      held_tally_t tally;
      int forms[$];

      held_walks = new_space(0, AMODE_SV39, 0, 16'd51);
      void'(space_map(held_walks, HELD_WARM, 0));
      for (int k = 1; k <= 6; k++) void'(space_map(held_walks, HELD_WARM + VPN_W'(k), 0));
      held_marked = new_space(0, AMODE_SV39, 0, 16'd52);
      void'(space_map(held_marked, HELD_MARK_WARM, 0));
      void'(space_map(held_marked, HELD_LATE_PAGE, 0));
      void'(space_map(held_marked, HELD_X, 0));
      if (hyp != 0) begin
        held_marked_v1 = new_space(1, AMODE_SV39, 14'd9, 16'd52);
        void'(space_map(held_marked_v1, HELD_MARK_WARM, HELD_GPN));
        void'(space_map(held_marked_v1, HELD_LATE_PAGE, HELD_GPN + (HELD_LATE_PAGE & 52'h1ff)));
        void'(space_map(held_marked_v1, HELD_X, 52'h30_0123));
      end
      image.seal();
      mem_configure(40, 40, 0, 0);
      st.busy_hint = 1;

      tally = '{most: -1000, slowest_waiter: -1000, worst_ack: -1000, default: 0};
      for (int kind = HELD_LATE_MARK; kind <= HELD_WAITER; kind++) begin
        if (kind == HELD_CANCEL) forms = '{HELD_ADDR_ASID, HELD_ADDR, HELD_VVMA_ADDR};
        else forms = '{HELD_NONE, HELD_NOADDR, HELD_VVMA_NOADDR, HELD_GVMA, HELD_GVMA_ADDR};
        foreach (forms[m]) begin
          if (hyp == 0 && held_form_v1(forms[m])) continue;
          tally.kind = kind;
          tally.form = forms[m];
          tallies.push_back(tally);
        end
      end

      foreach (tallies[m]) begin
        if (tallies[m].kind == HELD_WAITER) held_round(tallies[m], 0);
        else if (tallies[m].form == HELD_NONE) held_round(tallies[m], 12);
        else for (int beat = 11; beat <= 14; beat++) held_round(tallies[m], beat);
      end

      foreach (tallies[m])
        $display("fence_held_back, %s, %s: %0d rounds, %0d late answers, %0d not built, %0d without the planned last mark, largest overhead of r %s, slowest held-back waiter %s cycles after acceptance, slowest ack %s cycles after presentation",
                 held_case_name(tallies[m].kind), held_form_name(tallies[m].form),
                 tallies[m].rounds, tallies[m].late, tallies[m].unbuilt, tallies[m].unreached,
                 figure_text(tallies[m].most), figure_text(tallies[m].slowest_waiter),
                 figure_text(tallies[m].worst_ack));
    endtask
