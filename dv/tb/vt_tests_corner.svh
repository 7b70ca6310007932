// Directed corner-case tests, included in vt_test

    // A covering fence accepted 0 to 3 cycles after the leaf read of a walk,
    // with and without a change of the leaf, in every context kind and fence
    // form. After the acknowledge both ports must get the tables' frame.
    // A last phase has the memory model return the image as it was at the AR
    // handshake, and changes the first-stage leaf after its read was issued,
    // so the old leaf comes back from 5 cycles before to 5 after the fence.
    task test_fence_leaf_window();
      test_space_t sp[3];
      bit [PPN_W-1:0] frame[3];
      bit [PPN_W-1:0] next_frame;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn[3];
      bit [PA_W-1:0] leaf;
      longint unsigned rel[3];
      longint unsigned accepted;
      vt_fence_t f;
      vt_l1_answer_t a;
      int spaces;
      int forms;
      int first;
      int t;
      int rounds;
      int shift;
      bit change;
      bit g_change;
      bit last_read_changes;
      longint unsigned leaf_rel[3];
      longint unsigned present;
      longint unsigned changed_at;
      longint unsigned issued;
      longint unsigned beat;
      bit reached[3][int];
      string old_offsets[3];
      int offset_seen;
      int held_rounds;
      bit new_leaf;

      sp[0] = new_space(0, AMODE_SV39, 0, 16'd1);
      sp[1] = new_space(1, AMODE_SV39, 14'd2, 16'd1);
      sp[2] = new_space(1, AMODE_SV48, 14'd3, 16'd1);
      spaces = (hyp != 0) ? 3 : 2;
      // without HYP the second space walks Sv48 alone
      if (hyp == 0) sp[1] = new_space(0, AMODE_SV48, 0, 16'd2);
      vpn = 52'h2_3456;
      for (int s = 0; s < spaces; s++) begin
        gpn[s] = 52'h5000 + VPN_W'(s * 256);
        frame[s] = space_map(sp[s], vpn, gpn[s]);
      end
      image.seal();
      mem_configure(40, 40, 0, 0);

      // leaf read relative to acceptance, on a cold walk
      for (int s = 0; s < spaces; s++) begin
        start_block();
        first = st.axi_log.size();
        t = send(PORT_D, sp[s].ctx, vpn, load_u());
        wait_done(PORT_D, t);
        rel[s] = last_beat(first) - l1[1].accepted_at[t];
        leaf_rel[s] = beat_of_read(first, pte_host(sp[s].s1, vpn, 0)) - l1[1].accepted_at[t];
      end

      rounds = 0;
      shift = 0;
      for (int s = 0; s < spaces; s++) begin
        // address with ASID, address alone, no address, and hfence.gvma when nested
        forms = sp[s].nested ? 4 : 3;
        for (int form = 0; form < forms; form++) begin
          for (int offset = 0; offset < 4; offset++) begin
            for (int changed = 0; changed < 2; changed++) begin
              g_change = form == 3;
              // the G leaf, and the leaf of a single stage, are the walk's last read
              last_read_changes = g_change || !sp[s].nested;
              change = changed != 0 && (!last_read_changes || offset >= 2);
              start_block();
              first = st.axi_log.size();
              leaf = pte_host(sp[s].s1, vpn, 0);
              t = send(PORT_D, sp[s].ctx, vpn, load_u());
              wait_accepted(PORT_D, t);
              accepted = l1[1].accepted_at[t];

              // the change goes in after the walk read the entry
              next_frame = frame[s];
              if (change) begin
                if (last_read_changes) while (last_beat(first) < accepted + rel[s]) #10;
                else while (!read_logged(first, leaf) && st.cycle < accepted + rel[s] + 20) #10;
                shift++;
                if (g_change) begin
                  next_frame = builder.alloc_host();
                  builder.map(sp[s].g, gpn[s], next_frame, F_G_ALL);
                end else begin
                  gpn[s] = 52'h6000 + VPN_W'(s * 1024 + shift);
                  next_frame = space_map(sp[s], vpn, gpn[s]);
                end
              end
              if (g_change) f = make_fence(FT_HGVMA, 1, gpn[s], 0, 0, 1, sp[s].ctx.vmid);
              else f = space_fence(sp[s], form < 2, vpn, form == 0);
              fence_at(f, accepted + rel[s] + longint'(offset));
              wait_done(PORT_D, t);
              for (int k = 0; k < 2; k++) begin
                access(k, sp[s].ctx, vpn, load_u(), a);
                expect_ok(a, next_frame, SIZE_4K, $sformatf(
                          "space %0d, %s %0d cycles after the leaf read%s", s, fence_text(f), offset,
                          change ? ", leaf changed" : ""));
              end
              wait_idle();
              frame[s] = next_frame;
              rounds++;
            end
          end
        end
      end

      // old first-stage leaf returned across the fence
      st.mem_data_at_ar = 1;
      st.mem_dirty = 1;
      held_rounds = 0;
      for (int s = 0; s < spaces; s++) begin
        for (int form = 0; form < 3; form++) begin
          for (int target = -5; target <= 5; target++) begin
            start_block();
            first = st.axi_log.size();
            leaf = pte_host(sp[s].s1, vpn, 0);
            t = send(PORT_D, sp[s].ctx, vpn, load_u());
            wait_accepted(PORT_D, t);
            accepted = l1[1].accepted_at[t];
            present = accepted + leaf_rel[s] - longint'(target);

            wait_until(present - 2);
            gpn[s] = 52'h7000 + VPN_W'(s * 1024 + held_rounds);
            next_frame = space_map(sp[s], vpn, gpn[s]);
            changed_at = st.cycle;
            f = space_fence(sp[s], form < 2, vpn, form == 0);
            fence_now(f);

            wait_done(PORT_D, t);
            a = answer(PORT_D, t);
            beat = beat_of_read(first, leaf);
            issued = issue_of_read(first, leaf);
            check(beat != 0, $sformatf("space %0d, %s: the walk read no leaf", s, fence_text(f)));
            offset_seen = int'(longint'(beat) - longint'(core.accept_cycle));
            check(issued < changed_at, $sformatf(
                  "space %0d, %s: leaf read issued at %0d, not before the change at %0d", s,
                  fence_text(f), int'(longint'(issued) - longint'(core.accept_cycle)),
                  int'(longint'(changed_at) - longint'(core.accept_cycle))));
            reached[s][offset_seen] = 1;
            old_offsets[s] = {old_offsets[s], $sformatf(" %0d", offset_seen)};
            new_leaf = a.rsp.status == ST_OK && a.rsp.ppn == next_frame;
            $display("fence_leaf_window: space %0d, %s, old leaf returned at %0d, ack at %0d, %s",
                     s, fence_text(f), offset_seen,
                     int'(longint'(core.ack_cycle) - longint'(core.accept_cycle)), $sformatf(
                     "walk answer %s at %0d after %0d RETRY",
                     a.dropped ? "dropped" : new_leaf ? "new leaf" : "old leaf",
                     int'(longint'(a.cycle) - longint'(core.accept_cycle)), a.retries));
            if (!a.dropped && a.cycle > core.ack_cycle)
              check(new_leaf, $sformatf(
                    "space %0d, %s, old leaf returned at %0d: walk answered after the ack", s,
                    fence_text(f), offset_seen));

            for (int k = 0; k < 2; k++) begin
              access(k, sp[s].ctx, vpn, load_u(), a);
              expect_ok(a, next_frame, SIZE_4K, $sformatf(
                        "space %0d, %s, old leaf returned at %0d", s, fence_text(f), offset_seen));
            end
            wait_idle();
            frame[s] = next_frame;
            held_rounds++;
          end
        end
      end
      st.mem_data_at_ar = 0;
      st.mem_dirty = 1;

      for (int s = 0; s < spaces; s++) begin
        for (int wanted = -4; wanted <= 4; wanted++)
          check(reached[s].exists(wanted), $sformatf(
                "space %0d: no old leaf returned %0d cycles from the fence", s, wanted));
        $display("fence_leaf_window: space %0d, old leaf returned at%s", s, old_offsets[s]);
      end
      $display("fence_leaf_window: %0d rounds, %0d with data at AR", rounds, held_rounds);
    endtask

    // Six walks of one set, started a cycle apart with equal memory latency,
    // answer in adjacent cycles: one page with one frame in six contexts,
    // one page with six frames, and six pages. Even rounds start from reset
    // and must then hit every page, odd rounds fill a set that is already
    // full, so that fills meet evictions.
    task test_same_set_burst();
      localparam int CONTEXTS = 6;
      localparam int ROUNDS = 8;
      localparam bit [VPN_W-1:0] SET = 52'h35;
      test_space_t sp[2][CONTEXTS];
      bit [VPN_W-1:0] vpn[2][3][ROUNDS][CONTEXTS];
      bit [PPN_W-1:0] frame[2][3][ROUNDS][CONTEXTS];
      bit [PPN_W-1:0] shared;
      bit [VPN_W-1:0] page;
      int families;
      int t[CONTEXTS];

      families = (hyp != 0) ? 2 : 1;
      for (int fam = 0; fam < families; fam++)
        for (int c = 0; c < CONTEXTS; c++)
          sp[fam][c] = new_space(fam == 1, AMODE_SV39, 14'(c + 1), 16'(c + 1));

      // kind 0 identical, kind 1 one page and six frames, kind 2 six pages
      for (int fam = 0; fam < families; fam++) begin
        for (int kind = 0; kind < 3; kind++) begin
          for (int r = 0; r < ROUNDS; r++) begin
            shared = builder.alloc_host();
            for (int c = 0; c < CONTEXTS; c++) begin
              page = ((52'h100 + VPN_W'(kind * 64 + r * 8 + (kind == 2 ? c : 0))) << SET_W) | SET;
              vpn[fam][kind][r][c] = page;
              if (kind == 0) begin
                if (sp[fam][c].nested) begin
                  builder.map(sp[fam][c].s1, page, PPN_W'(page), F_URWX);
                  builder.map(sp[fam][c].g, page, shared, F_G_ALL);
                end else begin
                  builder.map(sp[fam][c].s1, page, shared, F_URWX);
                end
                frame[fam][kind][r][c] = shared;
              end else begin
                frame[fam][kind][r][c] = space_map(sp[fam][c], page, page);
              end
            end
          end
        end
      end
      image.seal();
      mem_configure(50, 50, 0, 0);

      for (int fam = 0; fam < families; fam++) begin
        for (int r = 0; r < ROUNDS; r++) begin
          for (int kind = 0; kind < 3; kind++) begin
            if (r % 2 == 0) start_block();
            for (int c = 0; c < CONTEXTS; c++)
              t[c] = send(c % 2, sp[fam][c].ctx, vpn[fam][kind][r][c], load_u());
            wait_idle();
            for (int c = 0; c < CONTEXTS; c++)
              expect_ok(answer(c % 2, t[c]), frame[fam][kind][r][c], SIZE_4K, $sformatf(
                        "family %0d kind %0d round %0d context %0d", fam, kind, r, c));
            wait_cycles(40);
            for (int c = 0; c < CONTEXTS; c++) begin
              if (r % 2 == 0)
                expect_hit(1 - c % 2, sp[fam][c].ctx, vpn[fam][kind][r][c], frame[fam][kind][r][c],
                           SIZE_4K, $sformatf("family %0d kind %0d round %0d context %0d again", fam,
                                              kind, r, c));
              else
                access_expect(1 - c % 2, sp[fam][c].ctx, vpn[fam][kind][r][c],
                              frame[fam][kind][r][c]);
            end
          end
        end
      end
    endtask

    task access_expect(int port, vt_context_t ctx, bit [VPN_W-1:0] vpn, bit [PPN_W-1:0] ppn);
      vt_l1_answer_t a;
      access(port, ctx, vpn, load_u(), a);
      expect_ok(a, ppn, SIZE_4K, $sformatf("vpn %h in a full set", vpn));
    endtask

    // The longest address fence waits behind two main-array operations that
    // read in the two cycles before it, with the request ports idle until
    // the fence and busy from then on. A running sweep pass has two reads in
    // flight in one cycle of four, and the walk's fill of the fence's own
    // set joins them at some offsets. Neither read is visible at the ports,
    // so the walk ends at every phase of the pass and the fence follows its
    // last R beat at every offset. The acknowledge must reach 14 cycles and
    // never pass it.
    task test_fence_ack_worst();
      test_space_t retired;
      test_space_t walker;
      test_space_t warm;
      bit [VPN_W-1:0] page;
      bit [VPN_W-1:0] hot[4];
      int latency_count[int];
      int worst_cases;
      int first;
      int t;
      int tags[$];
      int latency;
      longint unsigned walk_time;
      longint unsigned accepted;
      longint unsigned sweeps;
      longint unsigned fence_at_cycle;
      string line;
      vt_fence_t f;
      vt_l1_answer_t a;

      retired = new_space(0, AMODE_SV39, 0, 16'd1);
      walker = new_space(0, AMODE_SV39, 0, 16'd2);
      warm = new_space(0, AMODE_SV39, 0, 16'd3);
      void'(space_map(retired, 52'h1_0000, 0));
      page = 52'h2_3456;
      void'(space_map(walker, page, 0));
      for (int k = 0; k < 4; k++) begin
        hot[k] = 52'h3_0000 + VPN_W'(k * 33);
        void'(space_map(warm, hot[k], 0));
      end
      image.seal();
      mem_configure(40, 40, 0, 0);
      worst_cases = 0;

      for (int lead = -1; lead < 4; lead++) begin
        for (int offset = -3; offset <= 10; offset++) begin
          if ((lead < 0) != (offset == -3)) continue;

          // fresh block, warm pages, then a sweep pass that retires one slot
          start_block();
          tags.delete();
          for (int k = 0; k < 4; k++) tags.push_back(send(k % 2, warm.ctx, hot[k], load_u()));
          tags.push_back(send(PORT_D, retired.ctx, 52'h1_0000, load_u()));
          wait_idle();
          wait_cycles(20);
          sweeps = st.events[EV_SWEEP];
          fence_now(space_fence(retired, 0, 0, 1));
          wait_cycles((lead < 0) ? 0 : lead);

          // the walk whose fill meets the fence, timed once on the first pass
          first = st.axi_log.size();
          t = send(PORT_D, walker.ctx, page, load_u());
          wait_accepted(PORT_D, t);
          accepted = l1[1].accepted_at[t];
          if (lead < 0) begin
            wait_done(PORT_D, t);
            walk_time = last_beat(first) - accepted;
            $display("fence_ack_worst: last R beat %0d cycles after acceptance", walk_time);
            check(st.events[EV_SWEEP] == sweeps, "the sweep pass ended before the walk did");
            continue;
          end

          // the fence and both ports from P on
          fence_at_cycle = accepted + walk_time + longint'(offset);
          wait_until(fence_at_cycle - 2);
          for (int k = 0; k < 16; k++) begin
            void'(send(PORT_I, warm.ctx, hot[k % 4], load_u()));
            void'(send(PORT_D, warm.ctx, hot[(k + 2) % 4], load_u()));
          end
          f = space_fence(walker, 1, page, 1);
          fence_now(f);
          check(core.present_cycle == fence_at_cycle && core.accept_cycle == fence_at_cycle,
                $sformatf("lead %0d offset %0d: fence presented in %0d and accepted in %0d, planned %0d",
                          lead, offset, core.present_cycle, core.accept_cycle, fence_at_cycle));
          check(st.events[EV_SWEEP] == sweeps, $sformatf(
                "lead %0d offset %0d: the sweep pass ended before the fence", lead, offset));
          latency = int'(core.ack_cycle - core.present_cycle);
          latency_count[latency]++;
          if (latency == 14) worst_cases++;
          $display("fence_ack_worst: walk %0d cycles after the sweep fence, fence %0d cycles after the last R beat: ack after %0d cycles",
                   lead, offset, latency);
          check(latency <= 14, $sformatf(
                "lead %0d offset %0d: address fence acknowledged after %0d cycles, past the 14 of the design's worst case",
                lead, offset, latency));
          wait_idle();
        end
      end
      line = "";
      foreach (latency_count[n]) line = {line, $sformatf(" %0d:%0d", n, latency_count[n])};
      $display("fence_ack_worst: ack after N cycles:%s", line);
      check(worst_cases != 0, "no address fence reached the 14-cycle worst case");
    endtask
