// Veldt-TLB top-level testbench types

// verilator lint_off DECLFILENAME
package vt_tb_pkg;

  import vt_model_pkg::*;

  typedef struct packed {
    vt_context_t ctx;
    bit [VPN_W-1:0] vpn;
    vt_attr_t attr;
  } vt_l1_req_t;

  // one request as the L1 model holds it across reissues
  typedef struct {
    vt_l1_req_t req;
    int tag;
    int retries;
    bit accepted_once;
    longint unsigned first_accept;
  } vt_l1_item_t;

  // answer kept for a directed request
  typedef struct {
    bit done;
    bit dropped;
    int lane;
    vt_rsp_t rsp;
    int retries;
    longint unsigned cycle;
  } vt_l1_answer_t;

  // acceptance or answer, kept while an agent traces
  typedef struct {
    longint unsigned cycle;
    bit accept;
    int lane;
    bit [ID_W-1:0] id;
    bit [VPN_W-1:0] vpn;
    bit [ST_W-1:0] status;
  } vt_l1_event_t;

  function automatic vt_l1_req_t make_req(vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr);
    vt_l1_req_t r;
    r.ctx  = ctx;
    r.vpn  = vpn;
    r.attr = attr;
    return r;
  endfunction

  function automatic vt_fence_t make_fence(
      bit [FT_W-1:0] kind, bit addr_valid = 0, bit [VPN_W-1:0] addr = 0, bit asid_valid = 0,
      bit [ASID_W-1:0] asid = 0, bit vmid_valid = 0, bit [VMID_W-1:0] vmid = 0);
    vt_fence_t f;
    f.kind = kind;
    f.addr_valid = addr_valid;
    f.addr = addr;
    f.asid_valid = asid_valid;
    f.asid = asid;
    f.vmid_valid = vmid_valid;
    f.vmid = vmid;
    return f;
  endfunction

  function automatic string fence_text(vt_fence_t f);
    string kind;
    kind = (f.kind == FT_SFENCE) ? "sfence.vma" : (f.kind == FT_HVVMA) ? "hfence.vvma" :
        "hfence.gvma";
    return $sformatf(
        "%s addr %s asid %s vmid %s",
        kind,
        f.addr_valid ? $sformatf(
            "%h", f.addr
        ) : "-",
        f.asid_valid ? $sformatf(
            "%0d", f.asid
        ) : "-",
        f.vmid_valid ? $sformatf(
            "%0d", f.vmid
        ) : "-"
    );
  endfunction

  function automatic string ctx_text(vt_context_t c);
    return $sformatf(
        "v=%0d vmid=%0d asid=%0d s1=%0d/%h s2=%0d/%h",
        c.v,
        c.vmid,
        c.asid,
        c.s1_mode,
        c.s1_ppn,
        c.s2_mode,
        c.s2_ppn
    );
  endfunction

  // Power-on reset held low from time zero, with no falling edge
  function automatic bit reset_from_zero();
    string name;
    if ($test$plusargs("RESET_AT_ZERO")) return 1;
    if ($value$plusargs("TEST=%s", name) && name.len() > 11 && name.substr(0, 10) == "reset_zero_")
      return 1;
    return 0;
  endfunction

  // Testbench state shared between tb_top and the tests: knobs for the
  // memory model and counters of what the block did
  class vt_tb_state;
    longint unsigned cycle;
    bit rst_n;
    bit ready_seen;
    bit busy_hint;
    longint unsigned release_cycle;
    longint unsigned events[EV_N];
    longint unsigned ar_reads;
    longint unsigned leaf_reads;
    bit leaf_pte[bit [PA_W-4:0]];
    longint unsigned presented_cycles;
    longint unsigned accepted_cycles;

    // cycles with ARVALID high and ARREADY low, kept while ar_trace is set
    bit ar_trace;
    bit ar_stalled[longint unsigned];

    // cycles with a request presented and ready low, kept while ar_trace
    // is set
    bit ireq_stalled[longint unsigned];
    bit dreq_stalled[longint unsigned];

    // the R beat of this cycle and the address its read asked for
    bit [PA_W-1:0] ar_addr_of[int];
    longint unsigned beat_cycle;
    bit [PA_W-1:0] beat_addr;

    // memory model knobs, applied by tb_top when dirty
    bit mem_dirty;
    int unsigned mem_lat_min = 40;
    int unsigned mem_lat_max = 120;
    int unsigned mem_stall_pct;
    int unsigned mem_gap_pct;
    int unsigned mem_error_per_mille;
    bit [1:0] mem_error_kind = RESP_SLVERR;
    bit mem_data_at_ar;

    // R beats placed by PTE address, passed on to the memory model by tb_top
    vt_beat_t mem_beats[bit [PA_W-1:0]];

    // memory model statistics, copied by tb_top every cycle
    longint unsigned mem_cycle;
    int unsigned mem_outstanding;
    int unsigned mem_reads;
    int unsigned mem_errors_sent;
    int unsigned mem_max_outstanding;
    vt_axi_read_t axi_log[$];
  endclass

  // L1 TLB request model of one port; the module vt_l1_model drives its pins
  class vt_l1_agent;
    localparam int IDS = 1 << ID_W;
    localparam int HIT_LATENCY = 3;
    localparam int HIT_LATENCY_MAX = 5;
    localparam int ACCEPT_WAIT_MAX = HIT_LATENCY_MAX - HIT_LATENCY;

    int port;
    longint unsigned cycle;
    vt_scoreboard board;
    string name;

    // traffic
    vt_l1_req_t targets[$];
    int unsigned random_left;
    int unsigned issue_pct = 100;
    bit rand_attr;
    bit present_in_reset;
    int unsigned store_pct = 30;
    int unsigned fetch_pct = 20;
    int unsigned answer_bound = 30000;
    int unsigned retry_limit = 500;
    int unsigned retry_delay = 0;
    vt_l1_item_t queue[$];
    vt_l1_item_t held[$];
    longint unsigned held_until[$];
    int id_plan[$];

    // outstanding requests by ID
    vt_l1_item_t id_item[IDS];
    bit id_busy[IDS];
    longint unsigned id_present[IDS];
    longint unsigned id_accept[IDS];
    bit id_timed[IDS];
    bit id_strict[IDS];

    // request on the port
    bit presenting;
    bit present_new;
    vt_l1_item_t current;
    bit [ID_W-1:0] current_id;
    longint unsigned current_present;
    bit current_timed;
    bit current_strict;

    // answers of directed requests, by tag
    vt_l1_answer_t answers[int];
    longint unsigned accepted_at[int];

    // every acceptance and answer while trace is set
    bit trace;
    vt_l1_event_t trace_log[$];

    // statistics
    int unsigned errors;
    int unsigned issued;
    int unsigned answered;
    int unsigned retries;
    int unsigned hit_answers;
    int unsigned walk_answers;
    int unsigned dropped;
    int unsigned strict_checked;
    int unsigned max_hit_latency;
    int unsigned hit_latency_count[HIT_LATENCY_MAX+2];
    int unsigned max_accept_wait;

    // longest walk-lane answer after its acceptance, and longest time from a
    // request's first acceptance to its final answer, RETRY reissues included
    longint unsigned max_walk_latency;
    bit [VPN_W-1:0] max_walk_vpn;
    longint unsigned max_settle_latency;
    bit [VPN_W-1:0] max_settle_vpn;

    function new(int port_index);
      port = port_index;
      name = (port == 0) ? "l1i" : "l1d";
      presenting = 0;
      present_new = 0;
      for (int i = 0; i < IDS; i++) id_busy[i] = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("ERROR %s cycle %0d: %s", name, cycle, text);
    endfunction

    // test interface
    function void push(vt_l1_req_t r, int tag);
      vt_l1_item_t item;
      item.req = r;
      item.tag = tag;
      item.retries = 0;
      item.accepted_once = 0;
      item.first_accept = 0;
      queue.push_back(item);
      answers.delete(tag);
    endfunction

    function void push_front(vt_l1_req_t r, int tag);
      vt_l1_item_t item;
      item.req = r;
      item.tag = tag;
      item.retries = 0;
      item.accepted_once = 0;
      item.first_accept = 0;
      queue.push_front(item);
      answers.delete(tag);
    endfunction

    function void set_targets(vt_l1_req_t list[$]);
      targets = list;
    endfunction

    function void add_random(int unsigned count);
      random_left += count;
    endfunction

    function void stop_random();
      random_left = 0;
    endfunction

    function int unsigned outstanding();
      int unsigned n;
      n = 0;
      foreach (id_busy[i]) if (id_busy[i]) n++;
      return n;
    endfunction

    function bit idle();
      return !presenting && queue.size() == 0 && held.size() == 0 && random_left == 0 &&
          outstanding() == 0;
    endfunction

    function bit is_done(int tag);
      return answers.exists(tag) && answers[tag].done;
    endfunction

    function bit is_accepted(int tag);
      return accepted_at.exists(tag);
    endfunction

    function vt_l1_answer_t answer_of(int tag);
      vt_l1_answer_t a;
      a = '{default: 0};
      if (answers.exists(tag)) a = answers[tag];
      return a;
    endfunction

    // traffic generation
    function vt_attr_t random_attr(vt_attr_t base, bit v);
      vt_attr_t a;
      int unsigned roll;
      a = base;
      roll = $urandom_range(99);
      a.acc = (roll < fetch_pct) ? ACC_FETCH : (roll < fetch_pct + store_pct) ? ACC_STORE : ACC_LOAD;
      a.priv = $urandom_range(1);
      a.sum = $urandom_range(1);
      a.mxr = ($urandom_range(3) == 0);
      a.vmxr = v && ($urandom_range(3) == 0);
      a.hlvx = (a.acc == ACC_LOAD) && ($urandom_range(7) == 0);
      return a;
    endfunction

    function void note(bit accept, int lane, bit [ID_W-1:0] id, bit [VPN_W-1:0] vpn,
                       bit [ST_W-1:0] status);
      vt_l1_event_t e;
      if (!trace) return;
      e.cycle = cycle;
      e.accept = accept;
      e.lane = lane;
      e.id = id;
      e.vpn = vpn;
      e.status = status;
      trace_log.push_back(e);
    endfunction

    // IDs that a test names for the next presentations are taken in order,
    // each once it is free
    function bit pick_id(output bit [ID_W-1:0] id);
      int free[$];
      if (id_plan.size() != 0) begin
        id = ID_W'(id_plan[0]);
        if (id_busy[id_plan[0]]) return 0;
        void'(id_plan.pop_front());
        return 1;
      end
      for (int i = 0; i < IDS; i++) if (!id_busy[i]) free.push_back(i);
      id = '0;
      if (free.size() == 0) return 0;
      id = ID_W'(free[$urandom_range(free.size()-1)]);
      return 1;
    endfunction

    function void start(vt_l1_item_t item, bit [ID_W-1:0] id);
      presenting = 1;
      present_new = 1;
      current = item;
      current_id = id;
      current_present = cycle + 1;
    endfunction

    function void next_request();
      bit [ID_W-1:0] id;
      vt_l1_item_t item;
      if (presenting) return;
      if (queue.size() != 0) begin
        if (pick_id(id)) start(queue.pop_front(), id);
      end else if (random_left != 0 && targets.size() != 0 && $urandom_range(99) < issue_pct) begin
        if (pick_id(id)) begin
          item.req = targets[$urandom_range(targets.size()-1)];
          if (rand_attr) item.req.attr = random_attr(item.req.attr, item.req.ctx.v);
          item.tag = -1;
          item.retries = 0;
          item.accepted_once = 0;
          item.first_accept = 0;
          random_left--;
          start(item, id);
        end
      end
    endfunction

    // answer on one lane
    function void take(int lane, bit [ID_W-1:0] id, vt_rsp_t rsp);
      vt_l1_item_t item;
      longint unsigned latency;
      string lane_name;
      lane_name = (lane == LANE_HIT) ? "hit" : "walk";
      if (!id_busy[id]) begin
        fail($sformatf("%s lane answer for id %0d, which is not outstanding", lane_name, id));
        return;
      end
      item = id_item[id];
      id_busy[id] = 0;
      answered++;
      note(0, lane, id, item.req.vpn, rsp.status);
      if (board != null) void'(board.response(port, lane, id, rsp, cycle));

      if (lane == LANE_HIT) begin
        hit_answers++;
        latency = cycle - id_present[id];
        if (cycle != id_accept[id] + HIT_LATENCY)
          fail($sformatf(
               "hit lane answer for id %0d %0d cycles after acceptance", id, cycle - id_accept[id]
               ));
        if (id_timed[id]) begin
          if (latency <= HIT_LATENCY_MAX) hit_latency_count[latency]++;
          else hit_latency_count[HIT_LATENCY_MAX+1]++;
          if (latency > max_hit_latency) max_hit_latency = int'(latency);
          if (latency > HIT_LATENCY_MAX)
            fail($sformatf("hit latency %0d cycles for id %0d vpn %h", latency, id, item.req.vpn));
          if (id_strict[id]) begin
            strict_checked++;
            if (latency != HIT_LATENCY)
              fail($sformatf(
                   "hit latency %0d cycles with no other request or array work, id %0d", latency, id
                   ));
          end
        end
      end else begin
        walk_answers++;
        if (rsp.status != ST_RETRY && cycle - id_accept[id] > max_walk_latency) begin
          max_walk_latency = cycle - id_accept[id];
          max_walk_vpn = item.req.vpn;
        end
        if (cycle <= id_accept[id] + HIT_LATENCY)
          fail($sformatf(
               "walk lane answer for id %0d only %0d cycles after acceptance",
               id,
               cycle - id_accept[id]
               ));
      end

      if (rsp.status == ST_RETRY) begin
        retries++;
        item.retries++;
        if (item.retries > retry_limit)
          fail($sformatf(
               "request vpn %h %s answered RETRY %0d times",
               item.req.vpn,
               ctx_text(
                   item.req.ctx
               ),
               item.retries
               ));
        else if (retry_delay != 0) begin
          held.push_back(item);
          held_until.push_back(cycle + retry_delay);
        end else queue.push_front(item);
        return;
      end
      if (cycle - item.first_accept > max_settle_latency) begin
        max_settle_latency = cycle - item.first_accept;
        max_settle_vpn = item.req.vpn;
      end
      if (item.tag >= 0) begin
        answers[item.tag].done = 1;
        answers[item.tag].dropped = 0;
        answers[item.tag].lane = lane;
        answers[item.tag].rsp = rsp;
        answers[item.tag].retries = item.retries;
        answers[item.tag].cycle = cycle;
      end
    endfunction


    function void step(longint unsigned now, bit rst_n, bit init_done, bit quiet, bit other_valid,
                       bit req_ready, bit hit_valid, bit [ID_W-1:0] hit_id, vt_rsp_t hit_rsp,
                       bit walk_valid, bit [ID_W-1:0] walk_id, vt_rsp_t walk_rsp);
      cycle = now;
      if (!rst_n) begin
        // the block forgets everything it held
        for (int i = 0; i < IDS; i++) begin
          if (id_busy[i]) begin
            dropped++;
            if (id_item[i].tag >= 0) begin
              answers[id_item[i].tag].done = 1;
              answers[id_item[i].tag].dropped = 1;
            end
          end
          id_busy[i] = 0;
        end
        if (presenting && req_ready) fail("request accepted while in reset");
        if (hit_valid || walk_valid) fail("answer given while in reset");
        if (presenting && !present_in_reset) begin
          queue.push_front(current);
          presenting = 0;
        end
        if (present_in_reset) next_request();
        current_timed = 0;
        present_new   = 0;
      end else begin
        if (presenting) begin
          if (present_new) begin
            present_new = 0;
            current_timed = init_done;
            current_strict = init_done && quiet && !other_valid;
          end
          if (req_ready) begin
            if (current_timed) begin
              if (cycle - current_present > ACCEPT_WAIT_MAX)
                fail($sformatf("request waited %0d cycles for ready", cycle - current_present));
              if (int'(cycle - current_present) > max_accept_wait)
                max_accept_wait = int'(cycle - current_present);
            end
            if (!current.accepted_once) begin
              current.accepted_once = 1;
              current.first_accept = cycle;
            end
            id_busy[current_id] = 1;
            id_item[current_id] = current;
            id_present[current_id] = current_present;
            id_accept[current_id] = cycle;
            id_timed[current_id] = current_timed;
            id_strict[current_id] = current_strict;
            if (current.tag >= 0 && current.retries == 0) accepted_at[current.tag] = cycle;
            note(1, LANE_ANY, current_id, current.req.vpn, ST_OK);
            if (board != null)
              board.request(port, current_id, current.req.vpn, current.req.ctx, current.req.attr,
                            cycle);
            issued++;
            presenting = 0;
          end else if (cycle - current_present > 2000 && cycle - current_present < 2002) begin
            fail($sformatf("request vpn %h not accepted for 2000 cycles", current.req.vpn));
          end
        end

        if (hit_valid && walk_valid && hit_id == walk_id)
          fail($sformatf("both lanes answer id %0d in one cycle", hit_id));
        if (hit_valid) take(LANE_HIT, hit_id, hit_rsp);
        if (walk_valid) take(LANE_WALK, walk_id, walk_rsp);

        for (int i = 0; i < IDS; i++) begin
          if (id_busy[i] && cycle - id_accept[i] == longint'(answer_bound))
            fail($sformatf(
                 "id %0d vpn %h %s not answered after %0d cycles",
                 i,
                 id_item[i].req.vpn,
                 ctx_text(
                     id_item[i].req.ctx
                 ),
                 answer_bound
                 ));
        end

        // reissues held back after RETRY
        while (held.size() != 0 && held_until[0] <= cycle) begin
          queue.push_front(held.pop_front());
          void'(held_until.pop_front());
        end

        next_request();
      end
    endfunction
  endclass

  // Core model: fences and resets requested by the tests; the module
  // vt_core_model drives the pins
  class vt_core;
    localparam int ACK_MAX = 16;
    localparam int ACK_GIVE_UP = 4000;
    localparam int IDLE = 0;
    localparam int PRESENT = 1;
    localparam int WAIT_ACK = 2;
    localparam int ACKED = 3;

    vt_scoreboard board;
    longint unsigned cycle;
    vt_fence_t requests[$];
    vt_fence_t current;
    int state;
    bit present_now;
    longint unsigned present_cycle;
    longint unsigned accept_cycle;
    longint unsigned ack_cycle;
    int unsigned completed;
    int unsigned reset_cycles;
    int unsigned resets_done;
    int unsigned errors;
    int unsigned fences_done;
    int unsigned max_ack_latency;
    int unsigned ack_latency_count[ACK_MAX+2];

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("ERROR core cycle %0d: %s", cycle, text);
    endfunction

    function bit in_progress();
      return state != IDLE;
    endfunction

    function void step(longint unsigned now, bit rst_n, bit init_done, bit fence_valid,
                       bit fence_ready, bit fence_ack);
      cycle = now;
      if (!rst_n) begin
        // a fence in progress is lost with the reset
        if (state != IDLE) completed++;
        state = IDLE;
        present_now = 0;
        return;
      end
      if (fence_ack && state != WAIT_ACK) fail("fence_ack with no fence in progress");
      case (state)
        IDLE: begin
          if (requests.size() != 0) begin
            current = requests.pop_front();
            present_now = 1;
            present_cycle = cycle + 1;
            state = PRESENT;
          end
        end
        PRESENT: begin
          // the 16 cycles count from the end of the init pass
          if (!init_done) present_cycle = cycle + 1;
          if (fence_valid && fence_ready) begin
            accept_cycle = cycle;
            if (board != null) board.fence(current, cycle);
            present_now = 0;
            state = WAIT_ACK;
          end
        end
        WAIT_ACK: begin
          if (fence_ack) begin
            int unsigned latency;
            latency = int'(cycle - present_cycle);
            if (latency <= ACK_MAX) ack_latency_count[latency]++;
            else ack_latency_count[ACK_MAX+1]++;
            if (latency > max_ack_latency) max_ack_latency = latency;
            if (latency > ACK_MAX)
              fail($sformatf(
                   "%s acknowledged %0d cycles after presentation", fence_text(current), latency));
            ack_cycle = cycle;
            state = ACKED;
          end else begin
            if (fence_ready && cycle > accept_cycle)
              fail("fence_ready high while a fence is in progress");
            if (cycle - present_cycle > ACK_GIVE_UP) begin
              fail($sformatf("%s never acknowledged", fence_text(current)));
              state = IDLE;
              completed++;
            end
          end
        end
        default: ;
      endcase
    endfunction

    // The scoreboard takes the acknowledge after the answers of its cycle.
    function void after_ack();
      if (state != ACKED) return;
      if (board != null) board.fence_ack(ack_cycle);
      fences_done++;
      completed++;
      state = IDLE;
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
