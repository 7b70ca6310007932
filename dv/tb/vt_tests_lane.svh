// Walk answers behind the RETRY answers of a fence, included in vt_test

    localparam int LANE_NONE = 0;
    localparam int LANE_ADDR_ASID = 1;
    localparam int LANE_ADDR = 2;
    localparam int LANE_VVMA = 3;
    localparam int LANE_OTHER_CTX = 4;

    // pages: Y and its warm neighbour share a 2 MiB block, the seven loads
    // go to a cold page in another 1 GiB region
    localparam bit [VPN_W-1:0] LANE_Y = 52'h4_0206;
    localparam bit [VPN_W-1:0] LANE_Y_WARM = 52'h4_0205;
    localparam bit [VPN_W-1:0] LANE_X = 52'hc_0123;
    localparam bit [VPN_W-1:0] LANE_Z_WARM = 52'h14_0010;
    localparam bit [VPN_W-1:0] LANE_GPN_BLOCK = 52'h20_0000;
    localparam bit [VPN_W-1:0] LANE_X_GPN = 52'h30_0123;

    // the fence comes 11 cycles after Y's acceptance
    localparam int LANE_FENCE_AFTER = 11;

    typedef struct {
      int kind;
      int rounds;
      int late;
      int retried;
      int late_retries;
      int slow_acks;
      int worst_ack;
      longint signed most;
    } lane_form_t;

    // largest overhead by form and by Y's beat
    longint signed lane_most_at[int][int];

    function string lane_form_name(int kind);
      case (kind)
        LANE_NONE: return "no fence";
        LANE_ADDR_ASID: return "sfence.vma with an address and the ASID";
        LANE_ADDR: return "sfence.vma with an address, every ASID";
        LANE_VVMA: return "hfence.vvma with an address and the ASID, V=1";
        default: return "sfence.vma without an address of a second ASID";
      endcase
    endfunction

    // The spaces of Y and of the seven loads. Y's walk must read its leaf PTE
    // only, so in the nested space Y and its neighbour sit under one 2 MiB
    // G-stage leaf that the neighbour's walk leaves in the G-stage TLB.
    test_space_t lane_v0;
    test_space_t lane_v1;
    test_space_t lane_other;

    function void lane_build();
      bit [PPN_W-1:0] frame;
      lane_v0 = new_space(0, AMODE_SV39, 0, 16'd33);
      void'(space_map(lane_v0, LANE_Y_WARM, 0));
      void'(space_map(lane_v0, LANE_Y, 0));
      void'(space_map(lane_v0, LANE_X, 0));
      lane_other = new_space(0, AMODE_SV39, 0, 16'd34);
      void'(space_map(lane_other, LANE_Z_WARM, 0));
      void'(space_map(lane_other, LANE_X, 0));
      if (hyp != 0) begin
        lane_v1 = new_space(1, AMODE_SV39, 14'd5, 16'd33);
        frame = builder.alloc_host(PAGES_2M, PAGES_2M);
        builder.map(lane_v1.g, LANE_GPN_BLOCK, frame, F_G_ALL, PG_2M);
        builder.map(lane_v1.s1, LANE_Y_WARM, PPN_W'(LANE_GPN_BLOCK + 5), F_URWX);
        builder.map(lane_v1.s1, LANE_Y, PPN_W'(LANE_GPN_BLOCK + 6), F_URWX);
        void'(space_map(lane_v1, LANE_X, LANE_X_GPN));
      end
    endfunction

    // One round: Y (ID 0) in cycle A, seven loads of X (IDs 1 to 7) in A+1
    // to A+7, the fence in P = A+11, and Y's leaf beat and X's root beat
    // placed at the given offsets from P.
    task lane_round(inout lane_form_t form, int y_beat, int x_beat);
      test_space_t ys;
      test_space_t xs;
      vt_fence_t f;
      vt_l1_answer_t a;
      vt_expect expected;
      walk_figure_t figure;
      vt_axi_read_t read;
      bit [PA_W-1:0] y_leaf;
      bit [PA_W-1:0] x_root;
      int tags[8];
      int y_at;
      int retried;
      int late_retries;
      int others;
      longint unsigned accepted;
      longint unsigned p;
      longint unsigned acked;
      longint unsigned first_retry;
      longint unsigned last_retry;
      longint signed y_seen;
      longint signed x_seen;
      longint signed y_ar;
      bit built;
      string what;
      string retry_text;

      ys = (form.kind == LANE_VVMA) ? lane_v1 : lane_v0;
      xs = (form.kind == LANE_VVMA) ? lane_v1 : (form.kind == LANE_OTHER_CTX) ? lane_other : lane_v0;
      y_leaf = pte_host(ys.s1, LANE_Y, 0);
      x_root = pte_host(xs.s1, LANE_X, 2);
      what = $sformatf("fence_mark_walk_answer, %s, Y's beat in P+%0d, X's root beat in P+%0d",
                       lane_form_name(form.kind), y_beat, x_beat);
      start_block();

      // walk caches, Y's neighbour last
      if (form.kind == LANE_OTHER_CTX) begin
        access(PORT_I, xs.ctx, LANE_Z_WARM, load_u(), a);
        expect_status(a, ST_OK, {what, ": warm page of the second context"});
      end
      access(PORT_I, ys.ctx, LANE_Y_WARM, load_u(), a);
      expect_status(a, ST_OK, {what, ": Y's neighbour"});
      wait_cycles(20);

      // the case
      trace_ports(1);
      st.ar_trace = 1;
      l1[0].id_plan = '{0, 1, 2, 3, 4, 5, 6, 7};
      tags[0] = send(PORT_I, ys.ctx, LANE_Y, load_u());
      for (int k = 1; k < 8; k++) tags[k] = send(PORT_I, xs.ctx, LANE_X, load_u());
      wait_accepted(PORT_I, tags[0]);
      accepted = l1[0].accepted_at[tags[0]];
      p = accepted + LANE_FENCE_AFTER;
      built = st.cycle == accepted;
      mem_place_beat(y_leaf, p + longint'(y_beat), .once(1));
      mem_place_beat(x_root, p + longint'(x_beat), .once(1));
      while (st.cycle < p - 2) #10;
      acked = 0;
      if (form.kind != LANE_NONE) begin
        if (form.kind == LANE_OTHER_CTX) f = space_fence(xs, 0, 0, 1);
        else f = space_fence(xs, 1, LANE_X, form.kind != LANE_ADDR);
        fence_now(f);
        acked = core.ack_cycle;
        built &= core.present_cycle == p && core.accept_cycle == p;
      end
      wait_idle();
      trace_ports(0);
      st.ar_trace = 0;
      collect_attempts();

      // the case as built: acceptances, IDs and the two beats
      y_at = -1;
      foreach (attempts[n]) begin
        if (attempts[n].port != PORT_I || attempts[n].accepted < accepted ||
            attempts[n].accepted > accepted + 7)
          continue;
        built &= int'(attempts[n].id) == int'(attempts[n].accepted - accepted);
        built &= attempts[n].vpn == ((attempts[n].id == 0) ? LANE_Y : LANE_X);
        if (attempts[n].id == 0) y_at = n;
      end
      for (int k = 1; k < 8; k++) built &= l1[0].accepted_at[tags[k]] == accepted + k;
      y_seen = -100;
      x_seen = -100;
      y_ar = -100;
      foreach (st.axi_log[k]) begin
        read = st.axi_log[k];
        if (read.ar_cycle < accepted) continue;
        if (read.addr == y_leaf && y_seen == -100) begin
          y_seen = longint'(read.r_cycle) - longint'(p);
          y_ar = longint'(read.ar_cycle) - longint'(p);
        end
        if (read.addr == x_root && x_seen == -100) x_seen = longint'(read.r_cycle) - longint'(p);
      end
      built &= y_at >= 0 && y_seen == y_beat && x_seen == x_beat;

      // RETRY answers of the fence
      stale_moments.delete();
      if (acked != 0) stale_moments.push_back(acked);
      retried = 0;
      late_retries = 0;
      first_retry = 0;
      last_retry = 0;
      foreach (attempts[n]) begin
        if (attempts[n].lane != LANE_WALK || attempts[n].status != ST_RETRY) continue;
        stale_moments.push_back(attempts[n].answered);
        if (attempts[n].accepted > p + 2 || attempts[n].answered < p) continue;
        retried++;
        if (first_retry == 0) first_retry = attempts[n].answered;
        last_retry = attempts[n].answered;
        if (acked != 0 && attempts[n].answered >= acked) late_retries++;
      end
      retry_text = (retried == 0) ? "no RETRY" : $sformatf("%0d RETRY answers in %s to %s", retried,
                   cycle_from(first_retry, p), cycle_from(last_retry, p));
      form.rounds++;
      form.retried += retried;
      form.late_retries += late_retries;
      if (acked != 0 && int'(acked - core.present_cycle) > form.worst_ack)
        form.worst_ack = int'(acked - core.present_cycle);

      if (!built || y_at < 0) begin
        fail($sformatf("%s: case not built (Y accepted in %0d, beats of Y and X in %s and %s)",
                       what, accepted, p_offset(y_seen), p_offset(x_seen)));
        return;
      end

      // Y's walker figure
      expected = model.translate(ys.ctx, LANE_Y, load_u());
      figure = walk_figure(attempts[y_at], expected.path);
      others = others_outstanding(y_at);
      $display("%s: Y's leaf read on AR in %s, Y answered %s in %s, %0d cycles after its beat, %0d reads, overhead %0d (%0d over AR-to-R trips), %0d others outstanding at acceptance; %s, fence_ack in %s",
               what, p_offset(y_ar), status_name(attempts[y_at].status),
               cycle_from(attempts[y_at].answered, p),
               longint'(attempts[y_at].answered) - longint'(p) - y_seen, figure.reads,
               figure.overhead, figure.raw, others, retry_text,
               (acked == 0) ? "-" : cycle_from(acked, p));
      check(attempts[y_at].lane == LANE_WALK && attempts[y_at].status == ST_OK && figure.reads == 1,
            $sformatf("%s: Y answered %s on the %s lane with %0d reads, expected OK from a walk of its leaf PTE",
                      what, status_name(attempts[y_at].status),
                      (attempts[y_at].lane == LANE_HIT) ? "hit" : "walk", figure.reads));
      check(others <= WALKS - 1, $sformatf("%s: Y accepted with %0d others outstanding", what,
                                           others));
      if (!lane_most_at[form.kind].exists(y_beat) || figure.overhead > lane_most_at[form.kind][y_beat])
        lane_most_at[form.kind][y_beat] = figure.overhead;
      if (figure.overhead > form.most) form.most = figure.overhead;
      if (figure.overhead > 3 * figure.reads) begin
        form.late++;
        fail($sformatf("%s: Y answered in %s, overhead %0d cycles for %0d read, expected at most %0d (answer by %s)",
                       what, cycle_from(attempts[y_at].answered, p), figure.overhead,
                       figure.reads, 3 * figure.reads,
                       p_offset(longint'(attempts[y_at].answered) - longint'(p) - figure.overhead +
                                3 * figure.reads)));
      end

      // the fence's own rules
      check(late_retries == 0, $sformatf("%s: %0d RETRY answers at or after fence_ack in %s", what,
                                         late_retries, cycle_from(acked, p)));
      if (acked != 0 && acked > core.present_cycle + 16) begin
        form.slow_acks++;
        fail($sformatf("%s: fence_ack %0d cycles after presentation", what,
                       acked - core.present_cycle));
      end
    endtask

    // Y's walk answer, with one read left, against the RETRY answers that a
    // fence gives the seven loads of another walk on the same port. Y's beat
    // goes from P+3 to P+9 and X's root beat from P+2 to P+6, and the rounds
    // without a fence give the figure to compare with.
    task test_fence_mark_walk_answer();
      lane_form_t forms[$];
      lane_form_t form;
      string line;

      lane_build();
      image.seal();
      mem_configure(40, 40, 0, 0);
      st.busy_hint = 1;

      form = '{default: 0};
      form.most = -1000;
      for (int kind = LANE_NONE; kind <= LANE_OTHER_CTX; kind++) begin
        if (kind == LANE_VVMA && hyp == 0) continue;
        form.kind = kind;
        forms.push_back(form);
      end

      // The memory sends one beat a cycle, so X's beat never takes Y's cycle.
      foreach (forms[m]) begin
        for (int y_beat = 3; y_beat <= 9; y_beat++) begin
          for (int x_beat = 2; x_beat <= 6; x_beat++) begin
            if (x_beat == y_beat) continue;
            if (forms[m].kind == LANE_NONE && x_beat != ((y_beat == 4) ? 3 : 4)) continue;
            lane_round(forms[m], y_beat, x_beat);
          end
        end
      end

      foreach (forms[m]) begin
        line = "";
        foreach (lane_most_at[forms[m].kind][b])
          line = {line, $sformatf(" P+%0d:%0d", b, lane_most_at[forms[m].kind][b])};
        $display("fence_mark_walk_answer, %s: %0d rounds, %0d late, largest overhead %0d, %0d RETRY answers, %0d at or after fence_ack, slowest ack %0d cycles after presentation (%0d over 16); largest overhead by Y's beat:%s",
                 lane_form_name(forms[m].kind), forms[m].rounds, forms[m].late, forms[m].most,
                 forms[m].retried, forms[m].late_retries, forms[m].worst_ack, forms[m].slow_acks,
                 line);
        check(forms[m].kind == LANE_NONE || forms[m].retried != 0, $sformatf(
              "%s: no RETRY in %0d rounds, so nothing was marked", lane_form_name(forms[m].kind),
              forms[m].rounds));
      end
    endtask
