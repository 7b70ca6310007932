// G-stage leaf changes around hfence.gvma, included in vt_test

    // R beat cycle of the first read of addr since a log position, or 0
    function longint unsigned beat_of_read(int first, bit [PA_W-1:0] addr);
      for (int k = first; k < st.axi_log.size(); k++)
        if (st.axi_log[k].addr[PA_W-1:3] == addr[PA_W-1:3]) return st.axi_log[k].r_cycle;
      return 0;
    endfunction

    // AR cycle of the same read
    function longint unsigned issue_of_read(int first, bit [PA_W-1:0] addr);
      for (int k = first; k < st.axi_log.size(); k++)
        if (st.axi_log[k].addr[PA_W-1:3] == addr[PA_W-1:3]) return st.axi_log[k].ar_cycle;
      return 0;
    endfunction

    // A G-stage leaf read that returns around an hfence.gvma of its page.
    // By default the memory model reads the image at the R beat, so only a
    // read that returns before the change carries the old leaf. We change the
    // leaf 2 cycles before the fence is presented to put that boundary inside
    // the window. The second phase takes read data at the AR handshake, so
    // the old leaf comes back wherever the read lands.
    task test_gvma_gleaf_window();
      localparam bit [VMID_W-1:0] VMID = 14'd5;
      localparam int FORMS = 4;
      test_space_t sp[2];
      bit [VPN_W-1:0] pages[2];
      bit [VPN_W-1:0] gpn;
      bit [PPN_W-1:0] frame;
      bit [PPN_W-1:0] next_frame;
      bit [PA_W-1:0] leaf;
      bit reached[2][FORMS][int];
      string old_offsets[FORMS];
      longint unsigned leaf_latency;
      longint unsigned accepted;
      longint unsigned present;
      longint unsigned beat;
      longint unsigned ack;
      longint unsigned changed_at;
      longint unsigned issued;
      int first;
      int offset;
      int rounds;
      int t;
      bit remap;
      bit new_leaf;
      vt_fence_t f;
      vt_l1_answer_t a;
      string what;
      string walk_answer;

      if (hyp == 0) begin
        fail("gvma_gleaf_window needs the HYP build");
        return;
      end

      // two address spaces of one VMID over one G-stage table
      sp[0] = new_space(1, AMODE_SV39, VMID, 16'd1);
      sp[1] = new_space(1, AMODE_SV39, VMID, 16'd2, sp[0].g);
      pages[0] = 52'h2_3456;
      pages[1] = 52'h2_3457;
      gpn = 52'h5000;
      frame = builder.alloc_host();
      builder.map(sp[0].g, gpn, frame, F_G_ALL);
      for (int s = 0; s < 2; s++)
        for (int p = 0; p < 2; p++) builder.map(sp[s].s1, pages[p], PPN_W'(gpn), F_URWX);
      leaf = pte_host(sp[0].g, gpn, 0);
      image.seal();
      mem_configure(40, 40, 0, 0);

      // G leaf read time on a cold walk
      start_block();
      t = send(PORT_D, sp[0].ctx, pages[0], store_u());
      wait_done(PORT_D, t);
      beat = beat_of_read(0, leaf);
      check(beat != 0, "the cold walk read no G-stage leaf");
      leaf_latency = beat - l1[1].accepted_at[t];

      rounds = 0;
      for (int phase = 0; phase < 2; phase++) begin
        st.mem_data_at_ar = phase == 1;
        st.mem_dirty = 1;

        for (int form = 0; form < FORMS; form++) begin
          for (int kind = 0; kind < 2; kind++) begin
            for (int target = -5; target <= 5; target++) begin
              remap = kind == 0;
              f = make_fence(FT_HGVMA, form[0], gpn, 0, 0, form[1], VMID);
              start_block();
              first = st.axi_log.size();
              t = send(PORT_D, sp[0].ctx, pages[0], store_u());
              wait_accepted(PORT_D, t);
              accepted = l1[1].accepted_at[t];
              present = accepted + leaf_latency - longint'(target);

              // the leaf changes, then the fence goes out
              wait_until(present - 2);
              next_frame = frame;
              if (remap) begin
                next_frame = builder.alloc_host();
                builder.map(sp[0].g, gpn, next_frame, F_G_ALL);
              end else begin
                builder.protect(sp[0].g, gpn, F_G_R);
              end
              changed_at = st.cycle;
              fence_now(f);
              ack = core.ack_cycle;

              wait_done(PORT_D, t);
              a = answer(PORT_D, t);
              new_leaf = a.rsp.status == (remap ? ST_OK : ST_GPF) &&
                  (!remap || a.rsp.ppn == next_frame);
              if (a.dropped) walk_answer = "dropped";
              else if (new_leaf) walk_answer = "new leaf";
              else walk_answer = "old leaf";
              walk_answer = $sformatf("%s at %0d after %0d RETRY", walk_answer,
                                      int'(longint'(a.cycle) - longint'(core.accept_cycle)),
                                      a.retries);
              beat = beat_of_read(first, leaf);
              check(beat != 0, $sformatf("%s: the walk read no G-stage leaf", fence_text(f)));
              offset = int'(longint'(beat) - longint'(core.accept_cycle));
              reached[phase][form][offset] = 1;
              what = $sformatf("%s, %s, G leaf read at %0d", fence_text(f),
                               remap ? "new frame" : "write taken away", offset);
              $display("gvma_gleaf_window: %s%s, ack at %0d, walk answer %s", what,
                       phase == 1 ? ", data at AR" : "",
                       int'(longint'(ack) - longint'(core.accept_cycle)), walk_answer);

              // old leaf in flight across the fence
              if (phase == 1) begin
                issued = issue_of_read(first, leaf);
                check(issued < changed_at, $sformatf(
                      "%s: G leaf read issued at %0d, not before the change at %0d", what,
                      int'(longint'(issued) - longint'(core.accept_cycle)),
                      int'(longint'(changed_at) - longint'(core.accept_cycle))));
                old_offsets[form] = {old_offsets[form], $sformatf(" %0d", offset)};
                if (!a.dropped && a.cycle > ack)
                  check(new_leaf, $sformatf(
                        "%s, data at AR: walk answered %s, after the ack", what, walk_answer));
              end

              // both spaces, the page and its alias
              for (int s = 0; s < 2; s++) begin
                for (int p = 0; p < 2; p++) begin
                  access(PORT_D, sp[s].ctx, pages[p], store_u(), a);
                  if (remap)
                    expect_ok(a, next_frame, SIZE_4K,
                              $sformatf("%s, space %0d page %0d", what, s, p));
                  else
                    expect_gpf(a, {gpn, 12'd0}, 0, $sformatf("%s, space %0d page %0d", what, s, p));
                end
              end
              wait_idle();

              // Write permission comes back with the next reset, which leaves
              // nothing cached that could hold the read-only leaf.
              if (!remap) builder.protect(sp[0].g, gpn, F_G_ALL);
              frame = next_frame;
              rounds++;
            end
          end
        end
      end
      st.mem_data_at_ar = 0;
      st.mem_dirty = 1;

      for (int phase = 0; phase < 2; phase++)
        for (int form = 0; form < FORMS; form++)
          for (int wanted = -4; wanted <= 4; wanted++)
            check(reached[phase][form].exists(wanted), $sformatf(
                  "phase %0d form %0d: no G leaf read returned %0d cycles from the fence", phase,
                  form, wanted));
      for (int form = 0; form < FORMS; form++)
        $display("gvma_gleaf_window: form %0d, old G leaf returned at%s", form, old_offsets[form]);
      $display("gvma_gleaf_window: %0d rounds", rounds);
    endtask
