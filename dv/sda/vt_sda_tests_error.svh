// Directed tests of time-outs and error answers, included in vt_sda_test

// the target holds its entry longer than the initiator waits
task test_timeout_ini();
  bit [31:0] v;
  int y = 2;
  boot_all();
  env.drain[y].never = 1;
  fw[y].wr(A_TIMEOUT, 0);
  fw[0].wr(A_TIMEOUT, 500);
  fw[0].clear_events();
  push_ok(0, page_cmd(52'h10, 1, node_bit(1) | node_bit(y) | node_bit(3)));
  wait_cycles(700);
  expect_events(0, (8'h1 << EV_TIMEOUT) | (8'h1 << EV_COMPLETE), "initiator time-out");
  fw[0].read(A_TIMEOUT_NODE, v);
  check(v == env.ids[y], $sformatf("TIMEOUT_NODE %0d, expected %0d", v, env.ids[y]));

  // nothing starts until GEN is written
  push_ok(0, page_cmd(52'h20, 1, node_bit(1)));
  wait_cycles(200);
  check(model.node[0].live.size() == 0, "an operation started in GEN_HOLD");
  fw[0].new_gen();
  fw[0].wait_idle();

  // the hung hart is reset, the late answer never comes
  env.drain[y].never = 0;
  env.reset_node(y, 3);
  wait_cycles(6);
  wait_node_up(y);
  fw[y].boot();
  run_cmd(0, page_cmd(52'h30, 1, node_bit(y)));
endtask

// L1 flush that never ends: the target answers at its limit with an
// error, after the fence in flight is acknowledged
task test_timeout_tgt();
  bit [31:0] v;
  int y = 1;
  boot_all();
  set_timeout_all(5000);
  fw[y].wr(A_TIMEOUT, 400);
  fw[0].clear_events();
  fw[y].clear_events();
  env.l1[y].never = 1;
  push_ok(0, page_cmd(52'h100, 4, node_bit(y) | node_bit(2)));
  fw[0].wait_idle();
  expect_events(0, 8'h1 << EV_ERR_ANSWER, "error answer");
  expect_events(y, 8'h1 << EV_TGT_LIMIT, "target limit");
  fw[0].read(A_ERROR_NODE, v);
  check(v == env.ids[y], $sformatf("ERROR_NODE %0d, expected %0d", v, env.ids[y]));

  // the flush still open blocks the next one, so the next entry also ends at its limit
  push_ok(0, page_cmd(52'h200, 1, node_bit(y)));
  fw[0].wait_idle();
  env.l1[y].never = 0;
  env.reset_node(y, 3);
  wait_cycles(6);
  wait_node_up(y);
  fw[y].boot();

  // a drain that never ends, same outcome
  fw[y].wr(A_TIMEOUT, 400);
  env.drain[y].never = 1;
  push_ok(0, page_cmd(52'h300, 2, node_bit(y)));
  fw[0].wait_idle();
  env.drain[y].never = 0;
  env.reset_node(y, 3);
  wait_cycles(6);
  wait_node_up(y);
  fw[y].boot();
  run_cmd(0, page_cmd(52'h400, 2, node_bit(y)));
endtask

// answers that arrive around the initiator's time-out, at every offset
task test_timeout_race();
  int y = 1;
  boot_all();
  set_delays(1, 1, 0, 0);
  set_tlb_ack(1, 1);
  set_l1_ack(1, 1, 0);
  fw[y].wr(A_TIMEOUT, 0);
  for (int k = 0; k < 24; k++) begin
    env.drain[y].ack_min = 100 + k;
    env.drain[y].ack_max = 100 + k;
    fw[0].wr(A_TIMEOUT, 112);
    push_ok(0, page_cmd(52'h500 + 52'(k), 1, node_bit(y)));
    fw[0].wait_idle();
    wait_cycles(200);
    heal_after_timeout(0);
  end
endtask
