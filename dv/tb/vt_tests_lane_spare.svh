// Walk answers behind a merged request whose count holds the walk's spare, included in vt_test

    // Y and its warm neighbour share a 2 MiB block of 1 GiB region 1, so
    // Y's walk reads its leaf alone. The near P lies in another block of
    // region 1 and reads two PTEs, the far P in the cold region 2 and
    // reads three.
    localparam bit [VPN_W-1:0] SPARE_Y = 52'h4_4013;
    localparam bit [VPN_W-1:0] SPARE_Y_WARM = 52'h4_4012;
    localparam bit [VPN_W-1:0] SPARE_P_NEAR = 52'h4_6205;
    localparam bit [VPN_W-1:0] SPARE_P_FAR = 52'h8_6205;

    typedef struct {
      int rounds;
      int unbuilt;
      int late[3];
      int late_rounds[3];
      longint signed most[3];
    } spare_tally_t;

    test_space_t spare_space;
    string spare_short[3] = '{"P", "P2", "Y"};

    function string spare_name(int k);
      case (k)
        0: return "load of P";
        1: return "second load of P";
        default: return "load of Y";
      endcase
    endfunction

    // P's reads as the walker issues them: the check cycle after each beat
    // asks for the next read, which waits a cycle when Y's start asks for
    // its read in the same cycle.
    function void spare_plan(longint unsigned accepted, int latency, int reads,
                             longint unsigned y_start, output longint unsigned ar[$],
                             output longint unsigned beat[$]);
      longint unsigned next;
      ar.delete();
      beat.delete();
      next = accepted + 4;
      for (int k = 0; k < reads; k++) begin
        ar.push_back(next);
        beat.push_back(next + longint'(latency));
        next = beat[k] + 2;
        if (beat[k] + 1 == y_start) next++;
      end
    endfunction

    // P in A with ID 0, the second load of P in A+second with ID 1 and Y in
    // A+second+gap with ID 5, all on the instruction port. Every read takes
    // latency cycles from its AR handshake to its beat, except Y's, whose
    // beat comes one cycle after P's last.
    task spare_round(inout spare_tally_t tally, input int latency, input int reads,
                     input int second, input int gap);
      vt_l1_answer_t a;
      vt_expect expected;
      vt_axi_read_t walk_reads[3][$];
      vt_axi_read_t p_reads[$];
      vt_axi_read_t y_reads[$];
      bit [VPN_W-1:0] page;
      longint unsigned accepted;
      longint unsigned y_beat;
      longint unsigned plan_ar[$];
      longint unsigned plan_beat[$];
      longint signed lateness;
      longint signed figure;
      int at[3];
      int first;
      int late;
      bit built;
      string what;
      string line;

      tally.rounds++;
      page = (reads == 2) ? SPARE_P_NEAR : SPARE_P_FAR;
      what = $sformatf("walk_answer_spare, round %0d (latency %0d, P walks %0d reads, second load of P in A+%0d, Y in A+%0d)",
                       tally.rounds, latency, reads, second, second + gap);
      mem_configure(latency - 1, latency - 1, 0, 0);
      start_block();
      foreach (l1[port]) l1[port].id_plan.delete();
      access(PORT_I, spare_space.ctx, SPARE_Y_WARM, load_u(), a);
      expect_status(a, ST_OK, {what, ": Y's neighbour"});
      wait_cycles(20);

      // the three loads, Y's beat placed before its AR
      run_trace_start();
      l1[0].id_plan = '{0, 1, 5};
      void'(send(PORT_I, spare_space.ctx, page, load_u()));
      while (!l1[0].presenting) #10;
      accepted = st.cycle + 1;
      spare_plan(accepted, latency, reads, accepted + longint'(second + gap + 3), plan_ar,
                 plan_beat);
      y_beat = plan_beat[reads - 1] + 1;
      mem_place_beat(pte_host(spare_space.s1, SPARE_Y, 0), y_beat, .once(1));
      while (st.cycle + 2 < accepted + longint'(second)) #10;
      void'(send(PORT_I, spare_space.ctx, page, load_u()));
      while (st.cycle + 2 < accepted + longint'(second + gap)) #10;
      void'(send(PORT_I, spare_space.ctx, SPARE_Y, load_u()));
      run_trace_stop();

      // the case as built
      built = 1;
      at[0] = attempt_of(PORT_I, 0, accepted);
      at[1] = attempt_of(PORT_I, 1, accepted);
      at[2] = attempt_of(PORT_I, 5, accepted);
      foreach (at[k]) built &= at[k] >= 0;
      if (built)
        built = attempts[at[0]].accepted == accepted && attempts[at[0]].vpn == page &&
            attempts[at[1]].accepted == accepted + longint'(second) &&
            attempts[at[1]].vpn == page &&
            attempts[at[2]].accepted == accepted + longint'(second + gap) &&
            attempts[at[2]].vpn == SPARE_Y && others_outstanding(at[0]) == 0;
      p_reads.delete();
      y_reads.delete();
      if (built) begin
        expected = model.translate(spare_space.ctx, page, load_u());
        run_walk_reads(at[0], expected.path, p_reads);
        expected = model.translate(spare_space.ctx, SPARE_Y, load_u());
        run_walk_reads(at[2], expected.path, y_reads);
        built = p_reads.size() == reads && y_reads.size() == 1;
      end
      if (built) begin
        foreach (p_reads[k])
          built &= p_reads[k].ar_cycle == plan_ar[k] && p_reads[k].r_cycle == plan_beat[k];
        built &= y_reads[0].ar_cycle == accepted + longint'(second + gap + 4) &&
            y_reads[0].r_cycle == y_beat;
      end
      line = "";
      foreach (p_reads[k])
        line = {line, $sformatf(" %s/%s", a_offset(longint'(p_reads[k].ar_cycle - accepted)),
                                a_offset(longint'(p_reads[k].r_cycle - accepted)))};
      if (y_reads.size() != 0)
        line = {line, $sformatf(", Y's read %s/%s",
                                a_offset(longint'(y_reads[0].ar_cycle - accepted)),
                                a_offset(longint'(y_reads[0].r_cycle - accepted)))};
      if (!built) begin
        tally.unbuilt++;
        fail($sformatf("%s: case not built (P accepted in %0d, P's reads AR/R%s, planned Y's beat in %s)",
                       what, accepted, line, a_offset(longint'(y_beat - accepted))));
        return;
      end

      // every answer against its walk answer figure
      stale_moments.delete();
      scan_axi(accepted, st.cycle);
      walk_reads[0] = p_reads;
      walk_reads[1] = p_reads;
      walk_reads[2] = y_reads;
      late = 0;
      line = {what, ": P's reads AR/R", line, ", answers seen"};
      foreach (at[k]) begin
        first = (k == 1) ? at[0] : at[k];
        lateness = run_overhead(at[k], first, walk_reads[k]) - 3 * walk_reads[k].size();
        figure = longint'(attempts[at[k]].answered) - lateness;
        line = {line, $sformatf(" %s %s (figure %s)", spare_short[k],
                                a_offset(longint'(attempts[at[k]].answered - accepted)),
                                a_offset(figure - longint'(accepted)))};
        if (lateness > tally.most[k]) tally.most[k] = lateness;
        check(attempts[at[k]].lane == LANE_WALK && attempts[at[k]].status == ST_OK, $sformatf(
              "%s: %s (ID %0d) answered %s on the %s lane, expected OK from its walk", what,
              spare_name(k), attempts[at[k]].id, status_name(attempts[at[k]].status),
              lane_text(attempts[at[k]].lane)));
        if (lateness > 0) begin
          late++;
          tally.late[k]++;
          fail($sformatf("%s: %s (ID %0d, accepted in %0d) seen in %0d (%s), figure %0d (%s) for %0d reads, %0d cycles late",
                         what, spare_name(k), attempts[at[k]].id, attempts[at[k]].accepted,
                         attempts[at[k]].answered,
                         a_offset(longint'(attempts[at[k]].answered - accepted)), figure,
                         a_offset(figure - longint'(accepted)), walk_reads[k].size(), lateness));
        end
      end
      $display("%s", line);
      if (late != 0) tally.late_rounds[second]++;
    endtask

    // P, a second load of P that merges onto P's walk, and Y, over memory
    // latencies of 1 to 6 cycles, P's walk of 2 or 3 reads, the second load
    // of P 1 or 2 cycles after P and Y 1 or 2 cycles after that, each round
    // from a reset. Some order of one answer a cycle keeps all three walk
    // answer figures in every round, so each load must keep its own.
    task test_walk_answer_spare();
      spare_tally_t tally;

      spare_space = new_space(0, AMODE_SV39, 0, 16'd44);
      void'(space_map(spare_space, SPARE_Y_WARM, 0));
      void'(space_map(spare_space, SPARE_Y, 0));
      void'(space_map(spare_space, SPARE_P_NEAR, 0));
      void'(space_map(spare_space, SPARE_P_FAR, 0));
      image.seal();
      st.busy_hint = 1;

      tally.rounds = 0;
      tally.unbuilt = 0;
      foreach (tally.late[k]) begin
        tally.late[k] = 0;
        tally.most[k] = -1000;
        tally.late_rounds[k] = 0;
      end
      for (int reads = 2; reads <= 3; reads++)
        for (int latency = 1; latency <= 6; latency++)
          for (int second = 1; second <= 2; second++)
            for (int gap = 1; gap <= 2; gap++)
              spare_round(tally, latency, reads, second, gap);

      $display("walk_answer_spare: %0d rounds, %0d not built, late answers: %0d of P, %0d of the second load of P, %0d of Y; largest lateness %s, %s and %s; rounds with a late answer: %0d with the second load in A+1, %0d in A+2",
               tally.rounds, tally.unbuilt, tally.late[0], tally.late[1], tally.late[2],
               figure_text(tally.most[0]), figure_text(tally.most[1]), figure_text(tally.most[2]),
               tally.late_rounds[1], tally.late_rounds[2]);
    endtask
