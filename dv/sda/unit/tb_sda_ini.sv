// Shootdown agent initiator unit testbench

module tb_sda_ini;

  `include "vt_sda_defs.vh"

  parameter int CYCLES = 80000;
  parameter int SEED_NODE = 5;

  localparam int RESETS = 3;
  localparam int MAX_DELAY = 40;
  localparam int TIMEOUT_FAST = 120;

  // design figures: a push in cycle A presents its first request in A+2, and
  // an operation that ends in t is counted (ini_done) in t+2
  localparam int PUSH_TO_REQUEST = 2;
  localparam int END_TO_DONE = 2;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NODE_W-1:0] node_id;

  // register side
  logic reg_push_valid;
  logic [FT_W-1:0] reg_push_type;
  logic reg_push_asid_valid;
  logic [ASID_W-1:0] reg_push_asid;
  logic reg_push_vmid_valid;
  logic [VMID_W-1:0] reg_push_vmid;
  logic reg_push_addr_valid;
  logic [VPN_W-1:0] reg_push_start;
  logic [COUNT_W-1:0] reg_push_count;
  logic [NODES-1:0] reg_push_mask;
  wire ini_cq_room;
  logic [GEN_W-1:0] reg_gen;
  logic reg_gen_write;
  logic [TIMEOUT_W-1:0] reg_timeout;
  logic [PAGES_W-1:0] reg_range_max;
  wire [PEND_W-1:0] ini_pending;
  wire ini_hold;
  wire ini_done;
  wire ini_err_timeout;
  wire [NODE_W-1:0] ini_timeout_node;
  wire ini_err_answer;
  wire [NODE_W-1:0] ini_answer_node;
  wire ini_err_stray;

  // fabric
  wire fab_req_tx_valid;
  logic fab_req_tx_ready;
  wire [REQ_W-1:0] fab_req_tx_msg;
  logic fab_rsp_rx_valid;
  wire fab_rsp_rx_ready;
  logic [RSP_W-1:0] fab_rsp_rx_msg;

  vt_sda_ini #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .node_id(node_id),
      .reg_push_valid(reg_push_valid),
      .reg_push_type(reg_push_type),
      .reg_push_asid_valid(reg_push_asid_valid),
      .reg_push_asid(reg_push_asid),
      .reg_push_vmid_valid(reg_push_vmid_valid),
      .reg_push_vmid(reg_push_vmid),
      .reg_push_addr_valid(reg_push_addr_valid),
      .reg_push_start(reg_push_start),
      .reg_push_count(reg_push_count),
      .reg_push_mask(reg_push_mask),
      .ini_cq_room(ini_cq_room),
      .reg_gen(reg_gen),
      .reg_gen_write(reg_gen_write),
      .reg_timeout(reg_timeout),
      .reg_range_max(reg_range_max),
      .ini_pending(ini_pending),
      .ini_hold(ini_hold),
      .ini_done(ini_done),
      .ini_err_timeout(ini_err_timeout),
      .ini_timeout_node(ini_timeout_node),
      .ini_err_answer(ini_err_answer),
      .ini_answer_node(ini_answer_node),
      .ini_err_stray(ini_err_stray),
      .fab_req_tx_valid(fab_req_tx_valid),
      .fab_req_tx_ready(fab_req_tx_ready),
      .fab_req_tx_msg(fab_req_tx_msg),
      .fab_rsp_rx_valid(fab_rsp_rx_valid),
      .fab_rsp_rx_ready(fab_rsp_rx_ready),
      .fab_rsp_rx_msg(fab_rsp_rx_msg)
  );

  localparam int BODY_W = REQ_W - REQ_TYPE_LSB;

  // expected commands, in push order
  typedef struct {
    logic [BODY_W-1:0] body;
    logic [NODES-1:0] mask;
    int pushed;
    bit idle;
  } cmd_t;

  // operations, by index, as the specification defines them
  typedef struct {
    bit live;
    bit ended;
    bit timed_out;
    int end_cycle;
    int first;
    logic [GEN_W-1:0] gen;
    logic [NODES-1:0] mask;
    logic [NODES-1:0] sent;
    logic [NODES-1:0] answered;
    logic [NODE_W-1:0] node;
  } op_t;

  // responses in the fabric
  typedef struct {
    int due;
    logic [RSP_W-1:0] msg;
    bit duplicate;
  } rsp_t;

  cmd_t cmds[$];
  op_t ops[OPS];
  rsp_t fabric[$];

  int errors = 0;
  int cycle = 0;
  int pushes = 0;
  int dones = 0;
  int started = 0;
  int n_requests = 0;
  int n_counted = 0;
  int n_stray = 0;
  int n_timeouts = 0;
  int n_err_answers = 0;
  int n_done_normal = 0;
  int n_started = 0;
  int n_idle_pushes = 0;
  int n_alone = 0;
  int last_no_done = 0;

  // fan-out in progress
  bit fo_active;
  int fo_op;
  logic [NODES-1:0] fo_left;
  bit last_presented;
  bit last_accepted;

  // generation writes and time-outs, for the hold
  logic [GEN_W-1:0] gen_last;
  bit gen_written;
  int last_gen_write;
  int last_timeout;
  int hold_seen_at;

  // expectations for the cycle after a response
  bit expect_stray;
  bit expect_answer_err;
  logic [NODE_W-1:0] expect_answer_node;
  bit hold_required;

  function automatic logic [NODE_W-1:0] lowest(logic [NODES-1:0] mask);
    for (int n = 0; n < NODES; n++) if (mask[n]) return NODE_W'(n);
    return '0;
  endfunction

  function automatic void error(string text);
    $display("ERROR %0t cycle %0d: %s", $time, cycle, text);
    errors++;
  endfunction

  function automatic void model_reset();
    cmds.delete();
    for (int o = 0; o < OPS; o++) ops[o] = '{default: '0};
    fo_active = 1'b0;
    last_presented = 1'b0;
    last_accepted = 1'b0;
    gen_written = 1'b0;
    last_gen_write = -1;
    last_timeout = -1;
    hold_seen_at = -1;
    expect_stray = 1'b0;
    expect_answer_err = 1'b0;
    hold_required = 1'b0;
    pushes = 0;
    dones = 0;
    started = 0;
  endfunction

  // the conversion at enqueue
  function automatic cmd_t convert();
    cmd_t c;
    bit   gvma = reg_push_type == FT_HGVMA;
    bit   range = reg_push_addr_valid && !gvma && reg_push_count <= COUNT_W'(reg_range_max);
    c.body = {
      reg_push_count[PAGES_W-1:0],
      reg_push_start,
      range,
      reg_push_vmid,
      reg_push_vmid_valid && reg_push_type != FT_SFENCE,
      reg_push_asid,
      reg_push_asid_valid && !gvma,
      reg_push_type
    };
    c.mask = reg_push_mask & ~(NODES'(1) << node_id);
    return c;
  endfunction

  // Fields with a clear valid bit carry any value, so they are compared
  // only where they count.
  function automatic bit body_equal(logic [BODY_W-1:0] a, logic [BODY_W-1:0] b);
    logic [BODY_W-1:0] care = '1;
    int asid_lsb = REQ_ASID_LSB - REQ_TYPE_LSB;
    int vmid_lsb = REQ_VMID_LSB - REQ_TYPE_LSB;
    int start_lsb = REQ_START_LSB - REQ_TYPE_LSB;
    if (!b[REQ_ASID_VALID_BIT-REQ_TYPE_LSB]) care[asid_lsb+:ASID_W] = '0;
    if (!b[REQ_VMID_VALID_BIT-REQ_TYPE_LSB]) care[vmid_lsb+:VMID_W] = '0;
    if (!b[REQ_ADDR_VALID_BIT-REQ_TYPE_LSB]) care[start_lsb+:VPN_W+PAGES_W] = '0;
    return (a & care) == (b & care);
  endfunction

  function automatic logic [NODES-1:0] random_mask();
    logic [NODES-1:0] m = '0;
    int r = $urandom_range(19);
    if (r == 0) m = '1;
    else if (r < 4) for (int n = 0; n < NODES; n++) m[n] = 1'($urandom_range(1));
    else repeat ($urandom_range(4, 1)) m[$urandom_range(NODES-1)] = 1'b1;
    if ($urandom_range(3) == 0) m[node_id] = 1'b1;
    if ((m & ~(NODES'(1) << node_id)) == '0) m[(int'(node_id)+1)%NODES] = 1'b1;
    return m;
  endfunction

  task automatic drive_push();
    int r = $urandom_range(9);
    reg_push_valid = 1'b0;
    if (!gen_written || !ini_cq_room || $urandom_range(5) != 0) return;
    reg_push_valid = 1'b1;
    reg_push_type = r < 4 ? FT_SFENCE : r < 8 ? FT_HVVMA : FT_HGVMA;
    reg_push_asid_valid = $urandom_range(1);
    reg_push_asid = ASID_W'($urandom);
    reg_push_vmid_valid = reg_push_type == FT_HVVMA ? 1'b1 : 1'($urandom_range(1));
    reg_push_vmid = VMID_W'($urandom);
    reg_push_addr_valid = $urandom_range(2) != 0;
    reg_push_start = {20'($urandom), 32'($urandom)};
    r = $urandom_range(9);
    reg_push_count = r < 6 ? COUNT_W'($urandom_range(70, 1)) :
        r < 8 ? COUNT_W'(reg_range_max) + 1 : r < 9 ? COUNT_W'(reg_range_max) : $urandom | 1;
    reg_push_mask = random_mask();
  endtask

  // firmware: a new generation after a hold, now and then one without
  task automatic drive_gen();
    reg_gen_write = 1'b0;
    if (!gen_written && $urandom_range(3) == 0) reg_gen_write = 1'b1;
    if (ini_hold && hold_seen_at < 0) hold_seen_at = cycle;
    if (ini_hold && cycle - hold_seen_at >= 4 && $urandom_range(7) == 0) reg_gen_write = 1'b1;
    if ($urandom_range(999) == 0) reg_gen_write = 1'b1;
    // writes close behind a time-out, before the hold shows
    if (last_timeout >= 0 && cycle - last_timeout <= 3 && $urandom_range(3) == 0)
      reg_gen_write = 1'b1;
  endtask

  // a response this cycle, stray ones mixed in
  task automatic drive_response();
    int pick = -1;
    fab_rsp_rx_valid = 1'b0;
    for (int i = 0; i < fabric.size(); i++) begin
      if (fabric[i].due <= cycle && (pick < 0 || fabric[i].due < fabric[pick].due)) pick = i;
    end
    if (pick >= 0 && $urandom_range(4) != 0) begin
      rsp_t r = fabric[pick];
      fabric.delete(pick);
      fab_rsp_rx_valid = 1'b1;
      fab_rsp_rx_msg   = r.msg;
      // A duplicate goes out only while its operation is still open, where
      // it is unambiguously a second answer.
      if (r.duplicate) begin
        int o = int'(r.msg[RSP_OP_LSB+:OP_W]);
        int s = int'(r.msg[RSP_SRC_LSB+:NODE_W]);
        if (o >= OPS || !ops[o].live || ops[o].gen != r.msg[RSP_GEN_LSB+:GEN_W] ||
            !ops[o].answered[s])
          fab_rsp_rx_valid = 1'b0;
      end
    end else if ($urandom_range(199) == 0) begin
      // wrong generation, or a node never sent to
      int o = $urandom_range(OPS - 1);
      logic [NODES-1:0] never = ~ops[o].mask & ~(NODES'(1) << node_id);
      fab_rsp_rx_valid = 1'b1;
      fab_rsp_rx_msg = '0;
      fab_rsp_rx_msg[RSP_OP_LSB+:OP_W] = OP_W'(o);
      fab_rsp_rx_msg[RSP_ERR_BIT] = $urandom_range(1);
      if (OPS < (1 << OP_W) && $urandom_range(3) == 0) begin
        // an index that names no operation
        fab_rsp_rx_msg[RSP_OP_LSB+:OP_W] = OP_W'($urandom_range((1 << OP_W) - 1, OPS));
        fab_rsp_rx_msg[RSP_GEN_LSB+:GEN_W] = ops[o].gen;
        fab_rsp_rx_msg[RSP_SRC_LSB+:NODE_W] = lowest(ops[o].mask);
      end else if ($urandom_range(1) == 0 || never == '0) begin
        fab_rsp_rx_msg[RSP_GEN_LSB+:GEN_W]  = ops[o].gen ^ (GEN_W'(1) << (GEN_W - 1));
        fab_rsp_rx_msg[RSP_SRC_LSB+:NODE_W] = lowest(ops[o].mask);
      end else begin
        fab_rsp_rx_msg[RSP_GEN_LSB+:GEN_W]  = ops[o].gen;
        fab_rsp_rx_msg[RSP_SRC_LSB+:NODE_W] = lowest(never);
      end
    end
  endtask

  // one request handshake, checked against the command at the queue head
  task automatic check_request();
    logic [NODE_W-1:0] dst = fab_req_tx_msg[REQ_DST_LSB+:NODE_W];
    logic [GEN_W-1:0] gen = fab_req_tx_msg[REQ_GEN_LSB+:GEN_W];
    int op = int'(fab_req_tx_msg[REQ_OP_LSB+:OP_W]);
    logic [BODY_W-1:0] body = fab_req_tx_msg[REQ_W-1:REQ_TYPE_LSB];
    bit fresh = !last_presented || last_accepted;

    if (fab_req_tx_msg[REQ_SRC_LSB+:NODE_W] != node_id) error("request SRC is not the own node");

    if (fresh) begin
      if (fo_active) begin
        // next node of the current command
        if (ops[fo_op].timed_out) error("request of an operation after its time-out");
        if (op != fo_op || gen != ops[fo_op].gen || dst != lowest(fo_left))
          error($sformatf(
                "request to %0d op %0d, expected %0d op %0d", dst, op, lowest(fo_left), fo_op));
        if (!body_equal(body, cmds[0].body)) error("request fields differ from the command");
        fo_left[dst] = 1'b0;
      end else begin
        // first request of the next command
        if (cmds.size() == 0) begin
          error("request without a queued command");
          return;
        end
        if (op >= OPS || ops[op].live) error($sformatf("operation %0d started while live", op));
        if (gen != reg_gen_prev) error("operation did not take GEN of its start cycle");
        if (last_timeout >= 0 && last_timeout < cycle - 1 && last_gen_write <= last_timeout)
          error("operation started during the hold");
        if (!body_equal(body, cmds[0].body)) error("request fields differ from the command");
        if (dst != lowest(cmds[0].mask)) error("first request is not to the lowest node");
        // push to first request of a command pushed into an idle initiator
        if (cmds[0].idle) begin
          if (cycle - cmds[0].pushed != PUSH_TO_REQUEST)
            error($sformatf("first request %0d cycles after the push", cycle - cmds[0].pushed));
          n_idle_pushes++;
        end
        ops[op] = '{default: '0};
        ops[op].live = 1'b1;
        ops[op].first = cycle;
        ops[op].gen = gen;
        ops[op].mask = cmds[0].mask;
        fo_active = 1'b1;
        fo_op = op;
        fo_left = cmds[0].mask & ~(NODES'(1) << dst);
        started++;
        n_started++;
      end
    end

    if (fab_req_tx_ready) begin
      n_requests++;
      ops[op].sent[dst] = 1'b1;
      if ($urandom_range(29) != 0 || reg_timeout == 0) begin
        rsp_t r;
        r.due = cycle + $urandom_range(MAX_DELAY, 1);
        r.msg = '0;
        r.msg[RSP_SRC_LSB+:NODE_W] = dst;
        r.msg[RSP_DST_LSB+:NODE_W] = node_id;
        r.msg[RSP_GEN_LSB+:GEN_W] = gen;
        r.msg[RSP_OP_LSB+:OP_W] = OP_W'(op);
        r.msg[RSP_ERR_BIT] = $urandom_range(19) == 0;
        r.duplicate = 1'b0;
        fabric.push_back(r);
        if ($urandom_range(39) == 0) begin
          r.duplicate = 1'b1;
          r.due = r.due + $urandom_range(MAX_DELAY, 1);
          fabric.push_back(r);
        end
      end
    end
  endtask

  // a response accepted this cycle, classified by the counting rule
  task automatic check_response();
    int op = int'(fab_rsp_rx_msg[RSP_OP_LSB+:OP_W]);
    logic [NODE_W-1:0] src = fab_rsp_rx_msg[RSP_SRC_LSB+:NODE_W];
    logic [GEN_W-1:0] gen = fab_rsp_rx_msg[RSP_GEN_LSB+:GEN_W];
    bit counted = op < OPS && ops[op].live && !ops[op].ended && ops[op].gen == gen &&
        ops[op].sent[src] && !ops[op].answered[src] &&
        !(ops[op].timed_out && ops[op].end_cycle < cycle);
    if (counted) begin
      ops[op].answered[src] = 1'b1;
      expect_answer_err = fab_rsp_rx_msg[RSP_ERR_BIT];
      expect_answer_node = src;
      n_counted++;
      if (expect_answer_err) n_err_answers++;
    end else begin
      expect_stray = 1'b1;
      n_stray++;
    end
  endtask

  // ends of operations in this cycle: answers first, then time-outs
  task automatic check_ends();
    for (int o = 0; o < OPS; o++) begin
      if (ops[o].live && !ops[o].ended) begin
        if (ops[o].answered == ops[o].mask) begin
          ops[o].ended = 1'b1;
          ops[o].end_cycle = cycle;
        end else if (reg_timeout != 0 && cycle - ops[o].first >= int'(reg_timeout)) begin
          ops[o].ended = 1'b1;
          ops[o].timed_out = 1'b1;
          ops[o].end_cycle = cycle;
          ops[o].node = lowest(ops[o].mask & ~ops[o].answered);
          last_timeout = cycle;
        end
      end
    end
  endtask

  // operations counted by the initiator, in any order among those ended
  task automatic check_done();
    int o = -1;
    for (int i = 0; i < OPS; i++) if (dut.ini_end[i]) o = i;
    if (!ini_done) begin
      last_no_done = cycle;
      if (ini_err_timeout) error("time-out without a completion");
      return;
    end
    dones++;
    if (o < 0 || !ops[o].live || !ops[o].ended) begin
      error($sformatf("completion of operation %0d, which has not ended", o));
      return;
    end
    if (cycle < ops[o].end_cycle + END_TO_DONE || cycle > ops[o].end_cycle + END_TO_DONE + OPS - 1)
      error($sformatf("operation %0d ended in %0d, counted in %0d", o, ops[o].end_cycle, cycle));
    // a later count only behind counts of other operations in every cycle
    if (cycle > ops[o].end_cycle + END_TO_DONE && last_no_done >= ops[o].end_cycle + END_TO_DONE)
      error($sformatf(
            "operation ended in %0d, counted in %0d after an idle cycle", ops[o].end_cycle, cycle));
    if (cycle == ops[o].end_cycle + END_TO_DONE) n_alone++;
    if (ini_err_timeout != ops[o].timed_out)
      error($sformatf(
            "operation %0d counted with time-out %0b, expected %0b",
            o,
            ini_err_timeout,
            ops[o].timed_out
            ));
    if (ops[o].timed_out) begin
      n_timeouts++;
      if (ini_timeout_node != ops[o].node)
        error($sformatf("time-out node %0d, expected %0d", ini_timeout_node, ops[o].node));
      if (last_gen_write <= ops[o].end_cycle && !reg_gen_write) hold_required = 1'b1;
    end else begin
      n_done_normal++;
    end
    ops[o].live = 1'b0;
  endtask

  logic [GEN_W-1:0] reg_gen_prev;
  int pushes_before;
  int dones_before;
  int starts_seen;

  initial begin
    int resets_done = 0;
    int next_reset = CYCLES / (RESETS + 1);
    node_id = NODE_W'(SEED_NODE % NODES);
    reg_push_valid = 1'b0;
    reg_push_type = '0;
    reg_push_asid_valid = 1'b0;
    reg_push_asid = '0;
    reg_push_vmid_valid = 1'b0;
    reg_push_vmid = '0;
    reg_push_addr_valid = 1'b0;
    reg_push_start = '0;
    reg_push_count = '0;
    reg_push_mask = '0;
    gen_last = GEN_W'($urandom);
    reg_gen = gen_last;
    reg_gen_prev = gen_last;
    reg_gen_write = 1'b0;
    reg_timeout = '0;
    reg_range_max = PAGES_W'(RANGE_MAX_RESET);
    fab_req_tx_ready = 1'b0;
    fab_rsp_rx_valid = 1'b0;
    fab_rsp_rx_msg = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // reset alone in mid-traffic; answers in the fabric arrive later
      if (cycle == next_reset && resets_done < RESETS) begin
        rst_n = 1'b0;
        resets_done++;
        next_reset = cycle + CYCLES / (RESETS + 1);
        model_reset();
        reg_push_valid = 1'b0;
        reg_gen_write = 1'b0;
        fab_rsp_rx_valid = 1'b0;
        repeat ($urandom_range(
            3, 1
        )) begin
          @(negedge clk);
          cycle++;
          if (fab_req_tx_valid || fab_rsp_rx_ready || ini_done) error("output high in reset");
        end
        rst_n = 1'b1;
        continue;
      end

      // time-outs off in the first quarter, fast later, and now and then changed
      if (cycle == CYCLES / 4) reg_timeout = TIMEOUT_W'(TIMEOUT_FAST);
      if (cycle > CYCLES / 4 && $urandom_range(2999) == 0)
        reg_timeout = TIMEOUT_W'($urandom_range(3) == 0 ? 0 : $urandom_range(300, 20));
      if ($urandom_range(499) == 0)
        reg_range_max = PAGES_W'($urandom_range(1) ? RANGE_MAX_RESET : $urandom_range(100));

      drive_push();
      drive_gen();
      drive_response();
      fab_req_tx_ready = $urandom_range(3) != 0;

      #1;

      // pending: every push counted until its completion is
      if (int'(ini_pending) != pushes - dones)
        error($sformatf("PENDING %0d, expected %0d", ini_pending, pushes - dones));

      // answer and stray pulses of the response accepted a cycle ago
      if (ini_err_stray != expect_stray)
        error($sformatf("stray %0b, expected %0b", ini_err_stray, expect_stray));
      if (ini_err_answer != expect_answer_err ||
          (expect_answer_err && ini_answer_node != expect_answer_node))
        error("error answer pulse differs");
      expect_stray = 1'b0;
      expect_answer_err = 1'b0;
      // The hold shows once a time-out is counted, and only while no GEN write
      // has followed the latest time-out.
      if (hold_required && !ini_hold) error("no hold after a time-out");
      if (ini_hold && !(last_timeout >= 0 && last_gen_write <= last_timeout))
        error("hold without a time-out since the last GEN write");

      check_done();
      // requests of one command in consecutive cycles
      if (fo_active && last_accepted && fo_left != '0 && !ops[fo_op].timed_out && !fab_req_tx_valid)
        error("gap in a fan-out");
      if (fab_req_tx_valid) check_request();
      if (ini_cq_room != (pushes - started < CQ_DEPTH)) error("command queue room differs");
      last_presented = fab_req_tx_valid;
      last_accepted  = fab_req_tx_valid && fab_req_tx_ready;
      if (fab_rsp_rx_valid && fab_rsp_rx_ready) check_response();
      check_ends();

      // the fan-out ends with its last request, or with the one presented at its time-out
      if (fo_active && last_accepted && (fo_left == '0 || ops[fo_op].timed_out)) begin
        void'(cmds.pop_front());
        fo_active = 1'b0;
      end

      // the register side of this cycle
      if (reg_push_valid) begin
        cmd_t c;
        c = convert();
        c.pushed = cycle;
        c.idle = ini_pending == 0 && !ini_hold && !fab_req_tx_valid;
        cmds.push_back(c);
        pushes++;
      end
      if (reg_gen_write) begin
        gen_last = gen_last + 1'b1;
        gen_written = 1'b1;
        last_gen_write = cycle;
        hold_seen_at = -1;
        hold_required = 1'b0;
      end
      reg_gen_prev = reg_gen;

      @(posedge clk);
      #1;
      reg_gen = gen_last;
    end

    // drain: no new commands, every answer delivered
    reg_push_valid = 1'b0;
    $display("requests %0d, answers counted %0d (errors %0d), stray %0d", n_requests, n_counted,
             n_err_answers, n_stray);
    $display("operations %0d, done %0d, timed out %0d", n_started, n_done_normal, n_timeouts);
    $display("push to first request %0d cycles (%0d pushes into an idle initiator)",
             PUSH_TO_REQUEST, n_idle_pushes);
    $display("end to completion %0d cycles (%0d operations counted without delay)", END_TO_DONE,
             n_alone);
    if (n_requests == 0 || n_counted == 0 || n_stray == 0 || n_timeouts == 0 ||
        n_err_answers == 0 || n_done_normal == 0 || n_idle_pushes == 0 || n_alone == 0) begin
      error("a case was never reached");
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
