// Shootdown agent initiator. Pushed commands wait in a small queue, converted
// to the fence they send. The head command takes a free operation and fans
// out one request a cycle, lowest node first. Answers are registered, then
// matched against the sent and answered masks of their operation, and an
// operation is counted once every node it sent to has answered, or when it
// times out, at most one a cycle.

module vt_sda_ini (
    clk,
    rst_n,
    node_id,
    reg_push_valid,
    reg_push_type,
    reg_push_asid_valid,
    reg_push_asid,
    reg_push_vmid_valid,
    reg_push_vmid,
    reg_push_addr_valid,
    reg_push_start,
    reg_push_count,
    reg_push_mask,
    ini_cq_room,
    reg_gen,
    reg_gen_write,
    reg_timeout,
    reg_range_max,
    ini_pending,
    ini_hold,
    ini_done,
    ini_err_timeout,
    ini_timeout_node,
    ini_err_answer,
    ini_answer_node,
    ini_err_stray,
    fab_req_tx_valid,
    fab_req_tx_ready,
    fab_req_tx_msg,
    fab_rsp_rx_valid,
    fab_rsp_rx_ready,
    fab_rsp_rx_msg
);

  `include "vt_sda_defs.vh"

  // clock, reset and strap
  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;

  // command push
  input reg_push_valid;
  input [FT_W-1:0] reg_push_type;
  input reg_push_asid_valid;
  input [ASID_W-1:0] reg_push_asid;
  input reg_push_vmid_valid;
  input [VMID_W-1:0] reg_push_vmid;
  input reg_push_addr_valid;
  input [VPN_W-1:0] reg_push_start;
  input [COUNT_W-1:0] reg_push_count;
  input [NODES-1:0] reg_push_mask;
  output ini_cq_room;

  // configuration
  input [GEN_W-1:0] reg_gen;
  input reg_gen_write;
  input [TIMEOUT_W-1:0] reg_timeout;
  input [PAGES_W-1:0] reg_range_max;

  // status and events
  output [PEND_W-1:0] ini_pending;
  output ini_hold;
  output ini_done;
  output ini_err_timeout;
  output [NODE_W-1:0] ini_timeout_node;
  output ini_err_answer;
  output [NODE_W-1:0] ini_answer_node;
  output ini_err_stray;

  // fabric
  output fab_req_tx_valid;
  input fab_req_tx_ready;
  output [REQ_W-1:0] fab_req_tx_msg;
  input fab_rsp_rx_valid;
  output fab_rsp_rx_ready;
  input [RSP_W-1:0] fab_rsp_rx_msg;

  // fence part of a request, TYPE to COUNT
  localparam BODY_W = REQ_W - REQ_TYPE_LSB;
  localparam NODES_P2 = 1 << NODE_W;
  localparam [TIMEOUT_W-1:0] AGE_MAX = {TIMEOUT_W{1'b1}};
  localparam [CQ_W:0] CQ_ALL = CQ_DEPTH[CQ_W:0];

  // Lowest set bit as a binary tree of NODE_W levels, so the search over the
  // mask costs log2(NODES) mux stages.
  function [NODE_W-1:0] lowest_node;
    input [NODES-1:0] mask;
    reg [NODES_P2-1:0] found;
    reg [NODES_P2*NODE_W-1:0] index;
    integer level;
    integer j;
    begin
      found = {{(NODES_P2 - NODES) {1'b0}}, mask};
      index = {(NODES_P2 * NODE_W) {1'b0}};
      for (level = 0; level < NODE_W; level = level + 1) begin
        for (j = 0; j < (NODES_P2 >> (level + 1)); j = j + 1) begin
          index[j*NODE_W+:NODE_W] = found[2*j] ? index[2*j*NODE_W+:NODE_W] :
              index[(2*j+1)*NODE_W+:NODE_W] | ({{(NODE_W - 1) {1'b0}}, 1'b1} << level);
          found[j] = found[2*j] | found[2*j+1];
        end
      end
      lowest_node = index[NODE_W-1:0];
    end
  endfunction

  function [NODES-1:0] node_bit;
    input [NODE_W-1:0] node;
    begin
      node_bit = {{(NODES - 1) {1'b0}}, 1'b1} << node;
    end
  endfunction

  // command queue, converted at enqueue
  reg [CQ_DEPTH*BODY_W-1:0] ini_cq_body_q;
  reg [CQ_DEPTH*NODES-1:0] ini_cq_mask_q;
  reg [CQ_W-1:0] ini_cq_wr_q;
  reg [CQ_W-1:0] ini_cq_rd_q;
  reg [CQ_W:0] ini_cq_count_q;

  wire ini_push_gvma = reg_push_type == FT_HGVMA;
  wire ini_push_long = reg_push_count > {{(COUNT_W - PAGES_W) {1'b0}}, reg_range_max};
  wire [BODY_W-1:0] ini_push_body = {
    reg_push_count[PAGES_W-1:0],
    reg_push_start,
    reg_push_addr_valid && !ini_push_gvma && !ini_push_long,
    reg_push_vmid,
    reg_push_vmid_valid && reg_push_type != FT_SFENCE,
    reg_push_asid,
    reg_push_asid_valid && !ini_push_gvma,
    reg_push_type
  };
  wire [NODES-1:0] ini_push_mask = reg_push_mask & ~node_bit(node_id);

  wire ini_start;
  wire [BODY_W-1:0] ini_head_body = ini_cq_body_q[ini_cq_rd_q*BODY_W+:BODY_W];
  wire [NODES-1:0] ini_head_mask = ini_cq_mask_q[ini_cq_rd_q*NODES+:NODES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_cq_wr_q <= {CQ_W{1'b0}};
      ini_cq_rd_q <= {CQ_W{1'b0}};
      ini_cq_count_q <= {(CQ_W + 1) {1'b0}};
    end else begin
      if (reg_push_valid) ini_cq_wr_q <= ini_cq_wr_q + 1'b1;
      if (ini_start) ini_cq_rd_q <= ini_cq_rd_q + 1'b1;
      if (reg_push_valid && !ini_start) ini_cq_count_q <= ini_cq_count_q + 1'b1;
      else if (ini_start && !reg_push_valid) ini_cq_count_q <= ini_cq_count_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reg_push_valid) begin
      ini_cq_body_q[ini_cq_wr_q*BODY_W+:BODY_W] <= ini_push_body;
      ini_cq_mask_q[ini_cq_wr_q*NODES+:NODES]   <= ini_push_mask;
    end
  end

  assign ini_cq_room = ini_cq_count_q != CQ_ALL;

  // operation table
  reg [OPS-1:0] ini_live_q;
  reg [OPS*GEN_W-1:0] ini_gen_q;
  reg [OPS*NODES-1:0] ini_mask_q;
  reg [OPS*NODES-1:0] ini_sent_q;
  reg [OPS*NODES-1:0] ini_answered_q;
  reg [OPS*TIMEOUT_W-1:0] ini_age_q;
  reg [OPS-1:0] ini_expired_q;
  reg [OPS-1:0] ini_late_q;
  reg [OPS-1:0] ini_regen_q;
  reg ini_hold_q;

  // free operation, lowest index
  reg [OP_W-1:0] ini_free_op;
  reg ini_free_any;

  always @* begin : p_free
    integer o;
    ini_free_op  = {OP_W{1'b0}};
    ini_free_any = 1'b0;
    for (o = OPS - 1; o >= 0; o = o - 1) begin
      if (!ini_live_q[o]) begin
        ini_free_op  = o[OP_W-1:0];
        ini_free_any = 1'b1;
      end
    end
  end

  // An operation times out when its age, counted from the cycle its first
  // request is presented, reaches TIMEOUT. expired is the state as of the
  // cycle before, late as of two cycles before, which lines up with the
  // answers that the registered match has counted.
  reg [OPS-1:0] ini_expire_now;

  always @* begin : p_expire
    integer o;
    for (o = 0; o < OPS; o = o + 1) begin
      ini_expire_now[o] = ini_live_q[o] && !ini_expired_q[o] &&
          reg_timeout != {TIMEOUT_W{1'b0}} && ini_age_q[o*TIMEOUT_W+:TIMEOUT_W] >= reg_timeout;
    end
  end

  // fan-out
  reg ini_fo_valid_q;
  reg [OP_W-1:0] ini_fo_op_q;
  reg [GEN_W-1:0] ini_fo_gen_q;
  reg [BODY_W-1:0] ini_fo_body_q;
  reg [NODE_W-1:0] ini_fo_dst_q;
  reg [NODES-1:0] ini_fo_left_q;

  wire ini_fo_go = ini_fo_valid_q && fab_req_tx_ready;
  wire ini_fo_stop = ini_expired_q[ini_fo_op_q] || ini_expire_now[ini_fo_op_q];
  wire ini_fo_last = ini_fo_left_q == {NODES{1'b0}} || ini_fo_stop;
  wire ini_fo_free = !ini_fo_valid_q || (ini_fo_go && ini_fo_last);
  wire ini_blocked = ini_hold_q || (ini_expired_q & ini_live_q) != {OPS{1'b0}};

  assign ini_start = ini_cq_count_q != {(CQ_W + 1) {1'b0}} && ini_free_any && !ini_blocked &&
      ini_fo_free;

  wire [NODE_W-1:0] ini_head_first = lowest_node(ini_head_mask);
  wire [NODE_W-1:0] ini_left_next = lowest_node(ini_fo_left_q);
  wire [ NODES-1:0] ini_head_rest = ini_head_mask & ~node_bit(ini_head_first);
  wire [ NODES-1:0] ini_left_rest = ini_fo_left_q & ~node_bit(ini_left_next);
  wire [ NODES-1:0] ini_fo_dst_bit = node_bit(ini_fo_dst_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_fo_valid_q <= 1'b0;
      ini_fo_op_q <= {OP_W{1'b0}};
      ini_fo_gen_q <= {GEN_W{1'b0}};
      ini_fo_body_q <= {BODY_W{1'b0}};
      ini_fo_dst_q <= {NODE_W{1'b0}};
      ini_fo_left_q <= {NODES{1'b0}};
    end else if (ini_start) begin
      ini_fo_valid_q <= 1'b1;
      ini_fo_op_q <= ini_free_op;
      ini_fo_gen_q <= reg_gen;
      ini_fo_body_q <= ini_head_body;
      ini_fo_dst_q <= ini_head_first;
      ini_fo_left_q <= ini_head_rest;
    end else if (ini_fo_go) begin
      if (ini_fo_last) begin
        ini_fo_valid_q <= 1'b0;
      end else begin
        ini_fo_dst_q  <= ini_left_next;
        ini_fo_left_q <= ini_left_rest;
      end
    end
  end

  assign fab_req_tx_valid = ini_fo_valid_q;
  assign fab_req_tx_msg   = {ini_fo_body_q, ini_fo_op_q, ini_fo_gen_q, node_id, ini_fo_dst_q};

  // response register
  reg ini_rsp_valid_q;
  reg [NODE_W-1:0] ini_rsp_src_q;
  reg [GEN_W-1:0] ini_rsp_gen_q;
  reg [OP_W-1:0] ini_rsp_op_q;
  reg ini_rsp_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_rsp_valid_q <= 1'b0;
      ini_rsp_src_q <= {NODE_W{1'b0}};
      ini_rsp_gen_q <= {GEN_W{1'b0}};
      ini_rsp_op_q <= {OP_W{1'b0}};
      ini_rsp_err_q <= 1'b0;
    end else begin
      ini_rsp_valid_q <= fab_rsp_rx_valid;
      if (fab_rsp_rx_valid) begin
        ini_rsp_src_q <= fab_rsp_rx_msg[RSP_SRC_LSB+:NODE_W];
        ini_rsp_gen_q <= fab_rsp_rx_msg[RSP_GEN_LSB+:GEN_W];
        ini_rsp_op_q  <= fab_rsp_rx_msg[RSP_OP_LSB+:OP_W];
        ini_rsp_err_q <= fab_rsp_rx_msg[RSP_ERR_BIT];
      end
    end
  end

  // The response input is ready in every cycle out of reset, the first one
  // included, so the released reset itself is the ready.
  assign fab_rsp_rx_ready = rst_n;

  // answer match
  wire [NODES-1:0] ini_rsp_node = node_bit(ini_rsp_src_q);
  reg  [  OPS-1:0] ini_hit;

  always @* begin : p_match
    integer o;
    for (o = 0; o < OPS; o = o + 1) begin
      ini_hit[o] = ini_rsp_valid_q && ini_rsp_op_q == o[OP_W-1:0] && ini_live_q[o] &&
          !ini_late_q[o] && ini_gen_q[o*GEN_W+:GEN_W] == ini_rsp_gen_q &&
          (ini_sent_q[o*NODES+:NODES] & ~ini_answered_q[o*NODES+:NODES] & ini_rsp_node) !=
          {NODES{1'b0}};
    end
  end

  wire ini_counted = ini_hit != {OPS{1'b0}};

  assign ini_err_answer  = ini_counted && ini_rsp_err_q;
  assign ini_answer_node = ini_rsp_src_q;
  assign ini_err_stray   = ini_rsp_valid_q && !ini_counted;

  // completion, lowest index first
  reg [ OPS-1:0] ini_complete;
  reg [ OPS-1:0] ini_timed_out;
  reg [ OPS-1:0] ini_end;
  reg [OP_W-1:0] ini_end_op;

  always @* begin : p_end
    integer o;
    for (o = 0; o < OPS; o = o + 1) begin
      ini_complete[o] = ini_live_q[o] &&
          ini_answered_q[o*NODES+:NODES] == ini_mask_q[o*NODES+:NODES];
      ini_timed_out[o] = ini_live_q[o] && ini_late_q[o] && !ini_complete[o];
    end
    ini_end = {OPS{1'b0}};
    ini_end_op = {OP_W{1'b0}};
    for (o = OPS - 1; o >= 0; o = o - 1) begin
      if (ini_complete[o] || ini_timed_out[o]) begin
        ini_end = {{(OPS - 1) {1'b0}}, 1'b1} << o;
        ini_end_op = o[OP_W-1:0];
      end
    end
  end

  wire [NODES-1:0] ini_end_unanswered =
      ini_mask_q[ini_end_op*NODES+:NODES] & ~ini_answered_q[ini_end_op*NODES+:NODES];
  wire ini_end_regen = ini_regen_q[ini_end_op] || (reg_gen_write && ini_expired_q[ini_end_op]);

  assign ini_done = ini_end != {OPS{1'b0}};
  assign ini_err_timeout = ini_done && ini_timed_out[ini_end_op];
  assign ini_timeout_node = lowest_node(ini_end_unanswered);

  // operation state
  wire [OPS-1:0] ini_alloc = ini_start ? {{(OPS - 1) {1'b0}}, 1'b1} << ini_free_op : {OPS{1'b0}};

  always @(posedge clk or negedge rst_n) begin : p_ops
    integer o;
    if (!rst_n) begin
      ini_live_q <= {OPS{1'b0}};
      ini_gen_q <= {(OPS * GEN_W) {1'b0}};
      ini_mask_q <= {(OPS * NODES) {1'b0}};
      ini_sent_q <= {(OPS * NODES) {1'b0}};
      ini_answered_q <= {(OPS * NODES) {1'b0}};
      ini_age_q <= {(OPS * TIMEOUT_W) {1'b0}};
      ini_expired_q <= {OPS{1'b0}};
      ini_late_q <= {OPS{1'b0}};
      ini_regen_q <= {OPS{1'b0}};
    end else begin
      for (o = 0; o < OPS; o = o + 1) begin
        if (ini_alloc[o]) begin
          ini_live_q[o] <= 1'b1;
          ini_gen_q[o*GEN_W+:GEN_W] <= reg_gen;
          ini_mask_q[o*NODES+:NODES] <= ini_head_mask;
          ini_sent_q[o*NODES+:NODES] <= {NODES{1'b0}};
          ini_answered_q[o*NODES+:NODES] <= {NODES{1'b0}};
          ini_age_q[o*TIMEOUT_W+:TIMEOUT_W] <= {TIMEOUT_W{1'b0}};
          ini_expired_q[o] <= 1'b0;
          ini_late_q[o] <= 1'b0;
          ini_regen_q[o] <= 1'b0;
        end else begin
          if (ini_end[o]) ini_live_q[o] <= 1'b0;
          if (ini_fo_go && ini_fo_op_q == o[OP_W-1:0] && ini_live_q[o]) begin
            ini_sent_q[o*NODES+:NODES] <= ini_sent_q[o*NODES+:NODES] | ini_fo_dst_bit;
          end
          if (ini_hit[o]) begin
            ini_answered_q[o*NODES+:NODES] <= ini_answered_q[o*NODES+:NODES] | ini_rsp_node;
          end
          if (ini_live_q[o] && ini_age_q[o*TIMEOUT_W+:TIMEOUT_W] != AGE_MAX) begin
            ini_age_q[o*TIMEOUT_W+:TIMEOUT_W] <= ini_age_q[o*TIMEOUT_W+:TIMEOUT_W] + 1'b1;
          end
          if (ini_expire_now[o]) ini_expired_q[o] <= 1'b1;
          ini_late_q[o] <= ini_expired_q[o];
          if (reg_gen_write && ini_expired_q[o]) ini_regen_q[o] <= 1'b1;
        end
      end
    end
  end

  // The hold is set by a time-out unless GEN was written after the cycle it
  // expired in, because such a write already made its late answers stray.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_hold_q <= 1'b0;
    end else if (ini_err_timeout && !ini_end_regen) begin
      ini_hold_q <= 1'b1;
    end else if (reg_gen_write) begin
      ini_hold_q <= 1'b0;
    end
  end

  assign ini_hold = ini_hold_q;

  // commands queued or in flight
  reg [PEND_W-1:0] ini_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_pending_q <= {PEND_W{1'b0}};
    end else if (reg_push_valid && !ini_done) begin
      ini_pending_q <= ini_pending_q + 1'b1;
    end else if (ini_done && !reg_push_valid) begin
      ini_pending_q <= ini_pending_q - 1'b1;
    end
  end

  assign ini_pending = ini_pending_q;

endmodule
