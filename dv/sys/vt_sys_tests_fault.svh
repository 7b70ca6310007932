// System tests of resets, hangs and malformed commands, included in tb_sys

localparam int FAULT_TIMEOUT = 1200;
localparam int RESET_TIMEOUT = 2500;
localparam int RESET_ROUNDS = 4;
localparam int FABRIC_ROOM = 2;

// resets of the node under test, as cycle windows
longint unsigned reset_start[$];
longint unsigned reset_end[$];

// TIMEOUT_NODE of every time-out seen by firmware, per node
int timeout_nodes[NODES][$];
bit [31:0] events_seen[NODES];

// message fields
function automatic bit [REQ_W-1:0] pack_request(int dst, int src, int gen, int op, vt_fence_t f,
                                                int count);
  return {
    SDA_PAGES_W'(count),
    f.addr,
    f.addr_valid,
    f.vmid,
    f.vmid_valid,
    f.asid,
    f.asid_valid,
    FT_W'(f.kind),
    OP_W'(op),
    SDA_GEN_W'(gen),
    NODE_W'(src),
    NODE_W'(dst)
  };
endfunction

function automatic bit [RSP_W-1:0] pack_response(int dst, int src, int gen, int op, bit err);
  return {err, OP_W'(op), SDA_GEN_W'(gen), NODE_W'(src), NODE_W'(dst)};
endfunction

function automatic int msg_dst(bit [RSP_W-1:0] msg);
  return int'(msg[NODE_W-1:0]);
endfunction

function automatic int msg_src(bit [RSP_W-1:0] msg);
  return int'(msg[2*NODE_W-1:NODE_W]);
endfunction

// GEN and OP of a request or response, which sit at the same bits
function automatic int msg_tag(bit [RSP_W-1:0] msg);
  return int'(msg[2*NODE_W+SDA_GEN_W+OP_W-1:2*NODE_W]);
endfunction

function automatic bit rsp_err(bit [RSP_W-1:0] msg);
  return msg[RSP_W-1];
endfunction

// raw register access, with PSLVERR returned
task automatic reg_write(int n, bit [11:0] addr, bit [31:0] data, output bit err);
  bit [31:0] unused;
  apb_access(n, 1, addr, data, unused, err);
endtask

task automatic reg_read(int n, bit [11:0] addr, output bit [31:0] data);
  bit err;
  apb_access(n, 0, addr, 0, data, err);
  if (err && !apb_aborted[n]) fail($sformatf("node %0d: PSLVERR on a read of %h", n, addr));
endtask

task automatic expect_reg(int n, bit [11:0] addr, bit [31:0] value, string what);
  bit [31:0] data;
  reg_read(n, addr, data);
  if (data !== value && !apb_aborted[n])
    fail($sformatf("node %0d %s: register %h reads %h, expected %h", n, what, addr, data, value));
endtask

task automatic fw_new_gen(int n);
  gen_value[n] = (gen_value[n] + 1) % (1 << SDA_GEN_W);
  fw_write(n, REG_GEN, gen_value[n]);
endtask

