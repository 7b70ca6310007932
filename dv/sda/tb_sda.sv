// Shootdown agent top-level testbench

module tb_sda
  import vt_sda_ref_pkg::*;
  import vt_sda_tb_pkg::*;
  import vt_sda_env_pkg::*;
  import vt_sda_test_pkg::*;
();

  `include "vt_sda_defs.vh"
  parameter int AGENTS = 8;

  // clock and cycle count
  logic clk = 1'b0;
  longint unsigned cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // one entry per agent
  logic rst_n[AGENTS];
  logic [NODE_W-1:0] node_id[AGENTS];
  logic psel[AGENTS];
  logic penable[AGENTS];
  logic pwrite[AGENTS];
  logic [APB_ADDR_W-1:0] paddr[AGENTS];
  logic [APB_DATA_W-1:0] pwdata[AGENTS];
  logic [APB_DATA_W/8-1:0] pstrb[AGENTS];
  logic [APB_DATA_W-1:0] prdata[AGENTS];
  logic pready[AGENTS];
  logic pslverr[AGENTS];
  logic core_valid[AGENTS];
  logic core_ready[AGENTS];
  logic [FT_W-1:0] core_type[AGENTS];
  logic core_addr_valid[AGENTS];
  logic [VPN_W-1:0] core_addr[AGENTS];
  logic core_asid_valid[AGENTS];
  logic [ASID_W-1:0] core_asid[AGENTS];
  logic core_vmid_valid[AGENTS];
  logic [VMID_W-1:0] core_vmid[AGENTS];
  logic core_ack[AGENTS];
  logic tlb_valid[AGENTS];
  logic tlb_ready[AGENTS];
  logic [FT_W-1:0] tlb_type[AGENTS];
  logic tlb_addr_valid[AGENTS];
  logic [VPN_W-1:0] tlb_addr[AGENTS];
  logic tlb_asid_valid[AGENTS];
  logic [ASID_W-1:0] tlb_asid[AGENTS];
  logic tlb_vmid_valid[AGENTS];
  logic [VMID_W-1:0] tlb_vmid[AGENTS];
  logic tlb_ack[AGENTS];
  logic l1_valid[AGENTS];
  logic l1_ready[AGENTS];
  logic [FT_W-1:0] l1_type[AGENTS];
  logic l1_addr_valid[AGENTS];
  logic [VPN_W-1:0] l1_addr[AGENTS];
  logic l1_asid_valid[AGENTS];
  logic [ASID_W-1:0] l1_asid[AGENTS];
  logic l1_vmid_valid[AGENTS];
  logic [VMID_W-1:0] l1_vmid[AGENTS];
  logic l1_ack[AGENTS];
  logic drain_req[AGENTS];
  logic drain_ack[AGENTS];
  logic req_tx_valid[AGENTS];
  logic req_tx_ready[AGENTS];
  logic [REQ_W-1:0] req_tx_msg[AGENTS];
  logic req_rx_valid[AGENTS];
  logic req_rx_ready[AGENTS];
  logic [REQ_W-1:0] req_rx_msg[AGENTS];
  logic rsp_tx_valid[AGENTS];
  logic rsp_tx_ready[AGENTS];
  logic [RSP_W-1:0] rsp_tx_msg[AGENTS];
  logic rsp_rx_valid[AGENTS];
  logic rsp_rx_ready[AGENTS];
  logic [RSP_W-1:0] rsp_rx_msg[AGENTS];
  logic irq[AGENTS];

  // node numbers: 0 to AGENTS-1, or spread over NODES when there are more
  function automatic int id_of(int a);
    if (AGENTS >= NODES || AGENTS < 2) return a;
    return (a * (NODES - 1)) / (AGENTS - 1);
  endfunction

  // Agents. The hart, its TLB, L1 TLBs and drain logic take rst_n
  // asynchronously, so their inputs to the agent drop as it falls.
  for (genvar a = 0; a < AGENTS; a++) begin : g_node
    assign node_id[a] = NODE_W'(id_of(a));
    vt_sda #(
        .NODES(NODES),
        .OPS(OPS),
        .CQ_DEPTH(CQ_DEPTH),
        .TQ_DEPTH(TQ_DEPTH),
        .PAGES_W(PAGES_W),
        .GEN_W(GEN_W),
        .TIMEOUT_W(TIMEOUT_W),
        .RANGE_MAX_RESET(RANGE_MAX_RESET),
        .TIMEOUT_RESET(TIMEOUT_RESET)
    ) u_sda (
        .clk(clk),
        .rst_n(rst_n[a]),
        .node_id(node_id[a]),
        .apb_psel(psel[a]),
        .apb_penable(penable[a]),
        .apb_pwrite(pwrite[a]),
        .apb_paddr(paddr[a]),
        .apb_pwdata(pwdata[a]),
        .apb_pstrb(pstrb[a]),
        .apb_prdata(prdata[a]),
        .apb_pready(pready[a]),
        .apb_pslverr(pslverr[a]),
        .core_fence_valid(core_valid[a] && rst_n[a]),
        .core_fence_ready(core_ready[a]),
        .core_fence_type(core_type[a]),
        .core_fence_addr_valid(core_addr_valid[a]),
        .core_fence_addr(core_addr[a]),
        .core_fence_asid_valid(core_asid_valid[a]),
        .core_fence_asid(core_asid[a]),
        .core_fence_vmid_valid(core_vmid_valid[a]),
        .core_fence_vmid(core_vmid[a]),
        .core_fence_ack(core_ack[a]),
        .tlb_fence_valid(tlb_valid[a]),
        .tlb_fence_ready(tlb_ready[a] && rst_n[a]),
        .tlb_fence_type(tlb_type[a]),
        .tlb_fence_addr_valid(tlb_addr_valid[a]),
        .tlb_fence_addr(tlb_addr[a]),
        .tlb_fence_asid_valid(tlb_asid_valid[a]),
        .tlb_fence_asid(tlb_asid[a]),
        .tlb_fence_vmid_valid(tlb_vmid_valid[a]),
        .tlb_fence_vmid(tlb_vmid[a]),
        .tlb_fence_ack(tlb_ack[a] && rst_n[a]),
        .l1_flush_valid(l1_valid[a]),
        .l1_flush_ready(l1_ready[a] && rst_n[a]),
        .l1_flush_type(l1_type[a]),
        .l1_flush_addr_valid(l1_addr_valid[a]),
        .l1_flush_addr(l1_addr[a]),
        .l1_flush_asid_valid(l1_asid_valid[a]),
        .l1_flush_asid(l1_asid[a]),
        .l1_flush_vmid_valid(l1_vmid_valid[a]),
        .l1_flush_vmid(l1_vmid[a]),
        .l1_flush_ack(l1_ack[a] && rst_n[a]),
        .drain_req(drain_req[a]),
        .drain_ack(drain_ack[a] && rst_n[a]),
        .fab_req_tx_valid(req_tx_valid[a]),
        .fab_req_tx_ready(req_tx_ready[a]),
        .fab_req_tx_msg(req_tx_msg[a]),
        .fab_req_rx_valid(req_rx_valid[a]),
        .fab_req_rx_ready(req_rx_ready[a]),
        .fab_req_rx_msg(req_rx_msg[a]),
        .fab_rsp_tx_valid(rsp_tx_valid[a]),
        .fab_rsp_tx_ready(rsp_tx_ready[a]),
        .fab_rsp_tx_msg(rsp_tx_msg[a]),
        .fab_rsp_rx_valid(rsp_rx_valid[a]),
        .fab_rsp_rx_ready(rsp_rx_ready[a]),
        .fab_rsp_rx_msg(rsp_rx_msg[a]),
        .irq(irq[a])
    );
  end

  // message layouts

  function automatic sda_req_t req_unpack(logic [REQ_W-1:0] m);
    sda_req_t r;
    r.dst = int'(m[REQ_DST_LSB+:NODE_W]);
    r.src = int'(m[REQ_SRC_LSB+:NODE_W]);
    r.gen = 8'(m[REQ_GEN_LSB+:GEN_W]);
    r.op = int'(m[REQ_OP_LSB+:OP_W]);
    r.kind = m[REQ_TYPE_LSB+:FT_W];
    r.asid_valid = m[REQ_ASID_VALID_BIT];
    r.asid = m[REQ_ASID_LSB+:ASID_W];
    r.vmid_valid = m[REQ_VMID_VALID_BIT];
    r.vmid = m[REQ_VMID_LSB+:VMID_W];
    r.addr_valid = m[REQ_ADDR_VALID_BIT];
    r.start = m[REQ_START_LSB+:VPN_W];
    r.count = 32'(m[REQ_COUNT_LSB+:PAGES_W]);
    return r;
  endfunction

  function automatic logic [REQ_W-1:0] req_pack(sda_req_t r);
    logic [REQ_W-1:0] m = '0;
    m[REQ_DST_LSB+:NODE_W] = NODE_W'(r.dst);
    m[REQ_SRC_LSB+:NODE_W] = NODE_W'(r.src);
    m[REQ_GEN_LSB+:GEN_W] = GEN_W'(r.gen);
    m[REQ_OP_LSB+:OP_W] = OP_W'(r.op);
    m[REQ_TYPE_LSB+:FT_W] = r.kind;
    m[REQ_ASID_VALID_BIT] = r.asid_valid;
    m[REQ_ASID_LSB+:ASID_W] = r.asid;
    m[REQ_VMID_VALID_BIT] = r.vmid_valid;
    m[REQ_VMID_LSB+:VMID_W] = r.vmid;
    m[REQ_ADDR_VALID_BIT] = r.addr_valid;
    m[REQ_START_LSB+:VPN_W] = r.start;
    m[REQ_COUNT_LSB+:PAGES_W] = PAGES_W'(r.count);
    return m;
  endfunction

  function automatic sda_rsp_t rsp_unpack(logic [RSP_W-1:0] m);
    sda_rsp_t r;
    r.dst = int'(m[RSP_DST_LSB+:NODE_W]);
    r.src = int'(m[RSP_SRC_LSB+:NODE_W]);
    r.gen = 8'(m[RSP_GEN_LSB+:GEN_W]);
    r.op  = int'(m[RSP_OP_LSB+:OP_W]);
    r.err = m[RSP_ERR_BIT];
    return r;
  endfunction

  function automatic logic [RSP_W-1:0] rsp_pack(sda_rsp_t r);
    logic [RSP_W-1:0] m = '0;
    m[RSP_DST_LSB+:NODE_W] = NODE_W'(r.dst);
    m[RSP_SRC_LSB+:NODE_W] = NODE_W'(r.src);
    m[RSP_GEN_LSB+:GEN_W] = GEN_W'(r.gen);
    m[RSP_OP_LSB+:OP_W] = OP_W'(r.op);
    m[RSP_ERR_BIT] = r.err;
    return m;
  endfunction

  // environment, model and test
  vt_sda_ref model;
  sda_env env;
  vt_sda_test test;
  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;
  int ids[];
  sda_out_t outs[];

  // Sample every agent's outputs at the falling edge, step the models, and
  // drive their next inputs just after the rising edge.
  always @(negedge clk) begin
    if (env != null) begin
      for (int a = 0; a < AGENTS; a++) begin
        outs[a].prdata = prdata[a];
        outs[a].pready = pready[a];
        outs[a].pslverr = pslverr[a];
        outs[a].core_ready = core_ready[a];
        outs[a].core_ack = core_ack[a];
        outs[a].tlb_valid = tlb_valid[a];
        outs[a].tlb.kind = tlb_type[a];
        outs[a].tlb.addr_valid = tlb_addr_valid[a];
        outs[a].tlb.addr = tlb_addr[a];
        outs[a].tlb.asid_valid = tlb_asid_valid[a];
        outs[a].tlb.asid = tlb_asid[a];
        outs[a].tlb.vmid_valid = tlb_vmid_valid[a];
        outs[a].tlb.vmid = tlb_vmid[a];
        outs[a].l1_valid = l1_valid[a];
        outs[a].l1.kind = l1_type[a];
        outs[a].l1.addr_valid = l1_addr_valid[a];
        outs[a].l1.addr = l1_addr[a];
        outs[a].l1.asid_valid = l1_asid_valid[a];
        outs[a].l1.asid = l1_asid[a];
        outs[a].l1.vmid_valid = l1_vmid_valid[a];
        outs[a].l1.vmid = l1_vmid[a];
        outs[a].drain_req = drain_req[a];
        outs[a].req_tx_valid = req_tx_valid[a];
        outs[a].req_tx = req_unpack(req_tx_msg[a]);
        outs[a].req_rx_ready = req_rx_ready[a];
        outs[a].rsp_tx_valid = rsp_tx_valid[a];
        outs[a].rsp_tx = rsp_unpack(rsp_tx_msg[a]);
        outs[a].rsp_rx_ready = rsp_rx_ready[a];
        outs[a].irq = irq[a];
        if ($isunknown(
                {
                  pready[a],
                  core_ready[a],
                  core_ack[a],
                  tlb_valid[a],
                  l1_valid[a],
                  drain_req[a],
                  req_tx_valid[a],
                  req_rx_ready[a],
                  rsp_tx_valid[a],
                  rsp_rx_ready[a],
                  irq[a]
                }
            ))
          env.fail($sformatf("node %0d: a control output is unknown", ids[a]));
      end
      env.step(cycle, outs);
    end
  end

  always @(posedge clk) begin
    if (env != null) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (env.cur[a].rst_n || env.fall_delay[a] == 0.0 || !rst_n[a]) rst_n[a] <= env.cur[a].rst_n;
        psel[a] <= env.cur[a].psel;
        penable[a] <= env.cur[a].penable;
        pwrite[a] <= env.cur[a].pwrite;
        paddr[a] <= env.cur[a].paddr;
        pwdata[a] <= env.cur[a].pwdata;
        pstrb[a] <= env.cur[a].pstrb;
        core_valid[a] <= env.cur[a].core_valid;
        core_type[a] <= env.cur[a].core.kind;
        core_addr_valid[a] <= env.cur[a].core.addr_valid;
        core_addr[a] <= env.cur[a].core.addr;
        core_asid_valid[a] <= env.cur[a].core.asid_valid;
        core_asid[a] <= env.cur[a].core.asid;
        core_vmid_valid[a] <= env.cur[a].core.vmid_valid;
        core_vmid[a] <= env.cur[a].core.vmid;
        tlb_ready[a] <= env.cur[a].tlb_ready;
        tlb_ack[a] <= env.cur[a].tlb_ack;
        l1_ready[a] <= env.cur[a].l1_ready;
        l1_ack[a] <= env.cur[a].l1_ack;
        drain_ack[a] <= env.cur[a].drain_ack;
        req_tx_ready[a] <= env.cur[a].req_tx_ready;
        req_rx_valid[a] <= env.cur[a].req_rx_valid;
        req_rx_msg[a] <= req_pack(env.cur[a].req_rx);
        rsp_tx_ready[a] <= env.cur[a].rsp_tx_ready;
        rsp_rx_valid[a] <= env.cur[a].rsp_rx_valid;
        rsp_rx_msg[a] <= rsp_pack(env.cur[a].rsp_rx);
      end
    end
  end

  // falls of rst_n inside the period
  for (genvar a = 0; a < AGENTS; a++) begin : g_fall
    always @(posedge clk) begin
      if (env != null && !env.cur[a].rst_n && rst_n[a] && env.fall_delay[a] != 0.0) begin
        #(env.fall_delay[a]);
        rst_n[a] = 1'b0;
      end
    end
  end

  // Outputs sampled by the fabric, the APB bridge and the interrupt
  // controller, which must change only at rising edges of clk. We take them
  // just after each edge and compare just before the next one and just
  // after a fall of rst_n between edges.
  localparam int SEEN_W = 1 + REQ_W + 1 + RSP_W + 3 + APB_DATA_W + 2;

  function automatic logic [SEEN_W-1:0] seen_outputs(int a);
    return {
      req_tx_valid[a],
      req_tx_msg[a],
      rsp_tx_valid[a],
      rsp_tx_msg[a],
      req_rx_ready[a],
      rsp_rx_ready[a],
      pready[a],
      prdata[a],
      pslverr[a],
      irq[a]
    };
  endfunction

  function automatic string seen_diff(logic [SEEN_W-1:0] was, logic [SEEN_W-1:0] now);
    string names[10] = '{
        "fab_req_tx_valid",
        "fab_req_tx_msg",
        "fab_rsp_tx_valid",
        "fab_rsp_tx_msg",
        "fab_req_rx_ready",
        "fab_rsp_rx_ready",
        "apb_pready",
        "apb_prdata",
        "apb_pslverr",
        "irq"
    };
    int widths[10] = '{1, REQ_W, 1, RSP_W, 1, 1, 1, APB_DATA_W, 1, 1};
    int top = SEEN_W;
    string text = "";
    foreach (names[k]) begin
      logic [SEEN_W-1:0] field = ((was ^ now) >> (top - widths[k])) & ((SEEN_W'(1) << widths[k]) - 1);
      if (field != 0 && text != "") text = {text, ", "};
      if (field != 0) text = {text, names[k]};
      top -= widths[k];
    end
    return text;
  endfunction

  realtime last_edge;
  always @(posedge clk) last_edge = $realtime;

  for (genvar a = 0; a < AGENTS; a++) begin : g_edge
    logic [SEEN_W-1:0] after_edge;
    logic after_rst_n;

    function automatic void compare(string when);
      logic [SEEN_W-1:0] now = seen_outputs(a);
      env.edge_samples++;
      if (now !== after_edge)
        env.fail($sformatf(
                 "node %0d: %s changed between rising edges of clk, %s (rst_n %b after the edge)",
                 ids[a],
                 seen_diff(
                     after_edge, now
                 ),
                 when,
                 after_rst_n
                 ));
    endfunction

    always @(posedge clk) begin
      if (env != null && env.edge_watch) begin
        #0.1;
        after_edge  = seen_outputs(a);
        after_rst_n = rst_n[a];
        #9.8;
        compare("just before the next edge");
      end
    end

    always @(negedge rst_n[a]) begin
      if (env != null && env.edge_watch && $realtime - last_edge >= 0.2) begin
        #0.05;
        compare($sformatf(
                "just after rst_n fell %.2f ns after the edge", $realtime - 0.05 - last_edge));
      end
    end
  end

  // power-on reset from time zero, whatever the flops start with
  initial begin
    for (int a = 0; a < AGENTS; a++) begin
      rst_n[a] = 1'b0;
      psel[a] = 1'b0;
      penable[a] = 1'b0;
      core_valid[a] = 1'b0;
      tlb_ack[a] = 1'b0;
      l1_ack[a] = 1'b0;
      drain_ack[a] = 1'b0;
      req_rx_valid[a] = 1'b0;
      rsp_rx_valid[a] = 1'b0;
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (env != null && cycle == max_cycles) begin
      $display("ERROR watchdog: test %s still running after %0d cycles", test_name, cycle);
      env.report(test_name);
      $fatal(1, "TEST %s FAILED (hang)", test_name);
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAXCYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));
    ids  = new[AGENTS];
    outs = new[AGENTS];
    for (int a = 0; a < AGENTS; a++) ids[a] = id_of(a);
    model = new(
        AGENTS,
        ids,
        NODES,
        OPS,
        CQ_DEPTH,
        TQ_DEPTH,
        PAGES_W,
        GEN_W,
        TIMEOUT_W,
        RANGE_MAX_RESET,
        TIMEOUT_RESET
    );
    env = new(AGENTS, ids, model);
    env.reset_all(4);
    test = new(env, test_name);

    // the test runs one time unit after each falling edge
    @(negedge clk);
    #1;
    test.run();
    env.report(test_name);
    if (env.total_errors() + test.errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED with %0d errors", test_name, env.total_errors() + test.errors);
      $fatal(1, "TEST %s FAILED", test_name);
    end
  end

endmodule
