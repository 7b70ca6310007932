// Helpers of the shootdown agent tests, included in vt_sda_test

task wait_cycles(int unsigned n);
  repeat (n) #10;
endtask

task wait_until_cycle(longint t);
  while (env.cycle < t) #10;
endtask

task wait_node_up(int a);
  while (env.in_reset(a)) #10;
endtask

task wait_out_of_reset();
  for (int a = 0; a < agents; a++) wait_node_up(a);
endtask

task boot_all();
  for (int a = 0; a < agents; a++) fw[a].boot();
endtask

function bit [63:0] node_bit(int a);
  return 64'(1) << env.ids[a];
endfunction

// every node but one
function bit [63:0] all_but(int a);
  bit [63:0] m = '0;
  for (int k = 0; k < agents; k++) if (k != a) m |= node_bit(k);
  return m;
endfunction

function sda_cmd_t make_cmd(bit [1:0] kind, bit asid_valid, bit [15:0] asid, bit vmid_valid,
                            bit [13:0] vmid, bit addr_valid, bit [51:0] start, bit [31:0] count,
                            bit [63:0] mask);
  sda_cmd_t c;
  c.kind = kind;
  c.asid_valid = asid_valid;
  c.asid = asid;
  c.vmid_valid = vmid_valid;
  c.vmid = vmid;
  c.addr_valid = addr_valid;
  c.start = start;
  c.count = count;
  c.mask = mask;
  return c;
endfunction

function sda_cmd_t page_cmd(bit [51:0] start, bit [31:0] count, bit [63:0] mask);
  return make_cmd(T_SFENCE, 1, 16'h11, 0, 0, 1, start, count, mask);
endfunction

// A well-formed command with random fields
function sda_cmd_t random_cmd(int from, int max_count);
  sda_cmd_t c;
  c.kind = 2'($urandom_range(2, 0));
  c.asid_valid = $urandom_range(1, 0);
  c.asid = 16'($urandom_range(16'h7fff, 0));
  c.vmid_valid = c.kind == T_HVVMA ? 1'b1 : 1'($urandom_range(1, 0));
  c.vmid = 14'($urandom_range(14'h1fff, 0));
  c.addr_valid = $urandom_range(3, 0) != 0;
  c.start = {20'($urandom()), 32'($urandom())};
  c.count = $urandom_range(max_count, 1);
  c.mask = '0;
  while ((c.mask & all_but(
      from
  )) == 0) begin
    for (int k = 0; k < agents; k++) if ($urandom_range(2, 0) == 0) c.mask |= node_bit(k);
  end
  return c;
endfunction

// no command left anywhere and nothing moving
function bit model_idle();
  for (int a = 0; a < agents; a++) begin
    if (model.node[a].queued.size() != 0 || model.node[a].live.size() != 0) return 0;
    foreach (model.node[a].entries[k]) if (!model.node[a].entries[k].answered) return 0;
  end
  return 1;
endfunction

task settle(int unsigned limit = 1_000_000);
  int quiet_for = 0;
  longint stop_at = env.cycle + limit;
  while (quiet_for < 40 && env.cycle < stop_at) begin
    #10;
    if (env.quiet() && model_idle()) quiet_for++;
    else quiet_for = 0;
  end
  if (quiet_for < 40) fail("the system did not settle");
endtask

task push_ok(int a, sda_cmd_t c);
  bit slverr;
  fw[a].push(c, slverr);
  check(!slverr, $sformatf("node %0d: PUSH refused", env.ids[a]));
endtask

// push and poll until nothing is pending; the command must complete
// without an error unless the test expects one
bit errors_expected;

task run_cmd(int a, sda_cmd_t c);
  bit [7:0] e;
  if (!errors_expected) fw[a].clear_events();
  push_ok(a, c);
  fw[a].wait_idle();
  if (errors_expected) return;
  fw[a].events(e);
  check((e & ((8'h1 << EV_TIMEOUT) | (8'h1 << EV_ERR_ANSWER) | (8'h1 << EV_STRAY))) == 0, $sformatf(
        "node %0d: command ended with EVENT %b", env.ids[a], e));
  check(e[EV_COMPLETE], $sformatf("node %0d: EVENT.COMPLETE clear after a command", env.ids[a]));
endtask

task expect_events(int a, bit [7:0] want, string what);
  bit [7:0] e;
  fw[a].events(e);
  check((e & want) == want, $sformatf(
        "%s: node %0d EVENT %b, expected %b set", what, env.ids[a], e, want));
endtask

// final reads of every node, each checked by the model
task finish();
  bit [31:0] v;
  settle();
  for (int a = 0; a < agents; a++) begin
    if (env.in_reset(a)) continue;
    fw[a].read(A_DONE, v);
    fw[a].read(A_EVENT, v);
    fw[a].read(A_STATUS, v);
    fw[a].read(A_TIMEOUT_NODE, v);
    fw[a].read(A_ERROR_NODE, v);
  end
endtask

task set_delays(int fabric_min, int fabric_max, int stall_pct, int gap_pct);
  env.fabric.configure(fabric_min, fabric_max, stall_pct, gap_pct, env.fabric.req_room);
endtask

task set_tlb_ack(int lo, int hi);
  for (int a = 0; a < agents; a++) begin
    env.tlb[a].ack_min = lo;
    env.tlb[a].ack_max = hi;
  end
endtask

task set_l1_ack(int lo, int hi, int gap_pct);
  for (int a = 0; a < agents; a++) begin
    env.l1[a].ack_min = lo;
    env.l1[a].ack_max = hi;
    env.l1[a].ready_gap_pct = gap_pct;
  end
endtask

task set_drain(int lo, int hi);
  for (int a = 0; a < agents; a++) begin
    env.drain[a].ack_min = lo;
    env.drain[a].ack_max = hi;
  end
endtask

task set_timeout_all(int unsigned t);
  for (int a = 0; a < agents; a++) fw[a].wr(A_TIMEOUT, t);
endtask

task wait_page_fences(int a, int count);
  while (model.node[a].page_fences + model.node[a].whole_fences < count) #10;
endtask
