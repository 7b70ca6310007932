// Directed tests of resets in mid-traffic, included in vt_sda_test

int booted[int];

// a node's firmware after any reset of its node
task keep_booted(int a);
  wait_node_up(a);
  if (!booted.exists(a) || booted[a] != env.resets[a]) begin
    booted[a] = env.resets[a];
    fw[a].boot();
  end
endtask

// firmware that pushes commands until a cycle, following the firmware rules
task traffic(int a, longint stop_at, int max_count, int gap, bit [63:0] only = '1);
  bit slverr;
  while (env.cycle < stop_at) begin
    sda_cmd_t c;
    keep_booted(a);
    c = random_cmd(a, max_count);
    c.mask &= only | node_bit(a);
    fw[a].push(c, slverr);
    if ($urandom_range(3, 0) == 0) heal_after_timeout(a);
    if ($urandom_range(15, 0) == 0) fw[a].clear_events();
    wait_cycles($urandom_range(gap, 0));
  end
endtask

// wait until every node is idle, writing GEN after time-outs
task drain_all(int unsigned limit = 400000);
  longint stop_at = env.cycle + limit;
  for (int a = 0; a < agents; a++) begin
    int p = 1;
    while (p != 0 && env.cycle < stop_at) begin
      keep_booted(a);
      heal_after_timeout(a);
      fw[a].pending(p);
      if (p != 0) wait_cycles(50);
    end
    check(p == 0, $sformatf("node %0d still has %0d commands pending", env.ids[a], p));
  end
endtask

task start_traffic(longint stop_at, int max_count, int gap);
  for (int a = 0; a < agents; a++) begin
    fork
      automatic int k = a;
      traffic(k, stop_at, max_count, gap);
    join_none
  end
endtask

task test_reset_ini();
  longint stop_at;
  boot_all();
  for (int a = 0; a < agents; a++) booted[a] = env.resets[a];
  set_timeout_all(3000);
  stop_at = env.cycle + 3000;
  start_traffic(stop_at, 6, 20);
  for (int k = 0; k < 4; k++) begin
    wait_cycles(400 + $urandom_range(200, 0));
    env.reset_node(0, 2 + k);
  end
  wait fork;
  drain_all();
endtask

task test_reset_tgt();
  longint stop_at;
  boot_all();
  for (int a = 0; a < agents; a++) booted[a] = env.resets[a];
  set_timeout_all(1500);
  set_drain(20, 60);
  stop_at = env.cycle + 4000;
  for (int a = 1; a < agents; a++) begin
    fork
      automatic int k = a;
      traffic(k, stop_at, 8, 30, node_bit(1) | node_bit(0));
    join_none
  end
  for (int k = 0; k < 5; k++) begin
    wait_cycles(500 + $urandom_range(200, 0));
    env.reset_node(1, 1 + k);
  end
  wait fork;
  drain_all();
endtask

task test_reset_system();
  longint stop_at;
  boot_all();
  for (int a = 0; a < agents; a++) booted[a] = env.resets[a];
  for (int a = 0; a < agents; a++) env.hart[a].issue_pct = 3;
  stop_at = env.cycle + 6000;
  start_traffic(stop_at, 6, 20);
  wait_cycles(1500);
  env.reset_all(3);
  wait_cycles(2000);
  env.reset_all(1);
  wait fork;
  for (int a = 0; a < agents; a++) env.hart[a].issue_pct = 0;
  drain_all();
endtask

// every node reset alone while messages are in flight toward it, with an
// APB access, a hart fence and fabric deliveries in its first cycle after
task test_reset_first_cycle();
  longint stop_at;
  int probes;
  boot_all();
  for (int a = 0; a < agents; a++) booted[a] = env.resets[a];
  set_delays(1, 3, 0, 0);
  stop_at = env.cycle + 800 * agents;
  start_traffic(stop_at, 3, 5);
  probes = env.probes;
  for (int a = 0; a < agents; a++) begin
    wait_cycles(600);
    env.reset_node(a, 1 + a % 4);
  end
  wait fork;
  drain_all();
  check(env.probes - probes == agents, "a reset without its first-cycle probe");
  check(env.first_cycle_accesses >= agents, "first-cycle APB accesses did not complete");
endtask
