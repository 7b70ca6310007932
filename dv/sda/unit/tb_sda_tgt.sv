// Target and fence sequencer unit testbench

module tb_sda_tgt;

  `include "vt_sda_defs.vh"

  parameter int CYCLES = 120000;
  parameter int PHASE = 4000;
  parameter int RESET_PHASE = 17;

  localparam [NODE_W-1:0] OWN_NODE = NODE_W'(5);
  localparam int CORE_LIMIT = 34;
  localparam int DRAIN_BOUND = 3;
  localparam int ANSWER_BOUND = 2;
  localparam int FENCE_BOUND = 3;
  localparam int LIMIT_BOUND = 2;
  localparam int MALFORMED_BOUND = 3;
  localparam int NEVER = 32'h7fffffff;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [TIMEOUT_W-1:0] reg_timeout;
  logic fab_req_rx_valid;
  wire fab_req_rx_ready;
  logic [REQ_W-1:0] fab_req_rx_msg;
  wire fab_rsp_tx_valid;
  logic fab_rsp_tx_ready;
  wire [RSP_W-1:0] fab_rsp_tx_msg;
  wire drain_req;
  logic drain_ack;
  wire tgt_err_limit;

  logic core_fence_valid;
  wire core_fence_ready;
  logic [FT_W-1:0] core_fence_type;
  logic core_fence_addr_valid;
  logic [VPN_W-1:0] core_fence_addr;
  logic core_fence_asid_valid;
  logic [ASID_W-1:0] core_fence_asid;
  logic core_fence_vmid_valid;
  logic [VMID_W-1:0] core_fence_vmid;
  wire core_fence_ack;
  wire tlb_fence_valid;
  logic tlb_fence_ready;
  wire [FT_W-1:0] tlb_fence_type;
  wire tlb_fence_addr_valid;
  wire [VPN_W-1:0] tlb_fence_addr;
  wire tlb_fence_asid_valid;
  wire [ASID_W-1:0] tlb_fence_asid;
  wire tlb_fence_vmid_valid;
  wire [VMID_W-1:0] tlb_fence_vmid;
  logic tlb_fence_ack;
  wire l1_flush_valid;
  logic l1_flush_ready;
  wire [FT_W-1:0] l1_flush_type;
  wire l1_flush_addr_valid;
  wire [VPN_W-1:0] l1_flush_addr;
  wire l1_flush_asid_valid;
  wire [ASID_W-1:0] l1_flush_asid;
  wire l1_flush_vmid_valid;
  wire [VMID_W-1:0] l1_flush_vmid;
  logic l1_flush_ack;

  wire tgt_job_valid;
  wire seq_job_ready;
  wire [FT_W-1:0] tgt_job_type;
  wire tgt_job_asid_valid;
  wire [ASID_W-1:0] tgt_job_asid;
  wire tgt_job_vmid_valid;
  wire [VMID_W-1:0] tgt_job_vmid;
  wire tgt_job_addr_valid;
  wire [VPN_W-1:0] tgt_job_start;
  wire [PAGES_W-1:0] tgt_job_count;
  wire tgt_job_abort;
  wire seq_job_done;

  vt_sda_tgt #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n),
      .node_id(OWN_NODE),
      .reg_timeout(reg_timeout),
      .fab_req_rx_valid(fab_req_rx_valid),
      .fab_req_rx_ready(fab_req_rx_ready),
      .fab_req_rx_msg(fab_req_rx_msg),
      .fab_rsp_tx_valid(fab_rsp_tx_valid),
      .fab_rsp_tx_ready(fab_rsp_tx_ready),
      .fab_rsp_tx_msg(fab_rsp_tx_msg),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done),
      .drain_req(drain_req),
      .drain_ack(drain_ack),
      .tgt_err_limit(tgt_err_limit)
  );

  vt_sda_seq #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .core_fence_valid(core_fence_valid),
      .core_fence_ready(core_fence_ready),
      .core_fence_type(core_fence_type),
      .core_fence_addr_valid(core_fence_addr_valid),
      .core_fence_addr(core_fence_addr),
      .core_fence_asid_valid(core_fence_asid_valid),
      .core_fence_asid(core_fence_asid),
      .core_fence_vmid_valid(core_fence_vmid_valid),
      .core_fence_vmid(core_fence_vmid),
      .core_fence_ack(core_fence_ack),
      .tlb_fence_valid(tlb_fence_valid),
      .tlb_fence_ready(tlb_fence_ready),
      .tlb_fence_type(tlb_fence_type),
      .tlb_fence_addr_valid(tlb_fence_addr_valid),
      .tlb_fence_addr(tlb_fence_addr),
      .tlb_fence_asid_valid(tlb_fence_asid_valid),
      .tlb_fence_asid(tlb_fence_asid),
      .tlb_fence_vmid_valid(tlb_fence_vmid_valid),
      .tlb_fence_vmid(tlb_fence_vmid),
      .tlb_fence_ack(tlb_fence_ack),
      .l1_flush_valid(l1_flush_valid),
      .l1_flush_ready(l1_flush_ready),
      .l1_flush_type(l1_flush_type),
      .l1_flush_addr_valid(l1_flush_addr_valid),
      .l1_flush_addr(l1_flush_addr),
      .l1_flush_asid_valid(l1_flush_asid_valid),
      .l1_flush_asid(l1_flush_asid),
      .l1_flush_vmid_valid(l1_flush_vmid_valid),
      .l1_flush_vmid(l1_flush_vmid),
      .l1_flush_ack(l1_flush_ack),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done)
  );

  int cycle = 0;
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("%0d ERROR %s", cycle, msg);
  endfunction

  // reference model of the target queue, one record per accepted request
  typedef struct {
    logic [NODE_W-1:0] src;
    logic [GEN_W-1:0] gen;
    logic [OP_W-1:0] op;
    logic [FT_W-1:0] ftype;
    logic asid_valid;
    logic [ASID_W-1:0] asid;
    logic vmid_valid;
    logic [VMID_W-1:0] vmid;
    logic addr_valid;
    logic [VPN_W-1:0] start;
    logic [PAGES_W-1:0] count;
    int accepted;
    bit malformed;
    bit started;
    int applied;
    bit in_batch;
    bit drained;
    int drained_at;
    int limit;
    int fences;
    int flushes;
    bit fence_open;
    int fence_acked;
    bit presented;
  } entry_t;

  entry_t ent[int];
  int order[$];
  int next_id;
  int job_id;
  bit drain_running;
  bit drain_acked;
  int drain_rose;
  int drain_low_since;
  int last_accept;
  int last_tlb_ack_of_limit[int];

  // traffic mix
  int req_rate;
  int rsp_ready_rate;
  int core_rate;
  int drain_slow;
  int drain_hang_permille;
  int l1_slow_permille;
  int timeout_now;
  int timeout_since;

  // far-end models
  int tlb_left;
  bit tlb_busy;
  bit tlb_core;
  int l1_left;
  bit l1_busy;
  bit l1_shown;
  int drain_left;
  bit drain_seen;
  bit core_wait_ack;
  int core_age;
  int core_max;

  // figures
  int fig_first_fence = 1000;
  int fig_drain_req = 1000;
  int fig_drain_req_max = 0;
  int fig_answer = 1000;
  int fig_answer_max = 0;
  longint answered_done;
  longint answered_error;
  longint answered_limit;
  longint limit_pulses;
  longint accepted;
  longint pages;

  // cases of the protocol model's counterexamples seen
  int seen_limit_fence;
  int seen_limit_flush;
  int seen_applied_in_drain;
  int seen_batch_left;
  int l1_owner;

  int first_fence_from = -1;
  int applied_pending_since = -1;
  int answer_due_from = -1;
  int head_since = 0;

  task automatic reset_models();
    fab_req_rx_valid = 1'b0;
    fab_rsp_tx_ready = 1'b0;
    drain_ack = 1'b0;
    core_fence_valid = 1'b0;
    tlb_fence_ready = 1'b0;
    tlb_fence_ack = 1'b0;
    l1_flush_ready = 1'b0;
    l1_flush_ack = 1'b0;
    tlb_busy = 0;
    l1_busy = 0;
    l1_shown = 0;
    drain_seen = 0;
    core_wait_ack = 0;
    core_age = 0;
  endtask

  task automatic clear_model();
    ent.delete();
    order.delete();
    job_id = -1;
    drain_running = 0;
    drain_low_since = -1;
    first_fence_from = -1;
    applied_pending_since = -1;
    answer_due_from = -1;
    head_since = 0;
  endtask

  task automatic new_request();
    logic [REQ_W-1:0] m;
    int kind;
    m = '0;
    m[REQ_DST_LSB+:NODE_W] = OWN_NODE;
    m[REQ_SRC_LSB+:NODE_W] = NODE_W'($urandom);
    m[REQ_GEN_LSB+:GEN_W] = GEN_W'($urandom);
    m[REQ_OP_LSB+:OP_W] = OP_W'($urandom);
    kind = $urandom_range(0, 99);
    m[REQ_TYPE_LSB+:FT_W] = kind < 4 ? FT_RESERVED : FT_W'($urandom_range(0, 2));
    m[REQ_ASID_VALID_BIT] = 1'($urandom);
    m[REQ_ASID_LSB+:ASID_W] = ASID_W'($urandom);
    m[REQ_VMID_VALID_BIT] = kind < 8 ? 1'b0 : 1'($urandom);
    if (m[REQ_TYPE_LSB+:FT_W] == FT_HVVMA && kind >= 8) m[REQ_VMID_VALID_BIT] = 1'b1;
    m[REQ_VMID_LSB+:VMID_W] = VMID_W'($urandom);
    m[REQ_ADDR_VALID_BIT] = $urandom_range(0, 3) != 0;
    m[REQ_START_LSB+:VPN_W] = $urandom_range(0, 7) == 0 ? {VPN_W{1'b1}} : {$urandom, $urandom};
    m[REQ_COUNT_LSB+:PAGES_W] = $urandom_range(0, 15) == 0 ? '0 : PAGES_W'($urandom_range(1, 5));
    fab_req_rx_msg = m;
    fab_req_rx_valid = 1'b1;
  endtask

  task automatic new_core_fence();
    core_fence_valid = 1'b1;
    core_fence_type = FT_W'($urandom_range(0, 2));
    core_fence_addr_valid = 1'($urandom);
    core_fence_addr = {$urandom, $urandom};
    core_fence_asid_valid = 1'($urandom);
    core_fence_asid = ASID_W'($urandom);
    core_fence_vmid_valid = 1'($urandom);
    core_fence_vmid = VMID_W'($urandom);
  endtask

  // drive the models between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_models();
      // nothing may pass in reset, whatever is presented
      if ($urandom_range(0, 1) == 0) new_request();
      if ($urandom_range(0, 1) == 0) new_core_fence();
      fab_rsp_tx_ready = 1'($urandom);
      tlb_fence_ready = 1'($urandom);
      l1_flush_ready = 1'($urandom);
      drain_ack = 1'($urandom);
    end else begin
      tlb_fence_ack = 1'b0;
      l1_flush_ack = 1'b0;
      drain_ack = 1'b0;

      tlb_fence_ready = !tlb_busy;
      if (tlb_busy && --tlb_left == 0) tlb_fence_ack = 1'b1;

      l1_flush_ready = $urandom_range(0, 3) != 0;
      if (l1_busy && l1_left > 0 && --l1_left == 0) l1_flush_ack = 1'b1;

      if (drain_req && !drain_seen) begin
        drain_seen = 1;
        if ($urandom_range(0, 999) < drain_hang_permille) drain_left = -1;
        else drain_left = drain_slow ? $urandom_range(20, 400) : $urandom_range(0, 12);
      end
      if (drain_seen && drain_left == 0) begin
        drain_ack  = 1'b1;
        drain_seen = 0;
      end else if (drain_seen && drain_left > 0) begin
        drain_left--;
      end

      fab_rsp_tx_ready = $urandom_range(0, 99) < rsp_ready_rate;
      if (!fab_req_rx_valid && $urandom_range(0, 99) < req_rate) new_request();
      if (!core_fence_valid && !core_wait_ack && $urandom_range(0, 999) < core_rate)
        new_core_fence();
    end
  end

  function automatic bit ready_to_answer(int id);
    return ent[id].malformed || ent[id].drained || (ent[id].limit >= 0 && !ent[id].fence_open);
  endfunction

  // model and checks at the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle > 0 && (fab_req_rx_ready || fab_rsp_tx_valid || drain_req || tgt_err_limit ||
                        tlb_fence_valid || core_fence_ready || core_fence_ack || l1_flush_valid))
        fail("output high in reset");
      clear_model();
    end else begin
      // drains: a batch holds every entry applied before the cycle drain_req rises
      if (drain_req && !drain_running) begin
        automatic int n = 0;
        if (drain_low_since >= 0 && cycle == drain_low_since) fail("drain_req back up at once");
        foreach (order[k]) begin
          automatic int id = order[k];
          if (ent[id].applied >= 0 && ent[id].applied < cycle && !ent[id].drained) begin
            ent[id].in_batch = 1;
            n++;
          end
        end
        if (n == 0) fail("drain with an empty batch");
        drain_running = 1;
        drain_rose = cycle;
        if (applied_pending_since >= 0) begin
          automatic int d = cycle - applied_pending_since;
          if (d < fig_drain_req) fig_drain_req = d;
          if (d > fig_drain_req_max) fig_drain_req_max = d;
          if (d > DRAIN_BOUND) fail($sformatf("drain_req %0d cycles late", d));
        end
        applied_pending_since = -1;
      end else if (!drain_req && drain_running) begin
        fail("drain_req dropped before its acknowledge");
      end
      // drain acknowledge next: an entry drained in this cycle is not at its limit
      drain_acked = drain_ack && drain_req;
      if (drain_acked) begin
        foreach (order[k]) begin
          if (ent[order[k]].in_batch) begin
            ent[order[k]].drained = 1;
            ent[order[k]].drained_at = cycle;
            ent[order[k]].in_batch = 0;
          end
        end
        drain_running   = 0;
        drain_low_since = cycle + 1;
        if (order.size() > 0 && !ent[order[0]].presented && ent[order[0]].drained)
          answer_due_from = cycle;
      end

      // limits
      foreach (order[k]) begin
        automatic int id = order[k];
        if (ent[id].limit < 0 && !ent[id].drained && !ent[id].presented && timeout_now != 0 &&
            cycle - ent[id].accepted >= timeout_now)
        begin
          ent[id].limit = cycle;
          if (ent[id].fence_open) seen_limit_fence++;
          if (l1_busy && l1_owner == id) seen_limit_flush++;
        end
      end

      // acceptance
      if (order.size() < TQ_DEPTH && !fab_req_rx_ready) fail("ready low with a free entry");
      if (order.size() == TQ_DEPTH && fab_req_rx_ready) fail("ready high with the queue full");
      if (fab_req_rx_valid && fab_req_rx_ready) begin
        entry_t e;
        e.src = fab_req_rx_msg[REQ_SRC_LSB+:NODE_W];
        e.gen = fab_req_rx_msg[REQ_GEN_LSB+:GEN_W];
        e.op = fab_req_rx_msg[REQ_OP_LSB+:OP_W];
        e.ftype = fab_req_rx_msg[REQ_TYPE_LSB+:FT_W];
        e.asid_valid = fab_req_rx_msg[REQ_ASID_VALID_BIT];
        e.asid = fab_req_rx_msg[REQ_ASID_LSB+:ASID_W];
        e.vmid_valid = fab_req_rx_msg[REQ_VMID_VALID_BIT];
        e.vmid = fab_req_rx_msg[REQ_VMID_LSB+:VMID_W];
        e.addr_valid = fab_req_rx_msg[REQ_ADDR_VALID_BIT];
        e.start = fab_req_rx_msg[REQ_START_LSB+:VPN_W];
        e.count = fab_req_rx_msg[REQ_COUNT_LSB+:PAGES_W];
        e.accepted = cycle;
        e.malformed = e.ftype == FT_RESERVED || (e.ftype == FT_HVVMA && !e.vmid_valid);
        e.started = 0;
        e.applied = -1;
        e.in_batch = 0;
        e.drained = 0;
        e.drained_at = -1;
        e.limit = -1;
        e.fences = 0;
        e.flushes = 0;
        e.fence_open = 0;
        e.fence_acked = -1;
        e.presented = 0;
        ent[next_id] = e;
        if (order.size() == 0) head_since = cycle;
        order.push_back(next_id);
        if (order.size() == 1 && job_id < 0 && !e.malformed && !tlb_busy && core_rate == 0 &&
            !core_wait_ack && !core_fence_valid && !(e.addr_valid && e.count == 0) &&
            timeout_now > FENCE_BOUND + 1)
          first_fence_from = cycle;
        next_id++;
        accepted++;
        fab_req_rx_valid <= 1'b0;
      end

      // jobs, in queue order, skipping malformed entries and those at their limit
      if (tgt_job_valid && seq_job_ready) begin
        automatic int want = -1;
        foreach (order[k]) begin
          automatic int id = order[k];
          if (want < 0 && !ent[id].started && !ent[id].malformed && ent[id].limit < 0) want = id;
        end
        if (job_id >= 0) fail("job handed while one runs");
        if (want < 0) begin
          fail("job handed with none due");
        end else begin
          if (tgt_job_type != ent[want].ftype || tgt_job_addr_valid != ent[want].addr_valid ||
              tgt_job_asid_valid != ent[want].asid_valid || tgt_job_asid != ent[want].asid ||
              tgt_job_vmid_valid != ent[want].vmid_valid || tgt_job_vmid != ent[want].vmid ||
              tgt_job_start != ent[want].start || tgt_job_count != ent[want].count)
            fail("job fields");
          ent[want].started = 1;
          job_id = want;
        end
      end

      // fences of the job, one TLB fence and one flush at a time
      if (tlb_fence_valid && tlb_fence_ready) begin
        tlb_busy <= 1;
        tlb_left <= $urandom_range(1, 16);
        tlb_core <= core_fence_valid && core_fence_ready;
        if (!(core_fence_valid && core_fence_ready)) begin
          if (job_id < 0) begin
            fail("sequencer fence without a job");
          end else begin
            if (ent[job_id].limit >= 0) fail("fence presented at the entry's limit");
            if (tlb_fence_type != ent[job_id].ftype ||
                tlb_fence_addr_valid != ent[job_id].addr_valid ||
                (ent[job_id].addr_valid &&
                 tlb_fence_addr != ent[job_id].start + VPN_W'(ent[job_id].fences)))
              fail("sequencer fence fields");
            if (first_fence_from >= 0 && cycle - first_fence_from < fig_first_fence)
              fig_first_fence = cycle - first_fence_from;
            if (first_fence_from >= 0 && cycle - first_fence_from > FENCE_BOUND)
              fail($sformatf("first fence %0d cycles after acceptance", cycle - first_fence_from));
            first_fence_from = -1;
            ent[job_id].fences++;
            ent[job_id].fence_open = 1;
            pages++;
          end
        end else begin
          core_wait_ack <= 1;
          core_fence_valid <= 1'b0;
        end
      end
      if (tlb_fence_ack) begin
        tlb_busy <= 0;
        if (!tlb_core && job_id >= 0) begin
          ent[job_id].fence_open  = 0;
          ent[job_id].fence_acked = cycle;
        end
      end
      if (l1_flush_valid && l1_flush_ready) begin
        l1_busy <= 1;
        l1_owner <= job_id;
        l1_left <= $urandom_range(
            0, 999
        ) < l1_slow_permille ? $urandom_range(
            300, 2000
        ) : $urandom_range(
            1, 6
        );
      end
      l1_shown <= l1_flush_valid && !l1_flush_ready;
      if (l1_flush_valid && !l1_shown) begin
        if (l1_busy) fail("flush presented with one outstanding");
        if (job_id < 0) begin
          fail("flush without a job");
        end else begin
          if (ent[job_id].limit >= 0) fail("flush presented at the entry's limit");
          if (ent[job_id].flushes >= ent[job_id].fences || ent[job_id].fence_open &&
              ent[job_id].flushes == ent[job_id].fences - 1)
            fail("flush before its TLB acknowledge");
          if (ent[job_id].addr_valid &&
              l1_flush_addr != ent[job_id].start + VPN_W'(ent[job_id].flushes))
            fail("flush page");
          ent[job_id].flushes++;
        end
      end
      if (l1_flush_ack) l1_busy <= 0;

      // hart fences
      if (core_fence_ack) begin
        core_wait_ack <= 0;
        if (core_age > core_max) core_max = core_age;
        if (core_age > CORE_LIMIT) fail($sformatf("hart fence took %0d cycles", core_age));
        core_age <= 0;
      end else if (core_fence_valid || core_wait_ack) begin
        core_age <= core_age + 1;
      end

      // job end: applied, unless the entry reached its limit
      if (seq_job_done) begin
        if (job_id < 0) begin
          fail("job done without a job");
        end else begin
          if (ent[job_id].fence_open && !tlb_fence_ack) fail("job done with its fence open");
          if (ent[job_id].limit < 0) begin
            automatic int want = ent[job_id].addr_valid ? int'(ent[job_id].count) : 1;
            if (ent[job_id].fences != want || ent[job_id].flushes != want)
              fail("job done before all its fences");
            ent[job_id].applied = cycle;
            if (drain_running) seen_applied_in_drain++;
            if (!drain_running && applied_pending_since < 0) applied_pending_since = cycle;
          end
        end
        job_id = -1;
      end

      // entries waiting for a drain while none runs
      if (!drain_req && !drain_running) begin
        automatic bit waiting = 0;
        foreach (order[k]) begin
          if (ent[order[k]].applied >= 0 && ent[order[k]].applied < cycle &&
              !ent[order[k]].drained && !ent[order[k]].in_batch)
            waiting = 1;
        end
        if (!waiting && !seq_job_done) applied_pending_since = -1;
        else if (waiting && applied_pending_since < 0) applied_pending_since = cycle;
      end

      // answers, in queue order
      if (tgt_err_limit) limit_pulses++;
      if (fab_rsp_tx_valid) begin
        if (order.size() == 0) begin
          fail("answer with an empty queue");
        end else begin
          automatic int id = order[0];
          automatic bit err_expected;
          if (!ent[id].presented) begin
            if (!ready_to_answer(id)) fail("answer of an entry not ready");
            if (ent[id].limit >= 0 && !ent[id].malformed) begin
              answered_limit++;
              if (!tgt_err_limit) fail("limit answer without its event");
            end else if (tgt_err_limit) begin
              fail("limit event without a limit answer");
            end
            if (answer_due_from >= 0 && ent[id].drained) begin
              automatic int d = cycle - answer_due_from;
              if (d < fig_answer) fig_answer = d;
              if (d > fig_answer_max) fig_answer_max = d;
            end
          end else if (tgt_err_limit) begin
            fail("limit event twice");
          end
          answer_due_from   = -1;
          ent[id].presented = 1;
          if (id == job_id) fail("answer of the entry in the sequencer");
          err_expected = ent[id].malformed || ent[id].limit >= 0;
          if (fab_rsp_tx_msg[RSP_DST_LSB+:NODE_W] != ent[id].src ||
              fab_rsp_tx_msg[RSP_SRC_LSB+:NODE_W] != OWN_NODE ||
              fab_rsp_tx_msg[RSP_GEN_LSB+:GEN_W] != ent[id].gen ||
              fab_rsp_tx_msg[RSP_OP_LSB+:OP_W] != ent[id].op ||
              fab_rsp_tx_msg[RSP_ERR_BIT] != err_expected)
            fail($sformatf(
                 "answer %h of entry %0d, err expected %0d", fab_rsp_tx_msg, id, err_expected));
          if (fab_rsp_tx_ready) begin
            if (err_expected) answered_error++;
            else answered_done++;
            if (ent[id].in_batch) seen_batch_left++;
            order.pop_front();
            ent.delete(id);
            head_since = cycle;
          end
        end
      end else begin
        if (tgt_err_limit) fail("limit event without an answer");
        // the head is presented by the latest of its own bound and the
        // cycle after the answer ahead of it left
        if (order.size() > 0) begin
          automatic int id = order[0];
          automatic int due = NEVER;
          if (ent[id].malformed) due = ent[id].accepted + MALFORMED_BOUND;
          else if (ent[id].limit >= 0)
            due = ent[id].fence_open ? NEVER :
                (ent[id].limit > ent[id].fence_acked ? ent[id].limit : ent[id].fence_acked) +
                LIMIT_BOUND;
          else if (ent[id].drained) due = ent[id].drained_at + ANSWER_BOUND;
          if (due < head_since + 1) due = head_since + 1;
          if (cycle >= due) fail($sformatf("answer of entry %0d not presented by %0d", id, due));
        end
      end

      // every entry is answered within its limit plus the drain or fence in flight
      if (order.size() > 0 && timeout_now != 0) begin
        automatic int id = order[0];
        if (cycle - (ent[id].accepted > timeout_since ? ent[id].accepted : timeout_since) >
            timeout_now + 200 && rsp_ready_rate > 0 &&
            !ent[id].presented)
          fail("oldest entry never answered");
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    next_id = 0;
    accepted = 0;
    seen_limit_fence = 0;
    seen_limit_flush = 0;
    seen_applied_in_drain = 0;
    seen_batch_left = 0;
    l1_owner = -1;
    pages = 0;
    answered_done = 0;
    answered_error = 0;
    answered_limit = 0;
    limit_pulses = 0;
    core_max = 0;
    clear_model();
    reset_models();
    reg_timeout = TIMEOUT_W'(400);
    timeout_now = 400;
    req_rate = 30;
    rsp_ready_rate = 80;
    core_rate = 30;
    drain_slow = 0;
    drain_hang_permille = 0;
    l1_slow_permille = 0;
    repeat (5) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int phase = 0; phase * PHASE < CYCLES; phase++) begin
      @(negedge clk);
      req_rate = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(2, 60);
      rsp_ready_rate = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(10, 100);
      core_rate = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(5, 300);
      drain_slow = $urandom_range(0, 3) == 0;
      drain_hang_permille = $urandom_range(0, 3) == 0 ? 10 : 0;
      l1_slow_permille = $urandom_range(0, 3) == 0 ? 10 : 0;
      case ($urandom_range(
          0, 19
      ))
        0, 1: timeout_now = 0;
        2: timeout_now = 1;
        3, 4, 5: timeout_now = 60;
        6, 7, 8: timeout_now = 150;
        9, 10, 11, 12: timeout_now = 600;
        default: timeout_now = 5000;
      endcase
      // The first phase is quiet, so that the latency from acceptance to the
      // first fence is measured in every run.
      if (phase == 0) begin
        req_rate = 2;
        rsp_ready_rate = 100;
        core_rate = 0;
        drain_slow = 0;
        drain_hang_permille = 0;
        l1_slow_permille = 0;
        timeout_now = 5000;
      end
      reg_timeout   = TIMEOUT_W'(timeout_now);
      timeout_since = cycle;
      // a hung drain ends with its phase
      if (drain_seen && drain_left < 0) drain_left = 0;
      repeat (PHASE) @(posedge clk);
      if (phase == RESET_PHASE || phase == RESET_PHASE + 5) begin
        #2 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
    $display("accepted %0d, answered %0d done, %0d error (%0d at the limit), pages %0d", accepted,
             answered_done, answered_error, answered_limit, pages);
    $display("acceptance to first TLB fence %0d cycles (bound %0d)", fig_first_fence, FENCE_BOUND);
    $display("applied to drain_req %0d to %0d cycles (bound %0d)", fig_drain_req,
             fig_drain_req_max, DRAIN_BOUND);
    $display("drain_ack to first answer %0d to %0d cycles (bound %0d)", fig_answer, fig_answer_max,
             ANSWER_BOUND);
    $display("hart fence worst %0d cycles (bound %0d)", core_max, CORE_LIMIT);
    $display("limit with its fence in the TLB %0d, with its flush outstanding %0d",
             seen_limit_fence, seen_limit_flush);
    $display("applied while a drain runs %0d, batch entries answered at the limit %0d",
             seen_applied_in_drain, seen_batch_left);
    if (fig_first_fence > FENCE_BOUND) fail("latency to the first fence not measured");
    if (seen_limit_fence == 0 || seen_limit_flush == 0 || seen_applied_in_drain == 0 ||
        seen_batch_left == 0)
      fail("a protocol case was not reached");
    if (limit_pulses != answered_limit) fail("limit events and limit answers differ");
    if (answered_done < 1000 || answered_limit < 10) fail("too little traffic");
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
