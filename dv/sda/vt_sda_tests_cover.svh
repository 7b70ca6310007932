// Directed tests of the agent's cover points, included in vt_sda_test

// Page and whole fences that node y received since a snapshot
function bit fences_since(int y, int pages, int wholes, int want_pages, int want_wholes,
                          string what);
  int got_pages = model.node[y].page_fences - pages;
  int got_wholes = model.node[y].whole_fences - wholes;
  check(got_pages == want_pages && got_wholes == want_wholes, $sformatf(
        "%s: node %0d got %0d page and %0d whole fences, expected %0d and %0d",
        what,
        env.ids[y],
        got_pages,
        got_wholes,
        want_pages,
        want_wholes
        ));
  return got_pages == want_pages && got_wholes == want_wholes;
endfunction

task hart_fence(int a, sda_fence_t f, output bit acked);
  int count_before = env.hart[a].fences;
  longint stop_at = env.cycle + 200;
  env.hart[a].want.push_back(f);
  while (env.hart[a].fences == count_before && env.cycle < stop_at) #10;
  acked = env.hart[a].fences == count_before + 1;
  check(acked, $sformatf("node %0d: hart fence %s not acknowledged", env.ids[a], fence_str(f)));
endtask

// every type with and without address, ASID and VMID from the hart, alone
// and while the sequencer applies a range on the same port
task test_cover_hart_types();
  bit acked;
  int a = 1;
  boot_all();
  for (int busy = 0; busy < 2; busy++) begin
    if (busy != 0) begin
      set_tlb_ack(8, 16);
      push_ok(0, page_cmd(52'h9_0000, 40, node_bit(a)));
      wait_page_fences(a, 1);
    end
    for (int kind = 0; kind < 3; kind++) begin
      for (int f = 0; f < 8; f++) begin
        sda_fence_t fence = env.hart[a].random_fence();
        fence.kind = 2'(kind);
        fence.asid_valid = f[0];
        fence.vmid_valid = f[1];
        fence.addr_valid = f[2];
        hart_fence(a, fence, acked);
        if (acked && busy == 0 && f[2]) model.hit($sformatf("hart_fence_type%0d_page", kind));
        if (acked && busy == 0 && !f[2]) model.hit($sformatf("hart_fence_type%0d_whole", kind));
      end
    end
    fw[0].wait_idle();
  end
endtask

// one page, exactly RANGE_MAX, one above it, the largest count, a range
// over the top of the address space and RANGE_MAX 0
task test_cover_ranges();
  int pages;
  int wholes;
  int y = 1;
  boot_all();
  fw[0].wr(A_RANGE_MAX, 8);

  pages  = model.node[y].page_fences;
  wholes = model.node[y].whole_fences;
  run_cmd(0, page_cmd(52'h5000, 1, node_bit(y)));
  if (fences_since(y, pages, wholes, 1, 0, "one page")) model.hit("range_one_page");

  pages  = model.node[y].page_fences;
  wholes = model.node[y].whole_fences;
  run_cmd(0, page_cmd(52'h6000, 8, node_bit(y)));
  if (fences_since(y, pages, wholes, 8, 0, "count equal to RANGE_MAX"))
    model.hit("range_at_range_max");

  pages  = model.node[y].page_fences;
  wholes = model.node[y].whole_fences;
  run_cmd(0, page_cmd(52'h7000, 9, node_bit(y)));
  run_cmd(0, page_cmd(52'h7000, 32'hffff_ffff, node_bit(y)));
  if (fences_since(y, pages, wholes, 0, 2, "count above RANGE_MAX"))
    model.hit("range_over_range_max");

  pages  = model.node[y].page_fences;
  wholes = model.node[y].whole_fences;
  run_cmd(0, make_cmd(T_HVVMA, 1, 16'h7, 1, 14'h9, 1, 52'hf_ffff_ffff_fffd, 6, node_bit(y)));
  if (fences_since(y, pages, wholes, 6, 0, "range across page 2^52-1")) model.hit("range_wraps");

  pages  = model.node[y].page_fences;
  wholes = model.node[y].whole_fences;
  fw[0].wr(A_RANGE_MAX, 0);
  run_cmd(0, page_cmd(52'h8000, 1, node_bit(y)));
  if (fences_since(y, pages, wholes, 0, 1, "RANGE_MAX 0")) model.hit("range_max_zero");
endtask

// every operation live and the command queue full at one initiator, then
// the target queue of the node they all name full with requests waiting
task test_cover_queues();
  bit [31:0] v;
  bit slverr;
  bit full = 0;
  int y = 1;
  longint stop_at;
  boot_all();
  env.drain[y].hold = 1;

  // initiator side
  for (int k = 0; k < model.ops + model.cq_depth; k++)
    push_ok(0, page_cmd(52'h100 + 52'(k), 1, node_bit(y)));
  stop_at = env.cycle + 400;
  while (model.node[0].live.size() < model.ops && env.cycle < stop_at) #10;
  fw[0].read(A_STATUS, v);
  check(v[7:0] == model.ops + model.cq_depth && v[ST_CQ_FULL], $sformatf(
        "STATUS %h with %0d operations and %0d commands pushed", v, model.ops, model.cq_depth));
  fw[0].push(page_cmd(52'h200, 1, node_bit(y)), slverr);
  check(slverr, "PUSH into a full command queue not refused");
  if (slverr && v[ST_CQ_FULL] && model.node[0].live.size() == model.ops)
    model.hit("initiator_operations_and_queue_full");

  // target side
  for (int a = 2; a < agents; a++) push_ok(a, page_cmd(52'h300 + 52'(a), 1, node_bit(y)));
  stop_at = env.cycle + 400;
  while (!full && env.cycle < stop_at) begin
    #10;
    full = model.held(y) == model.tq_depth && env.cur[y].req_rx_valid && !env.outs[y].req_rx_ready;
  end
  check(full, $sformatf("node %0d: target queue never full with a request waiting", env.ids[y]));
  wait_cycles(50);
  env.drain[y].hold = 0;
  for (int a = 0; a < agents; a++) begin
    bit [7:0] e;
    fw[a].wait_idle();
    fw[a].events(e);
    check((e & ((8'h1 << EV_TIMEOUT) | (8'h1 << EV_ERR_ANSWER))) == 0, $sformatf(
          "node %0d: EVENT %b after the held drain was released", env.ids[a], e));
  end
  for (int a = 0; a < agents; a++) run_cmd(a, page_cmd(52'h400, 2, all_but(a)));
endtask

// initiator a ends its command with a time-out that names node y
task expect_timeout(int a, int y);
  bit [31:0] v;
  bit [ 7:0] e;
  fw[a].wait_idle();
  fw[a].events(e);
  fw[a].read(A_TIMEOUT_NODE, v);
  check(e[EV_TIMEOUT] && v == env.ids[y], $sformatf(
        "node %0d: EVENT %b TIMEOUT_NODE %0d after node %0d was reset", env.ids[a], e, v, env.ids[y]
        ));
endtask

// Resets of one node with its own commands live, with requests of others
// in its target queue and a drain running, with a TLB fence and an L1 flush
// outstanding, and while requests and answers are on their way to it
task test_cover_resets();
  int unsigned d;
  int p;
  int stray;
  int dropped;
  int errors_before;
  longint stop_at;
  boot_all();

  // initiator 0 with every operation live and commands queued
  env.drain[1].hold = 1;
  for (int k = 0; k < model.ops + 1; k++) push_ok(0, page_cmd(52'h1000 + 52'(k), 1, node_bit(1)));
  stop_at = env.cycle + 400;
  while (model.node[0].live.size() < model.ops && env.cycle < stop_at) #10;
  stray = model.node[0].stray_seen;
  if (model.node[0].live.size() == model.ops && model.node[0].queued.size() != 0)
    model.hit("reset_with_own_commands_live");
  else fail("node 0: operations did not fill before its reset");
  env.reset_node(0, 3);
  wait_cycles(6);
  wait_node_up(0);
  fw[0].boot();
  env.drain[1].hold = 0;
  stop_at = env.cycle + 2000;
  while (model.node[0].stray_seen == stray && env.cycle < stop_at) #10;
  check(model.node[0].stray_seen > stray, "node 0: no answer from before its reset came back");
  fw[0].done_count(d);
  check(d == 0, $sformatf("node 0: DONE %0d after its commands were lost in a reset", d));
  fw[0].pending(p);
  check(p == 0, $sformatf("node 0: %0d commands pending after its reset", p));
  if (model.node[0].stray_seen > stray && d == 0) model.hit("answer_to_lost_command_stray");

  // target 3 with queued requests and its drain running
  fw[2].wr(A_TIMEOUT, 600);
  fw[4].wr(A_TIMEOUT, 600);
  fw[2].clear_events();
  env.drain[3].hold = 1;
  push_ok(2, page_cmd(52'h2000, 2, node_bit(3) | node_bit(4)));
  push_ok(4, page_cmd(52'h2100, 2, node_bit(3)));
  stop_at = env.cycle + 400;
  while (!(env.outs[3].drain_req && model.held(3) == 2) && env.cycle < stop_at) #10;
  if (env.outs[3].drain_req && model.held(3) == 2) model.hit("reset_with_entries_and_drain");
  else fail("node 3: no drain with two entries before its reset");
  env.reset_node(3, 2);
  wait_cycles(5);
  env.drain[3].hold = 0;
  wait_node_up(3);
  fw[3].boot();
  expect_timeout(2, 3);
  fw[4].wait_idle();
  heal_after_timeout(2);
  heal_after_timeout(4);
  fw[2].wr(A_TIMEOUT, 4000);

  // target 5 with a TLB fence and an L1 flush outstanding
  for (int k = 0; k < 8; k++) env.tlb[5].ack_plan.push_back(16);
  env.l1[5].never = 1;
  fw[4].clear_events();
  push_ok(4, page_cmd(52'h3000, 6, node_bit(5)));
  stop_at = env.cycle + 600;
  while (!(env.l1[5].busy && env.tlb[5].busy) && env.cycle < stop_at) #10;
  if (env.l1[5].busy && env.tlb[5].busy) model.hit("reset_with_fence_and_flush_open");
  else fail("node 5: no TLB fence beside an open L1 flush before its reset");
  env.reset_node(5, 2);
  wait_cycles(4);
  env.l1[5].never = 0;
  env.tlb[5].ack_plan.delete();
  wait_node_up(5);
  fw[5].boot();
  expect_timeout(4, 5);
  heal_after_timeout(4);
  fw[4].wr(A_TIMEOUT, 4000);

  // a request and an answer on their way to a node in reset
  dropped = env.fabric.dropped;
  set_delays(10, 10, 0, 0);
  fw[6].wr(A_TIMEOUT, 600);
  fw[6].clear_events();
  push_ok(6, page_cmd(52'h4000, 1, node_bit(7)));
  env.reset_node(7, 60);
  wait_cycles(80);
  wait_node_up(7);
  fw[7].boot();
  push_ok(7, page_cmd(52'h4100, 1, node_bit(6)));
  wait_cycles(4);
  env.reset_node(7, 200);
  wait_cycles(220);
  wait_node_up(7);
  fw[7].boot();
  check(env.fabric.dropped >= dropped + 2, $sformatf(
        "%0d messages dropped at the resets of node 7, expected 2", env.fabric.dropped - dropped));
  if (env.fabric.dropped >= dropped + 2) model.hit("message_dropped_in_reset");
  expect_timeout(6, 7);
  heal_after_timeout(6);
  fw[6].wr(A_TIMEOUT, 4000);
  set_delays(1, 20, 10, 10);

  // every node serves every other after the resets
  errors_before = errors;
  for (int a = 0; a < agents; a++) run_cmd(a, page_cmd(52'h5000, 2, all_but(a)));
  if (errors == errors_before) model.hit("served_after_reset");
endtask
