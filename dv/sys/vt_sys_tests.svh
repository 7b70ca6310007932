// System tests, included in tb_sys

// contexts and their pages
vt_context_t ctxs[CONTEXTS];
vt_table_t first[CONTEXTS];
vt_table_t gstage[CONTEXTS];
bit [PPN_W-1:0] gpage[CONTEXTS][PAGES];
bit invalid_first[CONTEXTS][PAGES];
bit invalid_g[CONTEXTS][PAGES];

// firmware state
vt_sys_cmd_t open_cmds[NODES][$];
int unsigned pushes[NODES];
int unsigned completed[NODES];
int tag_next = 1;

// generation memory of every node's firmware, kept across its resets
int unsigned gen_value[NODES];
bit random_running;
int firmware_finished;

// what the directed tests saw
int unsigned changed_checked;
int unsigned stale_before;
int unsigned kept_checked;

function automatic bit [VPN_W-1:0] page_vpn(int i);
  return PAGE_BASE + VPN_W'(i);
endfunction

function automatic void map_page(int c, int i);
  if (!ctxs[c].v) begin
    builder.map(first[c], page_vpn(i), builder.alloc_host(), FLAGS_LEAF);
  end else begin
    gpage[c][i] = builder.alloc_guest(gstage[c], 1, FLAGS_LEAF);
    builder.map(first[c], page_vpn(i), gpage[c][i], FLAGS_LEAF);
  end
  invalid_first[c][i] = 0;
  invalid_g[c][i] = 0;
endfunction

