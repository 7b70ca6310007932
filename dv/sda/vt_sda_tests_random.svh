// Random tests on fixed seeds, included in vt_sda_test

// mode 0 traffic only, 1 with hung harts and L1s, 2 with resets, 3 with
// short time-outs
task test_random(int mode);
  longint stop_at;
  boot_all();
  for (int a = 0; a < agents; a++) begin
    booted[a] = env.resets[a];
    env.hart[a].issue_pct = 2;
    env.tlb[a].ready_gap_pct = 10;
  end
  set_delays(1, 1 + $urandom_range(40, 0), 15, 15);
  set_tlb_ack(1, 16);
  set_l1_ack(1, 8, 20);
  set_drain(1, 40);
  stop_at = env.cycle + 30000;
  start_traffic(stop_at, 12, 40);
  while (env.cycle < stop_at) begin
    wait_cycles(500 + $urandom_range(1500, 0));
    if (env.cycle >= stop_at) break;
    if (mode == 1) begin
      // a hart hangs for a while, then its node is reset to recover it
      int a = $urandom_range(agents - 1, 0);
      if ($urandom_range(1, 0) == 0) env.drain[a].never = 1;
      else env.l1[a].never = 1;
      wait_cycles(1500 + $urandom_range(2000, 0));
      env.drain[a].never = 0;
      env.l1[a].never = 0;
      env.reset_node(a, 2 + $urandom_range(5, 0));
    end else if (mode == 3) begin
      // short and changing limits, and GEN writes while operations are in flight
      for (int a = 0; a < agents; a++) begin
        if (env.in_reset(a)) continue;
        fw[a].wr(A_TIMEOUT, 40 + $urandom_range(300, 0));
        if ($urandom_range(2, 0) == 0) fw[a].new_gen();
      end
    end else if (mode == 2) begin
      if ($urandom_range(5, 0) == 0) env.reset_all(2 + $urandom_range(3, 0));
      else env.reset_node($urandom_range(agents - 1, 0), 2 + $urandom_range(7, 0));
    end
    if ($urandom_range(3, 0) == 0) set_delays(1, 1 + $urandom_range(60, 0), 30, 30);
  end
  wait fork;
  for (int a = 0; a < agents; a++) env.hart[a].issue_pct = 0;
  drain_all();
  if (mode == 0) begin
    for (int a = 0; a < agents; a++)
    check(model.node[a].timeouts == 0 && model.node[a].limit_answers == 0, $sformatf(
          "node %0d: %0d time-outs and %0d limit answers with no error injected",
          env.ids[a],
          model.node[a].timeouts,
          model.node[a].limit_answers
          ));
  end
endtask
