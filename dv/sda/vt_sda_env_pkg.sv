// Shootdown agent testbench environment and firmware

// verilator lint_off DECLFILENAME
package vt_sda_env_pkg;

  import vt_sda_ref_pkg::*;
  import vt_sda_tb_pkg::*;

  // cycles from a fall or rise of rst_n to the agent's own reset or release
  localparam int ENTRY_CYCLES = 2;
  localparam int RELEASE_CYCLES = 2;

  // rst_n must be low at two rising edges of clk
  localparam int MIN_LOW_CYCLES = 2;

  class sda_env;
    int agents;
    int ids[];
    int nodes;
    vt_sda_ref model;
    sda_fabric fabric;
    sda_tlb_dev tlb[];
    sda_l1_dev l1[];
    sda_drain_dev drain[];
    sda_hart_dev hart[];
    sda_apb_dev apb[];
    sda_in_t cur[];
    sda_in_t next[];
    sda_out_t outs[];
    int reset_left[];
    int resets[];
    longint release_at[];
    longint fall_at[];
    longint cycle;
    int errors;
    bit probe_after_reset = 1;

    // A fall of rst_n can be moved from the rising edge into the period, by
    // this many ns (0 for the edge itself). The edge watch then checks the
    // outputs that the fabric, the APB bridge and the interrupt controller
    // sample between edges.
    real fall_delay[];
    bit edge_watch;
    int edge_samples;

    // port events of one node, for the timing tests
    int trace_agent = -1;
    longint trace_t[$];
    string trace_what[$];
    bit trace_tlb_q;
    bit trace_l1_q;
    bit trace_drain_q;
    bit trace_rsp_q;
    bit trace_core_q;
    int probes;
    int first_cycle_accesses;
    longint first_out_access[];

    // presentation of the fabric outputs
    longint req_shown[];
    longint rsp_shown[];
    bit req_open[];
    bit rsp_open[];
    sda_req_t req_last[];
    sda_rsp_t rsp_last[];
    int irq_due[$];
    bit [7:0] irq_event[$];

    // measurements
    longint req_log[$];
    int req_log_agent = -1;
    longint fanout_first[];
    longint fanout_last[];
    int fanout_count[];

    function new(int agent_count, int node_ids[], vt_sda_ref reference);
      agents = agent_count;
      ids = node_ids;
      model = reference;
      nodes = reference.nodes;
      fabric = new(agents, node_ids);
      tlb = new[agents];
      l1 = new[agents];
      drain = new[agents];
      hart = new[agents];
      apb = new[agents];
      cur = new[agents];
      next = new[agents];
      outs = new[agents];
      reset_left = new[agents];
      resets = new[agents];
      release_at = new[agents];
      fall_at = new[agents];
      fall_delay = new[agents];
      first_out_access = new[agents];
      fanout_first = new[agents];
      fanout_last = new[agents];
      fanout_count = new[agents];
      req_shown = new[agents];
      rsp_shown = new[agents];
      req_open = new[agents];
      rsp_open = new[agents];
      req_last = new[agents];
      rsp_last = new[agents];
      for (int a = 0; a < agents; a++) begin
        tlb[a] = new(a);
        l1[a] = new(a);
        drain[a] = new(a);
        hart[a] = new(a);
        apb[a] = new(a);
        cur[a] = '{default: 0};
        next[a] = '{default: 0};
        reset_left[a] = 0;
      end
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 30) $display("ERROR tb cycle %0d: %s", cycle, text);
    endfunction

    function void check(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    // Reset one node (agent and its local models) for a number of cycles
    function void reset_node(int a, int cycles);
      check(cycles >= MIN_LOW_CYCLES, $sformatf(
            "node %0d: a reset of %0d cycles, below the %0d rising edges that rst_n must be low",
            ids[a],
            cycles,
            MIN_LOW_CYCLES
            ));
      if (cycles > reset_left[a]) reset_left[a] = cycles;
    endfunction

    function void reset_all(int cycles);
      for (int a = 0; a < agents; a++) reset_node(a, cycles);
    endfunction

    function bit in_reset(int a);
      return !cur[a].rst_n || reset_left[a] != 0 || cycle < release_at[a] + RELEASE_CYCLES;
    endfunction

    // The agent samples rst_n through two flops, so it enters reset at the
    // second rising edge after the fall and leaves it at the second after
    // the rise. Before the first of those edges after power-on its outputs
    // are not defined.
    function bit agent_down(int a, longint t, bit rst_n);
      if (t < ENTRY_CYCLES) return 1;
      if (!rst_n) return t >= fall_at[a] + ENTRY_CYCLES;
      return t < release_at[a] + RELEASE_CYCLES;
    endfunction

    // the fabric treats the node as reset while the agent is, up to the rise
    function bit fabric_down(int a, longint t, bit rst_n);
      return !rst_n && agent_down(a, t, rst_n);
    endfunction

    // While a node is in reset nothing may move at its ports
    function void reset_checks(int a);
      sda_out_t o = outs[a];
      string who = $sformatf("node %0d in reset", ids[a]);
      check(!o.pready, {who, ": PREADY high"});
      check(!o.core_ready, {who, ": core_fence_ready high"});
      check(!o.req_rx_ready && !o.rsp_rx_ready, {who, ": a fabric input ready"});
      check(!o.tlb_valid && !o.l1_valid && !o.drain_req, {who, ": a fence, flush or drain valid"});
      check(!o.req_tx_valid && !o.rsp_tx_valid, {who, ": a fabric output valid"});
      check(!o.irq && !o.core_ack, {who, ": irq or core_fence_ack high"});
    endfunction

    function void step(longint t, sda_out_t sampled[]);
      cycle = t;
      outs  = sampled;
      model.tick(t);

      // reset sequencing, applied from the next cycle
      for (int a = 0; a < agents; a++) begin
        next[a] = cur[a];
        if (reset_left[a] != 0) begin
          next[a].rst_n = 0;
          reset_left[a]--;
        end else next[a].rst_n = 1;
        if (!next[a].rst_n && cur[a].rst_n) begin
          resets[a]++;
          fall_at[a] = t + 1;
          model.hit(
              reset_left[(a+1)%agents] != 0 || agents == 1 ? "reset_with_others" : "reset_lone_node");
        end
        if (next[a].rst_n && !cur[a].rst_n) release_at[a] = t + 1;
        fabric.up[a] = !fabric_down(a, t, cur[a].rst_n);
        fabric.up_next[a] = !fabric_down(a, t + 1, next[a].rst_n);
      end

      // irq one cycle after an EVENT read
      while (irq_due.size() != 0) begin
        int a = irq_due.pop_front();
        bit [7:0] e = irq_event.pop_front();
        if (cur[a].rst_n && !in_reset(a)) model.irq_after_read(a, e, outs[a].irq);
      end

      // Until the agent enters reset it works as usual, also with rst_n low.
      for (int a = 0; a < agents; a++) begin
        if (agent_down(a, t, cur[a].rst_n)) begin
          if (t >= ENTRY_CYCLES) reset_checks(a);
          model.reset_node(a, t);
          req_open[a] = 0;
          rsp_open[a] = 0;
          continue;
        end
        check(outs[a].rsp_rx_ready, $sformatf("node %0d: response input not ready", ids[a]));
        check(outs[a].pready, $sformatf("node %0d: PREADY low out of reset", ids[a]));
        if (!cur[a].psel || cur[a].pwrite)
          check(outs[a].prdata == 0, $sformatf(
                "node %0d: PRDATA %08h outside a read", ids[a], outs[a].prdata));
        if (model.held(a) < model.tq_depth)
          check(outs[a].req_rx_ready, $sformatf(
                "node %0d: request input not ready with %0d entries held", ids[a], model.held(a)));
        track_outputs(a, t);
        trace(a, t);
        if (cur[a].req_rx_valid && !outs[a].req_rx_ready)
          model.hit("target_queue_full_request_waiting");
        if (outs[a].req_tx_valid && !cur[a].req_tx_ready) model.hit("request_held_by_fabric");
        if (cur[a].core_valid && !outs[a].core_ready && model.node[a].tlb_owner == 2)
          model.hit("hart_fence_behind_sequencer_fence");
        if (outs[a].drain_req && outs[a].tlb_valid) model.hit("fence_during_drain");
        if (outs[a].req_tx_valid && cur[a].req_tx_ready) begin
          model.request_sent(a, outs[a].req_tx, t);
          if (a == req_log_agent) req_log.push_back(t);
          if (fanout_count[a] == 0) fanout_first[a] = t;
          fanout_last[a] = t;
          fanout_count[a]++;
        end
        if (cur[a].rsp_rx_valid && outs[a].rsp_rx_ready) model.response_taken(a, cur[a].rsp_rx, t);
        if (cur[a].req_rx_valid && outs[a].req_rx_ready) model.request_taken(a, cur[a].req_rx, t);
        if (outs[a].rsp_tx_valid && cur[a].rsp_tx_ready)
          model.response_sent(a, outs[a].rsp_tx, t, rsp_shown[a]);
      end

      fabric.step(t, outs, cur, next);

      for (int a = 0; a < agents; a++) begin
        sda_apb_op op;
        int d;
        if (hart[a].step(t, outs[a], cur[a], next[a])) model.hart_fence_taken(a, cur[a].core);
        if (cur[a].rst_n && cur[a].tlb_ack) begin
          bit hart_owned = model.tlb_fence_acked(a, t);
          check(outs[a].core_ack == hart_owned, $sformatf(
                "node %0d: core_fence_ack %0d with the TLB acknowledge of a %s fence",
                ids[a],
                outs[a].core_ack,
                hart_owned ? "hart" : "sequencer"
                ));
        end else if (cur[a].rst_n && outs[a].core_ack)
          fail($sformatf("node %0d: core_fence_ack without a TLB acknowledge", ids[a]));
        if (tlb[a].step(t, outs[a], cur[a], next[a]))
          model.tlb_fence_taken(a, outs[a].tlb, t, tlb[a].taken_shown);
        hart[a].ready_from = tlb[a].blocked_until;
        if (cur[a].rst_n && cur[a].l1_ack) model.l1_flush_acked(a, t);
        if (l1[a].step(t, outs[a], cur[a], next[a]))
          model.l1_flush_taken(a, outs[a].l1, t, l1[a].taken_shown);
        d = drain[a].step(t, outs[a], cur[a], next[a]);
        if (d == 2) model.drain_acked(a, t);
        if (d == 1) model.drain_started(a, t);
        op = apb[a].step(t, outs[a], cur[a], next[a]);
        if (op != null) begin
          if (op.write) model.write(a, op.addr, op.data, op.strb, op.slverr, t);
          else begin
            check(!op.slverr, $sformatf("node %0d: PSLVERR on a read of %03h", ids[a], op.addr));
            model.read_check(a, op.addr, op.rdata, t);
            if (op.addr == A_EVENT) begin
              irq_due.push_back(a);
              irq_event.push_back(op.rdata[7:0]);
            end
          end
          if (t == release_at[a] + RELEASE_CYCLES) first_out_access[a] = t;
          if (t < release_at[a] + RELEASE_CYCLES + 4) begin
            first_cycle_accesses++;
            model.hit("apb_access_first_cycle_out_of_reset");
          end
          op.done = 1;
        end
        if (cur[a].rst_n && t >= release_at[a] + RELEASE_CYCLES) model.irq_check(a, outs[a].irq, t);
      end

      for (int a = 0; a < agents; a++) begin
        if (probe_after_reset && next[a].rst_n && !cur[a].rst_n) probe(a);
        cur[a] = next[a];
      end
    endfunction

    // A message once presented stays presented, unchanged, until taken
    function void note(string what, longint t);
      trace_t.push_back(t);
      trace_what.push_back(what);
    endfunction

    function void trace(int a, longint t);
      sda_out_t o = outs[a];
      if (a != trace_agent) return;
      if (cur[a].req_rx_valid && o.req_rx_ready) note("rx", t);
      if (o.tlb_valid && !trace_tlb_q) note("tlb_shown", t);
      if (cur[a].tlb_ack) note("tlb_ack", t);
      if (o.l1_valid && !trace_l1_q) note("l1_shown", t);
      if (cur[a].l1_ack) note("l1_ack", t);
      if (o.drain_req && !trace_drain_q) note("drain_rise", t);
      if (!o.drain_req && trace_drain_q) note("drain_low", t);
      if (cur[a].drain_ack) note("drain_ack", t);
      if (o.rsp_tx_valid && !trace_rsp_q) note("rsp_shown", t);
      if (o.rsp_tx_valid && cur[a].rsp_tx_ready) note("rsp_taken", t);
      if (cur[a].core_valid && !trace_core_q) note("core_shown", t);
      trace_tlb_q = o.tlb_valid && !cur[a].tlb_ready;
      trace_l1_q = o.l1_valid && !cur[a].l1_ready;
      trace_drain_q = o.drain_req;
      trace_rsp_q = o.rsp_tx_valid && !cur[a].rsp_tx_ready;
      trace_core_q = cur[a].core_valid && !o.core_ready;
    endfunction

    // first traced event of a kind at or after a cycle
    function longint first(string what, longint from);
      foreach (trace_t[k]) if (trace_t[k] >= from && trace_what[k] == what) return trace_t[k];
      return -1;
    endfunction

    function void track_outputs(int a, longint t);
      if (req_open[a]) begin
        check(outs[a].req_tx_valid && req_same(outs[a].req_tx, req_last[a]), $sformatf(
              "node %0d: request %s withdrawn or changed before acceptance",
              ids[a],
              req_str(
                  req_last[a]
              )
              ));
      end else if (outs[a].req_tx_valid) begin
        req_shown[a] = t;
        model.request_shown(a, outs[a].req_tx, t);
      end
      req_open[a] = outs[a].req_tx_valid && !cur[a].req_tx_ready;
      req_last[a] = outs[a].req_tx;
      if (rsp_open[a]) begin
        check(outs[a].rsp_tx_valid && rsp_same(outs[a].rsp_tx, rsp_last[a]), $sformatf(
              "node %0d: response %s withdrawn or changed before acceptance",
              ids[a],
              rsp_str(
                  rsp_last[a]
              )
              ));
      end else if (outs[a].rsp_tx_valid) rsp_shown[a] = t;
      rsp_open[a] = outs[a].rsp_tx_valid && !cur[a].rsp_tx_ready;
      rsp_last[a] = outs[a].rsp_tx;
    endfunction

    // Accesses that start in the first cycle after a reset ends
    function void probe(int a);
      sda_apb_op op = new();
      op.write = 0;
      op.addr  = A_NODE_ID;
      apb[a].q.push_front(op);
      if (!hart[a].busy()) hart[a].want.push_back(hart[a].random_fence());
      probes++;
    endfunction

    function int unsigned total_errors();
      int unsigned e = errors + model.errors + fabric.errors;
      for (int a = 0; a < agents; a++)
      e += tlb[a].errors + l1[a].errors + drain[a].errors + hart[a].errors + apb[a].errors;
      return e;
    endfunction

    function bit quiet();
      if (fabric.in_flight() != 0) return 0;
      for (int a = 0; a < agents; a++) begin
        if (hart[a].busy() || tlb[a].busy || drain[a].open || l1[a].busy) return 0;
        if (outs[a].req_tx_valid || outs[a].rsp_tx_valid) return 0;
      end
      return 1;
    endfunction

    function void report(string test_name);
      int worst = 0;
      int worst_node = 0;
      for (int a = 0; a < agents; a++) begin
        if (hart[a].max_latency > worst) begin
          worst = hart[a].max_latency;
          worst_node = ids[a];
        end
      end
      $display("summary %s: %0d cycles, %0d agents, NODES %0d", test_name, cycle, agents, nodes);
      $display("  fabric: %0d requests, %0d responses, %0d dropped at a reset", fabric.sent_req,
               fabric.sent_rsp, fabric.dropped);
      $display("  hart fences: worst acknowledge %0d cycles (node %0d), bound %0d", worst,
               worst_node, hart[0].bound);
      $display(
          "  resets: %0d probes in the first cycle after a reset, %0d APB accesses completed there",
          probes, first_cycle_accesses);
      model.report();
      model.report_cover();
      $display("  errors: tb %0d model %0d fabric %0d", errors, model.errors, fabric.errors);
    endfunction
  endclass

  // Firmware on one node's APB port
  class sda_fw;
    sda_env env;
    int a;
    int id;
    int unsigned gen_memory;
    longint last_cycle;

    function new(sda_env environment, int agent_index);
      env = environment;
      a = agent_index;
      id = environment.ids[agent_index];
      gen_memory = 8'(agent_index * 37);
    endfunction

    task access (bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit slverr,
                 output bit [31:0] rdata, output bit aborted);
      sda_apb_op op = new();
      op.write = write;
      op.addr  = addr;
      op.data  = data;
      op.strb  = strb;
      env.apb[a].q.push_back(op);
      while (!op.done) #10;
      last_cycle = op.cycle;
      slverr = op.slverr;
      rdata = op.rdata;
      aborted = op.aborted;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      bit aborted;
      access (1, addr, data, 4'hf, slverr, unused, aborted);
    endtask

    task write_strb(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] unused;
      bit aborted;
      bit slverr;
      access (1, addr, data, strb, slverr, unused, aborted);
    endtask

    task wr(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      write(addr, data, slverr);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      bit aborted;
      access (0, addr, 0, 4'h0, slverr, data, aborted);
    endtask

    // firmware rule: a generation it has not used since the answers of the
    // last one could still be in flight
    task new_gen();
      gen_memory = (gen_memory + 1) & 8'hff;
      wr(A_GEN, gen_memory);
    endtask

    task stage(sda_cmd_t c);
      wr(A_CMD_TYPE, {23'b0, c.addr_valid, 2'b0, c.vmid_valid, c.asid_valid, 2'b0, c.kind});
      wr(A_CMD_ASID, 32'(c.asid));
      wr(A_CMD_VMID, 32'(c.vmid));
      wr(A_CMD_START_LO, c.start[31:0]);
      wr(A_CMD_START_HI, 32'(c.start[51:32]));
      wr(A_CMD_COUNT, c.count);
      wr(A_CMD_MASK, c.mask[31:0]);
      if (env.nodes > 32) wr(A_CMD_MASK + 4, c.mask[63:32]);
    endtask

    task push(sda_cmd_t c, output bit slverr);
      stage(c);
      write(A_PUSH, 1, slverr);
    endtask

    task push_retry(sda_cmd_t c);
      bit slverr = 1;
      stage(c);
      while (slverr) begin
        write(A_PUSH, 1, slverr);
        if (slverr) #200;
      end
    endtask

    task pending(output int count);
      bit [31:0] v;
      read(A_STATUS, v);
      count = v[7:0];
    endtask

    task wait_idle(int unsigned limit = 2_000_000);
      int p = 1;
      longint stop_at = env.cycle + limit;
      while (p != 0 && env.cycle < stop_at) begin
        pending(p);
        if (p != 0) #80;
      end
    endtask

    task done_count(output int unsigned d);
      bit [31:0] v;
      read(A_DONE, v);
      d = v;
    endtask

    task events(output bit [7:0] e);
      bit [31:0] v;
      read(A_EVENT, v);
      e = v[7:0];
    endtask

    task clear_events();
      wr(A_EVENT, 32'hff);
    endtask

    // what firmware does after a reset of its node
    task boot();
      wr(A_TIMEOUT, 32'd4000);
      new_gen();
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
