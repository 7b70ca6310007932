// System testbench: shootdown agents in front of Veldt-TLB instances, one node each

module tb_sys
  import vt_model_pkg::*;
  import vt_tb_pkg::*;
  import vt_sys_pkg::*;
#(
    parameter int NODES = 2,
    parameter int TLB_SETS = 16,
    parameter int TLB_SP_ENTRIES = 8,
    parameter int TLB_SLOTS = 8,
    parameter int TLB_GTLB_ENTRIES = 16,
    parameter int TLB_NLC_ENTRIES = 8,
    parameter int SDA_TQ_DEPTH = 4
);

  // agent message widths at these sizes
  localparam int NODE_W = $clog2(NODES);
  localparam int SDA_OPS = 4;
  localparam int SDA_GEN_W = 8;
  localparam int SDA_PAGES_W = 16;
  localparam int OP_W = $clog2(SDA_OPS);
  localparam int REQ_W = 2 * NODE_W + SDA_GEN_W + OP_W + FT_W + 1 + ASID_W + 1 + VMID_W + 1 + VPN_W +
      SDA_PAGES_W;
  localparam int RSP_W = 2 * NODE_W + SDA_GEN_W + OP_W + 1;

  // register offsets and bits
  localparam bit [11:0] REG_CMD_TYPE = 12'h000;
  localparam bit [11:0] REG_CMD_ASID = 12'h004;
  localparam bit [11:0] REG_CMD_VMID = 12'h008;
  localparam bit [11:0] REG_CMD_START_LO = 12'h00C;
  localparam bit [11:0] REG_CMD_START_HI = 12'h010;
  localparam bit [11:0] REG_CMD_COUNT = 12'h014;
  localparam bit [11:0] REG_PUSH = 12'h018;
  localparam bit [11:0] REG_STATUS = 12'h01C;
  localparam bit [11:0] REG_DONE = 12'h020;
  localparam bit [11:0] REG_EVENT = 12'h024;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h028;
  localparam bit [11:0] REG_GEN = 12'h02C;
  localparam bit [11:0] REG_TIMEOUT = 12'h030;
  localparam bit [11:0] REG_RANGE_MAX = 12'h034;
  localparam bit [11:0] REG_TIMEOUT_NODE = 12'h038;
  localparam bit [11:0] REG_ERROR_NODE = 12'h03C;
  localparam bit [11:0] REG_NODE_ID = 12'h040;
  localparam bit [11:0] REG_CONFIG = 12'h044;
  localparam bit [11:0] REG_NODES = 12'h048;
  localparam bit [11:0] REG_CMD_MASK = 12'h100;
  localparam bit [31:0] EV_COMPLETE_BIT = 32'h01;
  localparam bit [31:0] EV_CQ_FULL = 32'h02;
  localparam bit [31:0] EV_NO_GEN = 32'h04;
  localparam bit [31:0] EV_MALFORMED = 32'h08;
  localparam bit [31:0] EV_TIMEOUT = 32'h10;
  localparam bit [31:0] EV_ERR_ANSWER = 32'h20;
  localparam bit [31:0] EV_TGT_LIMIT = 32'h40;
  localparam bit [31:0] EV_STRAY = 32'h80;
  localparam bit [31:0] EV_BAD = 32'hfe;
  localparam bit [31:0] STATUS_GEN_NEEDED = 32'h100;
  localparam bit [31:0] STATUS_GEN_HOLD = 32'h200;
  localparam bit [31:0] STATUS_CQ_FULL = 32'h400;

  // agent sizes of this build, default CQ_DEPTH
  localparam int SDA_CQ_DEPTH = 4;
  localparam int SDA_TIMEOUT_RESET = 65536;
  localparam int SDA_RANGE_MAX_RESET = 64;

  // bounds
  localparam int TLB_FENCE_ACK_MAX = 16;
  localparam int HART_FENCE_ACK_MAX = 34;
  localparam int RANGE_MAX = 8;

  // pages of the test contexts
  localparam int CONTEXTS = 5;
  localparam int PAGES = 64;
  localparam bit [VPN_W-1:0] PAGE_BASE = 52'h40;
  localparam bit [7:0] FLAGS_LEAF = 8'hdf;
  localparam int STAGE_FIRST = 0;
  localparam int STAGE_G = 1;
  localparam int CHANGE_REMAP = 0;
  localparam int CHANGE_INVALID = 1;

  // clock and cycle count
  logic clk = 1'b0;
  longint unsigned cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // power-on reset of the system, and one reset domain per node
  logic rst_n = 1'b1;
  bit node_reset[NODES];
  logic [NODES-1:0] node_rst_n;

  // hangs of one node's hart side, set by the tests
  bit drain_hang[NODES];
  bit flush_hang[NODES];

  // hart requests and the counters of the per-node models
  vt_fence_t hart_requests[NODES][$];
  bit hart_quiet[NODES];
  int unsigned model_errors[NODES];
  int unsigned hart_fences_done[NODES];
  int unsigned hart_ack_max[NODES];
  int unsigned flush_count[NODES];
  int unsigned drain_count[NODES];
  int unsigned node_resets[NODES];

  // APB and interrupt of every node
  logic apb_psel[NODES];
  logic apb_penable[NODES];
  logic apb_pwrite[NODES];
  logic [11:0] apb_paddr[NODES];
  logic [31:0] apb_pwdata[NODES];
  logic [3:0] apb_pstrb[NODES];
  logic [31:0] apb_prdata[NODES];
  logic apb_pready[NODES];
  logic apb_pslverr[NODES];
  logic irq[NODES];
  logic init_done[NODES];

  // fabric
  logic [NODES-1:0] req_tx_valid;
  logic [NODES-1:0] req_tx_ready;
  logic [NODES-1:0][REQ_W-1:0] req_tx_msg;
  logic [NODES-1:0] req_rx_valid;
  logic [NODES-1:0] req_rx_ready;
  logic [NODES-1:0][REQ_W-1:0] req_rx_msg;
  logic [NODES-1:0] rsp_tx_valid;
  logic [NODES-1:0] rsp_tx_ready;
  logic [NODES-1:0][RSP_W-1:0] rsp_tx_msg;
  logic [NODES-1:0] rsp_rx_valid;
  logic [NODES-1:0] rsp_rx_ready;
  logic [NODES-1:0][RSP_W-1:0] rsp_rx_msg;

  // models and checkers shared by the nodes
  vt_image image;
  vt_pt_builder builder;
  vt_ref_model model;
  vt_scoreboard tlb_board[NODES];
  vt_cmd_board cmd_board[NODES];
  vt_l1_agent l1[NODES][2];

  // acknowledged TLB fences and L1 flushes of every node, with their cycles
  vt_fence_t acked_fences[NODES][$];
  longint unsigned acked_fence_cycle[NODES][$];
  vt_fence_t acked_flushes[NODES][$];
  longint unsigned acked_flush_cycle[NODES][$];

  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;
  int unsigned errors;
  int unsigned tlb_fences[NODES];
  int unsigned tlb_fence_max[NODES];

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR tb cycle %0d: %s", cycle, text);
  endfunction

  initial begin
    for (int n = 0; n < NODES; n++) begin
      apb_psel[n] = 1'b0;
      apb_penable[n] = 1'b0;
      apb_pwrite[n] = 1'b0;
      apb_paddr[n] = '0;
      apb_pwdata[n] = '0;
      apb_pstrb[n] = '0;
      init_done[n] = 1'b0;
    end
    image   = new();
    builder = new(image);
    model   = new(image, 1);
    for (int n = 0; n < NODES; n++) begin
      tlb_board[n] = new(model);
      cmd_board[n] = new(model);
    end
  end

  // answers seen by both scoreboards of a node
  function automatic void observe_request(int n, int port, bit [ID_W-1:0] id, vt_l1_req_t r);
    tlb_board[n].request(port, id, r.vpn, r.ctx, r.attr, cycle);
    cmd_board[n].request(port, id, r.vpn, r.ctx, r.attr, cycle);
  endfunction

  function automatic void observe_answer(int n, int port, int lane, bit [ID_W-1:0] id,
                                         vt_rsp_t rsp);
    int unsigned errors_before;
    errors_before = tlb_board[n].errors;
    void'(tlb_board[n].response(port, lane, id, rsp, cycle));
    if (tlb_board[n].errors != errors_before)
      fail($sformatf(
           "node %0d port %0d: answer %s breaks a fence acknowledged at the TLB port",
           n,
           port,
           rsp_text(
               rsp
           )
           ));
    errors_before = cmd_board[n].errors;
    void'(cmd_board[n].response(port, lane, id, rsp, cycle));
    if (cmd_board[n].errors != errors_before)
      fail($sformatf(
           "node %0d port %0d: answer %s breaks a completed shootdown command",
           n,
           port,
           rsp_text(
               rsp
           )
           ));
  endfunction

  // nodes
  for (genvar n = 0; n < NODES; n++) begin : node
    logic node_rst;
    logic ireq_valid;
    logic ireq_ready;
    logic [ID_W-1:0] ireq_id;
    vt_l1_req_t ireq;
    logic dreq_valid;
    logic dreq_ready;
    logic [ID_W-1:0] dreq_id;
    vt_l1_req_t dreq;
    logic irsp_hit_valid;
    logic [ID_W-1:0] irsp_hit_id;
    vt_rsp_t irsp_hit;
    logic irsp_walk_valid;
    logic [ID_W-1:0] irsp_walk_id;
    vt_rsp_t irsp_walk;
    logic drsp_hit_valid;
    logic [ID_W-1:0] drsp_hit_id;
    vt_rsp_t drsp_hit;
    logic drsp_walk_valid;
    logic [ID_W-1:0] drsp_walk_id;
    vt_rsp_t drsp_walk;
    logic m_axi_arvalid;
    logic m_axi_arready;
    logic [AXI_ID_W-1:0] m_axi_arid;
    logic [PA_W-1:0] m_axi_araddr;
    logic [7:0] m_axi_arlen;
    logic [2:0] m_axi_arsize;
    logic [1:0] m_axi_arburst;
    logic m_axi_arlock;
    logic [3:0] m_axi_arcache;
    logic [2:0] m_axi_arprot;
    logic m_axi_rvalid;
    logic m_axi_rready;
    logic [2:0] m_axi_rid;
    logic [AXI_DATA_W-1:0] m_axi_rdata;
    logic [1:0] m_axi_rresp;
    logic m_axi_rlast;
    logic [EV_N-1:0] perf_event;
    logic core_fence_valid;
    logic core_fence_ready;
    vt_fence_t core_fence;
    logic core_fence_ack;
    logic tlb_fence_valid;
    logic tlb_fence_ready;
    vt_fence_t tlb_fence;
    logic tlb_fence_ack;
    logic l1_flush_valid;
    logic l1_flush_ready;
    vt_fence_t l1_flush;
    logic l1_flush_ack;
    logic drain_req;
    logic drain_ack;

    assign node_rst = node_rst_n[n];
    assign node_rst_n[n] = rst_n && !node_reset[n];

    vt_tlb #(
        .SETS(TLB_SETS),
        .SP_ENTRIES(TLB_SP_ENTRIES),
        .SLOTS(TLB_SLOTS),
        .GTLB_ENTRIES(TLB_GTLB_ENTRIES),
        .NLC_ENTRIES(TLB_NLC_ENTRIES)
    ) u_tlb (
        .clk(clk),
        .rst_n(node_rst),
        .ireq_valid(ireq_valid),
        .ireq_id(ireq_id),
        .ireq_vpn(ireq.vpn),
        .ireq_acc(ireq.attr.acc),
        .ireq_hlvx(ireq.attr.hlvx),
        .ireq_priv(ireq.attr.priv),
        .ireq_sum(ireq.attr.sum),
        .ireq_mxr(ireq.attr.mxr),
        .ireq_vmxr(ireq.attr.vmxr),
        .ireq_v(ireq.ctx.v),
        .ireq_vmid(ireq.ctx.vmid),
        .ireq_asid(ireq.ctx.asid),
        .ireq_s1_mode(ireq.ctx.s1_mode),
        .ireq_s1_ppn(ireq.ctx.s1_ppn),
        .ireq_s2_mode(ireq.ctx.s2_mode),
        .ireq_s2_ppn(ireq.ctx.s2_ppn),
        .dreq_valid(dreq_valid),
        .dreq_id(dreq_id),
        .dreq_vpn(dreq.vpn),
        .dreq_acc(dreq.attr.acc),
        .dreq_hlvx(dreq.attr.hlvx),
        .dreq_priv(dreq.attr.priv),
        .dreq_sum(dreq.attr.sum),
        .dreq_mxr(dreq.attr.mxr),
        .dreq_vmxr(dreq.attr.vmxr),
        .dreq_v(dreq.ctx.v),
        .dreq_vmid(dreq.ctx.vmid),
        .dreq_asid(dreq.ctx.asid),
        .dreq_s1_mode(dreq.ctx.s1_mode),
        .dreq_s1_ppn(dreq.ctx.s1_ppn),
        .dreq_s2_mode(dreq.ctx.s2_mode),
        .dreq_s2_ppn(dreq.ctx.s2_ppn),
        .m_axi_arready(m_axi_arready),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rid(m_axi_rid[AXI_ID_W-1:0]),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
        .fence_valid(tlb_fence_valid),
        .fence_type(tlb_fence.kind),
        .fence_addr_valid(tlb_fence.addr_valid),
        .fence_addr(tlb_fence.addr),
        .fence_asid_valid(tlb_fence.asid_valid),
        .fence_asid(tlb_fence.asid),
        .fence_vmid_valid(tlb_fence.vmid_valid),
        .fence_vmid(tlb_fence.vmid),
        .ireq_ready(ireq_ready),
        .dreq_ready(dreq_ready),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock(m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot(m_axi_arprot),
        .m_axi_rready(m_axi_rready),
        .irsp_hit_valid(irsp_hit_valid),
        .irsp_hit_id(irsp_hit_id),
        .irsp_hit_status(irsp_hit.status),
        .irsp_hit_ppn(irsp_hit.ppn),
        .irsp_hit_size(irsp_hit.size),
        .irsp_hit_s1_perm(irsp_hit.s1_perm),
        .irsp_hit_s2_perm(irsp_hit.s2_perm),
        .irsp_hit_stages(irsp_hit.stages),
        .irsp_hit_gpa(irsp_hit.gpa),
        .irsp_hit_implicit(irsp_hit.implicit),
        .irsp_walk_valid(irsp_walk_valid),
        .irsp_walk_id(irsp_walk_id),
        .irsp_walk_status(irsp_walk.status),
        .irsp_walk_ppn(irsp_walk.ppn),
        .irsp_walk_size(irsp_walk.size),
        .irsp_walk_s1_perm(irsp_walk.s1_perm),
        .irsp_walk_s2_perm(irsp_walk.s2_perm),
        .irsp_walk_stages(irsp_walk.stages),
        .irsp_walk_gpa(irsp_walk.gpa),
        .irsp_walk_implicit(irsp_walk.implicit),
        .drsp_hit_valid(drsp_hit_valid),
        .drsp_hit_id(drsp_hit_id),
        .drsp_hit_status(drsp_hit.status),
        .drsp_hit_ppn(drsp_hit.ppn),
        .drsp_hit_size(drsp_hit.size),
        .drsp_hit_s1_perm(drsp_hit.s1_perm),
        .drsp_hit_s2_perm(drsp_hit.s2_perm),
        .drsp_hit_stages(drsp_hit.stages),
        .drsp_hit_gpa(drsp_hit.gpa),
        .drsp_hit_implicit(drsp_hit.implicit),
        .drsp_walk_valid(drsp_walk_valid),
        .drsp_walk_id(drsp_walk_id),
        .drsp_walk_status(drsp_walk.status),
        .drsp_walk_ppn(drsp_walk.ppn),
        .drsp_walk_size(drsp_walk.size),
        .drsp_walk_s1_perm(drsp_walk.s1_perm),
        .drsp_walk_s2_perm(drsp_walk.s2_perm),
        .drsp_walk_stages(drsp_walk.stages),
        .drsp_walk_gpa(drsp_walk.gpa),
        .drsp_walk_implicit(drsp_walk.implicit),
        .fence_ready(tlb_fence_ready),
        .fence_ack(tlb_fence_ack),
        .perf_event(perf_event)
    );

    // every TLB reads the one page-table image through its own port
    vt_axi_mem #(
        .SEED(n + 1),
        .LAT_MIN(10),
        .LAT_MAX(40)
    ) u_mem (
        .clk(clk),
        .rst_n(node_rst),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid({{(3 - AXI_ID_W) {1'b0}}, m_axi_arid}),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock(m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot(m_axi_arprot),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready),
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast)
    );

    vt_l1_model #(
        .PORT(0)
    ) u_l1i (
        .clk(clk),
        .rst_n(node_rst),
        .cycle(cycle),
        .init_done(init_done[n]),
        .quiet(1'b0),
        .other_valid(dreq_valid),
        .req_valid(ireq_valid),
        .req_id(ireq_id),
        .req(ireq),
        .req_ready(ireq_ready),
        .hit_valid(irsp_hit_valid),
        .hit_id(irsp_hit_id),
        .hit_rsp(irsp_hit),
        .walk_valid(irsp_walk_valid),
        .walk_id(irsp_walk_id),
        .walk_rsp(irsp_walk)
    );

    vt_l1_model #(
        .PORT(1)
    ) u_l1d (
        .clk(clk),
        .rst_n(node_rst),
        .cycle(cycle),
        .init_done(init_done[n]),
        .quiet(1'b0),
        .other_valid(ireq_valid),
        .req_valid(dreq_valid),
        .req_id(dreq_id),
        .req(dreq),
        .req_ready(dreq_ready),
        .hit_valid(drsp_hit_valid),
        .hit_id(drsp_hit_id),
        .hit_rsp(drsp_hit),
        .walk_valid(drsp_walk_valid),
        .walk_id(drsp_walk_id),
        .walk_rsp(drsp_walk)
    );

    vt_sda #(
        .NODES(NODES),
        .OPS(SDA_OPS),
        .TQ_DEPTH(SDA_TQ_DEPTH),
        .PAGES_W(SDA_PAGES_W),
        .GEN_W(SDA_GEN_W)
    ) u_sda (
        .clk(clk),
        .rst_n(node_rst),
        .node_id(NODE_W'(n)),
        .apb_psel(apb_psel[n]),
        .apb_penable(apb_penable[n]),
        .apb_pwrite(apb_pwrite[n]),
        .apb_paddr(apb_paddr[n]),
        .apb_pwdata(apb_pwdata[n]),
        .apb_pstrb(apb_pstrb[n]),
        .apb_prdata(apb_prdata[n]),
        .apb_pready(apb_pready[n]),
        .apb_pslverr(apb_pslverr[n]),
        .core_fence_valid(core_fence_valid),
        .core_fence_ready(core_fence_ready),
        .core_fence_type(core_fence.kind),
        .core_fence_addr_valid(core_fence.addr_valid),
        .core_fence_addr(core_fence.addr),
        .core_fence_asid_valid(core_fence.asid_valid),
        .core_fence_asid(core_fence.asid),
        .core_fence_vmid_valid(core_fence.vmid_valid),
        .core_fence_vmid(core_fence.vmid),
        .core_fence_ack(core_fence_ack),
        .tlb_fence_valid(tlb_fence_valid),
        .tlb_fence_ready(tlb_fence_ready),
        .tlb_fence_type(tlb_fence.kind),
        .tlb_fence_addr_valid(tlb_fence.addr_valid),
        .tlb_fence_addr(tlb_fence.addr),
        .tlb_fence_asid_valid(tlb_fence.asid_valid),
        .tlb_fence_asid(tlb_fence.asid),
        .tlb_fence_vmid_valid(tlb_fence.vmid_valid),
        .tlb_fence_vmid(tlb_fence.vmid),
        .tlb_fence_ack(tlb_fence_ack),
        .l1_flush_valid(l1_flush_valid),
        .l1_flush_ready(l1_flush_ready),
        .l1_flush_type(l1_flush.kind),
        .l1_flush_addr_valid(l1_flush.addr_valid),
        .l1_flush_addr(l1_flush.addr),
        .l1_flush_asid_valid(l1_flush.asid_valid),
        .l1_flush_asid(l1_flush.asid),
        .l1_flush_vmid_valid(l1_flush.vmid_valid),
        .l1_flush_vmid(l1_flush.vmid),
        .l1_flush_ack(l1_flush_ack),
        .drain_req(drain_req),
        .drain_ack(drain_ack),
        .fab_req_tx_valid(req_tx_valid[n]),
        .fab_req_tx_ready(req_tx_ready[n]),
        .fab_req_tx_msg(req_tx_msg[n]),
        .fab_req_rx_valid(req_rx_valid[n]),
        .fab_req_rx_ready(req_rx_ready[n]),
        .fab_req_rx_msg(req_rx_msg[n]),
        .fab_rsp_tx_valid(rsp_tx_valid[n]),
        .fab_rsp_tx_ready(rsp_tx_ready[n]),
        .fab_rsp_tx_msg(rsp_tx_msg[n]),
        .fab_rsp_rx_valid(rsp_rx_valid[n]),
        .fab_rsp_rx_ready(rsp_rx_ready[n]),
        .fab_rsp_rx_msg(rsp_rx_msg[n]),
        .irq(irq[n])
    );

    vt_sys_hart #(
        .NODE(n),
        .ACK_MAX(HART_FENCE_ACK_MAX)
    ) u_hart (
        .clk(clk),
        .rst_n(node_rst),
        .cycle(cycle),
        .init_done(init_done[n]),
        .fence_valid(core_fence_valid),
        .fence(core_fence),
        .fence_ready(core_fence_ready),
        .fence_ack(core_fence_ack)
    );

    vt_sys_flush #(
        .NODE(n)
    ) u_flush (
        .clk(clk),
        .rst_n(node_rst),
        .cycle(cycle),
        .hang(flush_hang[n]),
        .flush_valid(l1_flush_valid),
        .flush_ready(l1_flush_ready),
        .flush_ack(l1_flush_ack)
    );

    vt_sys_drain #(
        .NODE(n)
    ) u_drain (
        .clk(clk),
        .rst_n(node_rst),
        .cycle(cycle),
        .hang(drain_hang[n]),
        .drain_req(drain_req),
        .drain_ack(drain_ack)
    );

    initial begin
      #1;
      l1[n][0] = u_l1i.agent;
      l1[n][1] = u_l1d.agent;
      u_mem.set_image(image);
      u_mem.reseed(seed * NODES + n);
      u_mem.configure(10, 60, 10, 10);
    end

    // end of the init pass
    always @(negedge clk) begin
      if (!node_rst) init_done[n] = 1'b0;
      else if (ireq_ready || dreq_ready || tlb_fence_ready) init_done[n] = 1'b1;
    end

    // requests, answers and fences at the TLB ports
    bit in_reset;
    bit fence_busy;
    bit fence_shown;
    bit ack_due;
    vt_fence_t fence_taken;
    vt_fence_t flush_taken;
    longint unsigned fence_present;

    always @(negedge clk) begin
      if (!node_rst && !in_reset && tlb_board[n] != null) begin
        in_reset = 1;
        fence_busy = 0;
        fence_shown = 0;
        ack_due = 0;
        tlb_board[n].reset(cycle);
        cmd_board[n].reset(cycle);
      end
      if (node_rst) in_reset = 0;
      if (node_rst && tlb_board[n] != null) begin
        if (ireq_valid && ireq_ready) observe_request(n, 0, ireq_id, ireq);
        if (dreq_valid && dreq_ready) observe_request(n, 1, dreq_id, dreq);
        if (irsp_hit_valid) observe_answer(n, 0, LANE_HIT, irsp_hit_id, irsp_hit);
        if (irsp_walk_valid) observe_answer(n, 0, LANE_WALK, irsp_walk_id, irsp_walk);
        if (drsp_hit_valid) observe_answer(n, 1, LANE_HIT, drsp_hit_id, drsp_hit);
        if (drsp_walk_valid) observe_answer(n, 1, LANE_WALK, drsp_walk_id, drsp_walk);

        if (tlb_fence_valid && !fence_shown) begin
          fence_shown   = 1;
          fence_present = cycle;
        end
        if (!init_done[n]) fence_present = cycle + 1;
        if (tlb_fence_valid && tlb_fence_ready) begin
          if (fence_busy)
            fail($sformatf("node %0d: second fence on the TLB port before the ack", n));
          fence_busy  = 1;
          fence_taken = tlb_fence;
          tlb_board[n].fence(tlb_fence, cycle);
          tlb_fences[n]++;
        end
        if (tlb_fence_ack) begin
          if (!fence_busy) fail($sformatf("node %0d: TLB fence_ack with no fence in progress", n));
          if (cycle - fence_present > TLB_FENCE_ACK_MAX)
            fail($sformatf(
                 "node %0d: TLB fence acknowledged %0d cycles after presentation",
                 n,
                 cycle - fence_present
                 ));
          if (int'(cycle - fence_present) > tlb_fence_max[n])
            tlb_fence_max[n] = int'(cycle - fence_present);
          fence_busy = 0;
          fence_shown = 0;
          ack_due = 1;
          acked_fences[n].push_back(fence_taken);
          acked_fence_cycle[n].push_back(cycle);
        end

        if (l1_flush_valid && l1_flush_ready) flush_taken = l1_flush;
        if (l1_flush_ack) begin
          acked_flushes[n].push_back(flush_taken);
          acked_flush_cycle[n].push_back(cycle);
        end
      end
    end

    // hart requests in, model counters out
    always @(negedge clk) begin
      while (hart_requests[n].size() != 0) u_hart.requests.push_back(hart_requests[n].pop_front());
      hart_quiet[n] = u_hart.idle();
      model_errors[n] = u_hart.errors + u_flush.errors + u_drain.errors + u_mem.protocol_errors;
      hart_fences_done[n] = u_hart.fences_done;
      hart_ack_max[n] = u_hart.max_ack_latency;
      flush_count[n] = u_flush.flushes;
      drain_count[n] = u_drain.drains;
    end

    // the scoreboard takes an acknowledge after the answers of its cycle
    always @(posedge clk) begin
      if (ack_due) begin
        tlb_board[n].fence_ack(cycle);
        ack_due = 0;
      end
    end
  end

  vt_sys_fabric #(
      .NAME("req"),
      .NODES(NODES),
      .NODE_W(NODE_W),
      .W(REQ_W)
  ) u_req_net (
      .clk(clk),
      .node_rst_n(node_rst_n),
      .cycle(cycle),
      .tx_valid(req_tx_valid),
      .tx_ready(req_tx_ready),
      .tx_msg(req_tx_msg),
      .rx_valid(req_rx_valid),
      .rx_ready(req_rx_ready),
      .rx_msg(req_rx_msg)
  );

  vt_sys_fabric #(
      .NAME("rsp"),
      .NODES(NODES),
      .NODE_W(NODE_W),
      .W(RSP_W)
  ) u_rsp_net (
      .clk(clk),
      .node_rst_n(node_rst_n),
      .cycle(cycle),
      .tx_valid(rsp_tx_valid),
      .tx_ready(rsp_tx_ready),
      .tx_msg(rsp_tx_msg),
      .rx_valid(rsp_rx_valid),
      .rx_ready(rsp_rx_ready),
      .rx_msg(rsp_rx_msg)
  );

  `include "vt_sys_tests.svh"
  `include "vt_sys_tests_fault.svh"

  // watchdog
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("ERROR watchdog: test %s still running after %0d cycles", test_name, cycle);
      summary();
      $fatal(1, "TEST %s FAILED (hang)", test_name);
    end
  end

  // power-on reset, released a little after a rising edge
  initial begin
    #1 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    #3 rst_n = 1'b1;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sfence_asid";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAXCYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));
    #2;
    build_tables();
    image.seal();
    wait (rst_n === 1'b1);
    for (int n = 0; n < NODES; n++) wait (init_done[n] === 1'b1);
    @(negedge clk);
    run_test(test_name);
    finish_test();
    summary();
    if (total_errors() == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED with %0d errors", test_name, total_errors());
      $fatal(1, "TEST %s FAILED", test_name);
    end
  end

endmodule
