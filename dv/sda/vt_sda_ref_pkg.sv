// Shootdown agent reference model

// verilator lint_off DECLFILENAME
package vt_sda_ref_pkg;

  localparam int MAX_NODES = 64;
  localparam int MAX_AGENTS = 16;

  // cycles allowed between a handshake and the register or counter it moves
  localparam int LAT = 4;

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
    mask_t sent;
    mask_t answered;
    int next_dst;
    longint first_req = NEVER;
    longint last_req;
    longint may_done = NEVER;
    longint must_done = NEVER;
    bit finished;
    bit timed_out;
    bit error_answer;
    bit ambiguous;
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
    bit drained;
    bit bad;
    bit answered;
  endclass

  // A sequencer fence between its TLB acknowledge and its L1 flush
  typedef struct {
    sda_entry entry;
    sda_fence_t fence;
    longint ack_cycle;
  } sda_flush_due_t;

  typedef struct {
    longint start;
    longint ack;
  } sda_drain_t;

  // What one agent holds, as the model sees it
  class sda_node_state;
    int index;
    int id;

    // registers
    bit gen_written;
    longint gen_write_cycle;
    bit [7:0] gen;
    int gens_used[$];
    bit [31:0] timeout;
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
    int timeout_nodes[$];
    int error_nodes[$];

    // initiator
    sda_command queued[$];
    sda_command live[$];
    sda_command history[$];
    longint hold_must = NEVER;
    longint hold_last = -1;
    bit timeout_seen;
    longint timeout_gen_cycle[int];
    longint last_req_cycle = -1;

    // target
    sda_entry entries[$];
    sda_flush_due_t flush_due[$];
    sda_entry l1_open[$];
    sda_drain_t drains[$];
    bit drain_open;
    longint drain_start;
    sda_fence_t hart_owed[$];
    int tlb_owner;
    sda_entry tlb_entry;

    // counters for the report
    int pushes;
    int completed;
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
    int unsigned range_max_reset;
    int unsigned timeout_reset;
    int agent_of[int];
    sda_node_state node[];
    int errors;
    int next_id;
    longint cycle;
    bit quiet_stray;

    function new(int agent_count, int node_ids[], int nodes_param, int ops_param, int cq_param,
                 int tq_param, int pages_param, int gen_param, int unsigned range_max_param,
                 int unsigned timeout_param);
      agents = agent_count;
      nodes = nodes_param;
      ops = ops_param;
      cq_depth = cq_param;
      tq_depth = tq_param;
      pages_w = pages_param;
      gen_w = gen_param;
      range_max_reset = range_max_param;
      timeout_reset = timeout_param;
      node = new[agents];
      for (int a = 0; a < agents; a++) begin
        node[a] = new(a, node_ids[a]);
        agent_of[node_ids[a]] = a;
        reset_node(a, 0);
      end
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 30) $display("ERROR model cycle %0d: %s", cycle, text);
    endfunction

    function void check(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    function int unsigned range_limit();
      return (1 << pages_w) - 1;
    endfunction

    function mask_t present_mask();
      mask_t m = '0;
      for (int a = 0; a < agents; a++) m[node[a].id] = 1'b1;
      return m;
    endfunction

    // reset

    function void reset_node(int a, longint now);
      sda_node_state n = node[a];
      n.gen_written = 0;
      n.gen_write_cycle = now;
      n.gen = '0;
      n.timeout = timeout_reset;
      n.range_max = range_max_reset;
      n.irq_enable = '0;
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
      n.timeout_nodes.delete();
      n.error_nodes.delete();
      foreach (n.live[k]) n.live[k].finished = 1;
      n.queued.delete();
      n.live.delete();
      n.history.delete();
      n.hold_must = NEVER;
      n.hold_last = -1;
      n.timeout_seen = 0;
      n.timeout_gen_cycle.delete();
      n.gens_used.delete();
      n.entries.delete();
      n.flush_due.delete();
      n.l1_open.delete();
      n.drains.delete();
      n.drain_open = 0;
      n.hart_owed.delete();
      n.tlb_owner = 0;
      n.tlb_entry = null;
    endfunction

    // events

    function void event_must(int a, int b, longint t);
      sda_node_state n = node[a];
      if (n.ev_must[b] == NEVER) n.ev_must[b] = t;
      if (t > n.ev_may[b]) n.ev_may[b] = t;
    endfunction

    function void event_may(int a, int b, longint t);
      if (t > node[a].ev_may[b]) node[a].ev_may[b] = t;
    endfunction

    function void event_clear(int a, bit [7:0] bits, longint t);
      sda_node_state n = node[a];
      for (int b = 0; b < EVENTS; b++) begin
        if (!bits[b]) continue;
        n.ev_clear[b] = t;
        n.irq_change  = t;
        // an event that lands in the write's own cycles may survive the clear
        if (n.ev_must[b] != NEVER && n.ev_must[b] >= t - LAT) event_may(a, b, n.ev_must[b]);
        n.ev_must[b] = NEVER;
      end
    endfunction

    function bit [7:0] events_required(int a, longint t);
      bit [7:0] v = '0;
      for (int b = 0; b < EVENTS; b++) v[b] = node[a].ev_must[b] + LAT <= t;
      return v;
    endfunction

    function bit [7:0] events_allowed(int a, longint t);
      bit [7:0] v = '0;
      for (int b = 0; b < EVENTS; b++)
      v[b] = node[a].ev_must[b] != NEVER || node[a].ev_may[b] >= node[a].ev_clear[b] - LAT;
      return v;
    endfunction

    // initiator

    function sda_command find_live(int a, bit [7:0] gen, int op);
      foreach (node[a].live[k]) begin
        if (node[a].live[k].gen == gen && node[a].live[k].op == op) return node[a].live[k];
      end
      return null;
    endfunction

    function void finish(sda_command c, longint t_may, longint t_must);
      c.may_done  = t_may;
      c.must_done = t_must;
      c.finished  = 1;
      node[c.node].completed++;
      foreach (node[c.node].live[k]) begin
        if (node[c.node].live[k] == c) begin
          node[c.node].live.delete(k);
          break;
        end
      end
    endfunction

    function int lowest(mask_t m);
      for (int k = 0; k < MAX_NODES; k++) if (m[k]) return k;
      return -1;
    endfunction

    // A write to PUSH: its outcome, checked against PSLVERR
    function void push(int a, bit slverr, longint t);
      sda_node_state n = node[a];
      sda_cmd_t c;
      sda_command r;
      mask_t targets;
      int unstarted;
      int started_live;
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
        return;
      end
      if ((c.addr_valid && c.count == 0) || targets == 0) begin
        check(!slverr, $sformatf("node %0d: empty PUSH refused", n.id));
        r = new();
        r.id = next_id++;
        r.node = a;
        r.cmd = c;
        r.push_cycle = t;
        finish(r, t, t + LAT);
        n.history.push_back(r);
        event_must(a, EV_COMPLETE, t);
        return;
      end

      unstarted = n.queued.size();
      started_live = 0;
      foreach (n.live[k]) begin
        sda_command l = n.live[k];
        if (!(may_time_out(
                l, t
            ) || l.ambiguous || (l.sent == l.targets && l.answered == l.targets)))
          started_live++;
      end
      if (unstarted < cq_depth)
        check(!slverr, $sformatf(
              "node %0d: PUSH refused with %0d commands waiting for an operation", n.id, unstarted
              ));
      if (unstarted >= cq_depth + ops - started_live)
        check(slverr, $sformatf(
              "node %0d: PUSH accepted with %0d commands queued and %0d operations sending",
              n.id,
              unstarted,
              started_live
              ));
      if (slverr) begin
        event_must(a, EV_CQ_FULL, t);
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

    // A request leaves an initiator
    function void request_sent(int a, sda_req_t m, longint t);
      sda_node_state n = node[a];
      sda_command c;
      int expect_dst;
      n.requests_sent++;
      check(m.src == n.id, $sformatf("node %0d sent %s with a wrong source", n.id, req_str(m)));
      check(n.last_req_cycle != t, $sformatf("node %0d sent two requests in one cycle", n.id));
      n.last_req_cycle = t;
      c = find_live(a, m.gen, m.op);

      // a slot whose fan-out is over can only be taken again once it completed
      if (c != null && c.sent == c.targets) begin
        check(c.answered == c.targets, $sformatf(
              "node %0d: operation %0d of generation %0d reused before every answer arrived (%s)",
              n.id,
              m.op,
              m.gen,
              req_str(
                  m
              )
              ));
        finish(c, c.last_req, t);
        c = null;
      end

      if (c == null) begin
        if (n.queued.size() == 0) begin
          fail($sformatf("node %0d sent %s with no command waiting", n.id, req_str(m)));
          return;
        end
        c = n.queued.pop_front();
        c.started = 1;
        c.gen = m.gen;
        c.op = m.op;
        c.first_req = t;
        check(m.op < ops, $sformatf("node %0d: operation index %0d out of range", n.id, m.op));
        check(m.gen == n.gen || (c.push_cycle < n.gen_write_cycle + LAT && in_list(
              n.gens_used, 32'(m.gen))), $sformatf(
              "node %0d: new operation carries generation %0d, GEN holds %0d", n.id, m.gen, n.gen));
        // a command pushed after a time-out cannot have taken its operation before it
        if (n.timeout_gen_cycle.exists(m.gen))
          check(c.push_cycle <= n.timeout_gen_cycle[m.gen] + LAT, $sformatf(
                "node %0d: operation of generation %0d started after that generation timed out and before GEN was written",
                n.id,
                m.gen
                ));
        n.live.push_back(c);
      end

      expect_dst = lowest(c.targets & ~c.sent);
      check(m.dst == expect_dst, $sformatf(
            "node %0d: %s, expected the lowest unsent target %0d", n.id, req_str(m), expect_dst));
      if (m.dst < 0 || m.dst >= MAX_NODES || !c.targets[m.dst]) return;
      check(
          body_equal(m, c.body, pages_w), $sformatf(
          "node %0d: %s does not carry the converted command %s", n.id, req_str(m), req_str(c.body)
          ));
      c.sent[m.dst] = 1'b1;
      c.last_req = t;
    endfunction

    // A response reaches an initiator
    function void response_taken(int a, sda_rsp_t m, longint t);
      sda_node_state n = node[a];
      sda_command c;
      bit possible;
      c = find_live(a, m.gen, m.op);
      possible = c != null && m.src >= 0 && m.src < MAX_NODES && c.sent[m.src] &&
          !c.answered[m.src];
      if (!possible) begin
        n.stray_seen++;
        event_must(a, EV_STRAY, t);
        return;
      end
      if (may_time_out(c, t)) begin
        // the answer meets the time-out, and either may win
        c.ambiguous = 1;
        n.timeout_nodes.push_back(lowest(c.targets & ~c.answered));
        if (m.err) n.error_nodes.push_back(m.src);
        n.hold_last = t;
        event_may(a, EV_STRAY, t);
        event_may(a, EV_COMPLETE, t);
        if (m.err) event_may(a, EV_ERR_ANSWER, t);
        c.answered[m.src] = 1'b1;
        return;
      end
      c.answered[m.src] = 1'b1;
      if (m.err) begin
        c.error_answer = 1;
        event_must(a, EV_ERR_ANSWER, t);
        n.error_nodes.push_back(m.src);
      end
      if (c.answered == c.targets) begin
        event_must(a, EV_COMPLETE, t);
        finish(c, t, t + LAT);
      end
    endfunction

    function bit may_time_out(sda_command c, longint t);
      int unsigned limit = node[c.node].timeout;
      return limit != 0 && c.started && t + LAT >= c.push_cycle + limit;
    endfunction

    // time-outs that must have happened by now
    function void tick(longint t);
      cycle = t;
      for (int a = 0; a < agents; a++) begin
        sda_node_state n = node[a];
        int unsigned   limit = n.timeout;
        for (int k = n.live.size() - 1; k >= 0; k--) begin
          sda_command c = n.live[k];
          if (c.ambiguous && c.answered == c.targets && c.sent == c.targets) begin
            event_may(a, EV_COMPLETE, t);
            event_may(a, EV_TIMEOUT, t);
            n.hold_last = t;
            finish(c, c.push_cycle + limit - LAT, t + LAT);
            continue;
          end
          if (limit == 0 || c.first_req == NEVER || t < c.first_req + limit + LAT) continue;
          c.timed_out = 1;
          n.timeout_nodes.push_back(lowest(c.targets & ~c.answered));
          n.timeout_seen = 1;
          event_must(a, EV_TIMEOUT, t - LAT);
          event_must(a, EV_COMPLETE, t - LAT);
          if (n.hold_must == NEVER && c.push_cycle + limit > n.gen_write_cycle + 2 * LAT)
            n.hold_must = t;
          n.hold_last = t;
          n.timeout_gen_cycle[c.gen] = t;
          finish(c, c.push_cycle + limit - LAT, t);
        end
        foreach (n.live[k]) if (may_time_out(n.live[k], t)) n.hold_last = t;
      end
    endfunction

    // DONE and PENDING bounds

    function void done_bounds(int a, longint t, output longint lo, output longint hi);
      lo = 0;
      hi = 0;
      foreach (node[a].history[k]) begin
        sda_command c = node[a].history[k];
        if (c.must_done <= t) lo++;
        if (c.may_done <= t || may_time_out(
                c, t
            ) || c.ambiguous || (c.started && c.answered == c.targets && c.sent == c.targets))
          hi++;
      end
    endfunction

    // target

    function void request_taken(int a, sda_req_t m, longint t);
      sda_node_state n = node[a];
      sda_entry e;
      int held = 0;
      foreach (n.entries[k]) if (!n.entries[k].answered) held++;
      check(held < tq_depth, $sformatf(
            "node %0d took %s with %0d entries held", n.id, req_str(m), held));
      check(m.dst == n.id, $sformatf("node %0d took %s addressed elsewhere", n.id, req_str(m)));
      e = new();
      e.req = m;
      e.accept = t;
      e.bad = malformed(m.kind, m.vmid_valid);
      if (!e.bad) expand(m, e.fences);
      if (!e.bad && e.fences.size() == 0) e.applied = t;
      n.entries.push_back(e);
      n.requests_taken++;
    endfunction

    function bit at_limit(sda_node_state n, sda_entry e, longint t);
      return n.timeout != 0 && t + 1 >= e.accept + n.timeout;
    endfunction

    function void hart_fence_taken(int a, sda_fence_t f);
      node[a].hart_owed.push_back(f);
      node[a].hart_fences++;
    endfunction

    // A fence enters the TLB: the hart's own or the next of the oldest job
    function void tlb_fence_taken(int a, sda_fence_t f, longint t);
      sda_node_state n = node[a];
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
        if (e.answered || e.bad || e.tlb_sent == e.fences.size()) continue;
        if (fence_equal(e.fences[e.tlb_sent], f)) begin
          e.tlb_sent++;
          n.tlb_entry = e;
          if (f.addr_valid) n.page_fences++;
          else n.whole_fences++;
          return;
        end
        // only an entry at its limit may be left unfinished
        if (!at_limit(n, e, t)) break;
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
    function void l1_flush_taken(int a, sda_fence_t f, longint t);
      sda_node_state n = node[a];
      n.l1_flushes++;
      while (n.flush_due.size() != 0) begin
        sda_flush_due_t d = n.flush_due[0];
        if (fence_equal(d.fence, f)) begin
          check(t >= d.ack_cycle, $sformatf(
                "node %0d: L1 flush %s accepted before its TLB acknowledge", n.id, fence_str(f)));
          void'(n.flush_due.pop_front());
          d.entry.l1_sent++;
          n.l1_open.push_back(d.entry);
          return;
        end
        if (!at_limit(n, d.entry, t)) break;
        void'(n.flush_due.pop_front());
      end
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
      if (!n.drain_open) return;
      n.drain_open = 0;
      foreach (n.entries[k]) begin
        if (n.entries[k].applied >= 0 && n.entries[k].applied < n.drain_start)
          n.entries[k].drained = 1;
      end
    endfunction

    // A response leaves a target: the oldest unanswered entry, in order
    function void response_sent(int a, sda_rsp_t m, longint t);
      sda_node_state n = node[a];
      sda_entry e = null;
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
      if (m.err) begin
        n.error_answers++;
        check(e.bad || at_limit(n, e, t), $sformatf(
              "node %0d answered %s with an error after %0d cycles, limit %0d",
              n.id,
              req_str(
                  e.req
              ),
              t - e.accept,
              n.timeout
              ));
        if (!e.bad) begin
          n.limit_answers++;
          event_must(a, EV_TGT_LIMIT, t);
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
        check(e.drained, $sformatf(
              "node %0d answered %s as done before a drain that started after it was applied",
              n.id,
              req_str(
                  e.req
              )
              ));
      end
      while (n.entries.size() != 0 && n.entries[0].answered) void'(n.entries.pop_front());
    endfunction

    // A target entry at its limit must have been answered or be finishing
    function int oldest_age(int a, longint t);
      foreach (node[a].entries[k])
      if (!node[a].entries[k].answered) return int'(t - node[a].entries[k].accept);
      return 0;
    endfunction

    // register reads

    function void read_check(int a, bit [11:0] addr, bit [31:0] data, bit irq, longint t);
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
        A_CMD_MASK + 4: want = nodes > 32 ? n.stage_mask[1] & mask_word_bits(1) : 0;
        A_IRQ_ENABLE: want = 32'(n.irq_enable);
        A_GEN: want = 32'(n.gen) & ((1 << gen_w) - 1);
        A_TIMEOUT: want = n.timeout;
        A_RANGE_MAX: want = n.range_max;
        A_NODE_ID: want = n.id;
        A_CONFIG: want = ops | (cq_depth << 8) | (tq_depth << 16) | (pages_w << 24);
        A_NODES: want = nodes;
        A_PUSH: want = 0;
        A_DONE: begin
          longint lo, hi;
          known = 0;
          done_bounds(a, t, lo, hi);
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
            check(!data[b] || may[b] || need[b], $sformatf(
                  "node %0d: EVENT.%s set unexpectedly", n.id, event_name(b)));
          end
        end
        A_STATUS: begin
          known = 0;
          check(data[ST_GEN_NEEDED] == !n.gen_written || n.gen_write_cycle + LAT > t, $sformatf(
                "node %0d: STATUS.GEN_NEEDED %0d with GEN %s",
                n.id,
                data[ST_GEN_NEEDED],
                n.gen_written ? "written" : "not written"
                ));
          if (n.hold_must + LAT <= t && n.gen_write_cycle < n.hold_must)
            check(data[ST_GEN_HOLD], $sformatf(
                  "node %0d: STATUS.GEN_HOLD clear after a time-out", n.id));
          if (n.hold_last + LAT < n.gen_write_cycle && n.gen_write_cycle + LAT <= t)
            check(!data[ST_GEN_HOLD], $sformatf(
                  "node %0d: STATUS.GEN_HOLD set with no time-out", n.id));
          check(data[7:0] <= longint'(n.queued.size() + n.live.size()) || pending_recent(a, t),
                $sformatf(
                "node %0d: STATUS.PENDING %0d, the model holds %0d queued and %0d live",
                n.id,
                data[7:0],
                n.queued.size(),
                n.live.size()
                ));
          check(data[7:0] != 0 || n.queued.size() + n.live.size() == 0 || pending_recent(a, t
                ) || all_live_may_end(a, t), $sformatf(
                "node %0d: STATUS.PENDING 0 with %0d queued and %0d live",
                n.id,
                n.queued.size(),
                n.live.size()
                ));
        end
        A_TIMEOUT_NODE: begin
          known = 0;
          check((data == 0 && !n.timeout_seen) || in_list(n.timeout_nodes, data), $sformatf(
                "node %0d: TIMEOUT_NODE reads %0d", n.id, data));
        end
        A_ERROR_NODE: begin
          known = 0;
          check((data == 0 && n.error_nodes.size() == 0) || in_list(n.error_nodes, data), $sformatf(
                "node %0d: ERROR_NODE reads %0d", n.id, data));
        end
        default: want = 0;
      endcase
      if (known)
        check(data == want, $sformatf(
              "node %0d: register %03h reads %h, expected %h", n.id, addr, data, want));
    endfunction

    function bit [31:0] mask_word_bits(int w);
      if (nodes >= 32 * (w + 1)) return 32'hffff_ffff;
      if (nodes <= 32 * w) return 0;
      return (32'h1 << (nodes - 32 * w)) - 1;
    endfunction

    function bit in_list(int list[$], bit [31:0] v);
      foreach (list[k]) if (list[k] == v) return 1;
      return 0;
    endfunction

    function bit pending_recent(int a, longint t);
      foreach (node[a].history[k]) begin
        sda_command c = node[a].history[k];
        if (c.push_cycle + LAT > t) return 1;
        if (c.finished && c.must_done + LAT > t) return 1;
      end
      return 0;
    endfunction

    function bit all_live_may_end(int a, longint t);
      if (node[a].queued.size() != 0) return 0;
      foreach (node[a].live[k]) begin
        sda_command c = node[a].live[k];
        if (!(may_time_out(
                c, t
            ) || c.ambiguous || (c.sent == c.targets && c.answered == c.targets)))
          return 0;
      end
      return 1;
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
        A_CMD_MASK + 4: if (nodes > 32) n.stage_mask[1] = merge(n.stage_mask[1], data, strb);
        A_PUSH: push(a, slverr, t);
        A_EVENT: if (strb[0]) event_clear(a, data[7:0], t);
        A_IRQ_ENABLE:
        if (strb[0]) begin
          n.irq_enable = data[7:0];
          n.irq_change = t;
        end
        A_GEN: begin
          if (strb[0]) begin
            n.gen = data[7:0] & 8'((1 << gen_w) - 1);
            n.gen_written = 1;
            n.gen_write_cycle = t;
            n.hold_must = NEVER;
            n.gens_used.push_back(int'(n.gen));
            n.timeout_gen_cycle.delete(n.gen);
          end
        end
        A_TIMEOUT: n.timeout = merge(n.timeout, data, strb) & 32'h00ff_ffff;
        A_RANGE_MAX: begin
          n.range_max = merge(n.range_max, data, strb);
          if (n.range_max > range_limit()) n.range_max = range_limit();
        end
        default: ;
      endcase
    endfunction

    // irq follows EVENT and IRQ_ENABLE
    function void irq_check(int a, bit irq, longint t);
      bit [7:0] need = events_required(a, t) & node[a].irq_enable;
      bit [7:0] may = events_allowed(a, t) & node[a].irq_enable;
      if (t < node[a].irq_change + LAT) return;
      if (need != 0)
        check(irq, $sformatf("node %0d: irq low with enabled events %b pending", node[a].id, need));
      if (may == 0 && irq)
        fail($sformatf("node %0d: irq high with no enabled event possible", node[a].id));
    endfunction

    function void report();
      foreach (node[a]) begin
        sda_node_state n = node[a];
        $display(
            "  node %0d: %0d pushes, %0d completed, %0d requests sent, %0d taken, %0d page and %0d whole fences, %0d hart fences, %0d L1 flushes, %0d drains, %0d limit and %0d error answers, %0d stray",
            n.id, n.pushes, n.completed, n.requests_sent, n.requests_taken, n.page_fences,
            n.whole_fences, n.hart_fences, n.l1_flushes, n.drain_count, n.limit_answers,
            n.error_answers, n.stray_seen);
      end
    endfunction

  endclass

endpackage
// verilator lint_on DECLFILENAME
