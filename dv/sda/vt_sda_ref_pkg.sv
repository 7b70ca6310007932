// Shootdown agent reference model

// verilator lint_off DECLFILENAME
package vt_sda_ref_pkg;

  localparam int MAX_NODES = 64;
  localparam int MAX_AGENTS = 16;

  // An operation that ends in cycle t shows in DONE and EVENT from t+4, one
  // cycle later for each operation counted ahead of it.
  localparam int SHOW = 4;

  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;

  typedef bit [MAX_NODES-1:0] mask_t;

  // fence types and register fields, as in the register header
  localparam bit [1:0] T_SFENCE = 2'd0;
  localparam bit [1:0] T_HVVMA = 2'd1;
  localparam bit [1:0] T_HGVMA = 2'd2;
  localparam bit [1:0] T_RESERVED = 2'd3;

  localparam bit [11:0] A_CMD_TYPE = 12'h000;
  localparam bit [11:0] A_CMD_ASID = 12'h004;
  localparam bit [11:0] A_CMD_VMID = 12'h008;
  localparam bit [11:0] A_CMD_START_LO = 12'h00C;
  localparam bit [11:0] A_CMD_START_HI = 12'h010;
  localparam bit [11:0] A_CMD_COUNT = 12'h014;
  localparam bit [11:0] A_PUSH = 12'h018;
  localparam bit [11:0] A_STATUS = 12'h01C;
  localparam bit [11:0] A_DONE = 12'h020;
  localparam bit [11:0] A_EVENT = 12'h024;
  localparam bit [11:0] A_IRQ_ENABLE = 12'h028;
  localparam bit [11:0] A_GEN = 12'h02C;
  localparam bit [11:0] A_TIMEOUT = 12'h030;
  localparam bit [11:0] A_RANGE_MAX = 12'h034;
  localparam bit [11:0] A_TIMEOUT_NODE = 12'h038;
  localparam bit [11:0] A_ERROR_NODE = 12'h03C;
  localparam bit [11:0] A_NODE_ID = 12'h040;
  localparam bit [11:0] A_CONFIG = 12'h044;
  localparam bit [11:0] A_NODES = 12'h048;
  localparam bit [11:0] A_CMD_MASK = 12'h100;

  localparam int TYPE_ASID_VALID = 4;
  localparam int TYPE_VMID_VALID = 5;
  localparam int TYPE_ADDR_VALID = 8;

  localparam int EV_COMPLETE = 0;
  localparam int EV_CQ_FULL = 1;
  localparam int EV_NO_GEN = 2;
  localparam int EV_MALFORMED = 3;
  localparam int EV_TIMEOUT = 4;
  localparam int EV_ERR_ANSWER = 5;
  localparam int EV_TGT_LIMIT = 6;
  localparam int EV_STRAY = 7;
  localparam int EVENTS = 8;

  localparam int ST_GEN_NEEDED = 8;
  localparam int ST_GEN_HOLD = 9;
  localparam int ST_CQ_FULL = 10;

  function automatic string event_name(int b);
    case (b)
      EV_COMPLETE: return "COMPLETE";
      EV_CQ_FULL: return "CQ_FULL";
      EV_NO_GEN: return "NO_GEN";
      EV_MALFORMED: return "MALFORMED";
      EV_TIMEOUT: return "TIMEOUT";
      EV_ERR_ANSWER: return "ERR_ANSWER";
      EV_TGT_LIMIT: return "TGT_LIMIT";
      default: return "STRAY";
    endcase
  endfunction

  typedef struct {
    bit [1:0] kind;
    bit asid_valid;
    bit [15:0] asid;
    bit vmid_valid;
    bit [13:0] vmid;
    bit addr_valid;
    bit [51:0] addr;
  } sda_fence_t;

  // a command as firmware stages it
  typedef struct {
    bit [1:0] kind;
    bit asid_valid;
    bit [15:0] asid;
    bit vmid_valid;
    bit [13:0] vmid;
    bit addr_valid;
    bit [51:0] start;
    bit [31:0] count;
    mask_t mask;
  } sda_cmd_t;

  typedef struct {
    int src;
    int dst;
    bit [7:0] gen;
    int op;
    bit [1:0] kind;
    bit asid_valid;
    bit [15:0] asid;
    bit vmid_valid;
    bit [13:0] vmid;
    bit addr_valid;
    bit [51:0] start;
    bit [31:0] count;
  } sda_req_t;

  typedef struct {
    int src;
    int dst;
    bit [7:0] gen;
    int op;
    bit err;
  } sda_rsp_t;

  function automatic bit fence_equal(sda_fence_t a, sda_fence_t b);
    if (a.kind != b.kind || a.addr_valid != b.addr_valid || a.asid_valid != b.asid_valid ||
        a.vmid_valid != b.vmid_valid)
      return 0;
    if (a.addr_valid && a.addr != b.addr) return 0;
    if (a.asid_valid && a.asid != b.asid) return 0;
    if (a.vmid_valid && a.vmid != b.vmid) return 0;
    return 1;
  endfunction

  function automatic string fence_str(sda_fence_t f);
    string s;
    s = $sformatf("type %0d", f.kind);
    if (f.addr_valid) s = {s, $sformatf(" page %h", f.addr)};
    else s = {s, " all"};
    if (f.asid_valid) s = {s, $sformatf(" asid %h", f.asid)};
    if (f.vmid_valid) s = {s, $sformatf(" vmid %h", f.vmid)};
    return s;
  endfunction

  function automatic string req_str(sda_req_t r);
    string s;
    s = $sformatf("req %0d->%0d gen %0d op %0d type %0d", r.src, r.dst, r.gen, r.op, r.kind);
    if (r.addr_valid) s = {s, $sformatf(" start %h count %0d", r.start, r.count)};
    else s = {s, " all"};
    if (r.asid_valid) s = {s, $sformatf(" asid %h", r.asid)};
    if (r.vmid_valid) s = {s, $sformatf(" vmid %h", r.vmid)};
    return s;
  endfunction

  function automatic string rsp_str(sda_rsp_t r);
    return $sformatf("rsp %0d->%0d gen %0d op %0d %s", r.src, r.dst, r.gen, r.op,
                     r.err ? "error" : "done");
  endfunction

  function automatic bit req_same(sda_req_t a, sda_req_t b);
    return a.src == b.src && a.dst == b.dst && a.gen == b.gen && a.op == b.op && a.kind == b.kind &&
        a.asid_valid == b.asid_valid && a.asid == b.asid && a.vmid_valid == b.vmid_valid &&
        a.vmid == b.vmid && a.addr_valid == b.addr_valid && a.start == b.start && a.count == b.count;
  endfunction

  function automatic bit rsp_same(sda_rsp_t a, sda_rsp_t b);
    return a.src == b.src && a.dst == b.dst && a.gen == b.gen && a.op == b.op && a.err == b.err;
  endfunction

  function automatic bit malformed(bit [1:0] kind, bit vmid_valid);
    return kind == T_RESERVED || (kind == T_HVVMA && !vmid_valid);
  endfunction

  // The request body that a queued command becomes
  function automatic sda_req_t convert(sda_cmd_t c, int unsigned range_max);
    sda_req_t r;
    r = '{default: 0};
    r.kind = c.kind;
    r.asid_valid = c.asid_valid && c.kind != T_HGVMA;
    r.asid = c.asid;
    r.vmid_valid = c.vmid_valid && c.kind != T_SFENCE;
    r.vmid = c.vmid;
    r.addr_valid = c.addr_valid && c.kind != T_HGVMA && c.count <= range_max;
    r.start = c.start;
    r.count = c.count;
    return r;
  endfunction

  function automatic bit body_equal(sda_req_t a, sda_req_t b, int pages_w);
    bit [31:0] count_mask;
    count_mask = 32'hffff_ffff >> (32 - pages_w);
    if (a.kind != b.kind || a.asid_valid != b.asid_valid || a.vmid_valid != b.vmid_valid ||
        a.addr_valid != b.addr_valid)
      return 0;
    if (a.asid_valid && a.asid != b.asid) return 0;
    if (a.vmid_valid && a.vmid != b.vmid) return 0;
    if (a.addr_valid && (a.start != b.start || (a.count & count_mask) != (b.count & count_mask)))
      return 0;
    return 1;
  endfunction

  // The fences a target applies for one request, in order
  function automatic void expand(sda_req_t r, ref sda_fence_t fences[$]);
    sda_fence_t f;
    fences.delete();
    f.kind = r.kind;
    f.asid_valid = r.asid_valid;
    f.asid = r.asid;
    f.vmid_valid = r.vmid_valid;
    f.vmid = r.vmid;
    f.addr_valid = r.addr_valid;
    f.addr = r.start;
    if (!r.addr_valid) begin
      fences.push_back(f);
      return;
    end
    for (longint unsigned k = 0; k < r.count; k++) begin
      f.addr = r.start + 52'(k);
      fences.push_back(f);
    end
  endfunction

  // One pushed command, from its push to its completion
  class sda_command;
    int id;
    int node;
    sda_cmd_t cmd;
    sda_req_t body;
    mask_t targets;
    longint push_cycle;
    bit started;
    bit [7:0] gen;
    int op;
    mask_t shown;
    mask_t sent;
    mask_t answered;
    longint first_shown = NEVER;
    longint last_req;
    longint end_cycle = NEVER;
    longint show_by = NEVER;
    bit finished;
    bit timed_out;
    bit error_answer;
  endclass

  // One request in a target queue
  class sda_entry;
    sda_req_t req;
    longint accept;
    sda_fence_t fences[$];
    int tlb_sent;
    int tlb_acked;
    int l1_sent;
    int l1_acked;
    longint applied = -1;
    longint drained = -1;
    longint limit_at = NEVER;
    bit bad;
    bit answered;
  endclass

  // A sequencer fence between its TLB acknowledge and its L1 flush
  typedef struct {
    sda_entry entry;
    sda_fence_t fence;
    longint ack_cycle;
  } sda_flush_due_t;

  // A register record with the cycle it was written
  typedef struct {
    longint t;
    int value;
  } sda_record_t;

  // What one agent holds, as the model sees it
  class sda_node_state;
    int index;
    int id;

    // registers
    bit gen_written;
    longint gen_write_cycle;
    bit [31:0] gen;
    int gens_used[$];
    bit [31:0] timeout;
    bit [31:0] timeout_old;
    longint timeout_write = -1;
    bit [31:0] range_max;
    bit [7:0] irq_enable;
    longint irq_change;
    bit [31:0] stage_type;
    bit [31:0] stage_asid;
    bit [31:0] stage_vmid;
    bit [31:0] stage_start_lo;
    bit [31:0] stage_start_hi;
    bit [31:0] stage_count;
    bit [31:0] stage_mask[2];

    // events: earliest required set, latest possible set, last clear
    longint ev_must[EVENTS];
    longint ev_may[EVENTS];
    longint ev_clear[EVENTS];
    sda_record_t timeout_node[$];
    sda_record_t error_node[$];

    // initiator
    sda_command queued[$];
    sda_command live[$];
    sda_command history[$];
    sda_command ended[$];
    longint hold_set = -1;
    longint timeout_gen_cycle[int];
    longint last_req_cycle = -1;

    // target
    sda_entry entries[$];
    sda_flush_due_t flush_due[$];
    sda_entry l1_open[$];
    bit drain_open;
    longint drain_start;
    sda_fence_t hart_owed[$];
    int tlb_owner;
    sda_entry tlb_entry;
    longint hart_ack_cycle = -2;

    // counters for the report
    int pushes;
    int completed;
    int timeouts;
    int stray_seen;
    int requests_sent;
    int requests_taken;
    int page_fences;
    int whole_fences;
    int hart_fences;
    int l1_flushes;
    int drain_count;
    int limit_answers;
    int error_answers;

    function new(int agent_index, int node_id);
      index = agent_index;
      id = node_id;
    endfunction
  endclass

  class vt_sda_ref;
    int agents;
    int nodes;
    int ops;
    int cq_depth;
    int tq_depth;
    int pages_w;
    int gen_w;
    int timeout_w;
    int unsigned range_max_reset;
    int unsigned timeout_reset;
    int lat;
    sda_node_state node[];
    int errors;
    int points[string];
    int next_id;
    longint cycle;

    function new(int agent_count, int node_ids[], int nodes_param, int ops_param, int cq_param,
                 int tq_param, int pages_param, int gen_param, int timeout_param,
                 int unsigned range_max_param, int unsigned timeout_reset_param);
      agents = agent_count;
      nodes = nodes_param;
      ops = ops_param;
      cq_depth = cq_param;
      tq_depth = tq_param;
      pages_w = pages_param;
      gen_w = gen_param;
      timeout_w = timeout_param;
      range_max_reset = range_max_param;
      timeout_reset = timeout_reset_param;
      lat = SHOW + ops + 1;
      node = new[agents];
      for (int a = 0; a < agents; a++) begin
        node[a] = new(a, node_ids[a]);
        reset_node(a, 0);
      end
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 30) $display("ERROR model cycle %0d: %s", cycle, text);
    endfunction

    function void hit(string point);
      if (!points.exists(point)) points[point] = 0;
      points[point]++;
    endfunction

    function void check(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    function int unsigned range_limit();
      return (1 << pages_w) - 1;
    endfunction

    function bit [31:0] field_mask(int width);
      return width >= 32 ? 32'hffff_ffff : (32'h1 << width) - 1;
    endfunction

    function mask_t present_mask();
      mask_t m = '0;
      for (int a = 0; a < agents; a++) m[node[a].id] = 1'b1;
      return m;
    endfunction

    function int lowest(mask_t m);
      for (int k = 0; k < MAX_NODES; k++) if (m[k]) return k;
      return -1;
    endfunction

    function bit in_list(int list[$], int v);
      foreach (list[k]) if (list[k] == v) return 1;
      return 0;
    endfunction

    // reset

    function void reset_node(int a, longint now);
      sda_node_state n = node[a];
      n.gen_written = 0;
      n.gen_write_cycle = now;
      n.gen = '0;
      n.timeout = timeout_reset;
      n.timeout_old = timeout_reset;
      n.timeout_write = -1;
      n.range_max = range_max_reset;
      n.irq_enable = '0;
      n.irq_change = now;
      n.stage_type = '0;
      n.stage_asid = '0;
      n.stage_vmid = '0;
      n.stage_start_lo = '0;
      n.stage_start_hi = '0;
      n.stage_count = '0;
      n.stage_mask = '{0, 0};
      for (int b = 0; b < EVENTS; b++) begin
        n.ev_must[b]  = NEVER;
        n.ev_may[b]   = -1;
        n.ev_clear[b] = now;
      end
      n.timeout_node.delete();
      n.error_node.delete();
      n.timeout_node.push_back('{now, 0});
      n.error_node.push_back('{now, 0});
      foreach (n.live[k]) n.live[k].finished = 1;
      n.queued.delete();
      n.live.delete();
      n.history.delete();
      n.ended.delete();
      n.hold_set = -1;
      n.timeout_gen_cycle.delete();
      n.gens_used.delete();
      n.entries.delete();
      n.flush_due.delete();
      n.l1_open.delete();
      n.drain_open = 0;
      n.hart_owed.delete();
      n.tlb_owner = 0;
      n.tlb_entry = null;
    endfunction

    // events and records

    function void event_must(int a, int b, longint t);
      sda_node_state n = node[a];
      if (n.ev_must[b] == NEVER) n.ev_must[b] = t;
      if (t > n.ev_may[b]) n.ev_may[b] = t;
    endfunction

    function void event_clear(int a, bit [7:0] bits, longint t);
      sda_node_state n = node[a];
      for (int b = 0; b < EVENTS; b++) begin
        if (!bits[b]) continue;
        n.ev_clear[b] = t;
        n.irq_change  = t;
        n.ev_must[b]  = NEVER;
      end
    endfunction

    function bit [7:0] events_required(int a, longint t);
      bit [7:0] v = '0;
      for (int b = 0; b < EVENTS; b++) v[b] = node[a].ev_must[b] + lat <= t;
      return v;
    endfunction

    // an event may still land up to lat cycles after the clear that preceded it
    function bit [7:0] events_allowed(int a, longint t);
      bit [7:0] v = '0;
      for (int b = 0; b < EVENTS; b++)
      v[b] = node[a].ev_must[b] != NEVER || node[a].ev_may[b] + lat > node[a].ev_clear[b];
      return v;
    endfunction

    function void record(ref sda_record_t list[$], input longint t, input int value);
      list.push_back('{t, value});
      while (list.size() > 16) void'(list.pop_front());
    endfunction

    // values a record register may show at t: the newest one shown by now,
    // and any newer one still on its way
    function bit record_allowed(sda_record_t list[$], longint t, int value);
      for (int k = list.size() - 1; k >= 0; k--) begin
        if (list[k].value == value) return 1;
        if (list[k].t + lat <= t) return 0;
      end
      return 0;
    endfunction

    // initiator

    function sda_command find_live(int a, bit [7:0] gen, int op);
      foreach (node[a].live[k]) begin
        if (node[a].live[k].gen == gen && node[a].live[k].op == op) return node[a].live[k];
      end
      return null;
    endfunction

    // An operation ends in cycle t and shows in DONE by show_by
    function void finish(sda_command c, longint t);
      sda_node_state n = node[c.node];
      int ahead = 0;
      foreach (n.history[k]) begin
        if (n.history[k] != c && n.history[k].finished && n.history[k].end_cycle <= t &&
            n.history[k].end_cycle + ops + 1 >= t)
          ahead++;
      end
      c.end_cycle = t;
      c.show_by   = t + SHOW + ahead;
      c.finished  = 1;
      n.completed++;
      foreach (n.live[k]) begin
        if (n.live[k] == c) begin
          n.live.delete(k);
          break;
        end
      end
      n.ended.push_back(c);
      while (n.ended.size() > 8) void'(n.ended.pop_front());
    endfunction

    // A write to PUSH: its outcome, checked against PSLVERR
    function void push(int a, bit slverr, longint t);
      sda_node_state n = node[a];
      sda_cmd_t c;
      sda_command r;
      mask_t targets;
      int waiting;
      c.kind = n.stage_type[1:0];
      c.asid_valid = n.stage_type[TYPE_ASID_VALID];
      c.vmid_valid = n.stage_type[TYPE_VMID_VALID];
      c.addr_valid = n.stage_type[TYPE_ADDR_VALID];
      c.asid = n.stage_asid[15:0];
      c.vmid = n.stage_vmid[13:0];
      c.start = {n.stage_start_hi[19:0], n.stage_start_lo};
      c.count = n.stage_count;
      c.mask = {n.stage_mask[1], n.stage_mask[0]};
      if (nodes < MAX_NODES) c.mask &= (mask_t'(1) << nodes) - 1;
      targets = c.mask;
      targets[n.id] = 1'b0;
      n.pushes++;

      if (!n.gen_written) begin
        check(slverr, $sformatf("node %0d: PUSH before GEN was written not refused", n.id));
        event_must(a, EV_NO_GEN, t);
        hit("push_refused_no_gen");
        return;
      end
      if (malformed(c.kind, c.vmid_valid)) begin
        check(slverr, $sformatf(
              "node %0d: malformed PUSH (type %0d, vmid_valid %0d) not refused",
              n.id,
              c.kind,
              c.vmid_valid
              ));
        event_must(a, EV_MALFORMED, t);
        hit("push_refused_malformed");
        return;
      end
      if ((c.addr_valid && c.count == 0) || targets == 0) begin
        check(!slverr, $sformatf("node %0d: empty PUSH refused", n.id));
        r = new();
        r.id = next_id++;
        r.node = a;
        r.cmd = c;
        r.push_cycle = t;
        n.history.push_back(r);
        finish(r, t - SHOW + 1);
        hit("push_completed_empty");
        event_must(a, EV_COMPLETE, t);
        return;
      end

      // The queue holds the commands that have not started. Of those the
      // model counts as waiting, at most two may have left it: the one whose
      // first request waits for the fabric, and one that timed out there.
      waiting = n.queued.size();
      if (waiting < cq_depth)
        check(!slverr, $sformatf("node %0d: PUSH refused with %0d commands waiting", n.id, waiting
              ));
      if (waiting >= cq_depth + 2)
        check(slverr, $sformatf("node %0d: PUSH accepted with %0d commands waiting", n.id, waiting
              ));
      if (slverr) begin
        event_must(a, EV_CQ_FULL, t);
        hit("push_refused_queue_full");
        return;
      end

      r = new();
      r.id = next_id++;
      r.node = a;
      r.cmd = c;
      r.body = convert(c, n.range_max);
      r.targets = targets;
      r.push_cycle = t;
      check((targets & ~present_mask()) == 0, $sformatf(
            "node %0d: test error, mask %h names nodes without an agent", n.id, c.mask));
      n.queued.push_back(r);
      n.history.push_back(r);
    endfunction

    // An initiator presents a new request: the next target of a live
    // operation, or the first of the next command
    function void request_shown(int a, sda_req_t m, longint t);
      sda_node_state n = node[a];
      sda_command c;
      int expect_dst;
      check(m.src == n.id, $sformatf("node %0d presents %s with a wrong source", n.id, req_str(m)));
      c = find_live(a, m.gen, m.op);

      if (c != null && c.shown == c.targets) begin
        fail($sformatf(
             "node %0d: operation %0d of generation %0d reused before every answer arrived (%s)",
             n.id,
             m.op,
             m.gen,
             req_str(
                 m
             )
             ));
        finish(c, t);
        c = null;
      end

      if (c == null) begin
        if (n.queued.size() == 0) begin
          fail($sformatf("node %0d presents %s with no command waiting", n.id, req_str(m)));
          return;
        end
        c = n.queued.pop_front();
        c.started = 1;
        c.gen = m.gen;
        c.op = m.op;
        c.first_shown = t;
        check(m.op < ops, $sformatf("node %0d: operation index %0d out of range", n.id, m.op));
        foreach (n.live[k])
        check(n.live[k].sent == n.live[k].targets, $sformatf(
              "node %0d: %s starts before the previous fan-out ended", n.id, req_str(m)));
        check(m.gen == n.gen[7:0] || (c.push_cycle <= n.gen_write_cycle && in_list(
              n.gens_used, int'(m.gen))), $sformatf(
              "node %0d: new operation carries generation %0d, GEN holds %0d", n.id, m.gen, n.gen));
        // a command pushed after a time-out cannot have started before it
        if (n.timeout_gen_cycle.exists(int'(m.gen)))
          check(c.push_cycle <= n.timeout_gen_cycle[int'(m.gen)], $sformatf(
                "node %0d: operation of generation %0d started after that generation timed out and before GEN was written",
                n.id,
                m.gen
                ));
        n.live.push_back(c);
      end

      expect_dst = lowest(c.targets & ~c.shown);
      check(m.dst == expect_dst, $sformatf(
            "node %0d: %s, expected the lowest target not yet sent to, %0d",
            n.id,
            req_str(
                m
            ),
            expect_dst
            ));
      if (m.dst < 0 || m.dst >= MAX_NODES || !c.targets[m.dst]) return;
      check(
          body_equal(m, c.body, pages_w), $sformatf(
          "node %0d: %s does not carry the converted command %s", n.id, req_str(m), req_str(c.body)
          ));
      c.shown[m.dst] = 1'b1;
    endfunction

    // The fabric takes a presented request
    function void request_sent(int a, sda_req_t m, longint t);
      sda_node_state n = node[a];
      sda_command c;
      n.requests_sent++;
      check(n.last_req_cycle != t, $sformatf("node %0d sent two requests in one cycle", n.id));
      n.last_req_cycle = t;
      c = find_live(a, m.gen, m.op);
      if (c == null) begin
        // a request presented before its operation timed out still leaves
        foreach (n.ended[k])
        if (n.ended[k].gen == m.gen && n.ended[k].op == m.op && m.dst >= 0 &&
            m.dst < MAX_NODES && n.ended[k].shown[m.dst] && !n.ended[k].sent[m.dst])
          c = n.ended[k];
      end
      if (c == null || m.dst < 0 || m.dst >= MAX_NODES || !c.shown[m.dst] || c.sent[m.dst]) begin
        fail($sformatf(
             "node %0d: %s taken by the fabric but not presented as a new request", n.id, req_str(m)
             ));
        return;
      end
      c.sent[m.dst] = 1'b1;
      c.last_req = t;
    endfunction

    // A response reaches an initiator. The time-outs of earlier cycles are
    // already applied, and an answer in the cycle of a time-out counts first.
    function void response_taken(int a, sda_rsp_t m, longint t);
      sda_node_state n = node[a];
      sda_command c;
      c = find_live(a, m.gen, m.op);
      if (c == null || m.src < 0 || m.src >= MAX_NODES || !c.sent[m.src] || c.answered[m.src]) begin
        n.stray_seen++;
        hit("stray_response");
        event_must(a, EV_STRAY, t);
        return;
      end
      if (n.timeout != 0 && c.first_shown + n.timeout == t) hit("answer_in_time_out_cycle");
      c.answered[m.src] = 1'b1;
      if (m.err) begin
        c.error_answer = 1;
        event_must(a, EV_ERR_ANSWER, t);
        hit("error_answer_counted");
        record(n.error_node, t, m.src);
      end
      if (c.answered == c.targets) begin
        event_must(a, EV_COMPLETE, t);
        finish(c, t);
      end
    endfunction

    // time-outs of the previous cycle
    function void tick(longint t);
      cycle = t;
      for (int a = 0; a < agents; a++) begin
        sda_node_state n = node[a];
        longint limit = timeout_in(n, t - 1);
        for (int k = n.live.size() - 1; k >= 0; k--) begin
          sda_command c = n.live[k];
          longint due = t - 1;
          if (limit == 0 || c.first_shown == NEVER || due - c.first_shown < limit) continue;
          c.timed_out = 1;
          n.timeouts++;
          hit("initiator_time_out");
          if (c.sent != c.targets) hit("time_out_during_fan_out");
          record(n.timeout_node, due, lowest(c.targets & ~c.answered));
          event_must(a, EV_TIMEOUT, due);
          event_must(a, EV_COMPLETE, due);
          if (due >= n.gen_write_cycle) n.hold_set = due;
          n.timeout_gen_cycle[int'(c.gen)] = due;
          finish(c, due);
        end

        // target entries reach their limit unless drained first
        limit = timeout_in(n, t);
        foreach (n.entries[k]) begin
          sda_entry e = n.entries[k];
          if (e.answered || e.limit_at != NEVER || limit == 0 || e.drained >= 0) continue;
          if (t - e.accept >= limit) e.limit_at = t;
        end
      end
    endfunction

    // DONE and PENDING bounds

    function void done_bounds(int a, longint t, output longint lo, output longint hi,
                              output longint pushed);
      lo = 0;
      hi = 0;
      pushed = 0;
      foreach (node[a].history[k]) begin
        sda_command c = node[a].history[k];
        if (c.push_cycle < t) pushed++;
        if (c.show_by <= t) lo++;
        if (c.finished && c.end_cycle < t) hi++;
      end
    endfunction

    // target

    function int held(int a);
      int k = 0;
      foreach (node[a].entries[i]) if (!node[a].entries[i].answered) k++;
      return k;
    endfunction

    function void request_taken(int a, sda_req_t m, longint t);
      sda_node_state n = node[a];
      sda_entry e;
      check(held(a) < tq_depth, $sformatf(
            "node %0d took %s with %0d entries held", n.id, req_str(m), held(a)));
      e = new();
      e.req = m;
      e.accept = t;
      e.bad = malformed(m.kind, m.vmid_valid);
      if (!e.bad) expand(m, e.fences);
      if (!e.bad && e.fences.size() == 0) e.applied = t;
      n.entries.push_back(e);
      n.requests_taken++;
      if (m.addr_valid && m.count == range_limit()) hit("range_count_at_limit");
      if (m.addr_valid && m.count == 0) hit("range_count_zero_at_target");
      if (e.bad) hit("malformed_request_at_target");
    endfunction

    // An entry reaches its limit at accept + TIMEOUT unless drained before
    function longint limit_cycle(sda_node_state n, sda_entry e);
      return e.limit_at;
    endfunction

    // TIMEOUT as it was in cycle c; a write changes it from the next cycle
    function longint timeout_in(sda_node_state n, longint c);
      return c > n.timeout_write ? longint'(n.timeout) : longint'(n.timeout_old);
    endfunction

    function void hart_fence_taken(int a, sda_fence_t f);
      node[a].hart_owed.push_back(f);
      node[a].hart_fences++;
    endfunction

    // A fence enters the TLB: the hart's own or the next of the oldest job.
    // shown is the cycle it was first presented.
    function void tlb_fence_taken(int a, sda_fence_t f, longint t, longint shown);
      sda_node_state n = node[a];
      sda_entry prior = null;
      if (n.hart_owed.size() != 0 && fence_equal(n.hart_owed[0], f)) begin
        void'(n.hart_owed.pop_front());
        n.tlb_owner = 1;
        n.tlb_entry = null;
        return;
      end
      n.tlb_owner = 2;
      n.tlb_entry = null;
      foreach (n.entries[k]) begin
        sda_entry e = n.entries[k];
        if (e.answered || e.bad || e.fences.size() == 0) continue;
        if (e.tlb_sent < e.fences.size() && fence_equal(e.fences[e.tlb_sent], f)) begin
          // an equal fence of a later entry, when this one is past its limit
          if (shown > e.limit_at && later_fence_match(n, k, f)) continue;
          check(shown <= limit_cycle(n, e), $sformatf(
                "node %0d: TLB fence %s of %s presented in cycle %0d, after its limit in cycle %0d (accepted %0d, TIMEOUT %0d, written in %0d from %0d)",
                n.id,
                fence_str(
                    f
                ),
                req_str(
                    e.req
                ),
                shown,
                e.limit_at,
                e.accept,
                n.timeout,
                n.timeout_write,
                n.timeout_old
                ));
          if (e.tlb_sent == 0 && prior != null)
            check((prior.applied >= 0 && prior.applied < shown) || limit_cycle(n, prior) <= shown,
                  $sformatf(
                  "node %0d: first fence of %s presented before %s was applied",
                  n.id,
                  req_str(
                      e.req
                  ),
                  req_str(
                      prior.req
                  )
                  ));
          check(n.flush_due.size() + n.l1_open.size() <= 1 || pending_at_limit(n, shown), $sformatf(
                "node %0d: TLB fence %s presented with two L1 flushes outstanding (%0d to present, %0d open)",
                n.id,
                fence_str(
                    f
                ),
                n.flush_due.size(),
                n.l1_open.size()
                ));
          if (shown == n.hart_ack_cycle + 1) hit("sequencer_fence_right_after_hart_fence");
          e.tlb_sent++;
          n.tlb_entry = e;
          if (f.addr_valid) n.page_fences++;
          else n.whole_fences++;
          if (f.addr_valid) hit($sformatf("target_fence_type%0d_page", f.kind));
          else hit($sformatf("target_fence_type%0d_whole", f.kind));
          return;
        end
        // only an entry at its limit may be left unfinished
        if (e.applied < 0 && limit_cycle(n, e) > shown) break;
        prior = e;
      end
      fail($sformatf(
           "node %0d: TLB fence %s matches no hart fence and no queued job%s",
           n.id,
           fence_str(
               f
           ),
           next_job_str(
               n
           )
           ));
    endfunction

    function bit later_fence_match(sda_node_state n, int from, sda_fence_t f);
      for (int k = from + 1; k < n.entries.size(); k++) begin
        sda_entry e = n.entries[k];
        if (e.answered || e.bad || e.tlb_sent >= e.fences.size()) continue;
        if (fence_equal(e.fences[e.tlb_sent], f)) return 1;
      end
      return 0;
    endfunction

    function bit pending_at_limit(sda_node_state n, longint t);
      foreach (n.flush_due[k]) if (limit_cycle(n, n.flush_due[k].entry) <= t) return 1;
      foreach (n.l1_open[k]) if (limit_cycle(n, n.l1_open[k]) <= t) return 1;
      return 0;
    endfunction

    function string next_job_str(sda_node_state n);
      foreach (n.entries[k]) begin
        sda_entry e = n.entries[k];
        if (e.answered || e.bad || e.tlb_sent == e.fences.size()) continue;
        return $sformatf(
            " (next expected %s of %s)", fence_str(e.fences[e.tlb_sent]), req_str(e.req)
        );
      end
      return " (no job expected)";
    endfunction

    // The TLB acknowledges the fence in flight; returns 1 when it was the hart's
    function bit tlb_fence_acked(int a, longint t);
      sda_node_state  n = node[a];
      sda_flush_due_t d;
      if (n.tlb_owner == 1) begin
        n.tlb_owner = 0;
        n.hart_ack_cycle = t;
        return 1;
      end
      if (n.tlb_owner == 2 && n.tlb_entry != null) begin
        n.tlb_entry.tlb_acked++;
        d.entry = n.tlb_entry;
        d.fence = n.tlb_entry.fences[n.tlb_entry.tlb_acked-1];
        d.ack_cycle = t;
        n.flush_due.push_back(d);
      end
      n.tlb_owner = 0;
      n.tlb_entry = null;
      return 0;
    endfunction

    // An L1 flush is accepted: the oldest acknowledged fence still to flush
    function void l1_flush_taken(int a, sda_fence_t f, longint t, longint shown);
      sda_node_state n = node[a];
      int pick = -1;
      n.l1_flushes++;

      // the oldest due flush, skipping only entries past their limit
      foreach (n.flush_due[k]) begin
        sda_flush_due_t d = n.flush_due[k];
        if (fence_equal(d.fence, f) && (shown <= d.entry.limit_at || pick < 0)) begin
          pick = k;
          if (shown <= d.entry.limit_at) break;
        end
        if (d.entry.limit_at > shown) break;
      end
      if (pick < 0) begin
        fail($sformatf(
             "node %0d: L1 flush %s does not follow an acknowledged TLB fence%s",
             n.id,
             fence_str(
                 f
             ),
             n.flush_due.size() != 0 ? $sformatf(
                 " (next due %s)", fence_str(n.flush_due[0].fence)
             ) : ""
             ));
        return;
      end
      begin
        sda_flush_due_t d = n.flush_due[pick];
        check(shown > d.ack_cycle, $sformatf(
              "node %0d: L1 flush %s presented before the cycle after its TLB acknowledge",
              n.id,
              fence_str(
                  f
              )
              ));
        check(shown <= d.entry.limit_at, $sformatf(
              "node %0d: L1 flush %s of %s presented in cycle %0d, after its limit in cycle %0d (accepted %0d, TIMEOUT %0d, written in %0d from %0d)",
              n.id,
              fence_str(
                  f
              ),
              req_str(
                  d.entry.req
              ),
              shown,
              d.entry.limit_at,
              d.entry.accept,
              n.timeout,
              n.timeout_write,
              n.timeout_old
              ));
        for (int k = 0; k < pick; k++) void'(n.flush_due.pop_front());
        void'(n.flush_due.pop_front());
        d.entry.l1_sent++;
        n.l1_open.push_back(d.entry);
      end
    endfunction

    function void l1_flush_acked(int a, longint t);
      sda_node_state n = node[a];
      sda_entry e;
      if (n.l1_open.size() == 0) return;
      e = n.l1_open.pop_front();
      e.l1_acked++;
      if (e.l1_acked == e.fences.size()) e.applied = t;
    endfunction

    function void drain_started(int a, longint t);
      node[a].drain_open  = 1;
      node[a].drain_start = t;
      node[a].drain_count++;
    endfunction

    function void drain_acked(int a, longint t);
      sda_node_state n = node[a];
      int batch = 0;
      if (!n.drain_open) return;
      n.drain_open = 0;
      foreach (n.entries[k]) begin
        sda_entry e = n.entries[k];
        if (e.applied >= 0 && e.applied < n.drain_start && e.drained < 0) e.drained = t;
        if (e.applied >= 0 && e.applied < n.drain_start && e.drained == t) batch++;
      end
      if (batch >= 2) hit("drain_batch_of_two_or_more");
      if (batch == 0) hit("drain_with_every_entry_gone");
    endfunction

    // A response leaves a target: the oldest unanswered entry, in order
    function void response_sent(int a, sda_rsp_t m, longint t, longint shown);
      sda_node_state n = node[a];
      sda_entry e = null;
      longint limit;
      foreach (n.entries[k]) begin
        if (!n.entries[k].answered) begin
          e = n.entries[k];
          break;
        end
      end
      if (e == null) begin
        fail($sformatf("node %0d sent %s with no request held", n.id, rsp_str(m)));
        return;
      end
      check(m.src == n.id && m.dst == e.req.src && m.gen == e.req.gen && m.op == e.req.op,
            $sformatf(
            "node %0d sent %s, the oldest held request is %s", n.id, rsp_str(m), req_str(e.req)));
      e.answered = 1;
      limit = limit_cycle(n, e);
      if (m.err) begin
        n.error_answers++;
        // one cycle either side of the limit is left to the design
        check(e.bad || shown + 1 >= limit, $sformatf(
              "node %0d answered %s with an error %0d cycles after acceptance, limit %0d",
              n.id,
              req_str(
                  e.req
              ),
              shown - e.accept,
              n.timeout
              ));
        if (!e.bad) begin
          n.limit_answers++;
          hit("limit_answer");
          if (e.l1_sent > e.l1_acked) hit("limit_with_l1_flush_open");
          if (e.tlb_acked > 0 && e.tlb_acked < e.fences.size()) hit("limit_in_mid_range");
          event_must(a, EV_TGT_LIMIT, shown);
        end
      end else begin
        check(!e.bad, $sformatf("node %0d answered malformed %s as done", n.id, req_str(e.req)));
        check(e.tlb_acked == e.fences.size() && e.l1_acked == e.fences.size(), $sformatf(
              "node %0d answered %s as done with %0d of %0d TLB and %0d L1 acknowledges",
              n.id,
              req_str(
                  e.req
              ),
              e.tlb_acked,
              e.fences.size(),
              e.l1_acked
              ));
        check(e.drained >= 0, $sformatf(
              "node %0d answered %s as done before a drain that rose after it was applied",
              n.id,
              req_str(
                  e.req
              )
              ));
        check(e.limit_at == NEVER || (e.drained >= 0 && e.drained <= e.limit_at), $sformatf(
              "node %0d answered %s as done though its drain ended after its limit",
              n.id,
              req_str(
                  e.req
              )
              ));
      end
      while (n.entries.size() != 0 && n.entries[0].answered) void'(n.entries.pop_front());
    endfunction

    // register reads

    function void read_check(int a, bit [11:0] addr, bit [31:0] data, longint t);
      sda_node_state n = node[a];
      bit [31:0] want;
      bit known = 1;
      case (addr)
        A_CMD_TYPE: want = n.stage_type & 32'h133;
        A_CMD_ASID: want = n.stage_asid & 32'hffff;
        A_CMD_VMID: want = n.stage_vmid & 32'h3fff;
        A_CMD_START_LO: want = n.stage_start_lo;
        A_CMD_START_HI: want = n.stage_start_hi & 32'hf_ffff;
        A_CMD_COUNT: want = n.stage_count;
        A_CMD_MASK: want = n.stage_mask[0] & mask_word_bits(0);
        A_CMD_MASK + 4: want = n.stage_mask[1] & mask_word_bits(1);
        A_IRQ_ENABLE: want = 32'(n.irq_enable);
        A_GEN: want = n.gen & field_mask(gen_w);
        A_TIMEOUT: want = n.timeout;
        A_RANGE_MAX: want = n.range_max;
        A_NODE_ID: want = n.id;
        A_CONFIG: want = ops | (cq_depth << 8) | (tq_depth << 16) | (pages_w << 24);
        A_NODES: want = nodes;
        A_PUSH: want = 0;
        A_DONE: begin
          longint lo, hi, pushed;
          known = 0;
          done_bounds(a, t, lo, hi, pushed);
          check(longint'(data) >= lo && longint'(data) <= hi, $sformatf(
                "node %0d: DONE reads %0d, the model allows %0d to %0d", n.id, data, lo, hi));
        end
        A_EVENT: begin
          bit [7:0] need;
          bit [7:0] may;
          known = 0;
          need  = events_required(a, t);
          may   = events_allowed(a, t);
          check(data[31:8] == 0, $sformatf("node %0d: EVENT reads %h", n.id, data));
          for (int b = 0; b < EVENTS; b++) begin
            check(!need[b] || data[b], $sformatf(
                  "node %0d: EVENT.%s clear, expected set", n.id, event_name(b)));
            check(!data[b] || may[b], $sformatf(
                  "node %0d: EVENT.%s set unexpectedly", n.id, event_name(b)));
          end
        end
        A_STATUS: begin
          longint lo, hi, pushed;
          known = 0;
          done_bounds(a, t, lo, hi, pushed);
          check(data[31:11] == 0, $sformatf("node %0d: STATUS reads %h", n.id, data));
          check(data[ST_GEN_NEEDED] == !n.gen_written, $sformatf(
                "node %0d: STATUS.GEN_NEEDED %0d with GEN %s",
                n.id,
                data[ST_GEN_NEEDED],
                n.gen_written ? "written" : "not written"
                ));
          if (n.hold_set >= 0 && n.hold_set + lat <= t)
            check(data[ST_GEN_HOLD], $sformatf(
                  "node %0d: STATUS.GEN_HOLD clear after a time-out", n.id));
          if (n.hold_set < 0 && !any_time_out_near(a, t))
            check(!data[ST_GEN_HOLD], $sformatf(
                  "node %0d: STATUS.GEN_HOLD set with no time-out", n.id));
          check(longint'(data[7:0]) >= pushed - hi && longint'(data[7:0]) <= pushed - lo, $sformatf(
                "node %0d: STATUS.PENDING %0d, the model allows %0d to %0d",
                n.id,
                data[7:0],
                pushed - hi,
                pushed - lo
                ));
          if (n.queued.size() < cq_depth)
            check(!data[ST_CQ_FULL], $sformatf(
                  "node %0d: STATUS.CQ_FULL with %0d commands waiting", n.id, n.queued.size()));
        end
        A_TIMEOUT_NODE: begin
          known = 0;
          check(record_allowed(n.timeout_node, t, data), $sformatf(
                "node %0d: TIMEOUT_NODE reads %0d, last recorded %0d",
                n.id,
                data,
                n.timeout_node[$].value
                ));
        end
        A_ERROR_NODE: begin
          known = 0;
          check(
              record_allowed(n.error_node, t, data), $sformatf(
              "node %0d: ERROR_NODE reads %0d, last recorded %0d", n.id, data, n.error_node[$].value
              ));
        end
        default: want = 0;
      endcase
      if (known)
        check(data == want, $sformatf(
              "node %0d: register %03h reads %h, expected %h", n.id, addr, data, want));
    endfunction

    // a time-out since the last GEN write may not yet be known to the model
    // while a request of the operation waits for the fabric
    function bit any_time_out_near(int a, longint t);
      sda_node_state n = node[a];
      if (n.timeout == 0) return 0;
      foreach (n.queued[k]) if (n.queued[k].push_cycle + n.timeout <= t) return 1;
      return 0;
    endfunction

    function bit [31:0] mask_word_bits(int w);
      if (nodes >= 32 * (w + 1)) return 32'hffff_ffff;
      if (nodes <= 32 * w) return 0;
      return (32'h1 << (nodes - 32 * w)) - 1;
    endfunction

    // register writes, byte by byte

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
      for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
      return old;
    endfunction

    function void write(int a, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit slverr,
                        longint t);
      sda_node_state n = node[a];
      if (addr != A_PUSH)
        check(!slverr, $sformatf("node %0d: PSLVERR on a write to %03h", n.id, addr));
      case (addr)
        A_CMD_TYPE: n.stage_type = merge(n.stage_type, data, strb);
        A_CMD_ASID: n.stage_asid = merge(n.stage_asid, data, strb);
        A_CMD_VMID: n.stage_vmid = merge(n.stage_vmid, data, strb);
        A_CMD_START_LO: n.stage_start_lo = merge(n.stage_start_lo, data, strb);
        A_CMD_START_HI: n.stage_start_hi = merge(n.stage_start_hi, data, strb);
        A_CMD_COUNT: n.stage_count = merge(n.stage_count, data, strb);
        A_CMD_MASK: n.stage_mask[0] = merge(n.stage_mask[0], data, strb);
        A_CMD_MASK + 4: n.stage_mask[1] = merge(n.stage_mask[1], data, strb);
        A_PUSH: push(a, slverr, t);
        A_EVENT: if (strb[0]) event_clear(a, data[7:0], t);
        A_IRQ_ENABLE:
        if (strb[0]) begin
          n.irq_enable = data[7:0];
          n.irq_change = t;
        end
        A_GEN: begin
          // every write counts as a GEN write, whatever its strobes
          n.gen = merge(n.gen, data, strb) & field_mask(gen_w);
          n.gen_written = 1;
          if (n.live.size() != 0) hit("gen_write_with_operations_live");
          n.gen_write_cycle = t;
          if (n.hold_set < t) n.hold_set = -1;
          n.gens_used.push_back(int'(n.gen));
          n.timeout_gen_cycle.delete(int'(n.gen));
        end
        A_TIMEOUT: begin
          n.timeout_old = timeout_in(n, t);
          n.timeout_write = t;
          n.timeout = merge(n.timeout, data, strb) & field_mask(timeout_w);
        end
        A_RANGE_MAX: begin
          n.range_max = merge(n.range_max, data, strb);
          if (n.range_max > range_limit()) n.range_max = range_limit();
        end
        default: ;
      endcase
    endfunction

    // irq in cycle c+1 follows EVENT and IRQ_ENABLE of cycle c exactly
    function void irq_after_read(int a, bit [7:0] event_value, bit irq_next);
      bit want = |(event_value & node[a].irq_enable);
      check(irq_next == want, $sformatf(
            "node %0d: irq %0d in the cycle after EVENT read %b with IRQ_ENABLE %b",
            node[a].id,
            irq_next,
            event_value,
            node[a].irq_enable
            ));
    endfunction

    function void irq_check(int a, bit irq, longint t);
      bit [7:0] need = events_required(a, t) & node[a].irq_enable;
      bit [7:0] may = events_allowed(a, t) & node[a].irq_enable;
      if (t < node[a].irq_change + lat) return;
      if (need != 0)
        check(irq, $sformatf("node %0d: irq low with enabled events %b pending", node[a].id, need));
      if (may == 0 && irq)
        fail($sformatf("node %0d: irq high with no enabled event possible", node[a].id));
    endfunction

    function void report_cover();
      string line = "  cover:";
      foreach (points[k]) line = {line, $sformatf(" %s=%0d", k, points[k])};
      $display("%s", line);
    endfunction

    function void report();
      foreach (node[a]) begin
        sda_node_state n = node[a];
        $display(
            "  node %0d: %0d pushes, %0d completed, %0d timed out, %0d requests sent, %0d taken, %0d page and %0d whole fences, %0d hart fences, %0d L1 flushes, %0d drains, %0d limit and %0d error answers, %0d stray",
            n.id, n.pushes, n.completed, n.timeouts, n.requests_sent, n.requests_taken,
            n.page_fences, n.whole_fences, n.hart_fences, n.l1_flushes, n.drain_count,
            n.limit_answers, n.error_answers, n.stray_seen);
      end
    endfunction

  endclass

endpackage
// verilator lint_on DECLFILENAME
