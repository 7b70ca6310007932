// Directed tests of registers, fence types and ranges, included in vt_sda_test

task test_smoke();
  int unsigned d;
  boot_all();
  run_cmd(0, page_cmd(52'h1234, 1, node_bit(1)));
  fw[0].done_count(d);
  check(d == 1, $sformatf("DONE %0d after one command", d));
  check(model.node[1].page_fences == 1, "target did not see its page fence");
endtask

// every register: reset value, write and read back, byte strobes,
// read-only and unmapped addresses
task test_regs();
  bit [31:0] v;
  bit slverr;
  bit [11:0] rw[$];
  bit [11:0] ro[$];
  rw = '{
      A_CMD_TYPE,
      A_CMD_ASID,
      A_CMD_VMID,
      A_CMD_START_LO,
      A_CMD_START_HI,
      A_CMD_COUNT,
      A_CMD_MASK,
      A_IRQ_ENABLE,
      A_TIMEOUT,
      A_RANGE_MAX
  };
  if (env.nodes > 32) rw.push_back(A_CMD_MASK + 4);
  ro = '{
      A_STATUS,
      A_DONE,
      A_EVENT,
      A_TIMEOUT_NODE,
      A_ERROR_NODE,
      A_NODE_ID,
      A_CONFIG,
      A_NODES,
      A_PUSH,
      A_GEN
  };

  // reset values, read before anything is written
  for (int a = 0; a < agents; a++) begin
    foreach (rw[k]) fw[a].read(rw[k], v);
    foreach (ro[k]) fw[a].read(ro[k], v);
  end

  // patterns, then single bytes
  foreach (rw[k]) begin
    fw[0].write(rw[k], 32'hffff_ffff, slverr);
    fw[0].read(rw[k], v);
    fw[0].write(rw[k], 32'ha5a5_5a5a, slverr);
    fw[0].read(rw[k], v);
    for (int b = 0; b < 4; b++) begin
      fw[0].write_strb(rw[k], 32'h1234_5678 << b, 4'b1 << b);
      fw[0].read(rw[k], v);
    end
    fw[0].write(rw[k], 0, slverr);
    fw[0].read(rw[k], v);
  end
  fw[0].wr(A_TIMEOUT, 32'd4000);
  fw[0].wr(A_RANGE_MAX, 32'd64);

  // read-only, unmapped and out-of-range mask words ignore writes
  foreach (ro[k]) begin
    if (ro[k] == A_PUSH || ro[k] == A_EVENT || ro[k] == A_GEN) continue;
    fw[1].write(ro[k], 32'hffff_ffff, slverr);
    fw[1].read(ro[k], v);
  end
  for (int k = 0; k < 8; k++) begin
    bit [11:0] addr = 12'h04C + 12'(4 * $urandom_range(40, 0));
    fw[1].write(addr, 32'hdead_beef, slverr);
    fw[1].read(addr, v);
    addr = 12'h200 + 12'(4 * $urandom_range(300, 0));
    fw[1].write(addr, 32'hdead_beef, slverr);
    fw[1].read(addr, v);
  end
  fw[1].write(A_CMD_MASK + 12'h010, 32'hffff_ffff, slverr);
  fw[1].read(A_CMD_MASK + 12'h010, v);

  // GEN, STATUS.GEN_NEEDED, DONE and EVENT with irq
  fw[2].read(A_STATUS, v);
  check(v[ST_GEN_NEEDED], "STATUS.GEN_NEEDED clear after reset");
  fw[2].write(A_PUSH, 1, slverr);
  check(slverr, "PUSH before GEN not refused");
  fw[2].wr(A_IRQ_ENABLE, 32'hff);
  wait_cycles(4);
  check(env.outs[2].irq, "irq low with EVENT.NO_GEN enabled");
  fw[2].wr(A_EVENT, 32'h1 << EV_NO_GEN);
  wait_cycles(4);
  check(!env.outs[2].irq, "irq high after EVENT clear");
  fw[2].wr(A_GEN, 32'h5a);
  fw[2].read(A_GEN, v);
  fw[2].read(A_STATUS, v);
  run_cmd(2, page_cmd(52'h40, 2, node_bit(3)));
  fw[2].read(A_DONE, v);
  check(v == 1, $sformatf("DONE %0d after one command", v));
  wait_cycles(4);
  check(env.outs[2].irq, "irq low with EVENT.COMPLETE enabled");
  fw[2].wr(A_IRQ_ENABLE, 32'h0);
  wait_cycles(4);
  check(!env.outs[2].irq, "irq high with every event disabled");
  fw[2].read(A_EVENT, v);
  fw[2].wr(A_EVENT, 32'hff);
  fw[2].read(A_EVENT, v);
  check(v == 0, $sformatf("EVENT %h after writing ones", v));
endtask

// each fence type with and without address, ASID and VMID
task test_fence_types();
  bit slverr;
  int n = 0;
  boot_all();
  for (int kind = 0; kind < 3; kind++) begin
    for (int f = 0; f < 8; f++) begin
      sda_cmd_t c;
      int from = n % agents;
      c = make_cmd(
          2'(kind),
          f[0],
          16'h100 + 16'(n),
          f[1],
          14'h80 + 14'(n),
          f[2],
          52'h8_0000 + 52'(n * 16),
          3,
          all_but(
              from
          ) & ~node_bit(
              (from + 3) % agents)
      );
      n++;
      fw[from].push(c, slverr);
      check(slverr == malformed(c.kind, c.vmid_valid), $sformatf(
            "type %0d vmid_valid %0d: PSLVERR %0d", kind, c.vmid_valid, slverr));
      fw[from].wait_idle();
    end
  end
endtask

task test_malformed();
  bit slverr;
  boot_all();
  fw[0].clear_events();
  fw[0].push(make_cmd(T_RESERVED, 1, 1, 1, 1, 1, 52'h10, 1, node_bit(1)), slverr);
  check(slverr, "reserved type not refused");
  fw[0].push(make_cmd(T_HVVMA, 1, 1, 0, 1, 1, 52'h10, 1, node_bit(1)), slverr);
  check(slverr, "hfence.vvma without VMID not refused");
  expect_events(0, 8'h1 << EV_MALFORMED, "malformed push");
  // a malformed command that is also empty is still malformed
  fw[0].clear_events();
  fw[0].push(make_cmd(T_RESERVED, 0, 0, 0, 0, 1, 52'h10, 0, node_bit(1)), slverr);
  check(slverr, "empty reserved type not refused");
  run_cmd(0, make_cmd(T_HVVMA, 0, 0, 1, 3, 1, 52'h10, 1, node_bit(1)));
endtask

// an empty range and a mask with only the own node complete at push
task test_range_empty();
  int unsigned d;
  bit [31:0] v;
  boot_all();
  fw[0].wr(A_IRQ_ENABLE, 32'h1);
  for (int k = 0; k < 3; k++) begin
    push_ok(0, make_cmd(2'(k), 1, 5, 1, 5, 1, 52'h77, 0, all_but(0)));
    push_ok(0, make_cmd(2'(k), 1, 5, 1, 5, 1, 52'h77, 4, node_bit(0)));
    push_ok(0, make_cmd(2'(k), 1, 5, 1, 5, 0, 52'h77, 0, 0));
  end
  fw[0].read(A_STATUS, v);
  check(v[7:0] == 0, $sformatf("STATUS.PENDING %0d after empty pushes", v[7:0]));
  fw[0].done_count(d);
  check(d == 9, $sformatf("DONE %0d after nine empty pushes", d));
  check(env.fabric.sent_req == 0, "an empty command sent a request");
  check(env.outs[0].irq, "irq low after empty completions");
endtask

// count 2^PAGES_W-1 sent page by page, one more sent without address
task test_range_limits();
  int unsigned limit = model.range_limit();
  int prior;
  boot_all();
  set_timeout_all(0);
  set_tlb_ack(1, 2);
  set_l1_ack(1, 1, 0);
  set_drain(1, 4);
  set_delays(1, 4, 0, 0);
  fw[0].wr(A_RANGE_MAX, 32'hffff_ffff);
  prior = model.node[1].page_fences;
  run_cmd(0, page_cmd(52'h10_0000, limit, node_bit(1)));
  check(model.node[1].page_fences - prior == limit, $sformatf(
        "%0d page fences for a count of %0d", model.node[1].page_fences - prior, limit));
  prior = model.node[1].whole_fences;
  run_cmd(0, page_cmd(52'h20_0000, limit + 1, node_bit(1)));
  check(model.node[1].whole_fences - prior == 1, "count above the limit not one fence");
  // the count field as written is 32 bits wide
  run_cmd(0, page_cmd(52'h20_0000, 32'hffff_ffff, node_bit(1)));
  run_cmd(0, page_cmd(52'h20_0000, 32'h0001_0001, node_bit(1)));
endtask

// RANGE_MAX written above its limit reads clamped and is used clamped
task test_range_max_clamp();
  bit [31:0] v;
  boot_all();
  fw[0].wr(A_RANGE_MAX, 32'h0001_1170);
  fw[0].read(A_RANGE_MAX, v);
  check(v == model.range_limit(), $sformatf("RANGE_MAX reads %h", v));
  fw[0].wr(A_RANGE_MAX, 32'd8);
  run_cmd(0, page_cmd(52'h300, 8, node_bit(1)));
  run_cmd(0, page_cmd(52'h300, 9, node_bit(1)));
  fw[0].wr(A_RANGE_MAX, 32'd0);
  run_cmd(0, page_cmd(52'h300, 1, node_bit(1)));
  fw[0].wr(A_RANGE_MAX, 32'd1);
  run_cmd(0, page_cmd(52'h300, 1, node_bit(1)));
  run_cmd(0, page_cmd(52'hf_ffff_ffff_fffe, 2, node_bit(1)));
endtask

// hfence.gvma with a range reaches the TLB as one fence
task test_gvma_range();
  int prior;
  boot_all();
  prior = model.node[2].whole_fences;
  run_cmd(0, make_cmd(T_HGVMA, 0, 0, 1, 14'h21, 1, 52'h4_0000, 40, node_bit(2)));
  check(model.node[2].whole_fences - prior == 1 && model.node[2].page_fences == 0,
        "hfence.gvma over 40 pages not sent as one fence");
  run_cmd(0, make_cmd(T_HGVMA, 1, 16'h5, 0, 0, 1, 52'h4_0000, 1, all_but(0)));
  run_cmd(0, make_cmd(T_HVVMA, 1, 16'h5, 1, 14'h21, 1, 52'h4_0000, 40, node_bit(2)));
endtask

task test_push_no_gen();
  bit slverr;
  bit [31:0] v;
  fw[0].push(page_cmd(52'h1, 1, node_bit(1)), slverr);
  check(slverr, "PUSH before GEN not refused");
  expect_events(0, 8'h1 << EV_NO_GEN, "PUSH before GEN");
  fw[0].read(A_STATUS, v);
  fw[0].new_gen();
  fw[0].read(A_STATUS, v);
  run_cmd(0, page_cmd(52'h1, 1, node_bit(1)));
endtask

// the command queue fills while every target drains slowly
task test_cq_full();
  bit slverr;
  int refused = 0;
  boot_all();
  set_drain(300, 400);
  for (int k = 0; k < model.cq_depth + model.ops + 3; k++) begin
    fw[0].push(page_cmd(52'h100 + 52'(k), 1, all_but(0)), slverr);
    refused += slverr;
  end
  check(refused != 0, "no PUSH refused with the queue full");
  expect_events(0, 8'h1 << EV_CQ_FULL, "queue full");
  fw[0].wait_idle();
endtask

// every other node sends to one target whose drain is slow
task test_tq_full();
  boot_all();
  set_drain(1, 4);
  env.drain[0].ack_min = 200;
  env.drain[0].ack_max = 300;
  begin
    for (int a = 1; a < agents; a++) begin
      fork
        automatic int k = a;
        for (int j = 0; j < 4; j++) push_ok(k, page_cmd(52'h1000 * k + 52'(j), 2, node_bit(0)));
      join_none
    end
  end
  wait fork;
  for (int a = 1; a < agents; a++) fw[a].wait_idle();
endtask

// two initiators name each other in the same cycles, with hart fences
task test_cross_initiators();
  boot_all();
  for (int a = 0; a < agents; a++) env.hart[a].issue_pct = 5;
  for (int round = 0; round < 20; round++) begin
    fork
      push_ok(0, page_cmd(52'h500 + 52'(round), 3, node_bit(1)));
      push_ok(1, page_cmd(52'h900 + 52'(round), 3, node_bit(0)));
    join
    if (round % 4 == 3) begin
      fw[0].wait_idle();
      fw[1].wait_idle();
    end
  end
  fw[0].wait_idle();
  fw[1].wait_idle();
  for (int a = 0; a < agents; a++) env.hart[a].issue_pct = 0;
endtask

// requests that no firmware could send: unknown operation, malformed,
// count 0 with an address
task test_inject();
  sda_req_t r;
  boot_all();
  fw[0].clear_events();
  r = '{default: 0};
  r.src = env.ids[0];
  r.dst = env.ids[1];
  r.gen = 8'hee;
  r.op = 1;
  r.kind = T_SFENCE;
  r.addr_valid = 1;
  r.start = 52'h42;
  r.count = 2;
  env.fabric.inject_q.push_back(r);
  wait_cycles(300);
  r.kind = T_RESERVED;
  env.fabric.inject_q.push_back(r);
  r.kind = T_HVVMA;
  r.vmid_valid = 0;
  env.fabric.inject_q.push_back(r);
  r.kind  = T_SFENCE;
  r.count = 0;
  env.fabric.inject_q.push_back(r);
  wait_cycles(600);
  expect_events(0, 8'h1 << EV_STRAY, "answers to injected requests");
  run_cmd(0, page_cmd(52'h42, 1, node_bit(1)));
endtask