// Two V=0 address spaces (ASIDs 5 and 6), two guests' address spaces of
// VMID 3 (ASIDs 7 and 8) over one G-stage table, and one of VMID 4 (ASID 7)
function automatic void build_tables();
  vt_table_t g3;
  vt_table_t g4;
  g3 = builder.new_g(AMODE_SV39);
  g4 = builder.new_g(AMODE_SV39);
  for (int c = 0; c < 2; c++) begin
    first[c]  = builder.new_s1(AMODE_SV39);
    gstage[c] = bare_table();
    ctxs[c]   = make_context(0, 0, ASID_W'(5 + c), first[c], gstage[c]);
  end
  for (int c = 2; c < 4; c++) begin
    gstage[c] = g3;
    first[c]  = builder.new_vs(AMODE_SV39, g3);
    ctxs[c]   = make_context(1, 3, ASID_W'(5 + c), first[c], g3);
  end
  gstage[4] = g4;
  first[4]  = builder.new_vs(AMODE_SV39, g4);
  ctxs[4]   = make_context(1, 4, 7, first[4], g4);
  for (int c = 0; c < CONTEXTS; c++) for (int i = 0; i < PAGES; i++) map_page(c, i);
endfunction

// A page-table store by firmware: a new frame or an invalid PTE, in the
// first stage (S or VS) or in the G stage of the page's guest page
function automatic void change(int c, int i, int stage, int how);
  if (stage == STAGE_FIRST) begin
    if (how == CHANGE_INVALID) begin
      builder.unmap(first[c], page_vpn(i));
      invalid_first[c][i] = 1;
    end else begin
      map_page(c, i);
    end
  end else begin
    if (how == CHANGE_INVALID) begin
      builder.unmap(gstage[c], VPN_W'(gpage[c][i]));
      invalid_g[c][i] = 1;
    end else begin
      builder.map(gstage[c], VPN_W'(gpage[c][i]), builder.alloc_host(), FLAGS_LEAF);
      invalid_g[c][i] = 0;
    end
  end
endfunction

// APB master of one node: setup and access phase, fields held throughout.
// A reset of the node ends the access, since the hart is reset with it.
bit apb_aborted[NODES];

task automatic apb_access(int n, bit write, bit [11:0] addr, bit [31:0] wdata,
                          output bit [31:0] rdata, output bit err);
  bit aborted;
  aborted = 0;
  @(posedge clk);
  apb_psel[n] <= 1'b1;
  apb_penable[n] <= 1'b0;
  apb_pwrite[n] <= write;
  apb_paddr[n] <= addr;
  apb_pwdata[n] <= wdata;
  apb_pstrb[n] <= write ? 4'hf : 4'h0;
  @(posedge clk);
  apb_penable[n] <= 1'b1;
  forever begin
    @(negedge clk);
    if (node_reset[n]) begin
      aborted = 1;
      break;
    end
    if (apb_pready[n]) break;
  end
  if (aborted) begin
    rdata = 0;
    err   = 1;
    apb_psel[n] <= 1'b0;
    apb_penable[n] <= 1'b0;
    wait (node_reset[n] == 1'b0);
  end else begin
    rdata = apb_prdata[n];
    err   = apb_pslverr[n];
    @(posedge clk);
    apb_psel[n] <= 1'b0;
    apb_penable[n] <= 1'b0;
  end
  apb_aborted[n] = aborted;
endtask

task automatic fw_write(int n, bit [11:0] addr, bit [31:0] data);
  bit [31:0] unused;
  bit err;
  apb_access(n, 1, addr, data, unused, err);
  if (err && !apb_aborted[n]) fail($sformatf("node %0d: PSLVERR on a write to %h", n, addr));
endtask

task automatic fw_read(int n, bit [11:0] addr, output bit [31:0] data);
  bit err;
  apb_access(n, 0, addr, 0, data, err);
  if (err && !apb_aborted[n]) fail($sformatf("node %0d: PSLVERR on a read of %h", n, addr));
endtask

task automatic fw_init(int n);
  gen_value[n] = n + 1;
  fw_write(n, REG_GEN, 32'(n + 1));
  fw_write(n, REG_RANGE_MAX, RANGE_MAX);
  fw_write(n, REG_IRQ_ENABLE, EV_COMPLETE_BIT);
  fw_write(n, REG_EVENT, 32'hff);
endtask

// Stage and push one command. The image version at the push covers every
// store made before it.
task automatic fw_push(int n, vt_fence_t f, bit [31:0] count, bit [31:0] mask);
  bit [31:0] unused;
  bit err;
  vt_sys_cmd_t cmd;
  fw_write(
      n, REG_CMD_TYPE,
      32'(f.kind) | (32'(f.asid_valid) << 4) | (32'(f.vmid_valid) << 5) | (32'(f.addr_valid) << 8));
  fw_write(n, REG_CMD_ASID, 32'(f.asid));
  fw_write(n, REG_CMD_VMID, 32'(f.vmid));
  fw_write(n, REG_CMD_START_LO, f.addr[31:0]);
  fw_write(n, REG_CMD_START_HI, 32'(f.addr[VPN_W-1:32]));
  fw_write(n, REG_CMD_COUNT, count);
  fw_write(n, REG_CMD_MASK, mask);
  apb_access(n, 1, REG_PUSH, 0, unused, err);
  cmd.f = f;
  cmd.count = count;
  cmd.mask = mask;
  cmd.version = image.version;
  cmd.push_cycle = cycle;
  if (err) begin
    fail($sformatf("node %0d: push of %s count %0d refused", n, fence_text(f), count));
    return;
  end
  open_cmds[n].push_back(cmd);
  pushes[n]++;
endtask

// Wait for every command of the node to complete, on irq or by polling
// STATUS, and hand their fences to the scoreboards of their targets
task automatic fw_complete(int n, bit use_irq);
  bit [31:0] status;
  bit [31:0] events;
  bit [31:0] done;
  longint unsigned start;
  vt_fence_t list[$];
  start = cycle;
  if (use_irq) begin
    while (irq[n] !== 1'b1) begin
      @(negedge clk);
      if (cycle - start > 50000) begin
        fail($sformatf("node %0d: no irq within 50000 cycles", n));
        break;
      end
    end
  end
  forever begin
    fw_read(n, REG_STATUS, status);
    if (status[7:0] == 0) break;
    if (cycle - start > 50000) begin
      fail($sformatf("node %0d: %0d commands still pending after 50000 cycles", n, status[7:0]));
      return;
    end
  end
  fw_read(n, REG_EVENT, events);
  if ((events & EV_BAD) != 0) fail($sformatf("node %0d: EVENT %h after completion", n, events));
  fw_read(n, REG_DONE, done);
  if (done != pushes[n])
    fail($sformatf("node %0d: DONE %0d with PENDING 0 after %0d pushes", n, done, pushes[n]));
  foreach (open_cmds[n][k]) begin
    for (int t = 0; t < NODES; t++) begin
      if (t == n || !open_cmds[n][k].mask[t]) continue;
      list.delete();
      command_fences(open_cmds[n][k].f, open_cmds[n][k].count, RANGE_MAX, list);
      foreach (list[j]) begin
        check_applied(t, list[j], open_cmds[n][k].push_cycle);
        cmd_board[t].complete(list[j], open_cmds[n][k].version);
      end
    end
    completed[n]++;
  end
  open_cmds[n].delete();
endtask

// equal fields, where a field that its valid bit leaves out is free
function automatic bit same_fence(vt_fence_t a, vt_fence_t b);
  if (a.kind != b.kind || a.addr_valid != b.addr_valid || a.asid_valid != b.asid_valid) return 0;
  if (a.addr_valid && a.addr != b.addr) return 0;
  if (a.asid_valid && a.asid != b.asid) return 0;
  if (a.kind == FT_HVVMA) return a.vmid == b.vmid;
  if (a.kind == FT_HGVMA)
    return a.vmid_valid == b.vmid_valid && (!a.vmid_valid || a.vmid == b.vmid);
  return 1;
endfunction

// The target's TLB and its L1 TLBs both acknowledged the fence after the push
function automatic void check_applied(int t, vt_fence_t f, longint unsigned push_cycle);
  bit in_tlb;
  bit in_l1;
  in_tlb = 0;
  in_l1  = 0;
  foreach (acked_fences[t][k])
  if (acked_fence_cycle[t][k] > push_cycle && same_fence(f, acked_fences[t][k])) in_tlb = 1;
  foreach (acked_flushes[t][k])
  if (acked_flush_cycle[t][k] > push_cycle && same_fence(f, acked_flushes[t][k])) in_l1 = 1;
  if (!in_tlb)
    fail($sformatf(
         "node %0d: command completed, but its TLB never acknowledged %s", t, fence_text(f)));
  if (!in_l1)
    fail($sformatf(
         "node %0d: command completed, but no L1 flush of %s was acknowledged", t, fence_text(f)));
endfunction

// One request through an L1 model, reissued on RETRY by the model
task automatic ask(int n, int port, vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr,
                   output vt_l1_answer_t a);
  int tag;
  longint unsigned start;
  tag   = tag_next++;
  start = cycle;
  l1[n][port].push(make_req(ctx, vpn, attr), tag);
  while (!l1[n][port].is_done(
      tag
  )) begin
    @(negedge clk);
    if (cycle - start > 30000) begin
      fail($sformatf("node %0d port %0d: no answer for vpn %h in 30000 cycles", n, port, vpn));
      break;
    end
  end
  a = l1[n][port].answer_of(tag);
endtask

// the answer must be the translation of the current page tables
task automatic expect_current(int n, int port, int c, int i, vt_attr_t attr, string what,
                              output int lane);
  vt_l1_answer_t a;
  vt_expect e;
  ask(n, port, ctxs[c], page_vpn(i), attr, a);
  e = model.translate(ctxs[c], page_vpn(i), attr);
  lane = a.lane;
  if (!a.done || a.dropped || !e.accepts(a.rsp))
    fail($sformatf(
         "%s: node %0d port %0d vpn %h %s: got %s on the %s lane, expected %s",
         what,
         n,
         port,
         page_vpn(
             i
         ),
         context_text(
             ctxs[c]
         ),
         rsp_text(
             a.rsp
         ),
         a.lane == LANE_HIT ? "hit" : "walk",
         e.show()
         ));
endtask

// Load the page into the node's TLB until it hits
task automatic cache_page(int n, int c, int i, string what);
  int lane;
  for (int k = 0; k < 8; k++) begin
    expect_current(n, 1, c, i, make_attr(ACC_LOAD, 0), what, lane);
    if (lane == LANE_HIT) return;
    repeat (20) @(negedge clk);
  end
  fail($sformatf(
       "%s: node %0d vpn %h %s never hit, so the case tests nothing",
       what,
       n,
       page_vpn(
           i
       ),
       context_text(
           ctxs[c]
       )
       ));
endtask

// Cache the pages on the target, change some of them, push the command from
// the initiator and wait for it, then every answer on the target must be new
task automatic directed_case(string what, int init, int tgt, int c, int stage, vt_fence_t cmd,
                             bit [31:0] count, int changed[$], int hows[$], int kept[$],
                             bit use_irq);
  vt_l1_answer_t a;
  vt_expect e;
  int lane;
  $display("case %s: node %0d fences node %0d: %s count %0d, %0d pages changed in %s", what, init,
           tgt, fence_text(cmd), count, changed.size(),
           stage == STAGE_G ? "the G stage" : "the first stage");
  foreach (changed[k]) cache_page(tgt, c, changed[k], what);
  foreach (kept[k]) cache_page(tgt, c, kept[k], what);

  foreach (changed[k]) change(c, changed[k], stage, hows[k]);

  // the old translation is still cached, and may be given until completion
  foreach (changed[k]) begin
    ask(tgt, 1, ctxs[c], page_vpn(changed[k]), make_attr(ACC_LOAD, 0), a);
    e = model.translate(ctxs[c], page_vpn(changed[k]), make_attr(ACC_LOAD, 0));
    if (!e.accepts(a.rsp)) stale_before++;
  end

  fw_write(init, REG_EVENT, 32'hff);
  fw_push(init, cmd, count, 32'(1) << tgt);
  fw_complete(init, use_irq);

  foreach (changed[k]) begin
    expect_current(tgt, 1, c, changed[k], make_attr(ACC_LOAD, 0), what, lane);
    expect_current(tgt, 0, c, changed[k], make_attr(ACC_FETCH, 0), what, lane);
    expect_current(tgt, 1, c, changed[k], make_attr(ACC_LOAD, 0), what, lane);
    changed_checked++;
  end
  foreach (kept[k]) begin
    expect_current(tgt, 1, c, kept[k], make_attr(ACC_LOAD, 0), what, lane);
    kept_checked++;
  end
endtask

// Each fence type in both directions: one page with a new frame, completion
// seen on irq, then the whole address space with an invalid PTE, completion
// seen by polling
task automatic fence_type_test(int c, int stage, vt_fence_t f);
  int changed[$];
  int hows[$];
  int kept[$];
  for (int dir = 0; dir < 2; dir++) begin
    for (int round = 0; round < 2; round++) begin
      int base;
      int page;
      vt_fence_t cmd;
      base = 16 * (dir * 2 + round);
      page = base + 1;
      cmd  = f;
      if (round == 0) cmd.addr = (stage == STAGE_G) ? VPN_W'(gpage[c][page]) : page_vpn(page);
      else cmd.addr_valid = 0;
      changed.delete();
      hows.delete();
      kept.delete();
      changed.push_back(page);
      hows.push_back(round == 0 ? CHANGE_REMAP : CHANGE_INVALID);
      kept.push_back(base + 2);
      kept.push_back(base + 9);
      directed_case($sformatf("%s round %0d", test_name, round), dir, (dir + 1) % NODES, c, stage,
                    cmd, 1, changed, hows, kept, round == 0);
    end
  end
endtask

// Ranges: several pages with their ends changed, or a count above
// RANGE_MAX, which goes out without an address, so a page beyond the range
// is fenced too. Round 0 is sfence.vma with ASID, round 1 hfence.vvma.
task automatic range_test(bit over);
  int changed[$];
  int hows[$];
  int kept[$];
  for (int dir = 0; dir < 2; dir++) begin
    for (int round = 0; round < 2; round++) begin
      int base;
      int start;
      int c;
      bit [31:0] count;
      vt_fence_t cmd;
      base  = 16 * (dir * 2 + round);
      start = base + 1;
      c     = (round == 0) ? 0 : 2;
      count = over ? 12 : 5;
      if (round == 0) cmd = make_fence(FT_SFENCE, 1, page_vpn(start), 1, ctxs[c].asid);
      else cmd = make_fence(FT_HVVMA, 1, page_vpn(start), 1, ctxs[c].asid, 1, ctxs[c].vmid);
      changed.delete();
      hows.delete();
      kept.delete();
      if (over) begin
        changed = {start + 3, base + 14};
        hows = {CHANGE_REMAP, CHANGE_INVALID};
        kept = {base, base + 13};
      end else begin
        changed = {start, start + 2, start + 4};
        hows = {CHANGE_REMAP, CHANGE_INVALID, CHANGE_REMAP};
        kept = {base, start + 5};
      end
      directed_case($sformatf("%s round %0d", test_name, round), dir, (dir + 1) % NODES, c,
                    STAGE_FIRST, cmd, count, changed, hows, kept, round == over);
    end
  end
endtask

// a command that covers a change of page i of context c
function automatic void random_command(int c, int i, int stage, output vt_fence_t f,
                                       output bit [31:0] count);
  int low;
  count = 1;
  if (stage == STAGE_G) begin
    f = make_fence(
        FT_HGVMA,
        $urandom_range(
            1
        ),
        VPN_W'(gpage[c][i]),
        $urandom_range(
            1
        ),
        ctxs[c].asid,
        $urandom_range(
            1
        ),
        ctxs[c].vmid
    );
    return;
  end
  if (ctxs[c].v) f = make_fence(FT_HVVMA, 1, 0, $urandom_range(1), ctxs[c].asid, 1, ctxs[c].vmid);
  else f = make_fence(FT_SFENCE, 1, 0, $urandom_range(1), ctxs[c].asid, $urandom_range(1), 0);
  case ($urandom_range(
      3
  ))
    0: f.addr = page_vpn(i);
    1: begin
      low = $urandom_range((i < 3) ? i : 3);
      f.addr = page_vpn(i - low);
      count = 32'(low + 1 + $urandom_range(3));
    end
    2: begin
      low = $urandom_range((i < 5) ? i : 5);
      f.addr = page_vpn(i - low);
      count = 32'(RANGE_MAX + 1 + $urandom_range(8));
    end
    default: f.addr_valid = 0;
  endcase
endfunction

// Any nonempty set of the other nodes, or with two nodes the other one
function automatic bit [31:0] random_targets(int n);
  bit [31:0] mask;
  if (NODES == 2) return 32'(1) << (1 - n);
  do begin
    mask = 32'($urandom_range((1 << NODES) - 1));
    mask[n] = 1'b0;
  end while (mask == 0);
  return mask;
endfunction

// Firmware of one node: page-table changes, each fenced on its targets by
// one command, one or two commands in flight
task automatic random_firmware(int n, int iterations);
  vt_l1_answer_t a;
  for (int iter = 0; iter < iterations; iter++) begin
    int commands;
    int probe_context[$];
    int probe_page[$];
    int probe_node[$];
    commands = 1 + $urandom_range(1);
    fw_write(n, REG_EVENT, 32'hff);
    for (int k = 0; k < commands; k++) begin
      int c;
      int i;
      int stage;
      int how;
      bit [31:0] mask;
      vt_fence_t f;
      bit [31:0] count;
      c = $urandom_range(CONTEXTS - 1);
      i = $urandom_range(15);
      mask = random_targets(n);

      // the targets hold the translation before it changes
      for (int t = 0; t < NODES; t++) begin
        if (!mask[t]) continue;
        probe_context.push_back(c);
        probe_page.push_back(i);
        probe_node.push_back(t);
        ask(t, 1, ctxs[c], page_vpn(i), make_attr(ACC_LOAD, 0), a);
      end
      stage = (ctxs[c].v && $urandom_range(1)) ? STAGE_G : STAGE_FIRST;
      if (stage == STAGE_FIRST) how = invalid_first[c][i] ? CHANGE_REMAP : $urandom_range(1);
      else how = invalid_g[c][i] ? CHANGE_REMAP : $urandom_range(1);
      change(c, i, stage, how);
      random_command(c, i, stage, f, count);

      // the target may answer from the old entry until the command completes
      repeat ($urandom_range(300)) @(negedge clk);
      if ($urandom_range(3) == 0) mask[n] = 1'b1;
      fw_push(n, f, count, mask);
    end
    fw_complete(n, $urandom_range(1));

    // and asks for it again once the command has completed
    foreach (probe_page[k])
    ask(probe_node[k], $urandom_range(1), ctxs[probe_context[k]], page_vpn(probe_page[k]),
        make_attr(ACC_LOAD, 0), a);
    repeat ($urandom_range(100)) @(negedge clk);
  end
  firmware_finished++;
endtask

task automatic hart_fence(int n, vt_fence_t f);
  hart_requests[n].push_back(f);
endtask

function automatic bit hart_idle(int n);
  return hart_requests[n].size() == 0 && hart_quiet[n];
endfunction

function automatic bit l1_idle();
  for (int n = 0; n < NODES; n++) if (!l1[n][0].idle() || !l1[n][1].idle()) return 0;
  return 1;
endfunction

// the hart's own fences, of every form, while the firmware runs
task automatic random_hart(int n);
  while (random_running) begin
    vt_fence_t f;
    int c;
    repeat ($urandom_range(3000, 300)) @(negedge clk);
    if (!hart_idle(n)) continue;
    c = $urandom_range(CONTEXTS - 1);
    case ($urandom_range(
        2
    ))
      0:
      f = make_fence(
          FT_SFENCE,
          $urandom_range(
              1
          ),
          page_vpn(
              $urandom_range(15)
          ),
          $urandom_range(
              1
          ),
          ctxs[c].asid
      );
      1:
      f = make_fence(
          FT_HVVMA,
          $urandom_range(
              1
          ),
          page_vpn(
              $urandom_range(15)
          ),
          $urandom_range(
              1
          ),
          ctxs[c].asid,
          1,
          ctxs[c].vmid
      );
      default:
      f = make_fence(
          FT_HGVMA,
          $urandom_range(
              1
          ),
          VPN_W'(gpage[c][$urandom_range(
              15
          )]),
          0,
          0,
          $urandom_range(
              1
          ),
          ctxs[c].vmid
      );
    endcase
    hart_fence(n, f);
  end
endtask

task automatic random_test(int iterations, int unsigned requests);
  vt_l1_req_t targets[$];
  for (int c = 0; c < CONTEXTS; c++)
    for (int i = 0; i < 16; i++)
      targets.push_back(make_req(ctxs[c], page_vpn(i), make_attr(ACC_LOAD, 0)));
  for (int n = 0; n < NODES; n++) begin
    for (int p = 0; p < 2; p++) begin
      l1[n][p].set_targets(targets);
      l1[n][p].rand_attr = p == 0;
      l1[n][p].issue_pct = 50;
      l1[n][p].add_random(requests);
    end
  end
  // One call a node: the simulator keeps the locals of a task call at its
  // call site, so two processes must never run the same call.
  random_running = 1;
  fork
    random_firmware(0, iterations);
    random_firmware(1, iterations);
    if (NODES > 2) random_firmware(2, iterations);
    if (NODES > 3) random_firmware(3, iterations);
    random_hart(0);
    random_hart(1);
    if (NODES > 2) random_hart(2);
    if (NODES > 3) random_hart(3);
  join_none
  while (firmware_finished != NODES) begin
    repeat (200) @(negedge clk);
    for (int n = 0; n < NODES; n++)
    for (int p = 0; p < 2; p++) if (l1[n][p].random_left < 100) l1[n][p].add_random(200);
  end
  while (!l1_idle()) @(negedge clk);
  random_running = 0;
  wait fork;
endtask

function automatic bit harts_idle();
  for (int n = 0; n < NODES; n++) if (!hart_idle(n)) return 0;
  return 1;
endfunction

task automatic run_test(string name);
  int iterations;
  if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 30;
  if (NODES > 4) begin
    fail($sformatf("the tests start one firmware process a node for at most four nodes, not %0d",
                   NODES));
    return;
  end
  if (NODES < 4 && name inside {"reset_target", "reset_busy", "hung_drain", "hung_flush", "hung_fabric",
                                 "malformed"}) begin
    fail($sformatf("test %s needs four nodes, this build has %0d", name, NODES));
    return;
  end
  if (name != "malformed") for (int n = 0; n < NODES; n++) fw_init(n);
  // Each test runs as its own process, so that the simulator compiles it as
  // its own function and not as one large one.
  case (name)
    "sfence_asid": fork fence_type_test(0, STAGE_FIRST, make_fence(FT_SFENCE, 1, 0, 1, 5)); join
    "sfence": fork fence_type_test(0, STAGE_FIRST, make_fence(FT_SFENCE, 1, 0, 0, 0)); join
    "hvvma_asid": fork fence_type_test(2, STAGE_FIRST, make_fence(FT_HVVMA, 1, 0, 1, 7, 1, 3)); join
    "hvvma": fork fence_type_test(2, STAGE_FIRST, make_fence(FT_HVVMA, 1, 0, 0, 0, 1, 3)); join
    "hgvma_vmid": fork fence_type_test(2, STAGE_G, make_fence(FT_HGVMA, 1, 0, 0, 0, 1, 3)); join
    "hgvma": fork fence_type_test(4, STAGE_G, make_fence(FT_HGVMA, 1, 0, 0, 0, 0, 0)); join
    "range_pages": fork range_test(0); join
    "range_over_max": fork range_test(1); join
    "random": fork random_test(iterations, 1000); join
    "reset_target": fork reset_test(0, 12); join
    "reset_busy": fork reset_test(1, 12); join
    "hung_drain": fork hung_test("drain"); join
    "hung_flush": fork hung_test("flush"); join
    "hung_fabric": fork hung_test("fabric"); join
    "malformed": fork malformed_test(); join
    default: fail($sformatf("no test named %s", name));
  endcase
endtask

// let the traffic drain, then every message must have arrived
task automatic finish_test();
  longint unsigned start;
  int quiet;
  start = cycle;
  quiet = 0;
  while (quiet < 200) begin
    @(negedge clk);
    if (l1_idle() && harts_idle() && u_req_net.idle() && u_rsp_net.idle()) quiet++;
    else quiet = 0;
    if (cycle - start > 50000) begin
      fail("traffic still running 50000 cycles after the test");
      break;
    end
  end
  if (u_req_net.accepted != u_req_net.delivered + u_req_net.discarded ||
      u_rsp_net.accepted != u_rsp_net.delivered + u_rsp_net.discarded)
    fail($sformatf(
         "fabric: %0d+%0d/%0d requests and %0d+%0d/%0d responses delivered or discarded",
         u_req_net.delivered,
         u_req_net.discarded,
         u_req_net.accepted,
         u_rsp_net.delivered,
         u_rsp_net.discarded,
         u_rsp_net.accepted
         ));
  for (int n = 0; n < NODES; n++) begin
    if (open_cmds[n].size() != 0) fail($sformatf("node %0d: commands never completed", n));
  end
endtask

function automatic int unsigned total_errors();
  int unsigned sum;
  sum = errors + u_req_net.errors + u_rsp_net.errors;
  for (int n = 0; n < NODES; n++) begin
    sum += tlb_board[n].errors + cmd_board[n].errors + l1[n][0].errors + l1[n][1].errors;
    sum += model_errors[n];
  end
  return sum;
endfunction

function automatic void summary();
  $display("summary %s seed %0d: %0d cycles", test_name, seed, cycle);
  for (int n = 0; n < NODES; n++) begin
    $display("  node %0d: %0d commands pushed, %0d completed; %0d TLB fences, longest ack %0d", n,
             pushes[n], completed[n], tlb_fences[n], tlb_fence_max[n]);
    $display("  node %0d: l1i %0d issued %0d retries, l1d %0d issued %0d retries", n,
             l1[n][0].issued, l1[n][0].retries, l1[n][1].issued, l1[n][1].retries);
    tlb_board[n].report();
    cmd_board[n].report();
    $display("  node %0d: %0d command fences checked after completion", n, cmd_board[n].commands);
    $display("  node %0d: hart %0d fences, longest ack %0d; %0d L1 flushes, %0d drains, %0d resets",
             n, hart_fences_done[n], hart_ack_max[n], flush_count[n], drain_count[n],
             node_resets[n]);
  end
  $display("  fabric: %0d requests, %0d responses, %0d and %0d discarded", u_req_net.accepted,
           u_rsp_net.accepted, u_req_net.discarded, u_rsp_net.discarded);
  $display("  directed: %0d changed pages checked, %0d stale before the command, %0d kept pages",
           changed_checked, stale_before, kept_checked);
endfunction
