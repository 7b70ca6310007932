// Shootdown agent initiator assertions

module vt_sda_ini_chk (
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
    fab_rsp_rx_msg,
    ini_cq_count_q,
    ini_start,
    ini_alloc,
    ini_live_q,
    ini_mask_q,
    ini_sent_q,
    ini_answered_q,
    ini_end,
    ini_fo_op_q
);

  `include "vt_sda_defs.vh"

  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;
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
  input ini_cq_room;
  input [GEN_W-1:0] reg_gen;
  input reg_gen_write;
  input [TIMEOUT_W-1:0] reg_timeout;
  input [PAGES_W-1:0] reg_range_max;
  input [PEND_W-1:0] ini_pending;
  input ini_hold;
  input ini_done;
  input ini_err_timeout;
  input [NODE_W-1:0] ini_timeout_node;
  input ini_err_answer;
  input [NODE_W-1:0] ini_answer_node;
  input ini_err_stray;
  input fab_req_tx_valid;
  input fab_req_tx_ready;
  input [REQ_W-1:0] fab_req_tx_msg;
  input fab_rsp_rx_valid;
  input fab_rsp_rx_ready;
  input [RSP_W-1:0] fab_rsp_rx_msg;
  input [CQ_W:0] ini_cq_count_q;
  input ini_start;
  input [OPS-1:0] ini_alloc;
  input [OPS-1:0] ini_live_q;
  input [OPS*NODES-1:0] ini_mask_q;
  input [OPS*NODES-1:0] ini_sent_q;
  input [OPS*NODES-1:0] ini_answered_q;
  input [OPS-1:0] ini_end;
  input [OP_W-1:0] ini_fo_op_q;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  function automatic logic [NODE_W-1:0] lowest(logic [NODES-1:0] mask);
    for (int n = 0; n < NODES; n++) if (mask[n]) return NODE_W'(n);
    return '0;
  endfunction

  // fabric messages
  wire req_go = fab_req_tx_valid && fab_req_tx_ready;
  wire [NODE_W-1:0] req_dst = fab_req_tx_msg[REQ_DST_LSB+:NODE_W];
  wire [NODE_W-1:0] req_src = fab_req_tx_msg[REQ_SRC_LSB+:NODE_W];
  wire [GEN_W-1:0] req_gen = fab_req_tx_msg[REQ_GEN_LSB+:GEN_W];
  wire [OP_W-1:0] req_op = fab_req_tx_msg[REQ_OP_LSB+:OP_W];
  wire rsp_go = fab_rsp_rx_valid && fab_rsp_rx_ready;

  // operations as seen from the request port
  reg [OPS*NODES-1:0] sent;
  reg [OPS*GEN_W-1:0] gen;
  reg [OPS-1:0] any_sent;
  reg [OPS*NODE_W-1:0] last_dst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
      gen <= '0;
      any_sent <= '0;
      last_dst <= '0;
    end else begin
      for (int o = 0; o < OPS; o++) begin
        if (ini_alloc[o]) begin
          sent[o*NODES+:NODES] <= '0;
          gen[o*GEN_W+:GEN_W] <= reg_gen;
          any_sent[o] <= 1'b0;
        end else if (req_go && req_op == OP_W'(o)) begin
          sent[o*NODES+:NODES] <= sent[o*NODES+:NODES] | (NODES'(1) << req_dst);
          any_sent[o] <= 1'b1;
          last_dst[o*NODE_W+:NODE_W] <= req_dst;
        end
      end
    end
  end

  // responses of the last two cycles, and the table one cycle ago
  reg rsp1_valid;
  reg rsp2_valid;
  reg [RSP_W-1:0] rsp1_msg;
  reg [RSP_W-1:0] rsp2_msg;
  reg stray1;
  reg [OPS-1:0] live1;
  reg [OPS-1:0] alloc1;
  reg [OPS*NODES-1:0] sent1;
  reg [OPS*NODES-1:0] answered1;
  reg done1;
  reg [OPS-1:0] end1;
  reg req_stalled;
  reg [REQ_W-1:0] req_stalled_msg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp1_valid <= 1'b0;
      rsp2_valid <= 1'b0;
      stray1 <= 1'b0;
      live1 <= '0;
      alloc1 <= '0;
      done1 <= 1'b0;
      end1 <= '0;
      req_stalled <= 1'b0;
    end else begin
      rsp1_valid <= rsp_go;
      rsp2_valid <= rsp1_valid;
      stray1 <= ini_err_stray;
      live1 <= ini_live_q;
      alloc1 <= ini_alloc;
      done1 <= ini_done;
      end1 <= ini_end;
      req_stalled <= fab_req_tx_valid && !fab_req_tx_ready;
    end
  end

  always @(posedge clk) begin
    rsp1_msg <= fab_rsp_rx_msg;
    rsp2_msg <= rsp1_msg;
    sent1 <= ini_sent_q;
    answered1 <= ini_answered_q;
    req_stalled_msg <= fab_req_tx_msg;
  end

  wire [NODE_W-1:0] rsp1_src = rsp1_msg[RSP_SRC_LSB+:NODE_W];
  wire [NODE_W-1:0] rsp2_src = rsp2_msg[RSP_SRC_LSB+:NODE_W];
  wire [GEN_W-1:0] rsp2_gen = rsp2_msg[RSP_GEN_LSB+:GEN_W];
  wire [OP_W-1:0] rsp2_op = rsp2_msg[RSP_OP_LSB+:OP_W];

  // answers counted in this cycle's table
  reg [OPS*NODES-1:0] newly;
  int newly_count;

  always @* begin
    newly_count = 0;
    for (int o = 0; o < OPS; o++) begin
      newly[o*NODES+:NODES] = alloc1[o] ? '0 :
          ini_answered_q[o*NODES+:NODES] & ~answered1[o*NODES+:NODES];
      newly_count += $countones(newly[o*NODES+:NODES]);
    end
  end

  // nothing leaves in reset
  always @(posedge clk) begin
    if (reset_seen && !rst_n) begin
      a_quiet_in_reset :
      assert (!fab_req_tx_valid && !fab_rsp_rx_ready && !ini_done && !ini_err_timeout &&
          !ini_err_answer && !ini_err_stray);
    end
  end

  // fabric handshakes
  a_req_held :
  assert property (@(posedge clk) disable iff (!check_on)
      req_stalled |-> fab_req_tx_valid && fab_req_tx_msg == req_stalled_msg);

  a_rsp_always_ready :
  assert property (@(posedge clk) disable iff (!check_on) fab_rsp_rx_ready);

  a_req_source :
  assert property (@(posedge clk) disable iff (!check_on) fab_req_tx_valid |-> req_src == node_id);

  // command queue
  a_cq_no_overflow :
  assert property (@(posedge clk) disable iff (!check_on) reg_push_valid |-> ini_cq_count_q < CQ_DEPTH);

  a_cq_no_underflow :
  assert property (@(posedge clk) disable iff (!check_on) ini_start |-> ini_cq_count_q != 0);

  a_cq_room :
  assert property (@(posedge clk) disable iff (!check_on) ini_cq_room == (ini_cq_count_q < CQ_DEPTH));

  a_pending :
  assert property (@(posedge clk) disable iff (!check_on)
      ini_pending == PEND_W'(ini_cq_count_q) + PEND_W'($countones(
      ini_live_q
  )));

  // operation start
  a_no_start_held :
  assert property (@(posedge clk) disable iff (!check_on) ini_start |-> !ini_hold);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(
      ini_alloc
  ) && (ini_alloc & ini_live_q) == '0 && (ini_alloc != '0) == ini_start);

  // fan-out: each node of the mask once, in rising order, with the generation
  // the operation started with
  for (genvar o = 0; o < OPS; o++) begin : g_op
    wire [NODES-1:0] op_mask = ini_mask_q[o*NODES+:NODES];
    wire [NODES-1:0] op_sent = ini_sent_q[o*NODES+:NODES];
    wire [NODES-1:0] op_answered = ini_answered_q[o*NODES+:NODES];

    a_req_in_mask :
    assert property (@(posedge clk) disable iff (!check_on)
        req_go && req_op == OP_W'(o) |-> op_mask[req_dst] && !sent[o*NODES+req_dst] &&
        req_dst != node_id && req_gen == gen[o*GEN_W+:GEN_W]);

    a_req_rising :
    assert property (@(posedge clk) disable iff (!check_on)
        req_go && req_op == OP_W'(o) && any_sent[o] |-> req_dst > last_dst[o*NODE_W+:NODE_W]);

    a_sent_recorded :
    assert property (@(posedge clk) disable iff (!check_on)
        ini_live_q[o] |-> op_sent == sent[o*NODES+:NODES]);

    a_answered_subset :
    assert property (@(posedge clk) disable iff (!check_on)
        (op_answered & ~op_sent) == '0 && (op_sent & ~op_mask) == '0);

    // An answer is counted for the response accepted two cycles before, for a
    // request of the same operation and generation that was sent and not yet
    // answered.
    a_answer_for_request :
    assert property (@(posedge clk) disable iff (!check_on)
        newly[o*NODES+:NODES] != '0 |-> rsp2_valid && rsp2_op == OP_W'(o) && live1[o] &&
        rsp2_gen == gen[o*GEN_W+:GEN_W] && newly[o*NODES+:NODES] == NODES'(1) << rsp2_src &&
        sent1[o*NODES+rsp2_src] && !answered1[o*NODES+rsp2_src]);

    // An operation ends with every request sent and answered, or at its
    // time-out.
    a_end_reason :
    assert property (@(posedge clk) disable iff (!check_on)
        ini_end[o] |-> ini_live_q[o] && (ini_err_timeout || (op_answered == op_sent &&
        op_sent == op_mask && !(fab_req_tx_valid && ini_fo_op_q == OP_W'(o)))));

    a_end_frees :
    assert property (@(posedge clk) disable iff (!check_on)
        live1[o] && !ini_live_q[o] |-> done1 && end1[o]);

    a_timeout_node :
    assert property (@(posedge clk) disable iff (!check_on)
        ini_end[o] && ini_err_timeout |-> ini_timeout_node == lowest(
        op_mask & ~op_answered
    ) && (op_mask & ~op_answered) != '0);
  end

  // answers and strays
  a_answer_once :
  assert property (@(posedge clk) disable iff (!check_on)
      newly_count == (rsp2_valid && !stray1 ? 1 : 0));

  a_stray_for_response :
  assert property (@(posedge clk) disable iff (!check_on) ini_err_stray |-> rsp1_valid);

  a_error_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      ini_err_answer |-> rsp1_valid && rsp1_msg[RSP_ERR_BIT] && !ini_err_stray &&
      ini_answer_node == rsp1_src);

  // completion
  a_one_end :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(
      ini_end
  ) && ini_done == (ini_end != '0));

  a_timeout_with_end :
  assert property (@(posedge clk) disable iff (!check_on) ini_err_timeout |-> ini_done);

  /* verilator lint_off UNUSEDSIGNAL */  // the command fields are checked at the target
  wire unused = ^{reg_push_type, reg_push_asid_valid, reg_push_asid, reg_push_vmid_valid,
      reg_push_vmid, reg_push_addr_valid, reg_push_start, reg_push_count, reg_push_mask,
      reg_gen_write, reg_timeout, reg_range_max, rsp2_msg[RSP_ERR_BIT], rsp1_msg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind vt_sda_ini vt_sda_ini_chk #(
    .NODES(NODES),
    .OPS(OPS),
    .CQ_DEPTH(CQ_DEPTH),
    .TQ_DEPTH(TQ_DEPTH),
    .PAGES_W(PAGES_W),
    .GEN_W(GEN_W),
    .TIMEOUT_W(TIMEOUT_W),
    .RANGE_MAX_RESET(RANGE_MAX_RESET),
    .TIMEOUT_RESET(TIMEOUT_RESET)
) u_vt_sda_ini_chk (.*);