task automatic fw_setup(int n, int unsigned timeout);
  fw_new_gen(n);
  fw_write(n, REG_TIMEOUT, timeout);
  fw_write(n, REG_RANGE_MAX, RANGE_MAX);
  fw_write(n, REG_EVENT, 32'hff);
endtask

// Stage a command without pushing it
task automatic fw_stage(int n, bit [31:0] type_word, vt_fence_t f, bit [31:0] count,
                        bit [31:0] mask);
  fw_write(n, REG_CMD_TYPE, type_word);
  fw_write(n, REG_CMD_ASID, 32'(f.asid));
  fw_write(n, REG_CMD_VMID, 32'(f.vmid));
  fw_write(n, REG_CMD_START_LO, f.addr[31:0]);
  fw_write(n, REG_CMD_START_HI, 32'(f.addr[VPN_W-1:32]));
  fw_write(n, REG_CMD_COUNT, count);
  fw_write(n, REG_CMD_MASK, mask);
endtask

function automatic bit [31:0] type_word_of(vt_fence_t f);
  return 32'(f.kind) | (32'(f.asid_valid) << 4) | (32'(f.vmid_valid) << 5) |
      (32'(f.addr_valid) << 8);
endfunction

// Poll one node until no command is pending. A time-out is handled as the
// generation rule asks: TIMEOUT_NODE is recorded and GEN is written anew.
task automatic fw_settle(int n, int unsigned limit, output bit [31:0] events, output bit ok);
  bit [31:0] status;
  bit [31:0] now;
  bit [31:0] node_record;
  longint unsigned start;
  start  = cycle;
  events = 0;
  ok     = 1;
  forever begin
    reg_read(n, REG_EVENT, now);
    events |= now;
    if (now & EV_TIMEOUT) begin
      reg_read(n, REG_TIMEOUT_NODE, node_record);
      timeout_nodes[n].push_back(int'(node_record));
      fw_write(n, REG_EVENT, EV_TIMEOUT);
      fw_new_gen(n);
    end
    reg_read(n, REG_STATUS, status);
    if (status[7:0] == 0 && !status[9]) break;
    if (cycle - start > limit) begin
      ok = 0;
      return;
    end
    repeat (10) @(negedge clk);
  end
  reg_read(n, REG_EVENT, now);
  events |= now;
  events_seen[n] |= events;
endtask

// One request through an L1 model, asked again when a reset dropped it
task automatic ask_settled(int n, int port, vt_context_t ctx, bit [VPN_W-1:0] vpn,
                           output vt_l1_answer_t a);
  for (int k = 0; k < 4; k++) begin
    wait (node_rst_n[n] === 1'b1 && init_done[n] === 1'b1);
    ask(n, port, ctx, vpn, make_attr(ACC_LOAD, 0), a);
    if (!a.dropped) return;
  end
endtask

function automatic bit reset_between(longint unsigned from, longint unsigned to);
  foreach (reset_start[k]) if (reset_start[k] <= to && reset_end[k] >= from) return 1;
  return 0;
endfunction

// The fences of a command that completed for its targets, handed to their
// scoreboards
function automatic void credit_command(vt_sys_cmd_t cmd, int init, bit [31:0] targets);
  vt_fence_t list[$];
  for (int t = 0; t < NODES; t++) begin
    if (t == init || !targets[t]) continue;
    list.delete();
    command_fences(cmd.f, cmd.count, RANGE_MAX, list);
    foreach (list[j]) begin
      check_applied(t, list[j], cmd.push_cycle);
      cmd_board[t].complete(list[j], cmd.version);
    end
  end
endfunction

// Reset node r a few times, each reset a few cycles long and released a
// little after a rising edge. Each reset waits for a request on its way to
// r or, with busy set and in every second round, for one of r's own, and
// falls up to 40 cycles later, so that the request is in the fabric or
// already in a queue.
task automatic reset_driver(int r, int rounds, bit busy);
  for (int k = 0; k < rounds; k++) begin
    longint unsigned waited;
    repeat ($urandom_range(2000, 400)) @(posedge clk);
    waited = cycle;
    while (cycle - waited < 3000 &&
           ((busy && k % 2 == 1) ? u_req_net.from(r) : u_req_net.toward(r)) == 0)
      @(posedge clk);
    repeat ($urandom_range(40)) @(posedge clk);
    #3;
    node_reset[r] = 1'b1;
    node_resets[r]++;
    reset_start.push_back(cycle);
    $display("node %0d: reset at cycle %0d", r, cycle);
    repeat ($urandom_range(20, 3)) @(posedge clk);
    #3;
    node_reset[r] = 1'b0;
    reset_end.push_back(cycle);
  end
endtask

// After a lone reset: registers at their reset values, every answer stray,
// a push refused until GEN is written
task automatic check_after_reset(int r);
  bit [31:0] data;
  bit err;
  longint unsigned released;
  int strays;
  int epoch;
  wait (node_rst_n[r] === 1'b1);
  released = cycle;
  epoch = node_resets[r];
  expect_reg(r, REG_STATUS, STATUS_GEN_NEEDED, "after reset");
  expect_reg(r, REG_DONE, 0, "after reset");
  expect_reg(r, REG_GEN, 0, "after reset");
  expect_reg(r, REG_TIMEOUT, SDA_TIMEOUT_RESET, "after reset");
  expect_reg(r, REG_RANGE_MAX, SDA_RANGE_MAX_RESET, "after reset");
  expect_reg(r, REG_IRQ_ENABLE, 0, "after reset");
  expect_reg(r, REG_CMD_MASK, 0, "after reset");
  reg_write(r, REG_PUSH, 0, err);
  if (!err) fail($sformatf("node %0d: PUSH accepted after reset before a GEN write", r));

  // answers to the lost commands arrive and must be stray
  repeat (300) @(negedge clk);
  strays = 0;
  foreach (u_rsp_net.log_list[k])
  if (u_rsp_net.log_list[k].kind == LOG_DELIVER && u_rsp_net.log_list[k].node == r &&
      u_rsp_net.log_list[k].cycle >= released && u_rsp_net.log_list[k].cycle + 8 < cycle)
    strays++;
  reg_read(r, REG_EVENT, data);
  if (node_resets[r] != epoch) return;
  if ((data & ~(EV_STRAY | EV_NO_GEN)) != 0 || !data[2])
    fail($sformatf("node %0d: EVENT %h after reset and a refused push", r, data));
  if (strays != 0 && !data[7])
    fail($sformatf("node %0d: %0d answers arrived after reset, but EVENT.STRAY is clear", r, strays
         ));
  if (data & EV_STRAY) $display("node %0d: %0d stray answers after reset", r, strays);
endtask

// Firmware of node n in the reset tests: one command at a time to random
// targets, which include node r most of the time. A command that times
// out must name node r, and one that completes must have fenced every
// target. When node n itself is reset, its lost command is pushed again.
task automatic reset_firmware(int n, int r, int iterations);
  vt_l1_answer_t a;
  vt_sys_cmd_t lost[$];
  int epoch;
  epoch = node_resets[n];
  for (int iter = 0; iter < iterations; iter++) begin
    int c;
    int i;
    int stage;
    int how;
    bit [31:0] mask;
    bit [31:0] events;
    bit [31:0] done_before;
    bit [31:0] done_after;
    bit ok;
    bit err;
    vt_sys_cmd_t cmd;
    c = $urandom_range(CONTEXTS - 1);
    i = $urandom_range(15);
    mask = random_targets(n);
    if (n != r && $urandom_range(9) < 6) mask[r] = 1'b1;

    // targets cache the page, then it changes
    for (int t = 0; t < NODES; t++) if (mask[t]) ask_settled(t, 1, ctxs[c], page_vpn(i), a);
    stage = (ctxs[c].v && $urandom_range(1)) ? STAGE_G : STAGE_FIRST;
    if (stage == STAGE_FIRST) how = invalid_first[c][i] ? CHANGE_REMAP : $urandom_range(1);
    else how = invalid_g[c][i] ? CHANGE_REMAP : $urandom_range(1);
    change(c, i, stage, how);
    random_command(c, i, stage, cmd.f, cmd.count);
    cmd.mask = mask;
    lost.push_back(cmd);

    // a reset of this node loses its command, so it is pushed again
    while (lost.size() != 0) begin
      cmd = lost.pop_front();
      if (node_resets[n] != epoch) begin
        check_after_reset(n);
        fw_setup(n, RESET_TIMEOUT);
        epoch = node_resets[n];
      end
      fw_write(n, REG_EVENT, 32'hff);
      reg_read(n, REG_DONE, done_before);
      fw_stage(n, type_word_of(cmd.f), cmd.f, cmd.count, cmd.mask);
      cmd.version = image.version;
      cmd.push_cycle = cycle;
      reg_write(n, REG_PUSH, 0, err);
      if (err) begin
        if (node_resets[n] == epoch) fail($sformatf("node %0d: push refused", n));
        lost.push_back(cmd);
        continue;
      end
      pushes[n]++;
      fw_settle(n, 4 * RESET_TIMEOUT, events, ok);
      reg_read(n, REG_DONE, done_after);
      if (node_resets[n] != epoch) begin
        lost.push_back(cmd);
        continue;
      end
      if (!ok) fail($sformatf("node %0d: command to %h never completed", n, cmd.mask));
      if (done_after != done_before + 1)
        fail($sformatf("node %0d: DONE went from %0d to %0d for one command", n, done_before,
                       done_after));
      if (events & EV_ERR_ANSWER) fail($sformatf("node %0d: error answer to %h", n, cmd.mask));
      if (events & EV_TIMEOUT) begin
        int named;
        named = timeout_nodes[n][$];
        if (!cmd.mask[r] || n == r || named != r || !reset_between(cmd.push_cycle, cycle))
          fail($sformatf(
               "node %0d: command to %h timed out naming node %0d, without a reset of node %0d",
               n,
               cmd.mask,
               named,
               r
               ));

        // every node below r answered, and r was reset
        mask[r] = 1'b0;
        cmd.mask[r] = 1'b0;
        credit_command(cmd, n, cmd.mask);
      end else begin
        credit_command(cmd, n, cmd.mask);
      end
      completed[n]++;
    end

    // every target answers from the new tables
    for (int t = 0; t < NODES; t++) if (mask[t]) ask_settled(t, $urandom_range(1), ctxs[c], page_vpn(i), a);
    repeat ($urandom_range(200)) @(negedge clk);
  end
  firmware_finished++;
endtask

// Every request delivered to a node is answered by it without error, unless
// the node was reset before it answered
function automatic void check_answers();
  int answered[int];
  foreach (u_rsp_net.log_list[k]) begin
    if (u_rsp_net.log_list[k].kind != LOG_SEND) continue;
    if (rsp_err(u_rsp_net.log_list[k].msg))
      fail($sformatf("node %0d answered node %0d with ERR at cycle %0d", msg_src(
           u_rsp_net.log_list[k].msg), msg_dst(u_rsp_net.log_list[k].msg),
           u_rsp_net.log_list[k].cycle));
  end
  foreach (u_req_net.log_list[k]) begin
    bit [RSP_W-1:0] request;
    bit found;
    if (u_req_net.log_list[k].kind != LOG_DELIVER) continue;
    request = RSP_W'(u_req_net.log_list[k].msg);
    found = 0;
    foreach (u_rsp_net.log_list[j]) begin
      if (u_rsp_net.log_list[j].kind == LOG_SEND &&
          u_rsp_net.log_list[j].cycle > u_req_net.log_list[k].cycle &&
          msg_src(u_rsp_net.log_list[j].msg) == u_req_net.log_list[k].node &&
          msg_dst(u_rsp_net.log_list[j].msg) == msg_src(request) &&
          msg_tag(u_rsp_net.log_list[j].msg) == msg_tag(request) && !answered.exists(j)) begin
        answered[j] = 1;
        found = 1;
        break;
      end
    end
    if (!found && !(u_req_net.log_list[k].node == NODES - 1 &&
                    reset_between(u_req_net.log_list[k].cycle, cycle)))
      fail($sformatf("node %0d never answered the request of node %0d delivered at cycle %0d",
                     u_req_net.log_list[k].node, msg_src(request), u_req_net.log_list[k].cycle));
  end
endfunction

// Node r is reset in mid-traffic while the others fence it and each other.
// With busy set, r runs its own firmware and hart too.
task automatic reset_test(bit busy, int iterations);
  int r;
  vt_l1_req_t targets[$];
  r = NODES - 1;
  u_req_net.logging = 1;
  u_rsp_net.logging = 1;
  for (int n = 0; n < NODES; n++) fw_write(n, REG_TIMEOUT, RESET_TIMEOUT);
  for (int c = 0; c < CONTEXTS; c++)
    for (int i = 0; i < 16; i++)
      targets.push_back(make_req(ctxs[c], page_vpn(i), make_attr(ACC_LOAD, 0)));
  for (int n = 0; n < NODES; n++) begin
    for (int p = 0; p < 2; p++) begin
      l1[n][p].set_targets(targets);
      l1[n][p].issue_pct = 20;
    end
  end
  random_running = 1;
  if (!busy) firmware_finished++;
  fork
    reset_firmware(0, r, iterations);
    reset_firmware(1, r, iterations);
    reset_firmware(2, r, iterations);
    if (busy) reset_firmware(3, r, iterations);
    random_hart(0);
    random_hart(1);
    random_hart(2);
    random_hart(3);
    reset_driver(r, RESET_ROUNDS, busy);
  join_none
  while (firmware_finished != NODES) begin
    repeat (200) @(negedge clk);
    for (int n = 0; n < NODES; n++)
    for (int p = 0; p < 2; p++) if (l1[n][p].random_left < 50) l1[n][p].add_random(100);
  end
  for (int n = 0; n < NODES; n++) for (int p = 0; p < 2; p++) l1[n][p].stop_random();
  random_running = 0;
  wait fork;
  if (node_resets[r] != RESET_ROUNDS)
    fail($sformatf("node %0d was reset %0d times, not %0d", r, node_resets[r], RESET_ROUNDS));
  repeat (500) @(negedge clk);
  check_answers();
  for (int n = 0; n < NODES; n++)
    $display("%s: node %0d saw %0d time-outs, pushed %0d commands and completed %0d", test_name, n,
             timeout_nodes[n].size(), pushes[n], completed[n]);
endtask

// Node h hangs: its drain or L1 flush never acknowledges, or the response
// network stops taking its answers. The time-out of an operation and the limit of
// an entry are measured on one command, then other nodes fill h's queue and
// node 0 fences the healthy nodes behind a command to h.
task automatic hung_test(string how);
  int h;
  int x;
  int op_tag;
  bit [31:0] events;
  bit [31:0] data;
  bit ok;
  longint unsigned pushed;
  longint unsigned first_present;
  longint unsigned accepted_at;
  longint unsigned irq_at;
  longint unsigned healthy_push;
  longint unsigned healthy_done;
  vt_fence_t f;
  vt_sys_cmd_t healthy;
  vt_l1_answer_t a;
  h = NODES - 1;
  x = 0;
  u_req_net.logging = 1;
  u_rsp_net.logging = 1;
  for (int n = 0; n < NODES; n++) fw_write(n, REG_TIMEOUT, FAULT_TIMEOUT);

  case (how)
    "drain": drain_hang[h] = 1;
    "flush": flush_hang[h] = 1;
    default: u_rsp_net.hold_tx[h] = 1;
  endcase

  // one operation to h alone: its time-out and irq
  fw_write(x, REG_EVENT, 32'hff);
  fw_write(x, REG_IRQ_ENABLE, EV_TIMEOUT);
  f = make_fence(FT_SFENCE, 1, page_vpn(3), 1, ctxs[0].asid);
  fw_stage(x, type_word_of(f), f, 1, 32'(1) << h);
  pushed = cycle;
  fw_write(x, REG_PUSH, 0);
  pushes[x]++;
  while (irq[x] !== 1'b1 && cycle - pushed < 4 * FAULT_TIMEOUT) @(negedge clk);
  irq_at = cycle;
  first_present = 0;
  accepted_at = 0;
  op_tag = -1;
  foreach (u_req_net.log_list[k]) begin
    if (u_req_net.log_list[k].cycle < pushed) continue;
    if (u_req_net.log_list[k].kind == LOG_PRESENT && u_req_net.log_list[k].node == x &&
        first_present == 0) begin
      first_present = u_req_net.log_list[k].cycle;
      op_tag = msg_tag(RSP_W'(u_req_net.log_list[k].msg));
    end
    if (u_req_net.log_list[k].kind == LOG_DELIVER && u_req_net.log_list[k].node == h &&
        accepted_at == 0)
      accepted_at = u_req_net.log_list[k].cycle;
  end
  $display("%s: request presented at %0d, accepted by node %0d at %0d, irq at %0d, TIMEOUT %0d",
           test_name, first_present, h, accepted_at, irq_at, FAULT_TIMEOUT);
  if (first_present == 0 || irq[x] !== 1'b1)
    fail("the command to the hung node never timed out");
  else if (irq_at <= first_present + FAULT_TIMEOUT || irq_at > first_present + FAULT_TIMEOUT + 5)
    fail($sformatf(
         "irq of the time-out %0d cycles after the first request, expected %0d to %0d",
         irq_at - first_present,
         FAULT_TIMEOUT + 1,
         FAULT_TIMEOUT + 5
         ));
  reg_read(x, REG_STATUS, data);
  if (data[7:0] != 0 || !data[9])
    fail($sformatf("STATUS %h after the time-out, expected PENDING 0 and GEN_HOLD", data));
  expect_reg(x, REG_TIMEOUT_NODE, h, "time-out");
  expect_reg(x, REG_DONE, 1, "time-out");
  fw_write(x, REG_IRQ_ENABLE, 0);

  // h answers at its entry limit with ERR, or without ERR once the fabric
  // takes the answer of its drained entry
  if (how == "fabric") begin
    repeat (FAULT_TIMEOUT) @(negedge clk);
    foreach (u_rsp_net.log_list[k])
    if (u_rsp_net.log_list[k].node == h && u_rsp_net.log_list[k].kind == LOG_SEND)
      fail($sformatf("node %0d sent an answer at cycle %0d with its output held", h,
                     u_rsp_net.log_list[k].cycle));
    u_rsp_net.hold_tx[h] = 0;
    repeat (100) @(negedge clk);
    u_rsp_net.hold_tx[h] = 1;
  end else begin
    while (cycle < accepted_at + FAULT_TIMEOUT + 100) @(negedge clk);
  end
  begin
    bit seen;
    seen = 0;
    foreach (u_rsp_net.log_list[k]) begin
      if (u_rsp_net.log_list[k].kind != LOG_PRESENT || u_rsp_net.log_list[k].node != h)
        continue;
      if (msg_tag(u_rsp_net.log_list[k].msg) != op_tag || seen) continue;
      seen = 1;
      if (rsp_err(u_rsp_net.log_list[k].msg) != (how != "fabric"))
        fail($sformatf("the answer of the hung node has ERR %0d", rsp_err(u_rsp_net.log_list[k].msg)));
      if (how != "fabric" &&
          (u_rsp_net.log_list[k].cycle < accepted_at + FAULT_TIMEOUT ||
           u_rsp_net.log_list[k].cycle > accepted_at + FAULT_TIMEOUT + 2))
        fail($sformatf(
             "entry limit answer presented %0d cycles after the request was accepted, expected %0d to %0d",
             u_rsp_net.log_list[k].cycle - accepted_at,
             FAULT_TIMEOUT,
             FAULT_TIMEOUT + 2
             ));
    end
    if (!seen) fail($sformatf("node %0d never answered at its entry limit", h));
  end
  reg_read(h, REG_EVENT, data);
  if (data[6] != (how != "fabric"))
    fail($sformatf("node %0d: EVENT %h, TGT_LIMIT must be set exactly for a limit answer", h, data));
  reg_read(x, REG_EVENT, data);
  if (!data[7] || data[5])
    fail($sformatf("node %0d: EVENT %h, the late error answer must be stray", x, data));
  fw_new_gen(x);
  fw_write(x, REG_EVENT, 32'hff);

  // other nodes fill h's queue and the fabric's room for it
  u_req_net.room = FABRIC_ROOM;
  for (int n = 1; n < h; n++) begin
    fw_write(n, REG_EVENT, 32'hff);
    for (int k = 0; k < 3; k++) begin
      f = make_fence(FT_SFENCE, 1, page_vpn(4 + k), 1, ctxs[1].asid);
      fw_stage(n, type_word_of(f), f, 1, 32'(1) << h);
      fw_write(n, REG_PUSH, 0);
      pushes[n]++;
    end
  end
  repeat (100) @(negedge clk);
  f = make_fence(FT_SFENCE, 1, page_vpn(5), 1, ctxs[0].asid);
  fw_stage(x, type_word_of(f), f, 1, 32'(1) << h);
  fw_write(x, REG_PUSH, 0);
  pushes[x]++;

  // the healthy nodes cache a page that then changes, and node 0 fences them
  for (int t = 1; t < h; t++) ask(t, 1, ctxs[0], page_vpn(9), make_attr(ACC_LOAD, 0), a);
  change(0, 9, STAGE_FIRST, CHANGE_REMAP);
  healthy.f = make_fence(FT_SFENCE, 1, page_vpn(9), 1, ctxs[0].asid);
  healthy.count = 1;
  healthy.mask = 0;
  for (int t = 1; t < h; t++) healthy.mask[t] = 1'b1;
  fw_stage(x, type_word_of(healthy.f), healthy.f, 1, healthy.mask);
  healthy.version = image.version;
  healthy.push_cycle = cycle;
  healthy_push = cycle;
  fw_write(x, REG_PUSH, 0);
  pushes[x]++;

  // the fabric takes h's answers again late, so that its queue moves at all
  if (how == "fabric") begin
    fork
      begin
        repeat (3 * FAULT_TIMEOUT) @(negedge clk);
        u_rsp_net.hold_tx[h] = 0;
      end
    join_none
  end

  fork
    begin
      bit [31:0] node_events;
      bit node_ok;
      fw_settle(1, 20 * FAULT_TIMEOUT, node_events, node_ok);
      if (!node_ok) fail("node 1: commands to the hung node never ended");
    end
    begin
      bit [31:0] node_events;
      bit node_ok;
      fw_settle(2, 20 * FAULT_TIMEOUT, node_events, node_ok);
      if (!node_ok) fail("node 2: commands to the hung node never ended");
    end
  join_none
  healthy_done = 0;
  fw_settle(x, 20 * FAULT_TIMEOUT, events, ok);
  if (!ok) fail("node 0: commands never ended");
  wait fork;
  begin
    bit [31:0] done;
    reg_read(x, REG_DONE, done);
    if (done != 3) fail($sformatf("node 0: DONE %0d after three commands", done));
  end

  // every time-out names the hung node, so the healthy command completed
  foreach (timeout_nodes[n]) begin
    foreach (timeout_nodes[n][k])
    if (timeout_nodes[n][k] != h)
      fail($sformatf("node %0d: a command timed out naming node %0d, not the hung node %0d", n,
                     timeout_nodes[n][k], h));
    if (events_seen[n] & EV_ERR_ANSWER)
      fail($sformatf("node %0d: an error answer was counted, so a limit answer beat a time-out", n
           ));
  end
  credit_command(healthy, x, healthy.mask);
  foreach (u_rsp_net.log_list[k]) begin
    if (u_rsp_net.log_list[k].kind == LOG_DELIVER && u_rsp_net.log_list[k].node == x &&
        msg_src(u_rsp_net.log_list[k].msg) != h)
      healthy_done = u_rsp_net.log_list[k].cycle;
  end
  $display("%s: healthy command pushed at %0d, last healthy answer at %0d, %0d time-outs at node 0",
           test_name, healthy_push, healthy_done, timeout_nodes[x].size());
  for (int t = 1; t < h; t++) begin
    int lane;
    expect_current(t, 1, 0, 9, make_attr(ACC_LOAD, 0), "healthy command", lane);
  end

  // the hart side recovers and the queues drain
  drain_hang[h] = 0;
  flush_hang[h] = 0;
  u_rsp_net.hold_tx[h] = 0;
  u_req_net.room = 0;
endtask

// Refused, empty and malformed commands at the registers, and malformed
// messages from the fabric. Nothing may be fenced for any of them.
task automatic malformed_test();
  bit [31:0] data;
  bit [31:0] done;
  bit err;
  int fences_before;
  longint unsigned messages_before;
  vt_fence_t f;
  vt_fence_t bad;
  int accepted;

  // reset values before any GEN write
  expect_reg(0, REG_STATUS, STATUS_GEN_NEEDED, "reset value");
  expect_reg(0, REG_TIMEOUT, SDA_TIMEOUT_RESET, "reset value");
  expect_reg(0, REG_RANGE_MAX, SDA_RANGE_MAX_RESET, "reset value");
  expect_reg(0, REG_NODES, NODES, "reset value");
  expect_reg(1, REG_NODE_ID, 1, "reset value");
  expect_reg(0, REG_CONFIG, {8'(SDA_PAGES_W), 8'(SDA_TQ_DEPTH), 8'(SDA_CQ_DEPTH), 8'(SDA_OPS)},
             "reset value");

  // NO_GEN wins over a malformed command
  messages_before = u_req_net.accepted;
  f = make_fence(FT_SFENCE, 1, page_vpn(1), 1, ctxs[0].asid);
  fw_stage(0, 32'h3, f, 1, 32'h2);
  reg_write(0, REG_PUSH, 0, err);
  if (!err) fail("PUSH before the GEN write was accepted");
  expect_reg(0, REG_EVENT, EV_NO_GEN, "push before GEN");
  for (int n = 0; n < NODES; n++) fw_init(n);
  gen_value[0] = 1;
  expect_reg(0, REG_STATUS, 0, "after the GEN write");

  fences_before = 0;
  for (int n = 0; n < NODES; n++) fences_before += tlb_fences[n] + flush_count[n];

  // malformed commands: TYPE 3, hfence.vvma without VMID, also when empty
  begin
    bit [31:0] bad_types[4] = '{32'h3, 32'h113, 32'h11, 32'h111};
    bit [31:0] bad_masks[4] = '{32'h2, 32'h6, 32'h2, 32'h1};
    bit [31:0] bad_counts[4] = '{1, 0, 1, 4};
    foreach (bad_types[k]) begin
      fw_write(0, REG_EVENT, 32'hff);
      fw_stage(0, bad_types[k], f, bad_counts[k], bad_masks[k]);
      reg_write(0, REG_PUSH, 0, err);
      if (!err) fail($sformatf("malformed CMD_TYPE %h was pushed", bad_types[k]));
      expect_reg(0, REG_EVENT, EV_MALFORMED, $sformatf("malformed CMD_TYPE %h", bad_types[k]));
    end
  end
  expect_reg(0, REG_DONE, 0, "malformed");
  expect_reg(0, REG_STATUS, 0, "malformed");

  // empty commands complete at the push: no pages, only the own node, or
  // only nodes that do not exist
  begin
    bit [31:0] empty_counts[3] = '{0, 1, 1};
    bit [31:0] empty_masks[3] = '{32'h2, 32'h1, 32'h0};
    empty_masks[2] = ~((32'(1) << NODES) - 1);
    foreach (empty_counts[k]) begin
      fw_write(0, REG_EVENT, 32'hff);
      fw_stage(0, 32'h110, f, empty_counts[k], empty_masks[k]);
      reg_write(0, REG_PUSH, 0, err);
      if (err) fail($sformatf("empty command %0d was refused", k));
      expect_reg(0, REG_EVENT, EV_COMPLETE_BIT, $sformatf("empty command %0d", k));
      expect_reg(0, REG_DONE, k + 1, $sformatf("empty command %0d", k));
    end
    expect_reg(0, REG_CMD_MASK, empty_masks[2] & ((32'(1) << NODES) - 1), "mask beyond NODES");
  end
  if (u_req_net.accepted != messages_before)
    fail("a refused or empty command sent a request");

  // a full command queue: the fabric holds node 0's output, one operation
  // starts and the queue fills behind its fan-out
  u_req_net.hold_tx[0] = 1;
  fw_write(0, REG_EVENT, 32'hff);
  f = make_fence(FT_SFENCE, 1, page_vpn(2), 1, ctxs[0].asid);
  fw_stage(0, type_word_of(f), f, 1, 32'h2);
  accepted = 0;
  for (int k = 0; k < SDA_CQ_DEPTH + SDA_OPS + 1; k++) begin
    reg_write(0, REG_PUSH, 0, err);
    if (err) break;
    accepted++;
  end
  if (accepted != SDA_CQ_DEPTH + 1)
    fail($sformatf("%0d pushes taken before CQ_FULL, expected %0d", accepted, SDA_CQ_DEPTH + 1));
  reg_read(0, REG_STATUS, data);
  if (data[7:0] != accepted || !data[10])
    fail($sformatf("STATUS %h with the queue full after %0d pushes", data, accepted));
  expect_reg(0, REG_EVENT, EV_CQ_FULL, "push to a full queue");

  // an empty or malformed push is decided before the full queue
  fw_write(0, REG_EVENT, 32'hff);
  fw_write(0, REG_CMD_COUNT, 0);
  reg_write(0, REG_PUSH, 0, err);
  if (err) fail("empty command refused while the queue is full");
  fw_write(0, REG_CMD_COUNT, 1);
  fw_write(0, REG_CMD_TYPE, 32'h3);
  reg_write(0, REG_PUSH, 0, err);
  if (!err) fail("malformed command accepted while the queue is full");
  expect_reg(0, REG_EVENT, EV_COMPLETE_BIT | EV_MALFORMED, "empty and malformed while full");
  u_req_net.hold_tx[0] = 0;
  fw_write(0, REG_EVENT, 32'hff);
  begin
    bit ok;
    fw_settle(0, 20000, data, ok);
    if (!ok) fail("the queued commands never completed");
    if (data & EV_BAD) fail($sformatf("EVENT %h after the queued commands", data));
  end
  expect_reg(0, REG_DONE, 3 + 1 + accepted, "queue full");

  // register map: RANGE_MAX saturates, unmapped and read-only offsets
  fw_write(0, REG_RANGE_MAX, 70000);
  expect_reg(0, REG_RANGE_MAX, (1 << SDA_PAGES_W) - 1, "RANGE_MAX above the limit");
  fw_write(0, REG_RANGE_MAX, RANGE_MAX);
  for (int k = 0; k < 3; k++) begin
    bit [11:0] offsets[3] = '{12'h04C, 12'h0FC, 12'hFFC};
    reg_write(0, offsets[k], 32'hffffffff, err);
    if (err) fail($sformatf("PSLVERR on a write to the unmapped offset %h", offsets[k]));
    expect_reg(0, offsets[k], 0, "unmapped offset");
  end
  reg_read(0, REG_DONE, done);
  reg_write(0, REG_STATUS, 32'hffffffff, err);
  if (err) fail("PSLVERR on a write to STATUS");
  reg_write(0, REG_DONE, 32'h0, err);
  if (err) fail("PSLVERR on a write to DONE");
  expect_reg(0, REG_DONE, done, "write to DONE");
  expect_reg(0, REG_STATUS, 0, "write to STATUS");

  // conversion at the target: a range that wraps at 2^52, a count that
  // needs all 32 bits, hfence.gvma with an address, sfence.vma with a VMID
  begin
    vt_fence_t sent[4];
    bit [31:0] counts[4] = '{3, 32'hffffffff, 1, 1};
    vt_fence_t want[$];
    int from;
    sent[0] = make_fence(FT_SFENCE, 1, {VPN_W{1'b1}} - 1, 1, ctxs[0].asid);
    sent[1] = make_fence(FT_SFENCE, 1, page_vpn(1), 1, ctxs[0].asid);
    sent[2] = make_fence(FT_HGVMA, 1, page_vpn(1), 1, ctxs[2].asid, 1, ctxs[2].vmid);
    sent[3] = make_fence(FT_SFENCE, 1, page_vpn(1), 1, ctxs[0].asid, 1, 5);
    want = {};
    begin
      vt_fence_t one;
      one = sent[0];
      for (int k = 0; k < 3; k++) begin
        one.addr = ({VPN_W{1'b1}} - 1) + VPN_W'(k);
        want.push_back(one);
      end
      one = sent[1];
      one.addr_valid = 0;
      want.push_back(one);
      one = sent[2];
      one.addr_valid = 0;
      one.asid_valid = 0;
      want.push_back(one);
      one = sent[3];
      one.vmid_valid = 0;
      want.push_back(one);
    end
    from = acked_fences[1].size();
    foreach (sent[k]) begin
      bit ok;
      fw_write(0, REG_EVENT, 32'hff);
      fw_stage(0, type_word_of(sent[k]), sent[k], counts[k], 32'h2);
      fw_write(0, REG_PUSH, 0);
      fw_settle(0, 20000, data, ok);
      if (!ok || (data & EV_BAD)) fail($sformatf("conversion command %0d: EVENT %h", k, data));
    end
    if (acked_fences[1].size() - from != want.size())
      fail($sformatf("node 1 applied %0d fences for the conversion commands, expected %0d",
                     acked_fences[1].size() - from, want.size()));
    else
      foreach (want[k]) begin
        vt_fence_t got;
        got = acked_fences[1][from+k];
        if (got.kind != want[k].kind || got.addr_valid != want[k].addr_valid ||
            (want[k].addr_valid && got.addr != want[k].addr) ||
            got.asid_valid != want[k].asid_valid || (want[k].asid_valid && got.asid != want[k].asid)
            || got.vmid_valid != want[k].vmid_valid ||
            (want[k].vmid_valid && got.vmid != want[k].vmid))
          fail($sformatf("conversion: node 1 applied %s, expected %s", fence_text(got), fence_text(
               want[k])));
      end
  end

  // malformed and odd requests from the fabric, sent to node 2 as if from
  // node 3 with a generation that node 3 never uses
  u_rsp_net.logging = 1;
  begin
    vt_fence_t incoming[4];
    int counts[4] = '{1, 1, 0, 1};
    bit want_err[4] = '{1, 1, 0, 0};
    int want_fences[4] = '{0, 0, 0, 1};
    int want_drains[4] = '{-1, -1, 1, 1};
    incoming[0] = make_fence(FT_SFENCE, 1, page_vpn(1), 1, ctxs[0].asid);
    incoming[0].kind = 2'd3;
    incoming[1] = make_fence(FT_HVVMA, 1, page_vpn(1), 1, ctxs[2].asid);
    incoming[1].vmid_valid = 0;
    incoming[2] = make_fence(FT_SFENCE, 1, page_vpn(1), 1, ctxs[0].asid);
    incoming[3] = make_fence(FT_SFENCE, 1, page_vpn(1), 1, ctxs[0].asid);
    fw_write(2, REG_EVENT, 32'hff);
    fw_write(3, REG_EVENT, 32'hff);
    foreach (incoming[k]) begin
      int fences_then;
      int drains_then;
      int flushes_then;
      int logged;
      bit found;
      fences_then = tlb_fences[2];
      drains_then = drain_count[2];
      flushes_then = flush_count[2];
      logged = u_rsp_net.log_list.size();

      // the last one names node 1 in DST, which the target does not check
      u_req_net.inject(2, pack_request(k == 3 ? 1 : 2, 3, 200, k, incoming[k], counts[k]));
      repeat (300) @(negedge clk);
      found = 0;
      for (int j = logged; j < u_rsp_net.log_list.size(); j++) begin
        if (u_rsp_net.log_list[j].kind != LOG_SEND) continue;
        found = 1;
        if (msg_src(u_rsp_net.log_list[j].msg) != 2 || msg_dst(u_rsp_net.log_list[j].msg) != 3 ||
            msg_tag(u_rsp_net.log_list[j].msg) != (200 | (k << SDA_GEN_W)) ||
            rsp_err(u_rsp_net.log_list[j].msg) != want_err[k])
          fail($sformatf("request %0d from the fabric: answer %h, expected ERR %0d to node 3", k,
                         u_rsp_net.log_list[j].msg, want_err[k]));
      end
      if (!found) fail($sformatf("request %0d from the fabric was never answered", k));
      if (flush_count[2] - flushes_then != want_fences[k])
        fail($sformatf("request %0d from the fabric: %0d L1 flushes, expected %0d", k,
                       flush_count[2] - flushes_then, want_fences[k]));
      if (tlb_fences[2] - fences_then != want_fences[k])
        fail($sformatf("request %0d from the fabric: %0d TLB fences, expected %0d", k,
                       tlb_fences[2] - fences_then, want_fences[k]));
      if (want_drains[k] >= 0 && drain_count[2] - drains_then != want_drains[k])
        fail($sformatf("request %0d from the fabric: %0d drains, expected %0d", k,
                       drain_count[2] - drains_then, want_drains[k]));
    end
    reg_read(2, REG_EVENT, data);
    if (data != 0) fail($sformatf("node 2: EVENT %h after serving malformed requests", data));
    reg_read(3, REG_EVENT, data);
    if (data != EV_STRAY) fail($sformatf("node 3: EVENT %h after answers it never asked for", data));
  end

  // an answer that names no operation is stray and counts nothing
  fw_write(0, REG_EVENT, 32'hff);
  reg_read(0, REG_DONE, done);
  u_rsp_net.inject(0, pack_response(0, 1, 1, 3, 0));
  repeat (50) @(negedge clk);
  expect_reg(0, REG_EVENT, EV_STRAY, "answer to no operation");
  expect_reg(0, REG_DONE, done, "answer to no operation");
endtask
