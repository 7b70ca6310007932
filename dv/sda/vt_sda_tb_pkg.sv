// Shootdown agent testbench: fabric, per-node device models and firmware

// verilator lint_off DECLFILENAME
package vt_sda_tb_pkg;

  import vt_sda_ref_pkg::*;

  // what one agent drives, sampled at the falling edge
  typedef struct {
    bit [31:0] prdata;
    bit pready;
    bit pslverr;
    bit core_ready;
    bit core_ack;
    bit tlb_valid;
    sda_fence_t tlb;
    bit l1_valid;
    sda_fence_t l1;
    bit drain_req;
    bit req_tx_valid;
    sda_req_t req_tx;
    bit req_rx_ready;
    bit rsp_tx_valid;
    sda_rsp_t rsp_tx;
    bit rsp_rx_ready;
    bit irq;
  } sda_out_t;

  // what the testbench drives into one agent during a cycle
  typedef struct {
    bit rst_n;
    bit psel;
    bit penable;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit core_valid;
    sda_fence_t core;
    bit tlb_ready;
    bit tlb_ack;
    bit l1_ready;
    bit l1_ack;
    bit drain_ack;
    bit req_tx_ready;
    bit req_rx_valid;
    sda_req_t req_rx;
    bit rsp_tx_ready;
    bit rsp_rx_valid;
    sda_rsp_t rsp_rx;
  } sda_in_t;

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int unsigned pct);
    return pct != 0 && $urandom_range(99, 0) < pct;
  endfunction

  // One message in flight
  class sda_flight;
    bit is_req;
    sda_req_t req;
    sda_rsp_t rsp;
    int dst_agent;
    longint arrive;
  endclass

  // Both networks: random delay, any order, backpressure, exactly once
  class sda_fabric;
    int agents;
    int agent_of[int];
    int delay_min = 1;
    int delay_max = 20;
    int tx_stall_pct = 10;
    int rx_gap_pct = 10;
    int req_room = 4;
    int tx_allow[];
    bit rsp_hold[];
    bit up[];
    bit up_next[];
    sda_flight req_fly[$];
    sda_flight rsp_fly[$];
    sda_flight req_show[];
    sda_flight rsp_show[];
    sda_req_t inject_q[$];
    int errors;
    int sent_req;
    int sent_rsp;
    int dropped;
    int absent;

    function new(int agent_count, int node_ids[]);
      agents = agent_count;
      for (int a = 0; a < agents; a++) agent_of[node_ids[a]] = a;
      req_show = new[agents];
      rsp_show = new[agents];
      tx_allow = new[agents];
      rsp_hold = new[agents];
      up = new[agents];
      up_next = new[agents];
      foreach (tx_allow[a]) tx_allow[a] = -1;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("ERROR fabric: %s", text);
    endfunction

    function void configure(int dmin, int dmax, int stall, int gap, int room);
      delay_min = dmin;
      delay_max = dmax;
      tx_stall_pct = stall;
      rx_gap_pct = gap;
      req_room = room;
    endfunction

    function int in_flight_to(int a);
      int k = 0;
      foreach (req_fly[i]) if (req_fly[i].dst_agent == a) k++;
      if (req_show[a] != null) k++;
      return k;
    endfunction

    function int in_flight();
      int k = req_fly.size() + rsp_fly.size();
      for (int a = 0; a < agents; a++) k += (req_show[a] != null) + (rsp_show[a] != null);
      return k;
    endfunction

    function int route(int dst);
      if (!agent_of.exists(dst)) begin
        absent++;
        return -1;
      end
      return agent_of[dst];
    endfunction

    // A message addressed to a node in reset is dropped, in flight or shown
    function void drop_to(int a);
      for (int i = req_fly.size() - 1; i >= 0; i--)
      if (req_fly[i].dst_agent == a) begin
        req_fly.delete(i);
        dropped++;
      end
      for (int i = rsp_fly.size() - 1; i >= 0; i--)
      if (rsp_fly[i].dst_agent == a) begin
        rsp_fly.delete(i);
        dropped++;
      end
      if (req_show[a] != null) dropped++;
      if (rsp_show[a] != null) dropped++;
      req_show[a] = null;
      rsp_show[a] = null;
    endfunction

    function void take_req(sda_req_t m, longint t);
      sda_flight f = new();
      f.is_req = 1;
      f.req = m;
      f.dst_agent = route(m.dst);
      f.arrive = t + pick(delay_min, delay_max);
      sent_req++;
      if (f.dst_agent >= 0) req_fly.push_back(f);
    endfunction

    function void take_rsp(sda_rsp_t m, longint t);
      sda_flight f = new();
      f.is_req = 0;
      f.rsp = m;
      f.dst_agent = route(m.dst);
      f.arrive = t + pick(delay_min, delay_max);
      sent_rsp++;
      if (f.dst_agent >= 0) rsp_fly.push_back(f);
    endfunction

    // One cycle: outs and cur are this cycle's pins, next gets the next
    // cycle's. A node is down, and its messages are dropped, from the cycle
    // its agent enters reset until rst_n rises (up and up_next, set by the
    // environment).
    function void step(longint t, sda_out_t outs[], sda_in_t cur[], ref sda_in_t next[]);
      // handshakes of this cycle
      for (int a = 0; a < agents; a++) begin
        if (!up[a]) continue;
        if (outs[a].req_tx_valid && cur[a].req_tx_ready) begin
          take_req(outs[a].req_tx, t);
          if (tx_allow[a] > 0) tx_allow[a]--;
        end
        if (outs[a].rsp_tx_valid && cur[a].rsp_tx_ready) take_rsp(outs[a].rsp_tx, t);
        if (cur[a].req_rx_valid && outs[a].req_rx_ready) req_show[a] = null;
        if (cur[a].rsp_rx_valid && outs[a].rsp_rx_ready) rsp_show[a] = null;
      end
      while (inject_q.size() != 0) take_req(inject_q.pop_front(), t);

      for (int a = 0; a < agents; a++) begin
        if (!up_next[a]) drop_to(a);

        // backpressure toward each sender
        next[a].req_tx_ready = !chance(tx_stall_pct);
        if (outs[a].req_tx_valid) begin
          int d = route(outs[a].req_tx.dst);
          if (d >= 0 && in_flight_to(d) >= req_room) next[a].req_tx_ready = 0;
        end
        if (tx_allow[a] == 0) next[a].req_tx_ready = 0;
        next[a].rsp_tx_ready = !chance(tx_stall_pct) && !rsp_hold[a];

        // deliveries, in any order among the arrived
        if (up_next[a] && req_show[a] == null && !chance(rx_gap_pct))
          req_show[a] = pull(req_fly, a, t);
        if (up_next[a] && rsp_show[a] == null && !chance(rx_gap_pct))
          rsp_show[a] = pull(rsp_fly, a, t);
        next[a].req_rx_valid = req_show[a] != null;
        if (req_show[a] != null) next[a].req_rx = req_show[a].req;
        next[a].rsp_rx_valid = rsp_show[a] != null;
        if (rsp_show[a] != null) next[a].rsp_rx = rsp_show[a].rsp;
      end
    endfunction

    function sda_flight pull(ref sda_flight fly[$], input int a, input longint t);
      int ready[$];
      int k;
      sda_flight f;
      foreach (fly[i]) if (fly[i].dst_agent == a && fly[i].arrive <= t) ready.push_back(i);
      if (ready.size() == 0) return null;
      k = ready[$urandom_range(ready.size()-1, 0)];
      f = fly[k];
      fly.delete(k);
      return f;
    endfunction
  endclass

  // TLB fence port: one fence at a time, acknowledge 1 to 16 cycles after
  // presentation, fence_ready low while a fence is in progress
  class sda_tlb_dev;
    int index;
    int ack_min = 1;
    int ack_max = 16;
    int init_max = 20;
    int ready_gap_pct = 0;
    int ack_plan[$];
    bit busy;
    longint presented = -1;
    longint ack_at;
    longint blocked_until;
    longint taken_shown;
    sda_fence_t shown;
    int errors;
    int fences;
    int max_ack;

    function new(int agent_index);
      index = agent_index;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 10) $display("ERROR tlb %0d: %s", index, text);
    endfunction

    function void reset(longint t);
      busy = 0;
      presented = -1;
      blocked_until = t + 3 + pick(0, init_max);
    endfunction

    // returns 1 when a fence is accepted in this cycle
    function bit step(longint t, sda_out_t o, sda_in_t c, ref sda_in_t n);
      bit took = 0;
      if (!c.rst_n) begin
        reset(t);
        n.tlb_ready = 0;
        n.tlb_ack   = 0;
        return 0;
      end
      if (o.tlb_valid) begin
        if (busy)
          fail($sformatf("fence %s presented while another is in progress", fence_str(o.tlb)));
        if (presented < 0) begin
          presented = t;
          shown = o.tlb;
        end else if (!fence_equal(shown, o.tlb))
          fail($sformatf(
               "fence changed from %s to %s before acceptance", fence_str(shown), fence_str(o.tlb)
               ));
      end else if (presented >= 0 && !busy)
        fail($sformatf("fence %s withdrawn before acceptance", fence_str(shown)));

      if (o.tlb_valid && c.tlb_ready) begin
        took = 1;
        busy = 1;
        fences++;
        ack_at = t + (ack_plan.size() != 0 ? ack_plan.pop_front() : pick(ack_min, ack_max));
        if (ack_at > presented + 16) ack_at = presented + 16;
        if (ack_at <= t) ack_at = t + 1;
        if (ack_at - presented > max_ack) max_ack = int'(ack_at - presented);
        taken_shown = presented;
        presented   = -1;
      end
      if (c.tlb_ack) busy = 0;
      n.tlb_ack   = busy && ack_at == t + 1;
      n.tlb_ready = !busy && t + 1 >= blocked_until && !chance(ready_gap_pct);
      return took;
    endfunction
  endclass

  // L1 TLB flush: random ready, acknowledge after a random delay, or never
  class sda_l1_dev;
    int index;
    int ack_min = 1;
    int ack_max = 6;
    int ready_gap_pct = 20;
    bit never;
    int ack_plan[$];
    bit busy;
    longint ack_at;
    longint presented = -1;
    longint taken_shown;
    sda_fence_t shown;
    int errors;
    int flushes;

    function new(int agent_index);
      index = agent_index;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 10) $display("ERROR l1 %0d: %s", index, text);
    endfunction

    function bit step(longint t, sda_out_t o, sda_in_t c, ref sda_in_t n);
      bit took = 0;
      if (!c.rst_n) begin
        busy = 0;
        presented = -1;
        n.l1_ready = 0;
        n.l1_ack = 0;
        return 0;
      end
      if (o.l1_valid) begin
        if (busy)
          fail($sformatf("flush %s presented while another is outstanding", fence_str(o.l1)));
        if (presented < 0) begin
          presented = t;
          shown = o.l1;
        end else if (!fence_equal(shown, o.l1))
          fail($sformatf(
               "flush changed from %s to %s before acceptance", fence_str(shown), fence_str(o.l1)));
      end else if (presented >= 0)
        fail($sformatf("flush %s withdrawn before acceptance", fence_str(shown)));
      if (o.l1_valid && c.l1_ready) begin
        took = 1;
        busy = 1;
        flushes++;
        taken_shown = presented;
        presented = -1;
        ack_at = never ? NEVER :
            t + (ack_plan.size() != 0 ? ack_plan.pop_front() : pick(ack_min, ack_max));
      end
      if (c.l1_ack) busy = 0;
      n.l1_ack   = busy && ack_at == t + 1;
      n.l1_ready = !busy && !chance(ready_gap_pct);
      return took;
    endfunction
  endclass

  // Hart drain: drain_req held until drain_ack, acknowledged after a random
  // delay or never
  class sda_drain_dev;
    int index;
    int ack_min = 1;
    int ack_max = 30;
    bit never;
    bit hold;
    bit open;
    bit acked_last;
    longint start;
    longint ack_at;
    int errors;
    int drains;
    int longest;

    function new(int agent_index);
      index = agent_index;
    endfunction

    // returns 1 in the first cycle of a drain, 2 in its acknowledge cycle
    function int step(longint t, sda_out_t o, sda_in_t c, ref sda_in_t n);
      int what = 0;
      if (!c.rst_n) begin
        open = 0;
        acked_last = 0;
        n.drain_ack = 0;
        return 0;
      end
      if (acked_last && o.drain_req) begin
        errors++;
        $display("ERROR drain %0d: drain_req high in the cycle after drain_ack", index);
      end
      acked_last = c.drain_ack;
      if (c.drain_ack) begin
        open = 0;
        what = 2;
      end else if (open && !o.drain_req) begin
        errors++;
        $display("ERROR drain %0d: drain_req fell before drain_ack", index);
        open = 0;
      end
      if (!open && !c.drain_ack && !acked_last && o.drain_req) begin
        open  = 1;
        start = t;
        drains++;
        ack_at = never || hold ? NEVER : t + pick(ack_min, ack_max);
        what   = 1;
      end
      if (open && ack_at == NEVER && !hold && !never) ack_at = t + pick(ack_min, ack_max);
      n.drain_ack = open && ack_at == t + 1;
      if (n.drain_ack && t + 1 - start > longest) longest = int'(t + 1 - start);
      return what;
    endfunction
  endclass

  // The hart's own fences on the core fence port, one at a time
  class sda_hart_dev;
    int index;
    int issue_pct = 0;
    int bound = 34;
    longint ready_from;
    sda_fence_t want[$];
    bit presenting;
    bit waiting;
    longint presented;
    sda_fence_t current;
    int errors;
    int fences;
    int max_latency;
    longint worst_at;
    int latency_hist[int];
    bit reset_seen;

    function new(int agent_index);
      index = agent_index;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 10) $display("ERROR hart %0d: %s", index, text);
    endfunction

    // Hart fences carry an ASID or VMID that commands never use, so the
    // testbench can tell them apart from the agent's own at the TLB port.
    function sda_fence_t random_fence();
      sda_fence_t f;
      f.kind = 2'($urandom_range(2, 0));
      f.asid_valid = f.kind != T_HGVMA;
      f.asid = 16'h8000 | 16'($urandom_range(255, 0));
      f.vmid_valid = f.kind != T_SFENCE;
      f.vmid = 14'h2000 | 14'($urandom_range(255, 0));
      f.addr_valid = $urandom_range(1, 0);
      f.addr = 52'($urandom());
      return f;
    endfunction

    function bit busy();
      return presenting || waiting || want.size() != 0;
    endfunction

    // returns 1 when the agent accepts the hart's fence in this cycle
    function bit step(longint t, sda_out_t o, sda_in_t c, ref sda_in_t n);
      bit took = 0;
      // The environment samples the fall cycle before a fall late in the
      // period, so the acknowledge is checked from the next cycle.
      if (!c.rst_n) begin
        presenting = 0;
        waiting = 0;
        want.delete();
        n.core_valid = 0;
        if (o.core_ack && reset_seen) fail("core_fence_ack in reset");
        reset_seen = 1;
        return 0;
      end
      reset_seen = 0;
      if (o.core_ack) begin
        if (!waiting) fail("core_fence_ack with no hart fence in progress");
        else begin
          int lat = int'(t - (presented > ready_from ? presented : ready_from));
          waiting = 0;
          fences++;
          begin
            if (!latency_hist.exists(lat)) latency_hist[lat] = 0;
            latency_hist[lat]++;
            if (lat > max_latency) begin
              max_latency = lat;
              worst_at = t;
            end
            if (lat > bound)
              fail($sformatf(
                   "hart fence %s acknowledged %0d cycles after presentation, bound %0d",
                   fence_str(
                       current
                   ),
                   lat,
                   bound
                   ));
          end
        end
      end
      if (presenting && o.core_ready) begin
        presenting = 0;
        waiting = 1;
        took = 1;
      end
      if (!presenting && !waiting) begin
        if (want.size() == 0 && chance(issue_pct)) want.push_back(random_fence());
        if (want.size() != 0) begin
          current = want.pop_front();
          presenting = 1;
          presented = t + 1;
        end
      end
      n.core_valid = presenting;
      n.core = current;
      return took;
    endfunction
  endclass

  // One APB access
  class sda_apb_op;
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit done;
    bit aborted;
    bit slverr;
    bit [31:0] rdata;
    longint cycle;
    bit irq;
  endclass

  // APB4 master: setup, then access until PREADY
  class sda_apb_dev;
    int index;
    sda_apb_op q[$];
    sda_apb_op cur;
    bit access;
    int gap_pct = 0;
    int errors;
    int accesses;

    function new(int agent_index);
      index = agent_index;
    endfunction

    // Returns the access that ends in this cycle. The firmware stops with
    // the fall of rst_n, but the bridge is not reset with the node, so an
    // access under way goes on and waits for PREADY, which comes in the
    // first cycle out of reset at the latest.
    function sda_apb_op step(longint t, sda_out_t o, sda_in_t c, ref sda_in_t n);
      sda_apb_op ended = null;
      if (!c.rst_n) begin
        foreach (q[k]) begin
          q[k].aborted = 1;
          q[k].done = 1;
        end
        q.delete();
      end
      if (cur != null && access && o.pready) begin
        cur.slverr = o.pslverr;
        cur.rdata = o.prdata;
        cur.cycle = t;
        cur.irq = o.irq;
        ended = cur;
        cur = null;
        access = 0;
        accesses++;
      end else if (cur != null && !access) access = 1;
      if (cur == null && q.size() != 0 && !chance(gap_pct)) begin
        cur = q.pop_front();
        access = 0;
      end
      n.psel = cur != null;
      n.penable = cur != null && access;
      if (cur != null) begin
        n.pwrite = cur.write;
        n.paddr  = cur.addr;
        n.pwdata = cur.write ? cur.data : 32'($urandom());
        n.pstrb  = cur.write ? cur.strb : 4'h0;
      end
      return ended;
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
