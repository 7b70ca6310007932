// Directed tests of the protocol model's counterexamples, included in vt_sda_test

// C1's request waits in X's output register past C1's time-out, and C2 takes
// its operation slot with a new generation: C1's answer must be stray.
task test_ce1_gen_match();
  int unsigned d0;
  int unsigned d;
  bit [7:0] e;
  int x = 0;
  int y = 1;
  boot_all();
  set_delays(2, 4, 0, 0);
  fw[y].wr(A_TIMEOUT, 0);
  fw[x].wr(A_TIMEOUT, 200);
  env.fabric.tx_allow[x] = 0;
  push_ok(x, page_cmd(52'h1100, 1, node_bit(y)));
  wait_cycles(300);
  fw[x].events(e);
  check(e[EV_TIMEOUT], "C1 did not time out");
  fw[x].wr(A_TIMEOUT, 0);
  fw[x].new_gen();
  fw[x].clear_events();
  fw[x].done_count(d0);
  push_ok(x, page_cmd(52'h2200, 1, node_bit(y)));

  // C1's request leaves alone, C2's stays in X's output register
  env.fabric.tx_allow[x] = 1;
  while (model.node[x].stray_seen == 0 && env.cycle < 20000) begin
    fw[x].done_count(d);
    check(d == d0, "C2 completed before its request left X");
  end
  check(model.node[x].stray_seen != 0, "Y's answer to C1 never arrived");
  for (int k = 0; k < 10; k++) begin
    fw[x].done_count(d);
    check(d == d0, "C2 completed with Y's answer to C1");
  end
  expect_events(x, 8'h1 << EV_STRAY, "answer to C1");
  env.fabric.tx_allow[x] = -1;
  fw[x].wait_idle();
  fw[x].done_count(d);
  check(d == d0 + 1, "C2 did not complete");
endtask

// after a time-out a push is queued but starts only once GEN is written
task test_ce2_gen_after_timeout();
  bit [31:0] v;
  int sent;
  int x = 0;
  int y = 1;
  boot_all();
  env.drain[y].hold = 1;
  fw[y].wr(A_TIMEOUT, 0);
  fw[x].wr(A_TIMEOUT, 150);
  push_ok(x, page_cmd(52'h1300, 1, node_bit(y)));
  wait_cycles(250);
  sent = model.node[x].requests_sent;
  push_ok(x, page_cmd(52'h1400, 1, node_bit(y)));
  wait_cycles(300);
  fw[x].read(A_STATUS, v);
  check(v[ST_GEN_HOLD], "STATUS.GEN_HOLD clear after a time-out");
  check(v[7:0] == 1, $sformatf("STATUS.PENDING %0d with one command held", v[7:0]));
  check(model.node[x].requests_sent == sent, "a request left before GEN was written");
  fw[x].wr(A_TIMEOUT, 0);
  fw[x].new_gen();
  env.drain[y].hold = 0;
  fw[x].wait_idle();
endtask

// X is reset while Y holds C1; after the reset pushes need GEN, and C1's
// answer is stray for C2
task test_ce3_gen_after_reset();
  bit slverr;
  int unsigned d;
  int x = 0;
  int y = 1;
  boot_all();
  env.drain[y].hold = 1;
  fw[y].wr(A_TIMEOUT, 0);
  push_ok(x, page_cmd(52'h1500, 1, node_bit(y)));
  while (model.node[y].drain_count == 0) #10;
  env.reset_node(x, 3);
  wait_cycles(6);
  wait_node_up(x);
  fw[x].push(page_cmd(52'h1600, 1, node_bit(y)), slverr);
  check(slverr, "PUSH after reset accepted before GEN was written");
  expect_events(x, 8'h1 << EV_NO_GEN, "PUSH after reset");
  fw[x].new_gen();
  fw[x].wr(A_TIMEOUT, 0);
  push_ok(x, page_cmd(52'h1600, 1, node_bit(y)));
  wait_cycles(50);
  env.drain[y].hold = 0;
  while (model.node[x].stray_seen == 0 && env.cycle < 20000) begin
    fw[x].done_count(d);
    check(d == 0 || model.node[y].drain_count > 1, "C2 completed with C1's answer");
  end
  fw[x].wait_idle();
  fw[x].done_count(d);
  check(d == 1, $sformatf("DONE %0d after C2", d));
endtask

// Y's entry reaches its limit while its TLB fence is in flight; later
// requests reuse its queue entry and need their own fences
task test_ce4_limit_tlb_inflight();
  int y = 1;
  boot_all();
  set_timeout_all(3000);
  fw[y].wr(A_TIMEOUT, 26);
  set_delays(1, 2, 0, 0);
  env.tlb[y].ack_min = 1;
  env.tlb[y].ack_max = 2;
  set_drain(1, 2);
  set_l1_ack(1, 1, 0);
  errors_expected = 1;

  // rounds of requests from every other node behind slow TLB fences, until
  // an entry has reached its limit with its fence in the TLB
  for (int round = 0; round < 6 && model.node[y].limit_answers == 0; round++) begin
    env.tlb[y].ack_plan = '{16, 16, 16};
    env.hart[y].want.push_back(env.hart[y].random_fence());
    for (int a = 0; a < agents; a++) begin
      if (a == y) continue;
      fork
        automatic int k = a;
        fw[k].push_retry(page_cmd(52'h2000 + 52'(16 * k + round), 1, node_bit(y)));
      join_none
    end
    wait fork;
    for (int a = 0; a < agents; a++) fw[a].wait_idle();
  end

  // later requests reuse the queue entries with fast fences
  for (int a = 0; a < agents; a++) begin
    if (a == y) continue;
    fork
      automatic int k = a;
      for (int j = 0; j < 4; j++) begin
        fw[k].push_retry(page_cmd(52'h2100 + 52'(16 * k + j), 1, node_bit(y)));
        wait_cycles(5 + 10 * j);
      end
    join_none
  end
  wait fork;
  for (int a = 0; a < agents; a++) fw[a].wait_idle();
  check(model.node[y].limit_answers != 0, "no entry reached its limit");
  check(model.node[y].page_fences > 1, "no later entry was fenced");
endtask

// Y's entry reaches its limit while its L1 flush is outstanding; the late
// acknowledge must credit no later entry
task test_ce5_limit_l1_inflight();
  int y = 1;
  boot_all();
  set_timeout_all(3000);
  fw[y].wr(A_TIMEOUT, 40);
  set_delays(1, 2, 0, 0);
  set_tlb_ack(1, 2);
  set_drain(1, 2);
  env.l1[y].ack_plan = '{90};
  env.l1[y].ack_min = 1;
  env.l1[y].ack_max = 2;
  env.l1[y].ready_gap_pct = 0;
  begin
    for (int a = 0; a < agents; a++) begin
      if (a == y) continue;
      fork
        automatic int k = a;
        for (int j = 0; j < 4; j++) begin
          fw[k].push_retry(page_cmd(52'h3000 + 52'(16 * k + j), 2, node_bit(y)));
          wait_cycles(20 + 15 * j);
        end
      join_none
    end
  end
  wait fork;
  errors_expected = 1;
  for (int a = 0; a < agents; a++) fw[a].wait_idle();
  check(model.node[y].limit_answers != 0, "no entry reached its limit");
endtask

// a slow L1 and an instant drain: the drain must wait for the L1 acknowledge
task test_ce6_apply_after_l1();
  int y = 1;
  boot_all();
  set_drain(1, 1);
  env.l1[y].ack_min = 40;
  env.l1[y].ack_max = 40;
  for (int k = 0; k < 3; k++) run_cmd(0, page_cmd(52'h4000 + 52'(8 * k), 1 + k, node_bit(y)));
endtask

// the node of a running drain is reset with its hart-side models; the next
// request gets a drain of its own
task test_ce7_reset_with_drain();
  int y = 1;
  boot_all();
  set_timeout_all(800);
  env.drain[y].hold = 1;
  errors_expected   = 1;
  push_ok(0, page_cmd(52'h5000, 1, node_bit(y)));
  while (!env.drain[y].open) #10;
  env.reset_node(y, 2);
  wait_cycles(5);
  wait_node_up(y);
  env.drain[y].hold = 0;
  fw[y].boot();
  fw[0].wait_idle();
  heal_after_timeout(0);
  errors_expected = 0;
  run_cmd(0, page_cmd(52'h5100, 1, node_bit(y)));
endtask

// a second request applied while the first drain runs waits for a second drain
task test_ce9_drain_batch();
  int y = 1;
  int drains;
  boot_all();
  set_drain(50, 50);
  drains = model.node[y].drain_count;
  fork
    run_cmd(0, page_cmd(52'h6000, 1, node_bit(y)));
    begin
      wait_cycles(12);
      run_cmd(2, page_cmd(52'h6100, 1, node_bit(y)));
    end
  join
  check(model.node[y].drain_count - drains == 2, $sformatf(
        "%0d drains for two requests applied apart", model.node[y].drain_count - drains));
endtask

// while one drain runs, k entries reach their limit and leave, and one more
// is applied before the old acknowledge: it needs a drain of its own
task test_ce10_drain_clamp();
  int y = 1;
  boot_all();
  set_timeout_all(4000);
  set_delays(1, 2, 0, 0);
  set_tlb_ack(1, 2);
  set_l1_ack(1, 1, 0);
  set_drain(1, 2);
  errors_expected = 1;
  for (int k = 1; k <= model.tq_depth; k++) begin
    int taken;
    fw[y].wr(A_TIMEOUT, 60);
    env.drain[y].hold = 1;
    push_ok(0, page_cmd(52'h7000, 1, node_bit(y)));
    while (!env.drain[y].open) #10;
    for (int j = 0; j < k; j++)
    push_ok(2 + j % (agents - 2), page_cmd(52'h7100 + 52'(j), 1, node_bit(y)));
    while (model.node[y].limit_answers < 1 + k && env.cycle < 100000) #10;
    taken = model.node[y].requests_taken;
    push_ok(0, page_cmd(52'h7200, 1, node_bit(y)));
    while (!(model.node[y].entries.size() != 0 && model.node[y].entries[$].applied >= 0 &&
             model.node[y].requests_taken > taken) && env.cycle < 100000)
    #10;
    wait_cycles(2);
    env.drain[y].hold = 0;
    for (int a = 0; a < agents; a++) fw[a].wait_idle();
    fw[y].wr(A_TIMEOUT, 4000);
  end
endtask

// Y is reset after accepting A; A times out and GEN changes while B, sent
// after the reset, is still open: B's answer carries B's generation and counts
task test_ce11_op_keeps_gen();
  bit [7:0] e;
  int x = 0;
  int y = 1;
  int taken;
  boot_all();
  fw[x].wr(A_TIMEOUT, 400);
  env.drain[y].hold = 1;
  taken = model.node[y].requests_taken;
  push_ok(x, page_cmd(52'h8000, 1, node_bit(y)));
  while (model.node[y].requests_taken == taken) #10;
  env.fabric.tx_allow[x] = 0;
  push_ok(x, page_cmd(52'h8100, 1, node_bit(y)));
  env.reset_node(y, 3);
  wait_cycles(6);
  wait_node_up(y);
  fw[y].boot();
  env.fabric.tx_allow[x] = -1;
  fw[x].events(e);
  while (!e[EV_TIMEOUT]) fw[x].events(e);
  fw[x].wr(A_TIMEOUT, 0);
  fw[x].new_gen();
  fw[x].clear_events();
  env.drain[y].hold = 0;
  fw[x].wait_idle();
  fw[x].events(e);
  check(!e[EV_STRAY] && !e[EV_ERR_ANSWER], $sformatf("B ended with EVENT %b", e));
endtask
