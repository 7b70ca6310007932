// Shootdown agent. Firmware stages a remote fence over APB and pushes it into
// the initiator, which sends one request to the agent of every target node
// and completes the command when all of them have answered. On the target
// side we queue the requests of other agents, apply them to this hart's TLB
// and L1 TLBs through the sequencer, drain the hart and answer in order.

module vt_sda (
    clk,
    rst_n,
    node_id,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    core_fence_valid,
    core_fence_ready,
    core_fence_type,
    core_fence_addr_valid,
    core_fence_addr,
    core_fence_asid_valid,
    core_fence_asid,
    core_fence_vmid_valid,
    core_fence_vmid,
    core_fence_ack,
    tlb_fence_valid,
    tlb_fence_ready,
    tlb_fence_type,
    tlb_fence_addr_valid,
    tlb_fence_addr,
    tlb_fence_asid_valid,
    tlb_fence_asid,
    tlb_fence_vmid_valid,
    tlb_fence_vmid,
    tlb_fence_ack,
    l1_flush_valid,
    l1_flush_ready,
    l1_flush_type,
    l1_flush_addr_valid,
    l1_flush_addr,
    l1_flush_asid_valid,
    l1_flush_asid,
    l1_flush_vmid_valid,
    l1_flush_vmid,
    l1_flush_ack,
    drain_req,
    drain_ack,
    fab_req_tx_valid,
    fab_req_tx_ready,
    fab_req_tx_msg,
    fab_req_rx_valid,
    fab_req_rx_ready,
    fab_req_rx_msg,
    fab_rsp_tx_valid,
    fab_rsp_tx_ready,
    fab_rsp_tx_msg,
    fab_rsp_rx_valid,
    fab_rsp_rx_ready,
    fab_rsp_rx_msg,
    irq
);

  `include "vt_sda_defs.vh"

  // clock, reset and strap
  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;

  // APB slave
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_ADDR_W-1:0] apb_paddr;
  input [APB_DATA_W-1:0] apb_pwdata;
  input [APB_DATA_W/8-1:0] apb_pstrb;
  output [APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // fence port from the hart
  input core_fence_valid;
  output core_fence_ready;
  input [FT_W-1:0] core_fence_type;
  input core_fence_addr_valid;
  input [VPN_W-1:0] core_fence_addr;
  input core_fence_asid_valid;
  input [ASID_W-1:0] core_fence_asid;
  input core_fence_vmid_valid;
  input [VMID_W-1:0] core_fence_vmid;
  output core_fence_ack;

  // fence port to the TLB
  output tlb_fence_valid;
  input tlb_fence_ready;
  output [FT_W-1:0] tlb_fence_type;
  output tlb_fence_addr_valid;
  output [VPN_W-1:0] tlb_fence_addr;
  output tlb_fence_asid_valid;
  output [ASID_W-1:0] tlb_fence_asid;
  output tlb_fence_vmid_valid;
  output [VMID_W-1:0] tlb_fence_vmid;
  input tlb_fence_ack;

  // L1 TLB flush
  output l1_flush_valid;
  input l1_flush_ready;
  output [FT_W-1:0] l1_flush_type;
  output l1_flush_addr_valid;
  output [VPN_W-1:0] l1_flush_addr;
  output l1_flush_asid_valid;
  output [ASID_W-1:0] l1_flush_asid;
  output l1_flush_vmid_valid;
  output [VMID_W-1:0] l1_flush_vmid;
  input l1_flush_ack;

  // hart drain
  output drain_req;
  input drain_ack;

  // fabric request network
  output fab_req_tx_valid;
  input fab_req_tx_ready;
  output [REQ_W-1:0] fab_req_tx_msg;
  input fab_req_rx_valid;
  output fab_req_rx_ready;
  input [REQ_W-1:0] fab_req_rx_msg;

  // fabric response network
  output fab_rsp_tx_valid;
  input fab_rsp_tx_ready;
  output [RSP_W-1:0] fab_rsp_tx_msg;
  input fab_rsp_rx_valid;
  output fab_rsp_rx_ready;
  input [RSP_W-1:0] fab_rsp_rx_msg;

  // interrupt
  output irq;

  // own reset, sampled on clk
  wire rst_n_sync;

  // command push
  wire reg_push_valid;
  wire [FT_W-1:0] reg_push_type;
  wire reg_push_asid_valid;
  wire [ASID_W-1:0] reg_push_asid;
  wire reg_push_vmid_valid;
  wire [VMID_W-1:0] reg_push_vmid;
  wire reg_push_addr_valid;
  wire [VPN_W-1:0] reg_push_start;
  wire [COUNT_W-1:0] reg_push_count;
  wire [NODES-1:0] reg_push_mask;
  wire ini_cq_room;

  // configuration
  wire [GEN_W-1:0] reg_gen;
  wire reg_gen_write;
  wire [TIMEOUT_W-1:0] reg_timeout;
  wire [PAGES_W-1:0] reg_range_max;

  // initiator status and events
  wire [PEND_W-1:0] ini_pending;
  wire ini_hold;
  wire ini_done;
  wire ini_err_timeout;
  wire [NODE_W-1:0] ini_timeout_node;
  wire ini_err_answer;
  wire [NODE_W-1:0] ini_answer_node;
  wire ini_err_stray;
  wire tgt_err_limit;

  // target jobs to the sequencer
  wire tgt_job_valid;
  wire seq_job_ready;
  wire [FT_W-1:0] tgt_job_type;
  wire tgt_job_asid_valid;
  wire [ASID_W-1:0] tgt_job_asid;
  wire tgt_job_vmid_valid;
  wire [VMID_W-1:0] tgt_job_vmid;
  wire tgt_job_addr_valid;
  wire [VPN_W-1:0] tgt_job_start;
  wire [PAGES_W-1:0] tgt_job_count;
  wire tgt_job_abort;
  wire seq_job_done;

  vt_sda_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  vt_sda_reg #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .node_id(node_id),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .reg_push_valid(reg_push_valid),
      .reg_push_type(reg_push_type),
      .reg_push_asid_valid(reg_push_asid_valid),
      .reg_push_asid(reg_push_asid),
      .reg_push_vmid_valid(reg_push_vmid_valid),
      .reg_push_vmid(reg_push_vmid),
      .reg_push_addr_valid(reg_push_addr_valid),
      .reg_push_start(reg_push_start),
      .reg_push_count(reg_push_count),
      .reg_push_mask(reg_push_mask),
      .ini_cq_room(ini_cq_room),
      .reg_gen(reg_gen),
      .reg_gen_write(reg_gen_write),
      .reg_timeout(reg_timeout),
      .reg_range_max(reg_range_max),
      .ini_pending(ini_pending),
      .ini_hold(ini_hold),
      .ini_done(ini_done),
      .ini_err_timeout(ini_err_timeout),
      .ini_timeout_node(ini_timeout_node),
      .ini_err_answer(ini_err_answer),
      .ini_answer_node(ini_answer_node),
      .ini_err_stray(ini_err_stray),
      .tgt_err_limit(tgt_err_limit),
      .irq(irq)
  );

  vt_sda_ini #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_ini (
      .clk(clk),
      .rst_n(rst_n_sync),
      .node_id(node_id),
      .reg_push_valid(reg_push_valid),
      .reg_push_type(reg_push_type),
      .reg_push_asid_valid(reg_push_asid_valid),
      .reg_push_asid(reg_push_asid),
      .reg_push_vmid_valid(reg_push_vmid_valid),
      .reg_push_vmid(reg_push_vmid),
      .reg_push_addr_valid(reg_push_addr_valid),
      .reg_push_start(reg_push_start),
      .reg_push_count(reg_push_count),
      .reg_push_mask(reg_push_mask),
      .ini_cq_room(ini_cq_room),
      .reg_gen(reg_gen),
      .reg_gen_write(reg_gen_write),
      .reg_timeout(reg_timeout),
      .reg_range_max(reg_range_max),
      .ini_pending(ini_pending),
      .ini_hold(ini_hold),
      .ini_done(ini_done),
      .ini_err_timeout(ini_err_timeout),
      .ini_timeout_node(ini_timeout_node),
      .ini_err_answer(ini_err_answer),
      .ini_answer_node(ini_answer_node),
      .ini_err_stray(ini_err_stray),
      .fab_req_tx_valid(fab_req_tx_valid),
      .fab_req_tx_ready(fab_req_tx_ready),
      .fab_req_tx_msg(fab_req_tx_msg),
      .fab_rsp_rx_valid(fab_rsp_rx_valid),
      .fab_rsp_rx_ready(fab_rsp_rx_ready),
      .fab_rsp_rx_msg(fab_rsp_rx_msg)
  );

  vt_sda_tgt #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n_sync),
      .node_id(node_id),
      .reg_timeout(reg_timeout),
      .fab_req_rx_valid(fab_req_rx_valid),
      .fab_req_rx_ready(fab_req_rx_ready),
      .fab_req_rx_msg(fab_req_rx_msg),
      .fab_rsp_tx_valid(fab_rsp_tx_valid),
      .fab_rsp_tx_ready(fab_rsp_tx_ready),
      .fab_rsp_tx_msg(fab_rsp_tx_msg),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done),
      .drain_req(drain_req),
      .drain_ack(drain_ack),
      .tgt_err_limit(tgt_err_limit)
  );

  vt_sda_seq #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .core_fence_valid(core_fence_valid),
      .core_fence_ready(core_fence_ready),
      .core_fence_type(core_fence_type),
      .core_fence_addr_valid(core_fence_addr_valid),
      .core_fence_addr(core_fence_addr),
      .core_fence_asid_valid(core_fence_asid_valid),
      .core_fence_asid(core_fence_asid),
      .core_fence_vmid_valid(core_fence_vmid_valid),
      .core_fence_vmid(core_fence_vmid),
      .core_fence_ack(core_fence_ack),
      .tlb_fence_valid(tlb_fence_valid),
      .tlb_fence_ready(tlb_fence_ready),
      .tlb_fence_type(tlb_fence_type),
      .tlb_fence_addr_valid(tlb_fence_addr_valid),
      .tlb_fence_addr(tlb_fence_addr),
      .tlb_fence_asid_valid(tlb_fence_asid_valid),
      .tlb_fence_asid(tlb_fence_asid),
      .tlb_fence_vmid_valid(tlb_fence_vmid_valid),
      .tlb_fence_vmid(tlb_fence_vmid),
      .tlb_fence_ack(tlb_fence_ack),
      .l1_flush_valid(l1_flush_valid),
      .l1_flush_ready(l1_flush_ready),
      .l1_flush_type(l1_flush_type),
      .l1_flush_addr_valid(l1_flush_addr_valid),
      .l1_flush_addr(l1_flush_addr),
      .l1_flush_asid_valid(l1_flush_asid_valid),
      .l1_flush_asid(l1_flush_asid),
      .l1_flush_vmid_valid(l1_flush_vmid_valid),
      .l1_flush_vmid(l1_flush_vmid),
      .l1_flush_ack(l1_flush_ack),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done)
  );

endmodule
