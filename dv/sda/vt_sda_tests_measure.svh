// Measurements, included in vt_sda_test

// requests per cycle while one command fans out to every other node,
// and the gap between the fan-outs of queued commands
task test_measure_fanout();
  int a = 0;
  int n = agents - 1;
  int gap = 0;
  boot_all();
  set_delays(4, 4, 0, 0);
  env.fabric.req_room = 64;
  env.fanout_count[a] = 0;
  run_cmd(a, page_cmd(52'h9000, 1, all_but(a)));
  measure("fanout", $sformatf(
          "%0d requests in %0d cycles (%0.2f per cycle), no backpressure",
          env.fanout_count[a],
          env.fanout_last[a] - env.fanout_first[a] + 1,
          real'(env.fanout_count[a]) / real'(env.fanout_last[a] - env.fanout_first[a] + 1)
          ));
  check(env.fanout_count[a] == n, "fan-out count");
  check(env.fanout_last[a] - env.fanout_first[a] + 1 == n,
        "fan-out slower than one request a cycle");

  // three commands queued together
  env.req_log.delete();
  env.req_log_agent = a;
  fw[a].stage(page_cmd(52'h9100, 1, all_but(a)));
  for (int k = 0; k < 3; k++) fw[a].wr(A_PUSH, 1);
  fw[a].wait_idle();
  env.req_log_agent = -1;
  check(env.req_log.size() == 3 * n, $sformatf("%0d requests for three commands", env.req_log.size()
        ));
  for (int k = 1; k < env.req_log.size(); k++)
    if (env.req_log[k] - env.req_log[k-1] - 1 > gap)
      gap = int'(env.req_log[k] - env.req_log[k-1] - 1);
  measure("fanout_gap", $sformatf(
          "%0d requests of three queued commands, at most %0d cycles without a request, bound 2",
          env.req_log.size(),
          gap
          ));
  check(gap <= 2, "more than two cycles without a request between queued commands");
endtask

// push to irq for one page on 1, 4 and 8 (or all other) nodes, fixed
// delays, with the bounds on the first request and on irq
task test_measure_latency();
  int counts[$];
  int fabric_delay = 10;
  boot_all();
  set_delays(fabric_delay, fabric_delay, 0, 0);
  set_tlb_ack(4, 4);
  set_l1_ack(2, 2, 0);
  set_drain(8, 8);
  counts = '{1, 4, agents - 1};
  if (agents - 1 > 8) counts.push_back(8);
  fw[0].wr(A_IRQ_ENABLE, 32'h1 << EV_COMPLETE);
  foreach (counts[i]) begin
    bit [63:0] m = '0;
    longint pushed;
    sda_command c;
    for (int k = 1; k <= counts[i]; k++) m |= node_bit(k);
    fw[0].clear_events();
    fw[0].stage(page_cmd(52'ha000, 1, m));
    wait_cycles(8);
    fw[0].wr(A_PUSH, 1);
    pushed = fw[0].last_cycle;
    while (!env.outs[0].irq) #10;
    c = model.node[0].history[$];
    measure($sformatf("push_to_done_%0d", counts[i]), $sformatf(
            "%0d cycles from the PUSH access to irq, %0d targets, fabric delay %0d cycles each way, TLB acknowledge 4, L1 acknowledge 2, drain 8",
            env.cycle - pushed,
            counts[i],
            fabric_delay
            ));
    measure($sformatf("push_to_first_request_%0d", counts[i]), $sformatf(
            "%0d cycles, bound 3", c.first_shown - pushed));
    measure($sformatf("last_answer_to_irq_%0d", counts[i]), $sformatf(
            "%0d cycles, bound 5", env.cycle - c.end_cycle));
    check(c.first_shown - pushed <= 3, "first request later than A+3");
    check(env.cycle - c.end_cycle <= 5, "irq later than five cycles after the last answer");
    fw[0].wait_idle();
  end
endtask

// hart fences at random times against heavy remote traffic
task test_measure_hart();
  longint stop_at;
  boot_all();
  for (int a = 0; a < agents; a++) begin
    booted[a] = env.resets[a];
    env.hart[a].issue_pct = 20;
  end
  set_tlb_ack(1, 16);
  stop_at = env.cycle + 20000;
  start_traffic(stop_at, 16, 10);
  wait fork;
  for (int a = 0; a < agents; a++) env.hart[a].issue_pct = 0;
  drain_all();
  for (int a = 0; a < agents; a++)
    measure($sformatf("hart_fence_ack_node%0d", env.ids[a]), $sformatf(
            "worst %0d cycles over %0d fences, bound %0d",
            env.hart[a].max_latency,
            env.hart[a].fences,
            env.hart[a].bound
            ));
endtask

// the target's cycle bounds, with every device answering at once
task test_measure_target();
  int y = 1;
  longint r, k, l, d, e;
  longint v;
  boot_all();
  set_delays(1, 1, 0, 0);
  set_tlb_ack(2, 2);
  set_l1_ack(1, 1, 0);
  set_drain(1, 1);
  for (int a = 0; a < agents; a++) env.tlb[a].ready_gap_pct = 0;
  env.trace_agent = y;

  // two pages to one target
  env.trace_t.delete();
  env.trace_what.delete();
  run_cmd(0, page_cmd(52'hb000, 2, node_bit(y)));
  r = env.first("rx", 0);
  v = env.first("tlb_shown", r);
  bound("request_to_first_fence", v - r, 3);
  k = env.first("tlb_ack", r);
  bound("fence_ack_to_l1_flush", env.first("l1_shown", k) - k, 2);
  bound("fence_ack_to_next_fence", env.first("tlb_shown", k + 1) - k, 2);
  l = env.first("l1_ack", env.first("tlb_ack", k + 1));
  bound("l1_ack_to_drain_req", env.first("drain_rise", l) - l, 3);
  d = env.first("drain_ack", l);
  check(env.first("drain_low", d) == d + 1, "drain_req not low in the cycle after drain_ack");
  bound("drain_ack_to_answer", env.first("rsp_shown", d) - d, 2);

  // two requests in one drain batch, answered back to back
  env.drain[y].hold = 1;
  fork
    run_cmd(3, page_cmd(52'hb000, 1, node_bit(y)));
    begin
      while (!env.drain[y].open) #10;
      fork
        push_ok(0, page_cmd(52'hb100, 1, node_bit(y)));
        push_ok(2, page_cmd(52'hb200, 1, node_bit(y)));
      join
      while (model.node[y].entries.size() < 3 || model.node[y].entries[$].applied < 0 ||
             model.node[y].entries[$-1].applied < 0)
      #10;
      env.trace_t.delete();
      env.trace_what.delete();
      env.drain[y].hold = 0;
      fw[0].wait_idle();
      fw[2].wait_idle();
    end
  join
  e = env.first("rsp_taken", env.first("drain_ack", env.first("drain_rise", 0) + 1));
  bound("answer_to_next_answer", env.first("rsp_shown", e + 1) - e, 1);

  // the hart's fence on a free port
  env.trace_t.delete();
  env.trace_what.delete();
  env.hart[y].want.push_back(env.hart[y].random_fence());
  while (env.hart[y].busy()) #10;
  v = env.first("core_shown", 0);
  bound("hart_fence_to_tlb_port", env.first("tlb_shown", v) - v, 1);
  env.trace_agent = -1;
endtask

function void bound(string what, longint value, int limit);
  measure(what, $sformatf("%0d cycles, bound %0d", value, limit));
  check(value >= 0 && value <= limit, $sformatf("%s took %0d cycles, bound %0d", what, value, limit
        ));
endfunction
