// Directed tests of the design review cases, included in vt_sda_test

// X times out on a slow Y, is reset alone, and sends its next command
// to Y in the same operation slot: Y's late answer must be stray.
task test_s1_late_answer();
  int unsigned d0;
  int unsigned d;
  bit [7:0] e;
  int x = 0;
  int y = 1;
  boot_all();
  set_delays(2, 6, 0, 0);
  env.drain[y].ack_min = 1500;
  env.drain[y].ack_max = 1500;
  fw[y].wr(A_TIMEOUT, 0);
  fw[x].wr(A_TIMEOUT, 300);
  push_ok(x, page_cmd(52'h1000, 1, node_bit(y)));
  wait_cycles(400);
  fw[x].events(e);
  check(e[EV_TIMEOUT], "C1 did not time out");

  // lone reset of X, then firmware boots it with a new generation
  env.reset_node(x, 5);
  wait_cycles(8);
  wait_node_up(x);
  fw[x].wr(A_TIMEOUT, 0);
  fw[x].new_gen();
  fw[x].done_count(d0);
  push_ok(x, page_cmd(52'h2000, 1, node_bit(y)));

  // the late answer to C1 arrives about 1500 cycles after C1 reached Y;
  // C2 must stay pending until Y answers C2 after its own drain
  while (model.node[x].stray_seen == 0 && env.cycle < 10000) begin
    fw[x].done_count(d);
    check(d == d0, "C2 completed before Y answered it");
  end
  check(model.node[x].stray_seen != 0, "the late answer to C1 never arrived");
  for (int k = 0; k < 20; k++) begin
    fw[x].done_count(d);
    check(d == d0, "C2 completed with the late answer to C1");
  end
  expect_events(x, 8'h1 << EV_STRAY, "late answer to C1");
  fw[x].wait_idle();
  fw[x].done_count(d);
  check(d == d0 + 1, "C2 did not complete");
endtask

// The same without a reset: after a time-out no operation starts until
// GEN is written, and answers of the old generation are stray.
task test_s1_wrap();
  int unsigned d0;
  int unsigned d;
  bit [31:0] v;
  int x = 0;
  int y = 1;
  boot_all();
  env.drain[y].ack_min = 1200;
  env.drain[y].ack_max = 1200;
  fw[y].wr(A_TIMEOUT, 0);
  fw[x].wr(A_TIMEOUT, 200);
  for (int k = 0; k < model.ops; k++) push_ok(x, page_cmd(52'h3000 + 52'(k), 1, node_bit(y)));
  wait_cycles(400);
  fw[x].read(A_STATUS, v);
  check(v[ST_GEN_HOLD], "STATUS.GEN_HOLD clear after a time-out");
  fw[x].done_count(d0);
  push_ok(x, page_cmd(52'h4000, 1, node_bit(y)));
  wait_cycles(200);
  check(model.node[x].live.size() == 0, "an operation started before GEN was written");
  fw[x].wr(A_TIMEOUT, 0);
  fw[x].new_gen();
  while (model.node[x].stray_seen < model.ops && env.cycle < 20000) begin
    fw[x].done_count(d);
    check(d == d0, "the new command completed before its answer");
    wait_cycles(20);
  end
  fw[x].wait_idle();
endtask

// S2: the hart presents a fence in each cycle of a remote range, with
// the TLB taking its full 16 cycles for every fence
task test_s2_hart_sweep();
  int target = 1;
  int pages = 6;
  int span;
  int base;
  boot_all();
  set_tlb_ack(16, 16);
  set_l1_ack(1, 3, 0);
  set_drain(2, 8);
  span = pages * 17 + 20;
  for (int k = 0; k < span; k++) begin
    base = model.node[target].page_fences;
    push_ok(0, page_cmd(52'h7000 + 52'(k * 64), pages, node_bit(target)));
    wait_page_fences(target, base + 1);
    wait_cycles(k);
    env.hart[target].want.push_back(env.hart[target].random_fence());
    fw[0].wait_idle();
    while (env.hart[target].busy()) #10;
  end
  measure("hart_fence_ack", $sformatf(
          "worst %0d cycles from presentation to core_fence_ack, bound %0d, TLB acknowledge 16 cycles, %0d hart fences",
          env.hart[target].max_latency,
          env.hart[target].bound,
          env.hart[target].fences
          ));
endtask

// S4: one hart never finishes its drain while the others keep issuing
task test_s4_hung_drain();
  int hung = 2;
  boot_all();
  set_timeout_all(5000);
  fw[hung].wr(A_TIMEOUT, 300);
  env.drain[hung].never = 1;
  begin
    for (int a = 0; a < agents; a++) begin
      if (a == hung) continue;
      fork
        automatic int k = a;
        for (int j = 0; j < 12; j++) begin
          sda_cmd_t c = random_cmd(k, 4);
          c.mask &= ~node_bit(hung);
          if (j % 3 == 0) c.mask |= node_bit(hung);
          if ((c.mask & all_but(k)) == 0)
            c.mask |= node_bit((k + 1) % agents == hung ? (k + 2) % agents : (k + 1) % agents);
          fw[k].push_retry(c);
          heal_after_timeout(k);
        end
      join_none
    end
  end
  wait fork;
  for (int a = 0; a < agents; a++) begin
    if (a == hung) continue;
    fw[a].wait_idle(200000);
    heal_after_timeout(a);
  end
  check(model.node[hung].limit_answers != 0, "the hung target never answered at its limit");

  // every command that did not name the hung node ended without error
  for (int a = 0; a < agents; a++) begin
    foreach (model.node[a].history[k]) begin
      sda_command c = model.node[a].history[k];
      if (!c.started || c.targets[env.ids[hung]]) continue;
      check(c.finished && !c.timed_out && !c.error_answer, $sformatf(
            "node %0d: command to %h ended %s",
            env.ids[a],
            c.targets,
            c.timed_out ? "with a time-out" : c.error_answer ? "with an error answer" : "never"
            ));
    end
  end
  env.drain[hung].never = 0;
  env.reset_node(hung, 4);
  wait_cycles(10);
  wait_node_up(hung);
  fw[hung].boot();
endtask

// firmware rule after a time-out: a new generation
task heal_after_timeout(int a);
  bit [31:0] v;
  fw[a].read(A_STATUS, v);
  if (v[ST_GEN_HOLD]) fw[a].new_gen();
endtask
