// Shared test helpers, included in vt_test

    // PTE flag sets
    localparam bit [7:0] F_UR = FLAG_V | FLAG_R | FLAG_U | FLAG_A;
    localparam bit [7:0] F_URW = FLAG_V | FLAG_R | FLAG_W | FLAG_U | FLAG_A | FLAG_D;
    localparam bit [7:0] F_URWX = F_URW | FLAG_X;
    localparam bit [7:0] F_URX = F_UR | FLAG_X;
    localparam bit [7:0] F_UX = FLAG_V | FLAG_X | FLAG_U | FLAG_A;
    localparam bit [7:0] F_SRW = FLAG_V | FLAG_R | FLAG_W | FLAG_A | FLAG_D;
    localparam bit [7:0] F_SRWX = F_SRW | FLAG_X;
    localparam bit [7:0] F_G_ALL = F_URWX;
    localparam bit [7:0] F_G_R = F_UR;
    localparam bit [7:0] F_PTR = FLAG_V;

    localparam int PORT_I = 0;
    localparam int PORT_D = 1;

    // page counts of the leaf sizes
    localparam longint unsigned PAGES_2M = 64'd512;
    localparam longint unsigned PAGES_1G = 64'd1 << 18;
    localparam longint unsigned PAGES_512G = 64'd1 << 27;

    int next_tag = 0;

    function vt_attr_t load_u();
      return make_attr(ACC_LOAD, 0);
    endfunction

    function vt_attr_t store_u();
      return make_attr(ACC_STORE, 0);
    endfunction

    function vt_attr_t fetch_u();
      return make_attr(ACC_FETCH, 0);
    endfunction

    function longint unsigned pages_of(int size);
      case (size)
        PG_2M: return PAGES_2M;
        PG_1G: return PAGES_1G;
        PG_512G: return PAGES_512G;
        default: return 64'd1;
      endcase
    endfunction

    // requests
    function int send(int port, vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr);
      int tag;
      tag = next_tag++;
      if (port == PORT_I) l1[0].push(make_req(ctx, vpn, attr), tag);
      else l1[1].push(make_req(ctx, vpn, attr), tag);
      return tag;
    endfunction

    function vt_l1_answer_t answer(int port, int tag);
      return (port == PORT_I) ? l1[0].answer_of(tag) : l1[1].answer_of(tag);
    endfunction

    function bit both_idle();
      return l1[0].idle() && l1[1].idle();
    endfunction

    task wait_cycles(int unsigned n);
      repeat (n) #10;
    endtask

    task wait_idle();
      while (!both_idle()) #10;
    endtask

    task wait_done(int port, int tag);
      while (!answer(port, tag).done) #10;
    endtask

    task wait_accepted(int port, int tag);
      while (!((port == PORT_I) ? l1[0].is_accepted(tag) : l1[1].is_accepted(tag)))
        #10;
    endtask

    // one request, waited for
    task access(int port, vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr,
                          output vt_l1_answer_t result);
      int tag;
      tag = send(port, ctx, vpn, attr);
      wait_done(port, tag);
      result = answer(port, tag);
    endtask

    // hand-written expectations
    function void expect_ok(vt_l1_answer_t a, bit [PPN_W-1:0] ppn, bit [SIZE_W-1:0] size,
                            string what);
      if (a.dropped) return;
      check(a.rsp.status == ST_OK && a.rsp.ppn == ppn && a.rsp.size == size,
            $sformatf("%s: got %s, expected OK ppn=%h size=%0d", what, rsp_text(a.rsp), ppn, size));
    endfunction

    function void expect_status(vt_l1_answer_t a, bit [ST_W-1:0] status, string what);
      if (a.dropped) return;
      check(a.rsp.status == status,
            $sformatf("%s: got %s, expected %s", what, rsp_text(a.rsp), status_name(status)));
    endfunction

    function void expect_gpf(vt_l1_answer_t a, bit [GPA_W-1:0] gpa, bit implicit, string what);
      if (a.dropped) return;
      check(a.rsp.status == ST_GPF && a.rsp.gpa == gpa && a.rsp.implicit == implicit,
            $sformatf("%s: got %s, expected GPF gpa=%h implicit=%0d", what, rsp_text(a.rsp), gpa,
                      implicit));
    endfunction

    function void expect_lane(vt_l1_answer_t a, int lane, string what);
      if (a.dropped) return;
      check(a.lane == lane, $sformatf("%s: answered on the %s lane", what,
                                      a.lane == LANE_HIT ? "hit" : "walk"));
    endfunction

    // block control
    task start_block();
      reset_block(4);
      while (!st.ready_seen) #10;
    endtask

    // Reset the block for some cycles and return once rst_n is high again
    task reset_block(int unsigned cycles);
      int unsigned done;
      done = core.resets_done;
      core.reset_cycles = cycles;
      while (core.resets_done == done) #10;
    endtask

    task fence_now(vt_fence_t f);
      int unsigned done;
      done = core.completed;
      core.requests.push_back(f);
      while (core.completed == done) #10;
    endtask

    function void mem_configure(int unsigned lat_min, int unsigned lat_max, int unsigned stall_pct,
                                int unsigned gap_pct);
      st.mem_lat_min = lat_min;
      st.mem_lat_max = lat_max;
      st.mem_stall_pct = stall_pct;
      st.mem_gap_pct = gap_pct;
      st.mem_dirty = 1;
    endfunction

    function void mem_error_rate(int unsigned per_mille, bit [1:0] kind);
      st.mem_error_per_mille = per_mille;
      st.mem_error_kind = kind;
      st.mem_dirty = 1;
    endfunction

    // R beats of the reads of one PTE, as place_beat of the memory model
    function void mem_place_beat(bit [PA_W-1:0] addr, longint unsigned beat,
                                 longint unsigned ar_by = '1, bit once = 0);
      st.mem_beats[addr] = '{beat: beat, ar_by: ar_by, once: once};
    endfunction

    // Address fences of each kind. A G-stage change needs hfence.gvma of the
    // guest-physical page.
    function vt_fence_t fence_for(vt_context_t ctx, bit [VPN_W-1:0] page, bit g_stage,
                                            int form);
      bit use_addr;
      bit use_id;
      use_addr = form[0];
      use_id = form[1];
      if (g_stage)
        return make_fence(FT_HGVMA, use_addr, page, 0, 0, use_id, ctx.vmid);
      if (hyp != 0 && ctx.v)
        return make_fence(FT_HVVMA, use_addr, page, use_id, ctx.asid, 1, ctx.vmid);
      return make_fence(FT_SFENCE, use_addr, page, use_id, ctx.asid);
    endfunction

    // leaf PTE host addresses, for counting walks from AXI traffic
    function void note_leaf(vt_table_t t, bit [VPN_W-1:0] vpn, int level);
      bit [63:0] addr;
      addr = builder.pte_addr(t, vpn, level);
      if (addr != '1) st.leaf_pte[builder.table_host(t, addr)>>3] = 1;
    endfunction

    // drain at the end of a test
    task finish();
      wait_idle();
      wait_cycles(50);
      if (board.outstanding() != 0)
        fail($sformatf("%0d requests still outstanding at the end", board.outstanding()));
    endtask

    task run_test(string name);
      case (name)
        "smoke": test_smoke();
        "walk_v0": test_walk_v0();
        "walk_nested": test_walk_nested();
        "walk_single": test_walk_single();
        "walk_overhead": test_walk_overhead();
        "walk_overhead_six": test_walk_overhead_six();
        "walk_overhead_stream": test_walk_overhead_stream();
        "walk_overhead_stream_fence": test_walk_overhead_stream_fence();
        "walk_overhead_stream_stall": test_walk_overhead_stream_stall();
        "global_pointer": test_global_pointer();
        "walk_finish_race": test_walk_finish_race();
        "super_fill_pair": test_super_fill_pair();
        "splinter_fence": test_splinter_fence();
        "identity": test_identity();
        "fault_struct": test_fault_struct();
        "fault_perm": test_fault_perm();
        "fault_gperm": test_fault_gperm();
        "fault_implicit": test_fault_implicit();
        "fault_axi": test_fault_axi();
        "fault_range": test_fault_range();
        "merge_access": test_merge_access();
        "ctx_alias": test_ctx_alias();
        "super_mix": test_super_mix();
        "slot_exhaust": test_slot_exhaust();
        "fence_forms": test_fence_forms();
        "ctx_switch": test_ctx_switch();
        "gstore_shared": test_gstore_shared();
        "ar_backpressure": test_ar_backpressure();
        "axi_errors": test_axi_errors();
        "reset_traffic": test_reset_traffic();
        "reset_zero_traffic": test_reset_zero_traffic();
        "hit_latency": test_hit_latency();
        "dedup_workload": test_dedup_workload();
        "random": test_random();
        "rev_evict_walk": test_rev_evict_walk();
        "rev_no_live": test_rev_no_live();
        "rev_gvma_reserved": test_rev_gvma_reserved();
        "rev_noncanon": test_rev_noncanon();
        "rev_tag_bare": test_rev_tag_bare();
        "rev_super_replace": test_rev_super_replace();
        "afence_exact": test_afence_exact();
        "afence_splinter": test_afence_splinter();
        "fence_global_tag": test_fence_global_tag();
        "fence_walks_random": test_fence_walks_random();
        "alias_concurrent": test_alias_concurrent();
        "super_4k_concurrent": test_super_4k_concurrent();
        "retire_walk_in_flight": test_retire_walk_in_flight();
        "fence_around_miss": test_fence_around_miss();
        "fill_same_set": test_fill_same_set();
        "global_bare_context": test_global_bare_context();
        "miss_around_finish": test_miss_around_finish();
        "superpage_back_to_back": test_superpage_back_to_back();
        "slot_exhaustion": test_slot_exhaustion();
        "hit_latency_busy": test_hit_latency_busy();
        "wcache_return": test_wcache_return();
        "wcache_gvma": test_wcache_gvma();
        "wcache_nonleaf": test_wcache_nonleaf();
        "evict_walk_in_flight": test_evict_walk_in_flight();
        "mc_evict_reuse": test_mc_evict_reuse();
        "mc_no_slot": test_mc_no_slot();
        "mc_gvma_sweep_end": test_mc_gvma_sweep_end();
        "mc_gtlb_flush": test_mc_gtlb_flush();
        "mc_fence_storm": test_mc_fence_storm();
        "mc_busy_fence": test_mc_busy_fence();
        "mc_fill_hold": test_mc_fill_hold();
        "retire_ahead": test_retire_ahead();
        "hit_event_count": test_hit_event_count();
        "fence_storm_sv39": test_fence_storm_sv39();
        "fence_storm_sv48": test_fence_storm_sv48();
        "afence_hit_walk": test_afence_hit_walk();
        "afence_terapage": test_afence_terapage();
        "afence_gigapage": test_afence_gigapage();
        "afence_spare_walk": test_afence_spare_walk();
        "afence_gonly": test_afence_gonly();
        "afence_free_race": test_afence_free_race();
        "afence_nlc_start": test_afence_nlc_start();
        "afence_piece_written": test_afence_piece_written();
        "afence_global_new_slot": test_afence_global_new_slot();
        "fence_global_new_slot": test_fence_global_new_slot();
        "afence_split_window": test_afence_split_window();
        "afence_split_twice": test_afence_split_twice();
        "afence_flag_reuse": test_afence_flag_reuse();
        "random_fastmem": test_random_fastmem();
        "super_slot_mix": test_super_slot_mix();
        "reset_in_fence": test_reset_in_fence();
        "slot_reserve_lru": test_slot_reserve_lru();
        "fence_leaf_window": test_fence_leaf_window();
        "same_set_burst": test_same_set_burst();
        "super_array_full": test_super_array_full();
        "wcache_capacity": test_wcache_capacity();
        "fence_ack_worst": test_fence_ack_worst();
        "walk_wait_cancel": test_walk_wait_cancel();
        "walk_wait_cancel_stall": test_walk_wait_cancel_stall();
        "walk_wait_sweep_end": test_walk_wait_sweep_end();
        "walk_again_early_free": test_walk_again_early_free();
        "gvma_gleaf_window": test_gvma_gleaf_window();
        "fence_retry_ack": test_fence_retry_ack();
        "fence_mark_walk_answer": test_fence_mark_walk_answer();
        "walk_first_request": test_walk_first_request();
        "fence_held_back": test_fence_held_back();
        "fence_ack_busy_lane": test_fence_ack_busy_lane();
        "tag_ctx_isolation": test_tag_ctx_isolation();
        "fence_mark_stream": test_fence_mark_stream();
        "walk_answer_run": test_walk_answer_run();
        "walk_answer_block": test_walk_answer_block();
        "walk_answer_mix": test_walk_answer_mix();
        "walk_answer_retry": test_walk_answer_retry();
        "walk_answer_spare": test_walk_answer_spare();
        "fence_self_level": test_fence_self_level();
        "walk_answer_queue_late": test_walk_answer_queue_late();
        "walk_answer_kill_finish": test_walk_answer_kill_finish();
        "walk_drop_entry": test_walk_drop_entry();
        default: begin
          fail($sformatf("unknown test %s", name));
        end
      endcase
    endtask
