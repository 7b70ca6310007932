// RETRY answers of a fence against its acknowledge, included in vt_test

    // One fence form of fence_retry_ack. gvma selects hfence.gvma, and use_id
    // names the ASID (or the VMID for hfence.gvma).
    typedef struct {
      bit nested;
      bit gvma;
      bit use_addr;
      bit use_id;
      int rounds;
      int retried;
      int late;
      int worst_ack;
    } retry_form_t;

    localparam int RETRY_ACK_PAGES = 7;

    // Seven cold pages of one 1 GiB region, each in a 2 MiB block of its own
    function bit [VPN_W-1:0] retry_ack_page(int region, int k);
      return region_page(AMODE_SV39, region, (VPN_W'(k) << 9) | VPN_W'(3 * k + 1));
    endfunction

    function bit [VPN_W-1:0] retry_ack_gpn(int region, int k);
      return 52'h10_0000 + VPN_W'(region * 8 + k);
    endfunction

    // A load and a store of each page on alternate ports, six walks and a
    // queued miss, then the fence 0 to 40 cycles after the sixth root read,
    // while the walks wait for their root or level-1 reads. Every walk-lane
    // RETRY to a request exposed to the fence must come before its
    // acknowledge.
    task retry_ack_round(test_space_t sp, int region, inout retry_form_t form);
      bit [VPN_W-1:0] pages[RETRY_ACK_PAGES];
      vt_fence_t f;
      longint unsigned reads_before;
      longint unsigned start;
      longint unsigned presented;
      longint unsigned accepted;
      longint unsigned acked;
      int target;

      foreach (pages[k]) pages[k] = retry_ack_page(region, k);
      trace_ports(1);
      reads_before = st.ar_reads;
      foreach (pages[k]) begin
        void'(send(k % 2, sp.ctx, pages[k], load_u()));
        void'(send(1 - k % 2, sp.ctx, pages[k], store_u()));
      end
      start = st.cycle;
      while (st.ar_reads < reads_before + WALKS && st.cycle < start + 2000) #10;
      check(st.ar_reads >= reads_before + WALKS, $sformatf(
            "region %0d: only %0d reads issued for the seven misses", region,
            st.ar_reads - reads_before));
      wait_cycles($urandom_range(0, 40));

      target = $urandom_range(RETRY_ACK_PAGES - 1);
      if (form.gvma)
        f = make_fence(FT_HGVMA, form.use_addr, retry_ack_gpn(region, target), 0, 0, form.use_id,
                       sp.ctx.vmid);
      else f = space_fence(sp, form.use_addr, pages[target], form.use_id);
      fence_now(f);
      presented = core.present_cycle;
      accepted = core.accept_cycle;
      acked = core.ack_cycle;
      wait_idle();
      trace_ports(0);
      collect_attempts();

      if (int'(acked - presented) > form.worst_ack) form.worst_ack = int'(acked - presented);
      check(acked <= presented + 16, $sformatf(
            "%s presented in cycle %0d and acknowledged in cycle %0d", fence_text(f), presented,
            acked));

      // Every late RETRY is printed, beyond the usual cap on messages.
      foreach (attempts[n]) begin
        if (attempts[n].lane != LANE_WALK || attempts[n].status != ST_RETRY) continue;
        if (attempts[n].accepted > accepted + 2 || attempts[n].answered < accepted) continue;
        form.retried++;
        if (attempts[n].answered < acked) continue;
        form.late++;
        errors++;
        $display("ERROR test cycle %0d: %s accepted in cycle P=%0d (presented %0d), fence_ack in %0d (%s): walk-lane RETRY in cycle %0d (%s) to port %0d id %0d vpn %h accepted in cycle %0d (%s)",
                 st.cycle, fence_text(f), accepted, presented, acked, cycle_from(acked, accepted),
                 attempts[n].answered, cycle_from(attempts[n].answered, accepted),
                 attempts[n].port, attempts[n].id, attempts[n].vpn, attempts[n].accepted,
                 cycle_from(attempts[n].accepted, accepted));
      end
    endtask

    // Fences while six cold walks and a queued miss of one context wait for
    // their reads, with the memory latency at 20 to 80 cycles. No more than
    // two contexts take slots, so every RETRY comes from the fence.
    task test_fence_retry_ack();
      test_space_t spaces[2];
      retry_form_t forms[$];
      retry_form_t form;
      int next_region[2];
      int space;
      string name;

      spaces[0] = new_space(0, AMODE_SV39, 0, 16'd11);
      if (hyp != 0) spaces[1] = new_space(1, AMODE_SV39, 14'd4, 16'd11);

      // sfence.vma, then hfence.vvma and hfence.gvma of the nested space
      form = '{default: 0};
      form.use_addr = 1;
      form.use_id = 1;
      form.rounds = 40;
      forms.push_back(form);
      form.rounds = 8;
      form.use_id = 0;
      forms.push_back(form);
      form.use_addr = 0;
      forms.push_back(form);
      form.use_id = 1;
      forms.push_back(form);
      if (hyp != 0) begin
        form.nested = 1;
        for (int k = 0; k < 4; k++) begin
          form.use_addr = k[0];
          form.use_id = k[1];
          forms.push_back(form);
        end
        form.gvma = 1;
        form.rounds = 6;
        for (int k = 0; k < 4; k++) begin
          form.use_addr = k[0];
          form.use_id = k[1];
          forms.push_back(form);
        end
      end

      // every round has a 1 GiB region of its own in its space
      next_region = '{1, 1};
      foreach (forms[m]) begin
        space = forms[m].nested;
        for (int r = 0; r < forms[m].rounds; r++) begin
          for (int k = 0; k < RETRY_ACK_PAGES; k++)
            void'(space_map(spaces[space], retry_ack_page(next_region[space], k),
                            retry_ack_gpn(next_region[space], k)));
          next_region[space]++;
        end
      end
      image.seal();
      mem_configure(20, 80, 0, 0);
      st.busy_hint = 1;
      start_block();

      next_region = '{1, 1};
      foreach (forms[m]) begin
        space = forms[m].nested;
        for (int r = 0; r < forms[m].rounds; r++) begin
          retry_ack_round(spaces[space], next_region[space], forms[m]);
          next_region[space]++;
        end
      end

      foreach (forms[m]) begin
        name = forms[m].gvma ? "hfence.gvma" : forms[m].nested ? "hfence.vvma" : "sfence.vma";
        name = {name, forms[m].use_addr ? " with an address" : " without an address"};
        if (forms[m].gvma) name = {name, forms[m].use_id ? ", one VMID" : ", every VMID"};
        else name = {name, forms[m].use_id ? ", one ASID" : ", every ASID"};
        $display("fence_retry_ack: %s, %0d rounds: %0d RETRY answers to exposed requests, %0d at or after fence_ack, slowest ack %0d cycles after presentation",
                 name, forms[m].rounds, forms[m].retried, forms[m].late, forms[m].worst_ack);
        check(forms[m].retried != 0, $sformatf(
              "%s: no walk-lane RETRY in %0d rounds, so nothing was checked", name,
              forms[m].rounds));
      end
    endtask
