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
    env.reset_node(1, 2 + k);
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
  env.reset_all(2);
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
    env.reset_node(a, 2 + a % 4);
  end
  wait fork;
  drain_all();
  check(env.probes - probes == agents, "a reset without its first-cycle probe");
  check(env.first_cycle_accesses >= agents, "first-cycle APB accesses did not complete");
endtask

bit edge_pause;
bit edge_paused;
bit edge_stop;

// Firmware of the node under reset: pushes, refused pushes and register
// reads. After each reset it reads STATUS and DONE before it boots, which
// shows whether a short pulse reset the agent. It waits between steps while
// edge_pause is set.
task edge_firmware(int a);
  bit slverr;
  bit [31:0] v;
  while (!edge_stop) begin
    sda_cmd_t c;
    if (edge_pause) begin
      edge_paused = 1;
      while (edge_pause) #10;
      edge_paused = 0;
    end
    wait_node_up(a);
    if (!booted.exists(a) || booted[a] != env.resets[a]) begin
      booted[a] = env.resets[a];
      fw[a].read(A_STATUS, v);
      fw[a].read(A_DONE, v);
      fw[a].boot();
    end
    c = random_cmd(a, 4);
    case ($urandom_range(
        5, 0
    ))
      0: begin
        c.kind = T_RESERVED;
        fw[a].push(c, slverr);
      end
      1, 2: fw[a].push(c, slverr);
      3: heal_after_timeout(a);
      default: begin
        fw[a].read(A_STATUS, v);
        fw[a].read(A_DONE, v);
        fw[a].read(A_EVENT, v);
        fw[a].read(A_NODE_ID, v);
      end
    endcase
  end
endtask

// rst_n of one node falls just after a rising edge, before and after the
// falling edge, and just before the next rising edge, in mid-traffic
task test_reset_async_edge();
  localparam int ROUNDS = 16;
  real points[4] = '{0.25, 4.5, 5.5, 9.75};
  int x = 1;
  int length;
  int message_falls = 0;
  int access_falls = 0;
  int short_pulses = 0;
  int first_cycle = 0;
  longint stop_at;
  longint give_up;
  longint fall;
  bit presented;
  bit accessed;
  bit hold;
  int access_kind;
  sda_apb_op op;
  boot_all();
  for (int a = 0; a < agents; a++) booted[a] = env.resets[a];
  set_timeout_all(3000);
  set_delays(1, 8, 50, 10);
  env.edge_watch = 1;
  stop_at = env.cycle + 1000 * ROUNDS;

  // everyone sends to the node, and the node to everyone
  for (int a = 0; a < agents; a++) begin
    if (a == x) continue;
    fork
      automatic int k = a;
      traffic(k, stop_at, 4, 10, node_bit(x));
    join_none
  end
  edge_stop = 0;
  fork
    edge_firmware(x);
  join_none

  for (int r = 0; r < ROUNDS; r++) begin
    length = (r % 2 == 0) ? MIN_LOW_CYCLES : MIN_LOW_CYCLES + $urandom_range(6, 1);
    wait_cycles(400 + $urandom_range(200, 0));

    // The fabric holds the node's request output, or in the other half of
    // the rounds its response output, so a message is presented when rst_n
    // falls.
    hold = (r / 4) % 2 == 0;
    if (hold) env.fabric.tx_allow[x] = 0;
    else env.fabric.rsp_hold[x] = 1;
    give_up = env.cycle + 400;
    while (env.cycle < give_up && !(hold ? env.outs[x].req_tx_valid : env.outs[x].rsp_tx_valid))
    #10;

    // With the firmware stopped and the APB port idle, a read of a register
    // that the reset changes, or a PUSH of a malformed command, is placed so
    // that its access phase is the cycle in which rst_n falls.
    access_kind = r % 3;
    if (access_kind != 2) begin
      edge_pause = 1;
      while (!edge_paused || env.apb[x].cur != null || env.apb[x].q.size() != 0) #10;
      if (access_kind == 1) fw[x].wr(A_CMD_TYPE, 32'(T_RESERVED));
      op = new();
      op.write = access_kind == 1;
      op.addr = (access_kind == 1) ? A_PUSH : (r % 2 == 0) ? A_TIMEOUT : A_DONE;
      op.data = 1;
      op.strb = 4'hf;
      env.apb[x].q.push_back(op);
      wait_cycles(1);
    end
    env.fall_delay[x] = points[r%4];
    env.reset_node(x, length);

    // Once the environment has stepped the cycle before the fall, cur holds
    // the fall cycle's inputs and req_open and rsp_open the messages that
    // must still be presented in it.
    while (env.cur[x].rst_n) #10;
    fall = env.cycle + 1;
    presented = env.req_open[x] || env.rsp_open[x];
    accessed = env.cur[x].psel && env.cur[x].penable;
    if (presented) message_falls++;
    if (accessed) access_falls++;
    if (length == MIN_LOW_CYCLES) short_pulses++;
    edge_pause = 0;
    wait_node_up(x);
    env.fabric.tx_allow[x] = -1;
    env.fabric.rsp_hold[x] = 0;
    env.fall_delay[x] = 0.0;
    wait_cycles(2);
    if (env.first_out_access[x] == env.release_at[x] + RELEASE_CYCLES) first_cycle++;
    else
      fail($sformatf(
           "node %0d: no APB access completed in its first cycle out of reset (cycle %0d)",
           env.ids[x],
           env.release_at[x] + RELEASE_CYCLES
           ));
    $display(
        "reset_async_edge, round %0d: rst_n fell %.2f ns into cycle %0d for %0d cycles, message presented %0d, APB access phase %0d",
        r, points[r%4], fall, length, presented, accessed);
  end
  edge_stop = 1;
  wait fork;
  env.edge_watch = 0;
  drain_all();
  $display(
      "reset_async_edge: %0d falls with a message presented, %0d in an APB access phase, %0d pulses of %0d cycles, %0d edge samples",
      message_falls, access_falls, short_pulses, MIN_LOW_CYCLES, env.edge_samples);
  check(message_falls >= ROUNDS * 3 / 4, $sformatf(
        "only %0d of %0d falls with a message presented", message_falls, ROUNDS));
  check(access_falls >= ROUNDS / 2, $sformatf(
        "only %0d of %0d falls in an APB access phase", access_falls, ROUNDS));
  check(first_cycle == ROUNDS, $sformatf(
        "%0d of %0d first cycles out of reset completed an APB access", first_cycle, ROUNDS));
endtask
