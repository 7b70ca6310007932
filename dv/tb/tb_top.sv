// Veldt-TLB top-level testbench

module tb_top
  import vt_model_pkg::*;
  import vt_tb_pkg::*;
  import vt_test_pkg::*;
  import vt_corner_pkg::*;
#(
    parameter int DEDUP = 1,
    parameter int HYP   = 1
);

  localparam int EVENTS = EV_N;
  localparam longint unsigned INIT_CYCLES = SETS;

  // clock and cycle count
  logic clk = 1'b0;
  longint unsigned cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // request ports
  logic ireq_valid;
  logic ireq_ready;
  logic [ID_W-1:0] ireq_id;
  vt_l1_req_t ireq;
  logic dreq_valid;
  logic dreq_ready;
  logic [ID_W-1:0] dreq_id;
  vt_l1_req_t dreq;

  // response lanes
  logic irsp_hit_valid;
  logic [ID_W-1:0] irsp_hit_id;
  vt_rsp_t irsp_hit;
  logic irsp_walk_valid;
  logic [ID_W-1:0] irsp_walk_id;
  vt_rsp_t irsp_walk;
  logic drsp_hit_valid;
  logic [ID_W-1:0] drsp_hit_id;
  vt_rsp_t drsp_hit;
  logic drsp_walk_valid;
  logic [ID_W-1:0] drsp_walk_id;
  vt_rsp_t drsp_walk;

  // AXI
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [PA_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [2:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  // fence and reset
  logic rst_n;
  logic fence_valid;
  vt_fence_t fence;
  logic fence_ready;
  logic fence_ack;
  logic [EVENTS-1:0] perf_event;

  // block
  vt_tlb #(
      .DEDUP(DEDUP),
      .HYP  (HYP)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ireq_valid(ireq_valid),
      .ireq_id(ireq_id),
      .ireq_vpn(ireq.vpn),
      .ireq_acc(ireq.attr.acc),
      .ireq_hlvx(ireq.attr.hlvx),
      .ireq_priv(ireq.attr.priv),
      .ireq_sum(ireq.attr.sum),
      .ireq_mxr(ireq.attr.mxr),
      .ireq_vmxr(ireq.attr.vmxr),
      .ireq_v(ireq.ctx.v),
      .ireq_vmid(ireq.ctx.vmid),
      .ireq_asid(ireq.ctx.asid),
      .ireq_s1_mode(ireq.ctx.s1_mode),
      .ireq_s1_ppn(ireq.ctx.s1_ppn),
      .ireq_s2_mode(ireq.ctx.s2_mode),
      .ireq_s2_ppn(ireq.ctx.s2_ppn),
      .dreq_valid(dreq_valid),
      .dreq_id(dreq_id),
      .dreq_vpn(dreq.vpn),
      .dreq_acc(dreq.attr.acc),
      .dreq_hlvx(dreq.attr.hlvx),
      .dreq_priv(dreq.attr.priv),
      .dreq_sum(dreq.attr.sum),
      .dreq_mxr(dreq.attr.mxr),
      .dreq_vmxr(dreq.attr.vmxr),
      .dreq_v(dreq.ctx.v),
      .dreq_vmid(dreq.ctx.vmid),
      .dreq_asid(dreq.ctx.asid),
      .dreq_s1_mode(dreq.ctx.s1_mode),
      .dreq_s1_ppn(dreq.ctx.s1_ppn),
      .dreq_s2_mode(dreq.ctx.s2_mode),
      .dreq_s2_ppn(dreq.ctx.s2_ppn),
      .m_axi_arready(m_axi_arready),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .fence_valid(fence_valid),
      .fence_type(fence.kind),
      .fence_addr_valid(fence.addr_valid),
      .fence_addr(fence.addr),
      .fence_asid_valid(fence.asid_valid),
      .fence_asid(fence.asid),
      .fence_vmid_valid(fence.vmid_valid),
      .fence_vmid(fence.vmid),
      .ireq_ready(ireq_ready),
      .dreq_ready(dreq_ready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rready(m_axi_rready),
      .irsp_hit_valid(irsp_hit_valid),
      .irsp_hit_id(irsp_hit_id),
      .irsp_hit_status(irsp_hit.status),
      .irsp_hit_ppn(irsp_hit.ppn),
      .irsp_hit_size(irsp_hit.size),
      .irsp_hit_s1_perm(irsp_hit.s1_perm),
      .irsp_hit_s2_perm(irsp_hit.s2_perm),
      .irsp_hit_stages(irsp_hit.stages),
      .irsp_hit_gpa(irsp_hit.gpa),
      .irsp_hit_implicit(irsp_hit.implicit),
      .irsp_walk_valid(irsp_walk_valid),
      .irsp_walk_id(irsp_walk_id),
      .irsp_walk_status(irsp_walk.status),
      .irsp_walk_ppn(irsp_walk.ppn),
      .irsp_walk_size(irsp_walk.size),
      .irsp_walk_s1_perm(irsp_walk.s1_perm),
      .irsp_walk_s2_perm(irsp_walk.s2_perm),
      .irsp_walk_stages(irsp_walk.stages),
      .irsp_walk_gpa(irsp_walk.gpa),
      .irsp_walk_implicit(irsp_walk.implicit),
      .drsp_hit_valid(drsp_hit_valid),
      .drsp_hit_id(drsp_hit_id),
      .drsp_hit_status(drsp_hit.status),
      .drsp_hit_ppn(drsp_hit.ppn),
      .drsp_hit_size(drsp_hit.size),
      .drsp_hit_s1_perm(drsp_hit.s1_perm),
      .drsp_hit_s2_perm(drsp_hit.s2_perm),
      .drsp_hit_stages(drsp_hit.stages),
      .drsp_hit_gpa(drsp_hit.gpa),
      .drsp_hit_implicit(drsp_hit.implicit),
      .drsp_walk_valid(drsp_walk_valid),
      .drsp_walk_id(drsp_walk_id),
      .drsp_walk_status(drsp_walk.status),
      .drsp_walk_ppn(drsp_walk.ppn),
      .drsp_walk_size(drsp_walk.size),
      .drsp_walk_s1_perm(drsp_walk.s1_perm),
      .drsp_walk_s2_perm(drsp_walk.s2_perm),
      .drsp_walk_stages(drsp_walk.stages),
      .drsp_walk_gpa(drsp_walk.gpa),
      .drsp_walk_implicit(drsp_walk.implicit),
      .fence_ready(fence_ready),
      .fence_ack(fence_ack),
      .perf_event(perf_event)
  );

  // memory
  vt_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid({{(3 - AXI_ID_W) {1'b0}}, m_axi_arid}),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // L1 TLBs and core
  logic init_done;
  logic quiet;

  vt_l1_model #(
      .PORT(0)
  ) u_l1i (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .init_done(init_done),
      .quiet(quiet),
      .other_valid(dreq_valid),
      .req_valid(ireq_valid),
      .req_id(ireq_id),
      .req(ireq),
      .req_ready(ireq_ready),
      .hit_valid(irsp_hit_valid),
      .hit_id(irsp_hit_id),
      .hit_rsp(irsp_hit),
      .walk_valid(irsp_walk_valid),
      .walk_id(irsp_walk_id),
      .walk_rsp(irsp_walk)
  );

  vt_l1_model #(
      .PORT(1)
  ) u_l1d (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .init_done(init_done),
      .quiet(quiet),
      .other_valid(ireq_valid),
      .req_valid(dreq_valid),
      .req_id(dreq_id),
      .req(dreq),
      .req_ready(dreq_ready),
      .hit_valid(drsp_hit_valid),
      .hit_id(drsp_hit_id),
      .hit_rsp(drsp_hit),
      .walk_valid(drsp_walk_valid),
      .walk_id(drsp_walk_id),
      .walk_rsp(drsp_walk)
  );

  vt_core_model u_core (
      .clk(clk),
      .cycle(cycle),
      .init_done(init_done),
      .rst_n(rst_n),
      .fence_valid(fence_valid),
      .fence(fence),
      .fence_ready(fence_ready),
      .fence_ack(fence_ack)
  );

  // reference model, shared state and the test
  vt_image image;
  vt_pt_builder builder;
  vt_ref_model model;
  vt_scoreboard board;
  vt_tb_state st;
  vt_test test;
  vt_corner_monitor corners;

  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;
  int unsigned tb_errors;
  vt_names_t claimed;

  initial st = new();

  function void fail(string text);
    tb_errors++;
    if (tb_errors <= 20) $display("ERROR tb cycle %0d: %s", cycle, text);
  endfunction

  function void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  // counters and memory knobs
  longint unsigned last_activity;
  longint unsigned last_fence;
  int unsigned axi_logged;
  bit fence_since_reset;

  always @(negedge clk) begin
    st.cycle = cycle;
    st.rst_n = rst_n;
    if (st.mem_dirty) begin
      u_mem.configure(st.mem_lat_min, st.mem_lat_max, st.mem_stall_pct, st.mem_gap_pct);
      u_mem.set_error_rate(st.mem_error_per_mille, st.mem_error_kind);
      u_mem.set_data_at_ar(st.mem_data_at_ar);
      st.mem_dirty = 0;
    end
    foreach (st.mem_beats[addr])
      u_mem.place_beat(addr, st.mem_beats[addr].beat, st.mem_beats[addr].ar_by,
                       st.mem_beats[addr].once);
    st.mem_beats.delete();
    st.mem_cycle = u_mem.cycle;
    st.mem_outstanding = u_mem.outstanding();
    st.mem_reads = u_mem.reads;
    st.mem_errors_sent = u_mem.errors_sent;
    st.mem_max_outstanding = u_mem.max_outstanding;
    while (axi_logged < u_mem.log.size()) begin
      st.axi_log.push_back(u_mem.log[axi_logged]);
      axi_logged++;
    end
    if (rst_n) begin
      for (int i = 0; i < EVENTS; i++) if (perf_event[i]) st.events[i]++;
      if (st.ar_trace && m_axi_arvalid && !m_axi_arready) st.ar_stalled[cycle] = 1;
      if (st.ar_trace && ireq_valid && !ireq_ready) st.ireq_stalled[cycle] = 1;
      if (st.ar_trace && dreq_valid && !dreq_ready) st.dreq_stalled[cycle] = 1;
      if (m_axi_rvalid && m_axi_rready) begin
        st.beat_cycle = cycle;
        st.beat_addr = st.ar_addr_of[int'(m_axi_rid)];
      end
      if (m_axi_arvalid && m_axi_arready) begin
        st.ar_addr_of[int'(m_axi_arid)] = m_axi_araddr;
        st.ar_reads++;
        if (st.leaf_pte.exists(m_axi_araddr[PA_W-1:3])) st.leaf_reads++;
      end
      if (ireq_valid || dreq_valid) st.presented_cycles++;
      if ((ireq_valid && ireq_ready) || (dreq_valid && dreq_ready)) st.accepted_cycles++;
      if (m_axi_rvalid || irsp_walk_valid || drsp_walk_valid) last_activity = cycle;
      if (fence_valid || fence_ack) begin
        last_activity = cycle;
        last_fence = cycle;
        fence_since_reset = 1;
      end
    end
  end

  // corner cases seen at the ports
  always @(negedge clk) begin
    if (corners != null) begin
      corners.begin_cycle(cycle, rst_n, perf_event, ireq_valid || dreq_valid, fence_valid,
                          fence_valid || corners.fence_open);
      if (rst_n) begin
        if (irsp_hit_valid) corners.answer(0, LANE_HIT, irsp_hit_id, irsp_hit);
        if (irsp_walk_valid) corners.answer(0, LANE_WALK, irsp_walk_id, irsp_walk);
        if (drsp_hit_valid) corners.answer(1, LANE_HIT, drsp_hit_id, drsp_hit);
        if (drsp_walk_valid) corners.answer(1, LANE_WALK, drsp_walk_id, drsp_walk);
        if (m_axi_rvalid && m_axi_rready) corners.beat(m_axi_rid[AXI_ID_W-1:0]);
        if (m_axi_arvalid && m_axi_arready) corners.ar(m_axi_arid, m_axi_araddr);
        if (ireq_valid && ireq_ready) corners.accept(0, ireq_id, ireq);
        if (dreq_valid && dreq_ready) corners.accept(1, dreq_id, dreq);
        if (fence_valid && fence_ready) corners.fence_accept(fence);
        corners.ready_seen(ireq_ready || dreq_ready, (ireq_valid && ireq_ready) ||
                           (dreq_valid && dreq_ready), fence_ready, fence_valid && fence_ready);
        if (fence_ack) corners.fence_ack();
      end
    end
  end

  // reset and init pass
  logic rst_n_q;
  bit rst_n_released;

  // A reset held from time zero must never fall before its first release.
  initial if (reset_from_zero()) check(rst_n === 1'b0, "rst_n not low at time zero");

  always @(posedge rst_n) rst_n_released = 1;

  always @(negedge rst_n) begin
    if (reset_from_zero() && !rst_n_released)
      fail($sformatf("rst_n fell at %0t ns, before its first release", $time));
  end

  always @(negedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n) begin
      st.ready_seen = 0;
      fence_since_reset = 0;
      check(!ireq_ready && !dreq_ready && !fence_ready, "ready high while in reset");
      check(!irsp_hit_valid && !irsp_walk_valid && !drsp_hit_valid && !drsp_walk_valid,
            "response lane valid while in reset");
      check(!m_axi_arvalid, "AR valid while in reset");
      check(!fence_ack, "fence_ack while in reset");
    end else begin
      if (!rst_n_q) st.release_cycle = cycle;
      if (cycle < st.release_cycle + INIT_CYCLES)
        check(!ireq_ready && !dreq_ready && !fence_ready, $sformatf(
              "ready high %0d cycles after reset, during the init pass", cycle - st.release_cycle));
      if (ireq_ready || dreq_ready || fence_ready) st.ready_seen = 1;
      check(m_axi_rready, "RREADY low");
    end
  end

  assign init_done = st.ready_seen;
  assign quiet = st.ready_seen && !st.busy_hint && (cycle - last_activity > 16) &&
      (!fence_since_reset || cycle - last_fence > 8000);

  // watchdog
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display(
          "ERROR watchdog: test %s still running after %0d cycles (l1i %0d, l1d %0d outstanding, fence %0d)",
          test_name, cycle, u_l1i.agent.outstanding(), u_l1d.agent.outstanding(),
          u_core.core.in_progress());
      summary();
      $fatal(1, "TEST %s FAILED (hang)", test_name);
    end
  end

  function int unsigned total_errors();
    return tb_errors + test.errors + u_l1i.agent.errors + u_l1d.agent.errors + u_core.core.errors +
        board.errors + u_mem.protocol_errors;
  endfunction

  function void show_l1(vt_l1_agent a);
    $display(
        "  %s: %0d issued, %0d hit-lane, %0d walk-lane, %0d retries, %0d dropped, max hit latency %0d (%0d/%0d/%0d at 3/4/5), %0d strict",
        a.name, a.issued, a.hit_answers, a.walk_answers, a.retries, a.dropped, a.max_hit_latency,
        a.hit_latency_count[3], a.hit_latency_count[4], a.hit_latency_count[5], a.strict_checked);
    $display(
        "  %s: longest walk %0d cycles from acceptance to walk-lane answer (vpn %h), longest %0d cycles from first acceptance to final answer (vpn %h)",
        a.name, a.max_walk_latency, a.max_walk_vpn, a.max_settle_latency, a.max_settle_vpn);
  endfunction

  function void summary();
    $display("summary %s seed %0d DEDUP=%0d HYP=%0d: %0d cycles", test_name, seed, DEDUP, HYP,
             cycle);
    show_l1(u_l1i.agent);
    show_l1(u_l1d.agent);
    $display("  core: %0d fences, max ack latency %0d, %0d resets", u_core.core.fences_done,
             u_core.core.max_ack_latency, u_core.core.resets_done);
    $display("  axi: %0d reads, %0d errors sent, %0d protocol errors, %0d most outstanding",
             u_mem.reads, u_mem.errors_sent, u_mem.protocol_errors, u_mem.max_outstanding);
    $display(
        "  events: hit %0d miss %0d walk %0d pte %0d merge %0d alloc %0d fence %0d sweep %0d retry %0d/%0d/%0d/%0d",
        st.events[EV_HIT], st.events[EV_MISS], st.events[EV_WALK], st.events[EV_PTE_READ],
        st.events[EV_MERGE], st.events[EV_ALLOC], st.events[EV_FENCE], st.events[EV_SWEEP],
        st.events[EV_RETRY_IHIT], st.events[EV_RETRY_IWALK], st.events[EV_RETRY_DHIT],
        st.events[EV_RETRY_DWALK]);
    board.report();
    corners.report();
    $display("  errors: tb %0d test %0d l1i %0d l1d %0d core %0d scoreboard %0d axi %0d",
             tb_errors, test.errors, u_l1i.agent.errors, u_l1d.agent.errors, u_core.core.errors,
             board.errors, u_mem.protocol_errors);
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAXCYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    void'($urandom(seed));

    image   = new();
    builder = new(image);
    model   = new(image, HYP != 0);
    board   = new(model);
    corners = new(model, board);
    u_mem.set_image(image);
    u_mem.reseed(seed);

    // the pin modules create their objects at time zero
    #1;
    u_l1i.agent.board = board;
    u_l1d.agent.board = board;
    u_core.core.board = board;
    test = new(
        u_l1i.agent,
        u_l1d.agent,
        u_core.core,
        st,
        image,
        builder,
        model,
        board,
        HYP,
        DEDUP,
        test_name
    );

    // the test runs one time unit after each falling edge
    @(negedge clk);
    #1;
    test.run_test(test_name);
    test.finish();
    claimed = vt_corner_monitor::claims(test_name, HYP);

    // every case that the test claims must have been reached
    foreach (claimed[k])
      check(corners.claimed_count(claimed[k]) != 0, $sformatf(
            "case %s, which this test claims, was never reached", claimed[k]));

    // one PTE-read event per AR handshake
    check(st.events[EV_PTE_READ] == u_mem.reads, $sformatf(
          "%0d PTE-read events for %0d AR handshakes", st.events[EV_PTE_READ], u_mem.reads));

    summary();
    if (total_errors() == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED with %0d errors", test_name, total_errors());
      $fatal(1, "TEST %s FAILED", test_name);
    end
  end

endmodule
